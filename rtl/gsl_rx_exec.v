// Completer: window check, m_axi issue at fixed latency, responses.
`include "gsl_defs.vh"
module gsl_rx_exec #(
    parameter EXEC_OPS = 64,
    parameter WINDOWS  = 64
) (
    input  wire                       clk,
    input  wire                       rst,
    input  wire                       link_rst,
    input  wire [      `GSL_LS_W-1:0] ls_state,
    input  wire [   `GSL_AGENT_W-1:0] cr_agent_id,
    input  wire [               15:0] cfg_resp_lifetime,
    // REQ INGRESS
    input  wire                       xr_req0_valid,
    input  wire [      `GSL_RQ_W-1:0] xr_req0,
    input  wire                       xr_req1_valid,
    input  wire [      `GSL_RQ_W-1:0] xr_req1,
    output wire [                1:0] ex_req_pop,
    // DAT INGRESS
    output wire                       ex_dat_req,
    output wire [                7:0] ex_dat_row,
    input  wire                       xr_dat_valid,
    input  wire [     `GSL_ROW_W-1:0] xr_dat_data,
    input  wire [`GSL_ROW_STRB_W-1:0] xr_dat_strb,
    output wire                       ex_dat_free,
    // WINDOW TABLE
    input  wire                       cs_win_we,
    input  wire [                5:0] cs_win_idx,
    input  wire [    `GSL_WIN_AW-1:0] cs_win_base,
    input  wire [    `GSL_WIN_AW-1:0] cs_win_limit,
    input  wire [   `GSL_WCTRL_W-1:0] cs_win_ctrl,
    output wire [    `GSL_WIN_AW-1:0] ex_win_base,
    output wire [    `GSL_WIN_AW-1:0] ex_win_limit,
    output wire [   `GSL_WCTRL_W-1:0] ex_win_ctrl,
    // AXI MASTER, WRITE ADDRESS
    output wire [     `GSL_MID_W-1:0] m_axi_awid,
    output wire [    `GSL_ADDR_W-1:0] m_axi_awaddr,
    output wire [                7:0] m_axi_awlen,
    output wire [                2:0] m_axi_awsize,
    output wire [                1:0] m_axi_awburst,
    output wire                       m_axi_awlock,
    output wire [                3:0] m_axi_awcache,
    output wire [                2:0] m_axi_awprot,
    output wire                       m_axi_awuser,
    output wire                       m_axi_awvalid,
    input  wire                       m_axi_awready,
    // AXI MASTER, WRITE DATA
    output wire [    `GSL_DATA_W-1:0] m_axi_wdata,
    output wire [    `GSL_STRB_W-1:0] m_axi_wstrb,
    output wire                       m_axi_wlast,
    output wire                       m_axi_wvalid,
    input  wire                       m_axi_wready,
    // AXI MASTER, WRITE RESPONSE
    input  wire [     `GSL_MID_W-1:0] m_axi_bid,
    input  wire [                1:0] m_axi_bresp,
    input  wire                       m_axi_bvalid,
    output wire                       m_axi_bready,
    // AXI MASTER, READ ADDRESS
    output wire [     `GSL_MID_W-1:0] m_axi_arid,
    output wire [    `GSL_ADDR_W-1:0] m_axi_araddr,
    output wire [                7:0] m_axi_arlen,
    output wire [                2:0] m_axi_arsize,
    output wire [                1:0] m_axi_arburst,
    output wire                       m_axi_arlock,
    output wire [                3:0] m_axi_arcache,
    output wire [                2:0] m_axi_arprot,
    output wire                       m_axi_aruser,
    output wire                       m_axi_arvalid,
    input  wire                       m_axi_arready,
    // AXI MASTER, READ DATA
    input  wire [     `GSL_MID_W-1:0] m_axi_rid,
    input  wire [    `GSL_DATA_W-1:0] m_axi_rdata,
    input  wire [                1:0] m_axi_rresp,
    input  wire                       m_axi_rlast,
    input  wire                       m_axi_rvalid,
    output wire                       m_axi_rready,
    // RESERVATION, RSP0
    output wire                       rsp0_res_valid,
    output wire [              127:0] rsp0_res_hdr,
    output wire [                1:0] rsp0_res_hdr_units,
    output wire [              191:0] rsp0_res_inl,
    output wire [                1:0] rsp0_res_inl_units,
    output wire                       rsp0_res_row_en,
    output wire                       rsp0_res_row_be,
    output wire [                7:0] rsp0_res_row,
    output wire [      `GSL_CH_W-1:0] rsp0_res_chan,
    output wire [      `GSL_MC_W-1:0] rsp0_res_class,
    input  wire                       rsp0_res_grant,
    // RESERVATION, RSP1
    output wire                       rsp1_res_valid,
    output wire [              127:0] rsp1_res_hdr,
    output wire [                1:0] rsp1_res_hdr_units,
    output wire [              191:0] rsp1_res_inl,
    output wire [                1:0] rsp1_res_inl_units,
    output wire                       rsp1_res_row_en,
    output wire                       rsp1_res_row_be,
    output wire [                7:0] rsp1_res_row,
    output wire [      `GSL_CH_W-1:0] rsp1_res_chan,
    output wire [      `GSL_MC_W-1:0] rsp1_res_class,
    input  wire                       rsp1_res_grant,
    // RESPONSE ROW FETCH
    input  wire                       xt_rrow_req,
    input  wire [                7:0] xt_rrow_idx,
    output wire                       ex_rrow_valid,
    output wire [     `GSL_ROW_W-1:0] ex_rrow_data,
    // STATUS AND EVENTS
    output wire                       ex_drained,
    output wire                       ex_refused,
    output wire                       ex_coh_refused,
    output wire [   `GSL_AGENT_W-1:0] ex_refused_src,
    output wire [    `GSL_WIN_AW-1:0] ex_refused_row,
    output wire                       ex_rsp_drop
);

  localparam SW = (EXEC_OPS > 1) ? $clog2(EXEC_OPS) : 1;
  localparam AR_DEPTH = 8;
  localparam ARW = $clog2(AR_DEPTH);
  localparam TOKENS = 8;
  localparam TW = $clog2(TOKENS);

  // request lane fields
  localparam L_SRC = 0;
  localparam L_DROW = L_SRC + `GSL_AGENT_W;
  localparam L_ROW = L_DROW + 8;
  localparam L_BE = L_ROW + `GSL_WIN_AW;
  localparam L_COH = L_BE + 1;
  localparam L_WCLASS = L_COH + 1;
  localparam L_ATOMIC = L_WCLASS + 1;
  localparam L_BAD = L_ATOMIC + 1;
  localparam LW = L_BAD + 1;
  localparam RQ_ROW_LO = 50;  // address bit 8 in the request entry

  // Requests are executed in every link state that delivers them. Read IDs and
  // fetch indices carry zeros above the slot number.
  // verilator lint_off UNUSEDSIGNAL
  wire unused_inputs = ^{ls_state, m_axi_rid[`GSL_MID_W-1:SW], xt_rrow_idx[7:SW]};
  // verilator lint_on UNUSEDSIGNAL

  // The lane keeps only the fields that the completer uses.
  // verilator lint_off UNUSEDSIGNAL
  function [LW-1:0] lane;
    input [`GSL_RQ_W-1:0] req;
    reg [`GSL_OP_W-1:0] op;
    begin
      op = req[`GSL_RQ_OP];
      lane = {LW{1'b0}};
      lane[L_SRC+:`GSL_AGENT_W] = req[`GSL_RQ_SRC];
      lane[L_DROW+:8] = req[`GSL_RQ_ROW];
      lane[L_ROW+:`GSL_WIN_AW] = req[RQ_ROW_LO+:`GSL_WIN_AW];
      lane[L_BE] = req[`GSL_RQ_BE] && (op == `GSL_OP_WR_L);
      lane[L_COH] = req[`GSL_RQ_COH] && (op != `GSL_OP_RD_S) && (op != `GSL_OP_WR_S);
      lane[L_WCLASS] = (op == `GSL_OP_WR_S) || (op == `GSL_OP_WR_L) || (op == `GSL_OP_ATOM);
      lane[L_ATOMIC] = (op == `GSL_OP_ATOM);
      lane[L_BAD] = (op != `GSL_OP_RD_S) && (op != `GSL_OP_RD_L) && (op != `GSL_OP_WR_S) &&
          (op != `GSL_OP_WR_L) && (op != `GSL_OP_ATOM);
    end
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  // COARSE TIME
  reg [ 7:0] prescale_reg;
  reg [15:0] tick_reg;

  always @(posedge clk) begin
    if (rst) begin
      prescale_reg <= 8'd0;
      tick_reg     <= 16'd0;
    end else begin
      prescale_reg <= prescale_reg + 8'd1;
      if (prescale_reg == 8'hff) begin
        tick_reg <= tick_reg + 16'd1;
      end
    end
  end

  // POP
  // At most one read and one write or atomic leave REQ ingress in a cycle. When
  // both go, the write takes the lookup first and the read follows a cycle
  // later, which its shorter path absorbs.
  wire rd_free_ok;
  wire [SW-1:0] rd_free_slot;
  wire wr_free_ok;
  wire [SW-1:0] wr_free_slot;
  reg [ARW:0] rd_pend_reg;  // reads popped and not yet issued or refused
  reg [TW:0] wr_tok_reg;  // writes and atomics popped whose row is not freed
  reg skew_valid_reg;
  reg [LW-1:0] skew_lane_reg;
  reg [SW-1:0] skew_slot_reg;

  wire [LW-1:0] lane0 = lane(xr_req0);
  wire [LW-1:0] lane1 = lane(xr_req1);
  wire wclass0 = lane0[L_WCLASS];
  wire wclass1 = lane1[L_WCLASS];
  wire rd_room = rd_free_ok && (rd_pend_reg < AR_DEPTH);
  wire wr_room = wr_free_ok && (wr_tok_reg < TOKENS);
  wire can_pop = !rst && !link_rst && !skew_valid_reg;
  wire pop0 = can_pop && xr_req0_valid && (wclass0 ? wr_room : rd_room);
  wire pop1 = pop0 && xr_req1_valid && (wclass1 != wclass0) && (wclass1 ? wr_room : rd_room);
  wire pop_rd = (pop0 && !wclass0) || (pop1 && !wclass1);
  wire pop_wr = (pop0 && wclass0) || (pop1 && wclass1);
  wire rd_from0 = pop0 && !wclass0;
  wire wr_from0 = pop0 && wclass0;
  wire [`GSL_TAG_W-1:0] rd_tag = rd_from0 ? xr_req0[`GSL_RQ_TAG] : xr_req1[`GSL_RQ_TAG];
  wire [`GSL_TAG_W-1:0] wr_tag = wr_from0 ? xr_req0[`GSL_RQ_TAG] : xr_req1[`GSL_RQ_TAG];
  wire [LW-1:0] rd_lane = rd_from0 ? lane0 : lane1;
  wire [LW-1:0] wr_lane = wr_from0 ? lane0 : lane1;

  assign ex_req_pop = {pop1, pop0 && !pop1};

  // LOOKUP STAGE ONE
  reg          lk1_valid_reg;
  reg [LW-1:0] lk1_lane_reg;
  reg [SW-1:0] lk1_slot_reg;
  reg          lk1_skew_reg;

  always @(posedge clk) begin
    if (rst) begin
      lk1_valid_reg  <= 1'b0;
      skew_valid_reg <= 1'b0;
    end else begin
      lk1_valid_reg  <= skew_valid_reg || pop_rd || pop_wr;
      skew_valid_reg <= pop_rd && pop_wr;
    end
  end

  always @(posedge clk) begin
    if (skew_valid_reg) begin
      lk1_lane_reg <= skew_lane_reg;
      lk1_slot_reg <= skew_slot_reg;
      lk1_skew_reg <= 1'b1;
    end else if (pop_wr) begin
      lk1_lane_reg <= wr_lane;
      lk1_slot_reg <= wr_free_slot;
      lk1_skew_reg <= 1'b0;
    end else begin
      lk1_lane_reg <= rd_lane;
      lk1_slot_reg <= rd_free_slot;
      lk1_skew_reg <= 1'b0;
    end
    if (pop_rd && pop_wr) begin
      skew_lane_reg <= rd_lane;
      skew_slot_reg <= rd_free_slot;
    end
  end

  wire lk1_wclass = lk1_lane_reg[L_WCLASS];
  wire lk1_atomic = lk1_lane_reg[L_ATOMIC];
  wire lk1_bad = lk1_lane_reg[L_BAD];
  wire win_hit;
  wire win_allowed;
  wire win_noncoh;

  gsl_win_table #(
      .WINDOWS(WINDOWS)
  ) u_win (
      .clk           (clk),
      .rst           (rst),
      .cs_win_we     (cs_win_we),
      .cs_win_idx    (cs_win_idx),
      .cs_win_base   (cs_win_base),
      .cs_win_limit  (cs_win_limit),
      .cs_win_ctrl   (cs_win_ctrl),
      .ex_win_base   (ex_win_base),
      .ex_win_limit  (ex_win_limit),
      .ex_win_ctrl   (ex_win_ctrl),
      .lookup_row    (lk1_lane_reg[L_ROW+:`GSL_WIN_AW]),
      .lookup_read   (!lk1_wclass && !lk1_bad),
      .lookup_write  (lk1_wclass && !lk1_atomic),
      .lookup_atomic (lk1_atomic),
      .lookup_coh    (lk1_lane_reg[L_COH]),
      .result_hit    (win_hit),
      .result_allowed(win_allowed),
      .result_noncoh (win_noncoh)
  );

  // LOOKUP STAGE TWO
  reg          lk2_valid_reg;
  reg [LW-1:0] lk2_lane_reg;
  reg [SW-1:0] lk2_slot_reg;
  reg          lk2_skew_reg;

  always @(posedge clk) begin
    if (rst) begin
      lk2_valid_reg <= 1'b0;
    end else begin
      lk2_valid_reg <= lk1_valid_reg;
    end
  end

  always @(posedge clk) begin
    lk2_lane_reg <= lk1_lane_reg;
    lk2_slot_reg <= lk1_slot_reg;
    lk2_skew_reg <= lk1_skew_reg;
  end

  // DECISION
  // Atomics are refused with SLVERR until the atomic unit is present.
  wire lk2_bad = lk2_lane_reg[L_BAD];
  wire lk2_atomic = lk2_lane_reg[L_ATOMIC];
  wire [1:0] lk2_status = lk2_bad ? `GSL_ST_SLVERR : !win_hit ? `GSL_ST_DECERR :
      (!win_allowed || lk2_atomic) ? `GSL_ST_SLVERR : `GSL_ST_OKAY;

  reg dec_valid_reg;
  reg [LW-1:0] dec_lane_reg;
  reg [SW-1:0] dec_slot_reg;
  reg dec_skew_reg;
  reg [1:0] dec_status_reg;
  reg dec_refused_reg;
  reg dec_noncoh_reg;

  always @(posedge clk) begin
    if (rst) begin
      dec_valid_reg <= 1'b0;
    end else begin
      dec_valid_reg <= lk2_valid_reg;
    end
  end

  always @(posedge clk) begin
    dec_lane_reg    <= lk2_lane_reg;
    dec_slot_reg    <= lk2_slot_reg;
    dec_skew_reg    <= lk2_skew_reg;
    dec_status_reg  <= lk2_status;
    dec_refused_reg <= !lk2_bad && !(win_hit && win_allowed);
    dec_noncoh_reg  <= !lk2_bad && win_hit && win_noncoh;
  end

  wire dec_wclass = dec_lane_reg[L_WCLASS];
  wire dec_accept = (dec_status_reg == `GSL_ST_OKAY);
  wire dec_rd = dec_valid_reg && !dec_wclass;
  wire dec_wr = dec_valid_reg && dec_wclass;
  wire dec_rd_accept = dec_rd && dec_accept;
  wire dec_rd_refuse = dec_rd && !dec_accept;
  wire dec_wr_refuse = dec_wr && !dec_accept;

  assign ex_refused = dec_valid_reg && dec_refused_reg;
  assign ex_coh_refused = dec_valid_reg && dec_noncoh_reg;
  assign ex_refused_src = dec_lane_reg[L_SRC+:`GSL_AGENT_W];
  assign ex_refused_row = dec_lane_reg[L_ROW+:`GSL_WIN_AW];

  // SLOTS
  wire [             EXEC_OPS-1:0] rd_done;
  wire [             EXEC_OPS-1:0] wr_done;
  wire [             EXEC_OPS-1:0] rd_dead;
  wire [             EXEC_OPS-1:0] wr_dead;
  wire [             EXEC_OPS-1:0] rd_remark;
  wire [             EXEC_OPS-1:0] wr_remark;
  wire [             EXEC_OPS-1:0] rd_release;
  wire [             EXEC_OPS-1:0] wr_release;
  wire [             EXEC_OPS-1:0] rd_fetch_arm;
  wire [             EXEC_OPS-1:0] rd_free_map;
  wire [EXEC_OPS*`GSL_AGENT_W-1:0] rd_src_flat;
  wire [EXEC_OPS*`GSL_AGENT_W-1:0] wr_src_flat;
  wire                             take_rd;
  wire                             take_wr;
  wire [                   SW-1:0] take_slot;
  wire [                   SW-1:0] rec_slot;
  wire [           `GSL_TAG_W-1:0] rd_rec_tag;
  wire [         `GSL_AGENT_W-1:0] rd_rec_src;
  wire [                      1:0] rd_rec_status;
  wire                             rd_rec_stale;
  wire [           `GSL_TAG_W-1:0] wr_rec_tag;
  wire [         `GSL_AGENT_W-1:0] wr_rec_src;
  wire [                      1:0] wr_rec_status;
  wire                             wr_rec_stale;
  wire [                      2:0] rd_mark_valid;
  wire [                 3*SW-1:0] rd_mark_slot;
  wire [                      5:0] rd_mark_status;
  wire [                      2:0] wr_mark_valid;
  wire [                 3*SW-1:0] wr_mark_slot;
  wire [                      5:0] wr_mark_status;

  gsl_rx_exec_slot #(
      .SLOTS(EXEC_OPS),
      .SW   (SW),
      .MARKS(3)
  ) u_rd_slot (
      .clk        (clk),
      .rst        (rst),
      .link_rst   (link_rst),
      .tick       (tick_reg),
      .lifetime   (cfg_resp_lifetime),
      .free_ok    (rd_free_ok),
      .free_slot  (rd_free_slot),
      .alloc      (pop_rd),
      .alloc_tag  (rd_tag),
      .alloc_src  (rd_lane[L_SRC+:`GSL_AGENT_W]),
      .mark_valid (rd_mark_valid),
      .mark_slot  (rd_mark_slot),
      .mark_status(rd_mark_status),
      .remark     (rd_remark),
      .done       (rd_done),
      .take       (take_rd),
      .take_slot  (take_slot),
      .rec_slot   (rec_slot),
      .rec_tag    (rd_rec_tag),
      .rec_src    (rd_rec_src),
      .rec_status (rd_rec_status),
      .rec_stale  (rd_rec_stale),
      .release_map(rd_free_map),
      .dead       (rd_dead),
      .src_flat   (rd_src_flat)
  );

  gsl_rx_exec_slot #(
      .SLOTS(EXEC_OPS),
      .SW   (SW),
      .MARKS(3)
  ) u_wr_slot (
      .clk        (clk),
      .rst        (rst),
      .link_rst   (link_rst),
      .tick       (tick_reg),
      .lifetime   (cfg_resp_lifetime),
      .free_ok    (wr_free_ok),
      .free_slot  (wr_free_slot),
      .alloc      (pop_wr),
      .alloc_tag  (wr_tag),
      .alloc_src  (wr_lane[L_SRC+:`GSL_AGENT_W]),
      .mark_valid (wr_mark_valid),
      .mark_slot  (wr_mark_slot),
      .mark_status(wr_mark_status),
      .remark     (wr_remark),
      .done       (wr_done),
      .take       (take_wr),
      .take_slot  (take_slot),
      .rec_slot   (rec_slot),
      .rec_tag    (wr_rec_tag),
      .rec_src    (wr_rec_src),
      .rec_status (wr_rec_status),
      .rec_stale  (wr_rec_stale),
      .release_map(wr_release),
      .dead       (wr_dead),
      .src_flat   (wr_src_flat)
  );

  // verilator lint_off UNUSEDSIGNAL
  wire unused_rd_src = ^rd_src_flat;
  // verilator lint_on UNUSEDSIGNAL

  // READ ISSUE
  reg [SW-1:0] arq_slot_reg[0:AR_DEPTH-1];
  reg [`GSL_WIN_AW-1:0] arq_row_reg[0:AR_DEPTH-1];
  reg arq_coh_reg[0:AR_DEPTH-1];
  reg [ARW:0] arq_wr_reg;
  reg [ARW:0] arq_rd_reg;
  reg rd_ripe4_reg;
  reg rd_ripe5_reg;
  reg rd_ripe6_reg;
  reg [ARW:0] rd_ripe_reg;
  reg ar_valid_reg;
  reg [SW-1:0] ar_slot_reg;
  reg [`GSL_WIN_AW-1:0] ar_row_reg;
  reg ar_coh_reg;

  wire [ARW-1:0] arq_head = arq_rd_reg[ARW-1:0];
  wire arq_has = (arq_wr_reg != arq_rd_reg);
  wire [SW-1:0] arq_slot = arq_slot_reg[arq_head];
  wire ar_ready = arq_has && (rd_ripe_reg != {(ARW + 1) {1'b0}});
  wire ar_dead = rd_dead[arq_slot];
  wire ar_cancel = ar_ready && ar_dead;
  wire ar_issue = ar_ready && !ar_dead && (!ar_valid_reg || m_axi_arready);
  wire ar_take = ar_cancel || ar_issue;

  always @(posedge clk) begin
    if (dec_rd_accept) begin
      arq_slot_reg[arq_wr_reg[ARW-1:0]] <= dec_slot_reg;
      arq_row_reg[arq_wr_reg[ARW-1:0]]  <= dec_lane_reg[L_ROW+:`GSL_WIN_AW];
      arq_coh_reg[arq_wr_reg[ARW-1:0]]  <= dec_lane_reg[L_COH];
    end
    if (ar_issue) begin
      ar_slot_reg <= arq_slot;
      ar_row_reg  <= arq_row_reg[arq_head];
      ar_coh_reg  <= arq_coh_reg[arq_head];
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      arq_wr_reg   <= {(ARW + 1) {1'b0}};
      arq_rd_reg   <= {(ARW + 1) {1'b0}};
      rd_ripe4_reg <= 1'b0;
      rd_ripe5_reg <= 1'b0;
      rd_ripe6_reg <= 1'b0;
      rd_ripe_reg  <= {(ARW + 1) {1'b0}};
      rd_pend_reg  <= {(ARW + 1) {1'b0}};
      wr_tok_reg   <= {(TW + 1) {1'b0}};
      ar_valid_reg <= 1'b0;
    end else begin
      arq_wr_reg <= arq_wr_reg + {{ARW{1'b0}}, dec_rd_accept};
      arq_rd_reg <= arq_rd_reg + {{ARW{1'b0}}, ar_take};
      rd_ripe4_reg <= dec_rd_accept && !dec_skew_reg;
      rd_ripe5_reg <= rd_ripe4_reg || (dec_rd_accept && dec_skew_reg);
      rd_ripe6_reg <= rd_ripe5_reg;
      rd_ripe_reg <= rd_ripe_reg + {{ARW{1'b0}}, rd_ripe6_reg} - {{ARW{1'b0}}, ar_take};
      rd_pend_reg  <= rd_pend_reg + {{ARW{1'b0}}, pop_rd} - {{ARW{1'b0}}, dec_rd_refuse} -
          {{ARW{1'b0}}, ar_take};
      wr_tok_reg <= wr_tok_reg + {{TW{1'b0}}, pop_wr} - {{TW{1'b0}}, ex_dat_free};
      if (ar_issue) begin
        ar_valid_reg <= 1'b1;
      end else if (m_axi_arready) begin
        ar_valid_reg <= 1'b0;
      end
    end
  end

  assign m_axi_arid    = {{(`GSL_MID_W - SW) {1'b0}}, ar_slot_reg};
  assign m_axi_araddr  = {10'd0, ar_row_reg, 8'd0};
  assign m_axi_arlen   = 8'd1;
  assign m_axi_arsize  = 3'd7;
  assign m_axi_arburst = 2'b01;
  assign m_axi_arlock  = 1'b0;
  assign m_axi_arcache = 4'b0011;
  assign m_axi_arprot  = 3'b000;
  assign m_axi_aruser  = ar_coh_reg;
  assign m_axi_arvalid = ar_valid_reg && !rst;

  // READ DATA
  // Each R beat is one whole-row write into the array of its beat, so beats of
  // different reads may interleave freely.
  reg  [   1:0] beat0_status_reg                                       [0:EXEC_OPS-1];

  wire          r_fire = m_axi_rvalid && m_axi_rready;
  wire [SW-1:0] r_slot = m_axi_rid[SW-1:0];
  wire [   1:0] r_status = m_axi_rresp[1] ? m_axi_rresp : `GSL_ST_OKAY;
  wire [   1:0] r_first = beat0_status_reg[r_slot];
  wire          r_last = r_fire && m_axi_rlast;

  assign m_axi_rready = !rst;

  always @(posedge clk) begin
    if (r_fire && !m_axi_rlast) begin
      beat0_status_reg[r_slot] <= r_status;
    end
  end

  wire [`GSL_DATA_W-1:0] beat0_rdata;
  wire [`GSL_DATA_W-1:0] beat1_rdata;

  gsl_ram_1r1w #(
      .WIDTH(`GSL_DATA_W),
      .DEPTH(EXEC_OPS)
  ) u_beat0 (
      .clk  (clk),
      .we   (r_fire && !m_axi_rlast),
      .waddr(r_slot),
      .wdata(m_axi_rdata),
      .re   (xt_rrow_req),
      .raddr(xt_rrow_idx[SW-1:0]),
      .rdata(beat0_rdata)
  );

  gsl_ram_1r1w #(
      .WIDTH(`GSL_DATA_W),
      .DEPTH(EXEC_OPS)
  ) u_beat1 (
      .clk  (clk),
      .we   (r_last),
      .waddr(r_slot),
      .wdata(m_axi_rdata),
      .re   (xt_rrow_req),
      .raddr(xt_rrow_idx[SW-1:0]),
      .rdata(beat1_rdata)
  );

  // ROW FETCH
  // A granted CPL_D keeps its slot until the row is fetched. A link reset
  // releases such slots, as the flit that would have fetched them is lost.
  reg rrow_valid_reg;
  reg [EXEC_OPS-1:0] fetch_wait_reg;

  wire [EXEC_OPS-1:0] fetch_map = xt_rrow_req ? ({{EXEC_OPS - 1{1'b0}}, 1'b1} << xt_rrow_idx[SW-1:0]) :
      {EXEC_OPS{1'b0}};
  wire [EXEC_OPS-1:0] fetched = fetch_map & fetch_wait_reg;

  always @(posedge clk) begin
    if (rst) begin
      rrow_valid_reg <= 1'b0;
      fetch_wait_reg <= {EXEC_OPS{1'b0}};
    end else begin
      rrow_valid_reg <= xt_rrow_req;
      if (link_rst) begin
        fetch_wait_reg <= {EXEC_OPS{1'b0}};
      end else begin
        fetch_wait_reg <= (fetch_wait_reg | rd_fetch_arm) & ~fetched;
      end
    end
  end

  assign rd_free_map = rd_release | fetched | (link_rst ? fetch_wait_reg : {EXEC_OPS{1'b0}});
  assign ex_rrow_valid = rrow_valid_reg;
  assign ex_rrow_data = {beat1_rdata, beat0_rdata};

  // READ SLOT MARKS
  assign rd_mark_valid = {ar_cancel, r_last, dec_rd_refuse};
  assign rd_mark_slot = {arq_slot, r_slot, dec_slot_reg};
  assign rd_mark_status = {
    `GSL_ST_SLVERR, (r_first > r_status) ? r_first : r_status, dec_status_reg
  };

  // WRITE LANE
  wire                    skip_valid;
  wire [          SW-1:0] skip_slot;
  wire [             1:0] skip_status;
  wire                    issue_valid;
  wire [          SW-1:0] issue_slot;
  wire [`GSL_AGENT_W-1:0] issue_src;
  wire                    bdone_valid;
  wire [          SW-1:0] bdone_slot;
  wire [             1:0] bdone_status;

  gsl_rx_exec_wr #(
      .SLOTS (EXEC_OPS),
      .SW    (SW),
      .TOKENS(TOKENS),
      .ROWS  (3)
  ) u_wr (
      .clk          (clk),
      .rst          (rst),
      .push         (dec_wr),
      .push_accept  (dec_accept),
      .push_skew    (dec_skew_reg),
      .push_row     (dec_lane_reg[L_DROW+:8]),
      .push_slot    (dec_slot_reg),
      .push_be      (dec_lane_reg[L_BE]),
      .push_addr    (dec_lane_reg[L_ROW+:`GSL_WIN_AW]),
      .push_coh     (dec_lane_reg[L_COH]),
      .push_src     (dec_lane_reg[L_SRC+:`GSL_AGENT_W]),
      .dead         (wr_dead),
      .ex_dat_req   (ex_dat_req),
      .ex_dat_row   (ex_dat_row),
      .xr_dat_valid (xr_dat_valid),
      .xr_dat_data  (xr_dat_data),
      .xr_dat_strb  (xr_dat_strb),
      .ex_dat_free  (ex_dat_free),
      .m_axi_awid   (m_axi_awid),
      .m_axi_awaddr (m_axi_awaddr),
      .m_axi_awlen  (m_axi_awlen),
      .m_axi_awsize (m_axi_awsize),
      .m_axi_awburst(m_axi_awburst),
      .m_axi_awlock (m_axi_awlock),
      .m_axi_awcache(m_axi_awcache),
      .m_axi_awprot (m_axi_awprot),
      .m_axi_awuser (m_axi_awuser),
      .m_axi_awvalid(m_axi_awvalid),
      .m_axi_awready(m_axi_awready),
      .m_axi_wdata  (m_axi_wdata),
      .m_axi_wstrb  (m_axi_wstrb),
      .m_axi_wlast  (m_axi_wlast),
      .m_axi_wvalid (m_axi_wvalid),
      .m_axi_wready (m_axi_wready),
      .skip_valid   (skip_valid),
      .skip_slot    (skip_slot),
      .skip_status  (skip_status),
      .issue_valid  (issue_valid),
      .issue_slot   (issue_slot),
      .issue_src    (issue_src)
  );

  // WRITE RESPONSE ORDER
  gsl_rx_exec_bord #(
      .SLOTS(EXEC_OPS),
      .SW   (SW)
  ) u_bord (
      .clk         (clk),
      .rst         (rst),
      .issue_valid (issue_valid),
      .issue_slot  (issue_slot),
      .issue_src   (issue_src),
      .src_flat    (wr_src_flat),
      .m_axi_bid   (m_axi_bid),
      .m_axi_bresp (m_axi_bresp),
      .m_axi_bvalid(m_axi_bvalid),
      .m_axi_bready(m_axi_bready),
      .done_valid  (bdone_valid),
      .done_slot   (bdone_slot),
      .done_status (bdone_status)
  );

  // WRITE SLOT MARKS
  assign wr_mark_valid  = {bdone_valid, skip_valid, dec_wr_refuse};
  assign wr_mark_slot   = {bdone_slot, skip_slot, dec_slot_reg};
  assign wr_mark_status = {bdone_status, skip_status, dec_status_reg};

  // RESPONSES
  gsl_rx_exec_rsp #(
      .SLOTS (EXEC_OPS),
      .SW    (SW),
      .OFFERS(4)
  ) u_rsp (
      .clk               (clk),
      .rst               (rst),
      .link_rst          (link_rst),
      .cr_agent_id       (cr_agent_id),
      .rd_done           (rd_done),
      .wr_done           (wr_done),
      .take_rd           (take_rd),
      .take_wr           (take_wr),
      .take_slot         (take_slot),
      .rec_slot          (rec_slot),
      .rd_rec_tag        (rd_rec_tag),
      .rd_rec_src        (rd_rec_src),
      .rd_rec_status     (rd_rec_status),
      .rd_rec_stale      (rd_rec_stale),
      .wr_rec_tag        (wr_rec_tag),
      .wr_rec_src        (wr_rec_src),
      .wr_rec_status     (wr_rec_status),
      .wr_rec_stale      (wr_rec_stale),
      .rd_remark         (rd_remark),
      .wr_remark         (wr_remark),
      .rd_release        (rd_release),
      .wr_release        (wr_release),
      .rd_fetch_arm      (rd_fetch_arm),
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
      .rsp0_res_grant    (rsp0_res_grant),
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
      .rsp1_res_grant    (rsp1_res_grant),
      .ex_rsp_drop       (ex_rsp_drop)
  );

  // DRAIN
  assign ex_drained = (wr_tok_reg == {(TW + 1) {1'b0}});

endmodule
