// Tag pipeline checker

module chx_tag_pipe_chk
  import chx_pkg::*;
#(
    parameter  int unsigned TAG_QUEUE_DEPTH = 4,
    // Longest host answer, credit gap and count of deferred snoops the resource wait limit allows
    parameter  longint      HOST_LATENCY    = 20_000,
    parameter  longint      CREDIT_GAP      = 100,
    parameter  longint      DEFERRED_SNOOPS = 1_000,
    localparam int unsigned TagCountWidth   = $clog2(TAG_QUEUE_DEPTH + 1)
) (
    input logic                           clk_i,
    input logic                           rst_ni,
    input logic                           active_q,
    input logic                           axi_bank_rd_valid_i,
    input logic                           bank_axi_rd_ready_o,
    // Only the line is checked
    /* verilator lint_off UNUSEDSIGNAL */
    input line_op_t                       axi_bank_rd_op_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                           axi_bank_wr_valid_i,
    input logic                           bank_axi_wr_ready_o,
    // Only some fields of this structure are checked
    /* verilator lint_off UNUSEDSIGNAL */
    input line_op_t                       axi_bank_wr_op_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                           snp_bank_valid_i,
    input logic                           bank_snp_ready_o,
    input logic                           trk_bank_op_valid_i,
    // Only some fields of this structure are checked
    /* verilator lint_off UNUSEDSIGNAL */
    input trk_op_t                        trk_bank_op_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                           bank_trk_op_ready_o,
    input logic                           ctl_bank_walk_valid_i,
    input logic                           bank_ctl_walk_ready_o,
    input logic                           trk_bank_token_valid_i,
    input logic                           bank_trk_token_take_o,
    input logic                           trk_bank_evict_token_valid_i,
    input logic                           bank_trk_evict_token_take_o,
    input logic                           evb_bank_token_valid_i,
    input vb_idx_t                        evb_bank_token_idx_i,
    input logic                           bank_evb_alloc_valid_o,
    // Only some fields of this structure are checked
    /* verilator lint_off UNUSEDSIGNAL */
    input vb_alloc_t                      bank_evb_alloc_o,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                           bank_evb_data_valid_o,
    input logic                           bank_evb_snoop_valid_o,
    input logic                           bank_axi_wdb_req_o,
    input logic                           axi_bank_wdb_gnt_i,
    input logic                           bank_axi_rdb_valid_o,
    // Only some fields of this structure are checked
    /* verilator lint_off UNUSEDSIGNAL */
    input rdb_write_t                     bank_axi_rdb_o,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                           bank_axi_wr_done_valid_o,
    input logic                           bank_snp_result_valid_o,
    input logic                           bank_hif_snp_data_valid_o,
    input snp_data_t                      bank_hif_snp_data_o,
    input logic                           hif_bank_snp_data_ready_i,
    input logic                           bank_ctl_walk_done_valid_o,
    input logic                           bank_trk_lookup_valid_o,
    input line_addr_t                     bank_trk_lookup_line_o,
    // Only some fields of this structure are checked
    /* verilator lint_off UNUSEDSIGNAL */
    input rsv_trk_t                       bank_trk_result_o,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                           valid_q3,
    input trk_match_t                     trk_bank_match_i,
    input trk_match_t                     resolve_match,
    input rsv_trk_t                       registered_result,
    input trk_op_kind_e                   done_kind,
    input logic                           resolve_snoop,
    input snp_result_t                    bank_snp_result_o,
    input logic                           grant_any,
    input logic                           grant_may_merge,
    input logic       [   DATA_ROW_W-1:0] grant_row,
    input logic                           tracker_uses_array,
    input logic                           merge_valid_q1,
    input logic       [   DATA_ROW_W-1:0] merge_row_q1,
    input logic                           merge_valid_q2,
    input logic       [   DATA_ROW_W-1:0] merge_row_q2,
    input logic                           tag_push_valid,
    input logic                           tag_write_fire,
    input logic       [TagCountWidth-1:0] tag_queue_count,
    input logic                           snoop_push_valid_q5,
    input logic                           snoop_push_ready,
    input logic                           share_slot,
    input logic                           read_request,
    input logic                           write_request,
    input logic                           tracker_request,
    input logic                           resolve_access,
    input logic                           resolve_allocate,
    input logic                           resolve_holder,
    input logic       [  TRK_ENTRIES-1:0] waiter_q,
    input logic                           turn_valid_q,
    input trk_idx_t                       turn_q,
    input logic                           hold_valid_q,
    input bank_set_t                      hold_set_q,
    input logic       [WAYS*TAG_W-1:0]    hold_word_q,
    input logic                           hold_evict_q,
    input logic                           hold_vb_q,
    input logic                           resolve_own_way,
    input bank_set_t                      resolve_set,
    input logic                           resolve_evict_message,
    input logic                           resolve_evict_data
);

  // Resource wait limit: every entry holds the turn at most once before a waiter, each turn for
  // up to three failed retries, the host round trips of the locking entries and the rounds to
  // drain their wait lists and deferred snoops
  localparam longint Round = 10_480;
  localparam longint RoundTrip = HOST_LATENCY + 128 * CREDIT_GAP + 700;
  localparam longint TurnLimit = 4 * RoundTrip + (198 + DEFERRED_SNOOPS) * Round + 474;
  localparam longint WaiterLimit = TRK_ENTRIES * (TurnLimit + 2);

  logic grant_snoop;
  logic bypass_snoop;
  logic bypass_join;
  logic bypass_done;
  logic grant_tracker;
  logic grant_walk;
  logic grant_read;
  logic grant_write;
  logic grant_array;
  logic write_class_tracker;

  assign grant_snoop = snp_bank_valid_i && bank_snp_ready_o;
  assign grant_tracker = trk_bank_op_valid_i && bank_trk_op_ready_o;
  assign grant_walk = ctl_bank_walk_valid_i && bank_ctl_walk_ready_o;
  assign grant_read = axi_bank_rd_valid_i && bank_axi_rd_ready_o;
  assign grant_write = axi_bank_wr_valid_i && bank_axi_wr_ready_o;
  assign grant_array = grant_snoop || grant_walk || grant_read || grant_write ||
      (grant_tracker && tracker_uses_array);
  assign write_class_tracker = trk_bank_op_i.primary_valid && trk_bank_op_i.primary.is_write &&
      (trk_bank_op_i.mode == MODE_WB) &&
      ((trk_bank_op_i.kind == TOP_FILL) || (trk_bank_op_i.kind == TOP_REPLAY));

  // Previous result naming the entry that the CAM matched
  assign bypass_snoop = valid_q3 && trk_bank_match_i.hit && registered_result.snoop_valid &&
      (registered_result.snoop_trk_idx == trk_bank_match_i.idx) && resolve_match.hit &&
      (resolve_match.idx == trk_bank_match_i.idx);
  assign bypass_join = valid_q3 && trk_bank_match_i.hit && registered_result.join_valid &&
      (registered_result.join_idx == trk_bank_match_i.idx) && resolve_match.hit &&
      (resolve_match.idx == trk_bank_match_i.idx);
  assign bypass_done = valid_q3 && trk_bank_match_i.hit && registered_result.done_valid &&
      (registered_result.done_idx == trk_bank_match_i.idx) && resolve_match.hit &&
      (resolve_match.idx == trk_bank_match_i.idx);

  default clocking @(posedge clk_i);
  endclocking

  default disable iff (!rst_ni);

  // While the turn is held, only its holder allocates a way of the set, an eviction entry or a
  // victim buffer entry that the holder was found to lack. A replay may take its own invalid way.
  a_turn_only_holder_allocates :
  assert property ((valid_q3 && resolve_allocate && turn_valid_q && !resolve_holder &&
                    !resolve_own_way) |->
                   !((hold_valid_q && (resolve_set == hold_set_q)) ||
                     (hold_evict_q && resolve_evict_message) || (hold_vb_q && resolve_evict_data)));
  c_turn_holder_allocates :
  cover property (valid_q3 && resolve_allocate && resolve_holder && (hold_evict_q || hold_vb_q));
  c_access_behind_turn :
  cover property (valid_q3 && resolve_access && !resolve_holder && (waiter_q != '0));

  // The turn belongs to a waiter, or is dropped in the next cycle
  a_turn_is_waiter :
  assert property ((turn_valid_q && !waiter_q[turn_q]) |=> !turn_valid_q);
  a_turn_given :
  assert property ((!turn_valid_q && (waiter_q != '0)) |=> turn_valid_q);

  // New operations to the lines of the holder's set are held only while the turn is held
  logic read_held;
  logic write_held;

  always_comb begin
    read_held  = 1'b0;
    write_held = 1'b0;
    for (int way = 0; way < WAYS; way++) begin
      if (hold_word_q[way*TAG_W+:TAG_W] == line_tag(axi_bank_rd_op_i.line)) read_held = 1'b1;
      if (hold_word_q[way*TAG_W+:TAG_W] == line_tag(axi_bank_wr_op_i.line)) write_held = 1'b1;
    end
    read_held  = read_held && (line_bank_set(axi_bank_rd_op_i.line) == hold_set_q);
    write_held = write_held && (line_bank_set(axi_bank_wr_op_i.line) == hold_set_q);
  end

  a_hold_with_turn :
  assert property ((hold_valid_q || hold_evict_q || hold_vb_q) |-> turn_valid_q);
  a_hold_keeps_lines :
  assert property (hold_valid_q |-> !((grant_read && read_held) || (grant_write && write_held)));
  c_hold :
  cover property (hold_valid_q && ((axi_bank_rd_valid_i && read_held) ||
                                   (axi_bank_wr_valid_i && write_held)));

  // Every resource waiter allocates or stops waiting within the limit
  longint waiter_age_q[TRK_ENTRIES];
  longint waiter_age_longest_q;
  longint waiter_age_longest;

  always_comb begin
    waiter_age_longest = waiter_age_longest_q;
    for (int entry = 0; entry < TRK_ENTRIES; entry++) begin
      if (waiter_age_q[entry] > waiter_age_longest) waiter_age_longest = waiter_age_q[entry];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int entry = 0; entry < TRK_ENTRIES; entry++) waiter_age_q[entry] <= 0;
      waiter_age_longest_q <= 0;
    end else begin
      for (int entry = 0; entry < TRK_ENTRIES; entry++) begin
        waiter_age_q[entry] <= waiter_q[entry] ? waiter_age_q[entry] + 1 : 0;
      end
      waiter_age_longest_q <= waiter_age_longest;
    end
  end

  for (genvar entry = 0; entry < TRK_ENTRIES; entry++) begin : g_waiter
    a_waiter_bound :
    assert property (waiter_age_q[entry] < WaiterLimit);
  end

  final begin
    $display("resource waiters: longest wait %0d cycles, limit %0d", waiter_age_longest_q,
             WaiterLimit);
  end

  // One grant a cycle, none before the first cycle out of reset
  a_grant_any :
  assert property (grant_any == (grant_snoop || grant_tracker || grant_walk || grant_read ||
                                 grant_write));
  c_grant_any :
  cover property (grant_any && grant_tracker);

  a_one_grant :
  assert property ($onehot0({grant_snoop, grant_tracker, grant_walk, grant_read, grant_write}));
  c_one_grant :
  cover property (grant_snoop && (axi_bank_rd_valid_i || axi_bank_wr_valid_i));

  a_no_ready_after_reset :
  assert property (!active_q |-> !(bank_snp_ready_o || bank_trk_op_ready_o || bank_ctl_walk_ready_o ||
                                   bank_axi_rd_ready_o || bank_axi_wr_ready_o));
  c_no_ready_after_reset :
  cover property (!active_q && axi_bank_rd_valid_i);

  // New operations only with a reserved tracker entry, taken in the grant cycle
  a_token_take :
  assert property (bank_trk_token_take_o == (grant_read || grant_write));
  c_token_take :
  cover property (bank_trk_token_take_o);

  a_token_valid :
  assert property (bank_trk_token_take_o |-> trk_bank_token_valid_i);
  c_token_missing :
  cover property (axi_bank_rd_valid_i && !trk_bank_token_valid_i);

  // Write data buffer read port held by every write-class grant
  a_write_class_grant :
  assert property ((grant_write && (axi_bank_wr_op_i.mode == MODE_WB)) |-> axi_bank_wdb_gnt_i);
  c_write_class_grant :
  cover property (grant_write && axi_bank_wdb_gnt_i);

  a_tracker_write_grant :
  assert property ((grant_tracker && write_class_tracker) |-> axi_bank_wdb_gnt_i);
  c_tracker_write_grant :
  cover property (grant_tracker && write_class_tracker);

  a_wdb_refused :
  assert property ((bank_axi_wdb_req_o && !axi_bank_wdb_gnt_i) |-> !(grant_tracker && write_class_tracker));
  c_wdb_refused :
  cover property (bank_axi_wdb_req_o && !axi_bank_wdb_gnt_i);

  // Row hazard after a possible merge
  a_row_hazard :
  assert property (grant_array |-> !(merge_valid_q1 && (merge_row_q1 == grant_row)) &&
                                   !(merge_valid_q2 && (merge_row_q2 == grant_row)));
  c_row_hazard :
  cover property (merge_valid_q1 && grant_array);

  c_possible_merge :
  cover property (grant_may_merge);

  // Every snoop gets exactly one result, three cycles after its grant
  a_snoop_result :
  assert property (grant_snoop |-> ##3 bank_snp_result_valid_o);
  c_snoop_result :
  cover property (grant_snoop ##1 grant_snoop);

  a_snoop_result_source :
  assert property (bank_snp_result_valid_o |-> $past(grant_snoop, 3));
  c_snoop_result_source :
  cover property (bank_snp_result_valid_o);

  // Every tracker operation comes back from the result register
  a_tracker_answer :
  assert property (grant_tracker |-> ##3 (bank_trk_result_o.done_valid ||
                                          bank_trk_result_o.request_valid ||
                                          bank_trk_result_o.wait_valid));
  c_tracker_answer :
  cover property (grant_tracker ##3 bank_trk_result_o.request_valid);

  a_result_has_op :
  assert property ((bank_trk_result_o.release_valid || bank_trk_result_o.join_valid ||
                    bank_trk_result_o.request_valid || bank_trk_result_o.wait_valid ||
                    bank_trk_result_o.done_valid || bank_trk_result_o.snoop_valid) |->
                   $past(valid_q3));
  c_result_has_op :
  cover property (bank_trk_result_o.join_valid);

  a_request_or_wait :
  assert property (!(bank_trk_result_o.request_valid && bank_trk_result_o.wait_valid));
  c_request_and_evict :
  cover property (bank_trk_result_o.request_valid && bank_trk_result_o.evict_valid);

  a_result_known :
  assert property (valid_q3 |=> !$isunknown(
      {
        bank_trk_result_o.release_valid,
        bank_trk_result_o.join_valid,
        bank_trk_result_o.request_valid,
        bank_trk_result_o.wait_valid,
        bank_trk_result_o.evict_valid,
        bank_trk_result_o.done_valid,
        bank_trk_result_o.snoop_valid,
        bank_trk_result_o.upgrade_lost_valid
      }
  ));
  c_result_known :
  cover property (valid_q3 && bank_trk_result_o.wait_valid);

  // The resolve after a result sees the entry as that result leaves it
  a_bypass_snoop_state :
  assert property (bypass_snoop |-> (resolve_match.grant_state == registered_result.snoop_state) &&
                                    !resolve_match.data_here);
  c_bypass_snoop_state :
  cover property (bypass_snoop && resolve_snoop);

  a_snoop_after_invalidation :
  assert property (bypass_snoop && resolve_snoop &&
                   (registered_result.snoop_state == GO_I) |=>
                   bank_snp_result_valid_o && (bank_snp_result_o.opcode == RSP_I_HIT_I) &&
                   (bank_snp_result_o.data_src == SNP_DATA_NONE));
  c_snoop_after_invalidation :
  cover property (bypass_snoop && resolve_snoop && (registered_result.snoop_state == GO_I) &&
                  registered_result.snoop_data);

  // A snoop that meets an answered eviction finds the line gone
  a_snoop_answered_evict :
  assert property (valid_q3 && resolve_snoop && resolve_match.hit &&
                   (resolve_match.kind == TRK_EVICT) && resolve_match.granted |->
                   !bank_evb_snoop_valid_o ##1
                   bank_snp_result_valid_o && (bank_snp_result_o.opcode == RSP_I_HIT_I) &&
                   (bank_snp_result_o.data_src == SNP_DATA_NONE) && !bank_trk_result_o.snoop_valid);
  c_snoop_answered_evict :
  cover property (valid_q3 && resolve_snoop && resolve_match.hit &&
                  (resolve_match.kind == TRK_EVICT) && resolve_match.granted &&
                  resolve_match.vb_valid);

  a_bypass_join_write :
  assert property (bypass_join && registered_result.join_op.is_write |->
                   resolve_match.writes_waiting);
  c_bypass_join :
  cover property (bypass_join && resolve_snoop);

  a_bypass_fill_done :
  assert property (bypass_done && (done_kind == TOP_FILL) |-> (resolve_match.kind == TRK_REPLAY) &&
                                                           resolve_match.completion_done);
  c_bypass_fill_done :
  cover property (bypass_done && (done_kind == TOP_FILL) && resolve_match.hit);

  c_bypass_created :
  cover property (valid_q3 && resolve_match.hit && !trk_bank_match_i.hit);

  // A taken eviction offer is not used again while the tracker still shows it
  a_evict_offer_once :
  assert property (bank_trk_evict_token_take_o |=> !bank_trk_evict_token_take_o);
  c_evict_offer_skipped :
  cover property (bank_trk_evict_token_take_o && valid_q3 && registered_result.wait_valid);

  a_lookup_known :
  assert property (bank_trk_lookup_valid_o |-> !$isunknown(bank_trk_lookup_line_o));
  c_lookup :
  cover property (bank_trk_lookup_valid_o);

  // Eviction resources only when offered
  a_evict_token :
  assert property (bank_trk_evict_token_take_o |-> $past(trk_bank_evict_token_valid_i) &&
                                                   bank_trk_result_o.evict_valid);
  c_evict_token :
  cover property (bank_trk_evict_token_take_o);

  a_vb_token :
  assert property (bank_evb_alloc_valid_o |-> evb_bank_token_valid_i &&
                                              (bank_evb_alloc_o.idx == evb_bank_token_idx_i));
  c_vb_token_take :
  cover property (bank_evb_alloc_valid_o ##1 bank_trk_evict_token_take_o);

  a_vb_token_take :
  assert property (bank_evb_alloc_valid_o |=> bank_trk_evict_token_take_o);
  c_vb_token :
  cover property (bank_evb_alloc_valid_o && bank_evb_alloc_o.dirty);

  a_vb_data :
  assert property (bank_evb_alloc_valid_o |-> ##2 bank_evb_data_valid_o);
  c_vb_data :
  cover property (bank_evb_data_valid_o);

  a_vb_data_source :
  assert property (bank_evb_data_valid_o |-> $past(bank_evb_alloc_valid_o, 2));
  c_vb_data_source :
  cover property (bank_evb_alloc_valid_o ##1 bank_evb_alloc_valid_o);

  // Completions follow a resolve
  a_rdb_source :
  assert property (bank_axi_rdb_valid_o |-> $past(valid_q3, 2));
  c_rdb_error :
  cover property (bank_axi_rdb_valid_o && bank_axi_rdb_o.error);

  a_wr_done_source :
  assert property (bank_axi_wr_done_valid_o |-> $past(valid_q3, 1));
  c_wr_done :
  cover property (bank_axi_wr_done_valid_o);

  a_walk_answer :
  assert property (grant_walk |-> ##3 bank_ctl_walk_done_valid_o);
  c_walk_answer :
  cover property (grant_walk);

  // Pending tag writes and the snoop data queue never overflow
  a_tag_queue_room :
  assert property (tag_push_valid |-> (tag_queue_count < TagCountWidth'(TAG_QUEUE_DEPTH)) ||
                                      tag_write_fire);
  c_tag_queue_full :
  cover property (tag_queue_count == TagCountWidth'(TAG_QUEUE_DEPTH - 1));

  a_snoop_queue_room :
  assert property (snoop_push_valid_q5 |-> snoop_push_ready);
  c_snoop_queue_push :
  cover property (snoop_push_valid_q5 && !hif_bank_snp_data_ready_i);

  a_snoop_data_hold :
  assert property ((bank_hif_snp_data_valid_o && !hif_bank_snp_data_ready_i) |=>
                   bank_hif_snp_data_valid_o && $stable(
      bank_hif_snp_data_o
  ));
  c_snoop_data_hold :
  cover property (bank_hif_snp_data_valid_o && !hif_bank_snp_data_ready_i);

  // An offered snoop is granted within the arbiter proof's bound
  localparam int unsigned SnoopWait = 5;
  localparam int unsigned SnoopWaitWidth = $clog2(SnoopWait + 2);

  logic [SnoopWaitWidth-1:0] snoop_wait_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      snoop_wait_q <= '0;
    end else if (!(active_q && snp_bank_valid_i) || bank_snp_ready_o) begin
      snoop_wait_q <= '0;
    end else if (snoop_wait_q != '1) begin
      snoop_wait_q <= snoop_wait_q + 1'b1;
    end
  end

  a_snoop_grant_wait :
  assert property (snoop_wait_q <= SnoopWaitWidth'(SnoopWait));
  c_snoop_longest_wait :
  cover property (grant_snoop && snoop_wait_q >= SnoopWaitWidth'(4));

  // While snoops wait, a new operation or tracker work that stays offered, and is not refused the
  // write data buffer port in a share slot, is granted within the arbiter proof's bounds
  localparam int unsigned NewWait = 160;
  localparam int unsigned TrackerWait = 60;
  localparam int unsigned LongWaitWidth = $clog2(NewWait + 2);

  logic                     snoop_waiting;
  logic                     port_refused;
  logic [LongWaitWidth-1:0] read_wait_q;
  logic [LongWaitWidth-1:0] write_wait_q;
  logic [LongWaitWidth-1:0] tracker_wait_q;

  assign snoop_waiting = active_q && snp_bank_valid_i;
  assign port_refused = share_slot && bank_axi_wdb_req_o && !axi_bank_wdb_gnt_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_wait_q <= '0;
      write_wait_q <= '0;
      tracker_wait_q <= '0;
    end else begin
      if (!read_request || grant_read) begin
        read_wait_q <= '0;
      end else if (snoop_waiting && (read_wait_q != '1)) begin
        read_wait_q <= read_wait_q + 1'b1;
      end
      if (!write_request || grant_write || port_refused) begin
        write_wait_q <= '0;
      end else if (snoop_waiting && (write_wait_q != '1)) begin
        write_wait_q <= write_wait_q + 1'b1;
      end
      if (!tracker_request || grant_tracker || port_refused) begin
        tracker_wait_q <= '0;
      end else if (snoop_waiting && (tracker_wait_q != '1)) begin
        tracker_wait_q <= tracker_wait_q + 1'b1;
      end
    end
  end

  a_read_grant_wait :
  assert property (read_wait_q <= LongWaitWidth'(NewWait));
  c_read_long_wait :
  cover property (grant_read && (read_wait_q >= LongWaitWidth'(20)));

  a_write_grant_wait :
  assert property (write_wait_q <= LongWaitWidth'(NewWait));
  c_write_long_wait :
  cover property (grant_write && (write_wait_q >= LongWaitWidth'(20)));

  a_tracker_grant_wait :
  assert property (tracker_wait_q <= LongWaitWidth'(TrackerWait));
  c_tracker_long_wait :
  cover property (grant_tracker && (tracker_wait_q >= LongWaitWidth'(20)));

endmodule

bind chx_tag_pipe chx_tag_pipe_chk u_chx_tag_pipe_chk (
    .clk_i                       (clk_i),
    .rst_ni                      (rst_ni),
    .active_q                    (active_q),
    .axi_bank_rd_valid_i         (axi_bank_rd_valid_i),
    .bank_axi_rd_ready_o         (bank_axi_rd_ready_o),
    .axi_bank_rd_op_i            (axi_bank_rd_op_i),
    .axi_bank_wr_valid_i         (axi_bank_wr_valid_i),
    .bank_axi_wr_ready_o         (bank_axi_wr_ready_o),
    .axi_bank_wr_op_i            (axi_bank_wr_op_i),
    .snp_bank_valid_i            (snp_bank_valid_i),
    .bank_snp_ready_o            (bank_snp_ready_o),
    .trk_bank_op_valid_i         (trk_bank_op_valid_i),
    .trk_bank_op_i               (trk_bank_op_i),
    .bank_trk_op_ready_o         (bank_trk_op_ready_o),
    .ctl_bank_walk_valid_i       (ctl_bank_walk_valid_i),
    .bank_ctl_walk_ready_o       (bank_ctl_walk_ready_o),
    .trk_bank_token_valid_i      (trk_bank_token_valid_i),
    .bank_trk_token_take_o       (bank_trk_token_take_o),
    .trk_bank_evict_token_valid_i(trk_bank_evict_token_valid_i),
    .bank_trk_evict_token_take_o (bank_trk_evict_token_take_o),
    .evb_bank_token_valid_i      (evb_bank_token_valid_i),
    .evb_bank_token_idx_i        (evb_bank_token_idx_i),
    .bank_evb_alloc_valid_o      (bank_evb_alloc_valid_o),
    .bank_evb_alloc_o            (bank_evb_alloc_o),
    .bank_evb_data_valid_o       (bank_evb_data_valid_o),
    .bank_evb_snoop_valid_o      (bank_evb_snoop_valid_o),
    .bank_axi_wdb_req_o          (bank_axi_wdb_req_o),
    .axi_bank_wdb_gnt_i          (axi_bank_wdb_gnt_i),
    .bank_axi_rdb_valid_o        (bank_axi_rdb_valid_o),
    .bank_axi_rdb_o              (bank_axi_rdb_o),
    .bank_axi_wr_done_valid_o    (bank_axi_wr_done_valid_o),
    .bank_snp_result_valid_o     (bank_snp_result_valid_o),
    .bank_hif_snp_data_valid_o   (bank_hif_snp_data_valid_o),
    .bank_hif_snp_data_o         (bank_hif_snp_data_o),
    .hif_bank_snp_data_ready_i   (hif_bank_snp_data_ready_i),
    .bank_ctl_walk_done_valid_o  (bank_ctl_walk_done_valid_o),
    .bank_trk_lookup_valid_o     (bank_trk_lookup_valid_o),
    .bank_trk_lookup_line_o      (bank_trk_lookup_line_o),
    .bank_trk_result_o           (bank_trk_result_o),
    .valid_q3                    (valid_q3),
    .trk_bank_match_i            (trk_bank_match_i),
    .resolve_match               (u_resolve.match),
    .registered_result           (bank_trk_result_o),
    .done_kind                   (u_resolve.done_kind_q),
    .resolve_snoop               (stage_q3.snoop),
    .bank_snp_result_o           (bank_snp_result_o),
    .grant_any                   (grant_any),
    .grant_may_merge             (grant_may_merge),
    .grant_row                   (grant_row),
    .tracker_uses_array          (tracker_uses_array),
    .merge_valid_q1              (merge_valid_q1),
    .merge_row_q1                (merge_row_q1),
    .merge_valid_q2              (merge_valid_q2),
    .merge_row_q2                (merge_row_q2),
    .tag_push_valid              (tag_push_valid),
    .tag_write_fire              (tag_write_fire),
    .tag_queue_count             (tag_queue_count),
    .snoop_push_valid_q5         (snoop_push_valid_q5),
    .snoop_push_ready            (snoop_push_ready),
    .share_slot                  (u_arb.share_tracker || u_arb.share_new),
    .read_request                (read_request),
    .write_request               (write_request),
    .tracker_request             (tracker_request),
    .resolve_access              (u_resolve.access),
    .resolve_allocate            (u_resolve.do_allocate),
    .resolve_holder              (u_resolve.holder),
    .waiter_q                    (u_resolve.waiter_q),
    .turn_valid_q                (u_resolve.turn_valid_q),
    .turn_q                      (u_resolve.turn_q),
    .hold_valid_q                (u_resolve.hold_valid_o),
    .hold_set_q                  (u_resolve.hold_set_o),
    .hold_word_q                 (u_resolve.hold_word_o),
    .hold_evict_q                (u_resolve.hold_evict_q),
    .hold_vb_q                   (u_resolve.hold_vb_q),
    .resolve_own_way             (u_resolve.own_way),
    .resolve_set                 (u_resolve.set),
    .resolve_evict_message       (u_resolve.evict_plan.message),
    .resolve_evict_data          (u_resolve.evict_plan.data)
);
