// Formal harness of the window table against a reference lookup of its own copy.
`include "gsl_defs.vh"
module win_harness #(
    parameter WINDOWS = 4,
    parameter RB      = 3   // free row bits
) (
    input wire                    clk,
    input wire                    rst,
    input wire                    we,
    input wire [             5:0] idx,
    input wire [          RB-1:0] base,
    input wire [          RB-1:0] limit,
    input wire [`GSL_WCTRL_W-1:0] ctrl,
    input wire [          RB-1:0] row,
    input wire                    is_read,
    input wire                    is_write,
    input wire                    is_atomic,
    input wire                    coh,
    input wire                    prior
);

  localparam IW = $clog2(WINDOWS);

  wire [ `GSL_WIN_AW-1:0] rd_base;
  wire [ `GSL_WIN_AW-1:0] rd_limit;
  wire [`GSL_WCTRL_W-1:0] rd_ctrl;
  wire                    hit;
  wire                    allowed;
  wire                    noncoh;

  gsl_win_table #(
      .WINDOWS(WINDOWS)
  ) dut (
      .clk           (clk),
      .rst           (rst),
      .cs_win_we     (we),
      .cs_win_idx    (idx),
      .cs_win_base   ({{(`GSL_WIN_AW - RB) {1'b0}}, base}),
      .cs_win_limit  ({{(`GSL_WIN_AW - RB) {1'b0}}, limit}),
      .cs_win_ctrl   (ctrl),
      .ex_win_base   (rd_base),
      .ex_win_limit  (rd_limit),
      .ex_win_ctrl   (rd_ctrl),
      .lookup_row    ({{(`GSL_WIN_AW - RB) {1'b0}}, row}),
      .lookup_read   (is_read),
      .lookup_write  (is_write),
      .lookup_atomic (is_atomic),
      .lookup_coh    (coh),
      .lookup_prior  (prior),
      .result_hit    (hit),
      .result_allowed(allowed),
      .result_noncoh (noncoh)
  );

  // RESET IN THE FIRST CYCLE
  reg started = 1'b0;

  always @(posedge clk) begin
    started <= 1'b1;
  end

  always @(*) begin
    if (!started) begin
      assume (rst);
    end
  end

  // The completer asks for one kind of access per lookup, and never for the
  // table of the previous cycle in the cycle after rst, since it makes no
  // lookup then.
  reg rst_past_reg = 1'b1;

  always @(posedge clk) begin
    rst_past_reg <= rst;
  end

  always @(*) begin
    assume ($countones({is_read, is_write, is_atomic}) <= 1);
    if (rst_past_reg) begin
      assume (!prior);
    end
  end

  // REFERENCE TABLE
  reg [          RB-1:0] base_reg [0:WINDOWS-1];
  reg [          RB-1:0] limit_reg[0:WINDOWS-1];
  reg [`GSL_WCTRL_W-1:0] ctrl_reg [0:WINDOWS-1];
  integer w;

  always @(posedge clk) begin
    if (rst) begin
      for (w = 0; w < WINDOWS; w = w + 1) begin
        base_reg[w]  <= {RB{1'b0}};
        limit_reg[w] <= {RB{1'b0}};
        ctrl_reg[w]  <= {`GSL_WCTRL_W{1'b0}};
      end
    end else if (we && idx < WINDOWS) begin
      base_reg[idx[IW-1:0]]  <= base;
      limit_reg[idx[IW-1:0]] <= limit;
      ctrl_reg[idx[IW-1:0]]  <= ctrl;
    end
  end

  // The table as it stood in the previous cycle
  reg [          RB-1:0] prev_base_reg [0:WINDOWS-1];
  reg [          RB-1:0] prev_limit_reg[0:WINDOWS-1];
  reg [`GSL_WCTRL_W-1:0] prev_ctrl_reg [0:WINDOWS-1];

  always @(posedge clk) begin
    for (w = 0; w < WINDOWS; w = w + 1) begin
      prev_base_reg[w]  <= base_reg[w];
      prev_limit_reg[w] <= limit_reg[w];
      prev_ctrl_reg[w]  <= ctrl_reg[w];
    end
  end

  // REFERENCE LOOKUP
  // The lowest valid window whose bounds hold the row decides.
  reg                    want_hit;
  reg                    want_allowed;
  reg                    want_noncoh;
  reg [`GSL_WCTRL_W-1:0] found;

  always @(*) begin
    want_hit = 1'b0;
    found = {`GSL_WCTRL_W{1'b0}};
    for (w = WINDOWS - 1; w >= 0; w = w - 1) begin
      if (prior) begin
        if (prev_ctrl_reg[w][`GSL_WC_VALID] && prev_base_reg[w] <= row && row <= prev_limit_reg[w]) begin
          want_hit = 1'b1;
          found = prev_ctrl_reg[w];
        end
      end else if (ctrl_reg[w][`GSL_WC_VALID] && base_reg[w] <= row && row <= limit_reg[w]) begin
        want_hit = 1'b1;
        found = ctrl_reg[w];
      end
    end
    want_allowed = want_hit && ((is_read && found[`GSL_WC_R]) || (is_write && found[`GSL_WC_W]) ||
        (is_atomic && found[`GSL_WC_A])) && !(coh && found[`GSL_WC_NONCOH]);
    want_noncoh = want_hit && coh && found[`GSL_WC_NONCOH];
  end

  reg want_hit_reg;
  reg want_allowed_reg;
  reg want_noncoh_reg;
  reg checked_reg;

  always @(posedge clk) begin
    want_hit_reg     <= want_hit;
    want_allowed_reg <= want_allowed;
    want_noncoh_reg  <= want_noncoh;
    checked_reg      <= started && !rst;
  end

  // PROPERTIES
  // The result in the cycle after a lookup is that of the table as it stood
  // in the lookup cycle, or with prior in the cycle before, so a row outside
  // every valid window is a miss.
  always @(posedge clk) begin
    if (started && !rst && checked_reg) begin
      a_hit : assert (hit == want_hit_reg);
      a_allowed : assert (allowed == want_allowed_reg);
      a_noncoh : assert (noncoh == want_noncoh_reg);
    end
  end

endmodule
