// Assertions for the coherence port: handshakes, tracker and pool, and snoop release.
`include "gsl_defs.vh"

module gsl_coh_tx_sva #(
    parameter GO_DEPTH = 64,
    parameter POOL = 8,
    parameter PW = 3
) (
    input logic                        clk,
    input logic                        rst,
    input logic                        link_rst,
    input logic                        coh_go_tx_ready,
    input logic                        coh_snp_tx_ready,
    input logic                        coh_srsp_tx_ready,
    input logic                        go_push,
    input logic                        snp_push,
    input logic                        go_hs,
    input logic                        snp_hs,
    input logic [       `GSL_CM_W-1:0] go_msg,
    input logic [       `GSL_CM_W-1:0] snp_msg,
    input logic [$clog2(GO_DEPTH)-1:0] go_tail,
    input logic [        GO_DEPTH-1:0] go_valid,
    input logic [        GO_DEPTH-1:0] go_pop_vec,
    input logic [                 6:0] go_count,
    input logic [            POOL-1:0] pool_valid,
    input logic [            POOL-1:0] pool_alloc_vec,
    input logic [                 3:0] pool_count,
    input logic [        GO_DEPTH-1:0] pool_wait        [POOL],
    input logic                        cm_res_valid,
    input logic                        cm_res_grant,
    input logic [               127:0] cm_res_hdr,
    input logic [               191:0] cm_res_inl,
    input logic [                 1:0] cm_res_hdr_units,
    input logic [                 1:0] cm_res_inl_units,
    input logic [       `GSL_CH_W-1:0] cm_res_chan,
    input logic                        off_valid,
    input logic                        off_snp,
    input logic [              PW-1:0] off_snp_idx,
    input logic                        take_snp
);

  // RESET
  // Checked from the third cycle of rst, clear of any race with the first edge.
  a_ready_in_rst :
  assert property (@(posedge clk) rst ##1 rst ##1 rst |-> !coh_go_tx_ready && !coh_snp_tx_ready &&
                   !coh_srsp_tx_ready);
  a_ready_in_link_rst :
  assert property (@(posedge clk) disable iff (rst) link_rst |-> !coh_go_tx_ready &&
                   !coh_snp_tx_ready && !coh_srsp_tx_ready);

  // A GO and a snoop are never taken in one cycle, dropped or not
  a_go_snoop_apart :
  assert property (@(posedge clk) disable iff (rst) !(go_hs && snp_hs));

  // OFFER
  // An offer not granted keeps its contents for the next cycle, valid or withdrawn.
  a_offer_stable :
  assert property (@(posedge clk) disable iff (rst || link_rst) cm_res_valid && !cm_res_grant |=>
                   $stable(
      cm_res_hdr
  ) && $stable(
      cm_res_inl
  ) && $stable(
      cm_res_hdr_units
  ) && $stable(
      cm_res_inl_units
  ) && $stable(
      cm_res_chan
  ));
  // An offer is withdrawn only when its credits are short, so it is never
  // granted in the cycle it is withdrawn.
  a_grant_offered :
  assert property (@(posedge clk) disable iff (rst || link_rst) cm_res_grant |-> cm_res_valid);
  a_offer_units :
  assert property (@(posedge clk) disable iff (rst) cm_res_valid |-> ({1'b0, cm_res_hdr_units} +
                                                                     {1'b0, cm_res_inl_units}) <= 3'd5);
  a_offer_ready_snoop :
  assert property (@(posedge clk) disable iff (rst || link_rst) off_valid && off_snp |->
                   pool_valid[off_snp_idx] && (pool_wait[off_snp_idx] == '0));

  // TRACKER AND POOL
  a_go_count :
  assert property (@(posedge clk) disable iff (rst) go_count == 7'($countones(go_valid)));
  a_go_bound :
  assert property (@(posedge clk) disable iff (rst) go_count <= 7'(GO_DEPTH));
  a_go_push_free :
  assert property (@(posedge clk) disable iff (rst || link_rst) go_push |-> !go_valid[go_tail]);
  a_go_pop_held :
  assert property (@(posedge clk) disable iff (rst || link_rst) (go_pop_vec & ~go_valid) == '0);
  a_pool_count :
  assert property (@(posedge clk) disable iff (rst) pool_count == 4'($countones(pool_valid)));
  a_pool_alloc_free :
  assert property (@(posedge clk) disable iff (rst || link_rst) (pool_alloc_vec & pool_valid) == '0);

  // GO TRACKER
  // Every GO pushed is granted once, in push order, with its own transaction
  // and line, and the tracker count matches the GOs not yet granted.
  // The properties read registered copies of the queue's head and fill, because a
  // queue that a property reads is copied whole by Verilator at every evaluation.
  logic [`GSL_CM_W-1:0] go_expect[$];
  int                   go_expect_count = 0;
  logic [`GSL_CM_W-1:0] go_expect_head = '0;
  wire go_granted = cm_res_grant && (cm_res_hdr[3:0] == `GSL_OP_GO);

  always_ff @(posedge clk) begin
    if (rst || link_rst) begin
      go_expect.delete();
    end else begin
      if (go_granted && go_expect.size() != 0) begin
        void'(go_expect.pop_front());
      end
      if (go_push) begin
        go_expect.push_back(go_msg);
      end
    end
    go_expect_count <= go_expect.size();
    go_expect_head  <= (go_expect.size() != 0) ? go_expect[0] : '0;
  end

  a_go_granted_held :
  assert property (@(posedge clk) disable iff (rst || link_rst) go_granted |->
                   go_expect_count != 0);
  a_go_granted_in_order :
  assert property (@(posedge clk) disable iff (rst || link_rst) go_granted |->
                   cm_res_hdr[`GSL_CH_TXN] == go_expect_head[`GSL_CM_TXN] &&
                   cm_res_hdr[64+`GSL_LINE_W+5:64+6] == go_expect_head[`GSL_CM_LINE]);
  a_go_none_lost :
  assert property (@(posedge clk) disable iff (rst || link_rst) 32'(go_count) == go_expect_count);

  // ORDER
  // Acceptance stamps are kept here apart from the design's wait masks. No
  // snoop is granted while the tracker holds a GO to its line accepted in the
  // same cycle or before it, other than a GO granted with it, which the
  // bundle places first.
  logic [31:0] now;
  logic [31:0] go_stamp[GO_DEPTH];
  logic [31:0] s1_stamp;
  logic [31:0] pool_stamp[POOL];
  logic [`GSL_LINE_W-1:0] pool_line[POOL];
  logic [`GSL_LINE_W-1:0] go_line[GO_DEPTH];
  logic [`GSL_LINE_W-1:0] s1_line;
  logic order_bad;

  always_ff @(posedge clk) begin
    if (rst) begin
      now <= '0;
    end else begin
      now <= now + 1;
    end
    if (go_push) begin
      go_stamp[go_tail] <= now;
      go_line[go_tail]  <= go_msg[`GSL_CM_LINE];
    end
    if (snp_push) begin
      s1_stamp <= now;
      s1_line  <= snp_msg[`GSL_CM_LINE];
    end
    for (int p = 0; p < POOL; p++) begin
      if (pool_alloc_vec[p]) begin
        pool_stamp[p] <= s1_stamp;
        pool_line[p]  <= s1_line;
      end
    end
  end

  always_comb begin
    order_bad = 1'b0;
    for (int e = 0; e < GO_DEPTH; e++) begin
      if (go_valid[e] && !go_pop_vec[e] && (go_line[e] == pool_line[off_snp_idx]) &&
          (go_stamp[e] <= pool_stamp[off_snp_idx])) begin
        order_bad = 1'b1;
      end
    end
  end

  a_snoop_after_go :
  assert property (@(posedge clk) disable iff (rst || link_rst) take_snp |-> !order_bad);

endmodule

module gsl_coh_rx_sva #(
    parameter SNP_DEPTH = 64
) (
    input logic                 clk,
    input logic                 rst,
    input logic                 link_rst,
    input logic                 co_snp_pop,
    input logic                 xr_snp_valid,
    input logic                 co_rsp_pop,
    input logic                 xr_crsp_valid,
    input logic [         11:0] go_unpacked,
    input logic [         11:0] go_delivered,
    input logic [         11:0] head_after,
    input logic [          1:0] go_n,
    input logic [          1:0] srsp_n,
    input logic [          1:0] snp_n,
    input logic                 coh_snp_rx_valid,
    input logic                 coh_snp_rx_ready,
    input logic [`GSL_CM_W-1:0] coh_snp_rx_msg,
    input logic                 coh_srsp_rx_valid,
    input logic                 coh_srsp_rx_ready,
    input logic [`GSL_CM_W-1:0] coh_srsp_rx_msg,
    input logic                 coh_go_rx_valid,
    input logic                 coh_go_rx_ready,
    input logic [`GSL_CM_W-1:0] coh_go_rx_msg
);

  // HANDSHAKES
  a_snp_hold :
  assert property (@(posedge clk) disable iff (rst || link_rst) coh_snp_rx_valid &&
                   !coh_snp_rx_ready |=> coh_snp_rx_valid && $stable(
      coh_snp_rx_msg
  ));
  a_srsp_hold :
  assert property (@(posedge clk) disable iff (rst || link_rst) coh_srsp_rx_valid &&
                   !coh_srsp_rx_ready |=> coh_srsp_rx_valid && $stable(
      coh_srsp_rx_msg
  ));
  a_go_hold :
  assert property (@(posedge clk) disable iff (rst || link_rst) coh_go_rx_valid &&
                   !coh_go_rx_ready |=> coh_go_rx_valid && $stable(
      coh_go_rx_msg
  ));
  a_valid_in_rst :
  assert property (@(posedge clk) rst ##1 rst ##1 rst |-> !coh_snp_rx_valid && !coh_srsp_rx_valid &&
                   !coh_go_rx_valid);

  // QUEUES
  a_snp_pop :
  assert property (@(posedge clk) disable iff (rst || link_rst) co_snp_pop |-> xr_snp_valid);
  a_rsp_pop :
  assert property (@(posedge clk) disable iff (rst || link_rst) co_rsp_pop |-> xr_crsp_valid);
  a_stage_bound :
  assert property (@(posedge clk) disable iff (rst) go_n <= 2'd2 && srsp_n <= 2'd2 && snp_n <= 2'd2);

  // SNOOP RELEASE
  // No snoop leaves SNP ingress before as many GOs as were unpacked ahead of
  // it have been delivered, and no more GOs are delivered than unpacked.
  a_snoop_count :
  assert property (@(posedge clk) disable iff (rst || link_rst) co_snp_pop |->
                   (go_delivered - head_after) < 12'd2048);
  a_go_count :
  assert property (@(posedge clk) disable iff (rst || link_rst) (go_unpacked - go_delivered) <
                   12'd2048);

endmodule

bind gsl_coh_tx gsl_coh_tx_sva #(
    .GO_DEPTH(GO_DEPTH),
    .POOL    (POOL),
    .PW      (PW)
) u_coh_tx_sva (
    .clk              (clk),
    .rst              (rst),
    .link_rst         (link_rst),
    .coh_go_tx_ready  (coh_go_tx_ready),
    .coh_snp_tx_ready (coh_snp_tx_ready),
    .coh_srsp_tx_ready(coh_srsp_tx_ready),
    .go_push          (go_push),
    .snp_push         (snp_push),
    .go_hs            (go_hs),
    .snp_hs           (snp_hs),
    .go_msg           (coh_go_tx_msg),
    .snp_msg          (coh_snp_tx_msg),
    .go_tail          (go_tail_reg),
    .go_valid         (go_valid_reg),
    .go_pop_vec       (go_pop_vec),
    .go_count         (go_count_reg),
    .pool_valid       (pool_valid_reg),
    .pool_alloc_vec   (pool_alloc_vec),
    .pool_count       (pool_count_reg),
    .pool_wait        (pool_wait_reg),
    .cm_res_valid     (cm_res_valid),
    .cm_res_grant     (cm_res_grant),
    .cm_res_hdr       (cm_res_hdr),
    .cm_res_inl       (cm_res_inl),
    .cm_res_hdr_units (cm_res_hdr_units),
    .cm_res_inl_units (cm_res_inl_units),
    .cm_res_chan      (cm_res_chan),
    .off_valid        (off_valid_reg),
    .off_snp          (off_snp_reg),
    .off_snp_idx      (off_snp_idx_reg),
    .take_snp         (take_snp)
);

bind gsl_coh_rx gsl_coh_rx_sva #(
    .SNP_DEPTH(SNP_DEPTH)
) u_coh_rx_sva (
    .clk              (clk),
    .rst              (rst),
    .link_rst         (link_rst),
    .co_snp_pop       (co_snp_pop),
    .xr_snp_valid     (xr_snp_valid),
    .co_rsp_pop       (co_rsp_pop),
    .xr_crsp_valid    (xr_crsp_valid),
    .go_unpacked      (go_unpacked_reg),
    .go_delivered     (go_delivered_reg),
    .head_after       (after_reg[side_rd_reg]),
    .go_n             (go_n_reg),
    .srsp_n           (srsp_n_reg),
    .snp_n            (snp_n_reg),
    .coh_snp_rx_valid (coh_snp_rx_valid),
    .coh_snp_rx_ready (coh_snp_rx_ready),
    .coh_snp_rx_msg   (coh_snp_rx_msg),
    .coh_srsp_rx_valid(coh_srsp_rx_valid),
    .coh_srsp_rx_ready(coh_srsp_rx_ready),
    .coh_srsp_rx_msg  (coh_srsp_rx_msg),
    .coh_go_rx_valid  (coh_go_rx_valid),
    .coh_go_rx_ready  (coh_go_rx_ready),
    .coh_go_rx_msg    (coh_go_rx_msg)
);
