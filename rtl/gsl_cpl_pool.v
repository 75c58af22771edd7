// Free list of entry indices, offering one entry for writes and one for reads.
module gsl_cpl_pool #(
    parameter COUNT = 512,
    parameter IW    = $clog2(COUNT)
) (
    input  wire          clk,
    input  wire          rst,
    // RETURNS
    input  wire          return_a_valid,
    input  wire [IW-1:0] return_a_index,
    input  wire          return_b_valid,
    input  wire [IW-1:0] return_b_index,
    input  wire          return_s_valid,
    input  wire [IW-1:0] return_s_index,
    output wire          return_s_ready,
    // OFFERS
    input  wire          take_write,
    input  wire          take_read,
    output wire          offer_write_valid,
    output wire [IW-1:0] offer_write,
    output wire          offer_read_valid,
    output wire [IW-1:0] offer_read
);

  // COUNT must be at least 3. Reset places entries 0 to 2 straight into the
  // prefetch slots, so both kinds are offered an entry in the first cycle.
  localparam [IW:0] INIT_END = COUNT[IW:0];
  localparam [IW:0] INIT_START = 3;
  localparam [3*IW-1:0] RESET_SLOTS = {
    {(IW - 2) {1'b0}}, 2'd2, {(IW - 1) {1'b0}}, 1'b1, {IW{1'b0}}
  };

  // INITIAL FILL
  reg  [  IW:0] init_index_reg;
  wire          init_active = (init_index_reg != INIT_END);

  // Returns from port s, and the initial fill, use whichever FIFO has no other push.
  wire          spare_valid = init_active || return_s_valid;
  wire [IW-1:0] spare_index = init_active ? init_index_reg[IW-1:0] : return_s_index;
  wire          spare_to_a = spare_valid && !return_a_valid;
  wire          spare_to_b = spare_valid && return_a_valid && !return_b_valid;

  assign return_s_ready = !init_active && (!return_a_valid || !return_b_valid);

  always @(posedge clk) begin
    if (rst) begin
      init_index_reg <= INIT_START;
    end else if (init_active && (spare_to_a || spare_to_b)) begin
      init_index_reg <= init_index_reg + 1'b1;
    end
  end

  // FREE FIFOS
  wire          fifo_a_valid;
  wire [IW-1:0] fifo_a_head;
  wire          fifo_b_valid;
  wire [IW-1:0] fifo_b_head;
  wire          pop_a;
  wire          pop_b;

  gsl_cpl_fifo #(
      .WIDTH(IW),
      .DEPTH(COUNT)
  ) u_fifo_a (
      .clk       (clk),
      .rst       (rst),
      .push      (return_a_valid || spare_to_a),
      .push_data (return_a_valid ? return_a_index : spare_index),
      .pop       (pop_a),
      .head_valid(fifo_a_valid),
      .head_data (fifo_a_head)
  );

  gsl_cpl_fifo #(
      .WIDTH(IW),
      .DEPTH(COUNT)
  ) u_fifo_b (
      .clk       (clk),
      .rst       (rst),
      .push      (return_b_valid || spare_to_b),
      .push_data (return_b_valid ? return_b_index : spare_index),
      .pop       (pop_b),
      .head_valid(fifo_b_valid),
      .head_data (fifo_b_head)
  );

  // PREFETCH SLOTS
  // Three slots are shared by both kinds, so every free entry can be taken by
  // either kind. With two or more slots filled, slot 0 is offered for writes
  // and slot 1 for reads. A single remaining entry is offered to each kind on
  // alternate cycles, which keeps a stranded entry from blocking the other kind.
  reg  [     1:0] slot_count_reg;
  reg  [3*IW-1:0] slot_reg;
  reg             alternate_reg;

  wire            pair = (slot_count_reg >= 2'd2);
  wire            single = (slot_count_reg == 2'd1);
  wire            write_offered = pair || (single && alternate_reg);
  wire            read_offered = pair || (single && !alternate_reg);
  wire            write_taken = take_write && write_offered;
  wire            read_taken = take_read && read_offered;

  // refills, decided from registered state only
  wire [     1:0] room = 2'd3 - slot_count_reg;
  assign pop_a = fifo_a_valid && (room != 2'd0);
  assign pop_b = fifo_b_valid && (room >= (pop_a ? 2'd2 : 2'd1));

  // slots kept after the takes, in order
  reg [     1:0] kept_count;
  reg [3*IW-1:0] kept;
  reg [     1:0] fill_count;
  reg [2*IW-1:0] fill;
  reg [     1:0] next_count;
  reg [3*IW-1:0] merged;

  always @(*) begin
    kept       = slot_reg;
    kept_count = slot_count_reg;
    if (pair) begin
      case ({
        write_taken, read_taken
      })
        2'b10: begin
          kept       = {{IW{1'b0}}, slot_reg[3*IW-1:IW]};
          kept_count = slot_count_reg - 2'd1;
        end
        2'b01: begin
          kept       = {{IW{1'b0}}, slot_reg[3*IW-1:2*IW], slot_reg[IW-1:0]};
          kept_count = slot_count_reg - 2'd1;
        end
        2'b11: begin
          kept       = {{(2 * IW) {1'b0}}, slot_reg[3*IW-1:2*IW]};
          kept_count = slot_count_reg - 2'd2;
        end
        default: begin
          kept       = slot_reg;
          kept_count = slot_count_reg;
        end
      endcase
    end else if (single && (write_taken || read_taken)) begin
      kept_count = 2'd0;
    end

    fill_count = {1'b0, pop_a} + {1'b0, pop_b};
    fill       = pop_a ? {fifo_b_head, fifo_a_head} : {fifo_b_head, fifo_b_head};

    // append the fills behind the kept slots
    // At most one fill arrives when two slots are kept, none with three.
    merged     = kept;
    case (kept_count)
      2'd0: merged[2*IW-1:0] = fill;
      2'd1: merged[3*IW-1:IW] = fill;
      2'd2: merged[3*IW-1:2*IW] = fill[IW-1:0];
      default: merged = kept;
    endcase
    next_count = kept_count + fill_count;
  end

  always @(posedge clk) begin
    if (rst) begin
      slot_count_reg <= 2'd3;
      slot_reg       <= RESET_SLOTS;
      alternate_reg  <= 1'b0;
    end else begin
      slot_count_reg <= next_count;
      slot_reg       <= merged;
      alternate_reg  <= !alternate_reg;
    end
  end

  assign offer_write_valid = write_offered;
  assign offer_write       = slot_reg[IW-1:0];
  assign offer_read_valid  = read_offered;
  assign offer_read        = pair ? slot_reg[2*IW-1:IW] : slot_reg[IW-1:0];

endmodule
