// Eviction engine unit testbench

module chx_evict_engine_tb;
  import chx_pkg::*;

  parameter int unsigned CYCLES = 40000;

  localparam longint MaxAge = 5000;
  localparam longint DoneLimit = VB_ENTRIES + 2;

  typedef enum int unsigned {
    PHASE_NORMAL,
    PHASE_NO_DISCARD,
    PHASE_SNOOPS,
    PHASE_LATE_DATA,
    PHASE_DRAIN
  } phase_e;

  // One victim, from allocation to its done report
  typedef struct {
    int         bank;
    vb_idx_t    idx;
    trk_idx_t   trk_idx;
    line_addr_t line;
    bit         dirty;
    bit         stale;
    bit         data_here;
    line_data_t data;
    longint     alloc_cycle;
    longint     pull_due;
    bit         pulled;
    bit         drop;
    bit         discarded;
    bit         write_back;
    bit         stale_at_pull;
    longint     snoop_cycle;
    bit         sent;
    longint     done_from;
    bit         done_seen;
    longint     done_cycle;
  } victim_t;

  typedef struct {
    int     victim;
    longint due;
  } timed_t;

  typedef struct {
    bit    valid;
    int    victim;
    uqid_t uqid;
  } snoop_wait_t;

  logic clk;
  logic rst_n;

  cfg_t cfg;
  logic [BANKS-1:0] evb_bank_token_valid;
  vb_idx_t [BANKS-1:0] evb_bank_token_idx;
  logic [BANKS-1:0] bank_evb_alloc_valid;
  vb_alloc_t [BANKS-1:0] bank_evb_alloc;
  logic [BANKS-1:0] bank_evb_data_valid;
  vb_data_t [BANKS-1:0] bank_evb_data;
  logic [BANKS-1:0] bank_evb_snoop_valid;
  vb_snoop_t [BANKS-1:0] bank_evb_snoop;
  logic [VB_ENTRIES-1:0] evb_bank_dirty;
  logic [VB_ENTRIES-1:0] evb_bank_stale;
  logic trk_evb_pull_valid;
  vb_pull_t trk_evb_pull;
  logic evb_trk_done_valid;
  trk_idx_t evb_trk_done_idx;
  logic evb_hif_data_valid;
  evb_d2h_data_t evb_hif_data;
  logic hif_evb_data_ready;
  logic evb_ctl_busy;
  logic evict_snapshot;
  violation_t evb_ctl_vio;
  stat_events_t evb_ctl_stat;

  chx_evict_engine u_dut (
      .clk_i                 (clk),
      .rst_ni                (rst_n),
      .cfg_i                 (cfg),
      .evb_bank_token_valid_o(evb_bank_token_valid),
      .evb_bank_token_idx_o  (evb_bank_token_idx),
      .bank_evb_alloc_valid_i(bank_evb_alloc_valid),
      .bank_evb_alloc_i      (bank_evb_alloc),
      .bank_evb_data_valid_i (bank_evb_data_valid),
      .bank_evb_data_i       (bank_evb_data),
      .bank_evb_snoop_valid_i(bank_evb_snoop_valid),
      .bank_evb_snoop_i      (bank_evb_snoop),
      .evb_bank_dirty_o      (evb_bank_dirty),
      .evb_bank_stale_o      (evb_bank_stale),
      .trk_evb_pull_valid_i  (trk_evb_pull_valid),
      .trk_evb_pull_i        (trk_evb_pull),
      .evb_trk_done_valid_o  (evb_trk_done_valid),
      .evb_trk_done_idx_o    (evb_trk_done_idx),
      .evb_hif_data_valid_o  (evb_hif_data_valid),
      .evb_hif_data_o        (evb_hif_data),
      .hif_evb_data_ready_i  (hif_evb_data_ready),
      .ctl_evb_snapshot_i    (evict_snapshot),
      .evb_ctl_busy_o        (evb_ctl_busy),
      .evb_ctl_vio_o         (evb_ctl_vio),
      .evb_ctl_stat_o        (evb_ctl_stat)
  );

  // Model state
  victim_t victims[$];
  int slot_victim[VB_ENTRIES];
  timed_t data_due[BANKS][$];
  snoop_wait_t snoop_wait[SNP_ENTRIES];
  longint expected_discard_cycle[$];
  longint expected_vio_cycle[$];
  int expected_vio_victim[$];

  // Stimulus state
  phase_e phase;
  bit first_after_reset;
  longint cycle;
  int unsigned percent_alloc;
  int unsigned percent_snoop;
  int unsigned percent_pull;
  int unsigned percent_drop;
  int unsigned percent_ready;
  int unsigned percent_dirty;
  int unsigned late_data;
  bit discard_next;
  int alloc_driven[BANKS];
  int data_driven[BANKS];
  int snoop_driven[BANKS];
  int pull_driven;

  // Statistics of the run
  int unsigned errors;
  int unsigned allocations;
  int unsigned write_backs;
  int unsigned bogus_write_backs;
  int unsigned discards;
  int unsigned dirty_discards;
  int unsigned snoop_data;
  int unsigned snoops;
  int unsigned pulls_before_data;
  int unsigned snoops_before_pull;
  int unsigned resets;

  // Drain snapshot: victims live when it was taken, and cycles since all of them were freeable.
  // A snapshot holds from the cycle after its strobe.
  int snapshot_members[$];
  int snapshot_next[$];
  bit snapshot_pending;
  int unsigned snapshots;
  int unsigned snapshot_settled;
  int unsigned members_outlived;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  always @(posedge clk) cycle <= cycle + 1;

  task automatic check(bit condition, string message);
    if (!condition) begin
      errors++;
      if (errors <= 20) $error("cycle %0d: %s", cycle, message);
    end
  endtask

  function automatic int unsigned chance(int unsigned percent);
    return ($urandom_range(99) < percent) ? 1 : 0;
  endfunction

  function automatic line_data_t random_line();
    line_data_t value;
    for (int unsigned word = 0; word < LINE_W / 32; word++) value[word*32+:32] = $urandom();
    return value;
  endfunction

  function automatic bit trk_idx_in_use(trk_idx_t trk_idx);
    for (int slot = 0; slot < VB_ENTRIES; slot++) begin
      if (slot_victim[slot] >= 0 && !victims[slot_victim[slot]].done_seen &&
          victims[slot_victim[slot]].trk_idx == trk_idx) begin
        return 1'b1;
      end
    end
    for (int bank = 0; bank < BANKS; bank++) begin
      if (alloc_driven[bank] >= 0 && victims[alloc_driven[bank]].trk_idx == trk_idx) return 1'b1;
    end
    return 1'b0;
  endfunction

  // Snoop outcome, written out from the victim snoop rules
  function automatic void snoop_effect(bit dirty, bit stale, snp_opcode_e opcode, output bit data,
                                       output bit make_stale);
    data = 1'b0;
    make_stale = 1'b0;
    if (stale) return;
    if (dirty) begin
      data = 1'b1;
      make_stale = (opcode == SNP_DATA) || (opcode == SNP_INV);
    end else begin
      make_stale = (opcode == SNP_INV);
    end
  endfunction

  // Drive the inputs of one cycle
  task automatic drive();
    bit [SNP_ENTRIES-1:0] snoop_taken = '0;
    bank_evb_alloc_valid = '0;
    bank_evb_data_valid = '0;
    bank_evb_snoop_valid = '0;
    trk_evb_pull_valid = 1'b0;
    hif_evb_data_ready = 1'b0;
    pull_driven = -1;
    for (int bank = 0; bank < BANKS; bank++) begin
      alloc_driven[bank] = -1;
      data_driven[bank] = -1;
      snoop_driven[bank] = -1;
      bank_evb_alloc[bank] = vb_alloc_t'({$urandom(), $urandom()});
      bank_evb_data[bank] = vb_data_t'(random_line());
      bank_evb_snoop[bank] = vb_snoop_t'($urandom());
    end
    trk_evb_pull = vb_pull_t'($urandom());
    cfg.discard_enable = discard_next;
    evict_snapshot = 1'b0;
    if (!rst_n) return;

    // Take a drain snapshot of the victims allocated so far
    if (snapshot_pending) begin
      snapshot_members = snapshot_next;
      snapshot_settled = 0;
      snapshot_pending = 1'b0;
    end
    if (chance(2)) begin
      evict_snapshot = 1'b1;
      snapshots++;
      snapshot_next.delete();
      for (int slot = 0; slot < VB_ENTRIES; slot++) begin
        if (slot_victim[slot] >= 0) snapshot_next.push_back(slot_victim[slot]);
      end
      snapshot_pending = 1'b1;
    end

    hif_evb_data_ready = chance(percent_ready);

    for (int bank = 0; bank < BANKS; bank++) begin
      // Allocate the offered entry
      if (evb_bank_token_valid[bank] && phase != PHASE_DRAIN && (first_after_reset || chance(
              percent_alloc
          ))) begin
        int slot = evb_bank_token_idx[bank];
        victim_t entry;
        check(slot_victim[slot] < 0 || victims[slot_victim[slot]].done_seen, $sformatf(
              "bank %0d offered entry %0d, which is still in use", bank, slot));
        check(slot / VB_BANK_ENTRIES == bank, $sformatf("bank %0d offered entry %0d", bank, slot));
        entry.bank = bank;
        entry.idx  = vb_idx_t'(slot);
        do entry.trk_idx = trk_idx_t'($urandom()); while (trk_idx_in_use(entry.trk_idx));
        entry.line = line_addr_t'({$urandom(), $urandom()});
        entry.line[0] = 1'(bank);
        entry.dirty = chance(percent_dirty);
        entry.stale = 1'b0;
        entry.data_here = 1'b0;
        entry.data = '0;
        entry.alloc_cycle = cycle;
        entry.pull_due = cycle + ((late_data != 0) ? $urandom_range(1, 4) : $urandom_range(1, 60));
        entry.pulled = 1'b0;
        entry.drop = 1'b0;
        entry.discarded = 1'b0;
        entry.write_back = 1'b0;
        entry.stale_at_pull = 1'b0;
        entry.snoop_cycle = -1;
        entry.sent = 1'b0;
        entry.done_from = 0;
        entry.done_seen = 1'b0;
        entry.done_cycle = 0;
        victims.push_back(entry);
        alloc_driven[bank] = victims.size() - 1;
        bank_evb_alloc_valid[bank] = 1'b1;
        bank_evb_alloc[bank].idx = entry.idx;
        bank_evb_alloc[bank].trk_idx = entry.trk_idx;
        bank_evb_alloc[bank].line = entry.line;
        bank_evb_alloc[bank].dirty = entry.dirty;
      end

      // Victim line from s5
      if (data_due[bank].size() > 0 && data_due[bank][0].due <= cycle) begin
        timed_t item = data_due[bank].pop_front();
        int victim = item.victim;
        data_driven[bank] = victim;
        bank_evb_data_valid[bank] = 1'b1;
        bank_evb_data[bank].idx = victims[victim].idx;
      end

      // Snoop a live victim of this bank whose answer has not yet arrived
      // The bank stops snooping a victim once the tracker has applied its answer, a cycle before
      // the answer reaches the engine, so the two never meet in one cycle.
      if (chance(percent_snoop)) begin
        int candidates[$];
        for (int slot = bank * VB_BANK_ENTRIES; slot < (bank + 1) * VB_BANK_ENTRIES; slot++) begin
          int victim = slot_victim[slot];
          if (victim >= 0 && victims[victim].alloc_cycle < cycle && !victims[victim].pulled) begin
            candidates.push_back(victim);
          end
        end
        if (candidates.size() > 0) begin
          int victim = candidates[$urandom_range(candidates.size()-1)];
          int snoop_idx = $urandom_range(SNP_ENTRIES - 1);
          if (!snoop_wait[snoop_idx].valid && !snoop_taken[snoop_idx]) begin
            snoop_taken[snoop_idx] = 1'b1;
            snoop_driven[bank] = victim;
            bank_evb_snoop_valid[bank] = 1'b1;
            bank_evb_snoop[bank].idx = victims[victim].idx;
            bank_evb_snoop[bank].snoop_idx = snp_idx_t'(snoop_idx);
            bank_evb_snoop[bank].snoop_uqid = uqid_t'($urandom());
            bank_evb_snoop[bank].opcode = snp_opcode_e'($urandom_range(2));
          end
        end
      end
    end

    // Host answer through the tracker
    if (chance(percent_pull)) begin
      int candidates[$];
      for (int slot = 0; slot < VB_ENTRIES; slot++) begin
        int victim = slot_victim[slot];
        if (victim >= 0 && !victims[victim].pulled && victims[victim].pull_due <= cycle &&
            !(snoop_driven[0] == victim || snoop_driven[BANKS-1] == victim)) begin
          candidates.push_back(victim);
        end
      end
      if (candidates.size() > 0) begin
        pull_driven = candidates[$urandom_range(candidates.size()-1)];
        trk_evb_pull_valid = 1'b1;
        trk_evb_pull.idx = victims[pull_driven].idx;
        trk_evb_pull.trk_idx = victims[pull_driven].trk_idx;
        trk_evb_pull.drop = chance(percent_drop);
      end
    end
  endtask

  // Observe the handshakes of one cycle and update the model
  task automatic observe();
    bit stale_now[VB_ENTRIES];
    if (!rst_n) return;

    // Flags seen by the banks
    for (int slot = 0; slot < VB_ENTRIES; slot++) begin
      int victim = slot_victim[slot];
      if (victim >= 0 && !victims[victim].done_seen) begin
        check(
            evb_bank_dirty[slot] == victims[victim].dirty &&
              evb_bank_stale[slot] == victims[victim].stale,
            $sformatf(
            "entry %0d flags dirty %0d stale %0d, expected %0d %0d",
            slot,
            evb_bank_dirty[slot],
            evb_bank_stale[slot],
            victims[victim].dirty,
            victims[victim].stale
            ));
      end
    end

    // Busy while a snapshot member is unanswered, idle soon after every member can free
    begin
      bit settled = 1'b1;
      foreach (snapshot_members[position]) begin
        int victim = snapshot_members[position];
        if (!victims[victim].done_seen) begin
          check(evb_ctl_busy, $sformatf("not busy with snapshot member %0d unanswered", victim));
          settled = 1'b0;
        end
        if (!victims[victim].data_here) settled = 1'b0;
        for (int snoop = 0; snoop < SNP_ENTRIES; snoop++) begin
          if (snoop_wait[snoop].valid && snoop_wait[snoop].victim == victim) settled = 1'b0;
        end
      end
      snapshot_settled = settled ? snapshot_settled + 1 : 0;
      if (settled && evb_ctl_busy && snapshot_members.size() != 0) members_outlived++;
      check(!(snapshot_settled > 3 && evb_ctl_busy), "busy after every snapshot member freed");
    end

    // Allocation and data
    for (int bank = 0; bank < BANKS; bank++) begin
      if (alloc_driven[bank] >= 0) begin
        int victim = alloc_driven[bank];
        longint last = cycle;
        slot_victim[victims[victim].idx] = victim;
        if (data_due[bank].size() > 0) last = data_due[bank][$].due;
        if (late_data != 0) begin
          data_due[bank].push_back('{victim,
                                   (last > cycle + 2 ? last : cycle + 2) + $urandom_range(0, 6)});
        end else begin
          data_due[bank].push_back('{victim, cycle + 2});
        end
        allocations++;
      end
      if (data_driven[bank] >= 0) begin
        victims[data_driven[bank]].data = bank_evb_data[bank].data;
        victims[data_driven[bank]].data_here = 1'b1;
      end
    end

    // Snoops, decided on the flags at the start of the cycle
    for (int slot = 0; slot < VB_ENTRIES; slot++) stale_now[slot] = 1'b0;
    for (int bank = 0; bank < BANKS; bank++) begin
      if (snoop_driven[bank] >= 0) begin
        int victim = snoop_driven[bank];
        bit data;
        bit make_stale;
        snoop_effect(victims[victim].dirty, victims[victim].stale, bank_evb_snoop[bank].opcode,
                     data, make_stale);
        if (data) begin
          snoop_wait[bank_evb_snoop[bank].snoop_idx] = '{
              1'b1,
              victim,
              bank_evb_snoop[bank].snoop_uqid
          };
        end
        if (make_stale) stale_now[victims[victim].idx] = 1'b1;
        victims[victim].snoop_cycle = cycle;
        snoops++;
      end
    end
    for (int slot = 0; slot < VB_ENTRIES; slot++) begin
      if (stale_now[slot]) victims[slot_victim[slot]].stale = 1'b1;
    end

    // Eviction answer, against the flags after this cycle's snoops
    if (pull_driven >= 0) begin
      int victim = pull_driven;
      bit discard_ok = !victims[victim].dirty || victims[victim].stale;
      victims[victim].pulled = 1'b1;
      victims[victim].drop = trk_evb_pull.drop;
      victims[victim].stale_at_pull = victims[victim].stale;
      if (!victims[victim].data_here) pulls_before_data++;
      if (victims[victim].snoop_cycle == cycle - 1) snoops_before_pull++;
      if (trk_evb_pull.drop && cfg.discard_enable && discard_ok) begin
        victims[victim].discarded = 1'b1;
        victims[victim].done_from = cycle + 1;
        expected_discard_cycle.push_back(cycle + 1);
        discards++;
      end else begin
        victims[victim].write_back = 1'b1;
      end
      if (trk_evb_pull.drop && !discard_ok) begin
        expected_vio_cycle.push_back(cycle + 1);
        expected_vio_victim.push_back(victim);
        dirty_discards++;
      end
    end

    // Data messages
    if (evb_hif_data_valid && hif_evb_data_ready) begin
      d2h_data_t message = evb_hif_data.msg;
      check(&message.mask, "data message without a full mask");
      check(message.is_snoop == evb_hif_data.snoop_valid, "snoop flags disagree");
      if (evb_hif_data.snoop_valid) begin
        snoop_wait_t wait_item = snoop_wait[evb_hif_data.snoop_idx];
        check(wait_item.valid, $sformatf(
              "snoop data for snoop %0d, which expects none", evb_hif_data.snoop_idx));
        if (wait_item.valid) begin
          check(
              victims[wait_item.victim].data_here && message.data == victims[wait_item.victim].data,
              $sformatf("snoop %0d data differs from its victim", evb_hif_data.snoop_idx));
          check(message.tag == wait_item.uqid && !message.bogus, $sformatf(
                "snoop %0d tag %0h bogus %0d", evb_hif_data.snoop_idx, message.tag, message.bogus));
          snoop_wait[evb_hif_data.snoop_idx].valid = 1'b0;
          snoop_data++;
        end
      end else begin
        int found = -1;
        for (int slot = 0; slot < VB_ENTRIES; slot++) begin
          int victim = slot_victim[slot];
          if (victim >= 0 && victims[victim].write_back && !victims[victim].sent &&
              UQID_W'(victims[victim].trk_idx) == message.tag) begin
            found = victim;
          end
        end
        check(found >= 0, $sformatf("write-back with tag %0h, which expects none", message.tag));
        if (found >= 0) begin
          check(victims[found].data_here && message.data == victims[found].data, $sformatf(
                "write-back %0h data differs from its victim", message.tag));
          check(message.bogus == victims[found].stale_at_pull, $sformatf(
                "write-back %0h bogus %0d, victim stale %0d when answered", message.tag,
                message.bogus, victims[found].stale_at_pull));
          if (message.bogus) bogus_write_backs++;
          victims[found].sent = 1'b1;
          victims[found].done_from = cycle + 1;
          write_backs++;
        end
      end
    end

    // Done reports
    if (evb_trk_done_valid) begin
      int found = -1;
      for (int slot = 0; slot < VB_ENTRIES; slot++) begin
        int victim = slot_victim[slot];
        if (victim >= 0 && !victims[victim].done_seen &&
            victims[victim].trk_idx == evb_trk_done_idx) begin
          found = victim;
        end
      end
      check(found >= 0, $sformatf(
            "done for tracker entry %0h, which has no victim", evb_trk_done_idx));
      if (found >= 0) begin
        check(
            (victims[found].discarded || victims[found].sent) && victims[found].done_from <= cycle,
            $sformatf("done for tracker entry %0h before its data left", evb_trk_done_idx));
        victims[found].done_seen  = 1'b1;
        victims[found].done_cycle = cycle;
      end
    end
    for (int slot = 0; slot < VB_ENTRIES; slot++) begin
      int victim = slot_victim[slot];
      if (victim >= 0 && !victims[victim].done_seen) begin
        if (victims[victim].discarded || victims[victim].sent) begin
          check(cycle - victims[victim].done_from < DoneLimit, $sformatf(
                "done for tracker entry %0h late", victims[victim].trk_idx));
        end
        check(cycle - victims[victim].alloc_cycle < MaxAge, $sformatf("victim entry %0d stuck", slot
              ));
      end
    end

    // Discard counts and violations
    begin
      stat_events_t expected_stat = '0;
      if (expected_discard_cycle.size() > 0 && expected_discard_cycle[0] == cycle) begin
        void'(expected_discard_cycle.pop_front());
        expected_stat[STAT_DISCARD] = 1'b1;
      end
      check(evb_ctl_stat == expected_stat, $sformatf(
            "statistics %b, expected %b", evb_ctl_stat, expected_stat));
    end
    if (expected_vio_cycle.size() > 0 && expected_vio_cycle[0] == cycle) begin
      int victim = expected_vio_victim.pop_front();
      void'(expected_vio_cycle.pop_front());
      check(
          evb_ctl_vio.valid && evb_ctl_vio.kind == VIO_DIRTY_DISCARD &&
            evb_ctl_vio.channel == CH_H2D_RSP && evb_ctl_vio.line_valid &&
            evb_ctl_vio.line == victims[victim].line &&
            evb_ctl_vio.tag == UQID_W'(victims[victim].trk_idx),
          "dirty discard not reported as expected");
    end else begin
      check(!evb_ctl_vio.valid, "unexpected violation");
    end
  endtask

  task automatic model_reset();
    for (int slot = 0; slot < VB_ENTRIES; slot++) slot_victim[slot] = -1;
    for (int snoop = 0; snoop < SNP_ENTRIES; snoop++) snoop_wait[snoop].valid = 1'b0;
    for (int bank = 0; bank < BANKS; bank++) data_due[bank].delete();
    snapshot_members.delete();
    snapshot_pending = 1'b0;
    snapshot_settled = 0;
    expected_discard_cycle.delete();
    expected_vio_cycle.delete();
    expected_vio_victim.delete();
  endtask

  task automatic step();
    @(posedge clk);
    #1;
    drive();
    @(negedge clk);
    observe();
  endtask

  task automatic apply_reset(int unsigned length);
    rst_n = 1'b0;
    model_reset();
    resets++;
    repeat (length) step();
    check(!evb_hif_data_valid && !evb_trk_done_valid && !evb_ctl_busy && evb_bank_token_valid == '1,
          "engine not idle in reset");
    // Allocate in both banks in the first cycle out of reset
    @(posedge clk);
    #1;
    rst_n = 1'b1;
    first_after_reset = 1'b1;
    drive();
    first_after_reset = 1'b0;
    @(negedge clk);
    check(bank_evb_alloc_valid == '1, "no allocation in the first cycle out of reset");
    observe();
  endtask

  task automatic set_phase(phase_e next);
    phase = next;
    percent_alloc = 30;
    percent_snoop = 15;
    percent_pull = 40;
    percent_drop = 40;
    percent_ready = 70;
    percent_dirty = 60;
    late_data = 0;
    discard_next = 1'b1;
    case (next)
      PHASE_NO_DISCARD: discard_next = 1'b0;
      PHASE_SNOOPS: begin
        percent_snoop = 60;
        percent_ready = 40;
        percent_alloc = 60;
      end
      PHASE_LATE_DATA: begin
        late_data = 1;
        percent_pull = 80;
        percent_snoop = 40;
      end
      PHASE_DRAIN: begin
        percent_snoop = 5;
        percent_pull  = 100;
        percent_ready = 100;
      end
      default: begin
      end
    endcase
    $display("cycle %0d: phase %s, discard %0d, %0d victims so far", cycle, next.name(),
             discard_next, allocations);
  endtask

  function automatic bit all_done();
    for (int slot = 0; slot < VB_ENTRIES; slot++) begin
      if (slot_victim[slot] >= 0 && !victims[slot_victim[slot]].done_seen) return 1'b0;
    end
    for (int snoop = 0; snoop < SNP_ENTRIES; snoop++) begin
      if (snoop_wait[snoop].valid) return 1'b0;
    end
    return 1'b1;
  endfunction

  // Finish every victim, then take all 16 entries again
  task automatic drain_and_refill();
    int unsigned taken[BANKS];
    bit [VB_ENTRIES-1:0] seen = '0;
    set_phase(PHASE_DRAIN);
    for (int unsigned waited = 0; waited < 2000 && !all_done(); waited++) step();
    check(all_done(), "victims left after drain");
    percent_snoop = 0;
    repeat (4) step();
    check(!evb_ctl_busy, "busy after drain");
    check(evb_bank_token_valid == '1, "no token after drain");

    // Refill both halves
    phase = PHASE_NORMAL;
    percent_alloc = 100;
    percent_pull = 0;
    taken = '{default: 0};
    for (int unsigned waited = 0; waited < 40; waited++) begin
      step();
      for (int bank = 0; bank < BANKS; bank++) begin
        if (alloc_driven[bank] >= 0) begin
          check(!seen[victims[alloc_driven[bank]].idx], "entry offered twice");
          seen[victims[alloc_driven[bank]].idx] = 1'b1;
          taken[bank]++;
        end
      end
    end
    for (int bank = 0; bank < BANKS; bank++) begin
      check(taken[bank] == VB_BANK_ENTRIES, $sformatf("bank %0d took %0d entries", bank, taken[bank]
            ));
    end
    check(evb_bank_token_valid == '0, "token offered with every entry in use");
    set_phase(PHASE_DRAIN);
    for (int unsigned waited = 0; waited < 2000 && !all_done(); waited++) step();
    check(all_done(), "victims left after the second drain");
  endtask

  initial begin
    int unsigned phase_cycles;
    errors = 0;
    cycle = 0;
    first_after_reset = 1'b0;
    cfg = '0;
    bank_evb_alloc_valid = '0;
    bank_evb_data_valid = '0;
    bank_evb_snoop_valid = '0;
    trk_evb_pull_valid = 1'b0;
    hif_evb_data_ready = 1'b0;
    bank_evb_alloc = '0;
    bank_evb_data = '0;
    bank_evb_snoop = '0;
    trk_evb_pull = '0;
    set_phase(PHASE_NORMAL);
    rst_n = 1'b0;
    model_reset();
    repeat (3) @(posedge clk);
    apply_reset(2);

    phase_cycles = CYCLES / 10;
    for (int unsigned round = 0; round < 2; round++) begin
      set_phase(PHASE_NORMAL);
      repeat (phase_cycles) step();
      set_phase(PHASE_NO_DISCARD);
      repeat (phase_cycles) step();
      set_phase(PHASE_SNOOPS);
      repeat (phase_cycles) step();
      set_phase(PHASE_LATE_DATA);
      repeat (phase_cycles) step();
      drain_and_refill();

      // Reset in mid-traffic
      set_phase(PHASE_SNOOPS);
      repeat ($urandom_range(100, 400)) step();
      $display("cycle %0d: reset in mid-traffic", cycle);
      apply_reset($urandom_range(1, 4));
      set_phase(PHASE_NORMAL);
      repeat (phase_cycles / 2) step();
      drain_and_refill();
    end

    $display("%0d victims, %0d write-backs (%0d bogus), %0d discards, %0d dirty discards",
             allocations, write_backs, bogus_write_backs, discards, dirty_discards);
    $display("%0d snoops, %0d with data, %0d in the cycle before the answer", snoops, snoop_data,
             snoops_before_pull);
    $display("%0d pulls before data", pulls_before_data);
    $display("%0d resets", resets);
    $display("%0d drain snapshots, %0d cycles busy with every member freeable", snapshots,
             members_outlived);
    check(snapshots > 10, "too few drain snapshots");
    check(write_backs > 0 && bogus_write_backs > 0 && discards > 0 && dirty_discards > 0,
          "an eviction answer never ran");
    check(snoop_data > 0 && pulls_before_data > 0 && snoops_before_pull > 0,
          "a corner case never ran");
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED (%0d errors)", errors);
    $finish;
  end

  // Cycle watchdog
  initial begin
    #(longint'(CYCLES) * 40 + 1000000);
    $display("TEST FAILED (watchdog)");
    $fatal(1, "watchdog");
  end

endmodule
