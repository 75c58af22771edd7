// Two link layers whose PCS, packer and credit ports are driven by the testbench.
`include "gsl_defs.vh"
module tb_link #(
    parameter REPLAY_DEPTH = 32
) (
    input wire clk,
    input wire rst,
    input wire [36:0] a_drive,
    output wire [59:0] a_status,
    input wire [`GSL_UNITS_W-1:0] a_xt_flit_units,
    input wire [`GSL_UNIT_W-1:0] a_cr_cu,
    input wire [`GSL_DATA_W-1:0] a_pcs_rx_data,
    output wire [`GSL_DATA_W-1:0] a_pcs_tx_data,
    output wire [`GSL_UNITS_W-1:0] a_lr_flit_units,
    output wire [`GSL_UNIT_W-1:0] a_lr_cu,
    input wire [36:0] b_drive,
    output wire [59:0] b_status,
    input wire [`GSL_UNITS_W-1:0] b_xt_flit_units,
    input wire [`GSL_UNIT_W-1:0] b_cr_cu,
    input wire [`GSL_DATA_W-1:0] b_pcs_rx_data,
    output wire [`GSL_DATA_W-1:0] b_pcs_tx_data,
    output wire [`GSL_UNITS_W-1:0] b_lr_flit_units,
    output wire [`GSL_UNIT_W-1:0] b_lr_cu,
    input wire [15:0] cfg_replay_timer,
    input wire [3:0] cfg_retry_limit,
    input wire [15:0] cfg_nak_timer,
    input wire [7:0] cfg_ack_n,
    input wire [15:0] cfg_ack_t
);

  // SIDE A
  wire a_link_rst;
  wire [`GSL_LS_W-1:0] a_ls_state;
  wire a_mg_init_seen;
  wire a_cfg_root;
  wire a_xt_flit_valid;
  wire [`GSL_SEQ_W-1:0] a_xt_flit_seq;
  wire a_xt_flit_cu;
  wire [13:0] a_xt_busy_ahead;
  wire a_pcs_rx_valid;
  wire a_pcs_rx_sof;
  wire a_pcs_rx_err;
  wire a_lt_stop;
  wire [`GSL_SEQ_W-1:0] a_lt_acked_seq;
  wire a_lt_gap_req;
  wire a_pcs_tx_valid;
  wire a_pcs_tx_sof;
  wire a_lt_init_sent;
  wire a_lt_flit_sent;
  wire a_lt_nak_sent;
  wire a_lt_replay_start;
  wire a_lt_retry_limit;
  wire a_lt_ack_sent;
  wire a_lr_flit_valid;
  wire a_lr_flit_cu;
  wire a_lr_flit_replayed;
  wire a_lr_init_valid;
  wire a_lr_init_seen;
  wire a_lr_init_root;
  wire a_lr_cu_valid;
  wire a_lr_peer_ack_valid;
  wire [`GSL_SEQ_W-1:0] a_lr_peer_ack;
  wire a_lr_peer_nak;
  wire [`GSL_SEQ_W-1:0] a_lr_ack_seq;
  wire a_lr_ack_due;
  wire a_lr_nak_pend;
  wire a_lr_bad_flit;
  wire a_lr_dup;

  assign a_xt_flit_valid = a_drive[0];
  assign a_xt_flit_cu = a_drive[1];
  assign a_xt_flit_seq = a_drive[13:2];
  assign a_xt_busy_ahead = a_drive[27:14];
  assign a_pcs_rx_valid = a_drive[28];
  assign a_pcs_rx_sof = a_drive[29];
  assign a_pcs_rx_err = a_drive[30];
  assign a_link_rst = a_drive[31];
  assign a_ls_state = a_drive[34:32];
  assign a_mg_init_seen = a_drive[35];
  assign a_cfg_root = a_drive[36];

  assign a_status = {
    a_lr_ack_seq,
    a_lr_peer_ack,
    a_lt_acked_seq,
    1'b0,
    a_lr_dup,
    a_lr_bad_flit,
    a_lr_nak_pend,
    a_lr_ack_due,
    a_lr_peer_nak,
    a_lr_peer_ack_valid,
    a_lr_cu_valid,
    a_lr_init_root,
    a_lr_init_seen,
    a_lr_init_valid,
    a_lr_flit_replayed,
    a_lr_flit_cu,
    a_lr_flit_valid,
    a_lt_retry_limit,
    a_lt_replay_start,
    a_lt_nak_sent,
    a_lt_flit_sent,
    a_lt_init_sent,
    a_lt_ack_sent,
    a_lt_gap_req,
    a_lt_stop,
    a_pcs_tx_sof,
    a_pcs_tx_valid
  };

  gsl_link_tx #(
      .REPLAY_DEPTH(REPLAY_DEPTH)
  ) u_a_tx (
      .clk(clk),
      .rst(rst),
      .link_rst(a_link_rst),
      .ls_state(a_ls_state),
      .mg_init_seen(a_mg_init_seen),
      .mg_init_echo(1'b0),
      .cfg_root(a_cfg_root),
      .xt_flit_valid(a_xt_flit_valid),
      .xt_flit_seq(a_xt_flit_seq),
      .xt_flit_cu(a_xt_flit_cu),
      .xt_flit_units(a_xt_flit_units),
      .xt_busy_ahead(a_xt_busy_ahead),
      .lt_stop(a_lt_stop),
      .lt_acked_seq(a_lt_acked_seq),
      .lt_gap_req(a_lt_gap_req),
      .lr_ack_seq(a_lr_ack_seq),
      .lr_ack_due(a_lr_ack_due),
      .lr_nak_pend(a_lr_nak_pend),
      .lt_ack_sent(a_lt_ack_sent),
      .lr_peer_ack_valid(a_lr_peer_ack_valid),
      .lr_peer_ack(a_lr_peer_ack),
      .lr_peer_nak(a_lr_peer_nak),
      .cr_cu(a_cr_cu),
      .cfg_replay_timer(cfg_replay_timer),
      .cfg_retry_limit(cfg_retry_limit),
      .pcs_tx_valid(a_pcs_tx_valid),
      .pcs_tx_sof(a_pcs_tx_sof),
      .pcs_tx_data(a_pcs_tx_data),
      .lt_init_sent(a_lt_init_sent),
      .lt_flit_sent(a_lt_flit_sent),
      .lt_nak_sent(a_lt_nak_sent),
      .lt_replay_start(a_lt_replay_start),
      .lt_retry_limit(a_lt_retry_limit)
  );

  gsl_link_rx u_a_rx (
      .clk(clk),
      .rst(rst),
      .link_rst(a_link_rst),
      .ls_state(a_ls_state),
      .pcs_rx_valid(a_pcs_rx_valid),
      .pcs_rx_sof(a_pcs_rx_sof),
      .pcs_rx_data(a_pcs_rx_data),
      .pcs_rx_err(a_pcs_rx_err),
      .cfg_nak_timer(cfg_nak_timer),
      .cfg_ack_n(cfg_ack_n),
      .cfg_ack_t(cfg_ack_t),
      .lr_flit_valid(a_lr_flit_valid),
      .lr_flit_units(a_lr_flit_units),
      .lr_flit_cu(a_lr_flit_cu),
      .lr_flit_replayed(a_lr_flit_replayed),
      .lr_init_valid(a_lr_init_valid),
      .lr_init_seen(a_lr_init_seen),
      .lr_init_root(a_lr_init_root),
      .lr_cu_valid(a_lr_cu_valid),
      .lr_cu(a_lr_cu),
      .lr_peer_ack_valid(a_lr_peer_ack_valid),
      .lr_peer_ack(a_lr_peer_ack),
      .lr_peer_nak(a_lr_peer_nak),
      .lr_ack_seq(a_lr_ack_seq),
      .lr_ack_due(a_lr_ack_due),
      .lr_nak_pend(a_lr_nak_pend),
      .lt_ack_sent(a_lt_ack_sent),
      .lr_bad_flit(a_lr_bad_flit),
      .lr_dup(a_lr_dup)
  );

  // SIDE B
  wire b_link_rst;
  wire [`GSL_LS_W-1:0] b_ls_state;
  wire b_mg_init_seen;
  wire b_cfg_root;
  wire b_xt_flit_valid;
  wire [`GSL_SEQ_W-1:0] b_xt_flit_seq;
  wire b_xt_flit_cu;
  wire [13:0] b_xt_busy_ahead;
  wire b_pcs_rx_valid;
  wire b_pcs_rx_sof;
  wire b_pcs_rx_err;
  wire b_lt_stop;
  wire [`GSL_SEQ_W-1:0] b_lt_acked_seq;
  wire b_lt_gap_req;
  wire b_pcs_tx_valid;
  wire b_pcs_tx_sof;
  wire b_lt_init_sent;
  wire b_lt_flit_sent;
  wire b_lt_nak_sent;
  wire b_lt_replay_start;
  wire b_lt_retry_limit;
  wire b_lt_ack_sent;
  wire b_lr_flit_valid;
  wire b_lr_flit_cu;
  wire b_lr_flit_replayed;
  wire b_lr_init_valid;
  wire b_lr_init_seen;
  wire b_lr_init_root;
  wire b_lr_cu_valid;
  wire b_lr_peer_ack_valid;
  wire [`GSL_SEQ_W-1:0] b_lr_peer_ack;
  wire b_lr_peer_nak;
  wire [`GSL_SEQ_W-1:0] b_lr_ack_seq;
  wire b_lr_ack_due;
  wire b_lr_nak_pend;
  wire b_lr_bad_flit;
  wire b_lr_dup;

  assign b_xt_flit_valid = b_drive[0];
  assign b_xt_flit_cu = b_drive[1];
  assign b_xt_flit_seq = b_drive[13:2];
  assign b_xt_busy_ahead = b_drive[27:14];
  assign b_pcs_rx_valid = b_drive[28];
  assign b_pcs_rx_sof = b_drive[29];
  assign b_pcs_rx_err = b_drive[30];
  assign b_link_rst = b_drive[31];
  assign b_ls_state = b_drive[34:32];
  assign b_mg_init_seen = b_drive[35];
  assign b_cfg_root = b_drive[36];

  assign b_status = {
    b_lr_ack_seq,
    b_lr_peer_ack,
    b_lt_acked_seq,
    1'b0,
    b_lr_dup,
    b_lr_bad_flit,
    b_lr_nak_pend,
    b_lr_ack_due,
    b_lr_peer_nak,
    b_lr_peer_ack_valid,
    b_lr_cu_valid,
    b_lr_init_root,
    b_lr_init_seen,
    b_lr_init_valid,
    b_lr_flit_replayed,
    b_lr_flit_cu,
    b_lr_flit_valid,
    b_lt_retry_limit,
    b_lt_replay_start,
    b_lt_nak_sent,
    b_lt_flit_sent,
    b_lt_init_sent,
    b_lt_ack_sent,
    b_lt_gap_req,
    b_lt_stop,
    b_pcs_tx_sof,
    b_pcs_tx_valid
  };

  gsl_link_tx #(
      .REPLAY_DEPTH(REPLAY_DEPTH)
  ) u_b_tx (
      .clk(clk),
      .rst(rst),
      .link_rst(b_link_rst),
      .ls_state(b_ls_state),
      .mg_init_seen(b_mg_init_seen),
      .mg_init_echo(1'b0),
      .cfg_root(b_cfg_root),
      .xt_flit_valid(b_xt_flit_valid),
      .xt_flit_seq(b_xt_flit_seq),
      .xt_flit_cu(b_xt_flit_cu),
      .xt_flit_units(b_xt_flit_units),
      .xt_busy_ahead(b_xt_busy_ahead),
      .lt_stop(b_lt_stop),
      .lt_acked_seq(b_lt_acked_seq),
      .lt_gap_req(b_lt_gap_req),
      .lr_ack_seq(b_lr_ack_seq),
      .lr_ack_due(b_lr_ack_due),
      .lr_nak_pend(b_lr_nak_pend),
      .lt_ack_sent(b_lt_ack_sent),
      .lr_peer_ack_valid(b_lr_peer_ack_valid),
      .lr_peer_ack(b_lr_peer_ack),
      .lr_peer_nak(b_lr_peer_nak),
      .cr_cu(b_cr_cu),
      .cfg_replay_timer(cfg_replay_timer),
      .cfg_retry_limit(cfg_retry_limit),
      .pcs_tx_valid(b_pcs_tx_valid),
      .pcs_tx_sof(b_pcs_tx_sof),
      .pcs_tx_data(b_pcs_tx_data),
      .lt_init_sent(b_lt_init_sent),
      .lt_flit_sent(b_lt_flit_sent),
      .lt_nak_sent(b_lt_nak_sent),
      .lt_replay_start(b_lt_replay_start),
      .lt_retry_limit(b_lt_retry_limit)
  );

  gsl_link_rx u_b_rx (
      .clk(clk),
      .rst(rst),
      .link_rst(b_link_rst),
      .ls_state(b_ls_state),
      .pcs_rx_valid(b_pcs_rx_valid),
      .pcs_rx_sof(b_pcs_rx_sof),
      .pcs_rx_data(b_pcs_rx_data),
      .pcs_rx_err(b_pcs_rx_err),
      .cfg_nak_timer(cfg_nak_timer),
      .cfg_ack_n(cfg_ack_n),
      .cfg_ack_t(cfg_ack_t),
      .lr_flit_valid(b_lr_flit_valid),
      .lr_flit_units(b_lr_flit_units),
      .lr_flit_cu(b_lr_flit_cu),
      .lr_flit_replayed(b_lr_flit_replayed),
      .lr_init_valid(b_lr_init_valid),
      .lr_init_seen(b_lr_init_seen),
      .lr_init_root(b_lr_init_root),
      .lr_cu_valid(b_lr_cu_valid),
      .lr_cu(b_lr_cu),
      .lr_peer_ack_valid(b_lr_peer_ack_valid),
      .lr_peer_ack(b_lr_peer_ack),
      .lr_peer_nak(b_lr_peer_nak),
      .lr_ack_seq(b_lr_ack_seq),
      .lr_ack_due(b_lr_ack_due),
      .lr_nak_pend(b_lr_nak_pend),
      .lt_ack_sent(b_lt_ack_sent),
      .lr_bad_flit(b_lr_bad_flit),
      .lr_dup(b_lr_dup)
  );

endmodule
