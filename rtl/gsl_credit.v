// Credit counters both ways, the bootstrap grant and the agent ID.
`include "gsl_defs.vh"
module gsl_credit #(
    parameter COHERENT  = 0,
    parameter ING_DEPTH = 256,
    parameter MGT_DEPTH = 4,
    parameter SNP_DEPTH = 64
) (
    input  wire                    clk,
    input  wire                    rst,
    input  wire                    link_rst,
    input  wire [   `GSL_LS_W-1:0] ls_state,
    input  wire                    cfg_root,
    input  wire [`GSL_AGENT_W-1:0] cfg_local_agent,
    // PEER GRANT AND CREDIT UNITS
    input  wire                    xr_grant_valid,
    // Only the agent ID and the credit fields of a grant are used here, and bits
    // 63:60 of a credit unit are zero.
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [           127:0] xr_grant,
    input  wire                    lr_cu_valid,
    input  wire [ `GSL_UNIT_W-1:0] lr_cu,
    /* verilator lint_on UNUSEDSIGNAL */
    // TRANSMIT CREDITS
    input  wire [             1:0] xt_take_req,
    input  wire [             2:0] xt_take_rsp,
    input  wire [             1:0] xt_take_dat,
    input  wire                    xt_take_mgt,
    input  wire                    xt_take_snp,
    output wire [ `GSL_CRED_W-1:0] cr_req,
    output wire [ `GSL_CRED_W-1:0] cr_rsp,
    output wire [ `GSL_CRED_W-1:0] cr_dat,
    output wire [             3:0] cr_mgt,
    output wire [ `GSL_CRED_W-1:0] cr_snp,
    // RECEIVE FREES
    input  wire [             1:0] rx_free_req,
    input  wire                    rx_free_rsp,
    input  wire                    rx_free_dat,
    input  wire                    rx_free_mgt,
    input  wire                    rx_free_snp,
    output wire [ `GSL_UNIT_W-1:0] cr_cu,
    // BOOTSTRAP
    output wire [ `GSL_UNIT_W-1:0] cr_grant_cred,
    output wire                    cr_grant_rx,
    output wire [`GSL_AGENT_W-1:0] cr_agent_id,
    output wire                    cr_proto_err
);
  localparam CNT_W = `GSL_CU_CNT_W;
  localparam [`GSL_CRED_W-1:0] OWN_ING = ING_DEPTH[`GSL_CRED_W-1:0];
  localparam [3:0] OWN_MGT = MGT_DEPTH[3:0];
  localparam [`GSL_CRED_W-1:0] OWN_SNP = (COHERENT != 0) ? SNP_DEPTH[`GSL_CRED_W-1:0] : 0;

  wire booted = (ls_state == `GSL_LS_BOOT) || (ls_state == `GSL_LS_CAP) ||
      (ls_state == `GSL_LS_ACTIVE) || (ls_state == `GSL_LS_RSTPREP);

  // PEER GRANT
  // Only the first grant after a link reset is applied. A later one is left to
  // gsl_mgmt, which treats it as a protocol error.
  reg granted_reg;
  reg grant_rx_reg;
  reg [`GSL_AGENT_W-1:0] agent_reg;
  wire [`GSL_AGENT_W-1:0] grant_agent = xr_grant[`GSL_GR_AGENT];
  wire [39:0] grant_unit1 = xr_grant[`GSL_UNIT_W+:40];
  wire grant_apply = xr_grant_valid && !granted_reg && (ls_state == `GSL_LS_BOOT);

  always @(posedge clk) begin
    if (rst || link_rst) begin
      granted_reg  <= 1'b0;
      grant_rx_reg <= 1'b0;
    end else begin
      granted_reg  <= granted_reg || grant_apply;
      grant_rx_reg <= grant_apply;
    end
  end

  // AGENT ID IN USE
  // The root takes AGENT.LOCAL in INIT and the endpoint the ID of its grant, and
  // either keeps it until the next bring-up. A grant that meets the link reset
  // is not applied, so it sets no ID either.
  wire agent_take_local = cfg_root && (ls_state == `GSL_LS_INIT);
  wire agent_take_grant = !cfg_root && grant_apply && !link_rst;

  always @(posedge clk) begin
    if (rst) begin
      agent_reg <= {`GSL_AGENT_W{1'b0}};
    end else if (agent_take_local) begin
      agent_reg <= cfg_local_agent;
    end else if (agent_take_grant) begin
      agent_reg <= grant_agent;
    end
  end

  assign cr_grant_rx   = grant_rx_reg;
  assign cr_agent_id   = agent_reg;
  assign cr_grant_cred = {24'd0, OWN_SNP, OWN_MGT, OWN_ING, OWN_ING, OWN_ING};

  // RETURNED COUNTS
  reg              return_valid_reg;
  reg  [CNT_W-1:0] seen_req_reg;
  reg  [CNT_W-1:0] seen_rsp_reg;
  reg  [CNT_W-1:0] seen_dat_reg;
  reg  [CNT_W-1:0] seen_mgt_reg;
  reg  [CNT_W-1:0] seen_snp_reg;
  reg  [CNT_W-1:0] back_req_reg;
  reg  [CNT_W-1:0] back_rsp_reg;
  reg  [CNT_W-1:0] back_dat_reg;
  reg  [CNT_W-1:0] back_mgt_reg;
  reg  [CNT_W-1:0] back_snp_reg;
  wire             cu_apply = lr_cu_valid && booted;

  always @(posedge clk) begin
    if (rst || link_rst) begin
      return_valid_reg <= 1'b0;
      seen_req_reg <= {CNT_W{1'b0}};
      seen_rsp_reg <= {CNT_W{1'b0}};
      seen_dat_reg <= {CNT_W{1'b0}};
      seen_mgt_reg <= {CNT_W{1'b0}};
      seen_snp_reg <= {CNT_W{1'b0}};
    end else begin
      return_valid_reg <= cu_apply;
      if (cu_apply) begin
        seen_req_reg <= lr_cu[`GSL_CU_REQ];
        seen_rsp_reg <= lr_cu[`GSL_CU_RSP];
        seen_dat_reg <= lr_cu[`GSL_CU_DAT];
        seen_mgt_reg <= lr_cu[`GSL_CU_MGT];
        seen_snp_reg <= lr_cu[`GSL_CU_SNP];
      end
    end
  end

  always @(posedge clk) begin
    back_req_reg <= lr_cu[`GSL_CU_REQ] - seen_req_reg;
    back_rsp_reg <= lr_cu[`GSL_CU_RSP] - seen_rsp_reg;
    back_dat_reg <= lr_cu[`GSL_CU_DAT] - seen_dat_reg;
    back_mgt_reg <= lr_cu[`GSL_CU_MGT] - seen_mgt_reg;
    back_snp_reg <= lr_cu[`GSL_CU_SNP] - seen_snp_reg;
  end

  // TRANSMIT CREDITS
  // A grant only ever meets zero credits, so it sets them. A return that would
  // lift the credits above the granted value is clamped and reported.
  localparam CH = 5;
  localparam W = `GSL_CRED_W;
  localparam TAKE_W = 3;
  localparam TAKES = 1 << TAKE_W;
  localparam [CNT_W+1:0] WRAP = 1 << W;  // one turn of a credit count

  wire [CH*W-1:0] grant_init = {
    grant_unit1[`GSL_GR_SNP],
    {5'd0, grant_unit1[`GSL_GR_MGT]},
    grant_unit1[`GSL_GR_DAT],
    grant_unit1[`GSL_GR_RSP],
    grant_unit1[`GSL_GR_REQ]
  };
  wire [CH*CNT_W-1:0] back = {back_snp_reg, back_mgt_reg, back_dat_reg, back_rsp_reg, back_req_reg};
  wire [CH*TAKE_W-1:0] take = {
    2'd0, xt_take_snp, 2'd0, xt_take_mgt, 1'b0, xt_take_dat, xt_take_rsp, 1'b0, xt_take_req
  };
  wire [CH-1:0] over;
  // MGT credits never exceed the four-bit granted count, so their upper bits stay zero.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [CH*W-1:0] credits;
  /* verilator lint_on UNUSEDSIGNAL */

  genvar c, t;
  generate
    for (c = 0; c < CH; c = c + 1) begin : g_chan
      reg [W-1:0] credit_reg;
      reg [W-1:0] init_reg;
      wire [CNT_W:0] returned = return_valid_reg ? {1'b0, back[CNT_W*c+:CNT_W]} : {CNT_W + 1{1'b0}};
      wire [CNT_W:0] total = {{CNT_W + 1 - W{1'b0}}, credit_reg} + returned;
      wire [CNT_W+1:0] excess = {1'b0, total} - {{CNT_W + 2 - W{1'b0}}, init_reg};
      wire [CNT_W+1:0] excess_wrap = excess + WRAP;
      wire [TAKE_W-1:0] taken = take[TAKE_W*c+:TAKE_W];
      wire [TAKES*W-1:0] next;
      wire [TAKES-1:0] high;

      // Next credits for every take
      // The take count settles late in the cycle, so every outcome is formed
      // from registers and the take only selects one. The clamp compares the
      // sum with init_reg through excess, one turn higher where credit_reg - t wraps.
      for (t = 0; t < TAKES; t = t + 1) begin : g_take
        localparam [W-1:0] TAKE = t;
        // The compare is constant for a take of zero.
        /* verilator lint_off UNSIGNED */
        wire wraps = (credit_reg < TAKE);
        /* verilator lint_on UNSIGNED */
        wire [CNT_W+1:0] margin = wraps ? excess_wrap : excess;
        assign high[t] = !margin[CNT_W+1] && (margin[CNT_W:0] > {{CNT_W + 1 - W{1'b0}}, TAKE});
        assign next[W*t+:W] = high[t] ? init_reg : total[W-1:0] - TAKE;
      end

      always @(posedge clk) begin
        if (rst || link_rst) begin
          credit_reg <= {W{1'b0}};
          init_reg   <= {W{1'b0}};
        end else if (grant_apply) begin
          credit_reg <= grant_init[W*c+:W];
          init_reg   <= grant_init[W*c+:W];
        end else begin
          credit_reg <= next[W*taken+:W];
        end
      end

      assign over[c] = high[taken] && !grant_apply;
      assign credits[W*c+:W] = credit_reg;
    end
  endgenerate

  assign cr_req = credits[0*W+:W];
  assign cr_rsp = credits[1*W+:W];
  assign cr_dat = credits[2*W+:W];
  assign cr_mgt = credits[3*W+:4];
  assign cr_snp = credits[4*W+:W];

  reg proto_err_reg;

  always @(posedge clk) begin
    if (rst || link_rst) begin
      proto_err_reg <= 1'b0;
    end else begin
      proto_err_reg <= |over;
    end
  end

  assign cr_proto_err = proto_err_reg;

  // FREED COUNTS
  reg [CNT_W-1:0] freed_req_reg;
  reg [CNT_W-1:0] freed_rsp_reg;
  reg [CNT_W-1:0] freed_dat_reg;
  reg [CNT_W-1:0] freed_mgt_reg;
  reg [CNT_W-1:0] freed_snp_reg;

  always @(posedge clk) begin
    if (rst || link_rst) begin
      freed_req_reg <= {CNT_W{1'b0}};
      freed_rsp_reg <= {CNT_W{1'b0}};
      freed_dat_reg <= {CNT_W{1'b0}};
      freed_mgt_reg <= {CNT_W{1'b0}};
      freed_snp_reg <= {CNT_W{1'b0}};
    end else begin
      freed_req_reg <= freed_req_reg + {{CNT_W - 2{1'b0}}, rx_free_req};
      freed_rsp_reg <= freed_rsp_reg + {{CNT_W - 1{1'b0}}, rx_free_rsp};
      freed_dat_reg <= freed_dat_reg + {{CNT_W - 1{1'b0}}, rx_free_dat};
      freed_mgt_reg <= freed_mgt_reg + {{CNT_W - 1{1'b0}}, rx_free_mgt};
      freed_snp_reg <= freed_snp_reg + {{CNT_W - 1{1'b0}}, rx_free_snp && (COHERENT != 0)};
    end
  end

  assign cr_cu = {4'd0, freed_snp_reg, freed_mgt_reg, freed_dat_reg, freed_rsp_reg, freed_req_reg};

endmodule
