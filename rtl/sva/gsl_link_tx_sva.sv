// Assertions on gsl_link_tx, bound into every instance.
`include "gsl_defs.vh"
module gsl_link_tx_sva #(
    parameter REPLAY_DEPTH = 256,
    parameter SEQ_W        = `GSL_SEQ_W
) (
    input wire                   clk,
    input wire                   rst,
    input wire                   link_rst,
    input wire                   pcs_tx_valid,
    input wire                   pcs_tx_sof,
    input wire [           31:0] pcs_tx_header,
    input wire                   xt_flit_valid,
    input wire [      SEQ_W-1:0] xt_flit_seq,
    input wire                   xt_flit_cu,
    input wire [            1:0] busy_at_launch,
    input wire                   lt_stop,
    input wire                   lt_replay_start,
    input wire                   lt_retry_limit,
    input wire [            3:0] cfg_retry_limit,
    input wire                   linked,
    input wire                   lr_peer_ack_valid,
    input wire [      SEQ_W-1:0] lr_peer_ack,
    input wire                   lr_peer_nak,
    input wire                   launch,
    input wire                   launch_new,
    input wire                   launch_replay,
    input wire                   trigger,
    input wire                   timer_fire,
    input wire                   start_now,
    input wire                   start_flits,
    input wire [      SEQ_W-1:0] acked_reg,
    input wire [      SEQ_W-1:0] oldest_reg,
    input wire [      SEQ_W-1:0] newest_reg,
    input wire [           13:0] gap_age_reg,
    input wire [`GSL_UNIT_W-1:0] cr_cu,
    input wire [`GSL_UNIT_W-1:0] cu_sent,
    input wire [`GSL_UNIT_W-1:0] pcs_tx_unit0,
    input wire                   cu_fix,
    input wire                   replay_busy,
    input wire                   echo_pend
);

  localparam START_LEAD = `GSL_T_REPLAY - `GSL_LAT_LRX - `GSL_LAT_LTX;
  localparam GAP_LIMIT = 2 * `GSL_GAP_SLOTS;

  localparam NAK_TO_READ = `GSL_T_REPLAY - `GSL_LAT_LRX - `GSL_LAT_LTX;
  localparam LAT_LTX = `GSL_LAT_LTX;

  wire [SEQ_W-1:0] window = xt_flit_seq - acked_reg;
  wire tx_flit = pcs_tx_valid && pcs_tx_sof;
  wire tx_protocol = tx_flit && (pcs_tx_header[`GSL_FH_TYPE] == `GSL_FT_PROT);
  wire pcs_tx_replayed = pcs_tx_header[`GSL_FH_REPLAYED];
  wire tx_replayed = tx_protocol && pcs_tx_replayed;
  wire [`GSL_SEQ_W-1:0] tx_seq_field = pcs_tx_header[`GSL_FH_SEQ];
  wire [SEQ_W-1:0] tx_seq = tx_seq_field[SEQ_W-1:0];

  // PCS BEATS
  beat1_follows :
  assert property (@(posedge clk) disable iff (rst)
      pcs_tx_valid && pcs_tx_sof |=> pcs_tx_valid && !pcs_tx_sof);

  beat1_after_beat0 :
  assert property (@(posedge clk) disable iff (rst)
      !(pcs_tx_valid && pcs_tx_sof) |=> !(pcs_tx_valid && !pcs_tx_sof));

  launch_spacing :
  assert property (@(posedge clk) disable iff (rst) launch |=> !launch);

  own_flit_in_free_slot :
  assert property (@(posedge clk) disable iff (rst)
      launch && !launch_new |-> busy_at_launch == 2'b00);

  // PACKER HANDOFF
  handoff_in_sequence :
  assert property (@(posedge clk) disable iff (rst || link_rst)
      xt_flit_valid |-> xt_flit_seq == newest_reg + 1'b1);

  handoff_credit_unit :
  assert property (@(posedge clk) disable iff (rst)
      xt_flit_valid |-> xt_flit_cu == (xt_flit_seq[2:0] == 3'd0));

  handoff_not_on_replay :
  assert property (@(posedge clk) disable iff (rst) xt_flit_valid |-> !launch_replay && !start_now);

  // No unacknowledged entry is overwritten: the new flit is within the window.
  replay_window :
  assert property (@(posedge clk) disable iff (rst || link_rst)
      xt_flit_valid |-> window != 0 && window <= REPLAY_DEPTH);

  // REPLAY
  stop_until_start :
  assert property (@(posedge clk) disable iff (rst || link_rst)
      trigger |-> lt_stop ##1 lt_stop [* START_LEAD]);

  start_after_trigger :
  assert property (@(posedge clk) disable iff (rst || link_rst) trigger |-> ##START_LEAD start_now);

  replayed_beat_on_time :
  assert property (@(posedge clk) disable iff (rst || link_rst)
      start_flits |-> ##LAT_LTX pcs_tx_valid && pcs_tx_sof && pcs_tx_replayed);

  retry_limit_on_replay :
  assert property (@(posedge clk) disable iff (rst) lt_retry_limit |-> lt_replay_start);

  // REPLAY ORDER
  // New flits leave in sequence, and a replay runs upward from the oldest
  // unacknowledged flit.
  reg [SEQ_W-1:0] new_next_seq;
  reg [SEQ_W-1:0] replay_next_seq;

  always @(posedge clk) begin
    if (rst || link_rst) begin
      new_next_seq <= {SEQ_W{1'b0}};
    end else if (tx_protocol && !pcs_tx_replayed) begin
      new_next_seq <= tx_seq + 1'b1;
    end
    if (tx_replayed) begin
      replay_next_seq <= tx_seq + 1'b1;
    end
  end

  new_in_order :
  assert property (@(posedge clk) disable iff (rst || link_rst)
      tx_protocol && !pcs_tx_replayed |-> tx_seq == new_next_seq);

  replay_from_oldest :
  assert property (@(posedge clk) disable iff (rst || link_rst)
      start_flits |-> ##LAT_LTX tx_replayed && tx_seq == $past(
      oldest_reg, LAT_LTX
  ));

  replay_in_order :
  assert property (@(posedge clk) disable iff (rst || link_rst) tx_replayed && !$past(
      start_flits, LAT_LTX
  ) |-> tx_seq == replay_next_seq);

  // NAK CHECK
  // A flit is unacknowledged from the cycle its first beat is on pcs_tx. A
  // NAK that leaves one unacknowledged puts the first replayed beat on pcs_tx
  // T_REPLAY cycles after the NAK-carrying flit, unless every flit scheduled
  // is acknowledged when the replay buffer is read. Any other NAK starts no
  // replay.
  wire [SEQ_W-1:0] sent_newest = (tx_protocol && !pcs_tx_replayed) ? tx_seq : new_next_seq - 1'b1;
  wire sent_acked = (sent_newest == acked_reg);
  wire nak_counts = linked && lr_peer_nak && !sent_acked &&
      !(lr_peer_ack_valid && (lr_peer_ack == sent_newest));
  wire acked_all = (newest_reg == acked_reg);

  nak_to_replayed_beat :
  assert property (@(posedge clk) disable iff (rst || link_rst)
      nak_counts ##NAK_TO_READ !acked_all |-> ##LAT_LTX tx_replayed);

  nak_ignored :
  assert property (@(posedge clk) disable iff (rst || link_rst)
      lr_peer_nak && !nak_counts && !timer_fire |-> !trigger);

  // RESTART AFTER A LINK RESET
  // Only the flit whose first beat is on pcs_tx finishes, and every replayed
  // flit was handed over after the link reset. A flit acknowledged during a
  // replay is still resent, so its age can pass REPLAY_DEPTH.
  localparam SINCE_W = $clog2(REPLAY_DEPTH) + 2;
  localparam [SINCE_W-1:0] SINCE_FULL = 2 * REPLAY_DEPTH;

  reg  [SINCE_W-1:0] since_reset;  // flits handed over since, saturating
  wire [  SEQ_W-1:0] replay_age = newest_reg - tx_seq;

  always @(posedge clk) begin
    if (rst || link_rst) begin
      since_reset <= {SINCE_W{1'b0}};
    end else if (xt_flit_valid && (since_reset != SINCE_FULL)) begin
      since_reset <= since_reset + 1'b1;
    end
  end

  reset_finishes_beat0 :
  assert property (@(posedge clk) disable iff (rst)
      link_rst |=> !(pcs_tx_valid && pcs_tx_sof) && (pcs_tx_valid == $past(tx_flit)));

  reset_drops_pipeline :
  assert property (@(posedge clk) disable iff (rst) link_rst |=> ##1 !pcs_tx_valid [* 3]);

  replay_after_reset :
  assert property (@(posedge clk) disable iff (rst || link_rst)
      tx_replayed |-> 32'(replay_age) < 32'(since_reset));

  // RETRY COUNT
  // A replay whose oldest flit is that of the previous replay is a retry, and
  // ack progress clears the count.
  reg  [SEQ_W-1:0] acked_last;
  reg  [SEQ_W-1:0] retry_first;
  reg              retry_first_valid;
  reg  [      3:0] retries;

  wire [SEQ_W-1:0] replay_first = acked_last + 1'b1;
  wire             retry = retry_first_valid && (retry_first == replay_first);
  wire [      3:0] retries_next = (retries == 4'hF) ? 4'hF : retries + 4'd1;
  wire             progress = (acked_reg != acked_last);

  always @(posedge clk) begin
    acked_last <= acked_reg;
    if (rst || link_rst) begin
      retry_first_valid <= 1'b0;
      retries           <= 4'd0;
    end else if (lt_replay_start) begin
      retry_first_valid <= 1'b1;
      retry_first       <= replay_first;
      retries           <= (progress || !retry) ? 4'd0 : retries_next;
    end else if (progress) begin
      retries <= 4'd0;
    end
  end

  retry_limit_exact :
  assert property (@(posedge clk) disable iff (rst || link_rst)
      lt_retry_limit == (lt_replay_start && retry && (retries_next >= cfg_retry_limit)));

  // GAPS
  gap_in_time :
  assert property (@(posedge clk) disable iff (rst) gap_age_reg < GAP_LIMIT - 2);

  // CREDIT UNITS
  // While the link is up, no replay is under way and no init flit is owed to
  // the peer, a count on cr_cu that
  // differs from the last one written to a header gets a credit unit header
  // within CU_CADENCE cycles and is on pcs_tx within CU_RETURN cycles. The
  // counts on pcs_tx never move backward or past cr_cu, so the peer adds
  // every freed credit once.
  localparam CNT_W = `GSL_CU_CNT_W;
  localparam [5:0] CU_CADENCE = 6'd29;
  localparam CU_RETURN = 31;  // the first of the 32 cycles is spent in gsl_credit
  localparam [CNT_W-1:0] CNT_HALF = 1 << (CNT_W - 1);

  wire tx_cu = tx_flit && ((pcs_tx_header[`GSL_FH_TYPE] == `GSL_FT_IDLE) ||
      ((pcs_tx_header[`GSL_FH_TYPE] == `GSL_FT_PROT) && (tx_seq_field[2:0] == 3'd0)));
  wire cu_quiet = linked && !replay_busy && !echo_pend;

  reg [5:0] cu_wait;  // cycles cr_cu has waited for a header
  reg [5:0] cu_quiet_run;  // quiet cycles since reset, saturating
  reg [`GSL_UNIT_W-1:0] cu_wire;  // counts of the last credit unit on pcs_tx

  always @(posedge clk) begin
    if (rst || link_rst || !cu_quiet || cu_fix || (cr_cu == cu_sent)) begin
      cu_wait <= 6'd0;
    end else if (cu_wait != 6'h3F) begin
      cu_wait <= cu_wait + 6'd1;
    end
    if (rst || link_rst || !cu_quiet) begin
      cu_quiet_run <= 6'd0;
    end else if (cu_quiet_run != 6'h3F) begin
      cu_quiet_run <= cu_quiet_run + 6'd1;
    end
    if (rst || link_rst) begin
      cu_wire <= {`GSL_UNIT_W{1'b0}};
    end else if (tx_cu) begin
      cu_wire <= pcs_tx_unit0;
    end
  end

  credit_unit_cadence :
  assert property (@(posedge clk) disable iff (rst || link_rst) cu_wait < CU_CADENCE);

  // A header fixed in stage A starts on pcs_tx three cycles later with the
  // count it took, and no other flit carries a credit unit.
  credit_unit_header_out :
  assert property (@(posedge clk) disable iff (rst || link_rst)
      cu_fix |-> ##3 (tx_cu && (pcs_tx_unit0 == $past(cr_cu, 3))));
  credit_unit_header_only :
  assert property (@(posedge clk) disable iff (rst || link_rst)
      tx_cu |-> $past(cu_fix, 3));

  wire [`GSL_UNIT_W-1:0] cu_wire_now = tx_cu ? pcs_tx_unit0 : cu_wire;
  reg [`GSL_UNIT_W-1:0] cu_history[0:CU_RETURN-1];  // cr_cu of the last cycles, newest first
  wire [`GSL_UNIT_W-1:0] cu_due = cu_history[CU_RETURN-1];

  integer h;
  always @(posedge clk) begin
    cu_history[0] <= cr_cu;
    for (h = 1; h < CU_RETURN; h = h + 1) begin
      cu_history[h] <= cu_history[h-1];
    end
  end

  genvar c;
  generate
    for (c = 0; c < 5; c = c + 1) begin : g_cu
      wire [CNT_W-1:0] step = pcs_tx_unit0[CNT_W*c+:CNT_W] - cu_wire[CNT_W*c+:CNT_W];
      wire [CNT_W-1:0] owed = cr_cu[CNT_W*c+:CNT_W] - cu_wire[CNT_W*c+:CNT_W];
      wire [CNT_W-1:0] ahead = cu_wire_now[CNT_W*c+:CNT_W] - cu_due[CNT_W*c+:CNT_W];

      credit_unit_forward :
      assert property (@(posedge clk) disable iff (rst || link_rst) tx_cu |-> step <= owed);

      credit_unit_in_time :
      assert property (@(posedge clk) disable iff (rst || link_rst)
          32'(cu_quiet_run) >= CU_RETURN |-> ahead < CNT_HALF);
    end
  endgenerate

endmodule

bind gsl_link_tx gsl_link_tx_sva #(
    .REPLAY_DEPTH(REPLAY_DEPTH),
    .SEQ_W       (SEQ_W)
) u_link_tx_sva (
    .clk              (clk),
    .rst              (rst),
    .link_rst         (link_rst),
    .pcs_tx_valid     (pcs_tx_valid),
    .pcs_tx_sof       (pcs_tx_sof),
    .pcs_tx_header    (pcs_tx_data[31:0]),
    .xt_flit_valid    (xt_flit_valid),
    .xt_flit_seq      (xt_flit_seq),
    .xt_flit_cu       (xt_flit_cu),
    .busy_at_launch   (xt_busy_ahead[5:4]),
    .lt_stop          (lt_stop),
    .lt_replay_start  (lt_replay_start),
    .lt_retry_limit   (lt_retry_limit),
    .cfg_retry_limit  (cfg_retry_limit),
    .linked           (linked),
    .lr_peer_ack_valid(lr_peer_ack_valid),
    .lr_peer_ack      (lr_peer_ack),
    .lr_peer_nak      (lr_peer_nak),
    .launch           (launch),
    .launch_new       (launch_new),
    .launch_replay    (launch_replay),
    .trigger          (trigger),
    .timer_fire       (timer_fire_reg),
    .start_now        (start_now),
    .start_flits      (start_flits),
    .acked_reg        (acked_reg),
    .oldest_reg       (oldest_reg),
    .newest_reg       (newest_reg),
    .gap_age_reg      (gap_age_reg),
    .cr_cu            (cr_cu),
    .cu_sent          (cu_sent_reg),
    .pcs_tx_unit0     (pcs_tx_data[32+:`GSL_UNIT_W]),
    .cu_fix           (a_valid_reg && a_cu),
    .replay_busy      (replay_busy),
    .echo_pend        (echo_pend_reg)
);
