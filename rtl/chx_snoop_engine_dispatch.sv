// Snoop dispatch queue for one bank

module chx_snoop_engine_dispatch
  import chx_pkg::*;
#(
    parameter int unsigned ENTRIES = SNP_ENTRIES
) (
    input  logic                  clk_i,
    input  logic                  rst_ni,
    input  logic                  accept_valid_i,
    input  snp_op_t               accept_op_i,
    input  snp_op_t [ENTRIES-1:0] entry_op_i,
    output logic                  snp_bank_valid_o,
    output snp_op_t               snp_bank_op_o,
    input  logic                  bank_snp_ready_i
);

  localparam int unsigned CountWidth = $clog2(ENTRIES + 1);

  logic                      head_valid_q;
  snp_op_t                   head_op_q;
  logic                      head_free;
  logic                      head_load;
  snp_op_t                   head_op_d;
  logic                      queue_push;
  logic                      queue_pop_valid;
  logic                      queue_pop;
  snp_idx_t                  queue_pop_idx;
  // Queue room and fill level are read by the bound checker only
  /* verilator lint_off UNUSEDSIGNAL */
  logic                      queue_push_ready;
  logic     [CountWidth-1:0] queue_count;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                      accept_bypass;

  // Head register frees when empty or taken by the bank
  assign head_free = !head_valid_q || bank_snp_ready_i;

  // Queued snoops go first; a new one skips the queue only when it is empty
  assign queue_pop = head_free && queue_pop_valid;
  assign accept_bypass = head_free && !queue_pop_valid && accept_valid_i;
  assign queue_push = accept_valid_i && !accept_bypass;
  assign head_load = queue_pop || accept_bypass;
  assign head_op_d = queue_pop_valid ? entry_op_i[queue_pop_idx] : accept_op_i;

  chx_fifo #(
      .WIDTH(SNP_IDX_W),
      .DEPTH(ENTRIES)
  ) u_queue (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(queue_push),
      .push_ready_o(queue_push_ready),
      .push_data_i (accept_op_i.idx),
      .pop_valid_o (queue_pop_valid),
      .pop_ready_i (queue_pop),
      .pop_data_o  (queue_pop_idx),
      .count_o     (queue_count)
  );

  // Update the head register
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_valid_q <= 1'b0;
    end else if (head_free) begin
      head_valid_q <= head_load;
    end
  end

  always_ff @(posedge clk_i) begin
    if (head_load) begin
      head_op_q <= head_op_d;
    end
  end

  assign snp_bank_valid_o = head_valid_q;
  assign snp_bank_op_o = head_op_q;

endmodule
