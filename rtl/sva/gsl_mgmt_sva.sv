// Assertions on the link reset of gsl_mgmt.
`include "gsl_defs.vh"

module gsl_mgmt_sva (
    input logic                   clk,
    input logic                   rst,
    input logic                   link_rst,
    input logic [  `GSL_LS_W-1:0] ls_state,
    input logic                   cfg_link_en,
    input logic                   cfg_link_reset,
    input logic                   cfg_rstprep,
    input logic                   pcs_link_up,
    input logic                   lr_init_valid,
    input logic                   lr_init_seen,
    input logic                   lt_retry_limit,
    input logic                   xr_proto_err,
    input logic                   cr_proto_err,
    input logic                   cp_quar_limit,
    input logic                   xr_grant_valid,
    input logic                   xr_grant_root,
    input logic                   cr_grant_rx,
    input logic                   cfg_root,
    input logic                   cp_outstanding,
    input logic                   mg_mgt_pop,
    input logic [`GSL_UNIT_W-1:0] xr_mgt_hdr,
    input logic                   mg_err_retry,
    input logic                   mg_err_link_down,
    input logic                   mg_err_peer_reset,
    input logic                   mg_err_protocol,
    input logic                   mg_err_quar
);

  wire linked = (ls_state != `GSL_LS_DOWN);
  wire after_init = linked && (ls_state != `GSL_LS_INIT);

  // STATE SINCE THE LAST LINK RESET
  wire [7:0] rx_type = xr_mgt_hdr[`GSL_MH_TYPE];
  wire rx_rsp = mg_mgt_pop && !xr_mgt_hdr[`GSL_MH_POISON] && (rx_type == `GSL_MT_RSTPREP_RSP);

  logic rp_started_reg;
  logic rp_answered_reg;
  logic granted_reg;  // a grant was applied since the link reset

  // CAUSES
  wire by_retry = linked && lt_retry_limit;
  wire by_down = linked && !pcs_link_up;
  wire by_disable = linked && !cfg_link_en;
  wire by_peer = after_init && lr_init_valid && !lr_init_seen;
  wire grant_unexpected = (ls_state != `GSL_LS_BOOT) || granted_reg ||
      (xr_grant_root == cfg_root);
  wire by_protocol = linked && (xr_proto_err || cr_proto_err ||
      (xr_grant_valid && grant_unexpected));
  wire by_quar = linked && cp_quar_limit;
  wire by_rstprep = (ls_state == `GSL_LS_RSTPREP) && rp_started_reg && rp_answered_reg &&
      !cp_outstanding;
  wire by_any = by_retry || by_down || by_disable || by_peer || by_protocol || by_quar ||
      by_rstprep || cfg_link_reset;

  always_ff @(posedge clk) begin
    if (rst || by_any) begin
      rp_started_reg  <= 1'b0;
      rp_answered_reg <= 1'b0;
      granted_reg     <= 1'b0;
    end else begin
      if (cr_grant_rx) begin
        granted_reg <= 1'b1;
      end
      if ((ls_state == `GSL_LS_ACTIVE) && cfg_rstprep) begin
        rp_started_reg <= 1'b1;
      end
      if ((ls_state == `GSL_LS_RSTPREP) && rx_rsp) begin
        rp_answered_reg <= 1'b1;
      end
    end
  end

  // LINK RESET
  a_retry_link_reset :
  assert property (@(posedge clk) disable iff (rst) by_retry |=> link_rst && mg_err_retry);

  a_cause_link_reset :
  assert property (@(posedge clk) disable iff (rst) by_any |=> link_rst);

  a_link_reset_cause :
  assert property (@(posedge clk) disable iff (rst) !by_any |=> !link_rst);

  a_link_reset_down :
  assert property (@(posedge clk) disable iff (rst) link_rst |-> ls_state == `GSL_LS_DOWN);

  // ERRORS OF THE CAUSES
  a_err_retry_only :
  assert property (@(posedge clk) disable iff (rst) !by_retry |=> !mg_err_retry);
  a_err_link_down :
  assert property (@(posedge clk) disable iff (rst) by_down |=> mg_err_link_down);
  a_err_link_down_only :
  assert property (@(posedge clk) disable iff (rst) !by_down |=> !mg_err_link_down);
  a_err_peer_reset :
  assert property (@(posedge clk) disable iff (rst) by_peer |=> mg_err_peer_reset);
  a_err_peer_reset_only :
  assert property (@(posedge clk) disable iff (rst) !by_peer |=> !mg_err_peer_reset);
  a_err_quar :
  assert property (@(posedge clk) disable iff (rst) by_quar |=> mg_err_quar);
  a_err_quar_only :
  assert property (@(posedge clk) disable iff (rst) !by_quar |=> !mg_err_quar);
  a_err_protocol :
  assert property (@(posedge clk) disable iff (rst) by_protocol |=> mg_err_protocol);
  a_err_protocol_only :
  assert property (@(posedge clk) disable iff (rst) !by_protocol |=> !mg_err_protocol);

endmodule

bind gsl_mgmt gsl_mgmt_sva u_mgmt_sva (
    .clk              (clk),
    .rst              (rst),
    .link_rst         (link_rst),
    .ls_state         (ls_state),
    .cfg_link_en      (cfg_link_en),
    .cfg_link_reset   (cfg_link_reset),
    .cfg_rstprep      (cfg_rstprep),
    .pcs_link_up      (pcs_link_up),
    .lr_init_valid    (lr_init_valid),
    .lr_init_seen     (lr_init_seen),
    .lt_retry_limit   (lt_retry_limit),
    .xr_proto_err     (xr_proto_err),
    .cr_proto_err     (cr_proto_err),
    .cp_quar_limit    (cp_quar_limit),
    .xr_grant_valid   (xr_grant_valid),
    .xr_grant_root    (xr_grant[`GSL_GR_ROOT]),
    .cr_grant_rx      (cr_grant_rx),
    .cfg_root         (cfg_root),
    .cp_outstanding   (cp_outstanding),
    .mg_mgt_pop       (mg_mgt_pop),
    .xr_mgt_hdr       (xr_mgt_hdr),
    .mg_err_retry     (mg_err_retry),
    .mg_err_link_down (mg_err_link_down),
    .mg_err_peer_reset(mg_err_peer_reset),
    .mg_err_protocol  (mg_err_protocol),
    .mg_err_quar      (mg_err_quar)
);
