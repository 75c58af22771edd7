// Receive half of the flit packer: unit parse and per-channel ingress buffers.
`include "gsl_defs.vh"
module gsl_xfr_rx #(
    parameter COHERENT  = 0,
    parameter ING_DEPTH = 256,
    parameter MGT_DEPTH = 4,
    parameter SNP_DEPTH = 64
) (
    input  wire                       clk,
    input  wire                       rst,
    input  wire                       link_rst,
    input  wire [      `GSL_LS_W-1:0] ls_state,
    // ACCEPTED FLITS
    input  wire                       lr_flit_valid,
    input  wire [   `GSL_UNITS_W-1:0] lr_flit_units,
    input  wire                       lr_flit_cu,
    input  wire                       lr_flit_replayed,
    // REQ INGRESS
    output wire                       xr_req0_valid,
    output wire [      `GSL_RQ_W-1:0] xr_req0,
    output wire                       xr_req1_valid,
    output wire [      `GSL_RQ_W-1:0] xr_req1,
    input  wire [                1:0] ex_req_pop,
    // DAT INGRESS
    input  wire                       ex_dat_req,
    input  wire [                7:0] ex_dat_row,
    output wire                       xr_dat_valid,
    output wire [     `GSL_ROW_W-1:0] xr_dat_data,
    output wire [`GSL_ROW_STRB_W-1:0] xr_dat_strb,
    input  wire                       ex_dat_free,
    // RSP INGRESS
    output wire                       xr_rsp_valid,
    output wire [      `GSL_RS_W-1:0] xr_rsp,
    input  wire                       cp_rsp_pop,
    output wire                       xr_rbuf_we,
    output wire [     `GSL_TAG_W-1:0] xr_rbuf_tag,
    output wire [     `GSL_ROW_W-1:0] xr_rbuf_data,
    output wire                       xr_crsp_valid,
    input  wire                       co_rsp_pop,
    // SNP INGRESS
    output wire                       xr_snp_valid,
    output wire [      `GSL_CM_W-1:0] xr_snp,
    input  wire                       co_snp_pop,
    output wire [                6:0] xr_snp_count,
    output wire                       xr_snp_push,
    output wire [                2:0] xr_snp_gos,
    output wire [                2:0] xr_go_count,
    output wire [                2:0] xr_srsp_count,
    // MGT INGRESS
    output wire                       xr_mgt_valid,
    output wire [    `GSL_UNIT_W-1:0] xr_mgt_hdr,
    output wire [              191:0] xr_mgt_pay,
    output wire                       xr_mgt_replayed,
    input  wire                       mg_mgt_pop,
    output wire                       xr_tsync_push,
    // GRANT
    output wire                       xr_grant_valid,
    output wire [              127:0] xr_grant,
    // CREDIT FREES
    output wire [                1:0] xr_free_req,
    output wire                       xr_free_rsp,
    output wire                       xr_free_dat,
    output wire                       xr_free_mgt,
    output wire                       xr_free_snp,
    // STATUS
    output wire                       xr_empty,
    output wire                       xr_proto_err
);
  localparam CW = $clog2(ING_DEPTH + 1);
  localparam MAW = $clog2(MGT_DEPTH);
  localparam MCW = $clog2(MGT_DEPTH + 1);

  // FLIT STAGES
  // Accepted flits are at least two cycles apart, so each flit register holds its
  // flit for two cycles and the logic behind it may read it in both.
  reg                     stage1_reg;
  reg                     stage2_reg;
  reg                     stage3_reg;
  reg                     stage4_reg;
  reg                     stage5_reg;
  reg  [`GSL_UNITS_W-1:0] units_a_reg;
  reg                     full_a_reg;
  reg                     replayed_a_reg;
  reg  [`GSL_UNITS_W-1:0] units_b_reg;
  reg                     full_b_reg;
  reg                     replayed_b_reg;

  wire                    link_open = (ls_state != `GSL_LS_DOWN) && (ls_state != `GSL_LS_INIT);
  wire                    flit_in = lr_flit_valid && link_open && !link_rst;

  always @(posedge clk) begin
    if (rst || link_rst) begin
      stage1_reg <= 1'b0;
      stage2_reg <= 1'b0;
      stage3_reg <= 1'b0;
      stage4_reg <= 1'b0;
      stage5_reg <= 1'b0;
    end else begin
      stage1_reg <= flit_in;
      stage2_reg <= stage1_reg;
      stage3_reg <= stage2_reg;
      stage4_reg <= stage3_reg;
      stage5_reg <= stage4_reg;
    end
  end

  // credit unit dropped
  always @(posedge clk) begin
    if (flit_in) begin
      units_a_reg <= lr_flit_cu ? {{`GSL_UNIT_W{1'b0}}, lr_flit_units[`GSL_UNITS_W-1:`GSL_UNIT_W]} :
          lr_flit_units;
      full_a_reg <= !lr_flit_cu;
      replayed_a_reg <= lr_flit_replayed;
    end
    if (stage2_reg) begin
      units_b_reg <= units_a_reg;
      full_b_reg <= full_a_reg;
      replayed_b_reg <= replayed_a_reg;
    end
  end

  // MESSAGE STARTS
  wire [    30:0] st_read;
  wire [    30:0] st_atom;
  wire [    30:0] st_rsp;
  wire [    30:0] st_cpla;
  wire [    30:0] st_mgmt;
  wire [    30:0] st_snp;
  wire [    30:0] st_carry;
  wire [31*6-1:0] st_carry_rem;
  wire [    30:0] st_err;
  wire [     5:0] scan_rem;

  gsl_xfr_rx_parse #(
      .COHERENT(COHERENT)
  ) u_parse (
      .clk         (clk),
      .dec_en      (stage1_reg),
      .flit        (units_a_reg),
      .full        (full_a_reg),
      .scan_en     (stage2_reg),
      .scan_rem    (scan_rem),
      .st_read     (st_read),
      .st_atom     (st_atom),
      .st_rsp      (st_rsp),
      .st_cpla     (st_cpla),
      .st_mgmt     (st_mgmt),
      .st_snp      (st_snp),
      .st_carry    (st_carry),
      .st_carry_rem(st_carry_rem),
      .st_err      (st_err)
  );

  // MESSAGES
  wire [CW-1:0] req_count;
  wire [1:0] req_push_count;
  wire [2*`GSL_RQ_W-1:0] req_push_data;
  wire row_full;
  wire [7:0] row_index;
  wire row_push;
  wire row_load;
  wire [`GSL_ROW_W-1:0] row_data;
  wire [`GSL_ROW_STRB_W-1:0] row_strb;
  wire [2:0] rsp_push_count;
  wire [4*`GSL_RS_W-1:0] rsp_push_data;
  wire mgt_push;
  wire [`GSL_UNIT_W-1:0] mgt_push_hdr;
  wire [191:0] mgt_push_pay;
  wire mgt_push_replayed;
  wire snp_push;
  wire [`GSL_CM_W-1:0] snp_entry;
  wire msg_busy;
  wire msg_err;

  // row_load is checked by the bound assertions
  wire unused_msg = ^{
    row_load,
    req_push_data[2*`GSL_RQ_W-1:`GSL_RQ_W+`GSL_RQ_KEPT],
    req_push_data[`GSL_RQ_W-1:`GSL_RQ_KEPT],
    rsp_push_data[4*`GSL_RS_W-1:3*`GSL_RS_W+`GSL_RS_KEPT],
    rsp_push_data[3*`GSL_RS_W-1:2*`GSL_RS_W+`GSL_RS_KEPT],
    rsp_push_data[2*`GSL_RS_W-1:`GSL_RS_W+`GSL_RS_KEPT],
    rsp_push_data[`GSL_RS_W-1:`GSL_RS_KEPT]
  };

  gsl_xfr_rx_msg #(
      .COHERENT (COHERENT),
      .ING_DEPTH(ING_DEPTH)
  ) u_msg (
      .clk           (clk),
      .rst           (rst),
      .link_rst      (link_rst),
      .msg_en        (stage3_reg),
      .out_en        (stage4_reg),
      .late_en       (stage5_reg),
      .flit          (units_b_reg),
      .full          (full_b_reg),
      .replayed      (replayed_b_reg),
      .st_read       (st_read),
      .st_atom       (st_atom),
      .st_rsp        (st_rsp),
      .st_cpla       (st_cpla),
      .st_mgmt       (st_mgmt),
      .st_snp        (st_snp),
      .st_carry      (st_carry),
      .st_carry_rem  (st_carry_rem),
      .st_err        (st_err),
      .scan_rem      (scan_rem),
      .busy          (msg_busy),
      .req_count     (req_count),
      .req_push_count(req_push_count),
      .req_push_data (req_push_data),
      .row_full      (row_full),
      .row_index     (row_index),
      .row_push      (row_push),
      .row_load      (row_load),
      .row_data      (row_data),
      .row_strb      (row_strb),
      .rsp_push_count(rsp_push_count),
      .rsp_push_data (rsp_push_data),
      .rbuf_we       (xr_rbuf_we),
      .rbuf_tag      (xr_rbuf_tag),
      .rbuf_data     (xr_rbuf_data),
      .mgt_push      (mgt_push),
      .mgt_hdr       (mgt_push_hdr),
      .mgt_pay       (mgt_push_pay),
      .mgt_replayed  (mgt_push_replayed),
      .grant_valid   (xr_grant_valid),
      .grant         (xr_grant),
      .snp_push      (snp_push),
      .snp_entry     (snp_entry),
      .snp_gos       (xr_snp_gos),
      .go_count      (xr_go_count),
      .srsp_count    (xr_srsp_count),
      .proto_err     (msg_err)
  );

  // REQ INGRESS
  // Queues store only the entry bits that can be set.
  localparam RQ_PAD = `GSL_RQ_W - `GSL_RQ_KEPT;
  localparam RS_PAD = `GSL_RS_W - `GSL_RS_KEPT;

  wire [               1:0] req_head_valid;
  wire [2*`GSL_RQ_KEPT-1:0] req_head;
  wire                      req_overflow;

  gsl_xfr_rx_fifo #(
      .WIDTH (`GSL_RQ_KEPT),
      .DEPTH (ING_DEPTH),
      .PUSHES(2),
      .POPS  (2)
  ) u_req (
      .clk       (clk),
      .rst       (rst),
      .clr       (link_rst),
      .push_count({1'b0, req_push_count}),
      .push_data ({req_push_data[`GSL_RQ_W+:`GSL_RQ_KEPT], req_push_data[0+:`GSL_RQ_KEPT]}),
      .pop_count (ex_req_pop),
      .head_valid(req_head_valid),
      .head_data (req_head),
      .count     (req_count),
      .overflow  (req_overflow)
  );

  assign xr_req0_valid = req_head_valid[0];
  assign xr_req0 = {{RQ_PAD{1'b0}}, req_head[0+:`GSL_RQ_KEPT]};
  assign xr_req1_valid = req_head_valid[1];
  assign xr_req1 = {{RQ_PAD{1'b0}}, req_head[`GSL_RQ_KEPT+:`GSL_RQ_KEPT]};
  assign xr_free_req = ex_req_pop;

  // DAT INGRESS
  function automatic has_row;
    input [3:0] op;
    begin
      has_row = (op == `GSL_OP_WR_S) || (op == `GSL_OP_WR_L) || (op == `GSL_OP_ATOM);
    end
  endfunction

  wire          issue0 = (ex_req_pop != 2'd0) && has_row(xr_req0[`GSL_RQ_OP]);
  wire          issue1 = (ex_req_pop == 2'd2) && has_row(xr_req1[`GSL_RQ_OP]);
  wire [CW-1:0] dat_count;

  gsl_xfr_rx_dat #(
      .DEPTH(ING_DEPTH)
  ) u_dat (
      .clk         (clk),
      .rst         (rst),
      .link_rst    (link_rst),
      .row_push    (row_push),
      .row_data    (row_data),
      .row_strb    (row_strb),
      .row_index   (row_index),
      .row_full    (row_full),
      .ex_dat_req  (ex_dat_req),
      .ex_dat_row  (ex_dat_row),
      .xr_dat_valid(xr_dat_valid),
      .xr_dat_data (xr_dat_data),
      .xr_dat_strb (xr_dat_strb),
      .issued      ({1'b0, issue0} + {1'b0, issue1}),
      .ex_dat_free (ex_dat_free),
      .free_credit (xr_free_dat),
      .count       (dat_count)
  );

  // RSP INGRESS
  // SRSP and GO share RSP ingress with completions, in arrival order. The head
  // goes to gsl_cpl or to gsl_coh by its opcode.
  wire [CW-1:0] rsp_count;
  wire rsp_overflow;
  wire rsp_head_valid;
  wire [`GSL_RS_KEPT-1:0] rsp_head;
  wire [3:0] rsp_head_op = rsp_head[`GSL_RS_OP];
  wire          rsp_head_coh = (COHERENT != 0) &&
      ((rsp_head_op == `GSL_OP_GO) || (rsp_head_op == `GSL_OP_SRSP));

  gsl_xfr_rx_fifo #(
      .WIDTH (`GSL_RS_KEPT),
      .DEPTH (ING_DEPTH),
      .PUSHES(4),
      .POPS  (1)
  ) u_rsp (
      .clk(clk),
      .rst(rst),
      .clr(link_rst),
      .push_count(rsp_push_count),
      .push_data({
        rsp_push_data[3*`GSL_RS_W+:`GSL_RS_KEPT],
        rsp_push_data[2*`GSL_RS_W+:`GSL_RS_KEPT],
        rsp_push_data[`GSL_RS_W+:`GSL_RS_KEPT],
        rsp_push_data[0+:`GSL_RS_KEPT]
      }),
      .pop_count({1'b0, cp_rsp_pop || co_rsp_pop}),
      .head_valid(rsp_head_valid),
      .head_data(rsp_head),
      .count(rsp_count),
      .overflow(rsp_overflow)
  );

  assign xr_rsp = {{RS_PAD{1'b0}}, rsp_head};
  assign xr_rsp_valid = rsp_head_valid && !rsp_head_coh;
  assign xr_crsp_valid = rsp_head_valid && rsp_head_coh;
  assign xr_free_rsp = cp_rsp_pop || co_rsp_pop;

  // SNP INGRESS
  wire snp_overflow;

  generate
    if (COHERENT != 0) begin : g_snp
      gsl_xfr_rx_fifo #(
          .WIDTH (`GSL_CM_W),
          .DEPTH (SNP_DEPTH),
          .PUSHES(1),
          .POPS  (1),
          .CW    (7)
      ) u_snp (
          .clk       (clk),
          .rst       (rst),
          .clr       (link_rst),
          .push_count({2'd0, snp_push}),
          .push_data (snp_entry),
          .pop_count ({1'b0, co_snp_pop}),
          .head_valid(xr_snp_valid),
          .head_data (xr_snp),
          .count     (xr_snp_count),
          .overflow  (snp_overflow)
      );

      assign xr_snp_push = snp_push;
      assign xr_free_snp = co_snp_pop;
    end else begin : g_no_snp
      assign xr_snp_valid = 1'b0;
      assign xr_snp = {`GSL_CM_W{1'b0}};
      assign xr_snp_count = 7'd0;
      assign xr_snp_push = 1'b0;
      assign xr_free_snp = 1'b0;
      assign snp_overflow = 1'b0;

      wire unused_snp = ^{co_snp_pop, snp_push, snp_entry};
    end
  endgenerate

  // MGT INGRESS
  localparam MGT_W = 1 + 192 + `GSL_UNIT_W;

  reg  [MGT_W-1:0] mgt_entry_reg                                    [0:MGT_DEPTH-1];
  reg  [  MAW-1:0] mgt_write_reg;
  reg  [  MAW-1:0] mgt_read_reg;
  reg  [  MCW-1:0] mgt_count_reg;
  wire             mgt_full = (mgt_count_reg == MGT_DEPTH[MCW-1:0]);
  wire             mgt_write = mgt_push && !mgt_full;
  wire             mgt_overflow = mgt_push && mgt_full;

  always @(posedge clk) begin
    if (rst || link_rst) begin
      mgt_write_reg <= {MAW{1'b0}};
      mgt_read_reg  <= {MAW{1'b0}};
      mgt_count_reg <= {MCW{1'b0}};
    end else begin
      mgt_write_reg <= mgt_write_reg + {{MAW - 1{1'b0}}, mgt_write};
      mgt_read_reg <= mgt_read_reg + {{MAW - 1{1'b0}}, mg_mgt_pop};
      mgt_count_reg <= mgt_count_reg + {{MCW - 1{1'b0}}, mgt_write} - {{MCW - 1{1'b0}}, mg_mgt_pop};
    end
  end

  always @(posedge clk) begin
    if (mgt_write) begin
      mgt_entry_reg[mgt_write_reg] <= {mgt_push_replayed, mgt_push_pay, mgt_push_hdr};
    end
  end

  wire [MGT_W-1:0] mgt_head = mgt_entry_reg[mgt_read_reg];

  assign xr_mgt_valid = (mgt_count_reg != {MCW{1'b0}});
  assign xr_mgt_hdr = mgt_head[`GSL_UNIT_W-1:0];
  assign xr_mgt_pay = mgt_head[`GSL_UNIT_W+:192];
  assign xr_mgt_replayed = mgt_head[MGT_W-1];
  assign xr_free_mgt = mg_mgt_pop;

  // The timebase stamps a time-sync message as it enters the queue, a fixed
  // time after its flit, because the queue itself can delay it.
  wire [7:0] mgt_push_type = mgt_push_hdr[`GSL_MH_TYPE];
  assign xr_tsync_push = mgt_write && !mgt_push_replayed &&
      ((mgt_push_type == `GSL_MT_TSYNC_REQ) || (mgt_push_type == `GSL_MT_TSYNC_RSP));

  // STATUS
  reg proto_err_reg;

  always @(posedge clk) begin
    if (rst || link_rst) begin
      proto_err_reg <= 1'b0;
    end else begin
      proto_err_reg <= msg_err || rsp_overflow || mgt_overflow || req_overflow || snp_overflow;
    end
  end

  assign xr_proto_err = proto_err_reg;
  assign xr_empty = (req_count == {CW{1'b0}}) && (rsp_count == {CW{1'b0}}) &&
      (dat_count == {CW{1'b0}}) && (xr_snp_count == 7'd0) && !xr_mgt_valid && !msg_busy &&
      !stage1_reg && !stage2_reg &&
      !stage3_reg && !stage4_reg && !stage5_reg;

endmodule
