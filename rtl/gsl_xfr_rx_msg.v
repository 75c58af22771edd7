// Messages that end in a flit, taken apart into ingress entries, rows and grants.
`include "gsl_defs.vh"
module gsl_xfr_rx_msg #(
    parameter COHERENT = 0,
    parameter ING_DEPTH = 256,
    parameter CW = $clog2(ING_DEPTH + 1)
) (
    input  wire                       clk,
    input  wire                       rst,
    input  wire                       link_rst,
    input  wire                       msg_en,
    input  wire                       out_en,
    input  wire                       late_en,
    // FLIT AND ITS STARTS
    input  wire [   `GSL_UNITS_W-1:0] flit,
    input  wire                       full,
    input  wire                       replayed,
    input  wire [               30:0] st_read,
    input  wire [               30:0] st_atom,
    input  wire [               30:0] st_rsp,
    input  wire [               30:0] st_cpla,
    input  wire [               30:0] st_mgmt,
    input  wire [               30:0] st_snp,
    input  wire [               30:0] st_carry,
    input  wire [           31*6-1:0] st_carry_rem,
    input  wire [               30:0] st_err,
    output wire [                5:0] scan_rem,
    output wire                       busy,
    // REQ INGRESS
    input  wire [             CW-1:0] req_count,
    output wire [                1:0] req_push_count,
    output wire [    2*`GSL_RQ_W-1:0] req_push_data,
    // DAT INGRESS
    input  wire                       row_full,
    input  wire [                7:0] row_index,
    output wire                       row_push,
    output wire                       row_load,
    output wire [     `GSL_ROW_W-1:0] row_data,
    output wire [`GSL_ROW_STRB_W-1:0] row_strb,
    // RSP INGRESS AND READ BUFFER
    output wire [                2:0] rsp_push_count,
    output wire [    4*`GSL_RS_W-1:0] rsp_push_data,
    output wire                       rbuf_we,
    output wire [     `GSL_TAG_W-1:0] rbuf_tag,
    output wire [     `GSL_ROW_W-1:0] rbuf_data,
    // MGT AND GRANT
    output wire                       mgt_push,
    output wire [    `GSL_UNIT_W-1:0] mgt_hdr,
    output wire [              191:0] mgt_pay,
    output wire                       mgt_replayed,
    output wire                       grant_valid,
    output wire [              127:0] grant,
    // COHERENCE MESSAGES
    output wire                       snp_push,
    output wire [      `GSL_CM_W-1:0] snp_entry,
    output wire [                2:0] snp_gos,
    output wire [                2:0] go_count,
    output wire [                2:0] srsp_count,
    output wire                       proto_err
);

  localparam UW = `GSL_UNIT_W;

  // ENTRY FORMATS
  function automatic [`GSL_RQ_W-1:0] request_entry;
    input [64+`GSL_RADDR_W-1:0] header;
    input [7:0] row;
    input operand_ok;
    reg [3:0] op;
    reg       short_form;
    reg       atom;
    begin
      op = header[`GSL_HDR_OP];
      short_form = (op == `GSL_OP_RD_S) || (op == `GSL_OP_WR_S);
      atom = (op == `GSL_OP_ATOM);
      request_entry = {`GSL_RQ_W{1'b0}};
      request_entry[`GSL_RQ_OP] = op;
      request_entry[`GSL_RQ_TAG] = header[`GSL_HDR_TAG];
      request_entry[`GSL_RQ_SRC] = header[`GSL_HDR_SRC];
      request_entry[`GSL_RQ_DST] = header[`GSL_HDR_DST];
      request_entry[`GSL_RQ_COH] = !short_form && header[`GSL_HDR_COH];
      request_entry[`GSL_RQ_BE] = (op == `GSL_OP_WR_L) && header[`GSL_HDR_BE];
      if (atom) begin
        request_entry[`GSL_RQ_AKIND] = header[`GSL_HDR_AKIND];
        request_entry[`GSL_RQ_AOP] = header[`GSL_HDR_AOP];
        request_entry[`GSL_RQ_ASIZE] = header[`GSL_HDR_ASIZE];
        request_entry[`GSL_RQ_AENDIAN] = header[`GSL_HDR_AENDIAN];
        request_entry[`GSL_RQ_ADDR] = header[64+:`GSL_RADDR_W];
      end else if (short_form) begin
        request_entry[`GSL_RQ_ADDR] = {15'd0, header[`GSL_HDR_SADDR], 8'd0};
      end else begin
        request_entry[`GSL_RQ_ADDR] = {header[64+8+:`GSL_RADDR_W-8], 8'd0};
      end
      request_entry[`GSL_RQ_ROW] = row;
      request_entry[`GSL_RQ_OPERAND_OK] = operand_ok;
    end
  endfunction

  // The destination agent of a coherence header is not kept.
  // verilator lint_off UNUSEDSIGNAL
  function automatic [`GSL_RS_W-1:0] response_entry;
    input [38:0] header;
    input [63:0] data;
    input [`GSL_LINE_W-1:0] line;
    reg [3:0] op;
    begin
      op = header[`GSL_HDR_OP];
      response_entry = {`GSL_RS_W{1'b0}};
      response_entry[`GSL_RS_OP] = op;
      if (op == `GSL_OP_SRSP || op == `GSL_OP_GO) begin
        response_entry[`GSL_RS_SRC]   = header[`GSL_CH_SRC];
        response_entry[`GSL_RS_CTXN]  = header[`GSL_CH_TXN];
        response_entry[`GSL_RS_CTYPE] = header[`GSL_CH_TYPE];
        response_entry[`GSL_RS_CLINE] = (op == `GSL_OP_GO) ? line : {`GSL_LINE_W{1'b0}};
      end else begin
        response_entry[`GSL_RS_TAG] = header[`GSL_HDR_TAG];
        response_entry[`GSL_RS_SRC] = header[`GSL_HDR_SRC];
        response_entry[`GSL_RS_STATUS] = header[`GSL_HDR_STATUS];
        if (op == `GSL_OP_CPL_A) begin
          response_entry[`GSL_RS_DATA] = data;
        end
      end
    end
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  function automatic [2:0] ones;
    input [30:0] bits;
    integer n;
    reg [4:0] sum;
    begin
      sum = 5'd0;
      for (n = 0; n < 31; n = n + 1) begin
        sum = sum + {4'd0, bits[n]};
      end
      ones = (sum > 5'd7) ? 3'd7 : sum[2:0];
    end
  endfunction

  function automatic [191:0] payload_mask;
    input [191:0] payload;
    input [1:0] length;
    begin
      payload_mask = payload;
      if (length < 2'd3) payload_mask[191:128] = {UW{1'b0}};
      if (length < 2'd2) payload_mask[127:64] = {UW{1'b0}};
      if (length < 2'd1) payload_mask[63:0] = {UW{1'b0}};
    end
  endfunction

  function automatic [4:0] encode;
    input [30:0] one_hot;
    integer        b;
    integer        n;
    reg     [30:0] mask;
    begin
      for (b = 0; b < 5; b = b + 1) begin
        for (n = 0; n < 31; n = n + 1) begin
          mask[n] = ((n >> b) & 1) == 1;
        end
        encode[b] = |(one_hot & mask);
      end
    end
  endfunction

  function automatic several;
    input [30:0] bits;
    integer        n;
    reg     [30:0] both;
    begin
      both[0] = 1'b0;
      for (n = 1; n < 31; n = n + 1) begin
        both[n] = bits[n] && |(bits & ((31'd1 << n) - 31'd1));
      end
      several = |both;
    end
  endfunction

  // Unit selects are built from the top bit of the position down, so every
  // level is only as wide as the units still reachable below it.
  function automatic [4*UW-1:0] pick;
    input [34*UW-1:0] source;
    input [4:0] at;
    integer             b;
    reg     [34*UW-1:0] level;
    begin
      level = source;
      for (b = 4; b >= 0; b = b - 1) begin
        if (at[b]) level = level >> ((1 << b) * UW);
      end
      pick = level[4*UW-1:0];
    end
  endfunction

  wire [6:0] flit_units = full ? 7'd31 : 7'd30;

  // CONTINUING MESSAGE
  // The message crossing into the next flit keeps its header units here, and
  // the raw tail of the stream is kept with the row select.
  reg carry_reg;
  reg [5:0] carry_rem_reg;  // units still to come
  reg [UW-1:0] carry_hdr0_reg;
  reg [UW-1:0] carry_hdr1_reg;
  reg carry_hdr1_ok_reg;
  reg carry_rep_reg;

  wire [3:0] carry_op = carry_hdr0_reg[`GSL_HDR_OP];
  wire carry_be = (carry_op == `GSL_OP_WR_L) && carry_hdr0_reg[`GSL_HDR_BE];
  wire carry_atom = (carry_op == `GSL_OP_ATOM);
  wire                carry_two = carry_atom &&
      (carry_hdr0_reg[`GSL_HDR_AKIND] == `GSL_AK_COMPARE) && carry_hdr0_reg[`GSL_HDR_ASIZE];
  wire carry_write = (carry_op == `GSL_OP_WR_S) || (carry_op == `GSL_OP_WR_L) || carry_atom;
  wire carry_read = (carry_op == `GSL_OP_RD_L);
  wire carry_cpld = (carry_op == `GSL_OP_CPL_D);
  wire carry_cpla = (carry_op == `GSL_OP_CPL_A);
  wire carry_rsp = carry_cpld || carry_cpla || ((COHERENT != 0) && (carry_op == `GSL_OP_GO));
  wire carry_mgt = (carry_op == `GSL_OP_MGT);
  wire carry_grant = (carry_op == `GSL_OP_GRANT);
  wire carry_snp = (COHERENT != 0) && (carry_op == `GSL_OP_SNP);

  wire carry_end = carry_reg && ({1'b0, carry_rem_reg} <= flit_units);
  wire carry_mid = carry_reg && !carry_end;
  wire carry_new = |st_carry;
  wire [4:0] carry_pos = encode(st_carry);
  wire [5:0] carry_new_rem = st_carry_rem[carry_pos*6+:6];
  wire [5:0] carry_new_got = flit_units[5:0] - {1'b0, carry_pos};  // units received

  always @(posedge clk) begin
    if (rst || link_rst) begin
      carry_reg <= 1'b0;
      carry_rem_reg <= 6'd0;
    end else if (msg_en) begin
      if (carry_mid) begin
        carry_rem_reg <= carry_rem_reg - flit_units[5:0];
      end else if (carry_new) begin
        carry_reg <= 1'b1;
        carry_rem_reg <= carry_new_rem;
      end else begin
        carry_reg <= 1'b0;
        carry_rem_reg <= 6'd0;
      end
    end
  end

  assign scan_rem = carry_rem_reg;
  assign busy = carry_reg;

  // SHARED UNIT SELECTS
  // The flit stays in place for the message cycle and the one after it, so a
  // select serves one kind of message in each. Requests, the continuing header
  // and contained completions are taken in the first cycle, management messages,
  // snoops and responses in the second.
  wire [34*UW-1:0] units_pad = {{3 * UW{1'b0}}, flit};
  wire [4:0] read_pos = encode(st_read);
  wire [4:0] atom_pos = encode(st_atom);
  wire [4:0] mgmt_pos = encode(st_mgmt);
  wire [4:0] cpla_pos = encode(st_cpla);
  wire [4:0] snp_pos = encode(st_snp);
  reg [4*5-1:0] rank_pos;
  wire [4:0] pair_late_pos = (COHERENT != 0) ? snp_pos : rank_pos[5+:5];

  wire [4*UW-1:0] quad_pick = pick(units_pad, out_en ? mgmt_pos : atom_pos);
  wire [4*UW-1:0] pair_pick = pick(units_pad, out_en ? pair_late_pos : read_pos);
  wire [4*UW-1:0] head_pick = pick(units_pad, out_en ? rank_pos[0+:5] : carry_pos);
  wire [4*UW-1:0] cpla_pick = pick(units_pad, cpla_pos);

  wire [2*UW-1:0] carry_new_hdr = head_pick[2*UW-1:0];
  wire [2*UW-1:0] read_units = pair_pick[2*UW-1:0];
  wire [4*UW-1:0] atom_units = quad_pick;
  wire [`GSL_TAG_W-1:0] cpla_tag = cpla_pick[4+:`GSL_TAG_W];
  wire [UW-1:0] cpla_data = cpla_pick[UW+:UW];
  wire atom_two = (atom_units[`GSL_HDR_AKIND] == `GSL_AK_COMPARE) && atom_units[`GSL_HDR_ASIZE];

  always @(posedge clk) begin
    if (msg_en) begin
      if (carry_mid) begin
        carry_rep_reg <= carry_rep_reg || replayed;
        if (!carry_hdr1_ok_reg) begin
          carry_hdr1_reg <= flit[UW-1:0];
          carry_hdr1_ok_reg <= 1'b1;
        end
      end else begin
        carry_rep_reg <= replayed;
        carry_hdr0_reg <= carry_new_hdr[UW-1:0];
        carry_hdr1_reg <= carry_new_hdr[2*UW-1:UW];
        carry_hdr1_ok_reg <= (carry_new_got > 6'd1);
      end
    end
  end

  // ROW ALIGNMENT
  wire [4*UW-1:0] carry_enables;
  wire [3*UW-1:0] carry_ends;
  wire [UW-1:0] carry_last = carry_ends[2*UW+:UW];
  wire [UW-1:0] carry_first = carry_two ? carry_ends[UW+:UW] : carry_last;
  wire [127:0] carry_header = {carry_hdr1_ok_reg ? carry_hdr1_reg : flit[UW-1:0], carry_hdr0_reg};

  // REQUESTS ENDING IN THE FLIT
  wire carry_req_end = carry_end && (carry_read || carry_write);
  wire carry_write_end = carry_end && carry_write;
  wire read_here = |st_read;
  wire atom_here = |st_atom;
  reg [30:0] read_after;
  integer ra;

  always @(*) begin
    for (ra = 0; ra < 31; ra = ra + 1) begin
      read_after[ra] = |(st_read >> (ra + 1));
    end
  end

  wire atom_first = |(st_atom & read_after) || !read_here;
  wire have_carry = carry_req_end && !(carry_write_end && row_full);
  wire have_read = read_here;
  wire have_atom = atom_here && !carry_write_end && !row_full;
  wire [2:0] cand_valid = {
    atom_first ? have_read : have_atom, atom_first ? have_atom : have_read, have_carry
  };
  wire [2:0] cand_write = {!atom_first, atom_first, carry_write};
  wire [3*128-1:0] cand_header = {
    atom_first ? read_units : atom_units[127:0],
    atom_first ? atom_units[127:0] : read_units,
    carry_header
  };

  // A flit whose requests do not all fit in REQ ingress pushes none of them.
  wire [1:0] first_sel = cand_valid[0] ? 2'd0 : cand_valid[1] ? 2'd1 : 2'd2;
  wire [1:0] second_sel = (cand_valid[0] && cand_valid[1]) ? 2'd1 : 2'd2;
  wire one_cand = (cand_valid == 3'd1) || (cand_valid == 3'd2) || (cand_valid == 3'd4);
  wire [1:0] cand_count = (cand_valid == 3'd0) ? 2'd0 : one_cand ? 2'd1 : 2'd2;
  wire room_one = (req_count < ING_DEPTH[CW-1:0]);
  wire room_two = (req_count < ING_DEPTH[CW-1:0] - 1'b1);
  wire req_fit = (cand_valid == 3'd0) || room_two || (one_cand && room_one);
  wire [1:0] req_take = req_fit ? cand_count : 2'd0;
  wire take_write = req_fit && !row_full && (carry_write_end || atom_here);

  // Byte enables of a long write all clear mean nothing is written to memory.
  wire enables_zero = carry_be && (carry_enables == {4 * UW{1'b0}});

  reg [1:0] req_count_reg;
  reg [2*118-1:0] req_header_reg;
  reg [1:0] req_row_reg;
  reg [7:0] req_index_reg;
  reg [1:0] req_ok_reg;

  always @(posedge clk) begin
    if (msg_en) begin
      req_count_reg <= req_take;
      req_header_reg <= {cand_header[second_sel*128+:118], cand_header[first_sel*128+:118]};
      req_row_reg <= {cand_write[second_sel], cand_write[first_sel]};
      req_index_reg <= row_index;
      req_ok_reg <= {!(second_sel == 2'd0 && enables_zero), !(first_sel == 2'd0 && enables_zero)};
    end
  end

  assign req_push_count = (out_en && !link_rst) ? req_count_reg : 2'd0;
  assign req_push_data = {
    request_entry(req_header_reg[118+:118], req_row_reg[1] ? req_index_reg : 8'd0, req_ok_reg[1]),
    request_entry(req_header_reg[0+:118], req_row_reg[0] ? req_index_reg : 8'd0, req_ok_reg[0])
  };

  // DAT AND READ BUFFER ROWS
  // A row waits here until the DAT port writes it, which is at most two cycles
  // after its push and so before the next flit can load these registers. The
  // long row also carries a completion's data row to the read buffer, and the
  // operands of an atomic have their own register because a flit can hold both.
  reg  [      2*UW-1:0] short_row_reg;
  reg                   short_two_reg;
  reg                   short_sel_reg;
  reg                   rbuf_valid_reg;
  reg                   rbuf_rep_reg;
  reg  [        UW-1:0] rbuf_rep_data_reg;
  reg  [`GSL_TAG_W-1:0] rbuf_tag_reg;
  wire                  carry_data_end = carry_end && (carry_cpld || carry_cpla);
  wire                  cpla_here = |st_cpla;
  wire                  long_load = carry_end && ((carry_write && !carry_atom) || carry_cpld);
  wire                  short_load = take_write && (!carry_write_end || carry_atom);

  always @(posedge clk) begin
    if (rst || link_rst) begin
      rbuf_valid_reg <= 1'b0;
    end else begin
      rbuf_valid_reg <= msg_en && (carry_data_end || cpla_here);
    end
  end

  always @(posedge clk) begin
    if (msg_en && short_load) begin
      short_row_reg <= carry_write_end ?
          {carry_two ? carry_last : {UW{1'b0}}, carry_first} :
          {atom_two ? atom_units[3*UW+:UW] : {UW{1'b0}}, atom_units[2*UW+:UW]};
      short_two_reg <= carry_write_end ? carry_two : atom_two;
    end
    if (msg_en && take_write) begin
      short_sel_reg <= !carry_write_end || carry_atom;
    end
    if (msg_en) begin
      rbuf_rep_reg <= !(carry_data_end && carry_cpld);
      rbuf_rep_data_reg <= carry_data_end ? carry_first : cpla_data;
      rbuf_tag_reg <= carry_data_end ? carry_hdr0_reg[`GSL_HDR_TAG] : cpla_tag;
    end
  end

  // ROW LANES
  // The row datapath is bit-sliced, so it is built as two instances that each
  // carry half the bits of every unit, to be laid out apart. The short-row
  // strobes are not the same in every lane and are chosen here.
  localparam LANE_W = UW / 2;

  wire [`GSL_UNITS*LANE_W-1:0] low_flit;
  wire [`GSL_UNITS*LANE_W-1:0] high_flit;
  wire [4*LANE_W-1:0] low_enables;
  wire [4*LANE_W-1:0] high_enables;
  wire [3*LANE_W-1:0] low_ends;
  wire [3*LANE_W-1:0] high_ends;
  wire [2*LANE_W-1:0] low_short_row;
  wire [2*LANE_W-1:0] high_short_row;
  wire [`GSL_ROW_UNITS*LANE_W-1:0] low_row_data;
  wire [`GSL_ROW_UNITS*LANE_W-1:0] high_row_data;
  wire [4*LANE_W-1:0] low_long_strb;
  wire [4*LANE_W-1:0] high_long_strb;
  wire [`GSL_ROW_UNITS*LANE_W-1:0] low_rbuf_data;
  wire [`GSL_ROW_UNITS*LANE_W-1:0] high_rbuf_data;
  wire [`GSL_ROW_STRB_W-1:0] long_strb;
  genvar unit;

  generate
    for (unit = 0; unit < `GSL_ROW_UNITS; unit = unit + 1) begin : g_unit
      if (unit < `GSL_UNITS) begin : g_flit
        assign low_flit[unit*LANE_W+:LANE_W]  = flit[unit*UW+:LANE_W];
        assign high_flit[unit*LANE_W+:LANE_W] = flit[unit*UW+LANE_W+:LANE_W];
      end
      if (unit < 4) begin : g_enables
        assign carry_enables[unit*UW+:UW] = {
          high_enables[unit*LANE_W+:LANE_W], low_enables[unit*LANE_W+:LANE_W]
        };
        assign long_strb[unit*UW+:UW] = {
          high_long_strb[unit*LANE_W+:LANE_W], low_long_strb[unit*LANE_W+:LANE_W]
        };
      end
      if (unit < 3) begin : g_ends
        assign carry_ends[unit*UW+:UW] = {
          high_ends[unit*LANE_W+:LANE_W], low_ends[unit*LANE_W+:LANE_W]
        };
      end
      if (unit < 2) begin : g_short
        assign low_short_row[unit*LANE_W+:LANE_W]  = short_row_reg[unit*UW+:LANE_W];
        assign high_short_row[unit*LANE_W+:LANE_W] = short_row_reg[unit*UW+LANE_W+:LANE_W];
      end
      assign row_data[unit*UW+:UW] = {
        high_row_data[unit*LANE_W+:LANE_W], low_row_data[unit*LANE_W+:LANE_W]
      };
      assign rbuf_data[unit*UW+:UW] = {
        high_rbuf_data[unit*LANE_W+:LANE_W], low_rbuf_data[unit*LANE_W+:LANE_W]
      };
    end
  endgenerate

  gsl_xfr_rx_row #(
      .LANE_W(LANE_W)
  ) u_row0 (
      .clk       (clk),
      .msg_en    (msg_en),
      .flit      (low_flit),
      .full      (full),
      .rem       (carry_rem_reg[4:0]),
      .enables   (low_enables),
      .last_units(low_ends),
      .long_load (msg_en && long_load),
      .long_be   (carry_be),
      .short_sel (short_sel_reg),
      .short_row (low_short_row),
      .rep_sel   (rbuf_rep_reg),
      .rep_data  (rbuf_rep_data_reg[LANE_W-1:0]),
      .row_data  (low_row_data),
      .long_strb (low_long_strb),
      .rbuf_data (low_rbuf_data)
  );

  gsl_xfr_rx_row #(
      .LANE_W(LANE_W)
  ) u_row1 (
      .clk       (clk),
      .msg_en    (msg_en),
      .flit      (high_flit),
      .full      (full),
      .rem       (carry_rem_reg[4:0]),
      .enables   (high_enables),
      .last_units(high_ends),
      .long_load (msg_en && long_load),
      .long_be   (carry_be),
      .short_sel (short_sel_reg),
      .short_row (high_short_row),
      .rep_sel   (rbuf_rep_reg),
      .rep_data  (rbuf_rep_data_reg[UW-1:LANE_W]),
      .row_data  (high_row_data),
      .long_strb (high_long_strb),
      .rbuf_data (high_rbuf_data)
  );

  assign row_strb = short_sel_reg ? {240'd0, short_two_reg ? 8'hFF : 8'h00, 8'hFF} : long_strb;

  assign row_push = msg_en && !link_rst && take_write;
  assign row_load = msg_en && (long_load || take_write);
  assign rbuf_we  = rbuf_valid_reg;
  assign rbuf_tag = rbuf_tag_reg;

  // RESPONSE RANKS
  // Only the group prefix counts are registered with the flit. Each position's rank
  // is finished in the next cycle, where the responses are taken out.
  function automatic [2:0] sat_add;
    input [2:0] a;
    input [2:0] b;
    reg [3:0] sum;
    begin
      sum = {1'b0, a} + {1'b0, b};
      sat_add = sum[3] ? 3'd7 : sum[2:0];
    end
  endfunction

  reg     [8*3-1:0] group_count;
  reg     [8*3-1:0] prefix_1;
  reg     [8*3-1:0] prefix_2;
  reg     [8*3-1:0] prefix_3;
  integer           g;

  always @(*) begin
    for (g = 0; g < 8; g = g + 1) begin
      group_count[3*g+:3] = {2'd0, st_rsp[4*g]} + {2'd0, st_rsp[4*g+1]} + {2'd0, st_rsp[4*g+2]} +
          ((g < 7) ? {2'd0, st_rsp[(4*g+3)%31]} : 3'd0);
    end
    for (g = 0; g < 8; g = g + 1) begin
      prefix_1[3*g+:3] = (g >= 1) ? sat_add(group_count[3*g+:3], group_count[3*(g-1)+:3]) :
          group_count[3*g+:3];
    end
    for (g = 0; g < 8; g = g + 1) begin
      prefix_2[3*g+:3] = (g >= 2) ? sat_add(prefix_1[3*g+:3], prefix_1[3*(g-2)+:3]) :
          prefix_1[3*g+:3];
    end
    for (g = 0; g < 8; g = g + 1) begin
      prefix_3[3*g+:3] = (g >= 4) ? sat_add(prefix_2[3*g+:3], prefix_2[3*(g-4)+:3]) :
          prefix_2[3*g+:3];
    end
  end

  // RESPONSES
  reg                 rsp_carry_valid_reg;
  reg [`GSL_RS_W-1:0] rsp_carry_reg;
  reg [      8*3-1:0] prefix_reg;
  reg [       UW-1:0] cpla_data_reg;

  always @(posedge clk) begin
    if (msg_en) begin
      rsp_carry_valid_reg <= carry_end && carry_rsp;
      rsp_carry_reg <= response_entry(
          carry_hdr0_reg[38:0], carry_first, carry_header[UW+6+:`GSL_LINE_W]
      );
      prefix_reg <= prefix_3;
      cpla_data_reg <= cpla_data;
    end
  end

  // The starts of the flit are still in place in the second cycle.
  wire    [     2:0] rsp_total = prefix_reg[21+:3];
  reg     [31*3-1:0] rank;
  reg     [     2:0] group_base;
  reg     [     2:0] in_group;
  reg     [    30:0] rank_sel;
  integer            k;
  integer            rn;

  always @(*) begin
    for (rn = 0; rn < 31; rn = rn + 1) begin
      group_base = (rn >= 4) ? prefix_reg[3*(rn/4-1)+:3] : 3'd0;
      in_group   = 3'd0;
      if (rn % 4 >= 1) in_group = in_group + {2'd0, st_rsp[rn-1]};
      if (rn % 4 >= 2) in_group = in_group + {2'd0, st_rsp[rn-2]};
      if (rn % 4 == 3) in_group = in_group + {2'd0, st_rsp[rn-3]};
      rank[3*rn+:3] = sat_add(group_base, in_group);
    end
    for (k = 0; k < 4; k = k + 1) begin
      for (rn = 0; rn < 31; rn = rn + 1) begin
        rank_sel[rn] = st_rsp[rn] && (rank[3*rn+:3] == k[2:0]);
      end
      rank_pos[5*k+:5] = encode(rank_sel);
    end
  end

  // rank 0 and, without snoops, rank 1 use the shared selects
  wire [4*UW-1:0] rank_pick_1 = (COHERENT != 0) ? pick(units_pad, rank_pos[5+:5]) : pair_pick;
  wire [4*UW-1:0] rank_pick_2 = pick(units_pad, rank_pos[10+:5]);
  wire [4*UW-1:0] rank_pick_3 = pick(units_pad, rank_pos[15+:5]);
  wire [4*2*UW-1:0] rank_units = {
    rank_pick_3[2*UW-1:0], rank_pick_2[2*UW-1:0], rank_pick_1[2*UW-1:0], head_pick[2*UW-1:0]
  };
  reg [4*`GSL_RS_W-1:0] rsp_late_reg;
  reg [4*`GSL_RS_W-1:0] rsp_late_next;
  reg [2:0] rsp_late_count_reg;
  reg [`GSL_LINE_W-1:0] rank_line;
  integer rk;

  always @(*) begin
    for (rk = 0; rk < 4; rk = rk + 1) begin
      rank_line = (COHERENT != 0) ? rank_units[rk*2*UW+UW+6+:`GSL_LINE_W] : {`GSL_LINE_W{1'b0}};
      rsp_late_next[rk*`GSL_RS_W+:`GSL_RS_W] =
          response_entry(rank_units[rk*2*UW+:39], cpla_data_reg, rank_line);
    end
  end

  always @(posedge clk) begin
    if (out_en) begin
      rsp_late_reg <= rsp_late_next;
      rsp_late_count_reg <= (rsp_total > 3'd4) ? 3'd4 : rsp_total;
    end
  end

  assign rsp_push_count = link_rst ? 3'd0 : out_en ? {2'd0, rsp_carry_valid_reg} :
                          late_en ? rsp_late_count_reg : 3'd0;
  assign rsp_push_data = out_en ? {{3 * `GSL_RS_W{1'b0}}, rsp_carry_reg} : rsp_late_reg;

  // MANAGEMENT AND GRANT
  reg            mgmt_carry_valid_reg;
  reg            mgmt_carry_grant_reg;
  reg [  UW-1:0] mgmt_carry_hdr1_reg;
  reg [   191:0] mgmt_carry_pay_reg;
  reg            mgmt_carry_rep_reg;
  reg [  UW-1:0] mgmt_carry_hdr0_reg;
  reg            mgmt_here_valid_reg;
  reg [4*UW-1:0] mgmt_here_reg;
  reg            mgmt_here_rep_reg;

  // A continuing management payload ends in the last unit of the select.
  function automatic [191:0] end_payload;
    input [191:0] source;
    input [1:0] length;
    begin
      case (length)
        2'd3: end_payload = source;
        2'd2: end_payload = {{UW{1'b0}}, source[191:UW]};
        2'd1: end_payload = {{2 * UW{1'b0}}, source[191:2*UW]};
        default: end_payload = 192'd0;
      endcase
    end
  endfunction

  always @(posedge clk) begin
    if (msg_en) begin
      mgmt_carry_valid_reg <= carry_end && (carry_mgt || carry_grant);
      mgmt_carry_grant_reg <= carry_grant;
      mgmt_carry_hdr0_reg <= carry_hdr0_reg;
      mgmt_carry_hdr1_reg <= carry_header[127:64];
      mgmt_carry_pay_reg <= end_payload(carry_ends, carry_hdr0_reg[`GSL_MH_PLEN]);
      mgmt_carry_rep_reg <= carry_rep_reg || replayed;
      mgmt_here_valid_reg <= |st_mgmt;
      mgmt_here_rep_reg <= replayed;
    end
    if (out_en) begin
      mgmt_here_reg <= quad_pick;
    end
  end

  wire mgmt_here_grant = (mgmt_here_reg[`GSL_HDR_OP] == `GSL_OP_GRANT);
  wire mgmt_now = (out_en && mgmt_carry_valid_reg) || (late_en && mgmt_here_valid_reg);
  wire mgmt_now_grant = out_en ? mgmt_carry_grant_reg : mgmt_here_grant;

  assign mgt_push = !link_rst && mgmt_now && !mgmt_now_grant;
  assign mgt_hdr = out_en ? mgmt_carry_hdr0_reg : mgmt_here_reg[UW-1:0];
  assign mgt_pay = out_en ? mgmt_carry_pay_reg : payload_mask(
      mgmt_here_reg[4*UW-1:UW], mgmt_here_reg[`GSL_MH_PLEN]
  );
  assign mgt_replayed = out_en ? mgmt_carry_rep_reg : mgmt_here_rep_reg;
  assign grant_valid = !link_rst && mgmt_now && mgmt_now_grant;
  assign grant = out_en ? {mgmt_carry_hdr1_reg, mgmt_carry_hdr0_reg} : mgmt_here_reg[2*UW-1:0];

  // COHERENCE MESSAGES
  // A snoop records the GOs ahead of it in the stream: a GO carried in from
  // the previous flit and the GOs that start before it in this flit. A snoop
  // never continues into the next flit, so a carried one is a protocol error.
  reg [30:0] go_start;
  reg [30:0] srsp_start;
  reg [30:0] snp_after;
  integer cp;

  always @(*) begin
    for (cp = 0; cp < 31; cp = cp + 1) begin
      go_start[cp]   = st_rsp[cp] && (flit[64*cp+:4] == `GSL_OP_GO);
      srsp_start[cp] = st_rsp[cp] && (flit[64*cp+:4] == `GSL_OP_SRSP);
      snp_after[cp]  = |(st_snp >> (cp + 1));
    end
  end

  wire [2*UW-1:0] snp_units = pair_pick[2*UW-1:0];
  wire unused_snp = ^{snp_units[2*UW-1:UW+54], snp_units[UW+5:39], snp_units[`GSL_CH_DST],
      snp_units[`GSL_HDR_OP], pair_pick[4*UW-1:2*UW], head_pick[4*UW-1:2*UW],
      cpla_pick[4*UW-1:2*UW], cpla_pick[UW-1:4+`GSL_TAG_W], cpla_pick[3:0], rank_pick_1[4*UW-1:2*UW],
      rank_pick_2[4*UW-1:2*UW], rank_pick_3[4*UW-1:2*UW]};
  wire go_carry = (COHERENT != 0) && carry_end && (carry_op == `GSL_OP_GO);

  reg snp_valid_reg;
  reg [`GSL_CM_W-1:0] snp_entry_reg;
  reg go_carry_reg;
  reg [30:0] go_start_reg;
  reg [30:0] go_before_reg;
  reg [30:0] srsp_start_reg;
  reg [2:0] snp_gos_reg;
  reg [2:0] go_count_reg;
  reg [2:0] srsp_count_reg;

  always @(posedge clk) begin
    if (msg_en) begin
      snp_valid_reg  <= (COHERENT != 0) && |st_snp;
      go_carry_reg   <= go_carry;
      go_start_reg   <= go_start;
      go_before_reg  <= go_start & snp_after;
      srsp_start_reg <= srsp_start;
    end
    if (out_en) begin
      snp_entry_reg <= {
        snp_units[UW+6+:`GSL_LINE_W],
        snp_units[`GSL_CH_TYPE],
        snp_units[`GSL_CH_TXN],
        snp_units[`GSL_CH_SRC]
      };
      snp_gos_reg <= {2'd0, go_carry_reg} + ones(go_before_reg);
      go_count_reg <= {2'd0, go_carry_reg} + ones(go_start_reg);
      srsp_count_reg <= ones(srsp_start_reg);
    end
  end

  wire coh_now = (COHERENT != 0) && late_en && !link_rst;

  assign snp_push = coh_now && snp_valid_reg;
  assign snp_entry = snp_entry_reg;
  assign snp_gos = snp_gos_reg;
  assign go_count = coh_now ? go_count_reg : 3'd0;
  assign srsp_count = coh_now ? srsp_count_reg : 3'd0;

  // PROTOCOL ERRORS
  // A flit that breaks a per-flit cap this unit relies on is also an error.
  wire [5:0] flit_err = {
    |st_err,
    several(st_read) || several(st_atom) || several(st_cpla),
    several(st_mgmt) || several(st_snp) || (carry_end && carry_snp),
    (carry_end && carry_read && read_here) || (carry_write_end && atom_here) ||
        (carry_data_end && cpla_here),
    (carry_write_end || atom_here) && row_full,
    !req_fit
  };
  reg [5:0] flit_err_reg;
  reg err_reg;

  // Causes are registered apart and joined a cycle later, off the entry path.
  always @(posedge clk) begin
    if (rst || link_rst) begin
      flit_err_reg <= 6'd0;
      err_reg <= 1'b0;
    end else begin
      flit_err_reg <= msg_en ? flit_err : 6'd0;
      err_reg <= (|flit_err_reg) || (out_en && rsp_total > 3'd4);
    end
  end

  assign proto_err = err_reg;

endmodule
