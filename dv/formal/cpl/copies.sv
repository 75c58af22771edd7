// Copies of one value held by a gsl_cpl_fifo, and its entry count.
`ifndef TAG_INVARIANT
`ifdef TAG_USE_ASSUMED
`define TAG_INVARIANT assume
`else
`define TAG_INVARIANT assert
`endif
`endif

module fifo_copies #(
    parameter WIDTH = 2,
    parameter DEPTH = 4,
    parameter AW    = $clog2(DEPTH)
) (
    input  wire             check,
    input  wire [WIDTH-1:0] watch,
    input  wire [   AW-1:0] write_ptr,
    input  wire [   AW-1:0] read_ptr,
    input  wire [     AW:0] stored,
    input  wire [WIDTH-1:0] contents   [0:DEPTH-1],
    input  wire             inflight,
    input  wire [WIDTH-1:0] rdata,
    input  wire             first,
    input  wire [WIDTH-1:0] first_data,
    input  wire             second,
    input  wire [WIDTH-1:0] second_data,
    output reg  [      3:0] copies,
    output wire [      3:0] entries
);
  integer i;
  reg [AW-1:0] offset;

  always @(*) begin
    copies = 0;
    for (i = 0; i < DEPTH; i = i + 1) begin
      offset = i[AW-1:0] - read_ptr;
      if (({1'b0, offset} < stored) && (contents[i] == watch)) copies = copies + 1;
    end
    if (inflight && (rdata == watch)) copies = copies + 1;
    if (first && (first_data == watch)) copies = copies + 1;
    if (second && (second_data == watch)) copies = copies + 1;
  end

  assign entries = stored + inflight + first + second;

  // pointer and prefetch consistency
  always @(*) begin
    if (check) begin
      `TAG_INVARIANT (stored <= DEPTH);
      `TAG_INVARIANT ((write_ptr - read_ptr) == stored[AW-1:0]);
      `TAG_INVARIANT (!second || first);
      `TAG_INVARIANT (!inflight || !second);
    end
  end

endmodule

// Copies of one value held by a gsl_cpl_regq, in a field of its slots and
// optionally only where the slot's bit 0 is set.
module regq_copies #(
    parameter WIDTH = 4,
    parameter DEPTH = 4,
    parameter LSB   = 0,
    parameter VW    = 2,
    parameter FLAG  = 0,
    parameter AW    = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  wire                   check,
    input  wire [         VW-1:0] watch,
    input  wire [DEPTH*WIDTH-1:0] slots,
    input  wire [         AW-1:0] write_ptr,
    input  wire [         AW-1:0] read_ptr,
    input  wire [           AW:0] count,
    output reg  [            3:0] copies
);
  integer i;
  reg [AW-1:0] offset;
  reg [WIDTH-1:0] slot;

  always @(*) begin
    copies = 0;
    for (i = 0; i < DEPTH; i = i + 1) begin
      offset = i[AW-1:0] - read_ptr;
      slot   = slots[i*WIDTH+:WIDTH];
      if (({1'b0, offset} < count) && (slot[LSB+:VW] == watch) && ((FLAG == 0) || slot[0])) begin
        copies = copies + 1;
      end
    end
  end

  // pointer consistency
  always @(*) begin
    if (check) begin
      `TAG_INVARIANT (count <= DEPTH);
      `TAG_INVARIANT ((write_ptr - read_ptr) == count[AW-1:0]);
    end
  end

endmodule

// Copies of one value held by a gsl_cpl_pool: initial fill, FIFOs and slots.
module pool_copies #(
    parameter COUNT = 4,
    parameter IW    = $clog2(COUNT)
) (
    input  wire          check,
    input  wire [IW-1:0] watch,
    input  wire [   IW:0] init_index,
    input  wire [    1:0] slot_count,
    input  wire [3*IW-1:0] slots,
    input  wire [   IW-1:0] a_write_ptr,
    input  wire [   IW-1:0] a_read_ptr,
    input  wire [     IW:0] a_stored,
    input  wire [IW-1:0] a_contents [0:COUNT-1],
    input  wire          a_inflight,
    input  wire [IW-1:0] a_rdata,
    input  wire          a_first,
    input  wire [IW-1:0] a_first_data,
    input  wire          a_second,
    input  wire [IW-1:0] a_second_data,
    input  wire [   IW-1:0] b_write_ptr,
    input  wire [   IW-1:0] b_read_ptr,
    input  wire [     IW:0] b_stored,
    input  wire [IW-1:0] b_contents [0:COUNT-1],
    input  wire          b_inflight,
    input  wire [IW-1:0] b_rdata,
    input  wire          b_first,
    input  wire [IW-1:0] b_first_data,
    input  wire          b_second,
    input  wire [IW-1:0] b_second_data,
    output wire [     7:0] copies
);
  wire [3:0] copies_a;
  wire [3:0] copies_b;

  fifo_copies #(
      .WIDTH(IW),
      .DEPTH(COUNT)
  ) u_a (
      .check      (check),
      .watch      (watch),
      .write_ptr  (a_write_ptr),
      .read_ptr   (a_read_ptr),
      .stored     (a_stored),
      .contents   (a_contents),
      .inflight   (a_inflight),
      .rdata      (a_rdata),
      .first      (a_first),
      .first_data (a_first_data),
      .second     (a_second),
      .second_data(a_second_data),
      .copies     (copies_a),
      .entries    ()
  );

  fifo_copies #(
      .WIDTH(IW),
      .DEPTH(COUNT)
  ) u_b (
      .check      (check),
      .watch      (watch),
      .write_ptr  (b_write_ptr),
      .read_ptr   (b_read_ptr),
      .stored     (b_stored),
      .contents   (b_contents),
      .inflight   (b_inflight),
      .rdata      (b_rdata),
      .first      (b_first),
      .first_data (b_first_data),
      .second     (b_second),
      .second_data(b_second_data),
      .copies     (copies_b),
      .entries    ()
  );

  wire [3:0] copies_slots = ((slot_count > 2'd0) && (slots[IW-1:0] == watch)) +
                            ((slot_count > 2'd1) && (slots[2*IW-1:IW] == watch)) +
                            ((slot_count > 2'd2) && (slots[3*IW-1:2*IW] == watch));
  wire [3:0] copies_init = ({1'b0, watch} >= init_index);

  assign copies = {4'd0, copies_a} + copies_b + copies_slots + copies_init;

  always @(*) begin
    if (check) begin
      `TAG_INVARIANT (slot_count <= 2'd3);
      `TAG_INVARIANT ((init_index >= 3) && (init_index <= COUNT));
    end
  end

endmodule
