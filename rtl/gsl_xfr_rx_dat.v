// DAT ingress rows in a one-port RAM, filled and freed in arrival order.
`include "gsl_defs.vh"
module gsl_xfr_rx_dat #(
    parameter DEPTH = 256,
    parameter CW = $clog2(DEPTH + 1)
) (
    input  wire                       clk,
    input  wire                       rst,
    input  wire                       link_rst,
    // ROWS FROM THE PARSER
    // A pushed row is held at row_data and row_strb until the port writes it.
    input  wire                       row_push,
    input  wire [     `GSL_ROW_W-1:0] row_data,
    input  wire [`GSL_ROW_STRB_W-1:0] row_strb,
    output wire [                7:0] row_index,
    output wire                       row_full,
    // READS
    input  wire                       ex_dat_req,
    // The layout size decodes only the low row bits.
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [                7:0] ex_dat_row,
    /* verilator lint_on UNUSEDSIGNAL */
    output wire                       xr_dat_valid,
    output wire [     `GSL_ROW_W-1:0] xr_dat_data,
    output wire [`GSL_ROW_STRB_W-1:0] xr_dat_strb,
    // FREES
    input  wire [                1:0] issued,
    input  wire                       ex_dat_free,
    output wire                       free_credit,
    output wire [             CW-1:0] count
);

  localparam AW = $clog2(DEPTH);
  localparam RAM_W = `GSL_ROW_W + `GSL_ROW_STRB_W;

  reg [AW-1:0] write_ptr_reg;
  reg [AW-1:0] free_ptr_reg;
  reg [CW-1:0] count_reg;
  reg [CW-1:0] issued_reg;  // rows handed to gsl_rx_exec and not yet freed
  reg [CW-1:0] stale_reg;  // rows from before the last link reset

  // PENDING ROW WRITE
  reg pend_valid_reg;
  reg [AW-1:0] pend_index_reg;

  // DEFERRED READ
  reg defer_valid_reg;
  reg [AW-1:0] defer_row_reg;
  reg read_done_reg;

  // PORT ARBITER
  // A deferred read goes first, then a pending row write, then a new read. A new
  // read that finds the port taken waits one cycle, so data returns one or two
  // cycles after the request.
  wire use_defer = defer_valid_reg;
  wire use_write = !defer_valid_reg && pend_valid_reg;
  wire use_read = !defer_valid_reg && !pend_valid_reg && ex_dat_req;
  wire [     AW-1:0] ram_addr = use_defer ? defer_row_reg :
                               use_write ? pend_index_reg : ex_dat_row[AW-1:0];
  wire [RAM_W-1:0] ram_rdata;

  gsl_ram_sp #(
      .WIDTH(RAM_W),
      .DEPTH(DEPTH)
  ) u_ram (
      .clk  (clk),
      .en   (use_defer || use_write || use_read),
      .we   (use_write),
      .addr (ram_addr),
      .wdata({row_strb, row_data}),
      .rdata(ram_rdata)
  );

  always @(posedge clk) begin
    if (rst) begin
      pend_valid_reg  <= 1'b0;
      defer_valid_reg <= 1'b0;
      read_done_reg   <= 1'b0;
    end else begin
      if (row_push) begin
        pend_valid_reg <= 1'b1;
      end else if (use_write) begin
        pend_valid_reg <= 1'b0;
      end
      defer_valid_reg <= ex_dat_req && (defer_valid_reg || pend_valid_reg);
      read_done_reg   <= use_defer || use_read;
    end
  end

  always @(posedge clk) begin
    if (row_push) begin
      pend_index_reg <= write_ptr_reg;
    end
    if (ex_dat_req) begin
      defer_row_reg <= ex_dat_row[AW-1:0];
    end
  end

  assign xr_dat_valid = read_done_reg;
  assign xr_dat_data  = ram_rdata[`GSL_ROW_W-1:0];
  assign xr_dat_strb  = ram_rdata[RAM_W-1:`GSL_ROW_W];

  // ROW ACCOUNTING
  // At a link reset only the rows of requests already issued stay, and the next
  // row is allocated right after them. Their frees return no credit.
  wire [CW-1:0] push_one = {{CW - 1{1'b0}}, row_push};
  wire [CW-1:0] free_one = {{CW - 1{1'b0}}, ex_dat_free};
  wire [CW-1:0] issued_next = issued_reg + {{CW - 2{1'b0}}, issued} - free_one;
  wire [AW-1:0] free_ptr_next = free_ptr_reg + {{AW - 1{1'b0}}, ex_dat_free};

  always @(posedge clk) begin
    if (rst) begin
      write_ptr_reg <= {AW{1'b0}};
      free_ptr_reg <= {AW{1'b0}};
      count_reg <= {CW{1'b0}};
      issued_reg <= {CW{1'b0}};
      stale_reg <= {CW{1'b0}};
    end else if (link_rst) begin
      write_ptr_reg <= free_ptr_next + issued_next[AW-1:0];
      free_ptr_reg <= free_ptr_next;
      count_reg <= issued_next;
      issued_reg <= issued_next;
      stale_reg <= issued_next;
    end else begin
      write_ptr_reg <= write_ptr_reg + {{AW - 1{1'b0}}, row_push};
      free_ptr_reg <= free_ptr_next;
      count_reg <= count_reg + push_one - free_one;
      issued_reg <= issued_next;
      if (ex_dat_free && stale_reg != {CW{1'b0}}) begin
        stale_reg <= stale_reg - free_one;
      end
    end
  end

  generate
    if (AW < 8) begin : g_narrow
      assign row_index = {{8 - AW{1'b0}}, write_ptr_reg};
    end else begin : g_full
      assign row_index = write_ptr_reg;
    end
  endgenerate
  assign row_full = (count_reg == DEPTH[CW-1:0]);
  assign free_credit = ex_dat_free && (stale_reg == {CW{1'b0}});
  assign count = count_reg;

endmodule
