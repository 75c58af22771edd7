// Checker of the slot calendar's row arbitration and coherence slot claims.
`include "gsl_defs.vh"
module gsl_xfr_cal_sva (
    input wire       clk,
    input wire       rst,
    input wire       link_rst,
    input wire       na_row,
    input wire [2:0] rd_keep,
    input wire [5:0] p_room,
    input wire       g_na,
    input wire       g_rd,
    input wire       rd_res_valid,
    input wire [2:0] rd_hi,
    input wire       rd_cred,
    input wire       rd_place,
    input wire       wr_res_valid,
    input wire [1:0] start_near,    // flit starts at t+14 and t+13
    input wire       cm_claim_go,
    input wire       cm_claim_snp,
    input wire       claim16_reg,
    input wire       claim15_reg,
    input wire       claim14_reg,
    input wire       p_full,
    input wire [5:0] p_fill
);

  // ROOM KEPT FOR THE READ
  a_row_keeps_read :
  assert property (@(posedge clk) disable iff (rst || link_rst)
      na_row |-> p_room >= {3'd0, rd_keep});

  // A read that fits the kept room rides beside the response row.
  reg [2:0] rd_keep_q;
  always @(posedge clk) rd_keep_q <= rd_keep;

  a_read_beside_row :
  assert property (@(posedge clk) disable iff (rst || link_rst)
      g_na && rd_res_valid && rd_cred && rd_place && !wr_res_valid && (rd_hi <= rd_keep_q) |-> g_rd);

  // COHERENCE SLOT CLAIMS
  a_claims_apart :
  assert property (@(posedge clk) disable iff (rst || link_rst)
      (cm_claim_go || cm_claim_snp) |-> !claim16_reg);

  // No flit covers a claimed slot, from the cycle its flit is decided.
  a_claim_uncovered_p :
  assert property (@(posedge clk) disable iff (rst || link_rst) claim15_reg |-> !start_near[1]);

  a_claim_uncovered_d :
  assert property (@(posedge clk) disable iff (rst || link_rst) claim14_reg |-> !start_near[0]);

  // A continuation into a claimed flit leaves room for the largest bundle.
  a_claim_room :
  assert property (@(posedge clk) disable iff (rst || link_rst)
      claim15_reg |-> !p_full && (p_fill <= 6'd26));

endmodule

bind gsl_xfr_cal gsl_xfr_cal_sva u_xfr_cal_sva (
    .clk         (clk),
    .rst         (rst),
    .link_rst    (link_rst),
    .na_row      (na_row),
    .rd_keep     (rd_keep),
    .p_room      (p_room),
    .g_na        (g_na),
    .g_rd        (g_rd),
    .rd_res_valid(rd_res_valid),
    .rd_hi       (rd_hi),
    .rd_cred     (rd_cred),
    .rd_place    (rd_place),
    .wr_res_valid(wr_res_valid),
    .start_near  (start_reg[14:13]),
    .cm_claim_go (cm_claim_go),
    .cm_claim_snp(cm_claim_snp),
    .claim16_reg (claim16_reg),
    .claim15_reg (claim15_reg),
    .claim14_reg (claim14_reg),
    .p_full      (p_full),
    .p_fill      (p_fill)
);
