// Cover points of the replay path.
`include "gsl_defs.vh"
module gsl_link_tx_cov (
    input logic                  clk,
    input logic                  rst,
    input logic                  link_rst,
    input logic                  launch_replay,
    input logic                  start_flits,
    input logic [`GSL_SEQ_W-1:0] replay_seq,
    input logic                  replay_index_zero,
    input logic                  replay_run_reg,
    input logic                  lr_peer_nak,
    input logic                  nak_unsent
);

  // A read after the first one of a replay
  wire replay_next = launch_replay && !start_flits;

  // WRAPS INSIDE A REPLAY
  c_seq_wrap_in_replay :
  cover property (@(posedge clk) disable iff (rst || link_rst) replay_next && replay_seq == '0);

  c_buffer_wrap_in_replay :
  cover property (@(posedge clk) disable iff (rst || link_rst) replay_next && replay_index_zero);

  // NAK WHILE REPLAYING
  c_nak_during_replay :
  cover property (@(posedge clk) disable iff (rst || link_rst) lr_peer_nak && replay_run_reg);

  // NAK IGNORED BEFORE A FIRST BEAT
  c_nak_before_first_beat :
  cover property (@(posedge clk) disable iff (rst || link_rst) lr_peer_nak && nak_unsent);

endmodule

// Checkers with cover properties take no parameters, so that their names in
// the coverage data do not depend on the build.
bind gsl_link_tx gsl_link_tx_cov u_link_tx_cov (
    .clk              (clk),
    .rst              (rst),
    .link_rst         (link_rst),
    .launch_replay    (launch_replay),
    .start_flits      (start_flits),
    .replay_seq       (replay_seq),
    .replay_index_zero(replay_seq[INDEX_W-1:0] == {INDEX_W{1'b0}}),
    .replay_run_reg   (replay_run_reg),
    .lr_peer_nak      (lr_peer_nak),
    .nak_unsent       ((sent_acked || sent_acking) && !acked_all)
);
