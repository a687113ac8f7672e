// Tracker line and answer invariants

module chx_tracker_inv_chk
  import chx_pkg::*;
#(
    parameter int unsigned ENTRIES = TRK_ENTRIES,
    parameter int unsigned BOUND = ENTRIES + 7,
    parameter int unsigned PROGRESS_BOUND = ENTRIES + 7,
    localparam int unsigned WaitWidth = $clog2(BOUND + 2),
    localparam int unsigned ProgressWidth = $clog2(PROGRESS_BOUND + 2)
) (
    input logic                         clk_i,
    input logic                         rst_ni,
    input logic         [  ENTRIES-1:0] entry_valid,
    input trk_kind_e    [  ENTRIES-1:0] entry_kind,
    input line_addr_t   [  ENTRIES-1:0] entry_line,
    input logic         [  ENTRIES-1:0] entry_granted,
    input logic         [  ENTRIES-1:0] entry_data_held,
    input logic         [  ENTRIES-1:0] entry_completion_done,
    input logic         [  ENTRIES-1:0] entry_response_wait,
    input logic         [  ENTRIES-1:0] entry_data_wait,
    input logic         [  ENTRIES-1:0] entry_settle,
    input logic         [  ENTRIES-1:0] entry_hold,
    input logic         [  ENTRIES-1:0] entry_free,
    input logic         [    BANKS-1:0] bank_trk_lookup_valid_i,
    input line_addr_t   [    BANKS-1:0] bank_trk_lookup_line_i,
    input trk_match_t   [    BANKS-1:0] trk_bank_match_o,
    input rsv_trk_t     [    BANKS-1:0] bank_trk_result_i,
    input logic         [    BANKS-1:0] trk_bank_op_valid_o,
    input logic         [    BANKS-1:0] bank_trk_op_ready_i,
    input logic         [    BANKS-1:0] issue_fill_want,
    input logic         [    BANKS-1:0] issue_fill_grant,
    input logic                         hif_trk_rsp_valid_i,
    input h2d_rsp_t                     hif_trk_rsp_i,
    input logic                         hif_trk_data_valid_i,
    input trk_idx_t                     hif_trk_data_cqid_i,
    input logic                         host_grant,
    input logic                         host_evict_pull,
    input logic                         host_evict_complete,
    input logic                         host_write_pull,
    input logic                         data_apply,
    input logic                         data_drop,
    input violation_t                   rsp_vio,
    input violation_t                   data_vio
);

  logic       [ENTRIES-1:0] request_entry;
  logic       [ENTRIES-1:0] evict_entry;
  logic       [ENTRIES-1:0] request_entry_q;
  logic       [ENTRIES-1:0] evict_entry_q;
  logic       [ENTRIES-1:0] entry_valid_q;
  logic       [ENTRIES-1:0] new_request;
  logic       [ENTRIES-1:0] new_evict;
  logic       [ENTRIES-1:0] new_entry;
  logic                     answer_live;
  logic                     answer_applied;
  logic                     data_live;
  logic       [  BANKS-1:0] lookup_valid_q;
  line_addr_t [  BANKS-1:0] lookup_line_q;
  logic       [  BANKS-1:0] match_live;
  logic       [  BANKS-1:0] stalled;
  logic                     lost_any;
  logic       [ENTRIES-1:0] answered;
  logic       [ENTRIES-1:0][WaitWidth-1:0] wait_q;
  logic       [WaitWidth-1:0] longest_wait;
  logic       [ENTRIES-1:0] owed;
  logic       [ENTRIES-1:0] advanced;
  logic       [ENTRIES-1:0] named;
  logic       [ENTRIES-1:0][ProgressWidth-1:0] progress_q;
  logic       [ProgressWidth-1:0] longest_progress;

  // Entries holding a host request, and evictions
  always_comb begin
    for (int unsigned entry = 0; entry < ENTRIES; entry++) begin
      request_entry[entry] = entry_valid[entry] && entry_kind[entry] inside {TRK_READ, TRK_OWN,
          TRK_UPGRADE, TRK_WRINV};
      evict_entry[entry] = entry_valid[entry] && entry_kind[entry] == TRK_EVICT;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      request_entry_q <= '0;
      evict_entry_q   <= '0;
      entry_valid_q   <= '0;
    end else begin
      request_entry_q <= request_entry;
      evict_entry_q   <= evict_entry;
      entry_valid_q   <= entry_valid;
    end
  end

  assign new_request = request_entry & ~request_entry_q;
  assign new_evict   = evict_entry & ~evict_entry_q;
  assign new_entry   = entry_valid & ~entry_valid_q;

  // Count the entries of a class that hold a line
  function automatic int unsigned holders(input logic [ENTRIES-1:0] members,
                                          input line_addr_t line);
    int unsigned count;
    count = 0;
    for (int unsigned entry = 0; entry < ENTRIES; entry++) begin
      if (members[entry] && entry_line[entry] == line) begin
        count++;
      end
    end
    return count;
  endfunction

  // Keep each bank's lookup line for its resolve cycle
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lookup_valid_q <= '0;
      lookup_line_q  <= '0;
    end else begin
      lookup_valid_q <= bank_trk_lookup_valid_i;
      lookup_line_q  <= bank_trk_lookup_line_i;
    end
  end

  always_comb begin
    for (int unsigned bank = 0; bank < BANKS; bank++) begin
      match_live[bank] = holders(entry_valid, lookup_line_q[bank]) != 0;
    end
  end

  // Classify host answers against the entry they name
  assign answer_live = hif_trk_rsp_valid_i && entry_response_wait[hif_trk_rsp_i.cqid];
  assign answer_applied = host_grant || host_evict_pull || host_evict_complete || host_write_pull;
  assign data_live = hif_trk_data_valid_i && entry_data_wait[hif_trk_data_cqid_i];

  // Count the tracker cycles of each entry whose answers are in and whose completion is not done.
  // Cycles in which its bank holds an operation back, the fill read port is refused to its bank
  // or a lost shared copy stops every pick are not counted.
  always_comb begin
    lost_any = 1'b0;
    for (int unsigned bank = 0; bank < BANKS; bank++) begin
      stalled[bank] = (trk_bank_op_valid_o[bank] && !bank_trk_op_ready_i[bank]) ||
          (issue_fill_want[bank] && !issue_fill_grant[bank]);
      lost_any = lost_any || bank_trk_result_i[bank].upgrade_lost_valid;
    end
    for (int unsigned entry = 0; entry < ENTRIES; entry++) begin
      answered[entry] = entry_valid[entry] &&
          (entry_kind[entry] inside {TRK_READ, TRK_OWN, TRK_UPGRADE}) && entry_granted[entry] &&
          !entry_completion_done[entry] && !entry_data_wait[entry];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wait_q <= '0;
    end else begin
      for (int unsigned entry = 0; entry < ENTRIES; entry++) begin
        if (!answered[entry]) begin
          wait_q[entry] <= '0;
        end else if (!stalled[line_bank(entry_line[entry])] && !lost_any &&
                     (wait_q[entry] <= WaitWidth'(BOUND))) begin
          wait_q[entry] <= wait_q[entry] + 1'b1;
        end
      end
    end
  end

  // Count the tracker cycles of each entry that waits for no one outside the tracker, from its
  // last done, replay result or start. Evictions and uncached writes wait outside until their
  // data has left, and a waiting entry until its wake. Cycles in which a lookup holds the entry
  // or a join or snoop result names it are stalls, as are the bank's.
  always_comb begin
    for (int unsigned entry = 0; entry < ENTRIES; entry++) begin
      owed[entry] = entry_valid[entry] && ((entry_kind[entry] == TRK_REPLAY) ||
          ((entry_kind[entry] inside {TRK_READ, TRK_OWN, TRK_UPGRADE}) && entry_granted[entry] &&
           !entry_data_wait[entry]));
      advanced[entry] = entry_settle[entry] || entry_free[entry];
      named[entry] = 1'b0;
      for (int unsigned bank = 0; bank < BANKS; bank++) begin
        if (bank_trk_result_i[bank].done_valid &&
            (bank_trk_result_i[bank].done_idx == trk_idx_t'(entry))) begin
          advanced[entry] = 1'b1;
        end
        if ((bank_trk_result_i[bank].join_valid &&
             (bank_trk_result_i[bank].join_idx == trk_idx_t'(entry))) ||
            (bank_trk_result_i[bank].snoop_valid &&
             (bank_trk_result_i[bank].snoop_trk_idx == trk_idx_t'(entry)))) begin
          named[entry] = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      progress_q <= '0;
    end else begin
      for (int unsigned entry = 0; entry < ENTRIES; entry++) begin
        if (!owed[entry] || advanced[entry]) begin
          progress_q[entry] <= '0;
        end else if (!stalled[line_bank(entry_line[entry])] && !lost_any && !entry_hold[entry] &&
                     !named[entry] && (progress_q[entry] <= ProgressWidth'(PROGRESS_BOUND))) begin
          progress_q[entry] <= progress_q[entry] + 1'b1;
        end
      end
    end
  end

  always_comb begin
    longest_progress = '0;
    for (int unsigned entry = 0; entry < ENTRIES; entry++) begin
      if (progress_q[entry] > longest_progress) begin
        longest_progress = progress_q[entry];
      end
    end
  end

  always_comb begin
    longest_wait = '0;
    for (int unsigned entry = 0; entry < ENTRIES; entry++) begin
      if (wait_q[entry] > longest_wait) begin
        longest_wait = wait_q[entry];
      end
    end
  end

  default clocking @(posedge clk_i);
  endclocking

  default disable iff (!rst_ni);

  // At most one live entry a line, so one request entry and one eviction entry a line
  for (genvar entry = 0; entry < ENTRIES; entry++) begin : gen_entry
    a_one_entry_a_line :
    assert property (new_entry[entry] |-> holders(entry_valid, entry_line[entry]) == 1);

    a_one_request_a_line :
    assert property (new_request[entry] |-> holders(request_entry, entry_line[entry]) == 1);

    a_one_evict_a_line :
    assert property (new_evict[entry] |-> holders(evict_entry, entry_line[entry]) == 1);

    // An entry starts and changes its line only by a result that names it, and an entry that a
    // lookup holds is not freed
    a_entry_started :
    assert property (new_entry[entry] |-> $past(entry_settle[entry]));

    a_line_kept :
    assert property (entry_valid_q[entry] && entry_valid[entry] &&
                     entry_line[entry] != $past(entry_line[entry]) |-> $past(entry_settle[entry]));

    a_held_kept :
    assert property (entry_valid[entry] && entry_hold[entry] |=> entry_valid[entry]);

    // An entry whose answers are in completes within the bound
    a_completion_bound :
    assert property (wait_q[entry] < WaitWidth'(BOUND));

    // An entry that waits for no one outside the tracker advances within the bound
    a_progress_bound :
    assert property (progress_q[entry] < ProgressWidth'(PROGRESS_BOUND));
  end
  c_progress_wait :
  cover property (longest_progress >= ProgressWidth'(6));
  c_request_beside_evict :
  cover property (new_request != '0 && (evict_entry & ~new_evict) != '0);
  c_two_requests_at_once :
  cover property ($countones(new_request) >= 2);
  c_completion_wait :
  cover property (longest_wait >= WaitWidth'(4));

  // The match in resolve names exactly the live entries of the line
  for (genvar bank = 0; bank < BANKS; bank++) begin : gen_bank
    a_match_exact :
    assert property (lookup_valid_q[bank] |-> trk_bank_match_o[bank].hit == match_live[bank]);

    a_match_entry :
    assert property (lookup_valid_q[bank] && trk_bank_match_o[bank].hit |->
        entry_valid[trk_bank_match_o[bank].idx] &&
        entry_line[trk_bank_match_o[bank].idx] == lookup_line_q[bank]);

    c_match_created :
    cover property (lookup_valid_q[bank] && trk_bank_match_o[bank].hit &&
                    !entry_valid_q[trk_bank_match_o[bank].idx]);
  end

  // A host answer that names a waiting entry is applied to it, never dropped
  a_answer_applied :
  assert property (answer_live |-> answer_applied ##1
      !entry_response_wait[$past(
      hif_trk_rsp_i.cqid
  )]);
  c_answer_applied :
  cover property (answer_live && host_grant);

  a_answer_granted :
  assert property (answer_live && (host_grant || host_write_pull) |=>
      entry_granted[$past(hif_trk_rsp_i.cqid)]);

  a_data_applied :
  assert property (data_live |-> data_apply && !data_drop ##1
      !entry_data_wait[$past(
      hif_trk_data_cqid_i
  )] && entry_data_held[$past(
      hif_trk_data_cqid_i
  )]);
  c_data_applied :
  cover property (data_live && answer_live);

  // One that names no waiting entry is reported and applied to none
  a_answer_unnamed :
  assert property (hif_trk_rsp_valid_i && !answer_live |->
      !answer_applied && rsp_vio.valid && rsp_vio.kind == VIO_NO_ENTRY);
  c_answer_unnamed :
  cover property (hif_trk_rsp_valid_i && !answer_live);

  a_drop_only_unnamed :
  assert property (data_drop |-> !entry_data_wait[hif_trk_data_cqid_i]);

  a_data_unnamed :
  assert property (hif_trk_data_valid_i && !data_live |->
      data_drop && !data_apply && data_vio.valid && data_vio.kind == VIO_NO_ENTRY);
  c_data_dropped :
  cover property (data_drop);

endmodule

bind chx_tracker chx_tracker_inv_chk #(
    .ENTRIES(ENTRIES)
) u_chx_tracker_inv_chk (
    .clk_i                  (clk_i),
    .rst_ni                 (rst_ni),
    .entry_valid            (entry_valid),
    .entry_kind             (entry_kind),
    .entry_line             (entry_line),
    .entry_granted          (entry_granted),
    .entry_data_held        (entry_data_held),
    .entry_completion_done  (entry_completion_done),
    .entry_response_wait    (entry_response_wait),
    .entry_data_wait        (entry_data_wait),
    .entry_settle           (entry_settle),
    .entry_hold             (entry_hold),
    .entry_free             (entry_free),
    .bank_trk_lookup_valid_i(bank_trk_lookup_valid_i),
    .bank_trk_lookup_line_i (bank_trk_lookup_line_i),
    .trk_bank_match_o       (trk_bank_match_o),
    .bank_trk_result_i      (bank_trk_result_i),
    .trk_bank_op_valid_o    (trk_bank_op_valid_o),
    .bank_trk_op_ready_i    (bank_trk_op_ready_i),
    .issue_fill_want        (issue_fill_want),
    .issue_fill_grant       (issue_fill_grant),
    .hif_trk_rsp_valid_i    (hif_trk_rsp_valid_i),
    .hif_trk_rsp_i          (hif_trk_rsp_i),
    .hif_trk_data_valid_i   (hif_trk_data_valid_i),
    .hif_trk_data_cqid_i    (hif_trk_data_cqid_i),
    .host_grant             (host_grant),
    .host_evict_pull        (host_evict_pull),
    .host_evict_complete    (host_evict_complete),
    .host_write_pull        (host_write_pull),
    .data_apply             (data_apply),
    .data_drop              (data_drop),
    .rsp_vio                (rsp_vio),
    .data_vio               (data_vio)
);
