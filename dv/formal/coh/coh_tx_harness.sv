// Formal harness of the coherence transmit side with a watched GO and snoop.
`include "gsl_defs.vh"
module coh_tx_harness #(
    parameter GO_DEPTH = 4,
    parameter POOL     = 4
) (
    input wire       clk,
    input wire       rst,
    input wire       link_rst,
    input wire       tx_open,
    input wire [8:0] cr_rsp,
    input wire [8:0] cr_snp,
    input wire       go_valid,
    input wire       go_watch,   // names the watched GO
    input wire       go_line,
    input wire       snp_valid,
    input wire       snp_watch,  // names the watched snoop
    input wire       snp_line,
    input wire       srsp_valid,
    input wire       grant,
    input wire       go_slot,
    input wire       snp_slot
);

  localparam UW = `GSL_UNIT_W;

  // MESSAGES
  // Only the transaction bit and one line bit are free. The unit compares
  // nothing but whole lines, so wider lines add no cases.
  function automatic [`GSL_CM_W-1:0] message;
    input watch;
    input line;
    begin
      message = {`GSL_CM_W{1'b0}};
      message[`GSL_CM_TXN] = {11'd0, watch};
      message[`GSL_CM_LINE] = {47'd0, line};
    end
  endfunction

  wire                  go_ready;
  wire                  snp_ready;
  wire                  srsp_ready;
  wire                  res_valid;
  wire [         127:0] res_hdr;
  wire [           1:0] res_hdr_units;
  wire [         191:0] res_inl;
  wire [           1:0] res_inl_units;
  wire [ `GSL_CH_W-1:0] res_chan;
  wire [ `GSL_MC_W-1:0] res_class;
  wire                  res_rsp2;
  wire [           6:0] go_count;
  wire [           3:0] pool_count;
  wire                  go_sent;
  wire                  snp_held;
  wire [           1:0] tx_drop;
  wire [           9:0] tx_held;

  gsl_coh_tx #(
      .GO_DEPTH(GO_DEPTH),
      .POOL    (POOL)
  ) dut (
      .clk              (clk),
      .rst              (rst),
      .link_rst         (link_rst),
      .tx_open          (tx_open),
      .cr_agent_id      ({`GSL_AGENT_W{1'b0}}),
      .cr_rsp           (cr_rsp),
      .cr_snp           (cr_snp),
      .coh_snp_tx_valid (snp_valid),
      .coh_snp_tx_ready (snp_ready),
      .coh_snp_tx_msg   (message(snp_watch, snp_line)),
      .coh_srsp_tx_valid(srsp_valid),
      .coh_srsp_tx_ready(srsp_ready),
      .coh_srsp_tx_msg  ({`GSL_CM_W{1'b0}}),
      .coh_go_tx_valid  (go_valid),
      .coh_go_tx_ready  (go_ready),
      .coh_go_tx_msg    (message(go_watch, go_line)),
      .cm_res_valid     (res_valid),
      .cm_res_hdr       (res_hdr),
      .cm_res_hdr_units (res_hdr_units),
      .cm_res_inl       (res_inl),
      .cm_res_inl_units (res_inl_units),
      .cm_res_chan      (res_chan),
      .cm_res_class     (res_class),
      .cm_res_rsp2      (res_rsp2),
      .cm_res_grant     (grant),
      .cm_claim_go      (),
      .cm_claim_snp     (),
      .cm_go_pend       (),
      .xt_cm_go_slot    (go_slot),
      .xt_cm_snp_slot   (snp_slot),
      .co_go_count      (go_count),
      .co_pool_count    (pool_count),
      .co_go_sent       (go_sent),
      .co_snp_held      (snp_held),
      .co_tx_drop       (tx_drop),
      .co_tx_held       (tx_held)
  );

  // RESET IN THE FIRST CYCLE
  reg started = 1'b0;

  always @(posedge clk) begin
    started <= 1'b1;
  end

  always @(*) begin
    if (!started) begin
      assume (rst);
    end
  end

  // CALENDAR
  // The calendar grants only an offered reservation.
  always @(*) begin
    assume (!grant || res_valid);
  end

  // GRANTED BUNDLE
  // A bundle holds a GO, a snoop and an SRSP in that order, each optional.
  wire [UW-1:0] unit0 = res_hdr[UW-1:0];
  wire [UW-1:0] unit2 = res_inl[UW-1:0];
  wire go_in_bundle = unit0[`GSL_HDR_OP] == `GSL_OP_GO;
  wire go_bundle_watch = unit0[4];
  wire snp_at0 = unit0[`GSL_HDR_OP] == `GSL_OP_SNP;
  wire snp_at2 = go_in_bundle && (unit2[`GSL_HDR_OP] == `GSL_OP_SNP) && (res_inl_units >= 2'd2);
  wire snp_bundle_watch = snp_at0 ? unit0[4] : unit2[4];
  wire go_left = grant && go_in_bundle;
  wire snp_left = grant && (snp_at0 || snp_at2);

  wire clear = rst || link_rst;
  wire go_push = go_valid && go_ready && tx_open;
  wire snp_push = snp_valid && snp_ready && tx_open;

  // WATCHED GO
  // The first GO pushed with the watch bit is watched. No other GO carries
  // the bit after it.
  localparam W_NONE = 2'd0;
  localparam W_HELD = 2'd1;
  localparam W_LEFT = 2'd2;
  localparam W_GONE = 2'd3;

  reg [1:0] wgo_reg;
  reg       wgo_line_reg;
  reg [6:0] go_pend_reg;  // GOs pushed and not yet granted
  reg [6:0] go_ahead_reg;  // GOs ahead of the watched one
  reg [$clog2(GO_DEPTH)-1:0] wgo_idx_reg;

  always @(*) begin
    if (started && !rst) begin
      assume (!(go_push && go_watch && (wgo_reg != W_NONE)));
    end
  end

  always @(posedge clk) begin
    if (clear) begin
      go_pend_reg <= 7'd0;
      if (wgo_reg != W_NONE) begin
        wgo_reg <= W_GONE;
      end
    end else begin
      go_pend_reg <= go_pend_reg + {6'd0, go_push} - {6'd0, go_left};
      if (go_push && go_watch) begin
        wgo_reg      <= W_HELD;
        wgo_line_reg <= go_line;
        wgo_idx_reg  <= dut.go_tail_reg;
        go_ahead_reg <= go_pend_reg - {6'd0, go_left};
      end else if (wgo_reg == W_HELD && go_left) begin
        if (go_ahead_reg == 7'd0) begin
          wgo_reg <= W_LEFT;
        end else begin
          go_ahead_reg <= go_ahead_reg - 7'd1;
        end
      end
    end
    if (rst) begin
      wgo_reg <= W_NONE;
    end
  end

  // WATCHED SNOOP
  // It must wait for the watched GO when that GO was pushed before it or in
  // the same cycle, to the same line, and had not left.
  reg [1:0] wsnp_reg;
  reg       wsnp_bound_reg;  // the watched GO is ahead of it
  reg       wsnp_line_reg;

  always @(*) begin
    if (started && !rst) begin
      assume (!(snp_push && snp_watch && (wsnp_reg != W_NONE)));
    end
  end

  wire go_pending_now = (wgo_reg == W_HELD) && !go_left;
  wire go_pushed_now = go_push && go_watch;

  always @(posedge clk) begin
    if (clear) begin
      if (wsnp_reg != W_NONE) begin
        wsnp_reg <= W_GONE;
      end
    end else if (snp_push && snp_watch) begin
      wsnp_reg <= W_HELD;
      wsnp_line_reg <= snp_line;
      wsnp_bound_reg <= (go_pending_now && (wgo_line_reg == snp_line)) ||
          (go_pushed_now && (go_line == snp_line));
    end else if (wsnp_reg == W_HELD && snp_left && snp_bundle_watch) begin
      wsnp_reg <= W_LEFT;
    end
    if (rst) begin
      wsnp_reg <= W_NONE;
    end
  end

  // TRACKER AND POOL INVARIANTS
  // Where the watched GO and snoop sit. These only help the induction and
  // are proved with the properties.
  localparam TXN_BIT = 10;

  function automatic watched_line_ok;
    input [`GSL_CM_W-1:0] msg;
    input line;
    watched_line_ok = msg[`GSL_CM_LINE] == {47'd0, line};
  endfunction

  reg [11:0] helper_bad;
  reg [POOL-1:0] pool_watched;
  integer h;

  wire offered_snp_watch = dut.off_go_reg ? dut.off_units_reg[2*UW+4] : dut.off_units_reg[4];

  always @(*) begin
    for (h = 0; h < POOL; h = h + 1) begin
      pool_watched[h] = dut.pool_msg_reg[h][TXN_BIT];
    end
  end

  always @(*) begin
    helper_bad = 12'd0;
    for (h = 0; h < GO_DEPTH; h = h + 1) begin
      if (dut.go_valid_reg[h] && dut.go_msg_reg[h][TXN_BIT] &&
          !(wgo_reg == W_HELD && h == wgo_idx_reg)) begin
        helper_bad[0] = 1'b1;
      end
      if (dut.go_valid_reg[h] && dut.go_line_reg[h] != dut.go_msg_reg[h][`GSL_CM_LINE]) begin
        helper_bad[1] = 1'b1;
      end
    end
    if (wgo_reg == W_HELD && !(dut.go_valid_reg[wgo_idx_reg] &&
        dut.go_msg_reg[wgo_idx_reg][TXN_BIT] &&
        watched_line_ok(dut.go_msg_reg[wgo_idx_reg], wgo_line_reg))) begin
      helper_bad[2] = 1'b1;
    end
    if (dut.s1_valid_reg && dut.s1_msg_reg[TXN_BIT] &&
        !(wsnp_reg == W_HELD && watched_line_ok(dut.s1_msg_reg, wsnp_line_reg))) begin
      helper_bad[3] = 1'b1;
    end
    for (h = 0; h < POOL; h = h + 1) begin
      if (dut.pool_valid_reg[h] && dut.pool_msg_reg[h][TXN_BIT]) begin
        if (!(wsnp_reg == W_HELD && watched_line_ok(dut.pool_msg_reg[h], wsnp_line_reg))) begin
          helper_bad[4] = 1'b1;
        end
        if (dut.s1_valid_reg && dut.s1_msg_reg[TXN_BIT]) begin
          helper_bad[5] = 1'b1;
        end
        if (wsnp_bound_reg && wgo_reg == W_HELD && !dut.pool_wait_reg[h][wgo_idx_reg]) begin
          helper_bad[6] = 1'b1;
        end
      end
    end
    if (wsnp_reg == W_HELD && !(dut.s1_valid_reg && dut.s1_msg_reg[TXN_BIT]) &&
        !(|(dut.pool_valid_reg & pool_watched))) begin
      helper_bad[7] = 1'b1;
    end
    if (wsnp_reg == W_HELD && wsnp_bound_reg && wgo_reg == W_HELD &&
        wsnp_line_reg != wgo_line_reg) begin
      helper_bad[8] = 1'b1;
    end
    if (wsnp_reg == W_HELD && wsnp_bound_reg && wgo_reg != W_HELD && wgo_reg != W_LEFT) begin
      helper_bad[11] = 1'b1;
    end
    if ($countones(dut.pool_valid_reg & pool_watched) > 1) begin
      helper_bad[9] = 1'b1;
    end
    if (dut.off_valid_reg && dut.off_snp_reg && !(dut.pool_valid_reg[dut.off_snp_idx_reg] &&
        dut.pool_wait_reg[dut.off_snp_idx_reg] == {GO_DEPTH{1'b0}} &&
        offered_snp_watch == dut.pool_msg_reg[dut.off_snp_idx_reg][TXN_BIT])) begin
      helper_bad[10] = 1'b1;
    end
  end

`ifndef GO_ONLY
  always @(posedge clk) begin
    if (started && !rst) begin
      h_watched : assert (helper_bad == 12'd0);
    end
  end
`endif

  // PROPERTIES
  // The GO and snoop groups are proved apart, as two proofs run faster than one.
  always @(posedge clk) begin
    if (started && !rst) begin
`ifndef SNOOP_ONLY
      // tracker count matches pushes less grants
      a_go_count : assert (go_count == go_pend_reg);
      // no GO granted from an empty tracker
      a_go_none_extra : assert (!(go_left && go_pend_reg == 7'd0));
      // GOs ahead of the watched one leave first, then it leaves once
      if (wgo_reg == W_HELD && go_left) begin
        a_go_turn : assert (go_bundle_watch == (go_ahead_reg == 7'd0));
      end
      if (wgo_reg == W_LEFT || wgo_reg == W_NONE) begin
        a_go_once : assert (!(go_left && go_bundle_watch));
      end
`endif
`ifndef GO_ONLY
      // the watched snoop leaves after the watched GO or with it
      if (wsnp_reg == W_HELD && snp_left && snp_bundle_watch && wsnp_bound_reg) begin
        a_snoop_after_go : assert (wgo_reg == W_LEFT || (go_left && go_bundle_watch));
      end
`endif
    end
  end

endmodule
