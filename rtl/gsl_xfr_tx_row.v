// Row data of the packer: fetched rows, their rotation into flit position, and the final merge.
`include "gsl_defs.vh"
module gsl_xfr_tx_row #(
    parameter LANE_W = `GSL_UNIT_W  // bits of every unit carried here
) (
    input  wire                             clk,
    input  wire                             rst,
    input  wire                             link_rst,
    // FETCH
    input  wire                             fetch_push,
    input  wire [                      5:0] fetch_rot,
    input  wire                             at_wrow_valid,
    input  wire [`GSL_ROW_UNITS*LANE_W-1:0] at_wrow_data,
    input  wire [ `GSL_BE_UNITS*LANE_W-1:0] at_wrow_strb,
    input  wire                             ex_rrow_valid,
    input  wire [`GSL_ROW_UNITS*LANE_W-1:0] ex_rrow_data,
    // MERGE
    input  wire                             merge_valid,
    input  wire [    `GSL_UNITS*LANE_W-1:0] merge_img,
    input  wire                             merge_cu,
    input  wire                             merge_new_en,
    input  wire [                      5:0] merge_new_be_lo,
    input  wire                             merge_cont_en,
    input  wire [                      1:0] merge_cont_m,
    input  wire [                      5:0] merge_cont_end,
    output reg  [    `GSL_UNITS*LANE_W-1:0] merge_units
);

  // Units are cut into lanes of LANE_W bits. Every step below moves whole
  // units, so lane b of one unit only meets lane b of another, and the
  // datapath can be split across instances by lane.
  localparam NU = `GSL_UNITS;
  localparam RU = `GSL_ROW_UNITS + `GSL_BE_UNITS;  // ring of row and byte-enable units
  localparam RW = RU * LANE_W;

  // Rotates a ring of RU units up by k units: unit j moves to unit j+k, modulo RU.
  function [RW-1:0] ring_up;
    input [RW-1:0] ring;
    input integer k;
    begin
      ring_up = (ring << (k * LANE_W)) | (ring >> (RW - k * LANE_W));
    end
  endfunction

  // PENDING FETCHES
  // The rotation is kept as one-hot steps of 1 and 6 units, since 36 = 6 x 6
  // and two six-way AND-OR levels take fewer cells than a binary mux tree.
  reg     [ 1:0] pend_count_reg;
  reg     [11:0] pend0_reg;  // {step of 6, step of 1}, oldest
  reg     [11:0] pend1_reg;
  wire           arrive = (at_wrow_valid | ex_rrow_valid) & (pend_count_reg != 2'd0);
  reg     [ 5:0] push_fine_hot;
  reg     [ 5:0] push_coarse_hot;
  integer        q;
  integer        r;

  always @* begin
    push_fine_hot   = 6'd0;
    push_coarse_hot = 6'd0;
    for (q = 0; q < 6; q = q + 1) begin
      for (r = 0; r < 6; r = r + 1) begin
        if (fetch_rot == q[5:0] * 6'd6 + r[5:0]) begin
          push_fine_hot[r]   = 1'b1;
          push_coarse_hot[q] = 1'b1;
        end
      end
    end
  end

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
        pend0_reg <= {push_coarse_hot, push_fine_hot};
      end else begin
        pend1_reg <= {push_coarse_hot, push_fine_hot};
      end
    end
  end

  // ROTATION
  // The byte-enable units follow the row in a ring of 36 units, so they come
  // to rest just ahead of row unit 0. Rotating the ring by the row's first
  // flit position puts byte enables and row at their slots in one shifter.
  // Rows without byte enables never unmask the four ring units ahead of them.
  wire [`GSL_ROW_UNITS*LANE_W-1:0] arrive_data = at_wrow_valid ? at_wrow_data : ex_rrow_data;
  wire [RW-1:0] ring_in = {at_wrow_strb, arrive_data};
  wire [5:0] fine_hot = pend0_reg[5:0];
  wire [5:0] coarse_hot = pend0_reg[11:6];
  reg [RW-1:0] fine;
  reg [RW-1:0] rotated;
  integer j;

  always @* begin
    fine = {RW{1'b0}};
    rotated = {RW{1'b0}};
    for (j = 0; j < 6; j = j + 1) begin
      fine = fine | ({RW{fine_hot[j]}} & ring_up(ring_in, j));
    end
    for (j = 0; j < 6; j = j + 1) begin
      rotated = rotated | ({RW{coarse_hot[j]}} & ring_up(fine, 6 * j));
    end
  end

  // ROW STORE
  // The newest row waits in the new register for the first flit of its
  // message and moves to the continuation register when that flit is merged.
  // The next row arrives no earlier than that merge, since it is fetched at
  // least two cycles later.
  reg [RW-1:0] new_ring_reg;
  reg [RW-1:0] cont_ring_reg;
  reg          third_reg;  // next continuation is the third flit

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
  wire [3:0] cont_hot = {
    third_reg & (merge_cont_m == 2'd3),
    third_reg & (merge_cont_m != 2'd3),
    ~third_reg & (merge_cont_m != 2'd1),
    ~third_reg & (merge_cont_m == 2'd1)
  };
  wire [RW-1:0] cont_by5 = ring_up(cont_ring_reg, 5);
  wire [RW-1:0] cont_by6 = ring_up(cont_ring_reg, 6);
  wire [RW-1:0] cont_by10 = ring_up(cont_ring_reg, 10);
  wire [RW-1:0] cont_by11 = ring_up(cont_ring_reg, 11);
  wire [RW-1:0] cont_data = ({RW{cont_hot[0]}} & cont_by5) | ({RW{cont_hot[1]}} & cont_by6) |
      ({RW{cont_hot[2]}} & cont_by10) | ({RW{cont_hot[3]}} & cont_by11);
  wire [RW-1:0] new_ring = new_ring_reg;

  // MERGE
  reg [NU*LANE_W-1:0] merged;
  integer i;

  always @* begin
    merged = merge_img;
    for (i = 0; i < NU; i = i + 1) begin
      if (merge_new_en && (i[5:0] >= merge_new_be_lo)) begin
        merged[i*LANE_W+:LANE_W] = merged[i*LANE_W+:LANE_W] | new_ring[i*LANE_W+:LANE_W];
      end
      if (merge_cont_en && (i[5:0] >= {5'd0, merge_cu}) && (i[5:0] < merge_cont_end)) begin
        merged[i*LANE_W+:LANE_W] = merged[i*LANE_W+:LANE_W] | cont_data[i*LANE_W+:LANE_W];
      end
    end
  end

  // Units are taken only with a valid flit, so they are not cleared between flits.
  always @(posedge clk) begin
    merge_units <= merged;
  end

  wire unused_ring = &{1'b0, new_ring[RW-1:NU*LANE_W], cont_data[RW-1:NU*LANE_W]};

endmodule
