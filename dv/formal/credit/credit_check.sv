// Credit counters on a loopback link, with a shadow of every credit in flight.
`include "gsl_defs.vh"
module credit_check #(
    parameter COHERENT = 1,
    parameter CHANNEL  = -1  // one channel, or all when negative
) (
    input wire                    clk,
    input wire                    rst,
    input wire                    link_rst,
    input wire                    advance,
    input wire                    cfg_root,
    input wire [`GSL_AGENT_W-1:0] cfg_local_agent,
    input wire                    xr_grant_valid,
    input wire [           127:0] xr_grant,
    input wire                    lr_cu_valid,
    input wire [ `GSL_UNIT_W-1:0] lr_cu,
    input wire [             1:0] xt_take_req,
    input wire [             2:0] xt_take_rsp,
    input wire [             1:0] xt_take_dat,
    input wire                    xt_take_mgt,
    input wire                    xt_take_snp,
    input wire [             1:0] rx_free_req,
    input wire                    rx_free_rsp,
    input wire                    rx_free_dat,
    input wire                    rx_free_mgt,
    input wire                    rx_free_snp
);
  localparam CH = 5;
  localparam CNT_W = `GSL_CU_CNT_W;
  localparam W = `GSL_CRED_W;

  // RESET AT START
  reg started_reg = 1'b0;

  always @(posedge clk) begin
    started_reg <= 1'b1;
  end

  always @(*) begin
    if (!started_reg) assume (rst);
  end

  // LINK STATE
  // DOWN, INIT, BOOT, CAP, ACTIVE and RSTPREP in order. The state falls back to
  // DOWN only through a link reset, and BOOT is left only after the grant.
  reg [`GSL_LS_W-1:0] ls_reg;
  reg granted_reg;
  wire grant_apply = xr_grant_valid && !granted_reg && (ls_reg == `GSL_LS_BOOT);

  always @(posedge clk) begin
    if (rst || link_rst) begin
      ls_reg <= `GSL_LS_DOWN;
    end else if (advance && (ls_reg != `GSL_LS_RSTPREP) &&
                 ((ls_reg != `GSL_LS_BOOT) || granted_reg)) begin
      ls_reg <= ls_reg + 1'b1;
    end
  end

  // The role only changes under reset. AGENT.LOCAL may be written at any time.
  reg cfg_root_reg;

  always @(posedge clk) begin
    cfg_root_reg <= cfg_root;
    if (started_reg && !rst) begin
      assume (cfg_root == cfg_root_reg);
    end
  end

  // UNIT
  wire [W-1:0] cr_req;
  wire [W-1:0] cr_rsp;
  wire [W-1:0] cr_dat;
  wire [3:0] cr_mgt;
  wire [W-1:0] cr_snp;
  wire [`GSL_UNIT_W-1:0] cr_cu;
  wire [`GSL_UNIT_W-1:0] cr_grant_cred;
  wire cr_grant_rx;
  wire [`GSL_AGENT_W-1:0] cr_agent_id;
  wire cr_proto_err;

  gsl_credit #(
      .COHERENT (COHERENT),
      .ING_DEPTH(8),
      .MGT_DEPTH(4),
      .SNP_DEPTH(8)
  ) u_credit (
      .clk            (clk),
      .rst            (rst),
      .link_rst       (link_rst),
      .ls_state       (ls_reg),
      .cfg_root       (cfg_root),
      .cfg_local_agent(cfg_local_agent),
      .xr_grant_valid (xr_grant_valid),
      .xr_grant       (xr_grant),
      .lr_cu_valid    (lr_cu_valid),
      .lr_cu          (lr_cu),
      .xt_take_req    (xt_take_req),
      .xt_take_rsp    (xt_take_rsp),
      .xt_take_dat    (xt_take_dat),
      .xt_take_mgt    (xt_take_mgt),
      .xt_take_snp    (xt_take_snp),
      .cr_req         (cr_req),
      .cr_rsp         (cr_rsp),
      .cr_dat         (cr_dat),
      .cr_mgt         (cr_mgt),
      .cr_snp         (cr_snp),
      .rx_free_req    (rx_free_req),
      .rx_free_rsp    (rx_free_rsp),
      .rx_free_dat    (rx_free_dat),
      .rx_free_mgt    (rx_free_mgt),
      .rx_free_snp    (rx_free_snp),
      .cr_cu          (cr_cu),
      .cr_grant_cred  (cr_grant_cred),
      .cr_grant_rx    (cr_grant_rx),
      .cr_agent_id    (cr_agent_id),
      .cr_proto_err   (cr_proto_err)
  );

  // CHANNEL VECTORS
  wire booted = (ls_reg >= `GSL_LS_BOOT);
  wire [39:0] grant_unit1 = xr_grant[`GSL_UNIT_W+:40];
  wire [CH*W-1:0] grant_init = {
    grant_unit1[`GSL_GR_SNP],
    {5'd0, grant_unit1[`GSL_GR_MGT]},
    grant_unit1[`GSL_GR_DAT],
    grant_unit1[`GSL_GR_RSP],
    grant_unit1[`GSL_GR_REQ]
  };
  wire [CH*W-1:0] credits = {cr_snp, 5'd0, cr_mgt, cr_dat, cr_rsp, cr_req};
  wire [CH*3-1:0] take = {
    2'd0, xt_take_snp, 2'd0, xt_take_mgt, 1'b0, xt_take_dat, xt_take_rsp, 1'b0, xt_take_req
  };
  wire [CH*2-1:0] free = {
    1'b0, rx_free_snp, 1'b0, rx_free_mgt, 1'b0, rx_free_dat, 1'b0, rx_free_rsp, rx_free_req
  };

  // BOOTSTRAP AND AGENT ID
  reg grant_seen_reg;
  reg [`GSL_AGENT_W-1:0] agent_reg;

  always @(posedge clk) begin
    if (rst || link_rst) begin
      granted_reg <= 1'b0;
    end else if (grant_apply) begin
      granted_reg <= 1'b1;
    end
    if (rst) begin
      agent_reg <= {`GSL_AGENT_W{1'b0}};
    end else if (cfg_root && (ls_reg == `GSL_LS_INIT)) begin
      agent_reg <= cfg_local_agent;
    end else if (grant_apply && !link_rst && !cfg_root) begin
      agent_reg <= xr_grant[`GSL_GR_AGENT];
    end
    grant_seen_reg <= !rst && !link_rst && grant_apply;
  end

  always @(*) begin
    if (started_reg && !rst) begin
      assert (cr_grant_rx == grant_seen_reg);
      assert (cr_agent_id == agent_reg);
    end
  end

  // INDUCTION HELPERS
  wire [CH*CNT_W-1:0] unit_seen = {
    u_credit.seen_snp_reg,
    u_credit.seen_mgt_reg,
    u_credit.seen_dat_reg,
    u_credit.seen_rsp_reg,
    u_credit.seen_req_reg
  };
  wire [CH*CNT_W-1:0] unit_back = {
    u_credit.back_snp_reg,
    u_credit.back_mgt_reg,
    u_credit.back_dat_reg,
    u_credit.back_rsp_reg,
    u_credit.back_req_reg
  };

  always @(*) begin
    if (started_reg && !rst) begin
      assert (ls_reg <= `GSL_LS_RSTPREP);
      assert (!granted_reg || booted);
      assert (granted_reg || (ls_reg <= `GSL_LS_BOOT));
      assert (u_credit.granted_reg == granted_reg);
      assert (u_credit.agent_reg == agent_reg);
    end
  end

  // CREDIT CONSERVATION
  genvar c;
  generate
    for (c = 0; c < CH; c = c + 1) begin : g_chan
      reg [W-1:0] init_reg;
      reg [W:0] inflight_reg;  // scheduled, not yet freed at the receiver
      reg [CNT_W-1:0] freed_reg;  // freed at the receiver since the link reset
      reg [CNT_W-1:0] sent_reg;  // last count delivered in a credit unit
      reg [CNT_W-1:0] pending_reg;  // delivered, applied next cycle
      localparam [W-1:0] GRANT_MAX = (c == 3) ? 15 : 511;  // MGT field is four bits
      wire [W-1:0] credit = credits[W*c+:W];
      wire [2:0] taken = take[3*c+:3];
      wire [1:0] freed = free[2*c+:2];
      wire [CNT_W-1:0] unit_count = cr_cu[CNT_W*c+:CNT_W];
      wire [CNT_W-1:0] link_count = lr_cu[CNT_W*c+:CNT_W];
      wire [CNT_W-1:0] unsent = unit_count - sent_reg;
      wire [CNT_W-1:0] offered = link_count - sent_reg;
      wire [CNT_W+2:0] total = {4'd0, credit} + {2'd0, inflight_reg} + {3'd0, unsent} +
          {3'd0, pending_reg};

      // A message is scheduled only on credits held, and the receiver frees
      // only entries it holds. A credit unit carries a count the receiver has
      // reached and no older one than the last delivered.
      always @(*) begin
        if (started_reg) begin
          assume ({6'd0, taken} <= credit);
          assume ({8'd0, freed} <= inflight_reg);
          if (lr_cu_valid) assume (offered <= unsent);
        end
      end

      always @(posedge clk) begin
        if (rst || link_rst) begin
          init_reg     <= {W{1'b0}};
          inflight_reg <= {(W + 1) {1'b0}};
          freed_reg    <= {CNT_W{1'b0}};
          sent_reg     <= {CNT_W{1'b0}};
          pending_reg  <= {CNT_W{1'b0}};
        end else begin
          if (grant_apply) begin
            init_reg <= grant_init[W*c+:W];
          end
          inflight_reg <= inflight_reg + {{W - 2{1'b0}}, taken} - {{W - 1{1'b0}}, freed};
          freed_reg <= freed_reg + {{CNT_W - 2{1'b0}}, freed};
          pending_reg <= (lr_cu_valid && booted) ? offered : {CNT_W{1'b0}};
          if (lr_cu_valid && booted) begin
            sent_reg <= link_count;
          end
        end
      end

      // INDUCTION HELPERS
      always @(*) begin
        if (started_reg && !rst && ((CHANNEL < 0) || (c == CHANNEL))) begin
          assert (u_credit.g_chan[c].init_reg == init_reg);
          assert (u_credit.g_chan[c].credit_reg == credit);
          assert (init_reg <= GRANT_MAX);
          assert (unit_seen[CNT_W*c+:CNT_W] == sent_reg);
          assert ((u_credit.return_valid_reg ? unit_back[CNT_W*c+:CNT_W] : {CNT_W{1'b0}}) ==
                  pending_reg);
        end
      end

      always @(*) begin
        if (started_reg && !rst && ((CHANNEL < 0) || (c == CHANNEL))) begin
          assert (unit_count == freed_reg);
          assert (credit <= init_reg);
          assert (!u_credit.over[c]);
          // Each term is also bounded on its own, which keeps the induction
          // at full grant width within minutes.
          if (granted_reg) begin
            assert (inflight_reg <= {1'b0, init_reg});
            assert (unsent <= {3'd0, init_reg});
            assert (pending_reg <= {3'd0, init_reg});
            assert (total == {4'd0, init_reg});
          end else begin
            assert (credit == 0);
            assert (inflight_reg == 0);
            assert (unit_count == 0);
            assert (sent_reg == 0);
            assert (pending_reg == 0);
          end
        end
      end
    end
  endgenerate

  // A memory build holds no SNP credits and frees no SNP entry.
  generate
    if (COHERENT == 0) begin : g_memory
      always @(*) begin
        assume (grant_unit1[`GSL_GR_SNP] == 9'd0);
        assume (!rx_free_snp);
      end
    end
  endgenerate

endmodule
