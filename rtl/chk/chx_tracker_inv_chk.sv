// Tracker line and answer invariants

module chx_tracker_inv_chk
  import chx_pkg::*;
#(
    parameter int unsigned ENTRIES = TRK_ENTRIES
) (
    input logic                         clk_i,
    input logic                         rst_ni,
    input logic       [ENTRIES-1:0] entry_valid,
    input trk_kind_e  [ENTRIES-1:0] entry_kind,
    input line_addr_t [ENTRIES-1:0] entry_line,
    input logic       [ENTRIES-1:0] entry_response_wait,
    input logic       [ENTRIES-1:0] entry_data_wait,
    input logic                         hif_trk_rsp_valid_i,
    input h2d_rsp_t                     hif_trk_rsp_i,
    input logic                         hif_trk_data_valid_i,
    input trk_idx_t                     hif_trk_data_cqid_i,
    input logic                         host_grant,
    input logic                         host_evict_pull,
    input logic                         host_evict_complete,
    input logic                         host_write_pull,
    input logic                         data_apply,
    input logic                         data_drop
);

  logic [ENTRIES-1:0] request_entry;
  logic [ENTRIES-1:0] evict_entry;
  logic [ENTRIES-1:0] request_entry_q;
  logic [ENTRIES-1:0] evict_entry_q;
  logic [ENTRIES-1:0] new_request;
  logic [ENTRIES-1:0] new_evict;
  logic                   answer_live;
  logic                   answer_applied;
  logic                   data_live;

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
    end else begin
      request_entry_q <= request_entry;
      evict_entry_q   <= evict_entry;
    end
  end

  assign new_request = request_entry & ~request_entry_q;
  assign new_evict   = evict_entry & ~evict_entry_q;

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

  // Classify host answers against the entry they name
  assign answer_live = hif_trk_rsp_valid_i && entry_response_wait[hif_trk_rsp_i.cqid];
  assign answer_applied = host_grant || host_evict_pull || host_evict_complete || host_write_pull;
  assign data_live = hif_trk_data_valid_i && entry_data_wait[hif_trk_data_cqid_i];

  default clocking @(posedge clk_i);
  endclocking

  default disable iff (!rst_ni);

  // At most one live request entry and one eviction entry a line
  for (genvar entry = 0; entry < ENTRIES; entry++) begin : gen_entry
    a_one_request_a_line :
    assert property (new_request[entry] |-> holders(request_entry, entry_line[entry]) == 1);

    a_one_evict_a_line :
    assert property (new_evict[entry] |-> holders(evict_entry, entry_line[entry]) == 1);
  end
  c_request_beside_evict :
  cover property (new_request != '0 && (evict_entry & ~new_evict) != '0);
  c_two_requests_at_once :
  cover property ($countones(new_request) >= 2);

  // A host answer that names a waiting entry is applied to it, never dropped
  a_answer_applied :
  assert property (answer_live |-> answer_applied ##1
      !entry_response_wait[$past(
      hif_trk_rsp_i.cqid
  )]);
  c_answer_applied :
  cover property (answer_live && host_grant);

  a_data_applied :
  assert property (data_live |-> data_apply && !data_drop ##1
      !entry_data_wait[$past(
      hif_trk_data_cqid_i
  )]);
  c_data_applied :
  cover property (data_live && answer_live);

  a_drop_only_unnamed :
  assert property (data_drop |-> !entry_data_wait[hif_trk_data_cqid_i]);
  c_data_dropped :
  cover property (data_drop);

endmodule

bind chx_tracker chx_tracker_inv_chk #(
    .ENTRIES(ENTRIES)
) u_chx_tracker_inv_chk (
    .clk_i               (clk_i),
    .rst_ni              (rst_ni),
    .entry_valid         (entry_valid),
    .entry_kind          (entry_kind),
    .entry_line          (entry_line),
    .entry_response_wait (entry_response_wait),
    .entry_data_wait     (entry_data_wait),
    .hif_trk_rsp_valid_i (hif_trk_rsp_valid_i),
    .hif_trk_rsp_i       (hif_trk_rsp_i),
    .hif_trk_data_valid_i(hif_trk_data_valid_i),
    .hif_trk_data_cqid_i (hif_trk_data_cqid_i),
    .host_grant          (host_grant),
    .host_evict_pull     (host_evict_pull),
    .host_evict_complete (host_evict_complete),
    .host_write_pull     (host_write_pull),
    .data_apply          (data_apply),
    .data_drop           (data_drop)
);
