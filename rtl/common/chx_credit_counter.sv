// Credit counter

module chx_credit_counter #(
    parameter int unsigned MAX = 16,
    localparam int unsigned CountWidth = $clog2(MAX + 1)
) (
    input  logic                  clk_i,
    input  logic                  rst_ni,
    input  logic                  init_i,
    input  logic [CountWidth-1:0] init_value_i,
    input  logic                  return_valid_i,
    input  logic                  take_valid_i,
    output logic                  available_o,
    output logic [CountWidth-1:0] count_o
);

  logic [CountWidth-1:0] count_q;
  logic [CountWidth-1:0] count_d;

  // Load wins over a return or a take in the same cycle
  always_comb begin
    if (init_i) begin
      count_d = init_value_i;
    end else if (return_valid_i) begin
      count_d = count_q + 1'b1;
    end else begin
      count_d = count_q - 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= '0;
    end else if (init_i || (return_valid_i != take_valid_i)) begin
      count_q <= count_d;
    end
  end

  assign available_o = (count_q != '0);
  assign count_o = count_q;

endmodule
