// Tracker checker

module chx_tracker_chk
  import chx_pkg::*;
#(
    parameter int unsigned ENTRIES = TRK_ENTRIES,
    parameter int unsigned EVICT_RESERVE = TRK_EVICT_RESERVE
) (
    input logic                         clk_i,
    input logic                         rst_ni,
    input logic       [      BANKS-1:0] trk_bank_token_valid_o,
    input trk_idx_t   [      BANKS-1:0] trk_bank_token_idx_o,
    input logic       [      BANKS-1:0] bank_trk_token_take_i,
    input logic       [      BANKS-1:0] trk_bank_evict_token_valid_o,
    input trk_idx_t   [      BANKS-1:0] trk_bank_evict_token_idx_o,
    input logic       [      BANKS-1:0] bank_trk_evict_token_take_i,
    input trk_match_t [      BANKS-1:0] trk_bank_match_o,
    input rsv_trk_t   [      BANKS-1:0] bank_trk_result_i,
    input logic       [      BANKS-1:0] trk_bank_op_valid_o,
    input trk_op_t    [      BANKS-1:0] trk_bank_op_o,
    input logic       [      BANKS-1:0] bank_trk_op_ready_i,
    input logic                         trk_hif_fill_read_valid_o,
    input logic                         trk_hif_req_valid_o,
    input d2h_req_t                     trk_hif_req_o,
    input logic                         hif_trk_req_ready_i,
    input logic                         trk_axi_pull_valid_o,
    input wr_pull_t                     trk_axi_pull_o,
    input logic                         axi_trk_pull_ready_i,
    input logic                         hif_trk_rsp_valid_i,
    input logic                         trk_snp_grant_valid_o,
    input logic                         trk_snp_grant_opcode_matches,
    input logic       [ENTRIES-1:0] entry_valid,
    input trk_kind_e  [ENTRIES-1:0] entry_kind,
    input logic       [ENTRIES-1:0] entry_free,
    input logic       [      BANKS-1:0] issue_fill_read_valid,
    input line_addr_t [ENTRIES-1:0] entry_line,
    input logic       [BANKS-1:0][$clog2(TRK_EVICT_LIVE+1)-1:0] evict_live_q
);

  localparam int unsigned Offers = 2 * BANKS;
  localparam int unsigned CountWidth = $clog2(ENTRIES) + 1;
  localparam int unsigned OperationLimit = ENTRIES - EVICT_RESERVE;

  typedef logic [CountWidth-1:0] count_t;

  logic [ENTRIES-1:0] reserved_q;
  logic [ENTRIES-1:0] reserved_d;
  logic [ENTRIES-1:0] evicting_q;
  logic [ENTRIES-1:0] evicting_d;
  logic [ENTRIES-1:0] joined_q;
  logic [ENTRIES-1:0] joined_d;
  logic [ENTRIES-1:0] replay_request;
  logic [ENTRIES-1:0] carrying;
  logic [ENTRIES-1:0] joined_live;
  logic [ENTRIES-1:0] held_q;
  logic [ENTRIES-1:0] held_d;
  logic [ENTRIES-1:0] request_kinds;
  count_t operation_count;
  logic evict_take;

  trk_idx_t [Offers-1:0] offer_idx;
  logic [Offers-1:0] offer_valid;
  logic offers_distinct;
  logic offers_free;

  assign offer_idx   = {trk_bank_evict_token_idx_o, trk_bank_token_idx_o};
  assign offer_valid = {trk_bank_evict_token_valid_o, trk_bank_token_valid_o};

  always_comb begin
    offers_distinct = 1'b1;
    offers_free = 1'b1;
    for (int unsigned offer = 0; offer < Offers; offer++) begin
      if (offer_valid[offer] && entry_valid[offer_idx[offer]]) offers_free = 1'b0;
      for (int unsigned other = 0; other < offer; other++) begin
        if (offer_valid[offer] && offer_valid[other] && (offer_idx[offer] == offer_idx[other])) begin
          offers_distinct = 1'b0;
        end
      end
    end
  end

  // Entries taken by new operations, from the take until the result names them
  always_comb begin
    reserved_d = reserved_q;
    for (int unsigned bank = 0; bank < BANKS; bank++) begin
      if (bank_trk_result_i[bank].release_valid) begin
        reserved_d[bank_trk_result_i[bank].release_idx] = 1'b0;
      end
      if (bank_trk_result_i[bank].request_valid) begin
        reserved_d[bank_trk_result_i[bank].request_idx] = 1'b0;
      end
      if (bank_trk_result_i[bank].wait_valid) begin
        reserved_d[bank_trk_result_i[bank].wait_idx] = 1'b0;
      end
    end
    for (int unsigned bank = 0; bank < BANKS; bank++) begin
      if (trk_bank_token_valid_o[bank] && bank_trk_token_take_i[bank]) begin
        reserved_d[trk_bank_token_idx_o[bank]] = 1'b1;
      end
    end
  end

  // Entries allocated to evictions, until an offer for new operations takes them again, and
  // whether an operation joined the eviction since it was allocated
  always_comb begin
    evicting_d = evicting_q;
    joined_d   = joined_q;
    for (int unsigned bank = 0; bank < BANKS; bank++) begin
      if (bank_trk_result_i[bank].join_valid && evicting_q[bank_trk_result_i[bank].join_idx]) begin
        joined_d[bank_trk_result_i[bank].join_idx] = 1'b1;
      end
    end
    for (int unsigned bank = 0; bank < BANKS; bank++) begin
      if (bank_trk_result_i[bank].evict_valid) begin
        evicting_d[bank_trk_result_i[bank].evict_idx] = 1'b1;
        joined_d[bank_trk_result_i[bank].evict_idx]   = 1'b0;
      end
      if (trk_bank_token_valid_o[bank] && bank_trk_token_take_i[bank]) begin
        evicting_d[trk_bank_token_idx_o[bank]] = 1'b0;
        joined_d[trk_bank_token_idx_o[bank]]   = 1'b0;
      end
    end
  end

  // Keep one bit an entry from its take or join to its release or free, apart from the classes
  always_comb begin
    held_d = held_q & ~entry_free;
    for (int unsigned bank = 0; bank < BANKS; bank++) begin
      if (bank_trk_result_i[bank].release_valid) begin
        held_d[bank_trk_result_i[bank].release_idx] = 1'b0;
      end
      if (bank_trk_result_i[bank].join_valid && evicting_q[bank_trk_result_i[bank].join_idx]) begin
        held_d[bank_trk_result_i[bank].join_idx] = 1'b1;
      end
      if (trk_bank_token_valid_o[bank] && bank_trk_token_take_i[bank]) begin
        held_d[trk_bank_token_idx_o[bank]] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reserved_q <= '0;
      evicting_q <= '0;
      joined_q   <= '0;
      held_q     <= '0;
    end else begin
      reserved_q <= reserved_d;
      evicting_q <= evicting_d;
      joined_q   <= joined_d;
      held_q     <= held_d;
    end
  end

  // Count the entries that carry accelerator operations: offers for new operations, reserved
  // entries and every live entry except an eviction that nothing joined. A request entry keeps
  // its place while it replays its wait list, and a joined eviction keeps it until it frees.
  always_comb begin
    for (int unsigned entry = 0; entry < ENTRIES; entry++) begin
      carrying[entry] = entry_valid[entry] && (!evicting_q[entry] || joined_q[entry]);
      joined_live[entry] = entry_valid[entry] && evicting_q[entry] && joined_q[entry];
      request_kinds[entry] = entry_valid[entry] &&
          (entry_kind[entry] inside {TRK_READ, TRK_OWN, TRK_UPGRADE, TRK_WRINV, TRK_WAIT});
      replay_request[entry] = request_kinds[entry] && evicting_q[entry];
    end
    operation_count = count_t'($countones(trk_bank_token_valid_o)) +
        count_t'($countones(reserved_q)) + count_t'($countones(carrying));
  end

  assign evict_take = |(trk_bank_evict_token_valid_o & bank_trk_evict_token_take_i);

  default clocking @(posedge clk_i);
  endclocking

  default disable iff (!rst_ni);

  // Offers name distinct free entries
  a_offers_distinct :
  assert property (offers_distinct);
  c_offers_all :
  cover property (&offer_valid);

  a_offers_free :
  assert property (offers_free);
  c_offer_taken :
  cover property (|(bank_trk_token_take_i & trk_bank_token_valid_o));

  // A taken offer is replaced in the next cycle while entries are free
  c_evict_offer_taken :
  cover property (|(bank_trk_evict_token_take_i & trk_bank_evict_token_valid_o));

  // Operations to the banks hold until taken
  for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank
    a_op_hold :
    assert property (trk_bank_op_valid_o[bank] && !bank_trk_op_ready_i[bank] |=>
                     trk_bank_op_valid_o[bank] && $stable(
        trk_bank_op_o[bank]
    ));
    c_op_stall :
    cover property (trk_bank_op_valid_o[bank] && !bank_trk_op_ready_i[bank]);

    a_op_known :
    assert property (trk_bank_op_valid_o[bank] |-> !$isunknown(
        trk_bank_op_o[bank].kind
    ) && !$isunknown(
        trk_bank_op_o[bank].idx
    ));
    c_op_sent :
    cover property (trk_bank_op_valid_o[bank] && bank_trk_op_ready_i[bank]);

    a_op_bank :
    assert property (trk_bank_op_valid_o[bank] |-> (line_bank(
        trk_bank_op_o[bank].line
    ) == 1'(bank)));
    c_op_snoop :
    cover property (trk_bank_op_valid_o[bank] && (trk_bank_op_o[bank].kind == TOP_SNOOP));

    a_match_live :
    assert property (trk_bank_match_o[bank].hit |-> entry_valid[trk_bank_match_o[bank].idx]);
    c_match_hit :
    cover property (trk_bank_match_o[bank].hit);

    // Results applied now name entries that are still live
    a_join_live :
    assert property (bank_trk_result_i[bank].join_valid |->
                     entry_valid[bank_trk_result_i[bank].join_idx]);
    c_join_live :
    cover property (bank_trk_result_i[bank].join_valid);

    a_snoop_record_live :
    assert property (bank_trk_result_i[bank].snoop_valid |->
                     entry_valid[bank_trk_result_i[bank].snoop_trk_idx]);
    c_snoop_record_live :
    cover property (bank_trk_result_i[bank].snoop_valid);

    a_done_live :
    assert property (bank_trk_result_i[bank].done_valid |->
                     entry_valid[bank_trk_result_i[bank].done_idx]);
    c_done_live :
    cover property (bank_trk_result_i[bank].done_valid);
  end

  // Host requests and write pulls hold until taken
  a_request_hold :
  assert property (trk_hif_req_valid_o && !hif_trk_req_ready_i |=> trk_hif_req_valid_o && $stable(
      trk_hif_req_o
  ));
  c_request_stall :
  cover property (trk_hif_req_valid_o && !hif_trk_req_ready_i);

  a_pull_hold :
  assert property (trk_axi_pull_valid_o && !axi_trk_pull_ready_i |=>
                   trk_axi_pull_valid_o && $stable(
      trk_axi_pull_o
  ));
  c_pull_stall :
  cover property (trk_axi_pull_valid_o && !axi_trk_pull_ready_i);

  // One fill buffer read a cycle
  a_one_fill_read :
  assert property ($onehot0(issue_fill_read_valid));
  c_fill_read :
  cover property (trk_hif_fill_read_valid_o);

  // Accelerator operations never hold the eviction reserve
  a_operation_limit :
  assert property (operation_count <= count_t'(OperationLimit));
  c_operation_limit :
  cover property (operation_count == count_t'(OperationLimit));
  c_evict_take_at_limit :
  cover property (evict_take && (operation_count == count_t'(OperationLimit)));
  c_eviction_replay_request :
  cover property (|replay_request);
  c_joined_eviction_at_limit :
  cover property ((|joined_live) && (operation_count == count_t'(OperationLimit)));

  // A joiner gives back its own reserved entry, so a join moves no entry out of the reserve
  for (genvar bank = 0; bank < BANKS; bank++) begin : g_join
    a_join_releases :
    assert property (bank_trk_result_i[bank].join_valid |-> bank_trk_result_i[bank].release_valid);
  end

  // Only a joined eviction sends a request or waits on its own entry
  a_replay_joined :
  assert property ((replay_request & ~joined_q) == '0);

  // The classes agree with the bit kept from take or join to free, and every entry of a request
  // or waiting kind is counted
  a_held_recount :
  assert property (held_q == (reserved_q | carrying));
  a_request_kind_held :
  assert property ((request_kinds & ~held_q) == '0);

  // Each bank's live eviction count follows its open evictions and stays within the limit
  for (genvar bank = 0; bank < BANKS; bank++) begin : g_evict_live
    logic [ENTRIES-1:0] bank_evict;
    always_comb begin
      for (int entry = 0; entry < ENTRIES; entry++) begin
        bank_evict[entry] = entry_valid[entry] && (entry_kind[entry] == TRK_EVICT) &&
            (line_bank(entry_line[entry]) == 1'(bank));
      end
    end
    a_evict_live_count :
    assert property (32'(evict_live_q[bank]) == $countones(bank_evict));
    a_evict_live_limit :
    assert property (32'(evict_live_q[bank]) <= TRK_EVICT_LIVE);
    c_evict_live_past_victim_buffer :
    cover property (32'(evict_live_q[bank]) > VB_BANK_ENTRIES);
  end

  // A grant report needs a response in the same cycle, and carries its opcode
  a_grant_report :
  assert property (trk_snp_grant_valid_o |-> hif_trk_rsp_valid_i);
  a_grant_report_opcode :
  assert property (trk_snp_grant_valid_o |-> trk_snp_grant_opcode_matches);
  c_grant_report :
  cover property (trk_snp_grant_valid_o);

endmodule

bind chx_tracker chx_tracker_chk #(
    .ENTRIES      (ENTRIES),
    .EVICT_RESERVE(EVICT_RESERVE)
) u_chx_tracker_chk (
    .clk_i                       (clk_i),
    .rst_ni                      (rst_ni),
    .trk_bank_token_valid_o      (trk_bank_token_valid_o),
    .trk_bank_token_idx_o        (trk_bank_token_idx_o),
    .bank_trk_token_take_i       (bank_trk_token_take_i),
    .trk_bank_evict_token_valid_o(trk_bank_evict_token_valid_o),
    .trk_bank_evict_token_idx_o  (trk_bank_evict_token_idx_o),
    .bank_trk_evict_token_take_i (bank_trk_evict_token_take_i),
    .trk_bank_match_o            (trk_bank_match_o),
    .bank_trk_result_i           (bank_trk_result_i),
    .trk_bank_op_valid_o         (trk_bank_op_valid_o),
    .trk_bank_op_o               (trk_bank_op_o),
    .bank_trk_op_ready_i         (bank_trk_op_ready_i),
    .trk_hif_fill_read_valid_o   (trk_hif_fill_read_valid_o),
    .trk_hif_req_valid_o         (trk_hif_req_valid_o),
    .trk_hif_req_o               (trk_hif_req_o),
    .hif_trk_req_ready_i         (hif_trk_req_ready_i),
    .trk_axi_pull_valid_o        (trk_axi_pull_valid_o),
    .trk_axi_pull_o              (trk_axi_pull_o),
    .axi_trk_pull_ready_i        (axi_trk_pull_ready_i),
    .hif_trk_rsp_valid_i         (hif_trk_rsp_valid_i),
    .trk_snp_grant_valid_o       (trk_snp_grant_o.valid),
    .trk_snp_grant_opcode_matches(trk_snp_grant_o.opcode == hif_trk_rsp_i.opcode),
    .entry_valid                 (entry_valid),
    .entry_kind                  (entry_kind),
    .entry_free                  (entry_free),
    .issue_fill_read_valid       (issue_fill_read_valid),
    .entry_line                  (entry_line),
    .evict_live_q                (evict_live_q)
);
