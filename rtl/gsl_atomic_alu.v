// Atomic arithmetic, four register stages from the old value to the new value.
`include "gsl_defs.vh"
module gsl_atomic_alu #(
    parameter EW = 5
) (
    input  wire          clk,
    input  wire          rst,
    // OLD VALUE AND OPERAND
    input  wire          in_valid,
    input  wire [EW-1:0] in_entry,
    input  wire [   1:0] in_kind,
    input  wire [   2:0] in_op,
    input  wire          in_size64,
    input  wire          in_endian,
    input  wire          in_upper,    // 32-bit value in the upper half of the word
    input  wire [  63:0] in_word,     // aligned 8-byte word of memory
    input  wire [ 127:0] in_operand,
    // NEW VALUE
    output wire          out_valid,
    output wire [EW-1:0] out_entry,
    output wire [  63:0] out_old,     // CPL_A data unit
    output wire [  63:0] out_new,     // W data, a 32-bit value in both halves
    output wire          out_write    // clear for a compare that did not match
);

  function [63:0] byte_swap;
    input [63:0] value;
    input size64;
    integer i;
    begin
      byte_swap = 64'd0;
      if (size64) begin
        for (i = 0; i < 8; i = i + 1) begin
          byte_swap[8*i+:8] = value[8*(7-i)+:8];
        end
      end else begin
        for (i = 0; i < 4; i = i + 1) begin
          byte_swap[8*i+:8] = value[8*(3-i)+:8];
        end
      end
    end
  endfunction

  // STAGE ONE, ALIGN AND EXTEND
  wire [  63:0] old_mem = in_size64 ? in_word : {32'd0, in_upper ? in_word[63:32] : in_word[31:0]};
  wire [  63:0] arg_mem = in_size64 ? in_operand[63:0] : {32'd0, in_operand[31:0]};
  wire [  63:0] swap_mem = in_size64 ? in_operand[127:64] : {32'd0, in_operand[63:32]};
  wire          arith = (in_kind == `GSL_AK_STORE) || (in_kind == `GSL_AK_LOAD);
  wire          big = arith && in_endian;
  wire [  63:0] old_val = big ? byte_swap(old_mem, in_size64) : old_mem;
  wire [  63:0] arg_val = big ? byte_swap(arg_mem, in_size64) : arg_mem;
  wire          signed_op = (in_op == `GSL_AOP_SMAX) || (in_op == `GSL_AOP_SMIN);
  wire          old_sign = signed_op && (in_size64 ? old_val[63] : old_val[31]);
  wire          arg_sign = signed_op && (in_size64 ? arg_val[63] : arg_val[31]);

  reg           s1_valid_reg;
  reg  [EW-1:0] s1_entry_reg;
  reg  [   1:0] s1_kind_reg;
  reg  [   2:0] s1_op_reg;
  reg           s1_size64_reg;
  reg           s1_big_reg;
  reg  [  64:0] s1_a_reg;
  reg  [  64:0] s1_b_reg;
  reg  [  63:0] s1_swap_reg;
  reg  [  63:0] s1_old_reg;

  always @(posedge clk) begin
    if (rst) begin
      s1_valid_reg <= 1'b0;
    end else begin
      s1_valid_reg <= in_valid;
    end
  end

  always @(posedge clk) begin
    s1_entry_reg  <= in_entry;
    s1_kind_reg   <= in_kind;
    s1_op_reg     <= in_op;
    s1_size64_reg <= in_size64;
    s1_big_reg    <= big;
    s1_a_reg      <= {old_sign, in_size64 ? old_val[63:32] : {32{old_sign}}, old_val[31:0]};
    s1_b_reg      <= {arg_sign, in_size64 ? arg_val[63:32] : {32{arg_sign}}, arg_val[31:0]};
    s1_swap_reg   <= swap_mem;
    s1_old_reg    <= old_mem;
  end

  // STAGE TWO, LOW HALF
  wire [  32:0] sum_low = {1'b0, s1_a_reg[31:0]} + {1'b0, s1_b_reg[31:0]};
  // verilator lint_off UNUSEDSIGNAL
  wire [  32:0] diff_low = {1'b0, s1_a_reg[31:0]} - {1'b0, s1_b_reg[31:0]};
  // verilator lint_on UNUSEDSIGNAL

  reg           s2_valid_reg;
  reg  [EW-1:0] s2_entry_reg;
  reg  [   1:0] s2_kind_reg;
  reg  [   2:0] s2_op_reg;
  reg           s2_size64_reg;
  reg           s2_big_reg;
  reg  [  64:0] s2_a_reg;
  reg  [  64:0] s2_b_reg;
  reg  [  63:0] s2_swap_reg;
  reg  [  63:0] s2_old_reg;
  reg  [  32:0] s2_sum_low_reg;
  reg           s2_borrow_reg;
  reg           s2_eq_low_reg;
  reg           s2_eq_high_reg;

  always @(posedge clk) begin
    if (rst) begin
      s2_valid_reg <= 1'b0;
    end else begin
      s2_valid_reg <= s1_valid_reg;
    end
  end

  always @(posedge clk) begin
    s2_entry_reg   <= s1_entry_reg;
    s2_kind_reg    <= s1_kind_reg;
    s2_op_reg      <= s1_op_reg;
    s2_size64_reg  <= s1_size64_reg;
    s2_big_reg     <= s1_big_reg;
    s2_a_reg       <= s1_a_reg;
    s2_b_reg       <= s1_b_reg;
    s2_swap_reg    <= s1_swap_reg;
    s2_old_reg     <= s1_old_reg;
    s2_sum_low_reg <= sum_low;
    s2_borrow_reg  <= diff_low[32];
    s2_eq_low_reg  <= (s1_a_reg[31:0] == s1_b_reg[31:0]);
    s2_eq_high_reg <= (s1_a_reg[63:32] == s1_b_reg[63:32]);
  end

  // STAGE THREE, HIGH HALF
  // The compare is the sign of a 65-bit difference, so one subtractor serves
  // signed and unsigned operations of both sizes.
  wire [  31:0] sum_high = s2_a_reg[63:32] + s2_b_reg[63:32] + {31'd0, s2_sum_low_reg[32]};
  // verilator lint_off UNUSEDSIGNAL
  wire [  32:0] diff_high = s2_a_reg[64:32] - s2_b_reg[64:32] - {32'd0, s2_borrow_reg};
  // verilator lint_on UNUSEDSIGNAL

  reg           s3_valid_reg;
  reg  [EW-1:0] s3_entry_reg;
  reg  [   1:0] s3_kind_reg;
  reg  [   2:0] s3_op_reg;
  reg           s3_size64_reg;
  reg           s3_big_reg;
  reg  [  63:0] s3_a_reg;
  reg  [  63:0] s3_b_reg;
  reg  [  63:0] s3_swap_reg;
  reg  [  63:0] s3_old_reg;
  reg  [  63:0] s3_sum_reg;
  reg           s3_less_reg;
  reg           s3_equal_reg;

  always @(posedge clk) begin
    if (rst) begin
      s3_valid_reg <= 1'b0;
    end else begin
      s3_valid_reg <= s2_valid_reg;
    end
  end

  always @(posedge clk) begin
    s3_entry_reg  <= s2_entry_reg;
    s3_kind_reg   <= s2_kind_reg;
    s3_op_reg     <= s2_op_reg;
    s3_size64_reg <= s2_size64_reg;
    s3_big_reg    <= s2_big_reg;
    s3_a_reg      <= s2_a_reg[63:0];
    s3_b_reg      <= s2_b_reg[63:0];
    s3_swap_reg   <= s2_swap_reg;
    s3_old_reg    <= s2_old_reg;
    s3_sum_reg    <= {sum_high, s2_sum_low_reg[31:0]};
    s3_less_reg   <= diff_high[32];
    s3_equal_reg  <= s2_eq_low_reg && (s2_eq_high_reg || !s2_size64_reg);
  end

  // STAGE FOUR, SELECT
  reg [63:0] result;

  always @(*) begin
    case (s3_op_reg)
      `GSL_AOP_ADD:  result = s3_sum_reg;
      `GSL_AOP_CLR:  result = s3_a_reg & ~s3_b_reg;
      `GSL_AOP_EOR:  result = s3_a_reg ^ s3_b_reg;
      `GSL_AOP_SET:  result = s3_a_reg | s3_b_reg;
      `GSL_AOP_SMAX: result = s3_less_reg ? s3_b_reg : s3_a_reg;
      `GSL_AOP_SMIN: result = s3_less_reg ? s3_a_reg : s3_b_reg;
      `GSL_AOP_UMAX: result = s3_less_reg ? s3_b_reg : s3_a_reg;
      default:       result = s3_less_reg ? s3_a_reg : s3_b_reg;
    endcase
  end

  wire [63:0] result_mem = s3_big_reg ? byte_swap(result, s3_size64_reg) : result;
  wire [63:0] arith_new = s3_size64_reg ? result_mem : {32'd0, result_mem[31:0]};
  wire compare = (s3_kind_reg == `GSL_AK_COMPARE);
  wire [63:0] new_value = (s3_kind_reg == `GSL_AK_SWAP) ? s3_b_reg :
      compare ? (s3_equal_reg ? s3_swap_reg : s3_old_reg) : arith_new;

  assign out_valid = s3_valid_reg;
  assign out_entry = s3_entry_reg;
  assign out_old   = s3_size64_reg ? s3_old_reg : {s3_old_reg[31:0], s3_old_reg[31:0]};
  assign out_new   = s3_size64_reg ? new_value : {new_value[31:0], new_value[31:0]};
  assign out_write = !compare || s3_equal_reg;

endmodule
