// Transmit half of the link layer: sequence numbers, replay buffer, CRC.
`include "gsl_defs.vh"
module gsl_link_tx #(
    parameter REPLAY_DEPTH = 256,
    parameter SEQ_W        = `GSL_SEQ_W  // at least 3, below GSL_SEQ_W only in proofs
) (
    input  wire                    clk,
    input  wire                    rst,
    input  wire                    link_rst,
    input  wire [   `GSL_LS_W-1:0] ls_state,
    input  wire                    mg_init_seen,
    input  wire                    mg_init_echo,
    input  wire                    cfg_root,
    // PROTOCOL FLITS FROM THE PACKER
    input  wire                    xt_flit_valid,
    input  wire [       SEQ_W-1:0] xt_flit_seq,
    input  wire                    xt_flit_cu,
    input  wire [`GSL_UNITS_W-1:0] xt_flit_units,
    input  wire [            13:0] xt_busy_ahead,
    output wire                    lt_stop,
    output wire [       SEQ_W-1:0] lt_acked_seq,
    output wire                    lt_gap_req,
    // LINK FIELDS
    input  wire [       SEQ_W-1:0] lr_ack_seq,
    input  wire                    lr_ack_due,
    input  wire                    lr_nak_pend,
    output wire                    lt_ack_sent,
    input  wire                    lr_peer_ack_valid,
    input  wire [       SEQ_W-1:0] lr_peer_ack,
    input  wire                    lr_peer_nak,
    input  wire [ `GSL_UNIT_W-1:0] cr_cu,
    // CONFIG
    input  wire [            15:0] cfg_replay_timer,
    input  wire [             3:0] cfg_retry_limit,
    // PCS
    output wire                    pcs_tx_valid,
    output wire                    pcs_tx_sof,
    output wire [ `GSL_DATA_W-1:0] pcs_tx_data,
    // EVENTS
    output wire                    lt_init_sent,
    output wire                    lt_flit_sent,
    output wire                    lt_nak_sent,
    output wire                    lt_replay_start,
    output wire                    lt_retry_limit
);

  localparam INDEX_W = $clog2(REPLAY_DEPTH);
  localparam FIELD_W = `GSL_SEQ_W;
  localparam STAMP_W = 16;
  localparam [SEQ_W-1:0] SEQ_LAST = {SEQ_W{1'b1}};

  // Cycles from a NAK or timer expiry to the read of the first replayed flit
  localparam START_LEAD = `GSL_T_REPLAY - `GSL_LAT_LRX - `GSL_LAT_LTX;

  // lt_stop stays high while the last replay read is more than RELEASE_LEAD
  // cycles away, so the first new flit follows the replay without a bubble.
  localparam RELEASE_LEAD = `GSL_LAT_CAL - `GSL_LAT_LTX - 2;
  localparam [SEQ_W-1:0] HOLD_AFTER_READ = (RELEASE_LEAD + 1) / 2;
  localparam [SEQ_W-1:0] HOLD_NO_READ = (RELEASE_LEAD + 2) / 2;
  localparam [SEQ_W-1:0] PAUSE_LEFT = HOLD_NO_READ + 2;

  // An empty flit slot is due in every GSL_GAP_SLOTS. It is asked for 1024
  // cycles early, which covers the longest replay at full size.
  localparam GAP_LIMIT = 2 * `GSL_GAP_SLOTS;
  localparam GAP_REQUEST = GAP_LIMIT - 1024;
  localparam GAP_W = $clog2(GAP_LIMIT) + 1;

  localparam KEEP_W = 8;
  localparam [KEEP_W-1:0] KEEPALIVE = 8'd255;

  localparam [1:0] KIND_NEW = 2'd0;
  localparam [1:0] KIND_REPLAY = 2'd1;
  localparam [1:0] KIND_IDLE = 2'd2;
  localparam [1:0] KIND_INIT = 2'd3;
  localparam [1:0] TYPE_PROT = `GSL_FT_PROT;

  wire             linked = (ls_state != `GSL_LS_DOWN) && (ls_state != `GSL_LS_INIT);
  wire             in_init = (ls_state == `GSL_LS_INIT);

  // SEQUENCE NUMBERS AND ACKS
  reg  [SEQ_W-1:0] acked_reg;  // last sequence number the peer acknowledged
  reg  [SEQ_W-1:0] oldest_reg;  // acked_reg + 1
  reg  [SEQ_W-1:0] newest_reg;  // last sequence number taken from the packer
  reg  [SEQ_W-1:0] wire_newest_reg;  // last new flit whose first beat is on pcs_tx or has left

  wire [SEQ_W-1:0] ack_distance = lr_peer_ack - acked_reg;
  wire [SEQ_W-1:0] unacked_count = newest_reg - acked_reg;
  wire             ack_in_window = (ack_distance != 0) && (ack_distance <= unacked_count);
  wire             ack_advance = lr_peer_ack_valid && ack_in_window;

  always @(posedge clk) begin
    if (rst || link_rst) begin
      acked_reg  <= SEQ_LAST;
      oldest_reg <= {SEQ_W{1'b0}};
      newest_reg <= SEQ_LAST;
    end else begin
      if (ack_advance) begin
        acked_reg  <= lr_peer_ack;
        oldest_reg <= lr_peer_ack + 1'b1;
      end
      if (xt_flit_valid) begin
        newest_reg <= xt_flit_seq;
      end
    end
  end

  assign lt_acked_seq = acked_reg;

  // REPLAY TRIGGER
  // Starts stay two cycles apart like the flits they begin. A NAK one cycle
  // after a timer trigger takes that trigger's place, so the NAK keeps its
  // exact replay latency and the timer's replay starts one cycle later.
  reg [START_LEAD-1:0] start_line_reg;  // one bit per replay still to start
  reg timer_fire_reg;
  reg timer_last_reg;  // start_line_reg[START_LEAD-1] came from the timer

  // A NAK is checked against the flits begun on pcs_tx. A flit launched but
  // not yet begun leaves once, since the peer expects its number.
  wire sent_acked = (wire_newest_reg == acked_reg);
  wire sent_acking = lr_peer_ack_valid && (wire_newest_reg == lr_peer_ack);
  wire nak_trigger = lr_peer_nak && !sent_acked && !sent_acking &&
      (!start_line_reg[START_LEAD-1] || timer_last_reg);
  wire nak_replaces = nak_trigger && start_line_reg[START_LEAD-1];
  wire trigger = linked && (nak_trigger || timer_fire_reg);
  wire [START_LEAD-1:0] start_line_shift = nak_replaces ?
      {1'b0, 1'b0, start_line_reg[START_LEAD-2:1]} : {1'b0, start_line_reg[START_LEAD-1:1]};

  wire start_now = start_line_reg[0];
  wire start_soon = start_line_reg[1];
  wire start_pending = trigger || (start_line_reg[START_LEAD-1:1] != 0);

  // LAUNCH
  // Every flit is launched four cycles before its first beat on pcs_tx.
  reg [1:0] launch_hist_reg;  // launches one and two cycles ago
  reg gap_due_reg;
  reg replay_run_reg;
  reg [SEQ_W-1:0] replay_seq_reg;  // next sequence number to resend
  reg [SEQ_W-1:0] replay_left_reg;  // reads left in the replay
  reg [`GSL_UNIT_W-1:0] cu_sent_reg;

  // Positions 3:0 of the calendar belong to flits already launched.
  // verilator lint_off UNUSEDSIGNAL
  wire [3:0] unused_busy = xt_busy_ahead[3:0];
  // verilator lint_on UNUSEDSIGNAL

  wire acked_all = (newest_reg == acked_reg);
  wire packer_free = !xt_busy_ahead[4] && !xt_busy_ahead[5] && !xt_flit_valid;
  wire slot_free = packer_free && !launch_hist_reg[0];
  wire start_flits = start_now && !acked_all;

  // A gap inside a replay is left only while lt_stop stays high through it.
  wire replay_pause = gap_due_reg && (replay_left_reg >= PAUSE_LEFT);
  wire replay_more = replay_run_reg && !start_pending && !start_now && slot_free && !replay_pause;
  wire replay_owns = replay_run_reg && !start_pending;
  wire own_slot = slot_free && !start_now && !start_soon && !gap_due_reg && !replay_owns;

  // An idle flit also goes out after KEEPALIVE quiet cycles, so a credit unit
  // lost on a quiet link is sent again.
  reg [KEEP_W-1:0] quiet_reg;
  reg echo_pend_reg;  // one init flit owed to a peer still in INIT
  reg hello_reg;  // an idle flit has left since INIT, telling the peer so

  wire keepalive = (quiet_reg == KEEPALIVE);
  wire idle_wanted = lr_ack_due || lr_nak_pend || (cr_cu != cu_sent_reg) || keepalive || !hello_reg;

  wire launch_new = xt_flit_valid && !link_rst;
  wire launch_replay = (start_flits || replay_more) && !link_rst;
  wire launch_init = (in_init || (linked && echo_pend_reg)) && own_slot && !link_rst;
  wire launch_idle = linked && idle_wanted && own_slot && !launch_replay && !link_rst;
  wire launch = launch_new || launch_replay || launch_init || launch_idle;

  always @(posedge clk) begin
    if (rst || link_rst) begin
      quiet_reg <= {KEEP_W{1'b0}};
      echo_pend_reg <= 1'b0;
      hello_reg <= 1'b0;
    end else begin
      if (launch_idle && !launch_init) begin
        hello_reg <= 1'b1;
      end
      if (launch) begin
        quiet_reg <= {KEEP_W{1'b0}};
      end else if (!keepalive) begin
        quiet_reg <= quiet_reg + 1'b1;
      end
      if (mg_init_echo) begin
        echo_pend_reg <= 1'b1;
      end else if (launch_init && !in_init) begin
        echo_pend_reg <= 1'b0;
      end
    end
  end

  reg [1:0] launch_kind;

  always @(*) begin
    if (launch_new) begin
      launch_kind = KIND_NEW;
    end else if (launch_replay) begin
      launch_kind = KIND_REPLAY;
    end else if (launch_init) begin
      launch_kind = KIND_INIT;
    end else begin
      launch_kind = KIND_IDLE;
    end
  end

  // REPLAY BUFFER
  wire [SEQ_W-1:0] replay_seq = start_now ? oldest_reg : replay_seq_reg;
  wire [INDEX_W-1:0] buffer_addr = launch_new ? xt_flit_seq[INDEX_W-1:0] : replay_seq[INDEX_W-1:0];
  wire [FIELD_W-1:0] store_seq = xt_flit_seq;
  wire [`GSL_BODY_W-1:0] store_data = {
    xt_flit_units, 4'd0, {FIELD_W{1'b0}}, store_seq, 2'b00, TYPE_PROT
  };
  wire [`GSL_BODY_W-1:0] replay_data;

  gsl_ram_sp #(
      .WIDTH(`GSL_BODY_W),
      .DEPTH(REPLAY_DEPTH)
  ) u_replay_buffer (
      .clk  (clk),
      .en   (launch_new || launch_replay),
      .we   (launch_new),
      .addr (buffer_addr),
      .wdata(store_data),
      .rdata(replay_data)
  );

  // REPLAY PROGRESS
  reg stop_reg;

  wire [SEQ_W-1:0] replay_left_next = (start_flits ? unacked_count : replay_left_reg) - 1'b1;
  wire replay_run_next = launch_replay ? (replay_left_next != 0) : (replay_run_reg && !start_now);

  // Without a read this cycle the next one comes a cycle sooner.
  wire [SEQ_W-1:0] left_after = launch_replay ? replay_left_next : replay_left_reg;
  wire [SEQ_W-1:0] hold_left = launch_replay ? HOLD_AFTER_READ : HOLD_NO_READ;
  wire stop_hold = replay_run_next && (left_after > hold_left);

  always @(posedge clk) begin
    if (rst || link_rst) begin
      start_line_reg  <= {START_LEAD{1'b0}};
      timer_last_reg  <= 1'b0;
      replay_run_reg  <= 1'b0;
      replay_left_reg <= {SEQ_W{1'b0}};
      stop_reg        <= 1'b0;
    end else begin
      start_line_reg <= start_line_shift | {trigger, {(START_LEAD - 1) {1'b0}}};
      timer_last_reg <= linked && timer_fire_reg && !nak_trigger;
      replay_run_reg <= replay_run_next;
      if (launch_replay) begin
        replay_left_reg <= replay_left_next;
      end
      stop_reg <= start_pending || stop_hold;
    end
  end

  always @(posedge clk) begin
    if (launch_replay) begin
      replay_seq_reg <= replay_seq + 1'b1;
    end
  end

  assign lt_stop = trigger || stop_reg;

  // RETRY LIMIT
  reg  [SEQ_W-1:0] previous_first_reg;
  reg              previous_valid_reg;
  reg  [      3:0] retry_count_reg;
  reg              replay_start_reg;
  reg              retry_limit_reg;

  wire             is_retry = previous_valid_reg && (previous_first_reg == oldest_reg);
  wire [      3:0] retry_count_next = retry_count_reg + {3'd0, retry_count_reg != 4'hF};

  always @(posedge clk) begin
    if (rst || link_rst) begin
      previous_valid_reg <= 1'b0;
      retry_count_reg    <= 4'd0;
      replay_start_reg   <= 1'b0;
      retry_limit_reg    <= 1'b0;
    end else begin
      replay_start_reg <= start_flits;
      retry_limit_reg  <= start_flits && is_retry && (retry_count_next >= cfg_retry_limit);
      if (start_flits) begin
        previous_valid_reg <= 1'b1;
        retry_count_reg    <= is_retry ? retry_count_next : 4'd0;
      end
      if (ack_advance) begin
        retry_count_reg <= 4'd0;
      end
    end
  end

  always @(posedge clk) begin
    if (start_flits) begin
      previous_first_reg <= oldest_reg;
    end
  end

  assign lt_replay_start = replay_start_reg;
  assign lt_retry_limit  = retry_limit_reg;

  // GAPS
  // Two empty cycles on pcs_tx are three cycles in a row without a launch.
  // Once a gap is due no idle or init flit is launched, and the packer is
  // asked for a slot until one shows in the far end of its calendar.
  reg  [GAP_W-1:0] gap_age_reg;
  reg              hole_booked_reg;
  reg              gap_req_reg;

  wire             hole = !launch && (launch_hist_reg == 2'b00);
  wire             pair_free = !(&(xt_busy_ahead[13:7] | xt_busy_ahead[12:6]));
  wire             hole_ahead = pair_free && !lt_stop && !replay_run_reg;

  always @(posedge clk) begin
    if (rst) begin
      launch_hist_reg <= 2'b00;
      gap_age_reg     <= {GAP_W{1'b0}};
      gap_due_reg     <= 1'b0;
      hole_booked_reg <= 1'b0;
      gap_req_reg     <= 1'b0;
    end else begin
      launch_hist_reg <= {launch_hist_reg[0], launch};
      if (hole) begin
        gap_age_reg     <= {GAP_W{1'b0}};
        gap_due_reg     <= 1'b0;
        hole_booked_reg <= 1'b0;
        gap_req_reg     <= 1'b0;
      end else begin
        if (gap_age_reg != GAP_LIMIT) begin
          gap_age_reg <= gap_age_reg + 1'b1;
        end
        gap_due_reg     <= (gap_age_reg >= GAP_REQUEST - 1);
        hole_booked_reg <= hole_booked_reg || (gap_due_reg && hole_ahead);
        gap_req_reg     <= gap_due_reg && !hole_booked_reg && !hole_ahead;
      end
    end
  end

  assign lt_gap_req = gap_req_reg;

  // STAGE A: HEADER AND LINK FIELDS
  reg                    a_valid_reg;
  reg [             1:0] a_kind_reg;
  reg [`GSL_UNITS_W-1:0] a_units_reg;
  reg [       SEQ_W-1:0] a_seq_reg;
  reg                    a_cu_reg;

  always @(posedge clk) begin
    if (rst || link_rst) begin
      a_valid_reg <= 1'b0;
    end else begin
      a_valid_reg <= launch;
    end
  end

  always @(posedge clk) begin
    if (launch) begin
      a_kind_reg <= launch_kind;
    end
    if (launch_new) begin
      a_units_reg <= xt_flit_units;
      a_seq_reg   <= xt_flit_seq;
      a_cu_reg    <= xt_flit_cu;
    end
  end

  wire a_protocol = (a_kind_reg == KIND_NEW) || (a_kind_reg == KIND_REPLAY);
  wire a_replayed = (a_kind_reg == KIND_REPLAY);
  wire a_init = (a_kind_reg == KIND_INIT);
  wire [`GSL_UNITS_W-1:0] a_units = a_replayed ? replay_data[`GSL_BODY_W-1:32] : a_units_reg;
  wire [FIELD_W-1:0] a_new_seq = a_seq_reg;
  wire [31:0] a_new_header = {4'd0, {FIELD_W{1'b0}}, a_new_seq, 2'b00, TYPE_PROT};
  wire [31:0] a_stored = a_replayed ? replay_data[31:0] : a_new_header;
  wire [FIELD_W-1:0] a_seq_field = a_stored[`GSL_FH_SEQ];
  wire [SEQ_W-1:0] a_seq = a_seq_field[SEQ_W-1:0];
  wire [FIELD_W-1:0] a_ack_field = lr_ack_seq;
  wire a_replay_cu = a_replayed && (a_seq[2:0] == 3'd0);
  wire a_cu = (a_kind_reg == KIND_IDLE) || ((a_kind_reg == KIND_NEW) && a_cu_reg) || a_replay_cu;
  wire a_nak = !a_init && lr_nak_pend;

  reg [1:0] a_type;
  reg [31:0] a_header;
  reg [`GSL_UNIT_W-1:0] a_unit0;
  reg [`GSL_BODY_W-1:0] a_body;

  always @(*) begin
    case (a_kind_reg)
      KIND_IDLE: a_type = `GSL_FT_IDLE;
      KIND_INIT: a_type = `GSL_FT_INIT;
      default:   a_type = `GSL_FT_PROT;
    endcase

    a_header                   = a_protocol ? a_stored : 32'd0;
    a_header[`GSL_FH_TYPE]     = a_type;
    a_header[`GSL_FH_NAK]      = a_nak;
    a_header[`GSL_FH_REPLAYED] = a_replayed;
    if (!a_init) begin
      a_header[`GSL_FH_ACK] = a_ack_field;
    end

    a_unit0 = a_units[`GSL_UNIT_W-1:0];
    if (a_init) begin
      a_unit0                 = {`GSL_UNIT_W{1'b0}};
      a_unit0[`GSL_INIT_SEEN] = mg_init_seen;
      a_unit0[`GSL_INIT_ROOT] = cfg_root;
      a_unit0[`GSL_INIT_VER]  = `GSL_PROTO_VERSION;
    end else if (a_cu) begin
      a_unit0 = cr_cu;
    end

    if (a_protocol) begin
      a_body = {a_units[`GSL_UNITS_W-1:`GSL_UNIT_W], a_unit0, a_header};
    end else begin
      a_body = {{(`GSL_UNITS_W - `GSL_UNIT_W) {1'b0}}, a_unit0, a_header};
    end
  end

  assign lt_ack_sent = a_valid_reg && !a_init;

  always @(posedge clk) begin
    if (rst || link_rst) begin
      cu_sent_reg <= {`GSL_UNIT_W{1'b0}};
    end else if (a_valid_reg && a_cu) begin
      cu_sent_reg <= cr_cu;
    end
  end

  // STAGE B: CRC PARTIAL SUMS
  reg                   b_valid_reg;
  reg                   b_second_reg;
  reg [`GSL_BODY_W-1:0] b_body_reg;
  reg                   b_protocol_reg;
  reg                   b_replayed_reg;
  reg                   b_nak_reg;
  reg                   b_init_seen_reg;
  reg [      SEQ_W-1:0] b_seq_reg;

  always @(posedge clk) begin
    if (rst || link_rst) begin
      b_valid_reg  <= 1'b0;
      b_second_reg <= 1'b0;
    end else begin
      b_valid_reg  <= a_valid_reg;
      b_second_reg <= b_valid_reg;
    end
  end

  always @(posedge clk) begin
    if (a_valid_reg) begin
      b_body_reg      <= a_body;
      b_protocol_reg  <= a_protocol;
      b_replayed_reg  <= a_replayed;
      b_nak_reg       <= a_nak;
      b_init_seen_reg <= a_init && mg_init_seen;
      b_seq_reg       <= a_seq;
    end
  end

  // The CRC takes beat 0 in the first cycle of stage B and the tail in the
  // second, and is ready when beat 0 is on pcs_tx.
  localparam TAIL_W = `GSL_BODY_W - `GSL_DATA_W;

  wire [31:0] crc;
  wire [`GSL_DATA_W-1:0] crc_beat = b_second_reg ?
      {b_body_reg[`GSL_BODY_W-1:`GSL_DATA_W], 32'd0} : b_body_reg[`GSL_DATA_W-1:0];

  gsl_crc32 u_crc (
      .clk   (clk),
      .first (b_valid_reg),
      .second(b_second_reg),
      .data  (crc_beat),
      .crc   (crc)
  );

  // OUTPUT BEATS
  // The tail of beat 1 is copied aside when beat 0 is loaded, because stage B
  // may take the next flit while beat 0 is on pcs_tx.
  reg                    out_valid_reg;
  reg                    out_sof_reg;
  reg  [`GSL_DATA_W-1:0] out_data_reg;
  reg  [     TAIL_W-1:0] beat1_reg;
  reg                    beat1_pending_reg;
  reg                    out_protocol_reg;
  reg                    out_nak_reg;
  reg                    out_init_seen_reg;
  reg  [    INDEX_W-1:0] out_index_reg;

  // A flit whose first beat has left is finished even across a link reset.
  wire                   beat0_load = b_second_reg && !link_rst;

  always @(posedge clk) begin
    if (rst) begin
      out_valid_reg     <= 1'b0;
      out_sof_reg       <= 1'b0;
      beat1_pending_reg <= 1'b0;
    end else begin
      out_valid_reg     <= beat0_load || beat1_pending_reg;
      out_sof_reg       <= beat0_load;
      beat1_pending_reg <= beat0_load;
    end
  end

  always @(posedge clk) begin
    if (beat0_load) begin
      out_data_reg      <= b_body_reg[`GSL_DATA_W-1:0];
      beat1_reg         <= b_body_reg[`GSL_BODY_W-1:`GSL_DATA_W];
      out_protocol_reg  <= b_protocol_reg;
      out_nak_reg       <= b_nak_reg;
      out_init_seen_reg <= b_init_seen_reg;
      out_index_reg     <= b_seq_reg[INDEX_W-1:0];
    end else if (beat1_pending_reg) begin
      out_data_reg <= {crc, beat1_reg};
    end
  end

  wire beat0_out = out_valid_reg && out_sof_reg;

  assign pcs_tx_valid = out_valid_reg;
  assign pcs_tx_sof   = out_sof_reg;
  assign pcs_tx_data  = out_data_reg;
  assign lt_flit_sent = beat0_out;
  assign lt_init_sent = beat0_out && out_init_seen_reg;
  assign lt_nak_sent  = beat0_out && out_nak_reg;

  // REPLAY TIMER
  // Each entry keeps the cycle of its flit's latest first beat. The oldest
  // entry is read every cycle, and its age one cycle ahead is compared in
  // the cycle after the read, so the timer expires in the exact cycle.
  reg  [STAMP_W-1:0] now_reg;
  reg  [        3:0] holdoff_reg;
  reg                stamp_ok_reg;
  reg  [  SEQ_W-1:0] stamp_acked_reg;
  wire [STAMP_W-1:0] stamp;

  wire               stamp_write = beat0_out && out_protocol_reg;
  wire [INDEX_W-1:0] stamp_addr = oldest_reg[INDEX_W-1:0];

  gsl_ram_1r1w #(
      .WIDTH(STAMP_W),
      .DEPTH(REPLAY_DEPTH)
  ) u_send_stamp (
      .clk  (clk),
      .we   (stamp_write),
      .waddr(out_index_reg),
      .wdata(now_reg),
      .re   (1'b1),
      .raddr(stamp_addr),
      .rdata(stamp)
  );

  // The oldest flit must have left once, and its entry must not be written
  // in the cycle it is read. Replays mask the timer until their stamps settle.
  wire stamp_clash = stamp_write && (out_index_reg == stamp_addr);
  wire stamp_ok = (wire_newest_reg != acked_reg) && !stamp_clash;
  wire [STAMP_W-1:0] age_ahead = now_reg - stamp + 1'b1;
  wire oldest_same = (stamp_acked_reg == acked_reg) && !ack_advance;
  wire replay_busy = start_pending || start_now || replay_run_reg || launch_replay;
  wire timer_quiet = !replay_busy && (holdoff_reg == 4'd0);
  wire timer_expired = stamp_ok_reg && oldest_same && (age_ahead >= cfg_replay_timer);

  always @(posedge clk) begin
    if (rst) begin
      now_reg <= {STAMP_W{1'b0}};
    end else begin
      now_reg <= now_reg + 1'b1;
    end
  end

  always @(posedge clk) begin
    if (rst || link_rst) begin
      wire_newest_reg <= SEQ_LAST;
      holdoff_reg     <= 4'd0;
      stamp_ok_reg    <= 1'b0;
      timer_fire_reg  <= 1'b0;
    end else begin
      if (beat0_load && b_protocol_reg && !b_replayed_reg) begin
        wire_newest_reg <= b_seq_reg;
      end
      if (launch_replay) begin
        holdoff_reg <= 4'd8;
      end else if (holdoff_reg != 4'd0) begin
        holdoff_reg <= holdoff_reg - 1'b1;
      end
      stamp_ok_reg   <= stamp_ok;
      timer_fire_reg <= linked && timer_quiet && timer_expired;
    end
  end

  always @(posedge clk) begin
    stamp_acked_reg <= acked_reg;
  end

endmodule
