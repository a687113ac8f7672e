// Snoop engine checker

module chx_snoop_engine_chk
  import chx_pkg::*;
(
    input logic                          clk_i,
    input logic                          rst_ni,
    input logic                          hif_snp_req_valid_i,
    input logic        [            1:0] hif_snp_req_opcode,
    input logic                          snp_hif_req_ready_o,
    input logic        [      BANKS-1:0] snp_bank_valid_o,
    input snp_op_t     [      BANKS-1:0] snp_bank_op_o,
    input logic        [      BANKS-1:0] bank_snp_ready_i,
    input logic        [      BANKS-1:0] bank_snp_result_valid_i,
    input snp_result_t [      BANKS-1:0] bank_snp_result_i,
    input logic                          snp_hif_rsp_valid_o,
    input d2h_rsp_t                      snp_hif_rsp_o,
    input logic                          hif_snp_rsp_ready_i,
    input logic                          hif_snp_data_sent_valid_i,
    input snp_idx_t                      hif_snp_data_sent_idx_i,
    input logic        [      BANKS-1:0] trk_snp_link_valid_i,
    input snp_link_t   [      BANKS-1:0] trk_snp_link_i,
    input logic        [      BANKS-1:0] trk_snp_done_valid_i,
    input snp_idx_t    [      BANKS-1:0] trk_snp_done_idx_i,
    input logic        [      BANKS-1:0] trk_snp_fill_valid_i,
    input logic                          snp_ctl_latency_valid_o,
    input logic                          snp_ctl_vio_valid,
    input vio_type_e                     snp_ctl_vio_kind,
    input logic        [SNP_ENTRIES-1:0] entry_valid_q,
    input logic        [SNP_ENTRIES-1:0] entry_answered_q,
    input logic        [SNP_ENTRIES-1:0] entry_data_wait_q,
    input logic        [SNP_ENTRIES-1:0] entry_data_sent_q,
    input logic        [SNP_ENTRIES-1:0] entry_deferred_q,
    input logic        [SNP_ENTRIES-1:0] entry_performed_q,
    input logic        [SNP_ENTRIES-1:0] entry_linked_q,
    input logic        [SNP_ENTRIES-1:0] entry_fold_q,
    input snp_idx_t    [SNP_ENTRIES-1:0] entry_next_q,
    input logic        [SNP_ENTRIES-1:0] accept_onehot,
    input logic        [SNP_ENTRIES-1:0] result_deferred_onehot,
    input logic        [SNP_ENTRIES-1:0] performed_onehot,
    input snp_idx_t                      rsp_idx,
    input logic        [SNP_ENTRIES-1:0] entry_retire,
    input logic        [            5:0] credit_pending_q,
    input logic                          snp_hif_req_credit_o
);

  default clocking @(posedge clk_i);
  endclocking

  default disable iff (!rst_ni);

  logic [SNP_ENTRIES-1:0] live_q;
  logic [SNP_ENTRIES-1:0] responded_q;
  logic [SNP_ENTRIES-1:0] listed_q;
  logic [SNP_ENTRIES-1:0] rsp_fire_onehot;
  logic [SNP_ENTRIES-1:0] predecessors[SNP_ENTRIES];
  logic [31:0] accepted_q;
  logic [31:0] credits_q;

  // Shadow each entry from acceptance to retirement: response given, deferred action pending
  always_comb begin
    rsp_fire_onehot = '0;
    rsp_fire_onehot[rsp_idx] = snp_hif_rsp_valid_o && hif_snp_rsp_ready_i;
  end

  // Find the linked entries that point at each entry
  always_comb begin
    for (int unsigned target = 0; target < SNP_ENTRIES; target++) begin
      for (int unsigned entry = 0; entry < SNP_ENTRIES; entry++) begin
        predecessors[target][entry] = entry_valid_q[entry] && entry_linked_q[entry] &&
            (entry_next_q[entry] == snp_idx_t'(target));
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      live_q <= '0;
      responded_q <= '0;
      listed_q <= '0;
      accepted_q <= '0;
      credits_q <= '0;
    end else begin
      for (int unsigned entry = 0; entry < SNP_ENTRIES; entry++) begin
        if (accept_onehot[entry]) begin
          live_q[entry] <= 1'b1;
          responded_q[entry] <= 1'b0;
          listed_q[entry] <= 1'b0;
        end else begin
          if (entry_retire[entry]) live_q[entry] <= 1'b0;
          if (rsp_fire_onehot[entry]) responded_q[entry] <= 1'b1;
          if (result_deferred_onehot[entry]) listed_q[entry] <= 1'b1;
          if (performed_onehot[entry]) listed_q[entry] <= 1'b0;
        end
      end
      accepted_q <= accepted_q + 32'(hif_snp_req_valid_i && snp_hif_req_ready_o);
      credits_q  <= credits_q + 32'(snp_hif_req_credit_o);
    end
  end

  // Snoops are taken only into a free entry
  a_accept_free :
  assert property (snp_hif_req_ready_o |-> !(&entry_valid_q));
  c_accept :
  cover property (hif_snp_req_valid_i && snp_hif_req_ready_o);
  c_accept_full :
  cover property (hif_snp_req_valid_i && !snp_hif_req_ready_o && (&entry_valid_q));
  c_accept_unknown :
  cover property (hif_snp_req_valid_i && snp_hif_req_ready_o && hif_snp_req_opcode == 2'd3);

  a_controls_known :
  assert property (!$isunknown(
      {
        hif_snp_req_valid_i,
        bank_snp_ready_i,
        bank_snp_result_valid_i,
        hif_snp_rsp_ready_i,
        hif_snp_data_sent_valid_i,
        snp_bank_valid_o,
        snp_hif_rsp_valid_o,
        snp_hif_req_ready_o
      }
  ));
  c_controls_known :
  cover property (snp_hif_rsp_valid_o && hif_snp_rsp_ready_i);

  // Bank dispatch holds its offer and names a live snoop of that bank
  for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank
    a_dispatch_hold :
    assert property (snp_bank_valid_o[bank] && !bank_snp_ready_i[bank] |=>
        snp_bank_valid_o[bank] && $stable(
        snp_bank_op_o[bank]
    ));
    c_dispatch_stall :
    cover property (snp_bank_valid_o[bank] && !bank_snp_ready_i[bank]);

    a_dispatch_live :
    assert property (snp_bank_valid_o[bank] |->
        entry_valid_q[snp_bank_op_o[bank].idx] && !entry_answered_q[snp_bank_op_o[bank].idx]);
    c_dispatch :
    cover property (snp_bank_valid_o[bank] && bank_snp_ready_i[bank]);

    a_dispatch_bank :
    assert property (snp_bank_valid_o[bank] |-> line_bank(snp_bank_op_o[bank].line) == 1'(bank));
    c_dispatch_back_to_back :
    cover property (snp_bank_valid_o[bank] && bank_snp_ready_i[bank] ##1
        snp_bank_valid_o[bank] && bank_snp_ready_i[bank]);

    a_dispatch_opcode :
    assert property (snp_bank_valid_o[bank] |-> snp_bank_op_o[bank].opcode != 2'd3);
    c_dispatch_cur :
    cover property (snp_bank_valid_o[bank] && snp_bank_op_o[bank].opcode == SNP_CUR);

    // Results name a live snoop that has no response yet
    a_result_live :
    assert property (bank_snp_result_valid_i[bank] |->
        entry_valid_q[bank_snp_result_i[bank].idx] &&
        !entry_answered_q[bank_snp_result_i[bank].idx]);
    c_result_data :
    cover property (bank_snp_result_valid_i[bank] &&
        bank_snp_result_i[bank].data_src != SNP_DATA_NONE);
  end

  a_results_distinct :
  assert property (&bank_snp_result_valid_i |->
      bank_snp_result_i[0].idx != bank_snp_result_i[BANKS-1].idx);
  c_results_together :
  cover property (&bank_snp_result_valid_i);

  // Response holds its offer and names a live unanswered snoop
  a_response_hold :
  assert property (snp_hif_rsp_valid_o && !hif_snp_rsp_ready_i |=> snp_hif_rsp_valid_o && $stable(
      snp_hif_rsp_o
  ));
  c_response_stall :
  cover property (snp_hif_rsp_valid_o && !hif_snp_rsp_ready_i);

  a_response_live :
  assert property (snp_hif_rsp_valid_o |-> entry_valid_q[rsp_idx] && !entry_answered_q[rsp_idx]);
  c_response :
  cover property (snp_hif_rsp_valid_o && hif_snp_rsp_ready_i ##1 snp_hif_rsp_valid_o);

  // Sent data names a live snoop whose data has not been sent
  a_data_sent_live :
  assert property (hif_snp_data_sent_valid_i |->
      entry_valid_q[hif_snp_data_sent_idx_i] && !entry_data_sent_q[hif_snp_data_sent_idx_i]);
  c_data_before_response :
  cover property (hif_snp_data_sent_valid_i && !entry_answered_q[hif_snp_data_sent_idx_i]);
  c_data_after_response :
  cover property (hif_snp_data_sent_valid_i && entry_answered_q[hif_snp_data_sent_idx_i] &&
      entry_data_wait_q[hif_snp_data_sent_idx_i]);

  // Latency reports follow responses one for one
  a_latency_per_response :
  assert property (snp_ctl_latency_valid_o == $past(snp_hif_rsp_valid_o && hif_snp_rsp_ready_i));
  c_latency :
  cover property (snp_ctl_latency_valid_o);

  // Every accepted snoop is answered exactly once and frees its entry exactly once
  for (genvar entry = 0; entry < SNP_ENTRIES; entry++) begin : g_entry
    a_accept_dead :
    assert property (accept_onehot[entry] |-> !live_q[entry] && !listed_q[entry]);
    c_accept_reused :
    cover property (entry_retire[entry] ##1 accept_onehot[entry]);

    a_response_once :
    assert property (rsp_fire_onehot[entry] |-> live_q[entry] && !responded_q[entry]);
    c_response_once :
    cover property (rsp_fire_onehot[entry] && entry_retire[entry]);

    a_retire_answered :
    assert property (entry_retire[entry] |->
        live_q[entry] && (responded_q[entry] || rsp_fire_onehot[entry]));
    c_retire_on_data :
    cover property (entry_retire[entry] && responded_q[entry] && !performed_onehot[entry]);

    // A deferred snoop's entry frees only after the bank has performed its action
    a_retire_performed :
    assert property (entry_retire[entry] |-> !listed_q[entry] || performed_onehot[entry]);
    c_retire_performed :
    cover property (entry_retire[entry] && listed_q[entry] && performed_onehot[entry] &&
        responded_q[entry]);
    c_performed_first :
    cover property (performed_onehot[entry] && !responded_q[entry]);

    // A linked entry's successor is a live deferred snoop not yet performed
    a_link_live :
    assert property (entry_valid_q[entry] && entry_linked_q[entry] && !entry_performed_q[entry]
        |-> entry_valid_q[entry_next_q[entry]] && listed_q[entry_next_q[entry]] &&
        (entry_next_q[entry] != snp_idx_t'(entry)));
    c_link_chain :
    cover property (entry_valid_q[entry] && entry_linked_q[entry] && !entry_performed_q[entry] &&
        entry_linked_q[entry_next_q[entry]] && !entry_performed_q[entry_next_q[entry]]);

    // A list is performed in arrival order
    a_perform_order :
    assert property (performed_onehot[entry] |->
        listed_q[entry] && !(|(predecessors[entry] & ~entry_performed_q)));
    c_perform_after_predecessor :
    cover property (performed_onehot[entry] && (|predecessors[entry]));
  end

  // Links name a deferred snoop and a tail that has no successor yet
  for (genvar bank = 0; bank < BANKS; bank++) begin : g_link
    a_link_deferred :
    assert property (trk_snp_link_valid_i[bank] |->
        entry_valid_q[trk_snp_link_i[bank].idx] && !entry_performed_q[trk_snp_link_i[bank].idx] &&
        (listed_q[trk_snp_link_i[bank].idx] || result_deferred_onehot[trk_snp_link_i[bank].idx]));
    c_link_first :
    cover property (trk_snp_link_valid_i[bank] && !trk_snp_link_i[bank].prev_valid);

    a_link_fold :
    assert property (trk_snp_link_valid_i[bank] && trk_snp_link_i[bank].fold |->
        !trk_snp_link_i[bank].prev_valid && !trk_snp_link_i[bank].action.data);
    c_link_fold :
    cover property (trk_snp_link_valid_i[bank] && trk_snp_link_i[bank].fold);

    a_link_complete :
    assert property (trk_snp_link_valid_i[bank] && trk_snp_link_i[bank].complete |->
        !trk_snp_link_i[bank].prev_valid && !trk_snp_link_i[bank].fold &&
        !trk_snp_link_i[bank].action.data);
    c_link_complete :
    cover property (trk_snp_link_valid_i[bank] && trk_snp_link_i[bank].complete);

    a_link_tail :
    assert property (trk_snp_link_valid_i[bank] && trk_snp_link_i[bank].prev_valid |->
        entry_valid_q[trk_snp_link_i[bank].prev] && listed_q[trk_snp_link_i[bank].prev] &&
        !entry_performed_q[trk_snp_link_i[bank].prev] &&
        !entry_linked_q[trk_snp_link_i[bank].prev] &&
        (trk_snp_link_i[bank].prev != trk_snp_link_i[bank].idx));
    c_link_behind :
    cover property (trk_snp_link_valid_i[bank] && trk_snp_link_i[bank].prev_valid);

    a_done_listed :
    assert property (trk_snp_done_valid_i[bank] |->
        entry_valid_q[trk_snp_done_idx_i[bank]] && listed_q[trk_snp_done_idx_i[bank]] &&
        !entry_performed_q[trk_snp_done_idx_i[bank]]);
    c_done_data :
    cover property (trk_snp_done_valid_i[bank] && entry_data_wait_q[trk_snp_done_idx_i[bank]]);

    c_fill_two_folded :
    cover property (trk_snp_fill_valid_i[bank] && ($countones(performed_onehot & entry_fold_q) > 1));
  end

  c_links_together :
  cover property (&trk_snp_link_valid_i);
  c_done_together :
  cover property (&trk_snp_done_valid_i);

  // Every accepted snoop returns exactly one credit: the ones not yet returned are live,
  // pending or on the wire
  a_credit_per_snoop :
  assert property ((accepted_q - credits_q) ==
      ($countones(entry_valid_q) + 32'(credit_pending_q) + 32'(snp_hif_req_credit_o)));
  c_credit_per_snoop :
  cover property ((accepted_q - credits_q) == 32'(SNP_ENTRIES));
  c_retire_two :
  cover property ($countones(entry_retire) > 1);

  a_credit_bound :
  assert property (32'(credit_pending_q) + 32'(snp_hif_req_credit_o) + $countones(
      entry_valid_q
  ) <= SNP_ENTRIES);
  c_credit_backlog :
  cover property (credit_pending_q != '0);

  a_credit_known :
  assert property (!$isunknown(snp_hif_req_credit_o));
  c_credit :
  cover property (snp_hif_req_credit_o ##1 snp_hif_req_credit_o);

  a_violation_known :
  assert property (!$isunknown(snp_ctl_vio_valid));
  c_violation_conflict :
  cover property (snp_ctl_vio_valid && snp_ctl_vio_kind == VIO_SNOOP_CONFLICT);
  c_violation_grant :
  cover property (snp_ctl_vio_valid && snp_ctl_vio_kind == VIO_GRANT_SNOOPED);
  c_violation_opcode :
  cover property (snp_ctl_vio_valid && snp_ctl_vio_kind == VIO_BAD_OPCODE);

endmodule

bind chx_snoop_engine chx_snoop_engine_chk u_chx_snoop_engine_chk (
    .clk_i                    (clk_i),
    .rst_ni                   (rst_ni),
    .hif_snp_req_valid_i      (hif_snp_req_valid_i),
    .hif_snp_req_opcode       (hif_snp_req_i.opcode),
    .snp_hif_req_ready_o      (snp_hif_req_ready_o),
    .snp_bank_valid_o         (snp_bank_valid_o),
    .snp_bank_op_o            (snp_bank_op_o),
    .bank_snp_ready_i         (bank_snp_ready_i),
    .bank_snp_result_valid_i  (bank_snp_result_valid_i),
    .bank_snp_result_i        (bank_snp_result_i),
    .snp_hif_rsp_valid_o      (snp_hif_rsp_valid_o),
    .snp_hif_rsp_o            (snp_hif_rsp_o),
    .hif_snp_rsp_ready_i      (hif_snp_rsp_ready_i),
    .hif_snp_data_sent_valid_i(hif_snp_data_sent_valid_i),
    .hif_snp_data_sent_idx_i  (hif_snp_data_sent_idx_i),
    .trk_snp_link_valid_i     (trk_snp_link_valid_i),
    .trk_snp_link_i           (trk_snp_link_i),
    .trk_snp_done_valid_i     (trk_snp_done_valid_i),
    .trk_snp_done_idx_i       (trk_snp_done_idx_i),
    .trk_snp_fill_valid_i     (trk_snp_fill_valid_i),
    .snp_ctl_latency_valid_o  (snp_ctl_latency_valid_o),
    .snp_ctl_vio_valid        (snp_ctl_vio_o.valid),
    .snp_ctl_vio_kind         (snp_ctl_vio_o.kind),
    .entry_valid_q            (entry_valid_q),
    .entry_answered_q         (entry_answered_q),
    .entry_data_wait_q        (entry_data_wait_q),
    .entry_data_sent_q        (entry_data_sent_q),
    .entry_deferred_q         (entry_deferred_q),
    .entry_performed_q        (entry_performed_q),
    .entry_linked_q           (entry_linked_q),
    .entry_fold_q             (entry_fold_q),
    .entry_next_q             (entry_next_q),
    .accept_onehot            (accept_onehot),
    .result_deferred_onehot   (result_deferred_onehot),
    .performed_onehot         (performed_onehot),
    .rsp_idx                  (rsp_idx),
    .entry_retire             (entry_retire),
    .credit_pending_q         (credit_pending_q),
    .snp_hif_req_credit_o     (snp_hif_req_credit_o)
);
