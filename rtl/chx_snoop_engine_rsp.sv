// Snoop response order

module chx_snoop_engine_rsp
  import chx_pkg::*;
#(
    parameter int unsigned ENTRIES = SNP_ENTRIES
) (
    input  logic                        clk_i,
    input  logic                        rst_ni,
    input  logic                        accept_valid_i,
    input  snp_idx_t                    accept_idx_i,
    input  logic            [BANKS-1:0] result_valid_i,
    input  snp_idx_t        [BANKS-1:0] result_idx_i,
    input  d2h_rsp_opcode_e [BANKS-1:0] result_opcode_i,
    output logic                        rsp_valid_o,
    output snp_idx_t                    rsp_idx_o,
    output d2h_rsp_opcode_e             rsp_opcode_o,
    input  logic                        rsp_ready_i
);

  localparam int unsigned CountWidth = $clog2(ENTRIES + 1);

  logic            [   ENTRIES-1:0] decided_q;
  d2h_rsp_opcode_e [   ENTRIES-1:0] opcode_q;
  snp_idx_t        [   ENTRIES-1:0] order_next_q;
  snp_idx_t                         head_q;
  snp_idx_t                         tail_q;
  logic            [CountWidth-1:0] count_q;
  logic                             head_decided;
  d2h_rsp_opcode_e                  head_opcode;
  logic                             pop;

  // Record each result with its entry
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      decided_q <= '0;
    end else begin
      if (accept_valid_i) decided_q[accept_idx_i] <= 1'b0;
      for (int unsigned bank = 0; bank < BANKS; bank++) begin
        if (result_valid_i[bank]) decided_q[result_idx_i[bank]] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned bank = 0; bank < BANKS; bank++) begin
      if (result_valid_i[bank]) opcode_q[result_idx_i[bank]] <= result_opcode_i[bank];
    end
  end

  // Offer the head once decided, taking a result of this cycle through the bypass
  always_comb begin
    head_decided = decided_q[head_q];
    head_opcode  = opcode_q[head_q];
    for (int unsigned bank = 0; bank < BANKS; bank++) begin
      if (result_valid_i[bank] && (result_idx_i[bank] == head_q)) begin
        head_decided = 1'b1;
        head_opcode  = result_opcode_i[bank];
      end
    end
  end

  assign rsp_valid_o = (count_q != '0) && head_decided;
  assign rsp_idx_o = head_q;
  assign rsp_opcode_o = head_opcode;
  assign pop = rsp_valid_o && rsp_ready_i;

  // Link entries in acceptance order
  // A snoop accepted while the last queued one is taken becomes the head at once, because its
  // link is written only in this cycle.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_q  <= '0;
      tail_q  <= '0;
      count_q <= '0;
    end else begin
      if (accept_valid_i) tail_q <= accept_idx_i;
      if (accept_valid_i && ((count_q == '0) || (pop && (count_q == CountWidth'(1))))) begin
        head_q <= accept_idx_i;
      end else if (pop) begin
        head_q <= order_next_q[head_q];
      end
      if (accept_valid_i != pop) count_q <= accept_valid_i ? count_q + 1'b1 : count_q - 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (accept_valid_i) order_next_q[tail_q] <= accept_idx_i;
  end

endmodule
