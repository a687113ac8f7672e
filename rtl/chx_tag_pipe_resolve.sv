// Resolve stage

module chx_tag_pipe_resolve
  import chx_pkg::*;
#(
    parameter  int unsigned BANK      = 0,
    localparam int unsigned WordWidth = WAYS * TAG_W
) (
    input  logic                          clk_i,
    input  logic                          rst_ni,
    // Only the clean-victim policy and some operation fields are read here
    /* verilator lint_off UNUSEDSIGNAL */
    input  cfg_t                          cfg_i,
    input  logic                          op_valid_i,
    input  bank_op_t                      op_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wdb_word_t                     wdb_word_i,
    input  logic         [ WordWidth-1:0] tag_word_i,
    input  way_state_e   [      WAYS-1:0] state_i,
    input  logic         [    PLRU_W-1:0] plru_i,
    /* verilator lint_off UNUSEDSIGNAL */
    input  trk_match_t                    trk_match_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic         [VB_ENTRIES-1:0] evb_dirty_i,
    input  logic         [VB_ENTRIES-1:0] evb_stale_i,
    input  logic                          evict_token_valid_i,
    input  trk_idx_t                      evict_token_idx_i,
    input  logic                          vb_token_valid_i,
    input  vb_idx_t                       vb_token_idx_i,
    input  line_range_t  [           1:0] walk_range_i,
    output rsv_trk_t                      result_o,
    output logic                          evict_token_take_o,
    output logic                          evb_alloc_valid_o,
    output vb_alloc_t                     evb_alloc_o,
    output logic                          evb_snoop_valid_o,
    output vb_snoop_t                     evb_snoop_o,
    output logic                          snoop_result_valid_o,
    output snp_result_t                   snoop_result_o,
    output logic                          state_write_valid_o,
    output bank_set_t                     state_write_set_o,
    output way_state_e   [      WAYS-1:0] state_write_o,
    output logic         [    PLRU_W-1:0] plru_write_o,
    output logic                          tag_push_valid_o,
    output bank_set_t                     tag_push_set_o,
    output logic         [ WordWidth-1:0] tag_push_word_o,
    output tag_t                          tag_push_tag_o,
    output logic         [      WAYS-1:0] tag_push_way_o,
    output dat_cmd_t                      dat_cmd_o,
    output logic                          rdb_valid_o,
    output rsv_late_t                     late_o,
    output logic                          wr_done_valid_o,
    output wr_done_t                      wr_done_o,
    output logic                          evb_data_valid_o,
    output logic                          snoop_push_valid_o,
    output logic                          walk_done_valid_o,
    output logic                          walk_retry_o,
    output logic                          hold_valid_o,
    output bank_set_t                     hold_set_o,
    output logic         [ WordWidth-1:0] hold_word_o,
    output stat_events_t                  stat_o
);

  typedef struct packed {
    logic            message;
    d2h_req_opcode_e opcode;
    logic            data;
  } evict_plan_t;

  // Operation fields
  line_addr_t                        line;
  bank_set_t                         set;
  tag_t                              tag;
  logic            [ DATA_ROW_W-1:0] row;
  logic            [       WAYS-1:0] line_hit_ways;
  logic                              line_hit;
  // Only the encoded index is used
  /* verilator lint_off UNUSEDSIGNAL */
  logic            [       WAYS-1:0] hit_onehot;
  /* verilator lint_on UNUSEDSIGNAL */
  way_idx_t                          hit_way;
  way_state_e                        hit_state;
  tag_t                              way_tag              [WAYS];

  // Result register and what the bypass needs beside it
  rsv_trk_t                          result;
  rsv_trk_t                          result_q;
  logic                              evict_take;
  logic                              evict_take_q;
  trk_op_kind_e                      done_kind_q;
  logic                              done_write_q;
  logic                              evict_token_valid;
  logic                              bypass_request;
  logic                              bypass_evict;
  logic                              bypass_wait;
  logic                              bypass_entry;
  trk_match_t                        match;
  logic                              live;

  // Victim
  logic            [       WAYS-1:0] locked_ways;
  logic                              victim_found;
  way_idx_t                          victim_way;
  way_idx_t                          evict_way;
  way_state_e                        evict_state;
  line_addr_t                        evict_line;
  evict_plan_t                       evict_plan;
  logic                              evict_ready;

  // Accelerator operation, new or replayed
  logic                              access;
  logic                              access_new;
  logic                              access_write;
  slot_t                             access_slot;
  region_mode_e                      access_mode;
  logic                              access_full;
  trk_idx_t                          access_entry;
  op_ref_t                           access_ref;
  logic                              do_join;
  logic                              do_read;
  logic                              do_write;
  logic                              do_upgrade;
  logic                              do_allocate;
  logic                              do_uncached;
  logic                              do_drop_copy;
  logic                              do_wait;
  d2h_req_opcode_e                   request_opcode;

  // Allocation turn among the entries that wait for a resource
  logic            [TRK_ENTRIES-1:0] waiter_q;
  logic                              turn_valid_q;
  trk_idx_t                          turn_q;
  logic                              holder;
  logic                              resource_wait;
  logic                              own_way;
  logic                              refuse;
  logic                              pick_valid;
  trk_idx_t                          pick;
  // Only the index of the pick is used
  /* verilator lint_off UNUSEDSIGNAL */
  logic            [TRK_ENTRIES-1:0] pick_onehot;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                              hold_evict_q;
  logic                              hold_vb_q;

  // Tracker operations
  trk_op_kind_e                      tracker_kind;
  logic                              fill_op;
  logic                              fill_write;
  way_state_e                        fill_state;
  logic                              fill_install;
  line_data_t                        fill_line;
  logic                              error_op;

  // Walk
  logic                              walk_in_range;
  logic                              walk_candidate;
  logic                              walk_evict;
  logic                              walk_retry;

  // Snoop
  d2h_rsp_opcode_e                   snoop_response;
  snp_data_src_e                     snoop_data_src;
  logic                              snoop_victim;
  logic                              snoop_record;
  go_state_e                         snoop_record_state;
  logic                              snoop_record_data;
  logic                              snoop_state_update;
  way_state_e                        snoop_state_next;
  logic                              snoop_upgrade_lost;

  // Outcome
  logic                              snoop_takes_upgrade;
  logic                              snoop_way_holds_line;
  logic                              do_evict;
  logic                              touch_valid;
  way_idx_t                          touch_way;
  logic            [     PLRU_W-1:0] plru_touched;
  way_state_e      [       WAYS-1:0] state_next;

  function automatic way_state_e from_go_state(input go_state_e state);
    case (state)
      GO_S:    return WAY_S;
      GO_E:    return WAY_E;
      GO_M:    return WAY_M;
      default: return WAY_I;
    endcase
  endfunction

  // A deferred snoop only ever takes a settled line down, never up
  function automatic way_state_e lower(input way_state_e current, input way_state_e target);
    if ((target == WAY_I) || (current == WAY_I)) return WAY_I;
    if ((target == WAY_S) || (current == WAY_S)) return WAY_S;
    if ((target == WAY_E) || (current == WAY_E)) return WAY_E;
    return WAY_M;
  endfunction

  function automatic logic stable(input way_state_e state);
    return (state == WAY_S) || (state == WAY_E) || (state == WAY_M);
  endfunction

  // Message a victim needs under the clean-victim policy
  function automatic evict_plan_t plan_evict(input way_state_e state, input clean_policy_e policy);
    evict_plan_t plan;
    plan = '{message: 1'b0, opcode: D2H_CLEAN_EVICT_ND, data: 1'b0};
    if (state == WAY_M) begin
      plan = '{message: 1'b1, opcode: D2H_DIRTY_EVICT, data: 1'b1};
    end else if ((state == WAY_E) && (policy == CLEAN_E_DATA)) begin
      plan = '{message: 1'b1, opcode: D2H_CLEAN_EVICT, data: 1'b1};
    end else if (((state == WAY_E) || (state == WAY_S)) && (policy != CLEAN_SILENT)) begin
      plan = '{message: 1'b1, opcode: D2H_CLEAN_EVICT_ND, data: 1'b0};
    end
    return plan;
  endfunction

  // Line, set and tag compare
  always_comb begin
    if (op_i.snoop) begin
      line = op_i.snoop_op.line;
    end else if (op_i.tracker) begin
      line = op_i.tracker_op.line;
    end else begin
      line = op_i.new_op.line;
    end
  end

  assign set = op_i.walk ? op_i.walk_op.set : line_bank_set(line);
  assign tag = line_tag(line);
  assign row = set[DATA_ROW_W-1:0];

  always_comb begin
    for (int unsigned way = 0; way < WAYS; way++) begin
      way_tag[way] = tag_word_i[way*TAG_W+:TAG_W];
      line_hit_ways[way] = (way_tag[way] == tag) && (state_i[way] != WAY_I);
    end
  end

  chx_find_first #(
      .N(WAYS)
  ) u_hit_way (
      .in_i    (line_hit_ways),
      .found_o (line_hit),
      .index_o (hit_way),
      .onehot_o(hit_onehot)
  );

  assign hit_state = state_i[hit_way];

  // Tracker match with the result still in the register, own entry masked
  assign bypass_request = result_q.request_valid && (result_q.request_line == line);
  assign bypass_evict = result_q.evict_valid && (result_q.evict_line == line);
  assign bypass_wait = result_q.wait_valid && (result_q.wait_line == line);
  assign bypass_entry = trk_match_i.hit && !bypass_request && !bypass_evict && !bypass_wait;

  always_comb begin
    match = trk_match_i;

    // Entry created by the previous resolve
    if (bypass_request || bypass_evict || bypass_wait) begin
      match.hit             = 1'b1;
      match.granted         = 1'b0;
      match.grant_state     = GO_I;
      match.data_here       = 1'b0;
      match.allocated       = 1'b0;
      match.vb_valid        = 1'b0;
      match.writes_waiting  = 1'b0;
      match.writes_single   = 1'b0;
      match.completion_done = 1'b0;
      match.snoop_queued    = 1'b0;
    end
    if (bypass_request) begin
      match.idx            = result_q.request_idx;
      match.kind           = request_kind(result_q.request_opcode);
      match.allocated      = result_q.request_allocated;
      match.way            = result_q.request_way;
      match.writes_waiting = result_q.request_op.is_write;
      match.writes_single  = result_q.request_op.is_write;
      match.mode           = result_q.request_mode;
    end else if (bypass_evict) begin
      match.idx      = result_q.evict_idx;
      match.kind     = TRK_EVICT;
      match.vb_valid = result_q.evict_vb_valid;
      match.vb_idx   = result_q.evict_vb_idx;
    end else if (bypass_wait) begin
      match.idx            = result_q.wait_idx;
      match.kind           = TRK_WAIT;
      match.writes_waiting = result_q.wait_op.is_write;
      match.writes_single  = result_q.wait_op.is_write;
      match.mode           = result_q.wait_mode;
    end

    // Join, done or snoop record on the matched entry
    if (bypass_entry && trk_match_i.result_join && result_q.join_op.is_write) begin
      match.writes_waiting = 1'b1;
      match.writes_single  = !trk_match_i.writes_waiting;
    end
    if (bypass_entry && trk_match_i.result_done) begin
      case (done_kind_q)
        TOP_FILL, TOP_FILL_ERR, TOP_GRANT: begin
          match.kind            = TRK_REPLAY;
          match.completion_done = 1'b1;
          match.data_here       = !trk_match_i.snoop_queued;
        end
        TOP_SNOOP: begin
          match.data_here = trk_match_i.completion_done && !trk_match_i.snoop_queued;
        end
        default: begin
          if (trk_match_i.kind == TRK_WAIT) match.kind = TRK_REPLAY;
        end
      endcase
      if (done_write_q && trk_match_i.writes_single) begin
        match.writes_waiting = 1'b0;
        match.writes_single  = 1'b0;
      end
    end
    if (bypass_entry && trk_match_i.result_snoop) begin
      match.grant_state = result_q.snoop_state;
      match.data_here   = 1'b0;
    end

    if (op_i.walk || (op_i.tracker && (match.idx == op_i.tracker_op.idx))) match.hit = 1'b0;
  end

  assign live = match.hit;

  // Victim choice; a tracker operation may reuse its own entry's way
  always_comb begin
    locked_ways = trk_match_i.locked_ways;
    if (op_i.tracker && op_i.tracker_op.allocated) locked_ways[op_i.tracker_op.way] = 1'b0;
    if (own_way) locked_ways = ~(WAYS'(1) << op_i.tracker_op.way);
  end

  chx_tag_pipe_victim u_victim (
      .state_i      (state_i),
      .plru_i       (plru_i),
      .locked_i     (locked_ways),
      .found_o      (victim_found),
      .way_o        (victim_way),
      .touch_valid_i(touch_valid),
      .touch_way_i  (touch_way),
      .plru_o       (plru_touched)
  );

  assign evict_way = op_i.walk ? op_i.walk_op.way : victim_way;
  assign evict_state = state_i[evict_way];
  assign evict_line = {way_tag[evict_way], set, BANK[0]};
  assign evict_plan = plan_evict(evict_state, cfg_i.clean_policy);
  // The tracker replaces a taken offer one cycle late, so skip it in the cycle after the take
  assign evict_token_valid = evict_token_valid_i && !evict_take_q;
  assign evict_ready = (!evict_plan.message || evict_token_valid) &&
      (!evict_plan.data || vb_token_valid_i);

  // Accelerator operation fields
  assign tracker_kind = op_i.tracker_op.kind;
  assign access_new = op_i.read || op_i.write;
  assign access = access_new || (op_i.tracker && (tracker_kind == TOP_REPLAY));
  assign access_write = access_new ? op_i.write : op_i.tracker_op.primary.is_write;
  assign access_slot = access_new ? op_i.new_op.slot : op_i.tracker_op.primary.slot;
  assign access_mode = access_new ? op_i.new_op.mode : op_i.tracker_op.mode;
  assign access_full = access_new ? op_i.new_op.full_strobe : (&wdb_word_i.strb);
  assign access_entry = access_new ? op_i.token_idx : op_i.tracker_op.idx;
  assign access_ref = '{is_write: access_write, slot: access_slot};

  // Accelerator decision
  always_comb begin
    do_join = 1'b0;
    do_read = 1'b0;
    do_write = 1'b0;
    do_upgrade = 1'b0;
    do_allocate = 1'b0;
    do_uncached = 1'b0;
    do_drop_copy = 1'b0;
    do_wait = 1'b0;

    if (access) begin
      if (live) begin
        do_join = 1'b1;
      end else if (line_hit && !stable(hit_state)) begin
        do_wait = 1'b1;
      end else if (access_write && (access_mode != MODE_WB)) begin
        do_drop_copy = line_hit;
        do_uncached  = 1'b1;
      end else if (line_hit) begin
        do_read    = !access_write;
        do_write   = access_write && (hit_state != WAY_S);
        do_upgrade = access_write && (hit_state == WAY_S);
      end else if (access_mode == MODE_STREAM) begin
        do_uncached = 1'b1;
      end else if (victim_found && evict_ready && !refuse) begin
        do_allocate = 1'b1;
      end else begin
        do_wait = 1'b1;
      end
    end
  end

  // While the turn is held, refuse to others what its holder was found to lack. A replay whose own
  // way is invalid takes that way, which no other access can, so it needs no turn.
  assign holder = turn_valid_q && op_i.tracker && (op_i.tracker_op.idx == turn_q);
  assign own_way = op_i.tracker && op_i.tracker_op.allocated &&
      (state_i[op_i.tracker_op.way] == WAY_I);
  assign refuse = turn_valid_q && !holder && !own_way &&
      ((hold_valid_o && (set == hold_set_o)) || (hold_evict_q && evict_plan.message) ||
       (hold_vb_q && evict_plan.data));
  assign resource_wait = do_wait && !line_hit;

  chx_rr_arb #(
      .N(TRK_ENTRIES)
  ) u_turn (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .req_i        (waiter_q),
      .advance_i    (!turn_valid_q),
      .grant_o      (pick_onehot),
      .grant_valid_o(pick_valid),
      .grant_index_o(pick)
  );

  // Pass the turn when its holder stops waiting. Each retry of the holder adds what it lacked, and
  // while that is a way, new operations to the lines of its set are held, so the entries that lock
  // those ways take no more joins. A pick whose waiter stopped waiting in the same cycle is
  // dropped in the next.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      waiter_q <= '0;
      turn_valid_q <= 1'b0;
      turn_q <= '0;
      hold_valid_o <= 1'b0;
      hold_set_o <= '0;
      hold_word_o <= '0;
      hold_evict_q <= 1'b0;
      hold_vb_q <= 1'b0;
    end else begin
      if (op_valid_i && access) waiter_q[access_entry] <= resource_wait;
      if (!turn_valid_q) begin
        turn_valid_q <= pick_valid;
        turn_q <= pick;
      end else if (!waiter_q[turn_q] || (op_valid_i && access && holder)) begin
        turn_valid_q <= waiter_q[turn_q] && resource_wait;
        hold_valid_o <= waiter_q[turn_q] && resource_wait && (hold_valid_o || !victim_found);
        hold_evict_q <= waiter_q[turn_q] && resource_wait &&
            (hold_evict_q || (victim_found && evict_plan.message && !evict_token_valid));
        hold_vb_q <= waiter_q[turn_q] && resource_wait &&
            (hold_vb_q || (victim_found && evict_plan.data && !vb_token_valid_i));
      end
      if (holder && op_valid_i && access && !victim_found) begin
        hold_set_o  <= set;
        hold_word_o <= tag_word_i;
      end
    end
  end

  assign request_opcode = do_upgrade ? D2H_RD_OWN_NO_DATA : !access_write ? D2H_RD_SHARED :
      do_uncached ? D2H_WR_INV : do_allocate ? D2H_RD_OWN : D2H_RD_SHARED;

  // Fill and completion operations
  assign fill_op = op_i.tracker && (tracker_kind == TOP_FILL);
  assign fill_write = op_i.tracker_op.primary_valid && op_i.tracker_op.primary.is_write;
  assign error_op = op_i.tracker &&
      ((tracker_kind == TOP_FILL_ERR) || (tracker_kind == TOP_REPLAY_ERR));

  always_comb begin
    fill_state = from_go_state(op_i.tracker_op.state);
    if ((op_i.tracker_op.mode != MODE_WB) && (fill_state == WAY_E)) fill_state = WAY_S;
    if (fill_write && ((fill_state == WAY_E) || (fill_state == WAY_M))) fill_state = WAY_M;
  end

  assign fill_install = fill_op && op_i.tracker_op.allocated && (fill_state != WAY_I);

  // Merge the primary write's bytes into the fill line
  always_comb begin
    for (int unsigned byte_index = 0; byte_index < LINE_BYTES; byte_index++) begin
      fill_line[byte_index*8+:8] = (fill_write && wdb_word_i.strb[byte_index]) ?
          wdb_word_i.data[byte_index*8+:8] : op_i.tracker_op.data[byte_index*8+:8];
    end
  end

  // Drain walk
  assign walk_in_range = in_range(
      evict_line, walk_range_i[0]
  ) || in_range(
      evict_line, walk_range_i[1]
  );
  assign walk_candidate = op_i.walk && stable(evict_state) && walk_in_range;
  assign walk_evict = walk_candidate && evict_ready;
  assign walk_retry = walk_candidate && !evict_ready;

  // Snoop
  chx_tag_pipe_snoop u_snoop (
      .opcode_i      (op_i.snoop_op.opcode),
      .match_i       (match),
      .line_hit_i    (line_hit),
      .line_state_i  (hit_state),
      .victim_dirty_i(evb_dirty_i[match.vb_idx]),
      .victim_stale_i(evb_stale_i[match.vb_idx]),
      .response_o    (snoop_response),
      .data_src_o    (snoop_data_src),
      .victim_snoop_o(snoop_victim),
      .record_valid_o(snoop_record),
      .record_state_o(snoop_record_state),
      .record_data_o (snoop_record_data),
      .state_update_o(snoop_state_update),
      .state_next_o  (snoop_state_next),
      .upgrade_lost_o(snoop_upgrade_lost)
  );

  assign do_evict = op_valid_i && evict_plan.message && (do_allocate || walk_evict);

  // A deferred invalidation that finds its entry upgrading again removes the shared copy, so the
  // upgrade then expects data as after any invalidating snoop
  // A deferred snoop acts only on the way that still holds its line
  assign snoop_way_holds_line = line_hit && (hit_way == op_i.tracker_op.way);

  assign snoop_takes_upgrade = op_i.tracker && (tracker_kind == TOP_SNOOP) &&
      op_i.tracker_op.allocated && snoop_way_holds_line &&
      (state_i[op_i.tracker_op.way] == WAY_SU) && (op_i.tracker_op.state == GO_I);

  // Replacement touch
  always_comb begin
    touch_valid = 1'b0;
    touch_way   = hit_way;
    if (do_read || do_write) begin
      touch_valid = 1'b1;
    end else if (do_allocate) begin
      touch_valid = 1'b1;
      touch_way   = victim_way;
    end else if (fill_install) begin
      touch_valid = 1'b1;
      touch_way   = op_i.tracker_op.way;
    end
  end

  // Next way states
  always_comb begin
    state_next = state_i;
    if (do_write) state_next[hit_way] = WAY_M;
    if (do_upgrade) state_next[hit_way] = WAY_SU;
    if (do_drop_copy) state_next[hit_way] = WAY_I;
    if (do_allocate) state_next[victim_way] = WAY_FP;
    if (walk_evict) state_next[evict_way] = WAY_I;
    if (op_i.snoop && snoop_state_update) state_next[hit_way] = snoop_state_next;
    if (op_i.tracker && op_i.tracker_op.allocated) begin
      case (tracker_kind)
        TOP_FILL: state_next[op_i.tracker_op.way] = fill_state;
        TOP_FILL_ERR: state_next[op_i.tracker_op.way] = WAY_I;
        TOP_GRANT: begin
          if (state_i[op_i.tracker_op.way] == WAY_SU) begin
            state_next[op_i.tracker_op.way] = from_go_state(op_i.tracker_op.state);
          end
        end
        TOP_SNOOP: begin
          // A snoop answered without data never saw this line dirty, so a modified line here
          // belongs to a later ownership grant and keeps its state
          if (snoop_way_holds_line && stable(
                  state_i[op_i.tracker_op.way]
              ) && !((state_i[op_i.tracker_op.way] == WAY_M) && !op_i.tracker_op.snoop_data)) begin
            state_next[op_i.tracker_op.way] =
                lower(state_i[op_i.tracker_op.way], from_go_state(op_i.tracker_op.state));
          end
          if (snoop_takes_upgrade) state_next[op_i.tracker_op.way] = WAY_FP;
        end
        default: ;
      endcase
    end
  end

  assign state_write_valid_o = op_valid_i;
  assign state_write_set_o   = set;
  assign state_write_o       = state_next;
  assign plru_write_o        = plru_touched;

  // New tag word on allocation; invalid ways get a zero tag so the word never carries unwritten bits
  // The queue puts the tag into the victim's way, which keeps the victim choice off the word.
  always_comb begin
    for (int unsigned way = 0; way < WAYS; way++) begin
      tag_push_word_o[way*TAG_W+:TAG_W] = (state_i[way] == WAY_I) ? '0 : way_tag[way];
      tag_push_way_o[way] = (way_idx_t'(way) == victim_way);
    end
  end

  assign tag_push_tag_o   = tag;

  assign tag_push_valid_o = op_valid_i && do_allocate;
  assign tag_push_set_o   = set;

  // Tracker result
  always_comb begin
    result = '0;
    result.turn_valid = turn_valid_q;
    result.turn_idx = turn_q;
    if (op_valid_i) begin
      if (access_new && (do_join || do_read || do_write)) begin
        result.release_valid = 1'b1;
        result.release_idx   = op_i.token_idx;
      end
      if (do_join) begin
        result.join_valid = 1'b1;
        result.join_idx   = match.idx;
        result.join_op    = access_ref;
        result.join_mode  = access_mode;
      end
      if (do_upgrade || do_allocate || do_uncached) begin
        result.request_valid     = 1'b1;
        result.request_idx       = access_entry;
        result.request_opcode    = request_opcode;
        result.request_line      = line;
        result.request_op        = access_ref;
        result.request_mode      = access_mode;
        result.request_allocated = do_upgrade || do_allocate;
        result.request_way       = do_upgrade ? hit_way : victim_way;
      end
      if (do_wait) begin
        result.wait_valid = 1'b1;
        result.wait_idx   = access_entry;
        result.wait_op    = access_ref;
        result.wait_line  = line;
        result.wait_mode  = access_mode;
        result.wait_resource = resource_wait;
      end
      if (do_evict) begin
        result.evict_valid    = 1'b1;
        result.evict_idx      = evict_token_idx_i;
        result.evict_opcode   = evict_plan.opcode;
        result.evict_line     = evict_line;
        result.evict_vb_valid = evict_plan.data;
        result.evict_vb_idx   = vb_token_idx_i;
      end
      if (op_i.tracker && !(access && !do_read && !do_write && !do_join)) begin
        result.done_valid = 1'b1;
        result.done_idx   = op_i.tracker_op.idx;
      end
      if (op_i.snoop && snoop_record) begin
        result.snoop_valid   = 1'b1;
        result.snoop_trk_idx = match.idx;
        result.snoop_idx     = op_i.snoop_op.idx;
        result.snoop_opcode  = op_i.snoop_op.opcode;
        result.snoop_uqid    = op_i.snoop_op.uqid;
        result.snoop_data    = snoop_record_data;
        result.snoop_state   = snoop_record_state;
      end
      if (op_i.snoop && snoop_upgrade_lost && match.hit) begin
        result.upgrade_lost_valid = 1'b1;
        result.upgrade_lost_idx   = match.idx;
      end
      if (snoop_takes_upgrade) begin
        result.upgrade_lost_valid = 1'b1;
        result.upgrade_lost_idx   = op_i.tracker_op.idx;
      end
      if (op_i.tracker && (tracker_kind == TOP_SNOOP)) begin
        result.snoop_done_valid = 1'b1;
        result.snoop_done_idx   = op_i.tracker_op.snoop_idx;
      end
    end
  end

  assign evict_take = do_evict;

  // Eviction engine
  assign evb_alloc_valid_o = do_evict && evict_plan.data;
  assign evb_alloc_o = '{
          idx: vb_token_idx_i,
          trk_idx: evict_token_idx_i,
          line: evict_line,
          dirty: (evict_state == WAY_M)
      };

  assign evb_snoop_valid_o = op_valid_i && op_i.snoop && snoop_victim;
  assign evb_snoop_o = '{
          idx: match.vb_idx,
          snoop_idx: op_i.snoop_op.idx,
          snoop_uqid: op_i.snoop_op.uqid,
          opcode: op_i.snoop_op.opcode
      };

  assign snoop_result_valid_o = op_valid_i && op_i.snoop;
  assign snoop_result_o = '{
          idx: op_i.snoop_op.idx,
          opcode: snoop_response,
          data_src: snoop_data_src,
          deferred: snoop_record
      };

  // Data array command
  always_comb begin
    dat_cmd_o = '0;
    dat_cmd_o.read_row = row;
    dat_cmd_o.write_row = row;
    dat_cmd_o.read_addr = {set[BANK_SET_W-1:DATA_ROW_W], hit_way};
    dat_cmd_o.write_addr = {set[BANK_SET_W-1:DATA_ROW_W], hit_way};
    dat_cmd_o.write_strb = '1;
    dat_cmd_o.write_data = fill_op ? fill_line : wdb_word_i.data;
    if (op_valid_i) begin
      if (do_read || (op_i.snoop && (snoop_data_src == SNP_DATA_BANK))) dat_cmd_o.read_valid = 1'b1;
      if (do_evict && evict_plan.data) begin
        dat_cmd_o.read_valid = 1'b1;
        dat_cmd_o.read_addr  = {set[BANK_SET_W-1:DATA_ROW_W], evict_way};
      end
      if (op_i.tracker && (tracker_kind == TOP_SNOOP) && op_i.tracker_op.snoop_data) begin
        dat_cmd_o.read_valid = 1'b1;
        dat_cmd_o.read_addr  = {set[BANK_SET_W-1:DATA_ROW_W], op_i.tracker_op.way};
      end
      if (do_write) begin
        dat_cmd_o.write_valid = access_full;
        dat_cmd_o.merge_valid = !access_full;
        dat_cmd_o.write_strb  = wdb_word_i.strb;
      end
      if (fill_install) begin
        dat_cmd_o.write_valid = 1'b1;
        dat_cmd_o.write_addr  = {set[BANK_SET_W-1:DATA_ROW_W], op_i.tracker_op.way};
      end
    end
  end

  // Read data, write completions, victim data and snoop data
  assign evb_data_valid_o = do_evict && evict_plan.data;

  always_comb begin
    rdb_valid_o = 1'b0;
    wr_done_valid_o = 1'b0;
    wr_done_o = '{slot: access_slot, error: 1'b0};
    snoop_push_valid_o = 1'b0;
    late_o = '0;
    late_o.rdb_slot = access_slot;
    late_o.evb_data_idx = vb_token_idx_i;
    late_o.snoop_push_idx = op_i.snoop_op.idx;
    late_o.snoop_push_uqid = op_i.snoop_op.uqid;
    if (op_valid_i) begin
      if (do_read) begin
        rdb_valid_o = 1'b1;
      end
      if (do_write) begin
        wr_done_valid_o = 1'b1;
      end
      if (fill_op || error_op) begin
        rdb_valid_o = op_i.tracker_op.primary_valid && !op_i.tracker_op.primary.is_write;
        late_o.rdb_from_fill = 1'b1;
        late_o.rdb_slot = op_i.tracker_op.primary.slot;
        late_o.rdb_error = error_op;
        wr_done_valid_o = op_i.tracker_op.primary_valid && op_i.tracker_op.primary.is_write;
        wr_done_o = '{slot: op_i.tracker_op.primary.slot, error: error_op};
      end
      if (op_i.snoop && (snoop_data_src == SNP_DATA_BANK)) begin
        snoop_push_valid_o = 1'b1;
      end
      if (op_i.tracker && (tracker_kind == TOP_SNOOP) && op_i.tracker_op.snoop_data) begin
        snoop_push_valid_o = 1'b1;
        late_o.snoop_push_idx = op_i.tracker_op.snoop_idx;
        late_o.snoop_push_uqid = op_i.tracker_op.snoop_uqid;
        late_o.snoop_push_bogus = !op_i.tracker_op.allocated;
      end
    end
  end

  // Walk answer
  assign walk_done_valid_o = op_valid_i && op_i.walk;
  assign walk_retry_o = walk_retry;

  // Statistics, new accelerator operations only
  always_comb begin
    stat_o = '0;
    stat_o[STAT_READ_HIT] = op_valid_i && op_i.read && do_read;
    stat_o[STAT_READ_MISS] = op_valid_i && op_i.read && !do_read;
    stat_o[STAT_WRITE_HIT] = op_valid_i && op_i.write && do_write;
    stat_o[STAT_WRITE_MISS] = op_valid_i && op_i.write && !do_write;
  end

  // Result register, applied by the tracker at the end of s4
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      result_q     <= '0;
      evict_take_q <= 1'b0;
      done_kind_q  <= TOP_FILL;
      done_write_q <= 1'b0;
    end else begin
      result_q     <= result;
      evict_take_q <= evict_take;
      if (result.done_valid) begin
        done_kind_q <= tracker_kind;
        done_write_q <= op_i.tracker_op.primary_valid && op_i.tracker_op.primary.is_write &&
            (tracker_kind != TOP_GRANT) && (tracker_kind != TOP_SNOOP);
      end
    end
  end

  assign result_o = result_q;
  assign evict_token_take_o = evict_take_q;

endmodule
