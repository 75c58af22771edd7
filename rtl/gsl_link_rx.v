// Receive half of the link layer: flit checks, sequence, acks and NAKs.
`include "gsl_defs.vh"
module gsl_link_rx (
    input  wire                      clk,
    input  wire                      rst,
    input  wire                      link_rst,
    input  wire [   `GSL_LS_W-1:0]   ls_state,
    // PCS
    input  wire                      pcs_rx_valid,
    input  wire                      pcs_rx_sof,
    input  wire [ `GSL_DATA_W-1:0]   pcs_rx_data,
    input  wire                      pcs_rx_err,
    // CONFIG
    input  wire [              15:0] cfg_nak_timer,
    input  wire [               7:0] cfg_ack_n,
    input  wire [              15:0] cfg_ack_t,
    // ACCEPTED FLITS
    output wire                      lr_flit_valid,
    output wire [`GSL_UNITS_W-1:0]   lr_flit_units,
    output wire                      lr_flit_cu,
    output wire                      lr_flit_replayed,
    // INIT FLITS
    output wire                      lr_init_valid,
    output wire                      lr_init_seen,
    output wire                      lr_init_root,
    // CREDIT UNIT
    output wire                      lr_cu_valid,
    output wire [  `GSL_UNIT_W-1:0]  lr_cu,
    // PEER ACK AND NAK
    output wire                      lr_peer_ack_valid,
    output wire [   `GSL_SEQ_W-1:0]  lr_peer_ack,
    output wire                      lr_peer_nak,
    // OWN ACK AND NAK
    output wire [   `GSL_SEQ_W-1:0]  lr_ack_seq,
    output wire                      lr_ack_due,
    output wire                      lr_nak_pend,
    input  wire                      lt_ack_sent,
    // EVENTS
    output wire                      lr_bad_flit,
    output wire                      lr_dup
);
endmodule
