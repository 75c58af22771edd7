// Completer responses: pick finished slots, drop stale ones, offer completions on rsp0 and rsp1.
`include "gsl_defs.vh"
module gsl_rx_exec_rsp #(
    parameter SLOTS  = 64,
    parameter SW     = 6,
    parameter OFFERS = 4
) (
    input  wire                    clk,
    input  wire                    rst,
    input  wire                    link_rst,
    input  wire [`GSL_AGENT_W-1:0] cr_agent_id,
    // FINISHED SLOTS
    input  wire [       SLOTS-1:0] rd_done,
    input  wire [       SLOTS-1:0] wr_done,
    output wire                    take_rd,
    output wire                    take_wr,
    output wire [          SW-1:0] take_slot,
    output wire [          SW-1:0] rec_slot,
    input  wire [  `GSL_TAG_W-1:0] rd_rec_tag,
    input  wire [`GSL_AGENT_W-1:0] rd_rec_src,
    input  wire [             1:0] rd_rec_status,
    input  wire                    rd_rec_stale,
    input  wire [  `GSL_TAG_W-1:0] wr_rec_tag,
    input  wire [`GSL_AGENT_W-1:0] wr_rec_src,
    input  wire [             1:0] wr_rec_status,
    input  wire                    wr_rec_stale,
    output wire [       SLOTS-1:0] rd_remark,
    output wire [       SLOTS-1:0] wr_remark,
    output wire [       SLOTS-1:0] rd_release,
    output wire [       SLOTS-1:0] wr_release,
    output wire [       SLOTS-1:0] rd_fetch_arm,
    // RESERVATION, RSP0
    output wire                    rsp0_res_valid,
    output wire [           127:0] rsp0_res_hdr,
    output wire [             1:0] rsp0_res_hdr_units,
    output wire [           191:0] rsp0_res_inl,
    output wire [             1:0] rsp0_res_inl_units,
    output wire                    rsp0_res_row_en,
    output wire                    rsp0_res_row_be,
    output wire [             7:0] rsp0_res_row,
    output wire [   `GSL_CH_W-1:0] rsp0_res_chan,
    output wire [   `GSL_MC_W-1:0] rsp0_res_class,
    input  wire                    rsp0_res_grant,
    // RESERVATION, RSP1
    output wire                    rsp1_res_valid,
    output wire [           127:0] rsp1_res_hdr,
    output wire [             1:0] rsp1_res_hdr_units,
    output wire [           191:0] rsp1_res_inl,
    output wire [             1:0] rsp1_res_inl_units,
    output wire                    rsp1_res_row_en,
    output wire                    rsp1_res_row_be,
    output wire [             7:0] rsp1_res_row,
    output wire [   `GSL_CH_W-1:0] rsp1_res_chan,
    output wire [   `GSL_MC_W-1:0] rsp1_res_class,
    input  wire                    rsp1_res_grant,
    output wire                    rsp0_write,
    output wire                    rsp1_write,
    // EVENTS
    output wire                    ex_rsp_drop
);

  localparam PW = SW + 1;
  localparam HALF = 1 << SW;
  localparam PICKS = 2 * HALF;
  localparam OW = $clog2(OFFERS + 1);
  localparam EW = 1 + 1 + 2 + `GSL_AGENT_W + `GSL_TAG_W + SW;
  localparam [`GSL_CH_W-1:0] RSP_CHAN = 1 << `GSL_CHB_RSP;

  // offer entry fields
  localparam E_SLOT = 0;
  localparam E_TAG = SW;
  localparam E_DST = SW + `GSL_TAG_W;
  localparam E_STATUS = SW + `GSL_TAG_W + `GSL_AGENT_W;
  localparam E_DATA = E_STATUS + 2;
  localparam E_WRITE = E_DATA + 1;

  // PICK, ROUND ROBIN OVER READ AND WRITE SLOTS
  reg [PW-1:0] pick_ptr_reg;
  reg p2_valid_reg;
  reg p2_write_reg;
  reg [SW-1:0] p2_slot_reg;
  reg [OW-1:0] count_reg;

  // Write slots sit in the upper half, so the top bit of a pick names the table.
  wire    [PICKS-1:0] pick_vec = ({{PICKS - SLOTS{1'b0}}, wr_done} << HALF) | {{PICKS - SLOTS{1'b0}}, rd_done};
  reg [PICKS-1:0] pick_upper;
  integer pos;

  always @(*) begin
    for (pos = 0; pos < PICKS; pos = pos + 1) begin
      pick_upper[pos] = (pos >= pick_ptr_reg);
    end
  end

  wire [PICKS-1:0] first_upper;
  wire [PICKS-1:0] first_any;
  wire [   PW-1:0] index_upper;
  wire [   PW-1:0] index_any;
  wire             some_upper;
  wire             some;

  gsl_rx_exec_ffs #(
      .W (PICKS),
      .IW(PW)
  ) u_pick_upper (
      .vec  (pick_vec & pick_upper),
      .first(first_upper),
      .index(index_upper),
      .any  (some_upper)
  );

  gsl_rx_exec_ffs #(
      .W (PICKS),
      .IW(PW)
  ) u_pick_any (
      .vec  (pick_vec),
      .first(first_any),
      .index(index_any),
      .any  (some)
  );

  // A pick needs room for itself and the one already in the second stage.
  wire [PW-1:0] pick = some_upper ? index_upper : index_any;
  wire          room = ({1'b0, count_reg} + {{OW{1'b0}}, p2_valid_reg}) < OFFERS;
  wire          pick_go = some && room;

  assign take_rd   = pick_go && !pick[PW-1];
  assign take_wr   = pick_go && pick[PW-1];
  assign take_slot = pick[SW-1:0];

  always @(posedge clk) begin
    if (rst) begin
      pick_ptr_reg <= {PW{1'b0}};
      p2_valid_reg <= 1'b0;
    end else begin
      if (pick_go) begin
        pick_ptr_reg <= pick + 1'b1;
      end
      p2_valid_reg <= pick_go;
    end
  end

  always @(posedge clk) begin
    if (pick_go) begin
      p2_write_reg <= pick[PW-1];
      p2_slot_reg  <= pick[SW-1:0];
    end
  end

  // SECOND STAGE, RECORD AND STALENESS
  // A slot in this stage during a link reset is marked again, and the next
  // pick finds it dead.
  wire [`GSL_TAG_W-1:0] rec_tag = p2_write_reg ? wr_rec_tag : rd_rec_tag;
  wire [`GSL_AGENT_W-1:0] rec_src = p2_write_reg ? wr_rec_src : rd_rec_src;
  wire [1:0] rec_status = p2_write_reg ? wr_rec_status : rd_rec_status;
  wire rec_stale = p2_write_reg ? wr_rec_stale : rd_rec_stale;
  wire p2_back = p2_valid_reg && link_rst;
  wire p2_drop = p2_valid_reg && !link_rst && rec_stale;
  wire p2_push = p2_valid_reg && !link_rst && !rec_stale;
  wire [SLOTS-1:0] p2_map = {{SLOTS - 1{1'b0}}, 1'b1} << p2_slot_reg;

  assign rec_slot = p2_slot_reg;
  assign ex_rsp_drop = p2_drop;

  wire [EW-1:0] p2_entry = {
    p2_write_reg,
    !p2_write_reg && (rec_status == `GSL_ST_OKAY),
    rec_status,
    rec_src,
    rec_tag,
    p2_slot_reg
  };

  // OFFERS
  // Entry 0 is offered on rsp0 and entry 1 on rsp1. Granted entries leave from
  // the front and the rest move up.
  reg [OFFERS-1:0] off_valid_reg;
  reg [EW-1:0] off_entry_reg[0:OFFERS-1];

  wire grant0 = rsp0_res_grant && off_valid_reg[0] && !link_rst;
  wire grant1 = rsp1_res_grant && grant0 && off_valid_reg[1];
  wire [1:0] pops = {1'b0, grant0} + {1'b0, grant1};
  wire [OW-1:0] kept = count_reg - {{OW - 2{1'b0}}, pops};
  wire [31:0] pops_wide = {30'd0, pops};
  wire [31:0] kept_wide = {{32 - OW{1'b0}}, kept};

  integer slot_k;

  always @(posedge clk) begin
    if (rst || link_rst) begin
      off_valid_reg <= {OFFERS{1'b0}};
      count_reg     <= {OW{1'b0}};
    end else begin
      for (slot_k = 0; slot_k < OFFERS; slot_k = slot_k + 1) begin
        if (slot_k + pops_wide < OFFERS) begin
          off_valid_reg[slot_k] <= off_valid_reg[slot_k+pops_wide];
        end else begin
          off_valid_reg[slot_k] <= 1'b0;
        end
        if (p2_push && (slot_k == kept_wide)) begin
          off_valid_reg[slot_k] <= 1'b1;
        end
      end
      count_reg <= kept + {{OW - 1{1'b0}}, p2_push};
    end
  end

  always @(posedge clk) begin
    for (slot_k = 0; slot_k < OFFERS; slot_k = slot_k + 1) begin
      if (slot_k + pops_wide < OFFERS) begin
        off_entry_reg[slot_k] <= off_entry_reg[slot_k+pops_wide];
      end
      if (p2_push && (slot_k == kept_wide)) begin
        off_entry_reg[slot_k] <= p2_entry;
      end
    end
  end

  // SLOT RETURNS
  // Granted entries free their slot, except a CPL_D, whose slot is held until
  // its row has been fetched.
  reg [SLOTS-1:0] back_rd;
  reg [SLOTS-1:0] back_wr;
  reg [SLOTS-1:0] free_rd;
  reg [SLOTS-1:0] free_wr;
  reg [SLOTS-1:0] arm_rd;
  reg [SLOTS-1:0] entry_map;

  always @(*) begin
    back_rd = {SLOTS{1'b0}};
    back_wr = {SLOTS{1'b0}};
    free_rd = {SLOTS{1'b0}};
    free_wr = {SLOTS{1'b0}};
    arm_rd  = {SLOTS{1'b0}};
    if (p2_back) begin
      if (p2_write_reg) begin
        back_wr = p2_map;
      end else begin
        back_rd = p2_map;
      end
    end
    if (p2_drop) begin
      if (p2_write_reg) begin
        free_wr = p2_map;
      end else begin
        free_rd = p2_map;
      end
    end
    for (slot_k = 0; slot_k < OFFERS; slot_k = slot_k + 1) begin
      entry_map = {{SLOTS - 1{1'b0}}, 1'b1} << off_entry_reg[slot_k][E_SLOT+:SW];
      if (off_valid_reg[slot_k] && link_rst) begin
        if (off_entry_reg[slot_k][E_WRITE]) begin
          back_wr = back_wr | entry_map;
        end else begin
          back_rd = back_rd | entry_map;
        end
      end
      if ((slot_k == 0 && grant0) || (slot_k == 1 && grant1)) begin
        if (off_entry_reg[slot_k][E_WRITE]) begin
          free_wr = free_wr | entry_map;
        end else if (off_entry_reg[slot_k][E_DATA]) begin
          arm_rd = arm_rd | entry_map;
        end else begin
          free_rd = free_rd | entry_map;
        end
      end
    end
  end

  assign rd_remark    = back_rd;
  assign wr_remark    = back_wr;
  assign rd_release   = free_rd;
  assign wr_release   = free_wr;
  assign rd_fetch_arm = arm_rd;

  // HEADERS
  function [127:0] header;
    input [EW-1:0] entry;
    input [`GSL_AGENT_W-1:0] own_agent;
    reg [`GSL_UNIT_W-1:0] unit;
    begin
      unit = {`GSL_UNIT_W{1'b0}};
      unit[`GSL_HDR_OP] = entry[E_DATA] ? `GSL_OP_CPL_D : `GSL_OP_CPL;
      unit[`GSL_HDR_TAG] = entry[E_TAG+:`GSL_TAG_W];
      unit[`GSL_HDR_SRC] = own_agent;
      unit[`GSL_HDR_DST] = entry[E_DST+:`GSL_AGENT_W];
      unit[`GSL_HDR_STATUS] = entry[E_STATUS+:2];
      header = {{`GSL_UNIT_W{1'b0}}, unit};
    end
  endfunction

  wire [EW-1:0] entry0 = off_entry_reg[0];
  wire [EW-1:0] entry1 = off_entry_reg[1];
  wire [   7:0] row0 = {{8 - SW{1'b0}}, entry0[E_SLOT+:SW]};
  wire [   7:0] row1 = {{8 - SW{1'b0}}, entry1[E_SLOT+:SW]};

  assign rsp0_res_valid     = off_valid_reg[0] && !link_rst && !rst;
  assign rsp0_res_hdr       = header(entry0, cr_agent_id);
  assign rsp0_res_hdr_units = 2'd1;
  assign rsp0_res_inl       = 192'd0;
  assign rsp0_res_inl_units = 2'd0;
  assign rsp0_res_row_en    = entry0[E_DATA];
  assign rsp0_res_row_be    = 1'b0;
  assign rsp0_res_row       = row0;
  assign rsp0_res_chan      = RSP_CHAN;
  assign rsp0_res_class     = entry0[E_DATA] ? `GSL_MC_DCPL : `GSL_MC_RSP;

  assign rsp1_res_valid     = off_valid_reg[1] && !link_rst && !rst;
  assign rsp1_res_hdr       = header(entry1, cr_agent_id);
  assign rsp1_res_hdr_units = 2'd1;
  assign rsp1_res_inl       = 192'd0;
  assign rsp1_res_inl_units = 2'd0;
  assign rsp1_res_row_en    = entry1[E_DATA];
  assign rsp1_res_row_be    = 1'b0;
  assign rsp1_res_row       = row1;
  assign rsp1_res_chan      = RSP_CHAN;
  assign rsp1_res_class     = entry1[E_DATA] ? `GSL_MC_DCPL : `GSL_MC_RSP;

  assign rsp0_write         = entry0[E_WRITE];
  assign rsp1_write         = entry1[E_WRITE];

  // verilator lint_off UNUSEDSIGNAL
  wire unused_first = ^{first_upper, first_any};
  // verilator lint_on UNUSEDSIGNAL

endmodule
