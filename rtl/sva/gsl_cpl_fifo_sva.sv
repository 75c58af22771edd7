// Concurrent assertions for the tracker's register-file FIFOs.
module gsl_cpl_fifo_sva #(
    parameter DEPTH = 64,
    parameter WIDTH = 8,
    parameter AW = 6
) (
    input wire             clk,
    input wire             rst,
    input wire             push,
    input wire [WIDTH-1:0] push_data,
    input wire             pop,
    input wire [WIDTH-1:0] head_data,
    input wire             head_valid,
    input wire [     AW:0] stored,
    input wire             overflow
);

  localparam [AW:0] DEPTH_LIMIT = DEPTH[AW:0];

  a_pop_valid :
  assert property (@(posedge clk) disable iff (rst) pop |-> head_valid);
  a_stored_bound :
  assert property (@(posedge clk) disable iff (rst) stored <= DEPTH_LIMIT);
  a_prefetch_bound :
  assert property (@(posedge clk) disable iff (rst) !overflow);

  // ORDER
  // Entries leave the head in push order, unchanged.
  // The property reads registered copies of the head and fill, because a queue
  // that a property reads is copied whole by Verilator at every evaluation.
  logic [WIDTH-1:0] model[$];
  logic             model_any = 1'b0;
  logic [WIDTH-1:0] model_head = '0;

  always_ff @(posedge clk) begin
    if (rst) begin
      model.delete();
    end else begin
      if (pop && (model.size() != 0)) void'(model.pop_front());
      if (push) model.push_back(push_data);
    end
    model_any  <= model.size() != 0;
    model_head <= (model.size() != 0) ? model[0] : '0;
  end

  a_order :
  assert property (@(posedge clk) disable iff (rst) pop |-> model_any && (head_data == model_head));

endmodule

bind gsl_cpl_fifo gsl_cpl_fifo_sva #(
    .DEPTH(DEPTH),
    .WIDTH(WIDTH),
    .AW   (AW)
) u_fifo_sva (
    .clk       (clk),
    .rst       (rst),
    .push      (push),
    .push_data (push_data),
    .pop       (pop),
    .head_data (head_data),
    .head_valid(head_valid),
    .stored    (stored_reg),
    .overflow  (kept_first_valid && kept_second_valid && arrive_valid)
);
