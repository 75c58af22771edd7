// Per-source lists of issued writes, so that each B finds its write without a search.
`include "gsl_defs.vh"
module gsl_rx_exec_bord #(
    parameter SLOTS = 64,
    parameter SW    = 6
) (
    input  wire                          clk,
    input  wire                          rst,
    // ISSUED WRITES
    input  wire                          issue_valid,
    input  wire [                SW-1:0] issue_slot,
    input  wire [      `GSL_AGENT_W-1:0] issue_src,
    input  wire [SLOTS*`GSL_AGENT_W-1:0] src_flat,
    // AXI MASTER, WRITE RESPONSE
    input  wire [        `GSL_MID_W-1:0] m_axi_bid,
    input  wire [                   1:0] m_axi_bresp,
    input  wire                          m_axi_bvalid,
    output wire                          m_axi_bready,
    // COMPLETED WRITES
    output wire                          done_valid,
    output wire [                SW-1:0] done_slot,
    output wire [                   1:0] done_status
);

  localparam SOURCES = 1 << `GSL_AGENT_W;
  localparam EW = 2 * SW;
  localparam LANES = 8;  // list entries per table row
  localparam LW = 3;
  localparam ROWS = SOURCES / LANES;
  localparam RW = `GSL_AGENT_W - LW;

  // Each source's entry in the list table holds its head and tail slot. A list
  // is empty when its tail slot is not linked or belongs to another source, so
  // the table needs no reset. Eight entries share a row, giving the table a
  // macro shape, and a row is always written whole.
  // A row that was never written reads as zeros, so that a source's first
  // append sees a definite tail and is not left unknown in four-state
  // simulation. One reset bit per row marks the rows written.
  reg  [       SLOTS-1:0] linked_reg;
  reg  [        ROWS-1:0] written_reg;
  reg  [          SW-1:0] next_reg                                  [0:SLOTS-1];

  // EVENT ONE, TABLE READ
  reg                     append_valid_reg;
  reg  [          SW-1:0] append_slot_reg;
  reg  [`GSL_AGENT_W-1:0] append_src_reg;
  reg                     b_valid_reg;
  reg  [`GSL_AGENT_W-1:0] b_src_reg;
  reg  [             1:0] b_status_reg;

  // EVENT TWO, LIST UPDATE
  reg                     ev_valid_reg;
  reg                     ev_append_reg;
  reg  [`GSL_AGENT_W-1:0] ev_src_reg;
  reg  [          SW-1:0] ev_slot_reg;
  reg  [             1:0] ev_status_reg;
  reg                     ev_written_reg;

  // LAST TABLE WRITE, FOR THE READ THAT MISSED IT
  reg                     last_valid_reg;
  reg  [          RW-1:0] last_row_reg;
  reg  [    LANES*EW-1:0] last_data_reg;

  // B INPUT
  // Appends go first. A B waits in its register while an append takes the table.
  wire                    b_take = b_valid_reg && !append_valid_reg;

  assign m_axi_bready = !rst && (!b_valid_reg || b_take);

  wire b_fire = m_axi_bvalid && m_axi_bready;

  always @(posedge clk) begin
    if (rst) begin
      append_valid_reg <= 1'b0;
      b_valid_reg      <= 1'b0;
    end else begin
      append_valid_reg <= issue_valid;
      if (b_fire) begin
        b_valid_reg <= 1'b1;
      end else if (b_take) begin
        b_valid_reg <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (issue_valid) begin
      append_slot_reg <= issue_slot;
      append_src_reg  <= issue_src;
    end
    if (b_fire) begin
      b_src_reg    <= m_axi_bid[`GSL_AGENT_W-1:0];
      b_status_reg <= m_axi_bresp[1] ? m_axi_bresp : `GSL_ST_OKAY;
    end
  end

  // LIST TABLE
  wire                    ev_start = append_valid_reg || b_take;
  wire [`GSL_AGENT_W-1:0] read_src = append_valid_reg ? append_src_reg : b_src_reg;
  wire [    LANES*EW-1:0] table_rdata;
  wire [    LANES*EW-1:0] table_wdata;
  wire [          RW-1:0] ev_row = ev_src_reg[`GSL_AGENT_W-1:LW];
  wire [          LW-1:0] ev_lane = ev_src_reg[LW-1:0];

  gsl_ram_1r1w #(
      .WIDTH(LANES * EW),
      .DEPTH(ROWS)
  ) u_table (
      .clk  (clk),
      .we   (ev_valid_reg),
      .waddr(ev_row),
      .wdata(table_wdata),
      .re   (ev_start),
      .raddr(read_src[`GSL_AGENT_W-1:LW]),
      .rdata(table_rdata)
  );

  always @(posedge clk) begin
    if (rst) begin
      ev_valid_reg <= 1'b0;
    end else begin
      ev_valid_reg <= ev_start;
    end
  end

  always @(posedge clk) begin
    if (ev_start) begin
      ev_append_reg  <= append_valid_reg;
      ev_src_reg     <= read_src;
      ev_slot_reg    <= append_slot_reg;
      ev_status_reg  <= b_status_reg;
      ev_written_reg <= written_reg[read_src[`GSL_AGENT_W-1:LW]];
    end
  end

  // LIST UPDATE
  // The row written in the previous cycle is not yet visible to the read, nor
  // to its written bit.
  wire [LANES*EW-1:0] row_data = (last_valid_reg && (last_row_reg == ev_row)) ? last_data_reg :
      (table_rdata & {(LANES * EW) {ev_written_reg}});
  wire [EW-1:0] entry = row_data[ev_lane*EW+:EW];
  wire [EW-1:0] entry_next;
  wire [SW-1:0] head = entry[SW-1:0];
  wire [SW-1:0] tail = entry[EW-1:SW];
  wire tail_owned = linked_reg[tail] && (src_flat[tail*`GSL_AGENT_W+:`GSL_AGENT_W] == ev_src_reg);
  wire do_append = ev_valid_reg && ev_append_reg;
  wire do_pop = ev_valid_reg && !ev_append_reg;

  assign entry_next = ev_append_reg ? (tail_owned ? {ev_slot_reg, head} : {ev_slot_reg, ev_slot_reg}) :
      {tail, next_reg[head]};

  integer lane;
  reg [LANES*EW-1:0] row_next;

  always @(*) begin
    row_next = row_data;
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      if (ev_lane == lane[LW-1:0]) begin
        row_next[lane*EW+:EW] = entry_next;
      end
    end
  end

  assign table_wdata = row_next;

  always @(posedge clk) begin
    if (rst) begin
      linked_reg     <= {SLOTS{1'b0}};
      written_reg    <= {ROWS{1'b0}};
      last_valid_reg <= 1'b0;
    end else begin
      if (ev_valid_reg) begin
        written_reg[ev_row] <= 1'b1;
      end
      if (do_append) begin
        linked_reg[ev_slot_reg] <= 1'b1;
      end
      if (do_pop) begin
        linked_reg[head] <= 1'b0;
      end
      last_valid_reg <= ev_valid_reg;
    end
  end

  always @(posedge clk) begin
    if (do_append && tail_owned) begin
      next_reg[tail] <= ev_slot_reg;
    end
    if (ev_valid_reg) begin
      last_row_reg  <= ev_row;
      last_data_reg <= table_wdata;
    end
  end

  assign done_valid  = do_pop;
  assign done_slot   = head;
  assign done_status = ev_status_reg;

  // verilator lint_off UNUSEDSIGNAL
  wire unused_bid = m_axi_bid[`GSL_MID_W-1];
  // verilator lint_on UNUSEDSIGNAL

endmodule
