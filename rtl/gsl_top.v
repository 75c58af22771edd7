// Gongola-SUL link controller, memory and coherent-attach builds.
`include "gsl_defs.vh"
module gsl_top #(
    parameter COHERENT = 0,
    parameter LAYOUT   = 0
) (
    input  wire                      clk,
    input  wire                      rst,
    // AXI SLAVE, WRITE ADDRESS
    input  wire [     `GSL_ID_W-1:0] s_axi_awid,
    input  wire [   `GSL_ADDR_W-1:0] s_axi_awaddr,
    input  wire [               7:0] s_axi_awlen,
    input  wire [               2:0] s_axi_awsize,
    input  wire [               1:0] s_axi_awburst,
    input  wire                      s_axi_awlock,
    input  wire [               3:0] s_axi_awcache,
    input  wire [               2:0] s_axi_awprot,
    input  wire                      s_axi_awuser,
    input  wire [               5:0] s_axi_awatop,
    input  wire                      s_axi_awvalid,
    output wire                      s_axi_awready,
    // AXI SLAVE, WRITE DATA
    input  wire [   `GSL_DATA_W-1:0] s_axi_wdata,
    input  wire [   `GSL_STRB_W-1:0] s_axi_wstrb,
    input  wire                      s_axi_wlast,
    input  wire                      s_axi_wvalid,
    output wire                      s_axi_wready,
    // AXI SLAVE, WRITE RESPONSE
    output wire [     `GSL_ID_W-1:0] s_axi_bid,
    output wire [               1:0] s_axi_bresp,
    output wire                      s_axi_bvalid,
    input  wire                      s_axi_bready,
    // AXI SLAVE, READ ADDRESS
    input  wire [     `GSL_ID_W-1:0] s_axi_arid,
    input  wire [   `GSL_ADDR_W-1:0] s_axi_araddr,
    input  wire [               7:0] s_axi_arlen,
    input  wire [               2:0] s_axi_arsize,
    input  wire [               1:0] s_axi_arburst,
    input  wire                      s_axi_arlock,
    input  wire [               3:0] s_axi_arcache,
    input  wire [               2:0] s_axi_arprot,
    input  wire                      s_axi_aruser,
    input  wire                      s_axi_arvalid,
    output wire                      s_axi_arready,
    // AXI SLAVE, READ DATA
    output wire [     `GSL_ID_W-1:0] s_axi_rid,
    output wire [   `GSL_DATA_W-1:0] s_axi_rdata,
    output wire [               1:0] s_axi_rresp,
    output wire                      s_axi_rlast,
    output wire                      s_axi_rvalid,
    input  wire                      s_axi_rready,
    // AXI MASTER, WRITE ADDRESS
    output wire [    `GSL_MID_W-1:0] m_axi_awid,
    output wire [   `GSL_ADDR_W-1:0] m_axi_awaddr,
    output wire [               7:0] m_axi_awlen,
    output wire [               2:0] m_axi_awsize,
    output wire [               1:0] m_axi_awburst,
    output wire                      m_axi_awlock,
    output wire [               3:0] m_axi_awcache,
    output wire [               2:0] m_axi_awprot,
    output wire                      m_axi_awuser,
    output wire                      m_axi_awvalid,
    input  wire                      m_axi_awready,
    // AXI MASTER, WRITE DATA
    output wire [   `GSL_DATA_W-1:0] m_axi_wdata,
    output wire [   `GSL_STRB_W-1:0] m_axi_wstrb,
    output wire                      m_axi_wlast,
    output wire                      m_axi_wvalid,
    input  wire                      m_axi_wready,
    // AXI MASTER, WRITE RESPONSE
    input  wire [    `GSL_MID_W-1:0] m_axi_bid,
    input  wire [               1:0] m_axi_bresp,
    input  wire                      m_axi_bvalid,
    output wire                      m_axi_bready,
    // AXI MASTER, READ ADDRESS
    output wire [    `GSL_MID_W-1:0] m_axi_arid,
    output wire [   `GSL_ADDR_W-1:0] m_axi_araddr,
    output wire [               7:0] m_axi_arlen,
    output wire [               2:0] m_axi_arsize,
    output wire [               1:0] m_axi_arburst,
    output wire                      m_axi_arlock,
    output wire [               3:0] m_axi_arcache,
    output wire [               2:0] m_axi_arprot,
    output wire                      m_axi_aruser,
    output wire                      m_axi_arvalid,
    input  wire                      m_axi_arready,
    // AXI MASTER, READ DATA
    input  wire [    `GSL_MID_W-1:0] m_axi_rid,
    input  wire [   `GSL_DATA_W-1:0] m_axi_rdata,
    input  wire [               1:0] m_axi_rresp,
    input  wire                      m_axi_rlast,
    input  wire                      m_axi_rvalid,
    output wire                      m_axi_rready,
    // APB SLAVE
    input  wire                      s_apb_psel,
    input  wire                      s_apb_penable,
    input  wire                      s_apb_pwrite,
    input  wire [   `GSL_APB_AW-1:0] s_apb_paddr,
    input  wire [              31:0] s_apb_pwdata,
    input  wire [               3:0] s_apb_pstrb,
    input  wire [               2:0] s_apb_pprot,
    output wire [              31:0] s_apb_prdata,
    output wire                      s_apb_pready,
    output wire                      s_apb_pslverr,
    // PCS
    output wire                      pcs_tx_valid,
    output wire                      pcs_tx_sof,
    output wire [   `GSL_DATA_W-1:0] pcs_tx_data,
    input  wire                      pcs_rx_valid,
    input  wire                      pcs_rx_sof,
    input  wire [   `GSL_DATA_W-1:0] pcs_rx_data,
    input  wire                      pcs_rx_err,
    input  wire                      pcs_link_up,
    // COHERENCE PORT, TO THE PEER
    input  wire                      coh_snp_tx_valid,
    output wire                      coh_snp_tx_ready,
    input  wire [  `GSL_AGENT_W-1:0] coh_snp_tx_agent,
    input  wire [    `GSL_TXN_W-1:0] coh_snp_tx_txn,
    input  wire [  `GSL_CTYPE_W-1:0] coh_snp_tx_type,
    input  wire [   `GSL_LINE_W-1:0] coh_snp_tx_line,
    input  wire                      coh_srsp_tx_valid,
    output wire                      coh_srsp_tx_ready,
    input  wire [  `GSL_AGENT_W-1:0] coh_srsp_tx_agent,
    input  wire [    `GSL_TXN_W-1:0] coh_srsp_tx_txn,
    input  wire [  `GSL_CTYPE_W-1:0] coh_srsp_tx_type,
    input  wire                      coh_go_tx_valid,
    output wire                      coh_go_tx_ready,
    input  wire [  `GSL_AGENT_W-1:0] coh_go_tx_agent,
    input  wire [    `GSL_TXN_W-1:0] coh_go_tx_txn,
    input  wire [  `GSL_CTYPE_W-1:0] coh_go_tx_type,
    input  wire [   `GSL_LINE_W-1:0] coh_go_tx_line,
    // COHERENCE PORT, FROM THE PEER
    output wire                      coh_snp_rx_valid,
    input  wire                      coh_snp_rx_ready,
    output wire [  `GSL_AGENT_W-1:0] coh_snp_rx_agent,
    output wire [    `GSL_TXN_W-1:0] coh_snp_rx_txn,
    output wire [  `GSL_CTYPE_W-1:0] coh_snp_rx_type,
    output wire [   `GSL_LINE_W-1:0] coh_snp_rx_line,
    output wire                      coh_srsp_rx_valid,
    input  wire                      coh_srsp_rx_ready,
    output wire [  `GSL_AGENT_W-1:0] coh_srsp_rx_agent,
    output wire [    `GSL_TXN_W-1:0] coh_srsp_rx_txn,
    output wire [  `GSL_CTYPE_W-1:0] coh_srsp_rx_type,
    output wire                      coh_go_rx_valid,
    input  wire                      coh_go_rx_ready,
    output wire [  `GSL_AGENT_W-1:0] coh_go_rx_agent,
    output wire [    `GSL_TXN_W-1:0] coh_go_rx_txn,
    output wire [  `GSL_CTYPE_W-1:0] coh_go_rx_type,
    output wire [   `GSL_LINE_W-1:0] coh_go_rx_line,
    // TIMEBASE
    output wire [  `GSL_TB_NS_W-1:0] tb_ns,
    output wire [`GSL_TB_FRAC_W-1:0] tb_frac,
    output wire                      tb_locked,
    // INTERRUPT AND ERRORS
    output wire                      irq,
    output wire                      err_cor,
    output wire                      err_uncor
);

  // SIZES
  localparam TAGS = (LAYOUT != 0) ? 64 : 512;
  localparam REPLAY_DEPTH = (LAYOUT != 0) ? 32 : 256;
  localparam ING_DEPTH = (LAYOUT != 0) ? 32 : 256;
  localparam MGT_DEPTH = 4;
  localparam SNP_DEPTH = (LAYOUT != 0) ? 16 : 64;
  localparam EXEC_OPS = (LAYOUT != 0) ? 64 : 128;
  localparam WINDOWS = (LAYOUT != 0) ? 16 : 64;
  localparam ATOM_ENTRIES = (LAYOUT != 0) ? 8 : 32;
  localparam GO_DEPTH = (LAYOUT != 0) ? 16 : 64;
  localparam SNP_POOL = (LAYOUT != 0) ? 4 : 8;

  // CONFIG
  wire                       cfg_link_en;
  wire                       cfg_root;
  wire                       cfg_link_reset;
  wire                       cfg_rstprep;
  wire [   `GSL_AGENT_W-1:0] cfg_local_agent;
  wire [   `GSL_AGENT_W-1:0] cfg_peer_agent;
  wire [               31:0] cfg_tag_timeout;
  wire [                9:0] cfg_quar_thresh;
  wire [               15:0] cfg_replay_timer;
  wire [                3:0] cfg_retry_limit;
  wire [               15:0] cfg_nak_timer;
  wire [                7:0] cfg_ack_n;
  wire [               15:0] cfg_ack_t;
  wire [               15:0] cfg_resp_lifetime;
  wire [               15:0] cfg_reset_quar;
  wire [                7:0] cfg_tb_incr_ns;
  wire [               31:0] cfg_tb_incr_frac;
  wire [               10:0] cfg_tsync;
  wire [               15:0] cfg_link_hold;

  // LINK STATE
  wire                       link_rst;
  wire [      `GSL_LS_W-1:0] ls_state;
  wire                       mg_init_seen;
  wire                       mg_init_echo;

  // LINK RX
  wire                       lr_flit_valid;
  wire [   `GSL_UNITS_W-1:0] lr_flit_units;
  wire                       lr_flit_cu;
  wire                       lr_flit_replayed;
  wire                       lr_init_valid;
  wire                       lr_init_seen;
  wire                       lr_init_root;
  wire                       lr_cu_valid;
  wire [    `GSL_UNIT_W-1:0] lr_cu;
  wire                       lr_peer_ack_valid;
  wire [     `GSL_SEQ_W-1:0] lr_peer_ack;
  wire                       lr_peer_nak;
  wire [     `GSL_SEQ_W-1:0] lr_ack_seq;
  wire                       lr_ack_due;
  wire                       lr_nak_pend;
  wire                       lr_bad_flit;
  wire                       lr_dup;

  // LINK TX
  wire                       lt_stop;
  wire [     `GSL_SEQ_W-1:0] lt_acked_seq;
  wire                       lt_gap_req;
  wire                       lt_ack_sent;
  wire                       lt_init_sent;
  wire                       lt_flit_sent;
  wire                       lt_nak_sent;
  wire                       lt_replay_start;
  wire                       lt_retry_limit;

  // PACKER
  wire                       xt_flit_valid;
  wire [     `GSL_SEQ_W-1:0] xt_flit_seq;
  wire                       xt_flit_cu;
  wire [   `GSL_UNITS_W-1:0] xt_flit_units;
  wire [               13:0] xt_busy_ahead;
  wire                       xt_wrow_req;
  wire [                7:0] xt_wrow_idx;
  wire                       xt_rrow_req;
  wire [                7:0] xt_rrow_idx;
  wire                       xt_stamp_sent;
  wire [                1:0] xt_take_req;
  wire [                2:0] xt_take_rsp;
  wire [                1:0] xt_take_dat;
  wire                       xt_take_mgt;
  wire                       xt_take_snp;
  wire                       xt_credit_stall;

  // RESERVATIONS
  wire                       wr_res_valid;
  wire [              127:0] wr_res_hdr;
  wire [                1:0] wr_res_hdr_units;
  wire [              191:0] wr_res_inl;
  wire [                1:0] wr_res_inl_units;
  wire                       wr_res_row_en;
  wire                       wr_res_row_be;
  wire [                7:0] wr_res_row;
  wire [      `GSL_CH_W-1:0] wr_res_chan;
  wire [      `GSL_MC_W-1:0] wr_res_class;
  wire                       wr_res_grant;
  wire                       rd_res_valid;
  wire [              127:0] rd_res_hdr;
  wire [                1:0] rd_res_hdr_units;
  wire [              191:0] rd_res_inl;
  wire [                1:0] rd_res_inl_units;
  wire                       rd_res_row_en;
  wire                       rd_res_row_be;
  wire [                7:0] rd_res_row;
  wire [      `GSL_CH_W-1:0] rd_res_chan;
  wire [      `GSL_MC_W-1:0] rd_res_class;
  wire                       rd_res_grant;
  wire                       rsp0_res_valid;
  wire [              127:0] rsp0_res_hdr;
  wire [                1:0] rsp0_res_hdr_units;
  wire [              191:0] rsp0_res_inl;
  wire [                1:0] rsp0_res_inl_units;
  wire                       rsp0_res_row_en;
  wire                       rsp0_res_row_be;
  wire [                7:0] rsp0_res_row;
  wire [      `GSL_CH_W-1:0] rsp0_res_chan;
  wire [      `GSL_MC_W-1:0] rsp0_res_class;
  wire                       rsp0_res_grant;
  wire                       rsp1_res_valid;
  wire [              127:0] rsp1_res_hdr;
  wire [                1:0] rsp1_res_hdr_units;
  wire [              191:0] rsp1_res_inl;
  wire [                1:0] rsp1_res_inl_units;
  wire                       rsp1_res_row_en;
  wire                       rsp1_res_row_be;
  wire [                7:0] rsp1_res_row;
  wire [      `GSL_CH_W-1:0] rsp1_res_chan;
  wire [      `GSL_MC_W-1:0] rsp1_res_class;
  wire                       rsp1_res_grant;
  wire                       mgt_res_valid;
  wire [              127:0] mgt_res_hdr;
  wire [                1:0] mgt_res_hdr_units;
  wire [              191:0] mgt_res_inl;
  wire [                1:0] mgt_res_inl_units;
  wire                       mgt_res_row_en;
  wire                       mgt_res_row_be;
  wire [                7:0] mgt_res_row;
  wire [      `GSL_CH_W-1:0] mgt_res_chan;
  wire [      `GSL_MC_W-1:0] mgt_res_class;
  wire                       mgt_res_grant;
  wire                       mgt_res_stamp;
  wire                       cm_res_valid;
  wire [              127:0] cm_res_hdr;
  wire [                1:0] cm_res_hdr_units;
  wire [              191:0] cm_res_inl;
  wire [                1:0] cm_res_inl_units;
  wire [      `GSL_CH_W-1:0] cm_res_chan;
  wire [      `GSL_MC_W-1:0] cm_res_class;
  wire                       cm_res_rsp2;
  wire                       cm_res_grant;
  wire                       cm_claim_go;
  wire                       cm_claim_snp;
  wire                       cm_go_pend;
  wire                       xt_cm_go_slot;
  wire                       xt_cm_snp_slot;

  // UNPACKER
  wire                       xr_req0_valid;
  wire [      `GSL_RQ_W-1:0] xr_req0;
  wire                       xr_req1_valid;
  wire [      `GSL_RQ_W-1:0] xr_req1;
  wire                       xr_dat_valid;
  wire [     `GSL_ROW_W-1:0] xr_dat_data;
  wire [`GSL_ROW_STRB_W-1:0] xr_dat_strb;
  wire                       xr_rsp_valid;
  wire [      `GSL_RS_W-1:0] xr_rsp;
  wire                       xr_rbuf_we;
  wire [     `GSL_TAG_W-1:0] xr_rbuf_tag;
  wire [     `GSL_ROW_W-1:0] xr_rbuf_data;
  wire                       xr_mgt_valid;
  wire [    `GSL_UNIT_W-1:0] xr_mgt_hdr;
  wire [              191:0] xr_mgt_pay;
  wire                       xr_mgt_replayed;
  wire                       xr_grant_valid;
  wire [              127:0] xr_grant;
  wire [                1:0] xr_free_req;
  wire                       xr_free_rsp;
  wire                       xr_free_dat;
  wire                       xr_free_mgt;
  wire                       xr_free_snp;
  wire                       xr_empty;
  wire                       xr_proto_err;
  wire                       xr_crsp_valid;
  wire                       xr_snp_valid;
  wire [      `GSL_CM_W-1:0] xr_snp;
  wire [                6:0] xr_snp_count;
  wire                       xr_snp_push;
  wire [                2:0] xr_snp_gos;
  wire [                2:0] xr_go_count;
  wire [                2:0] xr_srsp_count;

  // COHERENCE
  wire                       co_rsp_pop;
  wire                       co_snp_pop;
  wire [           4*32-1:0] co_regs;
  wire [           4*32-1:0] co_counts;
  wire [                4:0] cs_coh_clear;

  // CREDITS
  wire [    `GSL_CRED_W-1:0] cr_req;
  wire [    `GSL_CRED_W-1:0] cr_rsp;
  wire [    `GSL_CRED_W-1:0] cr_dat;
  wire [                3:0] cr_mgt;
  wire [    `GSL_CRED_W-1:0] cr_snp;
  wire [    `GSL_UNIT_W-1:0] cr_cu;
  wire [    `GSL_UNIT_W-1:0] cr_grant_cred;
  wire                       cr_grant_rx;
  wire [   `GSL_AGENT_W-1:0] cr_agent_id;
  wire                       cr_proto_err;

  // MANAGEMENT
  wire                       mg_mgt_pop;
  wire                       mg_tm_grant;
  wire                       mg_tsync_valid;
  wire [    `GSL_UNIT_W-1:0] mg_tsync_hdr;
  wire [              191:0] mg_tsync_pay;
  wire [    `GSL_UNIT_W-1:0] mg_peer_cap0;
  wire [    `GSL_UNIT_W-1:0] mg_peer_cap1;
  wire                       mg_rstprep_rx;
  wire                       mg_err_peer_reset;
  wire                       mg_err_link_down;
  wire                       mg_err_protocol;
  wire                       mg_err_retry;
  wire                       mg_err_quar;
  wire                       mg_mgt_poison;
  wire                       mg_mgt_unknown;

  // REQUESTER
  wire                       at_wrow_valid;
  wire [     `GSL_ROW_W-1:0] at_wrow_data;
  wire [`GSL_ROW_STRB_W-1:0] at_wrow_strb;
  wire                       at_wpc_valid;
  wire                       at_wpc_local;
  wire [                1:0] at_wpc_status;
  wire [      `GSL_ID_W-1:0] at_wpc_id;
  wire                       at_wpc_last;
  wire                       at_wpc_atomic_r;
  wire [                7:0] at_wpc_rextra;
  wire [                7:0] at_wpc_addr;
  wire [                2:0] at_wpc_size;
  wire                       at_rpc_valid;
  wire                       at_rpc_local;
  wire [                1:0] at_rpc_status;
  wire [      `GSL_ID_W-1:0] at_rpc_id;
  wire                       at_rpc_last;
  wire [                7:0] at_rpc_addr;
  wire [                2:0] at_rpc_size;
  wire [                8:0] at_rpc_beats;
  wire                       cp_wtag_valid;
  wire [     `GSL_ENT_W-1:0] cp_wtag;
  wire                       cp_rtag_valid;
  wire [     `GSL_ENT_W-1:0] cp_rtag;
  wire                       cp_wloc_valid;
  wire [     `GSL_ENT_W-1:0] cp_wloc;
  wire                       cp_rloc_valid;
  wire [     `GSL_ENT_W-1:0] cp_rloc;
  wire                       cp_rsp_pop;
  wire                       cp_outstanding;
  wire [                9:0] cp_quar_count;
  wire                       cp_quar_limit;
  wire                       cp_timeout;
  wire                       cp_late_rsp;
  wire                       cp_unexp_cpl;

  // COMPLETER
  wire [                1:0] ex_req_pop;
  wire                       ex_dat_req;
  wire [                7:0] ex_dat_row;
  wire                       ex_dat_free;
  wire [    `GSL_WIN_AW-1:0] ex_win_base;
  wire [    `GSL_WIN_AW-1:0] ex_win_limit;
  wire [   `GSL_WCTRL_W-1:0] ex_win_ctrl;
  wire                       ex_rrow_valid;
  wire [     `GSL_ROW_W-1:0] ex_rrow_data;
  wire                       ex_drained;
  wire                       ex_refused;
  wire                       ex_coh_refused;
  wire [   `GSL_AGENT_W-1:0] ex_refused_src;
  wire [    `GSL_WIN_AW-1:0] ex_refused_row;
  wire                       ex_rsp_drop;
  wire [                5:0] ex_atom_used;
  wire                       ex_atom_done;
  wire                       ex_atom_retry;
  wire                       ex_atom_error;
  wire                       ex_atom_wait;
  wire                       cs_win_we;
  wire [                5:0] cs_win_idx;
  wire [    `GSL_WIN_AW-1:0] cs_win_base;
  wire [    `GSL_WIN_AW-1:0] cs_win_limit;
  wire [   `GSL_WCTRL_W-1:0] cs_win_ctrl;

  // TIMEBASE
  wire [      `GSL_TB_W-1:0] tm_tx_time;
  wire                       tm_locked;
  wire                       tm_req_valid;
  wire [    `GSL_UNIT_W-1:0] tm_req_hdr;
  wire [              191:0] tm_req_inl;
  wire [                1:0] tm_req_inl_units;
  wire                       xr_tsync_push;
  wire [ `GSL_TB_INCR_W-1:0] tm_incr;
  wire [               31:0] tm_offset;
  wire [               11:0] tm_status;
  wire                       tm_ev_done;
  wire                       tm_ev_lost;
  wire                       tm_ev_stale;
  wire                       tm_ev_unlock;

  gsl_time #(
      .MGT_DEPTH(MGT_DEPTH)
  ) u_time (
      .clk             (clk),
      .rst             (rst),
      .link_rst        (link_rst),
      .ls_state        (ls_state),
      .cfg_root        (cfg_root),
      .cfg_tb_incr_ns  (cfg_tb_incr_ns),
      .cfg_tb_incr_frac(cfg_tb_incr_frac),
      .cfg_tsync       (cfg_tsync),
      .tm_req_valid    (tm_req_valid),
      .tm_req_hdr      (tm_req_hdr),
      .tm_req_inl      (tm_req_inl),
      .tm_req_inl_units(tm_req_inl_units),
      .mg_tm_grant     (mg_tm_grant),
      .mg_tsync_valid  (mg_tsync_valid),
      .mg_tsync_hdr    (mg_tsync_hdr),
      .mg_tsync_pay    (mg_tsync_pay),
      .xt_stamp_sent   (xt_stamp_sent),
      .tm_tx_time      (tm_tx_time),
      .xr_tsync_push   (xr_tsync_push),
      .mg_mgt_pop      (mg_mgt_pop),
      .xr_mgt_hdr      (xr_mgt_hdr),
      .xr_mgt_replayed (xr_mgt_replayed),
      .tb_ns           (tb_ns),
      .tb_frac         (tb_frac),
      .tm_locked       (tm_locked),
      .tm_incr         (tm_incr),
      .tm_offset       (tm_offset),
      .tm_status       (tm_status),
      .ev_tsync_done   (tm_ev_done),
      .ev_tsync_lost   (tm_ev_lost),
      .ev_tsync_stale  (tm_ev_stale),
      .ev_tsync_unlock (tm_ev_unlock)
  );
  assign tb_locked         = tm_locked;

  // COHERENCE PORT
  generate
    if (COHERENT != 0) begin : g_coh
      gsl_coh #(
          .GO_DEPTH (GO_DEPTH),
          .POOL     (SNP_POOL),
          .SNP_DEPTH(SNP_DEPTH)
      ) u_coh (
          .clk              (clk),
          .rst              (rst),
          .link_rst         (link_rst),
          .ls_state         (ls_state),
          .mg_peer_snp      (mg_peer_cap1[2]),
          .cr_agent_id      (cr_agent_id),
          .cr_rsp           (cr_rsp),
          .cr_snp           (cr_snp),
          .coh_snp_tx_valid (coh_snp_tx_valid),
          .coh_snp_tx_ready (coh_snp_tx_ready),
          .coh_snp_tx_agent (coh_snp_tx_agent),
          .coh_snp_tx_txn   (coh_snp_tx_txn),
          .coh_snp_tx_type  (coh_snp_tx_type),
          .coh_snp_tx_line  (coh_snp_tx_line),
          .coh_srsp_tx_valid(coh_srsp_tx_valid),
          .coh_srsp_tx_ready(coh_srsp_tx_ready),
          .coh_srsp_tx_agent(coh_srsp_tx_agent),
          .coh_srsp_tx_txn  (coh_srsp_tx_txn),
          .coh_srsp_tx_type (coh_srsp_tx_type),
          .coh_go_tx_valid  (coh_go_tx_valid),
          .coh_go_tx_ready  (coh_go_tx_ready),
          .coh_go_tx_agent  (coh_go_tx_agent),
          .coh_go_tx_txn    (coh_go_tx_txn),
          .coh_go_tx_type   (coh_go_tx_type),
          .coh_go_tx_line   (coh_go_tx_line),
          .coh_snp_rx_valid (coh_snp_rx_valid),
          .coh_snp_rx_ready (coh_snp_rx_ready),
          .coh_snp_rx_agent (coh_snp_rx_agent),
          .coh_snp_rx_txn   (coh_snp_rx_txn),
          .coh_snp_rx_type  (coh_snp_rx_type),
          .coh_snp_rx_line  (coh_snp_rx_line),
          .coh_srsp_rx_valid(coh_srsp_rx_valid),
          .coh_srsp_rx_ready(coh_srsp_rx_ready),
          .coh_srsp_rx_agent(coh_srsp_rx_agent),
          .coh_srsp_rx_txn  (coh_srsp_rx_txn),
          .coh_srsp_rx_type (coh_srsp_rx_type),
          .coh_go_rx_valid  (coh_go_rx_valid),
          .coh_go_rx_ready  (coh_go_rx_ready),
          .coh_go_rx_agent  (coh_go_rx_agent),
          .coh_go_rx_txn    (coh_go_rx_txn),
          .coh_go_rx_type   (coh_go_rx_type),
          .coh_go_rx_line   (coh_go_rx_line),
          .cm_res_valid     (cm_res_valid),
          .cm_res_hdr       (cm_res_hdr),
          .cm_res_hdr_units (cm_res_hdr_units),
          .cm_res_inl       (cm_res_inl),
          .cm_res_inl_units (cm_res_inl_units),
          .cm_res_chan      (cm_res_chan),
          .cm_res_class     (cm_res_class),
          .cm_res_rsp2      (cm_res_rsp2),
          .cm_res_grant     (cm_res_grant),
          .cm_claim_go      (cm_claim_go),
          .cm_claim_snp     (cm_claim_snp),
          .cm_go_pend       (cm_go_pend),
          .xt_cm_go_slot    (xt_cm_go_slot),
          .xt_cm_snp_slot   (xt_cm_snp_slot),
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
          .ex_coh_refused   (ex_coh_refused),
          .ex_refused_src   (ex_refused_src),
          .ex_refused_row   (ex_refused_row),
          .cs_coh_clear     (cs_coh_clear),
          .co_regs          (co_regs),
          .co_counts        (co_counts)
      );
    end else begin : g_mem
      assign coh_snp_tx_ready  = 1'b0;
      assign coh_srsp_tx_ready = 1'b0;
      assign coh_go_tx_ready   = 1'b0;
      assign coh_snp_rx_valid  = 1'b0;
      assign coh_snp_rx_agent  = {`GSL_AGENT_W{1'b0}};
      assign coh_snp_rx_txn    = {`GSL_TXN_W{1'b0}};
      assign coh_snp_rx_type   = {`GSL_CTYPE_W{1'b0}};
      assign coh_snp_rx_line   = {`GSL_LINE_W{1'b0}};
      assign coh_srsp_rx_valid = 1'b0;
      assign coh_srsp_rx_agent = {`GSL_AGENT_W{1'b0}};
      assign coh_srsp_rx_txn   = {`GSL_TXN_W{1'b0}};
      assign coh_srsp_rx_type  = {`GSL_CTYPE_W{1'b0}};
      assign coh_go_rx_valid   = 1'b0;
      assign coh_go_rx_agent   = {`GSL_AGENT_W{1'b0}};
      assign coh_go_rx_txn     = {`GSL_TXN_W{1'b0}};
      assign coh_go_rx_type    = {`GSL_CTYPE_W{1'b0}};
      assign coh_go_rx_line    = {`GSL_LINE_W{1'b0}};
      assign cm_res_valid      = 1'b0;
      assign cm_res_hdr        = 128'd0;
      assign cm_res_hdr_units  = 2'd0;
      assign cm_res_inl        = 192'd0;
      assign cm_res_inl_units  = 2'd0;
      assign cm_res_chan       = {`GSL_CH_W{1'b0}};
      assign cm_res_class      = {`GSL_MC_W{1'b0}};
      assign cm_res_rsp2       = 1'b0;
      assign cm_claim_go       = 1'b0;
      assign cm_claim_snp      = 1'b0;
      assign cm_go_pend        = 1'b0;
      assign co_rsp_pop        = 1'b0;
      assign co_snp_pop        = 1'b0;
      assign co_regs           = {4 * 32{1'b0}};
      assign co_counts         = {4 * 32{1'b0}};

      wire unused_mem = &{
        1'b0,
        coh_snp_tx_valid,
        coh_snp_tx_agent,
        coh_snp_tx_txn,
        coh_snp_tx_type,
        coh_snp_tx_line,
        coh_srsp_tx_valid,
        coh_srsp_tx_agent,
        coh_srsp_tx_txn,
        coh_srsp_tx_type,
        coh_go_tx_valid,
        coh_go_tx_agent,
        coh_go_tx_txn,
        coh_go_tx_type,
        coh_go_tx_line,
        coh_snp_rx_ready,
        coh_srsp_rx_ready,
        coh_go_rx_ready,
        cm_res_grant,
        xt_cm_go_slot,
        xt_cm_snp_slot,
        xr_crsp_valid,
        xr_snp_valid,
        xr_snp,
        xr_snp_count,
        xr_snp_push,
        xr_snp_gos,
        xr_go_count,
        xr_srsp_count,
        ex_coh_refused,
        ex_refused_src,
        ex_refused_row,
        cs_coh_clear
      };
    end
  endgenerate


  // REGISTERS
  gsl_csr #(
      .COHERENT    (COHERENT),
      .TAGS        (TAGS),
      .REPLAY_DEPTH(REPLAY_DEPTH),
      .ING_DEPTH   (ING_DEPTH),
      .WINDOWS     (WINDOWS),
      .ATOM_ENTRIES(ATOM_ENTRIES)
  ) u_csr (
      .clk(clk),
      .rst(rst),
      .s_apb_psel(s_apb_psel),
      .s_apb_penable(s_apb_penable),
      .s_apb_pwrite(s_apb_pwrite),
      .s_apb_paddr(s_apb_paddr),
      .s_apb_pwdata(s_apb_pwdata),
      .s_apb_pstrb(s_apb_pstrb),
      .s_apb_pprot(s_apb_pprot),
      .s_apb_prdata(s_apb_prdata),
      .s_apb_pready(s_apb_pready),
      .s_apb_pslverr(s_apb_pslverr),
      .cfg_link_en(cfg_link_en),
      .cfg_root(cfg_root),
      .cfg_link_reset(cfg_link_reset),
      .cfg_rstprep(cfg_rstprep),
      .cfg_local_agent(cfg_local_agent),
      .cfg_peer_agent(cfg_peer_agent),
      .cfg_tag_timeout(cfg_tag_timeout),
      .cfg_quar_thresh(cfg_quar_thresh),
      .cfg_replay_timer(cfg_replay_timer),
      .cfg_retry_limit(cfg_retry_limit),
      .cfg_nak_timer(cfg_nak_timer),
      .cfg_ack_n(cfg_ack_n),
      .cfg_ack_t(cfg_ack_t),
      .cfg_resp_lifetime(cfg_resp_lifetime),
      .cfg_reset_quar(cfg_reset_quar),
      .cfg_tb_incr_ns(cfg_tb_incr_ns),
      .cfg_tb_incr_frac(cfg_tb_incr_frac),
      .cfg_tsync(cfg_tsync),
      .cfg_link_hold(cfg_link_hold),
      .cs_win_we(cs_win_we),
      .cs_win_idx(cs_win_idx),
      .cs_win_base(cs_win_base),
      .cs_win_limit(cs_win_limit),
      .cs_win_ctrl(cs_win_ctrl),
      .ex_win_base(ex_win_base),
      .ex_win_limit(ex_win_limit),
      .ex_win_ctrl(ex_win_ctrl),
      .ls_state(ls_state),
      .mg_rstprep_rx(mg_rstprep_rx),
      .cr_agent_id(cr_agent_id),
      .tm_locked(tm_locked),
      .tm_time({tb_ns, tb_frac}),
      .tm_incr_ns(tm_incr[`GSL_TB_INCR_W-1:`GSL_TB_FRAC_W]),
      .tm_incr_frac(tm_incr[`GSL_TB_FRAC_W-1:0]),
      .tm_offset(tm_offset),
      .tm_status(tm_status),
      .ev_tsync_done(tm_ev_done),
      .ev_tsync_lost(tm_ev_lost),
      .ev_tsync_stale(tm_ev_stale),
      .ev_tsync_unlock(tm_ev_unlock),
      .cp_quar_count(cp_quar_count),
      .mg_peer_cap0(mg_peer_cap0),
      .mg_peer_cap1(mg_peer_cap1),
      .ev_err_cor({
        mg_err_peer_reset, cp_late_rsp, cp_timeout, mg_mgt_poison, lt_replay_start, lr_bad_flit
      }),
      .ev_err_uncor({mg_err_link_down, mg_err_quar, cp_unexp_cpl, mg_err_protocol, mg_err_retry}),
      .ev_flit_tx(lt_flit_sent),
      .ev_flit_rx(lr_flit_valid),
      .ev_crc_err(lr_bad_flit),
      .ev_nak_tx(lt_nak_sent),
      .ev_replay(lt_replay_start),
      .ev_dup(lr_dup),
      .ev_timeout(cp_timeout),
      .ev_late_rsp(cp_late_rsp),
      .ev_mgt_poison(mg_mgt_poison),
      .ev_mgt_unknown(mg_mgt_unknown),
      .ev_credit_stall(xt_credit_stall),
      .ev_link_reset(link_rst),
      .ev_rsp_drop(ex_rsp_drop),
      .ev_refused(ex_refused),
      .ex_atom_used(ex_atom_used),
      .ev_atom_done(ex_atom_done),
      .ev_atom_retry(ex_atom_retry),
      .ev_atom_error(ex_atom_error),
      .ev_atom_wait(ex_atom_wait),
      .co_regs(co_regs),
      .co_counts(co_counts),
      .cs_coh_clear(cs_coh_clear),
      .irq(irq),
      .err_cor(err_cor),
      .err_uncor(err_uncor)
  );

  // LINK STATE AND MANAGEMENT
  gsl_mgmt #(
      .COHERENT    (COHERENT),
      .TAGS        (TAGS),
      .REPLAY_DEPTH(REPLAY_DEPTH)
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

  // CREDITS
  gsl_credit #(
      .COHERENT (COHERENT),
      .ING_DEPTH(ING_DEPTH),
      .MGT_DEPTH(MGT_DEPTH),
      .SNP_DEPTH(SNP_DEPTH)
  ) u_credit (
      .clk            (clk),
      .rst            (rst),
      .link_rst       (link_rst),
      .ls_state       (ls_state),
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
      .rx_free_req    (xr_free_req),
      .rx_free_rsp    (xr_free_rsp),
      .rx_free_dat    (xr_free_dat),
      .rx_free_mgt    (xr_free_mgt),
      .rx_free_snp    (xr_free_snp),
      .cr_cu          (cr_cu),
      .cr_grant_cred  (cr_grant_cred),
      .cr_grant_rx    (cr_grant_rx),
      .cr_agent_id    (cr_agent_id),
      .cr_proto_err   (cr_proto_err)
  );

  // LINK LAYER
  gsl_link_tx #(
      .REPLAY_DEPTH(REPLAY_DEPTH)
  ) u_link_tx (
      .clk              (clk),
      .rst              (rst),
      .link_rst         (link_rst),
      .ls_state         (ls_state),
      .mg_init_seen     (mg_init_seen),
      .mg_init_echo     (mg_init_echo),
      .cfg_root         (cfg_root),
      .xt_flit_valid    (xt_flit_valid),
      .xt_flit_seq      (xt_flit_seq),
      .xt_flit_cu       (xt_flit_cu),
      .xt_flit_units    (xt_flit_units),
      .xt_busy_ahead    (xt_busy_ahead),
      .lt_stop          (lt_stop),
      .lt_acked_seq     (lt_acked_seq),
      .lt_gap_req       (lt_gap_req),
      .lr_ack_seq       (lr_ack_seq),
      .lr_ack_due       (lr_ack_due),
      .lr_nak_pend      (lr_nak_pend),
      .lt_ack_sent      (lt_ack_sent),
      .lr_peer_ack_valid(lr_peer_ack_valid),
      .lr_peer_ack      (lr_peer_ack),
      .lr_peer_nak      (lr_peer_nak),
      .cr_cu            (cr_cu),
      .cfg_replay_timer (cfg_replay_timer),
      .cfg_retry_limit  (cfg_retry_limit),
      .pcs_tx_valid     (pcs_tx_valid),
      .pcs_tx_sof       (pcs_tx_sof),
      .pcs_tx_data      (pcs_tx_data),
      .lt_init_sent     (lt_init_sent),
      .lt_flit_sent     (lt_flit_sent),
      .lt_nak_sent      (lt_nak_sent),
      .lt_replay_start  (lt_replay_start),
      .lt_retry_limit   (lt_retry_limit)
  );

  gsl_link_rx u_link_rx (
      .clk              (clk),
      .rst              (rst),
      .link_rst         (link_rst),
      .ls_state         (ls_state),
      .pcs_rx_valid     (pcs_rx_valid),
      .pcs_rx_sof       (pcs_rx_sof),
      .pcs_rx_data      (pcs_rx_data),
      .pcs_rx_err       (pcs_rx_err),
      .cfg_nak_timer    (cfg_nak_timer),
      .cfg_ack_n        (cfg_ack_n),
      .cfg_ack_t        (cfg_ack_t),
      .lr_flit_valid    (lr_flit_valid),
      .lr_flit_units    (lr_flit_units),
      .lr_flit_cu       (lr_flit_cu),
      .lr_flit_replayed (lr_flit_replayed),
      .lr_init_valid    (lr_init_valid),
      .lr_init_seen     (lr_init_seen),
      .lr_init_root     (lr_init_root),
      .lr_cu_valid      (lr_cu_valid),
      .lr_cu            (lr_cu),
      .lr_peer_ack_valid(lr_peer_ack_valid),
      .lr_peer_ack      (lr_peer_ack),
      .lr_peer_nak      (lr_peer_nak),
      .lr_ack_seq       (lr_ack_seq),
      .lr_ack_due       (lr_ack_due),
      .lr_nak_pend      (lr_nak_pend),
      .lt_ack_sent      (lt_ack_sent),
      .lr_bad_flit      (lr_bad_flit),
      .lr_dup           (lr_dup)
  );

  // PACKER
  gsl_xfr_tx #(
      .COHERENT    (COHERENT),
      .REPLAY_DEPTH(REPLAY_DEPTH)
  ) u_xfr_tx (
      .clk               (clk),
      .rst               (rst),
      .link_rst          (link_rst),
      .ls_state          (ls_state),
      .wr_res_valid      (wr_res_valid),
      .wr_res_hdr        (wr_res_hdr),
      .wr_res_hdr_units  (wr_res_hdr_units),
      .wr_res_inl        (wr_res_inl),
      .wr_res_inl_units  (wr_res_inl_units),
      .wr_res_row_en     (wr_res_row_en),
      .wr_res_row_be     (wr_res_row_be),
      .wr_res_row        (wr_res_row),
      .wr_res_chan       (wr_res_chan),
      .wr_res_class      (wr_res_class),
      .wr_res_grant      (wr_res_grant),
      .rd_res_valid      (rd_res_valid),
      .rd_res_hdr        (rd_res_hdr),
      .rd_res_hdr_units  (rd_res_hdr_units),
      .rd_res_inl        (rd_res_inl),
      .rd_res_inl_units  (rd_res_inl_units),
      .rd_res_row_en     (rd_res_row_en),
      .rd_res_row_be     (rd_res_row_be),
      .rd_res_row        (rd_res_row),
      .rd_res_chan       (rd_res_chan),
      .rd_res_class      (rd_res_class),
      .rd_res_grant      (rd_res_grant),
      .rsp0_res_valid    (rsp0_res_valid),
      .rsp0_res_hdr      (rsp0_res_hdr),
      .rsp0_res_hdr_units(rsp0_res_hdr_units),
      .rsp0_res_inl      (rsp0_res_inl),
      .rsp0_res_inl_units(rsp0_res_inl_units),
      .rsp0_res_row_en   (rsp0_res_row_en),
      .rsp0_res_row_be   (rsp0_res_row_be),
      .rsp0_res_row      (rsp0_res_row),
      .rsp0_res_chan     (rsp0_res_chan),
      .rsp0_res_class    (rsp0_res_class),
      .rsp0_res_grant    (rsp0_res_grant),
      .rsp1_res_valid    (rsp1_res_valid),
      .rsp1_res_hdr      (rsp1_res_hdr),
      .rsp1_res_hdr_units(rsp1_res_hdr_units),
      .rsp1_res_inl      (rsp1_res_inl),
      .rsp1_res_inl_units(rsp1_res_inl_units),
      .rsp1_res_row_en   (rsp1_res_row_en),
      .rsp1_res_row_be   (rsp1_res_row_be),
      .rsp1_res_row      (rsp1_res_row),
      .rsp1_res_chan     (rsp1_res_chan),
      .rsp1_res_class    (rsp1_res_class),
      .rsp1_res_grant    (rsp1_res_grant),
      .mgt_res_valid     (mgt_res_valid),
      .mgt_res_hdr       (mgt_res_hdr),
      .mgt_res_hdr_units (mgt_res_hdr_units),
      .mgt_res_inl       (mgt_res_inl),
      .mgt_res_inl_units (mgt_res_inl_units),
      .mgt_res_row_en    (mgt_res_row_en),
      .mgt_res_row_be    (mgt_res_row_be),
      .mgt_res_row       (mgt_res_row),
      .mgt_res_chan      (mgt_res_chan),
      .mgt_res_class     (mgt_res_class),
      .mgt_res_grant     (mgt_res_grant),
      .cm_res_valid      (cm_res_valid),
      .cm_res_hdr        (cm_res_hdr),
      .cm_res_hdr_units  (cm_res_hdr_units),
      .cm_res_inl        (cm_res_inl),
      .cm_res_inl_units  (cm_res_inl_units),
      .cm_res_row_en     (1'b0),
      .cm_res_row_be     (1'b0),
      .cm_res_row        (8'd0),
      .cm_res_chan       (cm_res_chan),
      .cm_res_class      (cm_res_class),
      .cm_res_rsp2       (cm_res_rsp2),
      .cm_res_grant      (cm_res_grant),
      .cm_claim_go       (cm_claim_go),
      .cm_claim_snp      (cm_claim_snp),
      .cm_go_pend        (cm_go_pend),
      .xt_cm_go_slot     (xt_cm_go_slot),
      .xt_cm_snp_slot    (xt_cm_snp_slot),
      .mgt_res_stamp     (mgt_res_stamp),
      .xt_wrow_req       (xt_wrow_req),
      .xt_wrow_idx       (xt_wrow_idx),
      .at_wrow_valid     (at_wrow_valid),
      .at_wrow_data      (at_wrow_data),
      .at_wrow_strb      (at_wrow_strb),
      .xt_rrow_req       (xt_rrow_req),
      .xt_rrow_idx       (xt_rrow_idx),
      .ex_rrow_valid     (ex_rrow_valid),
      .ex_rrow_data      (ex_rrow_data),
      .tm_tx_time        (tm_tx_time),
      .xt_stamp_sent     (xt_stamp_sent),
      .cr_req            (cr_req),
      .cr_rsp            (cr_rsp),
      .cr_dat            (cr_dat),
      .cr_mgt            (cr_mgt),
      .cr_snp            (cr_snp),
      .xt_take_req       (xt_take_req),
      .xt_take_rsp       (xt_take_rsp),
      .xt_take_dat       (xt_take_dat),
      .xt_take_mgt       (xt_take_mgt),
      .xt_take_snp       (xt_take_snp),
      .xt_credit_stall   (xt_credit_stall),
      .xt_flit_valid     (xt_flit_valid),
      .xt_flit_seq       (xt_flit_seq),
      .xt_flit_cu        (xt_flit_cu),
      .xt_flit_units     (xt_flit_units),
      .xt_busy_ahead     (xt_busy_ahead),
      .lt_stop           (lt_stop),
      .lt_acked_seq      (lt_acked_seq),
      .lt_gap_req        (lt_gap_req)
  );

  // UNPACKER
  gsl_xfr_rx #(
      .COHERENT (COHERENT),
      .ING_DEPTH(ING_DEPTH),
      .MGT_DEPTH(MGT_DEPTH),
      .SNP_DEPTH(SNP_DEPTH)
  ) u_xfr_rx (
      .clk             (clk),
      .rst             (rst),
      .link_rst        (link_rst),
      .ls_state        (ls_state),
      .lr_flit_valid   (lr_flit_valid),
      .lr_flit_units   (lr_flit_units),
      .lr_flit_cu      (lr_flit_cu),
      .lr_flit_replayed(lr_flit_replayed),
      .xr_req0_valid   (xr_req0_valid),
      .xr_req0         (xr_req0),
      .xr_req1_valid   (xr_req1_valid),
      .xr_req1         (xr_req1),
      .ex_req_pop      (ex_req_pop),
      .ex_dat_req      (ex_dat_req),
      .ex_dat_row      (ex_dat_row),
      .xr_dat_valid    (xr_dat_valid),
      .xr_dat_data     (xr_dat_data),
      .xr_dat_strb     (xr_dat_strb),
      .ex_dat_free     (ex_dat_free),
      .xr_rsp_valid    (xr_rsp_valid),
      .xr_rsp          (xr_rsp),
      .cp_rsp_pop      (cp_rsp_pop),
      .xr_rbuf_we      (xr_rbuf_we),
      .xr_rbuf_tag     (xr_rbuf_tag),
      .xr_rbuf_data    (xr_rbuf_data),
      .xr_crsp_valid   (xr_crsp_valid),
      .co_rsp_pop      (co_rsp_pop),
      .xr_snp_valid    (xr_snp_valid),
      .xr_snp          (xr_snp),
      .co_snp_pop      (co_snp_pop),
      .xr_snp_count    (xr_snp_count),
      .xr_snp_push     (xr_snp_push),
      .xr_snp_gos      (xr_snp_gos),
      .xr_go_count     (xr_go_count),
      .xr_srsp_count   (xr_srsp_count),
      .xr_mgt_valid    (xr_mgt_valid),
      .xr_mgt_hdr      (xr_mgt_hdr),
      .xr_mgt_pay      (xr_mgt_pay),
      .xr_mgt_replayed (xr_mgt_replayed),
      .mg_mgt_pop      (mg_mgt_pop),
      .xr_tsync_push   (xr_tsync_push),
      .xr_grant_valid  (xr_grant_valid),
      .xr_grant        (xr_grant),
      .xr_free_req     (xr_free_req),
      .xr_free_rsp     (xr_free_rsp),
      .xr_free_dat     (xr_free_dat),
      .xr_free_mgt     (xr_free_mgt),
      .xr_free_snp     (xr_free_snp),
      .xr_empty        (xr_empty),
      .xr_proto_err    (xr_proto_err)
  );

  // REQUESTER
  gsl_axi_tx #(
      .COHERENT(COHERENT)
  ) u_axi_tx (
      .clk             (clk),
      .rst             (rst),
      .link_rst        (link_rst),
      .ls_state        (ls_state),
      .cr_agent_id     (cr_agent_id),
      .s_axi_awid      (s_axi_awid),
      .s_axi_awaddr    (s_axi_awaddr),
      .s_axi_awlen     (s_axi_awlen),
      .s_axi_awsize    (s_axi_awsize),
      .s_axi_awburst   (s_axi_awburst),
      .s_axi_awlock    (s_axi_awlock),
      .s_axi_awcache   (s_axi_awcache),
      .s_axi_awprot    (s_axi_awprot),
      .s_axi_awuser    (s_axi_awuser),
      .s_axi_awatop    (s_axi_awatop),
      .s_axi_awvalid   (s_axi_awvalid),
      .s_axi_awready   (s_axi_awready),
      .s_axi_wdata     (s_axi_wdata),
      .s_axi_wstrb     (s_axi_wstrb),
      .s_axi_wlast     (s_axi_wlast),
      .s_axi_wvalid    (s_axi_wvalid),
      .s_axi_wready    (s_axi_wready),
      .s_axi_arid      (s_axi_arid),
      .s_axi_araddr    (s_axi_araddr),
      .s_axi_arlen     (s_axi_arlen),
      .s_axi_arsize    (s_axi_arsize),
      .s_axi_arburst   (s_axi_arburst),
      .s_axi_arlock    (s_axi_arlock),
      .s_axi_arcache   (s_axi_arcache),
      .s_axi_arprot    (s_axi_arprot),
      .s_axi_aruser    (s_axi_aruser),
      .s_axi_arvalid   (s_axi_arvalid),
      .s_axi_arready   (s_axi_arready),
      .wr_res_valid    (wr_res_valid),
      .wr_res_hdr      (wr_res_hdr),
      .wr_res_hdr_units(wr_res_hdr_units),
      .wr_res_inl      (wr_res_inl),
      .wr_res_inl_units(wr_res_inl_units),
      .wr_res_row_en   (wr_res_row_en),
      .wr_res_row_be   (wr_res_row_be),
      .wr_res_row      (wr_res_row),
      .wr_res_chan     (wr_res_chan),
      .wr_res_class    (wr_res_class),
      .wr_res_grant    (wr_res_grant),
      .rd_res_valid    (rd_res_valid),
      .rd_res_hdr      (rd_res_hdr),
      .rd_res_hdr_units(rd_res_hdr_units),
      .rd_res_inl      (rd_res_inl),
      .rd_res_inl_units(rd_res_inl_units),
      .rd_res_row_en   (rd_res_row_en),
      .rd_res_row_be   (rd_res_row_be),
      .rd_res_row      (rd_res_row),
      .rd_res_chan     (rd_res_chan),
      .rd_res_class    (rd_res_class),
      .rd_res_grant    (rd_res_grant),
      .xt_wrow_req     (xt_wrow_req),
      .xt_wrow_idx     (xt_wrow_idx),
      .at_wrow_valid   (at_wrow_valid),
      .at_wrow_data    (at_wrow_data),
      .at_wrow_strb    (at_wrow_strb),
      .cp_wtag_valid   (cp_wtag_valid),
      .cp_wtag         (cp_wtag),
      .cp_rtag_valid   (cp_rtag_valid),
      .cp_rtag         (cp_rtag),
      .cp_wloc_valid   (cp_wloc_valid),
      .cp_wloc         (cp_wloc),
      .cp_rloc_valid   (cp_rloc_valid),
      .cp_rloc         (cp_rloc),
      .at_wpc_valid    (at_wpc_valid),
      .at_wpc_local    (at_wpc_local),
      .at_wpc_status   (at_wpc_status),
      .at_wpc_id       (at_wpc_id),
      .at_wpc_last     (at_wpc_last),
      .at_wpc_atomic_r (at_wpc_atomic_r),
      .at_wpc_rextra   (at_wpc_rextra),
      .at_wpc_addr     (at_wpc_addr),
      .at_wpc_size     (at_wpc_size),
      .at_rpc_valid    (at_rpc_valid),
      .at_rpc_local    (at_rpc_local),
      .at_rpc_status   (at_rpc_status),
      .at_rpc_id       (at_rpc_id),
      .at_rpc_last     (at_rpc_last),
      .at_rpc_addr     (at_rpc_addr),
      .at_rpc_size     (at_rpc_size),
      .at_rpc_beats    (at_rpc_beats)
  );

  gsl_cpl #(
      .TAGS(TAGS)
  ) u_cpl (
      .clk            (clk),
      .rst            (rst),
      .link_rst       (link_rst),
      .cfg_tag_timeout(cfg_tag_timeout),
      .cfg_quar_thresh(cfg_quar_thresh),
      .cfg_reset_quar (cfg_reset_quar),
      .cp_wtag_valid  (cp_wtag_valid),
      .cp_wtag        (cp_wtag),
      .cp_rtag_valid  (cp_rtag_valid),
      .cp_rtag        (cp_rtag),
      .cp_wloc_valid  (cp_wloc_valid),
      .cp_wloc        (cp_wloc),
      .cp_rloc_valid  (cp_rloc_valid),
      .cp_rloc        (cp_rloc),
      .at_wpc_valid   (at_wpc_valid),
      .at_wpc_local   (at_wpc_local),
      .at_wpc_status  (at_wpc_status),
      .at_wpc_id      (at_wpc_id),
      .at_wpc_last    (at_wpc_last),
      .at_wpc_atomic_r(at_wpc_atomic_r),
      .at_wpc_rextra  (at_wpc_rextra),
      .at_wpc_addr    (at_wpc_addr),
      .at_wpc_size    (at_wpc_size),
      .at_rpc_valid   (at_rpc_valid),
      .at_rpc_local   (at_rpc_local),
      .at_rpc_status  (at_rpc_status),
      .at_rpc_id      (at_rpc_id),
      .at_rpc_last    (at_rpc_last),
      .at_rpc_addr    (at_rpc_addr),
      .at_rpc_size    (at_rpc_size),
      .at_rpc_beats   (at_rpc_beats),
      .xr_rsp_valid   (xr_rsp_valid),
      .xr_rsp         (xr_rsp),
      .cp_rsp_pop     (cp_rsp_pop),
      .xr_rbuf_we     (xr_rbuf_we),
      .xr_rbuf_tag    (xr_rbuf_tag),
      .xr_rbuf_data   (xr_rbuf_data),
      .s_axi_bid      (s_axi_bid),
      .s_axi_bresp    (s_axi_bresp),
      .s_axi_bvalid   (s_axi_bvalid),
      .s_axi_bready   (s_axi_bready),
      .s_axi_rid      (s_axi_rid),
      .s_axi_rdata    (s_axi_rdata),
      .s_axi_rresp    (s_axi_rresp),
      .s_axi_rlast    (s_axi_rlast),
      .s_axi_rvalid   (s_axi_rvalid),
      .s_axi_rready   (s_axi_rready),
      .cp_outstanding (cp_outstanding),
      .cp_quar_count  (cp_quar_count),
      .cp_quar_limit  (cp_quar_limit),
      .cp_timeout     (cp_timeout),
      .cp_late_rsp    (cp_late_rsp),
      .cp_unexp_cpl   (cp_unexp_cpl)
  );

  // COMPLETER
  gsl_rx_exec #(
      .EXEC_OPS    (EXEC_OPS),
      .WINDOWS     (WINDOWS),
      .ATOM_ENTRIES(ATOM_ENTRIES)
  ) u_rx_exec (
      .clk               (clk),
      .rst               (rst),
      .link_rst          (link_rst),
      .ls_state          (ls_state),
      .cr_agent_id       (cr_agent_id),
      .cfg_resp_lifetime (cfg_resp_lifetime),
      .xr_req0_valid     (xr_req0_valid),
      .xr_req0           (xr_req0),
      .xr_req1_valid     (xr_req1_valid),
      .xr_req1           (xr_req1),
      .ex_req_pop        (ex_req_pop),
      .ex_dat_req        (ex_dat_req),
      .ex_dat_row        (ex_dat_row),
      .xr_dat_valid      (xr_dat_valid),
      .xr_dat_data       (xr_dat_data),
      .xr_dat_strb       (xr_dat_strb),
      .ex_dat_free       (ex_dat_free),
      .cs_win_we         (cs_win_we),
      .cs_win_idx        (cs_win_idx),
      .cs_win_base       (cs_win_base),
      .cs_win_limit      (cs_win_limit),
      .cs_win_ctrl       (cs_win_ctrl),
      .ex_win_base       (ex_win_base),
      .ex_win_limit      (ex_win_limit),
      .ex_win_ctrl       (ex_win_ctrl),
      .m_axi_awid        (m_axi_awid),
      .m_axi_awaddr      (m_axi_awaddr),
      .m_axi_awlen       (m_axi_awlen),
      .m_axi_awsize      (m_axi_awsize),
      .m_axi_awburst     (m_axi_awburst),
      .m_axi_awlock      (m_axi_awlock),
      .m_axi_awcache     (m_axi_awcache),
      .m_axi_awprot      (m_axi_awprot),
      .m_axi_awuser      (m_axi_awuser),
      .m_axi_awvalid     (m_axi_awvalid),
      .m_axi_awready     (m_axi_awready),
      .m_axi_wdata       (m_axi_wdata),
      .m_axi_wstrb       (m_axi_wstrb),
      .m_axi_wlast       (m_axi_wlast),
      .m_axi_wvalid      (m_axi_wvalid),
      .m_axi_wready      (m_axi_wready),
      .m_axi_bid         (m_axi_bid),
      .m_axi_bresp       (m_axi_bresp),
      .m_axi_bvalid      (m_axi_bvalid),
      .m_axi_bready      (m_axi_bready),
      .m_axi_arid        (m_axi_arid),
      .m_axi_araddr      (m_axi_araddr),
      .m_axi_arlen       (m_axi_arlen),
      .m_axi_arsize      (m_axi_arsize),
      .m_axi_arburst     (m_axi_arburst),
      .m_axi_arlock      (m_axi_arlock),
      .m_axi_arcache     (m_axi_arcache),
      .m_axi_arprot      (m_axi_arprot),
      .m_axi_aruser      (m_axi_aruser),
      .m_axi_arvalid     (m_axi_arvalid),
      .m_axi_arready     (m_axi_arready),
      .m_axi_rid         (m_axi_rid),
      .m_axi_rdata       (m_axi_rdata),
      .m_axi_rresp       (m_axi_rresp),
      .m_axi_rlast       (m_axi_rlast),
      .m_axi_rvalid      (m_axi_rvalid),
      .m_axi_rready      (m_axi_rready),
      .rsp0_res_valid    (rsp0_res_valid),
      .rsp0_res_hdr      (rsp0_res_hdr),
      .rsp0_res_hdr_units(rsp0_res_hdr_units),
      .rsp0_res_inl      (rsp0_res_inl),
      .rsp0_res_inl_units(rsp0_res_inl_units),
      .rsp0_res_row_en   (rsp0_res_row_en),
      .rsp0_res_row_be   (rsp0_res_row_be),
      .rsp0_res_row      (rsp0_res_row),
      .rsp0_res_chan     (rsp0_res_chan),
      .rsp0_res_class    (rsp0_res_class),
      .rsp0_res_grant    (rsp0_res_grant),
      .rsp1_res_valid    (rsp1_res_valid),
      .rsp1_res_hdr      (rsp1_res_hdr),
      .rsp1_res_hdr_units(rsp1_res_hdr_units),
      .rsp1_res_inl      (rsp1_res_inl),
      .rsp1_res_inl_units(rsp1_res_inl_units),
      .rsp1_res_row_en   (rsp1_res_row_en),
      .rsp1_res_row_be   (rsp1_res_row_be),
      .rsp1_res_row      (rsp1_res_row),
      .rsp1_res_chan     (rsp1_res_chan),
      .rsp1_res_class    (rsp1_res_class),
      .rsp1_res_grant    (rsp1_res_grant),
      .xt_rrow_req       (xt_rrow_req),
      .xt_rrow_idx       (xt_rrow_idx),
      .ex_rrow_valid     (ex_rrow_valid),
      .ex_rrow_data      (ex_rrow_data),
      .ex_drained        (ex_drained),
      .ex_refused        (ex_refused),
      .ex_coh_refused    (ex_coh_refused),
      .ex_refused_src    (ex_refused_src),
      .ex_refused_row    (ex_refused_row),
      .ex_rsp_drop       (ex_rsp_drop),
      .ex_atom_used      (ex_atom_used),
      .ex_atom_done      (ex_atom_done),
      .ex_atom_retry     (ex_atom_retry),
      .ex_atom_error     (ex_atom_error),
      .ex_atom_wait      (ex_atom_wait)
  );

endmodule
