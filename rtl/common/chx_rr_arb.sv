// Round-robin arbiter

module chx_rr_arb #(
    parameter int unsigned N = 4,
    localparam int unsigned IndexWidth = (N > 1) ? $clog2(N) : 1
) (
    input  logic                  clk_i,
    input  logic                  rst_ni,
    input  logic [         N-1:0] req_i,
    input  logic                  advance_i,
    output logic [         N-1:0] grant_o,
    output logic                  grant_valid_o,
    output logic [IndexWidth-1:0] grant_index_o
);

  // Requesters at or above the priority pointer, as a thermometer mask
  logic [N-1:0] priority_mask_q;
  logic [N-1:0] priority_mask;
  logic advance_q;
  logic [IndexWidth-1:0] grant_index_q;
  logic [N-1:0] masked_request;
  logic masked_found;
  logic [IndexWidth-1:0] masked_index;
  logic [N-1:0] masked_onehot;
  logic [IndexWidth-1:0] request_index;
  logic [N-1:0] request_onehot;

  // Move the pointer past the previous winner
  // The pointer is set from the registered grant a cycle late, so this cycle's grant does not
  // reach its flops. Compare with the index, since synthesis keeps a scan of a one-hot as a chain.
  always_comb begin
    for (int unsigned bit_index = 0; bit_index < N; bit_index++) begin
      priority_mask[bit_index] = advance_q ? (32'(grant_index_q) < bit_index) :
          priority_mask_q[bit_index];
    end
  end

  assign masked_request = req_i & priority_mask;

  chx_find_first #(
      .N(N)
  ) u_masked_first (
      .in_i(masked_request),
      .found_o(masked_found),
      .index_o(masked_index),
      .onehot_o(masked_onehot)
  );

  chx_find_first #(
      .N(N)
  ) u_request_first (
      .in_i(req_i),
      .found_o(grant_valid_o),
      .index_o(request_index),
      .onehot_o(request_onehot)
  );

  // Pick from above the pointer first, then wrap
  assign grant_o = masked_found ? masked_onehot : request_onehot;
  assign grant_index_o = masked_found ? masked_index : request_index;

  // Hold the pointer and the winner
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      priority_mask_q <= '1;
      advance_q <= 1'b0;
      grant_index_q <= '0;
    end else begin
      priority_mask_q <= priority_mask;
      advance_q <= advance_i && grant_valid_o;
      grant_index_q <= grant_index_o;
    end
  end

endmodule
