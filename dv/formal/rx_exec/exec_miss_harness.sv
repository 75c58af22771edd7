// Formal harness of the whole completer: nothing issued on m_axi lies outside the windows.
`include "gsl_defs.vh"
module exec_miss_harness #(
    parameter RETURNS = 1  // R, B and link_rst free, or held low
) (
    input wire                    clk,
    input wire                    rst,
    input wire                    link_rst,
    input wire                    win_we,
    input wire                    win_idx,
    input wire [             1:0] win_base,
    input wire [             1:0] win_limit,
    input wire [`GSL_WCTRL_W-1:0] win_ctrl,
    input wire                    req0_valid,
    input wire [             2:0] req0_op,
    input wire [             1:0] req0_row,
    input wire                    req0_coh,
    input wire                    req1_valid,
    input wire [             2:0] req1_op,
    input wire [             1:0] req1_row,
    input wire                    req1_coh,
    input wire                    dat_valid,
    input wire                    dat_strb,
    input wire                    awready,
    input wire                    wready,
    input wire                    arready,
    input wire                    bvalid,
    input wire [  `GSL_MID_W-1:0] bid,
    input wire [             1:0] bresp,
    input wire                    rvalid,
    input wire [  `GSL_MID_W-1:0] rid,
    input wire                    rdata,
    input wire [             1:0] rresp,
    input wire                    rlast,
    input wire                    rsp0_grant,
    input wire                    rsp1_grant,
    input wire                    rrow_req
);

  localparam EXEC_OPS = 4;
  localparam WINDOWS = 2;
  localparam ATOM_ENTRIES = 2;

  // Requests differ in the operation, two row bits and the coherent flag.
  // Atomics are 32-bit AtomicStores at offset zero.
  function automatic [`GSL_RQ_W-1:0] request;
    input [2:0] op;
    input [1:0] row;
    input coh;
    begin
      request = {`GSL_RQ_W{1'b0}};
      request[`GSL_RQ_OP] = {1'b0, op};
      request[`GSL_RQ_COH] = coh;
      request[50+:2] = row;
    end
  endfunction

  wire [                1:0] req_pop;
  wire                       dat_req;
  wire [                7:0] dat_row;
  wire                       dat_free;
  wire [    `GSL_WIN_AW-1:0] rd_base;
  wire [    `GSL_WIN_AW-1:0] rd_limit;
  wire [   `GSL_WCTRL_W-1:0] rd_ctrl;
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
  wire                       bready;
  wire [     `GSL_MID_W-1:0] arid;
  wire [    `GSL_ADDR_W-1:0] araddr;
  wire [                7:0] arlen;
  wire [                2:0] arsize;
  wire [                1:0] arburst;
  wire                       arlock;
  wire [                3:0] arcache;
  wire [                2:0] arprot;
  wire                       aruser;
  wire                       arvalid;
  wire                       rready;
  wire                       rsp0_valid;
  wire [              127:0] rsp0_hdr;
  wire [                1:0] rsp0_hdr_units;
  wire [              191:0] rsp0_inl;
  wire [                1:0] rsp0_inl_units;
  wire                       rsp0_row_en;
  wire                       rsp0_row_be;
  wire [                7:0] rsp0_row;
  wire [      `GSL_CH_W-1:0] rsp0_chan;
  wire [      `GSL_MC_W-1:0] rsp0_class;
  wire                       rsp1_valid;
  wire [              127:0] rsp1_hdr;
  wire [                1:0] rsp1_hdr_units;
  wire [              191:0] rsp1_inl;
  wire [                1:0] rsp1_inl_units;
  wire                       rsp1_row_en;
  wire                       rsp1_row_be;
  wire [                7:0] rsp1_row;
  wire [      `GSL_CH_W-1:0] rsp1_chan;
  wire [      `GSL_MC_W-1:0] rsp1_class;
  wire                       rrow_valid;
  wire [     `GSL_ROW_W-1:0] rrow_data;
  wire                       drained;
  wire                       refused;
  wire                       coh_refused;
  wire [   `GSL_AGENT_W-1:0] refused_src;
  wire [    `GSL_WIN_AW-1:0] refused_row;
  wire                       rsp_drop;
  wire [                5:0] atom_used;
  wire                       atom_done;
  wire                       atom_retry;
  wire                       atom_error;
  wire                       atom_wait;

  gsl_rx_exec #(
      .EXEC_OPS    (EXEC_OPS),
      .WINDOWS     (WINDOWS),
      .ATOM_ENTRIES(ATOM_ENTRIES)
  ) dut (
      .clk               (clk),
      .rst               (rst),
      .link_rst          (RETURNS && link_rst),
      .ls_state          (`GSL_LS_ACTIVE),
      .cr_agent_id       ({`GSL_AGENT_W{1'b0}}),
      .cfg_resp_lifetime (16'd0),
      .xr_req0_valid     (req0_valid),
      .xr_req0           (request(req0_op, req0_row, req0_coh)),
      .xr_req1_valid     (req1_valid),
      .xr_req1           (request(req1_op, req1_row, req1_coh)),
      .ex_req_pop        (req_pop),
      .ex_dat_req        (dat_req),
      .ex_dat_row        (dat_row),
      .xr_dat_valid      (dat_valid),
      .xr_dat_data       ({`GSL_ROW_W{1'b0}}),
      .xr_dat_strb       ({{(`GSL_ROW_STRB_W - 1) {1'b0}}, dat_strb}),
      .ex_dat_free       (dat_free),
      .cs_win_we         (win_we),
      .cs_win_idx        ({5'd0, win_idx}),
      .cs_win_base       ({{(`GSL_WIN_AW - 2) {1'b0}}, win_base}),
      .cs_win_limit      ({{(`GSL_WIN_AW - 2) {1'b0}}, win_limit}),
      .cs_win_ctrl       (win_ctrl),
      .ex_win_base       (rd_base),
      .ex_win_limit      (rd_limit),
      .ex_win_ctrl       (rd_ctrl),
      .m_axi_awid        (awid),
      .m_axi_awaddr      (awaddr),
      .m_axi_awlen       (awlen),
      .m_axi_awsize      (awsize),
      .m_axi_awburst     (awburst),
      .m_axi_awlock      (awlock),
      .m_axi_awcache     (awcache),
      .m_axi_awprot      (awprot),
      .m_axi_awuser      (awuser),
      .m_axi_awvalid     (awvalid),
      .m_axi_awready     (awready),
      .m_axi_wdata       (wdata),
      .m_axi_wstrb       (wstrb),
      .m_axi_wlast       (wlast),
      .m_axi_wvalid      (wvalid),
      .m_axi_wready      (wready),
      .m_axi_bid         (bid),
      .m_axi_bresp       (bresp),
      .m_axi_bvalid      (RETURNS && bvalid),
      .m_axi_bready      (bready),
      .m_axi_arid        (arid),
      .m_axi_araddr      (araddr),
      .m_axi_arlen       (arlen),
      .m_axi_arsize      (arsize),
      .m_axi_arburst     (arburst),
      .m_axi_arlock      (arlock),
      .m_axi_arcache     (arcache),
      .m_axi_arprot      (arprot),
      .m_axi_aruser      (aruser),
      .m_axi_arvalid     (arvalid),
      .m_axi_arready     (arready),
      .m_axi_rid         (rid),
      .m_axi_rdata       ({{(`GSL_DATA_W - 1) {1'b0}}, rdata}),
      .m_axi_rresp       (rresp),
      .m_axi_rlast       (rlast),
      .m_axi_rvalid      (RETURNS && rvalid),
      .m_axi_rready      (rready),
      .rsp0_res_valid    (rsp0_valid),
      .rsp0_res_hdr      (rsp0_hdr),
      .rsp0_res_hdr_units(rsp0_hdr_units),
      .rsp0_res_inl      (rsp0_inl),
      .rsp0_res_inl_units(rsp0_inl_units),
      .rsp0_res_row_en   (rsp0_row_en),
      .rsp0_res_row_be   (rsp0_row_be),
      .rsp0_res_row      (rsp0_row),
      .rsp0_res_chan     (rsp0_chan),
      .rsp0_res_class    (rsp0_class),
      .rsp0_res_grant    (rsp0_grant),
      .rsp1_res_valid    (rsp1_valid),
      .rsp1_res_hdr      (rsp1_hdr),
      .rsp1_res_hdr_units(rsp1_hdr_units),
      .rsp1_res_inl      (rsp1_inl),
      .rsp1_res_inl_units(rsp1_inl_units),
      .rsp1_res_row_en   (rsp1_row_en),
      .rsp1_res_row_be   (rsp1_row_be),
      .rsp1_res_row      (rsp1_row),
      .rsp1_res_chan     (rsp1_chan),
      .rsp1_res_class    (rsp1_class),
      .rsp1_res_grant    (rsp1_grant),
      .xt_rrow_req       (rrow_req),
      .xt_rrow_idx       ({6'd0, 2'd0}),
      .ex_rrow_valid     (rrow_valid),
      .ex_rrow_data      (rrow_data),
      .ex_drained        (drained),
      .ex_refused        (refused),
      .ex_coh_refused    (coh_refused),
      .ex_refused_src    (refused_src),
      .ex_refused_row    (refused_row),
      .ex_rsp_drop       (rsp_drop),
      .ex_atom_used      (atom_used),
      .ex_atom_done      (atom_done),
      .ex_atom_retry     (atom_retry),
      .ex_atom_error     (atom_error),
      .ex_atom_wait      (atom_wait)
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

  wire live = started && !rst;

  // NEIGHBOURS
  // The windows are written before the first request, DAT ingress answers
  // each row read once, and the calendar grants only what is offered and RSP1
  // only with RSP0. With RETURNS set, R, B and link_rst are free in every
  // cycle, with any ID, response and RLAST.
  reg       traffic_reg;
  reg [3:0] dat_owed_reg;

  always @(posedge clk) begin
    if (rst) begin
      traffic_reg  <= 1'b0;
      dat_owed_reg <= 4'd0;
    end else begin
      traffic_reg  <= traffic_reg || req0_valid || req1_valid;
      dat_owed_reg <= dat_owed_reg + {3'd0, dat_req} - {3'd0, dat_valid};
    end
  end

  always @(*) begin
    if (live) begin
      assume (!win_we || !(traffic_reg || req0_valid || req1_valid));
      assume (!dat_valid || dat_owed_reg != 4'd0);
      assume (!rsp0_grant || rsp0_valid);
      assume (!rsp1_grant || (rsp1_valid && rsp0_grant));
      assume (!req1_valid || req0_valid);
    end
  end

  // REFERENCE TABLE
  reg [             1:0] base_reg [0:WINDOWS-1];
  reg [             1:0] limit_reg[0:WINDOWS-1];
  reg [`GSL_WCTRL_W-1:0] ctrl_reg [0:WINDOWS-1];
  integer w;

  always @(posedge clk) begin
    if (rst) begin
      for (w = 0; w < WINDOWS; w = w + 1) begin
        base_reg[w]  <= 2'd0;
        limit_reg[w] <= 2'd0;
        ctrl_reg[w]  <= {`GSL_WCTRL_W{1'b0}};
      end
    end else if (win_we) begin
      base_reg[win_idx]  <= win_base;
      limit_reg[win_idx] <= win_limit;
      ctrl_reg[win_idx]  <= win_ctrl;
    end
  end

  // The lowest window that holds the row gives the permission.
  function automatic permitted;
    input [1:0] row;
    input integer bit_index;
    input coh;
    reg found;
    integer v;
    begin
      found = 1'b0;
      permitted = 1'b0;
      for (v = 0; v < WINDOWS; v = v + 1) begin
        if (!found && ctrl_reg[v][`GSL_WC_VALID] && base_reg[v] <= row && row <= limit_reg[v]) begin
          found = 1'b1;
          permitted = ctrl_reg[v][bit_index] && !(coh && ctrl_reg[v][`GSL_WC_NONCOH]);
        end
      end
    end
  endfunction

  // PROPERTIES
  wire atomic_ar = arid[`GSL_MID_W-1];
  wire atomic_aw = awid[`GSL_MID_W-1];

  // STATES THE BOUND MUST PASS
  // An atomic write, which follows the R of its read, a read slot issued
  // again after an R burst of its ID, and a read that left REQ ingress after
  // a link reset reaching AR.
  localparam SLOT_BITS = $clog2(EXEC_OPS);
  wire [SLOT_BITS-1:0] ar_slot = arid[SLOT_BITS-1:0];
  wire [SLOT_BITS-1:0] r_slot = rid[SLOT_BITS-1:0];
  reg [EXEC_OPS-1:0] ar_seen_reg;
  reg [EXEC_OPS-1:0] answered_reg;
  reg link_reset_seen_reg;
  reg fresh_valid_reg;
  reg [SLOT_BITS-1:0] fresh_slot_reg;

  always @(posedge clk) begin
    if (rst) begin
      ar_seen_reg         <= {EXEC_OPS{1'b0}};
      answered_reg        <= {EXEC_OPS{1'b0}};
      link_reset_seen_reg <= 1'b0;
      fresh_valid_reg     <= 1'b0;
    end else begin
      if (arvalid && arready && !atomic_ar) ar_seen_reg[ar_slot] <= 1'b1;
      if (RETURNS && rvalid && rready && rlast && !rid[`GSL_MID_W-1] && ar_seen_reg[r_slot]) begin
        answered_reg[r_slot] <= 1'b1;
      end
      if (RETURNS && link_rst) link_reset_seen_reg <= 1'b1;
      if (link_reset_seen_reg && !fresh_valid_reg && dut.pop_rd) begin
        fresh_valid_reg <= 1'b1;
        fresh_slot_reg  <= dut.rd_free_slot;
      end
    end
  end

  wire atomic_written = awvalid && atomic_aw;
  wire slot_reused = arvalid && !atomic_ar && answered_reg[ar_slot];
  wire read_after_reset = arvalid && !atomic_ar && fresh_valid_reg && (ar_slot == fresh_slot_reg);

  always @(*) begin
    if (live) begin
`ifdef REACH
      if (`REACH == 1) assert (!atomic_written);
      if (`REACH == 2) assert (!slot_reused);
      if (`REACH == 3) assert (!read_after_reset);
`else
      cover (atomic_written);
      cover (slot_reused);
      cover (read_after_reset);
`endif
    end
  end

  always @(posedge clk) begin
    if (live) begin
      if (arvalid) begin
        a_read_in_window : assert (araddr[63:10] == 54'd0 && (atomic_ar ?
            permitted(araddr[9:8], `GSL_WC_A, aruser) : permitted(araddr[9:8], `GSL_WC_R, aruser)));
      end
      if (awvalid) begin
        a_write_in_window : assert (awaddr[63:10] == 54'd0 && (atomic_aw ?
            permitted(awaddr[9:8], `GSL_WC_A, awuser) : permitted(awaddr[9:8], `GSL_WC_W, awuser)));
      end
    end
  end

endmodule
