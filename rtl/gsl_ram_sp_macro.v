// One-port RAM tiled from one shape of ASAP7 fakeram7 macro.
module gsl_ram_sp_macro #(
    parameter WIDTH = 2048,
    parameter DEPTH = 256,
    parameter AW    = 8
) (
    input  wire             clk,
    input  wire             en,
    input  wire             we,
    input  wire [   AW-1:0] addr,
    input  wire [WIDTH-1:0] wdata,
    output wire [WIDTH-1:0] rdata
);

  // MACRO SHAPES
  localparam SHAPES = 9;

  function integer shape_depth;
    input integer shape;
    begin
      case (shape)
        0, 1, 2, 3: shape_depth = 64;
        4: shape_depth = 128;
        5, 6, 7: shape_depth = 256;
        default: shape_depth = 2048;
      endcase
    end
  endfunction

  function integer shape_width;
    input integer shape;
    begin
      case (shape)
        0: shape_width = 21;
        1: shape_width = 25;
        2: shape_width = 28;
        3: shape_width = 256;
        4: shape_width = 64;
        5: shape_width = 32;
        6: shape_width = 34;
        7: shape_width = 256;
        default: shape_width = 39;
      endcase
    end
  endfunction

  // liberty area in thousandths of a square micron
  function integer shape_area;
    input integer shape;
    begin
      case (shape)
        0: shape_area = 56435;
        1: shape_area = 67185;
        2: shape_area = 75247;
        3: shape_area = 1517411;
        4: shape_area = 343985;
        5: shape_area = 343985;
        6: shape_area = 365484;
        7: shape_area = 2751883;
        default: shape_area = 3353857;
      endcase
    end
  endfunction

  // Every macro is charged 500 square microns more for its halo and pin access,
  // which keeps wide arrays from being built of hundreds of small macros.
  function integer tiled_area;
    input integer shape;
    begin
      tiled_area = ((WIDTH + shape_width(shape) - 1) / shape_width(shape)) *
          ((DEPTH + shape_depth(shape) - 1) / shape_depth(shape)) * (shape_area(shape) + 500000);
    end
  endfunction

  function integer best_shape;
    input integer unused;
    integer shape;
    begin
      best_shape = 0;
      for (shape = 1; shape < SHAPES; shape = shape + 1) begin
        if (tiled_area(shape) < tiled_area(best_shape)) begin
          best_shape = shape;
        end
      end
    end
  endfunction

  localparam SHAPE = best_shape(0);
  localparam MW = shape_width(SHAPE);
  localparam MD = shape_depth(SHAPE);
  localparam MAW = $clog2(MD);
  localparam COLS = (WIDTH + MW - 1) / MW;
  localparam ROWS = (DEPTH + MD - 1) / MD;
  localparam RW = (ROWS > 1) ? $clog2(ROWS) : 1;

  // ADDRESS SPLIT
  wire [MAW-1:0] macro_addr;
  wire [ RW-1:0] row;

  generate
    if (AW > MAW) begin : g_rows
      assign macro_addr = addr[MAW-1:0];
      assign row = addr[AW-1:MAW];
    end else begin : g_one_row
      assign macro_addr = {{(MAW - AW) {1'b0}}, addr};
      assign row = {RW{1'b0}};
    end
  endgenerate

  // Read data is taken from the row of the last read; a write leaves the choice alone.
  reg [RW-1:0] read_row_reg;

  always @(posedge clk) begin
    if (en && !we) begin
      read_row_reg <= row;
    end
  end

  // TILES
  wire [COLS*MW-1:0] wide_wdata = {{(COLS * MW - WIDTH) {1'b0}}, wdata};
  wire [COLS*MW-1:0] row_rdata[0:ROWS-1];

  genvar r, c;
  generate
    for (r = 0; r < ROWS; r = r + 1) begin : g_row
      wire select = en && (row == r);

      for (c = 0; c < COLS; c = c + 1) begin : g_col
        wire [MW-1:0] tile_wdata = wide_wdata[c*MW+:MW];
        wire [MW-1:0] tile_rdata;

        case (SHAPE)
          0: begin : g_64x21
            fakeram7_64x21 u_ram (
                .clk    (clk),
                .ce_in  (select),
                .we_in  (we),
                .addr_in(macro_addr),
                .wd_in  (tile_wdata),
                .rd_out (tile_rdata)
            );
          end
          1: begin : g_64x25
            fakeram7_64x25 u_ram (
                .clk    (clk),
                .ce_in  (select),
                .we_in  (we),
                .addr_in(macro_addr),
                .wd_in  (tile_wdata),
                .rd_out (tile_rdata)
            );
          end
          2: begin : g_64x28
            fakeram7_64x28 u_ram (
                .clk    (clk),
                .ce_in  (select),
                .we_in  (we),
                .addr_in(macro_addr),
                .wd_in  (tile_wdata),
                .rd_out (tile_rdata)
            );
          end
          3: begin : g_64x256
            fakeram7_64x256 u_ram (
                .clk    (clk),
                .ce_in  (select),
                .we_in  (we),
                .addr_in(macro_addr),
                .wd_in  (tile_wdata),
                .rd_out (tile_rdata)
            );
          end
          4: begin : g_128x64
            fakeram7_128x64 u_ram (
                .clk    (clk),
                .ce_in  (select),
                .we_in  (we),
                .addr_in(macro_addr),
                .wd_in  (tile_wdata),
                .rd_out (tile_rdata)
            );
          end
          5: begin : g_256x32
            fakeram7_256x32 u_ram (
                .clk    (clk),
                .ce_in  (select),
                .we_in  (we),
                .addr_in(macro_addr),
                .wd_in  (tile_wdata),
                .rd_out (tile_rdata)
            );
          end
          6: begin : g_256x34
            fakeram7_256x34 u_ram (
                .clk    (clk),
                .ce_in  (select),
                .we_in  (we),
                .addr_in(macro_addr),
                .wd_in  (tile_wdata),
                .rd_out (tile_rdata)
            );
          end
          7: begin : g_256x256
            fakeram7_256x256 u_ram (
                .clk    (clk),
                .ce_in  (select),
                .we_in  (we),
                .addr_in(macro_addr),
                .wd_in  (tile_wdata),
                .rd_out (tile_rdata)
            );
          end
          default:
          begin : g_2048x39
            fakeram7_2048x39 u_ram (
                .clk    (clk),
                .ce_in  (select),
                .we_in  (we),
                .addr_in(macro_addr),
                .wd_in  (tile_wdata),
                .rd_out (tile_rdata)
            );
          end
        endcase

        assign row_rdata[r][c*MW+:MW] = tile_rdata;
      end
    end
  endgenerate

  // READ MUX
  wire [COLS*MW-1:0] wide_rdata = row_rdata[read_row_reg];

  assign rdata = wide_rdata[WIDTH-1:0];

endmodule
