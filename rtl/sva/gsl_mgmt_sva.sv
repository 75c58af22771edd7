// Assertions on the link reset and the request retries of gsl_mgmt.
`include "gsl_defs.vh"

module gsl_mgmt_sva #(
    parameter RETRY_W = 16
) (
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
    input logic                   mgt_res_valid,
    input logic                   mgt_res_grant,
    input logic                   mgt_res_stamp,
    input logic [`GSL_UNIT_W-1:0] mgt_res_hdr,
    input logic                   mg_rstprep_rx,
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
  wire rx_good = mg_mgt_pop && !xr_mgt_hdr[`GSL_MH_POISON];
  wire rx_rsp = rx_good && (rx_type == `GSL_MT_RSTPREP_RSP);
  wire rx_req = rx_good && (rx_type == `GSL_MT_RSTPREP_REQ);
  wire rx_cap_req = rx_good && (rx_type == `GSL_MT_CAP_REQ);
  wire rx_cap_rsp = rx_good && (rx_type == `GSL_MT_CAP_RSP);
  wire serving = (ls_state == `GSL_LS_CAP) || (ls_state == `GSL_LS_ACTIVE) ||
      (ls_state == `GSL_LS_RSTPREP);

  wire [7:0] tx_type = mgt_res_hdr[`GSL_MH_TYPE];
  wire tx_mgt = mgt_res_valid && !mgt_res_stamp && (mgt_res_hdr[`GSL_HDR_OP] == `GSL_OP_MGT);
  wire tx_rp_req = tx_mgt && (tx_type == `GSL_MT_RSTPREP_REQ);
  wire tx_rp_rsp = tx_mgt && (tx_type == `GSL_MT_RSTPREP_RSP);
  wire tx_cap_req = tx_mgt && (tx_type == `GSL_MT_CAP_REQ);
  wire tx_cap_rsp = tx_mgt && (tx_type == `GSL_MT_CAP_RSP);

  logic rp_started_reg;
  logic rp_sent_reg;  // an RSTPREP_REQ left since the link reset
  logic rp_answered_reg;
  logic rp_rx_reg;  // an RSTPREP_REQ was received since the link reset
  logic rp_owed_reg;  // the last one received is not yet answered
  logic [3:0] rp_rsp_age_reg;  // cycles since the last RSTPREP_RSP was granted, up to 15
  logic granted_reg;  // a grant was applied since the link reset
  logic [7:0] cap_next_reg;  // capability index being read
  logic cap_open_reg;  // a CAP_REQ for cap_next_reg left, unanswered
  logic [RETRY_W:0] rp_wait_reg;  // cycles since the last RSTPREP_REQ left, unanswered
  logic [RETRY_W:0] cap_wait_reg;  // cycles since the last CAP_REQ left, unanswered
  logic taken_reg;  // an offer was taken in the cycle before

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
      !cp_outstanding && (!rp_rx_reg || (!rp_owed_reg && (rp_rsp_age_reg == 4'd15)));
  wire by_any = by_retry || by_down || by_disable || by_peer || by_protocol || by_quar ||
      by_rstprep || cfg_link_reset;

  wire cap_req_sent = tx_cap_req && mgt_res_grant &&
      (mgt_res_hdr[`GSL_MH_INDEX] == cap_next_reg);
  wire cap_answer = rx_cap_rsp && cap_open_reg && (xr_mgt_hdr[`GSL_MH_INDEX] == cap_next_reg);

  always_ff @(posedge clk) begin
    if (rst || by_any) begin
      rp_started_reg  <= 1'b0;
      rp_sent_reg     <= 1'b0;
      rp_answered_reg <= 1'b0;
      rp_rx_reg       <= 1'b0;
      rp_owed_reg     <= 1'b0;
      granted_reg     <= 1'b0;
      cap_next_reg    <= 8'd0;
      cap_open_reg    <= 1'b0;
    end else begin
      if (cr_grant_rx) begin
        granted_reg <= 1'b1;
      end
      if ((ls_state == `GSL_LS_ACTIVE) && cfg_rstprep) begin
        rp_started_reg <= 1'b1;
      end
      if (tx_rp_req && mgt_res_grant) begin
        rp_sent_reg <= 1'b1;
      end
      if (rx_rsp && rp_sent_reg) begin
        rp_answered_reg <= 1'b1;
      end
      if (rx_req && serving) begin
        rp_rx_reg   <= 1'b1;
        rp_owed_reg <= 1'b1;
      end else if (tx_rp_rsp && mgt_res_grant) begin
        rp_owed_reg <= 1'b0;
      end
      if (cap_req_sent) begin
        cap_open_reg <= 1'b1;
      end
      if (cap_answer) begin
        cap_open_reg <= 1'b0;
        cap_next_reg <= cap_next_reg + 8'd1;
      end
    end
  end

  // RETRY WAITS
  localparam [RETRY_W:0] INTERVAL = {1'b1, {RETRY_W{1'b0}}};
  wire rp_open = rp_sent_reg && !rp_answered_reg;

  always_ff @(posedge clk) begin
    if (rst || by_any || (tx_rp_req && mgt_res_grant) || !rp_open ||
        (ls_state != `GSL_LS_RSTPREP)) begin
      rp_wait_reg <= '0;
    end else if (rp_wait_reg != INTERVAL) begin
      rp_wait_reg <= rp_wait_reg + 1'b1;
    end
    if (rst || by_any || cap_req_sent || cap_answer || !cap_open_reg) begin
      cap_wait_reg <= '0;
    end else if ((ls_state == `GSL_LS_CAP) && (cap_wait_reg != INTERVAL)) begin
      cap_wait_reg <= cap_wait_reg + 1'b1;
    end
    if (rst || by_any || (tx_rp_rsp && mgt_res_grant)) begin
      rp_rsp_age_reg <= 4'd0;
    end else if (rp_rsp_age_reg != 4'd15) begin
      rp_rsp_age_reg <= rp_rsp_age_reg + 4'd1;
    end
    taken_reg <= mgt_res_valid && mgt_res_grant;
  end

  // REQUESTS KEPT
  a_rstprep_req_kept :
  assert property (@(posedge clk) disable iff (rst) rx_req && serving && !by_any |=>
                   (ls_state == `GSL_LS_RSTPREP) && mg_rstprep_rx);

  a_cap_req_not_in_boot :
  assert property (@(posedge clk) disable iff (rst) rx_cap_req |-> ls_state != `GSL_LS_BOOT);

  // RETRIES
  // A request is offered again exactly when 2^RETRY_W cycles have passed
  // without its answer, or as soon as the offer port is free after that, and
  // only answers may go ahead of it. The port is empty for one cycle after
  // each grant.
  a_rstprep_retry_late :
  assert property (@(posedge clk) disable iff (rst) tx_rp_req && rp_open |->
                   rp_wait_reg == INTERVAL);

  a_rstprep_retry :
  assert property (@(posedge clk) disable iff (rst) rp_wait_reg == INTERVAL |->
                   (mgt_res_valid && (tx_rp_req || tx_rp_rsp || tx_cap_rsp)) || taken_reg);

  a_cap_retry_late :
  assert property (@(posedge clk) disable iff (rst)
                   tx_cap_req && cap_open_reg && (mgt_res_hdr[`GSL_MH_INDEX] == cap_next_reg) |->
                   cap_wait_reg == INTERVAL);

  a_cap_retry :
  assert property (@(posedge clk) disable iff (rst)
                   cap_wait_reg == INTERVAL && ls_state == `GSL_LS_CAP |->
                   (mgt_res_valid && (tx_cap_rsp ||
                    (tx_cap_req && (mgt_res_hdr[`GSL_MH_INDEX] == cap_next_reg)))) ||
                   taken_reg);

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

bind gsl_mgmt gsl_mgmt_sva #(
    .RETRY_W(RETRY_W)
) u_mgmt_sva (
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
    .mgt_res_valid    (mgt_res_valid),
    .mgt_res_grant    (mgt_res_grant),
    .mgt_res_stamp    (mgt_res_stamp),
    .mgt_res_hdr      (mgt_res_hdr[`GSL_UNIT_W-1:0]),
    .mg_rstprep_rx    (mg_rstprep_rx),
    .mg_err_retry     (mg_err_retry),
    .mg_err_link_down (mg_err_link_down),
    .mg_err_peer_reset(mg_err_peer_reset),
    .mg_err_protocol  (mg_err_protocol),
    .mg_err_quar      (mg_err_quar)
);
