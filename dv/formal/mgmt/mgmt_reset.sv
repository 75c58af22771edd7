// gsl_mgmt with free inputs, checked for the link reset, its causes and request retries.
`include "gsl_defs.vh"
module mgmt_reset (
    input wire                      clk,
    // CONFIG
    input wire                      cfg_link_en,
    input wire                      cfg_root,
    input wire                      cfg_link_reset,
    input wire                      cfg_rstprep,
    input wire [  `GSL_AGENT_W-1:0] cfg_peer_agent,
    input wire [              15:0] cfg_resp_lifetime,
    input wire [              15:0] cfg_link_hold,
    input wire                      pcs_link_up,
    // LINK LAYER
    input wire                      lr_init_valid,
    input wire                      lr_init_seen,
    input wire                      lr_init_root,
    input wire                      lt_init_sent,
    input wire                      lr_peer_ack_valid,
    // LINK RESET CAUSES
    input wire                      lt_retry_limit,
    input wire                      xr_proto_err,
    input wire                      cr_proto_err,
    input wire                      cp_quar_limit,
    // BOOTSTRAP
    input wire                      xr_grant_valid,
    input wire [             127:0] xr_grant,
    input wire                      cr_grant_rx,
    input wire [   `GSL_UNIT_W-1:0] cr_grant_cred,
    input wire [  `GSL_AGENT_W-1:0] cr_agent_id,
    input wire                      xr_empty,
    input wire                      ex_drained,
    input wire                      cp_outstanding,
    // MGT PORTS
    input wire                      xr_mgt_valid,
    input wire [   `GSL_UNIT_W-1:0] xr_mgt_hdr,
    input wire [             191:0] xr_mgt_pay,
    input wire                      xr_mgt_replayed,
    input wire                      mgt_res_grant,
    input wire                      tm_req_valid,
    input wire [   `GSL_UNIT_W-1:0] tm_req_hdr,
    input wire [             191:0] tm_req_inl,
    input wire [               1:0] tm_req_inl_units
);

  reg  started = 1'b0;
  wire rst = !started;

  always @(posedge clk) begin
    started <= 1'b1;
  end

  // UNIT
  wire                    link_rst;
  wire [   `GSL_LS_W-1:0] ls_state;
  wire                    mg_init_seen;
  wire                    mg_init_echo;
  wire                    mg_mgt_pop;
  wire                    mgt_res_valid;
  wire [           127:0] mgt_res_hdr;
  wire [             1:0] mgt_res_hdr_units;
  wire [           191:0] mgt_res_inl;
  wire [             1:0] mgt_res_inl_units;
  wire                    mgt_res_row_en;
  wire                    mgt_res_row_be;
  wire [             7:0] mgt_res_row;
  wire [   `GSL_CH_W-1:0] mgt_res_chan;
  wire [   `GSL_MC_W-1:0] mgt_res_class;
  wire                    mgt_res_stamp;
  wire                    mg_tm_grant;
  wire                    mg_tsync_valid;
  wire [ `GSL_UNIT_W-1:0] mg_tsync_hdr;
  wire [           191:0] mg_tsync_pay;
  wire [ `GSL_UNIT_W-1:0] mg_peer_cap0;
  wire [ `GSL_UNIT_W-1:0] mg_peer_cap1;
  wire                    mg_rstprep_rx;
  wire                    mg_err_peer_reset;
  wire                    mg_err_link_down;
  wire                    mg_err_protocol;
  wire                    mg_err_retry;
  wire                    mg_err_quar;
  wire                    mg_mgt_poison;
  wire                    mg_mgt_unknown;

  // A short retry interval, so the proof reaches it.
  localparam RETRY_W = 3;
  localparam [RETRY_W:0] INTERVAL = {1'b1, {RETRY_W{1'b0}}};

  gsl_mgmt #(
      .RETRY_W(RETRY_W)
  ) u_mgmt (
      .clk              (clk),
      .rst              (rst),
      .cfg_link_en      (cfg_link_en),
      .cfg_root         (cfg_root),
      .cfg_link_reset   (cfg_link_reset),
      .cfg_rstprep      (cfg_rstprep),
      .cfg_peer_agent   (cfg_peer_agent),
      .cfg_resp_lifetime(cfg_resp_lifetime),
      .cfg_link_hold    (cfg_link_hold),
      .pcs_link_up      (pcs_link_up),
      .link_rst         (link_rst),
      .ls_state         (ls_state),
      .mg_init_seen     (mg_init_seen),
      .mg_init_echo     (mg_init_echo),
      .lr_init_valid    (lr_init_valid),
      .lr_init_seen     (lr_init_seen),
      .lr_init_root     (lr_init_root),
      .lt_init_sent     (lt_init_sent),
      .lr_peer_ack_valid(lr_peer_ack_valid),
      .lt_retry_limit   (lt_retry_limit),
      .xr_proto_err     (xr_proto_err),
      .cr_proto_err     (cr_proto_err),
      .cp_quar_limit    (cp_quar_limit),
      .xr_grant_valid   (xr_grant_valid),
      .xr_grant         (xr_grant),
      .cr_grant_rx      (cr_grant_rx),
      .cr_grant_cred    (cr_grant_cred),
      .cr_agent_id      (cr_agent_id),
      .xr_empty         (xr_empty),
      .ex_drained       (ex_drained),
      .cp_outstanding   (cp_outstanding),
      .xr_mgt_valid     (xr_mgt_valid),
      .xr_mgt_hdr       (xr_mgt_hdr),
      .xr_mgt_pay       (xr_mgt_pay),
      .xr_mgt_replayed  (xr_mgt_replayed),
      .mg_mgt_pop       (mg_mgt_pop),
      .mgt_res_valid    (mgt_res_valid),
      .mgt_res_hdr      (mgt_res_hdr),
      .mgt_res_hdr_units(mgt_res_hdr_units),
      .mgt_res_inl      (mgt_res_inl),
      .mgt_res_inl_units(mgt_res_inl_units),
      .mgt_res_row_en   (mgt_res_row_en),
      .mgt_res_row_be   (mgt_res_row_be),
      .mgt_res_row      (mgt_res_row),
      .mgt_res_chan     (mgt_res_chan),
      .mgt_res_class    (mgt_res_class),
      .mgt_res_grant    (mgt_res_grant),
      .mgt_res_stamp    (mgt_res_stamp),
      .tm_req_valid     (tm_req_valid),
      .tm_req_hdr       (tm_req_hdr),
      .tm_req_inl       (tm_req_inl),
      .tm_req_inl_units (tm_req_inl_units),
      .mg_tm_grant      (mg_tm_grant),
      .mg_tsync_valid   (mg_tsync_valid),
      .mg_tsync_hdr     (mg_tsync_hdr),
      .mg_tsync_pay     (mg_tsync_pay),
      .mg_peer_cap0     (mg_peer_cap0),
      .mg_peer_cap1     (mg_peer_cap1),
      .mg_rstprep_rx    (mg_rstprep_rx),
      .mg_err_peer_reset(mg_err_peer_reset),
      .mg_err_link_down (mg_err_link_down),
      .mg_err_protocol  (mg_err_protocol),
      .mg_err_retry     (mg_err_retry),
      .mg_err_quar      (mg_err_quar),
      .mg_mgt_poison    (mg_mgt_poison),
      .mg_mgt_unknown   (mg_mgt_unknown)
  );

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

  reg rp_started_reg;
  reg rp_sent_reg;  // an RSTPREP_REQ left since the link reset
  reg rp_answered_reg;
  reg rp_rx_reg;  // an RSTPREP_REQ was received since the link reset
  reg rp_owed_reg;  // the last one received is not yet answered
  reg [3:0] rp_rsp_age_reg;  // cycles since the last RSTPREP_RSP was granted, up to 15
  reg granted_reg;  // a grant was applied since the link reset
  reg [7:0] cap_next_reg;  // capability index being read
  reg cap_open_reg;  // a CAP_REQ for cap_next_reg left, unanswered
  reg [RETRY_W:0] rp_wait_reg;  // cycles since the last RSTPREP_REQ left, unanswered
  reg [RETRY_W:0] cap_wait_reg;  // cycles since the last CAP_REQ left, unanswered
  reg rp_kept_reg;  // an RSTPREP_REQ was taken in the cycle before
  reg cap_boot_reg;  // a CAP_REQ was taken in BOOT
  reg taken_reg;  // an offer was taken in the cycle before

  // CAUSES
  wire linked = (ls_state != `GSL_LS_DOWN);
  wire after_init = linked && (ls_state != `GSL_LS_INIT);
  wire by_retry = linked && lt_retry_limit;
  wire by_down = linked && !pcs_link_up;
  wire by_disable = linked && !cfg_link_en;
  wire by_peer = after_init && lr_init_valid && !lr_init_seen;
  wire grant_unexpected = (ls_state != `GSL_LS_BOOT) || granted_reg ||
      (xr_grant[`GSL_GR_ROOT] == cfg_root);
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

  always @(posedge clk) begin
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
  wire rp_open = rp_sent_reg && !rp_answered_reg;

  always @(posedge clk) begin
    if (rst || by_any || (tx_rp_req && mgt_res_grant) || !rp_open ||
        (ls_state != `GSL_LS_RSTPREP)) begin
      rp_wait_reg <= {(RETRY_W + 1) {1'b0}};
    end else if (rp_wait_reg != INTERVAL) begin
      rp_wait_reg <= rp_wait_reg + 1'b1;
    end
    if (rst || by_any || cap_req_sent || cap_answer || !cap_open_reg) begin
      cap_wait_reg <= {(RETRY_W + 1) {1'b0}};
    end else if ((ls_state == `GSL_LS_CAP) && (cap_wait_reg != INTERVAL)) begin
      cap_wait_reg <= cap_wait_reg + 1'b1;
    end
    rp_kept_reg <= !rst && rx_req && serving && !by_any;
    cap_boot_reg <= !rst && rx_cap_req && (ls_state == `GSL_LS_BOOT);
    if (rst || by_any || (tx_rp_rsp && mgt_res_grant)) begin
      rp_rsp_age_reg <= 4'd0;
    end else if (rp_rsp_age_reg != 4'd15) begin
      rp_rsp_age_reg <= rp_rsp_age_reg + 4'd1;
    end
    taken_reg <= mgt_res_valid && mgt_res_grant;
  end

  reg [7:0] cause_reg;  // causes of the cycle before

  always @(posedge clk) begin
    if (rst) begin
      cause_reg <= 8'd0;
    end else begin
      cause_reg <= {
        by_retry, by_down, by_disable, by_peer, by_protocol, by_quar, by_rstprep, cfg_link_reset
      };
    end
  end

  // PROPERTIES
  // Every cause raises the link reset in the next cycle, which returns the
  // link to DOWN and records the cause's error, and no link reset comes
  // without a cause.
  always @(*) begin
    if (started) begin
      assert (link_rst == (cause_reg != 8'd0));
      if (link_rst) begin
        assert (ls_state == `GSL_LS_DOWN);
      end
      assert (mg_err_retry == cause_reg[7]);
      assert (mg_err_link_down == cause_reg[6]);
      assert (mg_err_peer_reset == cause_reg[4]);
      assert (mg_err_protocol == cause_reg[3]);
      assert (mg_err_quar == cause_reg[2]);
    end
  end

  // An RSTPREP_REQ taken in CAP, ACTIVE or RSTPREP leads to RSTPREP with
  // RSTPREP_RX set, and a CAP_REQ is not taken in BOOT. A request is offered
  // again exactly when the retry interval has passed without its answer, or
  // as soon as the offer port is free after that, and only answers may go
  // ahead of it. The port is empty for one cycle after each grant.
  always @(*) begin
    if (started) begin
      if (rp_kept_reg) begin
        assert (ls_state == `GSL_LS_RSTPREP && mg_rstprep_rx);
      end
      assert (!cap_boot_reg);
      if (tx_rp_req && rp_open) begin
        assert (rp_wait_reg == INTERVAL);
      end
      if (rp_wait_reg == INTERVAL) begin
        assert ((mgt_res_valid && (tx_rp_req || tx_rp_rsp || tx_cap_rsp)) || taken_reg);
      end
      if (tx_cap_req && cap_open_reg && (mgt_res_hdr[`GSL_MH_INDEX] == cap_next_reg)) begin
        assert (cap_wait_reg == INTERVAL);
      end
      if (cap_wait_reg == INTERVAL && ls_state == `GSL_LS_CAP) begin
        assert ((mgt_res_valid && (tx_cap_rsp ||
                 (tx_cap_req && (mgt_res_hdr[`GSL_MH_INDEX] == cap_next_reg)))) || taken_reg);
      end
    end
  end

endmodule
