// Completion tracker at a small size, with one watched tag, ID and burst of each kind.
`include "gsl_defs.vh"
`ifndef TAG_INVARIANT
`ifdef TAG_USE_ASSUMED
`define TAG_INVARIANT assume
`else
`define TAG_INVARIANT assert
`endif
`endif
module cpl_check #(
    parameter TAGS  = 4,
    parameter CHECK = 0,  // 0 tag use, 1 write order, 2 read order, 3 flush, 4 reach
    parameter FLUSH_BOUND = TAGS + 6,
    parameter INDUCT = 0,  // state invariants for the unbounded proofs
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
    input wire [           3:0] watch_write,  // issue number among the ID's write bursts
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
  reg [3:0] watch_write_reg;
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
  // After a link reset the link needs at least eight init flits of two beats
  // each before it can carry a request again, so no remote piece comes in the
  // 16 cycles after it.
  localparam DOWN_CYCLES = 16;
  reg [4:0] link_down_reg;  // cycles since the last link reset, up to DOWN_CYCLES

  always @(posedge clk) begin
    if (rst) begin
      link_down_reg <= DOWN_CYCLES;
    end else if (link_rst) begin
      link_down_reg <= 5'd0;
    end else if (link_down_reg != DOWN_CYCLES) begin
      link_down_reg <= link_down_reg + 5'd1;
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
      if (link_rst || (link_down_reg != DOWN_CYCLES)) begin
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
  // (reads). Read counts stop at 7, past every issue number the bounded proof
  // reaches. Write counts wrap at 16, because a count that stops would fail
  // the eighth B of an ID, and the watched burst's record starts again at its
  // first piece. No more than 12 write bursts of one ID are in flight (8
  // entries and 4 B slots), so the numbers mod 16 tell them apart.
  reg [3:0] write_issued_reg;  // write bursts of the ID whose last piece is in
  reg [3:0] write_answered_reg;  // B responses of the ID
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
      write_issued_reg   <= 4'd0;
      write_answered_reg <= 4'd0;
      write_waiting_reg  <= {TAGS{1'b0}};
      write_worst_reg    <= 2'd0;
      read_issued_reg    <= 3'd0;
      read_answered_reg  <= 3'd0;
      read_waiting_reg   <= {TAGS{1'b0}};
      read_beats_reg     <= 5'd0;
      read_sent_reg      <= 5'd0;
    end else begin
      // completions, then pieces of this cycle
      if (write_watched && !write_open_reg) begin
        write_worst_reg   <= local_status;
        write_waiting_reg <= {TAGS{1'b0}};
      end else begin
        write_worst_reg <= worst_next;
        if (write_done_watched) write_waiting_reg[complete_tag] <= 1'b0;
      end
      if (complete_now) read_waiting_reg[complete_tag] <= 1'b0;
      if (write_watched && !at_wpc_local) write_waiting_reg[write_tag] <= 1'b1;
      if (read_watched) begin
        read_beats_reg <= read_beats_reg + at_rpc_beats[4:0];
        if (!at_rpc_local) read_waiting_reg[read_tag] <= 1'b1;
      end
      if (at_wpc_valid && at_wpc_last && (at_wpc_id == watch_id)) begin
        write_issued_reg <= write_issued_reg + 4'd1;
      end
      if (at_rpc_valid && at_rpc_last && (at_rpc_id == watch_id) && (read_issued_reg != 3'd7)) begin
        read_issued_reg <= read_issued_reg + 3'd1;
      end
      if (b_watched_id) begin
        write_answered_reg <= write_answered_reg + 4'd1;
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
          assert (write_answered_reg != write_issued_reg);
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
          cover (b_watched_id && (write_answered_reg == 4'd1));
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

  // STATE INVARIANTS
  // The unbounded proofs assert where every entry is. Each entry in use holds
  // exactly one token that returns it to its free list: a registration stage,
  // its ID list (outstanding or done), a release stage, a return-flagged slot
  // of the piece or atomic queue, or, for a quarantined, held or parked tag,
  // the sweep. Each list entry holds at most one release ticket, only as a
  // head. The watched-item properties above follow from these. Built with
  // TAG_USE_ASSUMED, the harness takes them as assumptions for the
  // write-order induction, because tag_use proves them on this harness under
  // the same input rules.
  localparam ENTRIES = TAGS + LOCAL;
  localparam EW = $clog2(ENTRIES);

  generate
    if (INDUCT != 0) begin : g_induct
      // entries in use, and their kind, for every entry
      reg [ENTRIES-1:0] in_use_reg;
      reg [ENTRIES-1:0] entry_read_reg;
      reg [ENTRIES-1:0] entry_id_reg;
      reg [ENTRIES-1:0] behind_reg;  // later piece of a read burst whose first is still gated
      reg [2:0] since_reset_reg;
      integer x;
      wire [EW-1:0] take_write_entry = at_wpc_local ? TAGS[EW-1:0] + u_cpl.local_offer_write :
                                                      cp_wtag[EW-1:0];
      wire [EW-1:0] take_read_entry = at_rpc_local ? TAGS[EW-1:0] + u_cpl.local_offer_read :
                                                     cp_rtag[EW-1:0];

      always @(posedge clk) begin
        if (rst) begin
          in_use_reg      <= {ENTRIES{1'b0}};
          behind_reg      <= {ENTRIES{1'b0}};
          since_reset_reg <= 3'd0;
        end else begin
          if (since_reset_reg != 3'd7) since_reset_reg <= since_reset_reg + 3'd1;
          if (u_cpl.read_ungate) begin
            for (x = 0; x < ENTRIES; x = x + 1) begin
              if (entry_id_reg[x] == u_cpl.read_stage2_id_reg[0]) behind_reg[x] <= 1'b0;
            end
          end
          if (u_cpl.write_return_tag || u_cpl.write_return_local) begin
            in_use_reg[u_cpl.write_release_entry] <= 1'b0;
          end
          if (u_cpl.data_return_valid) in_use_reg[u_cpl.data_return_entry] <= 1'b0;
          if (u_cpl.sweep_returned) in_use_reg[u_cpl.sweep_tag] <= 1'b0;
          if (at_wpc_valid) begin
            in_use_reg[take_write_entry]     <= 1'b1;
            entry_read_reg[take_write_entry] <= 1'b0;
            entry_id_reg[take_write_entry]   <= at_wpc_id[0];
          end
          if (at_rpc_valid) begin
            in_use_reg[take_read_entry]     <= 1'b1;
            entry_read_reg[take_read_entry] <= 1'b1;
            entry_id_reg[take_read_entry]   <= at_rpc_id[0];
            behind_reg[take_read_entry]     <= read_open_reg;
          end
        end
      end

      wire [ENTRIES-1:0] outstanding_all = {{LOCAL{1'b0}}, u_cpl.outstanding_reg};
      wire [ENTRIES-1:0] flags_all = {
        {LOCAL{1'b0}}, u_cpl.quarantined_reg | u_cpl.held_reg | u_cpl.parked_reg
      };
      wire [ENTRIES-1:0] registered_all = outstanding_all | u_cpl.done_reg;
      wire write_release = u_cpl.u_wrel.release_valid_reg;
      wire [EW-1:0] write_release_entry = u_cpl.u_wrel.release_entry_reg;
      wire read_release = u_cpl.u_rrel.release_valid_reg;
      wire [EW-1:0] read_release_entry = u_cpl.u_rrel.release_entry_reg;

      // registration stages see the current list tails
      always @(*) begin
        if (live) begin
          if (u_cpl.write_stage1_valid_reg) begin
            `TAG_INVARIANT (u_cpl.write_stage1_local_reg == (u_cpl.write_stage1_entry_reg >= TAGS));
          end
          if (u_cpl.write_stage2_valid_reg) begin
            `TAG_INVARIANT (u_cpl.write_stage2_local_reg == (u_cpl.write_stage2_entry_reg >= TAGS));
          end
          if (u_cpl.read_stage1_valid_reg) begin
            `TAG_INVARIANT (u_cpl.read_stage1_local_reg == (u_cpl.read_stage1_entry_reg >= TAGS));
          end
          if (u_cpl.read_stage2_valid_reg) begin
            `TAG_INVARIANT (u_cpl.read_stage2_local_reg == (u_cpl.read_stage2_entry_reg >= TAGS));
          end
          if (u_cpl.write_stage1_valid_reg) begin
            `TAG_INVARIANT (u_cpl.write_stage1_id_reg == entry_id_reg[u_cpl.write_stage1_entry_reg]);
          end
          if (u_cpl.write_stage2_valid_reg) begin
            `TAG_INVARIANT (u_cpl.write_stage2_id_reg == entry_id_reg[u_cpl.write_stage2_entry_reg]);
          end
          if (u_cpl.read_stage1_valid_reg) begin
            `TAG_INVARIANT (u_cpl.read_stage1_id_reg == entry_id_reg[u_cpl.read_stage1_entry_reg]);
          end
          if (u_cpl.read_stage2_valid_reg) begin
            `TAG_INVARIANT (u_cpl.read_stage2_id_reg == entry_id_reg[u_cpl.read_stage2_entry_reg]);
          end
          if (u_cpl.write_stage2_valid_reg) begin
            `TAG_INVARIANT (u_cpl.write_prev_tail ==
                    u_cpl.u_write_tail.g_flops.mem[u_cpl.write_stage2_id_reg[0]]);
          end
          if (u_cpl.read_stage2_valid_reg) begin
            `TAG_INVARIANT (u_cpl.read_prev_tail ==
                    u_cpl.u_read_tail.g_flops.mem[u_cpl.read_stage2_id_reg[0]][EW-1:0]);
            `TAG_INVARIANT (u_cpl.read_prev_first ==
                    u_cpl.u_read_tail.g_flops.mem[u_cpl.read_stage2_id_reg[0]][2*EW-1:EW]);
          end
        end
      end

      // the read stream has at most one open burst, its newest
      wire read_open_any = |u_cpl.read_open_reg;
      wire newest_open = u_cpl.read_stage1_valid_reg ? !u_cpl.read_stage1_last_reg :
                         u_cpl.read_stage2_valid_reg ? !u_cpl.read_stage2_last_reg : read_open_any;
      wire newest_id = u_cpl.read_stage1_valid_reg ? u_cpl.read_stage1_id_reg[0] :
                       u_cpl.read_stage2_valid_reg ? u_cpl.read_stage2_id_reg[0] :
                       u_cpl.read_open_reg[1];

      always @(*) begin
        if (live) begin
          `TAG_INVARIANT (!(u_cpl.read_open_reg[0] && u_cpl.read_open_reg[1]));
          `TAG_INVARIANT (read_open_reg == newest_open);
          if (read_open_reg) `TAG_INVARIANT (read_open_id_reg == newest_id);
          if (u_cpl.read_stage1_valid_reg && u_cpl.read_stage2_valid_reg &&
              !u_cpl.read_stage2_last_reg) begin
            `TAG_INVARIANT (u_cpl.read_stage1_id_reg == u_cpl.read_stage2_id_reg);
          end
          if (u_cpl.read_stage2_valid_reg && read_open_any) begin
            `TAG_INVARIANT (u_cpl.read_open_reg[u_cpl.read_stage2_id_reg[0]]);
          end
          if (u_cpl.read_stage1_valid_reg && !u_cpl.read_stage2_valid_reg && read_open_any) begin
            `TAG_INVARIANT (u_cpl.read_open_reg[u_cpl.read_stage1_id_reg[0]]);
          end
        end
      end

      // release stages
      always @(*) begin
        if (live) begin
          if (write_release) begin
            `TAG_INVARIANT (u_cpl.done_reg[write_release_entry] && u_cpl.head_reg[write_release_entry]);
            `TAG_INVARIANT (!entry_read_reg[write_release_entry]);
            `TAG_INVARIANT (u_cpl.u_wrel.desc == u_cpl.u_wrel.u_desc.g_flops.mem[write_release_entry]);
            if (u_cpl.linked_reg[write_release_entry]) begin
              `TAG_INVARIANT (u_cpl.u_wrel.successor ==
                      u_cpl.u_wrel.u_next.g_flops.mem[write_release_entry]);
            end
          end
          if (read_release) begin
            `TAG_INVARIANT (u_cpl.done_reg[read_release_entry] && u_cpl.head_reg[read_release_entry]);
            `TAG_INVARIANT (entry_read_reg[read_release_entry]);
            `TAG_INVARIANT (u_cpl.u_rrel.desc == u_cpl.u_rrel.u_desc.g_flops.mem[read_release_entry]);
            if (u_cpl.linked_reg[read_release_entry]) begin
              `TAG_INVARIANT (u_cpl.u_rrel.successor ==
                      u_cpl.u_rrel.u_next.g_flops.mem[read_release_entry]);
            end
          end
          `TAG_INVARIANT ({1'b0, u_cpl.u_wrel.atomic_count} + write_release <= 4);
          `TAG_INVARIANT ({1'b0, u_cpl.u_rrel.piece_count} + read_release <= 4);
          if (u_cpl.u_rrel.await_valid_reg) begin
            `TAG_INVARIANT (outstanding_all[u_cpl.u_rrel.await_entry_reg]);
            `TAG_INVARIANT (u_cpl.head_reg[u_cpl.u_rrel.await_entry_reg]);
            `TAG_INVARIANT (!u_cpl.gate_reg[u_cpl.u_rrel.await_entry_reg]);
            `TAG_INVARIANT (entry_read_reg[u_cpl.u_rrel.await_entry_reg]);
          end
        end
      end

      // list tails and open read bursts
      genvar d;
      for (d = 0; d < 2; d = d + 1) begin : g_id
        wire [EW-1:0] write_tail = u_cpl.u_write_tail.g_flops.mem[d];
        wire [EW-1:0] read_tail = u_cpl.u_read_tail.g_flops.mem[d][EW-1:0];
        wire [EW-1:0] read_first = u_cpl.u_read_tail.g_flops.mem[d][2*EW-1:EW];
        wire tail_last = u_cpl.u_rrel.u_desc.g_flops.mem[read_tail][20];

        always @(*) begin
          if (live) begin
            if (u_cpl.write_live_reg[d]) begin
              `TAG_INVARIANT (registered_all[write_tail] && !entry_read_reg[write_tail]);
              `TAG_INVARIANT (entry_id_reg[write_tail] == d);
              `TAG_INVARIANT (!u_cpl.linked_reg[write_tail]);
            end
            if (u_cpl.read_live_reg[d]) begin
              `TAG_INVARIANT (registered_all[read_tail] && entry_read_reg[read_tail]);
              `TAG_INVARIANT (entry_id_reg[read_tail] == d);
              `TAG_INVARIANT (!u_cpl.linked_reg[read_tail]);
              `TAG_INVARIANT (tail_last == !u_cpl.read_open_reg[d]);
            end
            if (u_cpl.read_open_reg[d]) begin
              `TAG_INVARIANT (u_cpl.read_live_reg[d]);
              `TAG_INVARIANT (registered_all[read_first] && entry_read_reg[read_first]);
              `TAG_INVARIANT (entry_id_reg[read_first] == d);
              `TAG_INVARIANT (u_cpl.gate_reg[read_first]);
              `TAG_INVARIANT ((read_tail == read_first) || behind_reg[read_tail]);
            end
          end
        end
      end

      // sweep pipeline
      always @(*) begin
        if (live) begin
          if (since_reset_reg >= 3'd1) begin
            `TAG_INVARIANT (u_cpl.u_sweep.tag_1_reg == u_cpl.u_sweep.sweep_ptr_reg - 2'd1);
          end
          if (since_reset_reg >= 3'd2) begin
            `TAG_INVARIANT (u_cpl.u_sweep.tag_2_reg == u_cpl.u_sweep.sweep_ptr_reg - 2'd2);
          end
          if (since_reset_reg >= 3'd3) begin
            `TAG_INVARIANT (u_cpl.u_sweep.tag_3_reg == u_cpl.u_sweep.sweep_ptr_reg - 2'd3);
          end
          if (since_reset_reg >= 3'd4) begin
            `TAG_INVARIANT (u_cpl.u_sweep.tag_4_reg == u_cpl.u_sweep.sweep_ptr_reg);
          end

          // reset state reaches the flags stage by stage
          if (since_reset_reg == 3'd0) begin
            `TAG_INVARIANT (!u_cpl.write_stage1_valid_reg && !u_cpl.read_stage1_valid_reg);
          end
          if (since_reset_reg <= 3'd1) begin
            `TAG_INVARIANT (!u_cpl.write_stage2_valid_reg && !u_cpl.read_stage2_valid_reg);
          end
          if (since_reset_reg <= 3'd2) begin
            `TAG_INVARIANT (u_cpl.outstanding_reg == {TAGS{1'b0}});
            `TAG_INVARIANT (u_cpl.quarantined_reg == {TAGS{1'b0}});
            `TAG_INVARIANT (u_cpl.held_reg == {TAGS{1'b0}} && u_cpl.parked_reg == {TAGS{1'b0}});
          end
          if (since_reset_reg <= 3'd3) `TAG_INVARIANT (!u_cpl.u_sweep.return_4_reg);
          if (u_cpl.u_sweep.return_4_reg) begin
            `TAG_INVARIANT (u_cpl.parked_reg[u_cpl.u_sweep.tag_4_reg] ||
                    u_cpl.held_reg[u_cpl.u_sweep.tag_4_reg]);
            `TAG_INVARIANT (!u_cpl.outstanding_reg[u_cpl.u_sweep.tag_4_reg]);
            `TAG_INVARIANT (!u_cpl.done_reg[u_cpl.u_sweep.tag_4_reg]);
          end
        end
      end

      // watched tag: a response still owed keeps it out of every return path
      always @(*) begin
        if (live) begin
          if (owed_reg[watch_tag] && in_use_reg[watch_tag] && !reset_since_take_reg) begin
            `TAG_INVARIANT (outstanding_all[watch_tag] || u_cpl.quarantined_reg[watch_tag] ||
                    (u_cpl.write_stage1_valid_reg && (u_cpl.write_stage1_entry_reg == watch_tag)) ||
                    (u_cpl.read_stage1_valid_reg && (u_cpl.read_stage1_entry_reg == watch_tag)) ||
                    (u_cpl.write_stage2_valid_reg && (u_cpl.write_stage2_entry_reg == watch_tag)) ||
                    (u_cpl.read_stage2_valid_reg && (u_cpl.read_stage2_entry_reg == watch_tag)));
          end
          if (u_cpl.held_reg[watch_tag]) `TAG_INVARIANT (reset_since_take_reg);
          `TAG_INVARIANT (busy_reg == in_use_reg[watch_tag]);
        end
      end

      genvar e, f;
      for (e = 0; e < ENTRIES; e = e + 1) begin : g_entry
        localparam [EW-1:0] E = e;
        localparam REMOTE = (e < TAGS);

        // tokens
        wire stage_1w = u_cpl.write_stage1_valid_reg && (u_cpl.write_stage1_entry_reg == E);
        wire stage_1r = u_cpl.read_stage1_valid_reg && (u_cpl.read_stage1_entry_reg == E);
        wire stage_2w = u_cpl.write_stage2_valid_reg && (u_cpl.write_stage2_entry_reg == E);
        wire stage_2r = u_cpl.read_stage2_valid_reg && (u_cpl.read_stage2_entry_reg == E);
        wire release_w = write_release && (write_release_entry == E);
        wire release_r = read_release && (read_release_entry == E);
        wire registered = registered_all[e];
        wire outstanding = outstanding_all[e];
        wire done = u_cpl.done_reg[e];
        wire flags = flags_all[e];
        wire list_token = registered && !release_w && !release_r;
        wire sweep_token = flags && !outstanding && !done;
        wire [3:0] atomic_tokens;
        wire [3:0] piece_tokens;

        regq_copies #(
            .WIDTH(EW + `GSL_ID_W + 13),
            .DEPTH(4),
            .LSB  (`GSL_ID_W + 13),
            .VW   (EW),
            .FLAG (1)
        ) u_atomic_tokens (
            .check    (live),
            .watch    (E),
            .slots    (u_cpl.u_wrel.u_atomic_queue.slots_reg),
            .write_ptr(u_cpl.u_wrel.u_atomic_queue.write_ptr_reg),
            .read_ptr (u_cpl.u_wrel.u_atomic_queue.read_ptr_reg),
            .count    (u_cpl.u_wrel.u_atomic_queue.count_reg),
            .copies   (atomic_tokens)
        );

        regq_copies #(
            .WIDTH(EW + `GSL_ID_W + 25),
            .DEPTH(4),
            .LSB  (`GSL_ID_W + 25),
            .VW   (EW),
            .FLAG (1)
        ) u_piece_tokens (
            .check    (live),
            .watch    (E),
            .slots    (u_cpl.u_rrel.u_piece_queue.slots_reg),
            .write_ptr(u_cpl.u_rrel.u_piece_queue.write_ptr_reg),
            .read_ptr (u_cpl.u_rrel.u_piece_queue.read_ptr_reg),
            .count    (u_cpl.u_rrel.u_piece_queue.count_reg),
            .copies   (piece_tokens)
        );

        wire [7:0] tokens = stage_1w + stage_1r + stage_2w + stage_2r + list_token + release_w +
                            release_r + atomic_tokens + piece_tokens + sweep_token;

        // release tickets
        wire [3:0] write_done_tickets;
        wire [3:0] write_ready_tickets;
        wire [3:0] write_chain_tickets;
        wire [3:0] read_done_tickets;
        wire [3:0] read_ready_tickets;
        wire [3:0] read_chain_tickets;
        wire await_ticket = u_cpl.u_rrel.await_valid_reg && (u_cpl.u_rrel.await_entry_reg == E);

        if (REMOTE) begin : g_done
          fifo_copies #(
              .WIDTH(TW),
              .DEPTH(TAGS)
          ) u_write (
              .check      (live),
              .watch      (E[TW-1:0]),
              .write_ptr  (u_cpl.u_wrel.u_done.write_ptr_reg),
              .read_ptr   (u_cpl.u_wrel.u_done.read_ptr_reg),
              .stored     (u_cpl.u_wrel.u_done.stored_reg),
              .contents   (u_cpl.u_wrel.u_done.u_ram.g_flops.mem),
              .inflight   (u_cpl.u_wrel.u_done.inflight_reg),
              .rdata      (u_cpl.u_wrel.u_done.ram_rdata),
              .first      (u_cpl.u_wrel.u_done.first_valid_reg),
              .first_data (u_cpl.u_wrel.u_done.first_data_reg),
              .second     (u_cpl.u_wrel.u_done.second_valid_reg),
              .second_data(u_cpl.u_wrel.u_done.second_data_reg),
              .copies     (write_done_tickets),
              .entries    ()
          );

          fifo_copies #(
              .WIDTH(TW),
              .DEPTH(TAGS)
          ) u_read (
              .check      (live),
              .watch      (E[TW-1:0]),
              .write_ptr  (u_cpl.u_rrel.u_done.write_ptr_reg),
              .read_ptr   (u_cpl.u_rrel.u_done.read_ptr_reg),
              .stored     (u_cpl.u_rrel.u_done.stored_reg),
              .contents   (u_cpl.u_rrel.u_done.u_ram.g_flops.mem),
              .inflight   (u_cpl.u_rrel.u_done.inflight_reg),
              .rdata      (u_cpl.u_rrel.u_done.ram_rdata),
              .first      (u_cpl.u_rrel.u_done.first_valid_reg),
              .first_data (u_cpl.u_rrel.u_done.first_data_reg),
              .second     (u_cpl.u_rrel.u_done.second_valid_reg),
              .second_data(u_cpl.u_rrel.u_done.second_data_reg),
              .copies     (read_done_tickets),
              .entries    ()
          );
        end else begin : g_no_done
          assign write_done_tickets = 4'd0;
          assign read_done_tickets  = 4'd0;
        end

        fifo_copies #(
            .WIDTH(EW),
            .DEPTH(LOCAL)
        ) u_write_ready (
            .check      (live),
            .watch      (E),
            .write_ptr  (u_cpl.u_wrel.u_ready.write_ptr_reg),
            .read_ptr   (u_cpl.u_wrel.u_ready.read_ptr_reg),
            .stored     (u_cpl.u_wrel.u_ready.stored_reg),
            .contents   (u_cpl.u_wrel.u_ready.u_ram.g_flops.mem),
            .inflight   (u_cpl.u_wrel.u_ready.inflight_reg),
            .rdata      (u_cpl.u_wrel.u_ready.ram_rdata),
            .first      (u_cpl.u_wrel.u_ready.first_valid_reg),
            .first_data (u_cpl.u_wrel.u_ready.first_data_reg),
            .second     (u_cpl.u_wrel.u_ready.second_valid_reg),
            .second_data(u_cpl.u_wrel.u_ready.second_data_reg),
            .copies     (write_ready_tickets),
            .entries    ()
        );

        fifo_copies #(
            .WIDTH(EW),
            .DEPTH(ENTRIES)
        ) u_read_ready (
            .check      (live),
            .watch      (E),
            .write_ptr  (u_cpl.u_rrel.u_ready.write_ptr_reg),
            .read_ptr   (u_cpl.u_rrel.u_ready.read_ptr_reg),
            .stored     (u_cpl.u_rrel.u_ready.stored_reg),
            .contents   (u_cpl.u_rrel.u_ready.u_ram.g_flops.mem),
            .inflight   (u_cpl.u_rrel.u_ready.inflight_reg),
            .rdata      (u_cpl.u_rrel.u_ready.ram_rdata),
            .first      (u_cpl.u_rrel.u_ready.first_valid_reg),
            .first_data (u_cpl.u_rrel.u_ready.first_data_reg),
            .second     (u_cpl.u_rrel.u_ready.second_valid_reg),
            .second_data(u_cpl.u_rrel.u_ready.second_data_reg),
            .copies     (read_ready_tickets),
            .entries    ()
        );

        regq_copies #(
            .WIDTH(EW),
            .DEPTH(2),
            .VW   (EW)
        ) u_write_chain (
            .check    (live),
            .watch    (E),
            .slots    (u_cpl.u_wrel.u_chain.slots_reg),
            .write_ptr(u_cpl.u_wrel.u_chain.write_ptr_reg),
            .read_ptr (u_cpl.u_wrel.u_chain.read_ptr_reg),
            .count    (u_cpl.u_wrel.u_chain.count_reg),
            .copies   (write_chain_tickets)
        );

        regq_copies #(
            .WIDTH(EW),
            .DEPTH(2),
            .VW   (EW)
        ) u_read_chain (
            .check    (live),
            .watch    (E),
            .slots    (u_cpl.u_rrel.u_chain.slots_reg),
            .write_ptr(u_cpl.u_rrel.u_chain.write_ptr_reg),
            .read_ptr (u_cpl.u_rrel.u_chain.read_ptr_reg),
            .count    (u_cpl.u_rrel.u_chain.count_reg),
            .copies   (read_chain_tickets)
        );

        wire [7:0] write_tickets = write_done_tickets + write_ready_tickets + write_chain_tickets;
        wire [7:0] read_tickets = read_done_tickets + read_ready_tickets + read_chain_tickets;

        // free lists
        wire [7:0] pool_copies;

        if (REMOTE) begin : g_tag
          pool_copies #(
              .COUNT(TAGS)
          ) u_pool (
              .check        (live),
              .watch        (E[TW-1:0]),
              .init_index   (u_cpl.u_tag_pool.init_index_reg),
              .slot_count   (u_cpl.u_tag_pool.slot_count_reg),
              .slots        (u_cpl.u_tag_pool.slot_reg),
              .a_write_ptr  (u_cpl.u_tag_pool.u_fifo_a.write_ptr_reg),
              .a_read_ptr   (u_cpl.u_tag_pool.u_fifo_a.read_ptr_reg),
              .a_stored     (u_cpl.u_tag_pool.u_fifo_a.stored_reg),
              .a_contents   (u_cpl.u_tag_pool.u_fifo_a.u_ram.g_flops.mem),
              .a_inflight   (u_cpl.u_tag_pool.u_fifo_a.inflight_reg),
              .a_rdata      (u_cpl.u_tag_pool.u_fifo_a.ram_rdata),
              .a_first      (u_cpl.u_tag_pool.u_fifo_a.first_valid_reg),
              .a_first_data (u_cpl.u_tag_pool.u_fifo_a.first_data_reg),
              .a_second     (u_cpl.u_tag_pool.u_fifo_a.second_valid_reg),
              .a_second_data(u_cpl.u_tag_pool.u_fifo_a.second_data_reg),
              .b_write_ptr  (u_cpl.u_tag_pool.u_fifo_b.write_ptr_reg),
              .b_read_ptr   (u_cpl.u_tag_pool.u_fifo_b.read_ptr_reg),
              .b_stored     (u_cpl.u_tag_pool.u_fifo_b.stored_reg),
              .b_contents   (u_cpl.u_tag_pool.u_fifo_b.u_ram.g_flops.mem),
              .b_inflight   (u_cpl.u_tag_pool.u_fifo_b.inflight_reg),
              .b_rdata      (u_cpl.u_tag_pool.u_fifo_b.ram_rdata),
              .b_first      (u_cpl.u_tag_pool.u_fifo_b.first_valid_reg),
              .b_first_data (u_cpl.u_tag_pool.u_fifo_b.first_data_reg),
              .b_second     (u_cpl.u_tag_pool.u_fifo_b.second_valid_reg),
              .b_second_data(u_cpl.u_tag_pool.u_fifo_b.second_data_reg),
              .copies       (pool_copies)
          );
        end else begin : g_local
          localparam [EW-1:0] INDEX = e - TAGS;

          pool_copies #(
              .COUNT(LOCAL)
          ) u_pool (
              .check        (live),
              .watch        (INDEX[$clog2(LOCAL)-1:0]),
              .init_index   (u_cpl.u_local_pool.init_index_reg),
              .slot_count   (u_cpl.u_local_pool.slot_count_reg),
              .slots        (u_cpl.u_local_pool.slot_reg),
              .a_write_ptr  (u_cpl.u_local_pool.u_fifo_a.write_ptr_reg),
              .a_read_ptr   (u_cpl.u_local_pool.u_fifo_a.read_ptr_reg),
              .a_stored     (u_cpl.u_local_pool.u_fifo_a.stored_reg),
              .a_contents   (u_cpl.u_local_pool.u_fifo_a.u_ram.g_flops.mem),
              .a_inflight   (u_cpl.u_local_pool.u_fifo_a.inflight_reg),
              .a_rdata      (u_cpl.u_local_pool.u_fifo_a.ram_rdata),
              .a_first      (u_cpl.u_local_pool.u_fifo_a.first_valid_reg),
              .a_first_data (u_cpl.u_local_pool.u_fifo_a.first_data_reg),
              .a_second     (u_cpl.u_local_pool.u_fifo_a.second_valid_reg),
              .a_second_data(u_cpl.u_local_pool.u_fifo_a.second_data_reg),
              .b_write_ptr  (u_cpl.u_local_pool.u_fifo_b.write_ptr_reg),
              .b_read_ptr   (u_cpl.u_local_pool.u_fifo_b.read_ptr_reg),
              .b_stored     (u_cpl.u_local_pool.u_fifo_b.stored_reg),
              .b_contents   (u_cpl.u_local_pool.u_fifo_b.u_ram.g_flops.mem),
              .b_inflight   (u_cpl.u_local_pool.u_fifo_b.inflight_reg),
              .b_rdata      (u_cpl.u_local_pool.u_fifo_b.ram_rdata),
              .b_first      (u_cpl.u_local_pool.u_fifo_b.first_valid_reg),
              .b_first_data (u_cpl.u_local_pool.u_fifo_b.first_data_reg),
              .b_second     (u_cpl.u_local_pool.u_fifo_b.second_valid_reg),
              .b_second_data(u_cpl.u_local_pool.u_fifo_b.second_data_reg),
              .copies       (pool_copies)
          );
        end

        // predecessors in the ID lists
        reg [3:0] predecessors;
        integer k;

        always @(*) begin
          predecessors = 0;
          for (k = 0; k < ENTRIES; k = k + 1) begin
            if (u_cpl.linked_reg[k] &&
                ((entry_read_reg[k] ? u_cpl.u_rrel.u_next.g_flops.mem[k] :
                                      u_cpl.u_wrel.u_next.g_flops.mem[k]) == E)) begin
              predecessors = predecessors + 1;
            end
          end
        end

        wire [EW-1:0] read_next = u_cpl.u_rrel.u_next.g_flops.mem[e];
        wire [EW-1:0] write_next = u_cpl.u_wrel.u_next.g_flops.mem[e];
        wire desc_last = u_cpl.u_rrel.u_desc.g_flops.mem[e][20];
        wire [`GSL_ID_W-1:0] read_desc_id = u_cpl.u_rrel.u_desc.g_flops.mem[e][`GSL_ID_W+20:21];
        wire [`GSL_ID_W-1:0] write_desc_id = u_cpl.u_wrel.u_desc.g_flops.mem[e][`GSL_ID_W+2:3];

        always @(*) begin
          if (live) begin
            `TAG_INVARIANT (tokens == {7'd0, in_use_reg[e]});
            `TAG_INVARIANT (pool_copies + in_use_reg[e] == 8'd1);
            `TAG_INVARIANT (!(outstanding && done));
            if (!in_use_reg[e]) `TAG_INVARIANT (!registered && !u_cpl.head_reg[e] && !u_cpl.linked_reg[e]);
            if (flags && done) `TAG_INVARIANT (u_cpl.status_reg[2*e+:2] != `GSL_ST_OKAY);
            if (REMOTE && registered) `TAG_INVARIANT (u_cpl.kind_read_reg[e] == entry_read_reg[e]);
            if (stage_1w || stage_2w) `TAG_INVARIANT (!entry_read_reg[e]);
            if (stage_1r || stage_2r) `TAG_INVARIANT (entry_read_reg[e]);
            if (REMOTE && u_cpl.quarantined_reg[e]) begin
              `TAG_INVARIANT (!outstanding && !u_cpl.held_reg[e] && !u_cpl.parked_reg[e]);
            end
            if (REMOTE && u_cpl.parked_reg[e]) `TAG_INVARIANT (!outstanding && !u_cpl.quarantined_reg[e]);

            // tickets
            `TAG_INVARIANT (write_tickets + read_tickets + await_ticket + release_w + release_r <= 8'd1);
            if (write_tickets != 8'd0) begin
              `TAG_INVARIANT (done && u_cpl.head_reg[e] && !entry_read_reg[e]);
            end
            if (read_tickets != 8'd0) begin
              `TAG_INVARIANT (done && u_cpl.head_reg[e] && entry_read_reg[e] && !u_cpl.gate_reg[e]);
            end
            if (u_cpl.gate_reg[e]) begin
              `TAG_INVARIANT (registered && entry_read_reg[e]);
              `TAG_INVARIANT ((u_cpl.read_open_reg[0] &&
                       (u_cpl.u_read_tail.g_flops.mem[0][2*EW-1:EW] == E)) ||
                      (u_cpl.read_open_reg[1] &&
                       (u_cpl.u_read_tail.g_flops.mem[1][2*EW-1:EW] == E)));
            end

            // links
            if (u_cpl.head_reg[e]) `TAG_INVARIANT (registered && (predecessors == 4'd0));
            if (stage_1r) begin
              `TAG_INVARIANT (behind_reg[e] == (u_cpl.read_stage2_valid_reg ? !u_cpl.read_stage2_last_reg :
                                                                      read_open_any));
            end
            if (stage_2r) `TAG_INVARIANT (behind_reg[e] == u_cpl.read_open_reg[entry_id_reg[e]]);
            if (behind_reg[e] && registered) `TAG_INVARIANT (u_cpl.read_open_reg[entry_id_reg[e]]);
            if (behind_reg[e]) begin
              `TAG_INVARIANT (entry_read_reg[e] && !u_cpl.head_reg[e]);
              `TAG_INVARIANT (stage_1r || stage_2r || (registered && !release_r));
              `TAG_INVARIANT ((read_open_reg && (read_open_id_reg == entry_id_reg[e])) ||
                      (u_cpl.read_stage1_valid_reg &&
                       (u_cpl.read_stage1_id_reg == entry_id_reg[e])) ||
                      (u_cpl.read_stage2_valid_reg &&
                       (u_cpl.read_stage2_id_reg == entry_id_reg[e])));
            end
            if (predecessors != 4'd0) `TAG_INVARIANT (registered && (predecessors == 4'd1));
            if (registered || stage_2w || stage_2r) begin
              if (entry_read_reg[e]) `TAG_INVARIANT (read_desc_id == entry_id_reg[e]);
              else `TAG_INVARIANT (write_desc_id == entry_id_reg[e]);
            end
            if (registered && !u_cpl.linked_reg[e]) begin
              if (entry_read_reg[e]) begin
                `TAG_INVARIANT (u_cpl.read_live_reg[entry_id_reg[e]]);
                `TAG_INVARIANT (u_cpl.u_read_tail.g_flops.mem[entry_id_reg[e]][EW-1:0] == E);
              end else begin
                `TAG_INVARIANT (u_cpl.write_live_reg[entry_id_reg[e]]);
                `TAG_INVARIANT (u_cpl.u_write_tail.g_flops.mem[entry_id_reg[e]] == E);
              end
            end
            if (u_cpl.linked_reg[e]) begin
              `TAG_INVARIANT (registered);
              if (entry_read_reg[e]) begin
                `TAG_INVARIANT (entry_read_reg[read_next]);
                `TAG_INVARIANT (behind_reg[read_next] == (behind_reg[e] || u_cpl.gate_reg[e]));
                `TAG_INVARIANT (entry_id_reg[read_next] == entry_id_reg[e]);
                if (u_cpl.gate_reg[read_next]) `TAG_INVARIANT (desc_last);
              end else begin
                `TAG_INVARIANT (!entry_read_reg[write_next]);
                `TAG_INVARIANT (entry_id_reg[write_next] == entry_id_reg[e]);
              end
            end
          end
        end
      end
    end
  endgenerate

  // WRITE ORDER INVARIANTS
  // Built with CHECK=1 and INDUCT=1 only. Each write entry of the watched ID
  // keeps the issue number of its burst, which rises by one after each last
  // piece along the ID list, through the registration stages, up to the
  // issue count. The head belongs to the oldest burst without a B, and the B
  // queue holds the bursts before it in order, so issued minus answered
  // counts the B slots of the ID and the last pieces not yet released. The
  // watched burst's record is its pieces' statuses, done or staged, and the
  // ID's worst status in the release logic while the burst is released.
  generate
    if ((CHECK == 1) && (INDUCT != 0)) begin : g_write_induct
      localparam BW = IW + 2;

      reg [4*ENTRIES-1:0] burst_reg;
      reg [4*ENTRIES-1:0] piece_reg;  // piece number, so a list never closes on itself
      reg [ENTRIES-1:0] last_reg;
      reg [ENTRIES-1:0] first_reg;
      reg [3:0] pieces_reg;  // pieces of the ID taken, mod 16

      always @(posedge clk) begin
        if (at_wpc_valid) begin
          burst_reg[4*g_induct.take_write_entry+:4] <= write_issued_reg;
          piece_reg[4*g_induct.take_write_entry+:4] <= pieces_reg;
          last_reg[g_induct.take_write_entry]       <= at_wpc_last;
          first_reg[g_induct.take_write_entry]      <= !write_open_reg;
        end
        if (rst) begin
          pieces_reg <= 4'd0;
        end else if (at_wpc_valid && (at_wpc_id == watch_id)) begin
          pieces_reg <= pieces_reg + 4'd1;
        end
      end

      wire watch_valid = (watch_id[IW-1:1] == 0);
      wire wid = watch_id[0];
      wire watch_open = write_open_reg && (write_open_id_reg == watch_id);
      wire [3:0] issued = write_issued_reg - write_answered_reg;
      wire [3:0] watch_distance = watch_write - write_answered_reg;
      wire started = (watch_distance < issued) || ((watch_distance == issued) && watch_open);
      wire [1:0] release_worst = watch_valid ? u_cpl.u_wrel.worst_reg[2*wid+:2] : 2'd0;
      wire live_list = watch_valid && u_cpl.write_live_reg[wid];
      wire [EW-1:0] tail = u_cpl.u_write_tail.g_flops.mem[wid];
      wire [EW-1:0] stage_1 = u_cpl.write_stage1_entry_reg;
      wire [EW-1:0] stage_2 = u_cpl.write_stage2_entry_reg;
      wire mine_1 = u_cpl.write_stage1_valid_reg && (u_cpl.write_stage1_id_reg == watch_id);
      wire mine_2 = u_cpl.write_stage2_valid_reg && (u_cpl.write_stage2_id_reg == watch_id);

      // entries of the watched ID in the list or a registration stage
      reg [ENTRIES-1:0] mine;
      reg [3:0] mine_count;
      reg [3:0] last_count;
      reg [1:0] burst_worst;
      reg [TAGS-1:0] waiting;
      reg [1:0] status;
      integer k;

      always @(*) begin
        mine_count  = 0;
        last_count  = 0;
        burst_worst = 2'd0;
        waiting     = {TAGS{1'b0}};
        for (k = 0; k < ENTRIES; k = k + 1) begin
          mine[k] = g_induct.in_use_reg[k] && !g_induct.entry_read_reg[k] &&
                    ({{(IW - 1) {1'b0}}, g_induct.entry_id_reg[k]} == watch_id) &&
                    (g_induct.registered_all[k] ||
                     (u_cpl.write_stage1_valid_reg && (stage_1 == k)) ||
                     (u_cpl.write_stage2_valid_reg && (stage_2 == k)));
          if (mine[k]) mine_count = mine_count + 4'd1;
          if (mine[k] && last_reg[k]) last_count = last_count + 4'd1;
          if (mine[k] && (burst_reg[4*k+:4] == watch_write)) begin
            status = 2'd0;
            if (u_cpl.done_reg[k]) status = u_cpl.status_reg[2*k+:2];
            else if (k >= TAGS && u_cpl.write_stage2_valid_reg && (stage_2 == k)) begin
              status = u_cpl.write_stage2_status_reg;
            end else if (k >= TAGS) status = u_cpl.write_stage1_status_reg;
            if (status > burst_worst) burst_worst = status;
            if ((k < TAGS) && !u_cpl.done_reg[k]) waiting[k] = 1'b1;
          end
        end
      end

      // B slots of the watched ID, oldest first
      reg [3:0] queued;
      reg [1:0] queued_worst;
      reg [1:0] slot_index;
      reg [BW-1:0] slot;
      reg slot_ids_known;
      integer j;

      always @(*) begin
        queued         = 4'd0;
        queued_worst   = 2'd0;
        slot_ids_known = 1'b1;
        for (j = 0; j < 4; j = j + 1) begin
          slot_index = u_cpl.u_wrel.u_b_queue.read_ptr_reg + j[1:0];
          slot       = u_cpl.u_wrel.u_b_queue.slots_reg[BW*slot_index+:BW];
          if ((j < u_cpl.u_wrel.u_b_queue.count_reg) && (slot[BW-1:3] != 0)) begin
            slot_ids_known = 1'b0;
          end
          if ((j < u_cpl.u_wrel.u_b_queue.count_reg) && (slot[BW-1:2] == watch_id)) begin
            if (queued == watch_distance) queued_worst = slot[1:0];
            queued = queued + 4'd1;
          end
        end
      end

      wire [3:0] tail_next = burst_reg[4*tail+:4] + last_reg[tail];
      wire [3:0] stage_2_next = burst_reg[4*stage_2+:4] + last_reg[stage_2];
      wire [3:0] stage_1_next = burst_reg[4*stage_1+:4] + last_reg[stage_1];
      wire [3:0] stage_2_distance = burst_reg[4*stage_2+:4] - write_answered_reg;
      wire [3:0] stage_1_distance = burst_reg[4*stage_1+:4] - write_answered_reg;
      wire [1:0] head_worst = (watch_distance == queued) ? release_worst : 2'd0;
      wire [1:0] record_worst = (head_worst > burst_worst) ? head_worst : burst_worst;

      always @(*) begin
        if (live) begin
          assert (issued == queued + last_count);
          assert (u_cpl.u_wrel.u_b_queue.count_reg + u_cpl.u_wrel.release_valid_reg <= 4);
          assert (u_cpl.u_wrel.u_b_queue.write_ptr_reg - u_cpl.u_wrel.u_b_queue.read_ptr_reg ==
                  u_cpl.u_wrel.u_b_queue.count_reg[1:0]);
          assert (slot_ids_known);

          // registration stages follow the tail
          if (mine_1) assert (last_reg[stage_1] == u_cpl.write_stage1_last_reg);
          if (mine_2) begin
            if (live_list) begin
              assert (burst_reg[4*stage_2+:4] == tail_next);
              assert (piece_reg[4*stage_2+:4] == piece_reg[4*tail+:4] + 4'd1);
              assert (first_reg[stage_2] == last_reg[tail]);
            end else begin
              assert (stage_2_distance == queued);
              if (first_reg[stage_2]) assert (release_worst == 2'd0);
            end
          end
          if (mine_1) begin
            if (mine_2) begin
              assert (burst_reg[4*stage_1+:4] == stage_2_next);
              assert (piece_reg[4*stage_1+:4] == piece_reg[4*stage_2+:4] + 4'd1);
              assert (first_reg[stage_1] == last_reg[stage_2]);
            end else if (live_list) begin
              assert (burst_reg[4*stage_1+:4] == tail_next);
              assert (piece_reg[4*stage_1+:4] == piece_reg[4*tail+:4] + 4'd1);
              assert (first_reg[stage_1] == last_reg[tail]);
            end else begin
              assert (stage_1_distance == queued);
              if (first_reg[stage_1]) assert (release_worst == 2'd0);
            end
          end

          // the newest piece against the issue count
          if (mine_1) begin
            assert (piece_reg[4*stage_1+:4] + 4'd1 == pieces_reg);
            assert (stage_1_next == write_issued_reg);
            assert (watch_open == !last_reg[stage_1]);
          end else if (mine_2) begin
            assert (piece_reg[4*stage_2+:4] + 4'd1 == pieces_reg);
            assert (stage_2_next == write_issued_reg);
            assert (watch_open == !last_reg[stage_2]);
          end else if (live_list) begin
            assert (piece_reg[4*tail+:4] + 4'd1 == pieces_reg);
            assert (tail_next == write_issued_reg);
            assert (watch_open == !last_reg[tail]);
          end else if (!watch_open) begin
            assert (release_worst == 2'd0);
          end

          // the watched burst's record
          if (started && (watch_distance < queued)) begin
            assert (queued_worst == write_worst_reg);
            assert (write_waiting_reg == {TAGS{1'b0}});
          end
          if (started && (watch_distance >= queued)) begin
            assert (record_worst == write_worst_reg);
            assert (write_waiting_reg == waiting);
          end
        end
      end

      genvar e, f;
      for (e = 0; e < ENTRIES; e = e + 1) begin : g_entry
        wire [3:0] distance = burst_reg[4*e+:4] - write_answered_reg;
        wire [3:0] age = pieces_reg - 4'd1 - piece_reg[4*e+:4];  // pieces of the ID taken since
        wire [EW-1:0] next = u_cpl.u_wrel.u_next.g_flops.mem[e];
        wire desc_last = u_cpl.u_wrel.u_desc.g_flops.mem[e][2];

        // The ID's pieces held are its newest ones and the head the oldest.
        // Issue numbers never fall from an older piece to a newer one, and a
        // last piece is the newest of its burst. This keeps the order along
        // the list without following it.
        always @(*) begin
          if (live && mine[e]) begin
            if (g_induct.registered_all[e]) assert (live_list);
            assert (age < mine_count);
            if (u_cpl.head_reg[e]) assert (age + 4'd1 == mine_count);
          end
        end

        for (f = 0; f < ENTRIES; f = f + 1) begin : g_pair
          if (f != e) begin : g_other
            always @(*) begin
              if (live && mine[e] && mine[f]) begin
                assert (piece_reg[4*e+:4] != piece_reg[4*f+:4]);
                if (last_reg[f] && (burst_reg[4*e+:4] == burst_reg[4*f+:4])) begin
                  assert (age > g_entry[f].age);
                end
                if (age > g_entry[f].age) begin
                  assert ({1'b0, distance} + last_reg[e] <= {1'b0, g_entry[f].distance});
                end
              end
            end
          end
        end

        always @(*) begin
          if (live && mine[e]) begin
            assert ((distance >= queued) && (distance <= issued));
            if (distance == issued) assert (!last_reg[e] && watch_open);
            if (g_induct.registered_all[e] || (u_cpl.write_stage2_valid_reg && (stage_2 == e))) begin
              assert (desc_last == last_reg[e]);
            end
            if (g_induct.registered_all[e] && !u_cpl.head_reg[e]) begin
              assert (g_induct.g_entry[e].predecessors == 4'd1);
            end
            if (u_cpl.linked_reg[e]) begin
              assert (piece_reg[4*next+:4] == piece_reg[4*e+:4] + 4'd1);
              assert (burst_reg[4*next+:4] == burst_reg[4*e+:4] + last_reg[e]);
              assert (first_reg[next] == last_reg[e]);
            end
            if (u_cpl.head_reg[e]) begin
              assert (distance == queued);
              if (first_reg[e]) assert (release_worst == 2'd0);
            end
            if (started && (burst_reg[4*e+:4] == watch_write)) begin
              if (u_cpl.done_reg[e]) assert (u_cpl.status_reg[2*e+:2] <= write_worst_reg);
              if ((e < TAGS) && !u_cpl.done_reg[e]) assert (write_waiting_reg[e]);
            end
          end
        end
      end
    end
  endgenerate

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
      // A tag that completes in the cycle of the link reset is not flushed.
      if (link_rst && ((taken_reg && !(complete_now && (complete_tag == watch_tag))) ||
                       (write_remote && (write_tag == watch_tag)) ||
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

    // The watched tag is taken while it is registered or outstanding. A
    // flush completes it when the sweep next reaches it after the snapshot,
    // two cycles after the sweep's third stage holds it.
    if ((CHECK == 3) && (INDUCT != 0)) begin : g_flush_induct
      wire stage_w = (u_cpl.write_stage1_valid_reg &&
                      (u_cpl.write_stage1_entry_reg == watch_tag)) ||
                     (u_cpl.read_stage1_valid_reg &&
                      (u_cpl.read_stage1_entry_reg == watch_tag)) ||
                     (u_cpl.write_stage2_valid_reg &&
                      (u_cpl.write_stage2_entry_reg == watch_tag)) ||
                     (u_cpl.read_stage2_valid_reg &&
                      (u_cpl.read_stage2_entry_reg == watch_tag));
      wire stage_2_remote = (u_cpl.write_stage2_valid_reg && !u_cpl.write_stage2_local_reg) ||
                            (u_cpl.read_stage2_valid_reg && !u_cpl.read_stage2_local_reg);
      wire stage_1_remote = (u_cpl.write_stage1_valid_reg && !u_cpl.write_stage1_local_reg) ||
                            (u_cpl.read_stage1_valid_reg && !u_cpl.read_stage1_local_reg);
      wire [TW-1:0] distance = watch_tag - u_cpl.u_sweep.tag_3_reg;
      wire claim_pending = u_cpl.u_sweep.claim_4_reg && (u_cpl.u_sweep.tag_4_reg == watch_tag);
      wire completion_pending = u_cpl.completion_valid_reg && u_cpl.completion_sweep_reg &&
                                (u_cpl.completion_tag_reg == watch_tag);

      always @(*) begin
        if (live) begin
          assert (taken_reg == (stage_w || u_cpl.outstanding_reg[watch_tag]));
          if (link_down_reg != DOWN_CYCLES) assert (!stage_1_remote);
          if ((link_down_reg != 5'd0) && (link_down_reg != DOWN_CYCLES)) assert (!stage_2_remote);
          if (flushing_reg) begin
            assert (taken_reg && (link_down_reg == waited_reg));
            if (waited_reg == 8'd0) begin
              assert (u_cpl.link_reset_late_reg);
            end else begin
              assert (u_cpl.held_reg[watch_tag] && u_cpl.outstanding_reg[watch_tag]);
              assert ((claim_pending && (waited_reg <= 8'd5)) ||
                      (completion_pending && (waited_reg <= 8'd6)) ||
                      (waited_reg + distance <= 8'd4));
            end
          end
        end
      end
    end
  endgenerate

endmodule
