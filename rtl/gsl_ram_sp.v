// One-port RAM with no write mask, read data one cycle after the access.
module gsl_ram_sp #(
    parameter WIDTH = 64,
    parameter DEPTH = 64,
    parameter AW    = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  wire             clk,
    input  wire             en,
    input  wire             we,
    input  wire [   AW-1:0] addr,
    input  wire [WIDTH-1:0] wdata,
    output wire [WIDTH-1:0] rdata
);

  // Arrays above 4,096 bits go to PDK macros in synthesis, smaller ones stay in flops.
`ifdef GSL_RAM_MACROS
  localparam USE_MACRO = (WIDTH * DEPTH > 4096);
`else
  localparam USE_MACRO = 0;
`endif

  generate
    if (USE_MACRO) begin : g_macro
`ifdef GSL_RAM_MACROS
      gsl_ram_sp_macro #(
          .WIDTH(WIDTH),
          .DEPTH(DEPTH),
          .AW   (AW)
      ) u_macro (
          .clk  (clk),
          .en   (en),
          .we   (we),
          .addr (addr),
          .wdata(wdata),
          .rdata(rdata)
      );
`endif
    end else begin : g_flops
      // BEHAVIOURAL MODEL
      reg [WIDTH-1:0] mem[0:DEPTH-1];
      reg [WIDTH-1:0] rdata_reg;

      always @(posedge clk) begin
        if (en) begin
          if (we) begin
            mem[addr] <= wdata;
          end else begin
            rdata_reg <= mem[addr];
          end
        end
      end

      assign rdata = rdata_reg;
    end
  endgenerate

endmodule
