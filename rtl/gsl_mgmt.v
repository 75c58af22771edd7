// Link state machine, capability exchange, reset-prepare and MGT messages.
`include "gsl_defs.vh"
module gsl_mgmt #(
    parameter COHERENT     = 0,
    parameter TAGS         = 512,
    parameter REPLAY_DEPTH = 256,
    parameter RETRY_W      = `GSL_MGT_RETRY_W
) (
    input  wire                        clk,
    input  wire                        rst,
    // CONFIG
    input  wire                        cfg_link_en,
    input  wire                        cfg_root,
    input  wire                        cfg_link_reset,
    input  wire                        cfg_rstprep,
    input  wire [  `GSL_AGENT_W-1:0]  cfg_peer_agent,
    input  wire [                15:0] cfg_resp_lifetime,
    input  wire [                15:0] cfg_link_hold,
    input  wire                        pcs_link_up,
    // LINK STATE
    output wire                        link_rst,
    output wire [     `GSL_LS_W-1:0]  ls_state,
    output wire                        mg_init_seen,
    output wire                        mg_init_echo,
    input  wire                        lr_init_valid,
    input  wire                        lr_init_seen,
    input  wire                        lr_init_root,
    input  wire                        lt_init_sent,
    input  wire                        lr_peer_ack_valid,
    // LINK RESET CAUSES
    input  wire                        lt_retry_limit,
    input  wire                        xr_proto_err,
    input  wire                        cr_proto_err,
    input  wire                        cp_quar_limit,
    // BOOTSTRAP
    input  wire                        xr_grant_valid,
    input  wire [               127:0] xr_grant,
    input  wire                        cr_grant_rx,
    input  wire [   `GSL_UNIT_W-1:0]  cr_grant_cred,
    input  wire [  `GSL_AGENT_W-1:0]  cr_agent_id,
    input  wire                        xr_empty,
    input  wire                        ex_drained,
    input  wire                        cp_outstanding,
    // MGT INGRESS
    input  wire                        xr_mgt_valid,
    input  wire [   `GSL_UNIT_W-1:0]  xr_mgt_hdr,
    input  wire [               191:0] xr_mgt_pay,
    input  wire                        xr_mgt_replayed,
    output wire                        mg_mgt_pop,
    // RESERVATION, MGT
    output wire                        mgt_res_valid,
    output wire [               127:0] mgt_res_hdr,
    output wire [                 1:0] mgt_res_hdr_units,
    output wire [               191:0] mgt_res_inl,
    output wire [                 1:0] mgt_res_inl_units,
    output wire                        mgt_res_row_en,
    output wire                        mgt_res_row_be,
    output wire [                 7:0] mgt_res_row,
    output wire [     `GSL_CH_W-1:0]  mgt_res_chan,
    output wire [     `GSL_MC_W-1:0]  mgt_res_class,
    input  wire                        mgt_res_grant,
    output wire                        mgt_res_stamp,
    // TIMEBASE MESSAGES
    input  wire                        tm_req_valid,
    input  wire [   `GSL_UNIT_W-1:0]  tm_req_hdr,
    input  wire [               191:0] tm_req_inl,
    input  wire [                 1:0] tm_req_inl_units,
    output wire                        mg_tm_grant,
    output wire                        mg_tsync_valid,
    output wire [   `GSL_UNIT_W-1:0]  mg_tsync_hdr,
    output wire [               191:0] mg_tsync_pay,
    // STATUS AND EVENTS
    output wire [   `GSL_UNIT_W-1:0]  mg_peer_cap0,
    output wire [   `GSL_UNIT_W-1:0]  mg_peer_cap1,
    output wire                        mg_rstprep_rx,
    output wire                        mg_err_peer_reset,
    output wire                        mg_err_link_down,
    output wire                        mg_err_protocol,
    output wire                        mg_err_retry,
    output wire                        mg_err_quar,
    output wire                        mg_mgt_poison,
    output wire                        mg_mgt_unknown
);

  localparam INIT_TAIL = 4'd8;
  localparam CAP_LAST_INDEX = 8'd1;
  localparam [3:0] RSP_LEFT = 4'd15;
  localparam integer TAG_BITS = $clog2(TAGS);
  localparam integer REPLAY_BITS = $clog2(REPLAY_DEPTH);
  localparam [3:0] TAG_LOG2 = TAG_BITS[3:0];
  localparam [3:0] REPLAY_LOG2 = REPLAY_BITS[3:0];

  // message kinds offered on the MGT port
  localparam MSG_NONE = 3'd0;
  localparam MSG_GRANT = 3'd1;
  localparam MSG_CAP_REQ = 3'd2;
  localparam MSG_CAP_RSP = 3'd3;
  localparam MSG_RP_REQ = 3'd4;
  localparam MSG_RP_RSP = 3'd5;
  localparam MSG_TIME = 3'd6;

  // STATE
  reg [`GSL_LS_W-1:0] state_reg;
  reg [`GSL_LS_W-1:0] state_next;
  reg                 link_rst_reg;
  reg                 seen_reg;
  reg                 peer_seen_reg;
  reg [          3:0] tail_reg;
  reg [         15:0] hold_reg;  // cycles in DOWN with the link enabled and up
  reg                 peer_linked_reg;  // an idle or protocol flit came after INIT
  reg                 echo_reg;
  reg                 grant_sent_reg;
  reg                 grant_rx_reg;
  reg [          7:0] cap_index_reg;
  reg                 cap_wait_reg;
  reg [`GSL_UNIT_W-1:0] cap0_reg;
  reg [`GSL_UNIT_W-1:0] cap1_reg;
  reg                 rp_local_reg;
  reg                 rp_rx_reg;
  reg                 rp_req_sent_reg;
  reg                 rp_rsp_sent_reg;
  reg                 rp_rsp_rx_reg;
  reg [          3:0] rp_rsp_age_reg;  // cycles since RSTPREP_RSP was granted
  reg                 cap_rsp_pend_reg;
  reg [          7:0] cap_rsp_index_reg;
  reg [  RETRY_W-1:0] retry_reg;  // cycles without the answer to a request
  reg [          2:0] offer_reg;
  reg [        127:0] offer_hdr_reg;
  reg [        191:0] offer_inl_reg;
  reg [          1:0] offer_inl_units_reg;
  reg                 err_peer_reset_reg;
  reg                 err_link_down_reg;
  reg                 err_protocol_reg;
  reg                 err_retry_reg;
  reg                 err_quar_reg;
  reg                 mgt_poison_reg;
  reg                 mgt_unknown_reg;
  reg                 tsync_valid_reg;
  reg [`GSL_UNIT_W-1:0] tsync_hdr_reg;
  reg [        191:0] tsync_pay_reg;

  wire after_init = (state_reg == `GSL_LS_BOOT) || (state_reg == `GSL_LS_CAP) ||
      (state_reg == `GSL_LS_ACTIVE) || (state_reg == `GSL_LS_RSTPREP);
  wire serving = (state_reg == `GSL_LS_CAP) || (state_reg == `GSL_LS_ACTIVE) ||
      (state_reg == `GSL_LS_RSTPREP);

  // GRANT CHECKS
  wire grant_from_root = xr_grant[`GSL_GR_ROOT];
  wire grant_unexpected = xr_grant_valid &&
      ((state_reg != `GSL_LS_BOOT) || grant_rx_reg || (grant_from_root == cfg_root));

  // LINK RESET CAUSES
  wire cause_down = (state_reg != `GSL_LS_DOWN) && !pcs_link_up;
  wire cause_disable = (state_reg != `GSL_LS_DOWN) && !cfg_link_en;
  wire cause_peer = after_init && lr_init_valid && !lr_init_seen;
  wire cause_protocol = (state_reg != `GSL_LS_DOWN) &&
      (xr_proto_err || cr_proto_err || grant_unexpected);
  wire cause_retry = (state_reg != `GSL_LS_DOWN) && lt_retry_limit;
  wire cause_quar = (state_reg != `GSL_LS_DOWN) && cp_quar_limit;
  wire rp_rx_answered = !rp_rx_reg || (rp_rsp_sent_reg && (rp_rsp_age_reg == RSP_LEFT));
  wire cause_rstprep = (state_reg == `GSL_LS_RSTPREP) && rp_local_reg && rp_rsp_rx_reg &&
      !cp_outstanding && rp_rx_answered;
  wire link_rst_now = cause_down || cause_disable || cause_peer || cause_protocol ||
      cause_retry || cause_quar || cause_rstprep || cfg_link_reset;

  // MGT INGRESS DECODE
  wire [7:0] rx_type = xr_mgt_hdr[`GSL_MH_TYPE];
  wire rx_poison = xr_mgt_hdr[`GSL_MH_POISON];
  wire rx_cap_req = (rx_type == `GSL_MT_CAP_REQ);
  wire rx_cap_rsp = (rx_type == `GSL_MT_CAP_RSP);
  wire rx_rp_req = (rx_type == `GSL_MT_RSTPREP_REQ);
  wire rx_rp_rsp = (rx_type == `GSL_MT_RSTPREP_RSP);
  wire rx_tsync = (rx_type == `GSL_MT_TSYNC_REQ) || (rx_type == `GSL_MT_TSYNC_RSP);
  wire rx_known = rx_cap_req || rx_cap_rsp || rx_rp_req || rx_rp_rsp || rx_tsync;

  // A capability request waits in ingress while an earlier response is still
  // pending, and in BOOT. The root enters CAP three cycles after the
  // endpoint's GRANT, which is as early as a request in the next flit is taken.
  wire rx_hold = !rx_poison && rx_cap_req && (cap_rsp_pend_reg || (state_reg == `GSL_LS_BOOT));
  wire rx_take = xr_mgt_valid && !rx_hold && !link_rst_reg;

  // OWN CAPABILITY VECTORS
  wire [`GSL_UNIT_W-1:0] own_cap0 = {
    37'd0, cr_agent_id, REPLAY_LOG2, TAG_LOG2, (COHERENT != 0), 4'd0, `GSL_PROTO_VERSION
  };
  wire [`GSL_UNIT_W-1:0] own_cap1 = {32'd0, cfg_resp_lifetime, 13'd0, (COHERENT != 0), 1'b1, 1'b1};

  // REQUEST RETRY
  // A request whose answer has not come after 2^RETRY_W cycles is sent again,
  // because a poisoned request or answer is dropped without a reply.
  wire retry_wait = ((state_reg == `GSL_LS_CAP) && cap_wait_reg) ||
      ((state_reg == `GSL_LS_RSTPREP) && rp_req_sent_reg && !rp_rsp_rx_reg);
  wire retry_due = (retry_reg == {RETRY_W{1'b1}});

  // NEXT MESSAGE TO OFFER
  reg [2:0] pick;
  always @(*) begin
    pick = MSG_NONE;
    if (state_reg == `GSL_LS_BOOT && !grant_sent_reg && xr_empty && ex_drained &&
        (cfg_root ? peer_linked_reg : grant_rx_reg)) begin
      pick = MSG_GRANT;
    end else if (serving && cap_rsp_pend_reg) begin
      pick = MSG_CAP_RSP;
    end else if (state_reg == `GSL_LS_RSTPREP && rp_rx_reg && !rp_rsp_sent_reg &&
                 !cp_outstanding) begin
      pick = MSG_RP_RSP;
    end else if (state_reg == `GSL_LS_RSTPREP && rp_local_reg &&
                 (!rp_req_sent_reg || retry_due)) begin
      pick = MSG_RP_REQ;
    end else if (state_reg == `GSL_LS_CAP && (!cap_wait_reg || retry_due)) begin
      pick = MSG_CAP_REQ;
    end else if ((state_reg == `GSL_LS_ACTIVE) && tm_req_valid) begin
      pick = MSG_TIME;
    end
  end

  function [`GSL_UNIT_W-1:0] mgt_header;
    input [7:0] kind;
    input [1:0] units;
    input [7:0] index;
    input last;
    input empty;
    begin
      mgt_header = {`GSL_UNIT_W{1'b0}};
      mgt_header[`GSL_HDR_OP] = `GSL_OP_MGT;
      mgt_header[`GSL_MH_TYPE] = kind;
      mgt_header[`GSL_MH_PLEN] = units;
      mgt_header[`GSL_MH_INDEX] = index;
      mgt_header[`GSL_MH_LAST] = last;
      mgt_header[`GSL_MH_EMPTY] = empty;
    end
  endfunction

  reg [127:0] pick_hdr;
  reg [191:0] pick_inl;
  reg [  1:0] pick_inl_units;
  reg         cap_rsp_empty;
  always @(*) begin
    pick_hdr = 128'd0;
    pick_inl = 192'd0;
    pick_inl_units = 2'd0;
    cap_rsp_empty = (cap_rsp_index_reg > CAP_LAST_INDEX);
    case (pick)
      MSG_GRANT: begin
        pick_hdr[`GSL_HDR_OP] = `GSL_OP_GRANT;
        pick_hdr[`GSL_GR_AGENT] = cfg_root ? cfg_peer_agent : {`GSL_AGENT_W{1'b0}};
        pick_hdr[`GSL_GR_ROOT] = cfg_root;
        pick_hdr[127:64] = cr_grant_cred;
      end
      MSG_CAP_REQ: begin
        pick_hdr[63:0] = mgt_header(`GSL_MT_CAP_REQ, 2'd0, cap_index_reg, 1'b0, 1'b0);
      end
      MSG_CAP_RSP: begin
        pick_hdr[63:0] = mgt_header(`GSL_MT_CAP_RSP, cap_rsp_empty ? 2'd0 : 2'd1,
                                    cap_rsp_index_reg,
                                    cap_rsp_index_reg >= CAP_LAST_INDEX, cap_rsp_empty);
        pick_inl[63:0] = (cap_rsp_index_reg == 8'd0) ? own_cap0 : own_cap1;
        pick_inl_units = cap_rsp_empty ? 2'd0 : 2'd1;
      end
      MSG_RP_REQ: begin
        pick_hdr[63:0] = mgt_header(`GSL_MT_RSTPREP_REQ, 2'd0, 8'd0, 1'b0, 1'b0);
      end
      MSG_RP_RSP: begin
        pick_hdr[63:0] = mgt_header(`GSL_MT_RSTPREP_RSP, 2'd0, 8'd0, 1'b0, 1'b0);
      end
      MSG_TIME: begin
        pick_hdr[63:0] = tm_req_hdr;
        pick_inl = tm_req_inl;
        pick_inl_units = tm_req_inl_units;
      end
      default: begin
        pick_hdr = 128'd0;
      end
    endcase
  end

  // An offer stays fixed until granted, then the next one is chosen a cycle later.
  wire offer_taken = (offer_reg != MSG_NONE) && mgt_res_grant;

  // STATE MACHINE
  always @(*) begin
    state_next = state_reg;
    case (state_reg)
      `GSL_LS_DOWN: begin
        if (cfg_link_en && pcs_link_up && (hold_reg >= cfg_link_hold)) begin
          state_next = `GSL_LS_INIT;
        end
      end
      `GSL_LS_INIT: begin
        if (peer_seen_reg && (tail_reg == INIT_TAIL)) begin
          state_next = `GSL_LS_BOOT;
        end
      end
      `GSL_LS_BOOT: begin
        if (grant_sent_reg && grant_rx_reg) begin
          state_next = `GSL_LS_CAP;
        end
      end
      `GSL_LS_CAP: begin
        if (rx_take && !rx_poison && rx_rp_req) begin
          state_next = `GSL_LS_RSTPREP;
        end else if (rx_take && !rx_poison && rx_cap_rsp && cap_wait_reg &&
            (xr_mgt_hdr[`GSL_MH_INDEX] == cap_index_reg) && xr_mgt_hdr[`GSL_MH_LAST]) begin
          state_next = `GSL_LS_ACTIVE;
        end
      end
      `GSL_LS_ACTIVE: begin
        if (cfg_rstprep || (rx_take && !rx_poison && rx_rp_req)) begin
          state_next = `GSL_LS_RSTPREP;
        end
      end
      default: begin
        state_next = state_reg;
      end
    endcase
  end

  always @(posedge clk) begin
    if (rst) begin
      state_reg <= `GSL_LS_DOWN;
      link_rst_reg <= 1'b0;
      seen_reg <= 1'b0;
      peer_seen_reg <= 1'b0;
      tail_reg <= 4'd0;
      grant_sent_reg <= 1'b0;
      grant_rx_reg <= 1'b0;
      cap_index_reg <= 8'd0;
      cap_wait_reg <= 1'b0;
      cap0_reg <= {`GSL_UNIT_W{1'b0}};
      cap1_reg <= {`GSL_UNIT_W{1'b0}};
      rp_local_reg <= 1'b0;
      rp_rx_reg <= 1'b0;
      rp_req_sent_reg <= 1'b0;
      rp_rsp_sent_reg <= 1'b0;
      rp_rsp_rx_reg <= 1'b0;
      cap_rsp_pend_reg <= 1'b0;
      cap_rsp_index_reg <= 8'd0;
      offer_reg <= MSG_NONE;
      offer_hdr_reg <= 128'd0;
      offer_inl_reg <= 192'd0;
      offer_inl_units_reg <= 2'd0;
    end else if (link_rst_now) begin
      state_reg <= `GSL_LS_DOWN;
      link_rst_reg <= 1'b1;
      seen_reg <= 1'b0;
      peer_seen_reg <= 1'b0;
      tail_reg <= 4'd0;
      grant_sent_reg <= 1'b0;
      grant_rx_reg <= 1'b0;
      cap_index_reg <= 8'd0;
      cap_wait_reg <= 1'b0;
      cap0_reg <= {`GSL_UNIT_W{1'b0}};
      cap1_reg <= {`GSL_UNIT_W{1'b0}};
      rp_local_reg <= 1'b0;
      rp_rx_reg <= 1'b0;
      rp_req_sent_reg <= 1'b0;
      rp_rsp_sent_reg <= 1'b0;
      rp_rsp_rx_reg <= 1'b0;
      cap_rsp_pend_reg <= 1'b0;
      cap_rsp_index_reg <= 8'd0;
      offer_reg <= MSG_NONE;
      offer_hdr_reg <= 128'd0;
      offer_inl_reg <= 192'd0;
      offer_inl_units_reg <= 2'd0;
    end else begin
      state_reg <= state_next;
      link_rst_reg <= 1'b0;

      // init handshake
      if (state_reg == `GSL_LS_INIT) begin
        if (lr_init_valid) begin
          seen_reg <= 1'b1;
        end
        if (lr_init_valid && lr_init_seen) begin
          peer_seen_reg <= 1'b1;
        end
        if (peer_seen_reg && lt_init_sent && (tail_reg != INIT_TAIL)) begin
          tail_reg <= tail_reg + 4'd1;
        end
      end

      // bootstrap
      if (cr_grant_rx) begin
        grant_rx_reg <= 1'b1;
      end

      // message offer
      if (offer_taken) begin
        offer_reg <= MSG_NONE;
        case (offer_reg)
          MSG_GRANT: grant_sent_reg <= 1'b1;
          // a repeat that its answer overtook starts no wait
          MSG_CAP_REQ: cap_wait_reg <= (offer_hdr_reg[`GSL_MH_INDEX] == cap_index_reg);
          MSG_CAP_RSP: cap_rsp_pend_reg <= 1'b0;
          MSG_RP_REQ: rp_req_sent_reg <= 1'b1;
          MSG_RP_RSP: rp_rsp_sent_reg <= 1'b1;
          default: offer_reg <= MSG_NONE;
        endcase
      end else if (offer_reg == MSG_NONE && pick != MSG_NONE) begin
        offer_reg <= pick;
        offer_hdr_reg <= pick_hdr;
        offer_inl_reg <= pick_inl;
        offer_inl_units_reg <= pick_inl_units;
      end

      // reset-prepare
      if (state_reg == `GSL_LS_ACTIVE && cfg_rstprep) begin
        rp_local_reg <= 1'b1;
      end

      // received messages
      if (rx_take && !rx_poison) begin
        if (rx_cap_req && serving) begin
          cap_rsp_pend_reg <= 1'b1;
          cap_rsp_index_reg <= xr_mgt_hdr[`GSL_MH_INDEX];
        end
        if (rx_cap_rsp && cap_wait_reg && (xr_mgt_hdr[`GSL_MH_INDEX] == cap_index_reg)) begin
          cap_wait_reg <= 1'b0;
          cap_index_reg <= cap_index_reg + 8'd1;
          if (cap_index_reg == 8'd0) begin
            cap0_reg <= xr_mgt_hdr[`GSL_MH_EMPTY] ? {`GSL_UNIT_W{1'b0}} : xr_mgt_pay[63:0];
          end
          if (cap_index_reg == 8'd1) begin
            cap1_reg <= xr_mgt_hdr[`GSL_MH_EMPTY] ? {`GSL_UNIT_W{1'b0}} : xr_mgt_pay[63:0];
          end
        end
        if (rx_rp_req && serving) begin
          rp_rx_reg <= 1'b1;
          rp_rsp_sent_reg <= 1'b0;
        end
        if (rx_rp_rsp && rp_req_sent_reg) begin
          rp_rsp_rx_reg <= 1'b1;
        end
      end
    end
  end

  // RETRY TIMER
  wire request_sent = offer_taken && ((offer_reg == MSG_CAP_REQ) || (offer_reg == MSG_RP_REQ));

  always @(posedge clk) begin
    if (rst || link_rst_now || !retry_wait || request_sent) begin
      retry_reg <= {RETRY_W{1'b0}};
    end else if (!retry_due) begin
      retry_reg <= retry_reg + {{(RETRY_W - 1) {1'b0}}, 1'b1};
    end
  end

  // ANSWER ON THE WIRE
  // A side that started reset-prepare and has answered the peer's request
  // takes its link reset 17 cycles after the answer's grant at the earliest.
  // The answer's flit starts 14 cycles after the grant, and a link reset
  // finishes only a flit that has begun.
  always @(posedge clk) begin
    if (rst || link_rst_now || (offer_taken && (offer_reg == MSG_RP_RSP))) begin
      rp_rsp_age_reg <= 4'd0;
    end else if (rp_rsp_age_reg != RSP_LEFT) begin
      rp_rsp_age_reg <= rp_rsp_age_reg + 4'd1;
    end
  end

  // DOWN HOLD AND INIT ECHO
  // Every entry to DOWN waits cfg_link_hold cycles, sending nothing, so init
  // flits of the previous handshake still on the wire are not taken as new.
  // After INIT, each init flit with seen set is answered with one more until
  // the peer's first idle or protocol flit shows that it has left INIT too.
  wire down_waiting = (state_reg == `GSL_LS_DOWN) && cfg_link_en && pcs_link_up;

  always @(posedge clk) begin
    if (rst || link_rst_now) begin
      hold_reg <= 16'd0;
      peer_linked_reg <= 1'b0;
      echo_reg <= 1'b0;
    end else begin
      if (!down_waiting) begin
        hold_reg <= 16'd0;
      end else if (hold_reg != 16'hFFFF) begin
        hold_reg <= hold_reg + 16'd1;
      end
      if (after_init && lr_peer_ack_valid) begin
        peer_linked_reg <= 1'b1;
      end
      echo_reg <= after_init && !peer_linked_reg && lr_init_valid && lr_init_seen;
    end
  end

  // EVENTS
  always @(posedge clk) begin
    if (rst) begin
      err_peer_reset_reg <= 1'b0;
      err_link_down_reg <= 1'b0;
      err_protocol_reg <= 1'b0;
      err_retry_reg <= 1'b0;
      err_quar_reg <= 1'b0;
      mgt_poison_reg <= 1'b0;
      mgt_unknown_reg <= 1'b0;
      tsync_valid_reg <= 1'b0;
      tsync_hdr_reg <= {`GSL_UNIT_W{1'b0}};
      tsync_pay_reg <= 192'd0;
    end else begin
      err_peer_reset_reg <= cause_peer;
      err_link_down_reg <= cause_down;
      err_protocol_reg <= cause_protocol;
      err_retry_reg <= cause_retry;
      err_quar_reg <= cause_quar;
      mgt_poison_reg <= rx_take && rx_poison;
      mgt_unknown_reg <= rx_take && !rx_poison && !rx_known;
      tsync_valid_reg <= rx_take && !rx_poison && rx_tsync && !xr_mgt_replayed &&
          (state_reg == `GSL_LS_ACTIVE || state_reg == `GSL_LS_RSTPREP);
      tsync_hdr_reg <= xr_mgt_hdr;
      tsync_pay_reg <= xr_mgt_pay;
    end
  end

  // OUTPUTS
  assign link_rst = link_rst_reg;
  assign ls_state = state_reg;
  assign mg_init_seen = seen_reg;
  assign mg_init_echo = echo_reg;
  assign mg_mgt_pop = rx_take;

  assign mgt_res_valid = (offer_reg != MSG_NONE);
  assign mgt_res_hdr = offer_hdr_reg;
  assign mgt_res_hdr_units = (offer_reg == MSG_GRANT) ? 2'd2 : 2'd1;
  assign mgt_res_inl = offer_inl_reg;
  assign mgt_res_inl_units = offer_inl_units_reg;
  assign mgt_res_row_en = 1'b0;
  assign mgt_res_row_be = 1'b0;
  assign mgt_res_row = 8'd0;
  assign mgt_res_chan = (offer_reg == MSG_GRANT) ? {`GSL_CH_W{1'b0}} :
      ({{(`GSL_CH_W - 1) {1'b0}}, 1'b1} << `GSL_CHB_MGT);
  assign mgt_res_class = `GSL_MC_MGT;
  assign mgt_res_stamp = (offer_reg == MSG_TIME);
  assign mg_tm_grant = offer_taken && (offer_reg == MSG_TIME);

  assign mg_tsync_valid = tsync_valid_reg;
  assign mg_tsync_hdr = tsync_hdr_reg;
  assign mg_tsync_pay = tsync_pay_reg;

  assign mg_peer_cap0 = cap0_reg;
  assign mg_peer_cap1 = cap1_reg;
  assign mg_rstprep_rx = rp_rx_reg;
  assign mg_err_peer_reset = err_peer_reset_reg;
  assign mg_err_link_down = err_link_down_reg;
  assign mg_err_protocol = err_protocol_reg;
  assign mg_err_retry = err_retry_reg;
  assign mg_err_quar = err_quar_reg;
  assign mg_mgt_poison = mgt_poison_reg;
  assign mg_mgt_unknown = mgt_unknown_reg;

  wire unused_mgmt = &{1'b0, lr_init_root, xr_grant[127:64], xr_grant[63:15], xr_grant[13:0],
                       xr_mgt_pay[191:64], cap_rsp_empty};

endmodule
