// Slot calendar of the transmit packer: arbitration, reservations and flit numbering.
`include "gsl_defs.vh"
module gsl_xfr_cal #(
    parameter REPLAY_DEPTH = 256
) (
    input  wire                   clk,
    input  wire                   rst,
    input  wire                   link_rst,
    input  wire [  `GSL_LS_W-1:0] ls_state,
    // OFFERS, WR
    input  wire                   wr_res_valid,
    input  wire [            1:0] wr_res_hdr_units,
    input  wire [            1:0] wr_res_inl_units,
    input  wire                   wr_res_row_en,
    input  wire                   wr_res_row_be,
    input  wire [            7:0] wr_res_row,
    input  wire [  `GSL_CH_W-1:0] wr_res_chan,
    input  wire [  `GSL_MC_W-1:0] wr_res_class,
    output wire                   wr_res_grant,
    // OFFERS, RD
    input  wire                   rd_res_valid,
    input  wire [            1:0] rd_res_hdr_units,
    input  wire [            1:0] rd_res_inl_units,
    input  wire                   rd_res_row_en,
    input  wire [  `GSL_CH_W-1:0] rd_res_chan,
    input  wire [  `GSL_MC_W-1:0] rd_res_class,
    output wire                   rd_res_grant,
    // OFFERS, RSP0
    input  wire                   rsp0_res_valid,
    input  wire [            1:0] rsp0_res_hdr_units,
    input  wire [            1:0] rsp0_res_inl_units,
    input  wire                   rsp0_res_row_en,
    input  wire                   rsp0_res_row_be,
    input  wire [            7:0] rsp0_res_row,
    input  wire [  `GSL_CH_W-1:0] rsp0_res_chan,
    input  wire [  `GSL_MC_W-1:0] rsp0_res_class,
    output wire                   rsp0_res_grant,
    // OFFERS, RSP1
    input  wire                   rsp1_res_valid,
    input  wire [            1:0] rsp1_res_hdr_units,
    input  wire [            1:0] rsp1_res_inl_units,
    input  wire                   rsp1_res_row_en,
    input  wire                   rsp1_res_row_be,
    input  wire [            7:0] rsp1_res_row,
    input  wire [  `GSL_CH_W-1:0] rsp1_res_chan,
    input  wire [  `GSL_MC_W-1:0] rsp1_res_class,
    output wire                   rsp1_res_grant,
    // OFFERS, MGT
    input  wire                   mgt_res_valid,
    input  wire [            1:0] mgt_res_hdr_units,
    input  wire [            1:0] mgt_res_inl_units,
    input  wire                   mgt_res_row_en,
    input  wire [  `GSL_CH_W-1:0] mgt_res_chan,
    input  wire [  `GSL_MC_W-1:0] mgt_res_class,
    input  wire                   mgt_res_stamp,
    input  wire                   mgt_res_tsync_rsp,
    output wire                   mgt_res_grant,
    // OFFERS, CM
    input  wire                   cm_res_valid,
    input  wire [            1:0] cm_res_hdr_units,
    input  wire [            1:0] cm_res_inl_units,
    input  wire                   cm_res_row_en,
    input  wire [  `GSL_CH_W-1:0] cm_res_chan,
    input  wire [  `GSL_MC_W-1:0] cm_res_class,
    input  wire                   cm_res_rsp2,
    output wire                   cm_res_grant,
    // COHERENCE SLOT CLAIMS
    input  wire                   cm_claim_go,         // GO or SRSP taken, slot t+17
    input  wire                   cm_claim_snp,        // snoop taken last cycle, slot t+17
    input  wire                   cm_go_pend,          // GO or SRSP waiting on its port
    output wire                   xt_cm_go_slot,
    output wire                   xt_cm_snp_slot,
    // CREDITS
    input  wire [`GSL_CRED_W-1:0] cr_req,
    input  wire [`GSL_CRED_W-1:0] cr_rsp,
    input  wire [`GSL_CRED_W-1:0] cr_dat,
    input  wire [            3:0] cr_mgt,
    input  wire [`GSL_CRED_W-1:0] cr_snp,
    output wire [            1:0] xt_take_req,
    output wire [            2:0] xt_take_rsp,
    output wire [            1:0] xt_take_dat,
    output wire                   xt_take_mgt,
    output wire                   xt_take_snp,
    output reg                    xt_credit_stall,
    // LINK TX
    output wire [           13:0] xt_busy_ahead,
    input  wire                   lt_stop,
    input  wire [ `GSL_SEQ_W-1:0] lt_acked_seq,
    input  wire                   lt_gap_req,
    // SHORT UNITS, GRANT CYCLE
    output wire                   pa_mgt_en,
    output wire [            4:0] pa_mgt_pos,
    output wire                   pa_cm_en,
    output wire [            4:0] pa_cm_pos,
    output wire                   pa_rsp0_en,
    output wire [            4:0] pa_rsp0_pos,
    output wire                   pa_rsp1_en,
    output wire [            4:0] pa_rsp1_pos,
    output wire                   pa_row_rsp1,
    // SHORT UNITS, CYCLE AFTER THE GRANT
    output reg                    pb_rd_en,
    output reg  [            4:0] pb_rd_pos,
    output reg                    pb_wr_en,
    output reg  [            4:0] pb_wr_pos,
    output reg                    pb_row_en,
    output reg  [            4:0] pb_row_pos,
    // FLIT RECORD
    output reg                    rec_valid,
    output reg  [            1:0] rec_idx,
    output reg  [ `GSL_SEQ_W-1:0] rec_seq,
    output reg                    rec_cu,
    output reg                    rec_new_en,
    output reg                    rec_new_reg,
    output reg                    rec_new_be,
    output reg  [            5:0] rec_new_be_lo,
    output reg  [            5:0] rec_new_row_lo,
    output reg                    rec_fetch_wr,
    output reg  [            7:0] rec_fetch_idx,
    output reg                    rec_cont_en,
    output reg                    rec_cont_reg,
    output reg  [            1:0] rec_cont_m,
    output reg  [            2:0] rec_cont_be_n,
    output reg  [            4:0] rec_cont_row_lo,
    output reg  [            5:0] rec_cont_end,
    output reg                    rec_stamp_en,
    output reg                    rec_stamp_rsp,
    output reg  [            4:0] rec_stamp_slot
);

  localparam [12:0] REP_OPEN = REPLAY_DEPTH;
  localparam [12:0] REP_ROW = REPLAY_DEPTH - 2;
  localparam [5:0] LAST = `GSL_UNITS;
  localparam [2:0] CM_MAX = 3'd5;
  // A row continuing into a claimed flit leaves it room for CM_MAX units
  // after a credit unit.
  localparam [6:0] CLAIM_REM = {1'b0, LAST} - {4'd0, CM_MAX} - 7'd1;

  // Class bits {DCPL, WRITE, READ} of the per-flit caps on message ends.
  function [2:0] cap_bits;
    input [`GSL_MC_W-1:0] cls;
    begin
      cap_bits = {cls == `GSL_MC_DCPL, cls == `GSL_MC_WRITE, cls == `GSL_MC_READ};
    end
  endfunction

  // CALENDAR STATE
  reg [17:0] start_reg;  // bit k: a flit's beat 0 at cycle t+k
  reg [13:0] busy_reg;
  reg [`GSL_SEQ_W-1:0] next_seq_reg;
  reg [`GSL_SEQ_W-1:0] cont_seq_reg;  // pending continuation flit
  reg cont_rsel_reg;
  reg [2:0] cont_hi_reg;
  reg cont_be_reg;
  reg [`GSL_MC_W-1:0] cont_class_reg;
  reg [5:0] cont_k_reg;  // message units sent before it
  reg [5:0] cont_rem_reg;  // message units from it on
  reg [1:0] cont_m_reg;
  reg row_par_reg;
  reg [1:0] rec_count_reg;
  reg row_turn_reg;  // 1: wr has the row position first
  reg ax_turn_reg;  // 1: rd first
  reg na_turn_reg;  // 1: cm first on RSP credits
  reg gap_req_reg;
  reg gap_pend_reg;
  reg gap_armed_reg;
  reg rd_seen_reg;  // read offered last cycle
  reg [2:0] rd_seen_hi_reg;
  reg claim16_reg;  // slot t+16 claimed by a coherence message
  reg claim15_reg;
  reg claim14_reg;

  // PRECOMPUTE REGISTERS
  reg p_ok_reg;
  reg p_axi_reg;
  reg [`GSL_SEQ_W-1:0] p_seq1_reg;
  reg [`GSL_SEQ_W-1:0] p_seq2_reg;
  reg [`GSL_SEQ_W-1:0] p_seq3_reg;
  reg p_cu1_reg;
  reg p_g_mgt_reg;
  reg p_g_cm_reg;
  reg p_g_r0s_reg;
  reg p_g_r1s_reg;
  reg [4:0] p_pos_mgt_reg;
  reg [4:0] p_pos_cm_reg;
  reg [4:0] p_pos_r0_reg;
  reg [4:0] p_pos_r1_reg;
  reg [4:0] p_pos_b_reg;
  reg p_narow_reg;
  reg p_narow_r1_reg;
  reg p_narow_held_reg;
  reg [2:0] p_narow_hi_reg;
  reg p_narow_be_reg;
  reg [`GSL_MC_W-1:0] p_narow_class_reg;
  reg [6:0] p_narow_rem_reg;  // units past the flit with nothing ahead of it
  reg [15:0] p_room_ge_reg;
  reg [2:0] p_flags_reg;
  reg p_rep_open_reg;
  reg p_rep_row_reg;
  reg p_req1_reg;
  reg p_req2_reg;
  reg p_dat1_reg;
  reg p_dat2_reg;
  reg p_stall_reg;

  // P STAGE, SLOT T+15
  wire p_cont = start_reg[15];
  wire p_full = start_reg[15] & start_reg[17];
  wire p_fresh = ~|start_reg[17:14];
  wire [`GSL_SEQ_W-1:0] p_seq = p_cont ? cont_seq_reg : next_seq_reg;
  wire p_cu = p_seq[2:0] == 3'd0;
  wire [5:0] p_fill = p_cont ? ({5'd0, p_cu} + cont_rem_reg) : {5'd0, p_cu};
  // The rising edge of lt_gap_req already blocks the slot decided in its
  // cycle, so no grant follows the request. lt_stop is applied in the D stage
  // only, so the first grant comes in the first cycle that lt_stop is low.
  wire gap_rise = lt_gap_req & ~gap_req_reg;
  // A claimed slot is opened even while a gap is pending, and the slot just
  // ahead of it is not opened fresh, because that flit would cover it.
  wire p_gap_block = (gap_pend_reg | gap_rise) & ~claim15_reg;
  wire p_slot_ok = (p_fresh | (p_cont & ~p_full)) & ~p_gap_block &
      ~(claim16_reg & ~p_cont);
  wire [2:0] p_flags0 = p_cont ? cap_bits(cont_class_reg) : 3'b000;

  wire st_boot = ls_state == `GSL_LS_BOOT;
  wire st_all = (ls_state == `GSL_LS_CAP) | (ls_state == `GSL_LS_ACTIVE) |
      (ls_state == `GSL_LS_RSTPREP);
  wire st_mgt = st_boot | st_all;

  // A row message may end in either of the next two flits, so it is checked
  // against the replay limit two flits ahead.
  wire [`GSL_SEQ_W-1:0] p_out = p_seq - lt_acked_seq;
  wire p_rep_open = p_cont | ({1'b0, p_out} <= REP_OPEN);
  wire p_rep_row = {1'b0, p_out} <= REP_ROW;

  // credit levels
  wire req1 = |cr_req;
  wire req2 = cr_req >= 9'd2;
  wire dat1 = |cr_dat;
  wire dat2 = cr_dat >= 9'd2;
  wire [4:0] rsp_ge = {cr_rsp >= 9'd4, cr_rsp >= 9'd3, cr_rsp >= 9'd2, |cr_rsp, 1'b1};
  wire mgt1 = |cr_mgt;
  wire snp1 = |cr_snp;

  // unit counts of the heads
  wire [2:0] mgt_hi = {1'b0, mgt_res_hdr_units} + {1'b0, mgt_res_inl_units};
  wire [2:0] cm_hi = {1'b0, cm_res_hdr_units} + {1'b0, cm_res_inl_units};
  wire [2:0] r0_hi = {1'b0, rsp0_res_hdr_units} + {1'b0, rsp0_res_inl_units};
  wire [2:0] r1_hi = {1'b0, rsp1_res_hdr_units} + {1'b0, rsp1_res_inl_units};

  // cap classes
  wire [2:0] mgt_cap = cap_bits(mgt_res_class);
  wire [2:0] cm_cap = cap_bits(cm_res_class);
  wire [2:0] r0_cap = cap_bits(rsp0_res_class);
  wire [2:0] r1_cap = cap_bits(rsp1_res_class);

  // RSP credits, taken in turn by cm and the responses
  // A cm bundle of a GO and an SRSP takes two RSP credits.
  wire [2:0] cm_rsp_n = (cm_res_valid & cm_res_chan[`GSL_CHB_RSP]) ? (cm_res_rsp2 ? 3'd2 : 3'd1) :
      3'd0;
  wire [2:0] r0_rsp_n = {2'd0, rsp0_res_valid & rsp0_res_chan[`GSL_CHB_RSP]};
  wire [2:0] r1_rsp_n = {2'd0, rsp1_res_valid & rsp1_res_chan[`GSL_CHB_RSP]};
  wire [2:0] cm_rsp_at = na_turn_reg ? cm_rsp_n : (cm_rsp_n + r0_rsp_n + r1_rsp_n);
  wire [2:0] r0_rsp_at = (na_turn_reg ? cm_rsp_n : 3'd0) + 3'd1;
  wire [2:0] r1_rsp_at = (na_turn_reg ? cm_rsp_n : 3'd0) + r0_rsp_n + 3'd1;
  wire cm_rsp_ok = rsp_ge[cm_rsp_at];
  wire r0_rsp_ok = rsp_ge[r0_rsp_at];
  wire r1_rsp_ok = rsp_ge[r1_rsp_at];

  wire mgt_cred = ~mgt_res_chan[`GSL_CHB_MGT] | mgt1;
  wire cm_cred = (~cm_res_chan[`GSL_CHB_RSP] | cm_rsp_ok) & (~cm_res_chan[`GSL_CHB_SNP] | snp1);
  wire r0_cred = ~rsp0_res_chan[`GSL_CHB_RSP] | r0_rsp_ok;
  wire r1_cred = ~rsp1_res_chan[`GSL_CHB_RSP] | r1_rsp_ok;

  // short messages in stream order: mgt, cm, rsp0, rsp1
  // Slot, state and replay limit gate every message alike, so they are
  // applied after the position sums rather than ahead of them.
  wire mgt_gate = p_slot_ok & st_mgt & p_rep_open;
  wire na_gate = p_slot_ok & st_all & p_rep_open;
  wire row_gate = p_slot_ok & st_all & p_rep_row;

  // In a claimed slot mgt leaves room for the largest coherence bundle.
  wire [6:0] mgt_claim_end = {1'b0, p_fill} + {4'd0, mgt_hi} + {4'd0, CM_MAX};
  wire mgt_fit = ~claim15_reg | (mgt_claim_end <= {1'b0, LAST});
  wire mgt_elig = mgt_res_valid & ~mgt_res_row_en & mgt_cred & ~|(mgt_cap & p_flags0) & mgt_fit;
  wire [2:0] p_flags1 = p_flags0 | (mgt_elig ? mgt_cap : 3'b000);
  wire cm_elig = cm_res_valid & ~cm_res_row_en & cm_cred & ~|(cm_cap & p_flags1);
  wire [2:0] p_flags2 = p_flags1 | (cm_elig ? cm_cap : 3'b000);
  wire r0s_elig = rsp0_res_valid & ~rsp0_res_row_en & r0_cred & ~|(r0_cap & p_flags2);
  wire [2:0] p_flags3 = p_flags2 | (r0s_elig ? r0_cap : 3'b000);
  wire r1s_elig = rsp1_res_valid & ~rsp1_res_row_en & r1_cred & ~|(r1_cap & p_flags3);
  wire r0r_elig = rsp0_res_valid & rsp0_res_row_en & r0_cred;
  wire r1r_elig = rsp1_res_valid & rsp1_res_row_en & r1_cred;

  // Positions are prefix sums over the eligible messages, so a message that
  // does not fit also stops every later one and no position moves.
  wire [5:0] s1 = p_fill + (mgt_elig ? {3'd0, mgt_hi} : 6'd0);
  wire [5:0] s2 = s1 + (cm_elig ? {3'd0, cm_hi} : 6'd0);
  wire [5:0] s3 = s2 + (r0s_elig ? {3'd0, r0_hi} : 6'd0);
  wire [5:0] s4p = s3 + (r1s_elig ? {3'd0, r1_hi} : 6'd0);
  wire [6:0] r0r_end = {1'b0, s4p} + {4'd0, r0_hi};
  wire [6:0] r1r_end = {1'b0, s3} + {4'd0, r1_hi};

  wire g_mgt_p = mgt_elig & (s1 <= LAST) & mgt_gate;
  wire g_cm_p = cm_elig & (s2 <= LAST) & na_gate;
  wire g_r0s_p = r0s_elig & (s3 <= LAST) & na_gate;

  // Row position: one row message per flit, placed last, wr and the responses
  // in turn. Its header and inline units must fit in the flit, so only byte
  // enables and row units continue into the next flits.
  wire wr_row_pred = wr_res_valid & wr_res_row_en & st_all & p_slot_ok & p_rep_row &
      (~wr_res_chan[`GSL_CHB_REQ] | req1) & (~wr_res_chan[`GSL_CHB_DAT] | dat1);
  // A response row leaves room for the read in its flit. Otherwise, under
  // reads both ways, the side whose completions fill the flits also starves
  // its own reads, and the two directions drift apart. The next read is
  // offered only in the grant cycle of the next flit, so the offer of the
  // previous cycle stands in for it.
  wire [2:0] rd_hi_now = {1'b0, rd_res_hdr_units} + {1'b0, rd_res_inl_units};
  wire rd_near = rd_res_valid | rd_seen_reg;
  wire [2:0] rd_keep = (rd_near & (~rd_res_chan[`GSL_CHB_REQ] | req1)) ?
      (rd_res_valid ? rd_hi_now : rd_seen_hi_reg) : 3'd0;
  wire [6:0] row_last = {1'b0, LAST} - {4'd0, rd_keep};
  wire r0r_want = r0r_elig & (r0r_end <= row_last) & row_gate;
  wire r1r_want = r1r_elig & g_r0s_p & (r1r_end <= row_last) & row_gate;
  wire na_want = r0r_want | r1r_want;
  wire na_hold = wr_row_pred & row_turn_reg;
  wire g_r0r_p = r0r_want & ~na_hold;
  wire na_row = na_want & ~na_hold;
  wire g_r1s_p = r1s_elig & na_gate & (rsp0_res_row_en ? g_r0r_p : (g_r0s_p & (s4p <= LAST)));

  wire [5:0] s4 = g_r1s_p ? s4p : (g_r0s_p ? s3 : (g_cm_p ? s2 : (g_mgt_p ? s1 : p_fill)));
  wire [2:0] na_hi = g_r0r_p ? r0_hi : r1_hi;
  wire na_be = g_r0r_p ? rsp0_res_row_be : rsp1_res_row_be;
  wire [5:0] p_used = s4 + (na_row ? {3'd0, na_hi} : 6'd0);
  wire [5:0] p_room = LAST - p_used;
  wire [2:0] p_flags = p_flags0 | (g_mgt_p ? mgt_cap : 3'b000) | (g_cm_p ? cm_cap : 3'b000) |
      (g_r0s_p ? r0_cap : 3'b000) | (g_r1s_p ? r1_cap : 3'b000);
  wire [6:0] na_rem = {1'b0, s4} + {4'd0, na_hi} + (na_be ? 7'd5 : 7'd1);

  wire p_stall = (mgt_res_valid & mgt_gate & ~mgt_cred) |
      (na_gate & ((cm_res_valid & ~cm_cred) | (rsp0_res_valid & ~r0_cred) |
                  (rsp1_res_valid & ~r1_cred)));

  // Each source takes only the credits of its own channels.
  wire unused_chan = &{1'b0, wr_res_chan[`GSL_CHB_RSP], wr_res_chan[`GSL_CHB_MGT],
      wr_res_chan[`GSL_CHB_SNP], rd_res_chan[`GSL_CHB_RSP], rd_res_chan[`GSL_CHB_MGT],
      rd_res_chan[`GSL_CHB_SNP], rsp0_res_chan[`GSL_CHB_REQ], rsp0_res_chan[`GSL_CHB_DAT],
      rsp0_res_chan[`GSL_CHB_MGT], rsp0_res_chan[`GSL_CHB_SNP], rsp1_res_chan[`GSL_CHB_REQ],
      rsp1_res_chan[`GSL_CHB_DAT], rsp1_res_chan[`GSL_CHB_MGT], rsp1_res_chan[`GSL_CHB_SNP],
      mgt_res_chan[`GSL_CHB_REQ], mgt_res_chan[`GSL_CHB_RSP], mgt_res_chan[`GSL_CHB_DAT],
      mgt_res_chan[`GSL_CHB_SNP], cm_res_chan[`GSL_CHB_REQ], cm_res_chan[`GSL_CHB_DAT],
      cm_res_chan[`GSL_CHB_MGT]};

  reg [15:0] room_ge;
  integer k;
  always @* begin
    for (k = 0; k < 16; k = k + 1) begin
      room_ge[k] = p_room >= k[5:0];
    end
  end

  always @(posedge clk) begin
    if (rst | link_rst) begin
      p_ok_reg          <= 1'b0;
      p_axi_reg         <= 1'b0;
      p_seq1_reg        <= {`GSL_SEQ_W{1'b0}};
      p_seq2_reg        <= {`GSL_SEQ_W{1'b0}};
      p_seq3_reg        <= {`GSL_SEQ_W{1'b0}};
      p_cu1_reg         <= 1'b0;
      p_g_mgt_reg       <= 1'b0;
      p_g_cm_reg        <= 1'b0;
      p_g_r0s_reg       <= 1'b0;
      p_g_r1s_reg       <= 1'b0;
      p_pos_mgt_reg     <= 5'd0;
      p_pos_cm_reg      <= 5'd0;
      p_pos_r0_reg      <= 5'd0;
      p_pos_r1_reg      <= 5'd0;
      p_pos_b_reg       <= 5'd0;
      p_narow_reg       <= 1'b0;
      p_narow_r1_reg    <= 1'b0;
      p_narow_held_reg  <= 1'b0;
      p_narow_hi_reg    <= 3'd0;
      p_narow_be_reg    <= 1'b0;
      p_narow_class_reg <= {`GSL_MC_W{1'b0}};
      p_narow_rem_reg   <= 7'd0;
      p_room_ge_reg     <= 16'd0;
      p_flags_reg       <= 3'd0;
      p_rep_open_reg    <= 1'b0;
      p_rep_row_reg     <= 1'b0;
      p_req1_reg        <= 1'b0;
      p_req2_reg        <= 1'b0;
      p_dat1_reg        <= 1'b0;
      p_dat2_reg        <= 1'b0;
      p_stall_reg       <= 1'b0;
    end else begin
      p_ok_reg          <= p_slot_ok;
      p_axi_reg         <= p_slot_ok & st_all;
      p_seq1_reg        <= p_seq + 12'd1;
      p_seq2_reg        <= p_seq + 12'd2;
      p_seq3_reg        <= p_seq + 12'd3;
      p_cu1_reg         <= p_seq[2:0] == 3'd7;
      p_g_mgt_reg       <= g_mgt_p;
      p_g_cm_reg        <= g_cm_p;
      p_g_r0s_reg       <= g_r0s_p;
      p_g_r1s_reg       <= g_r1s_p;
      p_pos_mgt_reg     <= p_fill[4:0];
      p_pos_cm_reg      <= s1[4:0];
      p_pos_r0_reg      <= s2[4:0];
      p_pos_r1_reg      <= s3[4:0];
      p_pos_b_reg       <= s4[4:0];
      p_narow_reg       <= na_row;
      p_narow_r1_reg    <= ~g_r0r_p;
      p_narow_held_reg  <= na_want & na_hold;
      p_narow_hi_reg    <= na_hi;
      p_narow_be_reg    <= na_be;
      p_narow_class_reg <= g_r0r_p ? rsp0_res_class : rsp1_res_class;
      p_narow_rem_reg   <= na_rem;
      p_room_ge_reg     <= room_ge;
      p_flags_reg       <= p_flags;
      p_rep_open_reg    <= p_rep_open;
      p_rep_row_reg     <= p_rep_row;
      p_req1_reg        <= req1;
      p_req2_reg        <= req2;
      p_dat1_reg        <= dat1;
      p_dat2_reg        <= dat2;
      p_stall_reg       <= p_stall;
    end
  end

  // D STAGE, SLOT T+14
  wire d_cont = start_reg[14];
  wire d_full = start_reg[14] & start_reg[16];
  wire d_fresh = ~|start_reg[17:13];
  wire d_ok = p_ok_reg & (d_cont | d_fresh) & ~lt_stop & ~rst & ~link_rst;

  // wr and rd against the registered facts of the slot
  wire [2:0] wr_hi = {1'b0, wr_res_hdr_units} + {1'b0, wr_res_inl_units};
  wire [2:0] rd_hi = {1'b0, rd_res_hdr_units} + {1'b0, rd_res_inl_units};
  wire [3:0] both_hi = {1'b0, wr_hi} + {1'b0, rd_hi};
  wire [2:0] wr_cap = cap_bits(wr_res_class);
  wire [2:0] rd_cap = cap_bits(rd_res_class);

  // COHERENCE SLOT CLAIMS
  // A GO or SRSP taken in cycle t is granted at t+3 into the flit at t+17,
  // and a snoop one cycle later, so the calendar must start a flit there
  // with room for the bundle. A row opened at t+14 would continue at t+16 and
  // cover it, so the port takes a GO or SRSP only where no row can open at
  // t+14, or where it was already waiting and rows are held back instead. A
  // row two flits ahead of a claimed slot must leave room in it. No claim is
  // taken while a gap is pending, so a stream of claims cannot starve it.
  wire go_slot_base = ~start_reg[16] & ~claim16_reg & ~(p_ok_reg & d_cont) & ~gap_pend_reg;
  wire row14_hold = cm_claim_snp | (cm_go_pend & go_slot_base & d_fresh);
  wire go_slot = go_slot_base & ~(p_ok_reg & d_fresh & ~row14_hold);
  wire snp_slot = ~start_reg[17] & ~cm_claim_snp & ~go_slot & ~gap_pend_reg;

  wire [2:0] rd_hi_live = rd_res_valid ? rd_hi : 3'd0;
  wire [2:0] wr_hi_short = (wr_res_valid & ~wr_res_row_en) ? wr_hi : 3'd0;
  wire [6:0] wr_rem_most = {2'd0, p_pos_b_reg} + {4'd0, wr_hi} + (wr_res_row_be ? 7'd5 : 7'd1) +
      {4'd0, rd_hi_live};
  wire [6:0] na_rem_most = p_narow_rem_reg + {4'd0, rd_hi_live} + {4'd0, wr_hi_short};
  wire wr_row_hold = row14_hold | (claim16_reg & (wr_rem_most > CLAIM_REM));
  wire na_row_hold = row14_hold | (claim16_reg & (na_rem_most > CLAIM_REM));

  assign xt_cm_go_slot  = go_slot;
  assign xt_cm_snp_slot = snp_slot;

  wire wr_place = wr_res_row_en ? (~p_narow_reg & p_rep_row_reg & ~wr_row_hold) :
      (p_rep_open_reg & ~|(wr_cap & p_flags_reg));
  wire rd_place = ~rd_res_row_en & p_rep_open_reg & ~|(rd_cap & p_flags_reg);
  wire wr_cred = (~wr_res_chan[`GSL_CHB_REQ] | p_req1_reg) & (~wr_res_chan[`GSL_CHB_DAT] | p_dat1_reg);
  wire rd_cred = (~rd_res_chan[`GSL_CHB_REQ] | p_req1_reg) & (~rd_res_chan[`GSL_CHB_DAT] | p_dat1_reg);
  wire wr_base = wr_res_valid & d_ok & p_axi_reg & wr_place & p_room_ge_reg[{1'b0, wr_hi}];
  wire rd_base = rd_res_valid & d_ok & p_axi_reg & rd_place & p_room_ge_reg[{1'b0, rd_hi}];
  wire wr_ok = wr_base & wr_cred;
  wire rd_ok = rd_base & rd_cred;
  wire both_cred = (~(wr_res_chan[`GSL_CHB_REQ] & rd_res_chan[`GSL_CHB_REQ]) | p_req2_reg) &
      (~(wr_res_chan[`GSL_CHB_DAT] & rd_res_chan[`GSL_CHB_DAT]) | p_dat2_reg);
  wire both_ok = p_room_ge_reg[both_hi] & both_cred & (wr_res_row_en | ~|(wr_cap & rd_cap));
  wire g_wr = wr_ok & (~rd_ok | both_ok | ~ax_turn_reg);
  wire g_rd = rd_ok & (~wr_ok | both_ok | ax_turn_reg);

  wire g_mgt = p_g_mgt_reg & d_ok;
  wire g_cm = p_g_cm_reg & d_ok;
  wire g_r0s = p_g_r0s_reg & d_ok;
  // rsp1 short rides only beside an rsp0 row, so it is held with that row.
  wire na_held = p_narow_reg & na_row_hold;
  wire g_r1s = p_g_r1s_reg & d_ok & ~(na_held & ~p_narow_r1_reg);
  wire g_na = p_narow_reg & d_ok & ~na_row_hold;
  wire g_r0 = g_r0s | (g_na & ~p_narow_r1_reg);
  wire g_r1 = g_r1s | (g_na & p_narow_r1_reg);
  wire any_g = g_wr | g_rd | g_mgt | g_cm | g_r0 | g_r1;

  assign wr_res_grant = g_wr;
  assign rd_res_grant = g_rd;
  assign rsp0_res_grant = g_r0;
  assign rsp1_res_grant = g_r1;
  assign mgt_res_grant = g_mgt;
  assign cm_res_grant = g_cm;

  assign xt_take_req = {1'b0, g_wr & wr_res_chan[`GSL_CHB_REQ]} +
      {1'b0, g_rd & rd_res_chan[`GSL_CHB_REQ]};
  assign xt_take_dat = {1'b0, g_wr & wr_res_chan[`GSL_CHB_DAT]} +
      {1'b0, g_rd & rd_res_chan[`GSL_CHB_DAT]};
  assign xt_take_rsp = {2'd0, g_r0 & rsp0_res_chan[`GSL_CHB_RSP]} +
      {2'd0, g_r1 & rsp1_res_chan[`GSL_CHB_RSP]} +
      (g_cm & cm_res_chan[`GSL_CHB_RSP] ? (cm_res_rsp2 ? 3'd2 : 3'd1) : 3'd0);
  assign xt_take_mgt = g_mgt & mgt_res_chan[`GSL_CHB_MGT];
  assign xt_take_snp = g_cm & cm_res_chan[`GSL_CHB_SNP];

  // Positions after wr and rd are picked from sums formed in parallel with
  // the grants, so only a mux follows the grant logic.
  wire [5:0] pos_wr_rd = {1'b0, p_pos_b_reg} + {3'd0, rd_hi};
  wire [5:0] pos_wr = g_rd ? pos_wr_rd : {1'b0, p_pos_b_reg};
  wire wr_short_g = g_wr & ~wr_res_row_en;
  wire [5:0] pos_na = {1'b0, p_pos_b_reg} + (g_rd ? {3'd0, rd_hi} : 6'd0) +
      (wr_short_g ? {3'd0, wr_hi} : 6'd0);

  wire [6:0] wr_rem0 = {2'd0, p_pos_b_reg} + {4'd0, wr_hi} + (wr_res_row_be ? 7'd5 : 7'd1);
  wire [6:0] wr_rem1 = wr_rem0 + {4'd0, rd_hi};
  wire [6:0] na_rem1 = p_narow_rem_reg + {4'd0, rd_hi};
  wire [6:0] na_rem2 = p_narow_rem_reg + {4'd0, wr_hi};
  wire [6:0] na_rem3 = p_narow_rem_reg + {3'd0, both_hi};

  // row message of the slot
  wire rm_wr = g_wr & wr_res_row_en;
  wire rm = rm_wr | g_na;
  wire [6:0] rm_rem = rm_wr ? (g_rd ? wr_rem1 : wr_rem0) :
      (g_rd ? (wr_short_g ? na_rem3 : na_rem1) : (wr_short_g ? na_rem2 : p_narow_rem_reg));
  wire [5:0] rm_pos = rm_wr ? pos_wr : pos_na;
  wire [2:0] rm_hi = rm_wr ? wr_hi : p_narow_hi_reg;
  wire rm_be = rm_wr ? wr_res_row_be : p_narow_be_reg;
  wire [5:0] rm_be_lo = rm_pos + {3'd0, rm_hi};
  wire [5:0] rm_row_lo = rm_be_lo + (rm_be ? 6'd4 : 6'd0);
  wire [5:0] cap1 = LAST - {5'd0, p_cu1_reg};
  wire rm_two = rm_rem > {1'b0, cap1};

  // continuation flit of the slot
  wire d_cu = cont_seq_reg[2:0] == 3'd0;
  wire [5:0] d_cap = LAST - {5'd0, d_cu};
  wire [5:0] c_be_top = {3'd0, cont_hi_reg} + 6'd4;
  wire [2:0] c_be_n = (cont_be_reg & (cont_k_reg < c_be_top)) ? c_be_top[2:0] - cont_k_reg[2:0] : 3'd0;

  wire d_fresh_open = d_fresh & any_g;
  wire d_open = d_cont | d_fresh_open;

  // STATE UPDATE
  wire [17:0] start_next = {1'b0, start_reg[17:1]} | {4'd0, d_fresh_open, 13'd0} |
      {rm & rm_two, 1'b0, rm, 15'd0};
  wire [13:0] busy_next = start_next[13:0] | {start_next[12:0], start_reg[0]};

  always @(posedge clk) begin
    if (rst | link_rst) begin
      start_reg       <= 18'd0;
      busy_reg        <= 14'd0;
      next_seq_reg    <= {`GSL_SEQ_W{1'b0}};
      cont_seq_reg    <= {`GSL_SEQ_W{1'b0}};
      cont_rsel_reg   <= 1'b0;
      cont_hi_reg     <= 3'd0;
      cont_be_reg     <= 1'b0;
      cont_class_reg  <= {`GSL_MC_W{1'b0}};
      cont_k_reg      <= 6'd0;
      cont_rem_reg    <= 6'd0;
      cont_m_reg      <= 2'd0;
      row_par_reg     <= 1'b0;
      rec_count_reg   <= 2'd0;
      row_turn_reg    <= 1'b0;
      ax_turn_reg     <= 1'b0;
      na_turn_reg     <= 1'b0;
      gap_pend_reg    <= 1'b0;
      gap_armed_reg   <= 1'b0;
      rd_seen_reg     <= 1'b0;
      rd_seen_hi_reg  <= 3'd0;
      claim16_reg     <= 1'b0;
      claim15_reg     <= 1'b0;
      claim14_reg     <= 1'b0;
      xt_credit_stall <= 1'b0;
    end else begin
      start_reg     <= start_next;
      busy_reg      <= busy_next;
      gap_armed_reg <= gap_pend_reg;
      rd_seen_reg   <= rd_res_valid;
      claim16_reg   <= cm_claim_go | cm_claim_snp;
      claim15_reg   <= claim16_reg;
      claim14_reg   <= claim15_reg;
      if (rd_res_valid) begin
        rd_seen_hi_reg <= rd_hi_now;
      end

      // gap: both cycles of a free slot stay empty
      if (gap_pend_reg & gap_armed_reg & d_fresh & ~claim14_reg & ~claim15_reg) begin
        gap_pend_reg <= 1'b0;
      end else if (gap_rise) begin
        gap_pend_reg <= 1'b1;
      end

      if (rm) begin
        next_seq_reg <= rm_two ? p_seq3_reg : p_seq2_reg;
      end else if (d_fresh_open) begin
        next_seq_reg <= p_seq1_reg;
      end

      if (rm) begin
        cont_seq_reg   <= p_seq1_reg;
        cont_rsel_reg  <= row_par_reg;
        cont_hi_reg    <= rm_hi;
        cont_be_reg    <= rm_be;
        cont_class_reg <= rm_wr ? wr_res_class : p_narow_class_reg;
        cont_k_reg     <= LAST - rm_pos;
        cont_rem_reg   <= rm_rem[5:0];
        cont_m_reg     <= {1'b0, p_cu1_reg} + 2'd1;
        row_par_reg    <= ~row_par_reg;
      end else if (d_full) begin
        cont_seq_reg <= p_seq1_reg;
        cont_k_reg   <= cont_k_reg + d_cap;
        cont_rem_reg <= cont_rem_reg - d_cap;
        cont_m_reg   <= cont_m_reg + {1'b0, p_cu1_reg} + 2'd1;
      end

      if (d_open) begin
        rec_count_reg <= rec_count_reg + 2'd1;
      end

      // turns pass after each contended grant
      if (d_ok) begin
        if (g_na) begin
          row_turn_reg <= 1'b1;
        end else if (rm_wr | p_narow_held_reg) begin
          row_turn_reg <= 1'b0;
        end
        if (g_wr & ~g_rd) begin
          ax_turn_reg <= 1'b1;
        end else if (g_rd & ~g_wr) begin
          ax_turn_reg <= 1'b0;
        end
        if (g_cm & ~g_r0) begin
          na_turn_reg <= 1'b0;
        end else if (g_r0 & ~g_cm) begin
          na_turn_reg <= 1'b1;
        end
      end

      xt_credit_stall <= d_ok & ((wr_base & ~wr_cred) | (rd_base & ~rd_cred) | p_stall_reg);
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      gap_req_reg <= 1'b0;
    end else begin
      gap_req_reg <= lt_gap_req;
    end
  end

  assign xt_busy_ahead = busy_reg;

  // SHORT UNIT PLACEMENT
  assign pa_mgt_en = g_mgt;
  assign pa_mgt_pos = p_pos_mgt_reg;
  assign pa_cm_en = g_cm;
  assign pa_cm_pos = p_pos_cm_reg;
  assign pa_rsp0_en = g_r0s;
  assign pa_rsp0_pos = p_pos_r0_reg;
  assign pa_rsp1_en = g_r1s;
  assign pa_rsp1_pos = p_pos_r1_reg;
  assign pa_row_rsp1 = p_narow_r1_reg;

  always @(posedge clk) begin
    if (rst | link_rst) begin
      pb_rd_en   <= 1'b0;
      pb_rd_pos  <= 5'd0;
      pb_wr_en   <= 1'b0;
      pb_wr_pos  <= 5'd0;
      pb_row_en  <= 1'b0;
      pb_row_pos <= 5'd0;
    end else begin
      pb_rd_en   <= g_rd;
      pb_rd_pos  <= p_pos_b_reg;
      pb_wr_en   <= g_wr;
      pb_wr_pos  <= pos_wr[4:0];
      pb_row_en  <= g_na;
      pb_row_pos <= pos_na[4:0];
    end
  end

  // FLIT RECORD
  always @(posedge clk) begin
    if (rst | link_rst) begin
      rec_valid       <= 1'b0;
      rec_idx         <= 2'd0;
      rec_seq         <= {`GSL_SEQ_W{1'b0}};
      rec_cu          <= 1'b0;
      rec_new_en      <= 1'b0;
      rec_new_reg     <= 1'b0;
      rec_new_be      <= 1'b0;
      rec_new_be_lo   <= 6'd0;
      rec_new_row_lo  <= 6'd0;
      rec_fetch_wr    <= 1'b0;
      rec_fetch_idx   <= 8'd0;
      rec_cont_en     <= 1'b0;
      rec_cont_reg    <= 1'b0;
      rec_cont_m      <= 2'd0;
      rec_cont_be_n   <= 3'd0;
      rec_cont_row_lo <= 5'd0;
      rec_cont_end    <= 6'd0;
      rec_stamp_en    <= 1'b0;
      rec_stamp_rsp   <= 1'b0;
      rec_stamp_slot  <= 5'd0;
    end else begin
      rec_valid       <= d_open;
      rec_idx         <= rec_count_reg;
      rec_seq         <= d_cont ? cont_seq_reg : next_seq_reg;
      rec_cu          <= d_cont ? d_cu : (next_seq_reg[2:0] == 3'd0);
      rec_new_en      <= rm;
      rec_new_reg     <= row_par_reg;
      rec_new_be      <= rm_be;
      rec_new_be_lo   <= rm_be_lo;
      rec_new_row_lo  <= rm_row_lo;
      rec_fetch_wr    <= rm_wr;
      rec_fetch_idx   <= rm_wr ? wr_res_row : (p_narow_r1_reg ? rsp1_res_row : rsp0_res_row);
      rec_cont_en     <= d_cont;
      rec_cont_reg    <= cont_rsel_reg;
      rec_cont_m      <= cont_m_reg;
      rec_cont_be_n   <= c_be_n;
      rec_cont_row_lo <= {4'd0, d_cu} + {2'd0, c_be_n};
      rec_cont_end    <= d_full ? LAST : ({5'd0, d_cu} + cont_rem_reg);
      rec_stamp_en    <= g_mgt & mgt_res_stamp;
      rec_stamp_rsp   <= mgt_res_tsync_rsp;
      rec_stamp_slot  <= p_pos_mgt_reg + {3'd0, mgt_res_hdr_units} + 5'd1;
    end
  end

endmodule
