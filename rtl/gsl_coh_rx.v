// Coherence receive side: GO counts, snoop release and the output stages of the port.
`include "gsl_defs.vh"
module gsl_coh_rx #(
    parameter SNP_DEPTH = 64
) (
    input  wire                 clk,
    input  wire                 rst,
    input  wire                 link_rst,
    // SNP INGRESS
    input  wire                 xr_snp_valid,
    input  wire [`GSL_CM_W-1:0] xr_snp,
    output wire                 co_snp_pop,
    input  wire [          6:0] xr_snp_count,
    input  wire                 xr_snp_push,
    input  wire [          2:0] xr_snp_gos,
    input  wire [          2:0] xr_go_count,
    input  wire [          2:0] xr_srsp_count,
    // RSP INGRESS HEAD
    input  wire                 xr_crsp_valid,
    input  wire [`GSL_RS_W-1:0] xr_rsp,
    output wire                 co_rsp_pop,
    // COHERENCE PORT, FROM THE PEER
    output wire                 coh_snp_rx_valid,
    input  wire                 coh_snp_rx_ready,
    output wire [`GSL_CM_W-1:0] coh_snp_rx_msg,
    output wire                 coh_srsp_rx_valid,
    input  wire                 coh_srsp_rx_ready,
    output wire [`GSL_CM_W-1:0] coh_srsp_rx_msg,
    output wire                 coh_go_rx_valid,
    input  wire                 coh_go_rx_ready,
    output wire [`GSL_CM_W-1:0] coh_go_rx_msg,
    // STATUS
    output wire [          8:0] co_go_pending,
    output wire [          9:0] co_rx_held
);

  localparam CW = `GSL_GOCNT_W;
  localparam SW = (SNP_DEPTH > 1) ? $clog2(SNP_DEPTH) : 1;

  wire clear = rst || link_rst;

  // OUTPUT STAGES
  // Two entries per channel, so an ingress pop depends only on registered
  // counts and never on the agent's ready.
  reg [`GSL_CM_W-1:0] go_q_reg[0:1];
  reg [`GSL_CM_W-1:0] srsp_q_reg[0:1];
  reg [`GSL_CM_W-1:0] snp_q_reg[0:1];
  reg [1:0] go_n_reg;
  reg [1:0] srsp_n_reg;
  reg [1:0] snp_n_reg;
  reg go_h_reg;
  reg srsp_h_reg;
  reg snp_h_reg;

  wire go_out = coh_go_rx_valid && coh_go_rx_ready;
  wire srsp_out = coh_srsp_rx_valid && coh_srsp_rx_ready;
  wire snp_out = coh_snp_rx_valid && coh_snp_rx_ready;

  // RSP INGRESS HEAD
  wire [3:0] head_op = xr_rsp[`GSL_RS_OP];
  wire head_go = (head_op == `GSL_OP_GO);
  wire [`GSL_CM_W-1:0] head_msg;

  assign head_msg[`GSL_CM_AGENT] = xr_rsp[`GSL_RS_SRC];
  assign head_msg[`GSL_CM_TXN]   = xr_rsp[`GSL_RS_CTXN];
  assign head_msg[`GSL_CM_TYPE]  = xr_rsp[`GSL_RS_CTYPE];
  assign head_msg[`GSL_CM_LINE]  = xr_rsp[`GSL_RS_CLINE];

  // Completion fields of the entry do not apply.
  wire unused_rsp = ^{xr_rsp[`GSL_RS_W-1:86], xr_rsp[`GSL_RS_TAG]};

  wire go_in = xr_crsp_valid && head_go && (go_n_reg != 2'd2);
  wire srsp_in = xr_crsp_valid && !head_go && (srsp_n_reg != 2'd2);

  assign co_rsp_pop = go_in || srsp_in;

  // GO COUNTS
  // Both counts advance by at most what one flit or one handshake brings, and
  // a snoop's count is never more than the RSP ingress depth ahead of the
  // delivered count, so twelve bits never wrap between the two.
  reg [CW-1:0] go_unpacked_reg;
  reg [CW-1:0] go_delivered_reg;
  reg [   9:0] srsp_held_reg;

  always @(posedge clk) begin
    if (clear) begin
      go_unpacked_reg <= {CW{1'b0}};
      go_delivered_reg <= {CW{1'b0}};
      srsp_held_reg <= 10'd0;
    end else begin
      go_unpacked_reg <= go_unpacked_reg + {{CW - 3{1'b0}}, xr_go_count};
      go_delivered_reg <= go_delivered_reg + {{CW - 1{1'b0}}, go_out};
      srsp_held_reg <= srsp_held_reg + {7'd0, xr_srsp_count} - {9'd0, srsp_out};
    end
  end

  // SNOOP RELEASE
  // Each snoop in SNP ingress keeps its GO count here, in ingress order. The
  // delivered count moves by one at a time, so an equality compare catches the
  // cycle it reaches a snoop's count, and the done bit holds from then on.
  reg [CW-1:0] after_reg[0:SNP_DEPTH-1];
  reg [SNP_DEPTH-1:0] done_reg;
  reg [SW-1:0] side_wr_reg;
  reg [SW-1:0] side_rd_reg;
  wire [CW-1:0] snp_after = go_unpacked_reg + {{CW - 3{1'b0}}, xr_snp_gos};
  integer i;

  always @(posedge clk) begin
    if (clear) begin
      side_wr_reg <= {SW{1'b0}};
      side_rd_reg <= {SW{1'b0}};
    end else begin
      side_wr_reg <= side_wr_reg + {{SW - 1{1'b0}}, xr_snp_push};
      side_rd_reg <= side_rd_reg + {{SW - 1{1'b0}}, co_snp_pop};
    end
  end

  always @(posedge clk) begin
    for (i = 0; i < SNP_DEPTH; i = i + 1) begin
      if (xr_snp_push && (side_wr_reg == i[SW-1:0])) begin
        after_reg[i] <= snp_after;
        done_reg[i]  <= (snp_after == go_delivered_reg);
      end else begin
        done_reg[i] <= done_reg[i] || (after_reg[i] == go_delivered_reg);
      end
    end
  end

  wire head_done = done_reg[side_rd_reg];

  assign co_snp_pop = xr_snp_valid && head_done && (snp_n_reg != 2'd2);

  // STAGE REGISTERS
  always @(posedge clk) begin
    if (clear) begin
      go_n_reg   <= 2'd0;
      srsp_n_reg <= 2'd0;
      snp_n_reg  <= 2'd0;
      go_h_reg   <= 1'b0;
      srsp_h_reg <= 1'b0;
      snp_h_reg  <= 1'b0;
    end else begin
      go_n_reg   <= go_n_reg + {1'b0, go_in} - {1'b0, go_out};
      srsp_n_reg <= srsp_n_reg + {1'b0, srsp_in} - {1'b0, srsp_out};
      snp_n_reg  <= snp_n_reg + {1'b0, co_snp_pop} - {1'b0, snp_out};
      go_h_reg   <= go_h_reg ^ go_out;
      srsp_h_reg <= srsp_h_reg ^ srsp_out;
      snp_h_reg  <= snp_h_reg ^ snp_out;
    end
  end

  always @(posedge clk) begin
    if (go_in) begin
      go_q_reg[go_h_reg^go_n_reg[0]] <= head_msg;
    end
    if (srsp_in) begin
      srsp_q_reg[srsp_h_reg^srsp_n_reg[0]] <= head_msg;
    end
    if (co_snp_pop) begin
      snp_q_reg[snp_h_reg^snp_n_reg[0]] <= xr_snp;
    end
  end

  assign coh_go_rx_valid = (go_n_reg != 2'd0) && !link_rst;
  assign coh_go_rx_msg = go_q_reg[go_h_reg];
  assign coh_srsp_rx_valid = (srsp_n_reg != 2'd0) && !link_rst;
  assign coh_srsp_rx_msg = srsp_q_reg[srsp_h_reg];
  assign coh_snp_rx_valid = (snp_n_reg != 2'd0) && !link_rst;
  assign coh_snp_rx_msg = snp_q_reg[snp_h_reg];

  // STATUS
  wire [CW-1:0] go_gap = go_unpacked_reg - go_delivered_reg;

  wire unused_gap = ^go_gap[CW-1:9];

  assign co_go_pending = go_gap[8:0];
  assign co_rx_held = {1'b0, go_gap[8:0]} + srsp_held_reg + {3'd0, xr_snp_count} +
      {8'd0, snp_n_reg};

endmodule
