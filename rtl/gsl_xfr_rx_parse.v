// Message starts of one flit, found by a two-cycle scan over groups of four units.
`include "gsl_defs.vh"
module gsl_xfr_rx_parse #(
    parameter COHERENT = 0
) (
    input  wire                    clk,
    input  wire                    dec_en,
    input  wire [`GSL_UNITS_W-1:0] flit,
    input  wire                    full,
    input  wire                    scan_en,
    input  wire [             5:0] scan_rem,
    output reg  [            30:0] st_read,
    output reg  [            30:0] st_atom,
    output reg  [            30:0] st_rsp,
    output reg  [            30:0] st_cpla,
    output reg  [            30:0] st_mgmt,
    output reg  [            30:0] st_snp,
    output reg  [            30:0] st_carry,
    output reg  [        31*6-1:0] st_carry_rem,
    output reg  [            30:0] st_err
);

  // Position 31 and, without a full flit, position 30 are fillers of length one.
  // A message whose header would start on a filler begins in the next flit.

  // UNIT DECODE
  reg     [32*2-1:0] short_len;  // length minus one
  reg     [  32-1:0] long_msg;
  reg     [  31-1:0] class_read;
  reg     [  31-1:0] class_atom;
  reg     [  31-1:0] class_rsp;
  reg     [  31-1:0] class_cpla;
  reg     [  31-1:0] class_mgmt;
  reg     [  31-1:0] class_snp;
  reg     [  31-1:0] class_err;
  reg     [  31-1:0] fits;
  reg     [31*6-1:0] carry_rem;

  integer            p;
  reg     [     3:0] opcode;
  reg     [     5:0] length;
  reg     [     6:0] end_pos;
  reg     [     6:0] flit_units;
  reg                be_bit;
  reg     [     1:0] atom_kind;
  reg                atom_size;
  reg     [     1:0] payload;
  reg                valid_pos;

  always @(*) begin
    flit_units = full ? 7'd31 : 7'd30;
    short_len = {64{1'b0}};
    long_msg = {32{1'b0}};
    class_read = {31{1'b0}};
    class_atom = {31{1'b0}};
    class_rsp = {31{1'b0}};
    class_cpla = {31{1'b0}};
    class_mgmt = {31{1'b0}};
    class_snp = {31{1'b0}};
    class_err = {31{1'b0}};
    fits = {31{1'b0}};
    carry_rem = {31 * 6{1'b0}};
    end_pos = 7'd0;
    for (p = 0; p < 31; p = p + 1) begin
      opcode = flit[64*p+:4];
      be_bit = flit[64*p+34];
      atom_kind = flit[64*p+35+:2];
      atom_size = flit[64*p+40];
      payload = flit[64*p+12+:2];
      valid_pos = (p < 30) || full;
      length = 6'd1;
      case (opcode)
        `GSL_OP_WR_S, `GSL_OP_CPL_D: length = 6'd33;
        `GSL_OP_WR_L: length = be_bit ? 6'd38 : 6'd34;
        `GSL_OP_RD_L, `GSL_OP_SNP, `GSL_OP_CPL_A, `GSL_OP_GO, `GSL_OP_GRANT: length = 6'd2;
        `GSL_OP_ATOM: length = (atom_kind == `GSL_AK_COMPARE && atom_size) ? 6'd4 : 6'd3;
        `GSL_OP_MGT: length = 6'd1 + {4'd0, payload};
        default: length = 6'd1;
      endcase
      if (valid_pos) begin
        short_len[2*p+:2] = length[1:0] - 2'd1;
        long_msg[p] = (length > 6'd4);
        class_read[p] = (opcode == `GSL_OP_RD_S) || (opcode == `GSL_OP_RD_L);
        class_atom[p] = (opcode == `GSL_OP_ATOM);
        class_rsp[p] = (opcode == `GSL_OP_CPL) || (opcode == `GSL_OP_CPL_D) ||
            (opcode == `GSL_OP_CPL_A) ||
            ((COHERENT != 0) && ((opcode == `GSL_OP_SRSP) || (opcode == `GSL_OP_GO)));
        class_cpla[p] = (opcode == `GSL_OP_CPL_A);
        class_mgmt[p] = (opcode == `GSL_OP_MGT) || (opcode == `GSL_OP_GRANT);
        class_snp[p] = (COHERENT != 0) && (opcode == `GSL_OP_SNP);
        class_err[p] = (opcode > `GSL_OP_GRANT) ||
            ((COHERENT == 0) && ((opcode == `GSL_OP_SNP) || (opcode == `GSL_OP_SRSP) ||
                                 (opcode == `GSL_OP_GO)));
        end_pos = p[6:0] + {1'b0, length};
        fits[p] = (end_pos <= flit_units);
        carry_rem[6*p+:6] = end_pos[5:0] - flit_units[5:0];
      end
    end
  end

  // GROUP WALK
  // Starts inside each group of four for every entry offset, and the offset into
  // the next group. Exit 4 means a long message covers the rest of the flit.
  reg     [8*4*4-1:0] group_start;
  reg     [8*4*3-1:0] group_exit;

  integer             g;
  integer             e;
  integer             i;
  reg     [      1:0] skip;
  reg                 none;
  reg                 here;
  integer             q;

  always @(*) begin
    group_start = {8 * 4 * 4{1'b0}};
    group_exit  = {8 * 4 * 3{1'b0}};
    for (g = 0; g < 8; g = g + 1) begin
      for (e = 0; e < 4; e = e + 1) begin
        skip = e[1:0];
        none = 1'b0;
        for (i = 0; i < 4; i = i + 1) begin
          q = 4 * g + i;
          here = !none && (skip == 2'd0);
          group_start[(g*4+e)*4+i] = here;
          if (here) begin
            if (long_msg[q]) begin
              none = 1'b1;
            end else begin
              skip = short_len[2*q+:2];
            end
          end else if (!none) begin
            skip = skip - 2'd1;
          end
        end
        group_exit[(g*4+e)*3+:3] = none ? 3'd4 : {1'b0, skip};
      end
    end
  end

  // FIRST SCAN LEVEL
  reg     [8*4*8-1:0] pair_start;
  reg     [8*4*3-1:0] pair_exit;
  reg     [      2:0] first_exit;
  integer             later;
  integer             pg;
  integer             pe;

  always @(*) begin
    for (pg = 0; pg < 8; pg = pg + 1) begin
      for (pe = 0; pe < 4; pe = pe + 1) begin
        first_exit = group_exit[(pg*4+pe)*3+:3];
        later = (pg + 1) * 4 + {30'd0, first_exit[1:0]};
        pair_start[(pg*4+pe)*8+:8] = {4'd0, group_start[(pg*4+pe)*4+:4]};
        pair_exit[(pg*4+pe)*3+:3] = first_exit;
        if (pg < 7 && !first_exit[2]) begin
          pair_start[(pg*4+pe)*8+4+:4] = group_start[later*4+:4];
          pair_exit[(pg*4+pe)*3+:3] = group_exit[later*3+:3];
        end
      end
    end
  end

  // DECODE REGISTERS
  reg [8*4*8-1:0] pair_start_reg;
  reg [8*4*3-1:0] pair_exit_reg;
  reg [   31-1:0] class_read_reg;
  reg [   31-1:0] class_atom_reg;
  reg [   31-1:0] class_rsp_reg;
  reg [   31-1:0] class_cpla_reg;
  reg [   31-1:0] class_mgmt_reg;
  reg [   31-1:0] class_snp_reg;
  reg [   31-1:0] class_err_reg;
  reg [   31-1:0] fits_reg;
  reg [ 31*6-1:0] carry_rem_reg;
  reg [   31-1:0] valid_reg;

  always @(posedge clk) begin
    if (dec_en) begin
      pair_start_reg <= pair_start;
      pair_exit_reg <= pair_exit;
      class_read_reg <= class_read;
      class_atom_reg <= class_atom;
      class_rsp_reg <= class_rsp;
      class_cpla_reg <= class_cpla;
      class_mgmt_reg <= class_mgmt;
      class_snp_reg <= class_snp;
      class_err_reg <= class_err;
      fits_reg <= fits;
      carry_rem_reg <= carry_rem;
      valid_reg <= {full, {30{1'b1}}};
    end
  end

  // SUFFIX SCAN
  function automatic [8*4*32-1:0] scan_mask;
    input [8*4*32-1:0] mask_in;
    input [8*4*3-1:0] exit_in;
    input integer span;
    integer       sg;
    integer       se;
    integer       next;
    reg     [2:0] step;
    begin
      for (sg = 0; sg < 8; sg = sg + 1) begin
        for (se = 0; se < 4; se = se + 1) begin
          step = exit_in[(sg*4+se)*3+:3];
          next = (sg + span) * 4 + {30'd0, step[1:0]};
          scan_mask[(sg*4+se)*32+:32] = mask_in[(sg*4+se)*32+:32];
          if (sg + span < 8 && !step[2]) begin
            scan_mask[(sg*4+se)*32+:32] = mask_in[(sg*4+se)*32+:32] | mask_in[next*32+:32];
          end
        end
      end
    end
  endfunction

  function automatic [8*4*3-1:0] scan_exit;
    input [8*4*3-1:0] exit_in;
    input integer span;
    integer       sg;
    integer       se;
    integer       next;
    reg     [2:0] step;
    begin
      for (sg = 0; sg < 8; sg = sg + 1) begin
        for (se = 0; se < 4; se = se + 1) begin
          step = exit_in[(sg*4+se)*3+:3];
          next = (sg + span) * 4 + {30'd0, step[1:0]};
          scan_exit[(sg*4+se)*3+:3] = step;
          if (sg + span < 8 && !step[2]) begin
            scan_exit[(sg*4+se)*3+:3] = exit_in[next*3+:3];
          end
        end
      end
    end
  endfunction

  reg     [8*4*32-1:0] mask_1;
  integer              mg;
  integer              me;
  wire    [8*4*32-1:0] mask_2 = scan_mask(mask_1, pair_exit_reg, 2);
  wire    [ 8*4*3-1:0] exit_2 = scan_exit(pair_exit_reg, 2);
  wire    [8*4*32-1:0] mask_3 = scan_mask(mask_2, exit_2, 4);

  always @(*) begin
    for (mg = 0; mg < 8; mg = mg + 1) begin
      for (me = 0; me < 4; me = me + 1) begin
        mask_1[(mg*4+me)*32+:32] = {24'd0, pair_start_reg[(mg*4+me)*8+:8]} << (4 * mg);
      end
    end
  end

  // START SELECT
  wire [30:0] starts_all = scan_rem[5] ? 31'd0 : mask_3[scan_rem[4:0]*32+:31];
  wire [30:0] starts = starts_all & valid_reg;

  always @(posedge clk) begin
    if (scan_en) begin
      st_read <= starts & class_read_reg & fits_reg;
      st_atom <= starts & class_atom_reg & fits_reg;
      st_rsp <= starts & class_rsp_reg & fits_reg;
      st_cpla <= starts & class_cpla_reg & fits_reg;
      st_mgmt <= starts & class_mgmt_reg & fits_reg;
      st_snp <= starts & class_snp_reg & fits_reg;
      st_carry <= starts & ~fits_reg;
      st_carry_rem <= carry_rem_reg;
      st_err <= starts & class_err_reg;
    end
  end

endmodule
