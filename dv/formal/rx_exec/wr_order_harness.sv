// Formal harness of the completer write lane with a watched pair and a watched refused write.
`include "gsl_defs.vh"
module wr_order_harness #(
    parameter SLOTS  = 4,
    parameter SW     = 2,
    parameter TOKENS = 4,
    parameter ROWS   = 3
) (
    input wire             clk,
    input wire             rst,
    input wire             push,
    input wire             push_accept,
    input wire             push_skew,
    input wire [      2:0] push_mark,    // bit 0 first watched, bit 1 second, bit 2 refused
    input wire [   SW-1:0] push_slot,
    input wire             push_be,
    input wire [SLOTS-1:0] dead,
    input wire             hold,
    input wire             dat_valid,
    input wire             dat_strb_any,
    input wire             awready,
    input wire             wready
);

  wire                       dat_req;
  wire [                7:0] dat_row;
  wire                       dat_free;
  wire [     `GSL_MID_W-1:0] awid;
  wire [    `GSL_ADDR_W-1:0] awaddr;
  wire [                7:0] awlen;
  wire [                2:0] awsize;
  wire [                1:0] awburst;
  wire                       awlock;
  wire [                3:0] awcache;
  wire [                2:0] awprot;
  wire                       awuser;
  wire                       awvalid;
  wire [    `GSL_DATA_W-1:0] wdata;
  wire [    `GSL_STRB_W-1:0] wstrb;
  wire                       wlast;
  wire                       wvalid;
  wire                       skip_valid;
  wire [             SW-1:0] skip_slot;
  wire [                1:0] skip_status;
  wire                       issue_valid;
  wire [             SW-1:0] issue_slot;
  wire [   `GSL_AGENT_W-1:0] issue_src;

  // The watch marks ride in the low row bits. Only strobe bit 0 is free, as
  // the lane looks at nothing but whether any strobe is set.
  gsl_rx_exec_wr #(
      .SLOTS (SLOTS),
      .SW    (SW),
      .TOKENS(TOKENS),
      .ROWS  (ROWS)
  ) dut (
      .clk          (clk),
      .rst          (rst),
      .push         (push),
      .push_accept  (push_accept),
      .push_skew    (push_skew),
      .push_row     (8'd0),
      .push_slot    (push_slot),
      .push_be      (push_be),
      .push_addr    ({{(`GSL_WIN_AW - 3) {1'b0}}, push_mark}),
      .push_coh     (1'b0),
      .push_src     ({`GSL_AGENT_W{1'b0}}),
      .dead         (dead),
      .hold         (hold),
      .ex_dat_req   (dat_req),
      .ex_dat_row   (dat_row),
      .xr_dat_valid (dat_valid),
      .xr_dat_data  ({`GSL_ROW_W{1'b0}}),
      .xr_dat_strb  ({{(`GSL_ROW_STRB_W - 1) {1'b0}}, dat_strb_any}),
      .ex_dat_free  (dat_free),
      .m_axi_awid   (awid),
      .m_axi_awaddr (awaddr),
      .m_axi_awlen  (awlen),
      .m_axi_awsize (awsize),
      .m_axi_awburst(awburst),
      .m_axi_awlock (awlock),
      .m_axi_awcache(awcache),
      .m_axi_awprot (awprot),
      .m_axi_awuser (awuser),
      .m_axi_awvalid(awvalid),
      .m_axi_awready(awready),
      .m_axi_wdata  (wdata),
      .m_axi_wstrb  (wstrb),
      .m_axi_wlast  (wlast),
      .m_axi_wvalid (wvalid),
      .m_axi_wready (wready),
      .skip_valid   (skip_valid),
      .skip_slot    (skip_slot),
      .skip_status  (skip_status),
      .issue_valid  (issue_valid),
      .issue_slot   (issue_slot),
      .issue_src    (issue_src)
  );

  // RESET IN THE FIRST CYCLE
  reg started = 1'b0;

  always @(posedge clk) begin
    started <= 1'b1;
  end

  always @(*) begin
    if (!started) begin
      assume (rst);
    end
  end

  // TOKENS AND DAT INGRESS
  // The lookup pushes at most TOKENS writes whose rows are not yet freed, and
  // DAT ingress answers each row read once, in order.
  reg [3:0] tokens_reg;
  reg [3:0] dat_owed_reg;

  always @(posedge clk) begin
    if (rst) begin
      tokens_reg   <= 4'd0;
      dat_owed_reg <= 4'd0;
    end else begin
      tokens_reg   <= tokens_reg + {3'd0, push} - {3'd0, dat_free};
      dat_owed_reg <= dat_owed_reg + {3'd0, dat_req} - {3'd0, dat_valid};
    end
  end

  always @(*) begin
    if (started && !rst) begin
      assume (!push || tokens_reg < TOKENS);
      assume (!dat_valid || dat_owed_reg != 4'd0);
    end
  end

  // WATCHED WRITES
  // First the write marked 0 is pushed, then the one marked 1, each once and
  // accepted. The refused write marked 2 is pushed once. A watched write leaves
  // the AW stage at the first issue or skip at its place in the token ring,
  // and an issued one reaches m_axi with its mark on AWADDR.
  localparam TW = $clog2(TOKENS);
  localparam W_NONE = 2'd0;
  localparam W_HELD = 2'd1;
  localparam W_ISSUED = 2'd2;
  localparam W_DONE = 2'd3;

  reg [1:0] first_reg;
  reg [1:0] second_reg;
  reg       refused_reg;
  reg [TW:0] first_tok_reg;
  reg [TW:0] second_tok_reg;

  wire aw_fire = awvalid && awready;
  wire aw_leave = issue_valid || skip_valid;

  always @(*) begin
    if (started && !rst) begin
      assume (!push || $countones(push_mark) <= 1);
      assume (!(push && push_mark[0]) || (push_accept && first_reg == W_NONE));
      assume (!(push && push_mark[1]) || (push_accept && first_reg != W_NONE &&
          second_reg == W_NONE));
      assume (!(push && push_mark[2]) || (!push_accept && !refused_reg));
    end
  end

  function automatic [1:0] watched_next;
    input [1:0] state;
    input [TW:0] place;
    input mark_on_aw;
    begin
      watched_next = state;
      if (state == W_HELD && aw_leave && dut.aw_ptr_reg == place) begin
        watched_next = skip_valid ? W_DONE : W_ISSUED;
      end
      if (state == W_ISSUED && aw_fire && mark_on_aw) begin
        watched_next = W_DONE;
      end
    end
  endfunction

  always @(posedge clk) begin
    if (rst) begin
      first_reg   <= W_NONE;
      second_reg  <= W_NONE;
      refused_reg <= 1'b0;
    end else begin
      if (push && push_mark[0]) begin
        first_reg     <= W_HELD;
        first_tok_reg <= dut.tail_reg;
      end else begin
        first_reg <= watched_next(first_reg, first_tok_reg, awaddr[8]);
      end
      if (push && push_mark[1]) begin
        second_reg     <= W_HELD;
        second_tok_reg <= dut.tail_reg;
      end else begin
        second_reg <= watched_next(second_reg, second_tok_reg, awaddr[9]);
      end
      if (push && push_mark[2]) begin
        refused_reg <= 1'b1;
      end
    end
  end

  // PROPERTIES
  always @(posedge clk) begin
    if (started && !rst) begin
      // the later write reaches m_axi only after the earlier one has or was skipped
      if (aw_fire && awaddr[9]) begin
        a_arrival_order : assert (first_reg == W_DONE);
      end
      // the AW on m_axi is the write the lane issued last
      if (aw_fire && awaddr[8]) begin
        a_first_own_aw : assert (first_reg == W_ISSUED);
      end
      // a refused write never reaches m_axi
      a_refused_not_issued : assert (!(awvalid && awaddr[10]));
    end
  end

  // INDUCTION INVARIANTS
  // The stage pointers keep their order within the live tokens, a token ahead
  // of a stage carries none of that stage's state, and each watch mark sits
  // where the watch state says. These close the induction at any TOKENS.
  localparam PW = TW + 1;
  localparam [PW:0] TOKEN_COUNT = TOKENS;
  localparam [1:0] AW_NONE = 2'd0;

  wire [PW-1:0] live_count = dut.tail_reg - dut.head_reg;
  wire [PW-1:0] dat_offset = dut.dat_ptr_reg - dut.head_reg;
  wire [PW-1:0] aw_offset = dut.aw_ptr_reg - dut.head_reg;
  wire [PW-1:0] w_offset = dut.w_ptr_reg - dut.head_reg;
  wire [PW-1:0] first_offset = first_tok_reg - dut.head_reg;
  wire [PW-1:0] second_offset = second_tok_reg - dut.head_reg;
  wire [TW-1:0] head_tok = dut.head_reg[TW-1:0];
  wire [1:0] pend_count = dut.pend_wr_reg - dut.pend_rd_reg;
  wire issued_first = dut.aw_valid_reg && dut.aw_addr_reg[0];
  wire issued_second = dut.aw_valid_reg && dut.aw_addr_reg[1];

  // accepted tokens between the W and DAT stages each hold a row
  reg [PW:0] rows_held;
  reg [PW-1:0] scan_offset;
  integer scan;

  always @(*) begin
    rows_held = {(PW + 1) {1'b0}};
    for (scan = 0; scan < TOKENS; scan = scan + 1) begin
      scan_offset = {1'b0, scan[TW-1:0] - head_tok};
      if ((scan_offset >= w_offset) && (scan_offset < dat_offset) && dut.tok_accept_reg[scan]) begin
        rows_held = rows_held + 1'b1;
      end
    end
  end

  always @(*) begin
    if (started && !rst) begin
      assert ({1'b0, live_count} <= TOKEN_COUNT);
      assert ({1'b0, tokens_reg} == {{(5 - PW) {1'b0}}, live_count});
      assert (w_offset <= aw_offset);
      assert (aw_offset <= dat_offset);
      assert (dat_offset <= live_count);
      assert (dut.rows_used_reg <= ROWS);
      assert (dut.rows_used_reg == rows_held);
      assert (dat_owed_reg == {2'd0, pend_count});
      assert (dat_owed_reg <= dut.rows_used_reg);
      assert (!(dut.aw_valid_reg && dut.aw_addr_reg[2]));

      // watch states
      assert ((first_reg == W_ISSUED) == issued_first);
      assert ((second_reg == W_ISSUED) == issued_second);
      if (first_reg == W_HELD) begin
        assert ((first_offset >= aw_offset) && (first_offset < live_count));
        assert (dut.tok_accept_reg[first_tok_reg[TW-1:0]]);
        assert (dut.tok_addr_reg[first_tok_reg[TW-1:0]][0]);
      end
      if (second_reg == W_HELD) begin
        assert ((second_offset >= aw_offset) && (second_offset < live_count));
        assert (dut.tok_accept_reg[second_tok_reg[TW-1:0]]);
        assert (dut.tok_addr_reg[second_tok_reg[TW-1:0]][1]);
      end
      if (second_reg != W_NONE) assert (first_reg != W_NONE);
      if ((second_reg == W_HELD) && (first_reg == W_HELD)) assert (first_offset < second_offset);
      if (second_reg == W_ISSUED) assert (first_reg == W_DONE);
      if (second_reg == W_DONE) assert (first_reg != W_HELD);
    end
  end

  genvar k;
  generate
    for (k = 0; k < TOKENS; k = k + 1) begin : g_token
      wire [TW-1:0] token = k;
      wire [PW-1:0] offset = {1'b0, token - head_tok};
      wire live = offset < live_count;
      wire ahead_of_aw = live && (offset >= aw_offset);
      wire [1:0] pend_slot = dut.pend_rd_reg + k[1:0];
      wire [PW-1:0] pend_offset = {1'b0, dut.pend_tok_reg[pend_slot] - head_tok};
      wire [PW-1:0] pend_next_offset = {1'b0, dut.pend_tok_reg[pend_slot+2'd1] - head_tok};

      always @(*) begin
        if (started && !rst) begin
          if (live && (offset >= dat_offset)) assert (!dut.tok_data_reg[k]);
          if (ahead_of_aw) assert (dut.tok_aw_reg[k] == AW_NONE);
          if (live && dut.tok_addr_reg[k][2]) assert (!dut.tok_accept_reg[k]);
          if (ahead_of_aw && dut.tok_addr_reg[k][0]) begin
            assert ((first_reg == W_HELD) && (first_tok_reg[TW-1:0] == token));
          end
          if (ahead_of_aw && dut.tok_addr_reg[k][1]) begin
            assert ((second_reg == W_HELD) && (second_tok_reg[TW-1:0] == token));
          end
          // reads in flight, oldest first, are for accepted tokens without
          // data between the AW and DAT stages
          if ((k < 4) && (k < pend_count)) begin
            assert (pend_offset >= aw_offset);
            assert (pend_offset < dat_offset);
            assert (dut.tok_accept_reg[dut.pend_tok_reg[pend_slot]]);
            assert (!dut.tok_data_reg[dut.pend_tok_reg[pend_slot]]);
            if (k + 1 < pend_count) assert (pend_offset < pend_next_offset);
          end
        end
      end
    end
  endgenerate

endmodule
