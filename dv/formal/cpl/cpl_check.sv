// Completion tracker at a small size, with one watched tag, ID and burst of each kind.
`include "gsl_defs.vh"
module cpl_check #(
    parameter TAGS  = 4,
    parameter CHECK = 0,  // 0 tag use, 1 write order, 2 read order, 3 flush, 4 reach
    parameter FLUSH_BOUND = TAGS + 6,
    parameter TW = $clog2(TAGS),
    parameter IW = `GSL_ID_W
) (
    input wire                  clk,
    input wire                  rst,
    input wire                  link_rst,
    input wire                  at_wpc_valid,
    input wire                  at_wpc_local,
    input wire [           1:0] at_wpc_status,
    input wire [ `GSL_ID_W-1:0] at_wpc_id,
    input wire                  at_wpc_last,
    input wire                  at_wpc_atomic_r,
    input wire [           7:0] at_wpc_rextra,
    input wire [           7:0] at_wpc_addr,
    input wire [           2:0] at_wpc_size,
    input wire                  at_rpc_valid,
    input wire                  at_rpc_local,
    input wire [           1:0] at_rpc_status,
    input wire [ `GSL_ID_W-1:0] at_rpc_id,
    input wire                  at_rpc_last,
    input wire [           7:0] at_rpc_addr,
    input wire [           2:0] at_rpc_size,
    input wire [           8:0] at_rpc_beats,
    input wire                  xr_rsp_valid,
    input wire [ `GSL_RS_W-1:0] xr_rsp,
    input wire                  xr_rbuf_we,
    input wire [`GSL_TAG_W-1:0] xr_rbuf_tag,
    input wire [`GSL_ROW_W-1:0] xr_rbuf_data,
    input wire                  s_axi_bready,
    input wire                  s_axi_rready,
    input wire [        TW-1:0] watch_tag,
    input wire [        IW-1:0] watch_id,
    input wire [           2:0] watch_write,  // issue number among the ID's write bursts
    input wire [           2:0] watch_read,
    input wire [          31:0] cfg_tag_timeout,
    input wire [           9:0] cfg_quar_thresh,
    input wire [          15:0] cfg_reset_quar
);
  localparam LOCAL = 4;

  // RESET AT START
  reg started_reg = 1'b0;

  always @(posedge clk) begin
    started_reg <= 1'b1;
  end

  // WATCHED ITEMS
  // Free inputs held constant from the first cycle.
  reg [TW-1:0] watch_tag_reg;
  reg [IW-1:0] watch_id_reg;
  reg [2:0] watch_write_reg;
  reg [2:0] watch_read_reg;
  reg [31:0] timeout_reg;
  reg [9:0] quar_thresh_reg;
  reg [15:0] reset_quar_reg;

  always @(posedge clk) begin
    watch_tag_reg   <= watch_tag;
    watch_id_reg    <= watch_id;
    watch_write_reg <= watch_write;
    watch_read_reg  <= watch_read;
    timeout_reg     <= cfg_tag_timeout;
    quar_thresh_reg <= cfg_quar_thresh;
    reset_quar_reg  <= cfg_reset_quar;
  end

  always @(*) begin
    if (started_reg) begin
      assume (watch_tag == watch_tag_reg);
      assume (watch_id == watch_id_reg);
      assume (watch_write == watch_write_reg);
      assume (watch_read == watch_read_reg);
      assume (cfg_tag_timeout == timeout_reg);
      assume (cfg_quar_thresh == quar_thresh_reg);
      assume (cfg_reset_quar == reset_quar_reg);
    end
  end

  wire live = started_reg && !rst;

  // UNIT
  wire cp_wtag_valid;
  wire [`GSL_ENT_W-1:0] cp_wtag;
  wire cp_rtag_valid;
  wire [`GSL_ENT_W-1:0] cp_rtag;
  wire cp_wloc_valid;
  wire [`GSL_ENT_W-1:0] cp_wloc;
  wire cp_rloc_valid;
  wire [`GSL_ENT_W-1:0] cp_rloc;
  wire cp_rsp_pop;
  wire [IW-1:0] s_axi_bid;
  wire [1:0] s_axi_bresp;
  wire s_axi_bvalid;
  wire [IW-1:0] s_axi_rid;
  wire [`GSL_DATA_W-1:0] s_axi_rdata;
  wire [1:0] s_axi_rresp;
  wire s_axi_rlast;
  wire s_axi_rvalid;
  wire cp_outstanding;
  wire [9:0] cp_quar_count;
  wire cp_quar_limit;
  wire cp_timeout;
  wire cp_late_rsp;
  wire cp_unexp_cpl;

  gsl_cpl #(
      .TAGS         (TAGS),
      .LOCAL_ENTRIES(LOCAL),
      .ID_BITS      (1),
      .STAMP_W      (6)
  ) u_cpl (
      .clk            (clk),
      .rst            (rst),
      .link_rst       (link_rst),
      .cfg_tag_timeout(cfg_tag_timeout),
      .cfg_quar_thresh(cfg_quar_thresh),
      .cfg_reset_quar (cfg_reset_quar),
      .cp_wtag_valid  (cp_wtag_valid),
      .cp_wtag        (cp_wtag),
      .cp_rtag_valid  (cp_rtag_valid),
      .cp_rtag        (cp_rtag),
      .cp_wloc_valid  (cp_wloc_valid),
      .cp_wloc        (cp_wloc),
      .cp_rloc_valid  (cp_rloc_valid),
      .cp_rloc        (cp_rloc),
      .at_wpc_valid   (at_wpc_valid),
      .at_wpc_local   (at_wpc_local),
      .at_wpc_status  (at_wpc_status),
      .at_wpc_id      (at_wpc_id),
      .at_wpc_last    (at_wpc_last),
      .at_wpc_atomic_r(at_wpc_atomic_r),
      .at_wpc_rextra  (at_wpc_rextra),
      .at_wpc_addr    (at_wpc_addr),
      .at_wpc_size    (at_wpc_size),
      .at_rpc_valid   (at_rpc_valid),
      .at_rpc_local   (at_rpc_local),
      .at_rpc_status  (at_rpc_status),
      .at_rpc_id      (at_rpc_id),
      .at_rpc_last    (at_rpc_last),
      .at_rpc_addr    (at_rpc_addr),
      .at_rpc_size    (at_rpc_size),
      .at_rpc_beats   (at_rpc_beats),
      .xr_rsp_valid   (xr_rsp_valid),
      .xr_rsp         (xr_rsp),
      .cp_rsp_pop     (cp_rsp_pop),
      .xr_rbuf_we     (xr_rbuf_we),
      .xr_rbuf_tag    (xr_rbuf_tag),
      .xr_rbuf_data   (xr_rbuf_data),
      .s_axi_bid      (s_axi_bid),
      .s_axi_bresp    (s_axi_bresp),
      .s_axi_bvalid   (s_axi_bvalid),
      .s_axi_bready   (s_axi_bready),
      .s_axi_rid      (s_axi_rid),
      .s_axi_rdata    (s_axi_rdata),
      .s_axi_rresp    (s_axi_rresp),
      .s_axi_rlast    (s_axi_rlast),
      .s_axi_rvalid   (s_axi_rvalid),
      .s_axi_rready   (s_axi_rready),
      .cp_outstanding (cp_outstanding),
      .cp_quar_count  (cp_quar_count),
      .cp_quar_limit  (cp_quar_limit),
      .cp_timeout     (cp_timeout),
      .cp_late_rsp    (cp_late_rsp),
      .cp_unexp_cpl   (cp_unexp_cpl)
  );

  // PIECE AND RESPONSE EVENTS
  wire write_remote = at_wpc_valid && !at_wpc_local;
  wire read_remote = at_rpc_valid && !at_rpc_local;
  wire [TW-1:0] write_tag = cp_wtag[TW-1:0];
  wire [TW-1:0] read_tag = cp_rtag[TW-1:0];
  wire [`GSL_TAG_W-1:0] response_tag = xr_rsp[`GSL_RS_TAG];
  wire response_in_range = response_tag < TAGS;
  wire response_pop = cp_rsp_pop && response_in_range;
  wire b_done = s_axi_bvalid && s_axi_bready;
  wire r_done = s_axi_rvalid && s_axi_rready;

  // Completions applied by the tracker, from a response or from the sweep.
  wire complete_now = u_cpl.complete_now;
  wire [TW-1:0] complete_tag = u_cpl.completion_tag_reg;
  wire [1:0] complete_status = u_cpl.complete_status;

  // Tags returned to the free list.
  wire return_a = u_cpl.write_return_tag;
  wire [TW-1:0] return_a_tag = u_cpl.write_release_entry[TW-1:0];
  wire return_b = u_cpl.data_return_valid && !u_cpl.data_return_local;
  wire [TW-1:0] return_b_tag = u_cpl.data_return_entry[TW-1:0];
  wire return_s = u_cpl.sweep_returned;
  wire [TW-1:0] return_s_tag = u_cpl.sweep_tag;
  wire watch_returned = (return_a && (return_a_tag == watch_tag)) ||
                        (return_b && (return_b_tag == watch_tag)) ||
                        (return_s && (return_s_tag == watch_tag));

  // LINK STATE
  // A link reset leaves the link down for far longer than these proofs run,
  // so every piece after it is completed locally.
  reg link_reset_seen_reg;

  always @(posedge clk) begin
    if (rst) begin
      link_reset_seen_reg <= 1'b0;
    end else if (link_rst) begin
      link_reset_seen_reg <= 1'b1;
    end
  end

  // RESPONSES OWED
  // The peer sends one response per remote piece. One still owed when its tag
  // is taken again is dropped by the peer, as its lifetime has passed.
  reg [TAGS-1:0] owed_reg;

  always @(posedge clk) begin
    if (rst) begin
      owed_reg <= {TAGS{1'b0}};
    end else begin
      if (response_pop) owed_reg[response_tag[TW-1:0]] <= 1'b0;
      if (write_remote) owed_reg[write_tag] <= 1'b1;
      if (read_remote) owed_reg[read_tag] <= 1'b1;
    end
  end

  // OPEN BURSTS
  // The pieces of one burst come one after another in their own stream.
  reg write_open_reg;
  reg [IW-1:0] write_open_id_reg;
  reg read_open_reg;
  reg [IW-1:0] read_open_id_reg;

  always @(posedge clk) begin
    if (rst) begin
      write_open_reg <= 1'b0;
      read_open_reg  <= 1'b0;
    end else begin
      if (at_wpc_valid) begin
        write_open_reg    <= !at_wpc_last;
        write_open_id_reg <= at_wpc_id;
      end
      if (at_rpc_valid) begin
        read_open_reg    <= !at_rpc_last;
        read_open_id_reg <= at_rpc_id;
      end
    end
  end

  // INPUT RULES
  reg link_reset_late_reg;

  always @(posedge clk) begin
    link_reset_late_reg <= link_rst;
  end

  always @(*) begin
    if (!started_reg) assume (rst);
    if (started_reg) begin
      // a piece takes an offered entry
      if (write_remote) assume (cp_wtag_valid);
      if (at_wpc_valid && at_wpc_local) assume (cp_wloc_valid);
      if (read_remote) assume (cp_rtag_valid);
      if (at_rpc_valid && at_rpc_local) assume (cp_rloc_valid);

      // narrowed sizes: two IDs and up to three beats a piece
      assume (at_wpc_id < 2);
      assume (at_rpc_id < 2);
      assume ((at_rpc_beats != 9'd0) && (at_rpc_beats <= 9'd3));
      assume (at_wpc_rextra <= 8'd1);

      // data and addresses play no part here
      assume ((at_wpc_addr == 8'd0) && (at_wpc_size == 3'd0));
      assume ((at_rpc_addr == 8'd0) && (at_rpc_size == 3'd0));
      if (at_wpc_valid && at_wpc_atomic_r) assume (at_wpc_last && !write_open_reg);

      // R beats of atomics are ordered freely against reads of their ID
      if ((CHECK == 2) && at_wpc_valid && at_wpc_atomic_r) assume (at_wpc_id != watch_id);

      // bursts are split in order
      if (at_wpc_valid && write_open_reg) assume (at_wpc_id == write_open_id_reg);
      if (at_rpc_valid && read_open_reg) assume (at_rpc_id == read_open_id_reg);

      // only responses the peer owes
      if (xr_rsp_valid && response_in_range) assume (owed_reg[response_tag[TW-1:0]]);

      // no remote piece while the link is down
      if (link_rst || link_reset_late_reg || link_reset_seen_reg) begin
        assume (!write_remote && !read_remote);
      end
    end
  end

  // TAG IN USE
  // Set when the watched tag is taken and cleared when it is back in the free
  // list, with the reason it was allowed back.
  reg busy_reg;
  reg reset_since_take_reg;

  always @(posedge clk) begin
    if (rst) begin
      busy_reg <= 1'b0;
      reset_since_take_reg <= 1'b0;
    end else begin
      if (watch_returned) busy_reg <= 1'b0;
      if (link_rst) reset_since_take_reg <= 1'b1;
      if ((write_remote && (write_tag == watch_tag)) || (read_remote && (read_tag == watch_tag))) begin
        busy_reg <= 1'b1;
        reset_since_take_reg <= 1'b0;
      end
    end
  end

  generate
    if (CHECK == 0) begin : g_tag_use
      always @(*) begin
        if (live) begin
          if (write_remote && read_remote) assert (write_tag != read_tag);
          if (write_remote && (write_tag == watch_tag)) assert (!busy_reg);
          if (read_remote && (read_tag == watch_tag)) assert (!busy_reg);
          if (watch_returned) begin
            assert (busy_reg);
            assert (!owed_reg[watch_tag] || reset_since_take_reg);
          end
        end
      end
    end
  endgenerate

  // WATCHED BURSTS
  // The watched ID's write and read bursts are numbered in issue order. The
  // watched burst of each kind keeps the tags of its remote pieces not yet
  // completed, the worst status of its pieces (writes) and its beat count
  // (reads). Counts stop at 7, past every issue number watched.
  reg [2:0] write_issued_reg;  // write bursts of the ID whose last piece is in
  reg [2:0] write_answered_reg;  // B responses of the ID
  reg [TAGS-1:0] write_waiting_reg;
  reg [1:0] write_worst_reg;
  reg [2:0] read_issued_reg;
  reg [2:0] read_answered_reg;  // R bursts of the ID, by RLAST
  reg [TAGS-1:0] read_waiting_reg;
  reg [4:0] read_beats_reg;  // beats of the watched burst
  reg [4:0] read_sent_reg;  // beats of the ID's current R burst

  wire write_watched = at_wpc_valid && (at_wpc_id == watch_id) &&
                       (write_issued_reg == watch_write);
  wire read_watched = at_rpc_valid && (at_rpc_id == watch_id) && (read_issued_reg == watch_read);
  wire b_watched_id = b_done && (s_axi_bid == watch_id);
  wire r_watched_id = r_done && (s_axi_rid == watch_id);
  wire write_done_watched = complete_now && write_waiting_reg[complete_tag];
  wire write_local_watched = write_watched && at_wpc_local;
  wire [1:0] done_status = write_done_watched ? complete_status : 2'd0;
  wire [1:0] local_status = write_local_watched ? at_wpc_status : 2'd0;
  wire [1:0] new_worst = (done_status > local_status) ? done_status : local_status;
  wire [1:0] worst_next = (new_worst > write_worst_reg) ? new_worst : write_worst_reg;

  always @(posedge clk) begin
    if (rst) begin
      write_issued_reg   <= 3'd0;
      write_answered_reg <= 3'd0;
      write_waiting_reg  <= {TAGS{1'b0}};
      write_worst_reg    <= 2'd0;
      read_issued_reg    <= 3'd0;
      read_answered_reg  <= 3'd0;
      read_waiting_reg   <= {TAGS{1'b0}};
      read_beats_reg     <= 5'd0;
      read_sent_reg      <= 5'd0;
    end else begin
      // completions, then pieces of this cycle
      write_worst_reg <= worst_next;
      if (write_done_watched) write_waiting_reg[complete_tag] <= 1'b0;
      if (complete_now) read_waiting_reg[complete_tag] <= 1'b0;
      if (write_watched && !at_wpc_local) write_waiting_reg[write_tag] <= 1'b1;
      if (read_watched) begin
        read_beats_reg <= read_beats_reg + at_rpc_beats[4:0];
        if (!at_rpc_local) read_waiting_reg[read_tag] <= 1'b1;
      end
      if (at_wpc_valid && at_wpc_last && (at_wpc_id == watch_id) && (write_issued_reg != 3'd7)) begin
        write_issued_reg <= write_issued_reg + 3'd1;
      end
      if (at_rpc_valid && at_rpc_last && (at_rpc_id == watch_id) && (read_issued_reg != 3'd7)) begin
        read_issued_reg <= read_issued_reg + 3'd1;
      end
      if (b_watched_id && (write_answered_reg != 3'd7)) begin
        write_answered_reg <= write_answered_reg + 3'd1;
      end
      if (r_watched_id) begin
        read_sent_reg <= s_axi_rlast ? 5'd0 : read_sent_reg + 5'd1;
        if (s_axi_rlast && (read_answered_reg != 3'd7)) read_answered_reg <= read_answered_reg + 3'd1;
      end
    end
  end

  generate
    if (CHECK == 1) begin : g_write_order
      // The n-th B of the ID answers its n-th write burst, after every piece of
      // that burst has completed, with the worst status of its pieces.
      always @(*) begin
        if (live && b_watched_id) begin
          assert (write_answered_reg < write_issued_reg);
          if (write_answered_reg == watch_write) begin
            assert (write_waiting_reg == {TAGS{1'b0}});
            assert (s_axi_bresp == write_worst_reg);
          end
        end
      end
    end

    // The order proofs see two responses of the watched ID and a flushed tag.
    if (CHECK == 4) begin : g_reach
      always @(*) begin
        if (live) begin
          cover (b_watched_id && (write_answered_reg == 3'd1));
          cover (r_watched_id && s_axi_rlast && (read_answered_reg == 3'd1));
          cover (complete_now && u_cpl.complete_sweep && (complete_tag == watch_tag));
        end
      end
    end

    if (CHECK == 2) begin : g_read_order
      // The n-th R burst of the ID answers its n-th read burst, once the burst
      // is closed, with the full beat count of its pieces. A piece's beats can
      // leave before a later piece of the burst completes, so completion is
      // checked at RLAST.
      always @(*) begin
        if (live && r_watched_id) begin
          assert (read_answered_reg < read_issued_reg);
          if (read_answered_reg == watch_read) begin
            assert ((read_sent_reg + 5'd1 == read_beats_reg) == s_axi_rlast);
            if (s_axi_rlast) assert (read_waiting_reg == {TAGS{1'b0}});
          end
        end
      end
    end
  endgenerate

  // STATES THE BOUND MUST PASS
  // A flush of all four tags after one link reset, a tag quarantined by a
  // timeout that is back in the free list, and the last R beat of a watched
  // read burst with a flushed piece. Each is checked once as a failing
  // assertion with -D REACH=1, 2 or 3, outside make formal, the first two
  // with CHECK=4. The watched ID's R bursts are counted by RLAST, and an
  // atomic of that ID also ends one, so the third runs with CHECK=2.
  wire flush_completion = complete_now && u_cpl.complete_sweep && u_cpl.completion_held;
  wire timeout_completion = u_cpl.complete_timeout;
  reg [2:0] flushed_reg;
  reg [TAGS-1:0] timed_out_reg;

  always @(posedge clk) begin
    if (rst) begin
      flushed_reg   <= 3'd0;
      timed_out_reg <= {TAGS{1'b0}};
    end else begin
      if (link_rst) begin
        flushed_reg <= 3'd0;
      end else if (flush_completion && (flushed_reg != 3'd7)) begin
        flushed_reg <= flushed_reg + 3'd1;
      end
      if (timeout_completion) timed_out_reg[complete_tag] <= 1'b1;
      if (return_s) timed_out_reg[return_s_tag] <= 1'b0;
    end
  end

  // the watched read burst had a piece flushed
  reg read_flushed_reg;

  always @(posedge clk) begin
    if (rst) begin
      read_flushed_reg <= 1'b0;
    end else if (flush_completion && read_waiting_reg[complete_tag]) begin
      read_flushed_reg <= 1'b1;
    end
  end

  wire four_flushed = flush_completion && (flushed_reg == 3'd3);
  wire flushed_read_answered = r_watched_id && s_axi_rlast && read_flushed_reg &&
                               (read_answered_reg == watch_read);
  wire quarantine_returned = return_s && timed_out_reg[return_s_tag];

`ifdef REACH
  always @(*) begin
    if (live) begin
      if (`REACH == 1) assert (!four_flushed);
      if (`REACH == 2) assert (!quarantine_returned);
      if (`REACH == 3) assert (!flushed_read_answered);
    end
  end
`endif

  // LINK-RESET FLUSH
  // The watched tag completes exactly once for each take, and when a link
  // reset finds it outstanding, within FLUSH_BOUND cycles of the reset.
  reg taken_reg;  // taken and not yet completed
  reg [7:0] waited_reg;
  reg flushing_reg;

  always @(posedge clk) begin
    if (rst) begin
      taken_reg    <= 1'b0;
      flushing_reg <= 1'b0;
      waited_reg   <= 8'd0;
    end else begin
      if (complete_now && (complete_tag == watch_tag)) begin
        taken_reg    <= 1'b0;
        flushing_reg <= 1'b0;
      end
      if ((write_remote && (write_tag == watch_tag)) || (read_remote && (read_tag == watch_tag))) begin
        taken_reg <= 1'b1;
      end
      if (link_rst && (taken_reg || (write_remote && (write_tag == watch_tag)) ||
                       (read_remote && (read_tag == watch_tag)))) begin
        flushing_reg <= 1'b1;
        waited_reg   <= 8'd0;
      end else if (flushing_reg && (waited_reg != 8'hFF)) begin
        waited_reg <= waited_reg + 8'd1;
      end
    end
  end

  generate
    if (CHECK == 3) begin : g_flush
      always @(*) begin
        if (live) begin
          if (complete_now && (complete_tag == watch_tag)) assert (taken_reg);
          assert (!flushing_reg || (waited_reg < FLUSH_BOUND));
        end
      end
    end
  endgenerate

endmodule
