// Concurrent assertions for the tracker's small flop queues.
module gsl_cpl_regq_sva #(
    parameter DEPTH = 4,
    parameter AW = 2
) (
    input wire        clk,
    input wire        rst,
    input wire        push,
    input wire        pop,
    input wire        head_valid,
    input wire [AW:0] count
);

  localparam [AW:0] DEPTH_LIMIT = DEPTH[AW:0];

  a_pop_valid :
  assert property (@(posedge clk) disable iff (rst) pop |-> head_valid);
  a_no_overflow :
  assert property (@(posedge clk) disable iff (rst) push && !pop |-> (count < DEPTH_LIMIT));

endmodule

bind gsl_cpl_regq gsl_cpl_regq_sva #(
    .DEPTH(DEPTH),
    .AW   (AW)
) u_regq_sva (
    .clk       (clk),
    .rst       (rst),
    .push      (push),
    .pop       (pop),
    .head_valid(head_valid),
    .count     (count)
);
