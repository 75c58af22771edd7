// Completer window table in flops with a two-stage parallel lookup.
`include "gsl_defs.vh"
module gsl_win_table #(
    parameter WINDOWS = 64
) (
    input  wire                    clk,
    input  wire                    rst,
    // CSR ACCESS
    input  wire                    cs_win_we,
    input  wire [             5:0] cs_win_idx,
    input  wire [ `GSL_WIN_AW-1:0] cs_win_base,
    input  wire [ `GSL_WIN_AW-1:0] cs_win_limit,
    input  wire [`GSL_WCTRL_W-1:0] cs_win_ctrl,
    output wire [ `GSL_WIN_AW-1:0] ex_win_base,
    output wire [ `GSL_WIN_AW-1:0] ex_win_limit,
    output wire [`GSL_WCTRL_W-1:0] ex_win_ctrl,
    // LOOKUP, FIRST STAGE
    input  wire [ `GSL_WIN_AW-1:0] lookup_row,      // address bits 53:8
    input  wire                    lookup_read,
    input  wire                    lookup_write,
    input  wire                    lookup_atomic,
    input  wire                    lookup_coh,
    input  wire                    lookup_prior,    // table as it stood in the previous cycle
    // RESULT, SECOND STAGE
    output wire                    result_hit,
    output wire                    result_allowed,
    output wire                    result_noncoh    // coherent, lowest match non-coherent
);

  localparam IW = (WINDOWS > 1) ? $clog2(WINDOWS) : 1;

  reg     [ `GSL_WIN_AW-1:0] base_reg    [0:WINDOWS-1];
  reg     [ `GSL_WIN_AW-1:0] limit_reg   [0:WINDOWS-1];
  reg     [`GSL_WCTRL_W-1:0] ctrl_reg    [0:WINDOWS-1];

  reg     [     WINDOWS-1:0] match_reg;
  reg     [     WINDOWS-1:0] allowed_reg;
  reg     [     WINDOWS-1:0] noncoh_reg;

  // ENTRY WRITES
  // Bounds are reset too, so that a read-back of an unwritten entry is zero.
  integer                    entry;

  always @(posedge clk) begin
    if (rst) begin
      for (entry = 0; entry < WINDOWS; entry = entry + 1) begin
        base_reg[entry]  <= {`GSL_WIN_AW{1'b0}};
        limit_reg[entry] <= {`GSL_WIN_AW{1'b0}};
        ctrl_reg[entry]  <= {`GSL_WCTRL_W{1'b0}};
      end
    end else if (cs_win_we && ({26'd0, cs_win_idx} < WINDOWS)) begin
      base_reg[cs_win_idx[IW-1:0]]  <= cs_win_base;
      limit_reg[cs_win_idx[IW-1:0]] <= cs_win_limit;
      ctrl_reg[cs_win_idx[IW-1:0]]  <= cs_win_ctrl;
    end
  end

  // READ-BACK
  wire in_range = ({26'd0, cs_win_idx} < WINDOWS);

  assign ex_win_base  = in_range ? base_reg[cs_win_idx[IW-1:0]] : {`GSL_WIN_AW{1'b0}};
  assign ex_win_limit = in_range ? limit_reg[cs_win_idx[IW-1:0]] : {`GSL_WIN_AW{1'b0}};
  assign ex_win_ctrl  = in_range ? ctrl_reg[cs_win_idx[IW-1:0]] : {`GSL_WCTRL_W{1'b0}};

  // PRIOR ENTRY
  // The entry overwritten in the previous cycle, for a lookup that must see
  // the table as it stood then.
  reg [     WINDOWS-1:0] prior_entry_reg;
  reg [ `GSL_WIN_AW-1:0] prior_base_reg;
  reg [ `GSL_WIN_AW-1:0] prior_limit_reg;
  reg [`GSL_WCTRL_W-1:0] prior_ctrl_reg;

  always @(posedge clk) begin
    if (rst) begin
      prior_entry_reg <= {WINDOWS{1'b0}};
    end else begin
      for (entry = 0; entry < WINDOWS; entry = entry + 1) begin
        prior_entry_reg[entry] <= cs_win_we && in_range && (cs_win_idx[IW-1:0] == entry[IW-1:0]);
      end
    end
  end

  always @(posedge clk) begin
    if (cs_win_we) begin
      prior_base_reg  <= ex_win_base;
      prior_limit_reg <= ex_win_limit;
      prior_ctrl_reg  <= ex_win_ctrl;
    end
  end

  // FIRST STAGE, BOUNDS AND PERMISSIONS
  // Permissions are sampled with the bounds, so a table write between the two
  // stages never mixes an old bound with a new control word.
  reg [WINDOWS-1:0] match_next;
  reg [WINDOWS-1:0] allowed_next;
  reg [WINDOWS-1:0] noncoh_next;
  reg               prior_match;
  reg               prior_allowed;
  reg               prior_noncoh;

  always @(*) begin
    prior_match = prior_ctrl_reg[`GSL_WC_VALID] &&
        (lookup_row >= prior_base_reg) && (lookup_row <= prior_limit_reg);
    prior_allowed = ((lookup_read && prior_ctrl_reg[`GSL_WC_R]) ||
        (lookup_write && prior_ctrl_reg[`GSL_WC_W]) ||
        (lookup_atomic && prior_ctrl_reg[`GSL_WC_A])) &&
        !(lookup_coh && prior_ctrl_reg[`GSL_WC_NONCOH]);
    prior_noncoh = lookup_coh && prior_ctrl_reg[`GSL_WC_NONCOH];
    for (entry = 0; entry < WINDOWS; entry = entry + 1) begin
      if (lookup_prior && prior_entry_reg[entry]) begin
        match_next[entry]   = prior_match;
        allowed_next[entry] = prior_allowed;
        noncoh_next[entry]  = prior_noncoh;
      end else begin
        match_next[entry] = ctrl_reg[entry][`GSL_WC_VALID] &&
            (lookup_row >= base_reg[entry]) && (lookup_row <= limit_reg[entry]);
        allowed_next[entry] = ((lookup_read && ctrl_reg[entry][`GSL_WC_R]) ||
            (lookup_write && ctrl_reg[entry][`GSL_WC_W]) ||
            (lookup_atomic && ctrl_reg[entry][`GSL_WC_A])) &&
            !(lookup_coh && ctrl_reg[entry][`GSL_WC_NONCOH]);
        noncoh_next[entry] = lookup_coh && ctrl_reg[entry][`GSL_WC_NONCOH];
      end
    end
  end

  always @(posedge clk) begin
    match_reg   <= match_next;
    allowed_reg <= allowed_next;
    noncoh_reg  <= noncoh_next;
  end

  // SECOND STAGE, LOWEST MATCHING WINDOW
  wire [WINDOWS-1:0] lowest_match;
  wire [     IW-1:0] first_index;

  gsl_rx_exec_ffs #(
      .W (WINDOWS),
      .IW(IW)
  ) u_first (
      .vec  (match_reg),
      .first(lowest_match),
      .index(first_index),
      .any  (result_hit)
  );

  assign result_allowed = |(lowest_match & allowed_reg);
  assign result_noncoh  = |(lowest_match & noncoh_reg);

  // verilator lint_off UNUSEDSIGNAL
  wire unused_index = ^first_index;
  // verilator lint_on UNUSEDSIGNAL

endmodule
