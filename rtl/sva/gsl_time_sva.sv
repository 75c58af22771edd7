// Assertions for the timebase and the time-sync exchange.
`include "gsl_defs.vh"

module gsl_time_sva #(
    parameter MGT_DEPTH = 4
) (
    input logic       clk,
    input logic       rst,
    input logic       link_rst,
    input logic       cfg_root,
    input logic       offer_reg,
    input logic       open_reg,
    input logic       busy_reg,
    input logic       stamp_wait_reg,
    input logic       sent_reg,
    input logic       apply_reg,
    input logic       locked_reg,
    input logic       mg_tm_grant,
    input logic       take_rsp,
    input logic       take_req,
    input logic [1:0] updates_reg,
    input logic [1:0] limb_reg,
    input logic       xr_tsync_push,
    input logic       stamp_pop_reg,
    input logic       mg_tsync_valid
);

  // EXCHANGE HANDSHAKE
  a_grant_offered :
  assert property (@(posedge clk) disable iff (rst) mg_tm_grant |-> offer_reg);
  a_offer_held :
  assert property (@(posedge clk) disable iff (rst || link_rst)
                   offer_reg && !mg_tm_grant && !cfg_root |=> offer_reg);
  a_one_stamp_state :
  assert property (@(posedge clk) disable iff (rst) !(stamp_wait_reg && sent_reg));
  a_rsp_needs_t1 :
  assert property (@(posedge clk) disable iff (rst) take_rsp |-> sent_reg && open_reg);
  a_roles :
  assert property (@(posedge clk) disable iff (rst) !(take_rsp && take_req));

  // ALU
  a_limb_range :
  assert property (@(posedge clk) disable iff (rst) limb_reg != 2'd3);
  a_take_idle :
  assert property (@(posedge clk) disable iff (rst) (take_rsp || take_req) |-> !busy_reg);
  a_apply_pulse :
  assert property (@(posedge clk) disable iff (rst) apply_reg |=> !apply_reg);
  a_updates_range :
  assert property (@(posedge clk) disable iff (rst) updates_reg != 2'd3);

  // ONE STAMP PER QUEUED MESSAGE
  int stamps;

  always @(posedge clk) begin
    if (rst || link_rst) begin
      stamps <= 0;
    end else begin
      stamps <= stamps + int'(xr_tsync_push) - int'(stamp_pop_reg);
    end
  end

  a_stamp_room :
  assert property (@(posedge clk) disable iff (rst || link_rst)
                   xr_tsync_push |-> (stamps < MGT_DEPTH) || stamp_pop_reg);
  a_stamp_held :
  assert property (@(posedge clk) disable iff (rst || link_rst) stamp_pop_reg |-> stamps > 0);
  a_message_stamped :
  assert property (@(posedge clk) disable iff (rst || link_rst) mg_tsync_valid |-> stamp_pop_reg);

  // LOCK AND RESETS
  a_root_unlocked :
  assert property (@(posedge clk) disable iff (rst) cfg_root |=> !locked_reg || !cfg_root);
  a_link_reset_clears :
  assert property (@(posedge clk) disable iff (rst)
                   link_rst |=> !locked_reg && !open_reg && !busy_reg);

endmodule

bind gsl_time gsl_time_sva #(
    .MGT_DEPTH(MGT_DEPTH)
) u_time_sva (
    .clk           (clk),
    .rst           (rst),
    .link_rst      (link_rst),
    .cfg_root      (cfg_root),
    .offer_reg     (offer_reg),
    .open_reg      (open_reg),
    .busy_reg      (busy_reg),
    .stamp_wait_reg(stamp_wait_reg),
    .sent_reg      (sent_reg),
    .apply_reg     (apply_reg),
    .locked_reg    (locked_reg),
    .mg_tm_grant   (mg_tm_grant),
    .take_rsp      (take_rsp),
    .take_req      (take_req),
    .updates_reg   (updates_reg),
    .limb_reg      (limb_reg),
    .xr_tsync_push (xr_tsync_push),
    .stamp_pop_reg (stamp_pop_reg),
    .mg_tsync_valid(mg_tsync_valid)
);
