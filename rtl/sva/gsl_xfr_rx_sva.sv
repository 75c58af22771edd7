// Assertions for the unpacker, its ingress queues and its DAT rows.
`include "gsl_defs.vh"

module gsl_xfr_rx_sva #(
    parameter ING_DEPTH = 256,
    parameter MGT_DEPTH = 4,
    parameter MCW = 3,
    parameter CW = 9,
    parameter AW = 8
) (
    input logic           clk,
    input logic           rst,
    input logic           link_rst,
    input logic           lr_flit_valid,
    input logic           xr_req0_valid,
    input logic           xr_req1_valid,
    input logic [    1:0] ex_req_pop,
    input logic           xr_rsp_valid,
    input logic           cp_rsp_pop,
    input logic           xr_mgt_valid,
    input logic           mg_mgt_pop,
    input logic           ex_dat_req,
    input logic           xr_dat_valid,
    input logic           ex_dat_free,
    input logic [    5:0] carry_rem,
    input logic           carry_busy,
    // REQ AND RSP QUEUES
    input logic           req_overflow,
    input logic [ CW-1:0] req_count,
    input logic [ CW-1:0] req_stored,
    input logic [    2:0] req_out_count,
    input logic [    1:0] req_flight,
    input logic [ CW-1:0] rsp_count,
    input logic [ CW-1:0] rsp_stored,
    input logic [    2:0] rsp_out_count,
    input logic [    1:0] rsp_flight,
    input logic [MCW-1:0] mgt_count,
    // DAT ROWS
    input logic [ CW-1:0] dat_count,
    input logic [ CW-1:0] dat_issued,
    input logic [    1:0] dat_issue_now,
    input logic [ CW-1:0] dat_stale,
    input logic           row_push,
    input logic           row_load,
    input logic           row_full,
    input logic           pend_valid,
    input logic [ AW-1:0] pend_index,
    input logic           use_write,
    input logic           use_defer,
    input logic           use_read,
    input logic [ AW-1:0] ram_addr
);

  localparam logic [CW-1:0] FULL = ING_DEPTH[CW-1:0];

  // NEIGHBOUR CONTRACTS
  a_flit_spacing :
  assert property (@(posedge clk) disable iff (rst) lr_flit_valid |=> !lr_flit_valid);

  a_dat_req_spacing :
  assert property (@(posedge clk) disable iff (rst) ex_dat_req |=> !ex_dat_req);

  // POPS WITHIN OCCUPANCY
  a_req_pop_legal :
  assert property (@(posedge clk) disable iff (rst) ex_req_pop != 2'd3);

  a_req_pop0 :
  assert property (@(posedge clk) disable iff (rst) (ex_req_pop != 2'd0) |-> xr_req0_valid);

  a_req_pop1 :
  assert property (@(posedge clk) disable iff (rst) (ex_req_pop == 2'd2) |-> xr_req1_valid);

  a_rsp_pop :
  assert property (@(posedge clk) disable iff (rst) cp_rsp_pop |-> xr_rsp_valid);

  a_mgt_pop :
  assert property (@(posedge clk) disable iff (rst) mg_mgt_pop |-> xr_mgt_valid);

  a_req_head :
  assert property (@(posedge clk) disable iff (rst) xr_req1_valid |-> xr_req0_valid);

  // QUEUE BOOKKEEPING
  a_req_max :
  assert property (@(posedge clk) disable iff (rst) req_count <= FULL);

  a_rsp_max :
  assert property (@(posedge clk) disable iff (rst) rsp_count <= FULL);

  a_req_conserve :
  assert property (@(posedge clk) disable iff (rst || link_rst) req_count ==
                   req_stored + {{CW - 3{1'b0}}, req_out_count} + {{CW - 2{1'b0}}, req_flight});

  a_rsp_conserve :
  assert property (@(posedge clk) disable iff (rst || link_rst) rsp_count ==
                   rsp_stored + {{CW - 3{1'b0}}, rsp_out_count} + {{CW - 2{1'b0}}, rsp_flight});

  a_mgt_max :
  assert property (@(posedge clk) disable iff (rst) mgt_count <= MGT_DEPTH);

  // REQ space is checked before a flit's requests are pushed.
  a_req_no_overflow :
  assert property (@(posedge clk) disable iff (rst) !req_overflow);

  // DAT ROWS
  a_dat_max :
  assert property (@(posedge clk) disable iff (rst) dat_count <= FULL);

  a_dat_issued :
  assert property (@(posedge clk) disable iff (rst) dat_issued <= dat_count);

  a_dat_stale :
  assert property (@(posedge clk) disable iff (rst) dat_stale <= dat_issued);

  a_dat_free :
  assert property (@(posedge clk) disable iff (rst) ex_dat_free |->
                   (dat_issued != '0 || dat_issue_now != 2'd0));

  a_row_room :
  assert property (@(posedge clk) disable iff (rst) row_push |-> !row_full);

  // A completed row waits in one register for the port, so it must leave before the next.
  a_row_kept :
  assert property (@(posedge clk) disable iff (rst) row_push |-> (!pend_valid || use_write));

  // The parser holds a pushed row in its own registers, so none of them may
  // load again before the port has written it.
  a_row_held :
  assert property (@(posedge clk) disable iff (rst) row_load |-> (!pend_valid || use_write));

  a_read_after_write :
  assert property (@(posedge clk) disable iff (rst) ((use_defer || use_read) && pend_valid)
                   |-> ram_addr != pend_index);

  a_dat_latency :
  assert property (@(posedge clk) disable iff (rst) ex_dat_req |-> ##[1:2] xr_dat_valid);

  // CONTINUING MESSAGE
  a_carry_rem :
  assert property (@(posedge clk) disable iff (rst) carry_busy |-> (carry_rem != 6'd0 &&
                                                                     carry_rem <= 6'd38));

endmodule

bind gsl_xfr_rx gsl_xfr_rx_sva #(
    .ING_DEPTH(ING_DEPTH),
    .MGT_DEPTH(MGT_DEPTH),
    .MCW      (MCW),
    .CW       (CW),
    .AW       ($clog2(ING_DEPTH))
) u_xfr_rx_sva (
    .clk          (clk),
    .rst          (rst),
    .link_rst     (link_rst),
    .lr_flit_valid(lr_flit_valid),
    .xr_req0_valid(xr_req0_valid),
    .xr_req1_valid(xr_req1_valid),
    .ex_req_pop   (ex_req_pop),
    .xr_rsp_valid (xr_rsp_valid),
    .cp_rsp_pop   (cp_rsp_pop),
    .xr_mgt_valid (xr_mgt_valid),
    .mg_mgt_pop   (mg_mgt_pop),
    .ex_dat_req   (ex_dat_req),
    .xr_dat_valid (xr_dat_valid),
    .ex_dat_free  (ex_dat_free),
    .carry_rem    (scan_rem),
    .carry_busy   (msg_busy),
    .req_overflow (req_overflow),
    .req_count    (u_req.count_reg),
    .req_stored   (u_req.stored_reg),
    .req_out_count(u_req.out_count_reg),
    .req_flight   (u_req.flight_reg),
    .rsp_count    (u_rsp.count_reg),
    .rsp_stored   (u_rsp.stored_reg),
    .rsp_out_count(u_rsp.out_count_reg),
    .rsp_flight   (u_rsp.flight_reg),
    .mgt_count    (mgt_count_reg),
    .dat_count    (u_dat.count_reg),
    .dat_issued   (u_dat.issued_reg),
    .dat_issue_now(u_dat.issued),
    .dat_stale    (u_dat.stale_reg),
    .row_push     (row_push),
    .row_load     (row_load),
    .row_full     (row_full),
    .pend_valid   (u_dat.pend_valid_reg),
    .pend_index   (u_dat.pend_index_reg),
    .use_write    (u_dat.use_write),
    .use_defer    (u_dat.use_defer),
    .use_read     (u_dat.use_read),
    .ram_addr     (u_dat.ram_addr)
);
