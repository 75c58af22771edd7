// Assertions on gsl_link_rx, bound into every instance.
`include "gsl_defs.vh"
module gsl_link_rx_sva #(
    parameter SEQ_W = `GSL_SEQ_W
) (
    input wire             clk,
    input wire             rst,
    input wire             link_rst,
    input wire             linked,
    input wire             flit_done,
    input wire             beat0_take,
    input wire             beat0_pending,
    input wire             check_pending,
    input wire             check2_reg,
    input wire             link_fields,
    input wire             header_nak,
    input wire             accept,
    input wire             duplicate,
    input wire             discard_start,
    input wire             nak_again,
    input wire [SEQ_W-1:0] expected_reg,
    input wire [SEQ_W-1:0] flit_seq,
    input wire             lr_flit_valid,
    input wire             lr_init_valid,
    input wire             lr_cu_valid,
    input wire             lr_peer_ack_valid,
    input wire             lr_peer_nak,
    input wire [SEQ_W-1:0] lr_ack_seq,
    input wire             lr_ack_due,
    input wire             lr_nak_pend,
    input wire             lt_ack_sent,
    input wire             lr_bad_flit,
    input wire             lr_dup
);

  // IN-ORDER DELIVERY
  reg [SEQ_W-1:0] last_ack_seq;

  always @(posedge clk) begin
    last_ack_seq <= lr_ack_seq;
  end

  ack_is_last_accepted :
  assert property (@(posedge clk) disable iff (rst) lr_ack_seq + 1'b1 == expected_reg);

  delivery_in_order :
  assert property (@(posedge clk) disable iff (rst || link_rst)
      accept |=> lr_flit_valid && (lr_ack_seq == last_ack_seq + 1'b1));

  ack_moves_only_on_delivery :
  assert property (@(posedge clk) disable iff (rst || link_rst)
      !accept |=> lr_ack_seq == last_ack_seq);

  // RESULTS THREE CYCLES AFTER THE LAST BEAT
  check_two_cycles :
  assert property (@(posedge clk) disable iff (rst)
      flit_done && !link_rst ##1 !link_rst |=> check2_reg);

  result_for_every_flit :
  assert property (@(posedge clk) disable iff (rst || link_rst)
      check2_reg && linked |=> lr_bad_flit || lr_peer_ack_valid || lr_init_valid);

  one_result :
  assert property (@(posedge clk) disable iff (rst)
      lr_bad_flit |-> !lr_peer_ack_valid && !lr_init_valid && !lr_flit_valid);

  delivery_is_not_duplicate :
  assert property (@(posedge clk) disable iff (rst) lr_flit_valid |-> !lr_dup && lr_peer_ack_valid);

  // Ack and NAK of a good idle or protocol flit, three cycles after its last
  // beat, and of no other flit
  link_fields_in_time :
  assert property (@(posedge clk) disable iff (rst || link_rst)
      flit_done ##2 link_fields |=> lr_peer_ack_valid && lr_peer_nak == $past(
      header_nak
  ));

  link_fields_only_good :
  assert property (@(posedge clk) disable iff (rst || link_rst) lr_peer_ack_valid |-> $past(
      link_fields
  ));

  link_fields_together :
  assert property (@(posedge clk) disable iff (rst)
      lr_peer_nak || lr_cu_valid |-> lr_peer_ack_valid);

  // ACK AND NAK HANDSHAKE WITH GSL_LINK_TX
  nak_on_discard :
  assert property (@(posedge clk) disable iff (rst || link_rst) discard_start |=> lr_nak_pend);

  nak_cleared_when_sent :
  assert property (@(posedge clk) disable iff (rst || link_rst)
      lt_ack_sent && !discard_start && !nak_again |=> !lr_nak_pend);

  ack_due_cleared_when_sent :
  assert property (@(posedge clk) disable iff (rst || link_rst)
      lt_ack_sent && !accept && !duplicate |=> !lr_ack_due);

  ack_after_duplicate :
  assert property (@(posedge clk) disable iff (rst || link_rst) duplicate |=> lr_ack_due);

  // RESTART AFTER A LINK RESET
  // The flits passed on after a link reset are numbered from 0 again, one
  // after another, and only while linked.
  localparam [SEQ_W-1:0] SEQ_LAST = {SEQ_W{1'b1}};

  reg [SEQ_W-1:0] restart_next;  // number of the next flit since the link reset

  always @(posedge clk) begin
    if (rst || link_rst) begin
      restart_next <= {SEQ_W{1'b0}};
    end else if (accept) begin
      restart_next <= restart_next + 1'b1;
    end
  end

  restart_from_zero :
  assert property (@(posedge clk) disable iff (rst)
      link_rst |=> expected_reg == 0 && lr_ack_seq == SEQ_LAST && !lr_flit_valid);

  // No beat from before a link reset is framed or reported after it. A first
  // beat in the cycle of the reset is kept for the new link.
  wire no_result = !lr_flit_valid && !lr_init_valid && !lr_peer_ack_valid && !lr_bad_flit && !lr_dup;

  reset_clears_framing :
  assert property (@(posedge clk) disable iff (rst)
      link_rst |=> beat0_pending == $past(beat0_take) && !check_pending);

  reset_drops_results :
  assert property (@(posedge clk) disable iff (rst) link_rst |=> no_result [* 3]);

  accept_in_sequence :
  assert property (@(posedge clk) disable iff (rst || link_rst)
      accept |-> linked && flit_seq == restart_next);

endmodule

bind gsl_link_rx gsl_link_rx_sva #(
    .SEQ_W(SEQ_W)
) u_link_rx_sva (
    .clk              (clk),
    .rst              (rst),
    .link_rst         (link_rst),
    .linked           (linked),
    .flit_done        (flit_done),
    .beat0_take       (beat0_take),
    .beat0_pending    (beat0_pending_reg),
    .check_pending    (check1_reg || check2_reg || (frame_bad_reg != 2'b00)),
    .check2_reg       (check2_reg),
    .link_fields      (link_fields),
    .header_nak       (header[`GSL_FH_NAK]),
    .accept           (accept),
    .duplicate        (duplicate),
    .discard_start    (discard_start),
    .nak_again        (nak_again),
    .expected_reg     (expected_reg),
    .flit_seq         (flit_seq),
    .lr_flit_valid    (lr_flit_valid),
    .lr_init_valid    (lr_init_valid),
    .lr_cu_valid      (lr_cu_valid),
    .lr_peer_ack_valid(lr_peer_ack_valid),
    .lr_peer_nak      (lr_peer_nak),
    .lr_ack_seq       (lr_ack_seq),
    .lr_ack_due       (lr_ack_due),
    .lr_nak_pend      (lr_nak_pend),
    .lt_ack_sent      (lt_ack_sent),
    .lr_bad_flit      (lr_bad_flit),
    .lr_dup           (lr_dup)
);
