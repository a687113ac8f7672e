// Registered free slot offer

module chx_axi_offer #(
    parameter  int unsigned N          = 64,
    localparam int unsigned IndexWidth = $clog2(N)
) (
    input  logic                  clk_i,
    input  logic                  rst_ni,
    input  logic [         N-1:0] free_i,
    input  logic                  take_i,
    output logic                  valid_o,
    output logic [IndexWidth-1:0] index_o
);

  logic [N-1:0] onehot_q;
  logic keep_found;
  logic [IndexWidth-1:0] keep_index;
  logic [N-1:0] keep_onehot;
  logic next_found;
  logic [IndexWidth-1:0] next_index;
  logic [N-1:0] next_onehot;

  // Find the lowest free slot with and without the offered one, both from flops, so the late take
  // only picks between them. A slot freed now is offered a cycle later.
  chx_find_first #(
      .N(N)
  ) u_keep_first (
      .in_i    (free_i),
      .found_o (keep_found),
      .index_o (keep_index),
      .onehot_o(keep_onehot)
  );

  chx_find_first #(
      .N(N)
  ) u_next_first (
      .in_i    (free_i & ~onehot_q),
      .found_o (next_found),
      .index_o (next_index),
      .onehot_o(next_onehot)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_o  <= 1'b0;
      index_o  <= '0;
      onehot_q <= '0;
    end else if (take_i) begin
      valid_o  <= next_found;
      index_o  <= next_index;
      onehot_q <= next_onehot;
    end else begin
      valid_o  <= keep_found;
      index_o  <= keep_index;
      onehot_q <= keep_onehot;
    end
  end

endmodule
