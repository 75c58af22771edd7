// Completer: window check, m_axi issue at fixed latency, responses.
`include "gsl_defs.vh"
module gsl_rx_exec #(
    parameter EXEC_OPS     = 64,
    parameter WINDOWS      = 64,
    parameter ATOM_ENTRIES = 32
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
    output wire                       ex_rsp_drop,
    output wire [                5:0] ex_atom_used,
    output wire                       ex_atom_done,
    output wire                       ex_atom_retry,
    output wire                       ex_atom_error,
    output wire                       ex_atom_wait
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
  localparam L_AKIND = L_BAD + 1;
  localparam L_AOP = L_AKIND + 2;
  localparam L_ASIZE = L_AOP + 3;
  localparam L_AEND = L_ASIZE + 1;
  localparam L_AOFF = L_AEND + 1;
  localparam L_AMIS = L_AOFF + 8;
  localparam LW = L_AMIS + 1;
  localparam EW = $clog2(ATOM_ENTRIES);
  localparam RQ_ADDR_LO = 42;  // address bit 0 in the request entry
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
      lane[L_AKIND+:2] = req[`GSL_RQ_AKIND];
      lane[L_AOP+:3] = req[`GSL_RQ_AOP];
      lane[L_ASIZE] = req[`GSL_RQ_ASIZE];
      lane[L_AEND] = req[`GSL_RQ_AENDIAN];
      lane[L_AOFF+:8] = req[RQ_ADDR_LO+:8];
      lane[L_AMIS] = req[`GSL_RQ_ASIZE] ? (req[RQ_ADDR_LO+:3] != 3'd0) :
          (req[RQ_ADDR_LO+:2] != 2'd0);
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
  // later, which its shorter path absorbs. The read is looked up against the
  // table of the write's cycle, so a table write between the two is seen by
  // both or neither, whatever their arrival order.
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
  wire atom_room;
  wire atomic0 = lane0[L_ATOMIC];
  wire atomic1 = lane1[L_ATOMIC];
  wire can_pop = !rst && !link_rst && !skew_valid_reg;
  wire pop0 = can_pop && xr_req0_valid && (wclass0 ? wr_room && (!atomic0 || atom_room) : rd_room);
  wire pop1 = pop0 && xr_req1_valid && (wclass1 != wclass0) &&
      (wclass1 ? wr_room && (!atomic1 || atom_room) : rd_room);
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
      .lookup_prior  (lk1_skew_reg),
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
  wire lk2_bad = lk2_lane_reg[L_BAD];
  wire lk2_misaligned = lk2_lane_reg[L_ATOMIC] && lk2_lane_reg[L_AMIS];
  wire [1:0] lk2_status = lk2_bad ? `GSL_ST_SLVERR : !win_hit ? `GSL_ST_DECERR :
      (!win_allowed || lk2_misaligned) ? `GSL_ST_SLVERR : `GSL_ST_OKAY;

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
    dec_refused_reg <= !lk2_bad && !(win_hit && win_allowed && !lk2_misaligned);
    dec_noncoh_reg  <= !lk2_bad && win_hit && win_noncoh;
  end

  wire dec_wclass = dec_lane_reg[L_WCLASS];
  wire dec_accept = (dec_status_reg == `GSL_ST_OKAY);
  wire dec_rd = dec_valid_reg && !dec_wclass;
  wire dec_wr = dec_valid_reg && dec_wclass;
  wire dec_rd_accept = dec_rd && dec_accept;
  wire dec_rd_refuse = dec_rd && !dec_accept;
  wire dec_wr_refuse = dec_wr && !dec_accept;
  wire dec_atomic = dec_wr && dec_lane_reg[L_ATOMIC];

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
  wire [                      3:0] wr_mark_valid;
  wire [                 4*SW-1:0] wr_mark_slot;
  wire [                      7:0] wr_mark_status;

  gsl_rx_exec_slot #(
      .SLOTS(EXEC_OPS),
      .SW   (SW),
      .MARKS(3)
  ) u_rd_slot (
      .clk        (clk),
      .rst        (rst),
      .link_rst   (link_rst),
      .now        ({tick_reg, prescale_reg}),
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
      .MARKS(4)
  ) u_wr_slot (
      .clk        (clk),
      .rst        (rst),
      .link_rst   (link_rst),
      .now        ({tick_reg, prescale_reg}),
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
  wire rd_hazard;
  wire ar_open = !ar_valid_reg || m_axi_arready;
  wire ar_issue = ar_ready && !ar_dead && !rd_hazard && ar_open;
  wire ar_take = ar_cancel || ar_issue;
  wire atom_ar_req;
  wire atom_ar_grant = atom_ar_req && !ar_issue && ar_open;
  reg ar_atom_reg;
  wire [`GSL_MID_W-1:0] atom_ar_id;
  wire [`GSL_ADDR_W-1:0] atom_ar_addr;
  wire [2:0] atom_ar_size;
  wire atom_ar_user;
  reg [`GSL_MID_W-1:0] ar_atom_id_reg;
  reg [`GSL_ADDR_W-1:0] ar_atom_addr_reg;
  reg [2:0] ar_atom_size_reg;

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
    end else if (atom_ar_grant) begin
      ar_atom_id_reg   <= atom_ar_id;
      ar_atom_addr_reg <= atom_ar_addr;
      ar_atom_size_reg <= atom_ar_size;
      ar_coh_reg       <= atom_ar_user;
    end
  end

  // READ HAZARD PROBE
  // The probe of the queue head is registered, so it is ignored for the cycle
  // after the head changes.
  reg rd_fresh_reg;

  always @(posedge clk) begin
    if (rst) begin
      rd_fresh_reg <= 1'b0;
    end else begin
      rd_fresh_reg <= !ar_take && !(dec_rd_accept && !arq_has);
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
      ar_atom_reg  <= 1'b0;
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
      if (ar_issue || atom_ar_grant) begin
        ar_valid_reg <= 1'b1;
        ar_atom_reg  <= atom_ar_grant;
      end else if (m_axi_arready) begin
        ar_valid_reg <= 1'b0;
      end
    end
  end

  assign m_axi_arid    = ar_atom_reg ? ar_atom_id_reg : {{(`GSL_MID_W - SW) {1'b0}}, ar_slot_reg};
  assign m_axi_araddr  = ar_atom_reg ? ar_atom_addr_reg : {10'd0, ar_row_reg, 8'd0};
  assign m_axi_arlen   = ar_atom_reg ? 8'd0 : 8'd1;
  assign m_axi_arsize  = ar_atom_reg ? ar_atom_size_reg : 3'd7;
  assign m_axi_arburst = 2'b01;
  assign m_axi_arlock  = ar_atom_reg;
  assign m_axi_arcache = 4'b0011;
  assign m_axi_arprot  = 3'b000;
  assign m_axi_aruser  = ar_coh_reg;
  assign m_axi_arvalid = ar_valid_reg && !rst;

  // READ DATA
  // Each R beat is one whole-row write into the array of its beat, so beats of
  // different reads may interleave freely.
  reg  [   1:0] beat0_status_reg                                       [0:EXEC_OPS-1];

  // Atomic beats carry the top ID bit and go to the atomic engine.
  wire          r_atom = m_axi_rid[`GSL_MID_W-1];
  wire          r_fire = m_axi_rvalid && m_axi_rready && !r_atom;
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

  // WRITE LANE ORDER
  // Accepted writes and atomics in lane order. The DAT pointer follows the row
  // reads of the write lane and the AW pointer its skips and issues.
  reg                     wo_atomic_reg                                         [0:TOKENS-1];
  reg  [          EW-1:0] wo_entry_reg                                          [0:TOKENS-1];
  reg  [ `GSL_WIN_AW-1:0] wo_row_reg                                            [0:TOKENS-1];
  reg  [            TW:0] wo_tail_reg;
  reg  [            TW:0] wo_dat_reg;
  reg  [            TW:0] wo_aw_reg;
  reg                     wr_fresh_reg;
  reg  [             7:0] w_owed_reg;  // plain AWs whose WLAST is not yet taken

  wire [          TW-1:0] wo_dat_pos = wo_dat_reg[TW-1:0];
  wire [          TW-1:0] wo_aw_pos = wo_aw_reg[TW-1:0];
  wire                    wo_aw_has = (wo_aw_reg != wo_tail_reg);
  wire                    dat_atomic = wo_atomic_reg[wo_dat_pos];
  wire                    aw_atomic = wo_atomic_reg[wo_aw_pos];
  wire                    wo_push = dec_wr && dec_accept;
  wire [          EW-1:0] atom_alloc_entry;

  // WRITE LANE
  wire                    wr_hold;
  wire                    wr_hazard;
  wire                    lane_awvalid;
  wire                    lane_wvalid;
  wire                    lane_wlast;
  wire [  `GSL_MID_W-1:0] lane_awid;
  wire [ `GSL_ADDR_W-1:0] lane_awaddr;
  wire [             7:0] lane_awlen;
  wire [             2:0] lane_awsize;
  wire [             1:0] lane_awburst;
  wire                    lane_awlock;
  wire [             3:0] lane_awcache;
  wire [             2:0] lane_awprot;
  wire                    lane_awuser;
  wire [ `GSL_DATA_W-1:0] lane_wdata;
  wire [ `GSL_STRB_W-1:0] lane_wstrb;
  wire                    atom_wr_own;
  wire                    lane_bready;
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
      .push_be      (dec_lane_reg[L_BE] || dec_lane_reg[L_ATOMIC]),
      .push_addr    (dec_lane_reg[L_ROW+:`GSL_WIN_AW]),
      .push_coh     (dec_lane_reg[L_COH]),
      .push_src     (dec_lane_reg[L_SRC+:`GSL_AGENT_W]),
      .dead         (wr_dead),
      .hold         (wr_hold),
      .ex_dat_req   (ex_dat_req),
      .ex_dat_row   (ex_dat_row),
      .xr_dat_valid (xr_dat_valid),
      .xr_dat_data  (xr_dat_data),
      .xr_dat_strb  (dat_atomic ? {`GSL_ROW_STRB_W{1'b0}} : xr_dat_strb),
      .ex_dat_free  (ex_dat_free),
      .m_axi_awid   (lane_awid),
      .m_axi_awaddr (lane_awaddr),
      .m_axi_awlen  (lane_awlen),
      .m_axi_awsize (lane_awsize),
      .m_axi_awburst(lane_awburst),
      .m_axi_awlock (lane_awlock),
      .m_axi_awcache(lane_awcache),
      .m_axi_awprot (lane_awprot),
      .m_axi_awuser (lane_awuser),
      .m_axi_awvalid(lane_awvalid),
      .m_axi_awready(m_axi_awready && !atom_wr_own),
      .m_axi_wdata  (lane_wdata),
      .m_axi_wstrb  (lane_wstrb),
      .m_axi_wlast  (lane_wlast),
      .m_axi_wvalid (lane_wvalid),
      .m_axi_wready (m_axi_wready && !atom_wr_own),
      .skip_valid   (skip_valid),
      .skip_slot    (skip_slot),
      .skip_status  (skip_status),
      .issue_valid  (issue_valid),
      .issue_slot   (issue_slot),
      .issue_src    (issue_src)
  );

  // WRITE RESPONSE ORDER
  wire b_atom = m_axi_bid[`GSL_MID_W-1];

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
      .m_axi_bvalid(m_axi_bvalid && !b_atom),
      .m_axi_bready(lane_bready),
      .done_valid  (bdone_valid),
      .done_slot   (bdone_slot),
      .done_status (bdone_status)
  );

  assign m_axi_bready = b_atom ? !rst : lane_bready;

  // WRITE SLOT MARKS
  // A live atomic passing the AW stage is completed by the atomic engine.
  wire atom_pass = skip_valid && aw_atomic;
  wire atom_pass_dead = wr_dead[skip_slot];
  wire lane_skip = skip_valid && !(aw_atomic && !atom_pass_dead);
  wire atom_mark_valid;
  wire [SW-1:0] atom_mark_slot;
  wire [1:0] atom_mark_status;

  assign wr_mark_valid  = {atom_mark_valid, bdone_valid, lane_skip, dec_wr_refuse};
  assign wr_mark_slot   = {atom_mark_slot, bdone_slot, skip_slot, dec_slot_reg};
  assign wr_mark_status = {atom_mark_status, bdone_status, skip_status, dec_status_reg};

  // RESPONSES
  wire [        127:0] rsp0_base_hdr;
  wire [        191:0] rsp0_base_inl;
  wire [          1:0] rsp0_base_inl_units;
  wire [`GSL_MC_W-1:0] rsp0_base_class;
  wire                 rsp0_write;
  wire [        127:0] rsp1_base_hdr;
  wire [        191:0] rsp1_base_inl;
  wire [          1:0] rsp1_base_inl_units;
  wire [`GSL_MC_W-1:0] rsp1_base_class;
  wire                 rsp1_write;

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
      .rsp0_res_hdr      (rsp0_base_hdr),
      .rsp0_res_hdr_units(rsp0_res_hdr_units),
      .rsp0_res_inl      (rsp0_base_inl),
      .rsp0_res_inl_units(rsp0_base_inl_units),
      .rsp0_res_row_en   (rsp0_res_row_en),
      .rsp0_res_row_be   (rsp0_res_row_be),
      .rsp0_res_row      (rsp0_res_row),
      .rsp0_res_chan     (rsp0_res_chan),
      .rsp0_res_class    (rsp0_base_class),
      .rsp0_res_grant    (rsp0_res_grant),
      .rsp1_res_valid    (rsp1_res_valid),
      .rsp1_res_hdr      (rsp1_base_hdr),
      .rsp1_res_hdr_units(rsp1_res_hdr_units),
      .rsp1_res_inl      (rsp1_base_inl),
      .rsp1_res_inl_units(rsp1_base_inl_units),
      .rsp1_res_row_en   (rsp1_res_row_en),
      .rsp1_res_row_be   (rsp1_res_row_be),
      .rsp1_res_row      (rsp1_res_row),
      .rsp1_res_chan     (rsp1_res_chan),
      .rsp1_res_class    (rsp1_base_class),
      .rsp1_res_grant    (rsp1_res_grant),
      .rsp0_write        (rsp0_write),
      .rsp1_write        (rsp1_write),
      .ex_rsp_drop       (ex_rsp_drop)
  );

  // ATOMIC RESPONSE DATA
  // An atomic load, swap or compare that ends with OKAY becomes a CPL_A with
  // one data unit, counted as a data-carrying completion.
  wire        cpl0_data_en;
  wire [63:0] cpl0_data;
  wire        cpl1_data_en;
  wire [63:0] cpl1_data;
  wire        rsp0_cpla = rsp0_write && cpl0_data_en;
  wire        rsp1_cpla = rsp1_write && cpl1_data_en;

  assign rsp0_res_hdr = rsp0_cpla ? {rsp0_base_hdr[127:4], `GSL_OP_CPL_A} : rsp0_base_hdr;
  assign rsp0_res_inl = rsp0_cpla ? {128'd0, cpl0_data} : rsp0_base_inl;
  assign rsp0_res_inl_units = rsp0_cpla ? 2'd1 : rsp0_base_inl_units;
  assign rsp0_res_class = rsp0_cpla ? `GSL_MC_DCPL : rsp0_base_class;
  assign rsp1_res_hdr = rsp1_cpla ? {rsp1_base_hdr[127:4], `GSL_OP_CPL_A} : rsp1_base_hdr;
  assign rsp1_res_inl = rsp1_cpla ? {128'd0, cpl1_data} : rsp1_base_inl;
  assign rsp1_res_inl_units = rsp1_cpla ? 2'd1 : rsp1_base_inl_units;
  assign rsp1_res_class = rsp1_cpla ? `GSL_MC_DCPL : rsp1_base_class;

  // ATOMIC ENGINE
  wire atom_wr_want;
  wire atom_awvalid;
  wire atom_wvalid;
  wire [`GSL_MID_W-1:0] atom_awid;
  wire [`GSL_ADDR_W-1:0] atom_awaddr;
  wire [2:0] atom_awsize;
  wire atom_awlock;
  wire atom_awuser;
  wire [`GSL_DATA_W-1:0] atom_wdata;
  wire [`GSL_STRB_W-1:0] atom_wstrb;
  wire lane_wlast_fire = lane_wvalid && m_axi_wready && !atom_wr_own && lane_wlast;
  wire atom_wr_free = !lane_awvalid && (w_owed_reg == 8'd0);
  wire wr_probe_hit;
  wire rd_probe_hit;

  gsl_atomic #(
      .ENTRIES(ATOM_ENTRIES),
      .EW     (EW),
      .SLOTS  (EXEC_OPS),
      .SW     (SW)
  ) u_atomic (
      .clk          (clk),
      .rst          (rst),
      .room         (atom_room),
      .reserve      (pop_wr && wr_lane[L_ATOMIC]),
      .unreserve    (dec_atomic && !dec_accept),
      .alloc        (dec_atomic && dec_accept),
      .alloc_slot   (dec_slot_reg),
      .alloc_addr   ({dec_lane_reg[L_ROW+:`GSL_WIN_AW], dec_lane_reg[L_AOFF+:8]}),
      .alloc_kind   (dec_lane_reg[L_AKIND+:2]),
      .alloc_op     (dec_lane_reg[L_AOP+:3]),
      .alloc_size64 (dec_lane_reg[L_ASIZE]),
      .alloc_endian (dec_lane_reg[L_AEND]),
      .alloc_coh    (dec_lane_reg[L_COH]),
      .alloc_entry  (atom_alloc_entry),
      .operand_we   (xr_dat_valid && dat_atomic),
      .operand_entry(wo_entry_reg[wo_dat_pos]),
      .operand_data (xr_dat_data[127:0]),
      .pass         (atom_pass),
      .pass_dead    (atom_pass_dead),
      .pass_entry   (wo_entry_reg[wo_aw_pos]),
      .wr_issue     (issue_valid),
      .wr_issue_slot(issue_slot),
      .wr_bdone     (bdone_valid),
      .wr_bdone_slot(bdone_slot),
      .probe_wr_row (wo_row_reg[wo_aw_pos]),
      .probe_rd_row (arq_row_reg[arq_head]),
      .probe_wr_hit (wr_probe_hit),
      .probe_rd_hit (rd_probe_hit),
      .ar_req       (atom_ar_req),
      .ar_id        (atom_ar_id),
      .ar_addr      (atom_ar_addr),
      .ar_size      (atom_ar_size),
      .ar_user      (atom_ar_user),
      .ar_grant     (atom_ar_grant),
      .r_valid      (m_axi_rvalid && r_atom),
      .r_entry      (m_axi_rid[EW-1:0]),
      .r_data       (m_axi_rdata),
      .r_resp       (m_axi_rresp),
      .wr_want      (atom_wr_want),
      .wr_free      (atom_wr_free),
      .wr_own       (atom_wr_own),
      .aw_id        (atom_awid),
      .aw_addr      (atom_awaddr),
      .aw_size      (atom_awsize),
      .aw_lock      (atom_awlock),
      .aw_user      (atom_awuser),
      .aw_valid     (atom_awvalid),
      .aw_ready     (m_axi_awready),
      .w_data       (atom_wdata),
      .w_strb       (atom_wstrb),
      .w_valid      (atom_wvalid),
      .w_ready      (m_axi_wready),
      .b_valid      (m_axi_bvalid && b_atom),
      .b_entry      (m_axi_bid[EW-1:0]),
      .b_resp       (m_axi_bresp),
      .mark_valid   (atom_mark_valid),
      .mark_slot    (atom_mark_slot),
      .mark_status  (atom_mark_status),
      .slot_release (wr_release),
      .cpl0_slot    (rsp0_res_row[SW-1:0]),
      .cpl0_data_en (cpl0_data_en),
      .cpl0_data    (cpl0_data),
      .cpl1_slot    (rsp1_res_row[SW-1:0]),
      .cpl1_data_en (cpl1_data_en),
      .cpl1_data    (cpl1_data),
      .used         (ex_atom_used),
      .ev_done      (ex_atom_done),
      .ev_retry     (ex_atom_retry),
      .ev_error     (ex_atom_error)
  );

  // WRITE LANE ORDER AND HOLD
  // The lane is held while its head row is held by an atomic, and while the
  // atomic engine wants or owns AW and W.
  assign wr_hazard = wo_aw_has && (!wr_fresh_reg || wr_probe_hit);
  assign wr_hold = wr_hazard || atom_wr_want || atom_wr_own;
  assign rd_hazard = !rd_fresh_reg || rd_probe_hit;
  assign ex_atom_wait = (wo_aw_has && wr_probe_hit) || (arq_has && rd_probe_hit);

  always @(posedge clk) begin
    if (wo_push) begin
      wo_atomic_reg[wo_tail_reg[TW-1:0]] <= dec_lane_reg[L_ATOMIC];
      wo_entry_reg[wo_tail_reg[TW-1:0]]  <= atom_alloc_entry;
      wo_row_reg[wo_tail_reg[TW-1:0]]    <= dec_lane_reg[L_ROW+:`GSL_WIN_AW];
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      wo_tail_reg  <= {(TW + 1) {1'b0}};
      wo_dat_reg   <= {(TW + 1) {1'b0}};
      wo_aw_reg    <= {(TW + 1) {1'b0}};
      wr_fresh_reg <= 1'b0;
      w_owed_reg   <= 8'd0;
    end else begin
      wo_tail_reg  <= wo_tail_reg + {{TW{1'b0}}, wo_push};
      wo_dat_reg   <= wo_dat_reg + {{TW{1'b0}}, xr_dat_valid};
      wo_aw_reg    <= wo_aw_reg + {{TW{1'b0}}, skip_valid || issue_valid};
      wr_fresh_reg <= !(skip_valid || issue_valid) && !(wo_push && !wo_aw_has);
      w_owed_reg   <= w_owed_reg + {7'd0, issue_valid} - {7'd0, lane_wlast_fire};
    end
  end

  // WRITE CHANNEL MUX
  assign m_axi_awid    = atom_wr_own ? atom_awid : lane_awid;
  assign m_axi_awaddr  = atom_wr_own ? atom_awaddr : lane_awaddr;
  assign m_axi_awlen   = atom_wr_own ? 8'd0 : lane_awlen;
  assign m_axi_awsize  = atom_wr_own ? atom_awsize : lane_awsize;
  assign m_axi_awburst = lane_awburst;
  assign m_axi_awlock  = atom_wr_own ? atom_awlock : lane_awlock;
  assign m_axi_awcache = lane_awcache;
  assign m_axi_awprot  = lane_awprot;
  assign m_axi_awuser  = atom_wr_own ? atom_awuser : lane_awuser;
  assign m_axi_awvalid = atom_wr_own ? atom_awvalid : lane_awvalid;
  assign m_axi_wdata   = atom_wr_own ? atom_wdata : lane_wdata;
  assign m_axi_wstrb   = atom_wr_own ? atom_wstrb : lane_wstrb;
  assign m_axi_wlast   = atom_wr_own ? 1'b1 : lane_wlast;
  assign m_axi_wvalid  = atom_wr_own ? atom_wvalid : lane_wvalid;

  // DRAIN
  assign ex_drained = (wr_tok_reg == {(TW + 1) {1'b0}});

endmodule
