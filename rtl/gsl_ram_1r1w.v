// Register file with one write port and one read port, read data one cycle later.
module gsl_ram_1r1w #(
    parameter WIDTH = 64,
    parameter DEPTH = 64,
    parameter AW    = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  wire             clk,
    input  wire             we,
    input  wire [   AW-1:0] waddr,
    input  wire [WIDTH-1:0] wdata,
    input  wire             re,
    input  wire [   AW-1:0] raddr,
    output wire [WIDTH-1:0] rdata
);

  // Arrays above 512 bits go to PDK macros in synthesis, smaller ones stay in
  // flops. In flops an array maps to about five cells per bit, and a macro is
  // one cell. From 512 to about 1,100 bits the macro with its halo takes more
  // area than the flops, which we accept to keep units small enough to place.
`ifdef GSL_RAM_MACROS
  localparam USE_MACRO = (WIDTH * DEPTH > 512);
`else
  localparam USE_MACRO = 0;
`endif

  generate
    if (USE_MACRO) begin : g_macro
`ifdef GSL_RAM_MACROS
      gsl_ram_1r1w_macro #(
          .WIDTH(WIDTH),
          .DEPTH(DEPTH),
          .AW   (AW)
      ) u_macro (
          .clk  (clk),
          .we   (we),
          .waddr(waddr),
          .wdata(wdata),
          .re   (re),
          .raddr(raddr),
          .rdata(rdata)
      );
`endif
    end else begin : g_flops
      // BEHAVIOURAL MODEL
      reg [WIDTH-1:0] mem[0:DEPTH-1];
      reg [WIDTH-1:0] rdata_reg;

      always @(posedge clk) begin
        if (we) begin
          mem[waddr] <= wdata;
        end
      end

      // A read of the address written in the same cycle returns the old contents.
      always @(posedge clk) begin
        if (re) begin
          rdata_reg <= mem[raddr];
        end
      end

      assign rdata = rdata_reg;
    end
  endgenerate

endmodule
