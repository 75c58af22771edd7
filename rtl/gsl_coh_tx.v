// Coherence transmit side: GO tracker, snoop pool and the bundle offered to the packer.
`include "gsl_defs.vh"
module gsl_coh_tx #(
    parameter GO_DEPTH = 64,
    parameter POOL     = 8
) (
    input  wire                    clk,
    input  wire                    rst,
    input  wire                    link_rst,
    input  wire                    tx_open,            // ACTIVE or RSTPREP, peer has SNP
    input  wire [`GSL_AGENT_W-1:0] cr_agent_id,
    input  wire [ `GSL_CRED_W-1:0] cr_rsp,
    input  wire [ `GSL_CRED_W-1:0] cr_snp,
    // COHERENCE PORT, TO THE PEER
    input  wire                    coh_snp_tx_valid,
    output wire                    coh_snp_tx_ready,
    input  wire [   `GSL_CM_W-1:0] coh_snp_tx_msg,
    input  wire                    coh_srsp_tx_valid,
    output wire                    coh_srsp_tx_ready,
    input  wire [   `GSL_CM_W-1:0] coh_srsp_tx_msg,
    input  wire                    coh_go_tx_valid,
    output wire                    coh_go_tx_ready,
    input  wire [   `GSL_CM_W-1:0] coh_go_tx_msg,
    // RESERVATION, CM
    output wire                    cm_res_valid,
    output wire [           127:0] cm_res_hdr,
    output wire [             1:0] cm_res_hdr_units,
    output wire [           191:0] cm_res_inl,
    output wire [             1:0] cm_res_inl_units,
    output wire [   `GSL_CH_W-1:0] cm_res_chan,
    output wire [   `GSL_MC_W-1:0] cm_res_class,
    output wire                    cm_res_rsp2,
    input  wire                    cm_res_grant,
    // SLOT CLAIMS
    output wire                    cm_claim_go,
    output wire                    cm_claim_snp,
    output wire                    cm_go_pend,
    input  wire                    xt_cm_go_slot,      // a flit can start 17 cycles on
    input  wire                    xt_cm_snp_slot,     // a flit can start 18 cycles on
    // STATUS AND EVENTS
    output wire [             6:0] co_go_count,
    output wire [             3:0] co_pool_count,
    output wire                    co_go_sent,
    output wire                    co_snp_held,
    output wire [             1:0] co_tx_drop,         // dropped at the port outside ACTIVE
    output wire [             9:0] co_tx_held          // held messages, lost at a link reset
);

  localparam UW = `GSL_UNIT_W;
  localparam GW = (GO_DEPTH > 1) ? $clog2(GO_DEPTH) : 1;
  localparam PW = (POOL > 1) ? $clog2(POOL) : 1;
  localparam [6:0] GO_FULL = GO_DEPTH;
  localparam [3:0] POOL_FULL = POOL;

  wire clear = rst || link_rst;

  // Header unit 0 of a coherence message, and unit 1 with the line.
  function automatic [2*UW-1:0] message_units;
    input [3:0] op;
    input [`GSL_CM_W-1:0] msg;
    input [`GSL_AGENT_W-1:0] source;
    reg [UW-1:0] unit0;
    reg [UW-1:0] unit1;
    begin
      unit0 = {UW{1'b0}};
      unit0[`GSL_HDR_OP] = op;
      unit0[`GSL_CH_TXN] = msg[`GSL_CM_TXN];
      unit0[`GSL_CH_SRC] = source;
      unit0[`GSL_CH_DST] = msg[`GSL_CM_AGENT];
      unit0[`GSL_CH_TYPE] = msg[`GSL_CM_TYPE];
      unit1 = {UW{1'b0}};
      unit1[`GSL_CH_LINE] = msg[`GSL_CM_LINE];
      message_units = {unit1, unit0};
    end
  endfunction

  // PORT HANDSHAKES
  reg [6:0] go_count_reg;  // up to 64
  reg [3:0] pool_count_reg;  // up to 8
  reg s1_valid_reg;
  reg [1:0] srsp_count_reg;

  // The port takes a message again in the first cycle after either reset.
  // While the link is open a message is taken only in a cycle whose flit
  // slot, 17 cycles on (18 for a snoop), the calendar has kept free for it.
  wire port_on = !rst && !link_rst;
  wire go_room = go_count_reg != GO_FULL;
  wire snp_room = (pool_count_reg + {3'd0, s1_valid_reg}) < POOL_FULL;
  wire srsp_room = srsp_count_reg != 2'd2;

  // A snoop waits while a GO to its line waits on the GO port, because the
  // two are never taken in one cycle and the agent counts that GO as earlier.
  // Outside ACTIVE both are dropped, and a snoop waits behind any GO, so that
  // the two are still never taken in one cycle.
  wire snp_behind_go = coh_go_tx_valid &&
      (coh_go_tx_msg[`GSL_CM_LINE] == coh_snp_tx_msg[`GSL_CM_LINE]);

  assign coh_go_tx_ready = port_on && (!tx_open || (go_room && xt_cm_go_slot));
  assign coh_snp_tx_ready = port_on && (tx_open ? (snp_room && xt_cm_snp_slot && !snp_behind_go) :
                                                   !coh_go_tx_valid);
  assign coh_srsp_tx_ready = port_on && (!tx_open || (srsp_room && xt_cm_go_slot));

  wire go_hs = coh_go_tx_valid && coh_go_tx_ready;
  wire snp_hs = coh_snp_tx_valid && coh_snp_tx_ready;
  wire srsp_hs = coh_srsp_tx_valid && coh_srsp_tx_ready;
  wire go_push = go_hs && tx_open;
  wire snp_push = snp_hs && tx_open;
  wire srsp_push = srsp_hs && tx_open;

  assign co_tx_drop = {1'b0, go_hs && !tx_open} + {1'b0, snp_hs && !tx_open} +
      {1'b0, srsp_hs && !tx_open};

  // SLOT CLAIMS
  // A GO or SRSP left waiting on its port asks the calendar to hold rows back
  // from the slot that would cover its flit, so it is taken in the next cycle.
  reg go_pend_reg;

  always @(posedge clk) begin
    if (clear) begin
      go_pend_reg <= 1'b0;
    end else begin
      go_pend_reg <= tx_open && ((coh_go_tx_valid && go_room && !go_hs) ||
          (coh_srsp_tx_valid && srsp_room && !srsp_hs));
    end
  end

  assign cm_claim_go  = go_push || srsp_push;
  assign cm_claim_snp = s1_valid_reg;
  assign cm_go_pend   = go_pend_reg;

  // OFFER STATE
  reg off_valid_reg;
  reg off_go_reg;
  reg off_snp_reg;
  reg off_srsp_reg;
  reg [PW-1:0] off_snp_idx_reg;
  wire granted = cm_res_grant;
  wire take_go = granted && off_go_reg;
  wire take_snp = granted && off_snp_reg;
  wire take_srsp = granted && off_srsp_reg;

  // GO TRACKER
  // GOs leave in acceptance order, so the tracker is a ring. Lines sit in flops
  // for the parallel compare against new snoops.
  reg [GO_DEPTH-1:0] go_valid_reg;
  reg [`GSL_LINE_W-1:0] go_line_reg[0:GO_DEPTH-1];
  reg [`GSL_CM_W-1:0] go_msg_reg[0:GO_DEPTH-1];
  reg [GW-1:0] go_head_reg;
  reg [GW-1:0] go_tail_reg;

  wire [GO_DEPTH-1:0] go_pop_vec = take_go ? ({{GO_DEPTH - 1{1'b0}}, 1'b1} << go_head_reg) :
      {GO_DEPTH{1'b0}};

  always @(posedge clk) begin
    if (clear) begin
      go_valid_reg <= {GO_DEPTH{1'b0}};
      go_head_reg  <= {GW{1'b0}};
      go_tail_reg  <= {GW{1'b0}};
      go_count_reg <= 7'd0;
    end else begin
      go_valid_reg <= (go_valid_reg & ~go_pop_vec) |
          (go_push ? ({{GO_DEPTH - 1{1'b0}}, 1'b1} << go_tail_reg) : {GO_DEPTH{1'b0}});
      go_head_reg <= go_head_reg + {{GW - 1{1'b0}}, take_go};
      go_tail_reg <= go_tail_reg + {{GW - 1{1'b0}}, go_push};
      go_count_reg <= go_count_reg + {6'd0, go_push} - {6'd0, take_go};
    end
  end

  always @(posedge clk) begin
    if (go_push) begin
      go_line_reg[go_tail_reg] <= coh_go_tx_msg[`GSL_CM_LINE];
      go_msg_reg[go_tail_reg]  <= coh_go_tx_msg;
    end
  end

  // SNOOP COMPARE STAGE
  // The compare runs in the cycle after the handshake against the registered
  // tracker, which holds every GO accepted up to and including the snoop's own
  // cycle. A GO packed in this cycle no longer counts.
  reg [`GSL_CM_W-1:0] s1_msg_reg;
  reg [GO_DEPTH-1:0] s1_wait;
  integer e;

  always @(posedge clk) begin
    if (clear) begin
      s1_valid_reg <= 1'b0;
    end else begin
      s1_valid_reg <= snp_push;
    end
  end

  always @(posedge clk) begin
    if (snp_push) begin
      s1_msg_reg <= coh_snp_tx_msg;
    end
  end

  always @(*) begin
    for (e = 0; e < GO_DEPTH; e = e + 1) begin
      s1_wait[e] = go_valid_reg[e] && !go_pop_vec[e] &&
          (go_line_reg[e] == s1_msg_reg[`GSL_CM_LINE]);
    end
  end

  assign co_snp_held = s1_valid_reg && |s1_wait;

  // SNOOP POOL
  // A snoop waits here until every GO in its wait mask has been packed. The
  // oldest ready snoop goes first, so snoops to one line keep their order.
  reg [POOL-1:0] pool_valid_reg;
  reg [GO_DEPTH-1:0] pool_wait_reg[0:POOL-1];
  reg [`GSL_CM_W-1:0] pool_msg_reg[0:POOL-1];
  reg [POOL-1:0] pool_older_reg[0:POOL-1];  // bit q: entry q is older
  reg [POOL-1:0] pool_free_first;
  reg [POOL-1:0] pool_ready;
  integer f;

  always @(*) begin
    pool_free_first = {POOL{1'b0}};
    for (f = POOL - 1; f >= 0; f = f - 1) begin
      if (!pool_valid_reg[f]) begin
        pool_free_first = {{POOL - 1{1'b0}}, 1'b1} << f;
      end
    end
    for (f = 0; f < POOL; f = f + 1) begin
      pool_ready[f] = pool_valid_reg[f] && ~|pool_wait_reg[f];
    end
  end

  wire [POOL-1:0] pool_take_vec = take_snp ? ({{POOL - 1{1'b0}}, 1'b1} << off_snp_idx_reg) :
      {POOL{1'b0}};
  wire [POOL-1:0] pool_alloc_vec = s1_valid_reg ? pool_free_first : {POOL{1'b0}};

  always @(posedge clk) begin
    if (clear) begin
      pool_valid_reg <= {POOL{1'b0}};
      pool_count_reg <= 4'd0;
    end else begin
      pool_valid_reg <= (pool_valid_reg & ~pool_take_vec) | pool_alloc_vec;
      pool_count_reg <= pool_count_reg + {3'd0, s1_valid_reg} - {3'd0, take_snp};
    end
  end

  integer p;
  integer q;

  always @(posedge clk) begin
    for (p = 0; p < POOL; p = p + 1) begin
      if (pool_alloc_vec[p]) begin
        pool_wait_reg[p]  <= s1_wait;
        pool_msg_reg[p]   <= s1_msg_reg;
        pool_older_reg[p] <= pool_valid_reg & ~pool_take_vec;
      end else begin
        pool_wait_reg[p] <= pool_wait_reg[p] & ~go_pop_vec;
        for (q = 0; q < POOL; q = q + 1) begin
          if (pool_alloc_vec[q]) begin
            pool_older_reg[p][q] <= 1'b0;
          end
        end
      end
    end
  end

  // SNOOP RESPONSE QUEUE
  reg [`GSL_CM_W-1:0] srsp_msg_reg[0:1];
  reg srsp_head_reg;

  always @(posedge clk) begin
    if (clear) begin
      srsp_count_reg <= 2'd0;
      srsp_head_reg  <= 1'b0;
    end else begin
      srsp_count_reg <= srsp_count_reg + {1'b0, srsp_push} - {1'b0, take_srsp};
      srsp_head_reg  <= srsp_head_reg ^ take_srsp;
    end
  end

  always @(posedge clk) begin
    if (srsp_push) begin
      srsp_msg_reg[srsp_head_reg^srsp_count_reg[0]] <= coh_srsp_tx_msg;
    end
  end

  // NEXT BUNDLE
  // A bundle is built when the offer was granted or is not valid. It holds the
  // next GO, the oldest ready snoop and the next SRSP, each only while its
  // credits are there, so that no message waits on another one's credits.
  wire rsp_one = |cr_rsp;
  wire rsp_two = cr_rsp >= 9'd2;
  wire snp_one = |cr_snp;

  wire go_have = go_count_reg > {6'd0, take_go};
  wire srsp_pick = srsp_head_reg ^ take_srsp;
  wire srsp_have = srsp_count_reg > {1'b0, take_srsp};

  // Both choices of each member, with and without this cycle's grant, come
  // from registers alone. The grant, late in the cycle, only picks one.
  wire [POOL-1:0] off_snp_vec = off_snp_reg ? ({{POOL - 1{1'b0}}, 1'b1} << off_snp_idx_reg) :
      {POOL{1'b0}};
  wire [POOL-1:0] keep_cand = pool_ready;
  wire [POOL-1:0] take_cand = pool_ready & ~off_snp_vec;
  reg [PW-1:0] keep_idx;
  reg [PW-1:0] take_idx;
  integer c;

  always @(*) begin
    keep_idx = {PW{1'b0}};
    take_idx = {PW{1'b0}};
    for (c = 0; c < POOL; c = c + 1) begin
      if (keep_cand[c] && ~|(keep_cand & pool_older_reg[c])) begin
        keep_idx = c[PW-1:0];
      end
      if (take_cand[c] && ~|(take_cand & pool_older_reg[c])) begin
        take_idx = c[PW-1:0];
      end
    end
  end

  wire [GW-1:0] go_head_next = go_head_reg + {{GW - 1{1'b0}}, 1'b1};
  wire [`GSL_CM_W-1:0] go_keep_msg = go_msg_reg[go_head_reg];
  wire [`GSL_CM_W-1:0] go_take_msg = go_msg_reg[go_head_next];
  wire [`GSL_CM_W-1:0] snp_keep_msg = pool_msg_reg[keep_idx];
  wire [`GSL_CM_W-1:0] snp_take_msg = pool_msg_reg[take_idx];

  wire [PW-1:0] snp_sel_idx = take_snp ? take_idx : keep_idx;
  wire snp_avail = take_snp ? |take_cand : |keep_cand;

  wire new_go = go_have && rsp_one;
  wire new_srsp = srsp_have && (new_go ? rsp_two : rsp_one);
  wire new_snp = snp_avail && snp_one;
  wire build = granted || !off_valid_reg;

  // Stream order in the bundle: GO, SNP, SRSP.
  wire [2*UW-1:0] go_units = message_units(
      `GSL_OP_GO, take_go ? go_take_msg : go_keep_msg, cr_agent_id
  );
  wire [2*UW-1:0] snp_units = message_units(
      `GSL_OP_SNP, take_snp ? snp_take_msg : snp_keep_msg, cr_agent_id
  );
  wire [2*UW-1:0] srsp_units = message_units(`GSL_OP_SRSP, srsp_msg_reg[srsp_pick], cr_agent_id);

  wire [UW-1:0] srsp_unit = srsp_units[UW-1:0];
  wire unused_srsp_line = ^srsp_units[2*UW-1:UW];
  reg [5*UW-1:0] new_units;
  reg [2:0] new_count;

  always @(*) begin
    case ({
      new_go, new_snp, new_srsp
    })
      3'b111:  new_units = {srsp_unit, snp_units, go_units};
      3'b110:  new_units = {{UW{1'b0}}, snp_units, go_units};
      3'b101:  new_units = {{2 * UW{1'b0}}, srsp_unit, go_units};
      3'b100:  new_units = {{3 * UW{1'b0}}, go_units};
      3'b011:  new_units = {{2 * UW{1'b0}}, srsp_unit, snp_units};
      3'b010:  new_units = {{3 * UW{1'b0}}, snp_units};
      3'b001:  new_units = {{4 * UW{1'b0}}, srsp_unit};
      default: new_units = {5 * UW{1'b0}};
    endcase
    new_count = (new_go ? 3'd2 : 3'd0) + (new_snp ? 3'd2 : 3'd0) + {2'd0, new_srsp};
  end

  // An offer whose credits have run short is withdrawn for one cycle, with
  // its contents kept, and then rebuilt from what the credits cover.
  wire off_rsp_short = (off_go_reg || off_srsp_reg) &&
      ((off_go_reg && off_srsp_reg) ? !rsp_two : !rsp_one);
  wire off_stuck = off_valid_reg && !granted && (off_rsp_short || (off_snp_reg && !snp_one));

  reg [5*UW-1:0] off_units_reg;
  reg [2:0] off_count_reg;

  always @(posedge clk) begin
    if (clear) begin
      off_valid_reg <= 1'b0;
      off_go_reg <= 1'b0;
      off_snp_reg <= 1'b0;
      off_srsp_reg <= 1'b0;
      off_snp_idx_reg <= {PW{1'b0}};
      off_units_reg <= {5 * UW{1'b0}};
      off_count_reg <= 3'd0;
    end else if (build) begin
      off_valid_reg <= new_go || new_snp || new_srsp;
      off_go_reg <= new_go;
      off_snp_reg <= new_snp;
      off_srsp_reg <= new_srsp;
      off_snp_idx_reg <= snp_sel_idx;
      off_units_reg <= new_units;
      off_count_reg <= new_count;
    end else if (off_stuck) begin
      off_valid_reg <= 1'b0;
    end
  end

  // OFFER
  wire off_two = off_count_reg >= 3'd2;

  assign cm_res_valid = off_valid_reg;
  assign cm_res_hdr = off_units_reg[2*UW-1:0];
  assign cm_res_hdr_units = off_two ? 2'd2 : off_count_reg[1:0];
  assign cm_res_inl = off_units_reg[5*UW-1:2*UW];
  assign cm_res_inl_units = off_two ? (off_count_reg[1:0] - 2'd2) : 2'd0;
  assign cm_res_chan = {off_snp_reg, 2'b00, off_go_reg || off_srsp_reg, 1'b0};
  assign cm_res_class = off_snp_reg ? `GSL_MC_SNP : `GSL_MC_RSP;
  assign cm_res_rsp2 = off_go_reg && off_srsp_reg;

  // STATUS
  assign co_go_count = go_count_reg;
  assign co_pool_count = pool_count_reg;
  assign co_go_sent = take_go;
  assign co_tx_held = {3'd0, go_count_reg} + {6'd0, pool_count_reg} + {9'd0, s1_valid_reg} +
      {8'd0, srsp_count_reg};

endmodule
