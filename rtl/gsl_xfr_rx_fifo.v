// Ingress queue in four register-file banks with a small output buffer in flops.
`include "gsl_defs.vh"
module gsl_xfr_rx_fifo #(
    parameter WIDTH = 112,
    parameter DEPTH = 256,
    parameter PUSHES = 4,
    parameter POPS = 2,
    parameter CW = $clog2(DEPTH + 1)
) (
    input  wire                    clk,
    input  wire                    rst,
    input  wire                    clr,
    input  wire [             2:0] push_count,
    input  wire [PUSHES*WIDTH-1:0] push_data,
    input  wire [             1:0] pop_count,
    output wire [        POPS-1:0] head_valid,
    output wire [  POPS*WIDTH-1:0] head_data,
    output wire [          CW-1:0] count,
    output wire                    overflow
);

  localparam AW = $clog2(DEPTH);
  localparam BANK_DEPTH = DEPTH / 4;
  localparam OUTS = 2 * POPS;

  reg [AW-1:0] write_ptr_reg;
  reg [AW-1:0] read_ptr_reg;
  reg [CW-1:0] count_reg;
  reg [CW-1:0] stored_reg;  // written and not yet read into the output buffer
  reg [2:0] out_count_reg;
  reg [1:0] flight_reg;  // bank reads issued last cycle
  reg [1:0] flight_bank_reg;
  reg [WIDTH-1:0] out_reg[0:OUTS-1];

  // ACCEPTED PUSHES
  wire [CW-1:0] space = DEPTH[CW-1:0] - count_reg;
  wire [2:0] accept = ({{CW - 3{1'b0}}, push_count} > space) ? space[2:0] : push_count;

  assign overflow = ({{CW - 3{1'b0}}, push_count} > space);

  // OUTPUT BUFFER ROOM
  wire [2:0] kept = out_count_reg - {1'b0, pop_count};
  wire [2:0] room = OUTS[2:0] - kept - {1'b0, flight_reg};
  wire [2:0] bypass = (stored_reg != {CW{1'b0}}) ? 3'd0 : (accept > room) ? room : accept;
  wire [2:0] fetch_max = (room > POPS[2:0]) ? POPS[2:0] : room;
  wire [     2:0] fetch = (stored_reg == {CW{1'b0}}) ? 3'd0 :
                          ({{CW - 3{1'b0}}, fetch_max} > stored_reg) ? stored_reg[2:0] : fetch_max;

  // BANKS
  wire [WIDTH-1:0] bank_rdata[0:3];
  reg [4*WIDTH-1:0] push_pad;
  integer k;

  always @(*) begin
    push_pad = {4 * WIDTH{1'b0}};
    for (k = 0; k < PUSHES; k = k + 1) begin
      push_pad[k*WIDTH+:WIDTH] = push_data[k*WIDTH+:WIDTH];
    end
  end

  function automatic wraps;
    input [1:0] base;
    input [1:0] offset;
    begin
      wraps = ({1'b0, base} + {1'b0, offset}) > 3'd3;
    end
  endfunction

  genvar b;
  generate
    for (b = 0; b < 4; b = b + 1) begin : g_bank
      wire [1:0] write_slot = b[1:0] - write_ptr_reg[1:0];
      wire [1:0] read_slot = b[1:0] - read_ptr_reg[1:0];
      wire [AW-3:0] write_row = write_ptr_reg[AW-1:2] + {{AW - 3{1'b0}}, wraps(
          write_ptr_reg[1:0], write_slot
      )};
      wire [AW-3:0] read_row = read_ptr_reg[AW-1:2] + {{AW - 3{1'b0}}, wraps(
          read_ptr_reg[1:0], read_slot
      )};

      gsl_ram_1r1w #(
          .WIDTH(WIDTH),
          .DEPTH(BANK_DEPTH)
      ) u_bank (
          .clk  (clk),
          .we   ({1'b0, write_slot} < accept),
          .waddr(write_row),
          .wdata(push_pad[write_slot*WIDTH+:WIDTH]),
          .re   ({1'b0, read_slot} < fetch),
          .raddr(read_row),
          .rdata(bank_rdata[b])
      );
    end
  endgenerate

  // OUTPUT BUFFER
  // Entries left after the pops come first, then last cycle's bank reads, then
  // pushes that bypass the banks because nothing older is stored there.
  reg     [WIDTH-1:0] out_next[0:OUTS-1];
  integer             j;
  reg     [      1:0] slot;

  always @(*) begin
    slot = 2'd0;
    for (j = 0; j < OUTS; j = j + 1) begin
      out_next[j] = out_reg[j];
      if (j[2:0] < kept) begin
        out_next[j] = out_reg[j+{30'd0, pop_count}];
      end else if (j[2:0] < kept + {1'b0, flight_reg}) begin
        slot = j[1:0] - kept[1:0] + flight_bank_reg;
        out_next[j] = bank_rdata[slot];
      end else if (j[2:0] < kept + {1'b0, flight_reg} + bypass) begin
        slot = j[1:0] - kept[1:0] - flight_reg;
        out_next[j] = push_pad[slot*WIDTH+:WIDTH];
      end
    end
  end

  genvar o;
  generate
    for (o = 0; o < OUTS; o = o + 1) begin : g_out
      always @(posedge clk) begin
        out_reg[o] <= out_next[o];
      end
    end
  endgenerate

  // POINTERS AND COUNTS
  always @(posedge clk) begin
    if (rst || clr) begin
      write_ptr_reg <= {AW{1'b0}};
      read_ptr_reg <= {AW{1'b0}};
      count_reg <= {CW{1'b0}};
      stored_reg <= {CW{1'b0}};
      out_count_reg <= 3'd0;
      flight_reg <= 2'd0;
      flight_bank_reg <= 2'd0;
    end else begin
      write_ptr_reg <= write_ptr_reg + {{AW - 3{1'b0}}, accept};
      read_ptr_reg <= read_ptr_reg + {{AW - 3{1'b0}}, bypass} + {{AW - 3{1'b0}}, fetch};
      count_reg <= count_reg + {{CW - 3{1'b0}}, accept} - {{CW - 2{1'b0}}, pop_count};
      stored_reg <= stored_reg + {{CW - 3{1'b0}}, accept} - {{CW - 3{1'b0}}, bypass} -
          {{CW - 3{1'b0}}, fetch};
      out_count_reg <= kept + {1'b0, flight_reg} + bypass;
      flight_reg <= fetch[1:0];
      flight_bank_reg <= read_ptr_reg[1:0];
    end
  end

  // HEAD
  genvar h;
  generate
    for (h = 0; h < POPS; h = h + 1) begin : g_head
      assign head_valid[h] = (out_count_reg > h);
      assign head_data[h*WIDTH+:WIDTH] = out_reg[h];
    end
  endgenerate

  assign count = count_reg;

endmodule
