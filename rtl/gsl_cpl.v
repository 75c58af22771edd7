// Completion tracker: tag state, read buffer, per-ID order, timeout and flush.
`include "gsl_defs.vh"
module gsl_cpl #(
    parameter TAGS          = 512,
    parameter LOCAL_ENTRIES = `GSL_LOCAL_ENTRIES,
    // Narrower sizes for the formal proofs only: IDs tracked, timestamp bits.
    parameter ID_BITS       = `GSL_ID_W,
    parameter STAMP_W       = 32
) (
    input  wire                   clk,
    input  wire                   rst,
    input  wire                   link_rst,
    input  wire [           31:0] cfg_tag_timeout,
    input  wire [            9:0] cfg_quar_thresh,
    input  wire [           15:0] cfg_reset_quar,
    // ENTRIES
    output wire                   cp_wtag_valid,
    output wire [ `GSL_ENT_W-1:0] cp_wtag,
    output wire                   cp_rtag_valid,
    output wire [ `GSL_ENT_W-1:0] cp_rtag,
    output wire                   cp_wloc_valid,
    output wire [ `GSL_ENT_W-1:0] cp_wloc,
    output wire                   cp_rloc_valid,
    output wire [ `GSL_ENT_W-1:0] cp_rloc,
    // WRITE PIECES
    input  wire                   at_wpc_valid,
    input  wire                   at_wpc_local,
    input  wire [            1:0] at_wpc_status,
    input  wire [  `GSL_ID_W-1:0] at_wpc_id,
    input  wire                   at_wpc_last,
    input  wire                   at_wpc_atomic_r,
    input  wire [            7:0] at_wpc_rextra,
    /* verilator lint_off UNUSEDSIGNAL */
    // Only bit 7 selects the row half of an atomic's R beat, and the size of a
    // write piece is not needed here.
    input  wire [            7:0] at_wpc_addr,
    input  wire [            2:0] at_wpc_size,
    /* verilator lint_on UNUSEDSIGNAL */
    // READ PIECES
    input  wire                   at_rpc_valid,
    input  wire                   at_rpc_local,
    input  wire [            1:0] at_rpc_status,
    input  wire [  `GSL_ID_W-1:0] at_rpc_id,
    input  wire                   at_rpc_last,
    input  wire [            7:0] at_rpc_addr,
    input  wire [            2:0] at_rpc_size,
    input  wire [            8:0] at_rpc_beats,
    // COMPLETIONS
    input  wire                   xr_rsp_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    // Completions are matched by tag alone. The opcode, source agent and the
    // atomic data copy are not needed because the row already holds the data.
    input  wire [  `GSL_RS_W-1:0] xr_rsp,
    /* verilator lint_on UNUSEDSIGNAL */
    output wire                   cp_rsp_pop,
    input  wire                   xr_rbuf_we,
    input  wire [ `GSL_TAG_W-1:0] xr_rbuf_tag,
    input  wire [ `GSL_ROW_W-1:0] xr_rbuf_data,
    // AXI SLAVE, WRITE RESPONSE
    output wire [  `GSL_ID_W-1:0] s_axi_bid,
    output wire [            1:0] s_axi_bresp,
    output wire                   s_axi_bvalid,
    input  wire                   s_axi_bready,
    // AXI SLAVE, READ DATA
    output wire [  `GSL_ID_W-1:0] s_axi_rid,
    output wire [`GSL_DATA_W-1:0] s_axi_rdata,
    output wire [            1:0] s_axi_rresp,
    output wire                   s_axi_rlast,
    output wire                   s_axi_rvalid,
    input  wire                   s_axi_rready,
    // STATUS AND EVENTS
    output wire                   cp_outstanding,
    output wire [            9:0] cp_quar_count,
    output wire                   cp_quar_limit,
    output wire                   cp_timeout,
    output wire                   cp_late_rsp,
    output wire                   cp_unexp_cpl
);

  // SIZES
  // TAGS and LOCAL_ENTRIES must be powers of two with TAGS at least
  // LOCAL_ENTRIES, so a local entry number is TAGS plus its index in the low
  // bits. Only the formal proofs use fewer than 64 local entries.
  localparam ENTRIES = TAGS + LOCAL_ENTRIES;
  localparam TW = $clog2(TAGS);
  localparam LW = $clog2(LOCAL_ENTRIES);
  localparam EW = $clog2(ENTRIES);
  localparam IW = `GSL_ID_W;
  localparam IDS = 1 << ID_BITS;
  localparam [EW-1:0] LOCAL_BASE = TAGS[EW-1:0];
  localparam [`GSL_ENT_W-1:0] LOCAL_PORT_BASE = TAGS[`GSL_ENT_W-1:0];
  localparam [`GSL_TAG_W:0] TAG_LIMIT = TAGS[`GSL_TAG_W:0];

  // LINK RESET
  // The tag snapshot is taken one cycle after link_rst, so that pieces still
  // in the registration stages are seen in registers.
  reg link_reset_late_reg;

  always @(posedge clk) begin
    if (rst) begin
      link_reset_late_reg <= 1'b0;
    end else begin
      link_reset_late_reg <= link_rst;
    end
  end

  // FLAGS
  reg [   TAGS-1:0] outstanding_reg;  // remote tag waits for its response
  reg [   TAGS-1:0] kind_read_reg;
  reg [   TAGS-1:0] quarantined_reg;
  reg [   TAGS-1:0] held_reg;  // kept out of the free list after a link reset
  reg [   TAGS-1:0] parked_reg;  // late response seen, returned by the sweep
  reg [ENTRIES-1:0] done_reg;
  reg [ENTRIES-1:0] head_reg;  // every older entry of its ID list is released
  reg [ENTRIES-1:0] linked_reg;  // a successor is linked behind the entry
  reg [ENTRIES-1:0] gate_reg;  // first read piece of a burst not fully registered
  reg [2*ENTRIES-1:0] status_reg;
  reg [IDS-1:0] write_live_reg;  // the write list of the ID is not empty
  reg [IDS-1:0] read_live_reg;
  reg [IDS-1:0] read_open_reg;  // the ID's newest read burst awaits its last piece

  reg [TAGS-1:0] outstanding_next;
  reg [TAGS-1:0] kind_read_next;
  reg [TAGS-1:0] quarantined_next;
  reg [TAGS-1:0] held_next;
  reg [TAGS-1:0] parked_next;
  reg [ENTRIES-1:0] done_next;
  reg [ENTRIES-1:0] head_next;
  reg [ENTRIES-1:0] linked_next;
  reg [ENTRIES-1:0] gate_next;
  reg [2*ENTRIES-1:0] status_next;
  reg [IDS-1:0] write_live_next;
  reg [IDS-1:0] read_live_next;
  reg [IDS-1:0] read_open_next;

  // ENTRY POOLS
  wire tag_offer_write_valid;
  wire [TW-1:0] tag_offer_write;
  wire tag_offer_read_valid;
  wire [TW-1:0] tag_offer_read;
  wire local_offer_write_valid;
  wire [LW-1:0] local_offer_write;
  wire local_offer_read_valid;
  wire [LW-1:0] local_offer_read;

  wire write_release_valid;
  wire [EW-1:0] write_release_entry;
  wire [IW-1:0] write_release_id;
  wire write_release_linked;
  wire [EW-1:0] write_successor;
  wire write_return_tag;
  wire write_return_local;
  wire data_return_valid;
  wire [EW-1:0] data_return_entry;
  wire data_return_local = data_return_entry >= LOCAL_BASE;
  wire sweep_claim;
  wire sweep_claim_live;
  wire sweep_return_valid;
  wire sweep_return_ready;
  wire [TW-1:0] sweep_tag;

  gsl_cpl_pool #(
      .COUNT(TAGS)
  ) u_tag_pool (
      .clk              (clk),
      .rst              (rst),
      .return_a_valid   (write_return_tag),
      .return_a_index   (write_release_entry[TW-1:0]),
      .return_b_valid   (data_return_valid && !data_return_local),
      .return_b_index   (data_return_entry[TW-1:0]),
      .return_s_valid   (sweep_return_valid),
      .return_s_index   (sweep_tag),
      .return_s_ready   (sweep_return_ready),
      .take_write       (at_wpc_valid && !at_wpc_local),
      .take_read        (at_rpc_valid && !at_rpc_local),
      .offer_write_valid(tag_offer_write_valid),
      .offer_write      (tag_offer_write),
      .offer_read_valid (tag_offer_read_valid),
      .offer_read       (tag_offer_read)
  );

  /* verilator lint_off PINCONNECTEMPTY */
  // Local entries are never held, so the local pool has no sweep return.
  gsl_cpl_pool #(
      .COUNT(LOCAL_ENTRIES)
  ) u_local_pool (
      .clk              (clk),
      .rst              (rst),
      .return_a_valid   (write_return_local),
      .return_a_index   (write_release_entry[LW-1:0]),
      .return_b_valid   (data_return_valid && data_return_local),
      .return_b_index   (data_return_entry[LW-1:0]),
      .return_s_valid   (1'b0),
      .return_s_index   ({LW{1'b0}}),
      .return_s_ready   (),
      .take_write       (at_wpc_valid && at_wpc_local),
      .take_read        (at_rpc_valid && at_rpc_local),
      .offer_write_valid(local_offer_write_valid),
      .offer_write      (local_offer_write),
      .offer_read_valid (local_offer_read_valid),
      .offer_read       (local_offer_read)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign cp_wtag_valid = tag_offer_write_valid;
  assign cp_wtag       = {{(`GSL_ENT_W - TW) {1'b0}}, tag_offer_write};
  assign cp_rtag_valid = tag_offer_read_valid;
  assign cp_rtag       = {{(`GSL_ENT_W - TW) {1'b0}}, tag_offer_read};
  assign cp_wloc_valid = local_offer_write_valid;
  assign cp_wloc       = LOCAL_PORT_BASE + {{(`GSL_ENT_W - LW) {1'b0}}, local_offer_write};
  assign cp_rloc_valid = local_offer_read_valid;
  assign cp_rloc       = LOCAL_PORT_BASE + {{(`GSL_ENT_W - LW) {1'b0}}, local_offer_read};

  // REGISTRATION, FIRST STAGE
  reg write_stage1_valid_reg;
  reg [EW-1:0] write_stage1_entry_reg;
  reg write_stage1_local_reg;
  reg [1:0] write_stage1_status_reg;
  reg [IW-1:0] write_stage1_id_reg;
  reg write_stage1_last_reg;
  reg write_stage1_atomic_reg;
  reg [7:0] write_stage1_rextra_reg;
  reg write_stage1_half_reg;
  reg read_stage1_valid_reg;
  reg [EW-1:0] read_stage1_entry_reg;
  reg read_stage1_local_reg;
  reg [1:0] read_stage1_status_reg;
  reg [IW-1:0] read_stage1_id_reg;
  reg read_stage1_last_reg;
  reg [7:0] read_stage1_addr_reg;
  reg [2:0] read_stage1_size_reg;
  reg [8:0] read_stage1_beats_reg;

  always @(posedge clk) begin
    if (rst) begin
      write_stage1_valid_reg <= 1'b0;
      read_stage1_valid_reg  <= 1'b0;
    end else begin
      write_stage1_valid_reg <= at_wpc_valid;
      read_stage1_valid_reg  <= at_rpc_valid;
    end
  end

  always @(posedge clk) begin
    write_stage1_entry_reg  <= at_wpc_local ? LOCAL_BASE + {{(EW - LW) {1'b0}}, local_offer_write} :
                                              {{(EW - TW) {1'b0}}, tag_offer_write};
    write_stage1_local_reg <= at_wpc_local;
    write_stage1_status_reg <= at_wpc_status;
    write_stage1_id_reg <= at_wpc_id;
    write_stage1_last_reg <= at_wpc_last;
    write_stage1_atomic_reg <= at_wpc_atomic_r;
    write_stage1_rextra_reg <= at_wpc_rextra;
    write_stage1_half_reg <= at_wpc_addr[7];
    read_stage1_entry_reg   <= at_rpc_local ? LOCAL_BASE + {{(EW - LW) {1'b0}}, local_offer_read} :
                                              {{(EW - TW) {1'b0}}, tag_offer_read};
    read_stage1_local_reg <= at_rpc_local;
    read_stage1_status_reg <= at_rpc_status;
    read_stage1_id_reg <= at_rpc_id;
    read_stage1_last_reg <= at_rpc_last;
    read_stage1_addr_reg <= at_rpc_addr;
    read_stage1_size_reg <= at_rpc_size;
    read_stage1_beats_reg <= at_rpc_beats;
  end

  // ID LIST TAILS
  // The read tail word also holds the first entry of the ID's newest burst.
  reg write_stage2_valid_reg;
  reg [EW-1:0] write_stage2_entry_reg;
  reg write_stage2_local_reg;
  reg [1:0] write_stage2_status_reg;
  reg [IW-1:0] write_stage2_id_reg;
  reg write_stage2_forward_reg;
  reg [EW-1:0] write_stage2_forward_tail_reg;
  reg read_stage2_valid_reg;
  reg [EW-1:0] read_stage2_entry_reg;
  reg read_stage2_local_reg;
  reg [1:0] read_stage2_status_reg;
  reg [IW-1:0] read_stage2_id_reg;
  reg read_stage2_last_reg;
  reg read_stage2_forward_reg;
  reg [EW-1:0] read_stage2_forward_tail_reg;
  reg [EW-1:0] read_stage2_forward_first_reg;

  wire [EW-1:0] write_tail_rdata;
  wire [2*EW-1:0] read_tail_rdata;
  wire [EW-1:0] read_burst_first;

  gsl_ram_1r1w #(
      .WIDTH(EW),
      .DEPTH(IDS)
  ) u_write_tail (
      .clk  (clk),
      .we   (write_stage2_valid_reg),
      .waddr(write_stage2_id_reg),
      .wdata(write_stage2_entry_reg),
      .re   (write_stage1_valid_reg),
      .raddr(write_stage1_id_reg),
      .rdata(write_tail_rdata)
  );

  gsl_ram_1r1w #(
      .WIDTH(2 * EW),
      .DEPTH(IDS)
  ) u_read_tail (
      .clk  (clk),
      .we   (read_stage2_valid_reg),
      .waddr(read_stage2_id_reg),
      .wdata({read_burst_first, read_stage2_entry_reg}),
      .re   (read_stage1_valid_reg),
      .raddr(read_stage1_id_reg),
      .rdata(read_tail_rdata)
  );

  // REGISTRATION, SECOND STAGE
  // A tail written by the second stage in the cycle the first stage reads it
  // is forwarded, because the register file returns the old word.
  always @(posedge clk) begin
    if (rst) begin
      write_stage2_valid_reg <= 1'b0;
      read_stage2_valid_reg  <= 1'b0;
    end else begin
      write_stage2_valid_reg <= write_stage1_valid_reg;
      read_stage2_valid_reg  <= read_stage1_valid_reg;
    end
  end

  always @(posedge clk) begin
    write_stage2_entry_reg <= write_stage1_entry_reg;
    write_stage2_local_reg <= write_stage1_local_reg;
    write_stage2_status_reg <= write_stage1_status_reg;
    write_stage2_id_reg <= write_stage1_id_reg;
    write_stage2_forward_reg      <= write_stage2_valid_reg &&
                                     (write_stage2_id_reg == write_stage1_id_reg);
    write_stage2_forward_tail_reg <= write_stage2_entry_reg;
    read_stage2_entry_reg <= read_stage1_entry_reg;
    read_stage2_local_reg <= read_stage1_local_reg;
    read_stage2_status_reg <= read_stage1_status_reg;
    read_stage2_id_reg <= read_stage1_id_reg;
    read_stage2_last_reg <= read_stage1_last_reg;
    read_stage2_forward_reg <= read_stage2_valid_reg && (read_stage2_id_reg == read_stage1_id_reg);
    read_stage2_forward_tail_reg <= read_stage2_entry_reg;
    read_stage2_forward_first_reg <= read_burst_first;
  end

  wire read_release_valid;
  wire [EW-1:0] read_release_entry;
  wire [IW-1:0] read_release_id;
  wire read_release_linked;
  wire [EW-1:0] read_successor;

  wire [EW-1:0] write_prev_tail = write_stage2_forward_reg ? write_stage2_forward_tail_reg :
                                                             write_tail_rdata;
  wire [EW-1:0] read_prev_tail = read_stage2_forward_reg ? read_stage2_forward_tail_reg :
                                                           read_tail_rdata[EW-1:0];
  wire [EW-1:0] read_prev_first = read_stage2_forward_reg ? read_stage2_forward_first_reg :
                                                            read_tail_rdata[2*EW-1:EW];

  // A tail released in this cycle leaves its list empty, so the new piece
  // becomes the head instead of linking behind it.
  wire write_list_live = write_live_reg[write_stage2_id_reg] &&
                         !(write_release_valid && (write_release_entry == write_prev_tail));
  wire read_list_live = read_live_reg[read_stage2_id_reg] &&
                        !(read_release_valid && (read_release_entry == read_prev_tail));
  wire write_link = write_stage2_valid_reg && write_list_live;
  wire read_link = read_stage2_valid_reg && read_list_live;
  wire read_first_piece = !read_open_reg[read_stage2_id_reg];
  assign read_burst_first = read_first_piece ? read_stage2_entry_reg : read_prev_first;
  wire read_ungate = read_stage2_valid_reg && read_stage2_last_reg && !read_first_piece;

  wire write_remote_stage2 = write_stage2_valid_reg && !write_stage2_local_reg;
  wire read_remote_stage2 = read_stage2_valid_reg && !read_stage2_local_reg;
  wire [TW-1:0] write_stage2_tag = write_stage2_entry_reg[TW-1:0];
  wire [TW-1:0] read_stage2_tag = read_stage2_entry_reg[TW-1:0];

  // COMPLETION STAGE
  // One completion a cycle, from RSP ingress or from the sweep (timeout or
  // flush). Tag state is checked again here, in the cycle it is changed.
  reg completion_valid_reg;
  reg completion_sweep_reg;
  reg completion_in_range_reg;
  reg [TW-1:0] completion_tag_reg;
  reg [1:0] completion_status_reg;
  wire [`GSL_TAG_W-1:0] response_tag = xr_rsp[`GSL_RS_TAG];

  assign cp_rsp_pop = xr_rsp_valid && !sweep_claim && !link_rst && !rst;

  always @(posedge clk) begin
    if (rst) begin
      completion_valid_reg <= 1'b0;
    end else if (sweep_claim) begin
      completion_valid_reg <= sweep_claim_live;
    end else begin
      completion_valid_reg <= cp_rsp_pop;
    end
  end

  // The unused status value would reach s_axi as EXOKAY, so it is taken as
  // SLVERR.
  wire [1:0] response_status = (xr_rsp[`GSL_RS_STATUS] == `GSL_ST_EXOKAY) ? `GSL_ST_SLVERR :
                                                                           xr_rsp[`GSL_RS_STATUS];

  always @(posedge clk) begin
    if (sweep_claim) begin
      completion_sweep_reg    <= 1'b1;
      completion_in_range_reg <= 1'b1;
      completion_tag_reg      <= sweep_tag;
      completion_status_reg   <= `GSL_ST_SLVERR;
    end else begin
      completion_sweep_reg    <= 1'b0;
      completion_in_range_reg <= {1'b0, response_tag} < TAG_LIMIT;
      completion_tag_reg      <= response_tag[TW-1:0];
      completion_status_reg   <= response_status;
    end
  end

  wire [EW-1:0] completion_entry = {{(EW - TW) {1'b0}}, completion_tag_reg};
  wire completion_outstanding = outstanding_reg[completion_tag_reg];
  wire completion_held = held_reg[completion_tag_reg];
  wire completion_quarantined = quarantined_reg[completion_tag_reg];
  wire completion_read = kind_read_reg[completion_tag_reg];
  wire completion_head = head_reg[completion_entry];

  wire response_known = completion_valid_reg && completion_in_range_reg && !completion_sweep_reg;
  wire late_held = response_known && completion_held;
  wire late_quarantined = response_known && !completion_held && completion_quarantined;
  wire complete_response = response_known && !completion_held && !completion_quarantined &&
                           completion_outstanding;
  wire complete_sweep = completion_valid_reg && completion_sweep_reg && completion_outstanding;
  wire complete_now = complete_response || complete_sweep;
  wire complete_timeout = complete_sweep && !completion_held;
  wire unexpected = completion_valid_reg && !completion_sweep_reg && !late_held &&
                    !late_quarantined && !complete_response;
  wire [1:0] complete_status = completion_sweep_reg ? `GSL_ST_SLVERR : completion_status_reg;

  // SWEEP
  gsl_cpl_sweep #(
      .TAGS   (TAGS),
      .STAMP_W(STAMP_W)
  ) u_sweep (
      .clk              (clk),
      .rst              (rst),
      .hold_restart     (link_reset_late_reg),
      .cfg_tag_timeout  (cfg_tag_timeout),
      .cfg_reset_quar   (cfg_reset_quar),
      .write_stamp_valid(write_remote_stage2),
      .write_stamp_tag  (write_stage2_tag),
      .read_stamp_valid (read_remote_stage2),
      .read_stamp_tag   (read_stage2_tag),
      .kind_read        (kind_read_reg),
      .outstanding      (outstanding_reg),
      .held             (held_reg),
      .parked           (parked_reg),
      .done             (done_reg[TAGS-1:0]),
      .claim            (sweep_claim),
      .claim_live       (sweep_claim_live),
      .return_valid     (sweep_return_valid),
      .tag              (sweep_tag)
  );

  wire sweep_returned = sweep_return_valid && sweep_return_ready;

  // READY HEADS FROM REGISTRATION
  // A local piece that is done at registration is ready when its list was
  // empty. The last piece of a multi-piece read burst ungates the burst's
  // first piece, which is ready if it already is a completed head.
  wire read_first_ready = head_reg[read_prev_first] &&
                          (done_reg[read_prev_first] ||
                           (complete_now && (completion_entry == read_prev_first)));
  wire read_single_ready = read_stage2_valid_reg && read_first_piece && read_stage2_last_reg &&
                           read_stage2_local_reg && !read_list_live;
  wire write_ready_push = write_stage2_valid_reg && write_stage2_local_reg && !write_list_live;
  wire read_ready_push = read_single_ready || (read_ungate && read_first_ready);
  wire [EW-1:0] read_ready_entry = read_single_ready ? read_stage2_entry_reg : read_prev_first;

  // WRITE RELEASE
  wire atomic_valid;
  wire atomic_pop;
  wire [EW-1:0] atomic_entry;
  wire [IW-1:0] atomic_id;
  wire atomic_half;
  wire [7:0] atomic_rextra;
  wire [1:0] atomic_status;
  wire atomic_zero;
  wire atomic_return;

  gsl_cpl_wrel #(
      .TAGS   (TAGS),
      .ENTRIES(ENTRIES),
      .IDS    (IDS)
  ) u_wrel (
      .clk           (clk),
      .rst           (rst),
      .desc_we       (write_stage1_valid_reg),
      .desc_entry    (write_stage1_entry_reg),
      .desc_id       (write_stage1_id_reg),
      .desc_last     (write_stage1_last_reg),
      .desc_atomic   (write_stage1_atomic_reg),
      .desc_half     (write_stage1_half_reg),
      .desc_rextra   (write_stage1_rextra_reg),
      .link          (write_link),
      .link_tail     (write_prev_tail),
      .link_entry    (write_stage2_entry_reg),
      .done_push     (complete_now && !completion_read && completion_head),
      .done_tag      (completion_tag_reg),
      .ready_push    (write_ready_push),
      .ready_entry   (write_stage2_entry_reg),
      .linked        (linked_reg),
      .done          (done_reg),
      .status        (status_reg),
      .quarantined   (quarantined_reg),
      .held          (held_reg),
      .parked        (parked_reg),
      .complete_now  (complete_now),
      .complete_entry(completion_entry),
      .release_valid (write_release_valid),
      .release_entry (write_release_entry),
      .release_id    (write_release_id),
      .release_linked(write_release_linked),
      .successor     (write_successor),
      .return_tag    (write_return_tag),
      .return_local  (write_return_local),
      .s_axi_bid     (s_axi_bid),
      .s_axi_bresp   (s_axi_bresp),
      .s_axi_bvalid  (s_axi_bvalid),
      .s_axi_bready  (s_axi_bready),
      .atomic_valid  (atomic_valid),
      .atomic_pop    (atomic_pop),
      .atomic_entry  (atomic_entry),
      .atomic_id     (atomic_id),
      .atomic_half   (atomic_half),
      .atomic_rextra (atomic_rextra),
      .atomic_status (atomic_status),
      .atomic_zero   (atomic_zero),
      .atomic_return (atomic_return)
  );

  // READ RELEASE
  wire piece_valid;
  wire piece_pop;
  wire [EW-1:0] piece_entry;
  wire [IW-1:0] piece_id;
  wire piece_last;
  wire [7:0] piece_addr;
  wire [2:0] piece_size;
  wire [8:0] piece_beats;
  wire [1:0] piece_status;
  wire piece_zero;
  wire piece_return;

  gsl_cpl_rrel #(
      .TAGS   (TAGS),
      .ENTRIES(ENTRIES)
  ) u_rrel (
      .clk(clk),
      .rst(rst),
      .desc_we(read_stage1_valid_reg),
      .desc_entry(read_stage1_entry_reg),
      .desc_id(read_stage1_id_reg),
      .desc_last(read_stage1_last_reg),
      .desc_addr(read_stage1_addr_reg),
      .desc_size(read_stage1_size_reg),
      .desc_beats(read_stage1_beats_reg),
      .link(read_link),
      .link_tail(read_prev_tail),
      .link_entry(read_stage2_entry_reg),
      .ungate(read_ungate),
      .ungate_entry(read_prev_first),
      .done_push(complete_now && completion_read && completion_head && !gate_reg[completion_entry]),
      .complete_read(complete_now && completion_read),
      .complete_tag(completion_tag_reg),
      .ready_push(read_ready_push),
      .ready_entry(read_ready_entry),
      .linked(linked_reg),
      .done(done_reg),
      .gate(gate_reg),
      .status(status_reg),
      .quarantined(quarantined_reg),
      .held(held_reg),
      .parked(parked_reg),
      .complete_now(complete_now),
      .complete_entry(completion_entry),
      .release_valid(read_release_valid),
      .release_entry(read_release_entry),
      .release_id(read_release_id),
      .release_linked(read_release_linked),
      .successor(read_successor),
      .piece_valid(piece_valid),
      .piece_pop(piece_pop),
      .piece_entry(piece_entry),
      .piece_id(piece_id),
      .piece_last(piece_last),
      .piece_addr(piece_addr),
      .piece_size(piece_size),
      .piece_beats(piece_beats),
      .piece_status(piece_status),
      .piece_zero(piece_zero),
      .piece_return(piece_return)
  );

  // READ DATA
  gsl_cpl_rdata #(
      .TAGS(TAGS),
      .EW  (EW)
  ) u_rdata (
      .clk          (clk),
      .rst          (rst),
      .piece_valid  (piece_valid),
      .piece_pop    (piece_pop),
      .piece_entry  (piece_entry),
      .piece_id     (piece_id),
      .piece_last   (piece_last),
      .piece_addr   (piece_addr),
      .piece_size   (piece_size),
      .piece_beats  (piece_beats),
      .piece_status (piece_status),
      .piece_zero   (piece_zero),
      .piece_return (piece_return),
      .atomic_valid (atomic_valid),
      .atomic_pop   (atomic_pop),
      .atomic_entry (atomic_entry),
      .atomic_id    (atomic_id),
      .atomic_half  (atomic_half),
      .atomic_rextra(atomic_rextra),
      .atomic_status(atomic_status),
      .atomic_zero  (atomic_zero),
      .atomic_return(atomic_return),
      .xr_rbuf_we   (xr_rbuf_we),
      .xr_rbuf_tag  (xr_rbuf_tag),
      .xr_rbuf_data (xr_rbuf_data),
      .return_valid (data_return_valid),
      .return_entry (data_return_entry),
      .s_axi_rid    (s_axi_rid),
      .s_axi_rdata  (s_axi_rdata),
      .s_axi_rresp  (s_axi_rresp),
      .s_axi_rlast  (s_axi_rlast),
      .s_axi_rvalid (s_axi_rvalid),
      .s_axi_rready (s_axi_rready)
  );

  // FLAG UPDATE
  always @(*) begin
    outstanding_next = outstanding_reg;
    kind_read_next   = kind_read_reg;
    quarantined_next = quarantined_reg;
    held_next        = held_reg;
    parked_next      = parked_reg;
    done_next        = done_reg;
    head_next        = head_reg;
    linked_next      = linked_reg;
    gate_next        = gate_reg;
    status_next      = status_reg;
    write_live_next  = write_live_reg;
    read_live_next   = read_live_reg;
    read_open_next   = read_open_reg;

    // completions
    if (complete_now) begin
      outstanding_next[completion_tag_reg] = 1'b0;
      done_next[completion_entry]          = 1'b1;
      status_next[2*completion_entry+:2]   = complete_status;
    end
    if (complete_timeout) begin
      quarantined_next[completion_tag_reg] = 1'b1;
    end
    if (late_quarantined) begin
      quarantined_next[completion_tag_reg] = 1'b0;
      parked_next[completion_tag_reg]      = 1'b1;
    end

    // sweep returns
    if (sweep_returned) begin
      parked_next[sweep_tag] = 1'b0;
      held_next[sweep_tag]   = 1'b0;
    end

    // releases
    if (write_release_valid) begin
      done_next[write_release_entry]   = 1'b0;
      head_next[write_release_entry]   = 1'b0;
      linked_next[write_release_entry] = 1'b0;
      if (write_release_linked) begin
        head_next[write_successor] = 1'b1;
      end else begin
        write_live_next[write_release_id] = 1'b0;
      end
    end
    if (read_release_valid) begin
      done_next[read_release_entry]   = 1'b0;
      head_next[read_release_entry]   = 1'b0;
      linked_next[read_release_entry] = 1'b0;
      if (read_release_linked) begin
        head_next[read_successor] = 1'b1;
      end else begin
        read_live_next[read_release_id] = 1'b0;
      end
    end

    // registrations, after the releases so a new piece keeps its list live
    if (write_stage2_valid_reg) begin
      write_live_next[write_stage2_id_reg] = 1'b1;
      if (write_list_live) begin
        linked_next[write_prev_tail] = 1'b1;
      end else begin
        head_next[write_stage2_entry_reg] = 1'b1;
      end
      if (write_stage2_local_reg) begin
        done_next[write_stage2_entry_reg]        = 1'b1;
        status_next[2*write_stage2_entry_reg+:2] = write_stage2_status_reg;
      end else begin
        outstanding_next[write_stage2_tag] = 1'b1;
        kind_read_next[write_stage2_tag]   = 1'b0;
      end
    end
    if (read_stage2_valid_reg) begin
      read_live_next[read_stage2_id_reg] = 1'b1;
      read_open_next[read_stage2_id_reg] = !read_stage2_last_reg;
      gate_next[read_stage2_entry_reg]   = read_first_piece && !read_stage2_last_reg;
      if (read_ungate) begin
        gate_next[read_prev_first] = 1'b0;
      end
      if (read_list_live) begin
        linked_next[read_prev_tail] = 1'b1;
      end else begin
        head_next[read_stage2_entry_reg] = 1'b1;
      end
      if (read_stage2_local_reg) begin
        done_next[read_stage2_entry_reg]        = 1'b1;
        status_next[2*read_stage2_entry_reg+:2] = read_stage2_status_reg;
      end else begin
        outstanding_next[read_stage2_tag] = 1'b1;
        kind_read_next[read_stage2_tag]   = 1'b1;
      end
    end

    // link reset snapshot
    if (link_reset_late_reg) begin
      held_next = held_next | outstanding_next | quarantined_next;
      if (write_stage1_valid_reg && !write_stage1_local_reg) begin
        held_next[write_stage1_entry_reg[TW-1:0]] = 1'b1;
      end
      if (read_stage1_valid_reg && !read_stage1_local_reg) begin
        held_next[read_stage1_entry_reg[TW-1:0]] = 1'b1;
      end
      quarantined_next = {TAGS{1'b0}};
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      outstanding_reg <= {TAGS{1'b0}};
      kind_read_reg   <= {TAGS{1'b0}};
      quarantined_reg <= {TAGS{1'b0}};
      held_reg        <= {TAGS{1'b0}};
      parked_reg      <= {TAGS{1'b0}};
      done_reg        <= {ENTRIES{1'b0}};
      head_reg        <= {ENTRIES{1'b0}};
      linked_reg      <= {ENTRIES{1'b0}};
      gate_reg        <= {ENTRIES{1'b0}};
      status_reg      <= {(2 * ENTRIES) {1'b0}};
      write_live_reg  <= {IDS{1'b0}};
      read_live_reg   <= {IDS{1'b0}};
      read_open_reg   <= {IDS{1'b0}};
    end else begin
      outstanding_reg <= outstanding_next;
      kind_read_reg   <= kind_read_next;
      quarantined_reg <= quarantined_next;
      held_reg        <= held_next;
      parked_reg      <= parked_next;
      done_reg        <= done_next;
      head_reg        <= head_next;
      linked_reg      <= linked_next;
      gate_reg        <= gate_next;
      status_reg      <= status_next;
      write_live_reg  <= write_live_next;
      read_live_reg   <= read_live_next;
      read_open_reg   <= read_open_next;
    end
  end

  // STATUS AND EVENTS
  reg [9:0] quar_count_reg;
  reg [9:0] quar_count_next;
  reg quar_over_reg;
  reg quar_limit_reg;
  reg timeout_reg;
  reg late_reg;
  reg unexpected_reg;
  reg outstanding_any_reg;

  // The limit is raised once as the count reaches the threshold, also when
  // the threshold is written down to or below a count already held.
  always @* begin
    quar_count_next = quar_count_reg;
    if (link_reset_late_reg) begin
      quar_count_next = 10'd0;
    end else if (complete_timeout) begin
      quar_count_next = quar_count_reg + 10'd1;
    end else if (late_quarantined) begin
      quar_count_next = quar_count_reg - 10'd1;
    end
  end

  wire quar_over = (cfg_quar_thresh != 10'd0) && (quar_count_next >= cfg_quar_thresh);

  always @(posedge clk) begin
    if (rst) begin
      quar_count_reg      <= 10'd0;
      quar_over_reg       <= 1'b0;
      quar_limit_reg      <= 1'b0;
      timeout_reg         <= 1'b0;
      late_reg            <= 1'b0;
      unexpected_reg      <= 1'b0;
      outstanding_any_reg <= 1'b0;
    end else begin
      quar_count_reg <= quar_count_next;
      quar_over_reg  <= quar_over;
      quar_limit_reg <= quar_over && !quar_over_reg;
      timeout_reg <= complete_timeout;
      late_reg <= late_held || late_quarantined;
      unexpected_reg <= unexpected;
      outstanding_any_reg <= |outstanding_reg;
    end
  end

  assign cp_outstanding = outstanding_any_reg;
  assign cp_quar_count  = quar_count_reg;
  assign cp_quar_limit  = quar_limit_reg;
  assign cp_timeout     = timeout_reg;
  assign cp_late_rsp    = late_reg;
  assign cp_unexp_cpl   = unexpected_reg;

endmodule
