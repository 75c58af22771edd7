// Receive half of the flit packer: unit parse and per-channel ingress buffers.
`include "gsl_defs.vh"
module gsl_xfr_rx #(
    parameter COHERENT  = 0,
    parameter ING_DEPTH = 256,
    parameter MGT_DEPTH = 4
) (
    input  wire                        clk,
    input  wire                        rst,
    input  wire                        link_rst,
    input  wire [     `GSL_LS_W-1:0]  ls_state,
    // ACCEPTED FLITS
    input  wire                        lr_flit_valid,
    input  wire [ `GSL_UNITS_W-1:0]   lr_flit_units,
    input  wire                        lr_flit_cu,
    input  wire                        lr_flit_replayed,
    // REQ INGRESS
    output wire                        xr_req0_valid,
    output wire [     `GSL_RQ_W-1:0]  xr_req0,
    output wire                        xr_req1_valid,
    output wire [     `GSL_RQ_W-1:0]  xr_req1,
    input  wire [                 1:0] ex_req_pop,
    // DAT INGRESS
    input  wire                        ex_dat_req,
    input  wire [                 7:0] ex_dat_row,
    output wire                        xr_dat_valid,
    output wire [   `GSL_ROW_W-1:0]   xr_dat_data,
    output wire [`GSL_ROW_STRB_W-1:0] xr_dat_strb,
    input  wire                        ex_dat_free,
    // RSP INGRESS
    output wire                        xr_rsp_valid,
    output wire [     `GSL_RS_W-1:0]  xr_rsp,
    input  wire                        cp_rsp_pop,
    output wire                        xr_rbuf_we,
    output wire [    `GSL_TAG_W-1:0]  xr_rbuf_tag,
    output wire [   `GSL_ROW_W-1:0]   xr_rbuf_data,
    // MGT INGRESS
    output wire                        xr_mgt_valid,
    output wire [   `GSL_UNIT_W-1:0]  xr_mgt_hdr,
    output wire [               191:0] xr_mgt_pay,
    output wire                        xr_mgt_replayed,
    input  wire                        mg_mgt_pop,
    // GRANT
    output wire                        xr_grant_valid,
    output wire [               127:0] xr_grant,
    // CREDIT FREES
    output wire [                 1:0] xr_free_req,
    output wire                        xr_free_rsp,
    output wire                        xr_free_dat,
    output wire                        xr_free_mgt,
    output wire                        xr_free_snp,
    // STATUS
    output wire                        xr_empty,
    output wire                        xr_proto_err
);
endmodule
