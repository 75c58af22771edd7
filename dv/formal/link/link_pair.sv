// gsl_link_tx to gsl_link_rx through a channel that drops, delays and corrupts beats.
`include "gsl_defs.vh"
module link_pair #(
    parameter REPLAY_DEPTH = 8,
    parameter SEQ_W        = 4
) (
    input wire             clk,
    // PACKER
    input wire             pk_schedule,
    // CHANNEL
    input wire             ch_drop,
    input wire             ch_go,
    input wire             ch_err,
    input wire             ch_flip,
    input wire [      4:0] ch_flip_bit,
    // ACKS AND NAKS FROM THE PEER
    input wire             rv_valid,
    input wire [SEQ_W-1:0] rv_ack,
    input wire             rv_nak,
    // LINK FIELDS OF THE OTHER DIRECTION
    input wire [SEQ_W-1:0] own_ack_seq,
    input wire             own_ack_due,
    input wire             own_nak_pend,
    input wire [      1:0] own_credit,
    // CONFIGURATION, TAKEN IN RESET
    input wire [     15:0] replay_timer,
    input wire [      3:0] retry_limit,
    // LINK RESET
    input wire             link_reset,
    input wire             link_up
);

  localparam [SEQ_W-1:0] SEQ_LAST = {SEQ_W{1'b1}};
  localparam [SEQ_W-1:0] DEPTH = REPLAY_DEPTH;
  localparam TAG_W = SEQ_W + 2;  // wraps later than the sequence number
  localparam [TAG_W-1:0] TAG_HALF = 1 << (TAG_W - 1);
  localparam CH_DEPTH = 2;  // beats the channel holds back
  localparam HANDOVER = 9;  // schedule_hist_reg bit of the flit handed over
  localparam TAG_LO = 64;  // tag in unit 1, clear of the credit unit
  localparam WIRE_TAG_LO = 32 + TAG_LO;
  localparam CHECK_LO = `GSL_DATA_W - 32;  // check field in beat 1
  localparam NAK_TO_BEAT = `GSL_T_REPLAY - `GSL_LAT_LRX;  // lr_peer_nak to first replayed beat
  localparam NAK_TO_READ = `GSL_T_REPLAY - `GSL_LAT_LRX - `GSL_LAT_LTX;

  // RESET AND CONFIGURATION
  reg started = 1'b0;
  reg [15:0] cfg_replay_timer;
  reg [3:0] cfg_retry_limit;

  wire rst = !started;

`ifdef CHECK_BUFFER
`define TX_INVARIANTS
`endif
`ifdef CHECK_DELIVERY
`define TX_INVARIANTS
`endif
`ifdef CHECK_RETRY
`define TX_INVARIANTS
`endif
`ifdef CHECK_RX_RESTART
`define TX_INVARIANTS
`define DELIVERY_RULES
  wire link_rst = started && link_reset;
`elsif CHECK_RESTART
`define TX_INVARIANTS
  wire link_rst = started && link_reset;
`else
  wire link_rst = 1'b0;
  wire unused_link_reset = link_reset;
