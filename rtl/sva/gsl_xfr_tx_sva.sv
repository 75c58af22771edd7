// Assertions of the transmit packer, bound into gsl_xfr_tx.
`include "gsl_defs.vh"
module gsl_xfr_tx_sva (
    input wire                   clk,
    input wire                   rst,
    input wire                   link_rst,
    input wire [  `GSL_LS_W-1:0] ls_state,
    input wire                   wr_res_valid,
    input wire [            1:0] wr_res_hdr_units,
    input wire [            1:0] wr_res_inl_units,
    input wire                   wr_res_row_en,
    input wire                   wr_res_row_be,
    input wire [  `GSL_CH_W-1:0] wr_res_chan,
    input wire                   wr_res_grant,
    input wire                   rd_res_valid,
    input wire [            1:0] rd_res_hdr_units,
    input wire [            1:0] rd_res_inl_units,
    input wire                   rd_res_row_en,
    input wire [  `GSL_CH_W-1:0] rd_res_chan,
    input wire                   rd_res_grant,
    input wire                   rsp0_res_valid,
    input wire [`GSL_UNIT_W-1:0] rsp0_res_hdr0,
    input wire [            1:0] rsp0_res_hdr_units,
    input wire [            1:0] rsp0_res_inl_units,
    input wire                   rsp0_res_row_en,
    input wire                   rsp0_res_row_be,
    input wire [            7:0] rsp0_res_row,
    input wire [  `GSL_CH_W-1:0] rsp0_res_chan,
    input wire                   rsp0_res_grant,
    input wire                   rsp1_res_valid,
    input wire [`GSL_UNIT_W-1:0] rsp1_res_hdr0,
    input wire [            1:0] rsp1_res_hdr_units,
    input wire [            1:0] rsp1_res_inl_units,
    input wire                   rsp1_res_row_en,
    input wire                   rsp1_res_row_be,
    input wire [            7:0] rsp1_res_row,
    input wire [  `GSL_CH_W-1:0] rsp1_res_chan,
    input wire                   rsp1_res_grant,
    input wire                   mgt_res_valid,
    input wire [`GSL_UNIT_W-1:0] mgt_res_hdr0,
    input wire [            1:0] mgt_res_hdr_units,
    input wire [            1:0] mgt_res_inl_units,
    input wire                   mgt_res_row_en,
    input wire [  `GSL_CH_W-1:0] mgt_res_chan,
    input wire                   mgt_res_grant,
    input wire                   cm_res_valid,
    input wire [`GSL_UNIT_W-1:0] cm_res_hdr0,
    input wire [            1:0] cm_res_hdr_units,
    input wire [            1:0] cm_res_inl_units,
    input wire                   cm_res_row_en,
    input wire [  `GSL_CH_W-1:0] cm_res_chan,
    input wire                   cm_res_grant,
    input wire                   xt_wrow_req,
    input wire                   at_wrow_valid,
    input wire                   xt_rrow_req,
    input wire                   ex_rrow_valid,
    input wire                   xt_stamp_sent,
    input wire [`GSL_CRED_W-1:0] cr_req,
    input wire [`GSL_CRED_W-1:0] cr_rsp,
    input wire [`GSL_CRED_W-1:0] cr_dat,
    input wire [            3:0] cr_mgt,
    input wire [`GSL_CRED_W-1:0] cr_snp,
    input wire [            1:0] xt_take_req,
    input wire [            1:0] xt_take_rsp,
    input wire [            1:0] xt_take_dat,
    input wire                   xt_take_mgt,
    input wire                   xt_take_snp,
    input wire                   xt_flit_valid,
    input wire [            2:0] xt_flit_seq_low,
    input wire                   xt_flit_cu,
    input wire [           13:0] xt_busy_ahead,
    input wire                   lt_stop
);

  wire any_grant = wr_res_grant | rd_res_grant | rsp0_res_grant | rsp1_res_grant |
      mgt_res_grant | cm_res_grant;
  wire na_grant = rsp0_res_grant | rsp1_res_grant | cm_res_grant;

  // OFFERS FROM THE SOURCES
  // Head units: at most four for wr and mgt, two for the others.
  a_wr_head :
  assert property (@(posedge clk) disable iff (rst)
      wr_res_valid |-> (wr_res_hdr_units != 2'd0) && (wr_res_hdr_units != 2'd3) &&
      ({1'b0, wr_res_hdr_units} + {1'b0, wr_res_inl_units} <= 3'd4) &&
      (wr_res_row_en || !wr_res_row_be) &&
      ((wr_res_chan & ~((5'd1 << `GSL_CHB_REQ) | (5'd1 << `GSL_CHB_DAT))) == 5'd0));
  a_rd_head :
  assert property (@(posedge clk) disable iff (rst)
      rd_res_valid |-> (rd_res_hdr_units != 2'd0) &&
      ({1'b0, rd_res_hdr_units} + {1'b0, rd_res_inl_units} <= 3'd2) && !rd_res_row_en &&
      ((rd_res_chan & ~((5'd1 << `GSL_CHB_REQ) | (5'd1 << `GSL_CHB_DAT))) == 5'd0));
  a_rsp0_head :
  assert property (@(posedge clk) disable iff (rst)
      rsp0_res_valid |-> (rsp0_res_hdr_units != 2'd0) &&
      ({1'b0, rsp0_res_hdr_units} + {1'b0, rsp0_res_inl_units} <= 3'd2) &&
      (rsp0_res_row_en || !rsp0_res_row_be) &&
      ((rsp0_res_chan & ~(5'd1 << `GSL_CHB_RSP)) == 5'd0));
  a_rsp1_head :
  assert property (@(posedge clk) disable iff (rst)
      rsp1_res_valid |-> (rsp1_res_hdr_units != 2'd0) &&
      ({1'b0, rsp1_res_hdr_units} + {1'b0, rsp1_res_inl_units} <= 3'd2) &&
      (rsp1_res_row_en || !rsp1_res_row_be) &&
      ((rsp1_res_chan & ~(5'd1 << `GSL_CHB_RSP)) == 5'd0));
  a_mgt_head :
  assert property (@(posedge clk) disable iff (rst)
      mgt_res_valid |-> (mgt_res_hdr_units != 2'd0) && (mgt_res_hdr_units != 2'd3) &&
      ({1'b0, mgt_res_hdr_units} + {1'b0, mgt_res_inl_units} <= 3'd4) && !mgt_res_row_en &&
      ((mgt_res_chan & ~(5'd1 << `GSL_CHB_MGT)) == 5'd0));
  a_cm_head :
  assert property (@(posedge clk) disable iff (rst)
      cm_res_valid |-> (cm_res_hdr_units != 2'd0) &&
      ({1'b0, cm_res_hdr_units} + {1'b0, cm_res_inl_units} <= 3'd5) && !cm_res_row_en &&
      ((cm_res_chan & ~((5'd1 << `GSL_CHB_RSP) | (5'd1 << `GSL_CHB_SNP))) == 5'd0));

  // The responses, mgt and cm hold an offer until it is granted. cm may
  // withdraw it for a cycle, with its contents kept.
  wire [`GSL_UNIT_W+12:0] rsp0_offer = {
    rsp0_res_hdr0, rsp0_res_hdr_units, rsp0_res_inl_units, rsp0_res_row_en, rsp0_res_row
  };
  wire [`GSL_UNIT_W+12:0] rsp1_offer = {
    rsp1_res_hdr0, rsp1_res_hdr_units, rsp1_res_inl_units, rsp1_res_row_en, rsp1_res_row
  };
  wire [`GSL_UNIT_W+3:0] mgt_offer = {mgt_res_hdr0, mgt_res_hdr_units, mgt_res_inl_units};
  wire [`GSL_UNIT_W+3:0] cm_offer = {cm_res_hdr0, cm_res_hdr_units, cm_res_inl_units};

  reg [`GSL_UNIT_W+12:0] rsp0_offer_q;
  reg [`GSL_UNIT_W+12:0] rsp1_offer_q;
  reg [`GSL_UNIT_W+3:0] mgt_offer_q;
  reg [`GSL_UNIT_W+3:0] cm_offer_q;
  reg [12:0] busy_q;

  always @(posedge clk) begin
    rsp0_offer_q <= rsp0_offer;
    rsp1_offer_q <= rsp1_offer;
    mgt_offer_q  <= mgt_offer;
    cm_offer_q   <= cm_offer;
    busy_q       <= xt_busy_ahead[13:1];
  end

  a_rsp0_hold :
  assert property (@(posedge clk) disable iff (rst || link_rst)
      rsp0_res_valid && !rsp0_res_grant |=> link_rst ||
      (rsp0_res_valid && (rsp0_offer == rsp0_offer_q)));
  // rsp1 moves up to rsp0 when rsp0 alone is granted.
  a_rsp1_hold :
  assert property (@(posedge clk) disable iff (rst || link_rst)
      rsp1_res_valid && !rsp1_res_grant && !rsp0_res_grant |=> link_rst ||
      (rsp1_res_valid && (rsp1_offer == rsp1_offer_q)));
  a_mgt_hold :
  assert property (@(posedge clk) disable iff (rst || link_rst)
      mgt_res_valid && !mgt_res_grant |=> link_rst || (mgt_res_valid && (mgt_offer == mgt_offer_q)));
  a_cm_hold :
  assert property (@(posedge clk) disable iff (rst || link_rst)
      cm_res_valid && !cm_res_grant |=> link_rst || (cm_offer == cm_offer_q));

  // Rows come back one or two cycles after their fetch.
  a_wrow_return :
  assert property (@(posedge clk) disable iff (rst || link_rst)
      xt_wrow_req |-> ##[1:2] at_wrow_valid);
  a_rrow_return :
  assert property (@(posedge clk) disable iff (rst || link_rst)
      xt_rrow_req |-> ##[1:2] ex_rrow_valid);

  // GRANTS
  a_grant_valid :
  assert property (@(posedge clk) disable iff (rst)
      (!wr_res_grant || wr_res_valid) && (!rd_res_grant || rd_res_valid) &&
      (!rsp0_res_grant || rsp0_res_valid) && (!rsp1_res_grant || rsp1_res_valid) &&
      (!mgt_res_grant || mgt_res_valid) && (!cm_res_grant || cm_res_valid));
  a_rsp1_with_rsp0 :
  assert property (@(posedge clk) disable iff (rst) rsp1_res_grant |-> rsp0_res_grant);
  a_no_grant_stop :
  assert property (@(posedge clk) lt_stop || rst || link_rst |-> !any_grant);
  a_no_grant_down :
  assert property (@(posedge clk) disable iff (rst)
      (ls_state == `GSL_LS_DOWN) || (ls_state == `GSL_LS_INIT) |-> !any_grant);
  a_boot_mgt_only :
  assert property (@(posedge clk) disable iff (rst)
      ls_state == `GSL_LS_BOOT |-> !wr_res_grant && !rd_res_grant && !na_grant);
  a_takes_covered :
  assert property (@(posedge clk) disable iff (rst || link_rst)
      ({7'd0, xt_take_req} <= cr_req) && ({7'd0, xt_take_rsp} <= cr_rsp) &&
      ({7'd0, xt_take_dat} <= cr_dat) && ({3'd0, xt_take_mgt} <= cr_mgt) &&
      ({8'd0, xt_take_snp} <= cr_snp));

  // FIXED LATENCY
  a_wr_latency :
  assert property (@(posedge clk) disable iff (rst || link_rst)
      wr_res_valid && wr_res_grant |-> ##10 xt_flit_valid);
  a_rd_latency :
  assert property (@(posedge clk) disable iff (rst || link_rst)
      rd_res_valid && rd_res_grant |-> ##10 xt_flit_valid);
  a_na_latency :
  assert property (@(posedge clk) disable iff (rst || link_rst)
      na_grant || mgt_res_grant |-> ##10 xt_flit_valid);

  // FLITS AND SLOTS
  a_flit_slot :
  assert property (@(posedge clk) disable iff (rst || link_rst)
      xt_flit_valid |-> xt_busy_ahead[4] && xt_busy_ahead[5]);
  a_flit_spacing :
  assert property (@(posedge clk) disable iff (rst || link_rst) xt_flit_valid |=> !xt_flit_valid);
  a_flit_cu :
  assert property (@(posedge clk) disable iff (rst || link_rst)
      xt_flit_valid |-> xt_flit_cu == (xt_flit_seq_low == 3'd0));
  a_busy_final :
  assert property (@(posedge clk) disable iff (rst || link_rst)
      1'b1 |=> xt_busy_ahead[12:0] == busy_q);
  a_stamp_flit :
  assert property (@(posedge clk) disable iff (rst) xt_stamp_sent |-> xt_flit_valid);
  a_fetch_spacing :
  assert property (@(posedge clk) disable iff (rst || link_rst)
      xt_wrow_req || xt_rrow_req |=> !xt_wrow_req && !xt_rrow_req);

endmodule

bind gsl_xfr_tx gsl_xfr_tx_sva u_xfr_tx_sva (
    .clk               (clk),
    .rst               (rst),
    .link_rst          (link_rst),
    .ls_state          (ls_state),
    .wr_res_valid      (wr_res_valid),
    .wr_res_hdr_units  (wr_res_hdr_units),
    .wr_res_inl_units  (wr_res_inl_units),
    .wr_res_row_en     (wr_res_row_en),
    .wr_res_row_be     (wr_res_row_be),
    .wr_res_chan       (wr_res_chan),
    .wr_res_grant      (wr_res_grant),
    .rd_res_valid      (rd_res_valid),
    .rd_res_hdr_units  (rd_res_hdr_units),
    .rd_res_inl_units  (rd_res_inl_units),
    .rd_res_row_en     (rd_res_row_en),
    .rd_res_chan       (rd_res_chan),
    .rd_res_grant      (rd_res_grant),
    .rsp0_res_valid    (rsp0_res_valid),
    .rsp0_res_hdr0     (rsp0_res_hdr[63:0]),
    .rsp0_res_hdr_units(rsp0_res_hdr_units),
    .rsp0_res_inl_units(rsp0_res_inl_units),
    .rsp0_res_row_en   (rsp0_res_row_en),
    .rsp0_res_row_be   (rsp0_res_row_be),
    .rsp0_res_row      (rsp0_res_row),
    .rsp0_res_chan     (rsp0_res_chan),
    .rsp0_res_grant    (rsp0_res_grant),
    .rsp1_res_valid    (rsp1_res_valid),
    .rsp1_res_hdr0     (rsp1_res_hdr[63:0]),
    .rsp1_res_hdr_units(rsp1_res_hdr_units),
    .rsp1_res_inl_units(rsp1_res_inl_units),
    .rsp1_res_row_en   (rsp1_res_row_en),
    .rsp1_res_row_be   (rsp1_res_row_be),
    .rsp1_res_row      (rsp1_res_row),
    .rsp1_res_chan     (rsp1_res_chan),
    .rsp1_res_grant    (rsp1_res_grant),
    .mgt_res_valid     (mgt_res_valid),
    .mgt_res_hdr0      (mgt_res_hdr[63:0]),
    .mgt_res_hdr_units (mgt_res_hdr_units),
    .mgt_res_inl_units (mgt_res_inl_units),
    .mgt_res_row_en    (mgt_res_row_en),
    .mgt_res_chan      (mgt_res_chan),
    .mgt_res_grant     (mgt_res_grant),
    .cm_res_valid      (cm_res_valid),
    .cm_res_hdr0       (cm_res_hdr[63:0]),
    .cm_res_hdr_units  (cm_res_hdr_units),
    .cm_res_inl_units  (cm_res_inl_units),
    .cm_res_row_en     (cm_res_row_en),
    .cm_res_chan       (cm_res_chan),
    .cm_res_grant      (cm_res_grant),
    .xt_wrow_req       (xt_wrow_req),
    .at_wrow_valid     (at_wrow_valid),
    .xt_rrow_req       (xt_rrow_req),
    .ex_rrow_valid     (ex_rrow_valid),
    .xt_stamp_sent     (xt_stamp_sent),
    .cr_req            (cr_req),
    .cr_rsp            (cr_rsp),
    .cr_dat            (cr_dat),
    .cr_mgt            (cr_mgt),
    .cr_snp            (cr_snp),
    .xt_take_req       (xt_take_req),
    .xt_take_rsp       (xt_take_rsp),
    .xt_take_dat       (xt_take_dat),
    .xt_take_mgt       (xt_take_mgt),
    .xt_take_snp       (xt_take_snp),
    .xt_flit_valid     (xt_flit_valid),
    .xt_flit_seq_low   (xt_flit_seq[2:0]),
    .xt_flit_cu        (xt_flit_cu),
    .xt_busy_ahead     (xt_busy_ahead),
    .lt_stop           (lt_stop)
);
