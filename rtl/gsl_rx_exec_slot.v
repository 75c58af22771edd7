// Completer operation slots: records, allocation, completion marks and ageing.
`include "gsl_defs.vh"
module gsl_rx_exec_slot #(
    parameter SLOTS = 64,
    parameter SW    = 6,
    parameter MARKS = 3
) (
    input  wire                          clk,
    input  wire                          rst,
    input  wire                          link_rst,
    input  wire [                  23:0] now,          // free-running cycle count
    input  wire [                  15:0] lifetime,     // units of 256 cycles
    // ALLOCATION
    output wire                          free_ok,
    output wire [                SW-1:0] free_slot,
    input  wire                          alloc,
    input  wire [        `GSL_TAG_W-1:0] alloc_tag,
    input  wire [      `GSL_AGENT_W-1:0] alloc_src,
    // COMPLETION MARKS
    input  wire [             MARKS-1:0] mark_valid,
    input  wire [          MARKS*SW-1:0] mark_slot,
    input  wire [           MARKS*2-1:0] mark_status,
    input  wire [             SLOTS-1:0] remark,       // marked again after a link reset
    output wire [             SLOTS-1:0] done,
    input  wire                          take,
    input  wire [                SW-1:0] take_slot,
    // RECORD READ
    input  wire [                SW-1:0] rec_slot,
    output wire [        `GSL_TAG_W-1:0] rec_tag,
    output wire [      `GSL_AGENT_W-1:0] rec_src,
    output wire [                   1:0] rec_status,
    output wire                          rec_stale,    // dead or past its lifetime
    // RELEASE AND STATE
    input  wire [             SLOTS-1:0] release_map,
    output wire [             SLOTS-1:0] dead,
    output wire [SLOTS*`GSL_AGENT_W-1:0] src_flat
);

  reg [SLOTS-1:0] busy_reg;
  reg [SLOTS-1:0] done_reg;
  reg [SLOTS-1:0] dead_reg;
  reg [SLOTS-1:0] expired_reg;
  reg free_ok_reg;
  reg [SW-1:0] free_slot_reg;
  reg [SW-1:0] sweep_reg;

  reg [`GSL_TAG_W-1:0] tag_reg[0:SLOTS-1];
  reg [`GSL_AGENT_W-1:0] src_reg[0:SLOTS-1];
  reg [1:0] status_reg[0:SLOTS-1];

  integer slot;
  integer port;

  // ALLOCATION
  // The next free slot is searched in busy_reg rather than busy_next, because
  // the release map comes late from the calendar grant. A slot released in
  // this cycle is found one cycle later.
  wire [SLOTS-1:0] alloc_map = alloc ? ({{SLOTS - 1{1'b0}}, 1'b1} << free_slot_reg) : {SLOTS{1'b0}};
  wire [SLOTS-1:0] busy_next = (busy_reg & ~release_map) | alloc_map;
  wire [SLOTS-1:0] free_first;
  wire [SW-1:0] free_index;
  wire free_any;

  gsl_rx_exec_ffs #(
      .W (SLOTS),
      .IW(SW)
  ) u_free (
      .vec  (~(busy_reg | alloc_map)),
      .first(free_first),
      .index(free_index),
      .any  (free_any)
  );

  always @(posedge clk) begin
    if (rst) begin
      busy_reg      <= {SLOTS{1'b0}};
      free_ok_reg   <= 1'b0;
      free_slot_reg <= {SW{1'b0}};
    end else begin
      busy_reg      <= busy_next;
      free_ok_reg   <= free_any;
      free_slot_reg <= free_index;
    end
  end

  always @(posedge clk) begin
    if (alloc) begin
      tag_reg[free_slot_reg] <= alloc_tag;
      src_reg[free_slot_reg] <= alloc_src;
    end
    for (port = 0; port < MARKS; port = port + 1) begin
      if (mark_valid[port]) begin
        status_reg[mark_slot[port*SW+:SW]] <= mark_status[port*2+:2];
      end
    end
  end

  assign free_ok   = free_ok_reg;
  assign free_slot = free_slot_reg;

  // COMPLETION MARKS
  reg [SLOTS-1:0] mark_map;

  always @(*) begin
    mark_map = remark;
    for (port = 0; port < MARKS; port = port + 1) begin
      if (mark_valid[port]) begin
        mark_map = mark_map | ({{SLOTS - 1{1'b0}}, 1'b1} << mark_slot[port*SW+:SW]);
      end
    end
  end

  wire [SLOTS-1:0] take_map = take ? ({{SLOTS - 1{1'b0}}, 1'b1} << take_slot) : {SLOTS{1'b0}};

  always @(posedge clk) begin
    if (rst) begin
      done_reg <= {SLOTS{1'b0}};
    end else begin
      done_reg <= (done_reg & ~take_map) | mark_map;
    end
  end

  assign done = done_reg;

  // DEAD OPERATIONS
  // A link reset kills every slot in use. A slot allocated later starts live.
  always @(posedge clk) begin
    if (rst) begin
      dead_reg <= {SLOTS{1'b0}};
    end else if (link_rst) begin
      dead_reg <= (dead_reg & ~alloc_map) | busy_reg;
    end else begin
      dead_reg <= dead_reg & ~alloc_map;
    end
  end

  assign dead = dead_reg;

  // LIFETIME SWEEP
  // One slot is checked per cycle, at full cycle resolution. The age is kept
  // modulo 2^24 cycles, so the expired flag is sticky and cannot wrap back to
  // young; the largest lifetime plus one sweep round stays below 2^24.
  wire [SW-1:0] sweep_next = (sweep_reg == SLOTS[SW-1:0] - 1'b1) ? {SW{1'b0}} : sweep_reg + 1'b1;
  wire [  23:0] sweep_stamp;
  reg           sweep_fresh_reg;

  // The stamp of the next slot is read a cycle ahead. A slot allocated in
  // that cycle reads its old stamp, so it is skipped for this round.
  gsl_ram_1r1w #(
      .WIDTH(24),
      .DEPTH(SLOTS)
  ) u_stamp (
      .clk  (clk),
      .we   (alloc),
      .waddr(free_slot_reg),
      .wdata(now),
      .re   (1'b1),
      .raddr(sweep_next),
      .rdata(sweep_stamp)
  );

  wire [23:0] sweep_age = now - sweep_stamp;
  wire sweep_old = busy_reg[sweep_reg] && !sweep_fresh_reg && (sweep_age >= {lifetime, 8'd0});

  always @(posedge clk) begin
    if (rst) begin
      sweep_reg       <= {SW{1'b0}};
      sweep_fresh_reg <= 1'b0;
      expired_reg     <= {SLOTS{1'b0}};
    end else begin
      sweep_reg       <= sweep_next;
      sweep_fresh_reg <= alloc && (free_slot_reg == sweep_next);
      for (slot = 0; slot < SLOTS; slot = slot + 1) begin
        if (alloc_map[slot]) begin
          expired_reg[slot] <= 1'b0;
        end else if (sweep_old && (sweep_reg == slot[SW-1:0])) begin
          expired_reg[slot] <= 1'b1;
        end
      end
    end
  end

  // RECORD READ
  assign rec_tag    = tag_reg[rec_slot];
  assign rec_src    = src_reg[rec_slot];
  assign rec_status = status_reg[rec_slot];
  assign rec_stale  = dead_reg[rec_slot] || expired_reg[rec_slot];

  genvar flat;
  generate
    for (flat = 0; flat < SLOTS; flat = flat + 1) begin : g_src
      assign src_flat[flat*`GSL_AGENT_W+:`GSL_AGENT_W] = src_reg[flat];
    end
  endgenerate

  // verilator lint_off UNUSEDSIGNAL
  wire unused_first = ^free_first;
  // verilator lint_on UNUSEDSIGNAL

endmodule
