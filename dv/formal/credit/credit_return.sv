// Freed credits from gsl_credit to the credit unit on pcs_tx, with the transmitter as free inputs.
`include "gsl_defs.vh"
module credit_return #(
    parameter COHERENT = 0,
    parameter CADENCE  = 29  // cycles a count may wait for a credit unit header
) (
    input wire       clk,
    // RECEIVE FREES
    input wire [1:0] rx_free_req,
    input wire       rx_free_rsp,
    input wire       rx_free_dat,
    input wire       rx_free_mgt,
    input wire       rx_free_snp,
    // TRANSMITTER
    input wire       cu_fix,
    input wire       link_reset,
    // WATCHED FREE
    input wire       watch,
    input wire [2:0] watch_channel  // REQ when above SNP
);

  localparam CH = 5;
  localparam CNT_W = `GSL_CU_CNT_W;
  localparam [5:0] BOUND = 6'd32;  // freed entry to first beat of its credit unit
  localparam [CNT_W-1:0] HALF = 1 << (CNT_W - 1);
  localparam [5:0] RUN_LAST = CADENCE - 1;

  // RESET
  reg started = 1'b0;
  reg [2:0] channel_reg;

  wire rst = !started;
  wire link_rst = started && link_reset;

  always @(posedge clk) begin
    started <= 1'b1;
    if (rst) begin
      channel_reg <= (watch_channel > 3'd4) ? 3'd0 : watch_channel;
    end
  end

  // UNIT
  // Grants, credit units from the peer and takes do not reach the freed
  // counts, so they are held at zero.
  wire [`GSL_UNIT_W-1:0] cr_cu;

  gsl_credit #(
      .COHERENT (COHERENT),
      .ING_DEPTH(8),
      .MGT_DEPTH(4),
      .SNP_DEPTH(8)
  ) u_credit (
      .clk            (clk),
      .rst            (rst),
      .link_rst       (link_rst),
      .ls_state       (`GSL_LS_ACTIVE),
      .cfg_root       (1'b0),
      .cfg_local_agent({`GSL_AGENT_W{1'b0}}),
      .xr_grant_valid (1'b0),
      .xr_grant       (128'd0),
      .lr_cu_valid    (1'b0),
      .lr_cu          ({`GSL_UNIT_W{1'b0}}),
      .xt_take_req    (2'd0),
      .xt_take_rsp    (3'd0),
      .xt_take_dat    (2'd0),
      .xt_take_mgt    (1'b0),
      .xt_take_snp    (1'b0),
      .cr_req         (),
      .cr_rsp         (),
      .cr_dat         (),
      .cr_mgt         (),
      .cr_snp         (),
      .rx_free_req    (rx_free_req),
      .rx_free_rsp    (rx_free_rsp),
      .rx_free_dat    (rx_free_dat),
      .rx_free_mgt    (rx_free_mgt),
      .rx_free_snp    (rx_free_snp),
      .cr_cu          (cr_cu),
      .cr_grant_cred  (),
      .cr_grant_rx    (),
      .cr_agent_id    (),
      .cr_proto_err   ()
  );

  // A memory build frees no SNP entry.
  generate
    if (COHERENT == 0) begin : g_memory
      always @(*) begin
        assume (!rx_free_snp);
      end
    end
  endgenerate

  // TRANSMITTER
  // cu_fix is a header that takes cr_cu into its credit unit. Its first beat
  // is on pcs_tx three cycles later, unless a link reset drops it first.
  reg [`GSL_UNIT_W-1:0] fixed_reg;  // count in the last header fixed
  reg [5:0] run_reg;  // cycles cr_cu has differed from it without a header
  reg [2:0] pipe_valid_reg;
  reg [`GSL_UNIT_W-1:0] pipe_count_reg[0:2];

  wire owed = (cr_cu != fixed_reg);

  always @(posedge clk) begin
    if (rst || link_rst) begin
      fixed_reg      <= {`GSL_UNIT_W{1'b0}};
      run_reg        <= 6'd0;
      pipe_valid_reg <= 3'd0;
    end else begin
      if (cu_fix) begin
        fixed_reg <= cr_cu;
      end
      run_reg        <= (cu_fix || !owed) ? 6'd0 : run_reg + 1'b1;
      pipe_valid_reg <= {pipe_valid_reg[1:0], cu_fix};
    end
    pipe_count_reg[0] <= cr_cu;
    pipe_count_reg[1] <= pipe_count_reg[0];
    pipe_count_reg[2] <= pipe_count_reg[1];
  end

  wire tx_cu = pipe_valid_reg[2];
  wire [`GSL_UNIT_W-1:0] tx_unit0 = pipe_count_reg[2];

  // While the link is up, not retrying and owes the peer no init flit, a
  // count that differs from the last one sent gets a credit unit header within
  // CADENCE cycles. The last header may have just missed the count, every
  // eighth protocol flit carries a credit unit and idle flits fill every free
  // slot, so at most seven protocol flits three cycles apart and one gap
  // stretched by the empty slot come between, 26 cycles in all (Credit unit,
  // Replay, Slot calendar and latencies). The default is 29, the most for
  // which the return bound holds.
  always @(*) begin
    if (started && owed && (run_reg == RUN_LAST)) begin
      assume (cu_fix);
    end
  end

  // WATCHED FREE
  // One free event on one channel, picked by a free input, is followed until
  // a credit unit on pcs_tx counts it. Its target is the count that includes
  // it, and a count at or past the target covers it.
  wire [CH*2-1:0] free = {
    1'b0, rx_free_snp, 1'b0, rx_free_mgt, 1'b0, rx_free_dat, 1'b0, rx_free_rsp, rx_free_req
  };

  reg [1:0] watch_freed;
  reg [CNT_W-1:0] watch_count;
  reg [CNT_W-1:0] wire_watch;
  reg [CNT_W-1:0] fixed_watch;

  always @(*) begin
    case (channel_reg)
      3'd1: begin
        watch_freed = free[3:2];
        watch_count = cr_cu[`GSL_CU_RSP];
        wire_watch  = tx_unit0[`GSL_CU_RSP];
        fixed_watch = fixed_reg[`GSL_CU_RSP];
      end
      3'd2: begin
        watch_freed = free[5:4];
        watch_count = cr_cu[`GSL_CU_DAT];
        wire_watch  = tx_unit0[`GSL_CU_DAT];
        fixed_watch = fixed_reg[`GSL_CU_DAT];
      end
      3'd3: begin
        watch_freed = free[7:6];
        watch_count = cr_cu[`GSL_CU_MGT];
        wire_watch  = tx_unit0[`GSL_CU_MGT];
        fixed_watch = fixed_reg[`GSL_CU_MGT];
      end
      3'd4: begin
        watch_freed = free[9:8];
        watch_count = cr_cu[`GSL_CU_SNP];
        wire_watch  = tx_unit0[`GSL_CU_SNP];
        fixed_watch = fixed_reg[`GSL_CU_SNP];
      end
      default: begin
        watch_freed = free[1:0];
        watch_count = cr_cu[`GSL_CU_REQ];
        wire_watch  = tx_unit0[`GSL_CU_REQ];
        fixed_watch = fixed_reg[`GSL_CU_REQ];
      end
    endcase
  end

  reg armed_reg;
  reg covered_reg;
  reg [5:0] age_reg;  // cycles since the watched free, saturating
  reg [CNT_W-1:0] target_reg;

  wire watch_take = watch && !armed_reg && (watch_freed != 2'd0) && !link_rst;
  wire covered_now = tx_cu && ((wire_watch - target_reg) < HALF);

  always @(posedge clk) begin
    if (rst || link_rst) begin
      armed_reg   <= 1'b0;
      covered_reg <= 1'b0;
      age_reg     <= 6'd0;
    end else begin
      if (watch_take) begin
        armed_reg  <= 1'b1;
        age_reg    <= 6'd1;
        target_reg <= watch_count + {{CNT_W - 2{1'b0}}, watch_freed};
      end else if (armed_reg && (age_reg != 6'h3F)) begin
        age_reg <= age_reg + 1'b1;
      end
      if (armed_reg && covered_now) begin
        covered_reg <= 1'b1;
      end
    end
  end

  // RETURN BOUND
  always @(*) begin
    if (started && armed_reg && !covered_reg) begin
      assert (covered_now || (age_reg < BOUND));
    end
  end

  // EXACTLY ONCE
  // freed_reg counts the frees since the last link reset, and wire_reg holds
  // the counts of the last credit unit on pcs_tx. Counts on the wire only move
  // forward, by no more than was freed, so the receiver adds every freed
  // credit once.
  genvar c;
  generate
    for (c = 0; c < CH; c = c + 1) begin : g_chan
      reg  [CNT_W-1:0] freed_reg;
      reg  [CNT_W-1:0] wire_reg;
      wire [CNT_W-1:0] unit_count = cr_cu[CNT_W*c+:CNT_W];
      wire [CNT_W-1:0] fixed_count = fixed_reg[CNT_W*c+:CNT_W];
      wire [CNT_W-1:0] tx_count = tx_unit0[CNT_W*c+:CNT_W];
      wire [CNT_W-1:0] owed_count = freed_reg - wire_reg;
      wire [CNT_W-1:0] step = tx_count - wire_reg;

      always @(posedge clk) begin
        if (rst || link_rst) begin
          freed_reg <= {CNT_W{1'b0}};
          wire_reg  <= {CNT_W{1'b0}};
        end else begin
          freed_reg <= freed_reg + {{CNT_W - 2{1'b0}}, free[2*c+:2]};
          if (tx_cu) begin
            wire_reg <= tx_count;
          end
        end
      end

      wire [CNT_W-1:0] fixed_lag = freed_reg - fixed_count;

      always @(*) begin
        if (started) begin
          assert (unit_count == freed_reg);
          assert (owed_count < 12'd256);
          if (tx_cu) begin
            assert (step <= owed_count);
          end

          // induction helpers
          assert (fixed_lag <= {4'd0, run_reg, 2'd0} + 12'd3);
          if (pipe_valid_reg == 3'd0) assert (wire_reg == fixed_count);
        end
      end
    end
  endgenerate

  // INDUCTION HELPERS
  // Before its header the watched count waits in cr_cu, and the header that
  // takes it is fixed within CADENCE cycles and moves down the pipeline.
  localparam [5:0] FIX_AGE_MAX = CADENCE + 1;

  wire fixed_covers = (fixed_watch - target_reg) < HALF;
  reg [2:0] pipe_covers;

  always @(*) begin
    pipe_covers[0] = pipe_valid_reg[0] && ((pipe_count_reg[0][CNT_W*channel_reg+:CNT_W] -
                                            target_reg) < HALF);
    pipe_covers[1] = pipe_valid_reg[1] && ((pipe_count_reg[1][CNT_W*channel_reg+:CNT_W] -
                                            target_reg) < HALF);
    pipe_covers[2] = pipe_valid_reg[2] && ((pipe_count_reg[2][CNT_W*channel_reg+:CNT_W] -
                                            target_reg) < HALF);
  end

  always @(*) begin
    if (started) begin
      assert (run_reg < CADENCE);
      assert (channel_reg <= 3'd4);
      if (armed_reg && !covered_reg) begin
        assert ((watch_count - target_reg) < HALF);
        if (!fixed_covers) begin
          assert ({1'b0, run_reg} + 7'd1 >= {1'b0, age_reg});
          assert (pipe_covers == 3'd0);
        end else begin
          assert (pipe_covers != 3'd0);
        end
        if (pipe_covers[2]) begin
          assert (age_reg <= FIX_AGE_MAX + 6'd2);
        end else if (pipe_covers[1]) begin
          assert (age_reg <= FIX_AGE_MAX + 6'd1);
        end else if (pipe_covers[0]) begin
          assert (age_reg <= FIX_AGE_MAX);
        end
      end
    end
  end

endmodule
