// Read address side of the requester: AR look-ahead, read burst split and read reservations.
`include "gsl_defs.vh"
module gsl_axi_tx_rd #(
    parameter COHERENT = 0
) (
    input  wire                    clk,
    input  wire                    rst,
    input  wire                    link_rst,
    input  wire                    link_active,
    input  wire [`GSL_AGENT_W-1:0] cr_agent_id,
    // AXI SLAVE, READ ADDRESS
    input  wire [   `GSL_ID_W-1:0] s_axi_arid,
    input  wire [ `GSL_ADDR_W-1:0] s_axi_araddr,
    input  wire [             7:0] s_axi_arlen,
    input  wire [             2:0] s_axi_arsize,
    input  wire [             1:0] s_axi_arburst,
    input  wire                    s_axi_aruser,
    input  wire                    s_axi_arvalid,
    output wire                    s_axi_arready,
    // RESERVATION, RD
    output wire                    rd_res_valid,
    output wire [           127:0] rd_res_hdr,
    output wire [             1:0] rd_res_hdr_units,
    input  wire                    rd_res_grant,
    // ENTRIES
    input  wire                    cp_rtag_valid,
    input  wire [  `GSL_TAG_W-1:0] cp_rtag,
    input  wire                    cp_rloc_valid,
    // READ PIECES
    output wire                    at_rpc_valid,
    output wire                    at_rpc_local,
    output wire [             1:0] at_rpc_status,
    output wire [   `GSL_ID_W-1:0] at_rpc_id,
    output wire                    at_rpc_last,
    output wire [             7:0] at_rpc_addr,
    output wire [             2:0] at_rpc_size,
    output wire [             8:0] at_rpc_beats
);

  localparam BURST_INCR = 2'b01;
  localparam BURST_WRAP = 2'b10;
  localparam HIGH_W = `GSL_RADDR_W - 12;

  // AR DECODE
  wire [ 6:0] ar_size_mask;
  wire [11:0] ar_start;
  wire [11:0] ar_wrap_bytes;
  wire [11:0] ar_wrap_mask;
  wire        ar_wrap_len_ok;
  wire        ar_in_row;
  wire [ 8:0] ar_limit;
  wire [ 8:0] ar_offset;
  wire [ 8:0] ar_reach;
  wire [11:0] ar_base;
  wire [11:0] ar_next;
  wire        ar_error;

  assign ar_size_mask = ~(7'h7f << s_axi_arsize);
  assign ar_start = s_axi_araddr[11:0] & ~{5'd0, ar_size_mask};
  assign ar_wrap_bytes = ({8'd0, s_axi_arlen[3:0]} + 12'd1) << s_axi_arsize;
  assign ar_wrap_mask = (s_axi_arburst == BURST_WRAP) ? ar_wrap_bytes - 12'd1 : 12'hfff;
  assign ar_wrap_len_ok = (s_axi_arlen == 8'd1) || (s_axi_arlen == 8'd3) ||
      (s_axi_arlen == 8'd7) || (s_axi_arlen == 8'd15);

  // A WRAP read that wraps inside one row ends its first piece at the wrap
  // point, so every read piece has incrementing beat addresses.
  assign ar_in_row = (s_axi_arburst == BURST_WRAP) && (ar_wrap_bytes <= 12'd256);
  assign ar_limit = ar_in_row ? ar_wrap_bytes[8:0] : 9'd256;
  assign ar_offset = {1'b0, ar_start[7:0]} & (ar_limit - 9'd1);
  assign ar_reach = (ar_limit - ar_offset) >> s_axi_arsize;
  assign ar_base = ar_start & ~{3'd0, ar_limit - 9'd1};
  assign ar_next = (s_axi_araddr[11:0] & ~ar_wrap_mask) |
      ((ar_base + {3'd0, ar_limit}) & ar_wrap_mask);

  assign ar_error = ((s_axi_arburst != BURST_INCR) && (s_axi_arburst != BURST_WRAP)) ||
      ((s_axi_arburst == BURST_WRAP) && !ar_wrap_len_ok) || (s_axi_aruser && (COHERENT == 0));

  // AR LOOK-AHEAD
  // The payload of a waiting AR is registered before it is offered, so that
  // ARREADY depends on ARVALID and the grant only.
  reg                     held_reg;
  reg  [   `GSL_ID_W-1:0] held_id_reg;
  reg  [`GSL_AGENT_W-1:0] held_dest_reg;
  reg  [      HIGH_W-1:0] held_high_reg;
  reg  [            11:0] held_low_reg;
  reg  [             2:0] held_size_reg;
  reg  [             8:0] held_beats_reg;
  reg  [             8:0] held_reach_reg;
  reg  [            11:0] held_next_reg;
  reg  [            11:0] held_wrap_mask_reg;
  reg                     held_error_reg;
  reg                     held_coherent_reg;
  reg                     held_short_reg;

  // LATER PIECES
  reg                     split_valid_reg;
  reg                     split_local_reg;
  reg  [   `GSL_ID_W-1:0] split_id_reg;
  reg  [`GSL_AGENT_W-1:0] split_dest_reg;
  reg  [      HIGH_W-1:0] split_high_reg;
  reg  [            11:0] split_addr_reg;
  reg  [             2:0] split_size_reg;
  reg  [             8:0] split_left_reg;
  reg  [             8:0] split_row_beats_reg;
  reg  [            11:0] split_wrap_mask_reg;
  reg                     split_coherent_reg;
  reg                     split_short_reg;

  // OFFER
  wire                    first_open;
  wire                    first_local;
  wire                    later_local;
  wire                    offer;
  wire                    take;
  wire                    first_take;
  wire                    later_take;
  wire [             8:0] first_beats;
  wire                    first_last;
  wire [             8:0] later_beats;
  wire                    later_last;

  assign first_open = !rst && !link_rst && held_reg && !split_valid_reg && s_axi_arvalid;
  assign first_local = held_error_reg || !link_active;
  assign later_local = split_local_reg || !link_active;

  assign offer = !rst && !link_rst && link_active && cp_rtag_valid &&
      ((first_open && !held_error_reg) || (split_valid_reg && !split_local_reg));

  assign rd_res_valid = offer;
  assign take = offer && rd_res_grant;

  assign first_take = first_open && (first_local ? cp_rloc_valid : take);
  assign later_take = !rst && !link_rst && split_valid_reg && (later_local ? cp_rloc_valid : take);

  assign s_axi_arready = first_take;

  assign first_last = held_beats_reg <= held_reach_reg;
  assign first_beats = first_last ? held_beats_reg : held_reach_reg;
  assign later_last = split_left_reg <= split_row_beats_reg;
  assign later_beats = later_last ? split_left_reg : split_row_beats_reg;

  // HEADER
  reg  [`GSL_UNIT_W-1:0] hdr_unit0;
  wire [`GSL_UNIT_W-1:0] hdr_unit1;
  wire [     HIGH_W+3:0] row_addr;
  wire                   short_form;
  wire                   coherent;

  assign row_addr = split_valid_reg ? {split_high_reg, split_addr_reg[11:8]} :
      {held_high_reg, held_low_reg[11:8]};
  assign short_form = split_valid_reg ? split_short_reg : held_short_reg;
  assign coherent = split_valid_reg ? split_coherent_reg : held_coherent_reg;

  always @* begin
    hdr_unit0               = {`GSL_UNIT_W{1'b0}};
    hdr_unit0[`GSL_HDR_OP]  = short_form ? `GSL_OP_RD_S : `GSL_OP_RD_L;
    hdr_unit0[`GSL_HDR_TAG] = cp_rtag;
    hdr_unit0[`GSL_HDR_SRC] = cr_agent_id;
    hdr_unit0[`GSL_HDR_DST] = split_valid_reg ? split_dest_reg : held_dest_reg;
    if (short_form) begin
      hdr_unit0[`GSL_HDR_SADDR] = row_addr[`GSL_SADDR_HI-`GSL_SADDR_LO:0];
    end else begin
      hdr_unit0[`GSL_HDR_COH] = coherent;
    end
  end

  assign hdr_unit1        = {{(`GSL_UNIT_W - `GSL_RADDR_W) {1'b0}}, row_addr, 8'd0};
  assign rd_res_hdr       = {hdr_unit1, hdr_unit0};
  assign rd_res_hdr_units = short_form ? 2'd1 : 2'd2;

  // READ PIECES
  wire piece_local;

  assign piece_local = split_valid_reg ? later_local : first_local;
  assign at_rpc_valid = first_take || later_take;
  assign at_rpc_local = piece_local;
  assign at_rpc_status = piece_local ? `GSL_ST_SLVERR : `GSL_ST_OKAY;
  assign at_rpc_id = split_valid_reg ? split_id_reg : held_id_reg;
  assign at_rpc_size = split_valid_reg ? split_size_reg : held_size_reg;
  assign at_rpc_addr = split_valid_reg ? split_addr_reg[7:0] : held_low_reg[7:0];
  assign at_rpc_last = piece_local || (split_valid_reg ? later_last : first_last);
  assign at_rpc_beats = split_valid_reg ? (later_local ? split_left_reg : later_beats) :
      (first_local ? held_beats_reg : first_beats);

  // LOOK-AHEAD REGISTER
  always @(posedge clk) begin
    if (rst) begin
      held_reg <= 1'b0;
    end else begin
      held_reg <= s_axi_arvalid && !s_axi_arready;
    end
  end

  always @(posedge clk) begin
    if (!held_reg) begin
      held_id_reg        <= s_axi_arid;
      held_dest_reg      <= s_axi_araddr[`GSL_ADDR_W-1:`GSL_RADDR_W];
      held_high_reg      <= s_axi_araddr[`GSL_RADDR_W-1:12];
      held_low_reg       <= s_axi_araddr[11:0];
      held_size_reg      <= s_axi_arsize;
      held_beats_reg     <= {1'b0, s_axi_arlen} + 9'd1;
      held_reach_reg     <= ar_reach;
      held_next_reg      <= ar_next;
      held_wrap_mask_reg <= ar_wrap_mask;
      held_error_reg     <= ar_error;
      held_coherent_reg  <= s_axi_aruser;
      held_short_reg     <= !s_axi_aruser && (s_axi_araddr[`GSL_RADDR_W-1:`GSL_SADDR_HI+1] == 0);
    end
  end

  // SPLITTER
  always @(posedge clk) begin
    if (rst) begin
      split_valid_reg <= 1'b0;
      split_local_reg <= 1'b0;
    end else if (first_take) begin
      split_valid_reg <= !first_local && !first_last;
      split_local_reg <= 1'b0;
    end else if (later_take) begin
      split_valid_reg <= !later_local && !later_last;
    end else if (link_rst || !link_active) begin
      split_local_reg <= 1'b1;
    end
  end

  always @(posedge clk) begin
    if (first_take) begin
      split_id_reg        <= held_id_reg;
      split_dest_reg      <= held_dest_reg;
      split_high_reg      <= held_high_reg;
      split_addr_reg      <= held_next_reg;
      split_size_reg      <= held_size_reg;
      split_left_reg      <= held_beats_reg - held_reach_reg;
      split_row_beats_reg <= 9'd256 >> held_size_reg;
      split_wrap_mask_reg <= held_wrap_mask_reg;
      split_coherent_reg  <= held_coherent_reg;
      split_short_reg     <= held_short_reg;
    end else if (later_take) begin
      split_addr_reg <= (split_addr_reg & ~split_wrap_mask_reg) |
          ((split_addr_reg + 12'h100) & split_wrap_mask_reg);
      split_left_reg <= split_left_reg - split_row_beats_reg;
    end
  end

endmodule
