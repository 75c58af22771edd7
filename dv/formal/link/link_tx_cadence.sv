// gsl_link_tx alone, with the packer, peer acks, link state and credit counts free within the specification's rules.
`include "gsl_defs.vh"
module link_tx_cadence #(
    parameter REPLAY_DEPTH = 8,
    parameter SEQ_W        = 4,
    parameter CADENCE      = 29  // cycles a count may wait for a credit unit header
) (
    input wire             clk,
    // PACKER
    input wire             pk_schedule,
    // ACKS AND NAKS FROM THE PEER
    input wire             rv_valid,
    input wire [SEQ_W-1:0] rv_ack,
    input wire             rv_nak,
    // LINK FIELDS OF THE OTHER DIRECTION
    input wire             own_ack_due,
    input wire             own_nak_pend,
    // CREDIT COUNTS
    input wire [      1:0] own_credit,
    // LINK STATE
    input wire             link_reset,
    input wire             ls_advance,
    input wire             init_echo,
    // CONFIGURATION, TAKEN IN RESET
    input wire [     15:0] replay_timer,
    input wire [      3:0] retry_limit
);

  localparam [SEQ_W-1:0] SEQ_LAST = {SEQ_W{1'b1}};
  localparam [SEQ_W-1:0] DEPTH = REPLAY_DEPTH;
  localparam HANDOVER = 9;  // schedule_hist_reg bit of the flit handed over
  localparam [5:0] RUN_LAST = CADENCE - 1;

  // RESET AND CONFIGURATION
  reg started = 1'b0;
  reg [15:0] cfg_replay_timer;
  reg [3:0] cfg_retry_limit;

  wire rst = !started;
  wire link_rst = started && link_reset;

  always @(posedge clk) begin
    started <= 1'b1;
    if (rst) begin
      cfg_replay_timer <= replay_timer;
      cfg_retry_limit  <= retry_limit;
    end
  end

  // LINK STATE
  // The states are taken in order at any pace, and only a link reset returns
  // the link to DOWN.
  reg [`GSL_LS_W-1:0] ls_reg;

  wire linked = (ls_reg >= `GSL_LS_BOOT);

  always @(posedge clk) begin
    if (rst || link_rst) begin
      ls_reg <= `GSL_LS_DOWN;
    end else if (ls_advance && (ls_reg != `GSL_LS_RSTPREP)) begin
      ls_reg <= ls_reg + 1'b1;
    end
  end

  // UNIT
  // The transmitter only compares cr_cu with the count it last wrote to a
  // header and copies it, so two free bits give every pattern of change.
  wire [ `GSL_UNIT_W-1:0] cr_cu = {62'd0, own_credit};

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

  gsl_link_tx #(
      .REPLAY_DEPTH(REPLAY_DEPTH),
      .SEQ_W       (SEQ_W)
  ) u_tx (
      .clk              (clk),
      .rst              (rst),
      .link_rst         (link_rst),
      .ls_state         (ls_reg),
      .mg_init_seen     (1'b1),
      .mg_init_echo     (init_echo),
      .cfg_root         (1'b0),
      .xt_flit_valid    (xt_flit_valid),
      .xt_flit_seq      (xt_flit_seq),
      .xt_flit_cu       (xt_flit_cu),
      .xt_flit_units    (xt_flit_units),
      .xt_busy_ahead    (xt_busy_ahead),
      .lt_stop          (lt_stop),
      .lt_acked_seq     (lt_acked_seq),
      .lt_gap_req       (lt_gap_req),
      .lr_ack_seq       ({SEQ_W{1'b0}}),
      .lr_ack_due       (own_ack_due),
      .lr_nak_pend      (own_nak_pend),
      .lt_ack_sent      (lt_ack_sent),
      .lr_peer_ack_valid(rv_valid),
      .lr_peer_ack      (rv_ack),
      .lr_peer_nak      (rv_nak),
      .cr_cu            (cr_cu),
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

  // PACKER
  // A flit is scheduled while the link is past INIT, lt_stop is low and the
  // flits unacknowledged or scheduled stay within the replay buffer, at most
  // one every two cycles. It is handed over 10 cycles later and its beats
  // follow 4 and 5 cycles after. A link reset drops what was scheduled. The
  // packer ignores lt_gap_req, so the empty slot in 4,096 may never come.
  reg [14:0] schedule_hist_reg;  // bit i: scheduled i + 1 cycles ago
  reg [SEQ_W-1:0] schedule_seq_reg;  // number of the next flit to schedule
  reg [SEQ_W-1:0] issued_reg;  // last number handed over

  wire [SEQ_W-1:0] schedule_out = schedule_seq_reg - lt_acked_seq;
  wire schedule = started && pk_schedule && linked && !lt_stop && !schedule_hist_reg[0] &&
      (schedule_out <= DEPTH);

  always @(posedge clk) begin
    if (rst || link_rst) begin
      schedule_hist_reg <= 15'd0;
      schedule_seq_reg  <= {SEQ_W{1'b0}};
      issued_reg        <= SEQ_LAST;
    end else begin
      schedule_hist_reg <= {schedule_hist_reg[13:0], schedule};
      if (schedule) begin
        schedule_seq_reg <= schedule_seq_reg + 1'b1;
      end
      if (xt_flit_valid) begin
        issued_reg <= xt_flit_seq;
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
  assign xt_flit_seq   = issued_reg + 1'b1;
  assign xt_flit_cu    = (xt_flit_seq[2:0] == 3'd0);
  assign xt_flit_units = {`GSL_UNITS_W{1'b0}};

  // PEER ACKS AND NAKS
  // They come in good flits, so at most every second cycle, and a NAK only
  // with an ack. The ack is never later than the last flit handed over. The
  // replay timer's expiry is a cut point, so a timer replay may start in any
  // cycle that the transmitter lets it.
  reg rv_valid_last_reg;

  always @(posedge clk) begin
    rv_valid_last_reg <= rv_valid;
  end

  always @(*) begin
    if (started) begin
      assume (!(rv_valid && rv_valid_last_reg));
      assume (!rv_nak || rv_valid);
      assume (!rv_valid || ((rv_ack - lt_acked_seq) <= (issued_reg - lt_acked_seq)));
    end
  end

  // CREDIT UNIT HEADERS
  // cu_fix is a header in stage A, which takes cr_cu into its credit unit.
  // fixed_reg, run_reg and the pipeline below are the transmitter of the
  // credit return proof, except that run_reg also restarts outside quiet.
  wire cu_fix = u_tx.a_valid_reg && u_tx.a_cu;
  wire quiet = u_tx.linked && !u_tx.replay_busy && !u_tx.echo_pend_reg;

  reg [`GSL_UNIT_W-1:0] fixed_reg;  // count in the last header fixed
  reg [5:0] run_reg;  // quiet cycles cr_cu has differed from it without a header
  reg [2:0] pipe_valid_reg;
  reg [`GSL_UNIT_W-1:0] pipe_count_reg[0:2];

  wire owed = (cr_cu != fixed_reg);

  always @(posedge clk) begin
    if (rst || link_rst) begin
      fixed_reg      <= {`GSL_UNIT_W{1'b0}};
      run_reg        <= 6'd0;
      pipe_valid_reg <= 3'd0;
    end else begin
      if (cu_fix) begin
        fixed_reg <= cr_cu;
      end
      run_reg        <= (cu_fix || !owed || !quiet) ? 6'd0 : run_reg + 1'b1;
      pipe_valid_reg <= {pipe_valid_reg[1:0], cu_fix};
    end
    pipe_count_reg[0] <= cr_cu;
    pipe_count_reg[1] <= pipe_count_reg[0];
    pipe_count_reg[2] <= pipe_count_reg[1];
  end

  wire tx_flit = pcs_tx_valid && pcs_tx_sof;
  wire [1:0] tx_type = pcs_tx_data[`GSL_FH_TYPE];
  wire [`GSL_SEQ_W-1:0] tx_seq_field = pcs_tx_data[`GSL_FH_SEQ];
  wire tx_cu = tx_flit && ((tx_type == `GSL_FT_IDLE) ||
      ((tx_type == `GSL_FT_PROT) && (tx_seq_field[2:0] == 3'd0)));
  wire [`GSL_UNIT_W-1:0] tx_unit0 = pcs_tx_data[32+:`GSL_UNIT_W];

  // CADENCE
  // The assumption of the credit return proof, asserted while the link is
  // past INIT, not replaying and owes the peer no init flit.
  always @(*) begin
    if (started && quiet && owed && (run_reg == RUN_LAST)) begin
      assert (cu_fix);
    end
  end

  // HEADER TO PCS_TX
  // A header fixed in stage A puts its first beat on pcs_tx three cycles
  // later with the count it took, unless a link reset comes first, and no
  // other flit on pcs_tx has a credit unit.
  always @(*) begin
    if (started) begin
      assert (tx_cu == pipe_valid_reg[2]);
      if (tx_cu) begin
        assert (tx_unit0 == pipe_count_reg[2]);
      end
    end
  end

  // A count that has waited 24 quiet cycles, the longest reached from reset.
  always @(*) begin
    if (started) begin
`ifdef REACH
      assert (!(quiet && owed && (run_reg == 6'd24)));
`else
      cover (quiet && owed && (run_reg == 6'd24));
`endif
    end
  end

  // INVARIANTS
  always @(*) begin
    if (started) begin
      assert (u_tx.cu_sent_reg == fixed_reg);
      assert (run_reg < CADENCE);
    end
  end

endmodule
