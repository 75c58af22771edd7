// APB registers: control, status, window table access, errors and counters.
`include "gsl_defs.vh"
module gsl_csr #(
    parameter COHERENT     = 0,
    parameter TAGS         = 512,
    parameter REPLAY_DEPTH = 256,
    parameter ING_DEPTH    = 256,
    parameter WINDOWS      = 64
) (
    input  wire                    clk,
    input  wire                    rst,
    // APB SLAVE
    input  wire                    s_apb_psel,
    input  wire                    s_apb_penable,
    input  wire                    s_apb_pwrite,
    input  wire [ `GSL_APB_AW-1:0] s_apb_paddr,
    input  wire [            31:0] s_apb_pwdata,
    input  wire [             3:0] s_apb_pstrb,
    input  wire [             2:0] s_apb_pprot,
    output wire [            31:0] s_apb_prdata,
    output wire                    s_apb_pready,
    output wire                    s_apb_pslverr,
    // CONFIG
    output wire                    cfg_link_en,
    output wire                    cfg_root,
    output wire                    cfg_link_reset,
    output wire                    cfg_rstprep,
    output wire [`GSL_AGENT_W-1:0] cfg_local_agent,
    output wire [`GSL_AGENT_W-1:0] cfg_peer_agent,
    output wire [            31:0] cfg_tag_timeout,
    output wire [             9:0] cfg_quar_thresh,
    output wire [            15:0] cfg_replay_timer,
    output wire [             3:0] cfg_retry_limit,
    output wire [            15:0] cfg_nak_timer,
    output wire [             7:0] cfg_ack_n,
    output wire [            15:0] cfg_ack_t,
    output wire [            15:0] cfg_resp_lifetime,
    output wire [            15:0] cfg_reset_quar,
    output wire [             7:0] cfg_tb_incr_ns,
    output wire [            31:0] cfg_tb_incr_frac,
    output wire [            10:0] cfg_tsync,
    output wire [            15:0] cfg_link_hold,
    // WINDOW TABLE
    output wire                    cs_win_we,
    output wire [             5:0] cs_win_idx,
    output wire [ `GSL_WIN_AW-1:0] cs_win_base,
    output wire [ `GSL_WIN_AW-1:0] cs_win_limit,
    output wire [`GSL_WCTRL_W-1:0] cs_win_ctrl,
    input  wire [ `GSL_WIN_AW-1:0] ex_win_base,
    input  wire [ `GSL_WIN_AW-1:0] ex_win_limit,
    input  wire [`GSL_WCTRL_W-1:0] ex_win_ctrl,
    // STATUS
    input  wire [   `GSL_LS_W-1:0] ls_state,
    input  wire                    mg_rstprep_rx,
    input  wire [`GSL_AGENT_W-1:0] cr_agent_id,
    input  wire                    tm_locked,
    input  wire [             9:0] cp_quar_count,
    input  wire [ `GSL_UNIT_W-1:0] mg_peer_cap0,
    input  wire [ `GSL_UNIT_W-1:0] mg_peer_cap1,
    // ERROR AND COUNTER EVENTS
    input  wire [ `GSL_ERRC_W-1:0] ev_err_cor,
    input  wire [ `GSL_ERRU_W-1:0] ev_err_uncor,
    input  wire                    ev_flit_tx,
    input  wire                    ev_flit_rx,
    input  wire                    ev_crc_err,
    input  wire                    ev_nak_tx,
    input  wire                    ev_replay,
    input  wire                    ev_dup,
    input  wire                    ev_timeout,
    input  wire                    ev_late_rsp,
    input  wire                    ev_mgt_poison,
    input  wire                    ev_mgt_unknown,
    input  wire                    ev_credit_stall,
    input  wire                    ev_link_reset,
    input  wire                    ev_rsp_drop,
    input  wire                    ev_refused,
    // COHERENT BUILD
    input  wire [        4*32-1:0] co_regs,
    input  wire [        4*32-1:0] co_counts,
    output wire [             4:0] cs_coh_clear,
    // INTERRUPT AND ERROR PULSES
    output wire                    irq,
    output wire                    err_cor,
    output wire                    err_uncor
);

  // REGISTER OFFSETS
  localparam [11:0] A_ID = 12'h000;
  localparam [11:0] A_BUILD = 12'h004;
  localparam [11:0] A_CTRL = 12'h008;
  localparam [11:0] A_AGENT = 12'h00C;
  localparam [11:0] A_STATUS = 12'h010;
  localparam [11:0] A_CAP0_LO = 12'h014;
  localparam [11:0] A_CAP0_HI = 12'h018;
  localparam [11:0] A_CAP1_LO = 12'h01C;
  localparam [11:0] A_CAP1_HI = 12'h020;
  localparam [11:0] A_TAG_TIMEOUT = 12'h040;
  localparam [11:0] A_QUAR_THRESH = 12'h044;
  localparam [11:0] A_REPLAY_TIMER = 12'h048;
  localparam [11:0] A_RETRY_LIMIT = 12'h04C;
  localparam [11:0] A_NAK_TIMER = 12'h050;
  localparam [11:0] A_ACK_CFG = 12'h054;
  localparam [11:0] A_RESP_LIFETIME = 12'h058;
  localparam [11:0] A_RESET_QUAR = 12'h05C;
  localparam [11:0] A_TB_INCR_NS = 12'h060;
  localparam [11:0] A_TB_INCR_FRAC = 12'h064;
  localparam [11:0] A_TSYNC_CFG = 12'h068;
  localparam [11:0] A_LINK_HOLD = 12'h06C;
  localparam [11:0] A_ERR_COR = 12'h080;
  localparam [11:0] A_ERR_COR_MASK = 12'h084;
  localparam [11:0] A_ERR_UNCOR = 12'h088;
  localparam [11:0] A_ERR_UNCOR_MASK = 12'h08C;
  localparam [11:0] A_FIRST_ERR = 12'h090;
  localparam [11:0] A_CNT_BASE = 12'h100;
  localparam [11:0] A_COH_BASE = 12'h0D0;
  localparam [11:0] A_COH_CNT_BASE = 12'h160;
  localparam [11:0] A_WIN_INDEX = 12'h200;
  localparam [11:0] A_WIN_BASE_LO = 12'h204;
  localparam [11:0] A_WIN_BASE_HI = 12'h208;
  localparam [11:0] A_WIN_LIMIT_LO = 12'h20C;
  localparam [11:0] A_WIN_LIMIT_HI = 12'h210;
  localparam [11:0] A_WIN_CTRL = 12'h214;

  localparam [31:0] ID_VALUE = 32'h47534C01;
  localparam COUNTERS = 14;

  localparam integer TAG_BITS = $clog2(TAGS);
  localparam integer REPLAY_BITS = $clog2(REPLAY_DEPTH);
  localparam integer ING_BITS = $clog2(ING_DEPTH);
  localparam [31:0] BUILD_VALUE = {
    8'd0, WINDOWS[7:0], ING_BITS[3:0], REPLAY_BITS[3:0], TAG_BITS[3:0], 3'd0, (COHERENT != 0)
  };

  // APB ACCESS
  // The first access cycle registers the read data, the second completes the transfer.
  reg wait_done_reg;
  wire access = s_apb_psel && s_apb_penable;
  wire done = access && wait_done_reg;
  wire [11:0] addr = {s_apb_paddr[11:2], 2'b00};
  wire wr = done && s_apb_pwrite;
  wire [31:0] wmask = {
    {8{s_apb_pstrb[3]}}, {8{s_apb_pstrb[2]}}, {8{s_apb_pstrb[1]}}, {8{s_apb_pstrb[0]}}
  };

  always @(posedge clk) begin
    if (rst) begin
      wait_done_reg <= 1'b0;
    end else begin
      wait_done_reg <= access && !wait_done_reg;
    end
  end

  // CONTROL AND CONFIG REGISTERS
  reg [            1:0] ctrl_reg;
  reg                   link_reset_reg;
  reg                   rstprep_reg;
  reg [           31:0] agent_reg;
  reg [           31:0] tag_timeout_reg;
  reg [            9:0] quar_thresh_reg;
  reg [           15:0] replay_timer_reg;
  reg [            3:0] retry_limit_reg;
  reg [           15:0] nak_timer_reg;
  reg [           23:0] ack_cfg_reg;
  reg [           15:0] resp_lifetime_reg;
  reg [           15:0] reset_quar_reg;
  reg [            7:0] tb_incr_ns_reg;
  reg [           31:0] tb_incr_frac_reg;
  reg [           10:0] tsync_reg;
  reg [           15:0] link_hold_reg;
  reg [            5:0] win_index_reg;
  reg [`GSL_WIN_AW-1:0] win_base_reg;
  reg [`GSL_WIN_AW-1:0] win_limit_reg;

  function [31:0] merge;
    input [31:0] old_value;
    input [31:0] new_value;
    input [31:0] mask;
    begin
      merge = (old_value & ~mask) | (new_value & mask);
    end
  endfunction

  wire [31:0] wdata = s_apb_pwdata;
  wire [31:0] base_lo_w = merge({win_base_reg[23:0], 8'd0}, wdata, wmask);
  wire [31:0] base_hi_w = merge({10'd0, win_base_reg[45:24]}, wdata, wmask);
  wire [31:0] limit_lo_w = merge({win_limit_reg[23:0], 8'd0}, wdata, wmask);
  wire [31:0] limit_hi_w = merge({10'd0, win_limit_reg[45:24]}, wdata, wmask);
  wire [31:0] ctrl_w = merge({30'd0, ctrl_reg}, wdata, wmask);
  wire [31:0] agent_w = merge(agent_reg, wdata, wmask);
  wire [31:0] timeout_w = merge(tag_timeout_reg, wdata, wmask);
  wire [31:0] quar_w = merge({22'd0, quar_thresh_reg}, wdata, wmask);
  wire [31:0] replay_w = merge({16'd0, replay_timer_reg}, wdata, wmask);
  wire [31:0] retry_w = merge({28'd0, retry_limit_reg}, wdata, wmask);
  wire [31:0] nak_w = merge({16'd0, nak_timer_reg}, wdata, wmask);
  wire [31:0] ack_w = merge({8'd0, ack_cfg_reg}, wdata, wmask);
  wire [31:0] life_w = merge({16'd0, resp_lifetime_reg}, wdata, wmask);
  wire [31:0] hold_w = merge({16'd0, reset_quar_reg}, wdata, wmask);
  wire [31:0] incr_ns_w = merge({24'd0, tb_incr_ns_reg}, wdata, wmask);
  wire [31:0] incr_frac_w = merge(tb_incr_frac_reg, wdata, wmask);
  wire [31:0] tsync_w = merge({21'd0, tsync_reg}, wdata, wmask);
  wire [31:0] link_hold_w = merge({16'd0, link_hold_reg}, wdata, wmask);
  wire [31:0] index_w = merge({26'd0, win_index_reg}, wdata, wmask);
  wire        index_ok = ({26'd0, win_index_reg} < WINDOWS);

  always @(posedge clk) begin
    if (rst) begin
      ctrl_reg <= 2'd0;
      link_reset_reg <= 1'b0;
      rstprep_reg <= 1'b0;
      agent_reg <= 32'd0;
      tag_timeout_reg <= 32'h0010_0000;
      quar_thresh_reg <= 10'd64;
      replay_timer_reg <= 16'd2048;
      retry_limit_reg <= 4'd4;
      nak_timer_reg <= 16'd1024;
      ack_cfg_reg <= 24'h002008;
      resp_lifetime_reg <= 16'd1024;
      reset_quar_reg <= 16'd2048;
      tb_incr_ns_reg <= 8'd2;
      tb_incr_frac_reg <= 32'h8000_0000;
      tsync_reg <= 11'h04E;
      link_hold_reg <= 16'd1024;
      win_index_reg <= 6'd0;
      win_base_reg <= {`GSL_WIN_AW{1'b0}};
      win_limit_reg <= {`GSL_WIN_AW{1'b0}};
    end else begin
      link_reset_reg <= wr && (addr == A_CTRL) && s_apb_pstrb[0] && wdata[2];
      rstprep_reg <= wr && (addr == A_CTRL) && s_apb_pstrb[0] && wdata[3];
      if (wr) begin
        case (addr)
          A_CTRL: ctrl_reg <= ctrl_w[1:0];
          A_AGENT: agent_reg <= agent_w & 32'h03FF_03FF;
          A_TAG_TIMEOUT: tag_timeout_reg <= timeout_w;
          A_QUAR_THRESH: quar_thresh_reg <= quar_w[9:0];
          A_REPLAY_TIMER: replay_timer_reg <= replay_w[15:0];
          A_RETRY_LIMIT: retry_limit_reg <= retry_w[3:0];
          A_NAK_TIMER: nak_timer_reg <= nak_w[15:0];
          A_ACK_CFG: ack_cfg_reg <= ack_w[23:0];
          A_RESP_LIFETIME: resp_lifetime_reg <= life_w[15:0];
          A_RESET_QUAR: reset_quar_reg <= hold_w[15:0];
          A_TB_INCR_NS: tb_incr_ns_reg <= incr_ns_w[7:0];
          A_TB_INCR_FRAC: tb_incr_frac_reg <= incr_frac_w;
          A_TSYNC_CFG: tsync_reg <= tsync_w[10:0];
          A_LINK_HOLD: link_hold_reg <= link_hold_w[15:0];
          A_WIN_INDEX: win_index_reg <= index_w[5:0];
          A_WIN_BASE_LO: win_base_reg[23:0] <= base_lo_w[31:8];
          A_WIN_BASE_HI: win_base_reg[45:24] <= base_hi_w[21:0];
          A_WIN_LIMIT_LO: win_limit_reg[23:0] <= limit_lo_w[31:8];
          A_WIN_LIMIT_HI: win_limit_reg[45:24] <= limit_hi_w[21:0];
          default: ;
        endcase
      end
    end
  end

  // WINDOW TABLE WRITE
  reg                    win_we_reg;
  reg [`GSL_WCTRL_W-1:0] win_ctrl_reg;

  always @(posedge clk) begin
    if (rst) begin
      win_we_reg   <= 1'b0;
      win_ctrl_reg <= {`GSL_WCTRL_W{1'b0}};
    end else begin
      win_we_reg   <= wr && (addr == A_WIN_CTRL) && index_ok && s_apb_pstrb[0];
      win_ctrl_reg <= wdata[`GSL_WCTRL_W-1:0];
    end
  end

  // ERROR STATUS
  reg [`GSL_ERRC_W-1:0] cor_status_reg;
  reg [`GSL_ERRC_W-1:0] cor_mask_reg;
  reg [`GSL_ERRU_W-1:0] uncor_status_reg;
  reg [`GSL_ERRU_W-1:0] uncor_mask_reg;
  reg                   first_valid_reg;
  reg                   first_uncor_reg;
  reg [            4:0] first_bit_reg;
  reg                   err_cor_reg;
  reg                   err_uncor_reg;
  reg                   irq_reg;

  function [4:0] lowest_bit;
    input [7:0] bits;
    integer i;
    begin
      lowest_bit = 5'd0;
      for (i = 7; i >= 0; i = i - 1) begin
        if (bits[i]) begin
          lowest_bit = i[4:0];
        end
      end
    end
  endfunction

  wire [`GSL_ERRC_W-1:0] cor_clear = (wr && addr == A_ERR_COR) ?
      (wdata[`GSL_ERRC_W-1:0] & wmask[`GSL_ERRC_W-1:0]) : {`GSL_ERRC_W{1'b0}};
  wire [`GSL_ERRU_W-1:0] uncor_clear = (wr && addr == A_ERR_UNCOR) ?
      (wdata[`GSL_ERRU_W-1:0] & wmask[`GSL_ERRU_W-1:0]) : {`GSL_ERRU_W{1'b0}};
  wire [`GSL_ERRC_W-1:0] cor_next = (cor_status_reg & ~cor_clear) | ev_err_cor;
  wire [`GSL_ERRU_W-1:0] uncor_next = (uncor_status_reg & ~uncor_clear) | ev_err_uncor;
  wire any_event = |ev_err_cor || |ev_err_uncor;
  wire status_clear = ~|cor_status_reg && ~|uncor_status_reg;

  always @(posedge clk) begin
    if (rst) begin
      cor_status_reg <= {`GSL_ERRC_W{1'b0}};
      cor_mask_reg <= {`GSL_ERRC_W{1'b0}};
      uncor_status_reg <= {`GSL_ERRU_W{1'b0}};
      uncor_mask_reg <= {`GSL_ERRU_W{1'b0}};
      first_valid_reg <= 1'b0;
      first_uncor_reg <= 1'b0;
      first_bit_reg <= 5'd0;
      err_cor_reg <= 1'b0;
      err_uncor_reg <= 1'b0;
      irq_reg <= 1'b0;
    end else begin
      cor_status_reg   <= cor_next;
      uncor_status_reg <= uncor_next;
      if (wr && addr == A_ERR_COR_MASK) begin
        cor_mask_reg <= (cor_mask_reg & ~wmask[`GSL_ERRC_W-1:0]) |
            (wdata[`GSL_ERRC_W-1:0] & wmask[`GSL_ERRC_W-1:0]);
      end
      if (wr && addr == A_ERR_UNCOR_MASK) begin
        uncor_mask_reg <= (uncor_mask_reg & ~wmask[`GSL_ERRU_W-1:0]) |
            (wdata[`GSL_ERRU_W-1:0] & wmask[`GSL_ERRU_W-1:0]);
      end

      // first error after both status registers were clear
      if (status_clear && any_event) begin
        first_valid_reg <= 1'b1;
        first_uncor_reg <= |ev_err_uncor;
        first_bit_reg <= (|ev_err_uncor) ? lowest_bit(
            {3'd0, ev_err_uncor}
        ) : lowest_bit(
            {2'd0, ev_err_cor}
        );
      end else if (~|cor_next && ~|uncor_next) begin
        first_valid_reg <= 1'b0;
        first_uncor_reg <= 1'b0;
        first_bit_reg   <= 5'd0;
      end

      err_cor_reg <= |(ev_err_cor & ~cor_mask_reg);
      err_uncor_reg <= |(ev_err_uncor & ~uncor_mask_reg);
      irq_reg <= |(cor_next & ~cor_mask_reg) || |(uncor_next & ~uncor_mask_reg);
    end
  end

  // COUNTERS
  wire [COUNTERS-1:0] count_event = {
    ev_refused,
    ev_rsp_drop,
    ev_link_reset,
    ev_credit_stall,
    ev_mgt_unknown,
    ev_mgt_poison,
    ev_late_rsp,
    ev_timeout,
    ev_dup,
    ev_replay,
    ev_nak_tx,
    ev_crc_err,
    ev_flit_rx,
    ev_flit_tx
  };
  reg [31:0] counter_reg[0:COUNTERS-1];
  wire [7:0] counter_word = addr[9:2] - A_CNT_BASE[9:2];
  wire counter_hit = (addr >= A_CNT_BASE) && (addr < A_CNT_BASE + 4 * COUNTERS);

  genvar g;
  generate
    for (g = 0; g < COUNTERS; g = g + 1) begin : g_counter
      always @(posedge clk) begin
        if (rst) begin
          counter_reg[g] <= 32'd0;
        end else if (wr && counter_hit && (counter_word == g)) begin
          counter_reg[g] <= 32'd0;
        end else if (count_event[g]) begin
          counter_reg[g] <= counter_reg[g] + 32'd1;
        end
      end
    end
  endgenerate

  // COHERENT BUILD REGISTERS
  // Four registers and four counters, kept in gsl_coh. They exist only in the
  // coherent-attach build.
  wire coh_reg_hit = (COHERENT != 0) && (addr[11:4] == A_COH_BASE[11:4]);
  wire coh_cnt_hit = (COHERENT != 0) && (addr[11:4] == A_COH_CNT_BASE[11:4]);
  reg [4:0] coh_clear_reg;

  always @(posedge clk) begin
    if (rst) begin
      coh_clear_reg <= 5'd0;
    end else begin
      coh_clear_reg <= {
        {4{wr && coh_cnt_hit}} & (4'd1 << addr[3:2]), wr && coh_reg_hit && (addr[3:2] == 2'd2)
      };
    end
  end

  assign cs_coh_clear = coh_clear_reg;

  // READ DATA
  reg [31:0] rdata;
  reg        decode_ok;
  always @(*) begin
    rdata = 32'd0;
    decode_ok = 1'b1;
    case (addr)
      A_ID: rdata = ID_VALUE;
      A_BUILD: rdata = BUILD_VALUE;
      A_CTRL: rdata = {30'd0, ctrl_reg};
      A_AGENT: rdata = agent_reg;
      A_STATUS:
      rdata = {6'd0, cp_quar_count, 1'b0, tm_locked, cr_agent_id, mg_rstprep_rx, ls_state};
      A_CAP0_LO: rdata = mg_peer_cap0[31:0];
      A_CAP0_HI: rdata = mg_peer_cap0[63:32];
      A_CAP1_LO: rdata = mg_peer_cap1[31:0];
      A_CAP1_HI: rdata = mg_peer_cap1[63:32];
      A_TAG_TIMEOUT: rdata = tag_timeout_reg;
      A_QUAR_THRESH: rdata = {22'd0, quar_thresh_reg};
      A_REPLAY_TIMER: rdata = {16'd0, replay_timer_reg};
      A_RETRY_LIMIT: rdata = {28'd0, retry_limit_reg};
      A_NAK_TIMER: rdata = {16'd0, nak_timer_reg};
      A_ACK_CFG: rdata = {8'd0, ack_cfg_reg};
      A_RESP_LIFETIME: rdata = {16'd0, resp_lifetime_reg};
      A_RESET_QUAR: rdata = {16'd0, reset_quar_reg};
      A_TB_INCR_NS: rdata = {24'd0, tb_incr_ns_reg};
      A_TB_INCR_FRAC: rdata = tb_incr_frac_reg;
      A_TSYNC_CFG: rdata = {21'd0, tsync_reg};
      A_LINK_HOLD: rdata = {16'd0, link_hold_reg};
      A_ERR_COR: rdata = {{(32 - `GSL_ERRC_W) {1'b0}}, cor_status_reg};
      A_ERR_COR_MASK: rdata = {{(32 - `GSL_ERRC_W) {1'b0}}, cor_mask_reg};
      A_ERR_UNCOR: rdata = {{(32 - `GSL_ERRU_W) {1'b0}}, uncor_status_reg};
      A_ERR_UNCOR_MASK: rdata = {{(32 - `GSL_ERRU_W) {1'b0}}, uncor_mask_reg};
      A_FIRST_ERR: rdata = {first_valid_reg, 22'd0, first_uncor_reg, 3'd0, first_bit_reg};
      A_WIN_INDEX: rdata = {26'd0, win_index_reg};
      A_WIN_BASE_LO: rdata = {ex_win_base[23:0], 8'd0};
      A_WIN_BASE_HI: rdata = {10'd0, ex_win_base[45:24]};
      A_WIN_LIMIT_LO: rdata = {ex_win_limit[23:0], 8'd0};
      A_WIN_LIMIT_HI: rdata = {10'd0, ex_win_limit[45:24]};
      A_WIN_CTRL: rdata = {{(32 - `GSL_WCTRL_W) {1'b0}}, ex_win_ctrl};
      default: begin
        if (counter_hit) begin
          rdata = counter_reg[counter_word[3:0]];
        end else if (coh_reg_hit) begin
          rdata = co_regs[addr[3:2]*32+:32];
        end else if (coh_cnt_hit) begin
          rdata = co_counts[addr[3:2]*32+:32];
        end else begin
          decode_ok = 1'b0;
        end
      end
    endcase
  end

  reg [31:0] prdata_reg;
  reg        pslverr_reg;
  always @(posedge clk) begin
    if (rst) begin
      prdata_reg  <= 32'd0;
      pslverr_reg <= 1'b0;
    end else if (access && !wait_done_reg) begin
      prdata_reg  <= s_apb_pwrite ? 32'd0 : rdata;
      pslverr_reg <= !decode_ok || (s_apb_pwrite && (addr == A_WIN_CTRL) && !index_ok);
    end
  end

  // OUTPUTS
  assign s_apb_prdata = done ? prdata_reg : 32'd0;
  assign s_apb_pready = done;
  assign s_apb_pslverr = done && pslverr_reg;

  assign cfg_link_en = ctrl_reg[0];
  assign cfg_root = ctrl_reg[1];
  assign cfg_link_reset = link_reset_reg;
  assign cfg_rstprep = rstprep_reg;
  assign cfg_local_agent = agent_reg[9:0];
  assign cfg_peer_agent = agent_reg[25:16];
  assign cfg_tag_timeout = tag_timeout_reg;
  assign cfg_quar_thresh = quar_thresh_reg;
  assign cfg_replay_timer = replay_timer_reg;
  assign cfg_retry_limit = retry_limit_reg;
  assign cfg_nak_timer = nak_timer_reg;
  assign cfg_ack_n = ack_cfg_reg[7:0];
  assign cfg_ack_t = ack_cfg_reg[23:8];
  assign cfg_resp_lifetime = resp_lifetime_reg;
  assign cfg_reset_quar = reset_quar_reg;
  assign cfg_tb_incr_ns = tb_incr_ns_reg;
  assign cfg_tb_incr_frac = tb_incr_frac_reg;
  assign cfg_tsync = tsync_reg;
  assign cfg_link_hold = link_hold_reg;

  assign cs_win_we = win_we_reg;
  assign cs_win_idx = win_index_reg;
  assign cs_win_base = win_base_reg;
  assign cs_win_limit = win_limit_reg;
  assign cs_win_ctrl = win_ctrl_reg;

  assign irq = irq_reg;
  assign err_cor = err_cor_reg;
  assign err_uncor = err_uncor_reg;

  wire unused_csr = &{
    1'b0,
    s_apb_pprot,
    s_apb_paddr[1:0],
    counter_word[7:4],
    base_lo_w[7:0],
    base_hi_w[31:22],
    limit_lo_w[7:0],
    limit_hi_w[31:22],
    ctrl_w[31:2],
    quar_w[31:10],
    replay_w[31:16],
    retry_w[31:4],
    nak_w[31:16],
    ack_w[31:24],
    life_w[31:16],
    hold_w[31:16],
    incr_ns_w[31:8],
    tsync_w[31:11],
    link_hold_w[31:16],
    index_w[31:6]
  };

endmodule
