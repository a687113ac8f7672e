// Lowest set bit

module chx_find_first #(
    parameter int unsigned N = 8,
    localparam int unsigned IndexWidth = (N > 1) ? $clog2(N) : 1
) (
    input  logic [         N-1:0] in_i,
    output logic                  found_o,
    output logic [IndexWidth-1:0] index_o,
    output logic [         N-1:0] onehot_o
);

  // Mark the bits that have a set bit below them
  // The prefix OR takes log2(N) doubling steps, because synthesis keeps a bit-by-bit chain as a
  // chain (about 1 ns over 64 bits). Each step runs downward to read the previous step's values.
  logic [N-1:0] lower_set;
  logic [N-1:0] seen_up_to;

  always_comb begin
    seen_up_to = in_i;
    for (int unsigned span = 1; span < N; span = span * 2) begin
      for (int unsigned bit_index = N - 1; bit_index >= span; bit_index--) begin
        seen_up_to[bit_index] = seen_up_to[bit_index] || seen_up_to[bit_index-span];
      end
    end
    lower_set = seen_up_to << 1;
  end

  assign onehot_o = in_i & ~lower_set;
  assign found_o  = |in_i;

  // Encode the one-hot result
  always_comb begin
    index_o = '0;
    for (int unsigned bit_index = 0; bit_index < N; bit_index++) begin
      if (onehot_o[bit_index]) begin
        index_o = index_o | IndexWidth'(bit_index);
      end
    end
  end

endmodule
