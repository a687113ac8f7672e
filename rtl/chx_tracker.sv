// Transaction tracker

module chx_tracker
  import chx_pkg::*;
#(
    parameter int unsigned ENTRIES = TRK_ENTRIES,
    parameter int unsigned EVICT_RESERVE = TRK_EVICT_RESERVE,
    parameter int unsigned SNOOPS = SNP_ENTRIES
) (
    input  logic                     clk_i,
    input  logic                     rst_ni,
    output logic         [BANKS-1:0] trk_bank_token_valid_o,
    output trk_idx_t     [BANKS-1:0] trk_bank_token_idx_o,
    input  logic         [BANKS-1:0] bank_trk_token_take_i,
    output logic         [BANKS-1:0] trk_bank_evict_token_valid_o,
    output trk_idx_t     [BANKS-1:0] trk_bank_evict_token_idx_o,
    input  logic         [BANKS-1:0] bank_trk_evict_token_take_i,
    input  logic         [BANKS-1:0] bank_trk_lookup_valid_i,
    input  line_addr_t   [BANKS-1:0] bank_trk_lookup_line_i,
    output trk_match_t   [BANKS-1:0] trk_bank_match_o,
    input  rsv_trk_t     [BANKS-1:0] bank_trk_result_i,
    output logic         [BANKS-1:0] trk_bank_op_valid_o,
    output trk_op_t      [BANKS-1:0] trk_bank_op_o,
    input  logic         [BANKS-1:0] bank_trk_op_ready_i,
    input  logic                     hif_trk_rsp_valid_i,
    input  h2d_rsp_t                 hif_trk_rsp_i,
    input  logic                     hif_trk_data_valid_i,
    input  trk_idx_t                 hif_trk_data_cqid_i,
    input  fill_idx_t                hif_trk_data_slot_i,
    output logic                     trk_hif_fill_read_valid_o,
    output fill_idx_t                trk_hif_fill_read_slot_o,
    input  line_data_t               hif_trk_fill_data_i,
    output logic                     trk_hif_fill_free_valid_o,
    output fill_idx_t                trk_hif_fill_free_slot_o,
    output logic                     trk_hif_req_valid_o,
    output d2h_req_t                 trk_hif_req_o,
    input  logic                     hif_trk_req_ready_i,
    output logic                     trk_evb_pull_valid_o,
    output vb_pull_t                 trk_evb_pull_o,
    input  logic                     evb_trk_done_valid_i,
    input  trk_idx_t                 evb_trk_done_idx_i,
    output logic                     trk_axi_pull_valid_o,
    output wr_pull_t                 trk_axi_pull_o,
    input  logic                     axi_trk_pull_ready_i,
    input  logic                     axi_trk_pull_done_valid_i,
    input  trk_idx_t                 axi_trk_pull_done_idx_i,
    output snoop_grant_t             trk_snp_grant_o,
    output logic         [BANKS-1:0] trk_snp_link_valid_o,
    output snp_link_t    [BANKS-1:0] trk_snp_link_o,
    output snp_idx_t     [BANKS-1:0] trk_snp_next_idx_o,
    input  snp_head_t    [BANKS-1:0] snp_trk_next_i,
    output logic         [BANKS-1:0] trk_snp_done_valid_o,
    output snp_idx_t     [BANKS-1:0] trk_snp_done_idx_o,
    output logic         [BANKS-1:0] trk_snp_fill_valid_o,
    output trk_idx_t     [BANKS-1:0] trk_snp_fill_idx_o,
    input  logic                     ctl_trk_drain_active_i,
    input  line_range_t  [      1:0] ctl_trk_drain_range_i,
    input  logic                     ctl_trk_snapshot_i,
    output logic                     trk_ctl_range_busy_o,
    output logic                     trk_ctl_evict_busy_o,
    output violation_t               trk_ctl_vio_o,
    output stat_events_t             trk_ctl_stat_o
);

  localparam int unsigned WakePeriodWidth = 6;
  localparam int unsigned VioSources = 2;
  localparam int unsigned EvictCountWidth = $clog2(TRK_EVICT_LIVE + 1);

  // Entry state, one element an entry
  logic            [    ENTRIES-1:0] entry_valid;
  trk_kind_e       [    ENTRIES-1:0] entry_kind;
  line_addr_t      [    ENTRIES-1:0] entry_line;
  logic            [    ENTRIES-1:0] entry_granted;
  go_state_e       [    ENTRIES-1:0] entry_grant_state;
  logic            [    ENTRIES-1:0] entry_data_here;
  logic            [    ENTRIES-1:0] entry_allocated;
  way_idx_t        [    ENTRIES-1:0] entry_way;
  logic            [    ENTRIES-1:0] entry_vb_valid;
  vb_idx_t         [    ENTRIES-1:0] entry_vb_idx;
  logic            [    ENTRIES-1:0] entry_writes_waiting;
  logic            [    ENTRIES-1:0] entry_writes_single;
  logic            [    ENTRIES-1:0] entry_completion_done;
  logic            [    ENTRIES-1:0] entry_snoop_queued;
  logic            [    ENTRIES-1:0] entry_hold;
  logic            [    ENTRIES-1:0] cam_hold                 [BANKS];
  region_mode_e    [    ENTRIES-1:0] entry_mode;
  d2h_req_opcode_e [    ENTRIES-1:0] entry_opcode;
  logic            [    ENTRIES-1:0] entry_request_pending;
  logic            [    ENTRIES-1:0] entry_response_wait;
  logic            [    ENTRIES-1:0] entry_data_wait;
  logic            [    ENTRIES-1:0] entry_write_pull_pending;
  logic            [    ENTRIES-1:0] entry_write_pull_error;
  logic            [    ENTRIES-1:0] entry_op_ready;
  logic            [    ENTRIES-1:0] entry_op_ready_now;
  trk_op_kind_e    [    ENTRIES-1:0] entry_op_kind;
  logic            [    ENTRIES-1:0] entry_op_from_list;
  logic            [    ENTRIES-1:0] entry_op_fill_read;
  logic            [    ENTRIES-1:0] entry_data_held;
  fill_idx_t       [    ENTRIES-1:0] entry_fill_slot;
  go_state_e       [    ENTRIES-1:0] entry_fill_state;
  op_ref_t         [    ENTRIES-1:0] entry_primary;
  op_ref_t         [    ENTRIES-1:0] entry_head;
  op_ref_t         [    ENTRIES-1:0] entry_tail;
  logic            [    ENTRIES-1:0] entry_list_empty;
  logic            [    ENTRIES-1:0] entry_snoop_data;
  snp_idx_t        [    ENTRIES-1:0] entry_snoop_idx;
  snp_opcode_e     [    ENTRIES-1:0] entry_snoop_opcode;
  uqid_t           [    ENTRIES-1:0] entry_snoop_uqid;
  go_state_e       [    ENTRIES-1:0] entry_snoop_state;
  logic            [    ENTRIES-1:0] entry_snoop_listed;
  logic            [    ENTRIES-1:0] entry_snoop_more;
  snp_idx_t        [    ENTRIES-1:0] entry_snoop_tail;
  list_pos_t       [    ENTRIES-1:0] entry_snoop_position;
  logic            [    ENTRIES-1:0] entry_snoop_fold;
  logic            [    ENTRIES-1:0] entry_fill_performed;
  logic            [    ENTRIES-1:0] entry_free;
  logic            [    ENTRIES-1:0] entry_free_at_done;
  logic            [    ENTRIES-1:0] entry_free_on_done;

  // Head loads of the deferred snoop lists, one a bank
  logic            [          BANKS-1:0] snoop_reload_valid;
  trk_idx_t        [          BANKS-1:0] snoop_reload_entry;

  // Token bookkeeping
  logic            [    ENTRIES-1:0] entry_settle;
  logic            [    ENTRIES-1:0] entry_release;
  logic            [          BANKS-1:0] done_alone;

  // Issue, one a bank
  logic            [          BANKS-1:0] issue_fill_want;
  logic            [          BANKS-1:0] issue_fill_grant;
  logic            [          BANKS-1:0] issue_fill_read_valid;
  fill_idx_t       [          BANKS-1:0] issue_fill_read_slot;
  logic            [          BANKS-1:0] issue_fill_free_valid;
  fill_idx_t       [          BANKS-1:0] issue_fill_free_slot;
  logic            [          BANKS-1:0] issue_fill_sent;
  logic            [          BANKS-1:0] issue_apply_valid;
  trk_idx_t        [          BANKS-1:0] issue_apply_idx;
  trk_op_kind_e    [          BANKS-1:0] issue_apply_kind;
  logic            [          BANKS-1:0] issue_apply_from_list;
  op_ref_t         [          BANKS-1:0] issue_apply_next;
  logic            [    ENTRIES-1:0] bank_ready               [BANKS];
  logic            [    ENTRIES-1:0] bank_ready_now           [BANKS];
  logic            [          BANKS-1:0] direct_valid;
  trk_idx_t        [          BANKS-1:0] direct_idx;
  logic                                  fill_priority_q;

  // Host side
  trk_idx_t                              rsp_idx;
  logic                                  host_grant;
  go_state_e                             host_grant_state;
  logic                                  host_grant_error;
  logic                                  host_evict_pull;
  logic                                  host_evict_complete;
  logic                                  host_write_pull;
  logic                                  host_write_pull_error;
  logic                                  data_apply;
  logic                                  data_drop;
  logic                                  request_sent;
  trk_idx_t                              request_sent_idx;
  logic                                  write_pull_sent;
  trk_idx_t                              write_pull_sent_idx;
  violation_t                            rsp_vio;
  violation_t                            data_vio;
  stat_events_t                          host_stat;

  // Fill slots waiting to be released
  logic            [   FILL_ENTRIES-1:0] fill_free_pending_q;
  logic            [   FILL_ENTRIES-1:0] fill_free_pending_d;
  // Only the index of the arbiter result is used
  /* verilator lint_off UNUSEDSIGNAL */
  logic            [   FILL_ENTRIES-1:0] fill_free_grant;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                  fill_free_pick_valid;
  fill_idx_t                             fill_free_pick;
  logic                                  fill_free_valid_q;
  fill_idx_t                             fill_free_slot_q;

  // Wake-up of waiting entries
  logic            [WakePeriodWidth-1:0] wake_timer_q;
  logic                                  wake_q;
  logic                                  wake_late_q;
  logic                                  wake_d;

  // Live evictions of each bank
  logic            [BANKS-1:0][EvictCountWidth-1:0] evict_live_q;
  logic            [          BANKS-1:0] evict_offer_valid;

  // Violations
  violation_t      [     VioSources-1:0] vio_sources;

  // Entries
  for (genvar entry = 0; entry < ENTRIES; entry++) begin : g_entry
    logic [BANKS-1:0] request_hit;
    logic [BANKS-1:0] wait_hit;
    logic [BANKS-1:0] evict_hit;
    logic [BANKS-1:0] join_hit;
    logic [BANKS-1:0] done_hit;
    logic [BANKS-1:0] snoop_hit;
    logic [BANKS-1:0] lost_hit;
    logic [BANKS-1:0] release_hit;
    logic [BANKS-1:0] apply_hit;
    logic [BANKS-1:0] reload_hit;
    snp_head_t reload_head;
    // Each event takes only its own fields of the result that names this entry
    /* verilator lint_off UNUSEDSIGNAL */
    rsv_trk_t request_result;
    rsv_trk_t wait_result;
    rsv_trk_t evict_result;
    rsv_trk_t join_result;
    rsv_trk_t snoop_result;
    /* verilator lint_on UNUSEDSIGNAL */
    trk_op_kind_e apply_kind;
    logic apply_from_list;
    op_ref_t apply_next;
    logic response_here;
    logic clean_grant_now;
    logic resource_wait_q;
    logic turn_held;

    // Route the resolve results and issue events that name this entry
    always_comb begin
      request_result = bank_trk_result_i[0];
      wait_result = bank_trk_result_i[0];
      evict_result = bank_trk_result_i[0];
      join_result = bank_trk_result_i[0];
      snoop_result = bank_trk_result_i[0];
      apply_kind = issue_apply_kind[0];
      apply_from_list = issue_apply_from_list[0];
      apply_next = issue_apply_next[0];
      reload_head = snp_trk_next_i[0];
      for (int unsigned bank = 0; bank < BANKS; bank++) begin
        request_hit[bank] = bank_trk_result_i[bank].request_valid &&
            (bank_trk_result_i[bank].request_idx == trk_idx_t'(entry));
        wait_hit[bank] = bank_trk_result_i[bank].wait_valid &&
            (bank_trk_result_i[bank].wait_idx == trk_idx_t'(entry));
        evict_hit[bank] = bank_trk_result_i[bank].evict_valid &&
            (bank_trk_result_i[bank].evict_idx == trk_idx_t'(entry));
        join_hit[bank] = bank_trk_result_i[bank].join_valid &&
            (bank_trk_result_i[bank].join_idx == trk_idx_t'(entry));
        done_hit[bank] = bank_trk_result_i[bank].done_valid &&
            (bank_trk_result_i[bank].done_idx == trk_idx_t'(entry));
        snoop_hit[bank] = bank_trk_result_i[bank].snoop_valid &&
            (bank_trk_result_i[bank].snoop_trk_idx == trk_idx_t'(entry));
        lost_hit[bank] = bank_trk_result_i[bank].upgrade_lost_valid &&
            (bank_trk_result_i[bank].upgrade_lost_idx == trk_idx_t'(entry));
        release_hit[bank] = bank_trk_result_i[bank].release_valid &&
            (bank_trk_result_i[bank].release_idx == trk_idx_t'(entry));
        apply_hit[bank] = issue_apply_valid[bank] && (issue_apply_idx[bank] == trk_idx_t'(entry));
        reload_hit[bank] = snoop_reload_valid[bank] &&
            (snoop_reload_entry[bank] == trk_idx_t'(entry));
        if (request_hit[bank]) request_result = bank_trk_result_i[bank];
        if (wait_hit[bank]) wait_result = bank_trk_result_i[bank];
        if (evict_hit[bank]) evict_result = bank_trk_result_i[bank];
        if (join_hit[bank]) join_result = bank_trk_result_i[bank];
        if (snoop_hit[bank]) snoop_result = bank_trk_result_i[bank];
        if (apply_hit[bank]) begin
          apply_kind = issue_apply_kind[bank];
          apply_from_list = issue_apply_from_list[bank];
          apply_next = issue_apply_next[bank];
        end
        if (reload_hit[bank]) reload_head = snp_trk_next_i[bank];
      end
    end

    // Decode a clean grant of a read to this entry from its own state, ahead of the shared
    // decode. An upgrade is left out because a snoop in the same cycle may take it.
    assign response_here = hif_trk_rsp_valid_i && (hif_trk_rsp_i.cqid == trk_idx_t'(entry)) &&
        entry_response_wait[entry] && (hif_trk_rsp_i.opcode == H2D_GO);
    always_comb begin
      unique case (entry_kind[entry])
        TRK_READ:
        clean_grant_now = (hif_trk_rsp_i.state == GO_I) || (hif_trk_rsp_i.state == GO_S) ||
            (hif_trk_rsp_i.state == GO_E);
        TRK_OWN: clean_grant_now = (hif_trk_rsp_i.state == GO_E) || (hif_trk_rsp_i.state == GO_M);
        default: clean_grant_now = 1'b0;
      endcase
      clean_grant_now = clean_grant_now && response_here;
    end

    // Retry an entry that waits for a resource only while it holds its bank's turn
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        resource_wait_q <= 1'b0;
      end else if (|wait_hit) begin
        resource_wait_q <= wait_result.wait_resource;
      end
    end

    assign turn_held = (bank_trk_result_i[0].turn_valid &&
                        (bank_trk_result_i[0].turn_idx == trk_idx_t'(entry))) ||
        (bank_trk_result_i[1].turn_valid && (bank_trk_result_i[1].turn_idx == trk_idx_t'(entry)));

    assign entry_settle[entry]  = (|request_hit) || (|wait_hit) || (|evict_hit);
    assign entry_release[entry] = |release_hit;

    chx_tracker_entry #(
        .SNOOPS(SNOOPS)
    ) u_entry (
        .clk_i(clk_i),
        .rst_ni(rst_ni),
        .request_i(|request_hit),
        .request_opcode_i(request_result.request_opcode),
        .request_line_i(request_result.request_line),
        .request_op_i(request_result.request_op),
        .request_mode_i(request_result.request_mode),
        .request_allocated_i(request_result.request_allocated),
        .request_way_i(request_result.request_way),
        .wait_i(|wait_hit),
        .wait_op_i(wait_result.wait_op),
        .wait_line_i(wait_result.wait_line),
        .wait_mode_i(wait_result.wait_mode),
        .evict_i(|evict_hit),
        .evict_opcode_i(evict_result.evict_opcode),
        .evict_line_i(evict_result.evict_line),
        .evict_vb_valid_i(evict_result.evict_vb_valid),
        .evict_vb_idx_i(evict_result.evict_vb_idx),
        .join_i(|join_hit),
        .join_op_i(join_result.join_op),
        .join_mode_i(join_result.join_mode),
        .done_i(|done_hit),
        .snoop_i(|snoop_hit),
        .snoop_idx_i(snoop_result.snoop_idx),
        .snoop_opcode_i(snoop_result.snoop_opcode),
        .snoop_uqid_i(snoop_result.snoop_uqid),
        .snoop_data_i(snoop_result.snoop_data),
        .snoop_state_i(snoop_result.snoop_state),
        .upgrade_lost_i(|lost_hit),
        .grant_i(host_grant && (rsp_idx == trk_idx_t'(entry))),
        .grant_state_i(host_grant_state),
        .grant_error_i(host_grant_error),
        .evict_pull_i(host_evict_pull && (rsp_idx == trk_idx_t'(entry))),
        .evict_complete_i(host_evict_complete && (rsp_idx == trk_idx_t'(entry))),
        .write_pull_i(host_write_pull && (rsp_idx == trk_idx_t'(entry))),
        .write_pull_error_i(host_write_pull_error),
        .data_i(data_apply && (hif_trk_data_cqid_i == trk_idx_t'(entry))),
        .data_slot_i(hif_trk_data_slot_i),
        .evict_done_i(evb_trk_done_valid_i && (evb_trk_done_idx_i == trk_idx_t'(entry))),
        .write_done_i(axi_trk_pull_done_valid_i && (axi_trk_pull_done_idx_i == trk_idx_t'(entry))),
        .snoop_reload_i(|reload_hit),
        .snoop_reload_head_i(reload_head),
        .clean_grant_now_i(clean_grant_now),
        .data_now_i(hif_trk_data_valid_i && (hif_trk_data_cqid_i == trk_idx_t'(entry))),
        .data_now_slot_i(hif_trk_data_slot_i),
        .request_sent_i(request_sent && (request_sent_idx == trk_idx_t'(entry))),
        .write_pull_sent_i(write_pull_sent && (write_pull_sent_idx == trk_idx_t'(entry))),
        .pick_i(|apply_hit),
        .pick_kind_i(apply_kind),
        .pick_from_list_i(apply_from_list),
        .pick_next_i(apply_next),
        .wake_i((wake_q || wake_late_q) && (!resource_wait_q || turn_held)),
        .hold_i(entry_hold[entry]),
        .valid_o(entry_valid[entry]),
        .kind_o(entry_kind[entry]),
        .line_o(entry_line[entry]),
        .granted_o(entry_granted[entry]),
        .grant_state_o(entry_grant_state[entry]),
        .data_here_o(entry_data_here[entry]),
        .allocated_o(entry_allocated[entry]),
        .way_o(entry_way[entry]),
        .vb_valid_o(entry_vb_valid[entry]),
        .vb_idx_o(entry_vb_idx[entry]),
        .writes_waiting_o(entry_writes_waiting[entry]),
        .writes_single_o(entry_writes_single[entry]),
        .completion_done_o(entry_completion_done[entry]),
        .snoop_queued_o(entry_snoop_queued[entry]),
        .mode_o(entry_mode[entry]),
        .opcode_o(entry_opcode[entry]),
        .request_pending_o(entry_request_pending[entry]),
        .response_wait_o(entry_response_wait[entry]),
        .data_wait_o(entry_data_wait[entry]),
        .write_pull_pending_o(entry_write_pull_pending[entry]),
        .write_pull_error_o(entry_write_pull_error[entry]),
        .op_ready_o(entry_op_ready[entry]),
        .op_kind_o(entry_op_kind[entry]),
        .op_from_list_o(entry_op_from_list[entry]),
        .op_fill_read_o(entry_op_fill_read[entry]),
        .op_ready_now_o(entry_op_ready_now[entry]),
        .data_held_o(entry_data_held[entry]),
        .fill_slot_o(entry_fill_slot[entry]),
        .fill_state_o(entry_fill_state[entry]),
        .primary_o(entry_primary[entry]),
        .head_o(entry_head[entry]),
        .tail_o(entry_tail[entry]),
        .list_empty_o(entry_list_empty[entry]),
        .snoop_head_data_o(entry_snoop_data[entry]),
        .snoop_head_idx_o(entry_snoop_idx[entry]),
        .snoop_head_opcode_o(entry_snoop_opcode[entry]),
        .snoop_head_uqid_o(entry_snoop_uqid[entry]),
        .snoop_head_state_o(entry_snoop_state[entry]),
        .snoop_listed_o(entry_snoop_listed[entry]),
        .snoop_more_o(entry_snoop_more[entry]),
        .snoop_tail_o(entry_snoop_tail[entry]),
        .snoop_position_o(entry_snoop_position[entry]),
        .snoop_fold_o(entry_snoop_fold[entry]),
        .fill_performed_o(entry_fill_performed[entry]),
        .free_o(entry_free[entry]),
        .free_at_done_o(entry_free_at_done[entry]),
        .free_on_done_o(entry_free_on_done[entry])
    );
  end

  // Find the dones whose entry no other result of either bank names
  always_comb begin
    for (int unsigned bank = 0; bank < BANKS; bank++) begin
      done_alone[bank] = 1'b1;
      for (int unsigned other = 0; other < BANKS; other++) begin
        // Only the entry indexes of the result are compared
        /* verilator lint_off UNUSEDSIGNAL */
        automatic rsv_trk_t result = bank_trk_result_i[other];
        /* verilator lint_on UNUSEDSIGNAL */
        automatic trk_idx_t done = bank_trk_result_i[bank].done_idx;
        if ((result.request_valid && (result.request_idx == done)) ||
            (result.wait_valid && (result.wait_idx == done)) ||
            (result.evict_valid && (result.evict_idx == done)) ||
            (result.join_valid && (result.join_idx == done)) ||
            (result.snoop_valid && (result.snoop_trk_idx == done)) ||
            (result.upgrade_lost_valid && (result.upgrade_lost_idx == done))) begin
          done_alone[bank] = 1'b0;
        end
      end
    end
  end

  // Entry offers
  chx_tracker_tokens #(
      .ENTRIES      (ENTRIES),
      .EVICT_RESERVE(EVICT_RESERVE)
  ) u_tokens (
      .clk_i                       (clk_i),
      .rst_ni                      (rst_ni),
      .entry_valid_i               (entry_valid),
      .entry_settle_i              (entry_settle),
      .entry_release_i             (entry_release),
      .entry_free_i                (entry_free_at_done),
      .entry_free_on_done_i        (entry_free_on_done),
      .done_valid_i                ({bank_trk_result_i[1].done_valid, bank_trk_result_i[0].done_valid}),
      .done_alone_i                (done_alone),
      .done_idx_i                  ({bank_trk_result_i[1].done_idx, bank_trk_result_i[0].done_idx}),
      .trk_bank_token_valid_o      (trk_bank_token_valid_o),
      .trk_bank_token_idx_o        (trk_bank_token_idx_o),
      .bank_trk_token_take_i       (bank_trk_token_take_i),
      .trk_bank_evict_token_valid_o(evict_offer_valid),
      .trk_bank_evict_token_idx_o  (trk_bank_evict_token_idx_o),
      .bank_trk_evict_token_take_i (bank_trk_evict_token_take_i)
  );

  // Count each bank's live evictions and withhold its eviction offer at one below the limit,
  // since the bank can have taken one that no applied result shows yet
  for (genvar bank = 0; bank < BANKS; bank++) begin : g_evict_live
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        evict_live_q[bank] <= '0;
      end else begin
        evict_live_q[bank] <= evict_live_q[bank] +
            EvictCountWidth'(bank_trk_result_i[bank].evict_valid) -
            EvictCountWidth'(host_evict_complete && (line_bank(entry_line[rsp_idx]) == 1'(bank))) -
            EvictCountWidth'(evb_trk_done_valid_i &&
                             (line_bank(entry_line[evb_trk_done_idx_i]) == 1'(bank)));
      end
    end

    assign trk_bank_evict_token_valid_o[bank] = evict_offer_valid[bank] &&
        (evict_live_q[bank] < EvictCountWidth'(TRK_EVICT_LIVE - 1));
  end

  // Lookups and tracker operations, one set a bank
  for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank
    chx_tracker_cam #(
        .ENTRIES(ENTRIES),
        .BANK   (bank)
    ) u_cam (
        .clk_i                 (clk_i),
        .rst_ni                (rst_ni),
        .lookup_valid_i        (bank_trk_lookup_valid_i[bank]),
        .lookup_line_i         (bank_trk_lookup_line_i[bank]),
        .result_i              (bank_trk_result_i[bank]),
        .entry_valid_i         (entry_valid),
        .entry_line_i          (entry_line),
        .entry_kind_i          (entry_kind),
        .entry_granted_i       (entry_granted),
        .entry_grant_state_i   (entry_grant_state),
        .entry_data_here_i     (entry_data_here),
        .entry_allocated_i     (entry_allocated),
        .entry_way_i           (entry_way),
        .entry_vb_valid_i      (entry_vb_valid),
        .entry_vb_idx_i        (entry_vb_idx),
        .entry_writes_waiting_i (entry_writes_waiting),
        .entry_writes_single_i  (entry_writes_single),
        .entry_completion_done_i(entry_completion_done),
        .entry_snoop_queued_i   (entry_snoop_queued),
        .entry_mode_i           (entry_mode),
        .match_o                (trk_bank_match_o[bank]),
        .hold_o                 (cam_hold[bank])
    );

    always_comb begin
      for (int unsigned entry = 0; entry < ENTRIES; entry++) begin
        bank_ready[bank][entry] = entry_op_ready[entry] &&
            (line_bank(entry_line[entry]) == 1'(bank));
        bank_ready_now[bank][entry] = entry_op_ready_now[entry] &&
            (line_bank(entry_line[entry]) == 1'(bank));
      end
    end

    // Only the entries named by this cycle's response and data message can become ready now
    always_comb begin
      direct_valid[bank] = 1'b0;
      direct_idx[bank] = hif_trk_data_cqid_i;
      if (hif_trk_data_valid_i && bank_ready_now[bank][hif_trk_data_cqid_i]) begin
        direct_valid[bank] = 1'b1;
      end
      if (hif_trk_rsp_valid_i && bank_ready_now[bank][hif_trk_rsp_i.cqid]) begin
        direct_valid[bank] = 1'b1;
        direct_idx[bank] = hif_trk_rsp_i.cqid;
      end
    end

    // The read port alternates its priority between the banks
    assign issue_fill_grant[bank] = issue_fill_want[bank] &&
        ((fill_priority_q == 1'(bank)) || !issue_fill_want[BANKS-1-bank]);

    chx_tracker_issue #(
        .ENTRIES(ENTRIES)
    ) u_issue (
        .clk_i            (clk_i),
        .rst_ni           (rst_ni),
        .ready_i          (bank_ready[bank]),
        .kind_i           (entry_op_kind),
        .from_list_i      (entry_op_from_list),
        .fill_read_i      (entry_op_fill_read),
        .fill_slot_i      (entry_fill_slot),
        .data_held_i      (entry_data_held),
        .line_i           (entry_line),
        .allocated_i      (entry_allocated),
        .way_i            (entry_way),
        .fill_state_i     (entry_fill_state),
        .primary_i        (entry_primary),
        .head_i           (entry_head),
        .tail_i           (entry_tail),
        .list_empty_i     (entry_list_empty),
        .mode_i           (entry_mode),
        .snoop_data_i     (entry_snoop_data),
        .snoop_idx_i      (entry_snoop_idx),
        .snoop_opcode_i   (entry_snoop_opcode),
        .snoop_uqid_i     (entry_snoop_uqid),
        .snoop_state_i    (entry_snoop_state),
        .lost_any_i       (bank_trk_result_i[0].upgrade_lost_valid ||
                           bank_trk_result_i[1].upgrade_lost_valid),
        .direct_valid_i   (direct_valid[bank]),
        .direct_idx_i     (direct_idx[bank]),
        .join_valid_i     (bank_trk_result_i[bank].join_valid),
        .join_idx_i       (bank_trk_result_i[bank].join_idx),
        .join_op_i        (bank_trk_result_i[bank].join_op),
        .fill_want_o      (issue_fill_want[bank]),
        .fill_grant_i     (issue_fill_grant[bank]),
        .fill_read_valid_o(issue_fill_read_valid[bank]),
        .fill_read_slot_o (issue_fill_read_slot[bank]),
        .fill_data_i      (hif_trk_fill_data_i),
        .fill_free_valid_o(issue_fill_free_valid[bank]),
        .fill_free_slot_o (issue_fill_free_slot[bank]),
        .fill_sent_o      (issue_fill_sent[bank]),
        .apply_valid_o    (issue_apply_valid[bank]),
        .apply_idx_o      (issue_apply_idx[bank]),
        .apply_kind_o     (issue_apply_kind[bank]),
        .apply_from_list_o(issue_apply_from_list[bank]),
        .apply_next_o     (issue_apply_next[bank]),
        .op_valid_o       (trk_bank_op_valid_o[bank]),
        .op_o             (trk_bank_op_o[bank]),
        .op_ready_i       (bank_trk_op_ready_i[bank])
    );
  end

  // Entries matched in resolve by either bank
  always_comb begin
    entry_hold = '0;
    for (int unsigned bank = 0; bank < BANKS; bank++) begin
      entry_hold = entry_hold | cam_hold[bank];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fill_priority_q <= 1'b0;
    end else begin
      fill_priority_q <= !fill_priority_q;
    end
  end

  // Deferred snoop lists
  chx_tracker_snoop_list #(
      .ENTRIES(ENTRIES)
  ) u_snoop_list (
      .clk_i                  (clk_i),
      .rst_ni                 (rst_ni),
      .result_i               (bank_trk_result_i),
      .apply_valid_i          (issue_apply_valid),
      .apply_idx_i            (issue_apply_idx),
      .apply_kind_i           (issue_apply_kind),
      .entry_head_idx_i       (entry_snoop_idx),
      .entry_listed_i         (entry_snoop_listed),
      .entry_more_i           (entry_snoop_more),
      .entry_tail_i           (entry_snoop_tail),
      .entry_position_i       (entry_snoop_position),
      .entry_fold_i           (entry_snoop_fold),
      .entry_state_i          (entry_grant_state),
      .entry_fill_performed_i (entry_fill_performed),
      .reload_valid_o         (snoop_reload_valid),
      .reload_entry_o         (snoop_reload_entry),
      .trk_snp_link_valid_o   (trk_snp_link_valid_o),
      .trk_snp_link_o         (trk_snp_link_o),
      .trk_snp_next_idx_o     (trk_snp_next_idx_o),
      .trk_snp_done_valid_o   (trk_snp_done_valid_o),
      .trk_snp_done_idx_o     (trk_snp_done_idx_o),
      .trk_snp_fill_valid_o   (trk_snp_fill_valid_o),
      .trk_snp_fill_idx_o     (trk_snp_fill_idx_o)
  );

  // Fill buffer read, at most one bank a cycle, in the cycle after the pick
  always_comb begin
    trk_hif_fill_read_valid_o = 1'b0;
    trk_hif_fill_read_slot_o  = issue_fill_read_slot[0];
    for (int unsigned bank = 0; bank < BANKS; bank++) begin
      if (issue_fill_read_valid[bank]) begin
        trk_hif_fill_read_valid_o = 1'b1;
        trk_hif_fill_read_slot_o  = issue_fill_read_slot[bank];
      end
    end
  end

  // Host requests and answers
  chx_tracker_host #(
      .ENTRIES(ENTRIES)
  ) u_host (
      .clk_i                     (clk_i),
      .rst_ni                    (rst_ni),
      .entry_valid_i             (entry_valid),
      .entry_kind_i              (entry_kind),
      .entry_line_i              (entry_line),
      .entry_opcode_i            (entry_opcode),
      .entry_request_pending_i   (entry_request_pending),
      .entry_response_wait_i     (entry_response_wait),
      .entry_data_wait_i         (entry_data_wait),
      .entry_vb_valid_i          (entry_vb_valid),
      .entry_vb_idx_i            (entry_vb_idx),
      .entry_write_pull_pending_i(entry_write_pull_pending),
      .entry_write_pull_error_i  (entry_write_pull_error),
      .entry_primary_i           (entry_primary),
      .result_i                  (bank_trk_result_i),
      .hif_trk_rsp_valid_i       (hif_trk_rsp_valid_i),
      .hif_trk_rsp_i             (hif_trk_rsp_i),
      .hif_trk_data_valid_i      (hif_trk_data_valid_i),
      .hif_trk_data_cqid_i       (hif_trk_data_cqid_i),
      .trk_hif_req_valid_o       (trk_hif_req_valid_o),
      .trk_hif_req_o             (trk_hif_req_o),
      .hif_trk_req_ready_i       (hif_trk_req_ready_i),
      .trk_evb_pull_valid_o      (trk_evb_pull_valid_o),
      .trk_evb_pull_o            (trk_evb_pull_o),
      .trk_axi_pull_valid_o      (trk_axi_pull_valid_o),
      .trk_axi_pull_o            (trk_axi_pull_o),
      .axi_trk_pull_ready_i      (axi_trk_pull_ready_i),
      .trk_snp_grant_o           (trk_snp_grant_o),
      .rsp_idx_o                 (rsp_idx),
      .grant_o                   (host_grant),
      .grant_state_o             (host_grant_state),
      .grant_error_o             (host_grant_error),
      .evict_pull_o              (host_evict_pull),
      .evict_complete_o          (host_evict_complete),
      .write_pull_o              (host_write_pull),
      .write_pull_error_o        (host_write_pull_error),
      .data_apply_o              (data_apply),
      .data_drop_o               (data_drop),
      .request_sent_o            (request_sent),
      .request_sent_idx_o        (request_sent_idx),
      .write_pull_sent_o         (write_pull_sent),
      .write_pull_sent_idx_o     (write_pull_sent_idx),
      .rsp_vio_o                 (rsp_vio),
      .data_vio_o                (data_vio),
      .stat_o                    (host_stat)
  );

  // Release fill slots one a cycle: captured lines, unread error data and dropped data
  always_comb begin
    fill_free_pending_d = fill_free_pending_q;
    if (fill_free_pick_valid) begin
      fill_free_pending_d[fill_free_pick] = 1'b0;
    end
    for (int unsigned bank = 0; bank < BANKS; bank++) begin
      if (issue_fill_free_valid[bank]) begin
        fill_free_pending_d[issue_fill_free_slot[bank]] = 1'b1;
      end
    end
    if (data_drop) begin
      fill_free_pending_d[hif_trk_data_slot_i] = 1'b1;
    end
  end

  chx_rr_arb #(
      .N(FILL_ENTRIES)
  ) u_fill_free_arb (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .req_i        (fill_free_pending_q),
      .advance_i    (fill_free_pick_valid),
      .grant_o      (fill_free_grant),
      .grant_valid_o(fill_free_pick_valid),
      .grant_index_o(fill_free_pick)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fill_free_pending_q <= '0;
      fill_free_valid_q <= 1'b0;
      fill_free_slot_q <= '0;
    end else begin
      fill_free_pending_q <= fill_free_pending_d;
      fill_free_valid_q   <= fill_free_pick_valid;
      if (fill_free_pick_valid) begin
        fill_free_slot_q <= fill_free_pick;
      end
    end
  end

  assign trk_hif_fill_free_valid_o = fill_free_valid_q;
  assign trk_hif_fill_free_slot_o  = fill_free_slot_q;

  // Wake waiting entries when an entry frees, an operation completes or the timer expires
  assign wake_d = (|entry_free) || (wake_timer_q == '1) || bank_trk_result_i[0].done_valid ||
      bank_trk_result_i[1].done_valid;

  // A wake is held for a second cycle, because a miss that resolved just before it becomes a
  // waiting entry only when its result is applied a cycle later
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wake_timer_q <= '0;
      wake_q <= 1'b0;
      wake_late_q <= 1'b0;
    end else begin
      wake_timer_q <= wake_timer_q + 1'b1;
      wake_q <= wake_d;
      wake_late_q <= wake_q;
    end
  end

  // Drain and eviction status. The eviction completions are decoded under their valids, because
  // their indexes can be unknown in idle cycles and would spoil the snapshot in simulation.
  chx_tracker_drain #(
      .ENTRIES(ENTRIES)
  ) u_drain (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .ctl_trk_drain_active_i(ctl_trk_drain_active_i),
      .entry_valid_i(entry_valid),
      .entry_kind_i(entry_kind),
      .entry_line_i(entry_line),
      .settle_valid_i({
        bank_trk_result_i[1].request_valid || bank_trk_result_i[1].wait_valid,
        bank_trk_result_i[0].request_valid || bank_trk_result_i[0].wait_valid
      }),
      .settle_line_i({
        bank_trk_result_i[1].request_valid ? bank_trk_result_i[1].request_line :
                              bank_trk_result_i[1].wait_line,
        bank_trk_result_i[0].request_valid ? bank_trk_result_i[0].request_line :
                              bank_trk_result_i[0].wait_line
      }),
      .ctl_trk_drain_range_i(ctl_trk_drain_range_i),
      .snapshot_i(ctl_trk_snapshot_i),
      .evict_end_i((host_evict_complete ? ENTRIES'(1) << rsp_idx : '0) |
                   (evb_trk_done_valid_i ? ENTRIES'(1) << evb_trk_done_idx_i : '0)),
      .trk_ctl_range_busy_o(trk_ctl_range_busy_o),
      .trk_ctl_evict_busy_o(trk_ctl_evict_busy_o)
  );

  // Violations, one a cycle
  assign vio_sources[0] = rsp_vio;
  assign vio_sources[1] = data_vio;

  chx_tracker_vio #(
      .SOURCES(VioSources)
  ) u_vio (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .vio_i (vio_sources),
      .vio_o (trk_ctl_vio_o)
  );

  // Statistics
  always_comb begin
    trk_ctl_stat_o = host_stat;
    trk_ctl_stat_o[STAT_FILL] = |issue_fill_sent;
  end

endmodule
