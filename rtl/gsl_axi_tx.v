// AXI4 slave of the requester: burst split, tags, staging rows, reservations.
`include "gsl_defs.vh"
module gsl_axi_tx #(
    parameter COHERENT = 0
) (
    input  wire                       clk,
    input  wire                       rst,
    input  wire                       link_rst,
    input  wire [      `GSL_LS_W-1:0] ls_state,
    input  wire [   `GSL_AGENT_W-1:0] cr_agent_id,
    // AXI SLAVE, WRITE ADDRESS
    input  wire [      `GSL_ID_W-1:0] s_axi_awid,
    input  wire [    `GSL_ADDR_W-1:0] s_axi_awaddr,
    input  wire [                7:0] s_axi_awlen,
    input  wire [                2:0] s_axi_awsize,
    input  wire [                1:0] s_axi_awburst,
    input  wire                       s_axi_awlock,
    input  wire [                3:0] s_axi_awcache,
    input  wire [                2:0] s_axi_awprot,
    input  wire                       s_axi_awuser,
    input  wire [                5:0] s_axi_awatop,
    input  wire                       s_axi_awvalid,
    output wire                       s_axi_awready,
    // AXI SLAVE, WRITE DATA
    input  wire [    `GSL_DATA_W-1:0] s_axi_wdata,
    input  wire [    `GSL_STRB_W-1:0] s_axi_wstrb,
    input  wire                       s_axi_wlast,
    input  wire                       s_axi_wvalid,
    output wire                       s_axi_wready,
    // AXI SLAVE, READ ADDRESS
    input  wire [      `GSL_ID_W-1:0] s_axi_arid,
    input  wire [    `GSL_ADDR_W-1:0] s_axi_araddr,
    input  wire [                7:0] s_axi_arlen,
    input  wire [                2:0] s_axi_arsize,
    input  wire [                1:0] s_axi_arburst,
    input  wire                       s_axi_arlock,
    input  wire [                3:0] s_axi_arcache,
    input  wire [                2:0] s_axi_arprot,
    input  wire                       s_axi_aruser,
    input  wire                       s_axi_arvalid,
    output wire                       s_axi_arready,
    // RESERVATION, WR
    output wire                       wr_res_valid,
    output wire [              127:0] wr_res_hdr,
    output wire [                1:0] wr_res_hdr_units,
    output wire [              191:0] wr_res_inl,
    output wire [                1:0] wr_res_inl_units,
    output wire                       wr_res_row_en,
    output wire                       wr_res_row_be,
    output wire [                7:0] wr_res_row,
    output wire [      `GSL_CH_W-1:0] wr_res_chan,
    output wire [      `GSL_MC_W-1:0] wr_res_class,
    input  wire                       wr_res_grant,
    // RESERVATION, RD
    output wire                       rd_res_valid,
    output wire [              127:0] rd_res_hdr,
    output wire [                1:0] rd_res_hdr_units,
    output wire [              191:0] rd_res_inl,
    output wire [                1:0] rd_res_inl_units,
    output wire                       rd_res_row_en,
    output wire                       rd_res_row_be,
    output wire [                7:0] rd_res_row,
    output wire [      `GSL_CH_W-1:0] rd_res_chan,
    output wire [      `GSL_MC_W-1:0] rd_res_class,
    input  wire                       rd_res_grant,
    // STAGING ROW FETCH
    input  wire                       xt_wrow_req,
    input  wire [                7:0] xt_wrow_idx,
    output wire                       at_wrow_valid,
    output wire [     `GSL_ROW_W-1:0] at_wrow_data,
    output wire [`GSL_ROW_STRB_W-1:0] at_wrow_strb,
    // ENTRIES FROM THE COMPLETION TRACKER
    input  wire                       cp_wtag_valid,
    input  wire [     `GSL_ENT_W-1:0] cp_wtag,
    input  wire                       cp_rtag_valid,
    input  wire [     `GSL_ENT_W-1:0] cp_rtag,
    input  wire                       cp_wloc_valid,
    input  wire [     `GSL_ENT_W-1:0] cp_wloc,
    input  wire                       cp_rloc_valid,
    input  wire [     `GSL_ENT_W-1:0] cp_rloc,
    // WRITE PIECES
    output wire                       at_wpc_valid,
    output wire                       at_wpc_local,
    output wire [                1:0] at_wpc_status,
    output wire [      `GSL_ID_W-1:0] at_wpc_id,
    output wire                       at_wpc_last,
    output wire                       at_wpc_atomic_r,
    output wire [                7:0] at_wpc_rextra,     // R beats after the first
    output wire [                7:0] at_wpc_addr,
    output wire [                2:0] at_wpc_size,
    // READ PIECES
    output wire                       at_rpc_valid,
    output wire                       at_rpc_local,
    output wire [                1:0] at_rpc_status,
    output wire [      `GSL_ID_W-1:0] at_rpc_id,
    output wire                       at_rpc_last,
    output wire [                7:0] at_rpc_addr,
    output wire [                2:0] at_rpc_size,
    output wire [                8:0] at_rpc_beats
);


  localparam QUEUE_DEPTH = 4;
  localparam QUEUE_AW = 2;
  localparam STAGE_ROWS = 16;
  localparam STAGE_AW = 4;
  localparam HIGH_W = `GSL_RADDR_W - 12;
  localparam BURST_INCR = 2'b01;
  localparam BURST_WRAP = 2'b10;

  // BEAT ADDRESSES
  function [11:0] next_beat;
    input [11:0] addr;
    input [2:0] size;
    input [11:0] wrap_mask;
    begin
      next_beat = (addr & ~wrap_mask) | ((addr + (12'd1 << size)) & wrap_mask);
    end
  endfunction

  function [`GSL_STRB_W-1:0] beat_lanes;
    input [6:0] addr;
    input [2:0] size;
    reg [6:0] size_mask;
    integer lane;
    begin
      size_mask = ~(7'h7f << size);
      for (lane = 0; lane < `GSL_STRB_W; lane = lane + 1) begin
        beat_lanes[lane] = ((lane[6:0] & ~size_mask) == (addr & ~size_mask)) && (lane[6:0] >= addr);
      end
    end
  endfunction

  wire link_active;

  assign link_active = (ls_state == `GSL_LS_ACTIVE);

  // AXI fields that are accepted and ignored, and entry numbers that gsl_cpl
  // keeps itself, are gathered here so that lint reports only real leftovers.
  /* verilator lint_off UNUSEDSIGNAL */
  wire unused_inputs;

  assign unused_inputs = &{s_axi_awlock, s_axi_awcache, s_axi_awprot, s_axi_wlast,
      s_axi_arlock, s_axi_arcache, s_axi_arprot, cp_wtag[`GSL_ENT_W-1:`GSL_TAG_W],
      cp_rtag[`GSL_ENT_W-1:`GSL_TAG_W], cp_wloc, cp_rloc, xt_wrow_idx[7:STAGE_AW]};
  /* verilator lint_on UNUSEDSIGNAL */

  // AW DECODE
  wire [ 6:0] aw_size_mask;
  wire        aw_wrap_len_ok;
  wire [11:0] aw_wrap_mask;
  wire        aw_atomic;
  wire        aw_store;
  wire        aw_load;
  wire        aw_swap;
  wire        aw_compare;
  wire        aw_atomic_ok;
  wire        aw_error;
  wire        aw_short;
  wire [ 1:0] aw_kind;

  assign aw_size_mask = ~(7'h7f << s_axi_awsize);
  assign aw_wrap_len_ok = (s_axi_awlen == 8'd1) || (s_axi_awlen == 8'd3) ||
      (s_axi_awlen == 8'd7) || (s_axi_awlen == 8'd15);
  assign aw_wrap_mask = (s_axi_awburst == BURST_INCR) ? 12'hfff :
      (s_axi_awburst == BURST_WRAP) ? ({4'd0, s_axi_awlen} << s_axi_awsize) | {5'd0, aw_size_mask} :
      12'd0;

  assign aw_atomic = |s_axi_awatop;
  assign aw_store = (s_axi_awatop[5:4] == 2'b01);
  assign aw_load = (s_axi_awatop[5:4] == 2'b10);
  assign aw_swap = (s_axi_awatop == 6'b110000);
  assign aw_compare = (s_axi_awatop == 6'b110001);

  // Compare data is twice the operand, and its address is aligned to the operand.
  assign aw_atomic_ok = (s_axi_awlen == 8'd0) && (s_axi_awburst == BURST_INCR) && (
      ((aw_store || aw_load || aw_swap) && (s_axi_awsize == 3'd2 || s_axi_awsize == 3'd3) &&
        ((s_axi_awaddr[6:0] & aw_size_mask) == 7'd0)) ||
      (aw_compare && (s_axi_awsize == 3'd3 || s_axi_awsize == 3'd4) &&
        ((s_axi_awaddr[6:0] & {1'b0, aw_size_mask[6:1]}) == 7'd0)));

  assign aw_error = ((s_axi_awburst != BURST_INCR) && (s_axi_awburst != BURST_WRAP)) ||
      ((s_axi_awburst == BURST_WRAP) && !aw_wrap_len_ok) || (s_axi_awuser && (COHERENT == 0)) ||
      (aw_atomic && !aw_atomic_ok);

  assign aw_short = !s_axi_awuser && (s_axi_awaddr[`GSL_RADDR_W-1:`GSL_SADDR_HI+1] == 0);
  assign aw_kind = aw_store ? `GSL_AK_STORE : aw_load ? `GSL_AK_LOAD :
      aw_swap ? `GSL_AK_SWAP : `GSL_AK_COMPARE;

  // AW QUEUE
  reg  [   `GSL_ID_W-1:0] queue_id                                [0:QUEUE_DEPTH-1];
  reg  [`GSL_AGENT_W-1:0] queue_dest                              [0:QUEUE_DEPTH-1];
  reg  [      HIGH_W-1:0] queue_high                              [0:QUEUE_DEPTH-1];
  reg  [            11:0] queue_low                               [0:QUEUE_DEPTH-1];
  reg  [             7:0] queue_len                               [0:QUEUE_DEPTH-1];
  reg  [             2:0] queue_size                              [0:QUEUE_DEPTH-1];
  reg  [            11:0] queue_wrap_mask                         [0:QUEUE_DEPTH-1];
  reg  [             1:0] queue_kind                              [0:QUEUE_DEPTH-1];
  reg  [             2:0] queue_op                                [0:QUEUE_DEPTH-1];

  reg  [ QUEUE_DEPTH-1:0] queue_local_reg;
  reg  [ QUEUE_DEPTH-1:0] queue_coherent;
  reg  [ QUEUE_DEPTH-1:0] queue_short;
  reg  [ QUEUE_DEPTH-1:0] queue_atomic;
  reg  [ QUEUE_DEPTH-1:0] queue_endian;
  reg  [ QUEUE_DEPTH-1:0] queue_wide;  // 64-bit operand
  reg  [ QUEUE_DEPTH-1:0] queue_two_units;  // 64-bit compare
  reg  [ QUEUE_DEPTH-1:0] queue_returns;  // atomic with an R beat
  reg  [             7:0] queue_rextra                            [0:QUEUE_DEPTH-1];
  reg  [    QUEUE_AW-1:0] queue_wr_ptr_reg;
  reg  [    QUEUE_AW-1:0] queue_rd_ptr_reg;
  reg  [      QUEUE_AW:0] queue_count_reg;
  reg                     queue_ready_reg;
  wire [      QUEUE_AW:0] queue_count_next;
  wire                    aw_push;
  wire                    aw_pop;

  assign s_axi_awready = queue_ready_reg && !rst && !link_rst;
  assign aw_push = s_axi_awvalid && s_axi_awready;
  assign queue_count_next = queue_count_reg + {{QUEUE_AW{1'b0}}, aw_push} -
      {{QUEUE_AW{1'b0}}, aw_pop};

  always @(posedge clk) begin
    if (aw_push) begin
      queue_id[queue_wr_ptr_reg] <= s_axi_awid;
      queue_dest[queue_wr_ptr_reg] <= s_axi_awaddr[`GSL_ADDR_W-1:`GSL_RADDR_W];
      queue_high[queue_wr_ptr_reg] <= s_axi_awaddr[`GSL_RADDR_W-1:12];
      queue_low[queue_wr_ptr_reg] <= s_axi_awaddr[11:0];
      queue_len[queue_wr_ptr_reg] <= s_axi_awlen;
      queue_size[queue_wr_ptr_reg] <= s_axi_awsize;
      queue_wrap_mask[queue_wr_ptr_reg] <= aw_wrap_mask;
      queue_coherent[queue_wr_ptr_reg] <= s_axi_awuser;
      queue_short[queue_wr_ptr_reg] <= aw_short;
      queue_atomic[queue_wr_ptr_reg] <= aw_atomic;
      queue_kind[queue_wr_ptr_reg] <= aw_kind;
      queue_op[queue_wr_ptr_reg] <= (aw_store || aw_load) ? s_axi_awatop[2:0] : 3'd0;
      queue_endian[queue_wr_ptr_reg] <= (aw_store || aw_load) && s_axi_awatop[3];
      queue_wide[queue_wr_ptr_reg] <= aw_compare ? (s_axi_awsize == 3'd4) : (s_axi_awsize == 3'd3);
      queue_two_units[queue_wr_ptr_reg] <= aw_compare && (s_axi_awsize == 3'd4);
      queue_returns[queue_wr_ptr_reg] <= s_axi_awatop[5];
      queue_rextra[queue_wr_ptr_reg] <= aw_compare ? {1'b0, s_axi_awlen[7:1]} : s_axi_awlen;
    end
  end

  // A link reset turns every queued write into a local one.
  integer entry;

  always @(posedge clk) begin
    for (entry = 0; entry < QUEUE_DEPTH; entry = entry + 1) begin
      if (rst || link_rst) begin
        queue_local_reg[entry] <= 1'b1;
      end else if (aw_push && (queue_wr_ptr_reg == entry[QUEUE_AW-1:0])) begin
        queue_local_reg[entry] <= aw_error || !link_active;
      end
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      queue_wr_ptr_reg <= {QUEUE_AW{1'b0}};
      queue_rd_ptr_reg <= {QUEUE_AW{1'b0}};
      queue_count_reg  <= {(QUEUE_AW + 1) {1'b0}};
      queue_ready_reg  <= 1'b1;
    end else begin
      queue_wr_ptr_reg <= queue_wr_ptr_reg + {{(QUEUE_AW - 1) {1'b0}}, aw_push};
      queue_rd_ptr_reg <= queue_rd_ptr_reg + {{(QUEUE_AW - 1) {1'b0}}, aw_pop};
      queue_count_reg  <= queue_count_next;
      queue_ready_reg  <= queue_count_next != QUEUE_DEPTH;
    end
  end

  // W SPLITTER STATE
  reg                     burst_valid_reg;
  reg                     burst_local_reg;
  reg  [   `GSL_ID_W-1:0] burst_id_reg;
  reg  [`GSL_AGENT_W-1:0] burst_dest_reg;
  reg  [      HIGH_W-1:0] burst_high_reg;
  reg  [             2:0] burst_size_reg;
  reg  [            11:0] burst_wrap_mask_reg;
  reg                     burst_coherent_reg;
  reg                     burst_short_reg;
  reg                     burst_atomic_reg;
  reg  [             1:0] burst_kind_reg;
  reg  [             2:0] burst_op_reg;
  reg                     burst_endian_reg;
  reg                     burst_wide_reg;
  reg                     burst_two_units_reg;
  reg                     burst_returns_reg;
  reg  [             7:0] burst_rextra_reg;
  reg  [            11:0] beat_addr_reg;
  reg  [            11:0] beat_next_reg;
  reg  [             7:0] beat_left_reg;
  reg                     beat_burst_last_reg;
  reg                     beat_piece_last_reg;
  reg  [ `GSL_STRB_W-1:0] beat_lanes_reg;
  reg  [             7:0] piece_addr_reg;

  // W HANDSHAKE
  wire                    local_piece;
  wire                    piece_last;
  wire                    remote_ready;
  wire                    row_ready;
  wire                    row_full;
  wire                    row_short;
  wire                    short_burst;
  wire [    STAGE_AW-1:0] row_idx;
  wire                    w_take;
  wire                    piece_take;
  wire                    burst_done;

  assign local_piece = burst_local_reg || !link_active;
  assign piece_last = local_piece ? beat_burst_last_reg : beat_piece_last_reg;
  assign remote_ready = !rst && !link_rst && burst_valid_reg && beat_piece_last_reg && !local_piece;

  assign wr_res_valid = s_axi_wvalid && remote_ready && cp_wtag_valid &&
      (burst_atomic_reg || row_ready);

  assign s_axi_wready = !rst && burst_valid_reg && (!piece_last ||
      (local_piece ? !link_rst && cp_wloc_valid : wr_res_valid && wr_res_grant));

  assign w_take = s_axi_wvalid && s_axi_wready;
  assign piece_take = w_take && piece_last;
  assign burst_done = w_take && beat_burst_last_reg;
  assign aw_pop = (queue_count_reg != 0) && (!burst_valid_reg || burst_done);

  // W SPLITTER
  wire [           11:0] head_low;
  wire [            2:0] head_size;
  wire [           11:0] head_first;
  wire [           11:0] head_next;
  wire [           11:0] following;
  wire [`GSL_STRB_W-1:0] following_lanes;
  wire                   head_single;

  assign head_low = queue_low[queue_rd_ptr_reg];
  assign head_size = queue_size[queue_rd_ptr_reg];
  assign head_first = head_low & ~{5'd0, ~(7'h7f << head_size)};
  assign head_next = next_beat(head_first, head_size, queue_wrap_mask[queue_rd_ptr_reg]);
  assign following = next_beat(beat_next_reg, burst_size_reg, burst_wrap_mask_reg);
  assign following_lanes = beat_lanes(beat_next_reg[6:0], burst_size_reg);
  assign head_single = (queue_len[queue_rd_ptr_reg] == 8'd0);

  always @(posedge clk) begin
    if (rst) begin
      burst_valid_reg     <= 1'b0;
      burst_local_reg     <= 1'b1;
      burst_atomic_reg    <= 1'b0;
      burst_short_reg     <= 1'b0;
      beat_burst_last_reg <= 1'b0;
      beat_piece_last_reg <= 1'b0;
      beat_lanes_reg      <= {`GSL_STRB_W{1'b0}};
      beat_left_reg       <= 8'd0;
    end else if (aw_pop) begin
      burst_valid_reg <= 1'b1;
      burst_local_reg <= queue_local_reg[queue_rd_ptr_reg] || link_rst || !link_active;
      burst_atomic_reg <= queue_atomic[queue_rd_ptr_reg];
      burst_short_reg <= queue_short[queue_rd_ptr_reg];
      beat_burst_last_reg <= head_single;
      beat_piece_last_reg <= head_single || (head_low[11:8] != head_next[11:8]);
      beat_lanes_reg <= beat_lanes(head_low[6:0], head_size);
      beat_left_reg <= queue_len[queue_rd_ptr_reg];
    end else begin
      if (burst_done) begin
        burst_valid_reg <= 1'b0;
      end else if (w_take) begin
        beat_burst_last_reg <= (beat_left_reg == 8'd1);
        beat_piece_last_reg <= (beat_left_reg == 8'd1) || (beat_next_reg[11:8] != following[11:8]);
        beat_lanes_reg      <= following_lanes;
        beat_left_reg       <= beat_left_reg - 8'd1;
      end
      if (link_rst || !link_active) begin
        burst_local_reg <= 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (aw_pop) begin
      burst_id_reg        <= queue_id[queue_rd_ptr_reg];
      burst_dest_reg      <= queue_dest[queue_rd_ptr_reg];
      burst_high_reg      <= queue_high[queue_rd_ptr_reg];
      burst_size_reg      <= head_size;
      burst_wrap_mask_reg <= queue_wrap_mask[queue_rd_ptr_reg];
      burst_coherent_reg  <= queue_coherent[queue_rd_ptr_reg];
      burst_kind_reg      <= queue_kind[queue_rd_ptr_reg];
      burst_op_reg        <= queue_op[queue_rd_ptr_reg];
      burst_endian_reg    <= queue_endian[queue_rd_ptr_reg];
      burst_wide_reg      <= queue_wide[queue_rd_ptr_reg];
      burst_two_units_reg <= queue_two_units[queue_rd_ptr_reg];
      burst_returns_reg   <= queue_returns[queue_rd_ptr_reg];
      burst_rextra_reg    <= queue_rextra[queue_rd_ptr_reg];
      beat_addr_reg       <= head_low;
      beat_next_reg       <= head_next;
      piece_addr_reg      <= head_low[7:0];
    end else if (w_take && !beat_burst_last_reg) begin
      beat_addr_reg <= beat_next_reg;
      beat_next_reg <= following;
      if (piece_last) begin
        piece_addr_reg <= beat_next_reg[7:0];
      end
    end
  end

  // STAGING ROWS
  // The hold enable is written without the grant term, which a middle beat
  // never needs, so the late grant does not reach the wide hold register.
  wire beat_hold;

  assign beat_hold = !rst && s_axi_wvalid && burst_valid_reg && !piece_last && !local_piece;

  gsl_axi_tx_stage #(
      .ROWS  (STAGE_ROWS),
      .ROW_AW(STAGE_AW)
  ) u_stage (
      .clk          (clk),
      .rst          (rst),
      .link_rst     (link_rst),
      .beat_data    (s_axi_wdata),
      .beat_strb    (s_axi_wstrb),
      .beat_lanes   (beat_lanes_reg),
      .beat_half    (beat_addr_reg[7]),
      .beat_hold    (beat_hold),
      .beat_take    (w_take),
      .piece_end    (piece_take),
      .burst_start  (aw_pop),
      .step_lanes   (following_lanes),
      .step_half    (beat_next_reg[7]),
      .short_burst  (short_burst),
      .row_full     (row_full),
      .row_short    (row_short),
      .row_capture  (remote_ready && !burst_atomic_reg),
      .row_grant    (wr_res_valid && wr_res_grant && !burst_atomic_reg),
      .row_ready    (row_ready),
      .row_idx      (row_idx),
      .xt_wrow_req  (xt_wrow_req),
      .xt_wrow_idx  (xt_wrow_idx[STAGE_AW-1:0]),
      .at_wrow_valid(at_wrow_valid),
      .at_wrow_data (at_wrow_data),
      .at_wrow_strb (at_wrow_strb)
  );

  // ATOMIC OPERANDS
  wire [`GSL_UNIT_W-1:0] lane_low;
  wire [`GSL_UNIT_W-1:0] lane_high;
  wire [`GSL_UNIT_W-1:0] lane_word;
  wire [           31:0] lane_half;
  reg  [`GSL_UNIT_W-1:0] operand0;
  reg  [`GSL_UNIT_W-1:0] operand1;

  assign lane_low  = s_axi_wdata[128*beat_addr_reg[6:4]+:64];
  assign lane_high = s_axi_wdata[128*beat_addr_reg[6:4]+64+:64];
  assign lane_word = beat_addr_reg[3] ? lane_high : lane_low;
  assign lane_half = beat_addr_reg[2] ? lane_word[63:32] : lane_word[31:0];

  // The compare value is the half at the address and goes first.
  always @* begin
    operand1 = {`GSL_UNIT_W{1'b0}};
    if (burst_kind_reg == `GSL_AK_COMPARE) begin
      if (burst_two_units_reg) begin
        operand0 = beat_addr_reg[3] ? lane_high : lane_low;
        operand1 = beat_addr_reg[3] ? lane_low : lane_high;
      end else begin
        operand0 = beat_addr_reg[2] ? {lane_word[31:0], lane_word[63:32]} : lane_word;
      end
    end else begin
      operand0 = burst_wide_reg ? lane_word : {32'd0, lane_half};
    end
  end

  // WRITE HEADER
  reg  [`GSL_UNIT_W-1:0] hdr_unit0;
  wire [`GSL_UNIT_W-1:0] hdr_unit1;
  wire [     HIGH_W+3:0] row_addr;
  wire                   short_form;

  assign row_addr   = {burst_high_reg, beat_addr_reg[11:8]};
  assign short_burst = !burst_atomic_reg && burst_short_reg;
  assign short_form = row_short;

  always @* begin
    hdr_unit0               = {`GSL_UNIT_W{1'b0}};
    hdr_unit0[`GSL_HDR_TAG] = cp_wtag[`GSL_TAG_W-1:0];
    hdr_unit0[`GSL_HDR_SRC] = cr_agent_id;
    hdr_unit0[`GSL_HDR_DST] = burst_dest_reg;
    if (burst_atomic_reg) begin
      hdr_unit0[`GSL_HDR_OP]      = `GSL_OP_ATOM;
      hdr_unit0[`GSL_HDR_COH]     = burst_coherent_reg;
      hdr_unit0[`GSL_HDR_AKIND]   = burst_kind_reg;
      hdr_unit0[`GSL_HDR_AOP]     = burst_op_reg;
      hdr_unit0[`GSL_HDR_ASIZE]   = burst_wide_reg;
      hdr_unit0[`GSL_HDR_AENDIAN] = burst_endian_reg;
    end else if (short_form) begin
      hdr_unit0[`GSL_HDR_OP]    = `GSL_OP_WR_S;
      hdr_unit0[`GSL_HDR_SADDR] = row_addr[`GSL_SADDR_HI-`GSL_SADDR_LO:0];
    end else begin
      hdr_unit0[`GSL_HDR_OP]  = `GSL_OP_WR_L;
      hdr_unit0[`GSL_HDR_COH] = burst_coherent_reg;
      hdr_unit0[`GSL_HDR_BE]  = !row_full;
    end
  end

  assign hdr_unit1 = burst_atomic_reg ?
      {{(`GSL_UNIT_W - `GSL_RADDR_W) {1'b0}}, burst_high_reg, beat_addr_reg} :
      {{(`GSL_UNIT_W - `GSL_RADDR_W) {1'b0}}, row_addr, 8'd0};

  assign wr_res_hdr = {hdr_unit1, hdr_unit0};
  assign wr_res_hdr_units = short_form ? 2'd1 : 2'd2;
  assign wr_res_inl = {{`GSL_UNIT_W{1'b0}}, operand1, operand0};
  assign wr_res_inl_units = !burst_atomic_reg ? 2'd0 : burst_two_units_reg ? 2'd2 : 2'd1;
  assign wr_res_row_en = !burst_atomic_reg;
  assign wr_res_row_be = !burst_atomic_reg && !row_full;
  assign wr_res_row = {{(8 - STAGE_AW) {1'b0}}, row_idx};
  assign wr_res_chan = (`GSL_CH_W'd1 << `GSL_CHB_REQ) | (`GSL_CH_W'd1 << `GSL_CHB_DAT);
  assign wr_res_class = `GSL_MC_WRITE;

  // WRITE PIECES
  assign at_wpc_valid = piece_take;
  assign at_wpc_local = local_piece;
  assign at_wpc_status = local_piece ? `GSL_ST_SLVERR : `GSL_ST_OKAY;
  assign at_wpc_id = burst_id_reg;
  assign at_wpc_last = beat_burst_last_reg;
  assign at_wpc_atomic_r = burst_returns_reg;
  assign at_wpc_rextra = burst_rextra_reg;
  assign at_wpc_addr = piece_addr_reg;
  assign at_wpc_size = burst_size_reg;

  // READ SIDE
  gsl_axi_tx_rd #(
      .COHERENT(COHERENT)
  ) u_rd (
      .clk             (clk),
      .rst             (rst),
      .link_rst        (link_rst),
      .link_active     (link_active),
      .cr_agent_id     (cr_agent_id),
      .s_axi_arid      (s_axi_arid),
      .s_axi_araddr    (s_axi_araddr),
      .s_axi_arlen     (s_axi_arlen),
      .s_axi_arsize    (s_axi_arsize),
      .s_axi_arburst   (s_axi_arburst),
      .s_axi_aruser    (s_axi_aruser),
      .s_axi_arvalid   (s_axi_arvalid),
      .s_axi_arready   (s_axi_arready),
      .rd_res_valid    (rd_res_valid),
      .rd_res_hdr      (rd_res_hdr),
      .rd_res_hdr_units(rd_res_hdr_units),
      .rd_res_grant    (rd_res_grant),
      .cp_rtag_valid   (cp_rtag_valid),
      .cp_rtag         (cp_rtag[`GSL_TAG_W-1:0]),
      .cp_rloc_valid   (cp_rloc_valid),
      .at_rpc_valid    (at_rpc_valid),
      .at_rpc_local    (at_rpc_local),
      .at_rpc_status   (at_rpc_status),
      .at_rpc_id       (at_rpc_id),
      .at_rpc_last     (at_rpc_last),
      .at_rpc_addr     (at_rpc_addr),
      .at_rpc_size     (at_rpc_size),
      .at_rpc_beats    (at_rpc_beats)
  );

  assign rd_res_inl       = 192'd0;
  assign rd_res_inl_units = 2'd0;
  assign rd_res_row_en    = 1'b0;
  assign rd_res_row_be    = 1'b0;
  assign rd_res_row       = 8'd0;
  assign rd_res_chan      = `GSL_CH_W'd1 << `GSL_CHB_REQ;
  assign rd_res_class     = `GSL_MC_READ;

endmodule
