// Assertions on the AXI slave, the reservations and the entries of gsl_axi_tx.
`include "gsl_defs.vh"
module gsl_axi_tx_sva (
    input wire                   clk,
    input wire                   rst,
    input wire                   link_rst,
    input wire [  `GSL_LS_W-1:0] ls_state,
    input wire [  `GSL_ID_W-1:0] s_axi_awid,
    input wire [`GSL_ADDR_W-1:0] s_axi_awaddr,
    input wire [            7:0] s_axi_awlen,
    input wire [            2:0] s_axi_awsize,
    input wire [            1:0] s_axi_awburst,
    input wire                   s_axi_awuser,
    input wire [            5:0] s_axi_awatop,
    input wire                   s_axi_awvalid,
    input wire                   s_axi_awready,
    input wire [`GSL_DATA_W-1:0] s_axi_wdata,
    input wire [`GSL_STRB_W-1:0] s_axi_wstrb,
    input wire                   s_axi_wlast,
    input wire                   s_axi_wvalid,
    input wire                   s_axi_wready,
    input wire [  `GSL_ID_W-1:0] s_axi_arid,
    input wire [`GSL_ADDR_W-1:0] s_axi_araddr,
    input wire [            7:0] s_axi_arlen,
    input wire [            2:0] s_axi_arsize,
    input wire [            1:0] s_axi_arburst,
    input wire                   s_axi_aruser,
    input wire                   s_axi_arvalid,
    input wire                   s_axi_arready,
    input wire                   wr_res_valid,
    input wire [ `GSL_TAG_W-1:0] wr_res_tag,
    input wire                   wr_res_row_en,
    input wire                   wr_res_grant,
    input wire                   rd_res_valid,
    input wire [ `GSL_TAG_W-1:0] rd_res_tag,
    input wire                   rd_res_grant,
    input wire                   xt_wrow_req,
    input wire                   at_wrow_valid,
    input wire                   cp_wtag_valid,
    input wire [ `GSL_TAG_W-1:0] cp_wtag,
    input wire                   cp_rtag_valid,
    input wire [ `GSL_TAG_W-1:0] cp_rtag,
    input wire                   cp_wloc_valid,
    input wire                   cp_rloc_valid,
    input wire                   at_wpc_valid,
    input wire                   at_wpc_local,
    input wire                   at_rpc_valid,
    input wire                   at_rpc_local,
    input wire                   piece_last,
    input wire                   row_ready,
    input wire                   row_full,
    input wire [`GSL_ROW_STRB_W-1:0] row_merged,
    input wire                   row_pending,
    input wire                   row_fetch,
    input wire                   row_lockout
);

  wire aw_hold = s_axi_awvalid && !s_axi_awready;
  wire w_hold = s_axi_wvalid && !s_axi_wready;
  wire ar_hold = s_axi_arvalid && !s_axi_arready;
  wire w_take = s_axi_wvalid && s_axi_wready;
  wire wr_take = wr_res_valid && wr_res_grant;
  wire rd_take = rd_res_valid && rd_res_grant;
  wire row_take = wr_take && wr_res_row_en;
  wire ar_take = s_axi_arvalid && s_axi_arready;
  wire any_offer = wr_res_valid || rd_res_valid;
  wire any_piece = at_wpc_valid || at_rpc_valid;

  // AXI HANDSHAKE STABILITY
  a_aw_stable :
  assert property (@(posedge clk) disable iff (rst) aw_hold |=> s_axi_awvalid && $stable(
      {s_axi_awid, s_axi_awaddr, s_axi_awlen, s_axi_awsize, s_axi_awburst}
  ) && $stable(
      {s_axi_awuser, s_axi_awatop}
  ));
  a_w_stable :
  assert property (@(posedge clk) disable iff (rst) w_hold |=> s_axi_wvalid && $stable(
      {s_axi_wdata, s_axi_wstrb, s_axi_wlast}
  ));
  a_ar_stable :
  assert property (@(posedge clk) disable iff (rst) ar_hold |=> s_axi_arvalid && $stable(
      {s_axi_arid, s_axi_araddr, s_axi_arlen, s_axi_arsize, s_axi_arburst, s_axi_aruser}
  ));

  // READY DURING RESETS
  a_rst_ready :
  assert property (@(posedge clk) rst |-> !s_axi_awready && !s_axi_wready && !s_axi_arready);
  a_link_rst_ready :
  assert property (@(posedge clk) link_rst |-> !s_axi_awready && !s_axi_arready);
  a_link_rst_piece :
  assert property (@(posedge clk) link_rst |-> !any_piece && !any_offer);

  // ONE RESERVATION PER PIECE
  a_wr_grant_is_handshake :
  assert property (@(posedge clk) disable iff (rst) wr_take |->
      w_take && piece_last && at_wpc_valid && !at_wpc_local);
  a_w_piece_registered :
  assert property (@(posedge clk) disable iff (rst) w_take && piece_last |-> at_wpc_valid);
  a_w_piece_at_last :
  assert property (@(posedge clk) disable iff (rst) at_wpc_valid |-> w_take && piece_last);
  a_w_remote_granted :
  assert property (@(posedge clk) disable iff (rst) at_wpc_valid && !at_wpc_local |-> wr_take);
  a_rd_grant_registered :
  assert property (@(posedge clk) disable iff (rst) rd_take |-> at_rpc_valid && !at_rpc_local);
  a_ar_registered :
  assert property (@(posedge clk) disable iff (rst) ar_take |-> at_rpc_valid);
  a_r_remote_granted :
  assert property (@(posedge clk) disable iff (rst) at_rpc_valid && !at_rpc_local |-> rd_take);
  a_offer_active :
  assert property (@(posedge clk) any_offer |-> ls_state == `GSL_LS_ACTIVE);

  // TAGS TAKEN ONLY WHEN OFFERED
  a_wtag :
  assert property (@(posedge clk) disable iff (rst) wr_res_valid |->
      cp_wtag_valid && wr_res_tag == cp_wtag);
  a_rtag :
  assert property (@(posedge clk) disable iff (rst) rd_res_valid |->
      cp_rtag_valid && rd_res_tag == cp_rtag);
  a_wloc :
  assert property (@(posedge clk) disable iff (rst) at_wpc_valid && at_wpc_local |-> cp_wloc_valid);
  a_rloc :
  assert property (@(posedge clk) disable iff (rst) at_rpc_valid && at_rpc_local |-> cp_rloc_valid);

  // STAGING ROWS
  a_row_free :
  assert property (@(posedge clk) disable iff (rst) wr_res_valid && wr_res_row_en |-> row_ready);
  a_row_spacing :
  assert property (@(posedge clk) disable iff (rst) row_take |=> !row_take);
  a_fetch_spacing :
  assert property (@(posedge clk) disable iff (rst) xt_wrow_req |=> !xt_wrow_req);
  a_row_full :
  assert property (@(posedge clk) disable iff (rst) row_full == &row_merged);
  a_fetch_answer :
  assert property (@(posedge clk) disable iff (rst || link_rst) xt_wrow_req |-> ##2 at_wrow_valid);

  // A staged row write waits at most for the one fetch in the cycle after its
  // grant. Proved with gsl_xfr_tx in dv/formal/axi_tx.
  a_row_write_late :
  assert property (@(posedge clk) disable iff (rst) !(row_pending && row_fetch && !row_lockout));

endmodule

bind gsl_axi_tx gsl_axi_tx_sva u_sva (
    .clk          (clk),
    .rst          (rst),
    .link_rst     (link_rst),
    .ls_state     (ls_state),
    .s_axi_awid   (s_axi_awid),
    .s_axi_awaddr (s_axi_awaddr),
    .s_axi_awlen  (s_axi_awlen),
    .s_axi_awsize (s_axi_awsize),
    .s_axi_awburst(s_axi_awburst),
    .s_axi_awuser (s_axi_awuser),
    .s_axi_awatop (s_axi_awatop),
    .s_axi_awvalid(s_axi_awvalid),
    .s_axi_awready(s_axi_awready),
    .s_axi_wdata  (s_axi_wdata),
    .s_axi_wstrb  (s_axi_wstrb),
    .s_axi_wlast  (s_axi_wlast),
    .s_axi_wvalid (s_axi_wvalid),
    .s_axi_wready (s_axi_wready),
    .s_axi_arid   (s_axi_arid),
    .s_axi_araddr (s_axi_araddr),
    .s_axi_arlen  (s_axi_arlen),
    .s_axi_arsize (s_axi_arsize),
    .s_axi_arburst(s_axi_arburst),
    .s_axi_aruser (s_axi_aruser),
    .s_axi_arvalid(s_axi_arvalid),
    .s_axi_arready(s_axi_arready),
    .wr_res_valid (wr_res_valid),
    .wr_res_tag   (wr_res_hdr[`GSL_HDR_TAG]),
    .wr_res_row_en(wr_res_row_en),
    .wr_res_grant (wr_res_grant),
    .rd_res_valid (rd_res_valid),
    .rd_res_tag   (rd_res_hdr[`GSL_HDR_TAG]),
    .rd_res_grant (rd_res_grant),
    .xt_wrow_req  (xt_wrow_req),
    .at_wrow_valid(at_wrow_valid),
    .cp_wtag_valid(cp_wtag_valid),
    .cp_wtag      (cp_wtag[`GSL_TAG_W-1:0]),
    .cp_rtag_valid(cp_rtag_valid),
    .cp_rtag      (cp_rtag[`GSL_TAG_W-1:0]),
    .cp_wloc_valid(cp_wloc_valid),
    .cp_rloc_valid(cp_rloc_valid),
    .at_wpc_valid (at_wpc_valid),
    .at_wpc_local (at_wpc_local),
    .at_rpc_valid (at_rpc_valid),
    .at_rpc_local (at_rpc_local),
    .piece_last   (piece_last),
    .row_ready    (row_ready),
    .row_full     (row_full),
    .row_merged   (u_stage.merged_strb),
    .row_pending  (u_stage.pending_valid_reg),
    .row_fetch    (u_stage.fetch_valid_reg),
    .row_lockout  (u_stage.lockout_reg)
);
