// Staging row writes of gsl_axi_tx next to the row fetches of gsl_xfr_tx.
`include "gsl_defs.vh"
module row_write #(
    parameter COHERENT = 0
) (
    input wire                       clk,
    input wire                       rst,
    input wire                       link_rst,
    input wire [      `GSL_LS_W-1:0] ls_state,
    input wire [   `GSL_AGENT_W-1:0] cr_agent_id,
    // AXI SLAVE
    input wire [      `GSL_ID_W-1:0] s_axi_awid,
    input wire [    `GSL_ADDR_W-1:0] s_axi_awaddr,
    input wire [                7:0] s_axi_awlen,
    input wire [                2:0] s_axi_awsize,
    input wire [                1:0] s_axi_awburst,
    input wire                       s_axi_awuser,
    input wire [                5:0] s_axi_awatop,
    input wire                       s_axi_awvalid,
    input wire [    `GSL_DATA_W-1:0] s_axi_wdata,
    input wire [    `GSL_STRB_W-1:0] s_axi_wstrb,
    input wire                       s_axi_wlast,
    input wire                       s_axi_wvalid,
    input wire [      `GSL_ID_W-1:0] s_axi_arid,
    input wire [    `GSL_ADDR_W-1:0] s_axi_araddr,
    input wire [                7:0] s_axi_arlen,
    input wire [                2:0] s_axi_arsize,
    input wire [                1:0] s_axi_arburst,
    input wire                       s_axi_aruser,
    input wire                       s_axi_arvalid,
    // ENTRIES
    input wire                       cp_wtag_valid,
    input wire [     `GSL_ENT_W-1:0] cp_wtag,
    input wire                       cp_rtag_valid,
    input wire [     `GSL_ENT_W-1:0] cp_rtag,
    input wire                       cp_wloc_valid,
    input wire [     `GSL_ENT_W-1:0] cp_wloc,
    input wire                       cp_rloc_valid,
    input wire [     `GSL_ENT_W-1:0] cp_rloc,
    // OTHER SOURCES OF THE CALENDAR
    input wire                       rsp0_res_valid,
    input wire [              127:0] rsp0_res_hdr,
    input wire [                1:0] rsp0_res_hdr_units,
    input wire [              191:0] rsp0_res_inl,
    input wire [                1:0] rsp0_res_inl_units,
    input wire                       rsp0_res_row_en,
    input wire                       rsp0_res_row_be,
    input wire [                7:0] rsp0_res_row,
    input wire [      `GSL_CH_W-1:0] rsp0_res_chan,
    input wire [      `GSL_MC_W-1:0] rsp0_res_class,
    input wire                       rsp1_res_valid,
    input wire [              127:0] rsp1_res_hdr,
    input wire [                1:0] rsp1_res_hdr_units,
    input wire [              191:0] rsp1_res_inl,
    input wire [                1:0] rsp1_res_inl_units,
    input wire                       rsp1_res_row_en,
    input wire                       rsp1_res_row_be,
    input wire [                7:0] rsp1_res_row,
    input wire [      `GSL_CH_W-1:0] rsp1_res_chan,
    input wire [      `GSL_MC_W-1:0] rsp1_res_class,
    input wire                       mgt_res_valid,
    input wire [              127:0] mgt_res_hdr,
    input wire [                1:0] mgt_res_hdr_units,
    input wire [              191:0] mgt_res_inl,
    input wire [                1:0] mgt_res_inl_units,
    input wire                       mgt_res_row_en,
    input wire                       mgt_res_row_be,
    input wire [                7:0] mgt_res_row,
    input wire [      `GSL_CH_W-1:0] mgt_res_chan,
    input wire [      `GSL_MC_W-1:0] mgt_res_class,
    input wire                       mgt_res_stamp,
    input wire                       cm_res_valid,
    input wire [              127:0] cm_res_hdr,
    input wire [                1:0] cm_res_hdr_units,
    input wire [              191:0] cm_res_inl,
    input wire [                1:0] cm_res_inl_units,
    input wire                       cm_res_row_en,
    input wire                       cm_res_row_be,
    input wire [                7:0] cm_res_row,
    input wire [      `GSL_CH_W-1:0] cm_res_chan,
    input wire [      `GSL_MC_W-1:0] cm_res_class,
    input wire                       cm_res_rsp2,
    input wire                       cm_claim_go,
    input wire                       cm_claim_snp,
    input wire                       cm_go_pend,
    input wire                       ex_rrow_valid,
    input wire [     `GSL_ROW_W-1:0] ex_rrow_data,
    input wire [      `GSL_TB_W-1:0] tm_tx_time,
    // CREDITS AND LINK
    input wire [    `GSL_CRED_W-1:0] cr_req,
    input wire [    `GSL_CRED_W-1:0] cr_rsp,
    input wire [    `GSL_CRED_W-1:0] cr_dat,
    input wire [                3:0] cr_mgt,
    input wire [    `GSL_CRED_W-1:0] cr_snp,
    input wire                       lt_stop,
    input wire [     `GSL_SEQ_W-1:0] lt_acked_seq,
    input wire                       lt_gap_req
);

  // WRITE RESERVATION
  wire                       wr_res_valid;
  wire [              127:0] wr_res_hdr;
  wire [                1:0] wr_res_hdr_units;
  wire [              191:0] wr_res_inl;
  wire [                1:0] wr_res_inl_units;
  wire                       wr_res_row_en;
  wire                       wr_res_row_be;
  wire [                7:0] wr_res_row;
  wire [      `GSL_CH_W-1:0] wr_res_chan;
  wire [      `GSL_MC_W-1:0] wr_res_class;
  wire                       wr_res_grant;

  // READ RESERVATION
  wire                       rd_res_valid;
  wire [              127:0] rd_res_hdr;
  wire [                1:0] rd_res_hdr_units;
  wire [              191:0] rd_res_inl;
  wire [                1:0] rd_res_inl_units;
  wire                       rd_res_row_en;
  wire                       rd_res_row_be;
  wire [                7:0] rd_res_row;
  wire [      `GSL_CH_W-1:0] rd_res_chan;
  wire [      `GSL_MC_W-1:0] rd_res_class;
  wire                       rd_res_grant;

  // ROW FETCH
  wire                       xt_wrow_req;
  wire [                7:0] xt_wrow_idx;
  wire                       at_wrow_valid;
  wire [     `GSL_ROW_W-1:0] at_wrow_data;
  wire [`GSL_ROW_STRB_W-1:0] at_wrow_strb;

  gsl_axi_tx #(
      .COHERENT(COHERENT)
  ) u_axi_tx (
      .clk             (clk),
      .rst             (rst),
      .link_rst        (link_rst),
      .ls_state        (ls_state),
      .cr_agent_id     (cr_agent_id),
      .s_axi_awid      (s_axi_awid),
      .s_axi_awaddr    (s_axi_awaddr),
      .s_axi_awlen     (s_axi_awlen),
      .s_axi_awsize    (s_axi_awsize),
      .s_axi_awburst   (s_axi_awburst),
      .s_axi_awlock    (1'b0),
      .s_axi_awcache   (4'd0),
      .s_axi_awprot    (3'd0),
      .s_axi_awuser    (s_axi_awuser),
      .s_axi_awatop    (s_axi_awatop),
      .s_axi_awvalid   (s_axi_awvalid),
      .s_axi_awready   (),
      .s_axi_wdata     (s_axi_wdata),
      .s_axi_wstrb     (s_axi_wstrb),
      .s_axi_wlast     (s_axi_wlast),
      .s_axi_wvalid    (s_axi_wvalid),
      .s_axi_wready    (),
      .s_axi_arid      (s_axi_arid),
      .s_axi_araddr    (s_axi_araddr),
      .s_axi_arlen     (s_axi_arlen),
      .s_axi_arsize    (s_axi_arsize),
      .s_axi_arburst   (s_axi_arburst),
      .s_axi_arlock    (1'b0),
      .s_axi_arcache   (4'd0),
      .s_axi_arprot    (3'd0),
      .s_axi_aruser    (s_axi_aruser),
      .s_axi_arvalid   (s_axi_arvalid),
      .s_axi_arready   (),
      .wr_res_valid    (wr_res_valid),
      .wr_res_hdr      (wr_res_hdr),
      .wr_res_hdr_units(wr_res_hdr_units),
      .wr_res_inl      (wr_res_inl),
      .wr_res_inl_units(wr_res_inl_units),
      .wr_res_row_en   (wr_res_row_en),
      .wr_res_row_be   (wr_res_row_be),
      .wr_res_row      (wr_res_row),
      .wr_res_chan     (wr_res_chan),
      .wr_res_class    (wr_res_class),
      .wr_res_grant    (wr_res_grant),
      .rd_res_valid    (rd_res_valid),
      .rd_res_hdr      (rd_res_hdr),
      .rd_res_hdr_units(rd_res_hdr_units),
      .rd_res_inl      (rd_res_inl),
      .rd_res_inl_units(rd_res_inl_units),
      .rd_res_row_en   (rd_res_row_en),
      .rd_res_row_be   (rd_res_row_be),
      .rd_res_row      (rd_res_row),
      .rd_res_chan     (rd_res_chan),
      .rd_res_class    (rd_res_class),
      .rd_res_grant    (rd_res_grant),
      .xt_wrow_req     (xt_wrow_req),
      .xt_wrow_idx     (xt_wrow_idx),
      .at_wrow_valid   (at_wrow_valid),
      .at_wrow_data    (at_wrow_data),
      .at_wrow_strb    (at_wrow_strb),
      .cp_wtag_valid   (cp_wtag_valid),
      .cp_wtag         (cp_wtag),
      .cp_rtag_valid   (cp_rtag_valid),
      .cp_rtag         (cp_rtag),
      .cp_wloc_valid   (cp_wloc_valid),
      .cp_wloc         (cp_wloc),
      .cp_rloc_valid   (cp_rloc_valid),
      .cp_rloc         (cp_rloc),
      .at_wpc_valid    (),
      .at_wpc_local    (),
      .at_wpc_status   (),
      .at_wpc_id       (),
      .at_wpc_last     (),
      .at_wpc_atomic_r (),
      .at_wpc_rextra   (),
      .at_wpc_addr     (),
      .at_wpc_size     (),
      .at_rpc_valid    (),
      .at_rpc_local    (),
      .at_rpc_status   (),
      .at_rpc_id       (),
      .at_rpc_last     (),
      .at_rpc_addr     (),
      .at_rpc_size     (),
      .at_rpc_beats    ()
  );

  gsl_xfr_tx #(
      .COHERENT    (COHERENT),
      .REPLAY_DEPTH(32)
  ) u_xfr_tx (
      .clk               (clk),
      .rst               (rst),
      .link_rst          (link_rst),
      .ls_state          (ls_state),
      .wr_res_valid      (wr_res_valid),
      .wr_res_hdr        (wr_res_hdr),
      .wr_res_hdr_units  (wr_res_hdr_units),
      .wr_res_inl        (wr_res_inl),
      .wr_res_inl_units  (wr_res_inl_units),
      .wr_res_row_en     (wr_res_row_en),
      .wr_res_row_be     (wr_res_row_be),
      .wr_res_row        (wr_res_row),
      .wr_res_chan       (wr_res_chan),
      .wr_res_class      (wr_res_class),
      .wr_res_grant      (wr_res_grant),
      .rd_res_valid      (rd_res_valid),
      .rd_res_hdr        (rd_res_hdr),
      .rd_res_hdr_units  (rd_res_hdr_units),
      .rd_res_inl        (rd_res_inl),
      .rd_res_inl_units  (rd_res_inl_units),
      .rd_res_row_en     (rd_res_row_en),
      .rd_res_row_be     (rd_res_row_be),
      .rd_res_row        (rd_res_row),
      .rd_res_chan       (rd_res_chan),
      .rd_res_class      (rd_res_class),
      .rd_res_grant      (rd_res_grant),
      .rsp0_res_valid    (rsp0_res_valid),
      .rsp0_res_hdr      (rsp0_res_hdr),
      .rsp0_res_hdr_units(rsp0_res_hdr_units),
      .rsp0_res_inl      (rsp0_res_inl),
      .rsp0_res_inl_units(rsp0_res_inl_units),
      .rsp0_res_row_en   (rsp0_res_row_en),
      .rsp0_res_row_be   (rsp0_res_row_be),
      .rsp0_res_row      (rsp0_res_row),
      .rsp0_res_chan     (rsp0_res_chan),
      .rsp0_res_class    (rsp0_res_class),
      .rsp0_res_grant    (),
      .rsp1_res_valid    (rsp1_res_valid),
      .rsp1_res_hdr      (rsp1_res_hdr),
      .rsp1_res_hdr_units(rsp1_res_hdr_units),
      .rsp1_res_inl      (rsp1_res_inl),
      .rsp1_res_inl_units(rsp1_res_inl_units),
      .rsp1_res_row_en   (rsp1_res_row_en),
      .rsp1_res_row_be   (rsp1_res_row_be),
      .rsp1_res_row      (rsp1_res_row),
      .rsp1_res_chan     (rsp1_res_chan),
      .rsp1_res_class    (rsp1_res_class),
      .rsp1_res_grant    (),
      .mgt_res_valid     (mgt_res_valid),
      .mgt_res_hdr       (mgt_res_hdr),
      .mgt_res_hdr_units (mgt_res_hdr_units),
      .mgt_res_inl       (mgt_res_inl),
      .mgt_res_inl_units (mgt_res_inl_units),
      .mgt_res_row_en    (mgt_res_row_en),
      .mgt_res_row_be    (mgt_res_row_be),
      .mgt_res_row       (mgt_res_row),
      .mgt_res_chan      (mgt_res_chan),
      .mgt_res_class     (mgt_res_class),
      .mgt_res_grant     (),
      .cm_res_valid      (cm_res_valid),
      .cm_res_hdr        (cm_res_hdr),
      .cm_res_hdr_units  (cm_res_hdr_units),
      .cm_res_inl        (cm_res_inl),
      .cm_res_inl_units  (cm_res_inl_units),
      .cm_res_row_en     (cm_res_row_en),
      .cm_res_row_be     (cm_res_row_be),
      .cm_res_row        (cm_res_row),
      .cm_res_chan       (cm_res_chan),
      .cm_res_class      (cm_res_class),
      .cm_res_rsp2       (cm_res_rsp2),
      .cm_res_grant      (),
      .cm_claim_go       (cm_claim_go),
      .cm_claim_snp      (cm_claim_snp),
      .cm_go_pend        (cm_go_pend),
      .xt_cm_go_slot     (),
      .xt_cm_snp_slot    (),
      .mgt_res_stamp     (mgt_res_stamp),
      .xt_wrow_req       (xt_wrow_req),
      .xt_wrow_idx       (xt_wrow_idx),
      .at_wrow_valid     (at_wrow_valid),
      .at_wrow_data      (at_wrow_data),
      .at_wrow_strb      (at_wrow_strb),
      .xt_rrow_req       (),
      .xt_rrow_idx       (),
      .ex_rrow_valid     (ex_rrow_valid),
      .ex_rrow_data      (ex_rrow_data),
      .tm_tx_time        (tm_tx_time),
      .xt_stamp_sent     (),
      .cr_req            (cr_req),
      .cr_rsp            (cr_rsp),
      .cr_dat            (cr_dat),
      .cr_mgt            (cr_mgt),
      .cr_snp            (cr_snp),
      .xt_take_req       (),
      .xt_take_rsp       (),
      .xt_take_dat       (),
      .xt_take_mgt       (),
      .xt_take_snp       (),
      .xt_credit_stall   (),
      .xt_flit_valid     (),
      .xt_flit_seq       (),
      .xt_flit_cu        (),
      .xt_flit_units     (),
      .xt_busy_ahead     (),
      .lt_stop           (lt_stop),
      .lt_acked_seq      (lt_acked_seq),
      .lt_gap_req        (lt_gap_req)
  );

  // RESET FIRST
  // The only assumption: rst is high in the first cycle (specification,
  // Clock and reset). Every other input is free in every cycle.
  reg started = 1'b0;

  always @(posedge clk) begin
    started <= 1'b1;
  end

  always @* begin
    if (!started) begin
      assume (rst);
    end
  end

  // A staged row write never still waits, with no grant in the cycle before,
  // in a cycle of a row fetch. That is the only state in which mutant m04
  // lets a second grant overwrite the staged row.
  wire row_write_late = u_axi_tx.u_stage.pending_valid_reg &&
      u_axi_tx.u_stage.fetch_valid_reg && !u_axi_tx.u_stage.lockout_reg;

  always @(posedge clk) begin
    if (started && !rst) begin
      assert property (!row_write_late);
    end
  end

  // Row fetches are never in two cycles running, which is why the state above
  // cannot be reached.
  reg fetch_before = 1'b0;

  always @(posedge clk) begin
    fetch_before <= xt_wrow_req && !rst;
  end

  always @(posedge clk) begin
    if (started && !rst) begin
      assert property (!(fetch_before && xt_wrow_req));
    end
  end

endmodule
