// Assertions of the packer's row store, bound into gsl_xfr_tx_row.
module gsl_xfr_tx_row_sva (
    input wire       clk,
    input wire       rst,
    input wire       link_rst,
    input wire       fetch_push,
    input wire [5:0] fetch_rot,
    input wire       arrive,
    input wire [1:0] pend_count,
    input wire [5:0] push_fine_hot,
    input wire [5:0] push_coarse_hot,
    input wire       merge_valid,
    input wire       merge_new_en,
    input wire       merge_cont_en,
    input wire       third
);

  // Checker state: a fetched row that its first flit has not merged yet, and
  // a continuation merged as the third flit of its message.
  reg new_held_reg;
  reg third_seen_reg;

  always @(posedge clk) begin
    if (rst || link_rst) begin
      new_held_reg   <= 1'b0;
      third_seen_reg <= 1'b0;
    end else begin
      if (merge_valid && merge_new_en) begin
        new_held_reg   <= 1'b0;
        third_seen_reg <= 1'b0;
      end else if (merge_valid && merge_cont_en && third) begin
        third_seen_reg <= 1'b1;
      end
      if (arrive) begin
        new_held_reg <= 1'b1;
      end
    end
  end

  // PENDING FETCHES
  a_pend_bound :
  assert property (@(posedge clk) disable iff (rst || link_rst) pend_count != 2'd3);
  a_pend_full :
  assert property (@(posedge clk) disable iff (rst || link_rst)
      fetch_push && pend_count == 2'd2 |-> arrive);
  a_rot_range :
  assert property (@(posedge clk) disable iff (rst || link_rst) fetch_push |-> fetch_rot < 6'd36);
  a_rot_fine :
  assert property (@(posedge clk) disable iff (rst || link_rst) fetch_push |-> $onehot(
      push_fine_hot
  ));
  a_rot_coarse :
  assert property (@(posedge clk) disable iff (rst || link_rst) fetch_push |-> $onehot(
      push_coarse_hot
  ));

  // ROW STORE
  // A row is merged by its first flit before the next row lands on it.
  a_new_arrived :
  assert property (@(posedge clk) disable iff (rst || link_rst)
      merge_valid && merge_new_en |-> new_held_reg);
  a_new_not_overwritten :
  assert property (@(posedge clk) disable iff (rst || link_rst)
      arrive |-> !new_held_reg || (merge_valid && merge_new_en));
  a_three_flits :
  assert property (@(posedge clk) disable iff (rst || link_rst)
      merge_valid && merge_cont_en && third |-> !third_seen_reg);

endmodule

bind gsl_xfr_tx_row gsl_xfr_tx_row_sva u_row_sva (
    .clk            (clk),
    .rst            (rst),
    .link_rst       (link_rst),
    .fetch_push     (fetch_push),
    .fetch_rot      (fetch_rot),
    .arrive         (arrive),
    .pend_count     (pend_count_reg),
    .push_fine_hot  (push_fine_hot),
    .push_coarse_hot(push_coarse_hot),
    .merge_valid    (merge_valid),
    .merge_new_en   (merge_new_en),
    .merge_cont_en  (merge_cont_en),
    .third          (third_reg)
);
