// Units past the second of a coherence bundle, held per flit image and merged into it.
`include "gsl_defs.vh"
module gsl_xfr_tx_coh (
    input  wire                    clk,
    input  wire                    rst,
    // GRANT CYCLE
    input  wire [             1:0] cm_res_hdr_units,
    input  wire [           191:0] cm_res_inl,
    input  wire [             1:0] cm_res_inl_units,
    input  wire                    pa_cm_en,
    input  wire [             4:0] pa_cm_pos,
    // IMAGE WRITE, CYCLE AFTER THE GRANT
    input  wire                    img_we,
    input  wire [             1:0] img_widx,
    // MERGE
    input  wire [             1:0] img_pre_ridx,      // image merged in the next cycle
    input  wire [`GSL_UNITS_W-1:0] img_rdata,
    output wire [`GSL_UNITS_W-1:0] img_merged
);

  localparam UW = `GSL_UNIT_W;
  localparam NU = `GSL_UNITS;
  localparam XW = 1 + 5 + 3 * UW;

  // EXTRA UNITS OF THE GRANTED BUNDLE
  // With a one-unit header the inline units start at bundle unit 1.
  wire [3*UW-1:0] past_two = (cm_res_hdr_units == 2'd2) ? cm_res_inl :
      {{UW{1'b0}}, cm_res_inl[3*UW-1:UW]};
  wire [2:0] unit_count = {1'b0, cm_res_hdr_units} + {1'b0, cm_res_inl_units};
  wire [3*UW-1:0] extra_units = {
    (unit_count > 3'd4) ? past_two[2*UW+:UW] : {UW{1'b0}},
    (unit_count > 3'd3) ? past_two[UW+:UW] : {UW{1'b0}},
    (unit_count > 3'd2) ? past_two[0+:UW] : {UW{1'b0}}
  };
  wire extra_en = pa_cm_en && (unit_count > 3'd2);

  reg [XW-1:0] hold_reg;

  always @(posedge clk) begin
    if (rst) begin
      hold_reg <= {XW{1'b0}};
    end else begin
      hold_reg <= {extra_en, pa_cm_pos, extra_units};
    end
  end

  // PER-IMAGE RECORDS
  reg [XW-1:0] slot_reg[0:3];
  integer s;

  always @(posedge clk) begin
    if (rst) begin
      for (s = 0; s < 4; s = s + 1) begin
        slot_reg[s] <= {XW{1'b0}};
      end
    end else if (img_we) begin
      slot_reg[img_widx] <= hold_reg;
    end
  end

  // READ A CYCLE EARLY
  wire [XW-1:0] pick = slot_reg[img_pre_ridx];
  wire pick_en = pick[XW-1];
  wire [4:0] pick_pos = pick[XW-2-:5];
  reg [NU-1:0] hot_reg;
  reg [3*UW-1:0] units_reg;
  integer h;

  always @(posedge clk) begin
    for (h = 0; h < NU; h = h + 1) begin
      hot_reg[h] <= pick_en && (pick_pos == h[4:0]);
    end
    units_reg <= pick[3*UW-1:0];
  end

  // MERGE
  // The bundle head takes units pos and pos+1, placed by the packer, so the
  // extra units go to pos+2 to pos+4.
  reg [`GSL_UNITS_W-1:0] extra_body;
  integer i;

  always @(*) begin
    extra_body = {`GSL_UNITS_W{1'b0}};
    for (i = 2; i < NU; i = i + 1) begin
      extra_body[i*UW+:UW] = hot_reg[i-2] ? units_reg[0+:UW] : {UW{1'b0}};
      if (i >= 3) begin
        extra_body[i*UW+:UW] = extra_body[i*UW+:UW] | (hot_reg[i-3] ? units_reg[UW+:UW] : {UW{1'b0}});
      end
      if (i >= 4) begin
        extra_body[i*UW+:UW] = extra_body[i*UW+:UW] |
            (hot_reg[i-4] ? units_reg[2*UW+:UW] : {UW{1'b0}});
      end
    end
  end

  assign img_merged = img_rdata | extra_body;

endmodule
