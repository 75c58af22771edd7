// Atomic engine: address hazard table and locked read-modify-write on m_axi.
`include "gsl_defs.vh"
module gsl_atomic #(
    parameter ENTRIES = 32,
    parameter EW      = 5,
    parameter SLOTS   = 64,
    parameter SW      = 6
) (
    input  wire                    clk,
    input  wire                    rst,
    // RESERVATION AT POP
    output wire                    room,
    input  wire                    reserve,
    input  wire                    unreserve,      // a reserved atomic was refused
    // ALLOCATION AT THE DECISION
    input  wire                    alloc,
    input  wire [          SW-1:0] alloc_slot,
    input  wire [`GSL_RADDR_W-1:0] alloc_addr,
    input  wire [             1:0] alloc_kind,
    input  wire [             2:0] alloc_op,
    input  wire                    alloc_size64,
    input  wire                    alloc_endian,
    input  wire                    alloc_coh,
    output wire [          EW-1:0] alloc_entry,
    // OPERAND FROM THE DAT ROW
    input  wire                    operand_we,
    input  wire [          EW-1:0] operand_entry,
    input  wire [           127:0] operand_data,
    // PASS OF THE WRITE LANE AW STAGE
    input  wire                    pass,
    input  wire                    pass_dead,
    input  wire [          EW-1:0] pass_entry,
    // COMPLETER WRITES ON M_AXI
    input  wire                    wr_issue,
    input  wire [          SW-1:0] wr_issue_slot,
    input  wire                    wr_bdone,
    input  wire [          SW-1:0] wr_bdone_slot,
    // HAZARD PROBES
    input  wire [ `GSL_WIN_AW-1:0] probe_wr_row,
    input  wire [ `GSL_WIN_AW-1:0] probe_rd_row,
    output reg                     probe_wr_hit,
    output reg                     probe_rd_hit,
    // READ ADDRESS REQUEST
    output wire                    ar_req,
    output wire [  `GSL_MID_W-1:0] ar_id,
    output wire [ `GSL_ADDR_W-1:0] ar_addr,
    output wire [             2:0] ar_size,
    output wire                    ar_user,
    input  wire                    ar_grant,
    // READ DATA
    input  wire                    r_valid,
    input  wire [          EW-1:0] r_entry,
    input  wire [ `GSL_DATA_W-1:0] r_data,
    input  wire [             1:0] r_resp,
    // WRITE CHANNELS
    output wire                    wr_want,
    input  wire                    wr_free,        // no plain write owes AW or W
    output wire                    wr_own,
    output wire [  `GSL_MID_W-1:0] aw_id,
    output wire [ `GSL_ADDR_W-1:0] aw_addr,
    output wire [             2:0] aw_size,
    output wire                    aw_lock,
    output wire                    aw_user,
    output wire                    aw_valid,
    input  wire                    aw_ready,
    output wire [ `GSL_DATA_W-1:0] w_data,
    output wire [ `GSL_STRB_W-1:0] w_strb,
    output wire                    w_valid,
    input  wire                    w_ready,
    // WRITE RESPONSE
    input  wire                    b_valid,
    input  wire [          EW-1:0] b_entry,
    input  wire [             1:0] b_resp,
    // COMPLETION
    output wire                    mark_valid,
    output wire [          SW-1:0] mark_slot,
    output wire [             1:0] mark_status,
    input  wire [       SLOTS-1:0] slot_release,
    input  wire [          SW-1:0] cpl0_slot,
    output wire                    cpl0_data_en,
    output wire [            63:0] cpl0_data,
    input  wire [          SW-1:0] cpl1_slot,
    output wire                    cpl1_data_en,
    output wire [            63:0] cpl1_data,
    // STATUS AND EVENTS
    output wire [             5:0] used,
    output wire                    ev_done,
    output wire                    ev_retry,
    output wire                    ev_error
);

  localparam CW = $clog2(ENTRIES + 1);

  // ENTRY FIELDS
  reg [`GSL_AS_W-1:0] state_reg[0:ENTRIES-1];
  reg [SW-1:0] slot_reg[0:ENTRIES-1];
  reg [`GSL_RADDR_W-1:0] addr_reg[0:ENTRIES-1];
  reg [1:0] kind_reg[0:ENTRIES-1];
  reg [2:0] op_reg[0:ENTRIES-1];
  reg size64_reg[0:ENTRIES-1];
  reg endian_reg[0:ENTRIES-1];
  reg coh_reg[0:ENTRIES-1];
  reg excl_reg[0:ENTRIES-1];
  reg error_reg[0:ENTRIES-1];
  reg [63:0] old_reg[0:ENTRIES-1];
  reg [63:0] new_reg[0:ENTRIES-1];
  reg [SLOTS-1:0] wait_reg[0:ENTRIES-1];  // earlier writes still owing B

  reg [SLOTS-1:0] wr_out_reg;  // completer writes issued and owing B
  reg [CW-1:0] credit_reg;
  reg [EW-1:0] free_entry_reg;

  // STATE VECTORS
  reg [ENTRIES-1:0] is_free;
  reg [ENTRIES-1:0] is_rd_req;
  reg [ENTRIES-1:0] is_wr_req;
  reg [ENTRIES-1:0] is_cpl;
  reg [ENTRIES-1:0] holds_rd;
  reg [ENTRIES-1:0] holds_wr;
  reg [ENTRIES-1:0] released;
  integer e;

  always @(*) begin
    for (e = 0; e < ENTRIES; e = e + 1) begin
      is_free[e] = (state_reg[e] == `GSL_AS_FREE);
      is_rd_req[e] = (state_reg[e] == `GSL_AS_RD_REQ);
      is_wr_req[e] = (state_reg[e] == `GSL_AS_WR_REQ);
      is_cpl[e] = (state_reg[e] == `GSL_AS_CPL);
      holds_wr[e] = (state_reg[e] >= `GSL_AS_WAIT_B) && (state_reg[e] <= `GSL_AS_WR_WAIT);
      holds_rd[e] = holds_wr[e] || (state_reg[e] == `GSL_AS_PEND);
      released[e] = (state_reg[e] == `GSL_AS_GRANT) && slot_release[slot_reg[e]];
    end
  end

  // FREE ENTRY
  wire [ENTRIES-1:0] alloc_map = alloc ? ({{ENTRIES - 1{1'b0}}, 1'b1} << free_entry_reg) :
      {ENTRIES{1'b0}};
  wire [ENTRIES-1:0] dead_map = (pass && pass_dead) ? ({{ENTRIES - 1{1'b0}}, 1'b1} << pass_entry) :
      {ENTRIES{1'b0}};
  // Released entries are offered from the cycle after, when their state
  // reads free, which keeps the slot release off the allocation path.
  wire [ENTRIES-1:0] free_next = (is_free & ~alloc_map) | dead_map;
  wire [ENTRIES-1:0] free_first;
  wire [EW-1:0] free_index;
  wire free_any;

  gsl_rx_exec_ffs #(
      .W (ENTRIES),
      .IW(EW)
  ) u_free (
      .vec  (free_next),
      .first(free_first),
      .index(free_index),
      .any  (free_any)
  );

  assign alloc_entry = free_entry_reg;

  // Every atomic popped from REQ ingress takes a credit, so the decision
  // always finds a free entry. Refused atomics and freed entries return it.
  wire [     CW-1:0] freed_count;
  reg  [     CW-1:0] freed_sum;

  reg  [ENTRIES-1:0] released_reg;
  reg                dead_pass_reg;

  always @(*) begin
    freed_sum = {CW{1'b0}};
    for (e = 0; e < ENTRIES; e = e + 1) begin
      freed_sum = freed_sum + {{CW - 1{1'b0}}, released_reg[e]};
    end
  end

  assign freed_count = freed_sum + {{CW - 1{1'b0}}, dead_pass_reg};

  always @(posedge clk) begin
    if (rst) begin
      credit_reg     <= ENTRIES[CW-1:0];
      free_entry_reg <= {EW{1'b0}};
      released_reg   <= {ENTRIES{1'b0}};
      dead_pass_reg  <= 1'b0;
    end else begin
      released_reg <= released;
      dead_pass_reg <= pass && pass_dead;
      credit_reg <= credit_reg - {{CW - 1{1'b0}}, reserve} + {{CW - 1{1'b0}}, unreserve} + freed_count;
      free_entry_reg <= free_index;
    end
  end

  assign room = (credit_reg != {CW{1'b0}});

  // verilator lint_off UNUSEDSIGNAL
  wire unused_free = ^{free_first, free_any};
  // verilator lint_on UNUSEDSIGNAL

  // OPERANDS
  wire [127:0] operand;

  gsl_ram_1r1w #(
      .WIDTH(128),
      .DEPTH(ENTRIES)
  ) u_operand (
      .clk  (clk),
      .we   (operand_we),
      .waddr(operand_entry),
      .wdata(operand_data),
      .re   (r_valid),
      .raddr(r_entry),
      .rdata(operand)
  );

  // OUTSTANDING WRITES
  wire [SLOTS-1:0] issue_map = wr_issue ? ({{SLOTS - 1{1'b0}}, 1'b1} << wr_issue_slot) : {SLOTS{1'b0}};
  wire [SLOTS-1:0] bdone_map = wr_bdone ? ({{SLOTS - 1{1'b0}}, 1'b1} << wr_bdone_slot) : {SLOTS{1'b0}};

  always @(posedge clk) begin
    if (rst) begin
      wr_out_reg <= {SLOTS{1'b0}};
    end else begin
      wr_out_reg <= (wr_out_reg & ~bdone_map) | issue_map;
    end
  end

  // HAZARD PROBES
  // Registered compares. The caller treats a probe as stale for one cycle
  // after the probed queue head changes.
  reg [ENTRIES-1:0] wr_match;
  reg [ENTRIES-1:0] rd_match;

  always @(*) begin
    for (e = 0; e < ENTRIES; e = e + 1) begin
      wr_match[e] = holds_wr[e] && (addr_reg[e][`GSL_RADDR_W-1:8] == probe_wr_row);
      rd_match[e] = holds_rd[e] && (addr_reg[e][`GSL_RADDR_W-1:8] == probe_rd_row);
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      probe_wr_hit <= 1'b0;
      probe_rd_hit <= 1'b0;
    end else begin
      probe_wr_hit <= |wr_match;
      probe_rd_hit <= |rd_match;
    end
  end

  // READ ADDRESS
  wire [ENTRIES-1:0] rd_first;
  wire [     EW-1:0] rd_index;
  wire               rd_any;

  gsl_rx_exec_ffs #(
      .W (ENTRIES),
      .IW(EW)
  ) u_rd_pick (
      .vec  (is_rd_req),
      .first(rd_first),
      .index(rd_index),
      .any  (rd_any)
  );

  wire [`GSL_RADDR_W-1:0] rd_addr = addr_reg[rd_index];

  assign ar_req  = rd_any;
  assign ar_id   = {1'b1, {(`GSL_MID_W - 1 - EW) {1'b0}}, rd_index};
  assign ar_addr = {{(`GSL_ADDR_W - `GSL_RADDR_W) {1'b0}}, rd_addr};
  assign ar_size = size64_reg[rd_index] ? 3'd3 : 3'd2;
  assign ar_user = coh_reg[rd_index];

  // READ DATA INTO THE ALU
  wire [   6:2] r_low = addr_reg[r_entry][6:2];
  wire [  63:0] r_word = r_data[{r_low[6:3], 6'd0}+:64];
  wire          r_error = r_resp[1];
  wire          alu_in = r_valid && !r_error;
  wire          alu_valid;
  wire [EW-1:0] alu_entry;
  wire [  63:0] alu_old;
  wire [  63:0] alu_new;
  wire          alu_write;

  reg           a0_valid_reg;
  reg  [EW-1:0] a0_entry_reg;
  reg  [   1:0] a0_kind_reg;
  reg  [   2:0] a0_op_reg;
  reg           a0_size64_reg;
  reg           a0_endian_reg;
  reg           a0_upper_reg;
  reg  [  63:0] a0_word_reg;

  always @(posedge clk) begin
    if (rst) begin
      a0_valid_reg <= 1'b0;
    end else begin
      a0_valid_reg <= alu_in;
    end
  end

  always @(posedge clk) begin
    a0_entry_reg  <= r_entry;
    a0_kind_reg   <= kind_reg[r_entry];
    a0_op_reg     <= op_reg[r_entry];
    a0_size64_reg <= size64_reg[r_entry];
    a0_endian_reg <= endian_reg[r_entry];
    a0_upper_reg  <= r_low[2];
    a0_word_reg   <= r_word;
  end

  gsl_atomic_alu #(
      .EW(EW)
  ) u_alu (
      .clk       (clk),
      .rst       (rst),
      .in_valid  (a0_valid_reg),
      .in_entry  (a0_entry_reg),
      .in_kind   (a0_kind_reg),
      .in_op     (a0_op_reg),
      .in_size64 (a0_size64_reg),
      .in_endian (a0_endian_reg),
      .in_upper  (a0_upper_reg),
      .in_word   (a0_word_reg),
      .in_operand(operand),
      .out_valid (alu_valid),
      .out_entry (alu_entry),
      .out_old   (alu_old),
      .out_new   (alu_new),
      .out_write (alu_write)
  );

  // WRITE CHANNELS
  // The engine takes AW and W only while the plain write lane is held and owes
  // nothing, so its single W beat cannot fall between another write's AW and W.
  wire [ENTRIES-1:0] wr_first;
  wire [     EW-1:0] wr_index;
  wire               wr_any;

  gsl_rx_exec_ffs #(
      .W (ENTRIES),
      .IW(EW)
  ) u_wr_pick (
      .vec  (is_wr_req),
      .first(wr_first),
      .index(wr_index),
      .any  (wr_any)
  );

  reg own_reg;
  reg aw_valid_reg;
  reg w_valid_reg;
  reg [EW-1:0] aw_entry_reg;
  reg [`GSL_RADDR_W-1:0] aw_addr_reg;
  reg aw_size64_reg;
  reg aw_lock_reg;
  reg aw_user_reg;
  reg [63:0] w_value_reg;

  wire wr_start = wr_any && wr_free && !own_reg;
  wire aw_done = aw_valid_reg && aw_ready;
  wire w_done = w_valid_reg && w_ready;
  wire own_end = own_reg && (!aw_valid_reg || aw_done) && (!w_valid_reg || w_done);

  always @(posedge clk) begin
    if (rst) begin
      own_reg      <= 1'b0;
      aw_valid_reg <= 1'b0;
      w_valid_reg  <= 1'b0;
    end else if (wr_start) begin
      own_reg      <= 1'b1;
      aw_valid_reg <= 1'b1;
      w_valid_reg  <= 1'b1;
    end else begin
      if (own_end) begin
        own_reg <= 1'b0;
      end
      if (aw_done) begin
        aw_valid_reg <= 1'b0;
      end
      if (w_done) begin
        w_valid_reg <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (wr_start) begin
      aw_entry_reg  <= wr_index;
      aw_addr_reg   <= addr_reg[wr_index];
      aw_size64_reg <= size64_reg[wr_index];
      aw_lock_reg   <= excl_reg[wr_index];
      aw_user_reg   <= coh_reg[wr_index];
      w_value_reg   <= new_reg[wr_index];
    end
  end

  assign wr_want  = wr_any;
  assign wr_own   = own_reg;
  assign aw_id    = {1'b1, {(`GSL_MID_W - 1 - EW) {1'b0}}, aw_entry_reg};
  assign aw_addr  = {{(`GSL_ADDR_W - `GSL_RADDR_W) {1'b0}}, aw_addr_reg};
  assign aw_size  = aw_size64_reg ? 3'd3 : 3'd2;
  assign aw_lock  = aw_lock_reg;
  assign aw_user  = aw_user_reg;
  assign aw_valid = aw_valid_reg && !rst;
  // An aligned value repeated across the beat sits in the lanes of its address.
  assign w_data   = {(`GSL_DATA_W / 64) {w_value_reg}};
  assign w_strb   = {{(`GSL_STRB_W - 8) {1'b0}}, aw_size64_reg ? 8'hFF : 8'h0F} << aw_addr_reg[6:0];
  assign w_valid  = w_valid_reg && !rst;

  // COMPLETION MARKS
  wire [ENTRIES-1:0] cpl_first;
  wire [     EW-1:0] cpl_index;
  wire               cpl_any;

  gsl_rx_exec_ffs #(
      .W (ENTRIES),
      .IW(EW)
  ) u_cpl_pick (
      .vec  (is_cpl),
      .first(cpl_first),
      .index(cpl_index),
      .any  (cpl_any)
  );

  assign mark_valid  = cpl_any;
  assign mark_slot   = slot_reg[cpl_index];
  assign mark_status = error_reg[cpl_index] ? `GSL_ST_SLVERR : `GSL_ST_OKAY;

  // verilator lint_off UNUSEDSIGNAL
  wire               unused_picks = ^{rd_first, wr_first, cpl_first};
  // verilator lint_on UNUSEDSIGNAL

  // COMPLETION DATA
  reg  [ENTRIES-1:0] cpl0_hit;
  reg  [ENTRIES-1:0] cpl1_hit;
  reg  [       63:0] cpl0_value;
  reg  [       63:0] cpl1_value;

  always @(*) begin
    cpl0_value = 64'd0;
    cpl1_value = 64'd0;
    for (e = 0; e < ENTRIES; e = e + 1) begin
      cpl0_hit[e] = (state_reg[e] == `GSL_AS_GRANT) && !error_reg[e] &&
          (kind_reg[e] != `GSL_AK_STORE) && (slot_reg[e] == cpl0_slot);
      cpl1_hit[e] = (state_reg[e] == `GSL_AS_GRANT) && !error_reg[e] &&
          (kind_reg[e] != `GSL_AK_STORE) && (slot_reg[e] == cpl1_slot);
      cpl0_value = cpl0_value | ({64{cpl0_hit[e]}} & old_reg[e]);
      cpl1_value = cpl1_value | ({64{cpl1_hit[e]}} & old_reg[e]);
    end
  end

  assign cpl0_data_en = |cpl0_hit;
  assign cpl0_data    = cpl0_value;
  assign cpl1_data_en = |cpl1_hit;
  assign cpl1_data    = cpl1_value;

  // ENTRY STATE
  wire ar_taken = ar_grant && rd_any;

  always @(posedge clk) begin
    for (e = 0; e < ENTRIES; e = e + 1) begin
      if (rst) begin
        state_reg[e] <= `GSL_AS_FREE;
      end else begin
        case (state_reg[e])
          `GSL_AS_FREE: begin
            if (alloc && (free_entry_reg == e[EW-1:0])) begin
              state_reg[e] <= `GSL_AS_PEND;
            end
          end
          `GSL_AS_PEND: begin
            if (pass && (pass_entry == e[EW-1:0])) begin
              state_reg[e] <= pass_dead ? `GSL_AS_FREE : `GSL_AS_WAIT_B;
            end
          end
          `GSL_AS_WAIT_B: begin
            if ((wait_reg[e] & ~bdone_map) == {SLOTS{1'b0}}) begin
              state_reg[e] <= `GSL_AS_RD_REQ;
            end
          end
          `GSL_AS_RD_REQ: begin
            if (ar_taken && (rd_index == e[EW-1:0])) begin
              state_reg[e] <= `GSL_AS_RD_WAIT;
            end
          end
          `GSL_AS_RD_WAIT: begin
            if (r_valid && (r_entry == e[EW-1:0])) begin
              state_reg[e] <= r_error ? `GSL_AS_CPL : `GSL_AS_ALU;
            end
          end
          `GSL_AS_ALU: begin
            if (alu_valid && (alu_entry == e[EW-1:0])) begin
              state_reg[e] <= alu_write ? `GSL_AS_WR_REQ : `GSL_AS_CPL;
            end
          end
          `GSL_AS_WR_REQ: begin
            if (wr_start && (wr_index == e[EW-1:0])) begin
              state_reg[e] <= `GSL_AS_WR_WAIT;
            end
          end
          `GSL_AS_WR_WAIT: begin
            if (b_valid && (b_entry == e[EW-1:0])) begin
              if (excl_reg[e] && (b_resp == `GSL_ST_OKAY)) begin
                state_reg[e] <= `GSL_AS_RD_REQ;
              end else begin
                state_reg[e] <= `GSL_AS_CPL;
              end
            end
          end
          `GSL_AS_CPL: begin
            if (cpl_index == e[EW-1:0]) begin
              state_reg[e] <= `GSL_AS_GRANT;
            end
          end
          `GSL_AS_GRANT: begin
            if (released[e]) begin
              state_reg[e] <= `GSL_AS_FREE;
            end
          end
          default: state_reg[e] <= `GSL_AS_FREE;
        endcase
      end
    end
  end

  // ENTRY DATA
  always @(posedge clk) begin
    for (e = 0; e < ENTRIES; e = e + 1) begin
      if (alloc && (free_entry_reg == e[EW-1:0])) begin
        slot_reg[e]   <= alloc_slot;
        addr_reg[e]   <= alloc_addr;
        kind_reg[e]   <= alloc_kind;
        op_reg[e]     <= alloc_op;
        size64_reg[e] <= alloc_size64;
        endian_reg[e] <= alloc_endian;
        coh_reg[e]    <= alloc_coh;
        error_reg[e]  <= 1'b0;
      end
      if (pass && (pass_entry == e[EW-1:0])) begin
        wait_reg[e] <= wr_out_reg & ~bdone_map;
      end else begin
        wait_reg[e] <= wait_reg[e] & ~bdone_map;
      end
      if (r_valid && (r_entry == e[EW-1:0])) begin
        excl_reg[e] <= (r_resp == `GSL_ST_EXOKAY);
        if (r_error) begin
          error_reg[e] <= 1'b1;
        end
      end
      if (alu_valid && (alu_entry == e[EW-1:0])) begin
        old_reg[e] <= alu_old;
        new_reg[e] <= alu_new;
      end
      if (b_valid && (b_entry == e[EW-1:0]) && b_resp[1]) begin
        error_reg[e] <= 1'b1;
      end
    end
  end

  // STATUS AND EVENTS
  reg [5:0] used_sum;

  always @(*) begin
    used_sum = 6'd0;
    for (e = 0; e < ENTRIES; e = e + 1) begin
      used_sum = used_sum + {5'd0, !is_free[e]};
    end
  end

  reg [5:0] used_reg;
  reg       done_reg;
  reg       retry_reg;
  reg       error_ev_reg;

  always @(posedge clk) begin
    if (rst) begin
      used_reg     <= 6'd0;
      done_reg     <= 1'b0;
      retry_reg    <= 1'b0;
      error_ev_reg <= 1'b0;
    end else begin
      used_reg     <= used_sum;
      done_reg     <= cpl_any && !error_reg[cpl_index];
      retry_reg    <= b_valid && excl_reg[b_entry] && (b_resp == `GSL_ST_OKAY);
      error_ev_reg <= cpl_any && error_reg[cpl_index];
    end
  end

  // CHECKER TAPS
  // verilator lint_off UNUSEDSIGNAL
  wire [ENTRIES*`GSL_AS_W-1:0] state_flat;
  wire [ENTRIES*`GSL_WIN_AW-1:0] row_flat;
  wire [ENTRIES-1:0] excl_flat;
  // verilator lint_on UNUSEDSIGNAL

  genvar tap;
  generate
    for (tap = 0; tap < ENTRIES; tap = tap + 1) begin : g_tap
      assign state_flat[tap*`GSL_AS_W+:`GSL_AS_W] = state_reg[tap];
      assign row_flat[tap*`GSL_WIN_AW+:`GSL_WIN_AW] = addr_reg[tap][`GSL_RADDR_W-1:8];
      assign excl_flat[tap] = excl_reg[tap];
    end
  endgenerate

  assign used     = used_reg;
  assign ev_done  = done_reg;
  assign ev_retry = retry_reg;
  assign ev_error = error_ev_reg;

endmodule
