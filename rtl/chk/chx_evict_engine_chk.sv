// Eviction engine checker

module chx_evict_engine_chk
  import chx_pkg::*;
(
    input logic                            clk_i,
    input logic                            rst_ni,
    input logic          [      BANKS-1:0] evb_bank_token_valid_o,
    input vb_idx_t       [      BANKS-1:0] evb_bank_token_idx_o,
    input logic          [      BANKS-1:0] bank_evb_alloc_valid_i,
    input vb_alloc_t     [      BANKS-1:0] bank_evb_alloc_i,
    input logic          [      BANKS-1:0] bank_evb_data_valid_i,
    input vb_data_t      [      BANKS-1:0] bank_evb_data_i,
    input logic          [      BANKS-1:0] bank_evb_snoop_valid_i,
    input vb_snoop_t     [      BANKS-1:0] bank_evb_snoop_i,
    input logic                            trk_evb_pull_valid_i,
    input vb_idx_t                         trk_evb_pull_idx,
    input logic                            trk_evb_pull_drop,
    input logic                            evb_trk_done_valid_o,
    input logic                            evb_hif_data_valid_o,
    input evb_d2h_data_t                   evb_hif_data_o,
    input logic                            hif_evb_data_ready_i,
    input logic                            ctl_evb_snapshot_i,
    input logic                            evb_ctl_busy_o,
    input logic          [ VB_ENTRIES-1:0] evict_snap_q,
    input logic          [ VB_ENTRIES-1:0] entry_valid_q,
    input logic          [ VB_ENTRIES-1:0] entry_live,
    input logic          [ VB_ENTRIES-1:0] entry_data_here_q,
    input logic          [ VB_ENTRIES-1:0] entry_send_q,
    input logic          [ VB_ENTRIES-1:0] entry_done_q,
    input logic          [ VB_ENTRIES-1:0] entry_reported_q,
    input logic          [ VB_ENTRIES-1:0] entry_dirty_q,
    input logic          [ VB_ENTRIES-1:0] entry_stale_q,
    input logic          [SNP_ENTRIES-1:0] snoop_pending_q,
    input logic          [SNP_ENTRIES-1:0] snoop_record,
    input logic          [ VB_ENTRIES-1:0] entry_retire,
    input logic          [ VB_ENTRIES-1:0] alloc_onehot,
    input logic          [ VB_ENTRIES-1:0] snoop_onehot,
    input logic                            wb_sent_valid,
    input vb_idx_t                         wb_sent_idx
);

  logic [VB_ENTRIES-1:0] answered_q;
  logic [VB_ENTRIES-1:0] marked_q;
  logic [VB_ENTRIES-1:0] marked_d;
  logic [VB_ENTRIES-1:0] pull_onehot;

  default clocking @(posedge clk_i);
  endclocking

  default disable iff (!rst_ni); a_controls_known :
  assert property (!$isunknown(
      {
        bank_evb_alloc_valid_i,
        bank_evb_data_valid_i,
        bank_evb_snoop_valid_i,
        trk_evb_pull_valid_i,
        hif_evb_data_ready_i,
        evb_hif_data_valid_o,
        evb_trk_done_valid_o,
        evb_bank_token_valid_o
      }
  ));
  c_controls_known :
  cover property (evb_hif_data_valid_o && hif_evb_data_ready_i);

  for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank
    // Tokens are free entries of the bank's own half, with no allocation held
    a_token_free :
    assert property (evb_bank_token_valid_o[bank] |->
        !entry_live[evb_bank_token_idx_o[bank]] &&
        evb_bank_token_idx_o[bank][VB_IDX_W-1] == 1'(bank));
    c_token_none :
    cover property (!evb_bank_token_valid_o[bank]);

    // A bank allocates the entry it was offered
    a_alloc_offered :
    assert property (bank_evb_alloc_valid_i[bank] |->
        evb_bank_token_valid_o[bank] && bank_evb_alloc_i[bank].idx == evb_bank_token_idx_o[bank]);
    c_alloc_dirty :
    cover property (bank_evb_alloc_valid_i[bank] && bank_evb_alloc_i[bank].dirty);
    c_alloc_clean :
    cover property (bank_evb_alloc_valid_i[bank] && !bank_evb_alloc_i[bank].dirty);

    // Data fills a live entry of the bank once
    a_data_live :
    assert property (bank_evb_data_valid_i[bank] |->
        entry_live[bank_evb_data_i[bank].idx] && !entry_data_here_q[bank_evb_data_i[bank].idx] &&
        bank_evb_data_i[bank].idx[VB_IDX_W-1] == 1'(bank));
    c_data :
    cover property (bank_evb_data_valid_i[bank]);

    // Snoops name a live entry of the bank
    a_snoop_live :
    assert property (bank_evb_snoop_valid_i[bank] |->
        entry_live[bank_evb_snoop_i[bank].idx] &&
        bank_evb_snoop_i[bank].idx[VB_IDX_W-1] == 1'(bank));
    c_snoop_before_data :
    cover property (bank_evb_snoop_valid_i[bank] && !entry_data_here_q[bank_evb_snoop_i[bank].idx]);
    c_snoop_stale :
    cover property (bank_evb_snoop_valid_i[bank] && entry_stale_q[bank_evb_snoop_i[bank].idx]);
    c_snoop_dirty :
    cover property (bank_evb_snoop_valid_i[bank] && entry_dirty_q[bank_evb_snoop_i[bank].idx] &&
        !entry_stale_q[bank_evb_snoop_i[bank].idx]);

    a_snoop_opcode :
    assert property (bank_evb_snoop_valid_i[bank] |-> bank_evb_snoop_i[bank].opcode != 2'd3);
    c_snoop_cur :
    cover property (bank_evb_snoop_valid_i[bank] && bank_evb_snoop_i[bank].opcode == SNP_CUR);
  end

  a_snoops_distinct :
  assert property (&bank_evb_snoop_valid_i |->
      bank_evb_snoop_i[0].snoop_idx != bank_evb_snoop_i[BANKS-1].snoop_idx);
  c_snoops_together :
  cover property (&bank_evb_snoop_valid_i);

  // One eviction answer per entry
  a_pull_live :
  assert property (trk_evb_pull_valid_i |->
      entry_live[trk_evb_pull_idx] && !entry_send_q[trk_evb_pull_idx] &&
      !entry_done_q[trk_evb_pull_idx] && !entry_reported_q[trk_evb_pull_idx]);
  c_pull_before_data :
  cover property (trk_evb_pull_valid_i && !entry_data_here_q[trk_evb_pull_idx]);
  c_pull_drop :
  cover property (trk_evb_pull_valid_i && trk_evb_pull_drop);

  // Track answered victims and the snoops that invalidated or took them
  assign pull_onehot = trk_evb_pull_valid_i ? (VB_ENTRIES'(1) << trk_evb_pull_idx) : '0;

  always_comb begin
    marked_d = marked_q;
    for (int unsigned bank = 0; bank < BANKS; bank++) begin
      if (bank_evb_snoop_valid_i[bank] && ((bank_evb_snoop_i[bank].opcode == SNP_INV) ||
          ((bank_evb_snoop_i[bank].opcode == SNP_DATA) &&
           entry_dirty_q[bank_evb_snoop_i[bank].idx]))) begin
        marked_d[bank_evb_snoop_i[bank].idx] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      answered_q <= '0;
      marked_q   <= '0;
    end else begin
      answered_q <= (answered_q | pull_onehot) & ~entry_retire;
      marked_q   <= marked_d & ~entry_retire;
    end
  end

  // No snoop reaches a victim once its answer has, so the write-back carries exactly the marks
  // of the snoops resolved before the answer was applied
  for (genvar bank = 0; bank < BANKS; bank++) begin : g_answered
    a_snoop_before_answer :
    assert property (bank_evb_snoop_valid_i[bank] |->
        !answered_q[bank_evb_snoop_i[bank].idx] && !pull_onehot[bank_evb_snoop_i[bank].idx]);
    c_snoop_before_answer :
    cover property (bank_evb_snoop_valid_i[bank] ##1
        trk_evb_pull_valid_i && (trk_evb_pull_idx == $past(bank_evb_snoop_i[bank].idx)));
  end

  a_write_back_bogus :
  assert property (wb_sent_valid |-> evb_hif_data_o.msg.bogus == marked_q[wb_sent_idx]);
  c_write_back_bogus :
  cover property (wb_sent_valid && marked_q[wb_sent_idx] && entry_dirty_q[wb_sent_idx]);

  // A snoop engine entry waits for at most one victim read
  a_snoop_record_once :
  assert property ((snoop_record & snoop_pending_q) == '0);
  c_snoop_waiting :
  cover property (snoop_pending_q != '0);

  // A held allocation names a free entry, whose flags were cleared when it retired
  a_alloc_free_entry :
  assert property ((alloc_onehot & (entry_valid_q | entry_retire)) == '0);
  a_alloc_flags_clear :
  assert property ((alloc_onehot & (entry_stale_q | entry_data_here_q | entry_send_q | entry_done_q |
      entry_reported_q)) == '0);
  c_alloc_snooped :
  cover property ((alloc_onehot & snoop_onehot) != '0);
  c_retire :
  cover property (entry_retire != '0);

  // Output holds its offer
  a_output_hold :
  assert property (evb_hif_data_valid_o && !hif_evb_data_ready_i |=>
      evb_hif_data_valid_o && $stable(
      evb_hif_data_o
  ));
  c_output_stall :
  cover property (evb_hif_data_valid_o && !hif_evb_data_ready_i);

  a_output_snoop_clean :
  assert property (evb_hif_data_valid_o && evb_hif_data_o.snoop_valid |->
      evb_hif_data_o.msg.is_snoop && !evb_hif_data_o.msg.bogus && (&evb_hif_data_o.msg.mask));
  c_output_snoop :
  cover property (evb_hif_data_valid_o && evb_hif_data_o.snoop_valid);
  c_output_bogus :
  cover property (evb_hif_data_valid_o && !evb_hif_data_o.snoop_valid && evb_hif_data_o.msg.bogus);

  a_output_kind :
  assert property (evb_hif_data_valid_o |-> evb_hif_data_o.snoop_valid ==
      evb_hif_data_o.msg.is_snoop);
  c_output_write_back :
  cover property (evb_hif_data_valid_o && !evb_hif_data_o.snoop_valid && hif_evb_data_ready_i);

  // Busy covers the entries live at the drain snapshot, each until it frees
  a_busy :
  assert property (evb_ctl_busy_o == (evict_snap_q != '0));
  c_busy_full :
  cover property (&entry_valid_q);

  a_member_live :
  assert property ((evict_snap_q & ~entry_live) == '0);
  c_member_retires :
  cover property ((evict_snap_q & entry_retire) != '0);

  a_member_ends_by_retire :
  assert property (1'b1 |=> ($past(evict_snap_q & ~entry_retire) & ~evict_snap_q) == '0);
  c_alloc_outside_snapshot :
  cover property (!ctl_evb_snapshot_i && (evict_snap_q != '0) && (alloc_onehot != '0));

  a_member_joins_at_snapshot :
  assert property (!ctl_evb_snapshot_i |=> (evict_snap_q & ~$past(evict_snap_q)) == '0);
  c_snapshot_at_retire :
  cover property (ctl_evb_snapshot_i && ((entry_live & entry_retire) != '0));

  a_done_live :
  assert property (evb_trk_done_valid_o |-> (entry_done_q & entry_valid_q) != '0);
  c_done :
  cover property (evb_trk_done_valid_o);

endmodule

bind chx_evict_engine chx_evict_engine_chk u_chx_evict_engine_chk (
    .clk_i                 (clk_i),
    .rst_ni                (rst_ni),
    .evb_bank_token_valid_o(evb_bank_token_valid_o),
    .evb_bank_token_idx_o  (evb_bank_token_idx_o),
    .bank_evb_alloc_valid_i(bank_evb_alloc_valid_i),
    .bank_evb_alloc_i      (bank_evb_alloc_i),
    .bank_evb_data_valid_i (bank_evb_data_valid_i),
    .bank_evb_data_i       (bank_evb_data_i),
    .bank_evb_snoop_valid_i(bank_evb_snoop_valid_i),
    .bank_evb_snoop_i      (bank_evb_snoop_i),
    .trk_evb_pull_valid_i  (trk_evb_pull_valid_i),
    .trk_evb_pull_idx      (trk_evb_pull_i.idx),
    .trk_evb_pull_drop     (trk_evb_pull_i.drop),
    .evb_trk_done_valid_o  (evb_trk_done_valid_o),
    .evb_hif_data_valid_o  (evb_hif_data_valid_o),
    .evb_hif_data_o        (evb_hif_data_o),
    .hif_evb_data_ready_i  (hif_evb_data_ready_i),
    .ctl_evb_snapshot_i    (ctl_evb_snapshot_i),
    .evb_ctl_busy_o        (evb_ctl_busy_o),
    .evict_snap_q          (evict_snap_q),
    .entry_valid_q         (entry_valid_q),
    .entry_live            (entry_live),
    .entry_data_here_q     (entry_data_here_q),
    .entry_send_q          (entry_send_q),
    .entry_done_q          (entry_done_q),
    .entry_reported_q      (entry_reported_q),
    .entry_dirty_q         (entry_dirty_q),
    .entry_stale_q         (entry_stale_q),
    .snoop_pending_q       (snoop_pending_q),
    .snoop_record          (snoop_record),
    .entry_retire          (entry_retire),
    .alloc_onehot          (alloc_held_q),
    .snoop_onehot          (snoop_onehot),
    .wb_sent_valid         (wb_sent_valid),
    .wb_sent_idx           (wb_sent_idx)
);
