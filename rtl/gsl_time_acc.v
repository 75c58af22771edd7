// Timebase accumulator in 32-bit limbs, and the send-time lead adder.
`include "gsl_defs.vh"
module gsl_time_acc (
    input  wire                 clk,
    input  wire                 rst,
    input  wire [`GSL_TB_W-1:0] addend,
    input  wire [`GSL_TB_W-1:0] lead,
    output wire [`GSL_TB_W-1:0] time_now,
    output wire [`GSL_TB_W-1:0] time_lead
);

  localparam LW = 32;

  // Each limb runs one cycle behind the limb below it and takes that limb's
  // carry from a register, so no add is wider than 33 bits. The output
  // realigns the limbs and lags the sum of addends by two cycles.

  // ADDEND SKEW
  reg  [LW-1:0] add1_reg;
  reg  [LW-1:0] add2_reg;
  reg  [LW-1:0] add2_late_reg;

  // ACCUMULATOR
  reg  [LW-1:0] limb0_reg;
  reg  [LW-1:0] limb1_reg;
  reg  [LW-1:0] limb2_reg;
  reg           carry0_reg;
  reg           carry1_reg;

  wire [  LW:0] sum0 = {1'b0, limb0_reg} + {1'b0, addend[LW-1:0]};
  wire [  LW:0] sum1 = {1'b0, limb1_reg} + {1'b0, add1_reg} + {{LW{1'b0}}, carry0_reg};
  wire [LW-1:0] sum2 = limb2_reg + add2_late_reg + {{(LW - 1) {1'b0}}, carry1_reg};

  always @(posedge clk) begin
    if (rst) begin
      add1_reg      <= {LW{1'b0}};
      add2_reg      <= {LW{1'b0}};
      add2_late_reg <= {LW{1'b0}};
      limb0_reg     <= {LW{1'b0}};
      limb1_reg     <= {LW{1'b0}};
      limb2_reg     <= {LW{1'b0}};
      carry0_reg    <= 1'b0;
      carry1_reg    <= 1'b0;
    end else begin
      add1_reg      <= addend[2*LW-1:LW];
      add2_reg      <= addend[3*LW-1:2*LW];
      add2_late_reg <= add2_reg;
      limb0_reg     <= sum0[LW-1:0];
      carry0_reg    <= sum0[LW];
      limb1_reg     <= sum1[LW-1:0];
      carry1_reg    <= sum1[LW];
      limb2_reg     <= sum2;
    end
  end

  // OUTPUT ALIGNMENT
  reg [LW-1:0] frac_mid_reg;
  reg [LW-1:0] frac_out_reg;
  reg [LW-1:0] ns_low_reg;

  always @(posedge clk) begin
    if (rst) begin
      frac_mid_reg <= {LW{1'b0}};
      frac_out_reg <= {LW{1'b0}};
      ns_low_reg   <= {LW{1'b0}};
    end else begin
      frac_mid_reg <= limb0_reg;
      frac_out_reg <= frac_mid_reg;
      ns_low_reg   <= limb1_reg;
    end
  end

  assign time_now = {limb2_reg, ns_low_reg, frac_out_reg};

  // LEAD ADDER
  // Same limb skew. The result in cycle c is the accumulator of cycle c-3
  // plus lead, which is one cycle behind time_now.
  reg [LW-1:0] lead0_reg;
  reg [LW-1:0] lead0_mid_reg;
  reg [LW-1:0] lead0_out_reg;
  reg [LW-1:0] lead1_reg;
  reg [LW-1:0] lead1_out_reg;
  reg [LW-1:0] lead2_reg;
  reg lead_carry0_reg;
  reg lead_carry1_reg;

  wire [LW:0] lead_sum0 = {1'b0, limb0_reg} + {1'b0, lead[LW-1:0]};
  wire [  LW:0] lead_sum1 = {1'b0, limb1_reg} + {1'b0, lead[2*LW-1:LW]} +
      {{LW{1'b0}}, lead_carry0_reg};
  wire [LW-1:0] lead_sum2 = limb2_reg + lead[3*LW-1:2*LW] + {{(LW - 1) {1'b0}}, lead_carry1_reg};

  always @(posedge clk) begin
    if (rst) begin
      lead0_reg       <= {LW{1'b0}};
      lead0_mid_reg   <= {LW{1'b0}};
      lead0_out_reg   <= {LW{1'b0}};
      lead1_reg       <= {LW{1'b0}};
      lead1_out_reg   <= {LW{1'b0}};
      lead2_reg       <= {LW{1'b0}};
      lead_carry0_reg <= 1'b0;
      lead_carry1_reg <= 1'b0;
    end else begin
      lead0_reg       <= lead_sum0[LW-1:0];
      lead_carry0_reg <= lead_sum0[LW];
      lead0_mid_reg   <= lead0_reg;
      lead0_out_reg   <= lead0_mid_reg;
      lead1_reg       <= lead_sum1[LW-1:0];
      lead_carry1_reg <= lead_sum1[LW];
      lead1_out_reg   <= lead1_reg;
      lead2_reg       <= lead_sum2;
    end
  end

  assign time_lead = {lead2_reg, lead1_out_reg, lead0_out_reg};

endmodule
