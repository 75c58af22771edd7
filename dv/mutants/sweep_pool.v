// Tag sweep and remote tag pool as gsl_cpl connects them.
module sweep_pool #(
    parameter TAGS = 512,
    parameter TW   = $clog2(TAGS)
) (
    input  wire            clk,
    input  wire            rst,
    input  wire            hold_restart,
    input  wire [    31:0] cfg_tag_timeout,
    input  wire [    15:0] cfg_reset_quar,
    input  wire            write_stamp_valid,
    input  wire [  TW-1:0] write_stamp_tag,
    input  wire            read_stamp_valid,
    input  wire [  TW-1:0] read_stamp_tag,
    input  wire [TAGS-1:0] kind_read,
    input  wire [TAGS-1:0] outstanding,
    input  wire [TAGS-1:0] held,
    input  wire [TAGS-1:0] parked,
    input  wire [TAGS-1:0] done,
    input  wire            return_a_valid,
    input  wire [  TW-1:0] return_a_index,
    input  wire            return_b_valid,
    input  wire [  TW-1:0] return_b_index,
    input  wire            take_write,
    input  wire            take_read,
    output wire            claim,
    output wire            claim_live,
    output wire [  TW-1:0] tag,
    output wire            returned,
    output wire            offer_write_valid,
    output wire [  TW-1:0] offer_write,
    output wire            offer_read_valid,
    output wire [  TW-1:0] offer_read
);

  wire return_valid;
  wire return_ready;

  gsl_cpl_sweep #(
      .TAGS(TAGS)
  ) u_sweep (
      .clk              (clk),
      .rst              (rst),
      .hold_restart     (hold_restart),
      .cfg_tag_timeout  (cfg_tag_timeout),
      .cfg_reset_quar   (cfg_reset_quar),
      .write_stamp_valid(write_stamp_valid),
      .write_stamp_tag  (write_stamp_tag),
      .read_stamp_valid (read_stamp_valid),
      .read_stamp_tag   (read_stamp_tag),
      .kind_read        (kind_read),
      .outstanding      (outstanding),
      .held             (held),
      .parked           (parked),
      .done             (done),
      .claim            (claim),
      .claim_live       (claim_live),
      .return_valid     (return_valid),
      .tag              (tag)
  );

  gsl_cpl_pool #(
      .COUNT(TAGS)
  ) u_pool (
      .clk              (clk),
      .rst              (rst),
      .return_a_valid   (return_a_valid),
      .return_a_index   (return_a_index),
      .return_b_valid   (return_b_valid),
      .return_b_index   (return_b_index),
      .return_s_valid   (return_valid),
      .return_s_index   (tag),
      .return_s_ready   (return_ready),
      .take_write       (take_write),
      .take_read        (take_read),
      .offer_write_valid(offer_write_valid),
      .offer_write      (offer_write),
      .offer_read_valid (offer_read_valid),
      .offer_read       (offer_read)
  );

  // gsl_cpl sees the sweep's return only through this product
  assign returned = return_valid && return_ready;

endmodule
