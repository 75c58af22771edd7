// RAM wrappers built from the macro models, several shapes at once.
`define GSL_RAM_MACROS
module tb_ram (
    input  wire          clk,
    // ONE-PORT ARRAYS
    input  wire [   3:0] sp_en,
    input  wire [   3:0] sp_we,
    input  wire [  39:0] sp_addr,
    input  wire [2303:0] sp_wdata,
    output wire [2015:0] sp0_rdata,
    output wire [  11:0] sp1_rdata,
    output wire [2303:0] sp2_rdata,
    output wire [2047:0] sp3_rdata,
    // REGISTER FILES
    input  wire [   6:0] rf_we,
    input  wire [  69:0] rf_waddr,
    input  wire [1023:0] rf_wdata,
    input  wire [   6:0] rf_re,
    input  wire [  69:0] rf_raddr,
    output wire [  11:0] rf0_rdata,
    output wire [1023:0] rf1_rdata,
    output wire [  19:0] rf2_rdata,
    output wire [  28:0] rf3_rdata,
    output wire [  39:0] rf4_rdata,
    output wire [   6:0] rf5_rdata,
    output wire [  31:0] rf6_rdata
);

  // ONE-PORT ARRAYS
  gsl_ram_sp #(
      .WIDTH(2016),
      .DEPTH(256)
  ) u_sp0 (
      .clk  (clk),
      .en   (sp_en[0]),
      .we   (sp_we[0]),
      .addr (sp_addr[7:0]),
      .wdata(sp_wdata[2015:0]),
      .rdata(sp0_rdata)
  );

  gsl_ram_sp #(
      .WIDTH(12),
      .DEPTH(1024)
  ) u_sp1 (
      .clk  (clk),
      .en   (sp_en[1]),
      .we   (sp_we[1]),
      .addr (sp_addr[19:10]),
      .wdata(sp_wdata[11:0]),
      .rdata(sp1_rdata)
  );

  gsl_ram_sp #(
      .WIDTH(2304),
      .DEPTH(16)
  ) u_sp2 (
      .clk  (clk),
      .en   (sp_en[2]),
      .we   (sp_we[2]),
      .addr (sp_addr[23:20]),
      .wdata(sp_wdata),
      .rdata(sp2_rdata)
  );

  gsl_ram_sp #(
      .WIDTH(2048),
      .DEPTH(512)
  ) u_sp3 (
      .clk  (clk),
      .en   (sp_en[3]),
      .we   (sp_we[3]),
      .addr (sp_addr[38:30]),
      .wdata(sp_wdata[2047:0]),
      .rdata(sp3_rdata)
  );

  // REGISTER FILES
  gsl_ram_1r1w #(
      .WIDTH(12),
      .DEPTH(1024)
  ) u_rf0 (
      .clk  (clk),
      .we   (rf_we[0]),
      .waddr(rf_waddr[9:0]),
      .wdata(rf_wdata[11:0]),
      .re   (rf_re[0]),
      .raddr(rf_raddr[9:0]),
      .rdata(rf0_rdata)
  );

  gsl_ram_1r1w #(
      .WIDTH(1024),
      .DEPTH(64)
  ) u_rf1 (
      .clk  (clk),
      .we   (rf_we[1]),
      .waddr(rf_waddr[15:10]),
      .wdata(rf_wdata),
      .re   (rf_re[1]),
      .raddr(rf_raddr[15:10]),
      .rdata(rf1_rdata)
  );

  gsl_ram_1r1w #(
      .WIDTH(20),
      .DEPTH(256)
  ) u_rf2 (
      .clk  (clk),
      .we   (rf_we[2]),
      .waddr(rf_waddr[27:20]),
      .wdata(rf_wdata[19:0]),
      .re   (rf_re[2]),
      .raddr(rf_raddr[27:20]),
      .rdata(rf2_rdata)
  );

  gsl_ram_1r1w #(
      .WIDTH(29),
      .DEPTH(576)
  ) u_rf3 (
      .clk  (clk),
      .we   (rf_we[3]),
      .waddr(rf_waddr[39:30]),
      .wdata(rf_wdata[28:0]),
      .re   (rf_re[3]),
      .raddr(rf_raddr[39:30]),
      .rdata(rf3_rdata)
  );

  gsl_ram_1r1w #(
      .WIDTH(40),
      .DEPTH(32)
  ) u_rf4 (
      .clk  (clk),
      .we   (rf_we[4]),
      .waddr(rf_waddr[44:40]),
      .wdata(rf_wdata[39:0]),
      .re   (rf_re[4]),
      .raddr(rf_raddr[44:40]),
      .rdata(rf4_rdata)
  );

  gsl_ram_1r1w #(
      .WIDTH(7),
      .DEPTH(128)
  ) u_rf5 (
      .clk  (clk),
      .we   (rf_we[5]),
      .waddr(rf_waddr[56:50]),
      .wdata(rf_wdata[6:0]),
      .re   (rf_re[5]),
      .raddr(rf_raddr[56:50]),
      .rdata(rf5_rdata)
  );

  gsl_ram_1r1w #(
      .WIDTH(32),
      .DEPTH(64)
  ) u_rf6 (
      .clk  (clk),
      .we   (rf_we[6]),
      .waddr(rf_waddr[65:60]),
      .wdata(rf_wdata[31:0]),
      .re   (rf_re[6]),
      .raddr(rf_raddr[65:60]),
      .rdata(rf6_rdata)
  );

endmodule
