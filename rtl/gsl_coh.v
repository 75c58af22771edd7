// Coherence port of the coherent-attach build, with its registers and counters.
`include "gsl_defs.vh"
module gsl_coh #(
    parameter GO_DEPTH  = 64,
    parameter POOL      = 8,
    parameter SNP_DEPTH = 64
) (
    input  wire                    clk,
    input  wire                    rst,
    input  wire                    link_rst,
    input  wire [   `GSL_LS_W-1:0] ls_state,
    input  wire                    mg_peer_snp,        // peer capability vector 1 bit 2
    input  wire [`GSL_AGENT_W-1:0] cr_agent_id,
    input  wire [ `GSL_CRED_W-1:0] cr_rsp,
    input  wire [ `GSL_CRED_W-1:0] cr_snp,
    // COHERENCE PORT, TO THE PEER
    input  wire                    coh_snp_tx_valid,
    output wire                    coh_snp_tx_ready,
    input  wire [`GSL_AGENT_W-1:0] coh_snp_tx_agent,
    input  wire [  `GSL_TXN_W-1:0] coh_snp_tx_txn,
    input  wire [`GSL_CTYPE_W-1:0] coh_snp_tx_type,
    input  wire [ `GSL_LINE_W-1:0] coh_snp_tx_line,
    input  wire                    coh_srsp_tx_valid,
    output wire                    coh_srsp_tx_ready,
    input  wire [`GSL_AGENT_W-1:0] coh_srsp_tx_agent,
    input  wire [  `GSL_TXN_W-1:0] coh_srsp_tx_txn,
    input  wire [`GSL_CTYPE_W-1:0] coh_srsp_tx_type,
    input  wire                    coh_go_tx_valid,
    output wire                    coh_go_tx_ready,
    input  wire [`GSL_AGENT_W-1:0] coh_go_tx_agent,
    input  wire [  `GSL_TXN_W-1:0] coh_go_tx_txn,
    input  wire [`GSL_CTYPE_W-1:0] coh_go_tx_type,
    input  wire [ `GSL_LINE_W-1:0] coh_go_tx_line,
    // COHERENCE PORT, FROM THE PEER
    output wire                    coh_snp_rx_valid,
    input  wire                    coh_snp_rx_ready,
    output wire [`GSL_AGENT_W-1:0] coh_snp_rx_agent,
    output wire [  `GSL_TXN_W-1:0] coh_snp_rx_txn,
    output wire [`GSL_CTYPE_W-1:0] coh_snp_rx_type,
    output wire [ `GSL_LINE_W-1:0] coh_snp_rx_line,
    output wire                    coh_srsp_rx_valid,
    input  wire                    coh_srsp_rx_ready,
    output wire [`GSL_AGENT_W-1:0] coh_srsp_rx_agent,
    output wire [  `GSL_TXN_W-1:0] coh_srsp_rx_txn,
    output wire [`GSL_CTYPE_W-1:0] coh_srsp_rx_type,
    output wire                    coh_go_rx_valid,
    input  wire                    coh_go_rx_ready,
    output wire [`GSL_AGENT_W-1:0] coh_go_rx_agent,
    output wire [  `GSL_TXN_W-1:0] coh_go_rx_txn,
    output wire [`GSL_CTYPE_W-1:0] coh_go_rx_type,
    output wire [ `GSL_LINE_W-1:0] coh_go_rx_line,
    // RESERVATION, CM
    output wire                    cm_res_valid,
    output wire [           127:0] cm_res_hdr,
    output wire [             1:0] cm_res_hdr_units,
    output wire [           191:0] cm_res_inl,
    output wire [             1:0] cm_res_inl_units,
    output wire [   `GSL_CH_W-1:0] cm_res_chan,
    output wire [   `GSL_MC_W-1:0] cm_res_class,
    output wire                    cm_res_rsp2,
    input  wire                    cm_res_grant,
    output wire                    cm_claim_go,
    output wire                    cm_claim_snp,
    output wire                    cm_go_pend,
    input  wire                    xt_cm_go_slot,
    input  wire                    xt_cm_snp_slot,
    // UNPACKER
    input  wire                    xr_snp_valid,
    input  wire [   `GSL_CM_W-1:0] xr_snp,
    output wire                    co_snp_pop,
    input  wire [             6:0] xr_snp_count,
    input  wire                    xr_snp_push,
    input  wire [             2:0] xr_snp_gos,
    input  wire [             2:0] xr_go_count,
    input  wire [             2:0] xr_srsp_count,
    input  wire                    xr_crsp_valid,
    input  wire [   `GSL_RS_W-1:0] xr_rsp,
    output wire                    co_rsp_pop,
    // COMPLETER REFUSALS
    input  wire                    ex_coh_refused,
    input  wire [`GSL_AGENT_W-1:0] ex_refused_src,
    input  wire [ `GSL_WIN_AW-1:0] ex_refused_row,
    // REGISTERS
    input  wire [             4:0] cs_coh_clear,       // [0] refusal log, [4:1] counters
    output wire [        4*32-1:0] co_regs,
    output wire [        4*32-1:0] co_counts
);

  wire tx_open = ((ls_state == `GSL_LS_ACTIVE) || (ls_state == `GSL_LS_RSTPREP)) && mg_peer_snp;

  // TRANSMIT
  wire [6:0] co_go_count;
  wire [3:0] co_pool_count;
  wire co_go_sent;
  wire co_snp_held;
  wire [1:0] co_tx_drop;
  wire [9:0] co_tx_held;

  gsl_coh_tx #(
      .GO_DEPTH(GO_DEPTH),
      .POOL    (POOL)
  ) u_tx (
      .clk(clk),
      .rst(rst),
      .link_rst(link_rst),
      .tx_open(tx_open),
      .cr_agent_id(cr_agent_id),
      .cr_rsp(cr_rsp),
      .cr_snp(cr_snp),
      .coh_snp_tx_valid(coh_snp_tx_valid),
      .coh_snp_tx_ready(coh_snp_tx_ready),
      .coh_snp_tx_msg({coh_snp_tx_line, coh_snp_tx_type, coh_snp_tx_txn, coh_snp_tx_agent}),
      .coh_srsp_tx_valid(coh_srsp_tx_valid),
      .coh_srsp_tx_ready(coh_srsp_tx_ready),
      .coh_srsp_tx_msg({{`GSL_LINE_W{1'b0}}, coh_srsp_tx_type, coh_srsp_tx_txn, coh_srsp_tx_agent}),
      .coh_go_tx_valid(coh_go_tx_valid),
      .coh_go_tx_ready(coh_go_tx_ready),
      .coh_go_tx_msg({coh_go_tx_line, coh_go_tx_type, coh_go_tx_txn, coh_go_tx_agent}),
      .cm_res_valid(cm_res_valid),
      .cm_res_hdr(cm_res_hdr),
      .cm_res_hdr_units(cm_res_hdr_units),
      .cm_res_inl(cm_res_inl),
      .cm_res_inl_units(cm_res_inl_units),
      .cm_res_chan(cm_res_chan),
      .cm_res_class(cm_res_class),
      .cm_res_rsp2(cm_res_rsp2),
      .cm_res_grant(cm_res_grant),
      .cm_claim_go(cm_claim_go),
      .cm_claim_snp(cm_claim_snp),
      .cm_go_pend(cm_go_pend),
      .xt_cm_go_slot(xt_cm_go_slot),
      .xt_cm_snp_slot(xt_cm_snp_slot),
      .co_go_count(co_go_count),
      .co_pool_count(co_pool_count),
      .co_go_sent(co_go_sent),
      .co_snp_held(co_snp_held),
      .co_tx_drop(co_tx_drop),
      .co_tx_held(co_tx_held)
  );

  // RECEIVE
  wire [`GSL_CM_W-1:0] snp_rx_msg;
  wire [`GSL_CM_W-1:0] srsp_rx_msg;
  wire [`GSL_CM_W-1:0] go_rx_msg;
  wire [          8:0] co_go_pending;
  wire [          9:0] co_rx_held;

  gsl_coh_rx #(
      .SNP_DEPTH(SNP_DEPTH)
  ) u_rx (
      .clk              (clk),
      .rst              (rst),
      .link_rst         (link_rst),
      .xr_snp_valid     (xr_snp_valid),
      .xr_snp           (xr_snp),
      .co_snp_pop       (co_snp_pop),
      .xr_snp_count     (xr_snp_count),
      .xr_snp_push      (xr_snp_push),
      .xr_snp_gos       (xr_snp_gos),
      .xr_go_count      (xr_go_count),
      .xr_srsp_count    (xr_srsp_count),
      .xr_crsp_valid    (xr_crsp_valid),
      .xr_rsp           (xr_rsp),
      .co_rsp_pop       (co_rsp_pop),
      .coh_snp_rx_valid (coh_snp_rx_valid),
      .coh_snp_rx_ready (coh_snp_rx_ready),
      .coh_snp_rx_msg   (snp_rx_msg),
      .coh_srsp_rx_valid(coh_srsp_rx_valid),
      .coh_srsp_rx_ready(coh_srsp_rx_ready),
      .coh_srsp_rx_msg  (srsp_rx_msg),
      .coh_go_rx_valid  (coh_go_rx_valid),
      .coh_go_rx_ready  (coh_go_rx_ready),
      .coh_go_rx_msg    (go_rx_msg),
      .co_go_pending    (co_go_pending),
      .co_rx_held       (co_rx_held)
  );

  assign coh_snp_rx_agent  = snp_rx_msg[`GSL_CM_AGENT];
  assign coh_snp_rx_txn    = snp_rx_msg[`GSL_CM_TXN];
  assign coh_snp_rx_type   = snp_rx_msg[`GSL_CM_TYPE];
  assign coh_snp_rx_line   = snp_rx_msg[`GSL_CM_LINE];
  assign coh_srsp_rx_agent = srsp_rx_msg[`GSL_CM_AGENT];
  assign coh_srsp_rx_txn   = srsp_rx_msg[`GSL_CM_TXN];
  assign coh_srsp_rx_type  = srsp_rx_msg[`GSL_CM_TYPE];
  assign coh_go_rx_agent   = go_rx_msg[`GSL_CM_AGENT];
  assign coh_go_rx_txn     = go_rx_msg[`GSL_CM_TXN];
  assign coh_go_rx_type    = go_rx_msg[`GSL_CM_TYPE];
  assign coh_go_rx_line    = go_rx_msg[`GSL_CM_LINE];

  // An SRSP has no line.
  wire unused_srsp_line = ^srsp_rx_msg[`GSL_CM_LINE];

  // DROPS AT A LINK RESET
  // Everything held on both sides is counted in the link reset cycle and
  // added a cycle later, off the reset path.
  reg [10:0] reset_drop_reg;

  always @(posedge clk) begin
    if (rst) begin
      reset_drop_reg <= 11'd0;
    end else begin
      reset_drop_reg <= link_rst ? ({1'b0, co_tx_held} + {1'b0, co_rx_held}) : 11'd0;
    end
  end

  // COUNTERS
  reg [31:0] cnt_go_reg;
  reg [31:0] cnt_held_reg;
  reg [31:0] cnt_drop_reg;
  reg [31:0] cnt_refused_reg;

  always @(posedge clk) begin
    if (rst) begin
      cnt_go_reg      <= 32'd0;
      cnt_held_reg    <= 32'd0;
      cnt_drop_reg    <= 32'd0;
      cnt_refused_reg <= 32'd0;
    end else begin
      cnt_go_reg <= cs_coh_clear[1] ? 32'd0 : cnt_go_reg + {31'd0, co_go_sent};
      cnt_held_reg <= cs_coh_clear[2] ? 32'd0 : cnt_held_reg + {31'd0, co_snp_held};
      cnt_drop_reg <= cs_coh_clear[3] ? 32'd0 :
          cnt_drop_reg + {21'd0, reset_drop_reg} + {30'd0, co_tx_drop};
      cnt_refused_reg <= cs_coh_clear[4] ? 32'd0 : cnt_refused_reg + {31'd0, ex_coh_refused};
    end
  end

  // REFUSAL LOG
  reg                    log_valid_reg;
  reg [`GSL_AGENT_W-1:0] log_src_reg;
  reg [            31:0] log_addr_reg;

  always @(posedge clk) begin
    if (rst || cs_coh_clear[0]) begin
      log_valid_reg <= 1'b0;
      log_src_reg   <= {`GSL_AGENT_W{1'b0}};
      log_addr_reg  <= 32'd0;
    end else if (ex_coh_refused && !log_valid_reg) begin
      log_valid_reg <= 1'b1;
      log_src_reg   <= ex_refused_src;
      log_addr_reg  <= ex_refused_row[31:0];
    end
  end

  // Address bits 53:40 of a refused request are not logged.
  wire unused_row = ^ex_refused_row[`GSL_WIN_AW-1:32];

  // REGISTER VALUES
  assign co_regs = {
    log_addr_reg,
    {log_valid_reg, 5'd0, log_src_reg, 16'd0},
    {7'd0, co_go_pending, 7'd0, cr_snp},
    {9'd0, xr_snp_count, 4'd0, co_pool_count, 1'b0, co_go_count}
  };
  assign co_counts = {cnt_refused_reg, cnt_drop_reg, cnt_held_reg, cnt_go_reg};

endmodule
