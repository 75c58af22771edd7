// Assertions of the packer's image file, bound into gsl_xfr_tx.
module gsl_xfr_tx_place_sva (
    input wire       clk,
    input wire       rst,
    input wire       link_rst,
    input wire       img_we,
    input wire [1:0] img_widx,
    input wire       img_re,
    input wire [1:0] img_ridx
);

  a_image_read_write :
  assert property (@(posedge clk) disable iff (rst || link_rst)
      !(img_we && img_re && img_widx == img_ridx));

endmodule

bind gsl_xfr_tx gsl_xfr_tx_place_sva u_place_sva (
    .clk     (clk),
    .rst     (rst),
    .link_rst(link_rst),
    .img_we  (rec_valid),
    .img_widx(rec_idx),
    .img_re  (pipe_valid[MERGE_STAGE-1]),
    .img_ridx(pipe_idx[MERGE_STAGE-1])
);
