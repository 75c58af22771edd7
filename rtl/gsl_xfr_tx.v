// Transmit half of the flit packer: slot calendar, reservations and flit build.
`include "gsl_defs.vh"
module gsl_xfr_tx #(
    parameter COHERENT     = 0,
    parameter REPLAY_DEPTH = 256
) (
    input  wire                       clk,
    input  wire                       rst,
    input  wire                       link_rst,
    input  wire [      `GSL_LS_W-1:0] ls_state,
    // RESERVATION, WR
    input  wire                       wr_res_valid,
    input  wire [              127:0] wr_res_hdr,
    input  wire [                1:0] wr_res_hdr_units,
    input  wire [              191:0] wr_res_inl,
    input  wire [                1:0] wr_res_inl_units,
    input  wire                       wr_res_row_en,
    input  wire                       wr_res_row_be,
    input  wire [                7:0] wr_res_row,
    input  wire [      `GSL_CH_W-1:0] wr_res_chan,
    input  wire [      `GSL_MC_W-1:0] wr_res_class,
    output wire                       wr_res_grant,
    // RESERVATION, RD
    input  wire                       rd_res_valid,
    input  wire [              127:0] rd_res_hdr,
    input  wire [                1:0] rd_res_hdr_units,
    input  wire [              191:0] rd_res_inl,
    input  wire [                1:0] rd_res_inl_units,
    input  wire                       rd_res_row_en,
    input  wire                       rd_res_row_be,
    input  wire [                7:0] rd_res_row,
    input  wire [      `GSL_CH_W-1:0] rd_res_chan,
    input  wire [      `GSL_MC_W-1:0] rd_res_class,
    output wire                       rd_res_grant,
    // RESERVATION, RSP0
    input  wire                       rsp0_res_valid,
    input  wire [              127:0] rsp0_res_hdr,
    input  wire [                1:0] rsp0_res_hdr_units,
    input  wire [              191:0] rsp0_res_inl,
    input  wire [                1:0] rsp0_res_inl_units,
    input  wire                       rsp0_res_row_en,
    input  wire                       rsp0_res_row_be,
    input  wire [                7:0] rsp0_res_row,
    input  wire [      `GSL_CH_W-1:0] rsp0_res_chan,
    input  wire [      `GSL_MC_W-1:0] rsp0_res_class,
    output wire                       rsp0_res_grant,
    // RESERVATION, RSP1
    input  wire                       rsp1_res_valid,
    input  wire [              127:0] rsp1_res_hdr,
    input  wire [                1:0] rsp1_res_hdr_units,
    input  wire [              191:0] rsp1_res_inl,
    input  wire [                1:0] rsp1_res_inl_units,
    input  wire                       rsp1_res_row_en,
    input  wire                       rsp1_res_row_be,
    input  wire [                7:0] rsp1_res_row,
    input  wire [      `GSL_CH_W-1:0] rsp1_res_chan,
    input  wire [      `GSL_MC_W-1:0] rsp1_res_class,
    output wire                       rsp1_res_grant,
    // RESERVATION, MGT
    input  wire                       mgt_res_valid,
    input  wire [              127:0] mgt_res_hdr,
    input  wire [                1:0] mgt_res_hdr_units,
    input  wire [              191:0] mgt_res_inl,
    input  wire [                1:0] mgt_res_inl_units,
    input  wire                       mgt_res_row_en,
    input  wire                       mgt_res_row_be,
    input  wire [                7:0] mgt_res_row,
    input  wire [      `GSL_CH_W-1:0] mgt_res_chan,
    input  wire [      `GSL_MC_W-1:0] mgt_res_class,
    output wire                       mgt_res_grant,
    // RESERVATION, CM
    input  wire                       cm_res_valid,
    input  wire [              127:0] cm_res_hdr,
    input  wire [                1:0] cm_res_hdr_units,
    input  wire [              191:0] cm_res_inl,
    input  wire [                1:0] cm_res_inl_units,
    input  wire                       cm_res_row_en,
    input  wire                       cm_res_row_be,
    input  wire [                7:0] cm_res_row,
    input  wire [      `GSL_CH_W-1:0] cm_res_chan,
    input  wire [      `GSL_MC_W-1:0] cm_res_class,
    input  wire                       cm_res_rsp2,
    output wire                       cm_res_grant,
    input  wire                       cm_claim_go,
    input  wire                       cm_claim_snp,
    input  wire                       cm_go_pend,
    output wire                       xt_cm_go_slot,
    output wire                       xt_cm_snp_slot,
    input  wire                       mgt_res_stamp,
    // ROW FETCH
    output wire                       xt_wrow_req,
    output wire [                7:0] xt_wrow_idx,
    input  wire                       at_wrow_valid,
    input  wire [     `GSL_ROW_W-1:0] at_wrow_data,
    input  wire [`GSL_ROW_STRB_W-1:0] at_wrow_strb,
    output wire                       xt_rrow_req,
    output wire [                7:0] xt_rrow_idx,
    input  wire                       ex_rrow_valid,
    input  wire [     `GSL_ROW_W-1:0] ex_rrow_data,
    // TIMESTAMPS
    input  wire [      `GSL_TB_W-1:0] tm_tx_time,
    output wire                       xt_stamp_sent,
    // CREDITS
    input  wire [    `GSL_CRED_W-1:0] cr_req,
    input  wire [    `GSL_CRED_W-1:0] cr_rsp,
    input  wire [    `GSL_CRED_W-1:0] cr_dat,
    input  wire [                3:0] cr_mgt,
    input  wire [    `GSL_CRED_W-1:0] cr_snp,
    output wire [                1:0] xt_take_req,
    output wire [                2:0] xt_take_rsp,
    output wire [                1:0] xt_take_dat,
    output wire                       xt_take_mgt,
    output wire                       xt_take_snp,
    output wire                       xt_credit_stall,
    // LINK TX
    output wire                       xt_flit_valid,
    output wire [     `GSL_SEQ_W-1:0] xt_flit_seq,
    output wire                       xt_flit_cu,
    output wire [   `GSL_UNITS_W-1:0] xt_flit_units,
    output wire [               13:0] xt_busy_ahead,
    input  wire                       lt_stop,
    input  wire [     `GSL_SEQ_W-1:0] lt_acked_seq,
    input  wire                       lt_gap_req
);
  localparam UW = `GSL_UNIT_W;

  // CALENDAR
  wire pa_mgt_en;
  wire [4:0] pa_mgt_pos;
  wire pa_cm_en;
  wire [4:0] pa_cm_pos;
  wire pa_rsp0_en;
  wire [4:0] pa_rsp0_pos;
  wire pa_rsp1_en;
  wire [4:0] pa_rsp1_pos;
  wire pa_row_rsp1;
  wire pb_rd_en;
  wire [4:0] pb_rd_pos;
  wire pb_wr_en;
  wire [4:0] pb_wr_pos;
  wire pb_row_en;
  wire [4:0] pb_row_pos;
  wire rec_valid;
  wire [1:0] rec_idx;
  wire [`GSL_SEQ_W-1:0] rec_seq;
  wire rec_cu;
  wire rec_new_en;
  wire rec_new_reg;
  wire rec_new_be;
  wire [5:0] rec_new_be_lo;
  wire [5:0] rec_new_row_lo;
  wire rec_fetch_wr;
  wire [7:0] rec_fetch_idx;
  wire rec_cont_en;
  wire rec_cont_reg;
  wire [1:0] rec_cont_m;
  wire [2:0] rec_cont_be_n;
  wire [4:0] rec_cont_row_lo;
  wire [5:0] rec_cont_end;
  wire rec_stamp_en;
  wire rec_stamp_rsp;
  wire [4:0] rec_stamp_slot;

  // rd, mgt and cm never carry a row
  wire unused_rows = &{1'b0, rd_res_row_be, rd_res_row, mgt_res_row_be, mgt_res_row, cm_res_row_be,
      cm_res_row};

  // byte enables share the row shifter, and each row register has a fixed role
  wire unused_be = &{1'b0, rec_new_be, rec_cont_be_n, rec_cont_row_lo, rec_new_reg, rec_cont_reg};

  wire mgt_tsync_rsp = (mgt_res_hdr[`GSL_HDR_OP] == `GSL_OP_MGT) &&
      (mgt_res_hdr[`GSL_MH_TYPE] == `GSL_MT_TSYNC_RSP);

  gsl_xfr_cal #(
      .REPLAY_DEPTH(REPLAY_DEPTH)
  ) u_cal (
      .clk               (clk),
      .rst               (rst),
      .link_rst          (link_rst),
      .ls_state          (ls_state),
      .wr_res_valid      (wr_res_valid),
      .wr_res_hdr_units  (wr_res_hdr_units),
      .wr_res_inl_units  (wr_res_inl_units),
      .wr_res_row_en     (wr_res_row_en),
      .wr_res_row_be     (wr_res_row_be),
      .wr_res_row        (wr_res_row),
      .wr_res_chan       (wr_res_chan),
      .wr_res_class      (wr_res_class),
      .wr_res_grant      (wr_res_grant),
      .rd_res_valid      (rd_res_valid),
      .rd_res_hdr_units  (rd_res_hdr_units),
      .rd_res_inl_units  (rd_res_inl_units),
      .rd_res_row_en     (rd_res_row_en),
      .rd_res_chan       (rd_res_chan),
      .rd_res_class      (rd_res_class),
      .rd_res_grant      (rd_res_grant),
      .rsp0_res_valid    (rsp0_res_valid),
      .rsp0_res_hdr_units(rsp0_res_hdr_units),
      .rsp0_res_inl_units(rsp0_res_inl_units),
      .rsp0_res_row_en   (rsp0_res_row_en),
      .rsp0_res_row_be   (rsp0_res_row_be),
      .rsp0_res_row      (rsp0_res_row),
      .rsp0_res_chan     (rsp0_res_chan),
      .rsp0_res_class    (rsp0_res_class),
      .rsp0_res_grant    (rsp0_res_grant),
      .rsp1_res_valid    (rsp1_res_valid),
      .rsp1_res_hdr_units(rsp1_res_hdr_units),
      .rsp1_res_inl_units(rsp1_res_inl_units),
      .rsp1_res_row_en   (rsp1_res_row_en),
      .rsp1_res_row_be   (rsp1_res_row_be),
      .rsp1_res_row      (rsp1_res_row),
      .rsp1_res_chan     (rsp1_res_chan),
      .rsp1_res_class    (rsp1_res_class),
      .rsp1_res_grant    (rsp1_res_grant),
      .mgt_res_valid     (mgt_res_valid),
      .mgt_res_hdr_units (mgt_res_hdr_units),
      .mgt_res_inl_units (mgt_res_inl_units),
      .mgt_res_row_en    (mgt_res_row_en),
      .mgt_res_chan      (mgt_res_chan),
      .mgt_res_class     (mgt_res_class),
      .mgt_res_stamp     (mgt_res_stamp),
      .mgt_res_tsync_rsp (mgt_tsync_rsp),
      .mgt_res_grant     (mgt_res_grant),
      .cm_res_valid      (cm_res_valid),
      .cm_res_hdr_units  (cm_res_hdr_units),
      .cm_res_inl_units  (cm_res_inl_units),
      .cm_res_row_en     (cm_res_row_en),
      .cm_res_chan       (cm_res_chan),
      .cm_res_class      (cm_res_class),
      .cm_res_rsp2       (cm_res_rsp2),
      .cm_res_grant      (cm_res_grant),
      .cm_claim_go       (cm_claim_go),
      .cm_claim_snp      (cm_claim_snp),
      .cm_go_pend        (cm_go_pend),
      .xt_cm_go_slot     (xt_cm_go_slot),
      .xt_cm_snp_slot    (xt_cm_snp_slot),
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
      .xt_busy_ahead     (xt_busy_ahead),
      .lt_stop           (lt_stop),
      .lt_acked_seq      (lt_acked_seq),
      .lt_gap_req        (lt_gap_req),
      .pa_mgt_en         (pa_mgt_en),
      .pa_mgt_pos        (pa_mgt_pos),
      .pa_cm_en          (pa_cm_en),
      .pa_cm_pos         (pa_cm_pos),
      .pa_rsp0_en        (pa_rsp0_en),
      .pa_rsp0_pos       (pa_rsp0_pos),
      .pa_rsp1_en        (pa_rsp1_en),
      .pa_rsp1_pos       (pa_rsp1_pos),
      .pa_row_rsp1       (pa_row_rsp1),
      .pb_rd_en          (pb_rd_en),
      .pb_rd_pos         (pb_rd_pos),
      .pb_wr_en          (pb_wr_en),
      .pb_wr_pos         (pb_wr_pos),
      .pb_row_en         (pb_row_en),
      .pb_row_pos        (pb_row_pos),
      .rec_valid         (rec_valid),
      .rec_idx           (rec_idx),
      .rec_seq           (rec_seq),
      .rec_cu            (rec_cu),
      .rec_new_en        (rec_new_en),
      .rec_new_reg       (rec_new_reg),
      .rec_new_be        (rec_new_be),
      .rec_new_be_lo     (rec_new_be_lo),
      .rec_new_row_lo    (rec_new_row_lo),
      .rec_fetch_wr      (rec_fetch_wr),
      .rec_fetch_idx     (rec_fetch_idx),
      .rec_cont_en       (rec_cont_en),
      .rec_cont_reg      (rec_cont_reg),
      .rec_cont_m        (rec_cont_m),
      .rec_cont_be_n     (rec_cont_be_n),
      .rec_cont_row_lo   (rec_cont_row_lo),
      .rec_cont_end      (rec_cont_end),
      .rec_stamp_en      (rec_stamp_en),
      .rec_stamp_rsp     (rec_stamp_rsp),
      .rec_stamp_slot    (rec_stamp_slot)
  );

  // RECORD PIPELINE
  // Stage 0 is the cycle after the grant, 13 cycles before beat 0. Rows are
  // fetched from stage 5 and the flit is merged in stage 8, so it is handed
  // over 4 cycles before beat 0.
  localparam STAGES = 9;
  localparam FETCH_STAGE = 5;
  localparam MERGE_STAGE = 8;

  reg                      pipe_valid     [0:STAGES-1];
  reg     [           1:0] pipe_idx       [0:STAGES-1];
  reg     [`GSL_SEQ_W-1:0] pipe_seq       [0:STAGES-1];
  reg                      pipe_cu        [0:STAGES-1];
  reg                      pipe_new_en    [0:STAGES-1];
  reg     [           5:0] pipe_new_be_lo [0:STAGES-1];
  reg     [           5:0] pipe_new_row_lo[0:STAGES-1];
  reg                      pipe_fetch_wr  [0:STAGES-1];
  reg     [           7:0] pipe_fetch_idx [0:STAGES-1];
  reg                      pipe_cont_en   [0:STAGES-1];
  reg     [           1:0] pipe_cont_m    [0:STAGES-1];
  reg     [           5:0] pipe_cont_end  [0:STAGES-1];
  reg                      pipe_stamp_en  [0:STAGES-1];
  reg                      pipe_stamp_rsp [0:STAGES-1];
  reg     [           4:0] pipe_stamp_slot[0:STAGES-1];

  integer                  n;
  integer                  k;
  always @(posedge clk) begin
    if (rst | link_rst) begin
      for (n = 1; n < STAGES; n = n + 1) begin
        pipe_valid[n] <= 1'b0;
      end
    end else begin
      for (n = 1; n < STAGES; n = n + 1) begin
        pipe_valid[n] <= pipe_valid[n-1];
      end
    end
  end

  always @(posedge clk) begin
    for (k = 1; k < STAGES; k = k + 1) begin
      pipe_idx[k]        <= pipe_idx[k-1];
      pipe_seq[k]        <= pipe_seq[k-1];
      pipe_cu[k]         <= pipe_cu[k-1];
      pipe_new_en[k]     <= pipe_new_en[k-1];
      pipe_new_be_lo[k]  <= pipe_new_be_lo[k-1];
      pipe_new_row_lo[k] <= pipe_new_row_lo[k-1];
      pipe_fetch_wr[k]   <= pipe_fetch_wr[k-1];
      pipe_fetch_idx[k]  <= pipe_fetch_idx[k-1];
      pipe_cont_en[k]    <= pipe_cont_en[k-1];
      pipe_cont_m[k]     <= pipe_cont_m[k-1];
      pipe_cont_end[k]   <= pipe_cont_end[k-1];
      pipe_stamp_en[k]   <= pipe_stamp_en[k-1];
      pipe_stamp_rsp[k]  <= pipe_stamp_rsp[k-1];
      pipe_stamp_slot[k] <= pipe_stamp_slot[k-1];
    end
  end

  always @* begin
    pipe_valid[0]      = rec_valid;
    pipe_idx[0]        = rec_idx;
    pipe_seq[0]        = rec_seq;
    pipe_cu[0]         = rec_cu;
    pipe_new_en[0]     = rec_new_en;
    pipe_new_be_lo[0]  = rec_new_be_lo;
    pipe_new_row_lo[0] = rec_new_row_lo;
    pipe_fetch_wr[0]   = rec_fetch_wr;
    pipe_fetch_idx[0]  = rec_fetch_idx;
    pipe_cont_en[0]    = rec_cont_en;
    pipe_cont_m[0]     = rec_cont_m;
    pipe_cont_end[0]   = rec_cont_end;
    pipe_stamp_en[0]   = rec_stamp_en;
    pipe_stamp_rsp[0]  = rec_stamp_rsp;
    pipe_stamp_slot[0] = rec_stamp_slot;
  end

  // HEAD UNITS
  wire [`GSL_UNITS_W-1:0] img_rdata;

  gsl_xfr_tx_place u_place (
      .clk               (clk),
      .wr_res_hdr        (wr_res_hdr),
      .wr_res_hdr_units  (wr_res_hdr_units),
      .wr_res_inl        (wr_res_inl),
      .wr_res_inl_units  (wr_res_inl_units),
      .rd_res_hdr        (rd_res_hdr),
      .rd_res_hdr_units  (rd_res_hdr_units),
      .rd_res_inl        (rd_res_inl),
      .rd_res_inl_units  (rd_res_inl_units),
      .rsp0_res_hdr      (rsp0_res_hdr),
      .rsp0_res_hdr_units(rsp0_res_hdr_units),
      .rsp0_res_inl      (rsp0_res_inl),
      .rsp0_res_inl_units(rsp0_res_inl_units),
      .rsp1_res_hdr      (rsp1_res_hdr),
      .rsp1_res_hdr_units(rsp1_res_hdr_units),
      .rsp1_res_inl      (rsp1_res_inl),
      .rsp1_res_inl_units(rsp1_res_inl_units),
      .mgt_res_hdr       (mgt_res_hdr),
      .mgt_res_hdr_units (mgt_res_hdr_units),
      .mgt_res_inl       (mgt_res_inl),
      .mgt_res_inl_units (mgt_res_inl_units),
      .cm_res_hdr        (cm_res_hdr),
      .cm_res_hdr_units  (cm_res_hdr_units),
      .cm_res_inl        (cm_res_inl),
      .cm_res_inl_units  (cm_res_inl_units),
      .pa_mgt_en         (pa_mgt_en),
      .pa_mgt_pos        (pa_mgt_pos),
      .pa_cm_en          (pa_cm_en),
      .pa_cm_pos         (pa_cm_pos),
      .pa_rsp0_en        (pa_rsp0_en),
      .pa_rsp0_pos       (pa_rsp0_pos),
      .pa_rsp1_en        (pa_rsp1_en),
      .pa_rsp1_pos       (pa_rsp1_pos),
      .pa_row_rsp1       (pa_row_rsp1),
      .pb_rd_en          (pb_rd_en),
      .pb_rd_pos         (pb_rd_pos),
      .pb_wr_en          (pb_wr_en),
      .pb_wr_pos         (pb_wr_pos),
      .pb_row_en         (pb_row_en),
      .pb_row_pos        (pb_row_pos),
      .img_we            (rec_valid),
      .img_widx          (rec_idx),
      .img_re            (pipe_valid[MERGE_STAGE-1]),
      .img_ridx          (pipe_idx[MERGE_STAGE-1]),
      .img_rdata         (img_rdata)
  );

  // ROW FETCH
  // The requests leave from registers loaded from the stage before, because
  // the row owners fan them out widely.
  localparam BEFORE_FETCH = FETCH_STAGE - 1;

  wire fetch = pipe_valid[FETCH_STAGE] & pipe_new_en[FETCH_STAGE];
  wire fetch_next = pipe_valid[BEFORE_FETCH] & pipe_new_en[BEFORE_FETCH];
  reg  wrow_req_reg;
  reg  rrow_req_reg;

  always @(posedge clk) begin
    if (rst | link_rst) begin
      wrow_req_reg <= 1'b0;
      rrow_req_reg <= 1'b0;
    end else begin
      wrow_req_reg <= fetch_next & pipe_fetch_wr[BEFORE_FETCH];
      rrow_req_reg <= fetch_next & ~pipe_fetch_wr[BEFORE_FETCH];
    end
  end

  assign xt_wrow_req = wrow_req_reg;
  assign xt_wrow_idx = pipe_fetch_idx[FETCH_STAGE];
  assign xt_rrow_req = rrow_req_reg;
  assign xt_rrow_idx = pipe_fetch_idx[FETCH_STAGE];

  // COHERENCE BUNDLE UNITS
  wire [`GSL_UNITS_W-1:0] img_merged;

  generate
    if (COHERENT != 0) begin : g_coh
      gsl_xfr_tx_coh u_coh (
          .clk             (clk),
          .rst             (rst),
          .cm_res_hdr_units(cm_res_hdr_units),
          .cm_res_inl      (cm_res_inl),
          .cm_res_inl_units(cm_res_inl_units),
          .pa_cm_en        (pa_cm_en),
          .pa_cm_pos       (pa_cm_pos),
          .img_we          (rec_valid),
          .img_widx        (rec_idx),
          .img_pre_ridx    (pipe_idx[MERGE_STAGE-1]),
          .img_rdata       (img_rdata),
          .img_merged      (img_merged)
      );
    end else begin : g_mem
      assign img_merged = img_rdata;
    end
  endgenerate

  // ROW DATA AND MERGE
  // Lanes 0 to 31 of every unit go to u_row0 and lanes 32 to 63 to u_row1,
  // so each half can be laid out alone. Both repeat the fetch control.
  localparam LANE_W = UW / 2;

  wire [`GSL_ROW_UNITS*LANE_W-1:0] wrow_data_lo;
  wire [`GSL_ROW_UNITS*LANE_W-1:0] wrow_data_hi;
  wire [`GSL_ROW_UNITS*LANE_W-1:0] rrow_data_lo;
  wire [`GSL_ROW_UNITS*LANE_W-1:0] rrow_data_hi;
  wire [ `GSL_BE_UNITS*LANE_W-1:0] wrow_strb_lo;
  wire [ `GSL_BE_UNITS*LANE_W-1:0] wrow_strb_hi;
  wire [    `GSL_UNITS*LANE_W-1:0] img_lo;
  wire [    `GSL_UNITS*LANE_W-1:0] img_hi;
  wire [    `GSL_UNITS*LANE_W-1:0] merge_units_lo;
  wire [    `GSL_UNITS*LANE_W-1:0] merge_units_hi;
  wire [         `GSL_UNITS_W-1:0] merge_units;

  genvar lane_unit;
  generate
    for (lane_unit = 0; lane_unit < `GSL_ROW_UNITS; lane_unit = lane_unit + 1) begin : g_row_lanes
      assign wrow_data_lo[lane_unit*LANE_W+:LANE_W] = at_wrow_data[lane_unit*UW+:LANE_W];
      assign wrow_data_hi[lane_unit*LANE_W+:LANE_W] = at_wrow_data[lane_unit*UW+LANE_W+:LANE_W];
      assign rrow_data_lo[lane_unit*LANE_W+:LANE_W] = ex_rrow_data[lane_unit*UW+:LANE_W];
      assign rrow_data_hi[lane_unit*LANE_W+:LANE_W] = ex_rrow_data[lane_unit*UW+LANE_W+:LANE_W];
    end

    for (lane_unit = 0; lane_unit < `GSL_BE_UNITS; lane_unit = lane_unit + 1) begin : g_strb_lanes
      assign wrow_strb_lo[lane_unit*LANE_W+:LANE_W] = at_wrow_strb[lane_unit*UW+:LANE_W];
      assign wrow_strb_hi[lane_unit*LANE_W+:LANE_W] = at_wrow_strb[lane_unit*UW+LANE_W+:LANE_W];
    end

    for (lane_unit = 0; lane_unit < `GSL_UNITS; lane_unit = lane_unit + 1) begin : g_flit_lanes
      assign img_lo[lane_unit*LANE_W+:LANE_W] = img_merged[lane_unit*UW+:LANE_W];
      assign img_hi[lane_unit*LANE_W+:LANE_W] = img_merged[lane_unit*UW+LANE_W+:LANE_W];
      assign merge_units[lane_unit*UW+:LANE_W] = merge_units_lo[lane_unit*LANE_W+:LANE_W];
      assign merge_units[lane_unit*UW+LANE_W+:LANE_W] = merge_units_hi[lane_unit*LANE_W+:LANE_W];
    end
  endgenerate

  gsl_xfr_tx_row #(
      .LANE_W(LANE_W)
  ) u_row0 (
      .clk            (clk),
      .rst            (rst),
      .link_rst       (link_rst),
      .fetch_push     (fetch),
      .fetch_rot      (pipe_new_row_lo[FETCH_STAGE]),
      .at_wrow_valid  (at_wrow_valid),
      .at_wrow_data   (wrow_data_lo),
      .at_wrow_strb   (wrow_strb_lo),
      .ex_rrow_valid  (ex_rrow_valid),
      .ex_rrow_data   (rrow_data_lo),
      .merge_valid    (pipe_valid[MERGE_STAGE]),
      .merge_img      (img_lo),
      .merge_cu       (pipe_cu[MERGE_STAGE]),
      .merge_new_en   (pipe_new_en[MERGE_STAGE]),
      .merge_new_be_lo(pipe_new_be_lo[MERGE_STAGE]),
      .merge_cont_en  (pipe_cont_en[MERGE_STAGE]),
      .merge_cont_m   (pipe_cont_m[MERGE_STAGE]),
      .merge_cont_end (pipe_cont_end[MERGE_STAGE]),
      .merge_units    (merge_units_lo)
  );

  gsl_xfr_tx_row #(
      .LANE_W(LANE_W)
  ) u_row1 (
      .clk            (clk),
      .rst            (rst),
      .link_rst       (link_rst),
      .fetch_push     (fetch),
      .fetch_rot      (pipe_new_row_lo[FETCH_STAGE]),
      .at_wrow_valid  (at_wrow_valid),
      .at_wrow_data   (wrow_data_hi),
      .at_wrow_strb   (wrow_strb_hi),
      .ex_rrow_valid  (ex_rrow_valid),
      .ex_rrow_data   (rrow_data_hi),
      .merge_valid    (pipe_valid[MERGE_STAGE]),
      .merge_img      (img_hi),
      .merge_cu       (pipe_cu[MERGE_STAGE]),
      .merge_new_en   (pipe_new_en[MERGE_STAGE]),
      .merge_new_be_lo(pipe_new_be_lo[MERGE_STAGE]),
      .merge_cont_en  (pipe_cont_en[MERGE_STAGE]),
      .merge_cont_m   (pipe_cont_m[MERGE_STAGE]),
      .merge_cont_end (pipe_cont_end[MERGE_STAGE]),
      .merge_units    (merge_units_hi)
  );

  // HANDOVER
  reg                      out_valid_reg;
  reg     [`GSL_SEQ_W-1:0] out_seq_reg;
  reg                      out_cu_reg;
  reg                      out_stamp_reg;
  reg     [`GSL_UNITS-1:0] out_ns_hot_reg;
  reg     [`GSL_UNITS-1:0] out_frac_hot_reg;
  integer                  u;
  integer                  v;

  always @(posedge clk) begin
    if (rst | link_rst) begin
      out_valid_reg    <= 1'b0;
      out_seq_reg      <= {`GSL_SEQ_W{1'b0}};
      out_cu_reg       <= 1'b0;
      out_stamp_reg    <= 1'b0;
      out_ns_hot_reg   <= {`GSL_UNITS{1'b0}};
      out_frac_hot_reg <= {`GSL_UNITS{1'b0}};
    end else begin
      out_valid_reg <= pipe_valid[MERGE_STAGE];
      out_seq_reg   <= pipe_seq[MERGE_STAGE];
      out_cu_reg    <= pipe_cu[MERGE_STAGE];
      out_stamp_reg <= pipe_valid[MERGE_STAGE] & pipe_stamp_en[MERGE_STAGE];
      for (u = 0; u < `GSL_UNITS; u = u + 1) begin
        out_ns_hot_reg[u] <= pipe_valid[MERGE_STAGE] & pipe_stamp_en[MERGE_STAGE] &
            pipe_stamp_rsp[MERGE_STAGE] & (pipe_stamp_slot[MERGE_STAGE] == u[4:0]);
        out_frac_hot_reg[u] <= pipe_valid[MERGE_STAGE] & pipe_stamp_en[MERGE_STAGE] &
            pipe_stamp_rsp[MERGE_STAGE] & ({1'b0, pipe_stamp_slot[MERGE_STAGE]} + 6'd1 == u[5:0]);
      end
    end
  end

  // The send time is taken in the handover cycle itself, so it is muxed in
  // after the output register.
  wire [UW-1:0] stamp_ns = tm_tx_time[`GSL_TB_W-1:`GSL_TB_FRAC_W];
  wire [`GSL_TB_FRAC_W-1:0] stamp_frac = tm_tx_time[`GSL_TB_FRAC_W-1:0];
  reg [`GSL_UNITS_W-1:0] out_units;

  always @* begin
    out_units = merge_units;
    for (v = 0; v < `GSL_UNITS; v = v + 1) begin
      if (out_ns_hot_reg[v]) begin
        out_units[v*UW+:UW] = stamp_ns;
      end
      if (out_frac_hot_reg[v]) begin
        out_units[v*UW+32+:32] = stamp_frac;
      end
    end
  end

  assign xt_flit_valid = out_valid_reg;
  assign xt_flit_seq = out_seq_reg;
  assign xt_flit_cu = out_cu_reg;
  assign xt_flit_units = out_units;
  assign xt_stamp_sent = out_stamp_reg;

endmodule
