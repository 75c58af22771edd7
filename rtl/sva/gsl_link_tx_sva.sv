// Assertions on gsl_link_tx, bound into every instance.
`include "gsl_defs.vh"
module gsl_link_tx_sva #(
    parameter REPLAY_DEPTH = 256
) (
    input wire        clk,
    input wire        rst,
    input wire        link_rst,
    input wire        pcs_tx_valid,
    input wire        pcs_tx_sof,
    input wire        pcs_tx_replayed,
    input wire        xt_flit_valid,
    input wire [11:0] xt_flit_seq,
    input wire        xt_flit_cu,
    input wire [ 1:0] busy_at_launch,
    input wire        lt_stop,
    input wire        lt_replay_start,
    input wire        lt_retry_limit,
    input wire        launch,
    input wire        launch_new,
    input wire        launch_replay,
    input wire        trigger,
    input wire        start_now,
    input wire        start_flits,
    input wire [11:0] acked_reg,
    input wire [11:0] newest_reg,
    input wire [13:0] gap_age_reg
);

  localparam START_LEAD = `GSL_T_REPLAY - `GSL_LAT_LRX - `GSL_LAT_LTX;
  localparam GAP_LIMIT = 2 * `GSL_GAP_SLOTS;

  wire [11:0] window = xt_flit_seq - acked_reg;

  // PCS BEATS
  beat1_follows :
  assert property (@(posedge clk) disable iff (rst)
      pcs_tx_valid && pcs_tx_sof |=> pcs_tx_valid && !pcs_tx_sof);

  beat1_after_beat0 :
  assert property (@(posedge clk) disable iff (rst)
      !(pcs_tx_valid && pcs_tx_sof) |=> !(pcs_tx_valid && !pcs_tx_sof));

  launch_spacing :
  assert property (@(posedge clk) disable iff (rst) launch |=> !launch);

  own_flit_in_free_slot :
  assert property (@(posedge clk) disable iff (rst)
      launch && !launch_new |-> busy_at_launch == 2'b00);

  // PACKER HANDOFF
  handoff_in_sequence :
  assert property (@(posedge clk) disable iff (rst || link_rst)
      xt_flit_valid |-> xt_flit_seq == newest_reg + 12'd1);

  handoff_credit_unit :
  assert property (@(posedge clk) disable iff (rst)
      xt_flit_valid |-> xt_flit_cu == (xt_flit_seq[2:0] == 3'd0));

  handoff_not_on_replay :
  assert property (@(posedge clk) disable iff (rst) xt_flit_valid |-> !launch_replay && !start_now);

  // No unacknowledged entry is overwritten: the new flit is within the window.
  replay_window :
  assert property (@(posedge clk) disable iff (rst || link_rst)
      xt_flit_valid |-> window != 12'd0 && window <= REPLAY_DEPTH);

  // REPLAY
  stop_until_start :
  assert property (@(posedge clk) disable iff (rst || link_rst)
      trigger |-> lt_stop ##1 lt_stop [* START_LEAD]);

  start_after_trigger :
  assert property (@(posedge clk) disable iff (rst || link_rst) trigger |-> ##START_LEAD start_now);

  replayed_beat_on_time :
  assert property (@(posedge clk) disable iff (rst || link_rst)
      start_flits |-> ##`GSL_LAT_LTX pcs_tx_valid && pcs_tx_sof && pcs_tx_replayed);

  retry_limit_on_replay :
  assert property (@(posedge clk) disable iff (rst) lt_retry_limit |-> lt_replay_start);

  // GAPS
  gap_in_time :
  assert property (@(posedge clk) disable iff (rst) gap_age_reg < GAP_LIMIT - 2);

endmodule

bind gsl_link_tx gsl_link_tx_sva #(
    .REPLAY_DEPTH(REPLAY_DEPTH)
) u_link_tx_sva (
    .clk            (clk),
    .rst            (rst),
    .link_rst       (link_rst),
    .pcs_tx_valid   (pcs_tx_valid),
    .pcs_tx_sof     (pcs_tx_sof),
    .pcs_tx_replayed(pcs_tx_data[3]),
    .xt_flit_valid  (xt_flit_valid),
    .xt_flit_seq    (xt_flit_seq),
    .xt_flit_cu     (xt_flit_cu),
    .busy_at_launch (xt_busy_ahead[5:4]),
    .lt_stop        (lt_stop),
    .lt_replay_start(lt_replay_start),
    .lt_retry_limit (lt_retry_limit),
    .launch         (launch),
    .launch_new     (launch_new),
    .launch_replay  (launch_replay),
    .trigger        (trigger),
    .start_now      (start_now),
    .start_flits    (start_flits),
    .acked_reg      (acked_reg),
    .newest_reg     (newest_reg),
    .gap_age_reg    (gap_age_reg)
);
