// CRC-32 of flit bytes 0 to 251 as zlib computes it, one 1024-bit beat per step.
`include "gsl_defs.vh"
module gsl_crc32 (
    input  wire                   clk,
    input  wire                   first,
    input  wire                   second,
    input  wire [`GSL_DATA_W-1:0] data,
    output wire [           31:0] crc
);

  localparam BEAT_W = `GSL_DATA_W;
  localparam TAIL_W = `GSL_BODY_W - `GSL_DATA_W;
  localparam [31:0] POLY = 32'hEDB88320;

  function [31:0] step;
    input [31:0] state;
    begin
      step = {1'b0, state[31:1]} ^ (state[0] ? POLY : 32'd0);
    end
  endfunction

  // Data bits that reach one CRC bit. A 1 entering the register at beat
  // position p is shifted through the remaining BEAT_W - p steps.
  function [BEAT_W-1:0] tap_mask;
    input [4:0] crc_bit;
    integer position;
    reg [31:0] column;
    begin
      column   = 32'd1;
      tap_mask = {BEAT_W{1'b0}};
      for (position = BEAT_W - 1; position >= 0; position = position - 1) begin
        column = step(column);
        tap_mask[position] = column[crc_bit];
      end
    end
  endfunction

  // State bits of the first beat that reach one CRC bit over the tail steps
  function [31:0] advance_mask;
    input [4:0] crc_bit;
    integer state_bit;
    integer count;
    reg [31:0] column;
    begin
      advance_mask = 32'd0;
      for (state_bit = 0; state_bit < 32; state_bit = state_bit + 1) begin
        column = 32'd1 << state_bit;
        for (count = 0; count < TAIL_W; count = count + 1) begin
          column = step(column);
        end
        advance_mask[state_bit] = column[crc_bit];
      end
    end
  endfunction

  // Initial value shifted through the whole body, then the final inversion
  function [31:0] crc_offset;
    input integer length;
    integer count;
    reg [31:0] state;
    begin
      state = 32'hFFFFFFFF;
      for (count = 0; count < length; count = count + 1) begin
        state = step(state);
      end
      crc_offset = ~state;
    end
  endfunction

  localparam [31:0] OFFSET = crc_offset(`GSL_BODY_W);

  // SHARED BEAT SUM
  // The tail (bytes 128 to 251) comes in bits 1023:32 with zeros below them.
  // Leading zeros leave a zero state unchanged, so the tail then takes exactly
  // TAIL_W steps.
  wire [31:0] beat_sum;
  wire [31:0] first_advanced;
  reg  [31:0] first_reg;
  reg  [31:0] crc_reg;

  genvar crc_bit;
  generate
    for (crc_bit = 0; crc_bit < 32; crc_bit = crc_bit + 1) begin : g_bit
      localparam [4:0] BIT = crc_bit;
      localparam [BEAT_W-1:0] MASK = tap_mask(BIT);
      localparam [31:0] ADVANCE = advance_mask(BIT);
      assign beat_sum[crc_bit] = ^(data & MASK);
      assign first_advanced[crc_bit] = ^(first_reg & ADVANCE);
    end
  endgenerate

  // FIRST BEAT, THEN TAIL
  always @(posedge clk) begin
    if (first) begin
      first_reg <= beat_sum;
    end
    if (second) begin
      crc_reg <= OFFSET ^ first_advanced ^ beat_sum;
    end
  end

  assign crc = crc_reg;

endmodule
