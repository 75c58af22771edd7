// Header and inline units of granted messages, placed into the flit images of the packer.
`include "gsl_defs.vh"
module gsl_xfr_tx_place (
    input  wire                    clk,
    // OFFERED UNITS
    input  wire [           127:0] wr_res_hdr,
    input  wire [             1:0] wr_res_hdr_units,
    input  wire [           191:0] wr_res_inl,
    input  wire [             1:0] wr_res_inl_units,
    input  wire [           127:0] rd_res_hdr,
    input  wire [             1:0] rd_res_hdr_units,
    input  wire [           191:0] rd_res_inl,
    input  wire [             1:0] rd_res_inl_units,
    input  wire [           127:0] rsp0_res_hdr,
    input  wire [             1:0] rsp0_res_hdr_units,
    input  wire [           191:0] rsp0_res_inl,
    input  wire [             1:0] rsp0_res_inl_units,
    input  wire [           127:0] rsp1_res_hdr,
    input  wire [             1:0] rsp1_res_hdr_units,
    input  wire [           191:0] rsp1_res_inl,
    input  wire [             1:0] rsp1_res_inl_units,
    input  wire [           127:0] mgt_res_hdr,
    input  wire [             1:0] mgt_res_hdr_units,
    input  wire [           191:0] mgt_res_inl,
    input  wire [             1:0] mgt_res_inl_units,
    input  wire [           127:0] cm_res_hdr,
    input  wire [             1:0] cm_res_hdr_units,
    input  wire [           191:0] cm_res_inl,
    input  wire [             1:0] cm_res_inl_units,
    // GRANT CYCLE
    input  wire                    pa_mgt_en,
    input  wire [             4:0] pa_mgt_pos,
    input  wire                    pa_cm_en,
    input  wire [             4:0] pa_cm_pos,
    input  wire                    pa_rsp0_en,
    input  wire [             4:0] pa_rsp0_pos,
    input  wire                    pa_rsp1_en,
    input  wire [             4:0] pa_rsp1_pos,
    input  wire                    pa_row_rsp1,
    // CYCLE AFTER THE GRANT
    input  wire                    pb_rd_en,
    input  wire [             4:0] pb_rd_pos,
    input  wire                    pb_wr_en,
    input  wire [             4:0] pb_wr_pos,
    input  wire                    pb_row_en,
    input  wire [             4:0] pb_row_pos,
    input  wire                    img_we,
    input  wire [             1:0] img_widx,
    // READ, CYCLE BEFORE THE MERGE
    input  wire                    img_re,
    input  wire [             1:0] img_ridx,
    output wire [`GSL_UNITS_W-1:0] img_rdata
);

  localparam UW = `GSL_UNIT_W;
  localparam NU = `GSL_UNITS;

  // Header units then inline units, packed from unit 0, and zero beyond them.
  function [5*UW-1:0] head_units;
    input [127:0] hdr;
    input [1:0] hdr_units;
    input [191:0] inl;
    input [1:0] inl_units;
    reg [5*UW-1:0] packed_units;
    reg [2:0] count;
    integer u;
    begin
      packed_units = (hdr_units == 2'd2) ? {inl, hdr} : {64'd0, inl, hdr[63:0]};
      count = {1'b0, hdr_units} + {1'b0, inl_units};
      for (u = 0; u < 5; u = u + 1) begin
        if (u[2:0] >= count) begin
          packed_units[u*UW+:UW] = {UW{1'b0}};
        end
      end
      head_units = packed_units;
    end
  endfunction

  // Puts four units at unit position pos of a flit body, and nothing when en is low.
  function [`GSL_UNITS_W-1:0] place4;
    input [4*UW-1:0] head;
    input [4:0] pos;
    input en;
    reg [`GSL_UNITS_W-1:0] body;
    integer i;
    integer j;
    begin
      body = {`GSL_UNITS_W{1'b0}};
      for (i = 0; i < NU; i = i + 1) begin
        for (j = 0; j < 4; j = j + 1) begin
          if (en && (({1'b0, pos} + j[5:0]) == i[5:0])) begin
            body[i*UW+:UW] = body[i*UW+:UW] | head[j*UW+:UW];
          end
        end
      end
      place4 = body;
    end
  endfunction

  function [`GSL_UNITS_W-1:0] place2;
    input [2*UW-1:0] head;
    input [4:0] pos;
    input en;
    reg [`GSL_UNITS_W-1:0] body;
    integer i;
    begin
      body = {`GSL_UNITS_W{1'b0}};
      for (i = 0; i < NU; i = i + 1) begin
        if (en && (pos == i[4:0])) begin
          body[i*UW+:UW] = head[UW-1:0];
        end
        if (en && (({1'b0, pos} + 6'd1) == i[5:0])) begin
          body[i*UW+:UW] = head[2*UW-1:UW];
        end
      end
      place2 = body;
    end
  endfunction

  // OFFERED HEADS
  // Messages of mgt and wr have at most four head units, the others two.
  wire [5*UW-1:0] wr_all = head_units(wr_res_hdr, wr_res_hdr_units, wr_res_inl, wr_res_inl_units);
  wire [5*UW-1:0] rd_all = head_units(rd_res_hdr, rd_res_hdr_units, rd_res_inl, rd_res_inl_units);
  wire [5*UW-1:0] rsp0_all = head_units(
      rsp0_res_hdr, rsp0_res_hdr_units, rsp0_res_inl, rsp0_res_inl_units
  );
  wire [5*UW-1:0] rsp1_all = head_units(
      rsp1_res_hdr, rsp1_res_hdr_units, rsp1_res_inl, rsp1_res_inl_units
  );
  wire [5*UW-1:0] mgt_all = head_units(
      mgt_res_hdr, mgt_res_hdr_units, mgt_res_inl, mgt_res_inl_units
  );
  wire [5*UW-1:0] cm_all = head_units(cm_res_hdr, cm_res_hdr_units, cm_res_inl, cm_res_inl_units);
  wire [4*UW-1:0] wr_units = wr_all[4*UW-1:0];
  wire [2*UW-1:0] rd_units = rd_all[2*UW-1:0];
  wire [2*UW-1:0] rsp0_units = rsp0_all[2*UW-1:0];
  wire [2*UW-1:0] rsp1_units = rsp1_all[2*UW-1:0];
  wire [4*UW-1:0] mgt_units = mgt_all[4*UW-1:0];
  wire [2*UW-1:0] cm_units = cm_all[2*UW-1:0];
  wire unused_units = &{1'b0, wr_all[5*UW-1:4*UW], rd_all[5*UW-1:2*UW], rsp0_all[5*UW-1:2*UW],
      rsp1_all[5*UW-1:2*UW], mgt_all[5*UW-1:4*UW], cm_all[5*UW-1:2*UW]};

  // wr, rd and the row head of a response are placed one cycle after the grant
  reg [4*UW-1:0] wr_held_reg;
  reg [2*UW-1:0] rd_held_reg;
  reg [2*UW-1:0] row_held_reg;

  always @(posedge clk) begin
    wr_held_reg  <= wr_units;
    rd_held_reg  <= rd_units;
    row_held_reg <= pa_row_rsp1 ? rsp1_units : rsp0_units;
  end

  // SHARED PLACEMENT
  // The grant cycle and the cycle after it never fall in the same cycle for
  // two flits, so the four placers serve both.
  wire b_phase = img_we;
  wire [4*UW-1:0] lane0_units = b_phase ? wr_held_reg : mgt_units;
  wire [2*UW-1:0] lane1_units = b_phase ? rd_held_reg : cm_units;
  wire [2*UW-1:0] lane2_units = b_phase ? row_held_reg : rsp0_units;
  wire [4:0] lane0_pos = b_phase ? pb_wr_pos : pa_mgt_pos;
  wire [4:0] lane1_pos = b_phase ? pb_rd_pos : pa_cm_pos;
  wire [4:0] lane2_pos = b_phase ? pb_row_pos : pa_rsp0_pos;
  wire lane0_en = b_phase ? pb_wr_en : pa_mgt_en;
  wire lane1_en = b_phase ? pb_rd_en : pa_cm_en;
  wire lane2_en = b_phase ? pb_row_en : pa_rsp0_en;

  wire [`GSL_UNITS_W-1:0] lane0 = place4(lane0_units, lane0_pos, lane0_en);
  wire [`GSL_UNITS_W-1:0] lane1 = place2(lane1_units, lane1_pos, lane1_en);
  wire [`GSL_UNITS_W-1:0] lane2 = place2(lane2_units, lane2_pos, lane2_en);
  wire [`GSL_UNITS_W-1:0] lane3 = place2(rsp1_units, pa_rsp1_pos, pa_rsp1_en & ~b_phase);
  wire [`GSL_UNITS_W-1:0] placed = lane0 | lane1 | lane2 | lane3;

  // IMAGES
  // Four flits are in the record pipeline at once, so the images sit in a
  // four-entry register file and are read one cycle before the merge.
  reg [`GSL_UNITS_W-1:0] stage_reg;
  wire [`GSL_UNITS_W-1:0] img_next = stage_reg | placed;

  always @(posedge clk) begin
    stage_reg <= placed;
  end

  gsl_ram_1r1w #(
      .WIDTH(`GSL_UNITS_W),
      .DEPTH(4)
  ) u_images (
      .clk  (clk),
      .we   (img_we),
      .waddr(img_widx),
      .wdata(img_next),
      .re   (img_re),
      .raddr(img_ridx),
      .rdata(img_rdata)
  );

endmodule
