// Data row of a message that ends in the flit, aligned from the stream and held until written.
`include "gsl_defs.vh"
module gsl_xfr_rx_row #(
    parameter LANE_W = `GSL_UNIT_W  // bits of every unit carried here
) (
    input  wire                             clk,
    input  wire                             msg_en,
    input  wire [    `GSL_UNITS*LANE_W-1:0] flit,
    input  wire                             full,
    input  wire [                      4:0] rem,
    // ENDS OF THE MESSAGE
    output wire [             4*LANE_W-1:0] enables,
    output wire [             3*LANE_W-1:0] last_units,
    // HELD ROWS
    input  wire                             long_load,
    input  wire                             long_be,
    input  wire                             short_sel,
    input  wire [             2*LANE_W-1:0] short_row,
    input  wire                             rep_sel,
    input  wire [               LANE_W-1:0] rep_data,
    output wire [`GSL_ROW_UNITS*LANE_W-1:0] row_data,
    output wire [             4*LANE_W-1:0] long_strb,
    output wire [`GSL_ROW_UNITS*LANE_W-1:0] rbuf_data
);

  localparam TAIL = 36;  // longest message less its two header units

  function automatic [36*LANE_W-1:0] pick_row;
    input [67*LANE_W-1:0] source;
    input [4:0] at;
    integer                 b;
    reg     [67*LANE_W-1:0] level;
    begin
      level = source;
      for (b = 4; b >= 0; b = b - 1) begin
        if (at[b]) level = level >> ((1 << b) * LANE_W);
      end
      pick_row = level[36*LANE_W-1:0];
    end
  endfunction

  // STREAM TAIL
  reg [TAIL*LANE_W-1:0] tail_reg;
  wire [(TAIL+31)*LANE_W-1:0] stream = {flit, tail_reg};
  wire [     TAIL*LANE_W-1:0] tail_next =
      full ? stream[31*LANE_W+:TAIL*LANE_W] : stream[30*LANE_W+:TAIL*LANE_W];

  always @(posedge clk) begin
    if (msg_en) begin
      tail_reg <= tail_next;
    end
  end

  // ROW ALIGNMENT
  // A long message ends in its 32 data units, with the byte enables of a long
  // write just ahead of them, so its units are counted back from its last one.
  // Unit 4 of the select is the first data unit and unit 35 the last.
  wire [36*LANE_W-1:0] row_units = pick_row(stream, rem);

  assign enables = row_units[4*LANE_W-1:0];
  assign last_units = row_units[33*LANE_W+:3*LANE_W];

  // HELD ROWS
  // The short-row strobes differ by lane, so they are chosen outside.
  reg [`GSL_ROW_UNITS*LANE_W-1:0] long_row_reg;
  reg [             4*LANE_W-1:0] long_strb_reg;

  always @(posedge clk) begin
    if (long_load) begin
      long_row_reg  <= row_units[36*LANE_W-1:4*LANE_W];
      long_strb_reg <= long_be ? enables : {4 * LANE_W{1'b1}};
    end
  end

  assign row_data  = short_sel ? {{30 * LANE_W{1'b0}}, short_row} : long_row_reg;
  assign long_strb = long_strb_reg;
  assign rbuf_data = rep_sel ? {32{rep_data}} : long_row_reg;

endmodule
