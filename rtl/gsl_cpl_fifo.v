// Show-ahead FIFO on a register file, with a two-entry prefetch for one pop a cycle.
module gsl_cpl_fifo #(
    parameter WIDTH = 10,
    parameter DEPTH = 64,
    parameter AW    = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  wire             clk,
    input  wire             rst,
    input  wire             push,
    input  wire [WIDTH-1:0] push_data,
    input  wire             pop,
    output wire             head_valid,
    output wire [WIDTH-1:0] head_data
);

  localparam LAST = DEPTH - 1;
  localparam [AW-1:0] LAST_SLOT = LAST[AW-1:0];

  reg  [   AW-1:0] write_ptr_reg;
  reg  [   AW-1:0] read_ptr_reg;
  reg  [     AW:0] stored_reg;  // entries in the register file
  reg              inflight_reg;  // a register-file read returns this cycle
  reg              first_valid_reg;
  reg  [WIDTH-1:0] first_data_reg;
  reg              second_valid_reg;
  reg  [WIDTH-1:0] second_data_reg;
  wire [WIDTH-1:0] ram_rdata;

  // PREFETCH OCCUPANCY
  wire             kept_first_valid = pop ? second_valid_reg : first_valid_reg;
  wire [WIDTH-1:0] kept_first_data = pop ? second_data_reg : first_data_reg;
  wire             kept_second_valid = pop ? 1'b0 : second_valid_reg;
  wire [      1:0] kept_count = {1'b0, kept_first_valid} + {1'b0, kept_second_valid};
  wire             stored_empty = (stored_reg == 0);

  // A push skips the register file only when nothing older is stored or in flight.
  wire             bypass = push && stored_empty && !inflight_reg && (kept_count != 2'd2);
  wire             ram_write = push && !bypass;
  wire             ram_read = !stored_empty && ((kept_count + {1'b0, inflight_reg}) <= 2'd1);

  wire             arrive_valid = inflight_reg || bypass;
  wire [WIDTH-1:0] arrive_data = inflight_reg ? ram_rdata : push_data;

  // STORAGE
  gsl_ram_1r1w #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_ram (
      .clk  (clk),
      .we   (ram_write),
      .waddr(write_ptr_reg),
      .wdata(push_data),
      .re   (ram_read),
      .raddr(read_ptr_reg),
      .rdata(ram_rdata)
  );

  // POINTERS
  always @(posedge clk) begin
    if (rst) begin
      write_ptr_reg <= {AW{1'b0}};
      read_ptr_reg  <= {AW{1'b0}};
      stored_reg    <= {(AW + 1) {1'b0}};
      inflight_reg  <= 1'b0;
    end else begin
      if (ram_write) begin
        write_ptr_reg <= (write_ptr_reg == LAST_SLOT) ? {AW{1'b0}} : write_ptr_reg + 1'b1;
      end
      if (ram_read) begin
        read_ptr_reg <= (read_ptr_reg == LAST_SLOT) ? {AW{1'b0}} : read_ptr_reg + 1'b1;
      end
      if (ram_write && !ram_read) begin
        stored_reg <= stored_reg + 1'b1;
      end else if (!ram_write && ram_read) begin
        stored_reg <= stored_reg - 1'b1;
      end
      inflight_reg <= ram_read;
    end
  end

  // PREFETCH
  always @(posedge clk) begin
    if (rst) begin
      first_valid_reg  <= 1'b0;
      second_valid_reg <= 1'b0;
    end else begin
      first_valid_reg  <= kept_first_valid || arrive_valid;
      second_valid_reg <= kept_first_valid && (kept_second_valid || arrive_valid);
    end
  end

  always @(posedge clk) begin
    first_data_reg  <= kept_first_valid ? kept_first_data : arrive_data;
    second_data_reg <= kept_second_valid ? second_data_reg : arrive_data;
  end

  assign head_valid = first_valid_reg;
  assign head_data  = first_data_reg;

endmodule
