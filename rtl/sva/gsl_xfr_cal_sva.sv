// Checker of the slot calendar's row arbitration.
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
    input wire       wr_res_valid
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
    .wr_res_valid(wr_res_valid)
);
