// CRC-32 of flit bytes 0 to 251 as zlib computes it, in two pipeline stages.
`include "gsl_defs.vh"
module gsl_crc32 #(
    parameter PARTS = 4
) (
    input  wire                   clk,
    input  wire                   load,
    input  wire [`GSL_BODY_W-1:0] data,
    output wire [           31:0] crc
);

  localparam PART_W = `GSL_BODY_W / PARTS;
  localparam [31:0] POLY = 32'hEDB88320;

  // Data bits that reach one CRC bit. A 1 entering the register at
  // position p is shifted through the remaining GSL_BODY_W - p steps.
  function [`GSL_BODY_W-1:0] tap_mask;
    input [4:0] crc_bit;
    integer position;
    reg [31:0] column;
    begin
      column   = 32'd1;
      tap_mask = {`GSL_BODY_W{1'b0}};
      for (position = `GSL_BODY_W - 1; position >= 0; position = position - 1) begin
        column = {1'b0, column[31:1]} ^ (column[0] ? POLY : 32'd0);
        tap_mask[position] = column[crc_bit];
      end
    end
  endfunction

  // Initial value shifted through the whole block, then the final inversion
  function [31:0] crc_offset;
    input integer length;
    integer step;
    reg [31:0] state;
    begin
      state = 32'hFFFFFFFF;
      for (step = 0; step < length; step = step + 1) begin
        state = {1'b0, state[31:1]} ^ (state[0] ? POLY : 32'd0);
      end
      crc_offset = ~state;
    end
  endfunction

  localparam [31:0] OFFSET = crc_offset(`GSL_BODY_W);

  // STAGE 1: PARTIAL SUMS
  wire [32*PARTS-1:0] partial_next;
  reg  [32*PARTS-1:0] partial_reg;

  genvar crc_bit;
  genvar part;
  generate
    for (crc_bit = 0; crc_bit < 32; crc_bit = crc_bit + 1) begin : g_bit
      localparam [4:0] BIT = crc_bit;
      localparam [`GSL_BODY_W-1:0] MASK = tap_mask(BIT);
      for (part = 0; part < PARTS; part = part + 1) begin : g_part
        wire [PART_W-1:0] taps = data[PART_W*part+:PART_W] & MASK[PART_W*part+:PART_W];
        assign partial_next[32*part+crc_bit] = ^taps;
      end
    end
  endgenerate

  always @(posedge clk) begin
    if (load) begin
      partial_reg <= partial_next;
    end
  end

  // STAGE 2: COMBINE
  reg [31:0] crc_sum;
  integer    index;

  always @(*) begin
    crc_sum = OFFSET;
    for (index = 0; index < PARTS; index = index + 1) begin
      crc_sum = crc_sum ^ partial_reg[32*index+:32];
    end
  end

  assign crc = crc_sum;

endmodule