`endif
`ifdef CHECK_DELIVERY
`define DELIVERY_RULES
`endif

  wire [`GSL_LS_W-1:0] ls_state;
  wire down;

  always @(posedge clk) begin
    started <= 1'b1;
    if (rst) begin
      cfg_replay_timer <= replay_timer;
      cfg_retry_limit  <= retry_limit;
    end
  end

  // UNITS
  wire                    lt_stop;
  wire [       SEQ_W-1:0] lt_acked_seq;
  wire                    lt_gap_req;
  wire                    lt_ack_sent;
  wire                    pcs_tx_valid;
  wire                    pcs_tx_sof;
  wire [ `GSL_DATA_W-1:0] pcs_tx_data;
  wire                    lt_init_sent;
  wire                    lt_flit_sent;
  wire                    lt_nak_sent;
  wire                    lt_replay_start;
  wire                    lt_retry_limit;

  wire                    xt_flit_valid;
  wire [       SEQ_W-1:0] xt_flit_seq;
  wire                    xt_flit_cu;
  wire [`GSL_UNITS_W-1:0] xt_flit_units;
  wire [            13:0] xt_busy_ahead;

  wire                    pcs_rx_valid;
  wire                    pcs_rx_sof;
  wire [ `GSL_DATA_W-1:0] pcs_rx_data;
  wire                    pcs_rx_err;

  wire                    lr_flit_valid;
  wire [`GSL_UNITS_W-1:0] lr_flit_units;
  wire                    lr_flit_cu;
  wire                    lr_flit_replayed;
  wire                    lr_init_valid;
  wire                    lr_init_seen;
  wire                    lr_init_root;
  wire                    lr_cu_valid;
  wire [ `GSL_UNIT_W-1:0] lr_cu;
  wire                    lr_peer_ack_valid;
  wire [       SEQ_W-1:0] lr_peer_ack;
  wire                    lr_peer_nak;
  wire [       SEQ_W-1:0] lr_ack_seq;
  wire                    lr_ack_due;
  wire                    lr_nak_pend;
  wire                    lr_bad_flit;
  wire                    lr_dup;

  gsl_link_tx #(
      .REPLAY_DEPTH(REPLAY_DEPTH),
      .SEQ_W       (SEQ_W)
  ) u_tx (
      .clk              (clk),
      .rst              (rst),
      .link_rst         (link_rst),
      .ls_state         (ls_state),
      .mg_init_seen     (1'b1),
      .mg_init_echo     (1'b0),
      .cfg_root         (1'b0),
      .xt_flit_valid    (xt_flit_valid),
      .xt_flit_seq      (xt_flit_seq),
      .xt_flit_cu       (xt_flit_cu),
      .xt_flit_units    (xt_flit_units),
      .xt_busy_ahead    (xt_busy_ahead),
      .lt_stop          (lt_stop),
      .lt_acked_seq     (lt_acked_seq),
      .lt_gap_req       (lt_gap_req),
      .lr_ack_seq       (own_ack_seq),
      .lr_ack_due       (own_ack_due),
      .lr_nak_pend      (own_nak_pend),
      .lt_ack_sent      (lt_ack_sent),
      .lr_peer_ack_valid(rv_valid),
      .lr_peer_ack      (rv_ack),
      .lr_peer_nak      (rv_nak),
      .cr_cu            ({62'd0, own_credit}),
      .cfg_replay_timer (cfg_replay_timer),
      .cfg_retry_limit  (cfg_retry_limit),
      .pcs_tx_valid     (pcs_tx_valid),
      .pcs_tx_sof       (pcs_tx_sof),
      .pcs_tx_data      (pcs_tx_data),
      .lt_init_sent     (lt_init_sent),
      .lt_flit_sent     (lt_flit_sent),
      .lt_nak_sent      (lt_nak_sent),
      .lt_replay_start  (lt_replay_start),
      .lt_retry_limit   (lt_retry_limit)
  );

  gsl_link_rx #(
      .SEQ_W(SEQ_W)
  ) u_rx (
      .clk              (clk),
      .rst              (rst),
      .link_rst         (link_rst),
      .ls_state         (ls_state),
      .pcs_rx_valid     (pcs_rx_valid),
      .pcs_rx_sof       (pcs_rx_sof),
      .pcs_rx_data      (pcs_rx_data),
      .pcs_rx_err       (pcs_rx_err),
      .cfg_nak_timer    (16'd64),
      .cfg_ack_n        (8'd4),
      .cfg_ack_t        (16'd32),
      .lr_flit_valid    (lr_flit_valid),
      .lr_flit_units    (lr_flit_units),
      .lr_flit_cu       (lr_flit_cu),
      .lr_flit_replayed (lr_flit_replayed),
      .lr_init_valid    (lr_init_valid),
      .lr_init_seen     (lr_init_seen),
      .lr_init_root     (lr_init_root),
      .lr_cu_valid      (lr_cu_valid),
      .lr_cu            (lr_cu),
      .lr_peer_ack_valid(lr_peer_ack_valid),
      .lr_peer_ack      (lr_peer_ack),
      .lr_peer_nak      (lr_peer_nak),
      .lr_ack_seq       (lr_ack_seq),
      .lr_ack_due       (lr_ack_due),
      .lr_nak_pend      (lr_nak_pend),
      .lt_ack_sent      (1'b1),
      .lr_bad_flit      (lr_bad_flit),
      .lr_dup           (lr_dup)
  );

  // PACKER
  // A flit is scheduled while lt_stop is low and the flits unacknowledged or
  // scheduled stay within the replay buffer, at most one every two cycles. It
  // is handed over 10 cycles later and its beats follow 4 and 5 cycles after.
  reg [14:0] schedule_hist_reg;  // bit i: scheduled i + 1 cycles ago
  reg [SEQ_W-1:0] schedule_seq_reg;  // number of the next flit to schedule
  reg [SEQ_W-1:0] issued_reg;  // last number handed over
  reg [TAG_W-1:0] issued_tag_reg;  // tag of the last flit handed over

  wire [SEQ_W-1:0] schedule_out = schedule_seq_reg - lt_acked_seq;
  wire schedule = started && pk_schedule && !lt_stop && !schedule_hist_reg[0] &&
      (schedule_out <= DEPTH) && !down;

  always @(posedge clk) begin
    if (rst) begin
      schedule_hist_reg <= 15'd0;
      schedule_seq_reg  <= {SEQ_W{1'b0}};
      issued_reg        <= SEQ_LAST;
      issued_tag_reg    <= {TAG_W{1'b1}};
    end else if (link_rst) begin
      schedule_hist_reg <= 15'd0;
      schedule_seq_reg  <= {SEQ_W{1'b0}};
      issued_reg        <= SEQ_LAST;
`ifdef CHECK_RX_RESTART
      issued_tag_reg    <= {TAG_W{1'b1}};
`endif
    end else begin
      schedule_hist_reg <= {schedule_hist_reg[13:0], schedule};
      if (schedule) begin
        schedule_seq_reg <= schedule_seq_reg + 1'b1;
      end
      if (xt_flit_valid) begin
        issued_reg     <= xt_flit_seq;
        issued_tag_reg <= issued_tag_reg + 1'b1;
      end
    end
  end

  genvar k;
  generate
    for (k = 0; k < 14; k = k + 1) begin : g_busy
      assign xt_busy_ahead[k] = schedule_hist_reg[13-k] || schedule_hist_reg[14-k];
    end
  endgenerate

  assign xt_flit_valid = schedule_hist_reg[HANDOVER];
  assign xt_flit_seq = issued_reg + 1'b1;
  assign xt_flit_cu = (xt_flit_seq[2:0] == 3'd0);
`ifdef CHECK_RX_RESTART
  // The tags restart with the sequence numbers, and a bit above them tells
  // the flits of each link apart.
  reg epoch_reg;

  always @(posedge clk) begin
    if (rst) begin
      epoch_reg <= 1'b0;
    end else if (link_rst) begin
      epoch_reg <= !epoch_reg;
    end
  end

  assign xt_flit_units = {
    {(`GSL_UNITS_W - TAG_LO - TAG_W - 1) {1'b0}}, epoch_reg, issued_tag_reg + 1'b1, {TAG_LO{1'b0}}
  };
`else
  assign xt_flit_units = {
    {(`GSL_UNITS_W - TAG_LO - TAG_W) {1'b0}}, issued_tag_reg + 1'b1, {TAG_LO{1'b0}}
  };
`endif

  // CHANNEL
  // Beats may be dropped on entry and held back while fewer than CH_DEPTH
  // wait. A beat leaving may carry pcs_rx_err, and a flit may get one flipped
  // bit in its header or its check field. The CRC-32 catches any three bit
  // errors in a flit, and the stand-in catches this one. The second beat of
  // one flit and the first of the next are not both dropped, because the
  // receiver would join the two halves and only a CRC-32 could tell.
  reg [1:0] ch_count_reg;
  reg [CH_DEPTH-1:0] ch_sof_reg;
  reg [`GSL_DATA_W-1:0] ch_data_reg[0:CH_DEPTH-1];

  wire ch_push = pcs_tx_valid && !ch_drop;
  wire ch_pop = (ch_count_reg != 2'd0) && (ch_go || (ch_count_reg == CH_DEPTH));
  wire [1:0] ch_slot = ch_count_reg - {1'b0, ch_pop};
  wire ch_corrupt = ch_err || ch_flip;

  reg ch_flipped_reg;  // a bit of the flit leaving was flipped
  reg ch_last_sof_reg;  // the last beat taken in was a first beat
  reg ch_pushed_reg;  // a beat was taken in last cycle

  always @(posedge clk) begin
    ch_pushed_reg <= ch_push;
    if (ch_push) begin
      ch_last_sof_reg <= pcs_tx_sof;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      ch_count_reg   <= 2'd0;
      ch_flipped_reg <= 1'b0;
    end else begin
      ch_count_reg <= ch_count_reg + {1'b0, ch_push} - {1'b0, ch_pop};
      if (ch_pop) begin
        ch_flipped_reg <= ch_flip || (ch_flipped_reg && !ch_sof_reg[0]);
      end
    end
  end

  integer slot;
  always @(posedge clk) begin
    if (ch_pop) begin
      for (slot = 0; slot < CH_DEPTH - 1; slot = slot + 1) begin
        ch_sof_reg[slot]  <= ch_sof_reg[slot+1];
        ch_data_reg[slot] <= ch_data_reg[slot+1];
      end
    end
    if (ch_push) begin
      ch_sof_reg[ch_slot]  <= pcs_tx_sof;
      ch_data_reg[ch_slot] <= pcs_tx_data;
    end
  end

  wire [`GSL_DATA_W-1:0] ch_flip_mask = !ch_flip ? {`GSL_DATA_W{1'b0}} :
      ch_sof_reg[0] ? ({{(`GSL_DATA_W - 1) {1'b0}}, 1'b1} << ch_flip_bit) :
      ({{(`GSL_DATA_W - 1) {1'b0}}, 1'b1} << (CHECK_LO + ch_flip_bit));

  assign pcs_rx_valid = ch_pop;
  assign pcs_rx_sof   = ch_sof_reg[0];
  assign pcs_rx_data  = ch_data_reg[0] ^ ch_flip_mask;
  assign pcs_rx_err   = ch_pop && ch_err;

  // LINK STATE
  // Only the receiver restart proof leaves ACTIVE. A link reset holds the
  // link in DOWN until link_up, which may come once the old link's beats have
  // left the channel and three more cycles have passed, as LINK_HOLD exceeds
  // the round trip. DOWN is followed by ACTIVE at once, because the receiver
  // treats every linked state alike.
`ifdef CHECK_RX_RESTART
  reg down_reg;
  reg [1:0] quiet_reg;  // cycles in DOWN with nothing on the wire, saturating

  wire wire_empty = (ch_count_reg == 2'd0) && !pcs_tx_valid;
  wire link_leave = down_reg && link_up && (quiet_reg == 2'd3);

  always @(posedge clk) begin
    if (rst) begin
      down_reg <= 1'b0;
    end else if (link_rst) begin
      down_reg <= 1'b1;
    end else if (link_leave) begin
      down_reg <= 1'b0;
    end
    if (rst || link_rst || !down_reg || !wire_empty) begin
      quiet_reg <= 2'd0;
    end else if (quiet_reg != 2'd3) begin
      quiet_reg <= quiet_reg + 1'b1;
    end
  end

  assign down = down_reg;
  assign ls_state = down_reg ? `GSL_LS_DOWN : `GSL_LS_ACTIVE;
`else
  assign down = 1'b0;
  assign ls_state = `GSL_LS_ACTIVE;
  wire unused_link_up = link_up;
`endif

  // PEER ACKS AND NAKS
  // They come in good flits, so at most every second cycle. The ack is never
  // later than the last flit the receiver accepted, or, where the receiver is
  // not part of the proof, than the last flit handed over.
  reg rv_valid_last_reg;

  always @(posedge clk) begin
    rv_valid_last_reg <= rv_valid;
  end

  always @(*) begin
    if (started) begin
      assume (!(rv_valid && rv_valid_last_reg));
      assume (!rv_nak || rv_valid);
`ifdef DELIVERY_RULES
      assume (!rv_valid || ((rv_ack - lt_acked_seq) <= (lr_ack_seq - lt_acked_seq)));
`else
      assume (!rv_valid || ((rv_ack - lt_acked_seq) <= (issued_reg - lt_acked_seq)));
`endif
      assume (cfg_replay_timer >= 16'd32);
      assume (!ch_flip || (ch_pop && (ch_sof_reg[0] || !ch_flipped_reg)));
`ifdef DELIVERY_RULES
      assume (!ch_flip || !ch_sof_reg[0]);
`endif
      assume (!(ch_push && !pcs_tx_sof && ch_last_sof_reg && !ch_pushed_reg));
    end
  end

  // OBSERVED FLITS
  wire [SEQ_W-1:0] tx_seq = pcs_tx_data[4+:SEQ_W];
  wire [TAG_W-1:0] tx_tag = pcs_tx_data[WIRE_TAG_LO+:TAG_W];
  wire tx_flit = pcs_tx_valid && pcs_tx_sof;
  wire tx_protocol = tx_flit && (pcs_tx_data[`GSL_FH_TYPE] == `GSL_FT_PROT);
  wire tx_replayed = tx_protocol && pcs_tx_data[`GSL_FH_REPLAYED];

  // WIRE ORDER
  // New flits leave in order, replays run from the oldest unacknowledged flit
  // upward, and every flit carries the tag it was issued with.
  reg [SEQ_W-1:0] wire_new_reg;  // number of the next new flit
  reg [SEQ_W-1:0] wire_replay_reg;  // number of the next replayed flit
  reg [SEQ_W-1:0] acked_last_reg;
  reg [2:0] first_line_reg;
  reg [SEQ_W-1:0] first_seq_reg[0:2];

  always @(posedge clk) begin
    acked_last_reg   <= lt_acked_seq;
    first_seq_reg[0] <= acked_last_reg + 1'b1;
    first_seq_reg[1] <= first_seq_reg[0];
    first_seq_reg[2] <= first_seq_reg[1];
    if (rst || link_rst) begin
      wire_new_reg   <= {SEQ_W{1'b0}};
      first_line_reg <= 3'd0;
    end else begin
      first_line_reg <= {first_line_reg[1:0], lt_replay_start};
      if (tx_protocol && !tx_replayed) begin
        wire_new_reg <= wire_new_reg + 1'b1;
      end
    end
    if (tx_replayed) begin
      wire_replay_reg <= tx_seq + 1'b1;
    end
  end

  wire [SEQ_W-1:0] replay_due = first_line_reg[2] ? first_seq_reg[2] : wire_replay_reg;

`ifdef TX_INVARIANTS
  // TRANSMITTER INVARIANTS
  // The packer model and the transmitter agree, every replay buffer entry
  // written since the last reset holds one of the last REPLAY_DEPTH flits,
  // and every protocol flit in stages A and B was handed over since.
  localparam [SEQ_W-1:0] INDEX_MASK = DEPTH - 1'b1;

  reg [SEQ_W-1:0] since_reset_reg;  // flits handed over since, saturating

  always @(posedge clk) begin
    if (rst || link_rst) begin
      since_reset_reg <= {SEQ_W{1'b0}};
    end else if (xt_flit_valid && (since_reset_reg != SEQ_LAST)) begin
      since_reset_reg <= since_reset_reg + 1'b1;
    end
  end

  wire [SEQ_W-1:0] unacked = issued_reg - lt_acked_seq;
  wire [`GSL_BODY_W-1:0] a_body = u_tx.a_body;
  wire [SEQ_W-1:0] a_age = issued_reg - a_body[4+:SEQ_W];
  wire [SEQ_W-1:0] b_age = issued_reg - u_tx.b_body_reg[4+:SEQ_W];
  wire [`GSL_BODY_W-1:0] entry[0:REPLAY_DEPTH-1];

  genvar e;
  generate
    for (e = 0; e < REPLAY_DEPTH; e = e + 1) begin : g_entry
      assign entry[e] = u_tx.u_replay_buffer.g_flops.mem[e];
    end
  endgenerate

  // new flits with a first beat on pcs_tx, in stage B and in stage A
  wire [SEQ_W-1:0] new_out = tx_protocol && !tx_replayed;
  wire [SEQ_W-1:0] new_b = (u_tx.b_valid_reg || u_tx.b_second_reg) && u_tx.b_protocol_reg &&
      !u_tx.b_replayed_reg;
  wire [SEQ_W-1:0] new_a = u_tx.a_valid_reg && u_tx.a_protocol && !u_tx.a_replayed;

  integer i;
  reg [SEQ_W-1:0] scheduled_count;  // scheduled, not yet handed over
  reg [SEQ_W-1:0] entry_age;

  always @(*) begin
    scheduled_count = {SEQ_W{1'b0}};
    for (i = 0; i <= HANDOVER; i = i + 1) begin
      scheduled_count = scheduled_count + schedule_hist_reg[i];
    end
  end

  always @(*) begin
    if (started) begin
      assert (u_tx.newest_reg == issued_reg);
      assert (u_tx.oldest_reg == lt_acked_seq + 1'b1);
      assert (unacked <= DEPTH);
      assert (unacked <= since_reset_reg);
`ifndef CHECK_RESTART
      assert (issued_tag_reg[SEQ_W-1:0] == issued_reg);
`endif
      assert (({1'b0, unacked} + {1'b0, scheduled_count}) <= {1'b0, DEPTH});
      assert (schedule_seq_reg == issued_reg + 1'b1 + scheduled_count);
      assert ((schedule_hist_reg & (schedule_hist_reg >> 1)) == 15'd0);

      for (i = 0; i < REPLAY_DEPTH; i = i + 1) begin
        entry_age = (issued_reg - i) & INDEX_MASK;
        if (entry_age < since_reset_reg) begin
          assert (entry[i][1:0] == `GSL_FT_PROT);
          assert (entry[i][4+:SEQ_W] == issued_reg - entry_age);
          assert (entry[i][WIRE_TAG_LO+:TAG_W] ==
                  issued_tag_reg - {{(TAG_W - SEQ_W) {1'b0}}, entry_age});
        end
      end

      assert ((u_tx.start_line_reg & (u_tx.start_line_reg >> 1)) == 0);
      for (i = 0; i < NAK_TO_READ; i = i + 1) begin
        if (u_tx.start_line_reg[i]) begin
          assert ((schedule_hist_reg & ~(15'h7FFF << (NAK_TO_READ - i))) == 15'd0);
        end
      end
      if (u_tx.replay_run_reg && (u_tx.start_line_reg == 0)) begin
        assert ((issued_reg - u_tx.replay_seq_reg) < since_reset_reg);
        assert ((issued_reg - u_tx.replay_seq_reg) < DEPTH);
        assert ((issued_reg - u_tx.replay_seq_reg + 1'b1) == u_tx.replay_left_reg);
      end

      assert (wire_new_reg + new_out == u_tx.wire_newest_reg + 1'b1);
      assert (issued_reg == u_tx.wire_newest_reg + new_b + new_a);
      if (new_b) begin
        assert (u_tx.b_body_reg[4+:SEQ_W] == u_tx.wire_newest_reg + 1'b1);
      end
      if (new_a) begin
        assert (a_body[4+:SEQ_W] == u_tx.wire_newest_reg + 1'b1 + new_b);
      end

      if (u_tx.a_valid_reg && (a_body[1:0] == `GSL_FT_PROT)) begin
        assert (a_age < since_reset_reg);
        assert (a_body[WIRE_TAG_LO+:TAG_W] == issued_tag_reg - {{(TAG_W - SEQ_W) {1'b0}}, a_age});
      end
      if ((u_tx.b_valid_reg || u_tx.b_second_reg) && (u_tx.b_body_reg[1:0] == `GSL_FT_PROT)) begin
        assert (b_age < since_reset_reg);
        assert (u_tx.b_body_reg[WIRE_TAG_LO+:TAG_W] ==
                issued_tag_reg - {{(TAG_W - SEQ_W) {1'b0}}, b_age});
      end
    end
  end
`endif

`ifdef CHECK_DELIVERY
  // DELIVERY
  // The receiver passes on tags 0, 1, 2 and so on, each after it was issued.
  reg [TAG_W-1:0] delivered_reg;  // tag of the next flit due

  always @(posedge clk) begin
    if (rst) begin
      delivered_reg <= {TAG_W{1'b0}};
    end else if (lr_flit_valid) begin
      delivered_reg <= delivered_reg + 1'b1;
    end
  end

  always @(*) begin
    if (started && lr_flit_valid) begin
      assert (lr_flit_units[TAG_LO+:TAG_W] == delivered_reg);
      assert ((issued_tag_reg - delivered_reg) < TAG_HALF);
    end
  end

  // INDUCTION INVARIANTS
  // Besides those of the transmitter, every protocol flit between stage A and
  // the check in the receiver carries its own tag, lies within REPLAY_DEPTH
  // tags below and REPLAY_DEPTH - 1 above the next one due, and is less than
  // REPLAY_DEPTH tags behind any flit ahead of it. Of those tags only the one
  // due has the number the receiver expects.
  localparam POS = 7;
  localparam [TAG_W-1:0] TAG_DEPTH = REPLAY_DEPTH;
  localparam [TAG_W-1:0] TAG_SPAN = 2 * REPLAY_DEPTH - 1;

  wire [TAG_W-1:0] due_tag = delivered_reg + lr_flit_valid;  // next tag the receiver accepts
  wire [TAG_W-1:0] window_lo = due_tag - TAG_DEPTH;

  // positions from the receiver back to stage A
  reg [POS-1:0] pos_valid;
  reg [TAG_W-1:0] pos_tag[0:POS-1];
  reg [SEQ_W-1:0] pos_seq[0:POS-1];
  reg [1:0] pos_type[0:POS-1];

  always @(*) begin
    pos_valid[0] = u_rx.check1_reg || u_rx.check2_reg;
    pos_type[0]  = u_rx.flit_reg[1:0];
    pos_seq[0]   = u_rx.flit_reg[4+:SEQ_W];
    pos_tag[0]   = u_rx.flit_reg[WIRE_TAG_LO+:TAG_W];
    pos_valid[1] = u_rx.beat0_pending_reg;
    pos_type[1]  = u_rx.beat0_data_reg[1:0];
    pos_seq[1]   = u_rx.beat0_data_reg[4+:SEQ_W];
    pos_tag[1]   = u_rx.beat0_data_reg[WIRE_TAG_LO+:TAG_W];
    pos_valid[2] = (ch_count_reg != 2'd0) && ch_sof_reg[0];
    pos_type[2]  = ch_data_reg[0][1:0];
    pos_seq[2]   = ch_data_reg[0][4+:SEQ_W];
    pos_tag[2]   = ch_data_reg[0][WIRE_TAG_LO+:TAG_W];
    pos_valid[3] = (ch_count_reg == 2'd2) && ch_sof_reg[1];
    pos_type[3]  = ch_data_reg[1][1:0];
    pos_seq[3]   = ch_data_reg[1][4+:SEQ_W];
    pos_tag[3]   = ch_data_reg[1][WIRE_TAG_LO+:TAG_W];
    pos_valid[4] = pcs_tx_valid && pcs_tx_sof;
    pos_type[4]  = pcs_tx_data[1:0];
    pos_seq[4]   = pcs_tx_data[4+:SEQ_W];
    pos_tag[4]   = pcs_tx_data[WIRE_TAG_LO+:TAG_W];
    pos_valid[5] = u_tx.b_valid_reg || u_tx.b_second_reg;
    pos_type[5]  = u_tx.b_body_reg[1:0];
    pos_seq[5]   = u_tx.b_body_reg[4+:SEQ_W];
    pos_tag[5]   = u_tx.b_body_reg[WIRE_TAG_LO+:TAG_W];
    pos_valid[6] = u_tx.a_valid_reg;
    pos_type[6]  = a_body[1:0];
    pos_seq[6]   = a_body[4+:SEQ_W];
    pos_tag[6]   = a_body[WIRE_TAG_LO+:TAG_W];
  end

  integer j;

  always @(*) begin
    if (started) begin
      assert ((issued_tag_reg - (due_tag - 1'b1)) <= unacked);
      assert (u_rx.expected_reg == due_tag[SEQ_W-1:0]);
      assert (lr_ack_seq == due_tag[SEQ_W-1:0] - 1'b1);
      assert (ch_count_reg <= CH_DEPTH);

      for (i = 0; i < POS; i = i + 1) begin
        if (pos_valid[i] && (pos_type[i] == `GSL_FT_PROT)) begin
          assert (pos_tag[i][SEQ_W-1:0] == pos_seq[i]);
          assert ((pos_tag[i] - window_lo) <= TAG_SPAN);
          assert ((issued_tag_reg - pos_tag[i]) <= TAG_SPAN);
          for (j = 0; j < i; j = j + 1) begin
            if (pos_valid[j] && (pos_type[j] == `GSL_FT_PROT)) begin
              assert ((pos_tag[i] - window_lo + TAG_DEPTH - 1'b1) >= (pos_tag[j] - window_lo));
            end
          end
        end
      end
    end
  end
`endif

`ifdef CHECK_RX_RESTART
  // RECEIVER RESTART
  // After every link reset the receiver passes on tags 0, 1, 2 and so on of
  // the new link, each after it was issued, and nothing of the old link.
  localparam EPOCH_BIT = WIRE_TAG_LO + TAG_W;
  localparam POS = 7;
  localparam [TAG_W-1:0] TAG_DEPTH = REPLAY_DEPTH;
  localparam [TAG_W-1:0] TAG_SPAN = 2 * REPLAY_DEPTH - 1;

  reg [TAG_W-1:0] delivered_reg;  // tag of the next flit due

  always @(posedge clk) begin
    if (rst || link_rst) begin
      delivered_reg <= {TAG_W{1'b0}};
    end else if (lr_flit_valid) begin
      delivered_reg <= delivered_reg + 1'b1;
    end
  end

  always @(*) begin
    if (started && lr_flit_valid) begin
      assert (lr_flit_units[TAG_LO+:TAG_W] == delivered_reg);
      assert (lr_flit_units[TAG_LO+TAG_W] == epoch_reg);
      assert ((issued_tag_reg - delivered_reg) < TAG_HALF);
    end
  end

  // State for the proof to reach: a flit of the new link delivered after a
  // link reset that found a flit unacknowledged.
  reg reset_with_flit_reg;

  always @(posedge clk) begin
    if (rst) begin
      reset_with_flit_reg <= 1'b0;
    end else if (link_rst && (issued_reg != lt_acked_seq)) begin
      reset_with_flit_reg <= 1'b1;
    end
  end

  always @(*) begin
    if (started) begin
`ifdef REACH
      assert (!(reset_with_flit_reg && lr_flit_valid));
`else
      cover (reset_with_flit_reg && lr_flit_valid);
`endif
    end
  end

  // INDUCTION INVARIANTS
  // Those of the delivery proof hold for the flits of the current link.
  // While linked every flit in flight belongs to it, except a first beat
  // left waiting in the receiver from the old link, which the next beat
  // replaces because that beat starts a flit.
  wire [TAG_W-1:0] due_tag = delivered_reg + lr_flit_valid;
  wire [TAG_W-1:0] window_lo = due_tag - TAG_DEPTH;

  reg [POS-1:0] pos_valid;
  reg [POS-1:0] pos_epoch;
  reg [TAG_W-1:0] pos_tag[0:POS-1];
  reg [SEQ_W-1:0] pos_seq[0:POS-1];
  reg [1:0] pos_type[0:POS-1];

  always @(*) begin
    pos_valid[0] = u_rx.check1_reg || u_rx.check2_reg;
    pos_type[0]  = u_rx.flit_reg[1:0];
    pos_seq[0]   = u_rx.flit_reg[4+:SEQ_W];
    pos_tag[0]   = u_rx.flit_reg[WIRE_TAG_LO+:TAG_W];
    pos_epoch[0] = u_rx.flit_reg[EPOCH_BIT];
    pos_valid[1] = u_rx.beat0_pending_reg;
    pos_type[1]  = u_rx.beat0_data_reg[1:0];
    pos_seq[1]   = u_rx.beat0_data_reg[4+:SEQ_W];
    pos_tag[1]   = u_rx.beat0_data_reg[WIRE_TAG_LO+:TAG_W];
    pos_epoch[1] = u_rx.beat0_data_reg[EPOCH_BIT];
    pos_valid[2] = (ch_count_reg != 2'd0) && ch_sof_reg[0];
    pos_type[2]  = ch_data_reg[0][1:0];
    pos_seq[2]   = ch_data_reg[0][4+:SEQ_W];
    pos_tag[2]   = ch_data_reg[0][WIRE_TAG_LO+:TAG_W];
    pos_epoch[2] = ch_data_reg[0][EPOCH_BIT];
    pos_valid[3] = (ch_count_reg == 2'd2) && ch_sof_reg[1];
    pos_type[3]  = ch_data_reg[1][1:0];
    pos_seq[3]   = ch_data_reg[1][4+:SEQ_W];
    pos_tag[3]   = ch_data_reg[1][WIRE_TAG_LO+:TAG_W];
    pos_epoch[3] = ch_data_reg[1][EPOCH_BIT];
    pos_valid[4] = pcs_tx_valid && pcs_tx_sof;
    pos_type[4]  = pcs_tx_data[1:0];
    pos_seq[4]   = pcs_tx_data[4+:SEQ_W];
    pos_tag[4]   = pcs_tx_data[WIRE_TAG_LO+:TAG_W];
    pos_epoch[4] = pcs_tx_data[EPOCH_BIT];
    pos_valid[5] = u_tx.b_valid_reg || u_tx.b_second_reg;
    pos_type[5]  = u_tx.b_body_reg[1:0];
    pos_seq[5]   = u_tx.b_body_reg[4+:SEQ_W];
    pos_tag[5]   = u_tx.b_body_reg[WIRE_TAG_LO+:TAG_W];
    pos_epoch[5] = u_tx.b_body_reg[EPOCH_BIT];
    pos_valid[6] = u_tx.a_valid_reg;
    pos_type[6]  = a_body[1:0];
    pos_seq[6]   = a_body[4+:SEQ_W];
    pos_tag[6]   = a_body[WIRE_TAG_LO+:TAG_W];
    pos_epoch[6] = a_body[EPOCH_BIT];
  end

  // The epoch bit can repeat while a first beat waits through two link
  // resets, so that beat counts as current only if it arrived while linked.
  reg beat0_fresh_reg;

  always @(posedge clk) begin
    if (rst || link_rst) begin
      beat0_fresh_reg <= 1'b0;
    end else if (pcs_rx_valid && pcs_rx_sof) begin
      beat0_fresh_reg <= !down;
    end
  end

  wire [POS-1:0] pos_current;
  wire stale_beat0 = pos_valid[1] && (pos_type[1] == `GSL_FT_PROT) && !beat0_fresh_reg;

  genvar p;
  generate
    for (p = 0; p < POS; p = p + 1) begin : g_pos
      assign pos_current[p] = pos_valid[p] && (pos_type[p] == `GSL_FT_PROT) &&
          (pos_epoch[p] == epoch_reg) && ((p != 1) || beat0_fresh_reg);
    end
  endgenerate

  integer j;

  always @(*) begin
    if (started) begin
      assert (ch_count_reg <= CH_DEPTH);
      if ((ch_count_reg == 2'd0) && u_rx.beat0_pending_reg) begin
        assert (ch_last_sof_reg);
      end
      if (ch_count_reg != 2'd0) begin
        assert (ch_last_sof_reg == ch_sof_reg[ch_count_reg-1'b1]);
      end
      for (i = 0; i < REPLAY_DEPTH; i = i + 1) begin
        entry_age = (issued_reg - i) & INDEX_MASK;
        if (entry_age < since_reset_reg) begin
          assert (entry[i][EPOCH_BIT] == epoch_reg);
        end
      end

      if (down) begin
        assert (delivered_reg == 0);
        assert (issued_tag_reg == {TAG_W{1'b1}});
        assert ((issued_reg == SEQ_LAST) && (lt_acked_seq == SEQ_LAST));
        assert (since_reset_reg == 0);
        assert (!beat0_fresh_reg);
        assert ((u_tx.start_line_reg == 0) && !u_tx.replay_run_reg);
        assert (!xt_flit_valid && (schedule_hist_reg == 15'd0));
        assert (!u_tx.a_valid_reg && !u_tx.b_valid_reg && !u_tx.b_second_reg);
        assert (!(pcs_tx_valid && pcs_tx_sof));
        assert (!lr_flit_valid);
        assert (u_rx.expected_reg == 0);
        assert (lr_ack_seq == SEQ_LAST);
        if (quiet_reg != 2'd0) begin
          assert (!pcs_tx_valid && (ch_count_reg == 2'd0));
        end
        if (quiet_reg == 2'd3) begin
          assert (!u_rx.check1_reg && !u_rx.check2_reg);
        end
      end else begin
        assert ((issued_tag_reg - (due_tag - 1'b1)) <= unacked);
        assert (u_rx.expected_reg == due_tag[SEQ_W-1:0]);
        assert (lr_ack_seq == due_tag[SEQ_W-1:0] - 1'b1);
        for (i = 0; i < POS; i = i + 1) begin
          if (pos_valid[i] && (pos_type[i] == `GSL_FT_PROT) && ((i != 1) || beat0_fresh_reg)) begin
            assert (pos_epoch[i] == epoch_reg);
          end
        end
        if (stale_beat0) begin
          if (ch_count_reg == 2'd0) begin
            assert (ch_last_sof_reg && !ch_pushed_reg);
          end else begin
            assert (ch_sof_reg[0]);
          end
        end

        for (i = 0; i < POS; i = i + 1) begin
          if (pos_current[i]) begin
            assert (pos_tag[i][SEQ_W-1:0] == pos_seq[i]);
            assert ((pos_tag[i] - window_lo) <= TAG_SPAN);
            assert ((issued_tag_reg - pos_tag[i]) <= TAG_SPAN);
            for (j = 0; j < i; j = j + 1) begin
              if (pos_current[j]) begin
                assert ((pos_tag[i] - window_lo + TAG_DEPTH - 1'b1) >= (pos_tag[j] - window_lo));
              end
            end
          end
        end
      end
    end
  end
`endif

`ifdef CHECK_WINDOW
  always @(*) begin
    if (started) begin
      if (xt_flit_valid) begin
        assert ((xt_flit_seq - lt_acked_seq) != 0);
        assert ((xt_flit_seq - lt_acked_seq) <= DEPTH);
      end
      if (tx_protocol && !tx_replayed) begin
        assert (tx_seq == wire_new_reg);
        assert (tx_tag[SEQ_W-1:0] == tx_seq);
      end
    end
  end
`endif

`ifdef CHECK_BUFFER
  // State for the bound to pass: a replay across the sequence wrap on pcs_tx.
  reg last_wire_replayed_reg;

  always @(posedge clk) begin
    if (tx_protocol) begin
      last_wire_replayed_reg <= tx_replayed;
    end
  end

  wire wrap_replayed = tx_replayed && last_wire_replayed_reg && (tx_tag == (1 << SEQ_W));

  always @(*) begin
    if (started) begin
`ifdef REACH
      assert (!wrap_replayed);
`else
      cover (wrap_replayed);
`endif
    end
  end

  always @(*) begin
    if (started && tx_replayed) begin
      assert (tx_seq == replay_due);
      assert (tx_tag[SEQ_W-1:0] == tx_seq);
      assert ((issued_tag_reg - tx_tag) < TAG_HALF);
    end
  end
`endif

`ifdef CHECK_RESTART
  // RESTART AFTER A LINK RESET
  // Only the flit whose first beat is on pcs_tx at the link reset finishes.
  // Later protocol flits were all handed over after it, so new flits number
  // from 0 again and no replay resends a flit from before.
  reg [3:0] link_rst_line_reg;  // bit i: link reset i + 1 cycles ago
  reg beat0_last_reg;  // a first beat left last cycle

  always @(posedge clk) begin
    if (rst) begin
      link_rst_line_reg <= 4'd0;
    end else begin
      link_rst_line_reg <= {link_rst_line_reg[2:0], link_rst};
    end
    beat0_last_reg <= tx_flit;
  end

  // State for the proof to reach: a replay after a link reset that found a
  // flit unacknowledged.
  reg reset_with_flit_reg;

  always @(posedge clk) begin
    if (rst) begin
      reset_with_flit_reg <= 1'b0;
    end else if (link_rst && (issued_reg != lt_acked_seq)) begin
      reset_with_flit_reg <= 1'b1;
    end
  end

  always @(*) begin
    if (started) begin
`ifdef REACH
      assert (!(reset_with_flit_reg && tx_replayed));
`else
      cover (reset_with_flit_reg && tx_replayed);
`endif
    end
  end

  wire [SEQ_W-1:0] age = issued_reg - tx_seq;
  wire [TAG_W-1:0] issued_tag = issued_tag_reg - {{(TAG_W - SEQ_W) {1'b0}}, age};

  always @(*) begin
    if (started) begin
      if (link_rst_line_reg[0] && pcs_tx_valid) begin
        assert (!pcs_tx_sof && beat0_last_reg);
      end
      if (link_rst_line_reg[3:1] != 3'd0) begin
        assert (!pcs_tx_valid);
      end
      if (tx_protocol && !link_rst) begin
        assert (age < since_reset_reg);
        assert (tx_tag == issued_tag);
        if (!tx_replayed) begin
          assert (tx_seq == wire_new_reg);
        end
      end
    end
  end
`endif

`ifdef CHECK_REPLAY_TIME
  // REPLAY START
  // A flit is unacknowledged from the cycle its first beat is on pcs_tx. A
  // NAK that leaves one unacknowledged starts a replay whose first beat
  // leaves NAK_TO_BEAT cycles later, unless every flit scheduled is
  // acknowledged when the replay buffer is read. Any other NAK starts none.
  reg [NAK_TO_BEAT-1:0] nak_line_reg;  // bit i: NAK i + 1 cycles ago

  wire [SEQ_W-1:0] sent_newest = (tx_protocol && !tx_replayed) ? tx_seq : wire_new_reg - 1'b1;
  wire nak_counts = rv_nak && (sent_newest != lt_acked_seq) && (rv_ack != sent_newest);
  wire flits_left = (issued_reg != lt_acked_seq);

  always @(posedge clk) begin
    if (rst) begin
      nak_line_reg <= {NAK_TO_BEAT{1'b0}};
    end else begin
      nak_line_reg <= {nak_line_reg[NAK_TO_BEAT-2:0], nak_counts};
      nak_line_reg[NAK_TO_READ] <= nak_line_reg[NAK_TO_READ-1] && flits_left;
    end
  end

  always @(*) begin
    if (started && nak_line_reg[NAK_TO_BEAT-1]) begin
      assert (tx_replayed);
    end
    if (started && rv_nak && !nak_counts && !u_tx.timer_fire_reg) begin
      assert (!u_tx.trigger);
    end
  end
`endif

`ifdef CHECK_RETRY
  // RETRY LIMIT
  // A replay whose oldest flit is that of the previous replay is a retry, ack
  // progress clears the count, and reaching the limit raises lt_retry_limit
  // with the replay start.
  reg [SEQ_W-1:0] previous_first_reg;
  reg previous_valid_reg;
  reg [3:0] retries_reg;

  wire [SEQ_W-1:0] first = acked_last_reg + 1'b1;
  wire retry = previous_valid_reg && (previous_first_reg == first);
  wire [3:0] retries_next = (retries_reg == 4'hF) ? 4'hF : retries_reg + 1'b1;
  wire progress = (lt_acked_seq != acked_last_reg);
  wire limit_due = lt_replay_start && retry && (retries_next >= cfg_retry_limit);

  always @(posedge clk) begin
    if (rst) begin
      previous_valid_reg <= 1'b0;
      retries_reg        <= 4'd0;
    end else begin
      if (lt_replay_start) begin
        previous_valid_reg <= 1'b1;
        previous_first_reg <= first;
        retries_reg        <= (progress || !retry) ? 4'd0 : retries_next;
      end else if (progress) begin
        retries_reg <= 4'd0;
      end
    end
  end

  always @(*) begin
    if (started) begin
      assert (lt_retry_limit == limit_due);
    end
  end

  // INDUCTION INVARIANTS
  // Between replay starts the count matches the transmitter's.
  always @(*) begin
    if (started && !u_tx.replay_start_reg) begin
      assert (previous_valid_reg == u_tx.previous_valid_reg);
      if (previous_valid_reg) begin
        assert (previous_first_reg == u_tx.previous_first_reg);
      end
      if (!progress) begin
        assert (retries_reg == u_tx.retry_count_reg);
      end
    end
  end
`endif

endmodule
