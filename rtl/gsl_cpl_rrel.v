// Read release: per-ID list heads to read pieces, one burst at a time.
`include "gsl_defs.vh"
module gsl_cpl_rrel #(
    parameter TAGS    = 512,
    parameter ENTRIES = TAGS + `GSL_LOCAL_ENTRIES,
    parameter EW      = $clog2(ENTRIES),
    parameter TW      = $clog2(TAGS)
) (
    input  wire                 clk,
    input  wire                 rst,
    // DESCRIPTORS
    input  wire                 desc_we,
    input  wire [       EW-1:0] desc_entry,
    input  wire [`GSL_ID_W-1:0] desc_id,
    input  wire                 desc_last,
    input  wire [          7:0] desc_addr,
    input  wire [          2:0] desc_size,
    input  wire [          8:0] desc_beats,
    // LINKS
    input  wire                 link,
    input  wire [       EW-1:0] link_tail,
    input  wire [       EW-1:0] link_entry,
    input  wire                 ungate,
    input  wire [       EW-1:0] ungate_entry,
    // READY HEADS
    input  wire                 done_push,       // a completed read that is a ready head
    input  wire                 complete_read,
    input  wire [       TW-1:0] complete_tag,
    input  wire                 ready_push,
    input  wire [       EW-1:0] ready_entry,
    // ENTRY STATE
    input  wire [  ENTRIES-1:0] linked,
    input  wire [  ENTRIES-1:0] done,
    input  wire [  ENTRIES-1:0] gate,
    input  wire [2*ENTRIES-1:0] status,
    input  wire [     TAGS-1:0] quarantined,
    input  wire [     TAGS-1:0] held,
    input  wire [     TAGS-1:0] parked,
    input  wire                 complete_now,
    input  wire [       EW-1:0] complete_entry,
    // RELEASE
    output wire                 release_valid,
    output wire [       EW-1:0] release_entry,
    output wire [`GSL_ID_W-1:0] release_id,
    output wire                 release_linked,
    output wire [       EW-1:0] successor,
    // PIECES
    output wire                 piece_valid,
    input  wire                 piece_pop,
    output wire [       EW-1:0] piece_entry,
    output wire [`GSL_ID_W-1:0] piece_id,
    output wire                 piece_last,
    output wire [          7:0] piece_addr,
    output wire [          2:0] piece_size,
    output wire [          8:0] piece_beats,
    output wire [          1:0] piece_status,
    output wire                 piece_zero,
    output wire                 piece_return
);

  localparam IW = `GSL_ID_W;
  localparam DESC_W = IW + 21;
  localparam PIECE_W = EW + IW + 25;
  localparam [EW-1:0] LOCAL_BASE = TAGS[EW-1:0];
  localparam [2:0] QUEUE_DEPTH = 3'd4;

  // BURST STATE
  // Once a burst has started, only its own next piece is taken, so bursts
  // never interleave on R. Every piece is registered by then, so the wait is
  // for completions only.
  reg burst_open_reg;
  reg await_valid_reg;  // the next piece of the open burst is not done yet
  reg [EW-1:0] await_entry_reg;

  wire [EW-1:0] complete_tag_entry = {{(EW - TW) {1'b0}}, complete_tag};
  wire complete_awaited = complete_read && await_valid_reg && (await_entry_reg == complete_tag_entry);

  // RELEASE QUEUES
  wire chain_valid;
  wire [EW-1:0] chain_head;
  reg chain_push;
  reg [EW-1:0] chain_data;
  wire done_valid;
  wire [TW-1:0] done_head;
  wire ready_valid;
  wire [EW-1:0] ready_head;
  reg chain_pop;
  reg done_pop;
  reg ready_pop;

  /* verilator lint_off PINCONNECTEMPTY */
  // The chain never holds more than two entries, so its count is not needed.
  gsl_cpl_regq #(
      .WIDTH(EW),
      .DEPTH(2)
  ) u_chain (
      .clk       (clk),
      .rst       (rst),
      .push      (chain_push),
      .push_data (chain_data),
      .pop       (chain_pop),
      .head_valid(chain_valid),
      .head_data (chain_head),
      .count     ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  gsl_cpl_fifo #(
      .WIDTH(TW),
      .DEPTH(TAGS)
  ) u_done (
      .clk       (clk),
      .rst       (rst),
      .push      (done_push && !complete_awaited),
      .push_data (complete_tag),
      .pop       (done_pop),
      .head_valid(done_valid),
      .head_data (done_head)
  );

  gsl_cpl_fifo #(
      .WIDTH(EW),
      .DEPTH(ENTRIES)
  ) u_ready (
      .clk       (clk),
      .rst       (rst),
      .push      (ready_push),
      .push_data (ready_entry),
      .pop       (ready_pop),
      .head_valid(ready_valid),
      .head_data (ready_head)
  );

  // SELECT
  // One piece every other cycle at most, so the burst state is known before
  // the next selection.
  reg           release_valid_reg;
  reg  [EW-1:0] release_entry_reg;
  reg           forward_reg;
  reg  [EW-1:0] forward_entry_reg;
  reg           prefer_ready_reg;
  reg           select_go;
  reg  [EW-1:0] select_entry;
  wire [   2:0] piece_count;
  wire          room = !release_valid_reg && (piece_count < QUEUE_DEPTH);
  wire          use_ready = ready_valid && (prefer_ready_reg || !done_valid);

  always @(*) begin
    chain_pop    = 1'b0;
    ready_pop    = 1'b0;
    done_pop     = 1'b0;
    select_go    = 1'b0;
    select_entry = chain_head;
    if (room) begin
      if (chain_valid) begin
        chain_pop = 1'b1;
        select_go = 1'b1;
      end else if (!burst_open_reg && use_ready) begin
        ready_pop    = 1'b1;
        select_go    = 1'b1;
        select_entry = ready_head;
      end else if (!burst_open_reg && done_valid) begin
        done_pop     = 1'b1;
        select_go    = 1'b1;
        select_entry = {{(EW - TW) {1'b0}}, done_head};
      end
    end
  end

  // DESCRIPTORS AND LINKS
  wire [DESC_W-1:0] desc;
  wire [    EW-1:0] next_rdata;

  gsl_ram_1r1w #(
      .WIDTH(DESC_W),
      .DEPTH(ENTRIES)
  ) u_desc (
      .clk  (clk),
      .we   (desc_we),
      .waddr(desc_entry),
      .wdata({desc_id, desc_last, desc_addr, desc_size, desc_beats}),
      .re   (select_go),
      .raddr(select_entry),
      .rdata(desc)
  );

  gsl_ram_1r1w #(
      .WIDTH(EW),
      .DEPTH(ENTRIES)
  ) u_next (
      .clk  (clk),
      .we   (link),
      .waddr(link_tail),
      .wdata(link_entry),
      .re   (select_go),
      .raddr(select_entry),
      .rdata(next_rdata)
  );

  always @(posedge clk) begin
    if (rst) begin
      release_valid_reg <= 1'b0;
      prefer_ready_reg  <= 1'b0;
    end else begin
      release_valid_reg <= select_go;
      if (ready_pop || done_pop) begin
        prefer_ready_reg <= done_pop;
      end
    end
  end

  always @(posedge clk) begin
    release_entry_reg <= select_entry;
    forward_reg       <= link && (link_tail == select_entry);
    forward_entry_reg <= link_entry;
  end

  // RELEASE
  wire release_last = desc[20];
  wire [1:0] release_status = status[2*release_entry_reg+:2];
  wire release_remote = release_entry_reg < LOCAL_BASE;
  wire [TW-1:0] release_tag = release_entry_reg[TW-1:0];
  wire tag_free = !quarantined[release_tag] && !held[release_tag] && !parked[release_tag];
  wire status_okay = (release_status == `GSL_ST_OKAY);
  wire zero = !release_remote || !status_okay;
  wire return_after = !release_remote || status_okay || tag_free;
  wire successor_done = done[successor] || (complete_now && (complete_entry == successor));
  wire successor_gated = gate[successor] && !(ungate && (ungate_entry == successor));
  wire chain_found = release_valid_reg && release_linked && successor_done && !successor_gated;
  wire await_found = release_valid_reg && release_linked && !release_last && !successor_done;

  assign release_valid  = release_valid_reg;
  assign release_entry  = release_entry_reg;
  assign release_id     = desc[DESC_W-1:21];
  assign release_linked = linked[release_entry_reg];
  assign successor      = forward_reg ? forward_entry_reg : next_rdata;

  always @(*) begin
    chain_push = chain_found || complete_awaited;
    chain_data = chain_found ? successor : complete_tag_entry;
  end

  always @(posedge clk) begin
    if (rst) begin
      burst_open_reg  <= 1'b0;
      await_valid_reg <= 1'b0;
    end else begin
      if (release_valid_reg) begin
        burst_open_reg <= !release_last;
      end
      if (await_found) begin
        await_valid_reg <= 1'b1;
      end else if (complete_awaited) begin
        await_valid_reg <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (await_found) begin
      await_entry_reg <= successor;
    end
  end

  // PIECE QUEUE
  wire [PIECE_W-1:0] piece_head;

  gsl_cpl_regq #(
      .WIDTH(PIECE_W),
      .DEPTH(QUEUE_DEPTH)
  ) u_piece_queue (
      .clk(clk),
      .rst(rst),
      .push(release_valid_reg),
      .push_data({
        release_entry_reg, release_id, release_last, desc[19:0], release_status, zero, return_after
      }),
      .pop(piece_pop),
      .head_valid(piece_valid),
      .head_data(piece_head),
      .count(piece_count)
  );

  assign piece_entry  = piece_head[PIECE_W-1:PIECE_W-EW];
  assign piece_id     = piece_head[IW+24:25];
  assign piece_last   = piece_head[24];
  assign piece_addr   = piece_head[23:16];
  assign piece_size   = piece_head[15:13];
  assign piece_beats  = piece_head[12:4];
  assign piece_status = piece_head[3:2];
  assign piece_zero   = piece_head[1];
  assign piece_return = piece_head[0];

endmodule
