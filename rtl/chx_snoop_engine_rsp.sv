// Snoop response queue

module chx_snoop_engine_rsp
  import chx_pkg::*;
#(
    parameter int unsigned ENTRIES = SNP_ENTRIES
) (
    input  logic                        clk_i,
    input  logic                        rst_ni,
    input  logic            [BANKS-1:0] result_valid_i,
    input  snp_idx_t        [BANKS-1:0] result_idx_i,
    input  d2h_rsp_opcode_e [BANKS-1:0] result_opcode_i,
    output logic                        rsp_valid_o,
    output snp_idx_t                    rsp_idx_o,
    output d2h_rsp_opcode_e             rsp_opcode_o,
    input  logic                        rsp_ready_i
);

  localparam int unsigned CountWidth = $clog2(ENTRIES + 1);

  typedef struct packed {
    snp_idx_t        idx;
    d2h_rsp_opcode_e opcode;
  } rsp_item_t;

  localparam int unsigned ItemWidth = $bits(rsp_item_t);

  logic                                  hold_q;
  logic      [BANKS-1:0]                 hold_bank_q;
  logic      [BANKS-1:0]                 picked;
  logic      [BANKS-1:0]                 queue_pop_valid;
  rsp_item_t [BANKS-1:0]                 queue_head;
  logic      [BANKS-1:0]                 queue_pop;
  logic      [BANKS-1:0]                 queue_push;
  logic      [BANKS-1:0]                 candidate_valid;
  rsp_item_t [BANKS-1:0]                 candidate;
  logic      [BANKS-1:0]                 bank_grant;
  logic                                  bank_grant_valid;
  // Queue room and fill level are read by the bound checkers only
  /* verilator lint_off UNUSEDSIGNAL */
  logic      [BANKS-1:0]                 queue_push_ready;
  logic      [BANKS-1:0][CountWidth-1:0] queue_count;
  /* verilator lint_on UNUSEDSIGNAL */

  // Offer a result in the cycle it arrives. A refused offer stays on its bank, whose queue
  // holds it from the next cycle.
  assign picked = hold_q ? hold_bank_q : bank_grant;

  // Keep results in resolve order per bank; a result skips its empty queue
  for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank
    rsp_item_t result_item;

    assign result_item.idx = result_idx_i[bank];
    assign result_item.opcode = result_opcode_i[bank];

    assign candidate_valid[bank] = queue_pop_valid[bank] || result_valid_i[bank];
    assign candidate[bank] = queue_pop_valid[bank] ? queue_head[bank] : result_item;
    assign queue_pop[bank] = rsp_ready_i && picked[bank] && queue_pop_valid[bank];
    assign queue_push[bank] = result_valid_i[bank] &&
        !(rsp_ready_i && picked[bank] && !queue_pop_valid[bank]);

    chx_fifo #(
        .WIDTH(ItemWidth),
        .DEPTH(ENTRIES)
    ) u_queue (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .push_valid_i(queue_push[bank]),
        .push_ready_o(queue_push_ready[bank]),
        .push_data_i (result_item),
        .pop_valid_o (queue_pop_valid[bank]),
        .pop_ready_i (queue_pop[bank]),
        .pop_data_o  (queue_head[bank]),
        .count_o     (queue_count[bank])
    );
  end

  // Alternate between banks; only the one-hot grant is used
  localparam int unsigned BankIdxWidth = (BANKS > 1) ? $clog2(BANKS) : 1;
  /* verilator lint_off UNUSEDSIGNAL */
  logic [BankIdxWidth-1:0] bank_grant_idx;
  /* verilator lint_on UNUSEDSIGNAL */

  chx_rr_arb #(
      .N(BANKS)
  ) u_bank_arb (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .req_i        (candidate_valid),
      .advance_i    (rsp_ready_i && !hold_q),
      .grant_o      (bank_grant),
      .grant_valid_o(bank_grant_valid),
      .grant_index_o(bank_grant_idx)
  );

  // Hold a refused offer
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hold_q <= 1'b0;
      hold_bank_q <= '0;
    end else begin
      hold_q <= rsp_valid_o && !rsp_ready_i;
      hold_bank_q <= picked;
    end
  end

  always_comb begin
    rsp_idx_o = '0;
    rsp_opcode_o = RSP_I_HIT_I;
    for (int unsigned bank = 0; bank < BANKS; bank++) begin
      if (picked[bank]) begin
        rsp_idx_o = candidate[bank].idx;
        rsp_opcode_o = candidate[bank].opcode;
      end
    end
  end

  assign rsp_valid_o = hold_q || bank_grant_valid;

endmodule
