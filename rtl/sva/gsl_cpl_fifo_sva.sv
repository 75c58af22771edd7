// Concurrent assertions for the tracker's register-file FIFOs.
module gsl_cpl_fifo_sva #(
    parameter DEPTH = 64,
    parameter AW = 6
) (
    input wire        clk,
    input wire        rst,
    input wire        pop,
    input wire        head_valid,
    input wire [AW:0] stored,
    input wire        overflow
);

  localparam [AW:0] DEPTH_LIMIT = DEPTH[AW:0];

  a_pop_valid :
  assert property (@(posedge clk) disable iff (rst) pop |-> head_valid);
  a_stored_bound :
  assert property (@(posedge clk) disable iff (rst) stored <= DEPTH_LIMIT);
  a_prefetch_bound :
  assert property (@(posedge clk) disable iff (rst) !overflow);

endmodule

bind gsl_cpl_fifo gsl_cpl_fifo_sva #(
    .DEPTH(DEPTH),
    .AW   (AW)
) u_fifo_sva (
    .clk       (clk),
    .rst       (rst),
    .pop       (pop),
    .head_valid(head_valid),
    .stored    (stored_reg),
    .overflow  (kept_first_valid && kept_second_valid && arrive_valid)
);
