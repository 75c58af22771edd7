// Lowest set bit of a vector, as a one-hot vector and as an index.
module gsl_rx_exec_ffs #(
    parameter W  = 64,
    parameter IW = 6
) (
    input  wire [ W-1:0] vec,
    output wire [ W-1:0] first,
    output wire [IW-1:0] index,
    output wire          any
);

  // PREFIX OR
  // prefix[i] ends as the OR of vec[i:0]. Each level walks downwards, so every
  // bit reads its partner before the partner is updated in the same level.
  reg     [W-1:0] prefix;
  integer         level;
  integer         pos;

  always @(*) begin
    prefix = vec;
    for (level = 0; level < IW; level = level + 1) begin
      for (pos = W - 1; pos >= (1 << level); pos = pos - 1) begin
        prefix[pos] = prefix[pos] | prefix[pos-(1<<level)];
      end
    end
  end

  // ONE-HOT AND INDEX
  generate
    if (W > 1) begin : g_wide
      assign first = vec & ~{prefix[W-2:0], 1'b0};
    end else begin : g_single
      assign first = vec;
    end
  endgenerate

  assign any = prefix[W-1];

  reg     [IW-1:0] index_bits;
  integer          bit_pos;
  integer          one;

  always @(*) begin
    index_bits = {IW{1'b0}};
    for (bit_pos = 0; bit_pos < IW; bit_pos = bit_pos + 1) begin
      for (one = 0; one < W; one = one + 1) begin
        if (((one >> bit_pos) & 1) == 1) begin
          index_bits[bit_pos] = index_bits[bit_pos] | first[one];
        end
      end
    end
  end

  assign index = index_bits;

endmodule
