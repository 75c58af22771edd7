// Concurrent assertions for the completion tracker.
`include "gsl_defs.vh"
module gsl_cpl_sva #(
    parameter TAGS = 512,
    parameter ENTRIES = TAGS + `GSL_LOCAL_ENTRIES,
    parameter EW = $clog2(ENTRIES),
    parameter TW = $clog2(TAGS)
) (
    input wire                   clk,
    input wire                   rst,
    input wire                   link_rst,
    input wire [            9:0] cfg_quar_thresh,
    // PORTS
    input wire                   cp_wtag_valid,
    input wire                   cp_rtag_valid,
    input wire                   cp_wloc_valid,
    input wire                   cp_rloc_valid,
    input wire                   at_wpc_valid,
    input wire                   at_wpc_local,
    input wire                   at_rpc_valid,
    input wire                   at_rpc_local,
    input wire [            8:0] at_rpc_beats,
    input wire                   xr_rsp_valid,
    input wire                   cp_rsp_pop,
    input wire [  `GSL_ID_W-1:0] s_axi_bid,
    input wire [            1:0] s_axi_bresp,
    input wire                   s_axi_bvalid,
    input wire                   s_axi_bready,
    input wire [  `GSL_ID_W-1:0] s_axi_rid,
    input wire [`GSL_DATA_W-1:0] s_axi_rdata,
    input wire [            1:0] s_axi_rresp,
    input wire                   s_axi_rlast,
    input wire                   s_axi_rvalid,
    input wire                   s_axi_rready,
    input wire [            9:0] cp_quar_count,
    input wire                   cp_quar_limit,
    // INTERNAL STATE
    input wire [       TAGS-1:0] outstanding,
    input wire [       TAGS-1:0] quarantined,
    input wire [       TAGS-1:0] held,
    input wire [       TAGS-1:0] parked,
    input wire [    ENTRIES-1:0] done,
    input wire [    ENTRIES-1:0] head,
    input wire [    ENTRIES-1:0] linked,
    input wire                   write_stage2_valid,
    input wire                   write_stage2_local,
    input wire [         EW-1:0] write_stage2_entry,
    input wire                   read_stage2_valid,
    input wire                   read_stage2_local,
    input wire [         EW-1:0] read_stage2_entry,
    input wire                   read_release_valid,
    input wire                   read_release_last,
    input wire                   read_release_linked,
    input wire                   write_return_tag,
    input wire [         TW-1:0] write_release_tag,
    input wire [ `GSL_ENT_W-1:0] cp_wtag,
    input wire [ `GSL_ENT_W-1:0] cp_rtag,
    input wire [  `GSL_ID_W-1:0] at_wpc_id,
    input wire                   at_wpc_last,
    input wire                   at_wpc_atomic_r,
    input wire [  `GSL_ID_W-1:0] at_rpc_id,
    input wire                   at_rpc_last,
    input wire                   data_return_tag,
    input wire [         TW-1:0] data_return_index,
    input wire                   sweep_return,
    input wire [         TW-1:0] sweep_return_index
);

  // OFFERS
  a_wtag_offered :
  assert property (@(posedge clk) disable iff (rst) at_wpc_valid && !at_wpc_local |-> cp_wtag_valid);
  a_rtag_offered :
  assert property (@(posedge clk) disable iff (rst) at_rpc_valid && !at_rpc_local |-> cp_rtag_valid);
  a_wloc_offered :
  assert property (@(posedge clk) disable iff (rst) at_wpc_valid && at_wpc_local |-> cp_wloc_valid);
  a_rloc_offered :
  assert property (@(posedge clk) disable iff (rst) at_rpc_valid && at_rpc_local |-> cp_rloc_valid);
  a_read_beats :
  assert property (@(posedge clk) disable iff (rst) at_rpc_valid |-> (at_rpc_beats != 9'd0));

  // A registered entry must be idle, and a remote one in no tag state.
  a_write_entry_idle :
  assert property (@(posedge clk) disable iff (rst)
      write_stage2_valid |-> !done[write_stage2_entry] && !head[write_stage2_entry] &&
                             !linked[write_stage2_entry]);
  a_read_entry_idle :
  assert property (@(posedge clk) disable iff (rst)
      read_stage2_valid |-> !done[read_stage2_entry] && !head[read_stage2_entry] &&
                            !linked[read_stage2_entry]);
  a_write_tag_free :
  assert property (@(posedge clk) disable iff (rst)
      write_stage2_valid && !write_stage2_local |->
      !outstanding[write_stage2_entry[TW-1:0]] && !quarantined[write_stage2_entry[TW-1:0]] &&
      !held[write_stage2_entry[TW-1:0]] && !parked[write_stage2_entry[TW-1:0]]);
  a_read_tag_free :
  assert property (@(posedge clk) disable iff (rst)
      read_stage2_valid && !read_stage2_local |->
      !outstanding[read_stage2_entry[TW-1:0]] && !quarantined[read_stage2_entry[TW-1:0]] &&
      !held[read_stage2_entry[TW-1:0]] && !parked[read_stage2_entry[TW-1:0]]);
  a_write_return_idle :
  assert property (@(posedge clk) disable iff (rst)
      write_return_tag |-> !outstanding[write_release_tag]);

  // A burst is released only once every piece of it is linked.
  a_read_burst_linked :
  assert property (@(posedge clk) disable iff (rst)
      read_release_valid && !read_release_last |-> read_release_linked);

  // COMPLETIONS
  a_pop_valid :
  assert property (@(posedge clk) disable iff (rst) cp_rsp_pop |-> xr_rsp_valid);
  a_pop_link_reset :
  assert property (@(posedge clk) disable iff (rst) link_rst |-> !cp_rsp_pop);
  localparam [9:0] TAG_COUNT = TAGS[9:0];

  a_quar_bound :
  assert property (@(posedge clk) disable iff (rst) cp_quar_count <= TAG_COUNT);
  a_quar_limit :
  assert property (@(posedge clk) disable iff (rst)
      cp_quar_limit |-> ($past(cfg_quar_thresh) != 10'd0) && (cp_quar_count >= $past(cfg_quar_thresh)));

  // AXI RESPONSES
  a_b_stable :
  assert property (@(posedge clk) disable iff (rst)
      s_axi_bvalid && !s_axi_bready |=> s_axi_bvalid && $stable(
      s_axi_bid
  ) && $stable(
      s_axi_bresp
  ));
  a_r_stable :
  assert property (@(posedge clk) disable iff (rst)
      s_axi_rvalid && !s_axi_rready |=> s_axi_rvalid && $stable(
      s_axi_rid
  ) && $stable(
      s_axi_rdata
  ) && $stable(
      s_axi_rresp
  ) && $stable(
      s_axi_rlast
  ));
  // Checked in the first cycle after reset, because the state behind |=> is
  // itself random before the first clock edge.
  a_quiet_after_reset :
  assert property (@(posedge clk) $fell(rst) |-> !s_axi_bvalid && !s_axi_rvalid);

  // TAG IN USE
  // A tag is in use from its take until it is back in the free list. It is
  // never taken while in use, and only a tag in use is returned.
  localparam IDS = 1 << `GSL_ID_W;

  logic [TAGS-1:0] busy;
  wire write_take = at_wpc_valid && !at_wpc_local;
  wire read_take = at_rpc_valid && !at_rpc_local;
  wire [TW-1:0] write_take_tag = cp_wtag[TW-1:0];
  wire [TW-1:0] read_take_tag = cp_rtag[TW-1:0];

  always_ff @(posedge clk) begin
    if (rst) begin
      busy <= '0;
    end else begin
      if (write_return_tag) busy[write_release_tag] <= 1'b0;
      if (data_return_tag) busy[data_return_index] <= 1'b0;
      if (sweep_return) busy[sweep_return_index] <= 1'b0;
      if (write_take) busy[write_take_tag] <= 1'b1;
      if (read_take) busy[read_take_tag] <= 1'b1;
    end
  end

  a_write_take_free :
  assert property (@(posedge clk) disable iff (rst) write_take |-> !busy[write_take_tag]);
  a_read_take_free :
  assert property (@(posedge clk) disable iff (rst) read_take |-> !busy[read_take_tag]);
  a_take_distinct :
  assert property (@(posedge clk) disable iff (rst)
      write_take && read_take |-> (write_take_tag != read_take_tag));
  a_write_return_busy :
  assert property (@(posedge clk) disable iff (rst) write_return_tag |-> busy[write_release_tag]);
  a_data_return_busy :
  assert property (@(posedge clk) disable iff (rst) data_return_tag |-> busy[data_return_index]);
  a_sweep_return_busy :
  assert property (@(posedge clk) disable iff (rst) sweep_return |-> busy[sweep_return_index]);

  // RESPONSES PER ID IN ISSUE ORDER
  // Each ID's B responses and R bursts never outnumber its closed bursts, and
  // every R burst has the beat count of the read burst it answers, taken in
  // issue order. An atomic's R beats share the ID's R channel in an order the
  // specification leaves free, so R is checked only on IDs that have carried
  // no atomic since reset.
  int unsigned write_open[IDS];
  int unsigned read_beats[IDS][$];
  int unsigned read_sum[IDS];
  int unsigned read_sent;
  logic [IDS-1:0] atomic_seen;
  logic [IDS-1:0] write_any;  // write_open[i] != 0
  logic r_expected;
  logic r_count_right;
  wire b_done = s_axi_bvalid && s_axi_bready;
  wire r_done = s_axi_rvalid && s_axi_rready;
  wire b_expected = write_any[s_axi_bid];
  wire r_checked = !atomic_seen[s_axi_rid];

  // R burst lookup
  // A plain wire is folded into the property that reads it, and every table
  // behind it is then copied at each evaluation. The queue reads are kept in
  // this block, which is not folded, and B reads the bit vector write_any.
  always_comb begin
    r_expected = read_beats[s_axi_rid].size() != 0;
    r_count_right = !r_expected || (s_axi_rlast == (read_sent + 1 == read_beats[s_axi_rid][0]));
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      foreach (write_open[i]) write_open[i] <= 0;
      foreach (read_beats[i]) read_beats[i].delete();
      foreach (read_sum[i]) read_sum[i] <= 0;
      read_sent   <= 0;
      atomic_seen <= '0;
      write_any   <= '0;
    end else begin
      if (at_wpc_valid && at_wpc_atomic_r) atomic_seen[at_wpc_id] <= 1'b1;
      if (at_wpc_valid && at_wpc_last) begin
        write_open[at_wpc_id] <= write_open[at_wpc_id] + 1;
        write_any[at_wpc_id]  <= 1'b1;
      end
      if (b_done && b_expected) begin
        write_open[s_axi_bid] <= write_open[s_axi_bid] - 1;
        write_any[s_axi_bid]  <= write_open[s_axi_bid] != 1;
      end
      if (b_done && b_expected && at_wpc_valid && at_wpc_last && (at_wpc_id == s_axi_bid)) begin
        write_open[s_axi_bid] <= write_open[s_axi_bid];
        write_any[s_axi_bid]  <= 1'b1;
      end
      if (at_rpc_valid) begin
        if (at_rpc_last) begin
          read_beats[at_rpc_id].push_back(read_sum[at_rpc_id] + at_rpc_beats);
          read_sum[at_rpc_id] <= 0;
        end else begin
          read_sum[at_rpc_id] <= read_sum[at_rpc_id] + at_rpc_beats;
        end
      end
      if (r_done) begin
        read_sent <= s_axi_rlast ? 0 : read_sent + 1;
        if (s_axi_rlast && r_expected) void'(read_beats[s_axi_rid].pop_front());
      end
    end
  end

  a_b_issued :
  assert property (@(posedge clk) disable iff (rst) b_done |-> b_expected);
  a_r_issued :
  assert property (@(posedge clk) disable iff (rst) r_done && r_checked |-> r_expected && r_count_right);

  // LINK-RESET FLUSH
  // Every tag outstanding at a link reset completes within TAGS + 8 cycles.
  localparam int FLUSH_BOUND = TAGS + 8;

  int unsigned since_link_reset;

  always_ff @(posedge clk) begin
    if (rst) begin
      since_link_reset <= FLUSH_BOUND + 1;
    end else if (link_rst) begin
      since_link_reset <= 0;
    end else if (since_link_reset <= FLUSH_BOUND) begin
      since_link_reset <= since_link_reset + 1;
    end
  end

  a_flush_bound :
  assert property (@(posedge clk) disable iff (rst)
      (since_link_reset == FLUSH_BOUND) |-> ((outstanding & held) == '0));

endmodule

bind gsl_cpl gsl_cpl_sva #(
    .TAGS   (TAGS),
    .ENTRIES(ENTRIES)
) u_cpl_sva (
    .clk                (clk),
    .rst                (rst),
    .link_rst           (link_rst),
    .cfg_quar_thresh    (cfg_quar_thresh),
    .cp_wtag_valid      (cp_wtag_valid),
    .cp_rtag_valid      (cp_rtag_valid),
    .cp_wloc_valid      (cp_wloc_valid),
    .cp_rloc_valid      (cp_rloc_valid),
    .at_wpc_valid       (at_wpc_valid),
    .at_wpc_local       (at_wpc_local),
    .at_rpc_valid       (at_rpc_valid),
    .at_rpc_local       (at_rpc_local),
    .at_rpc_beats       (at_rpc_beats),
    .xr_rsp_valid       (xr_rsp_valid),
    .cp_rsp_pop         (cp_rsp_pop),
    .s_axi_bid          (s_axi_bid),
    .s_axi_bresp        (s_axi_bresp),
    .s_axi_bvalid       (s_axi_bvalid),
    .s_axi_bready       (s_axi_bready),
    .s_axi_rid          (s_axi_rid),
    .s_axi_rdata        (s_axi_rdata),
    .s_axi_rresp        (s_axi_rresp),
    .s_axi_rlast        (s_axi_rlast),
    .s_axi_rvalid       (s_axi_rvalid),
    .s_axi_rready       (s_axi_rready),
    .cp_quar_count      (cp_quar_count),
    .cp_quar_limit      (cp_quar_limit),
    .outstanding        (outstanding_reg),
    .quarantined        (quarantined_reg),
    .held               (held_reg),
    .parked             (parked_reg),
    .done               (done_reg),
    .head               (head_reg),
    .linked             (linked_reg),
    .write_stage2_valid (write_stage2_valid_reg),
    .write_stage2_local (write_stage2_local_reg),
    .write_stage2_entry (write_stage2_entry_reg),
    .read_stage2_valid  (read_stage2_valid_reg),
    .read_stage2_local  (read_stage2_local_reg),
    .read_stage2_entry  (read_stage2_entry_reg),
    .read_release_valid (read_release_valid),
    .read_release_last  (u_rrel.release_last),
    .read_release_linked(read_release_linked),
    .write_return_tag   (write_return_tag),
    .write_release_tag  (write_release_entry[TW-1:0]),
    .cp_wtag            (cp_wtag),
    .cp_rtag            (cp_rtag),
    .at_wpc_id          (at_wpc_id),
    .at_wpc_last        (at_wpc_last),
    .at_wpc_atomic_r    (at_wpc_atomic_r),
    .at_rpc_id          (at_rpc_id),
    .at_rpc_last        (at_rpc_last),
    .data_return_tag    (data_return_valid && !data_return_local),
    .data_return_index  (data_return_entry[TW-1:0]),
    .sweep_return       (sweep_returned),
    .sweep_return_index (sweep_tag)
);
