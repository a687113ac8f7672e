// Snoop engine accounting invariants

module chx_snoop_engine_inv_chk
  import chx_pkg::*;
#(
    parameter int unsigned ENTRIES = SNP_ENTRIES,
    parameter int unsigned BOUND = 2 * ENTRIES + 1,
    localparam int unsigned CountWidth = $clog2(ENTRIES + 1)
) (
    input logic                      clk_i,
    input logic                      rst_ni,
    input logic                      accept,
    input snp_idx_t                  free_idx,
    input h2d_req_t                  hif_snp_req_i,
    input logic                      snp_hif_req_credit_o,
    input logic        [  BANKS-1:0] snp_bank_valid_o,
    input snp_op_t     [  BANKS-1:0] snp_bank_op_o,
    input logic        [  BANKS-1:0] bank_snp_ready_i,
    input logic        [  BANKS-1:0] bank_snp_result_valid_i,
    input snp_result_t [  BANKS-1:0] bank_snp_result_i,
    input logic                      snp_hif_rsp_valid_o,
    input d2h_rsp_t                  snp_hif_rsp_o,
    input snp_idx_t                  rsp_idx,
    input logic                      hif_snp_rsp_ready_i,
    input logic                      hif_snp_data_sent_valid_i,
    input snp_idx_t                  hif_snp_data_sent_idx_i,
    input logic        [ENTRIES-1:0] entry_valid_q
);

  localparam int unsigned AgeWidth = 8;

  // Reference entry table, from the ports alone
  logic            [ ENTRIES-1:0] live_q;
  logic            [ ENTRIES-1:0] resolved_q;
  logic            [ ENTRIES-1:0] in_bank_q;
  logic            [ ENTRIES-1:0] dispatched_now;
  logic            [ ENTRIES-1:0] dispatched_again;
  logic            [ ENTRIES-1:0] answered_q;
  logic            [ ENTRIES-1:0] data_owed_q;
  logic            [ ENTRIES-1:0] data_sent_q;
  logic            [ ENTRIES-1:0] bank_q;
  uqid_t                          uqid_q           [ENTRIES];
  d2h_rsp_opcode_e                opcode_q         [ENTRIES];
  logic            [AgeWidth-1:0] wait_q           [ENTRIES];
  logic            [CountWidth:0] credits_owed_q;
  logic                           rsp_fire;
  logic            [ ENTRIES-1:0] answered_now;
  logic            [ ENTRIES-1:0] sent_now;
  logic            [ ENTRIES-1:0] owed_now;
  logic            [ ENTRIES-1:0] resolved_now;
  logic            [ ENTRIES-1:0] retire;
  logic            [   BANKS-1:0] bank_stalled;
  logic                           output_stalled;

  assign rsp_fire = snp_hif_rsp_valid_o && hif_snp_rsp_ready_i;
  assign bank_stalled = snp_bank_valid_o & ~bank_snp_ready_i;
  assign output_stalled = snp_hif_rsp_valid_o && !hif_snp_rsp_ready_i;

  always_comb begin
    for (int unsigned entry = 0; entry < ENTRIES; entry++) begin
      answered_now[entry] = rsp_fire && rsp_idx == snp_idx_t'(entry);
      sent_now[entry] = hif_snp_data_sent_valid_i && hif_snp_data_sent_idx_i == snp_idx_t'(entry);
      owed_now[entry] = data_owed_q[entry];
      resolved_now[entry] = 1'b0;
      dispatched_now[entry] = 1'b0;
      for (int unsigned bank = 0; bank < BANKS; bank++) begin
        if (snp_bank_valid_o[bank] && bank_snp_ready_i[bank] &&
            snp_bank_op_o[bank].idx == snp_idx_t'(entry)) begin
          dispatched_now[entry] = 1'b1;
        end
      end
      dispatched_again[entry] = dispatched_now[entry] && (in_bank_q[entry] || resolved_q[entry]);
      for (int unsigned bank = 0; bank < BANKS; bank++) begin
        if (bank_snp_result_valid_i[bank] && bank_snp_result_i[bank].idx == snp_idx_t'(entry)) begin
          resolved_now[entry] = 1'b1;
          owed_now[entry] = owed_now[entry] || (bank_snp_result_i[bank].data_src != SNP_DATA_NONE);
        end
      end
      retire[entry] = live_q[entry] && (answered_q[entry] || answered_now[entry]) &&
          (!owed_now[entry] || data_sent_q[entry] || sent_now[entry]);
    end
  end

  // Update the table. The wait leaves out the bank's own resolve time and cycles lost to a busy
  // bank or a stalled response, so it measures the engine alone.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      live_q         <= '0;
      resolved_q     <= '0;
      in_bank_q      <= '0;
      answered_q     <= '0;
      data_owed_q    <= '0;
      data_sent_q    <= '0;
      credits_owed_q <= '0;
      for (int unsigned entry = 0; entry < ENTRIES; entry++) begin
        wait_q[entry] <= '0;
      end
    end else begin
      credits_owed_q <= credits_owed_q + (CountWidth + 1)'($countones(
          retire
      )) - (CountWidth + 1)'(snp_hif_req_credit_o);
      for (int unsigned entry = 0; entry < ENTRIES; entry++) begin
        if (accept && free_idx == snp_idx_t'(entry)) begin
          live_q[entry]      <= 1'b1;
          resolved_q[entry]  <= 1'b0;
          in_bank_q[entry]   <= 1'b0;
          answered_q[entry]  <= 1'b0;
          data_owed_q[entry] <= 1'b0;
          data_sent_q[entry] <= 1'b0;
          wait_q[entry]      <= '0;
        end else if (retire[entry]) begin
          live_q[entry] <= 1'b0;
        end else if (live_q[entry]) begin
          resolved_q[entry]  <= resolved_q[entry] || resolved_now[entry];
          in_bank_q[entry]   <= (in_bank_q[entry] || dispatched_now[entry]) && !resolved_now[entry];
          answered_q[entry]  <= answered_q[entry] || answered_now[entry];
          data_owed_q[entry] <= owed_now[entry];
          data_sent_q[entry] <= data_sent_q[entry] || sent_now[entry];
          if (!answered_q[entry] && !in_bank_q[entry] && !output_stalled &&
              !bank_stalled[bank_q[entry]] && wait_q[entry] != '1) begin
            wait_q[entry] <= wait_q[entry] + 1'b1;
          end
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (accept) begin
      uqid_q[free_idx] <= hif_snp_req_i.uqid;
      bank_q[free_idx] <= line_bank(hif_snp_req_i.line);
    end
    for (int unsigned bank = 0; bank < BANKS; bank++) begin
      if (bank_snp_result_valid_i[bank]) begin
        opcode_q[bank_snp_result_i[bank].idx] <= bank_snp_result_i[bank].opcode;
      end
    end
  end

  default clocking @(posedge clk_i);
  endclocking

  default disable iff (!rst_ni);

  // Sent to its bank once
  a_dispatch_once :
  assert property (dispatched_now == (dispatched_now & live_q) && dispatched_again == '0);
  c_dispatch_both_banks :
  cover property ($countones(dispatched_now) == 2);

  // One response a snoop, after its result, with its own uqid and the result's opcode
  a_response_once :
  assert property (snp_hif_rsp_valid_o |-> live_q[rsp_idx] && resolved_q[rsp_idx] &&
      !answered_q[rsp_idx]);
  c_response_once :
  cover property (rsp_fire && $countones(live_q) >= 4);

  a_response_fields :
  assert property (snp_hif_rsp_valid_o |-> snp_hif_rsp_o.uqid == uqid_q[rsp_idx] &&
      snp_hif_rsp_o.opcode == opcode_q[rsp_idx]);
  c_response_with_data :
  cover property (rsp_fire && data_owed_q[rsp_idx]);

  // An entry frees exactly when its response and data have left
  a_entry_frees_when_done :
  assert property (entry_valid_q == live_q);
  c_two_free_at_once :
  cover property ($countones(retire) == 2);

  // One credit for each freed entry, returned while any is owed
  a_credit_per_entry :
  assert property (snp_hif_req_credit_o == (credits_owed_q != '0) &&
      int'(credits_owed_q) <= ENTRIES);
  c_credits_queued :
  cover property (credits_owed_q >= (CountWidth + 1)'(2));

  // Every snoop is answered within the bound, not counting cycles its bank or the response stalled
  for (genvar entry = 0; entry < ENTRIES; entry++) begin : gen_bound
    a_response_bound :
    assert property (live_q[entry] && !answered_q[entry] |-> int'(wait_q[entry]) < BOUND);
  end
  c_response_wait :
  cover property (snp_hif_rsp_valid_o && int'(wait_q[rsp_idx]) >= 8);

endmodule

bind chx_snoop_engine chx_snoop_engine_inv_chk #(
    .ENTRIES(ENTRIES)
) u_chx_snoop_engine_inv_chk (
    .clk_i                    (clk_i),
    .rst_ni                   (rst_ni),
    .accept                   (accept),
    .free_idx                 (free_idx),
    .hif_snp_req_i            (hif_snp_req_i),
    .snp_hif_req_credit_o     (snp_hif_req_credit_o),
    .snp_bank_valid_o         (snp_bank_valid_o),
    .snp_bank_op_o            (snp_bank_op_o),
    .bank_snp_ready_i         (bank_snp_ready_i),
    .bank_snp_result_valid_i  (bank_snp_result_valid_i),
    .bank_snp_result_i        (bank_snp_result_i),
    .snp_hif_rsp_valid_o      (snp_hif_rsp_valid_o),
    .snp_hif_rsp_o            (snp_hif_rsp_o),
    .rsp_idx                  (rsp_idx),
    .hif_snp_rsp_ready_i      (hif_snp_rsp_ready_i),
    .hif_snp_data_sent_valid_i(hif_snp_data_sent_valid_i),
    .hif_snp_data_sent_idx_i  (hif_snp_data_sent_idx_i),
    .entry_valid_q            (entry_valid_q)
);
