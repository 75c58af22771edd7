// Bound checker of the completer: m_axi handshakes, outstanding limits, one answer per request.
`include "gsl_defs.vh"
module gsl_rx_exec_sva #(
    parameter EXEC_OPS = 64,
    parameter SW       = 6
) (
    input logic             clk,
    input logic             rst,
    input logic             link_rst,
    // REQUESTS
    input logic [      1:0] ex_req_pop,
    input logic             pop_rd,
    input logic             pop_wr,
    input logic [   SW-1:0] rd_free_slot,
    input logic [   SW-1:0] wr_free_slot,
    input logic             ex_dat_free,
    input logic [      3:0] wr_tok_reg,
    // AXI MASTER
    input logic [     10:0] m_axi_awid,
    input logic [     63:0] m_axi_awaddr,
    input logic             m_axi_awuser,
    input logic             m_axi_awvalid,
    input logic             m_axi_awready,
    input logic [   1023:0] m_axi_wdata,
    input logic [    127:0] m_axi_wstrb,
    input logic             m_axi_wlast,
    input logic             m_axi_wvalid,
    input logic             m_axi_wready,
    input logic             m_axi_bvalid,
    input logic             m_axi_bready,
    input logic [     10:0] m_axi_arid,
    input logic [     63:0] m_axi_araddr,
    input logic             m_axi_aruser,
    input logic             m_axi_arvalid,
    input logic             m_axi_arready,
    input logic [     10:0] m_axi_rid,
    input logic             m_axi_rlast,
    input logic             m_axi_rvalid,
    input logic             m_axi_rready,
    // RESPONSES
    input logic             rsp0_res_valid,
    input logic [    127:0] rsp0_res_hdr,
    input logic             rsp0_res_row_en,
    input logic [      7:0] rsp0_res_row,
    input logic             rsp0_res_grant,
    input logic             rsp1_res_valid,
    input logic             rsp1_res_grant,
    input logic             grant0,
    input logic             grant1,
    input logic [SW+23-1:0] entry0,
    input logic [SW+23-1:0] entry1,
    input logic             p2_drop,
    input logic             p2_write,
    input logic [   SW-1:0] p2_slot,
    // WRITE ROWS
    input logic             row_fill,
    input logic [      1:0] row_fill_ptr,
    input logic             row_send,
    input logic [      1:0] row_send_ptr,
    // WRITE ORDER
    input logic             bord_pop,
    input logic             bord_head_linked,
    input logic             bord_head_owned,
    // LOOKUP AND ISSUE
    input logic             lookup_valid,
    input logic             lookup_skew,
    input logic             win_hit,
    input logic             dec_rd,
    input logic             dec_wr,
    input logic             dec_accept,
    input logic [   SW-1:0] dec_slot,
    input logic [     45:0] dec_row,
    input logic [      9:0] dec_src,
    input logic             dec_atomic,
    input logic             ar_issue,
    input logic [   SW-1:0] ar_issue_slot,
    input logic             issue_valid,
    input logic [   SW-1:0] issue_slot,
    input logic             skip_valid,
    input logic [   SW-1:0] skip_slot
);

  localparam E_WRITE = SW + 9 + 10 + 2 + 1;

  // With random initial state a clock edge can fall at time zero, before the
  // testbench drives rst, so checks start after it.
  wire off = rst || ($time == 0);

  // HANDSHAKE STABILITY
  a_ar_stable :
  assert property (@(posedge clk) disable iff (off)
      m_axi_arvalid && !m_axi_arready |=> m_axi_arvalid && $stable(
      {m_axi_arid, m_axi_araddr, m_axi_aruser}
  ));

  a_aw_stable :
  assert property (@(posedge clk) disable iff (off)
      m_axi_awvalid && !m_axi_awready |=> m_axi_awvalid && $stable(
      {m_axi_awid, m_axi_awaddr, m_axi_awuser}
  ));

  a_w_stable :
  assert property (@(posedge clk) disable iff (off)
      m_axi_wvalid && !m_axi_wready |=> m_axi_wvalid && $stable(
      {m_axi_wdata, m_axi_wstrb, m_axi_wlast}
  ));

  a_rsp0_stable :
  assert property (@(posedge clk) disable iff (off || link_rst)
      rsp0_res_valid && !rsp0_res_grant |=> rsp0_res_valid && $stable(
      {rsp0_res_hdr, rsp0_res_row_en, rsp0_res_row}
  ));

  a_rsp1_behind_rsp0 :
  assert property (@(posedge clk) disable iff (off) rsp1_res_valid |-> rsp0_res_valid);

  a_rsp1_grant_with_rsp0 :
  assert property (@(posedge clk) disable iff (off) rsp1_res_valid && rsp1_res_grant |-> rsp0_res_grant);

  // QUIET IN RESET
  a_quiet_in_reset :
  assert property (@(posedge clk) disable iff ($time == 0)
      rst |-> !m_axi_arvalid && !m_axi_awvalid && !m_axi_wvalid && !m_axi_bready && !m_axi_rready &&
          !rsp0_res_valid && !rsp1_res_valid && (ex_req_pop == 2'd0) && !ex_dat_free);

  a_no_pop_in_link_reset :
  assert property (@(posedge clk) disable iff (off) link_rst |-> ex_req_pop == 2'd0);

  a_pop_count :
  assert property (@(posedge clk) disable iff (off) ex_req_pop != 2'd3);

  a_row_free_owned :
  assert property (@(posedge clk) disable iff (off) ex_dat_free |-> wr_tok_reg != 4'd0);

  // WRITE ROW READ DELAY
  // The row arrays return data a cycle after the read, so a row is never sent
  // in the cycle of its fill or the cycle after.
  a_row_sent_after_fill :
  assert property (@(posedge clk) disable iff (off)
      row_send |-> !(row_fill && (row_fill_ptr == row_send_ptr)) &&
          !($past(
      row_fill
  ) && ($past(
      row_fill_ptr
  ) == row_send_ptr)));

  // OUTSTANDING ON M_AXI
  logic [EXEC_OPS-1:0] rd_out;
  logic [EXEC_OPS-1:0] rd_beat;
  logic [        15:0] aw_count;
  logic [        15:0] w_count;
  logic [        15:0] b_count;

  // Atomic accesses carry the top ID bit and are checked by the atomic checker.
  wire                 ar_fire = m_axi_arvalid && m_axi_arready && !m_axi_arid[10];
  wire                 r_fire = m_axi_rvalid && m_axi_rready && !m_axi_rid[10];
  wire                 aw_fire = m_axi_awvalid && m_axi_awready;
  wire                 w_last = m_axi_wvalid && m_axi_wready && m_axi_wlast;
  wire                 b_fire = m_axi_bvalid && m_axi_bready;
  wire  [      SW-1:0] ar_slot = m_axi_arid[SW-1:0];
  wire  [      SW-1:0] r_slot = m_axi_rid[SW-1:0];

  always_ff @(posedge clk) begin
    if (rst) begin
      rd_out   <= '0;
      rd_beat  <= '0;
      aw_count <= '0;
      w_count  <= '0;
      b_count  <= '0;
    end else begin
      if (ar_fire) rd_out[ar_slot] <= 1'b1;
      if (r_fire && m_axi_rlast) rd_out[r_slot] <= 1'b0;
      if (r_fire) rd_beat[r_slot] <= !m_axi_rlast;
      aw_count <= aw_count + 16'(aw_fire);
      w_count  <= w_count + 16'(w_last);
      b_count  <= b_count + 16'(b_fire);
    end
  end

  a_ar_slot_free :
  assert property (@(posedge clk) disable iff (off) ar_fire |-> !rd_out[ar_slot]);

  a_r_slot_issued :
  assert property (@(posedge clk) disable iff (off) r_fire |-> rd_out[r_slot]);

  a_r_id_local :
  assert property (@(posedge clk) disable iff (off) r_fire |-> (m_axi_rid >> SW) == 11'd0);

  a_r_beats_two :
  assert property (@(posedge clk) disable iff (off) r_fire |-> (m_axi_rlast == rd_beat[r_slot]));

  // W may be taken before its AW, but never before the AW is valid.
  a_w_after_aw :
  assert property (@(posedge clk) disable iff (off) w_last |-> w_count < aw_count + 16'(m_axi_awvalid));

  a_writes_outstanding :
  assert property (@(posedge clk) disable iff (off) (aw_count - b_count) <= 16'(EXEC_OPS));

  a_b_after_w :
  assert property (@(posedge clk) disable iff (off) b_fire |-> b_count < w_count);

  a_b_matches_write :
  assert property (@(posedge clk) disable iff (off) bord_pop |-> bord_head_linked && bord_head_owned);

  // ONE ANSWER PER REQUEST
  // A slot opens when its request is popped and closes once, when its
  // completion is granted or dropped.
  logic [EXEC_OPS-1:0] rd_open;
  logic [EXEC_OPS-1:0] wr_open;
  logic [EXEC_OPS-1:0] rd_close;
  logic [EXEC_OPS-1:0] wr_close;

  always_comb begin
    rd_close = '0;
    wr_close = '0;
    if (p2_drop) begin
      if (p2_write) wr_close[p2_slot] = 1'b1;
      else rd_close[p2_slot] = 1'b1;
    end
    if (grant0) begin
      if (entry0[E_WRITE]) wr_close[entry0[SW-1:0]] = 1'b1;
      else rd_close[entry0[SW-1:0]] = 1'b1;
    end
    if (grant1) begin
      if (entry1[E_WRITE]) wr_close[entry1[SW-1:0]] = 1'b1;
      else rd_close[entry1[SW-1:0]] = 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      rd_open <= '0;
      wr_open <= '0;
    end else begin
      rd_open <= (rd_open & ~rd_close) | (pop_rd ? (EXEC_OPS'(1) << rd_free_slot) : '0);
      wr_open <= (wr_open & ~wr_close) | (pop_wr ? (EXEC_OPS'(1) << wr_free_slot) : '0);
    end
  end

  a_rd_alloc_closed :
  assert property (@(posedge clk) disable iff (off) pop_rd |-> !rd_open[rd_free_slot]);

  a_wr_alloc_closed :
  assert property (@(posedge clk) disable iff (off) pop_wr |-> !wr_open[wr_free_slot]);

  a_rd_answer_once :
  assert property (@(posedge clk) disable iff (off) (rd_close & ~rd_open) == '0);

  a_wr_answer_once :
  assert property (@(posedge clk) disable iff (off) (wr_close & ~wr_open) == '0);

  a_answers_differ :
  assert property (@(posedge clk) disable iff (off)
      grant1 |-> (entry0[E_WRITE] != entry1[E_WRITE]) || (entry0[SW-1:0] != entry1[SW-1:0]));

  // PAIR LOOKUP
  // The second lookup of a pair sees the table of the cycle before, which is
  // that of the first only if the first came in exactly that cycle.
  a_skew_after_pair :
  assert property (@(posedge clk) disable iff (off)
      lookup_valid && lookup_skew |-> $past(lookup_valid && !lookup_skew));

  // WINDOW MISS
  // The lookup result of each request is kept by slot, and nothing issues on
  // m_axi whose lookup missed every window.
  logic [EXEC_OPS-1:0] rd_hit;
  logic [EXEC_OPS-1:0] wr_hit;
  logic                hit_reg;

  always_ff @(posedge clk) begin
    hit_reg <= win_hit;
    if (dec_rd) begin
      rd_hit[dec_slot] <= hit_reg;
    end
    if (dec_wr) begin
      wr_hit[dec_slot] <= hit_reg;
    end
  end

  a_accept_hit :
  assert property (@(posedge clk) disable iff (off) (dec_rd || dec_wr) && dec_accept |-> hit_reg);
  a_read_miss_not_issued :
  assert property (@(posedge clk) disable iff (off) ar_issue |-> rd_hit[ar_issue_slot]);
  a_write_miss_not_issued :
  assert property (@(posedge clk) disable iff (off) issue_valid |-> wr_hit[issue_slot]);

  // WRITE ORDER
  // Accepted writes and atomics pass the AW stage in arrival order, and each
  // plain AW on m_axi carries the row and source of the write issued last.
  // The properties read registered copies of the queue heads and fills, because a
  // queue that a property reads is copied whole by Verilator at every evaluation.
  logic [SW-1:0] lane_slot[$];
  logic [55:0]   lane_write[$];
  logic [55:0]   aw_expect[$];
  logic          lane_any = 1'b0;
  logic [SW-1:0] lane_head = '0;
  logic [55:0]   lane_head_write = '0;
  logic          aw_any = 1'b0;
  logic [55:0]   aw_head = '0;
  wire           aw_plain = m_axi_awvalid && m_axi_awready && !m_axi_awid[10];

  always_ff @(posedge clk) begin
    if (rst) begin
      lane_slot.delete();
      lane_write.delete();
      aw_expect.delete();
    end else begin
      if ((issue_valid || skip_valid) && lane_slot.size() != 0) begin
        void'(lane_slot.pop_front());
        void'(lane_write.pop_front());
      end
      if (issue_valid) begin
        aw_expect.push_back(lane_head_write);
      end
      if (aw_plain && aw_expect.size() != 0) begin
        void'(aw_expect.pop_front());
      end
      if (dec_wr && dec_accept) begin
        lane_slot.push_back(dec_slot);
        lane_write.push_back({dec_src, dec_row});
      end
    end
    lane_any        <= lane_slot.size() != 0;
    lane_head       <= (lane_slot.size() != 0) ? lane_slot[0] : '0;
    lane_head_write <= (lane_write.size() != 0) ? lane_write[0] : '0;
    aw_any          <= aw_expect.size() != 0;
    aw_head         <= (aw_expect.size() != 0) ? aw_expect[0] : '0;
  end

  a_lane_in_order :
  assert property (@(posedge clk) disable iff (off) issue_valid || skip_valid |->
                   lane_any && (issue_valid ? issue_slot : skip_slot) == lane_head);
  a_aw_in_order :
  assert property (@(posedge clk) disable iff (off) aw_plain |-> aw_any &&
                   m_axi_awaddr[53:8] == aw_head[45:0] && m_axi_awid[9:0] == aw_head[55:46]);

endmodule

bind gsl_rx_exec gsl_rx_exec_sva #(
    .EXEC_OPS(EXEC_OPS),
    .SW      (SW)
) u_sva (
    .clk             (clk),
    .rst             (rst),
    .link_rst        (link_rst),
    .ex_req_pop      (ex_req_pop),
    .pop_rd          (pop_rd),
    .pop_wr          (pop_wr),
    .rd_free_slot    (rd_free_slot),
    .wr_free_slot    (wr_free_slot),
    .ex_dat_free     (ex_dat_free),
    .wr_tok_reg      (wr_tok_reg),
    .m_axi_awid      (m_axi_awid),
    .m_axi_awaddr    (m_axi_awaddr),
    .m_axi_awuser    (m_axi_awuser),
    .m_axi_awvalid   (m_axi_awvalid),
    .m_axi_awready   (m_axi_awready),
    .m_axi_wdata     (m_axi_wdata),
    .m_axi_wstrb     (m_axi_wstrb),
    .m_axi_wlast     (m_axi_wlast),
    .m_axi_wvalid    (m_axi_wvalid),
    .m_axi_wready    (m_axi_wready),
    .m_axi_bvalid    (m_axi_bvalid),
    .m_axi_bready    (m_axi_bready),
    .m_axi_arid      (m_axi_arid),
    .m_axi_araddr    (m_axi_araddr),
    .m_axi_aruser    (m_axi_aruser),
    .m_axi_arvalid   (m_axi_arvalid),
    .m_axi_arready   (m_axi_arready),
    .m_axi_rid       (m_axi_rid),
    .m_axi_rlast     (m_axi_rlast),
    .m_axi_rvalid    (m_axi_rvalid),
    .m_axi_rready    (m_axi_rready),
    .rsp0_res_valid  (rsp0_res_valid),
    .rsp0_res_hdr    (rsp0_res_hdr),
    .rsp0_res_row_en (rsp0_res_row_en),
    .rsp0_res_row    (rsp0_res_row),
    .rsp0_res_grant  (rsp0_res_grant),
    .rsp1_res_valid  (rsp1_res_valid),
    .rsp1_res_grant  (rsp1_res_grant),
    .grant0          (u_rsp.grant0),
    .grant1          (u_rsp.grant1),
    .entry0          (u_rsp.entry0),
    .entry1          (u_rsp.entry1),
    .p2_drop         (u_rsp.p2_drop),
    .p2_write        (u_rsp.p2_write_reg),
    .p2_slot         (u_rsp.p2_slot_reg),
    .row_fill        (u_wr.xr_dat_valid),
    .row_fill_ptr    (u_wr.fill_ptr_reg),
    .row_send        (u_wr.w_valid),
    .row_send_ptr    (u_wr.send_ptr_reg),
    .bord_pop        (u_bord.do_pop),
    .bord_head_linked(u_bord.linked_reg[u_bord.head]),
    .bord_head_owned (u_bord.src_flat[u_bord.head*10+:10] == u_bord.ev_src_reg),
    .lookup_valid    (lk1_valid_reg),
    .lookup_skew     (lk1_skew_reg),
    .win_hit         (win_hit),
    .dec_rd          (dec_rd),
    .dec_wr          (dec_wr),
    .dec_accept      (dec_accept),
    .dec_slot        (dec_slot_reg),
    .dec_row         (dec_lane_reg[L_ROW+:`GSL_WIN_AW]),
    .dec_src         (dec_lane_reg[L_SRC+:`GSL_AGENT_W]),
    .dec_atomic      (dec_atomic),
    .ar_issue        (ar_issue),
    .ar_issue_slot   (arq_slot),
    .issue_valid     (issue_valid),
    .issue_slot      (issue_slot),
    .skip_valid      (skip_valid),
    .skip_slot       (skip_slot)
);
