// Row data of the packer: fetched rows, their rotation into flit position, and the final merge.
`include "gsl_defs.vh"
module gsl_xfr_tx_row (
    input  wire                       clk,
    input  wire                       rst,
    input  wire                       link_rst,
    // FETCH
    input  wire                       fetch_push,
    input  wire                       fetch_reg,
    input  wire [                4:0] fetch_rot,
    input  wire                       at_wrow_valid,
    input  wire [     `GSL_ROW_W-1:0] at_wrow_data,
    input  wire [`GSL_ROW_STRB_W-1:0] at_wrow_strb,
    input  wire                       ex_rrow_valid,
    input  wire [     `GSL_ROW_W-1:0] ex_rrow_data,
    // MERGE
    input  wire [   `GSL_UNITS_W-1:0] merge_img,
    input  wire                       merge_cu,
    input  wire                       merge_new_en,
    input  wire                       merge_new_reg,
    input  wire                       merge_new_be,
    input  wire [                5:0] merge_new_be_lo,
    input  wire [                5:0] merge_new_row_lo,
    input  wire                       merge_cont_en,
    input  wire                       merge_cont_reg,
    input  wire [                1:0] merge_cont_m,
    input  wire [                2:0] merge_cont_be_n,
    input  wire [                4:0] merge_cont_row_lo,
    input  wire [                5:0] merge_cont_end,
    output reg  [   `GSL_UNITS_W-1:0] merge_units
);

  localparam UW = `GSL_UNIT_W;
  localparam NU = `GSL_UNITS;

  // PENDING FETCHES
  reg  [1:0] pend_count_reg;
  reg  [5:0] pend0_reg;  // {row register, rotation}, oldest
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
        pend0_reg <= {fetch_reg, fetch_rot};
      end else begin
        pend1_reg <= {fetch_reg, fetch_rot};
      end
    end
  end

  // ROTATION
  // Row unit j is stored at unit j+rot, so the units that go into the first
  // flit of the message already sit at their slots.
  wire [`GSL_ROW_W-1:0] arrive_data = at_wrow_valid ? at_wrow_data : ex_rrow_data;
  wire [`GSL_ROW_STRB_W-1:0] arrive_strb = at_wrow_valid ? at_wrow_strb : {`GSL_ROW_STRB_W{1'b1}};
  wire [`GSL_ROW_W-1:0] rot1 = pend_head[0] ?
      {arrive_data[`GSL_ROW_W-1-UW:0], arrive_data[`GSL_ROW_W-1-:UW]} : arrive_data;
  wire [`GSL_ROW_W-1:0] rot2 = pend_head[1] ?
      {rot1[`GSL_ROW_W-1-2*UW:0], rot1[`GSL_ROW_W-1-:2*UW]} : rot1;
  wire [`GSL_ROW_W-1:0] rot4 = pend_head[2] ?
      {rot2[`GSL_ROW_W-1-4*UW:0], rot2[`GSL_ROW_W-1-:4*UW]} : rot2;
  wire [`GSL_ROW_W-1:0] rot8 = pend_head[3] ?
      {rot4[`GSL_ROW_W-1-8*UW:0], rot4[`GSL_ROW_W-1-:8*UW]} : rot4;
  wire [`GSL_ROW_W-1:0] rotated = pend_head[4] ?
      {rot8[`GSL_ROW_W-1-16*UW:0], rot8[`GSL_ROW_W-1-:16*UW]} : rot8;

  // ROW STORE
  // Two registers are enough because a row overwrites the one fetched two row
  // messages earlier, which ends no later than the first flit of the message
  // in between and so is merged for the last time before this row returns.
  reg [`GSL_ROW_W-1:0] row0_reg;
  reg [`GSL_ROW_W-1:0] row1_reg;
  reg [`GSL_ROW_STRB_W-1:0] be0_reg;
  reg [`GSL_ROW_STRB_W-1:0] be1_reg;

  always @(posedge clk) begin
    if (arrive && !pend_head[5]) begin
      row0_reg <= rotated;
      be0_reg  <= arrive_strb;
    end
    if (arrive && pend_head[5]) begin
      row1_reg <= rotated;
      be1_reg  <= arrive_strb;
    end
  end

  // MERGE
  wire [     `GSL_ROW_W-1:0] new_row = merge_new_reg ? row1_reg : row0_reg;
  wire [`GSL_ROW_STRB_W-1:0] new_be = merge_new_reg ? be1_reg : be0_reg;
  wire [     `GSL_ROW_W-1:0] cont_raw = merge_cont_reg ? row1_reg : row0_reg;
  wire [`GSL_ROW_STRB_W-1:0] cont_be = merge_cont_reg ? be1_reg : be0_reg;

  // a continued row has moved 1 to 3 units against the flit slots
  reg  [     `GSL_ROW_W-1:0] cont_row;
  always @* begin
    case (merge_cont_m)
      2'd1: cont_row = {cont_raw[`GSL_ROW_W-1-UW:0], cont_raw[`GSL_ROW_W-1-:UW]};
      2'd2: cont_row = {cont_raw[`GSL_ROW_W-1-2*UW:0], cont_raw[`GSL_ROW_W-1-:2*UW]};
      default: cont_row = {cont_raw[`GSL_ROW_W-1-3*UW:0], cont_raw[`GSL_ROW_W-1-:3*UW]};
    endcase
  end

  wire [5:0] cont_be_lo = {5'd0, merge_cu};
  reg [`GSL_UNITS_W-1:0] merged;
  integer i;
  integer b;
  always @* begin
    merged = merge_img;
    for (i = 0; i < NU; i = i + 1) begin
      if (merge_new_en && (i[5:0] >= merge_new_row_lo)) begin
        merged[i*UW+:UW] = merged[i*UW+:UW] | new_row[i*UW+:UW];
      end
      if (merge_cont_en && (i[4:0] >= merge_cont_row_lo) && (i[5:0] < merge_cont_end)) begin
        merged[i*UW+:UW] = merged[i*UW+:UW] | cont_row[i*UW+:UW];
      end
      for (b = 0; b < `GSL_BE_UNITS; b = b + 1) begin
        if (merge_new_en && merge_new_be && (i[5:0] == merge_new_be_lo + b[5:0])) begin
          merged[i*UW+:UW] = merged[i*UW+:UW] | new_be[b*UW+:UW];
        end
        if (merge_cont_en && (i < `GSL_BE_UNITS + 1) &&
            (i[5:0] + 6'd4 == cont_be_lo + {3'd0, merge_cont_be_n} + b[5:0]) &&
            (i[5:0] >= cont_be_lo)) begin
          merged[i*UW+:UW] = merged[i*UW+:UW] | cont_be[b*UW+:UW];
        end
      end
    end
  end

  // Units are taken only with a valid flit, so they are not cleared between flits.
  always @(posedge clk) begin
    merge_units <= merged;
  end

endmodule
