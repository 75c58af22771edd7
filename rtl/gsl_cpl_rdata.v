// Read buffer and R channel: row reads, beat rebuild and atomic return beats.
`include "gsl_defs.vh"
module gsl_cpl_rdata #(
    parameter TAGS = 512,
    parameter EW   = 10,
    parameter TW   = $clog2(TAGS)
) (
    input  wire                   clk,
    input  wire                   rst,
    // READ PIECES
    input  wire                   piece_valid,
    output wire                   piece_pop,
    input  wire [         EW-1:0] piece_entry,
    input  wire [  `GSL_ID_W-1:0] piece_id,
    input  wire                   piece_last,
    input  wire [            7:0] piece_addr,
    input  wire [            2:0] piece_size,
    input  wire [            8:0] piece_beats,
    input  wire [            1:0] piece_status,
    input  wire                   piece_zero,
    input  wire                   piece_return,
    // ATOMIC RETURN BEATS
    input  wire                   atomic_valid,
    output wire                   atomic_pop,
    input  wire [         EW-1:0] atomic_entry,
    input  wire [  `GSL_ID_W-1:0] atomic_id,
    input  wire                   atomic_half,
    input  wire [            7:0] atomic_rextra,
    input  wire [            1:0] atomic_status,
    input  wire                   atomic_zero,
    input  wire                   atomic_return,
    // ROW WRITES
    input  wire                   xr_rbuf_we,
    input  wire [ `GSL_TAG_W-1:0] xr_rbuf_tag,
    input  wire [ `GSL_ROW_W-1:0] xr_rbuf_data,
    // ENTRY RETURN
    output wire                   return_valid,
    output wire [         EW-1:0] return_entry,
    // AXI SLAVE, READ DATA
    output wire [  `GSL_ID_W-1:0] s_axi_rid,
    output wire [`GSL_DATA_W-1:0] s_axi_rdata,
    output wire [            1:0] s_axi_rresp,
    output wire                   s_axi_rlast,
    output wire                   s_axi_rvalid,
    input  wire                   s_axi_rready
);

  localparam HALF_W = `GSL_ROW_W / 2;
  localparam [`GSL_TAG_W:0] TAG_LIMIT = TAGS[`GSL_TAG_W:0];

  // SLOTS
  // Two row registers are filled alternately, so one piece is read from the
  // buffer while the beats of the previous one go out.
  reg [1:0] slot_valid_reg;
  reg [1:0] slot_ready_reg;
  reg [`GSL_ID_W*2-1:0] slot_id_reg;
  reg [1:0] slot_last_reg;
  reg [15:0] slot_addr_reg;
  reg [5:0] slot_size_reg;
  reg [17:0] slot_beats_reg;
  reg [3:0] slot_status_reg;
  reg [1:0] slot_zero_reg;
  reg [`GSL_ROW_W-1:0] row0_reg;
  reg [`GSL_ROW_W-1:0] row1_reg;
  reg alloc_slot_reg;
  reg emit_slot_reg;
  reg capture_reg;  // the row read issued last cycle lands now
  reg capture_slot_reg;
  reg burst_open_reg;  // a burst has pieces still to come
  reg prefer_atomic_reg;

  // PIECE SELECT
  wire slot_free = !slot_valid_reg[alloc_slot_reg];
  wire take_atomic = atomic_valid && !burst_open_reg && (prefer_atomic_reg || !piece_valid);
  wire take_piece = piece_valid && !take_atomic;
  wire select_zero = take_atomic ? atomic_zero : piece_zero;
  wire select_go = slot_free && (take_atomic || take_piece) && (select_zero || !xr_rbuf_we);
  wire row_read = select_go && !select_zero;
  wire [EW-1:0] select_entry = take_atomic ? atomic_entry : piece_entry;

  assign piece_pop    = select_go && take_piece;
  assign atomic_pop   = select_go && take_atomic;
  assign return_valid = select_go && (take_atomic ? atomic_return : piece_return);
  assign return_entry = select_entry;

  // READ BUFFER
  // Row writes from the receive side always win the single port.
  wire                  rbuf_in_range = {1'b0, xr_rbuf_tag} < TAG_LIMIT;
  wire                  rbuf_write = xr_rbuf_we && rbuf_in_range;
  wire [        TW-1:0] rbuf_addr = rbuf_write ? xr_rbuf_tag[TW-1:0] : select_entry[TW-1:0];
  wire [`GSL_ROW_W-1:0] rbuf_rdata;

  gsl_ram_sp #(
      .WIDTH(`GSL_ROW_W),
      .DEPTH(TAGS)
  ) u_rbuf (
      .clk  (clk),
      .en   (rbuf_write || row_read),
      .we   (rbuf_write),
      .addr (rbuf_addr),
      .wdata(xr_rbuf_data),
      .rdata(rbuf_rdata)
  );

  // BEAT EMIT
  reg [8:0] beat_index_reg;
  reg [7:0] beat_addr_reg;
  reg r_valid_reg;
  reg [`GSL_ID_W-1:0] r_id_reg;
  reg [`GSL_DATA_W-1:0] r_data_reg;
  reg [1:0] r_resp_reg;
  reg r_last_reg;

  wire emit_ready = slot_valid_reg[emit_slot_reg] && slot_ready_reg[emit_slot_reg];
  wire out_free = !r_valid_reg || s_axi_rready;
  wire emit_go = emit_ready && out_free;

  wire [7:0] emit_first_addr = slot_addr_reg[emit_slot_reg*8+:8];
  wire [2:0] emit_size = slot_size_reg[emit_slot_reg*3+:3];
  wire [8:0] emit_beats = slot_beats_reg[emit_slot_reg*9+:9];
  wire emit_zero = slot_zero_reg[emit_slot_reg];
  wire [7:0] emit_addr = (beat_index_reg == 9'd0) ? emit_first_addr : beat_addr_reg;
  wire [7:0] size_bytes = 8'd1 << emit_size;
  wire [7:0] next_beat_addr = (emit_addr & ~(size_bytes - 8'd1)) + size_bytes;
  wire emit_last_beat = (beat_index_reg + 9'd1) == emit_beats;
  wire [`GSL_ROW_W-1:0] emit_row = emit_slot_reg ? row1_reg : row0_reg;
  wire [     HALF_W-1:0] emit_half_data = emit_addr[7] ? emit_row[`GSL_ROW_W-1:HALF_W] :
                                                          emit_row[HALF_W-1:0];

  // SLOT STATE
  always @(posedge clk) begin
    if (rst) begin
      slot_valid_reg    <= 2'b00;
      slot_ready_reg    <= 2'b00;
      alloc_slot_reg    <= 1'b0;
      emit_slot_reg     <= 1'b0;
      capture_reg       <= 1'b0;
      capture_slot_reg  <= 1'b0;
      burst_open_reg    <= 1'b0;
      prefer_atomic_reg <= 1'b0;
      beat_index_reg    <= 9'd0;
    end else begin
      capture_reg      <= row_read;
      capture_slot_reg <= alloc_slot_reg;
      if (capture_reg) begin
        slot_ready_reg[capture_slot_reg] <= 1'b1;
      end
      if (select_go) begin
        slot_valid_reg[alloc_slot_reg] <= 1'b1;
        slot_ready_reg[alloc_slot_reg] <= select_zero;
        alloc_slot_reg                 <= !alloc_slot_reg;
        prefer_atomic_reg              <= !take_atomic;
        if (take_piece) begin
          burst_open_reg <= !piece_last;
        end
      end
      if (emit_go) begin
        if (emit_last_beat) begin
          slot_valid_reg[emit_slot_reg] <= 1'b0;
          emit_slot_reg                 <= !emit_slot_reg;
          beat_index_reg                <= 9'd0;
        end else begin
          beat_index_reg <= beat_index_reg + 9'd1;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (select_go) begin
      slot_id_reg[alloc_slot_reg*`GSL_ID_W+:`GSL_ID_W] <= take_atomic ? atomic_id : piece_id;
      slot_last_reg[alloc_slot_reg] <= take_atomic ? 1'b1 : piece_last;
      slot_addr_reg[alloc_slot_reg*8+:8] <= take_atomic ? {atomic_half, 7'd0} : piece_addr;
      slot_size_reg[alloc_slot_reg*3+:3] <= take_atomic ? 3'd7 : piece_size;
      slot_beats_reg[alloc_slot_reg*9+:9] <= take_atomic ? {1'b0, atomic_rextra} + 9'd1 :
          piece_beats;
      slot_status_reg[alloc_slot_reg*2+:2] <= take_atomic ? atomic_status : piece_status;
      slot_zero_reg[alloc_slot_reg] <= select_zero;
    end
    if (capture_reg && !capture_slot_reg) begin
      row0_reg <= rbuf_rdata;
    end
    if (capture_reg && capture_slot_reg) begin
      row1_reg <= rbuf_rdata;
    end
    if (emit_go) begin
      beat_addr_reg <= next_beat_addr;
    end
  end

  // R OUTPUT REGISTER
  always @(posedge clk) begin
    if (rst) begin
      r_valid_reg <= 1'b0;
    end else if (out_free) begin
      r_valid_reg <= emit_go;
    end
  end

  always @(posedge clk) begin
    if (emit_go) begin
      r_id_reg   <= slot_id_reg[emit_slot_reg*`GSL_ID_W+:`GSL_ID_W];
      r_data_reg <= emit_zero ? {`GSL_DATA_W{1'b0}} : emit_half_data;
      r_resp_reg <= slot_status_reg[emit_slot_reg*2+:2];
      r_last_reg <= emit_last_beat && slot_last_reg[emit_slot_reg];
    end
  end

  assign s_axi_rid    = r_id_reg;
  assign s_axi_rdata  = r_data_reg;
  assign s_axi_rresp  = r_resp_reg;
  assign s_axi_rlast  = r_last_reg;
  assign s_axi_rvalid = r_valid_reg;

endmodule
