// Assertions for the credit counters.
`include "gsl_defs.vh"

module gsl_credit_sva (
    input logic                    clk,
    input logic                    rst,
    input logic                    link_rst,
    input logic [             1:0] xt_take_req,
    input logic [             2:0] xt_take_rsp,
    input logic [             1:0] xt_take_dat,
    input logic                    xt_take_mgt,
    input logic                    xt_take_snp,
    input logic [ `GSL_CRED_W-1:0] cr_req,
    input logic [ `GSL_CRED_W-1:0] cr_rsp,
    input logic [ `GSL_CRED_W-1:0] cr_dat,
    input logic [             3:0] cr_mgt,
    input logic [ `GSL_CRED_W-1:0] cr_snp,
    input logic [ `GSL_CRED_W-1:0] init_req,
    input logic [ `GSL_CRED_W-1:0] init_rsp,
    input logic [ `GSL_CRED_W-1:0] init_dat,
    input logic [ `GSL_CRED_W-1:0] init_mgt,
    input logic [ `GSL_CRED_W-1:0] init_snp,
    input logic                    cr_grant_rx,
    input logic [   `GSL_LS_W-1:0] ls_state,
    input logic [`GSL_AGENT_W-1:0] cfg_local_agent,
    input logic                    granted,
    input logic                    agent_take_local,
    input logic                    agent_take_grant,
    input logic [`GSL_AGENT_W-1:0] grant_agent,
    input logic [`GSL_AGENT_W-1:0] agent,
    input logic [`GSL_AGENT_W-1:0] cr_agent_id,
    input logic [             1:0] rx_free_req,
    input logic                    rx_free_rsp,
    input logic                    rx_free_dat,
    input logic                    rx_free_mgt,
    input logic [ `GSL_UNIT_W-1:0] cr_cu
);

  // CREDITS WITHIN THE GRANT
  a_req_max :
  assert property (@(posedge clk) disable iff (rst) cr_req <= init_req);
  a_rsp_max :
  assert property (@(posedge clk) disable iff (rst) cr_rsp <= init_rsp);
  a_dat_max :
  assert property (@(posedge clk) disable iff (rst) cr_dat <= init_dat);
  a_mgt_max :
  assert property (@(posedge clk) disable iff (rst) {5'd0, cr_mgt} <= init_mgt);
  a_snp_max :
  assert property (@(posedge clk) disable iff (rst) cr_snp <= init_snp);

  // TAKES WITHIN THE CREDITS
  a_req_take :
  assert property (@(posedge clk) disable iff (rst || link_rst) {7'd0, xt_take_req} <= cr_req);
  a_rsp_take :
  assert property (@(posedge clk) disable iff (rst || link_rst) {6'd0, xt_take_rsp} <= cr_rsp);
  a_dat_take :
  assert property (@(posedge clk) disable iff (rst || link_rst) {7'd0, xt_take_dat} <= cr_dat);
  a_mgt_take :
  assert property (@(posedge clk) disable iff (rst || link_rst) {3'd0, xt_take_mgt} <= cr_mgt);
  a_snp_take :
  assert property (@(posedge clk) disable iff (rst || link_rst) {8'd0, xt_take_snp} <= cr_snp);

  // NOTHING BEFORE THE GRANT
  a_zero_before_grant :
  assert property (@(posedge clk) disable iff (rst)
      !granted |-> (cr_req == 0) && (cr_rsp == 0) && (cr_dat == 0) && (cr_mgt == 0) && (cr_snp == 0));

  // AGENT ID FROM INIT OR THE APPLIED GRANT ONLY
  a_agent_local :
  assert property (@(posedge clk) disable iff (rst) agent_take_local |=> (agent == $past(
      cfg_local_agent
  )));
  a_agent_set :
  assert property (@(posedge clk) disable iff (rst) agent_take_grant |=> (agent == $past(
      grant_agent
  )));
  a_agent_kept :
  assert property (@(posedge clk) disable iff (rst)
      !(agent_take_local || agent_take_grant) |=> $stable(
      agent
  ));
  a_agent_in_use :
  assert property (@(posedge clk) disable iff (rst) cr_agent_id == agent);
  a_agent_fixed_after_boot :
  assert property (@(posedge clk) disable iff (rst)
      (ls_state == `GSL_LS_CAP) || (ls_state == `GSL_LS_ACTIVE) || (ls_state == `GSL_LS_RSTPREP)
      |=> $stable(
      cr_agent_id
  ));

  // EVERY FREE COUNTED ONCE, IN THE NEXT CYCLE
  a_freed_count :
  assert property (@(posedge clk) disable iff (rst || link_rst) 1'b1 |=> (cr_cu[11:0] == $past(
      cr_cu[11:0]
  ) + $past(
      {10'd0, rx_free_req}
  )) && (cr_cu[23:12] == $past(
      cr_cu[23:12]
  ) + $past(
      {11'd0, rx_free_rsp}
  )) && (cr_cu[35:24] == $past(
      cr_cu[35:24]
  ) + $past(
      {11'd0, rx_free_dat}
  )) && (cr_cu[47:36] == $past(
      cr_cu[47:36]
  ) + $past(
      {11'd0, rx_free_mgt}
  )));

  a_grant_pulse :
  assert property (@(posedge clk) disable iff (rst) cr_grant_rx |=> !cr_grant_rx);

endmodule

bind gsl_credit gsl_credit_sva u_credit_sva (
    .clk             (clk),
    .rst             (rst),
    .link_rst        (link_rst),
    .xt_take_req     (xt_take_req),
    .xt_take_rsp     (xt_take_rsp),
    .xt_take_dat     (xt_take_dat),
    .xt_take_mgt     (xt_take_mgt),
    .xt_take_snp     (xt_take_snp),
    .cr_req          (cr_req),
    .cr_rsp          (cr_rsp),
    .cr_dat          (cr_dat),
    .cr_mgt          (cr_mgt),
    .cr_snp          (cr_snp),
    .init_req        (g_chan[0].init_reg),
    .init_rsp        (g_chan[1].init_reg),
    .init_dat        (g_chan[2].init_reg),
    .init_mgt        (g_chan[3].init_reg),
    .init_snp        (g_chan[4].init_reg),
    .cr_grant_rx     (cr_grant_rx),
    .ls_state        (ls_state),
    .cfg_local_agent (cfg_local_agent),
    .granted         (granted_reg),
    .agent_take_local(agent_take_local),
    .agent_take_grant(agent_take_grant),
    .grant_agent     (grant_agent),
    .agent           (agent_reg),
    .cr_agent_id     (cr_agent_id),
    .rx_free_req     (rx_free_req),
    .rx_free_rsp     (rx_free_rsp),
    .rx_free_dat     (rx_free_dat),
    .rx_free_mgt     (rx_free_mgt),
    .cr_cu           (cr_cu)
);
