// Transmit half of the link layer: sequence numbers, replay buffer, CRC.
`include "gsl_defs.vh"
module gsl_link_tx #(
    parameter REPLAY_DEPTH = 256
) (
    input  wire                      clk,
    input  wire                      rst,
    input  wire                      link_rst,
    input  wire [   `GSL_LS_W-1:0]   ls_state,
    input  wire                      mg_init_seen,
    input  wire                      cfg_root,
    // PROTOCOL FLITS FROM THE PACKER
    input  wire                      xt_flit_valid,
    input  wire [   `GSL_SEQ_W-1:0]  xt_flit_seq,
    input  wire                      xt_flit_cu,
    input  wire [`GSL_UNITS_W-1:0]   xt_flit_units,
    input  wire [              13:0] xt_busy_ahead,
    output wire                      lt_stop,
    output wire [   `GSL_SEQ_W-1:0]  lt_acked_seq,
    output wire                      lt_gap_req,
    // LINK FIELDS
    input  wire [   `GSL_SEQ_W-1:0]  lr_ack_seq,
    input  wire                      lr_ack_due,
    input  wire                      lr_nak_pend,
    output wire                      lt_ack_sent,
    input  wire                      lr_peer_ack_valid,
    input  wire [   `GSL_SEQ_W-1:0]  lr_peer_ack,
    input  wire                      lr_peer_nak,
    input  wire [  `GSL_UNIT_W-1:0]  cr_cu,
    // CONFIG
    input  wire [              15:0] cfg_replay_timer,
    input  wire [               3:0] cfg_retry_limit,
    // PCS
    output wire                      pcs_tx_valid,
    output wire                      pcs_tx_sof,
    output wire [ `GSL_DATA_W-1:0]   pcs_tx_data,
    // EVENTS
    output wire                      lt_init_sent,
    output wire                      lt_flit_sent,
    output wire                      lt_nak_sent,
    output wire                      lt_replay_start,
    output wire                      lt_retry_limit
);
endmodule
