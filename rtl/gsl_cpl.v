// Completion tracker: tag state, read buffer, per-ID order, timeout and flush.
`include "gsl_defs.vh"
module gsl_cpl #(
    parameter TAGS = 512
) (
    input  wire                        clk,
    input  wire                        rst,
    input  wire                        link_rst,
    input  wire [                31:0] cfg_tag_timeout,
    input  wire [                 9:0] cfg_quar_thresh,
    input  wire [                15:0] cfg_reset_quar,
    // ENTRIES
    output wire                        cp_wtag_valid,
    output wire [    `GSL_ENT_W-1:0]  cp_wtag,
    output wire                        cp_rtag_valid,
    output wire [    `GSL_ENT_W-1:0]  cp_rtag,
    output wire                        cp_wloc_valid,
    output wire [    `GSL_ENT_W-1:0]  cp_wloc,
    output wire                        cp_rloc_valid,
    output wire [    `GSL_ENT_W-1:0]  cp_rloc,
    // WRITE PIECES
    input  wire                        at_wpc_valid,
    input  wire                        at_wpc_local,
    input  wire [                 1:0] at_wpc_status,
    input  wire [     `GSL_ID_W-1:0]  at_wpc_id,
    input  wire                        at_wpc_last,
    input  wire                        at_wpc_atomic_r,
    input  wire [                 7:0] at_wpc_addr,
    input  wire [                 2:0] at_wpc_size,
    // READ PIECES
    input  wire                        at_rpc_valid,
    input  wire                        at_rpc_local,
    input  wire [                 1:0] at_rpc_status,
    input  wire [     `GSL_ID_W-1:0]  at_rpc_id,
    input  wire                        at_rpc_last,
    input  wire [                 7:0] at_rpc_addr,
    input  wire [                 2:0] at_rpc_size,
    input  wire [                 8:0] at_rpc_beats,
    // COMPLETIONS
    input  wire                        xr_rsp_valid,
    input  wire [     `GSL_RS_W-1:0]  xr_rsp,
    output wire                        cp_rsp_pop,
    input  wire                        xr_rbuf_we,
    input  wire [    `GSL_TAG_W-1:0]  xr_rbuf_tag,
    input  wire [   `GSL_ROW_W-1:0]   xr_rbuf_data,
    // AXI SLAVE, WRITE RESPONSE
    output wire [     `GSL_ID_W-1:0]  s_axi_bid,
    output wire [                 1:0] s_axi_bresp,
    output wire                        s_axi_bvalid,
    input  wire                        s_axi_bready,
    // AXI SLAVE, READ DATA
    output wire [     `GSL_ID_W-1:0]  s_axi_rid,
    output wire [   `GSL_DATA_W-1:0]  s_axi_rdata,
    output wire [                 1:0] s_axi_rresp,
    output wire                        s_axi_rlast,
    output wire                        s_axi_rvalid,
    input  wire                        s_axi_rready,
    // STATUS AND EVENTS
    output wire                        cp_outstanding,
    output wire [                 9:0] cp_quar_count,
    output wire                        cp_quar_limit,
    output wire                        cp_timeout,
    output wire                        cp_late_rsp,
    output wire                        cp_unexp_cpl
);
endmodule
