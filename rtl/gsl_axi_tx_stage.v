// Staging rows of write pieces, gathered beat by beat and fetched by the flit builder.
`include "gsl_defs.vh"
module gsl_axi_tx_stage #(
    parameter ROWS   = 16,
    parameter ROW_AW = 4
) (
    input  wire                       clk,
    input  wire                       rst,
    input  wire                       link_rst,
    // BEAT
    input  wire [    `GSL_DATA_W-1:0] beat_data,
    input  wire [    `GSL_STRB_W-1:0] beat_strb,
    input  wire [    `GSL_STRB_W-1:0] beat_lanes,
    input  wire                       beat_half,
    input  wire                       beat_hold,
    input  wire                       beat_take,
    input  wire                       piece_end,
    input  wire                       burst_start,
    input  wire [    `GSL_STRB_W-1:0] step_lanes,     // of the beat after this one
    input  wire                       step_half,
    input  wire                       short_burst,
    output wire                       row_full,
    output wire                       row_short,      // full, in a burst of the short form
    // ROW WRITE
    input  wire                       row_capture,
    input  wire                       row_grant,
    output wire                       row_ready,
    output wire [         ROW_AW-1:0] row_idx,
    // ROW FETCH
    input  wire                       xt_wrow_req,
    input  wire [         ROW_AW-1:0] xt_wrow_idx,
    output wire                       at_wrow_valid,
    output wire [     `GSL_ROW_W-1:0] at_wrow_data,
    output wire [`GSL_ROW_STRB_W-1:0] at_wrow_strb
);

  localparam WORD_W = `GSL_ROW_W + `GSL_ROW_STRB_W;
  localparam HALF_BYTES = `GSL_STRB_W;

  // HOLD REGISTER
  reg                        hold_empty_reg;
  reg  [     `GSL_ROW_W-1:0] hold_data_reg;
  reg  [`GSL_ROW_STRB_W-1:0] hold_strb_reg;

  // PENDING ROW WRITE
  reg                        pending_valid_reg;
  reg  [         ROW_AW-1:0] pending_row_reg;
  reg  [         WORD_W-1:0] pending_word_reg;

  // FETCH PIPELINE
  reg                        fetch_valid_reg;
  reg  [         ROW_AW-1:0] fetch_idx_reg;
  reg                        answer_valid_reg;
  reg  [         ROW_AW-1:0] answer_idx_reg;
  reg                        answer_bypass_reg;

  // FREE ROWS
  reg  [           ROWS-1:0] free_reg;
  reg  [         ROW_AW-1:0] pick_reg;
  reg                        pick_valid_reg;
  reg                        lockout_reg;

  // MERGE
  wire [`GSL_ROW_STRB_W-1:0] beat_strb_row;
  wire [`GSL_ROW_STRB_W-1:0] merged_strb;
  wire [     `GSL_ROW_W-1:0] merged_data;

  assign beat_strb_row = beat_half ? {beat_strb & beat_lanes, {HALF_BYTES{1'b0}}} :
      {{HALF_BYTES{1'b0}}, beat_strb & beat_lanes};
  assign merged_strb = beat_strb_row | (hold_empty_reg ? {`GSL_ROW_STRB_W{1'b0}} : hold_strb_reg);

  genvar byte_index;
  generate
    for (byte_index = 0; byte_index < `GSL_ROW_STRB_W; byte_index = byte_index + 1) begin : g_merge
      assign merged_data[8*byte_index+:8] =
          beat_strb_row[byte_index] ? beat_data[8*(byte_index%HALF_BYTES)+:8] :
          hold_empty_reg ? 8'd0 : hold_data_reg[8*byte_index+:8];
    end
  endgenerate

  always @(posedge clk) begin
    if (rst) begin
      hold_empty_reg <= 1'b1;
    end else if (piece_end) begin
      hold_empty_reg <= 1'b1;
    end else if (beat_hold) begin
      hold_empty_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (beat_hold) begin
      hold_data_reg <= merged_data;
      hold_strb_reg <= merged_strb;
    end
  end

  // ROW FULL
  // The port strobes arrive late and go on to the calendar in the same cycle,
  // so each meets only a register, the lanes its beat need not write. The rest
  // of the row is reduced when the beat before is taken. A burst starts with
  // an empty hold register, so its first beat never completes a row.
  reg  [     HALF_BYTES-1:0] skip_reg;
  reg                        rest_full_reg;
  reg                        rest_short_reg;
  wire [`GSL_ROW_STRB_W-1:0] step_held;
  wire [     HALF_BYTES-1:0] step_skip;
  wire [     HALF_BYTES-1:0] step_other;
  wire                       step_full;

  assign step_held = beat_hold ? merged_strb :
      hold_empty_reg ? {`GSL_ROW_STRB_W{1'b0}} : hold_strb_reg;
  assign step_skip = step_half ? step_held[HALF_BYTES+:HALF_BYTES] : step_held[0+:HALF_BYTES];
  assign step_other = step_half ? step_held[0+:HALF_BYTES] : step_held[HALF_BYTES+:HALF_BYTES];

  assign step_full = (&step_other) && (&(step_lanes | step_skip));

  always @(posedge clk) begin
    if (rst || piece_end || burst_start) begin
      skip_reg       <= {HALF_BYTES{1'b0}};
      rest_full_reg  <= 1'b0;
      rest_short_reg <= 1'b0;
    end else if (beat_take) begin
      skip_reg       <= step_skip;
      rest_full_reg  <= step_full;
      rest_short_reg <= step_full && short_burst;
    end
  end

  // Each group of lanes is kept as a net of its own. Synthesis sees no input
  // delay, so it would otherwise chain the whole reduction for area.
  localparam GROUP_LANES = 32;
  localparam GROUPS = HALF_BYTES / GROUP_LANES;

  (* keep *) wire [GROUPS-1:0] group_full;

  genvar group;
  generate
    for (group = 0; group < GROUPS; group = group + 1) begin : g_group
      assign group_full[group] = &(beat_strb[GROUP_LANES*group+:GROUP_LANES] |
          skip_reg[GROUP_LANES*group+:GROUP_LANES]);
    end
  endgenerate

  assign row_full  = rest_full_reg && (&group_full);
  assign row_short = rest_short_reg && (&group_full);

  // PORT SHARING
  // A fetch always reads in the cycle after its request, so the pending write
  // waits for a cycle without one. A fetch of the pending row itself is
  // answered from the pending register and the write is dropped.
  wire fetch_hit;
  wire ram_read;
  wire ram_write;

  assign fetch_hit = fetch_valid_reg & pending_valid_reg & (fetch_idx_reg == pending_row_reg);
  assign ram_read  = fetch_valid_reg & ~fetch_hit;
  assign ram_write = pending_valid_reg & ~fetch_valid_reg;

  assign row_ready = pick_valid_reg & ~lockout_reg & (~pending_valid_reg | ~fetch_valid_reg);
  assign row_idx   = pick_reg;

  always @(posedge clk) begin
    if (rst || link_rst) begin
      pending_valid_reg <= 1'b0;
    end else if (row_grant) begin
      pending_valid_reg <= 1'b1;
    end else if (ram_write || fetch_hit) begin
      pending_valid_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (row_capture && row_ready) begin
      pending_word_reg <= {merged_strb, merged_data};
    end
    if (row_grant) begin
      pending_row_reg <= pick_reg;
    end
  end

  // STAGING RAM
  wire [WORD_W-1:0] ram_rdata;

  gsl_ram_sp #(
      .WIDTH(WORD_W),
      .DEPTH(ROWS)
  ) u_rows (
      .clk  (clk),
      .en   (ram_read | ram_write),
      .we   (ram_write),
      .addr (ram_read ? fetch_idx_reg : pending_row_reg),
      .wdata(pending_word_reg),
      .rdata(ram_rdata)
  );

  // FETCH
  always @(posedge clk) begin
    if (rst || link_rst) begin
      fetch_valid_reg   <= 1'b0;
      answer_valid_reg  <= 1'b0;
      answer_bypass_reg <= 1'b0;
    end else begin
      fetch_valid_reg   <= xt_wrow_req;
      answer_valid_reg  <= fetch_valid_reg;
      answer_bypass_reg <= fetch_hit;
    end
  end

  always @(posedge clk) begin
    fetch_idx_reg  <= xt_wrow_idx;
    answer_idx_reg <= fetch_idx_reg;
  end

  assign at_wrow_valid = answer_valid_reg;
  assign {at_wrow_strb, at_wrow_data} = answer_bypass_reg ? pending_word_reg : ram_rdata;

  // ROW ALLOCATION
  // The pick is one cycle behind the free mask, so no row is offered in the
  // cycle after a grant. That also keeps row writes two cycles apart.
  reg [ROW_AW-1:0] lowest_free;
  integer row;

  always @* begin
    lowest_free = {ROW_AW{1'b0}};
    for (row = ROWS - 1; row >= 0; row = row - 1) begin
      if (free_reg[row]) begin
        lowest_free = row[ROW_AW-1:0];
      end
    end
  end

  always @(posedge clk) begin
    if (rst || link_rst) begin
      free_reg       <= {ROWS{1'b1}};
      pick_reg       <= {ROW_AW{1'b0}};
      pick_valid_reg <= 1'b0;
      lockout_reg    <= 1'b0;
    end else begin
      free_reg <= (free_reg & ~({{(ROWS - 1) {1'b0}}, row_grant} << pick_reg))
          | ({{(ROWS - 1) {1'b0}}, answer_valid_reg} << answer_idx_reg);
      pick_reg <= lowest_free;
      pick_valid_reg <= |free_reg;
      lockout_reg <= row_grant;
    end
  end

endmodule
