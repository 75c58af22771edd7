// Receive half of the link layer: flit checks, sequence, acks and NAKs.
`include "gsl_defs.vh"
module gsl_link_rx #(
    parameter SEQ_W = `GSL_SEQ_W  // at least 3, below GSL_SEQ_W only in proofs
) (
    input  wire                    clk,
    input  wire                    rst,
    input  wire                    link_rst,
    input  wire [   `GSL_LS_W-1:0] ls_state,
    // PCS
    input  wire                    pcs_rx_valid,
    input  wire                    pcs_rx_sof,
    input  wire [ `GSL_DATA_W-1:0] pcs_rx_data,
    input  wire                    pcs_rx_err,
    // CONFIG
    input  wire [            15:0] cfg_nak_timer,
    input  wire [             7:0] cfg_ack_n,
    input  wire [            15:0] cfg_ack_t,
    // ACCEPTED FLITS
    output wire                    lr_flit_valid,
    output wire [`GSL_UNITS_W-1:0] lr_flit_units,
    output wire                    lr_flit_cu,
    output wire                    lr_flit_replayed,
    // INIT FLITS
    output wire                    lr_init_valid,
    output wire                    lr_init_seen,
    output wire                    lr_init_root,
    // CREDIT UNIT
    output wire                    lr_cu_valid,
    output wire [ `GSL_UNIT_W-1:0] lr_cu,
    // PEER ACK AND NAK
    output wire                    lr_peer_ack_valid,
    output wire [       SEQ_W-1:0] lr_peer_ack,
    output wire                    lr_peer_nak,
    // OWN ACK AND NAK
    output wire [       SEQ_W-1:0] lr_ack_seq,
    output wire                    lr_ack_due,
    output wire                    lr_nak_pend,
    input  wire                    lt_ack_sent,
    // EVENTS
    output wire                    lr_bad_flit,
    output wire                    lr_dup
);

  localparam FIELD_W = `GSL_SEQ_W;
  localparam [SEQ_W-1:0] SEQ_LAST = {SEQ_W{1'b1}};

  wire                   linked = (ls_state != `GSL_LS_DOWN) && (ls_state != `GSL_LS_INIT);

  // FRAMING
  // A beat with sof while beat 1 is expected ends the pending flit as bad
  // and starts a new one, so a lost beat costs one flit. A first beat in the
  // cycle of a link reset begins a flit of the new link. Any other beat there
  // is dropped with the old link, so the reset never splits a flit.
  reg                    beat0_pending_reg;
  reg  [`GSL_DATA_W-1:0] beat0_data_reg;
  reg                    beat0_err_reg;

  wire                   beat0_take = pcs_rx_valid && pcs_rx_sof;
  wire                   flit_done = pcs_rx_valid && !pcs_rx_sof && beat0_pending_reg;
  wire                   frame_bad = pcs_rx_valid && (pcs_rx_sof == beat0_pending_reg);

  always @(posedge clk) begin
    if (rst) begin
      beat0_pending_reg <= 1'b0;
    end else if (pcs_rx_valid) begin
      beat0_pending_reg <= pcs_rx_sof;
    end else if (link_rst) begin
      beat0_pending_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (beat0_take) begin
      beat0_data_reg <= pcs_rx_data;
      beat0_err_reg  <= pcs_rx_err;
    end
  end

  // CHECK STAGE 1: FLIT AND CRC PARTIAL SUMS
  // The flit register holds for two cycles, because the next flit can end
  // two cycles after this one at the earliest.
  reg                   check1_reg;
  reg                   check2_reg;
  reg [`GSL_FLIT_W-1:0] flit_reg;
  reg                   flit_err_reg;
  reg [            1:0] frame_bad_reg;

  always @(posedge clk) begin
    if (rst || link_rst) begin
      check1_reg    <= 1'b0;
      check2_reg    <= 1'b0;
      frame_bad_reg <= 2'b00;
    end else begin
      check1_reg    <= flit_done;
      check2_reg    <= check1_reg;
      frame_bad_reg <= {frame_bad_reg[0], frame_bad};
    end
  end

  always @(posedge clk) begin
    if (flit_done) begin
      flit_reg     <= {pcs_rx_data, beat0_data_reg};
      flit_err_reg <= pcs_rx_err || beat0_err_reg;
    end
  end

  // The CRC takes beat 0 from its holding register in the cycle beat 1
  // arrives, and the tail in stage 1.
  wire [31:0] crc;
  wire [`GSL_DATA_W-1:0] crc_beat = check1_reg ?
      {flit_reg[`GSL_BODY_W-1:`GSL_DATA_W], 32'd0} : beat0_data_reg;

  gsl_crc32 u_crc (
      .clk   (clk),
      .first (flit_done),
      .second(check1_reg),
      .data  (crc_beat),
      .crc   (crc)
  );

  // CHECK STAGE 2: DECISION
  wire [31:0] header = flit_reg[31:0];
  wire [1:0] flit_type = header[`GSL_FH_TYPE];
  wire [FIELD_W-1:0] seq_field = header[`GSL_FH_SEQ];
  wire [FIELD_W-1:0] ack_field = header[`GSL_FH_ACK];
  wire [SEQ_W-1:0] flit_seq = seq_field[SEQ_W-1:0];
  wire [`GSL_UNIT_W-1:0] unit0 = flit_reg[32+:`GSL_UNIT_W];
  wire [31:0] crc_field = flit_reg[`GSL_FLIT_W-1:`GSL_BODY_W];

  reg [SEQ_W-1:0] expected_reg;
  reg [SEQ_W-1:0] ack_seq_reg;
  reg discard_reg;

  // The sequence number is compared in stage 1, where the flit before this
  // one has already been decided.
  wire [SEQ_W-1:0] seq_distance = flit_seq - expected_reg;
  reg seq_match_reg;
  reg seq_behind_reg;

  always @(posedge clk) begin
    if (check1_reg) begin
      seq_match_reg  <= (seq_distance == 0);
      seq_behind_reg <= seq_distance[SEQ_W-1];
    end
  end

  wire crc_ok = (crc == crc_field);
  wire header_ok = (flit_type != `GSL_FT_RSVD) && (header[`GSL_FH_ZERO] == 4'd0);
  wire good = check2_reg && crc_ok && header_ok && !flit_err_reg;
  wire bad = (check2_reg && !good) || frame_bad_reg[1];
  wire protocol = good && linked && (flit_type == `GSL_FT_PROT);
  wire link_fields = good && linked && (flit_type != `GSL_FT_INIT);
  wire cu_present = (flit_type == `GSL_FT_IDLE) || (flit_seq[2:0] == 3'd0);

  wire accept = protocol && seq_match_reg;
  wire duplicate = protocol && seq_behind_reg;
  wire gap = protocol && !seq_match_reg && !seq_behind_reg;
  wire discard_start = ((bad && linked) || gap) && !discard_reg;

  // NAK
  reg nak_pend_reg;
  reg [15:0] nak_count_reg;

  // A timer written below the cycles already spent in discard repeats the NAK
  // at once. Zero keeps its reading as 65,536 cycles.
  wire [15:0] nak_count_next = nak_count_reg + 1'b1;
  wire nak_due = (cfg_nak_timer == 16'd0) ? (nak_count_next == 16'd0) :
                                            (nak_count_next >= cfg_nak_timer);
  wire nak_again = discard_reg && !discard_start && nak_due;

  always @(posedge clk) begin
    if (rst || link_rst) begin
      expected_reg  <= {SEQ_W{1'b0}};
      ack_seq_reg   <= SEQ_LAST;
      discard_reg   <= 1'b0;
      nak_pend_reg  <= 1'b0;
      nak_count_reg <= 16'd0;
    end else begin
      if (accept) begin
        expected_reg <= expected_reg + 1'b1;
        ack_seq_reg  <= expected_reg;
      end

      if (accept) begin
        discard_reg <= 1'b0;
      end else if (discard_start) begin
        discard_reg <= 1'b1;
      end

      if (discard_start || nak_again) begin
        nak_pend_reg <= 1'b1;
      end else if (lt_ack_sent) begin
        nak_pend_reg <= 1'b0;
      end

      if (!discard_reg || discard_start || nak_again) begin
        nak_count_reg <= 16'd0;
      end else begin
        nak_count_reg <= nak_count_next;
      end
    end
  end

  // ACK COALESCING
  reg [7:0] ack_count_reg;
  reg [15:0] ack_age_reg;
  reg dup_ack_reg;
  reg ack_due_reg;

  // Both outcomes are prepared before the decision, which only selects one.
  wire [7:0] ack_count_kept = lt_ack_sent ? 8'd0 : ack_count_reg;
  wire [7:0] ack_count_more = ack_count_kept + {7'd0, ack_count_kept != 8'hFF};
  wire [7:0] ack_count_next = accept ? ack_count_more : ack_count_kept;
  wire [15:0] ack_age_next = (lt_ack_sent || ack_count_reg == 8'd0) ? 16'd0 :
                             ack_age_reg + {15'd0, ack_age_reg != 16'hFFFF};
  wire ack_late = (ack_age_next >= cfg_ack_t);
  wire due_kept = (ack_count_kept != 8'd0) && ((ack_count_kept >= cfg_ack_n) || ack_late);
  wire due_more = (ack_count_more >= cfg_ack_n) || ack_late;
  wire dup_ack_next = duplicate || (dup_ack_reg && !lt_ack_sent);
  wire ack_due_next = dup_ack_next || (accept ? due_more : due_kept);

  always @(posedge clk) begin
    if (rst || link_rst) begin
      ack_count_reg <= 8'd0;
      ack_age_reg   <= 16'd0;
      dup_ack_reg   <= 1'b0;
      ack_due_reg   <= 1'b0;
    end else begin
      ack_count_reg <= ack_count_next;
      ack_age_reg   <= ack_age_next;
      dup_ack_reg   <= dup_ack_next;
      ack_due_reg   <= ack_due_next;
    end
  end

  assign lr_ack_seq  = ack_seq_reg;
  assign lr_ack_due  = ack_due_reg;
  assign lr_nak_pend = nak_pend_reg;

  // RESULTS, THREE CYCLES AFTER THE LAST BEAT
  reg                    flit_valid_reg;
  reg [`GSL_UNITS_W-1:0] flit_units_reg;
  reg                    flit_cu_reg;
  reg                    flit_replayed_reg;
  reg                    init_valid_reg;
  reg                    init_seen_reg;
  reg                    init_root_reg;
  reg                    cu_valid_reg;
  reg [ `GSL_UNIT_W-1:0] cu_reg;
  reg                    peer_ack_valid_reg;
  reg [       SEQ_W-1:0] peer_ack_reg;
  reg                    peer_nak_reg;
  reg                    bad_flit_reg;
  reg                    dup_reg;

  always @(posedge clk) begin
    if (rst || link_rst) begin
      flit_valid_reg     <= 1'b0;
      init_valid_reg     <= 1'b0;
      cu_valid_reg       <= 1'b0;
      peer_ack_valid_reg <= 1'b0;
      peer_nak_reg       <= 1'b0;
      bad_flit_reg       <= 1'b0;
      dup_reg            <= 1'b0;
    end else begin
      flit_valid_reg     <= accept;
      init_valid_reg     <= good && (flit_type == `GSL_FT_INIT);
      cu_valid_reg       <= link_fields && cu_present;
      peer_ack_valid_reg <= link_fields;
      peer_nak_reg       <= link_fields && header[`GSL_FH_NAK];
      bad_flit_reg       <= bad && (ls_state != `GSL_LS_DOWN);
      dup_reg            <= duplicate;
    end
  end

  always @(posedge clk) begin
    if (check2_reg) begin
      flit_units_reg    <= flit_reg[`GSL_BODY_W-1:32];
      flit_cu_reg       <= (flit_seq[2:0] == 3'd0);
      flit_replayed_reg <= header[`GSL_FH_REPLAYED];
      init_seen_reg     <= unit0[`GSL_INIT_SEEN];
      init_root_reg     <= unit0[`GSL_INIT_ROOT];
      cu_reg            <= unit0;
      peer_ack_reg      <= ack_field[SEQ_W-1:0];
    end
  end

  assign lr_flit_valid     = flit_valid_reg;
  assign lr_flit_units     = flit_units_reg;
  assign lr_flit_cu        = flit_cu_reg;
  assign lr_flit_replayed  = flit_replayed_reg;
  assign lr_init_valid     = init_valid_reg;
  assign lr_init_seen      = init_seen_reg;
  assign lr_init_root      = init_root_reg;
  assign lr_cu_valid       = cu_valid_reg;
  assign lr_cu             = cu_reg;
  assign lr_peer_ack_valid = peer_ack_valid_reg;
  assign lr_peer_ack       = peer_ack_reg;
  assign lr_peer_nak       = peer_nak_reg;
  assign lr_bad_flit       = bad_flit_reg;
  assign lr_dup            = dup_reg;

endmodule
