// Read data stage of the completion tracker: every piece and atomic leaves R with its own beat count.
`include "gsl_defs.vh"
module rdata_check #(
    parameter TAGS = 4,
    parameter EW   = 3
) (
    input wire                  clk,
    input wire                  rst,
    input wire                  piece_valid,
    input wire [        EW-1:0] piece_entry,
    input wire [`GSL_ID_W-1:0]  piece_id,
    input wire                  piece_last,
    input wire [           2:0] piece_beats,
    input wire [           1:0] piece_status,
    input wire                  piece_zero,
    input wire                  piece_return,
    input wire                  atomic_valid,
    input wire [        EW-1:0] atomic_entry,
    input wire [`GSL_ID_W-1:0]  atomic_id,
    input wire                  atomic_half,
    input wire                  atomic_rextra,
    input wire [           1:0] atomic_status,
    input wire                  atomic_zero,
    input wire                  atomic_return,
    input wire                  xr_rbuf_we,
    input wire [`GSL_TAG_W-1:0] xr_rbuf_tag,
    input wire                  s_axi_rready
);

  // RESET AT START
  reg started_reg = 1'b0;

  always @(posedge clk) begin
    started_reg <= 1'b1;
  end

  wire live = started_reg && !rst;

  // UNIT
  wire piece_pop;
  wire atomic_pop;
  wire return_valid;
  wire [EW-1:0] return_entry;
  wire [`GSL_ID_W-1:0] s_axi_rid;
  wire [`GSL_DATA_W-1:0] s_axi_rdata;
  wire [1:0] s_axi_rresp;
  wire s_axi_rlast;
  wire s_axi_rvalid;

  gsl_cpl_rdata #(
      .TAGS(TAGS),
      .EW  (EW)
  ) u_rdata (
      .clk          (clk),
      .rst          (rst),
      .piece_valid  (piece_valid),
      .piece_pop    (piece_pop),
      .piece_entry  (piece_entry),
      .piece_id     (piece_id),
      .piece_last   (piece_last),
      .piece_addr   (8'd0),
      .piece_size   (3'd0),
      .piece_beats  ({6'd0, piece_beats}),
      .piece_status (piece_status),
      .piece_zero   (piece_zero),
      .piece_return (piece_return),
      .atomic_valid (atomic_valid),
      .atomic_pop   (atomic_pop),
      .atomic_entry (atomic_entry),
      .atomic_id    (atomic_id),
      .atomic_half  (atomic_half),
      .atomic_rextra({7'd0, atomic_rextra}),
      .atomic_status(atomic_status),
      .atomic_zero  (atomic_zero),
      .atomic_return(atomic_return),
      .xr_rbuf_we   (xr_rbuf_we),
      .xr_rbuf_tag  (xr_rbuf_tag),
      .xr_rbuf_data ({`GSL_ROW_W{1'b0}}),
      .return_valid (return_valid),
      .return_entry (return_entry),
      .s_axi_rid    (s_axi_rid),
      .s_axi_rdata  (s_axi_rdata),
      .s_axi_rresp  (s_axi_rresp),
      .s_axi_rlast  (s_axi_rlast),
      .s_axi_rvalid (s_axi_rvalid),
      .s_axi_rready (s_axi_rready)
  );

  // INPUT RULES
  // Pieces and atomics are the heads of their release queues, held until
  // popped. A piece has one to four beats (narrowed) and an atomic one or two.
  reg piece_held_reg;
  reg atomic_held_reg;
  reg [EW+`GSL_ID_W+8:0] piece_word_reg;
  reg [EW+`GSL_ID_W+6:0] atomic_word_reg;
  wire [EW+`GSL_ID_W+8:0] piece_word = {
    piece_entry, piece_id, piece_last, piece_beats, piece_status, piece_zero, piece_return
  };
  wire [EW+`GSL_ID_W+6:0] atomic_word = {
    atomic_entry, atomic_id, atomic_half, atomic_rextra, atomic_status, atomic_zero, atomic_return
  };

  always @(posedge clk) begin
    if (rst) begin
      piece_held_reg  <= 1'b0;
      atomic_held_reg <= 1'b0;
    end else begin
      piece_held_reg  <= piece_valid && !piece_pop;
      atomic_held_reg <= atomic_valid && !atomic_pop;
    end
    piece_word_reg  <= piece_word;
    atomic_word_reg <= atomic_word;
  end

  always @(*) begin
    if (!started_reg) assume (rst);
    if (live) begin
      assume (piece_beats != 3'd0 && piece_beats <= 3'd4);
      if (piece_held_reg) assume (piece_valid && (piece_word == piece_word_reg));
      if (atomic_held_reg) assume (atomic_valid && (atomic_word == atomic_word_reg));
    end
  end

  // SELECTED ITEMS
  // Pieces and atomics in the order they were taken, each with its ID, beat
  // count and whether it ends an R burst. An item leaves with its last beat
  // on R.
  localparam DEPTH = 4;

  reg [`GSL_ID_W-1:0] item_id_reg[0:DEPTH-1];
  reg [2:0] item_beats_reg[0:DEPTH-1];
  reg item_last_reg[0:DEPTH-1];
  reg [1:0] item_head_reg;
  reg [2:0] item_count_reg;
  reg [2:0] sent_reg;  // beats of the head item already on R

  wire taken = piece_pop || atomic_pop;
  wire [1:0] item_tail = item_head_reg + item_count_reg[1:0];
  wire r_done = s_axi_rvalid && s_axi_rready;
  wire [2:0] head_beats = item_beats_reg[item_head_reg];
  wire head_ends = (sent_reg + 3'd1 == head_beats);

  always @(posedge clk) begin
    if (taken) begin
      item_id_reg[item_tail]    <= atomic_pop ? atomic_id : piece_id;
      item_beats_reg[item_tail] <= atomic_pop ? {2'd0, atomic_rextra} + 3'd1 : piece_beats;
      item_last_reg[item_tail]  <= atomic_pop || piece_last;
    end
    if (rst) begin
      item_head_reg  <= 2'd0;
      item_count_reg <= 3'd0;
      sent_reg       <= 3'd0;
    end else begin
      item_count_reg <= item_count_reg + {2'd0, taken} - {2'd0, r_done && head_ends};
      if (r_done) begin
        sent_reg <= head_ends ? 3'd0 : sent_reg + 3'd1;
        if (head_ends) item_head_reg <= item_head_reg + 2'd1;
      end
    end
  end

  // PROPERTIES
  always @(*) begin
    if (live) begin
      assert (!(piece_pop && atomic_pop));
      assert (item_count_reg < DEPTH || !taken);
      if (r_done) begin
        assert (item_count_reg != 3'd0);
        assert (s_axi_rid == item_id_reg[item_head_reg]);
        assert (s_axi_rlast == (head_ends && item_last_reg[item_head_reg]));
      end
    end
  end

  // INDUCTION INVARIANTS
  // Items held in the two slots, from the emitting slot on, follow the head
  // item, or the item whose last beat waits in the R register. The head's
  // beats taken on R and waiting in the register add up to the slot's beat
  // index.
  reg final_reg;  // the R register holds the last beat of an item

  always @(posedge clk) begin
    if (rst) begin
      final_reg <= 1'b0;
    end else if (u_rdata.out_free) begin
      final_reg <= u_rdata.emit_go && u_rdata.emit_last_beat;
    end
  end

  wire emit = u_rdata.emit_slot_reg;
  wire [1:0] valid = u_rdata.slot_valid_reg;
  wire [1:0] slots_used = {1'b0, valid[0]} + {1'b0, valid[1]};
  wire waiting_final = u_rdata.r_valid_reg && final_reg;
  wire [1:0] first_slot_item = item_head_reg + {1'b0, waiting_final};

  function automatic slot_matches;
    input slot;
    input [1:0] item;
    begin
      slot_matches = (u_rdata.slot_id_reg[slot*`GSL_ID_W+:`GSL_ID_W] == item_id_reg[item]) &&
          (u_rdata.slot_beats_reg[slot*9+:9] == {6'd0, item_beats_reg[item]}) &&
          (u_rdata.slot_last_reg[slot] == item_last_reg[item]) &&
          (item_beats_reg[item] != 3'd0) && (item_beats_reg[item] <= 3'd4);
    end
  endfunction

  always @(*) begin
    if (live) begin
      assert ({1'b0, item_count_reg} == {2'd0, slots_used} + {3'd0, waiting_final});
      if (valid[!emit]) assert (valid[emit]);
      assert (u_rdata.alloc_slot_reg == (emit ^ (slots_used == 2'd1)));
      if (valid[emit]) assert (slot_matches(emit, first_slot_item));
      if (valid[!emit]) assert (slot_matches(!emit, first_slot_item + 2'd1));
      if (waiting_final) begin
        assert (sent_reg + 3'd1 == head_beats);
        assert (u_rdata.r_id_reg == item_id_reg[item_head_reg]);
        assert (u_rdata.r_last_reg == item_last_reg[item_head_reg]);
        assert (u_rdata.beat_index_reg == 9'd0);
      end else begin
        assert (u_rdata.beat_index_reg == {6'd0, sent_reg} + {8'd0, u_rdata.r_valid_reg});
        if (valid[emit]) assert (u_rdata.beat_index_reg < u_rdata.slot_beats_reg[emit*9+:9]);
        if (u_rdata.r_valid_reg) begin
          assert (valid[emit]);
          assert (u_rdata.r_id_reg == item_id_reg[item_head_reg]);
          assert (!u_rdata.r_last_reg);
        end
        if (!valid[emit]) assert (sent_reg == 3'd0);
      end
    end
  end

endmodule
