// Snoop engine accounting invariants

module chx_snoop_engine_inv_chk
  import chx_pkg::*;
#(
    parameter int unsigned ENTRIES = SNP_ENTRIES,
    parameter int unsigned BOUND = 2 * ENTRIES,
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
    input logic        [  BANKS-1:0] trk_snp_link_valid_i,
    input snp_link_t   [  BANKS-1:0] trk_snp_link_i,
    input snp_idx_t    [  BANKS-1:0] trk_snp_next_idx_i,
    input snp_head_t   [  BANKS-1:0] snp_trk_next_o,
    input logic        [  BANKS-1:0] trk_snp_done_valid_i,
    input snp_idx_t    [  BANKS-1:0] trk_snp_done_idx_i,
    input logic        [  BANKS-1:0] trk_snp_fill_valid_i,
    input trk_idx_t    [  BANKS-1:0] trk_snp_fill_idx_i,
    input logic        [ENTRIES-1:0] entry_valid_q
);

  localparam int unsigned WaitWidth = 8;

  logic            [ ENTRIES-1:0]                live_q;
  logic            [ ENTRIES-1:0]                resolved_q;
  logic            [ ENTRIES-1:0]                answered_q;
  logic            [ ENTRIES-1:0]                data_owed_q;
  logic            [ ENTRIES-1:0]                data_sent_q;
  uqid_t           [ ENTRIES-1:0]                uqid_q;
  d2h_rsp_opcode_e [ ENTRIES-1:0]                opcode_q;
  logic            [ ENTRIES-1:0][WaitWidth-1:0] wait_q;
  logic            [CountWidth:0]                credits_owed_q;
  logic            [ ENTRIES-1:0]                retire;
  logic            [ ENTRIES-1:0]                dispatched_now;
  logic            [ ENTRIES-1:0]                dispatched_again;
  logic                                          rsp_fire;
  logic            [ ENTRIES-1:0]                deferred_q;
  logic            [ ENTRIES-1:0]                performed_now;
  logic            [ ENTRIES-1:0]                listed_q;
  logic            [ ENTRIES-1:0]                behind_q;
  snp_idx_t        [ ENTRIES-1:0]                ahead_q;
  logic            [ ENTRIES-1:0]                has_next_q;
  snp_idx_t        [ ENTRIES-1:0]                next_q;
  logic            [ ENTRIES-1:0][  ENTRIES-1:0] older_q;
  logic            [ ENTRIES-1:0]                oldest_resolved;
  logic                                          younger_resolved;

  snp_idx_t        [   BANKS-1:0]                dispatch_idx;

  assign rsp_fire = snp_hif_rsp_valid_o && hif_snp_rsp_ready_i;

  always_comb begin
    for (int unsigned bank = 0; bank < BANKS; bank++) begin
      dispatch_idx[bank] = snp_bank_op_o[bank].idx;
    end
  end

  // Reference entry table, from the ports alone
  chx_snoop_engine_ref #(
      .ENTRIES   (ENTRIES),
      .WAIT_WIDTH(WaitWidth)
  ) u_ref (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .accept_i          (accept),
      .accept_idx_i      (free_idx),
      .accept_uqid_i     (hif_snp_req_i.uqid),
      .accept_bank_i     (line_bank(hif_snp_req_i.line)),
      .dispatch_i        (snp_bank_valid_o & bank_snp_ready_i),
      .dispatch_idx_i    (dispatch_idx),
      .bank_stalled_i    (snp_bank_valid_o & ~bank_snp_ready_i),
      .result_valid_i    (bank_snp_result_valid_i),
      .result_i          (bank_snp_result_i),
      .rsp_fire_i        (rsp_fire),
      .rsp_idx_i         (rsp_idx),
      .output_stalled_i  (snp_hif_rsp_valid_o && !hif_snp_rsp_ready_i),
      .data_sent_valid_i (hif_snp_data_sent_valid_i),
      .data_sent_idx_i   (hif_snp_data_sent_idx_i),
      .credit_i          (snp_hif_req_credit_o),
      .live_o            (live_q),
      .resolved_o        (resolved_q),
      .answered_o        (answered_q),
      .data_owed_o       (data_owed_q),
      .data_sent_o       (data_sent_q),
      .uqid_o            (uqid_q),
      .opcode_o          (opcode_q),
      .wait_o            (wait_q),
      .credits_owed_o    (credits_owed_q),
      .retire_o          (retire),
      .dispatched_o      (dispatched_now),
      .dispatched_again_o(dispatched_again),
      .link_valid_i      (trk_snp_link_valid_i),
      .link_i            (trk_snp_link_i),
      .done_valid_i      (trk_snp_done_valid_i),
      .done_idx_i        (trk_snp_done_idx_i),
      .fill_valid_i      (trk_snp_fill_valid_i),
      .fill_idx_i        (trk_snp_fill_idx_i),
      .deferred_o        (deferred_q),
      .performed_now_o   (performed_now),
      .listed_o          (listed_q),
      .behind_o          (behind_q),
      .ahead_o           (ahead_q),
      .has_next_o        (has_next_q),
      .next_o            (next_q),
      .older_o           (older_q)
  );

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

  // Responses leave in acceptance order, the oldest unanswered one as soon as it is resolved
  always_comb begin
    younger_resolved = 1'b0;
    for (int unsigned entry = 0; entry < ENTRIES; entry++) begin
      oldest_resolved[entry] = live_q[entry] && !answered_q[entry] && resolved_q[entry] &&
          (older_q[entry] == '0);
      if (live_q[entry] && !answered_q[entry] && resolved_q[entry] && older_q[entry][rsp_idx]) begin
        younger_resolved = 1'b1;
      end
    end
  end

  a_response_order :
  assert property (snp_hif_rsp_valid_o |-> older_q[rsp_idx] == '0);
  c_response_order :
  cover property (rsp_fire && younger_resolved);

  for (genvar entry = 0; entry < ENTRIES; entry++) begin : gen_prompt
    a_response_prompt :
    assert property (oldest_resolved[entry] |-> snp_hif_rsp_valid_o &&
        rsp_idx == snp_idx_t'(entry));
  end
  c_response_prompt :
  cover property (rsp_fire && $past(rsp_fire) && younger_resolved);

  // An entry frees exactly when its response and data have left and its deferred action is done
  a_entry_frees_when_done :
  assert property (entry_valid_q == live_q);
  c_two_free_at_once :
  cover property ($countones(retire) == 2);
  c_free_after_action :
  cover property (|(retire & deferred_q));

  // A linked snoop keeps its entry until performed, and a list is performed in arrival order
  a_listed_kept :
  assert property ((listed_q & ~live_q) == '0 && !(accept && listed_q[free_idx]));
  c_two_listed :
  cover property ($countones(listed_q) >= 2);

  for (genvar entry = 0; entry < ENTRIES; entry++) begin : gen_order
    a_list_order :
    assert property (performed_now[entry] && behind_q[entry] |-> performed_now[ahead_q[entry]]);
  end
  c_list_second_performed :
  cover property (|(performed_now & has_next_q));

  // The successor handed back is the snoop linked behind the one named
  for (genvar bank = 0; bank < BANKS; bank++) begin : gen_next
    logic     successor_known;
    snp_idx_t successor_idx;
    uqid_t    successor_uqid;
    logic     expect_valid_q;
    snp_idx_t expect_idx_q;
    uqid_t    expect_uqid_q;

    assign successor_idx = next_q[trk_snp_next_idx_i[bank]];
    assign successor_uqid = uqid_q[successor_idx];
    assign successor_known = int'(trk_snp_next_idx_i[bank]) < ENTRIES &&
        has_next_q[trk_snp_next_idx_i[bank]] && live_q[successor_idx];

    // Hold the expected successor in flops, since $past of an array read is sampled
    // differently by the two simulators
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        expect_valid_q <= 1'b0;
        expect_idx_q   <= '0;
        expect_uqid_q  <= '0;
      end else begin
        expect_valid_q <= successor_known;
        expect_idx_q   <= successor_idx;
        expect_uqid_q  <= successor_uqid;
      end
    end

    a_next_is_successor :
    assert property (expect_valid_q |->
        snp_trk_next_o[bank].idx == expect_idx_q && snp_trk_next_o[bank].uqid == expect_uqid_q);
  end
  c_next_read :
  cover property (|(trk_snp_done_valid_i) && |(has_next_q & listed_q));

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
    .trk_snp_link_valid_i     (trk_snp_link_valid_i),
    .trk_snp_link_i           (trk_snp_link_i),
    .trk_snp_next_idx_i       (trk_snp_next_idx_i),
    .snp_trk_next_o           (snp_trk_next_o),
    .trk_snp_done_valid_i     (trk_snp_done_valid_i),
    .trk_snp_done_idx_i       (trk_snp_done_idx_i),
    .trk_snp_fill_valid_i     (trk_snp_fill_valid_i),
    .trk_snp_fill_idx_i       (trk_snp_fill_idx_i),
    .entry_valid_q            (entry_valid_q)
);
