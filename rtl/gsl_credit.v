// Credit counters both ways, the bootstrap grant and the agent ID.
`include "gsl_defs.vh"
module gsl_credit #(
    parameter COHERENT  = 0,
    parameter ING_DEPTH = 256,
    parameter MGT_DEPTH = 4,
    parameter SNP_DEPTH = 64
) (
    input  wire                       clk,
    input  wire                       rst,
    input  wire                       link_rst,
    input  wire [    `GSL_LS_W-1:0]  ls_state,
    input  wire                       cfg_root,
    input  wire [ `GSL_AGENT_W-1:0]  cfg_local_agent,
    // PEER GRANT AND CREDIT UNITS
    input  wire                       xr_grant_valid,
    input  wire [              127:0] xr_grant,
    input  wire                       lr_cu_valid,
    input  wire [  `GSL_UNIT_W-1:0]  lr_cu,
    // TRANSMIT CREDITS
    input  wire [                1:0] xt_take_req,
    input  wire [                1:0] xt_take_rsp,
    input  wire [                1:0] xt_take_dat,
    input  wire                       xt_take_mgt,
    input  wire                       xt_take_snp,
    output wire [  `GSL_CRED_W-1:0]  cr_req,
    output wire [  `GSL_CRED_W-1:0]  cr_rsp,
    output wire [  `GSL_CRED_W-1:0]  cr_dat,
    output wire [                3:0] cr_mgt,
    output wire [  `GSL_CRED_W-1:0]  cr_snp,
    // RECEIVE FREES
    input  wire [                1:0] rx_free_req,
    input  wire                       rx_free_rsp,
    input  wire                       rx_free_dat,
    input  wire                       rx_free_mgt,
    input  wire                       rx_free_snp,
    output wire [  `GSL_UNIT_W-1:0]  cr_cu,
    // BOOTSTRAP
    output wire [  `GSL_UNIT_W-1:0]  cr_grant_cred,
    output wire                       cr_grant_rx,
    output wire [ `GSL_AGENT_W-1:0]  cr_agent_id,
    output wire                       cr_proto_err
);
endmodule
