// gsl_link_rx fed with free beats whose check field may or may not match the header.
`include "gsl_defs.vh"
module link_rx_frames #(
    parameter SEQ_W = 4
) (
    input wire        clk,
    input wire        in_valid,
    input wire        in_sof,
    input wire        in_err,
    input wire [31:0] in_word,   // header in a first beat, check field in a second
    input wire        link_reset
);

  localparam CHECK_LO = `GSL_DATA_W - 32;

  reg  started = 1'b0;
  wire rst = !started;

  always @(posedge clk) begin
    started <= 1'b1;
  end

  wire [`GSL_DATA_W-1:0] beat = in_sof ? {{(`GSL_DATA_W - 32) {1'b0}}, in_word} :
      {in_word, {CHECK_LO{1'b0}}};

  wire lr_flit_valid;
  wire [`GSL_UNITS_W-1:0] lr_flit_units;
  wire lr_flit_cu;
  wire lr_flit_replayed;
  wire lr_init_valid;
  wire lr_init_seen;
  wire lr_init_root;
  wire lr_cu_valid;
  wire [`GSL_UNIT_W-1:0] lr_cu;
  wire lr_peer_ack_valid;
  wire [SEQ_W-1:0] lr_peer_ack;
  wire lr_peer_nak;
  wire [SEQ_W-1:0] lr_ack_seq;
  wire lr_ack_due;
  wire lr_nak_pend;
  wire lr_bad_flit;
  wire lr_dup;

  gsl_link_rx #(
      .SEQ_W(SEQ_W)
  ) u_rx (
      .clk              (clk),
      .rst              (rst),
      .link_rst         (link_reset),
      .ls_state         (`GSL_LS_ACTIVE),
      .pcs_rx_valid     (in_valid),
      .pcs_rx_sof       (in_sof),
      .pcs_rx_data      (beat),
      .pcs_rx_err       (in_err),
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

  // EXPECTED OUTCOME OF EACH FLIT
  // A flit is a first beat and the next beat. It is good when neither beat
  // has pcs_rx_err, its check field equals its header, and the header has a
  // defined type and zero bits 31:28. A second beat without a first one, and
  // a first beat that another first beat follows, are bad flits. A link
  // reset drops every flit not yet reported and any beat in its own cycle
  // other than a first beat, which begins a flit of the new link.
  reg pending_reg;
  reg [31:0] header_reg;
  reg header_err_reg;

  wire flit_end = in_valid && !in_sof && pending_reg;
  wire header_ok = (header_reg[`GSL_FH_TYPE] != `GSL_FT_RSVD) && (header_reg[`GSL_FH_ZERO] == 4'd0);
  wire good = flit_end && !header_err_reg && !in_err && (in_word == header_reg) && header_ok;
  wire fields = good && (header_reg[`GSL_FH_TYPE] != `GSL_FT_INIT);
  wire bad = (flit_end && !good) || (in_valid && (in_sof == pending_reg));

  always @(posedge clk) begin
    if (rst) begin
      pending_reg <= 1'b0;
    end else if (in_valid) begin
      pending_reg <= in_sof;
    end else if (link_reset) begin
      pending_reg <= 1'b0;
    end
    if (in_valid && in_sof) begin
      header_reg     <= in_word;
      header_err_reg <= in_err;
    end
  end

  reg [2:0] fields_line_reg;
  reg [2:0] bad_line_reg;
  reg [2:0] nak_line_reg;
  reg [SEQ_W-1:0] ack_line_reg[0:2];

  always @(posedge clk) begin
    if (rst || link_reset) begin
      fields_line_reg <= 3'd0;
      bad_line_reg    <= 3'd0;
    end else begin
      fields_line_reg <= {fields_line_reg[1:0], fields};
      bad_line_reg    <= {bad_line_reg[1:0], bad};
    end
    nak_line_reg    <= {nak_line_reg[1:0], header_reg[`GSL_FH_NAK]};
    ack_line_reg[0] <= header_reg[16+:SEQ_W];
    ack_line_reg[1] <= ack_line_reg[0];
    ack_line_reg[2] <= ack_line_reg[1];
  end

  // Ack and NAK of a good idle or protocol flit come three cycles after its
  // last beat, and every bad flit is counted once, three cycles after it.
  // The first two checks hold the receiver's framing to the model above, so
  // that induction need not go back to the first beat of a flit.
  always @(*) begin
    if (started) begin
      assert (u_rx.beat0_pending_reg == pending_reg);
      if (pending_reg) begin
        assert (u_rx.beat0_data_reg[31:0] == header_reg);
        assert (u_rx.beat0_err_reg == header_err_reg);
      end
      assert (lr_peer_ack_valid == fields_line_reg[2]);
      assert (lr_bad_flit == bad_line_reg[2]);
      if (fields_line_reg[2]) begin
        assert (lr_peer_nak == nak_line_reg[2]);
        assert (lr_peer_ack == ack_line_reg[2]);
      end
    end
  end

endmodule
