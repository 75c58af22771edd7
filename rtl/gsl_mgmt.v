// Link state machine, capability exchange, reset-prepare and MGT messages.
`include "gsl_defs.vh"
module gsl_mgmt #(
    parameter COHERENT     = 0,
    parameter TAGS         = 512,
    parameter REPLAY_DEPTH = 256
) (
    input  wire                        clk,
    input  wire                        rst,
    // CONFIG
    input  wire                        cfg_link_en,
    input  wire                        cfg_root,
    input  wire                        cfg_link_reset,
    input  wire                        cfg_rstprep,
    input  wire [  `GSL_AGENT_W-1:0]  cfg_peer_agent,
    input  wire [                15:0] cfg_resp_lifetime,
    input  wire                        pcs_link_up,
    // LINK STATE
    output wire                        link_rst,
    output wire [     `GSL_LS_W-1:0]  ls_state,
    output wire                        mg_init_seen,
    input  wire                        lr_init_valid,
    input  wire                        lr_init_seen,
    input  wire                        lr_init_root,
    input  wire                        lt_init_sent,
    // LINK RESET CAUSES
    input  wire                        lt_retry_limit,
    input  wire                        xr_proto_err,
    input  wire                        cr_proto_err,
    input  wire                        cp_quar_limit,
    // BOOTSTRAP
    input  wire                        xr_grant_valid,
    input  wire [               127:0] xr_grant,
    input  wire                        cr_grant_rx,
    input  wire [   `GSL_UNIT_W-1:0]  cr_grant_cred,
    input  wire [  `GSL_AGENT_W-1:0]  cr_agent_id,
    input  wire                        xr_empty,
    input  wire                        ex_drained,
    input  wire                        cp_outstanding,
    // MGT INGRESS
    input  wire                        xr_mgt_valid,
    input  wire [   `GSL_UNIT_W-1:0]  xr_mgt_hdr,
    input  wire [               191:0] xr_mgt_pay,
    input  wire                        xr_mgt_replayed,
    output wire                        mg_mgt_pop,
    // RESERVATION, MGT
    output wire                        mgt_res_valid,
    output wire [               127:0] mgt_res_hdr,
    output wire [                 1:0] mgt_res_hdr_units,
    output wire [               191:0] mgt_res_inl,
    output wire [                 1:0] mgt_res_inl_units,
    output wire                        mgt_res_row_en,
    output wire                        mgt_res_row_be,
    output wire [                 7:0] mgt_res_row,
    output wire [      `GSL_CH_W-1:0] mgt_res_chan,
    output wire [      `GSL_MC_W-1:0] mgt_res_class,
    input  wire                        mgt_res_grant,
    output wire                        mgt_res_stamp,
    // TIMEBASE MESSAGES
    input  wire                        tm_req_valid,
    input  wire [   `GSL_UNIT_W-1:0]  tm_req_hdr,
    input  wire [               191:0] tm_req_inl,
    input  wire [                 1:0] tm_req_inl_units,
    output wire                        mg_tm_grant,
    output wire                        mg_tsync_valid,
    output wire [   `GSL_UNIT_W-1:0]  mg_tsync_hdr,
    output wire [               191:0] mg_tsync_pay,
    // STATUS AND EVENTS
    output wire [   `GSL_UNIT_W-1:0]  mg_peer_cap0,
    output wire [   `GSL_UNIT_W-1:0]  mg_peer_cap1,
    output wire                        mg_rstprep_rx,
    output wire                        mg_err_peer_reset,
    output wire                        mg_err_link_down,
    output wire                        mg_err_protocol,
    output wire                        mg_err_retry,
    output wire                        mg_err_quar,
    output wire                        mg_mgt_poison,
    output wire                        mg_mgt_unknown
);
endmodule
