// Tag pipeline unit testbench

module chx_tag_pipe_tb;
  import chx_pkg::*;

  parameter int unsigned BANK = 0;
  parameter int unsigned CYCLES = 20000;

  localparam int unsigned PoolSets = 4;
  localparam int unsigned PoolTags = 12;
  localparam int unsigned Slots = 64;
  localparam int unsigned VbFirst = BANK * VB_BANK_ENTRIES;
  localparam int unsigned DrainLimit = 20000;
  localparam int unsigned StallLimit = 3000;
  localparam tag_t TagBase = 32'h0000_1000;

  typedef enum int {
    OP_NONE,
    OP_READ,
    OP_WRITE,
    OP_SNOOP,
    OP_TRACKER,
    OP_WALK
  } op_kind_e;

  typedef struct {
    op_kind_e        kind;
    line_op_t        new_op;
    trk_idx_t        token;
    snp_op_t         snoop;
    trk_op_t         tracker;
    walk_op_t        walk;
    logic [WAYS-1:0] locked;
    longint          grant_cycle;
  } pipe_op_t;

  typedef struct packed {
    logic        is_snoop;
    op_ref_t     op;
    snp_idx_t    snoop_idx;
    snp_opcode_e snoop_opcode;
    uqid_t       snoop_uqid;
    logic        snoop_data;
    go_state_e   snoop_state;
  } item_t;

  typedef struct {
    bit              used;
    bit              live;
    line_addr_t      line;
    trk_kind_e       kind;
    d2h_req_opcode_e opcode;
    region_mode_e    mode;
    bit              allocated;
    way_idx_t        way;
    op_ref_t         primary;
    bit              vb_valid;
    vb_idx_t         vb_idx;
    longint          grant_due;
    longint          data_due;
    bit              granted;
    bit              error;
    go_state_e       grant_state;
    go_state_e       fill_state;
    bit              data_expected;
    bit              data_arrived;
    line_data_t      fill_data;
    bit              completion_issued;
    bit              completion_done;
    bit              upgrade_lost;
    bit              op_in_flight;
    trk_op_t         in_flight;
    int              kept_snoops;
    longint          retry_due;
    longint          evict_due;
  } entry_t;

  typedef struct {
    longint     due;
    slot_t      slot;
    logic       error;
    line_data_t data;
  } rdb_expect_t;

  typedef struct {
    vb_idx_t    idx;
    line_data_t data;
  } vb_expect_t;

  typedef struct {
    bit         valid;
    bit         dirty;
    bit         stale;
    bit         data_arrived;
    line_data_t data;
  } vb_entry_t;

  // Clock, reset and the unit
  `include "chx_tag_pipe_dut.svh"

  logic wdb_grant_enable;

  chx_data_array u_data_array (
      .clk_i             (clk),
      .rst_ni            (rst_n),
      .bank_dat_cmd_i    (bank_dat_cmd),
      .dat_bank_rd_data_o(dat_bank_rd_data)
  );

  // The accelerator port grants its write data buffer read port from the request in the same cycle
  assign axi_bank_wdb_gnt = bank_axi_wdb_req && wdb_grant_enable;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // Knobs
  string test_name;
  int unsigned read_percent;
  int unsigned write_percent;
  int unsigned snoop_percent;
  int unsigned partial_percent;
  int unsigned token_percent;
  int unsigned wdb_percent;
  int unsigned snoop_ready_percent;
  int unsigned snoop_wait_limit;
  int unsigned min_data_held;
  int unsigned snoop_wait;
  int unsigned max_snoop_wait;
  int unsigned max_data_held;
  int unsigned resource_percent;
  int unsigned error_percent;
  int unsigned go_i_percent;
  int unsigned policy;
  int unsigned mixed_modes;
  int unsigned drains;
  longint reset_at;
  int trace_set;
  int unsigned kept_tail;
  int trace_entry;
  longint trace_from;

  // Counters
  longint cycle;
  int unsigned errors;
  longint last_progress;
  int unsigned count_read_hits;
  int unsigned count_read_misses;
  int unsigned count_write_hits;
  int unsigned count_write_misses;
  int unsigned count_snoops;
  int unsigned count_snoop_data;
  int unsigned count_deferred;
  int unsigned count_victim_snoops;
  int unsigned count_answered_snoops;
  int unsigned count_evictions;
  int unsigned count_waits;
  int unsigned count_joins;
  int unsigned count_upgrades;
  int unsigned count_upgrade_lost;
  int unsigned count_fills;
  int unsigned count_replays;
  int unsigned count_walk_evictions;
  int unsigned count_walk_retries;
  int unsigned count_merges;
  int unsigned count_resets;

  // Reference copy of the bank
  way_state_e ref_state[BANK_SETS][WAYS];
  tag_t ref_tag[BANK_SETS][WAYS];
  line_data_t ref_data[BANK_SETS][WAYS];

  // Tracker model
  entry_t entry[TRK_ENTRIES];
  item_t entry_list[TRK_ENTRIES][$];
  bit token_offered;
  trk_idx_t token_index;
  bit evict_token_offered;
  trk_idx_t evict_token_index;

  // Victim buffer model
  vb_entry_t vb[VB_BANK_ENTRIES];

  // Accelerator port model
  bit read_busy[Slots];
  line_addr_t read_line[Slots];
  bit write_busy[Slots];
  line_addr_t write_line[Slots];
  wdb_word_t wdb[Slots];

  // Snoop engine model
  bit snoop_busy[SNP_ENTRIES];
  bit snoop_result_due[SNP_ENTRIES];
  bit snoop_data_due[SNP_ENTRIES];
  bit snoop_data_known[SNP_ENTRIES];
  line_data_t snoop_data_expected[SNP_ENTRIES];

  // Pipeline shadow and expectations
  pipe_op_t pipe_s2;
  pipe_op_t pipe_s3;
  int cam_entry_s2;
  int cam_entry_s3;
  logic [WAYS-1:0] locked_s2;

  // Result of the previous resolve, now in the unit's result register
  rsv_trk_t expected_registered;
  string expected_registered_what;
  bit evict_offer_usable;
  rdb_expect_t rdb_expected[$];
  wr_done_t wr_done_expected[$];
  snp_result_t snoop_result_expected[$];
  vb_expect_t vb_data_expected[$];
  bit walk_expected[$];
  stat_events_t stat_expected[$];
  logic merge_row_valid[2];
  logic [DATA_ROW_W-1:0] merge_row[2];

  // Allocation turn: entries that wait for a resource, the holder and the held set
  bit model_waiter[TRK_ENTRIES];
  bit model_turn_valid;
  int model_turn;
  int model_turn_last;
  bit model_hold_valid;
  bank_set_t model_hold_set;
  bit model_hold_line[WAYS];
  tag_t model_hold_tag[WAYS];
  bit model_hold_evict;
  bit model_hold_vb;
  bit turn_lack_evict;
  bit turn_lack_vb;
  bit turn_line[WAYS];
  tag_t turn_tag[WAYS];
  bit model_turn_valid_q1;
  int model_turn_q1;
  bit turn_access;
  int turn_owner;
  bit turn_resource_wait;
  bit turn_holder;
  bit turn_no_way;
  bank_set_t turn_set;
  longint count_refusals;

  // Drain sequencing
  int drain_phase;
  int drains_done;
  longint drain_start;
  walk_op_t walk_todo[$];
  walk_op_t walk_sent[$];
  int walk_issued;

  // Hit stream phase
  int hit_phase;
  int hit_stream_left;
  int hit_stream_grants;
  int hit_stream_cycles;
  int hit_stream_rdb;
  line_addr_t hit_lines[$];

  // Helpers
  function automatic line_data_t random_line();
    line_data_t data;
    for (int unsigned word = 0; word < LINE_W / 32; word++) begin
      data[word*32+:32] = $urandom();
    end
    return data;
  endfunction

  function automatic bit chance(int unsigned percent);
    return $urandom_range(99) < percent;
  endfunction

  task automatic fail(string message);
    errors++;
    if (errors <= 20) $error("cycle %0d: %s", cycle, message);
  endtask

  function automatic bank_set_t pool_set(int unsigned index);
    case (index)
      0: return bank_set_t'(3);
      1: return bank_set_t'(8);
      2: return bank_set_t'(9);
      default: return bank_set_t'(77);
    endcase
  endfunction

  function automatic line_addr_t make_line(tag_t tag, bank_set_t set);
    return {tag, set, BANK[0]};
  endfunction

  function automatic line_addr_t pool_line(int unsigned set_index, int unsigned tag_index);
    return make_line(TagBase + tag_t'(tag_index), pool_set(set_index));
  endfunction

  function automatic region_mode_e mode_of(line_addr_t line);
    int unsigned tag_index;
    tag_index = int'(line_tag(line) - TagBase);
    if (mixed_modes == 0) return MODE_WB;
    if (tag_index == 8 || tag_index == 9) return MODE_RSO;
    if (tag_index == 10) return MODE_STREAM;
    return MODE_WB;
  endfunction

  function automatic bit stable(way_state_e state);
    return state == WAY_S || state == WAY_E || state == WAY_M;
  endfunction

  function automatic way_state_e from_go(go_state_e state);
    case (state)
      GO_S: return WAY_S;
      GO_E: return WAY_E;
      GO_M: return WAY_M;
      default: return WAY_I;
    endcase
  endfunction

  function automatic go_state_e to_go(way_state_e state);
    case (state)
      WAY_S:   return GO_S;
      WAY_E:   return GO_E;
      WAY_M:   return GO_M;
      default: return GO_I;
    endcase
  endfunction

  function automatic line_data_t merge(line_data_t old_data, wdb_word_t word);
    line_data_t result;
    for (int unsigned index = 0; index < LINE_BYTES; index++) begin
      result[index*8+:8] = word.strb[index] ? word.data[index*8+:8] : old_data[index*8+:8];
    end
    return result;
  endfunction

  // Clean-victim policy: message, opcode, data
  task automatic victim_plan(input way_state_e state, output bit message,
                             output d2h_req_opcode_e opcode, output bit data);
    message = 0;
    data = 0;
    opcode = D2H_CLEAN_EVICT_ND;
    if (state == WAY_M) begin
      message = 1;
      data = 1;
      opcode = D2H_DIRTY_EVICT;
    end else if (state == WAY_E && cfg.clean_policy == CLEAN_E_DATA) begin
      message = 1;
      data = 1;
      opcode = D2H_CLEAN_EVICT;
    end else if ((state == WAY_E || state == WAY_S) && cfg.clean_policy != CLEAN_SILENT) begin
      message = 1;
    end
  endtask

  // Snoop table on a settled state: response, next state, data
  task automatic snoop_answer(input snp_opcode_e opcode, input way_state_e state,
                              output d2h_rsp_opcode_e response, output way_state_e next,
                              output bit data);
    response = RSP_I_HIT_I;
    next = WAY_I;
    data = 0;
    if (state == WAY_S) begin
      if (opcode == SNP_DATA) begin
        response = RSP_S_HIT_SE;
        next = WAY_S;
      end else if (opcode == SNP_CUR) begin
        response = RSP_V_HIT_V;
        next = WAY_S;
      end else begin
        response = RSP_I_HIT_SE;
      end
    end else if (state == WAY_E) begin
      if (opcode == SNP_DATA) begin
        response = RSP_S_HIT_SE;
        next = WAY_S;
      end else if (opcode == SNP_CUR) begin
        response = RSP_V_HIT_V;
        next = WAY_E;
      end else begin
        response = RSP_I_HIT_SE;
      end
    end else if (state == WAY_M) begin
      data = 1;
      if (opcode == SNP_DATA) begin
        response = RSP_S_FWD_M;
        next = WAY_S;
      end else if (opcode == SNP_CUR) begin
        response = RSP_V_FWD_V;
        next = WAY_M;
      end else begin
        response = RSP_I_FWD_M;
      end
    end
  endtask

  // Tracker model queries
  function automatic int live_entry(line_addr_t line);
    for (int index = 0; index < TRK_ENTRIES; index++) begin
      if (entry[index].live && entry[index].line == line) return index;
    end
    return -1;
  endfunction

  function automatic int free_entries();
    int count = 0;
    for (int index = 0; index < TRK_ENTRIES; index++) begin
      if (!entry[index].used) count++;
    end
    return count;
  endfunction

  function automatic int writes_counted(int index);
    int count = 0;
    if (entry[index].op_in_flight && entry[index].in_flight.kind == TOP_REPLAY &&
        entry[index].in_flight.primary.is_write)
      count++;
    if (entry[index].primary.is_write && !entry[index].completion_done &&
        (entry[index].kind == TRK_OWN || entry[index].kind == TRK_UPGRADE))
      count++;
    for (int position = 0; position < entry_list[index].size(); position++) begin
      if (!entry_list[index][position].is_snoop && entry_list[index][position].op.is_write)
        count++;
    end
    return count;
  endfunction

  function automatic bit writes_waiting(int index);
    return writes_counted(index) != 0;
  endfunction

  function automatic trk_match_t entry_match(int index);
    trk_match_t match;
    match = '0;
    if (index < 0) return match;
    match.hit = 1'b1;
    match.idx = trk_idx_t'(index);
    match.kind = entry[index].kind;
    match.granted = entry[index].granted;
    match.grant_state = entry[index].grant_state;
    match.data_here = entry[index].completion_done && entry[index].kept_snoops == 0;
    match.allocated = entry[index].allocated;
    match.way = entry[index].way;
    match.vb_valid = entry[index].vb_valid;
    match.vb_idx = entry[index].vb_idx;
    match.writes_waiting = writes_waiting(index);
    match.writes_single = writes_counted(index) == 1;
    match.completion_done = entry[index].completion_done;
    match.snoop_queued = (entry[index].kept_snoops - int'(entry[index].op_in_flight &&
                                                         entry[index].in_flight.kind == TOP_SNOOP)) > 0;
    match.mode = entry[index].mode;
    return match;
  endfunction

  function automatic logic [WAYS-1:0] locked_ways_of(line_addr_t line);
    logic [WAYS-1:0] locked = '0;
    for (int index = 0; index < TRK_ENTRIES; index++) begin
      if (entry[index].live && entry[index].allocated && line_bank_set(
              entry[index].line
          ) == line_bank_set(
              line
          )) begin
        locked[entry[index].way] = 1'b1;
      end
    end
    return locked;
  endfunction

  function automatic void clear_entry(int index);
    entry[index].used = 0;
    entry[index].live = 0;
    entry[index].line = '0;
    entry[index].kind = TRK_READ;
    entry[index].opcode = D2H_RD_SHARED;
    entry[index].mode = MODE_WB;
    entry[index].allocated = 0;
    entry[index].way = '0;
    entry[index].primary = '0;
    entry[index].vb_valid = 0;
    entry[index].vb_idx = '0;
    entry[index].grant_due = 0;
    entry[index].data_due = 0;
    entry[index].granted = 0;
    entry[index].error = 0;
    entry[index].grant_state = GO_I;
    entry[index].fill_state = GO_I;
    entry[index].data_expected = 0;
    entry[index].data_arrived = 0;
    entry[index].fill_data = '0;
    entry[index].completion_issued = 0;
    entry[index].completion_done = 0;
    entry[index].upgrade_lost = 0;
    entry[index].op_in_flight = 0;
    entry[index].in_flight = '0;
    entry[index].kept_snoops = 0;
    entry[index].retry_due = 0;
    entry[index].evict_due = 0;
    entry_list[index].delete();
  endfunction

  function automatic pipe_op_t empty_op();
    pipe_op_t op;
    op.kind = OP_NONE;
    op.new_op = '0;
    op.token = '0;
    op.snoop = '0;
    op.tracker = '0;
    op.walk = '0;
    op.locked = '0;
    op.grant_cycle = 0;
    return op;
  endfunction

  function automatic item_t op_item(op_ref_t op);
    item_t item;
    item = '0;
    item.op = op;
    return item;
  endfunction

  // Schedule the host's answer to a request
  function automatic void start_request(int index);
    int unsigned roll;
    entry[index].granted = 0;
    entry[index].error = 0;
    entry[index].data_arrived = 0;
    entry[index].completion_issued = 0;
    entry[index].completion_done = 0;
    entry[index].upgrade_lost = 0;
    entry[index].grant_due = cycle + $urandom_range(60, 3);
    entry[index].data_due = cycle + $urandom_range(60, 3);
    entry[index].fill_data = random_line();
    roll = $urandom_range(99);
    case (entry[index].opcode)
      D2H_RD_SHARED: begin
        entry[index].data_expected = 1;
        if (roll < error_percent) entry[index].grant_state = GO_ERR;
        else if (roll >= 100 - go_i_percent) entry[index].grant_state = GO_I;
        else if (roll < 50) entry[index].grant_state = GO_S;
        else entry[index].grant_state = GO_E;
      end
      D2H_RD_OWN: begin
        entry[index].data_expected = 1;
        if (roll < error_percent) entry[index].grant_state = GO_ERR;
        else if (roll < 55) entry[index].grant_state = GO_E;
        else entry[index].grant_state = GO_M;
      end
      D2H_RD_OWN_NO_DATA: begin
        entry[index].data_expected = 0;
        entry[index].grant_state   = (roll < error_percent) ? GO_ERR : GO_E;
      end
      default: begin
        entry[index].data_expected = 0;
        entry[index].grant_state   = GO_I;
      end
    endcase
    entry[index].fill_state = entry[index].grant_state;
  endfunction

  // Reset every model
  task automatic reset_models();
    for (int set = 0; set < BANK_SETS; set++) begin
      for (int way = 0; way < WAYS; way++) begin
        ref_state[set][way] = WAY_I;
        ref_tag[set][way]   = '0;
        ref_data[set][way]  = '0;
      end
    end
    for (int index = 0; index < TRK_ENTRIES; index++) clear_entry(index);
    for (int index = 0; index < VB_BANK_ENTRIES; index++) vb[index] = '{default: '0};
    for (int index = 0; index < Slots; index++) begin
      read_busy[index]  = 0;
      write_busy[index] = 0;
    end
    for (int index = 0; index < SNP_ENTRIES; index++) begin
      snoop_busy[index] = 0;
      snoop_result_due[index] = 0;
      snoop_data_due[index] = 0;
      snoop_data_known[index] = 0;
    end
    pipe_s2 = empty_op();
    pipe_s3 = empty_op();
    cam_entry_s2 = -1;
    cam_entry_s3 = -1;
    locked_s2 = '0;
    expected_registered = '0;
    expected_registered_what = "";
    rdb_expected.delete();
    wr_done_expected.delete();
    snoop_result_expected.delete();
    vb_data_expected.delete();
    walk_expected.delete();
    stat_expected.delete();
    merge_row_valid[0] = 0;
    merge_row_valid[1] = 0;
    token_offered = 0;
    evict_token_offered = 0;
    for (int index = 0; index < TRK_ENTRIES; index++) model_waiter[index] = 0;
    model_turn_valid = 0;
    model_turn = 0;
    model_turn_last = -1;
    model_hold_valid = 0;
    model_hold_evict = 0;
    model_hold_vb = 0;
    model_turn_valid_q1 = 0;
    model_turn_q1 = 0;
    turn_access = 0;
    drain_phase = 0;
    walk_todo.delete();
    walk_sent.delete();
    hit_lines.delete();
    hit_phase = 0;
  endtask

  task automatic drive_idle();
    axi_bank_rd_valid <= 1'b0;
    axi_bank_wr_valid <= 1'b0;
    snp_bank_valid <= 1'b0;
    trk_bank_op_valid <= 1'b0;
    ctl_bank_walk_valid <= 1'b0;
    trk_bank_token_valid <= 1'b0;
    trk_bank_evict_token_valid <= 1'b0;
    evb_bank_token_valid <= 1'b0;
    trk_bank_match <= '0;
    evb_bank_dirty <= '0;
    evb_bank_stale <= '0;
    hif_bank_snp_data_ready <= 1'b0;
    wdb_grant_enable <= 1'b0;
  endtask

  // Compare the unit's tracker result with the expected one
  task automatic compare_result(rsv_trk_t expected, rsv_trk_t actual, string what);
    bit bad;
    bad = 0;
    if (expected.release_valid != actual.release_valid ||
        (expected.release_valid && expected.release_idx != actual.release_idx))
      bad = 1;
    if (expected.join_valid != actual.join_valid ||
        (expected.join_valid && (expected.join_idx != actual.join_idx ||
                                 expected.join_op != actual.join_op ||
                                 expected.join_mode != actual.join_mode)))
      bad = 1;
    if (expected.request_valid != actual.request_valid ||
        (expected.request_valid && (expected.request_idx != actual.request_idx ||
            expected.request_opcode != actual.request_opcode ||
            expected.request_line != actual.request_line ||
            expected.request_op != actual.request_op ||
            expected.request_mode != actual.request_mode ||
            expected.request_allocated != actual.request_allocated ||
            (expected.request_allocated && expected.request_way != actual.request_way))))
      bad = 1;
    if (expected.wait_valid != actual.wait_valid ||
        (expected.wait_valid && (expected.wait_idx != actual.wait_idx ||
            expected.wait_op != actual.wait_op || expected.wait_line != actual.wait_line ||
            expected.wait_mode != actual.wait_mode ||
            expected.wait_resource != actual.wait_resource)))
      bad = 1;
    if (expected.evict_valid != actual.evict_valid ||
        (expected.evict_valid && (expected.evict_idx != actual.evict_idx ||
            expected.evict_opcode != actual.evict_opcode ||
            expected.evict_line != actual.evict_line ||
            expected.evict_vb_valid != actual.evict_vb_valid ||
            (expected.evict_vb_valid && expected.evict_vb_idx != actual.evict_vb_idx))))
      bad = 1;
    if (expected.done_valid != actual.done_valid ||
        (expected.done_valid && expected.done_idx != actual.done_idx))
      bad = 1;
    if (expected.snoop_valid != actual.snoop_valid ||
        (expected.snoop_valid && (expected.snoop_trk_idx != actual.snoop_trk_idx ||
            expected.snoop_idx != actual.snoop_idx ||
            expected.snoop_opcode != actual.snoop_opcode ||
            expected.snoop_uqid != actual.snoop_uqid ||
            expected.snoop_data != actual.snoop_data ||
            expected.snoop_state != actual.snoop_state)))
      bad = 1;
    if (expected.snoop_done_valid != actual.snoop_done_valid ||
        (expected.snoop_done_valid && expected.snoop_done_idx != actual.snoop_done_idx))
      bad = 1;
    if (expected.upgrade_lost_valid != actual.upgrade_lost_valid ||
        (expected.upgrade_lost_valid && expected.upgrade_lost_idx != actual.upgrade_lost_idx))
      bad = 1;
    if (bad) begin
      fail($sformatf(
           "%s: tracker result differs\n  expected %p\n  actual   %p", what, expected, actual));
    end
  endtask

  // Expect an eviction of way victim in set, or report why none can be made
  task automatic expect_victim(input bank_set_t set, input way_idx_t way, inout rsv_trk_t expected,
                               output bit message, output bit data);
    d2h_req_opcode_e opcode;
    victim_plan(ref_state[set][way], message, opcode, data);
    if (message) begin
      expected.evict_valid = 1;
      expected.evict_idx = trk_bank_evict_token_idx;
      expected.evict_opcode = opcode;
      expected.evict_line = make_line(ref_tag[set][way], set);
      expected.evict_vb_valid = data;
      expected.evict_vb_idx = evb_bank_token_idx;
      count_evictions++;
      if (data) vb_data_expected.push_back('{idx: evb_bank_token_idx, data: ref_data[set][way]});
    end
  endtask

  // Accelerator operation in resolve, new or replayed
  task automatic resolve_access(pipe_op_t op, inout rsv_trk_t expected);
    bit is_new;
    bit is_write;
    slot_t slot;
    region_mode_e mode;
    trk_idx_t owner;
    line_addr_t line;
    bank_set_t set;
    tag_t tag;
    int match_entry;
    int hit;
    op_ref_t reference;
    logic [WAYS-1:0] locked;
    bit any_free;
    bit any_valid;
    bit missing;
    bit message;
    bit data;
    d2h_req_opcode_e opcode;
    stat_events_t stat;
    bit holder;
    bit own_way;
    bit refused;
    int chosen;

    is_new = op.kind != OP_TRACKER;
    is_write = is_new ? (op.kind == OP_WRITE) : op.tracker.primary.is_write;
    slot = is_new ? op.new_op.slot : op.tracker.primary.slot;
    mode = is_new ? op.new_op.mode : op.tracker.mode;
    owner = is_new ? op.token : op.tracker.idx;
    line = is_new ? op.new_op.line : op.tracker.line;
    set = line_bank_set(line);
    tag = line_tag(line);
    reference = '{is_write: is_write, slot: slot};
    match_entry = live_entry(line);
    if (!is_new && match_entry == int'(op.tracker.idx)) match_entry = -1;
    hit = -1;
    for (int way = WAYS - 1; way >= 0; way--) begin
      if (ref_state[set][way] != WAY_I && ref_tag[set][way] == tag) hit = way;
    end
    stat = '0;
    if (!is_new) count_replays++;
    holder = !is_new && model_turn_valid && int'(op.tracker.idx) == model_turn;
    own_way = !is_new && op.tracker.allocated && ref_state[set][op.tracker.way] == WAY_I;
    refused = 0;
    turn_access = 1;
    turn_owner = int'(owner);
    turn_holder = holder;
    turn_resource_wait = 0;
    turn_no_way = 0;
    turn_lack_evict = 0;
    turn_lack_vb = 0;
    turn_set = set;

    if (match_entry >= 0) begin
      // Queue behind the live entry
      expected.join_valid = 1;
      expected.join_idx = trk_idx_t'(match_entry);
      expected.join_op = reference;
      expected.join_mode = mode;
      if (is_new) begin
        expected.release_valid = 1;
        expected.release_idx   = owner;
      end else begin
        expected.done_valid = 1;
        expected.done_idx   = owner;
      end
      count_joins++;
    end else if (hit >= 0 && !stable(ref_state[set][hit])) begin
      expected.wait_valid = 1;
      expected.wait_idx = owner;
      expected.wait_op = reference;
      expected.wait_line = line;
      expected.wait_mode = mode;
      count_waits++;
    end else if (is_write && mode != MODE_WB) begin
      // Uncached write drops any local copy
      if (hit >= 0) ref_state[set][hit] = WAY_I;
      expected.request_valid = 1;
      expected.request_idx = owner;
      expected.request_opcode = D2H_WR_INV;
      expected.request_line = line;
      expected.request_op = reference;
      expected.request_mode = mode;
      expected.request_allocated = 0;
    end else if (hit >= 0) begin
      if (!is_write) begin
        rdb_expected.push_back('{due: cycle + 2, slot: slot, error: 1'b0,
                               data: ref_data[set][hit]});
        stat[STAT_READ_HIT] = 1'b1;
        count_read_hits++;
      end else if (ref_state[set][hit] == WAY_S) begin
        ref_state[set][hit] = WAY_SU;
        expected.request_valid = 1;
        expected.request_idx = owner;
        expected.request_opcode = D2H_RD_OWN_NO_DATA;
        expected.request_line = line;
        expected.request_op = reference;
        expected.request_mode = mode;
        expected.request_allocated = 1;
        expected.request_way = way_idx_t'(hit);
        count_upgrades++;
      end else begin
        ref_data[set][hit]  = merge(ref_data[set][hit], wdb[slot]);
        ref_state[set][hit] = WAY_M;
        wr_done_expected.push_back('{slot: slot, error: 1'b0});
        stat[STAT_WRITE_HIT] = 1'b1;
        count_write_hits++;
        if (wdb[slot].strb != '1) count_merges++;
      end
      if (!is_write || ref_state[set][hit] == WAY_M) begin
        if (is_new) begin
          expected.release_valid = 1;
          expected.release_idx   = owner;
        end else begin
          expected.done_valid = 1;
          expected.done_idx   = owner;
        end
      end
    end else if (mode == MODE_STREAM) begin
      expected.request_valid = 1;
      expected.request_idx = owner;
      expected.request_opcode = D2H_RD_SHARED;
      expected.request_line = line;
      expected.request_op = reference;
      expected.request_mode = mode;
      expected.request_allocated = 0;
    end else begin
      // Miss with a way: check the unit's victim choice for legality
      locked = op.locked;
      if (!is_new && op.tracker.allocated) locked[op.tracker.way] = 1'b0;
      if (own_way) locked = ~(WAYS'(1) << op.tracker.way);
      any_free  = 0;
      any_valid = 0;
      missing   = 0;
      for (int way = 0; way < WAYS; way++) begin
        if (!locked[way] && ref_state[set][way] == WAY_I) any_free = 1;
        if (!locked[way] && stable(ref_state[set][way])) begin
          any_valid = 1;
          victim_plan(ref_state[set][way], message, opcode, data);
          if ((message && !evict_offer_usable) || (data && !evb_bank_token_valid)) begin
            missing = 1;
          end
        end
      end
      turn_no_way = !any_free && !any_valid;
      for (int way = 0; way < WAYS; way++) begin
        turn_line[way] = ref_state[set][way] != WAY_I;
        turn_tag[way]  = ref_tag[set][way];
      end

      // The turn refuses what its holder was found to lack, judged on the unit's victim
      chosen = int'(u_dut.u_resolve.victim_way);
      if (!turn_no_way) begin
        victim_plan(ref_state[set][chosen], message, opcode, data);
        refused = model_turn_valid && !holder && !own_way &&
            ((model_hold_valid && set == model_hold_set) || (model_hold_evict && message) ||
             (model_hold_vb && data));
        turn_lack_evict = message && !evict_offer_usable;
        turn_lack_vb = data && !evb_bank_token_valid;
      end
      if (u_dut.u_resolve.result.request_valid && u_dut.u_resolve.result.request_allocated) begin
        int victim;
        victim = int'(u_dut.u_resolve.result.request_way);
        if (refused) fail("allocation of what the turn holder lacks");
        if (locked[victim]) fail("victim is a locked way");
        if (any_free && ref_state[set][victim] != WAY_I)
          fail("victim is valid while an invalid way is free");
        if (!any_free && !stable(ref_state[set][victim])) fail("victim is not a settled way");
        victim_plan(ref_state[set][victim], message, opcode, data);
        if ((message && !evict_offer_usable) || (data && !evb_bank_token_valid)) begin
          fail("victim taken without its tracker or victim buffer entry");
        end
        expect_victim(set, way_idx_t'(victim), expected, message, data);
        ref_state[set][victim] = WAY_FP;
        ref_tag[set][victim] = tag;
        expected.request_valid = 1;
        expected.request_idx = owner;
        expected.request_opcode = is_write ? D2H_RD_OWN : D2H_RD_SHARED;
        expected.request_line = line;
        expected.request_op = reference;
        expected.request_mode = mode;
        expected.request_allocated = 1;
        expected.request_way = way_idx_t'(victim);
      end else begin
        if (refused) begin
          if (locked[chosen]) fail("refused victim is a locked way");
          if (any_free && ref_state[set][chosen] != WAY_I)
            fail("refused victim is valid while an invalid way was free");
          count_refusals++;
        end else if (any_free || (any_valid && !missing)) begin
          if (!u_dut.u_resolve.result.wait_valid) fail("miss neither allocated nor waited");
          else if (any_free) fail("miss waited while an invalid way was free");
        end
        expected.wait_valid = 1;
        expected.wait_idx = owner;
        expected.wait_op = reference;
        expected.wait_line = line;
        expected.wait_mode = mode;
        expected.wait_resource = 1;
        turn_resource_wait = 1;
        count_waits++;
      end
    end

    if (is_new) begin
      if (!is_write && !stat[STAT_READ_HIT]) begin
        stat[STAT_READ_MISS] = 1'b1;
        count_read_misses++;
      end
      if (is_write && !stat[STAT_WRITE_HIT]) begin
        stat[STAT_WRITE_MISS] = 1'b1;
        count_write_misses++;
      end
      stat_expected.push_back(stat);
    end
  endtask

  // Snoop in resolve
  task automatic resolve_snoop(pipe_op_t op, inout rsv_trk_t expected);
    line_addr_t line;
    bank_set_t set;
    tag_t tag;
    int match_entry;
    int hit;
    trk_match_t match;
    d2h_rsp_opcode_e response;
    way_state_e next;
    way_state_e found;
    way_state_e effective;
    bit data;
    bit owned;
    snp_result_t result;
    vb_snoop_t victim_snoop;
    bit victim_snoop_valid;

    line = op.snoop.line;
    set = line_bank_set(line);
    tag = line_tag(line);
    match_entry = live_entry(line);
    match = entry_match(match_entry);
    hit = -1;
    for (int way = WAYS - 1; way >= 0; way--) begin
      if (ref_state[set][way] != WAY_I && ref_tag[set][way] == tag) hit = way;
    end
    result = '{idx: op.snoop.idx, opcode: RSP_I_HIT_I, data_src: SNP_DATA_NONE, deferred: 1'b0};
    victim_snoop_valid = 0;
    victim_snoop = '0;
    owned = match.mode == MODE_WB && (match.grant_state == GO_E || match.grant_state == GO_M);
    count_snoops++;

    if (match.hit && match.kind == TRK_EVICT) begin
      // An answered eviction has left the line: RspIHitI, and the victim is not touched
      if (match.vb_valid && match.granted) count_answered_snoops++;
      if (match.vb_valid && !match.granted) begin
        int slot;
        slot = int'(match.vb_idx) - VbFirst;
        victim_snoop_valid = 1;
        victim_snoop = '{
            idx: match.vb_idx,
            snoop_idx: op.snoop.idx,
            snoop_uqid: op.snoop.uqid,
            opcode: op.snoop.opcode
        };
        count_victim_snoops++;
        if (!vb[slot].stale) begin
          snoop_answer(op.snoop.opcode, vb[slot].dirty ? WAY_M : WAY_E, response, next, data);
          result.opcode   = response;
          result.data_src = data ? SNP_DATA_VB : SNP_DATA_NONE;
          if (vb[slot].dirty && op.snoop.opcode != SNP_CUR) vb[slot].stale = 1;
          if (!vb[slot].dirty && op.snoop.opcode == SNP_INV) vb[slot].stale = 1;
        end
      end
    end else if (match.hit && match.granted && (!match.data_here || (owned && match.writes_waiting))) begin
      // Answer from the grant and leave the rest to the tracker
      if (owned && (match.writes_waiting || (!match.data_here &&
          (match.kind == TRK_OWN || match.kind == TRK_UPGRADE)))) begin
        effective = WAY_M;
      end else begin
        effective = from_go(match.grant_state);
        if (effective == WAY_E && match.mode != MODE_WB) effective = WAY_S;
      end
      snoop_answer(op.snoop.opcode, effective, response, next, data);
      result.opcode = response;
      result.data_src = data ? SNP_DATA_FILL : SNP_DATA_NONE;
      result.deferred = 1;
      expected.snoop_valid = 1;
      expected.snoop_trk_idx = trk_idx_t'(match_entry);
      expected.snoop_idx = op.snoop.idx;
      expected.snoop_opcode = op.snoop.opcode;
      expected.snoop_uqid = op.snoop.uqid;
      expected.snoop_data = data;
      expected.snoop_state = to_go(next);
      count_deferred++;
    end else if (match.hit && (match.kind == TRK_WRINV ||
                 (!match.granted && (match.kind == TRK_READ || match.kind == TRK_OWN)))) begin
      result.opcode = RSP_I_HIT_I;
    end else begin
      found = WAY_I;
      if (hit >= 0) begin
        found = ref_state[set][hit];
        if (found == WAY_SU) found = WAY_S;
        if (found == WAY_FP) found = WAY_I;
      end
      snoop_answer(op.snoop.opcode, found, response, next, data);
      result.opcode = response;
      if (data) begin
        result.data_src = SNP_DATA_BANK;
        snoop_data_expected[op.snoop.idx] = ref_data[set][hit];
        snoop_data_known[op.snoop.idx] = 1;
      end
      if (found != WAY_I && next != found) begin
        if (ref_state[set][hit] == WAY_SU) begin
          ref_state[set][hit] = WAY_FP;
          if (match.hit) begin
            expected.upgrade_lost_valid = 1;
            expected.upgrade_lost_idx   = trk_idx_t'(match_entry);
            count_upgrade_lost++;
          end
        end else begin
          ref_state[set][hit] = next;
        end
      end
    end

    if (result.data_src != SNP_DATA_NONE) count_snoop_data++;
    snoop_result_expected.push_back(result);
    if (bank_evb_snoop_valid != victim_snoop_valid ||
        (victim_snoop_valid && bank_evb_snoop != victim_snoop)) begin
      fail($sformatf(
           "victim buffer snoop differs: expected %0d %p, actual %0d %p",
           victim_snoop_valid,
           victim_snoop,
           bank_evb_snoop_valid,
           bank_evb_snoop
           ));
    end
  endtask

  // Tracker operation in resolve, other than a replay
  task automatic resolve_tracker(pipe_op_t op, inout rsv_trk_t expected);
    bit holds;
    trk_op_t top;
    bank_set_t set;
    way_state_e state;
    bit write_primary;
    line_data_t line_data;

    top = op.tracker;
    set = line_bank_set(top.line);
    write_primary = top.primary_valid && top.primary.is_write;
    expected.done_valid = 1;
    expected.done_idx = top.idx;
    case (top.kind)
      TOP_FILL: begin
        count_fills++;
        line_data = top.data;
        if (write_primary) line_data = merge(top.data, wdb[top.primary.slot]);
        state = from_go(top.state);
        if (state == WAY_E && top.mode != MODE_WB) state = WAY_S;
        if (write_primary && (state == WAY_E || state == WAY_M)) state = WAY_M;
        if (top.allocated) begin
          if (ref_tag[set][top.way] != line_tag(top.line)) fail("fill into a way with another tag");
          ref_state[set][top.way] = state;
          if (state != WAY_I) ref_data[set][top.way] = line_data;
        end
        if (top.primary_valid && !top.primary.is_write) begin
          rdb_expected.push_back('{due: cycle + 2, slot: top.primary.slot, error: 1'b0,
                                 data: top.data});
        end
        if (write_primary) wr_done_expected.push_back('{slot: top.primary.slot, error: 1'b0});
      end
      TOP_GRANT: begin
        if (top.allocated && ref_state[set][top.way] == WAY_SU)
          ref_state[set][top.way] = from_go(top.state);
      end
      TOP_FILL_ERR, TOP_REPLAY_ERR: begin
        if (top.kind == TOP_FILL_ERR && top.allocated) ref_state[set][top.way] = WAY_I;
        if (top.primary_valid && !top.primary.is_write) begin
          rdb_expected.push_back('{due: cycle + 2, slot: top.primary.slot, error: 1'b1, data: '0
                                 });
        end
        if (write_primary) wr_done_expected.push_back('{slot: top.primary.slot, error: 1'b1});
      end
      TOP_SNOOP: begin
        expected.snoop_done_valid = 1;
        expected.snoop_done_idx = top.snoop_idx;
        holds = top.allocated && ref_state[set][top.way] != WAY_I &&
            ref_tag[set][top.way] == line_tag(top.line);
        if (top.snoop_data) begin
          snoop_data_expected[top.snoop_idx] = ref_data[set][top.way];
          snoop_data_known[top.snoop_idx] = 1;
        end
        // The snoop takes a settled line down to its state and never raises it; an invalidation
        // that finds the entry upgrading again takes its shared copy, and a snoop answered
        // without data leaves a modified line to the later grant that made it so
        if (holds && ref_state[set][top.way] == WAY_SU && top.state == GO_I) begin
          ref_state[set][top.way] = WAY_FP;
          expected.upgrade_lost_valid = 1;
          expected.upgrade_lost_idx = top.idx;
          count_upgrade_lost++;
        end else if (holds && stable(
                ref_state[set][top.way]
            ) && !(ref_state[set][top.way] == WAY_M && !top.snoop_data)) begin
          way_state_e target;
          target = from_go(top.state);
          if (target == WAY_I || ref_state[set][top.way] == WAY_I) ref_state[set][top.way] = WAY_I;
          else if (target == WAY_S || ref_state[set][top.way] == WAY_S)
            ref_state[set][top.way] = WAY_S;
          else if (target == WAY_E || ref_state[set][top.way] == WAY_E)
            ref_state[set][top.way] = WAY_E;
        end
      end
      default: fail("unknown tracker operation");
    endcase
  endtask

  // Drain walk in resolve
  task automatic resolve_walk(pipe_op_t op, inout rsv_trk_t expected);
    bank_set_t set;
    way_idx_t way;
    line_addr_t line;
    bit message;
    bit data;
    d2h_req_opcode_e opcode;
    bit retry;

    set   = op.walk.set;
    way   = op.walk.way;
    line  = make_line(ref_tag[set][way], set);
    retry = 0;
    if (stable(
            ref_state[set][way]
        ) && (in_range(
            line, ctl_bank_walk_range[0]
        ) || in_range(
            line, ctl_bank_walk_range[1]
        ))) begin
      victim_plan(ref_state[set][way], message, opcode, data);
      if ((message && !evict_offer_usable) || (data && !evb_bank_token_valid)) begin
        retry = 1;
        count_walk_retries++;
      end else begin
        expect_victim(set, way, expected, message, data);
        ref_state[set][way] = WAY_I;
        count_walk_evictions++;
      end
    end
    walk_expected.push_back(retry);
  endtask

  // Resolve one operation and check the stage outputs of this cycle
  task automatic resolve(pipe_op_t op);
    rsv_trk_t expected;
    string what;
    expected = '0;
    case (op.kind)
      OP_READ, OP_WRITE: resolve_access(op, expected);
      OP_SNOOP: resolve_snoop(op, expected);
      OP_WALK: resolve_walk(op, expected);
      OP_TRACKER: begin
        if (op.tracker.kind == TOP_REPLAY) resolve_access(op, expected);
        else resolve_tracker(op, expected);
      end
      default: ;
    endcase
    what = $sformatf("%s granted in cycle %0d", op.kind.name(), op.grant_cycle);
    if (trace_set >= 0 && cycle >= trace_from) begin
      bank_set_t set;
      string text;
      case (op.kind)
        OP_READ, OP_WRITE: set = line_bank_set(op.new_op.line);
        OP_SNOOP: set = line_bank_set(op.snoop.line);
        OP_TRACKER: set = line_bank_set(op.tracker.line);
        default: set = op.walk.set;
      endcase
      if (int'(set) == trace_set) begin
        text = "";
        for (int way = 0; way < WAYS; way++) begin
          text = {
            text, $sformatf(" %0d:%s/%h", way, ref_state[set][way].name(), ref_tag[set][way])
          };
        end
        $display("   dut view: word %h states %p set %0d", u_dut.tag_word_q3, u_dut.state_q3,
                 u_dut.u_resolve.set);
        $display(
            "trace %0d: %s new %p trk %s idx %0d line %h way %0d st %s prim %p snoop %p\n   ref after:%s\n   dut %p",
            cycle, op.kind.name(), op.new_op, op.tracker.kind.name(), op.tracker.idx,
            op.tracker.line, op.tracker.way, op.tracker.state.name(), op.tracker.primary, op.snoop,
            text, u_dut.u_resolve.result);
      end
    end
    if (errors < 0) begin
      bank_set_t set;
      case (op.kind)
        OP_READ, OP_WRITE: set = line_bank_set(op.new_op.line);
        OP_SNOOP: set = line_bank_set(op.snoop.line);
        OP_TRACKER: set = line_bank_set(op.tracker.line);
        default: set = op.walk.set;
      endcase
      if (u_dut.u_resolve.result.request_valid || expected.request_valid || expected.done_valid) begin
        string text;
        text = "";
        for (int way = 0; way < WAYS; way++) begin
          text = {
            text, $sformatf(" %0d:%s/%h", way, ref_state[set][way].name(), ref_tag[set][way])
          };
        end
        if (u_dut.u_resolve.result != expected && !(u_dut.u_resolve.result.request_valid &&
                                                    u_dut.u_resolve.result.request_allocated)) begin
          $display("  set %0d after resolve:%s", set, text);
        end
      end
    end
    if (op.kind != OP_SNOOP && bank_evb_snoop_valid) fail("victim buffer snoop without a snoop");
    expected_registered = expected;
    expected_registered_what = what;
    if (bank_evb_alloc_valid != (expected.evict_valid && expected.evict_vb_valid)) begin
      fail("victim buffer allocation differs");
    end else if (bank_evb_alloc_valid) begin
      if (bank_evb_alloc.idx != expected.evict_vb_idx || bank_evb_alloc.trk_idx != expected.evict_idx ||
          bank_evb_alloc.line != expected.evict_line ||
          bank_evb_alloc.dirty != (expected.evict_opcode == D2H_DIRTY_EVICT)) begin
        fail($sformatf("victim buffer allocation fields differ: %p", bank_evb_alloc));
      end
    end
  endtask

  // Outputs past resolve
  task automatic check_outputs();
    if (bank_axi_rdb_valid) begin
      if (rdb_expected.size() == 0) begin
        fail("unexpected read data buffer write");
      end else begin
        rdb_expect_t item;
        item = rdb_expected.pop_front();
        if (item.due != cycle)
          fail($sformatf("read data written in cycle %0d, expected %0d", cycle, item.due));
        if (bank_axi_rdb.slot != item.slot || bank_axi_rdb.error != item.error ||
            bank_axi_rdb.data != (item.error ? '0 : item.data)) begin
          fail($sformatf("read data differs for slot %0d", item.slot));
        end
        if (!read_busy[bank_axi_rdb.slot]) fail("read data for an idle slot");
        read_busy[bank_axi_rdb.slot] = 0;
        if (hit_phase == 3) hit_stream_rdb++;
      end
    end else if (rdb_expected.size() > 0 && rdb_expected[0].due <= cycle) begin
      fail($sformatf("read data for slot %0d missing", rdb_expected[0].slot));
      void'(rdb_expected.pop_front());
    end

    if (bank_axi_wr_done_valid) begin
      if (wr_done_expected.size() == 0) begin
        fail("unexpected write completion");
      end else begin
        wr_done_t item;
        item = wr_done_expected.pop_front();
        if (item != bank_axi_wr_done)
          fail($sformatf("write completion differs: %p", bank_axi_wr_done));
        if (!write_busy[bank_axi_wr_done.slot]) fail("completion for an idle write slot");
        write_busy[bank_axi_wr_done.slot] = 0;
      end
    end

    if (bank_snp_result_valid) begin
      if (snoop_result_expected.size() == 0) begin
        fail("unexpected snoop result");
      end else begin
        snp_result_t item;
        item = snoop_result_expected.pop_front();
        if (item != bank_snp_result) begin
          fail($sformatf("snoop result differs: expected %p, actual %p", item, bank_snp_result));
        end
        if (!snoop_result_due[item.idx]) fail("snoop result for an idle snoop");
        snoop_result_due[item.idx] = 0;
        snoop_data_due[item.idx] = (item.data_src == SNP_DATA_BANK) ||
            (item.data_src == SNP_DATA_FILL);
        if (!snoop_data_due[item.idx]) snoop_busy[item.idx] = 0;
      end
    end

    if (bank_hif_snp_data_valid && hif_bank_snp_data_ready) begin
      snp_idx_t index;
      index = bank_hif_snp_data.idx;
      if (!snoop_data_known[index]) begin
        fail($sformatf("snoop data for snoop %0d not expected", index));
      end else if (bank_hif_snp_data.data != snoop_data_expected[index] || bank_hif_snp_data.bogus) begin
        fail($sformatf("snoop data differs for snoop %0d", index));
      end
      snoop_data_known[index] = 0;
      if (snoop_data_due[index]) begin
        snoop_data_due[index] = 0;
        snoop_busy[index] = 0;
      end
    end

    if (bank_evb_data_valid) begin
      if (vb_data_expected.size() == 0) begin
        fail("unexpected victim data");
      end else begin
        vb_expect_t item;
        item = vb_data_expected.pop_front();
        if (item.idx != bank_evb_data.idx || item.data != bank_evb_data.data) begin
          fail($sformatf("victim data differs for entry %0d", item.idx));
        end
        vb[int'(item.idx)-VbFirst].data_arrived = 1;
        vb[int'(item.idx)-VbFirst].data = bank_evb_data.data;
      end
    end

    if (bank_ctl_walk_done_valid) begin
      if (walk_expected.size() == 0) begin
        fail("unexpected walk answer");
      end else begin
        bit retry;
        walk_op_t walk;
        retry = walk_expected.pop_front();
        walk  = walk_sent.pop_front();
        if (retry != bank_ctl_walk_retry) fail($sformatf("walk answer differs, retry %0d", retry));
        if (bank_ctl_walk_retry) walk_todo.push_back(walk);
      end
    end

    if (bank_ctl_stat != '0) begin
      if (stat_expected.size() == 0) begin
        fail("unexpected statistic pulse");
      end else if (stat_expected.pop_front() != bank_ctl_stat) begin
        fail($sformatf("statistic pulse differs: %b", bank_ctl_stat));
      end
    end
  endtask

  // Tracker model takes the resolve result
  task automatic tracker_apply(rsv_trk_t result);
    if (trace_entry >= 0 && entry[trace_entry].used) begin
      if ((result.snoop_valid && int'(result.snoop_trk_idx) == trace_entry) ||
          (result.done_valid && int'(result.done_idx) == trace_entry) ||
          (result.request_valid && int'(result.request_idx) == trace_entry) ||
          (result.join_valid && int'(result.join_idx) == trace_entry)) begin
        $display(
            "entry %0d at %0d: kind %s granted %0d state %s fill %s done %0d kept %0d list %0d; result %p",
            trace_entry, cycle, entry[trace_entry].kind.name(), entry[trace_entry].granted,
            entry[trace_entry].grant_state.name(), entry[trace_entry].fill_state.name(),
            entry[trace_entry].completion_done, entry[trace_entry].kept_snoops,
            entry_list[trace_entry].size(), result);
      end
    end
    if (result.release_valid) begin
      if (!entry[result.release_idx].used || entry[result.release_idx].live)
        fail("release of a live entry");
      clear_entry(result.release_idx);
    end
    if (result.join_valid) begin
      if (!entry[result.join_idx].live) fail("join to a dead entry");
      entry_list[result.join_idx].push_back(op_item(result.join_op));
    end
    if (result.request_valid) begin
      int index;
      index = result.request_idx;
      entry[index].used = 1;
      entry[index].live = 1;
      entry[index].line = result.request_line;
      entry[index].opcode = result.request_opcode;
      case (result.request_opcode)
        D2H_RD_OWN: entry[index].kind = TRK_OWN;
        D2H_RD_OWN_NO_DATA: entry[index].kind = TRK_UPGRADE;
        D2H_WR_INV: entry[index].kind = TRK_WRINV;
        default: entry[index].kind = TRK_READ;
      endcase
      entry[index].mode = result.request_mode;
      entry[index].allocated = result.request_allocated;
      entry[index].way = result.request_way;
      entry[index].primary = result.request_op;
      entry[index].vb_valid = 0;
      entry[index].op_in_flight = 0;
      start_request(index);
    end
    if (result.wait_valid) begin
      int index;
      index = result.wait_idx;
      entry[index].used = 1;
      entry[index].live = 1;
      entry[index].line = result.wait_line;
      entry[index].kind = TRK_WAIT;
      entry[index].mode = result.wait_mode;
      entry[index].primary = result.wait_op;
      entry[index].allocated = 0;
      entry[index].granted = 0;
      entry[index].op_in_flight = 0;
      entry[index].retry_due = cycle + $urandom_range(40, 4);
    end
    if (result.evict_valid) begin
      int index;
      index = result.evict_idx;
      if (entry[index].used) fail("eviction entry already in use");
      clear_entry(index);
      entry[index].used = 1;
      entry[index].live = 1;
      entry[index].line = result.evict_line;
      entry[index].kind = TRK_EVICT;
      entry[index].opcode = result.evict_opcode;
      entry[index].vb_valid = result.evict_vb_valid;
      entry[index].vb_idx = result.evict_vb_idx;
      entry[index].evict_due = cycle + $urandom_range(80, 6);
      evict_token_offered = 0;
    end
    if (result.done_valid) begin
      int index;
      index = result.done_idx;
      if (!entry[index].op_in_flight) fail("done for an entry with no operation");
      entry[index].op_in_flight = 0;
      case (entry[index].in_flight.kind)
        TOP_FILL, TOP_FILL_ERR: begin
          entry[index].completion_done = 1;
          entry[index].kind = TRK_REPLAY;
        end
        TOP_GRANT: begin
          entry[index].completion_done = 1;
          entry[index].kind = TRK_REPLAY;
          entry_list[index].push_front(op_item(entry[index].primary));
        end
        TOP_SNOOP: entry[index].kept_snoops--;
        TOP_REPLAY, TOP_REPLAY_ERR: begin
          if (entry[index].kind == TRK_WAIT) begin
            entry[index].kind = TRK_REPLAY;
            entry[index].completion_done = 1;
          end
        end
        default:   ;
      endcase
    end
    if (result.snoop_valid) begin
      int index;
      index = result.snoop_trk_idx;
      entry[index].grant_state = result.snoop_state;
      if (result.snoop_data || entry[index].kept_snoops > 0 || entry[index].completion_issued) begin
        item_t item;
        item = '{
            is_snoop: 1'b1,
            op: '0,
            snoop_idx: result.snoop_idx,
            snoop_opcode: result.snoop_opcode,
            snoop_uqid: result.snoop_uqid,
            snoop_data: result.snoop_data,
            snoop_state: result.snoop_state
        };
        // A snoop kept only because the fill already left takes effect right after the fill,
        // as if the fill had installed the lowered state
        if (!result.snoop_data && entry[index].kept_snoops == 0 && !kept_tail)
          entry_list[index].push_front(item);
        else entry_list[index].push_back(item);
        entry[index].kept_snoops++;
      end else begin
        entry[index].fill_state = result.snoop_state;
      end
    end
    if (result.upgrade_lost_valid) begin
      int index;
      index = result.upgrade_lost_idx;
      entry[index].upgrade_lost = 1;
      // A grant that came while the loss was still in the result register now needs data too
      if (entry[index].kind == TRK_UPGRADE && entry[index].granted &&
          !entry[index].completion_issued && !entry[index].error && !entry[index].data_expected) begin
        entry[index].data_expected = 1;
        entry[index].data_due = cycle + $urandom_range(30, 1);
      end
    end
  endtask

  // Host answers and entry retirement
  task automatic tracker_host();
    for (int index = 0; index < TRK_ENTRIES; index++) begin
      if (!entry[index].live) continue;
      case (entry[index].kind)
        TRK_READ, TRK_OWN, TRK_UPGRADE: begin
          if (!entry[index].granted && entry[index].grant_due <= cycle) begin
            entry[index].granted = 1;
            if (entry[index].kind == TRK_UPGRADE && entry[index].upgrade_lost &&
                entry[index].grant_state != GO_ERR) begin
              entry[index].data_expected = 1;
              entry[index].data_due = cycle + $urandom_range(30, 1);
            end
            if (entry[index].grant_state == GO_ERR) entry[index].error = 1;
          end
          if (entry[index].data_due <= cycle) entry[index].data_arrived = 1;
        end
        TRK_WRINV: begin
          if (entry[index].grant_due <= cycle && !entry[index].completion_done) begin
            entry[index].completion_done = 1;
            entry[index].kind = TRK_REPLAY;
            write_busy[entry[index].primary.slot] = 0;
          end
        end
        TRK_EVICT: begin
          if (entry[index].evict_due <= cycle && !entry[index].completion_done) begin
            if (entry[index].vb_valid) begin
              int slot;
              slot = int'(entry[index].vb_idx) - VbFirst;
              // Apply the answer, then let the write-back leave some cycles later
              if (!entry[index].granted) begin
                entry[index].granted = 1;
                entry[index].evict_due = cycle + $urandom_range(16, 0);
              end else if (vb[slot].data_arrived) begin
                vb[slot] = '{default: '0};
                entry[index].completion_done = 1;
                entry[index].kind = TRK_REPLAY;
                entry[index].vb_valid = 0;
                entry[index].granted = 0;
              end
            end else begin
              entry[index].completion_done = 1;
              entry[index].kind = TRK_REPLAY;
            end
          end
        end
        default: ;
      endcase
      // An entry that the lookup now in resolve matched is kept until its result is applied
      if (entry[index].kind == TRK_REPLAY && !entry[index].op_in_flight &&
          entry_list[index].size() == 0 && entry[index].kept_snoops == 0 &&
          index != cam_entry_s3) begin
        clear_entry(index);
      end
    end
  endtask

  // Next operation for the bank
  function automatic bit entry_ready(int index);
    if (!entry[index].live || entry[index].op_in_flight) return 0;
    case (entry[index].kind)
      TRK_READ, TRK_OWN, TRK_UPGRADE:
      return entry[index].granted && !entry[index].completion_issued &&
          !(expected_registered.upgrade_lost_valid && int'(expected_registered.upgrade_lost_idx) == index) &&
          (entry[index].error || !entry[index].data_expected || entry[index].data_arrived);
      TRK_WAIT: return entry[index].retry_due <= cycle;
      TRK_REPLAY: return entry_list[index].size() > 0;
      default: return 0;
    endcase
  endfunction

  function automatic trk_op_t build_op(int index);
    trk_op_t op;
    op = '0;
    op.idx = trk_idx_t'(index);
    op.line = entry[index].line;
    op.allocated = entry[index].allocated;
    op.way = entry[index].way;
    op.mode = entry[index].mode;
    case (entry[index].kind)
      TRK_READ, TRK_OWN, TRK_UPGRADE: begin
        op.primary_valid = 1;
        op.primary = entry[index].primary;
        op.state = entry[index].fill_state;
        op.data = entry[index].fill_data;
        if (entry[index].error) begin
          op.kind = TOP_FILL_ERR;
        end else if (entry[index].kind == TRK_UPGRADE && !entry[index].upgrade_lost) begin
          op.kind = TOP_GRANT;
          op.primary_valid = 0;
        end else begin
          op.kind = TOP_FILL;
        end
        entry[index].completion_issued = 1;
      end
      TRK_WAIT: begin
        op.kind = TOP_REPLAY;
        op.primary_valid = 1;
        op.primary = entry[index].primary;
      end
      default: begin
        item_t item;
        item = entry_list[index].pop_front();
        if (item.is_snoop) begin
          op.kind = TOP_SNOOP;
          op.snoop_valid = 1;
          op.snoop_idx = item.snoop_idx;
          op.snoop_opcode = item.snoop_opcode;
          op.snoop_uqid = item.snoop_uqid;
          op.snoop_data = item.snoop_data;
          op.state = item.snoop_state;
        end else begin
          op.kind = entry[index].error ? TOP_REPLAY_ERR : TOP_REPLAY;
          op.primary_valid = 1;
          op.primary = item.op;
        end
      end
    endcase
    entry[index].op_in_flight = 1;
    entry[index].in_flight = op;
    return op;
  endfunction

  // Pick a free slot, or -1
  function automatic int free_read_slot();
    int start;
    start = $urandom_range(Slots - 1);
    for (int step = 0; step < Slots; step++) begin
      if (!read_busy[(start+step)%Slots]) return (start + step) % Slots;
    end
    return -1;
  endfunction

  function automatic int free_write_slot();
    int start;
    start = $urandom_range(Slots - 1);
    for (int step = 0; step < Slots; step++) begin
      if (!write_busy[(start+step)%Slots]) return (start + step) % Slots;
    end
    return -1;
  endfunction

  function automatic line_addr_t random_pool_line();
    return pool_line($urandom_range(PoolSets - 1), $urandom_range(PoolTags - 1));
  endfunction

  function automatic bit tracker_idle();
    for (int index = 0; index < TRK_ENTRIES; index++) begin
      if (entry[index].live && entry[index].kind != TRK_EVICT) return 0;
    end
    return 1;
  endfunction

  function automatic bit slots_idle();
    for (int index = 0; index < Slots; index++) begin
      if (read_busy[index] || write_busy[index]) return 0;
    end
    return 1;
  endfunction

  // Row hazard: no array operation to a row in the two cycles after a possible merge
  task automatic check_row_hazard(bit granted, logic [DATA_ROW_W-1:0] row, bit uses_array,
                                  bit possible_merge);
    for (int age = 0; age < 2; age++) begin
      if (granted && uses_array && merge_row_valid[age] && merge_row[age] == row) begin
        fail($sformatf(
             "operation granted to row %0d %0d cycles after a possible merge", row, age + 1));
      end
    end
    merge_row_valid[1] = merge_row_valid[0];
    merge_row[1] = merge_row[0];
    merge_row_valid[0] = granted && possible_merge;
    merge_row[0] = row;
  endtask

  // One cycle of the whole environment
  task automatic step();
    bit grant_read;
    bit grant_write;
    bit grant_snoop;
    bit grant_tracker;
    bit grant_walk;
    int granted_count;
    pipe_op_t granted;
    rsv_trk_t result;
    bit possible_merge;
    bit uses_array;
    logic [DATA_ROW_W-1:0] row;
    trk_match_t next_match;

    grant_read = axi_bank_rd_valid && bank_axi_rd_ready;
    grant_write = axi_bank_wr_valid && bank_axi_wr_ready;
    grant_snoop = snp_bank_valid && bank_snp_ready;
    grant_tracker = trk_bank_op_valid && bank_trk_op_ready;
    grant_walk = ctl_bank_walk_valid && bank_ctl_walk_ready;
    granted_count = grant_read + grant_write + grant_snoop + grant_tracker + grant_walk;
    if (granted_count > 1) fail("more than one grant in a cycle");
    if (bank_trk_token_take != (grant_read || grant_write))
      fail("token take differs from a new grant");
    if ((grant_read || grant_write) && !trk_bank_token_valid) fail("new operation without a token");
    // A snoop never waits for room for its data, so a blocked data channel must not hold it
    snoop_wait = (snp_bank_valid && !grant_snoop) ? snoop_wait + 1 : 0;
    if (snoop_wait > max_snoop_wait) max_snoop_wait = snoop_wait;
    if (snoop_wait_limit > 0 && snoop_wait == snoop_wait_limit) begin
      fail($sformatf("snoop offered for %0d cycles without a grant", snoop_wait));
    end
    begin
      int unsigned held = 0;
      for (int index = 0; index < SNP_ENTRIES; index++) held += snoop_data_known[index];
      if (held > max_data_held) max_data_held = held;
    end
    if (granted_count > 0 || !(axi_bank_rd_valid || axi_bank_wr_valid || snp_bank_valid ||
                               trk_bank_op_valid || ctl_bank_walk_valid)) begin
      last_progress = cycle;
    end

    // Allocation turn and held set, as registered in this cycle
    if (u_dut.u_resolve.turn_valid_q != model_turn_valid ||
        (model_turn_valid && int'(u_dut.u_resolve.turn_q) != model_turn)) begin
      fail($sformatf("allocation turn differs: valid %0d index %0d, expected valid %0d index %0d",
                     u_dut.u_resolve.turn_valid_q, u_dut.u_resolve.turn_q, model_turn_valid,
                     model_turn));
    end
    if (u_dut.u_resolve.hold_valid_o != model_hold_valid ||
        (model_hold_valid && u_dut.u_resolve.hold_set_o != model_hold_set) ||
        u_dut.u_resolve.hold_evict_q != model_hold_evict ||
        u_dut.u_resolve.hold_vb_q != model_hold_vb) begin
      fail("held classes of the turn differ");
    end
    if (model_hold_valid) begin
      for (int way = 0; way < WAYS; way++) begin
        if (model_hold_line[way] &&
            ((grant_read && line_bank_set(axi_bank_rd_op.line) == model_hold_set &&
              line_tag(axi_bank_rd_op.line) == model_hold_tag[way]) ||
             (grant_write && line_bank_set(axi_bank_wr_op.line) == model_hold_set &&
              line_tag(axi_bank_wr_op.line) == model_hold_tag[way])))
          fail("new operation granted to a line the turn holder's set holds");
      end
    end

    // Result of the previous resolve, applied by the tracker at the end of this cycle
    result = bank_trk_result;
    if (result.turn_valid != model_turn_valid_q1 ||
        (model_turn_valid_q1 && int'(result.turn_idx) != model_turn_q1)) begin
      fail("turn reported to the tracker differs");
    end
    result.turn_valid = 0;
    result.turn_idx = '0;
    if (expected_registered_what != "") begin
      compare_result(expected_registered, result, expected_registered_what);
    end else if (result != '0) begin
      fail("tracker result without an operation");
    end
    if (bank_trk_evict_token_take != expected_registered.evict_valid) begin
      fail("eviction token take differs");
    end
    evict_offer_usable = trk_bank_evict_token_valid && !expected_registered.evict_valid;
    tracker_apply(result);

    // CAM compare in s2, which also sees the entries this result creates
    if (bank_trk_lookup_valid != (pipe_s2.kind != OP_NONE && pipe_s2.kind != OP_WALK)) begin
      fail("lookup valid differs");
    end
    cam_entry_s2 = -1;
    locked_s2 = '0;
    if (bank_trk_lookup_valid) begin
      cam_entry_s2 = live_entry(bank_trk_lookup_line);
      locked_s2 = locked_ways_of(bank_trk_lookup_line);
    end

    // Resolve, against the tracker model with the previous result applied
    expected_registered = '0;
    expected_registered_what = "";
    turn_access = 0;
    if (pipe_s3.kind != OP_NONE) begin
      resolve(pipe_s3);
    end
    check_outputs();
    turn_update();

    // Victim buffer model
    if (bank_evb_alloc_valid) begin
      int slot;
      slot = int'(bank_evb_alloc.idx) - VbFirst;
      if (slot < 0 || slot >= VB_BANK_ENTRIES || vb[slot].valid)
        fail("bad victim buffer allocation");
      else
        vb[slot] = '{
            valid: 1,
            dirty: bank_evb_alloc.dirty,
            stale: 0,
            data_arrived: 0,
            data: '0
        };
    end

    // Tracker model
    tracker_host();

    // Granted operation enters the shadow pipeline
    granted = empty_op();
    granted.grant_cycle = cycle;
    uses_array = 0;
    possible_merge = 0;
    row = '0;
    if (grant_read || grant_write) begin
      granted.kind = grant_read ? OP_READ : OP_WRITE;
      granted.new_op = grant_read ? axi_bank_rd_op : axi_bank_wr_op;
      granted.token = trk_bank_token_idx;
      row = line_row(granted.new_op.line);
      uses_array = 1;
      possible_merge = grant_write && granted.new_op.mode == MODE_WB && !granted.new_op.full_strobe;
      if (grant_write && granted.new_op.mode == MODE_WB && !axi_bank_wdb_gnt)
        fail("write granted without the write data port");
      entry[trk_bank_token_idx].used = 1;
      token_offered = 0;
      if (grant_read) axi_bank_rd_valid <= 1'b0;
      else axi_bank_wr_valid <= 1'b0;
      if (hit_phase == 3 && grant_read) hit_stream_grants++;
    end
    if (grant_snoop) begin
      granted.kind = OP_SNOOP;
      granted.snoop = snp_bank_op;
      row = line_row(snp_bank_op.line);
      uses_array = 1;
      snp_bank_valid <= 1'b0;
    end
    if (grant_tracker) begin
      granted.kind = OP_TRACKER;
      granted.tracker = trk_bank_op;
      row = line_row(trk_bank_op.line);
      uses_array = trk_bank_op.kind == TOP_FILL || trk_bank_op.kind == TOP_REPLAY ||
          trk_bank_op.kind == TOP_SNOOP;
      possible_merge = trk_bank_op.kind == TOP_REPLAY && trk_bank_op.primary.is_write &&
          trk_bank_op.mode == MODE_WB;
      if (trk_bank_op.primary_valid && trk_bank_op.primary.is_write && trk_bank_op.mode == MODE_WB &&
          (trk_bank_op.kind == TOP_FILL || trk_bank_op.kind == TOP_REPLAY) && !axi_bank_wdb_gnt) begin
        fail("write-class tracker operation granted without the write data port");
      end
      trk_bank_op_valid <= 1'b0;
    end
    if (grant_walk) begin
      granted.kind = OP_WALK;
      granted.walk = ctl_bank_walk;
      row = ctl_bank_walk.set[DATA_ROW_W-1:0];
      uses_array = 1;
      walk_sent.push_back(ctl_bank_walk);
      ctl_bank_walk_valid <= 1'b0;
    end
    check_row_hazard(granted.kind != OP_NONE, row, uses_array, possible_merge);

    // Write data buffer read port: data in the next cycle
    if (axi_bank_wdb_gnt) axi_bank_wdb_data <= wdb[bank_axi_wdb_slot];
    else axi_bank_wdb_data <= '{strb: '0, data: random_line()};

    // Match for the operation entering resolve, as of the start of the next cycle
    next_match = '0;
    if (cam_entry_s2 >= 0 && entry[cam_entry_s2].live &&
        entry[cam_entry_s2].line == bank_trk_lookup_line) begin
      next_match = entry_match(cam_entry_s2);
    end
    next_match.locked_ways = locked_s2;
    if (next_match.hit) begin
      next_match.result_join = expected_registered.join_valid &&
          expected_registered.join_idx == next_match.idx;
      next_match.result_done = expected_registered.done_valid &&
          expected_registered.done_idx == next_match.idx;
      next_match.result_snoop = expected_registered.snoop_valid &&
          expected_registered.snoop_trk_idx == next_match.idx;
    end
    trk_bank_match <= next_match;
    cam_entry_s3 = next_match.hit ? int'(next_match.idx) : -1;
    pipe_s3 = pipe_s2;
    pipe_s3.locked = locked_s2;
    pipe_s2 = granted;

    generate_traffic(grant_read, grant_write, grant_snoop, grant_tracker, grant_walk);
  endtask

  // Next allocation turn: given round robin above the last holder while free, kept until a
  // resolve of its holder ends without a resource wait or its holder no longer waits
  task automatic turn_update();
    bit waiting_before[TRK_ENTRIES];
    model_turn_valid_q1 = model_turn_valid;
    model_turn_q1 = model_turn;
    waiting_before = model_waiter;
    if (turn_access) model_waiter[turn_owner] = turn_resource_wait;
    if (!model_turn_valid) begin
      int pick;
      pick = -1;
      for (int index = model_turn_last + 1; index < TRK_ENTRIES && pick < 0; index++)
      if (waiting_before[index]) pick = index;
      for (int index = 0; index <= model_turn_last && pick < 0; index++)
      if (waiting_before[index]) pick = index;
      if (pick >= 0) begin
        model_turn_valid = 1;
        model_turn = pick;
        model_turn_last = pick;
      end
    end else if (!waiting_before[model_turn] || (turn_access && turn_holder)) begin
      model_turn_valid = waiting_before[model_turn] && turn_resource_wait;
      model_hold_valid = waiting_before[model_turn] && turn_resource_wait &&
          (model_hold_valid || turn_no_way);
      model_hold_evict = waiting_before[model_turn] && turn_resource_wait &&
          (model_hold_evict || turn_lack_evict);
      model_hold_vb = waiting_before[model_turn] && turn_resource_wait &&
          (model_hold_vb || turn_lack_vb);
    end
    if (turn_access && turn_holder && turn_no_way) begin
      model_hold_set = turn_set;
      for (int way = 0; way < WAYS; way++) begin
        model_hold_line[way] = turn_line[way];
        model_hold_tag[way] = turn_tag[way];
      end
    end
  endtask

  // New stimulus for the next cycle
  task automatic generate_traffic(bit read_taken, bit write_taken, bit snoop_taken,
                                  bit tracker_taken, bit walk_taken);
    bit new_ops_allowed;
    int slot;

    new_ops_allowed = (drain_phase == 0) && (cycle < CYCLES) && (hit_phase == 0 || hit_phase == 1 || hit_phase == 3);

    // Reads
    if ((!axi_bank_rd_valid || read_taken) && new_ops_allowed) begin
      line_addr_t line;
      bit go;
      go = 0;
      if (hit_phase == 1 && hit_lines.size() > 0) begin
        line = hit_lines.pop_front();
        go   = 1;
      end else if (hit_phase == 3 && hit_stream_left > 0) begin
        line = pool_line($urandom_range(1), $urandom_range(7));
        go   = 1;
      end else if (hit_phase == 0 && chance(read_percent)) begin
        line = random_pool_line();
        go   = 1;
      end
      slot = free_read_slot();
      if (go && slot >= 0) begin
        read_busy[slot] = 1;
        read_line[slot] = line;
        axi_bank_rd_valid <= 1'b1;
        axi_bank_rd_op <= '{
            is_write: 1'b0,
            slot: slot_t'(slot),
            line: line,
            mode: mode_of(line),
            full_strobe: 1'b0
        };
        if (hit_phase == 3) hit_stream_left--;
      end else if (hit_phase == 1 && go) begin
        hit_lines.push_front(line);
      end
    end

    // Writes
    if ((!axi_bank_wr_valid || write_taken) && new_ops_allowed && hit_phase == 0 && chance(
            write_percent
        )) begin
      line_addr_t line;
      slot = free_write_slot();
      if (slot >= 0) begin
        line = random_pool_line();
        write_busy[slot] = 1;
        write_line[slot] = line;
        wdb[slot].data = random_line();
        if (chance(partial_percent)) begin
          for (int index = 0; index < LINE_BYTES; index++) wdb[slot].strb[index] = chance(50);
        end else begin
          wdb[slot].strb = '1;
        end
        axi_bank_wr_valid <= 1'b1;
        axi_bank_wr_op <= '{
            is_write: 1'b1,
            slot: slot_t'(slot),
            line: line,
            mode: mode_of(line),
            full_strobe: (wdb[slot].strb == '1)
        };
      end
    end

    // Snoops
    if ((!snp_bank_valid || snoop_taken) && cycle < CYCLES && hit_phase == 0 && chance(
            snoop_percent
        )) begin
      int start;
      start = $urandom_range(SNP_ENTRIES - 1);
      for (int step = 0; step < SNP_ENTRIES; step++) begin
        int index;
        index = (start + step) % SNP_ENTRIES;
        if (!snoop_busy[index]) begin
          line_addr_t  line;
          snp_opcode_e opcode;
          line = chance(90) ? random_pool_line() : make_line(TagBase + 200, pool_set(0));
          case ($urandom_range(
              2
          ))
            0: opcode = SNP_DATA;
            1: opcode = SNP_INV;
            default: opcode = SNP_CUR;
          endcase
          snoop_busy[index] = 1;
          snoop_result_due[index] = 1;
          snoop_data_known[index] = 0;
          snp_bank_valid <= 1'b1;
          snp_bank_op <= '{
              idx: snp_idx_t'(index),
              opcode: opcode,
              uqid: uqid_t'($urandom()),
              line: line
          };
          break;
        end
      end
    end

    // Tracker operations
    if (!trk_bank_op_valid || tracker_taken) begin
      int start;
      start = $urandom_range(TRK_ENTRIES - 1);
      for (int step = 0; step < TRK_ENTRIES; step++) begin
        int index;
        index = (start + step) % TRK_ENTRIES;
        if (entry_ready(index)) begin
          trk_bank_op_valid <= 1'b1;
          trk_bank_op <= build_op(index);
          break;
        end
      end
    end

    // Walks
    if ((!ctl_bank_walk_valid || walk_taken) && drain_phase == 2 && walk_todo.size() > 0) begin
      ctl_bank_walk_valid <= 1'b1;
      ctl_bank_walk <= walk_todo.pop_front();
      walk_issued++;
    end

    // Tracker tokens
    if (!token_offered || read_taken || write_taken || !chance(token_percent)) begin
      token_offered = 0;
      if (chance(token_percent) && free_entries() > int'(TRK_EVICT_RESERVE) + 1) begin
        int start;
        start = $urandom_range(TRK_ENTRIES - 1);
        for (int step = 0; step < TRK_ENTRIES; step++) begin
          int index;
          index = (start + step) % TRK_ENTRIES;
          if (!entry[index].used && !(evict_token_offered && trk_idx_t'(index) == evict_token_index)) begin
            token_offered = 1;
            token_index   = trk_idx_t'(index);
            break;
          end
        end
      end
    end
    trk_bank_token_valid <= token_offered;
    trk_bank_token_idx   <= token_index;

    evict_token_offered = 0;
    if (chance(resource_percent)) begin
      for (int index = TRK_ENTRIES - 1; index >= 0; index--) begin
        if (!entry[index].used && !(token_offered && trk_idx_t'(index) == token_index)) begin
          evict_token_offered = 1;
          evict_token_index   = trk_idx_t'(index);
          break;
        end
      end
    end
    trk_bank_evict_token_valid <= evict_token_offered;
    trk_bank_evict_token_idx   <= evict_token_index;

    // Victim buffer token and flags
    begin
      bit offered;
      logic [VB_ENTRIES-1:0] dirty;
      logic [VB_ENTRIES-1:0] stale;
      offered = 0;
      dirty   = '0;
      stale   = '0;
      for (int index = 0; index < VB_BANK_ENTRIES; index++) begin
        dirty[VbFirst+index] = vb[index].dirty;
        stale[VbFirst+index] = vb[index].stale;
        if (!vb[index].valid && !offered && chance(resource_percent)) begin
          offered = 1;
          evb_bank_token_idx <= vb_idx_t'(VbFirst + index);
        end
      end
      evb_bank_token_valid <= offered;
      evb_bank_dirty <= dirty;
      evb_bank_stale <= stale;
    end

    hif_bank_snp_data_ready <= chance(snoop_ready_percent);
    wdb_grant_enable <= chance(wdb_percent);
  endtask

  // Drain sequencing: stop new operations, wait for the tracker, walk every set and way
  task automatic drain_control();
    case (drain_phase)
      0: begin
        if (drains_done < int'(drains) && cycle >= longint'((drains_done + 1) * CYCLES / (drains + 1)) &&
            cycle < CYCLES && hit_phase == 0) begin
          drain_phase = 1;
          drain_start = cycle;
        end
      end
      1: begin
        if (!axi_bank_rd_valid && !axi_bank_wr_valid && slots_idle() && tracker_idle() &&
            !trk_bank_op_valid && pipe_s2.kind == OP_NONE && pipe_s3.kind == OP_NONE) begin
          int low;
          int high;
          low  = $urandom_range(PoolTags - 1);
          high = low + $urandom_range(PoolTags - 1 - low);
          ctl_bank_walk_range[0] <= '{
              base: make_line(TagBase + tag_t'(low), '0) & ~line_addr_t'(1),
              limit: make_line(TagBase + tag_t'(high), '1) | line_addr_t'(1)
          };
          if (chance(50)) begin
            ctl_bank_walk_range[1] <= '{
                base: make_line(TagBase + 200, '0) & ~line_addr_t'(1),
                limit: make_line(TagBase + 200, '1) | line_addr_t'(1)
            };
          end else begin
            ctl_bank_walk_range[1] <= '{base: '1, limit: '0};
          end
          for (int set = 0; set < BANK_SETS; set++) begin
            for (int way = 0; way < WAYS; way++) begin
              walk_todo.push_back('{set: bank_set_t'(set), way: way_idx_t'(way)});
            end
          end
          drain_phase = 2;
        end
      end
      2: begin
        if (walk_todo.size() == 0 && walk_sent.size() == 0 && !ctl_bank_walk_valid) begin
          drain_phase = 0;
          drains_done++;
          $display("cycle %0d: drain %0d done in %0d cycles", cycle, drains_done,
                   cycle - drain_start);
        end
      end
      default: ;
    endcase
  endtask

  // Hit stream: warm two sets, then read them back to back
  task automatic hit_control();
    case (hit_phase)
      1: begin
        if (hit_lines.size() == 0 && !axi_bank_rd_valid && slots_idle() && tracker_idle() &&
            !trk_bank_op_valid) begin
          hit_phase = 2;
        end
      end
      2: begin
        if (pipe_s2.kind == OP_NONE && pipe_s3.kind == OP_NONE && rdb_expected.size() == 0) begin
          hit_phase = 3;
          hit_stream_left = 400;
          hit_stream_grants = 0;
          hit_stream_rdb = 0;
          hit_stream_cycles = 0;
        end
      end
      3: begin
        hit_stream_cycles++;
        if (hit_stream_left == 0 && !axi_bank_rd_valid && rdb_expected.size() == 0) begin
          $display("cycle %0d: hit stream of %0d reads took %0d cycles", cycle, hit_stream_grants,
                   hit_stream_cycles);
          if (hit_stream_grants != 400) fail("hit stream lost reads");
          if (hit_stream_cycles > 400 + 8)
            fail($sformatf("hit stream took %0d cycles for 400 reads", hit_stream_cycles));
          hit_phase = 4;
        end
      end
      default: ;
    endcase
  endtask

  // Report what is still outstanding
  task automatic dump_state();
    for (int index = 0; index < Slots; index++) begin
      if (read_busy[index]) $display("  read slot %0d busy, line %h", index, read_line[index]);
      if (write_busy[index]) $display("  write slot %0d busy, line %h", index, write_line[index]);
    end
    for (int index = 0; index < TRK_ENTRIES; index++) begin
      if (entry[index].used) begin
        $display(
            "  entry %0d live %0d kind %s line %h granted %0d state %s done %0d issued %0d in flight %0d list %0d kept %0d",
            index, entry[index].live, entry[index].kind.name(), entry[index].line,
            entry[index].granted, entry[index].grant_state.name(), entry[index].completion_done,
            entry[index].completion_issued, entry[index].op_in_flight, entry_list[index].size(),
            entry[index].kept_snoops);
      end
    end
    $display("  inputs rd %0d wr %0d snoop %0d op %0d walk %0d, token %0d", axi_bank_rd_valid,
             axi_bank_wr_valid, snp_bank_valid, trk_bank_op_valid, ctl_bank_walk_valid,
             trk_bank_token_valid);
  endtask

  always @(posedge clk) begin
    if (trace_set >= 0 && cycle >= trace_from && rst_n) begin
      if (u_dut.tag_push_valid && int'(u_dut.tag_push_set) == trace_set)
        $display("   push %0d: %h count %0d", cycle, u_dut.tag_push_word, u_dut.tag_queue_count);
      if (u_dut.tag_write_fire && int'(u_dut.tag_queue_head_set) == trace_set)
        $display("   write %0d: %h", cycle, u_dut.tag_queue_head_word);
      if (u_dut.tag_ram_enable && !u_dut.tag_write_fire && int'(u_dut.tag_ram_address) == trace_set)
        $display("   read %0d", cycle);
    end
  end

  // Reset in mid traffic
  task automatic apply_reset(int unsigned length);
    rst_n <= 1'b0;
    drive_idle();
    repeat (length) begin
      @(posedge clk);
      if (bank_axi_rd_ready || bank_axi_wr_ready || bank_snp_ready || bank_trk_op_ready ||
          bank_ctl_walk_ready || bank_axi_rdb_valid || bank_axi_wr_done_valid ||
          bank_snp_result_valid || bank_hif_snp_data_valid || bank_evb_alloc_valid ||
          bank_evb_data_valid || bank_ctl_walk_done_valid || bank_trk_token_take) begin
        fail("handshake active in reset");
      end
    end
    reset_models();
    rst_n <= 1'b1;
  endtask

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "random";
    if (!$value$plusargs("read_percent=%d", read_percent)) read_percent = 45;
    if (!$value$plusargs("write_percent=%d", write_percent)) write_percent = 35;
    if (!$value$plusargs("snoop_percent=%d", snoop_percent)) snoop_percent = 20;
    if (!$value$plusargs("partial_percent=%d", partial_percent)) partial_percent = 50;
    if (!$value$plusargs("token_percent=%d", token_percent)) token_percent = 90;
    if (!$value$plusargs("wdb_percent=%d", wdb_percent)) wdb_percent = 70;
    if (!$value$plusargs("snoop_ready_percent=%d", snoop_ready_percent)) snoop_ready_percent = 70;
    if (!$value$plusargs("snoop_wait_limit=%d", snoop_wait_limit)) snoop_wait_limit = 0;
    if (!$value$plusargs("min_data_held=%d", min_data_held)) min_data_held = 0;
    snoop_wait = 0;
    max_snoop_wait = 0;
    max_data_held = 0;
    if (!$value$plusargs("resource_percent=%d", resource_percent)) resource_percent = 80;
    if (!$value$plusargs("error_percent=%d", error_percent)) error_percent = 3;
    if (!$value$plusargs("go_i_percent=%d", go_i_percent)) go_i_percent = 8;
    if (!$value$plusargs("policy=%d", policy)) policy = 0;
    if (!$value$plusargs("mixed_modes=%d", mixed_modes)) mixed_modes = 0;
    if (!$value$plusargs("drains=%d", drains)) drains = 0;
    if (!$value$plusargs("reset_at=%d", reset_at)) reset_at = 0;
    if (!$value$plusargs("trace_set=%d", trace_set)) trace_set = -1;
    if (!$value$plusargs("kept_tail=%d", kept_tail)) kept_tail = 0;
    if (!$value$plusargs("trace_entry=%d", trace_entry)) trace_entry = -1;
    if (!$value$plusargs("trace_from=%d", trace_from)) trace_from = 0;

    cfg = '0;
    cfg.clean_policy = clean_policy_e'(policy);
    ctl_bank_walk_range[0] <= '{base: '1, limit: '0};
    ctl_bank_walk_range[1] <= '{base: '1, limit: '0};
    errors = 0;
    cycle = 0;
    last_progress = 0;
    drains_done = 0;
    walk_issued = 0;
    count_resets = 0;
    reset_models();
    drive_idle();
    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    $display("test %s, bank %0d, clean policy %0d, modes %0d, %0d cycles", test_name, BANK, policy,
             mixed_modes, CYCLES);
    if (test_name == "hits") begin
      for (int set_index = 0; set_index < 2; set_index++) begin
        for (int tag_index = 0; tag_index < 8; tag_index++) begin
          hit_lines.push_back(pool_line(set_index, tag_index));
        end
      end
      hit_phase = 1;
      snoop_percent = 0;
      error_percent = 0;
      go_i_percent = 0;
      token_percent = 100;
      resource_percent = 100;
    end

    forever begin
      @(posedge clk);
      cycle++;
      step();
      drain_control();
      hit_control();
      if (cycle % 5000 == 0) begin
        $display(
            "cycle %0d: %0d read hits, %0d read misses, %0d write hits, %0d write misses, %0d snoops",
            cycle, count_read_hits, count_read_misses, count_write_hits, count_write_misses,
            count_snoops);
      end
      if (reset_at != 0 && cycle == reset_at) begin
        $display("cycle %0d: reset in mid traffic", cycle);
        count_resets++;
        apply_reset(4);
      end
      if (cycle - last_progress > StallLimit) begin
        fail("no grant for too long");
        dump_state();
        break;
      end
      if (hit_phase == 4) break;
      if (cycle >= CYCLES && hit_phase != 1 && hit_phase != 2 && hit_phase != 3 && drain_phase == 0 &&
          !axi_bank_rd_valid && !axi_bank_wr_valid && !snp_bank_valid && slots_idle() &&
          tracker_idle() && rdb_expected.size() == 0 && snoop_result_expected.size() == 0 &&
          pipe_s2.kind == OP_NONE && pipe_s3.kind == OP_NONE && !trk_bank_op_valid) begin
        break;
      end
      if (cycle > CYCLES + DrainLimit) begin
        fail("traffic did not drain");
        dump_state();
        break;
      end
    end

    // Let the snoop data queue and the evictions empty, longer while a slow data channel drains
    for (int unsigned waited = 0; waited < 5000; waited++) begin
      bit busy = 0;
      for (int index = 0; index < SNP_ENTRIES; index++) busy |= snoop_busy[index];
      if (waited >= 200 && !busy) break;
      @(posedge clk);
      cycle++;
      step();
    end
    for (int index = 0; index < SNP_ENTRIES; index++) begin
      if (snoop_busy[index]) fail($sformatf("snoop %0d never finished", index));
    end
    if (wr_done_expected.size() != 0 || vb_data_expected.size() != 0 || walk_expected.size() != 0 ||
        stat_expected.size() != 0) begin
      fail("expected outputs left over");
    end
    if (test_name == "random" && (count_read_hits == 0 || count_write_hits == 0 || count_fills == 0 ||
                                  count_snoops == 0 || count_joins == 0 ||
                                  count_answered_snoops == 0)) begin
      fail("main paths not exercised");
    end
    $display("summary: reads %0d hit %0d miss, writes %0d hit %0d miss (%0d merges), upgrades %0d",
             count_read_hits, count_read_misses, count_write_hits, count_write_misses,
             count_merges, count_upgrades);
    $display(
        "summary: fills %0d, replays %0d, joins %0d, waits %0d, evictions %0d, walk evictions %0d, walk retries %0d",
        count_fills, count_replays, count_joins, count_waits, count_evictions,
        count_walk_evictions, count_walk_retries);
    $display(
        "summary: snoops %0d, with data %0d, deferred %0d, on victims %0d, upgrades lost %0d, resets %0d",
        count_snoops, count_snoop_data, count_deferred, count_victim_snoops, count_upgrade_lost,
        count_resets);
    $display("summary: snoops on answered evictions %0d", count_answered_snoops);
    $display("summary: longest snoop wait %0d cycles, up to %0d snoop data lines held",
             max_snoop_wait, max_data_held);
    $display("summary: allocations refused for the turn %0d", count_refusals);
    if (max_data_held < min_data_held) begin
      fail($sformatf("only %0d snoop data lines held, %0d wanted", max_data_held, min_data_held));
    end
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED (%0d errors)", errors);
    $finish;
  end

endmodule
