// Small show-ahead queue in flops.
module gsl_cpl_regq #(
    parameter WIDTH = 8,
    parameter DEPTH = 4,
    parameter AW    = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  wire             clk,
    input  wire             rst,
    input  wire             push,
    input  wire [WIDTH-1:0] push_data,
    input  wire             pop,
    output wire             head_valid,
    output wire [WIDTH-1:0] head_data,
    output wire [     AW:0] count
);

  reg [DEPTH*WIDTH-1:0] slots_reg;
  reg [         AW-1:0] write_ptr_reg;
  reg [         AW-1:0] read_ptr_reg;
  reg [           AW:0] count_reg;

  always @(posedge clk) begin
    if (rst) begin
      write_ptr_reg <= {AW{1'b0}};
      read_ptr_reg  <= {AW{1'b0}};
      count_reg     <= {(AW + 1) {1'b0}};
    end else begin
      if (push) begin
        write_ptr_reg <= write_ptr_reg + 1'b1;
      end
      if (pop) begin
        read_ptr_reg <= read_ptr_reg + 1'b1;
      end
      if (push && !pop) begin
        count_reg <= count_reg + 1'b1;
      end else if (!push && pop) begin
        count_reg <= count_reg - 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (push) begin
      slots_reg[write_ptr_reg*WIDTH+:WIDTH] <= push_data;
    end
  end

  assign head_valid = (count_reg != 0);
  assign head_data  = slots_reg[read_ptr_reg*WIDTH+:WIDTH];
  assign count      = count_reg;

endmodule
