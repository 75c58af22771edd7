// Row data of the packer: fetched rows, their rotation into flit position, and the final merge.
`include "gsl_defs.vh"
module gsl_xfr_tx_row (
    input  wire                       clk,
    input  wire                       rst,
    input  wire                       link_rst,
    // FETCH
    input  wire                       fetch_push,
    input  wire [                5:0] fetch_rot,
    input  wire                       at_wrow_valid,
    input  wire [     `GSL_ROW_W-1:0] at_wrow_data,
    input  wire [`GSL_ROW_STRB_W-1:0] at_wrow_strb,
    input  wire                       ex_rrow_valid,
    input  wire [     `GSL_ROW_W-1:0] ex_rrow_data,
    // MERGE
    input  wire                       merge_valid,
    input  wire [   `GSL_UNITS_W-1:0] merge_img,
    input  wire                       merge_cu,
    input  wire                       merge_new_en,
    input  wire [                5:0] merge_new_be_lo,
    input  wire                       merge_cont_en,
    input  wire [                1:0] merge_cont_m,
    input  wire [                5:0] merge_cont_end,
    output reg  [   `GSL_UNITS_W-1:0] merge_units
);

  localparam UW = `GSL_UNIT_W;
  localparam NU = `GSL_UNITS;
  localparam RU = `GSL_ROW_UNITS + `GSL_BE_UNITS;  // ring of row and byte-enable units
  localparam RW = RU * UW;

  // Rotates a ring of RU units up by k units: unit j moves to unit j+k, modulo RU.
  function [RW-1:0] ring_up;
    input [RW-1:0] ring;
    input integer k;
    begin
      ring_up = (ring << (k * UW)) | (ring >> (RW - k * UW));
    end
  endfunction

  // PENDING FETCHES
  reg  [1:0] pend_count_reg;
  reg  [5:0] pend0_reg;  // rotation, oldest
  reg  [5:0] pend1_reg;
  wire       arrive = (at_wrow_valid | ex_rrow_valid) & (pend_count_reg != 2'd0);
  wire [5:0] pend_head = pend0_reg;

  always @(posedge clk) begin
    if (rst | link_rst) begin
      pend_count_reg <= 2'd0;
    end else begin
      pend_count_reg <= pend_count_reg + {1'b0, fetch_push} - {1'b0, arrive};
    end
  end

  always @(posedge clk) begin
    if (arrive) begin
      pend0_reg <= pend1_reg;
    end
    if (fetch_push) begin
      if (pend_count_reg == 2'd0 || (pend_count_reg == 2'd1 && arrive)) begin
        pend0_reg <= fetch_rot;
      end else begin
        pend1_reg <= fetch_rot;
      end
    end
  end

  // ROTATION
  // The byte-enable units follow the row in a ring of 36 units, so they come
  // to rest just ahead of row unit 0. Rotating the ring by the row's first
  // flit position puts byte enables and row at their slots in one shifter.
  // Rows without byte enables never unmask the four ring units ahead of them.
  wire [`GSL_ROW_W-1:0] arrive_data = at_wrow_valid ? at_wrow_data : ex_rrow_data;
  wire [        RW-1:0] ring_in = {at_wrow_strb, arrive_data};
  wire [        RW-1:0] rot1 = pend_head[0] ? ring_up(ring_in, 1) : ring_in;
  wire [        RW-1:0] rot2 = pend_head[1] ? ring_up(rot1, 2) : rot1;
  wire [        RW-1:0] rot4 = pend_head[2] ? ring_up(rot2, 4) : rot2;
  wire [        RW-1:0] rot8 = pend_head[3] ? ring_up(rot4, 8) : rot4;
  wire [        RW-1:0] rot16 = pend_head[4] ? ring_up(rot8, 16) : rot8;
  wire [        RW-1:0] rotated = pend_head[5] ? ring_up(rot16, 32) : rot16;

  // ROW STORE
  // The newest row waits in the new register for the first flit of its
  // message and moves to the continuation register when that flit is merged.
  // The next row arrives no earlier than that merge, since it is fetched at
  // least two cycles later.
  reg  [        RW-1:0] new_ring_reg;
  reg  [        RW-1:0] cont_ring_reg;
  reg                   third_reg;  // next continuation is the third flit

  always @(posedge clk) begin
    if (arrive) begin
      new_ring_reg <= rotated;
    end
    if (merge_valid && merge_new_en) begin
      cont_ring_reg <= new_ring_reg;
    end
  end

  always @(posedge clk) begin
    if (rst | link_rst) begin
      third_reg <= 1'b0;
    end else if (merge_valid && merge_new_en) begin
      third_reg <= 1'b0;
    end else if (merge_valid && merge_cont_en) begin
      third_reg <= 1'b1;
    end
  end

  // CONTINUATION
  // The first flit ends at ring unit 30 and a full second flit takes 31 more,
  // so the ring is rotated up by m+4 for the second flit and by m+8 for the
  // third, with m the unit offset kept by the calendar.
  reg [RW-1:0] cont_m_ring;

  always @* begin
    case (merge_cont_m)
      2'd1: cont_m_ring = ring_up(cont_ring_reg, 5);
      2'd2: cont_m_ring = ring_up(cont_ring_reg, 6);
      default: cont_m_ring = ring_up(cont_ring_reg, 7);
    endcase
  end

  wire [RW-1:0] cont_data = third_reg ? ring_up(cont_m_ring, 4) : cont_m_ring;
  wire [RW-1:0] new_ring = new_ring_reg;

  // MERGE
  reg [`GSL_UNITS_W-1:0] merged;
  integer i;

  always @* begin
    merged = merge_img;
    for (i = 0; i < NU; i = i + 1) begin
      if (merge_new_en && (i[5:0] >= merge_new_be_lo)) begin
        merged[i*UW+:UW] = merged[i*UW+:UW] | new_ring[i*UW+:UW];
      end
      if (merge_cont_en && (i[5:0] >= {5'd0, merge_cu}) && (i[5:0] < merge_cont_end)) begin
        merged[i*UW+:UW] = merged[i*UW+:UW] | cont_data[i*UW+:UW];
      end
    end
  end

  // Units are taken only with a valid flit, so they are not cleared between flits.
  always @(posedge clk) begin
    merge_units <= merged;
  end

  wire unused_ring = &{1'b0, new_ring[RW-1:NU*UW], cont_data[RW-1:NU*UW]};

endmodule
