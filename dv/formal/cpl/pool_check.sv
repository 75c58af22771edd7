// Tag free list: an entry is never offered while it is taken.
module pool_check #(
    parameter COUNT = 4,
    parameter IW    = $clog2(COUNT)
) (
    input wire          clk,
    input wire          rst,
    input wire          return_a_valid,
    input wire [IW-1:0] return_a_index,
    input wire          return_b_valid,
    input wire [IW-1:0] return_b_index,
    input wire          return_s_valid,
    input wire [IW-1:0] return_s_index,
    input wire          take_write,
    input wire          take_read
);

  // RESET AT START
  reg started_reg = 1'b0;

  always @(posedge clk) begin
    started_reg <= 1'b1;
  end

  // UNIT
  wire return_s_ready;
  wire offer_write_valid;
  wire [IW-1:0] offer_write;
  wire offer_read_valid;
  wire [IW-1:0] offer_read;

  gsl_cpl_pool #(
      .COUNT(COUNT)
  ) u_pool (
      .clk              (clk),
      .rst              (rst),
      .return_a_valid   (return_a_valid),
      .return_a_index   (return_a_index),
      .return_b_valid   (return_b_valid),
      .return_b_index   (return_b_index),
      .return_s_valid   (return_s_valid),
      .return_s_index   (return_s_index),
      .return_s_ready   (return_s_ready),
      .take_write       (take_write),
      .take_read        (take_read),
      .offer_write_valid(offer_write_valid),
      .offer_write      (offer_write),
      .offer_read_valid (offer_read_valid),
      .offer_read       (offer_read)
  );

  // TAKEN ENTRIES
  // Every entry is out of the list between its take and its return, and only
  // an entry that is out is returned, once.
  reg [COUNT-1:0] out_reg;
  wire write_taken = take_write && offer_write_valid;
  wire read_taken = take_read && offer_read_valid;
  wire return_s_taken = return_s_valid && return_s_ready;

  always @(posedge clk) begin
    if (rst) begin
      out_reg <= {COUNT{1'b0}};
    end else begin
      if (return_a_valid) out_reg[return_a_index] <= 1'b0;
      if (return_b_valid) out_reg[return_b_index] <= 1'b0;
      if (return_s_taken) out_reg[return_s_index] <= 1'b0;
      if (write_taken) out_reg[offer_write] <= 1'b1;
      if (read_taken) out_reg[offer_read] <= 1'b1;
    end
  end

  always @(*) begin
    if (!started_reg) assume (rst);
    if (started_reg) begin
      if (return_a_valid) assume (out_reg[return_a_index]);
      if (return_b_valid) assume (out_reg[return_b_index]);
      if (return_s_valid) assume (out_reg[return_s_index]);
      if (return_a_valid && return_b_valid) assume (return_a_index != return_b_index);
      if (return_a_valid && return_s_valid) assume (return_a_index != return_s_index);
      if (return_b_valid && return_s_valid) assume (return_b_index != return_s_index);
    end
  end

  // COPIES OF EACH ENTRY
  // Every entry is held exactly once: in the initial fill, in a FIFO (register
  // file, read in flight, prefetch), in a slot, or taken.
  wire [1:0] slots = u_pool.slot_count_reg;
  wire [3*IW-1:0] slot_data = u_pool.slot_reg;
  wire [IW:0] init_index = u_pool.init_index_reg;
  wire check = started_reg && !rst;
  wire [3:0] entries_a;
  wire [3:0] entries_b;
  wire [IW+2:0] entries = entries_a + entries_b + slots + (COUNT - init_index);
  integer k;
  reg [IW+2:0] out_count;

  always @(*) begin
    out_count = 0;
    for (k = 0; k < COUNT; k = k + 1) out_count = out_count + out_reg[k];
  end

  genvar v;
  generate
    for (v = 0; v < COUNT; v = v + 1) begin : g_entry
      localparam [IW-1:0] VALUE = v;
      wire [3:0] copies_a;
      wire [3:0] copies_b;

      fifo_copies #(
          .WIDTH(IW),
          .DEPTH(COUNT)
      ) u_copies_a (
          .check      (check),
          .watch      (VALUE),
          .write_ptr  (u_pool.u_fifo_a.write_ptr_reg),
          .read_ptr   (u_pool.u_fifo_a.read_ptr_reg),
          .stored     (u_pool.u_fifo_a.stored_reg),
          .contents   (u_pool.u_fifo_a.u_ram.g_flops.mem),
          .inflight   (u_pool.u_fifo_a.inflight_reg),
          .rdata      (u_pool.u_fifo_a.ram_rdata),
          .first      (u_pool.u_fifo_a.first_valid_reg),
          .first_data (u_pool.u_fifo_a.first_data_reg),
          .second     (u_pool.u_fifo_a.second_valid_reg),
          .second_data(u_pool.u_fifo_a.second_data_reg),
          .copies     (copies_a),
          .entries    ()
      );

      fifo_copies #(
          .WIDTH(IW),
          .DEPTH(COUNT)
      ) u_copies_b (
          .check      (check),
          .watch      (VALUE),
          .write_ptr  (u_pool.u_fifo_b.write_ptr_reg),
          .read_ptr   (u_pool.u_fifo_b.read_ptr_reg),
          .stored     (u_pool.u_fifo_b.stored_reg),
          .contents   (u_pool.u_fifo_b.u_ram.g_flops.mem),
          .inflight   (u_pool.u_fifo_b.inflight_reg),
          .rdata      (u_pool.u_fifo_b.ram_rdata),
          .first      (u_pool.u_fifo_b.first_valid_reg),
          .first_data (u_pool.u_fifo_b.first_data_reg),
          .second     (u_pool.u_fifo_b.second_valid_reg),
          .second_data(u_pool.u_fifo_b.second_data_reg),
          .copies     (copies_b),
          .entries    ()
      );

      wire [3:0] copies_slots = ((slots > 2'd0) && (slot_data[IW-1:0] == VALUE)) +
                                ((slots > 2'd1) && (slot_data[2*IW-1:IW] == VALUE)) +
                                ((slots > 2'd2) && (slot_data[3*IW-1:2*IW] == VALUE));
      wire [3:0] copies_init = ({1'b0, VALUE} >= init_index);

      always @(*) begin
        if (check) assert (copies_a + copies_b + copies_slots + copies_init + out_reg[v] == 4'd1);
      end
    end
  endgenerate

  assign entries_a = u_pool.u_fifo_a.stored_reg + u_pool.u_fifo_a.inflight_reg +
                     u_pool.u_fifo_a.first_valid_reg + u_pool.u_fifo_a.second_valid_reg;
  assign entries_b = u_pool.u_fifo_b.stored_reg + u_pool.u_fifo_b.inflight_reg +
                     u_pool.u_fifo_b.first_valid_reg + u_pool.u_fifo_b.second_valid_reg;

  // NEVER OFFERED WHILE TAKEN
  always @(*) begin
    if (check) begin
      if (write_taken) assert (!out_reg[offer_write]);
      if (read_taken) assert (!out_reg[offer_read]);
      if (write_taken && read_taken) assert (offer_write != offer_read);
      assert (entries + out_count == COUNT);
      assert (slots <= 2'd3);
      assert ((init_index >= 3) && (init_index <= COUNT));
    end
  end

endmodule
