// Completer write lane: DAT row reads, AW issue, W beats and row frees in arrival order.
`include "gsl_defs.vh"
module gsl_rx_exec_wr #(
    parameter SLOTS  = 64,
    parameter SW     = 6,
    parameter TOKENS = 8,
    parameter ROWS   = 3
) (
    input  wire                       clk,
    input  wire                       rst,
    // REQUESTS FROM THE LOOKUP
    input  wire                       push,
    input  wire                       push_accept,
    input  wire                       push_skew,
    input  wire [                7:0] push_row,
    input  wire [             SW-1:0] push_slot,
    input  wire                       push_be,
    input  wire [    `GSL_WIN_AW-1:0] push_addr,
    input  wire                       push_coh,
    input  wire [   `GSL_AGENT_W-1:0] push_src,
    input  wire [          SLOTS-1:0] dead,
    input  wire                       hold,           // atomic hazard or atomic write
    // DAT INGRESS
    output wire                       ex_dat_req,
    output wire [                7:0] ex_dat_row,
    input  wire                       xr_dat_valid,
    input  wire [     `GSL_ROW_W-1:0] xr_dat_data,
    input  wire [`GSL_ROW_STRB_W-1:0] xr_dat_strb,
    output wire                       ex_dat_free,
    // AXI MASTER, WRITE ADDRESS
    output wire [     `GSL_MID_W-1:0] m_axi_awid,
    output wire [    `GSL_ADDR_W-1:0] m_axi_awaddr,
    output wire [                7:0] m_axi_awlen,
    output wire [                2:0] m_axi_awsize,
    output wire [                1:0] m_axi_awburst,
    output wire                       m_axi_awlock,
    output wire [                3:0] m_axi_awcache,
    output wire [                2:0] m_axi_awprot,
    output wire                       m_axi_awuser,
    output wire                       m_axi_awvalid,
    input  wire                       m_axi_awready,
    // AXI MASTER, WRITE DATA
    output wire [    `GSL_DATA_W-1:0] m_axi_wdata,
    output wire [    `GSL_STRB_W-1:0] m_axi_wstrb,
    output wire                       m_axi_wlast,
    output wire                       m_axi_wvalid,
    input  wire                       m_axi_wready,
    // EVENTS
    output wire                       skip_valid,
    output wire [             SW-1:0] skip_slot,
    output wire [                1:0] skip_status,
    output wire                       issue_valid,
    output wire [             SW-1:0] issue_slot,
    output wire [   `GSL_AGENT_W-1:0] issue_src
);

  localparam TW = $clog2(TOKENS);
  localparam RW = (ROWS > 1) ? $clog2(ROWS) : 1;
  localparam PEND = 4;
  localparam AW_NONE = 2'd0;
  localparam AW_ISSUED = 2'd1;
  localparam AW_SKIPPED = 2'd2;

  // TOKENS
  // Every write and atomic popped from REQ ingress holds one token until its
  // DAT row is freed. Four pointers walk the tokens in order.
  reg tok_accept_reg[0:TOKENS-1];
  reg [7:0] tok_row_reg[0:TOKENS-1];
  reg [SW-1:0] tok_slot_reg[0:TOKENS-1];
  reg tok_be_reg[0:TOKENS-1];
  reg [`GSL_WIN_AW-1:0] tok_addr_reg[0:TOKENS-1];
  reg tok_coh_reg[0:TOKENS-1];
  reg [`GSL_AGENT_W-1:0] tok_src_reg[0:TOKENS-1];
  reg [TOKENS-1:0] tok_data_reg;
  reg [TOKENS-1:0] tok_zero_reg;
  reg [1:0] tok_aw_reg[0:TOKENS-1];

  reg [TW:0] tail_reg;
  reg [TW:0] dat_ptr_reg;
  reg [TW:0] aw_ptr_reg;
  reg [TW:0] w_ptr_reg;
  reg [TW:0] head_reg;

  wire [TW-1:0] tail_tok = tail_reg[TW-1:0];
  wire [TW-1:0] dat_tok = dat_ptr_reg[TW-1:0];
  wire [TW-1:0] aw_tok = aw_ptr_reg[TW-1:0];
  wire [TW-1:0] w_tok = w_ptr_reg[TW-1:0];

  // ROW BUFFER
  localparam BW = `GSL_DATA_W + `GSL_STRB_W;

  reg [RW-1:0] fill_ptr_reg;
  reg [RW-1:0] send_ptr_reg;
  reg [RW:0] rows_used_reg;

  // DAT READS IN FLIGHT
  reg [TW-1:0] pend_tok_reg[0:PEND-1];
  reg [1:0] pend_wr_reg;
  reg [1:0] pend_rd_reg;

  // ISSUE TIME
  // A write may issue seven cycles after its pop at the earliest. The lookup
  // result enters this line four or five cycles after the pop.
  reg ripe4_reg;
  reg ripe5_reg;
  reg ripe6_reg;
  reg [TW:0] ripe_reg;

  // AW REGISTER
  reg aw_valid_reg;
  reg [`GSL_WIN_AW-1:0] aw_addr_reg;
  reg [`GSL_AGENT_W-1:0] aw_src_reg;
  reg aw_coh_reg;

  reg w_beat_reg;

  // DAT STAGE
  wire dat_has = (dat_ptr_reg != tail_reg);
  wire dat_accept = tok_accept_reg[dat_tok];
  wire dat_room = (rows_used_reg < ROWS);
  // DAT reads are two cycles apart: the DAT ingress port needs the cycle
  // between them to write a completed row.
  reg dat_gap_reg;
  wire dat_read = dat_has && dat_accept && dat_room && !dat_gap_reg;
  wire dat_step = dat_has && (!dat_accept || (dat_room && !dat_gap_reg));

  always @(posedge clk) begin
    if (rst) begin
      dat_gap_reg <= 1'b0;
    end else begin
      dat_gap_reg <= dat_read;
    end
  end

  assign ex_dat_req = dat_read && !rst;
  assign ex_dat_row = tok_row_reg[dat_tok];

  wire [TW-1:0] fill_tok = pend_tok_reg[pend_rd_reg];

  // AW STAGE
  wire aw_has = (aw_ptr_reg != tail_reg);
  wire aw_accept = tok_accept_reg[aw_tok];
  wire aw_ready = tok_data_reg[aw_tok] && (ripe_reg != {(TW + 1) {1'b0}});
  wire aw_dead = dead[tok_slot_reg[aw_tok]];
  wire aw_zero = tok_zero_reg[aw_tok];
  wire aw_open = !aw_valid_reg || m_axi_awready;
  wire aw_skip = aw_has && aw_accept && aw_ready && !hold && (aw_dead || aw_zero);
  wire aw_issue = aw_has && aw_accept && aw_ready && !hold && !aw_dead && !aw_zero && aw_open;
  wire aw_step = (aw_has && !aw_accept) || aw_skip || aw_issue;

  // W STAGE
  wire w_has = (w_ptr_reg != tail_reg);
  wire w_accept = tok_accept_reg[w_tok];
  wire [1:0] w_state = tok_aw_reg[w_tok];
  wire w_valid = w_has && w_accept && (w_state == AW_ISSUED);
  wire w_fire = w_valid && m_axi_wready;
  wire w_release = (w_fire && w_beat_reg) || (w_has && w_accept && (w_state == AW_SKIPPED));
  wire w_step = (w_has && !w_accept) || w_release;
  wire [RW-1:0] send_ptr_next = !w_release ? send_ptr_reg :
      (send_ptr_reg == ROWS[RW-1:0] - 1'b1) ? {RW{1'b0}} : send_ptr_reg + 1'b1;

  // FREE STAGE
  // A row is freed once every stage pointer has passed its token.
  wire head_has = (head_reg != tail_reg);
  wire          free_go = head_has && (dat_ptr_reg != head_reg) && (aw_ptr_reg != head_reg) && (w_ptr_reg != head_reg);

  assign ex_dat_free = free_go && !rst;

  // POINTERS AND COUNTS
  always @(posedge clk) begin
    if (rst) begin
      tail_reg      <= {(TW + 1) {1'b0}};
      dat_ptr_reg   <= {(TW + 1) {1'b0}};
      aw_ptr_reg    <= {(TW + 1) {1'b0}};
      w_ptr_reg     <= {(TW + 1) {1'b0}};
      head_reg      <= {(TW + 1) {1'b0}};
      pend_wr_reg   <= 2'd0;
      pend_rd_reg   <= 2'd0;
      fill_ptr_reg  <= {RW{1'b0}};
      send_ptr_reg  <= {RW{1'b0}};
      rows_used_reg <= {(RW + 1) {1'b0}};
      w_beat_reg    <= 1'b0;
    end else begin
      tail_reg    <= tail_reg + {{TW{1'b0}}, push};
      dat_ptr_reg <= dat_ptr_reg + {{TW{1'b0}}, dat_step};
      aw_ptr_reg  <= aw_ptr_reg + {{TW{1'b0}}, aw_step};
      w_ptr_reg   <= w_ptr_reg + {{TW{1'b0}}, w_step};
      head_reg    <= head_reg + {{TW{1'b0}}, free_go};
      pend_wr_reg <= pend_wr_reg + {1'b0, dat_read};
      pend_rd_reg <= pend_rd_reg + {1'b0, xr_dat_valid};
      if (xr_dat_valid) begin
        fill_ptr_reg <= (fill_ptr_reg == ROWS[RW-1:0] - 1'b1) ? {RW{1'b0}} : fill_ptr_reg + 1'b1;
      end
      send_ptr_reg  <= send_ptr_next;
      rows_used_reg <= rows_used_reg + {{RW{1'b0}}, dat_read} - {{RW{1'b0}}, w_release};
      if (w_fire) begin
        w_beat_reg <= !w_beat_reg;
      end
    end
  end

  // TOKEN FIELDS
  always @(posedge clk) begin
    if (push) begin
      tok_accept_reg[tail_tok] <= push_accept;
      tok_row_reg[tail_tok]    <= push_row;
      tok_slot_reg[tail_tok]   <= push_slot;
      tok_be_reg[tail_tok]     <= push_be;
      tok_addr_reg[tail_tok]   <= push_addr;
      tok_coh_reg[tail_tok]    <= push_coh;
      tok_src_reg[tail_tok]    <= push_src;
    end
    if (dat_read) begin
      pend_tok_reg[pend_wr_reg] <= dat_tok;
    end
  end

  // TOKEN STATE
  integer tok;

  always @(posedge clk) begin
    if (rst) begin
      tok_data_reg <= {TOKENS{1'b0}};
      tok_zero_reg <= {TOKENS{1'b0}};
      for (tok = 0; tok < TOKENS; tok = tok + 1) begin
        tok_aw_reg[tok] <= AW_NONE;
      end
    end else begin
      if (push) begin
        tok_data_reg[tail_tok] <= 1'b0;
        tok_zero_reg[tail_tok] <= 1'b0;
        tok_aw_reg[tail_tok]   <= AW_NONE;
      end
      if (xr_dat_valid) begin
        tok_data_reg[fill_tok] <= 1'b1;
        tok_zero_reg[fill_tok] <= tok_be_reg[fill_tok] && !(|xr_dat_strb);
      end
      if (aw_issue) begin
        tok_aw_reg[aw_tok] <= AW_ISSUED;
      end else if (aw_skip) begin
        tok_aw_reg[aw_tok] <= AW_SKIPPED;
      end
    end
  end

  // ROW BUFFER FILL
  // Rows without byte enables carry no strobes worth keeping, so all 256 are set.
  wire [`GSL_ROW_STRB_W-1:0] fill_strb = tok_be_reg[fill_tok] ? xr_dat_strb :
      {`GSL_ROW_STRB_W{1'b1}};

  // The array is read every cycle at the row the send pointer holds next, so
  // the W stage sees its row with no added latency. A row is sent two cycles
  // after its fill at the earliest, which covers the read delay.
  wire [2*BW-1:0] row_wdata = {
    fill_strb[`GSL_ROW_STRB_W-1:`GSL_STRB_W],
    xr_dat_data[`GSL_ROW_W-1:`GSL_DATA_W],
    fill_strb[`GSL_STRB_W-1:0],
    xr_dat_data[`GSL_DATA_W-1:0]
  };
  wire [2*BW-1:0] send_row;

  gsl_ram_1r1w #(
      .WIDTH(2 * BW),
      .DEPTH(ROWS)
  ) u_row (
      .clk  (clk),
      .we   (xr_dat_valid),
      .waddr(fill_ptr_reg),
      .wdata(row_wdata),
      .re   (1'b1),
      .raddr(send_ptr_next),
      .rdata(send_row)
  );

  // ISSUE TIME
  always @(posedge clk) begin
    if (rst) begin
      ripe4_reg <= 1'b0;
      ripe5_reg <= 1'b0;
      ripe6_reg <= 1'b0;
      ripe_reg  <= {(TW + 1) {1'b0}};
    end else begin
      ripe4_reg <= push && push_accept && !push_skew;
      ripe5_reg <= ripe4_reg || (push && push_accept && push_skew);
      ripe6_reg <= ripe5_reg;
      ripe_reg  <= ripe_reg + {{TW{1'b0}}, ripe6_reg} - {{TW{1'b0}}, aw_skip || aw_issue};
    end
  end

  // AW REGISTER
  always @(posedge clk) begin
    if (rst) begin
      aw_valid_reg <= 1'b0;
    end else if (aw_issue) begin
      aw_valid_reg <= 1'b1;
    end else if (m_axi_awready) begin
      aw_valid_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (aw_issue) begin
      aw_addr_reg <= tok_addr_reg[aw_tok];
      aw_src_reg  <= tok_src_reg[aw_tok];
      aw_coh_reg  <= tok_coh_reg[aw_tok];
    end
  end

  assign m_axi_awid    = {1'b0, aw_src_reg};
  assign m_axi_awaddr  = {10'd0, aw_addr_reg, 8'd0};
  assign m_axi_awlen   = 8'd1;
  assign m_axi_awsize  = 3'd7;
  assign m_axi_awburst = 2'b01;
  assign m_axi_awlock  = 1'b0;
  assign m_axi_awcache = 4'b0011;
  assign m_axi_awprot  = 3'b000;
  assign m_axi_awuser  = aw_coh_reg;
  assign m_axi_awvalid = aw_valid_reg && !rst;

  // W BEATS
  wire [BW-1:0] send_beat = w_beat_reg ? send_row[2*BW-1:BW] : send_row[BW-1:0];

  assign m_axi_wdata = send_beat[`GSL_DATA_W-1:0];
  assign m_axi_wstrb = send_beat[BW-1:`GSL_DATA_W];
  assign m_axi_wlast = w_beat_reg;
  assign m_axi_wvalid = w_valid && !rst;

  // EVENTS
  assign skip_valid = aw_skip;
  assign skip_slot = tok_slot_reg[aw_tok];
  assign skip_status = aw_dead ? `GSL_ST_SLVERR : `GSL_ST_OKAY;
  assign issue_valid = aw_issue;
  assign issue_slot = tok_slot_reg[aw_tok];
  assign issue_src = tok_src_reg[aw_tok];

endmodule
