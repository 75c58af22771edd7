// Register file tiled from one shape of ASAP7 fakeregfile macro.
module gsl_ram_1r1w_macro #(
    parameter WIDTH = 64,
    parameter DEPTH = 1024,
    parameter AW    = 10
) (
    input  wire             clk,
    input  wire             we,
    input  wire [   AW-1:0] waddr,
    input  wire [WIDTH-1:0] wdata,
    input  wire             re,
    input  wire [   AW-1:0] raddr,
    output wire [WIDTH-1:0] rdata
);

  // MACRO SHAPES
  localparam SHAPES = 3;

  function integer shape_depth;
    input integer shape;
    begin
      case (shape)
        0: shape_depth = 32;
        1: shape_depth = 64;
        default: shape_depth = 128;
      endcase
    end
  endfunction

  function integer shape_width;
    input integer shape;
    begin
      case (shape)
        0: shape_width = 46;
        default: shape_width = 64;
      endcase
    end
  endfunction

  // liberty area in thousandths of a square micron
  function integer shape_area;
    input integer shape;
    begin
      case (shape)
        0: shape_area = 82413;
        1: shape_area = 229324;
        default: shape_area = 275188;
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
  wire [MAW-1:0] macro_waddr;
  wire [MAW-1:0] macro_raddr;
  wire [ RW-1:0] write_row;
  wire [ RW-1:0] read_row;

  generate
    if (AW > MAW) begin : g_rows
      assign macro_waddr = waddr[MAW-1:0];
      assign macro_raddr = raddr[MAW-1:0];
      assign write_row   = waddr[AW-1:MAW];
      assign read_row    = raddr[AW-1:MAW];
    end else begin : g_one_row
      assign macro_waddr = {{(MAW - AW) {1'b0}}, waddr};
      assign macro_raddr = {{(MAW - AW) {1'b0}}, raddr};
      assign write_row   = {RW{1'b0}};
      assign read_row    = {RW{1'b0}};
    end
  endgenerate

  reg [RW-1:0] read_row_reg;

  always @(posedge clk) begin
    if (re) begin
      read_row_reg <= read_row;
    end
  end

  // TILES
  wire [COLS*MW-1:0] wide_wdata = {{(COLS * MW - WIDTH) {1'b0}}, wdata};
  wire [COLS*MW-1:0] row_rdata                                          [0:ROWS-1];
  wire [     MW-1:0] full_mask = {MW{1'b1}};

  genvar r, c;
  generate
    for (r = 0; r < ROWS; r = r + 1) begin : g_row
      wire write_select = we && (write_row == r);
      wire read_select = re && (read_row == r);

      for (c = 0; c < COLS; c = c + 1) begin : g_col
        wire [MW-1:0] tile_wdata = wide_wdata[c*MW+:MW];
        wire [MW-1:0] tile_rdata;

        case (SHAPE)
          0: begin : g_32x46
            fakeregfile_32x46 u_ram (
                .rclk     (clk),
                .wclk     (clk),
                .ren_in   (read_select),
                .raddr_in (macro_raddr),
                .rdata_out(tile_rdata),
                .wen_in   (write_select),
                .waddr_in (macro_waddr),
                .wdata_in (tile_wdata),
                .wmask_in (full_mask)
            );
          end
          1: begin : g_64x64
            fakeregfile_64x64 u_ram (
                .rclk     (clk),
                .wclk     (clk),
                .ren_in   (read_select),
                .raddr_in (macro_raddr),
                .rdata_out(tile_rdata),
                .wen_in   (write_select),
                .waddr_in (macro_waddr),
                .wdata_in (tile_wdata),
                .wmask_in (full_mask)
            );
          end
          default:
          begin : g_128x64
            fakeregfile_128x64 u_ram (
                .rclk     (clk),
                .wclk     (clk),
                .ren_in   (read_select),
                .raddr_in (macro_raddr),
                .rdata_out(tile_rdata),
                .wen_in   (write_select),
                .waddr_in (macro_waddr),
                .wdata_in (tile_wdata),
                .wmask_in (full_mask)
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
