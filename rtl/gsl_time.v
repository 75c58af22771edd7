// Shared timebase with four-timestamp offset and rate correction.
`include "gsl_defs.vh"
module gsl_time #(
    parameter MGT_DEPTH = 4
) (
    input  wire                      clk,
    input  wire                      rst,
    input  wire                      link_rst,
    input  wire [     `GSL_LS_W-1:0] ls_state,
    // CONFIG
    input  wire                      cfg_root,
    input  wire [               7:0] cfg_tb_incr_ns,
    input  wire [              31:0] cfg_tb_incr_frac,
    input  wire [              10:0] cfg_tsync,
    // MGT MESSAGES
    output wire                      tm_req_valid,
    output wire [   `GSL_UNIT_W-1:0] tm_req_hdr,
    output wire [             191:0] tm_req_inl,
    output wire [               1:0] tm_req_inl_units,
    input  wire                      mg_tm_grant,
    input  wire                      mg_tsync_valid,
    input  wire [   `GSL_UNIT_W-1:0] mg_tsync_hdr,
    input  wire [             191:0] mg_tsync_pay,
    // STAMP POINTS
    input  wire                      xt_stamp_sent,
    output wire [     `GSL_TB_W-1:0] tm_tx_time,
    input  wire                      xr_tsync_push,
    input  wire                      mg_mgt_pop,
    input  wire [   `GSL_UNIT_W-1:0] xr_mgt_hdr,
    input  wire                      xr_mgt_replayed,
    // TIMEBASE
    output wire [  `GSL_TB_NS_W-1:0] tb_ns,
    output wire [`GSL_TB_FRAC_W-1:0] tb_frac,
    output wire                      tm_locked,
    // STATUS AND EVENTS
    output wire [`GSL_TB_INCR_W-1:0] tm_incr,
    output wire [              31:0] tm_offset,
    output wire [              11:0] tm_status,
    output wire                      ev_tsync_done,
    output wire                      ev_tsync_lost,
    output wire                      ev_tsync_stale,
    output wire                      ev_tsync_unlock
);

  localparam TW = `GSL_TB_W;
  localparam IW = `GSL_TB_INCR_W;
  localparam LW = 32;
  localparam [4:0] K_MAX = 5'd24;
  localparam [4:0] J_MAX = 5'd7;

  // ALU steps
  localparam [3:0] OP_T2_T3 = 4'd0;
  localparam [3:0] OP_SUB_T1 = 4'd1;
  localparam [3:0] OP_SUB_T4 = 4'd2;
  localparam [3:0] OP_RX_BACK = 4'd3;
  localparam [3:0] OP_BELOW = 4'd4;
  localparam [3:0] OP_ABOVE = 4'd5;
  localparam [3:0] OP_SUM = 4'd6;
  localparam [3:0] OP_SHIFT = 4'd7;
  localparam [3:0] OP_INCR = 4'd8;
  localparam [3:0] OP_STEP = 4'd9;
  localparam [3:0] OP_APPLY = 4'd10;
  localparam [3:0] OP_ROOT_T2 = 4'd12;
  localparam [3:0] OP_ROOT_SEND = 4'd13;

  // CONFIG FIELDS
  wire [   4:0] cfg_k = cfg_tsync[4:0];
  wire [   4:0] cfg_j = cfg_tsync[9:5];
  wire          cfg_en = cfg_tsync[10];
  wire [   4:0] k_used = (cfg_k > K_MAX) ? K_MAX : cfg_k;
  wire [   4:0] j_used = (cfg_j > J_MAX) ? J_MAX : cfg_j;
  wire [IW-1:0] cfg_incr = {cfg_tb_incr_ns, cfg_tb_incr_frac};
  wire          active = (ls_state == `GSL_LS_ACTIVE);
  wire          run = !cfg_root && cfg_en && active;

  // INCREMENT
  // The endpoint keeps its corrected increment until the configured one changes.
  reg  [IW-1:0] incr_reg;
  reg  [IW-1:0] cfg_seen_reg;
  reg  [TW-1:0] addend_reg;
  reg  [TW-1:0] lead_reg;
  reg  [TW-1:0] rx_back_reg;
  reg           apply_reg;
  reg  [TW-1:0] step_reg;
  reg  [TW-1:0] new_incr_reg;
  wire          cfg_change = (cfg_incr != cfg_seen_reg);
  wire [TW-1:0] incr_wide = {{(TW - IW) {1'b0}}, incr_reg};

  always @(posedge clk) begin
    if (rst) begin
      incr_reg     <= cfg_incr;
      cfg_seen_reg <= cfg_incr;
      addend_reg   <= {TW{1'b0}};
      lead_reg     <= {TW{1'b0}};
      rx_back_reg  <= {TW{1'b0}};
    end else begin
      cfg_seen_reg <= cfg_incr;
      if (cfg_change) begin
        incr_reg <= cfg_incr;
      end else if (apply_reg) begin
        incr_reg <= new_incr_reg[IW-1:0];
      end
      addend_reg  <= apply_reg ? step_reg : incr_wide;
      lead_reg    <= {incr_wide[TW-3:0], 2'b00} + incr_wide;
      rx_back_reg <= {incr_wide[TW-4:0], 3'b000};
    end
  end

  // TIMEBASE
  wire [TW-1:0] time_now;

  gsl_time_acc u_acc (
      .clk      (clk),
      .rst      (rst),
      .addend   (addend_reg),
      .lead     (lead_reg),
      .time_now (time_now),
      .time_lead(tm_tx_time)
  );

  // RECEIVE STAMPS
  // Every time-sync message in the MGT queue has its own stamp, taken as it
  // enters the queue eight cycles after the last beat of its flit and moved
  // back by eight increments in the ALU. The stamp queue follows the MGT queue
  // and drops its head one cycle after the pop, when the message is offered here.
  // A push in that cycle can land in the slot of the head being dropped, which
  // is safe because the head is copied at the same edge.
  localparam SAW = (MGT_DEPTH > 1) ? $clog2(MGT_DEPTH) : 1;

  reg [TW-1:0] stamp_reg[0:MGT_DEPTH-1];
  reg [SAW-1:0] stamp_write_reg;
  reg [SAW-1:0] stamp_read_reg;
  reg stamp_pop_reg;
  reg [TW-1:0] rx_raw_reg;
  wire [7:0] pop_type = xr_mgt_hdr[`GSL_MH_TYPE];
  wire stamp_pop = mg_mgt_pop && !xr_mgt_replayed &&
      ((pop_type == `GSL_MT_TSYNC_REQ) || (pop_type == `GSL_MT_TSYNC_RSP));
  wire [TW-1:0] stamp_head = stamp_reg[stamp_read_reg];

  always @(posedge clk) begin
    if (rst || link_rst) begin
      stamp_write_reg <= {SAW{1'b0}};
      stamp_read_reg  <= {SAW{1'b0}};
      stamp_pop_reg   <= 1'b0;
    end else begin
      stamp_write_reg <= stamp_write_reg + {{(SAW - 1) {1'b0}}, xr_tsync_push};
      stamp_read_reg  <= stamp_read_reg + {{(SAW - 1) {1'b0}}, stamp_pop_reg};
      stamp_pop_reg   <= stamp_pop;
    end
  end

  always @(posedge clk) begin
    if (xr_tsync_push) begin
      stamp_reg[stamp_write_reg] <= time_now;
    end
  end

  // INTERVAL TIMER
  reg  [ 1:0] updates_reg;  // rate updates since the last start, up to 2
  reg  [31:0] count_reg;
  reg  [31:0] count_last_reg;
  wire        startup = (updates_reg != 2'd2);
  wire [ 5:0] interval_shift = {1'b0, k_used} + (startup ? {1'b0, j_used} : 6'd0);
  wire        tick = run && (count_reg == 32'd0);

  // The interval length is kept up to date while stopped, so the cycle after
  // a start does not see a stale length of one and tick a second time.
  always @(posedge clk) begin
    if (rst) begin
      count_last_reg <= 32'd0;
    end else begin
      count_last_reg <= (32'd1 << interval_shift[4:0]) - 32'd1;
    end
  end

  always @(posedge clk) begin
    if (rst || link_rst || !run) begin
      count_reg <= 32'd0;
    end else begin
      count_reg <= (count_reg >= count_last_reg) ? 32'd0 : count_reg + 32'd1;
    end
  end

  // MESSAGE DECODE
  wire [7:0] rx_type = mg_tsync_hdr[`GSL_MH_TYPE];
  wire [7:0] rx_number = mg_tsync_hdr[`GSL_MH_INDEX];
  wire rx_req = mg_tsync_valid && (rx_type == `GSL_MT_TSYNC_REQ);
  wire rx_rsp = mg_tsync_valid && (rx_type == `GSL_MT_TSYNC_RSP);

  // EXCHANGE STATE
  reg [7:0] number_reg;
  reg offer_reg;
  reg open_reg;
  reg stamp_wait_reg;
  reg sent_reg;
  reg busy_reg;
  reg [3:0] op_reg;
  reg [1:0] limb_reg;
  reg carry_reg;
  reg [TW-1:0] t1_reg;
  reg [TW-1:0] t2_reg;
  reg [TW-1:0] t3_reg;
  reg [TW-1:0] acc_reg;
  reg [TW-1:0] sum_reg;
  reg [TW-1:0] delta_reg;
  reg below_reg;  // offset < increment
  reg above_sign_reg;
  reg above_zero_reg;
  reg window_open_reg;
  reg [7:0] window_ticks_reg;
  reg update_reg;
  reg [1:0] good_reg;
  reg locked_reg;
  reg [31:0] offset_view_reg;
  reg ev_done_reg;
  reg ev_lost_reg;
  reg ev_stale_reg;
  reg ev_unlock_reg;

  wire [TW-1:0] offset = {acc_reg[TW-1], acc_reg[TW-1:1]};
  wire [7:0] window_target = startup ? 8'd1 : (8'd1 << j_used[2:0]);
  wire            take_rsp = rx_rsp && !cfg_root && open_reg && sent_reg && !busy_reg &&
      (rx_number == number_reg);
  wire take_req = rx_req && cfg_root && !busy_reg && !offer_reg;
  wire stale = mg_tsync_valid && !take_rsp && !take_req;

  // ALU OPERANDS
  reg [TW-1:0] operand_a;
  reg [TW-1:0] operand_b;
  reg invert_b;
  always @(*) begin
    operand_a = acc_reg;
    operand_b = {TW{1'b0}};
    invert_b  = 1'b0;
    case (op_reg)
      OP_T2_T3: begin
        operand_a = t2_reg;
        operand_b = t3_reg;
      end
      OP_SUB_T1: begin
        operand_b = t1_reg;
        invert_b  = 1'b1;
      end
      OP_SUB_T4: begin
        operand_b = rx_raw_reg;
        invert_b  = 1'b1;
      end
      OP_RX_BACK: begin
        operand_b = rx_back_reg;
      end
      OP_BELOW: begin
        operand_a = offset;
        operand_b = incr_wide;
        invert_b  = 1'b1;
      end
      OP_ABOVE: begin
        operand_a = offset;
        operand_b = incr_wide;
      end
      OP_SUM: begin
        operand_a = sum_reg;
        operand_b = offset;
      end
      OP_INCR: begin
        operand_a = incr_wide;
        operand_b = delta_reg;
      end
      OP_STEP: begin
        operand_a = new_incr_reg;
        operand_b = offset;
      end
      OP_ROOT_T2: begin
        operand_a = rx_raw_reg;
        operand_b = rx_back_reg;
        invert_b  = 1'b1;
      end
      default: begin
        operand_a = acc_reg;
      end
    endcase
  end

  // ALU, ONE LIMB PER CYCLE
  reg [LW-1:0] limb_a;
  reg [LW-1:0] limb_b;
  always @(*) begin
    case (limb_reg)
      2'd1: begin
        limb_a = operand_a[2*LW-1:LW];
        limb_b = operand_b[2*LW-1:LW];
      end
      2'd2: begin
        limb_a = operand_a[3*LW-1:2*LW];
        limb_b = operand_b[3*LW-1:2*LW];
      end
      default: begin
        limb_a = operand_a[LW-1:0];
        limb_b = operand_b[LW-1:0];
      end
    endcase
  end

  wire        carry_in = (limb_reg == 2'd0) ? invert_b : carry_reg;
  wire [LW:0] limb_sum = {1'b0, limb_a} + {1'b0, limb_b ^ {LW{invert_b}}} + {{LW{1'b0}}, carry_in};
  wire        last_limb = (limb_reg == 2'd2);
  wire        single_op = (op_reg == OP_SHIFT) || (op_reg == OP_APPLY) || (op_reg == OP_ROOT_SEND);

  function [TW-1:0] put_limb;
    input [TW-1:0] word;
    input [1:0] index;
    input [LW-1:0] value;
    begin
      put_limb = word;
      case (index)
        2'd1: put_limb[2*LW-1:LW] = value;
        2'd2: put_limb[3*LW-1:2*LW] = value;
        default: put_limb[LW-1:0] = value;
      endcase
    end
  endfunction

  // OFFSET AND LOCK
  wire shift_update = window_open_reg && (window_ticks_reg == window_target);
  wire [5:0] rate_shift = {1'b0, k_used} + {1'b0, j_used};
  wire signed [TW-1:0] sum_shifted = $signed(sum_reg) >>> rate_shift;
  wire offset_small = below_reg && !above_sign_reg && !above_zero_reg;
  wire [1:0] good_next = offset_small ? ((good_reg == 2'd3) ? 2'd3 : good_reg + 2'd1) : 2'd0;
  wire offset_fits = (offset[TW-1:47] == {(TW - 47) {1'b0}}) ||
      (offset[TW-1:47] == {(TW - 47) {1'b1}});
  wire [31:0] offset_clamped = offset_fits ? offset[47:16] :
      (offset[TW-1] ? 32'h8000_0000 : 32'h7FFF_FFFF);

  always @(posedge clk) begin
    if (rst || link_rst) begin
      number_reg       <= 8'd0;
      offer_reg        <= 1'b0;
      open_reg         <= 1'b0;
      stamp_wait_reg   <= 1'b0;
      sent_reg         <= 1'b0;
      busy_reg         <= 1'b0;
      op_reg           <= OP_T2_T3;
      limb_reg         <= 2'd0;
      carry_reg        <= 1'b0;
      apply_reg        <= 1'b0;
      window_open_reg  <= 1'b0;
      window_ticks_reg <= 8'd0;
      updates_reg      <= 2'd0;
      update_reg       <= 1'b0;
      good_reg         <= 2'd0;
      locked_reg       <= 1'b0;
      ev_done_reg      <= 1'b0;
      ev_lost_reg      <= 1'b0;
      ev_stale_reg     <= 1'b0;
      ev_unlock_reg    <= 1'b0;
    end else begin
      apply_reg     <= 1'b0;
      ev_done_reg   <= 1'b0;
      ev_lost_reg   <= 1'b0;
      ev_stale_reg  <= stale;
      ev_unlock_reg <= 1'b0;

      // an offer already made still leaves, so the MGT port stays consistent
      if (!run) begin
        open_reg         <= 1'b0;
        stamp_wait_reg   <= 1'b0;
        sent_reg         <= 1'b0;
        window_open_reg  <= 1'b0;
        window_ticks_reg <= 8'd0;
        updates_reg      <= 2'd0;
        good_reg         <= 2'd0;
        locked_reg       <= 1'b0;
      end

      // interval tick
      if (tick) begin
        number_reg     <= number_reg + 8'd1;
        offer_reg      <= 1'b1;
        open_reg       <= 1'b1;
        stamp_wait_reg <= 1'b0;
        sent_reg       <= 1'b0;
        ev_lost_reg    <= open_reg;
        if (shift_update) begin
          window_open_reg <= 1'b0;
        end else if (window_open_reg && (window_ticks_reg != 8'hFF)) begin
          window_ticks_reg <= window_ticks_reg + 8'd1;
        end
      end

      // request or response granted
      if (mg_tm_grant && !tick) begin
        offer_reg      <= 1'b0;
        stamp_wait_reg <= !cfg_root;
        ev_done_reg    <= cfg_root;
      end

      // t1 at the handover of the request flit
      if (xt_stamp_sent && stamp_wait_reg && !tick) begin
        t1_reg         <= tm_tx_time;
        stamp_wait_reg <= 1'b0;
        sent_reg       <= 1'b1;
      end

      // accepted messages
      if (take_rsp) begin
        open_reg <= 1'b0;
        busy_reg <= 1'b1;
        op_reg   <= OP_T2_T3;
        limb_reg <= 2'd0;
        t2_reg   <= {mg_tsync_pay[63:0], mg_tsync_pay[159:128]};
        t3_reg   <= {mg_tsync_pay[127:64], mg_tsync_pay[191:160]};
      end
      if (take_req) begin
        busy_reg   <= 1'b1;
        op_reg     <= OP_ROOT_T2;
        limb_reg   <= 2'd0;
        number_reg <= rx_number;
      end
      if (take_rsp || take_req) begin
        rx_raw_reg <= stamp_head;
      end

      // ALU sequence
      if (busy_reg) begin
        if (!single_op) begin
          limb_reg  <= last_limb ? 2'd0 : limb_reg + 2'd1;
          carry_reg <= limb_sum[LW];
          case (op_reg)
            OP_BELOW: begin
              if (last_limb) begin
                below_reg <= limb_sum[LW-1];
              end
            end
            OP_ABOVE: begin
              if (limb_reg == 2'd0) begin
                above_zero_reg <= (limb_sum[LW-1:0] == {LW{1'b0}});
              end else begin
                above_zero_reg <= above_zero_reg && (limb_sum[LW-1:0] == {LW{1'b0}});
              end
              if (last_limb) begin
                above_sign_reg <= limb_sum[LW-1];
              end
            end
            OP_SUM:  sum_reg <= put_limb(sum_reg, limb_reg, limb_sum[LW-1:0]);
            OP_INCR: new_incr_reg <= put_limb(new_incr_reg, limb_reg, limb_sum[LW-1:0]);
            OP_STEP: step_reg <= put_limb(step_reg, limb_reg, limb_sum[LW-1:0]);
            default: acc_reg <= put_limb(acc_reg, limb_reg, limb_sum[LW-1:0]);
          endcase
          if (last_limb) begin
            op_reg <= (op_reg == OP_ROOT_T2) ? OP_ROOT_SEND : op_reg + 4'd1;
          end
        end else if (op_reg == OP_SHIFT) begin
          update_reg <= shift_update;
          delta_reg  <= shift_update ? sum_shifted : {TW{1'b0}};
          op_reg     <= OP_INCR;
        end else if (op_reg == OP_APPLY) begin
          busy_reg      <= 1'b0;
          apply_reg     <= 1'b1;
          ev_done_reg   <= 1'b1;
          good_reg      <= good_next;
          locked_reg    <= (good_next == 2'd3);
          ev_unlock_reg <= locked_reg && !offset_small;
          if (!window_open_reg || update_reg) begin
            window_open_reg  <= 1'b1;
            window_ticks_reg <= 8'd0;
            sum_reg          <= {TW{1'b0}};
          end
          if (update_reg && startup) begin
            updates_reg <= updates_reg + 2'd1;
          end
        end else begin
          busy_reg  <= 1'b0;
          offer_reg <= 1'b1;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      offset_view_reg <= 32'd0;
    end else if (busy_reg && (op_reg == OP_APPLY)) begin
      offset_view_reg <= offset_clamped;
    end
  end

  // OUTGOING MESSAGE
  reg [`GSL_UNIT_W-1:0] header;
  always @(*) begin
    header = {`GSL_UNIT_W{1'b0}};
    header[`GSL_HDR_OP] = `GSL_OP_MGT;
    header[`GSL_MH_TYPE] = cfg_root ? `GSL_MT_TSYNC_RSP : `GSL_MT_TSYNC_REQ;
    header[`GSL_MH_PLEN] = cfg_root ? 2'd3 : 2'd0;
    header[`GSL_MH_INDEX] = number_reg;
  end

  // The packer writes t3 over the zero fields of the response.
  assign tm_req_valid = offer_reg;
  assign tm_req_hdr = header;
  assign tm_req_inl = cfg_root ? {32'd0, acc_reg[LW-1:0], 64'd0, acc_reg[TW-1:LW]} : 192'd0;
  assign tm_req_inl_units = cfg_root ? 2'd3 : 2'd0;

  // OUTPUTS
  assign tb_ns = time_now[TW-1:`GSL_TB_FRAC_W];
  assign tb_frac = time_now[`GSL_TB_FRAC_W-1:0];
  assign tm_locked = locked_reg;
  assign tm_incr = incr_reg;
  assign tm_offset = offset_view_reg;
  assign tm_status = {updates_reg, locked_reg, open_reg, number_reg};
  assign ev_tsync_done = ev_done_reg;
  assign ev_tsync_lost = ev_lost_reg;
  assign ev_tsync_stale = ev_stale_reg;
  assign ev_tsync_unlock = ev_unlock_reg;

  wire unused_time = &{
    1'b0, new_incr_reg[TW-1:IW], offset[15:0], interval_shift[5], mg_tsync_hdr[63:24],
    mg_tsync_hdr[15:12], mg_tsync_hdr[3:0], xr_mgt_hdr[63:12], xr_mgt_hdr[3:0]
  };

endmodule
