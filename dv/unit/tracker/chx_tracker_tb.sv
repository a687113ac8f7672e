// Tracker unit testbench

module chx_tracker_tb;
  import chx_pkg::*;

  parameter int unsigned CYCLES = 30000;
  parameter int unsigned LINES_PER_BANK = 12;
  parameter int unsigned NEW_OP_PERCENT = 35;
  parameter int unsigned SNOOP_PERCENT = 8;
  parameter int unsigned STRAY_PERCENT = 1;
  parameter int unsigned BAD_GRANT_PERCENT = 3;
  parameter int unsigned HOST_DELAY_MAX = 60;
  parameter int unsigned RACE_MIN = 0;
  parameter int unsigned SNOOP_LIST_MIN = 0;

  localparam int unsigned DrainCycles = 20000;
  localparam int unsigned OpTimeout = 20000;
  localparam int unsigned ReadSlots = 64;
  localparam int unsigned WriteSlotsPerBank = 32;
  localparam int unsigned FreeLimit = 6;

  // ---------------------------------------------------------------- DUT
  `include "chx_tracker_dut.svh"

  // Picks of each bank, seen in the cycle they are made
  logic [BANKS-1:0] pick_valid;
  trk_idx_t [BANKS-1:0] pick_idx;
  trk_op_kind_e [BANKS-1:0] pick_kind;

  for (genvar bank = 0; bank < BANKS; bank++) begin : g_pick
    assign pick_valid[bank] = u_dut.g_bank[bank].u_issue.pick_valid;
    assign pick_idx[bank]   = u_dut.g_bank[bank].u_issue.pick_idx;
    assign pick_kind[bank]  = u_dut.g_bank[bank].u_issue.pick_kind;
  end

  // Fill buffer: the line read in one cycle is on the output after the next clock edge, and
  // only in that cycle
  always @(posedge clk) begin
    fill_data <= fill_read_valid ? fill_store[fill_read_slot] : '0;
  end

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // ---------------------------------------------------------------- Reference model
  typedef struct {
    bit          is_snoop;
    op_ref_t     op;
    bit          error;
    snp_idx_t    snoop_idx;
    snp_opcode_e snoop_opcode;
    uqid_t       snoop_uqid;
    bit          snoop_data;
    go_state_e   snoop_state;
    bit          needs_fill;
  } item_t;

  class entry_c;
    bit              live;
    bit              freed;
    int              created;
    int              freeable_since;
    trk_kind_e       kind;
    d2h_req_opcode_e opcode;
    line_addr_t      line;
    op_ref_t         primary;
    region_mode_e    mode;
    bit              mode_known;
    bit              allocated;
    way_idx_t        way;
    bit              vb_valid;
    vb_idx_t         vb_idx;
    bit              request_pending;
    bit              response_wait;
    bit              granted;
    go_state_e       grant_state;
    go_state_e       fill_state;
    bit              error;
    bit              lost;
    bit              data_here;
    bit              data_promised;
    line_data_t      data;
    bit              completion_issued;
    bit              completion_done;
    bit              primary_replay;
    bit              op_in_flight;
    trk_op_kind_e    expected_kind;
    item_t           expected_item;
    bit              expected_from_list;
    bit              snoop_in_flight;
    bit              evb_drop;
    bit              pull_error;
    bit              pull_wait;
    int              answered;
    int              write_count;
    item_t           items              [$];
  endclass

  class op_c;
    int           bank;
    bit           is_write;
    slot_t        slot;
    line_addr_t   line;
    region_mode_e mode;
    int           issued;
  endclass

  typedef struct {
    int         due;
    bit         is_data;
    trk_idx_t   cqid;
    h2d_rsp_t   rsp;
    line_data_t data;
  } host_msg_t;

  typedef struct {
    int       due;
    trk_idx_t idx;
  } done_msg_t;

  typedef struct {
    bit           valid;
    int           source;
    op_ref_t      op;
    line_addr_t   line;
    region_mode_e mode;
    trk_idx_t     token;
    trk_op_t      top;
    snp_opcode_e  snoop_opcode;
    snp_idx_t     snoop_idx;
    uqid_t        snoop_uqid;
  } pipe_t;

  // Snoop engine entries as the tracker sees them: taken by a snoop in the bank, kept while its
  // deferred action waits, with the link and action the tracker wrote
  typedef struct {
    bit          busy;
    bit          deferred;
    bit          fold;
    bit          complete;
    bit          sent;
    bit          action_written;
    bit          linked;
    trk_idx_t    owner;
    snp_opcode_e opcode;
    uqid_t       uqid;
    snp_idx_t    next;
    snp_action_t action;
  } engine_entry_t;

  localparam engine_entry_t EngineIdle = '{opcode: snp_opcode_e'(0), default: '0};

  typedef struct {
    vio_type_e kind;
    channel_e channel;
    logic [UQID_W-1:0] tag;
  } vio_expect_t;

  localparam int SourceNew = 0;
  localparam int SourceTracker = 1;
  localparam int SourceSnoop = 2;

  entry_c entries[TRK_ENTRIES];
  engine_entry_t engine[SNP_ENTRIES];
  bit fill_expected[BANKS];
  snp_head_t engine_read[BANKS];
  trk_idx_t fill_expected_idx[BANKS];
  op_c ops[int];
  bit reserved[TRK_ENTRIES];
  way_state_e cache[line_addr_t];
  host_msg_t host_queue[$];
  done_msg_t evb_queue[$];
  done_msg_t axi_queue[$];
  vio_expect_t vio_expected[$];
  bit fill_busy[FILL_ENTRIES];
  line_data_t fill_store[FILL_ENTRIES];
  pipe_t s2[BANKS];
  pipe_t s3[BANKS];
  trk_idx_t bypass_idx[BANKS][$];
  line_addr_t bypass_line[BANKS][$];
  line_addr_t line_pool[BANKS][LINES_PER_BANK];
  region_mode_e line_mode[line_addr_t];

  trk_idx_t rsp_pending_cqid;
  bit grant_expected;
  line_addr_t grant_expected_line;
  logic [1:0] grant_expected_opcode;
  int unsigned fill_stat_window;
  int unsigned fill_seen_window;
  int unsigned errors;
  int unsigned cycle;
  bit traffic_on;
  int unsigned ops_issued;
  int unsigned ops_done;
  int unsigned ops_error;
  int unsigned joins;
  int unsigned fills_seen;
  int unsigned fill_stats;
  int unsigned evict_requests[3];
  int unsigned evict_stats[3];
  int unsigned snoops_kept;
  int unsigned longest_snoop_list;
  int unsigned snoop_links;
  int unsigned snoops_folded;
  int unsigned snoops_complete;
  int unsigned snoops_on_error;
  int unsigned nodata_behind_data;
  int unsigned pop_and_append;
  int unsigned snoops_ahead;
  int unsigned joins_behind_snoop;
  int unsigned snoop_ops;
  int unsigned replays;
  int unsigned waits;
  int unsigned evictions;
  int unsigned wrinvs;
  int unsigned upgrades;
  int unsigned lost_upgrades;
  int unsigned errors_granted;
  int unsigned strays;
  int unsigned vio_seen;
  int unsigned vio_lost;
  int unsigned cam_hits;
  int unsigned answered_evict_hits;
  int unsigned masked_frees;
  int unsigned resets;

  // Reference of the drain snapshot: evictions live when it is taken, until their own answer or
  // data done, and whether any was left after each of the last two cycles
  bit [TRK_ENTRIES-1:0] snapshot_ref;
  bit [1:0] snapshot_any;
  int unsigned snapshots;
  int unsigned snapshot_replays;

  task automatic check(bit condition, string message);
    if (!condition) begin
      errors++;
      if (errors <= 20) $error("cycle %0d: %s", cycle, message);
    end
  endtask

  function automatic string describe(entry_c entry);
    return $sformatf(
        {
          "live %0d freed %0d kind %0d granted %0d error %0d data %0d/%0d ",
          "issued %0d done %0d replay %0d flight %0d items %0d snoop %0d"
        },
        entry.live,
        entry.freed,
        entry.kind,
        entry.granted,
        entry.error,
        entry.data_here,
        data_expected(
            entry
        ),
        entry.completion_issued,
        entry.completion_done,
        entry.primary_replay,
        entry.op_in_flight,
        entry.items.size(),
        entry.snoop_in_flight
    );
  endfunction

  function automatic item_t blank_item();
    item_t item;
    item.is_snoop = 1'b0;
    item.op = '0;
    item.error = 1'b0;
    item.snoop_idx = '0;
    item.snoop_opcode = SNP_DATA;
    item.snoop_uqid = '0;
    item.snoop_data = 1'b0;
    item.snoop_state = GO_I;
    item.needs_fill = 1'b0;
    return item;
  endfunction

  function automatic pipe_t blank_pipe();
    pipe_t stage;
    stage.valid = 1'b0;
    stage.source = SourceNew;
    stage.op = '0;
    stage.line = '0;
    stage.mode = MODE_WB;
    stage.token = '0;
    stage.top = '0;
    stage.snoop_opcode = SNP_DATA;
    stage.snoop_idx = '0;
    stage.snoop_uqid = '0;
    return stage;
  endfunction

  function automatic int op_key(int bank, op_ref_t reference);
    return bank * 128 + (reference.is_write ? 64 : 0) + int'(reference.slot);
  endfunction

  function automatic int op_bank(line_addr_t line);
    return int'(line_bank(line));
  endfunction

  function automatic line_data_t random_line();
    line_data_t value;
    for (int unsigned word = 0; word < LINE_W / 32; word++) begin
      value[word*32+:32] = $urandom();
    end
    return value;
  endfunction

  function automatic bit line_has_entry(line_addr_t line);
    for (int unsigned index = 0; index < TRK_ENTRIES; index++) begin
      if (entries[index].live && !entries[index].freed && entries[index].line == line) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic bit data_expected(entry_c entry);
    return (entry.kind == TRK_READ) || (entry.kind == TRK_OWN) ||
        ((entry.kind == TRK_UPGRADE) && entry.lost);
  endfunction

  function automatic bit snoop_items(entry_c entry);
    foreach (entry.items[position]) begin
      if (entry.items[position].is_snoop) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic bit freeable(entry_c entry);
    return entry.live && !entry.freed && (entry.kind == TRK_REPLAY) && !entry.op_in_flight &&
        (entry.items.size() == 0) && !entry.snoop_in_flight && !entry.primary_replay;
  endfunction

  // Next operation an entry must send, from the ordering rules
  function automatic bit next_operation(entry_c entry, output trk_op_kind_e kind,
                                        output bit from_list);
    bit completion_ready;
    kind = TOP_REPLAY;
    from_list = 1'b0;
    if (!entry.live || entry.freed || entry.op_in_flight) return 1'b0;
    completion_ready = ((entry.kind == TRK_READ) || (entry.kind == TRK_OWN) ||
                        (entry.kind == TRK_UPGRADE)) && entry.granted &&
        (entry.data_here || !data_expected(entry)) && !entry.completion_issued;
    if ((entry.items.size() != 0) && entry.items[0].is_snoop && !entry.items[0].needs_fill &&
        !entry.primary_replay) begin
      kind = TOP_SNOOP;
      return 1'b1;
    end
    if (completion_ready) begin
      if (entry.error) kind = TOP_FILL_ERR;
      else if ((entry.kind == TRK_UPGRADE) && !entry.lost) kind = TOP_GRANT;
      else kind = TOP_FILL;
      return 1'b1;
    end
    if ((entry.kind == TRK_WAIT) || (entry.primary_replay && (entry.kind == TRK_REPLAY))) begin
      kind = TOP_REPLAY;
      return 1'b1;
    end
    if ((entry.kind == TRK_REPLAY) && (entry.items.size() != 0) && !entry.items[0].is_snoop) begin
      from_list = 1'b1;
      kind = entry.items[0].error ? TOP_REPLAY_ERR : TOP_REPLAY;
      return 1'b1;
    end
    return 1'b0;
  endfunction

  // Complete an accelerator operation exactly once
  task automatic complete_op(int bank, op_ref_t reference, bit error, string where);
    int key = op_key(bank, reference);
    check(ops.exists(key), $sformatf(
          "%s completes unknown op bank %0d write %0d slot %0d",
          where,
          bank,
          reference.is_write,
          reference.slot
          ));
    if (ops.exists(key)) begin
      ops.delete(key);
      ops_done++;
      if (error) ops_error++;
    end
  endtask

  task automatic start_entry(trk_idx_t index);
    if (!entries[index].live || entries[index].freed) begin
      entries[index] = new();
      entries[index].live = 1'b1;
      entries[index].created = cycle;
    end
    reserved[index] = 1'b0;
  endtask

  // Model of a request or a wait made by a resolve
  task automatic model_request(trk_idx_t index, d2h_req_opcode_e opcode, line_addr_t line,
                               op_ref_t primary, region_mode_e mode, bit allocated, bit fresh);
    entry_c entry;
    start_entry(index);
    entry = entries[index];
    if (fresh) entry.write_count = primary.is_write;
    unique case (opcode)
      D2H_RD_OWN: entry.kind = TRK_OWN;
      D2H_RD_OWN_NO_DATA: entry.kind = TRK_UPGRADE;
      D2H_WR_INV: entry.kind = TRK_WRINV;
      default: entry.kind = TRK_READ;
    endcase
    entry.opcode = opcode;
    entry.line = line;
    entry.primary = primary;
    entry.mode = mode;
    entry.mode_known = 1'b1;
    entry.allocated = allocated;
    entry.vb_valid = 1'b0;
    entry.request_pending = 1'b1;
    entry.response_wait = 1'b0;
    entry.granted = 1'b0;
    entry.error = 1'b0;
    entry.lost = 1'b0;
    entry.data_here = 1'b0;
    entry.data_promised = 1'b0;
    entry.completion_issued = 1'b0;
    entry.completion_done = 1'b0;
    entry.primary_replay = 1'b0;
    entry.op_in_flight = 1'b0;
    entry.pull_wait = 1'b0;
  endtask

  task automatic model_wait(trk_idx_t index, line_addr_t line, op_ref_t primary, region_mode_e mode,
                            bit fresh);
    entry_c entry;
    start_entry(index);
    entry = entries[index];
    if (fresh) entry.write_count = primary.is_write;
    entry.kind = TRK_WAIT;
    entry.line = line;
    entry.primary = primary;
    entry.mode = mode;
    entry.mode_known = 1'b1;
    entry.allocated = 1'b0;
    entry.granted = 1'b0;
    entry.completion_issued = 1'b0;
    entry.completion_done = 1'b0;
    entry.primary_replay = 1'b0;
    entry.op_in_flight = 1'b0;
    waits++;
  endtask

  // ---------------------------------------------------------------- Bank behaviour
  function automatic line_addr_t pick_line(int bank);
    return line_pool[bank][$urandom_range(0, LINES_PER_BANK-1)];
  endfunction

  function automatic bit free_slot(int bank, bit is_write, output slot_t slot);
    int base = is_write ? bank * WriteSlotsPerBank : 0;
    int span = is_write ? WriteSlotsPerBank : ReadSlots;
    int start = $urandom_range(0, span - 1);
    for (int step = 0; step < span; step++) begin
      op_ref_t reference;
      reference.is_write = is_write;
      reference.slot = slot_t'(base + (start + step) % span);
      if (!ops.exists(op_key(bank, reference))) begin
        slot = reference.slot;
        return 1'b1;
      end
    end
    slot = '0;
    return 1'b0;
  endfunction

  // A miss: request a line, maybe with a victim, or wait for a resource
  task automatic resolve_miss(int bank, trk_idx_t index, op_ref_t reference, line_addr_t line,
                              region_mode_e mode, bit fresh, inout rsv_trk_t outcome);
    line_addr_t victims[$];
    bit want_victim;
    if (reference.is_write && (mode != MODE_WB)) begin
      outcome.request_valid = 1'b1;
      outcome.request_idx = index;
      outcome.request_opcode = D2H_WR_INV;
      outcome.request_line = line;
      outcome.request_op = reference;
      outcome.request_mode = mode;
      outcome.request_allocated = 1'b0;
      if (cache.exists(line)) cache.delete(line);
      model_request(index, D2H_WR_INV, line, reference, mode, 1'b0, fresh);
      wrinvs++;
      return;
    end
    if ($urandom_range(1, 100) <= 8) begin
      outcome.wait_valid = 1'b1;
      outcome.wait_idx = index;
      outcome.wait_op = reference;
      outcome.wait_line = line;
      outcome.wait_mode = mode;
      model_wait(index, line, reference, mode, fresh);
      return;
    end
    want_victim = (mode != MODE_STREAM) && ($urandom_range(1, 100) <= 40);
    if (want_victim) begin
      foreach (cache[candidate]) begin
        if ((op_bank(
                candidate
            ) == bank) && (candidate != line) && (cache[candidate] inside {WAY_S, WAY_E, WAY_M}) &&
                !line_has_entry(
                candidate
            )) begin
          victims.push_back(candidate);
        end
      end
    end
    if (want_victim && (victims.size() != 0)) begin
      line_addr_t victim = victims[$urandom_range(0, victims.size()-1)];
      way_state_e state = cache[victim];
      trk_idx_t evict_index;
      d2h_req_opcode_e evict_opcode;
      bit with_data;
      if (!evict_token_valid[bank]) begin
        outcome.wait_valid = 1'b1;
        outcome.wait_idx = index;
        outcome.wait_op = reference;
        outcome.wait_line = line;
        outcome.wait_mode = mode;
        model_wait(index, line, reference, mode, fresh);
        return;
      end
      evict_index = evict_token_idx[bank];
      evict_token_take[bank] = 1'b1;
      if (state == WAY_M) begin
        evict_opcode = D2H_DIRTY_EVICT;
        with_data = 1'b1;
      end else if ((state == WAY_E) && $urandom_range(0, 1)) begin
        evict_opcode = D2H_CLEAN_EVICT;
        with_data = 1'b1;
      end else begin
        evict_opcode = D2H_CLEAN_EVICT_ND;
        with_data = 1'b0;
      end
      outcome.evict_valid = 1'b1;
      outcome.evict_idx = evict_index;
      outcome.evict_opcode = evict_opcode;
      outcome.evict_line = victim;
      outcome.evict_vb_valid = with_data;
      outcome.evict_vb_idx = vb_idx_t'($urandom());
      cache.delete(victim);
      start_entry(evict_index);
      entries[evict_index].kind = TRK_EVICT;
      entries[evict_index].opcode = evict_opcode;
      entries[evict_index].line = victim;
      entries[evict_index].vb_valid = with_data;
      entries[evict_index].vb_idx = outcome.evict_vb_idx;
      entries[evict_index].request_pending = 1'b1;
      entries[evict_index].write_count = 0;
      bypass_idx[bank].push_back(evict_index);
      bypass_line[bank].push_back(victim);
      evictions++;
    end
    outcome.request_valid = 1'b1;
    outcome.request_idx = index;
    outcome.request_opcode = reference.is_write ? D2H_RD_OWN : D2H_RD_SHARED;
    outcome.request_line = line;
    outcome.request_op = reference;
    outcome.request_mode = mode;
    outcome.request_allocated = (mode != MODE_STREAM);
    outcome.request_way = way_idx_t'($urandom());
    if (mode != MODE_STREAM) cache[line] = WAY_FP;
    model_request(index, outcome.request_opcode, line, reference, mode, outcome.request_allocated,
                  fresh);
    entries[index].way = outcome.request_way;
  endtask

  // An accelerator operation meets the cache
  task automatic resolve_access(int bank, trk_idx_t index, op_ref_t reference, line_addr_t line,
                                region_mode_e mode, bit fresh, inout rsv_trk_t outcome,
                                output bit performed);
    way_state_e state = cache.exists(line) ? cache[line] : WAY_I;
    performed = 1'b0;
    if (!reference.is_write && (state inside {WAY_S, WAY_E, WAY_M})) begin
      performed = 1'b1;
    end else if (reference.is_write && (mode == MODE_WB) && (state inside {WAY_E, WAY_M})) begin
      cache[line] = WAY_M;
      performed   = 1'b1;
    end else if (reference.is_write && (mode == MODE_WB) && (state == WAY_S)) begin
      cache[line] = WAY_SU;
      outcome.request_valid = 1'b1;
      outcome.request_idx = index;
      outcome.request_opcode = D2H_RD_OWN_NO_DATA;
      outcome.request_line = line;
      outcome.request_op = reference;
      outcome.request_mode = mode;
      outcome.request_allocated = 1'b1;
      outcome.request_way = way_idx_t'($urandom());
      model_request(index, D2H_RD_OWN_NO_DATA, line, reference, mode, 1'b1, fresh);
      entries[index].way = outcome.request_way;
      upgrades++;
    end else begin
      resolve_miss(bank, index, reference, line, mode, fresh, outcome);
    end
    if (outcome.request_valid || outcome.wait_valid) begin
      bypass_idx[bank].push_back(index);
      bypass_line[bank].push_back(line);
    end
  endtask

  // Snoop met a line: record it on a granted entry, or change the cache directly
  task automatic resolve_snoop(int bank, line_addr_t line, snp_opcode_e opcode, bit hit,
                               trk_idx_t index, snp_idx_t snoop_idx, uqid_t snoop_uqid,
                               inout rsv_trk_t outcome);
    entry_c entry = hit ? entries[index] : null;
    way_state_e state = cache.exists(line) ? cache[line] : WAY_I;
    go_state_e effective;
    go_state_e after;
    bit as_modified;
    bit with_data;
    if (hit && (entry.kind == TRK_UPGRADE) && !entry.granted && (opcode == SNP_INV) &&
        (state == WAY_SU)) begin
      cache[line] = WAY_FP;
      outcome.upgrade_lost_valid = 1'b1;
      outcome.upgrade_lost_idx = index;
      entry.lost = 1'b1;
      lost_upgrades++;
      return;
    end
    if (hit && entry.granted && !(entry.kind inside {TRK_EVICT, TRK_WAIT, TRK_WRINV})) begin
      bit settled = entry.completion_done && !snoop_items(entry) && !entry.snoop_in_flight;
      if (!settled) begin
        effective = entry.grant_state;
      end else begin
        unique case (state)
          WAY_M:   effective = GO_M;
          WAY_E:   effective = GO_E;
          WAY_S:   effective = GO_S;
          default: effective = GO_I;
        endcase
      end
      if ((entry.mode != MODE_WB) && (effective == GO_E)) effective = GO_S;
      as_modified = (entry.write_count != 0) && (effective inside {GO_E, GO_M}) &&
          (entry.mode == MODE_WB);
      if (!settled || as_modified) begin
        if (as_modified) effective = GO_M;
        with_data = (effective == GO_M);
        unique case (opcode)
          SNP_INV:  after = GO_I;
          SNP_DATA: after = GO_S;
          default:  after = effective;
        endcase
        // A grant of I or Err leaves nothing to keep, as the bank answers RspIHitI
        if (!(effective inside {GO_S, GO_E, GO_M})) after = GO_I;
        if (effective == GO_ERR) snoops_on_error++;
        outcome.snoop_valid = 1'b1;
        outcome.snoop_trk_idx = index;
        outcome.snoop_idx = snoop_idx;
        outcome.snoop_opcode = opcode;
        outcome.snoop_uqid = snoop_uqid;
        engine[snoop_idx].deferred = 1'b1;
        engine[snoop_idx].owner = index;
        engine[snoop_idx].action.data = with_data;
        outcome.snoop_data = with_data;
        outcome.snoop_state = after;
        model_snoop(index, outcome);
        return;
      end
    end
    // No deferral: the cache changes at once
    if (state inside {WAY_S, WAY_E, WAY_M}) begin
      if (hit && !(entry.kind inside {TRK_REPLAY})) return;
      if (opcode == SNP_INV) cache.delete(line);
      else if (opcode == SNP_DATA) cache[line] = WAY_S;
    end
  endtask

  // A snoop without data that meets a fill not yet issued, with no snoop kept ahead of it, is
  // folded into the fill's state. Every other deferred snoop is kept: one with data behind every
  // waiting operation, one without data right behind the youngest kept snoop, or at the head of
  // the list when none is kept. A snoop kept while the entry's fill is still to come waits for it.
  task automatic model_snoop(trk_idx_t index, rsv_trk_t outcome);
    entry_c entry = entries[index];
    item_t item;
    int kept = 0;
    int last = -1;
    bit fill_pending = !entry.completion_done &&
        (entry.kind inside {TRK_READ, TRK_OWN, TRK_UPGRADE});
    foreach (entry.items[position]) begin
      if (entry.items[position].is_snoop) begin
        kept++;
        last = position;
      end
    end
    // A snoop without data that leaves the state the snoops before it leave has nothing to do
    if (!outcome.snoop_data && (outcome.snoop_state == entry.grant_state)) begin
      engine[outcome.snoop_idx].complete = 1'b1;
      snoops_complete++;
      return;
    end
    entry.grant_state = outcome.snoop_state;
    if (!outcome.snoop_data && (kept == 0) && !entry.snoop_in_flight &&
        !entry.completion_issued && fill_pending) begin
      entry.fill_state = outcome.snoop_state;
      engine[outcome.snoop_idx].fold = 1'b1;
      snoops_folded++;
      return;
    end
    item = blank_item();
    item.is_snoop = 1'b1;
    item.snoop_idx = outcome.snoop_idx;
    item.snoop_opcode = outcome.snoop_opcode;
    item.snoop_uqid = outcome.snoop_uqid;
    item.snoop_data = outcome.snoop_data;
    item.snoop_state = outcome.snoop_state;
    item.needs_fill = fill_pending;
    if (!outcome.snoop_data && (last >= 0) && entry.items[last].snoop_data) nodata_behind_data++;
    if (outcome.snoop_data) entry.items.push_back(item);
    else entry.items.insert(last + 1, item);
    snoops_kept++;
    if (kept + 1 > longest_snoop_list) longest_snoop_list = kept + 1;
    if (!outcome.snoop_data && (entry.items.size() > last + 2)) snoops_ahead++;
  endtask

  // Check a tracker operation against the entry's expected next operation
  task automatic check_tracker_op(int bank, trk_op_t top);
    entry_c entry = entries[top.idx];
    check(entry.live && !entry.freed, $sformatf("op kind %0d for dead entry %0d", top.kind, top.idx
          ));
    if (!entry.live || entry.freed) return;
    check(entry.op_in_flight, $sformatf("op for entry %0d with none picked", top.idx));
    check(top.kind == entry.expected_kind, $sformatf(
          "entry %0d op kind %0d, expected %0d", top.idx, top.kind, entry.expected_kind));
    check(top.line == entry.line, $sformatf("entry %0d op line wrong", top.idx));
    check(op_bank(top.line) == bank, "op sent to the wrong bank");
    unique case (top.kind)
      TOP_SNOOP: begin
        check(
            top.snoop_valid && (top.snoop_idx == entry.expected_item.snoop_idx) &&
              (top.snoop_uqid == entry.expected_item.snoop_uqid) &&
              (top.snoop_opcode == entry.expected_item.snoop_opcode) &&
              (top.snoop_data == entry.expected_item.snoop_data) &&
              (top.state == entry.expected_item.snoop_state),
            $sformatf("entry %0d deferred snoop fields differ", top.idx));
      end
      TOP_FILL: begin
        fills_seen++;
        fill_seen_window++;
        check(top.primary_valid && (top.primary == entry.primary), $sformatf(
              "entry %0d fill primary differs", top.idx));
        check(top.state == entry.fill_state, $sformatf(
              "entry %0d fill state %0d, expected %0d", top.idx, top.state, entry.fill_state));
        check(top.data == entry.data, $sformatf("entry %0d fill data differs", top.idx));
        check(top.allocated == entry.allocated, "fill allocation differs");
        check(!top.allocated || (top.way == entry.way), "fill way differs");
      end
      TOP_GRANT, TOP_FILL_ERR: begin
        check(top.primary_valid && (top.primary == entry.primary), $sformatf(
              "entry %0d completion primary differs", top.idx));
      end
      default: begin
        op_ref_t expected_op = entry.expected_from_list ? entry.expected_item.op : entry.primary;
        check(top.primary_valid && (top.primary == expected_op), $sformatf(
              "entry %0d replay op differs (got write %0d slot %0d)",
              top.idx,
              top.primary.is_write,
              top.primary.slot
              ));
        check(top.mode == entry.mode, "replay mode differs");
      end
    endcase
  endtask

  // Resolve of a tracker operation in the bank
  task automatic resolve_tracker_op(int bank, trk_op_t top, inout rsv_trk_t outcome);
    entry_c entry = entries[top.idx];
    bit performed;
    bit completes_write;
    completes_write = 1'b0;
    unique case (top.kind)
      TOP_FILL: begin
        if (top.allocated) begin
          if (top.state == GO_I) cache.delete(top.line);
          else if (top.state == GO_M) cache[top.line] = WAY_M;
          else if (top.state == GO_E) cache[top.line] = (top.mode == MODE_WB) ? WAY_E : WAY_S;
          else cache[top.line] = WAY_S;
          if (top.primary.is_write && (top.state inside {GO_E, GO_M})) cache[top.line] = WAY_M;
        end
        complete_op(bank, top.primary, 1'b0, "fill");
        completes_write = top.primary.is_write;
        outcome.done_valid = 1'b1;
      end
      TOP_GRANT: begin
        cache[top.line] = WAY_E;
        outcome.done_valid = 1'b1;
      end
      TOP_FILL_ERR: begin
        if (top.allocated) cache.delete(top.line);
        complete_op(bank, top.primary, 1'b1, "fill error");
        completes_write = top.primary.is_write;
        outcome.done_valid = 1'b1;
      end
      TOP_REPLAY_ERR: begin
        complete_op(bank, top.primary, 1'b1, "replay error");
        completes_write = top.primary.is_write;
        outcome.done_valid = 1'b1;
      end
      TOP_SNOOP: begin
        if (cache.exists(top.line) && (cache[top.line] inside {WAY_S, WAY_E, WAY_M})) begin
          if (top.state == GO_I) cache.delete(top.line);
          else if (top.state == GO_S) cache[top.line] = WAY_S;
        end
        outcome.done_valid = 1'b1;
        outcome.snoop_done_valid = 1'b1;
        outcome.snoop_done_idx = top.snoop_idx;
        check(engine[top.snoop_idx].busy && engine[top.snoop_idx].deferred &&
                !engine[top.snoop_idx].sent, $sformatf(
              "deferred snoop %0d sent to the bank twice or never kept", top.snoop_idx));
        engine[top.snoop_idx].sent = 1'b1;
      end
      default: begin
        replays++;
        resolve_access(bank, top.idx, top.primary, top.line, top.mode, 1'b0, outcome, performed);
        if (performed) begin
          complete_op(bank, top.primary, 1'b0, "replay");
          completes_write = top.primary.is_write;
          outcome.done_valid = 1'b1;
        end
      end
    endcase
    if (outcome.done_valid) begin
      outcome.done_idx = top.idx;
      model_done(top.idx, completes_write);
      if (top.kind inside {TOP_FILL, TOP_FILL_ERR, TOP_GRANT}) begin
        fill_expected[bank] = 1'b1;
        fill_expected_idx[bank] = top.idx;
      end
    end
  endtask

  task automatic model_done(trk_idx_t index, bit completes_write);
    entry_c entry = entries[index];
    check(entry.op_in_flight, $sformatf("done for entry %0d with no op in flight", index));
    entry.op_in_flight = 1'b0;
    if (completes_write) entry.write_count--;
    unique case (entry.expected_kind)
      TOP_FILL, TOP_FILL_ERR, TOP_GRANT: begin
        entry.completion_done = 1'b1;
        entry.kind = TRK_REPLAY;
        entry.primary_replay = (entry.expected_kind == TOP_GRANT);
        foreach (entry.items[position]) entry.items[position].needs_fill = 1'b0;
      end
      TOP_SNOOP: entry.snoop_in_flight = 1'b0;
      default:   if (entry.kind == TRK_WAIT) entry.kind = TRK_REPLAY;
    endcase
  endtask

  // ---------------------------------------------------------------- Host behaviour
  task automatic schedule(host_msg_t message);
    host_queue.push_back(message);
  endtask

  function automatic go_state_e pick_grant(entry_c entry, output bit bad);
    int roll = $urandom_range(1, 100);
    bad = 1'b0;
    if (roll <= 4) return GO_ERR;
    if (roll <= 4 + BAD_GRANT_PERCENT) begin
      bad = 1'b1;
      unique case (entry.kind)
        TRK_READ: return GO_M;
        TRK_OWN:  return GO_S;
        default:  return GO_M;
      endcase
    end
    unique case (entry.kind)
      TRK_READ: begin
        int pick = $urandom_range(0, 9);
        return (pick < 5) ? GO_S : (pick < 9) ? GO_E : GO_I;
      end
      TRK_OWN: return $urandom_range(0, 1) ? GO_M : GO_E;
      default: return GO_E;
    endcase
  endfunction

  // Answer a request the tracker sent
  task automatic host_answer(trk_idx_t index);
    entry_c entry = entries[index];
    host_msg_t message;
    int roll = $urandom_range(1, 100);
    message = '{default: '0};
    message.cqid = index;
    message.rsp.cqid = index;
    message.due = cycle + $urandom_range(2, HOST_DELAY_MAX);
    if (roll <= 2) begin
      message.rsp.opcode = 2'd3;
      message.rsp.state  = 3'(GO_S);
    end else if (entry.kind == TRK_EVICT) begin
      if (entry.vb_valid) begin
        message.rsp.opcode = (roll <= 2 + BAD_GRANT_PERCENT) ?
            2'(H2D_GO) : ($urandom_range(0, 1) ? 2'(H2D_GO_WRITE_DROP) : 2'(H2D_GO_WRITE_PULL));
        message.rsp.state = 3'(GO_I);
      end else begin
        message.rsp.opcode = (roll <= 2 + BAD_GRANT_PERCENT) ? 2'(H2D_GO_WRITE_PULL) : 2'(H2D_GO);
        message.rsp.state  = 3'(GO_I);
      end
    end else if (entry.kind == TRK_WRINV) begin
      message.rsp.opcode = (roll <= 2 + BAD_GRANT_PERCENT) ? 2'(H2D_GO) : 2'(H2D_GO_WRITE_PULL);
      message.rsp.state  = (roll <= 2 + BAD_GRANT_PERCENT) ? 3'(GO_ERR) : 3'(GO_I);
    end else begin
      bit bad;
      message.rsp.opcode = 2'(H2D_GO);
      message.rsp.state  = 3'(pick_grant(entry, bad));
    end
    schedule(message);
  endtask

  task automatic host_send_data(trk_idx_t index);
    host_msg_t message;
    message = '{default: '0};
    message.is_data = 1'b1;
    message.cqid = index;
    message.data = random_line();
    message.due = cycle + $urandom_range(2, HOST_DELAY_MAX);
    entries[index].data_promised = 1'b1;
    schedule(message);
  endtask

  // Work out what the tracker must do with a response, and apply it to the model
  task automatic model_response(h2d_rsp_t message);
    entry_c entry = entries[message.cqid];
    bit allowed;
    bit go = (message.opcode == H2D_GO);
    bit pull = (message.opcode == H2D_GO_WRITE_PULL);
    bit drop = (message.opcode == H2D_GO_WRITE_DROP);
    bit known = go || pull || drop;
    go_state_e state = go_state_e'(message.state);
    grant_expected = entry.live && !entry.freed && entry.response_wait;
    grant_expected_line = entry.line;
    grant_expected_opcode = message.opcode;
    if (!(entry.live && !entry.freed && entry.response_wait)) begin
      vio_expected.push_back('{VIO_NO_ENTRY, CH_H2D_RSP, UQID_W'(message.cqid)});
      return;
    end
    allowed = 1'b0;
    unique case (entry.kind)
      TRK_READ: allowed = go && (message.state <= 3'(GO_ERR)) && (state != GO_M);
      TRK_OWN: allowed = go && (state inside {GO_E, GO_M, GO_ERR});
      TRK_UPGRADE: allowed = go && (state inside {GO_E, GO_ERR});
      TRK_WRINV: allowed = pull;
      TRK_EVICT: allowed = entry.vb_valid ? (pull || drop) : (go && (state == GO_I));
      default: allowed = 1'b0;
    endcase
    if (!allowed) begin
      vio_expected.push_back('{known ? VIO_BAD_GRANT : VIO_BAD_OPCODE, CH_H2D_RSP,
                             UQID_W'(message.cqid)});
    end
    entry.response_wait = 1'b0;
    unique case (entry.kind)
      TRK_EVICT: begin
        if (entry.vb_valid) begin
          entry.granted   = 1'b1;
          entry.pull_wait = 1'b1;
          entry.evb_drop  = allowed && drop;
          entry.answered  = cycle;
        end else begin
          entry.kind = TRK_REPLAY;
          entry.granted = 1'b0;
          end_snapshot_member(message.cqid);
        end
      end
      TRK_WRINV: begin
        entry.granted = 1'b1;
        entry.pull_wait = 1'b1;
        entry.pull_error = !allowed;
        if (!allowed) foreach (entry.items[position]) entry.items[position].error = 1'b1;
      end
      default: begin
        entry.granted = 1'b1;
        entry.error = !allowed || (state == GO_ERR);
        entry.grant_state = entry.error ? GO_ERR : state;
        entry.fill_state = entry.grant_state;
        if (entry.error) begin
          errors_granted++;
          foreach (entry.items[position]) entry.items[position].error = 1'b1;
        end
        if (data_expected(entry) && !entry.data_promised) host_send_data(message.cqid);
      end
    endcase
  endtask

  // ---------------------------------------------------------------- Reset of the models
  task automatic clear_models();
    for (int unsigned index = 0; index < TRK_ENTRIES; index++) begin
      entries[index]  = new();
      reserved[index] = 1'b0;
    end
    ops.delete();
    cache.delete();
    snapshot_ref = '0;
    snapshot_any = '0;
    host_queue.delete();
    evb_queue.delete();
    axi_queue.delete();
    vio_expected.delete();
    for (int unsigned slot = 0; slot < FILL_ENTRIES; slot++) fill_busy[slot] = 1'b0;
    for (int unsigned snoop = 0; snoop < SNP_ENTRIES; snoop++) engine[snoop] = EngineIdle;
    for (int unsigned bank = 0; bank < BANKS; bank++) begin
      fill_expected[bank] = 1'b0;
      engine_read[bank] = '0;
    end
    for (int unsigned bank = 0; bank < BANKS; bank++) begin
      s2[bank] = blank_pipe();
      s3[bank] = blank_pipe();
      bypass_idx[bank].delete();
      bypass_line[bank].delete();
    end
  endtask

  task automatic drive_idle();
    token_take = '0;
    evict_token_take = '0;
    lookup_valid = '0;
    lookup_line = '0;
    result = '0;
    op_ready = '0;
    rsp_valid = 1'b0;
    rsp = '0;
    data_valid = 1'b0;
    data_cqid = '0;
    data_slot = '0;
    req_ready = 1'b0;
    evb_done_valid = 1'b0;
    evb_done_idx = '0;
    axi_pull_ready = 1'b0;
    axi_done_valid = 1'b0;
    axi_done_idx = '0;
    drain_active = 1'b0;
    drain_range = '0;
    evict_snapshot = 1'b0;
    snoop_next = '0;
  endtask

  // Snoop engine side of the deferred snoop lists: answer the successor read of the previous
  // cycle, read the next one from the links written so far, then take this cycle's links and
  // completions
  task automatic engine_step();
    for (int unsigned bank = 0; bank < BANKS; bank++) begin
      snp_idx_t next = engine[snoop_next_idx[bank]].next;
      snoop_next[bank] = engine_read[bank];
      engine_read[bank].idx = next;
      engine_read[bank].opcode = engine[next].opcode;
      engine_read[bank].uqid = engine[next].uqid;
      engine_read[bank].action = engine[next].action;
    end
    for (int unsigned bank = 0; bank < BANKS; bank++) begin
      if (snoop_link_valid[bank]) begin
        snp_link_t link = snoop_link[bank];
        snoop_links++;
        check(engine[link.idx].busy && engine[link.idx].deferred &&
                !engine[link.idx].action_written, $sformatf(
              "link of snoop %0d that is not kept or was linked before", link.idx));
        check((link.action.data == engine[link.idx].action.data) &&
                (link.fold == engine[link.idx].fold) &&
                (link.complete == engine[link.idx].complete), $sformatf(
              "link of snoop %0d has the wrong data need, fold or completion", link.idx));
        check(!link.fold || ((link.owner == engine[link.idx].owner) && !link.prev_valid), $sformatf(
              "folded snoop %0d names the wrong entry or a list tail", link.idx));
        engine[link.idx].action = link.action;
        engine[link.idx].action_written = 1'b1;
        if (link.complete) begin
          check(!link.prev_valid, $sformatf("complete snoop %0d linked to a tail", link.idx));
          engine[link.idx] = EngineIdle;
        end else if (link.prev_valid) begin
          check(engine[link.prev].busy && engine[link.prev].deferred && !engine[link.prev].linked &&
                  (engine[link.prev].owner == engine[link.idx].owner), $sformatf(
                "snoop %0d linked behind snoop %0d, which is not the tail of its list",
                link.idx, link.prev));
          engine[link.prev].next = link.idx;
          engine[link.prev].linked = 1'b1;
        end
      end
      if (snoop_done_valid[bank]) begin
        check(engine[snoop_done_idx[bank]].busy && engine[snoop_done_idx[bank]].sent, $sformatf(
              "completion of snoop %0d that was never sent", snoop_done_idx[bank]));
        engine[snoop_done_idx[bank]] = EngineIdle;
      end

      // A performed fill frees the snoops folded into it
      check((snoop_fill_valid[bank] == fill_expected[bank]) &&
              (!fill_expected[bank] || (snoop_fill_idx[bank] == fill_expected_idx[bank])),
            $sformatf("fill report of bank %0d differs", bank));
      if (snoop_fill_valid[bank]) begin
        for (int unsigned snoop = 0; snoop < SNP_ENTRIES; snoop++) begin
          if (engine[snoop].busy && engine[snoop].fold &&
              (engine[snoop].owner == snoop_fill_idx[bank])) begin
            check(engine[snoop].action_written, $sformatf(
                  "folded snoop %0d performed before its link", snoop));
            engine[snoop] = EngineIdle;
          end
        end
      end
      fill_expected[bank] = 1'b0;
    end
  endtask

  function automatic bit engine_take(output snp_idx_t index);
    int start = $urandom_range(0, SNP_ENTRIES - 1);
    for (int step = 0; step < SNP_ENTRIES; step++) begin
      int candidate = (start + step) % SNP_ENTRIES;
      if (!engine[candidate].busy) begin
        index = snp_idx_t'(candidate);
        return 1'b1;
      end
    end
    index = '0;
    return 1'b0;
  endfunction

  // ---------------------------------------------------------------- One cycle of the environment
  // Inputs are driven after the negative edge from the outputs settled after the positive edge.
  task automatic step();
    rsv_trk_t outcome[BANKS];
    bit accepted_op[BANKS];
    trk_op_t accepted[BANKS];
    int first_picked[BANKS];
    trk_idx_t bypass_previous_idx[$];
    line_addr_t bypass_previous_line[$];

    drive_idle();
    engine_step();

    // Monitor: eviction busy two cycles behind the snapshot; take a snapshot now and then
    check(evict_busy == snapshot_any[1], $sformatf(
          "eviction busy %0d, reference %0d", evict_busy, snapshot_any[1]));
    // Take it on a fixed schedule, so the random stream of the stimulus stays as it was
    evict_snapshot = ((cycle % 100) == 37);
    if (evict_snapshot) begin
      snapshots++;
      for (int unsigned index = 0; index < TRK_ENTRIES; index++) begin
        snapshot_ref[index] = entries[index].live && !entries[index].freed &&
            (entries[index].kind == TRK_EVICT);
      end
    end

    // Monitor: requests leaving, with backpressure
    req_ready = ($urandom_range(1, 100) <= 70);
    if (req_valid && req_ready) begin
      entry_c entry = entries[req.cqid];
      check(entry.live && !entry.freed && entry.request_pending, $sformatf(
            "request for entry %0d that has none pending", req.cqid));
      check(req.line == entry.line, $sformatf("request line differs for entry %0d", req.cqid));
      check(req.opcode == entry.opcode, $sformatf(
            "request opcode %0d differs for entry %0d", req.opcode, req.cqid));
      entry.request_pending = 1'b0;
      entry.response_wait   = 1'b1;
      if (req.opcode == D2H_DIRTY_EVICT) evict_requests[0]++;
      if (req.opcode == D2H_CLEAN_EVICT) evict_requests[1]++;
      if (req.opcode == D2H_CLEAN_EVICT_ND) evict_requests[2]++;
      host_answer(req.cqid);
      if (data_expected(entry) && ($urandom_range(0, 3) == 0)) host_send_data(req.cqid);
    end

    // Monitor: violations, and those the queue dropped, which stay unmatched
    vio_lost += vio.lost;
    if (vio.valid) begin
      int found = -1;
      vio_seen++;
      foreach (vio_expected[position]) begin
        if ((found < 0) && (vio_expected[position].kind == vio.kind) &&
            (vio_expected[position].channel == vio.channel) &&
            (vio_expected[position].tag == vio.tag)) begin
          found = position;
        end
      end
      check(found >= 0, $sformatf(
            "unexpected violation kind %0d channel %0d tag %0d", vio.kind, vio.channel, vio.tag));
      if (found >= 0) vio_expected.delete(found);
    end

    // Monitor: eviction answers
    if (evb_pull_valid) begin
      entry_c entry = entries[evb_pull.trk_idx];
      check(entry.live && (entry.kind == TRK_EVICT) && entry.vb_valid && entry.pull_wait, $sformatf(
            "eviction pull for entry %0d not waiting for one", evb_pull.trk_idx));
      check(evb_pull.idx == entry.vb_idx, "eviction pull names the wrong victim buffer entry");
      check(evb_pull.drop == entry.evb_drop, "eviction pull drop flag differs");
      evb_queue.push_back('{cycle + $urandom_range(1, 20), evb_pull.trk_idx});
    end

    // Monitor: uncached write pulls, with backpressure
    axi_pull_ready = ($urandom_range(1, 100) <= 60);
    if (axi_pull_valid && axi_pull_ready) begin
      entry_c entry = entries[axi_pull.trk_idx];
      check(entry.live && (entry.kind == TRK_WRINV) && entry.pull_wait, $sformatf(
            "write pull for entry %0d not waiting for one", axi_pull.trk_idx));
      check(axi_pull.slot == entry.primary.slot, "write pull slot differs");
      check(axi_pull.error == entry.pull_error, "write pull error flag differs");
      axi_queue.push_back('{cycle + $urandom_range(1, 20), axi_pull.trk_idx});
    end

    // Monitor: fill buffer frees
    if (fill_free_valid) begin
      check(fill_busy[fill_free_slot], $sformatf("free of free fill slot %0d", fill_free_slot));
      fill_busy[fill_free_slot] = 1'b0;
    end

    // Monitor: offers never name a live or reserved entry and are distinct
    for (int unsigned offer = 0; offer < 2 * BANKS; offer++) begin
      logic valid_offer = (offer < BANKS) ? token_valid[offer] : evict_token_valid[offer-BANKS];
      trk_idx_t index = (offer < BANKS) ? token_idx[offer] : evict_token_idx[offer-BANKS];
      if (valid_offer) begin
        if (entries[index].live && !entries[index].freed && freeable(entries[index])) begin
          entries[index].freed = 1'b1;
        end
        check(!(entries[index].live && !entries[index].freed), $sformatf(
              "offer of live entry %0d", index));
        check(!reserved[index], $sformatf("offer of reserved entry %0d", index));
        for (int unsigned other = 0; other < offer; other++) begin
          logic other_valid = (other < BANKS) ? token_valid[other] : evict_token_valid[other-BANKS];
          trk_idx_t other_index = (other < BANKS) ? token_idx[other] : evict_token_idx[other-BANKS];
          check(!(other_valid && (other_index == index)), "two offers name one entry");
        end
      end
    end

    // Banks: take tracker operations, run the pipeline
    for (int unsigned bank = 0; bank < BANKS; bank++) begin
      outcome[bank] = '0;
      accepted_op[bank] = 1'b0;
      if (op_valid[bank] && ($urandom_range(1, 100) <= 70)) begin
        op_ready[bank] = 1'b1;
        accepted_op[bank] = 1'b1;
        accepted[bank] = op[bank];
        check_tracker_op(bank, op[bank]);
      end
    end

    for (int unsigned bank = 0; bank < BANKS; bank++) begin
      pipe_t enter;
      enter = blank_pipe();

      // Resolve stage, with the entries the previous resolve made
      bypass_previous_idx = bypass_idx[bank];
      bypass_previous_line = bypass_line[bank];
      bypass_idx[bank].delete();
      bypass_line[bank].delete();
      if (s3[bank].valid) begin
        trk_match_t found = match[bank];
        bit hit = found.hit;
        trk_idx_t index = found.idx;
        entry_c owner;
        for (int position = 0; position < bypass_previous_line.size(); position++) begin
          if (bypass_previous_line[position] == s3[bank].line) begin
            hit   = 1'b1;
            index = bypass_previous_idx[position];
          end
        end
        check_match(s3[bank], found);
        if ((s3[bank].source == SourceTracker) && hit && (index == s3[bank].top.idx)) hit = 1'b0;
        unique case (s3[bank].source)
          SourceNew: begin
            if (hit) begin
              outcome[bank].join_valid = 1'b1;
              outcome[bank].join_idx = index;
              outcome[bank].join_op = s3[bank].op;
              outcome[bank].join_mode = s3[bank].mode;
              outcome[bank].release_valid = 1'b1;
              outcome[bank].release_idx = s3[bank].token;
              reserved[s3[bank].token] = 1'b0;
              model_join(index, s3[bank].op, s3[bank].mode);
            end else begin
              bit performed;
              resolve_access(bank, s3[bank].token, s3[bank].op, s3[bank].line, s3[bank].mode, 1'b1,
                             outcome[bank], performed);
              if (performed) begin
                complete_op(bank, s3[bank].op, 1'b0, "hit");
                outcome[bank].release_valid = 1'b1;
                outcome[bank].release_idx = s3[bank].token;
                reserved[s3[bank].token] = 1'b0;
              end
            end
          end
          SourceTracker: begin
            resolve_tracker_op(bank, s3[bank].top, outcome[bank]);
          end
          default: begin
            snoop_ops++;
            resolve_snoop(bank, s3[bank].line, s3[bank].snoop_opcode, hit, index,
                          s3[bank].snoop_idx, s3[bank].snoop_uqid, outcome[bank]);
            if (!outcome[bank].snoop_valid) engine[s3[bank].snoop_idx] = EngineIdle;
          end
        endcase
      end

      // Lookup stage
      s3[bank] = s2[bank];
      if (s2[bank].valid) begin
        lookup_valid[bank] = 1'b1;
        lookup_line[bank]  = s2[bank].line;
      end

      // Grant stage: one source a cycle
      if (accepted_op[bank]) begin
        enter.valid = 1'b1;
        enter.source = SourceTracker;
        enter.top = accepted[bank];
        enter.line = accepted[bank].line;
      end else if (traffic_on && ($urandom_range(1, 100) <= SNOOP_PERCENT) && engine_take(
              enter.snoop_idx
          )) begin
        enter.valid = 1'b1;
        enter.source = SourceSnoop;
        enter.line = pick_line(bank);
        enter.snoop_opcode = snp_opcode_e'($urandom_range(0, 2));
        enter.snoop_uqid = uqid_t'($urandom());
        engine[enter.snoop_idx].busy = 1'b1;
        engine[enter.snoop_idx].opcode = enter.snoop_opcode;
        engine[enter.snoop_idx].uqid = enter.snoop_uqid;
      end else if (traffic_on && token_valid[bank] && ($urandom_range(
              1, 100
          ) <= NEW_OP_PERCENT)) begin
        slot_t slot;
        bit is_write = $urandom_range(0, 2) == 0;
        if (free_slot(bank, is_write, slot)) begin
          op_c record = new();
          enter.valid = 1'b1;
          enter.source = SourceNew;
          enter.op.is_write = is_write;
          enter.op.slot = slot;
          enter.line = pick_line(bank);
          enter.mode = line_mode[enter.line];
          enter.token = token_idx[bank];
          token_take[bank] = 1'b1;
          reserved[enter.token] = 1'b1;
          record.bank = bank;
          record.is_write = is_write;
          record.slot = slot;
          record.line = enter.line;
          record.mode = enter.mode;
          record.issued = cycle;
          ops[op_key(bank, enter.op)] = record;
          ops_issued++;
        end
      end
      s2[bank] = enter;
    end

    for (int unsigned bank = 0; bank < BANKS; bank++) begin
      result[bank] = outcome[bank];
      if (u_dut.issue_apply_valid[bank] && (u_dut.issue_apply_kind[bank] == TOP_SNOOP) &&
          outcome[bank].snoop_valid && (outcome[bank].snoop_trk_idx == u_dut.issue_apply_idx[bank])) begin
        pop_and_append++;
      end
    end
    drive_host();
    drive_done();

    // Grants are reported to the snoop engine in the cycle they are applied
    #1;
    if ($test$plusargs("trace")) begin
      int traced;
      void'($value$plusargs("trace=%d", traced));
      $display(
          "trace %0d: dut valid %0d kind %0d pull %0d/%0d | axi v%0d r%0d idx %0d done %0d idx %0d | rsp %0d cqid %0d op %0d | model %s",
          cycle, u_dut.entry_valid[traced], u_dut.entry_kind[traced],
          u_dut.entry_write_pull_pending[traced], 0, axi_pull_valid, axi_pull_ready,
          axi_pull.trk_idx, axi_done_valid, axi_done_idx, rsp_valid, rsp.cqid, rsp.opcode,
          describe(entries[traced]));
    end
    check(grant.valid == grant_expected, "grant report valid differs");
    check(!grant_expected || (grant.line == grant_expected_line), "grant report line differs");
    check(!grant_expected || (grant.opcode == grant_expected_opcode),
          "grant report opcode differs");

    // Monitor: fill buffer reads, which may name the slot of data arriving in this cycle
    if (fill_read_valid) begin
      check(fill_busy[fill_read_slot], $sformatf("fill read of free slot %0d", fill_read_slot));
    end

    // Model: picks, which may use the grant and data of this cycle, fix the order of the
    // operations
    for (int unsigned bank = 0; bank < BANKS; bank++) begin
      first_picked[bank] = -1;
      if (pick_valid[bank]) begin
        trk_idx_t index = pick_idx[bank];
        entry_c entry = entries[index];
        trk_op_kind_e kind;
        bit from_list;
        bit has_op = next_operation(entry, kind, from_list);
        check(has_op, $sformatf("entry %0d picked with nothing to send: %s", index, describe(entry)
              ));
        check(!has_op || (kind == pick_kind[bank]), $sformatf(
              "entry %0d picked kind %0d, expected %0d", index, pick_kind[bank], kind));
        first_picked[bank] = index;
        entry.expected_kind = kind;
        entry.expected_from_list = from_list;
      end
    end

    // Model: pick effects land after the events of this cycle
    for (int unsigned bank = 0; bank < BANKS; bank++) begin
      if (first_picked[bank] >= 0) begin
        entry_c entry = entries[first_picked[bank]];
        entry.op_in_flight = 1'b1;
        unique case (entry.expected_kind)
          TOP_FILL, TOP_FILL_ERR, TOP_GRANT: entry.completion_issued = 1'b1;
          TOP_SNOOP: begin
            entry.snoop_in_flight = 1'b1;
            entry.expected_item   = entry.items.pop_front();
          end
          default: begin
            if (entry.expected_from_list) entry.expected_item = entry.items.pop_front();
            else entry.primary_replay = 1'b0;
          end
        endcase
      end
    end


    // Statistics pulses, sampled with this cycle's inputs
    if (stat[STAT_FILL]) fill_stat_window++;
    if (stat[STAT_EVICT_DIRTY]) evict_stats[0]++;
    if (stat[STAT_EVICT_CLEAN]) evict_stats[1]++;
    if (stat[STAT_EVICT_NODATA]) evict_stats[2]++;

    snapshot_any = {snapshot_any[0], |snapshot_ref};
  endtask

  // A snapshot member leaves on its eviction's answer or data done, even if reads joined it and
  // the entry goes on replaying them
  task automatic end_snapshot_member(trk_idx_t index);
    if (snapshot_ref[index] && (entries[index].items.size() != 0)) snapshot_replays++;
    snapshot_ref[index] = 1'b0;
  endtask

  // The lookup's match must agree with the model of live entries
  task automatic check_match(pipe_t stage, trk_match_t found);
    int candidates[$];
    bit found_is_candidate = 1'b0;
    for (int unsigned index = 0; index < TRK_ENTRIES; index++) begin
      // Entries made by the previous resolve are in the compare too, which saw their result
      if (entries[index].live && !entries[index].freed && (entries[index].line == stage.line)) begin
        candidates.push_back(index);
      end
    end
    foreach (candidates[position]) begin
      if (found.hit && (candidates[position] == int'(found.idx))) found_is_candidate = 1'b1;
    end
    if (found.hit) begin
      cam_hits++;
      check(found_is_candidate, $sformatf(
            "lookup of line %0h (source %0d) hit entry %0d, not live for it: %s line %0h",
            stage.line,
            stage.source,
            found.idx,
            describe(
                entries[found.idx]
            ),
            entries[found.idx].line
            ));
      if (found_is_candidate) begin
        entry_c entry = entries[found.idx];
        bit settled = entry.completion_done && !snoop_items(entry) && !entry.snoop_in_flight;
        check(found.kind == entry.kind, $sformatf(
              "entry %0d kind %0d, model %0d", found.idx, found.kind, entry.kind));
        check(found.granted == entry.granted, $sformatf("entry %0d granted differs", found.idx));
        // A snoop resolves no earlier than the cycle after its eviction's answer is applied, and
        // must find the answer there
        if ((entry.kind == TRK_EVICT) && entry.vb_valid && entry.granted &&
            (entry.answered == cycle - 1)) begin
          answered_evict_hits++;
        end
        check(found.data_here == settled, $sformatf("entry %0d data_here differs", found.idx));
        check(found.writes_waiting == (entry.write_count != 0), $sformatf(
              "entry %0d writes_waiting differs (model %0d)", found.idx, entry.write_count));
        check(
            !entry.granted || entry.completion_done ||
              !(entry.kind inside {TRK_READ, TRK_OWN, TRK_UPGRADE}) ||
              (found.grant_state == entry.grant_state),
            $sformatf("entry %0d grant state differs", found.idx));
        check(found.vb_valid == entry.vb_valid, "vb_valid differs");
      end
    end
    // Any other entry of the line must have finished and been freed since the compare
    foreach (candidates[position]) begin
      int index = candidates[position];
      if (found.hit && (index == int'(found.idx))) continue;
      check(freeable(entries[index]), $sformatf(
            "lookup of line %0h missed live entry %0d", stage.line, index));
      entries[index].freed = 1'b1;
      masked_frees++;
    end
  endtask

  task automatic model_join(trk_idx_t index, op_ref_t reference, region_mode_e mode);
    item_t item;
    item = blank_item();
    item.op = reference;
    if (snoop_items(entries[index])) joins_behind_snoop++;
    entries[index].items.push_back(item);
    if (reference.is_write) entries[index].write_count++;
    if (!entries[index].mode_known) begin
      entries[index].mode = mode;
      entries[index].mode_known = 1'b1;
    end
    joins++;
  endtask

  // Host messages due this cycle, one response and one data message
  task automatic drive_host();
    bit rsp_done = 1'b0;
    bit data_done = 1'b0;
    grant_expected = 1'b0;
    for (int position = 0; position < host_queue.size(); position++) begin
      host_msg_t message = host_queue[position];
      if (message.due > cycle) continue;
      if (!message.is_data && !rsp_done) begin
        rsp_valid = 1'b1;
        rsp = message.rsp;
        rsp_pending_cqid = message.cqid;
        model_response(message.rsp);
        rsp_done = 1'b1;
        host_queue.delete(position);
        position--;
      end else if (message.is_data && !data_done) begin
        int slot = -1;
        for (int unsigned candidate = 0; candidate < FILL_ENTRIES; candidate++) begin
          if (!fill_busy[candidate] && (slot < 0)) slot = candidate;
        end
        if (slot >= 0) begin
          entry_c entry = entries[message.cqid];
          fill_busy[slot] = 1'b1;
          fill_store[slot] = message.data;
          data_valid = 1'b1;
          data_cqid = message.cqid;
          data_slot = fill_idx_t'(slot);
          if (entry.live && !entry.freed && data_expected(
                  entry
              ) && !entry.data_here && !entry.request_pending) begin
            entry.data_here = 1'b1;
            entry.data = message.data;
          end else begin
            vio_expected.push_back('{VIO_NO_ENTRY, CH_H2D_DATA, UQID_W'(message.cqid)});
          end
          data_done = 1'b1;
          host_queue.delete(position);
          position--;
        end
      end
    end

    // Stray messages that name no waiting entry
    if (traffic_on && !rsp_done && ($urandom_range(1, 100) <= STRAY_PERCENT)) begin
      trk_idx_t index = trk_idx_t'($urandom());
      if (!entries[index].live || entries[index].freed) begin
        rsp_valid = 1'b1;
        rsp.opcode = 2'(H2D_GO);
        rsp.state = 3'(GO_S);
        rsp.cqid = index;
        rsp_pending_cqid = index;
        model_response(rsp);
        strays++;
      end
    end
    if (traffic_on && !data_done && ($urandom_range(1, 100) <= STRAY_PERCENT)) begin
      trk_idx_t index = trk_idx_t'($urandom());
      int slot = -1;
      for (int unsigned candidate = 0; candidate < FILL_ENTRIES; candidate++) begin
        if (!fill_busy[candidate] && (slot < 0)) slot = candidate;
      end
      if ((slot >= 0) && (!entries[index].live || entries[index].freed)) begin
        fill_busy[slot] = 1'b1;
        fill_store[slot] = random_line();
        data_valid = 1'b1;
        data_cqid = index;
        data_slot = fill_idx_t'(slot);
        vio_expected.push_back('{VIO_NO_ENTRY, CH_H2D_DATA, UQID_W'(index)});
        strays++;
      end
    end
  endtask

  // Eviction and uncached write completions
  task automatic drive_done();
    if ((evb_queue.size() != 0) && (evb_queue[0].due <= cycle)) begin
      done_msg_t message = evb_queue.pop_front();
      entry_c entry = entries[message.idx];
      evb_done_valid = 1'b1;
      evb_done_idx = message.idx;
      end_snapshot_member(message.idx);
      entry.pull_wait = 1'b0;
      entry.kind = TRK_REPLAY;
      entry.granted = 1'b0;
      entry.vb_valid = 1'b0;
    end
    if ((axi_queue.size() != 0) && (axi_queue[0].due <= cycle)) begin
      done_msg_t message = axi_queue.pop_front();
      entry_c entry = entries[message.idx];
      axi_done_valid = 1'b1;
      axi_done_idx   = message.idx;
      complete_op(op_bank(entry.line), entry.primary, entry.pull_error, "write pull");
      entry.pull_wait = 1'b0;
      entry.kind = TRK_REPLAY;
      entry.granted = 1'b0;
      entry.write_count--;
    end
  endtask

  // ---------------------------------------------------------------- Test sequence
  task automatic apply_reset(int unsigned length);
    rst_n = 1'b0;
    drive_idle();
    clear_models();
    repeat (length) @(negedge clk);
    check(!req_valid && !(|op_valid) && !evb_pull_valid && !axi_pull_valid,
          "outputs valid in reset");
    rst_n = 1'b1;
  endtask

  function automatic int live_entries();
    int count = 0;
    for (int unsigned index = 0; index < TRK_ENTRIES; index++) begin
      if (entries[index].live && !entries[index].freed && !freeable(entries[index])) count++;
    end
    return count;
  endfunction

  initial begin
    int unsigned reset_cycle;
    int unsigned end_cycle;
    errors = 0;
    snapshots = 0;
    snapshot_replays = 0;
    cycle = 0;
    ops_issued = 0;
    ops_done = 0;
    rsp_pending_cqid = '0;
    for (int unsigned bank = 0; bank < BANKS; bank++) begin
      for (int unsigned position = 0; position < LINES_PER_BANK; position++) begin
        automatic line_addr_t line = line_addr_t'({$urandom(), $urandom()});
        line[0] = bank[0];
        line_pool[bank][position] = line;
        unique case ($urandom_range(
            0, 9
        ))
          0: line_mode[line] = MODE_RSO;
          1: line_mode[line] = MODE_STREAM;
          default: line_mode[line] = MODE_WB;
        endcase
      end
    end
    $display("chx_tracker_tb: %0d cycles, %0d lines a bank", CYCLES, LINES_PER_BANK);
    reset_cycle = CYCLES / 2 + $urandom_range(0, 500);
    rst_n = 1'b0;
    @(negedge clk);
    apply_reset(3);
    traffic_on = 1'b1;

    for (cycle = 0; cycle < CYCLES + DrainCycles; cycle++) begin
      if (cycle == CYCLES) begin
        traffic_on = 1'b0;
        $display("cycle %0d: traffic stops, %0d ops outstanding", cycle, ops.size());
      end
      if (cycle == reset_cycle) begin
        $display("cycle %0d: reset with %0d ops and %0d entries live", cycle, ops.size(),
                 live_entries());
        apply_reset($urandom_range(1, 4));
        fill_stat_window = 0;
        fill_seen_window = 0;
        for (int unsigned kind = 0; kind < 3; kind++) begin
          evict_stats[kind] = 0;
          evict_requests[kind] = 0;
        end
        resets++;
      end
      if ((cycle % 5000) == 0) begin
        $display("cycle %0d: %0d ops issued, %0d done, %0d live entries, %0d fills, %0d errors",
                 cycle, ops_issued, ops_done, live_entries(), fills_seen, errors);
      end
      step();

      // Watchdog on every operation
      if ((cycle % 256) == 0) begin
        int late[$];
        foreach (ops[key]) begin
          if (cycle - ops[key].issued > OpTimeout) late.push_back(key);
        end
        foreach (late[position]) begin
          check(1'b0, $sformatf(
                "op key %0d on line %0h not done after %0d cycles",
                late[position],
                ops[late[position]].line,
                OpTimeout
                ));
          ops.delete(late[position]);
        end
      end
      @(negedge clk);
      if ((cycle >= CYCLES) && (ops.size() == 0) && (host_queue.size() == 0) &&
          (evb_queue.size() == 0) && (axi_queue.size() == 0) && (live_entries() == 0) &&
          (cycle > CYCLES + 200)) begin
        break;
      end
    end
    end_cycle = cycle;

    // Leak check: every entry must have been freed
    repeat (20) begin
      drive_idle();
      @(negedge clk);
    end
    check(ops.size() == 0, $sformatf("%0d ops never completed", ops.size()));
    check(u_dut.entry_valid == '0, "tracker entries still valid after the drain");
    for (int unsigned index = 0; index < TRK_ENTRIES; index++) begin
      if (u_dut.entry_valid[index]) begin
        $display("entry %0d still valid: kind %0d, model %s", index, u_dut.entry_kind[index],
                 describe(entries[index]));
      end
    end
    check(vio_expected.size() == vio_lost, $sformatf(
          "%0d expected violations never reported, %0d counted as lost", vio_expected.size(),
          vio_lost));
    check(fill_stat_window == fill_seen_window, $sformatf(
          "%0d fill statistics pulses for %0d fills", fill_stat_window, fill_seen_window));
    for (int unsigned kind = 0; kind < 3; kind++) begin
      check(evict_stats[kind] == evict_requests[kind], $sformatf(
            "eviction statistics %0d: %0d pulses for %0d requests",
            kind,
            evict_stats[kind],
            evict_requests[kind]
            ));
    end
    for (int unsigned slot = 0; slot < FILL_ENTRIES; slot++) begin
      check(!fill_busy[slot], $sformatf("fill slot %0d never freed", slot));
    end
    for (int unsigned snoop = 0; snoop < SNP_ENTRIES; snoop++) begin
      check(!engine[snoop].busy, $sformatf("deferred snoop %0d never performed", snoop));
    end

    // Enough of each case to matter
    check(joins > 100, "too few joins");
    check(fills_seen > 100, "too few fills");
    check(replays > 100, "too few replays");
    check((LINES_PER_BANK < 4) || (evictions > 20), "too few evictions");
    check(snoops_kept > 5, "too few kept snoops");
    check(longest_snoop_list >= SNOOP_LIST_MIN, "deferred snoop lists too short");
    check((SNOOP_LIST_MIN == 0) || ((nodata_behind_data > 0) && (pop_and_append > 0) &&
                                    (snoops_on_error > 0)),
          "no snoop without data behind one with data, pop with append or snoop on an error grant");
    check(lost_upgrades > 0, "no lost upgrade");
    check(errors_granted > 5, "too few error grants");
    check(masked_frees > 0, "no lookup met an entry freed since its compare");
    check(waits > 20, "too few waits");
    check(snapshots > 20, "too few eviction snapshots");
    check(snoops_ahead >= RACE_MIN, "too few snoops kept ahead of waiting operations");
    check(joins_behind_snoop >= RACE_MIN, "too few joins behind a kept snoop");

    $display("ended at cycle %0d: %0d ops (%0d with error), %0d joins, %0d fills, %0d replays",
             end_cycle, ops_done, ops_error, joins, fills_seen, replays);
    $display("%0d evictions, %0d uncached writes, %0d upgrades (%0d lost), %0d waits", evictions,
             wrinvs, upgrades, lost_upgrades, waits);
    $display(
        "%0d snoops (%0d kept), %0d error grants, %0d strays, %0d violations (%0d lost), %0d CAM hits",
        snoop_ops, snoops_kept, errors_granted, strays, vio_seen, vio_lost, cam_hits);
    $display("%0d lookups masked a freed entry, %0d resets", masked_frees, resets);
    $display("%0d lookups met an eviction in the cycle after its answer", answered_evict_hits);
    $display("%0d eviction snapshots, %0d members ended with joined reads", snapshots,
             snapshot_replays);
    $display("%0d deferred snoop links (%0d folded into a fill, %0d complete at once), longest list %0d",
             snoop_links, snoops_folded, snoops_complete, longest_snoop_list);
    $display("%0d snoops without data behind one with data, %0d pops with an append, %0d on errors",
             nodata_behind_data, pop_and_append, snoops_on_error);
    $display("%0d snoops kept ahead of waiting operations, %0d joins behind a kept snoop",
             snoops_ahead, joins_behind_snoop);
    $display("%0d errors", errors);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

endmodule
