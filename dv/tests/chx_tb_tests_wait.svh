// Resource wait tests

// This file is read twice, like the system tests: first for the case items,
// then at module level for the tasks.
`ifndef CHX_TB_TESTS_WAIT_CASES
`define CHX_TB_TESTS_WAIT_CASES

    "sys_wait_set_ways": test_wait_set_ways();
    "sys_wait_victim_buffer": test_wait_victims(1'b0);
    "sys_wait_evict_entries": test_wait_victims(1'b1);
    "sys_wait_clean_policy": test_wait_clean_policy();
    "sys_wait_merge_pull": test_wait_merge_pull(1'b0);
    "sys_wait_merge_pull_two_banks": test_wait_merge_pull(1'b1);
    "sys_wait_rready_low": test_wait_ready_low(1'b0);
    "sys_wait_bready_low": test_wait_ready_low(1'b1);

`else

localparam longint WaitBase = 40'h00_0500_0000;
localparam int WaitOldId = AXI_IDS - 1;
localparam longint WaitCleanBase = WaitBase + 40'h20_0000;
localparam longint WaitStreamBase = WaitBase + 40'h30_0000;
localparam longint WaitSnoopBase = WaitBase + 40'h40_0000;
localparam longint WaitHitBase = WaitBase + 40'h50_0000;
localparam longint WaitMergeBase = WaitBase + 40'h60_0000;
localparam longint WaitPoolBase = WaitBase + 40'h70_0000;

// Grant states of the model, which its rdshared_grant setting takes plus one
localparam int WaitGrantS = 1;
localparam int WaitGrantE = 2;

// Requests seen at the port while the watch is on, in order
bit wait_watch;
longint wait_request_line[$];
int wait_request_opcode[$];
longint wait_line_requested[longint];
longint wait_line_granted[longint];
longint wait_request_cq_line[1<<CQID_W];
bit wait_request_cq_own[1<<CQID_W];

// Lines at or above this one get their next write-pull held once their RdOwn is granted
longint wait_pull_hold_from = -1;

always @(posedge clk) begin
  if (rst_n && link_ready === 1'b1 && h2d_rsp_valid === 1'b1) begin
    automatic longint line = wait_request_cq_line[h2d_rsp.cqid];
    wait_line_granted[line] = cycle;
    if (wait_pull_hold_from >= 0 && line >= wait_pull_hold_from &&
        wait_request_cq_own[h2d_rsp.cqid] && h2d_rsp.opcode == H2D_GO)
      void'(chx_model_set("hold_go", int'(line)));
  end
  if (rst_n && link_ready === 1'b1 && d2h_req_valid === 1'b1) begin
    wait_line_requested[longint'(d2h_req.line)] = cycle;
    wait_request_cq_line[d2h_req.cqid] = longint'(d2h_req.line);
    wait_request_cq_own[d2h_req.cqid] = d2h_req.opcode == D2H_RD_OWN;
    if (wait_watch) begin
      wait_request_line.push_back(longint'(d2h_req.line));
      wait_request_opcode.push_back(int'(d2h_req.opcode));
    end
  end
end

// Line of a tag in one set of one bank
function automatic longint wait_line(input int tag, input int set, input int bank);
  return WaitBase + longint'(tag) * SETS + 2 * longint'(set) + longint'(bank);
endfunction

function automatic bit wait_requested_since(input longint line, input longint since);
  return wait_line_requested.exists(line) && wait_line_requested[line] >= since;
endfunction

// Wait for the next watched request, or give up after a number of cycles
task automatic wait_next_request(input int limit_cycles, output bit seen);
  int waited = 0;
  while (wait_request_line.size() == 0 && waited < limit_cycles) begin
    @(posedge clk);
    waited++;
  end
  seen = wait_request_line.size() != 0;
endtask

// Younger accesses that completed before the old one
function automatic int wait_count_before(input axi_burst old, input axi_burst younger[$]);
  int count = 0;
  foreach (younger[y])
  if (younger[y].done_cycle != 0 && younger[y].done_cycle < old.done_cycle) count++;
  return count;
endfunction

// Print the old access's latency and how many younger ones passed it
function automatic void wait_report(input string name, input axi_burst old,
                                    input axi_burst younger[$]);
  int passed = wait_count_before(old, younger);
  $display("MEASURE %s_old_latency_cycles %0d", name, old.done_cycle - old.accept_cycle);
  $display("MEASURE %s_younger_done_before_old %0d", name, passed);
  tb_info($sformatf("%s: old access done after %0d cycles, %0d of %0d younger accesses before it",
                    name, old.done_cycle - old.accept_cycle, passed, younger.size()));
endfunction

// Issue a read or write miss whose fill the host holds
task automatic wait_issue_held(input bit is_write, input longint line, input int id,
                               ref axi_burst younger[$], ref longint younger_line[$]);
  axi_burst burst = sys_burst(is_write, line, 0, 0, id);
  chx_model_add_line(line);
  void'(chx_model_set("hold_start", int'(line)));
  axi.issue(burst);
  younger.push_back(burst);
  younger_line.push_back(line);
endtask

// Issue a younger full write miss
task automatic wait_issue_younger_write(input longint line, ref axi_burst younger[$],
                                        ref longint younger_line[$]);
  axi_burst burst = sys_burst(1'b1, line, 0, 100, younger.size() % WaitOldId);
  chx_model_add_line(line);
  axi.issue(burst);
  younger.push_back(burst);
  younger_line.push_back(line);
endtask

// Wait for the grant of a line requested before, or give up after a number of cycles
task automatic wait_for_grant(input longint line, input longint since, input int limit_cycles);
  int waited = 0;
  while (!(wait_line_granted.exists(line) && wait_line_granted[line] >= since) &&
         waited < limit_cycles) begin
    @(posedge clk);
    waited++;
  end
endtask

// Every way of one set holds a fill the host keeps back. One old read misses into the set and
// waits, and younger read misses to the same set keep coming while the host releases one fill
// at a time, oldest first. Two younger misses arrive as each grant reaches the port, so they
// meet the freed way, and eight more wait beside the old one. The old read must win a way
// before its completion bound passes. The rounds go on for at least 16.
task automatic test_wait_set_ways();
  localparam int Set = 5;
  localparam int Waiting = 8;
  localparam int Racers = 2;
  localparam int YoungerMax = 3000;
  localparam int MinRounds = 16;
  longint old_line = wait_line(WAYS, Set, 0);
  longint held[$];
  axi_burst old;
  axi_burst younger[$];
  longint younger_line[$];
  int next_tag = WAYS + 1;
  int rounds = 0;
  longint deadline = -1;
  longint old_request = -1;
  bit seen;

  sys_model(0, 0, 2, 20, 0);
  for (int tag = 0; tag <= WAYS; tag++) chx_model_add_line(wait_line(tag, Set, 0));
  axi.watchdog_cycles = 400000;
  sys_start();

  // Fill every way with a held fill
  tb_info($sformatf("%0d read misses to set %0d of bank 0, their fills held", WAYS, Set));
  wait_watch = 1'b1;
  for (int tag = 0; tag < WAYS; tag++) begin
    void'(chx_model_set("hold_start", int'(wait_line(tag, Set, 0))));
    axi.issue(sys_burst(1'b0, wait_line(tag, Set, 0), 0, 0, tag));
  end
  while (held.size() < WAYS) begin
    wait_next_request(2000, seen);
    if (!seen) break;
    held.push_back(wait_request_line.pop_front());
    void'(wait_request_opcode.pop_front());
  end
  if (held.size() != WAYS)
    tb_error($sformatf("%0d of %0d fills requested, the set is not full", held.size(), WAYS));

  // Put the old miss waiting
  old = sys_burst(1'b0, old_line, 0, 0, WaitOldId);
  axi.issue(old);
  while (old.accept_cycle == 0) @(posedge clk);
  repeat (50) @(posedge clk);
  if (wait_requested_since(old_line, old.accept_cycle))
    tb_error("the old miss sent its request with every way of its set filling");

  // Stream younger misses and free one way a round
  tb_info($sformatf("younger misses, %0d racing each freed way and %0d waiting", Racers, Waiting));
  while ((old.done_cycle == 0 || rounds < MinRounds) &&
         next_tag + Racers + Waiting < WAYS + 1 + YoungerMax) begin
    int waiting = 0;
    longint release_cycle = cycle;
    if (held.size() != 0) begin
      longint line = held.pop_front();
      void'(chx_model_set("release_start", int'(line)));
      wait_for_grant(line, release_cycle, 2000);
    end
    for (int r = 0; r < Racers; r++) begin
      wait_issue_held(1'b0, wait_line(next_tag, Set, 0), next_tag % WaitOldId, younger,
                      younger_line);
      next_tag++;
      @(posedge clk);
    end
    wait_next_request(2000, seen);
    repeat (4) @(posedge clk);
    while (wait_request_line.size() != 0) begin
      longint line = wait_request_line.pop_front();
      void'(wait_request_opcode.pop_front());
      if (line == old_line) old_request = cycle;
      else held.push_back(line);
    end
    foreach (younger[y]) if (!wait_line_requested.exists(younger_line[y])) waiting++;
    while (waiting < Waiting) begin
      wait_issue_held(1'b0, wait_line(next_tag, Set, 0), next_tag % WaitOldId, younger,
                      younger_line);
      next_tag++;
      waiting++;
    end
    rounds++;
    if (rounds % 100 == 0)
      tb_info($sformatf("%0d rounds, %0d younger misses issued, old miss %s", rounds,
                        younger.size(), old_request < 0 ? "still waiting" : "requested"));
    deadline = bound.open_deadline(1'b0, WaitOldId);
    if (old_request < 0 && deadline >= 0 && cycle > deadline) begin
      tb_info($sformatf("the old miss is past its completion bound (cycle %0d) after %0d rounds",
                        deadline, rounds));
      break;
    end
  end

  if (old.done_cycle == 0 && old_request < 0)
    tb_info($sformatf("the old miss still waits after %0d younger misses, the stream stops",
                      younger.size()));

  // Let every fill go
  wait_watch = 1'b0;
  for (int tag = 0; tag < next_tag; tag++)
  void'(chx_model_set("release_start", int'(wait_line(tag, Set, 0))));
  axi.wait_idle();
  $display("MEASURE sys_wait_set_ways_rounds %0d", rounds);
  wait_report("sys_wait_set_ways", old, younger);
  finish_test();
endtask

// Dirty victims against held write-pulls. Every line of the stream sets is written in full, so
// it is modified once filled, and the host holds its write-pull from its RdOwn grant on.
//
// Victim buffer: two sets of bank 0 are made dirty, eight write misses fill bank 0's victim
// buffer half with held evictions, and the old write miss and younger ones wait for an entry.
//
// Eviction entries: 88 misses elsewhere are held, and the fills of one set in each bank
// are held while 16 write misses wait for ways there, so 120 entries carry operations. The
// fills are then released one at a time, each waiter that takes a way evicts a dirty line,
// and once 8 evictions are held every free entry is gone while the victim buffer has room.
//
// Then the host answers one held write-pull a round, the oldest first, and two younger write
// misses race for the entry each answer frees. The rounds go on for at least 24, so the held
// state is reached even when the old miss is served at once.
task automatic test_wait_victims(input bit entries);
  localparam int Waiting = 8;
  localparam int Racers = 2;
  localparam int TagsMax = 600;
  localparam int MinRounds = 24;
  localparam int HeldReads = TRK_ENTRIES - TRK_EVICT_RESERVE - 4 * WAYS;
  string name = entries ? "sys_wait_evict_entries" : "sys_wait_victim_buffer";
  int set_of[2];
  int bank_of[2];
  longint old_line;
  longint pulls[$];
  longint fills[$];
  longint held_reads[$];
  axi_burst old;
  axi_burst younger[$];
  longint younger_line[$];
  int next_tag;
  int rounds = 0;
  int evictions = 0;
  int held_max = 0;
  int full_rounds = 0;
  longint deadline;
  longint old_request = -1;
  bit seen;

  set_of = '{3, 9};
  bank_of = entries ? '{0, 1} : '{0, 0};
  sys_model(0, 0, 2, 20, 0);
  foreach (set_of[k])
  for (int tag = 0; tag < WAYS + VB_BANK_ENTRIES / 2 + 1; tag++)
  chx_model_add_line(wait_line(tag, set_of[k], bank_of[k]));
  if (entries)
    for (int n = 0; n < HeldReads; n++) begin
      held_reads.push_back(wait_line(0, 20 + n / 2, n % 2) + 40'h10_0000);
      chx_model_add_line(held_reads[n]);
    end
  axi.watchdog_cycles = 400000;
  sys_start();
  wait_pull_hold_from = wait_line(0, 0, 0);
  wait_watch = 1'b1;

  if (entries) begin
    // Hold enough misses elsewhere that the stream sets carry the last 32 operations
    tb_info($sformatf("%0d misses held in other sets", HeldReads));
    foreach (held_reads[n]) begin
      void'(chx_model_set("hold_start", int'(held_reads[n])));
      axi.issue(sys_burst(n >= AXI_RD_OUTSTANDING, held_reads[n], 0, 100, n % AXI_IDS));
    end
    for (int waited = 0; wait_request_line.size() < HeldReads && waited < 4000; waited++)
      @(posedge clk);
    if (wait_request_line.size() != HeldReads)
      tb_error($sformatf("%0d of %0d held misses requested", wait_request_line.size(), HeldReads));
    wait_request_line.delete();
    wait_request_opcode.delete();
  end

  // Fill both sets with modified lines, their fills held when entries are the aim
  tb_info($sformatf("write every way of set %0d of bank %0d and set %0d of bank %0d", set_of[0],
                    bank_of[0], set_of[1], bank_of[1]));
  for (int tag = 0; tag < WAYS; tag++)
  foreach (set_of[k]) begin
    longint line = wait_line(tag, set_of[k], bank_of[k]);
    if (entries) void'(chx_model_set("hold_start", int'(line)));
    axi.issue(sys_burst(1'b1, line, 0, 100, tag * 2 + k));
  end
  next_tag = WAYS;
  if (!entries) begin
    axi.wait_idle();

    // Fill the victim buffer half with held evictions
    tb_info($sformatf("%0d write misses whose evictions are held", VB_BANK_ENTRIES));
    for (int n = 0; n < VB_BANK_ENTRIES; n++)
      axi.issue(sys_burst(1'b1, wait_line(next_tag + n / 2, set_of[n % 2], bank_of[n % 2]), 0,
                          100, n));
    next_tag += VB_BANK_ENTRIES / 2;
    while (pulls.size() < VB_BANK_ENTRIES) begin
      wait_next_request(2000, seen);
      if (!seen) break;
      if (wait_request_opcode.pop_front() == D2H_DIRTY_EVICT)
        pulls.push_back(wait_request_line.pop_front());
      else void'(wait_request_line.pop_front());
    end
  end else begin
    repeat (200) @(posedge clk);
  end

  // Put the old write miss waiting behind the held work
  old_line = wait_line(next_tag, set_of[0], bank_of[0]);
  old = sys_burst(1'b1, old_line, 0, 100, WaitOldId);
  axi.issue(old);
  while (old.accept_cycle == 0) @(posedge clk);
  if (entries) begin
    // Younger write misses wait for ways, up to the limit of 120 operations
    for (int n = 1; n < 2 * WAYS; n++)
      wait_issue_younger_write(wait_line(next_tag + n / 2, set_of[n % 2], bank_of[n % 2]),
                               younger, younger_line);
  end
  next_tag++;
  if (entries) next_tag += WAYS;
  repeat (200) @(posedge clk);
  while (wait_request_line.size() != 0) begin
    longint line = wait_request_line.pop_front();
    int opcode = wait_request_opcode.pop_front();
    if (opcode == D2H_DIRTY_EVICT) pulls.push_back(line);
    else if (opcode == D2H_RD_OWN && entries) fills.push_back(line);
  end
  if (entries) begin
    if (fills.size() != 2 * WAYS)
      tb_error($sformatf("%0d held fills in the stream sets, %0d expected", fills.size(),
                         2 * WAYS));
  end else if (pulls.size() != VB_BANK_ENTRIES)
    tb_error($sformatf("%0d evictions held, %0d expected to fill the victim buffer half",
                       pulls.size(), VB_BANK_ENTRIES));
  if (wait_requested_since(old_line, old.accept_cycle))
    tb_error("the old write miss sent its request while its resource was held");

  // One held answer a round: a fill while fewer than 8 evictions are held, else a write-pull
  tb_info($sformatf("younger write misses, %0d racing each freed entry and %0d waiting", Racers,
                    Waiting));
  while ((old.done_cycle == 0 || rounds < MinRounds) &&
         next_tag + (Racers + Waiting) / 2 + 1 < TagsMax) begin
    int waiting = 0;
    longint release_cycle = cycle;
    longint line = -1;
    if (fills.size() != 0 && (pulls.size() < TRK_EVICT_RESERVE || !entries)) begin
      line = fills.pop_front();
      void'(chx_model_set("release_start", int'(line)));
    end else if (pulls.size() != 0) begin
      line = pulls.pop_front();
      void'(chx_model_set("release_go", int'(line)));
      evictions++;
    end
    if (line >= 0) wait_for_grant(line, release_cycle, 2000);
    for (int r = 0; r < Racers; r++) begin
      wait_issue_younger_write(wait_line(next_tag, set_of[r % 2], bank_of[r % 2]), younger,
                               younger_line);
      @(posedge clk);
    end
    next_tag++;
    wait_next_request(2000, seen);
    repeat (8) @(posedge clk);
    while (wait_request_line.size() != 0) begin
      longint requested = wait_request_line.pop_front();
      int opcode = wait_request_opcode.pop_front();
      if (opcode == D2H_DIRTY_EVICT) pulls.push_back(requested);
      if (requested == old_line && old_request < 0) old_request = cycle;
    end
    if (pulls.size() > held_max) held_max = pulls.size();
    foreach (younger[y]) if (!wait_line_requested.exists(younger_line[y])) waiting++;

    // Count the entries in use at most, and whether a victim buffer half still had room
    begin
      int per_bank[2] = '{0, 0};
      foreach (pulls[k]) per_bank[pulls[k] % 2]++;
      if (held_reads.size() + fills.size() + pulls.size() + waiting >= TRK_ENTRIES &&
          (per_bank[0] < VB_BANK_ENTRIES || per_bank[1] < VB_BANK_ENTRIES))
        full_rounds++;
    end
    for (int n = 0; waiting < Waiting; n++) begin
      wait_issue_younger_write(wait_line(next_tag, set_of[n % 2], bank_of[n % 2]), younger,
                               younger_line);
      if (n % 2 == 1) next_tag++;
      waiting++;
    end
    next_tag++;
    rounds++;
    if (rounds % 50 == 0)
      tb_info($sformatf("%0d rounds, %0d write-pulls answered, %0d held, %0d younger misses, old miss %s",
                        rounds, evictions, pulls.size(), younger.size(),
                        old_request < 0 ? "still waiting" : "requested"));
    deadline = bound.open_deadline(1'b1, WaitOldId);
    if (old_request < 0 && deadline >= 0 && cycle > deadline) begin
      tb_info($sformatf("the old miss is past its completion bound (cycle %0d) after %0d rounds",
                        deadline, rounds));
      break;
    end
  end

  // Let every held answer go
  wait_watch = 1'b0;
  wait_pull_hold_from = -1;
  foreach (held_reads[n]) void'(chx_model_set("release_start", int'(held_reads[n])));
  foreach (held_reads[n]) void'(chx_model_set("release_go", int'(held_reads[n])));
  foreach (set_of[k])
  for (int tag = 0; tag <= next_tag; tag++) begin
    void'(chx_model_set("release_start", int'(wait_line(tag, set_of[k], bank_of[k]))));
    void'(chx_model_set("release_go", int'(wait_line(tag, set_of[k], bank_of[k]))));
  end
  axi.wait_idle();
  $display("MEASURE %s_rounds %0d", name, rounds);
  $display("MEASURE %s_evictions_held_max %0d", name, held_max);
  if (held_max < VB_BANK_ENTRIES)
    tb_error($sformatf("at most %0d evictions were held at once, too few to fill a victim buffer half",
                       held_max));
  if (entries) begin
    $display("MEASURE %s_rounds_every_entry_used %0d", name, full_rounds);
    if (full_rounds == 0)
      tb_error("no round had every entry in use with room in a victim buffer half");
  end
  wait_report(name, old, younger);
  finish_test();
endtask

// Evictions still owed the host's answer, counted at the ports
int wait_evictions_open;
int wait_evictions_open_max;
bit wait_eviction_cq[1<<CQID_W];

always @(posedge clk) begin
  if (!rst_n || link_ready !== 1'b1) begin
    wait_evictions_open = 0;
    foreach (wait_eviction_cq[cq]) wait_eviction_cq[cq] = 1'b0;
  end else begin
    if (h2d_rsp_valid === 1'b1 && wait_eviction_cq[h2d_rsp.cqid]) begin
      wait_eviction_cq[h2d_rsp.cqid] = 1'b0;
      wait_evictions_open--;
    end
    if (d2h_req_valid === 1'b1 && d2h_req.opcode inside {D2H_DIRTY_EVICT, D2H_CLEAN_EVICT,
                                                          D2H_CLEAN_EVICT_ND}) begin
      wait_eviction_cq[d2h_req.cqid] = 1'b1;
      wait_evictions_open++;
      if (wait_evictions_open > wait_evictions_open_max)
        wait_evictions_open_max = wait_evictions_open;
    end
  end
end

function automatic longint wait_evictions_sent();
  return host.d2h_req_count[D2H_DIRTY_EVICT] + host.d2h_req_count[D2H_CLEAN_EVICT] +
      host.d2h_req_count[D2H_CLEAN_EVICT_ND];
endfunction

// Clean victims under CLEAN_NODATA and then CLEAN_E_DATA. Every way of 32 sets is filled with
// clean lines, and then read and write misses with new tags stream into those sets against a
// host that answers after 300 to 400 cycles. The host grants every read S or E in turns of 16
// reads and never I, so no way is left invalid, every miss evicts a line with a message, and
// the evictions without data are not held back by the victim buffer. The first access of each
// stream is the old one.
task automatic test_wait_clean_policy();
  localparam int Sets = 32;
  localparam int Misses = 320;
  localparam int Tags = WAYS + Misses / Sets + 1;
  int policies[2] = '{CLEAN_NODATA, CLEAN_E_DATA};
  string names[2] = '{"nodata", "e_data"};

  sys_model(0, 0, 2, 20, 0);
  foreach (policies[p])
  for (int k = 0; k < Sets; k++)
  for (int tag = 0; tag < Tags; tag++)
  chx_model_add_line(wait_line(tag, 40 * p + k / 2, k % 2) + WaitCleanBase - WaitBase);
  axi.watchdog_cycles = 100000;
  sys_start();

  foreach (policies[p]) begin
    axi_burst old;
    axi_burst younger[$];
    longint evictions = wait_evictions_sent();
    longint start_cycle;
    int issued = 0;

    apb.write(REG_CTRL, 32'(policies[p]) << 1);
    void'(chx_model_set("latency_min", 2));
    void'(chx_model_set("latency_max", 20));
    tb_info($sformatf("clean policy %s: fill every way of %0d sets with clean lines", names[p],
                      Sets));
    for (int tag = 0; tag < WAYS; tag++) begin
      void'(chx_model_set("rdshared_grant", 1 + (tag % 2 == 0 ? WaitGrantS : WaitGrantE)));
      for (int k = 0; k < Sets; k++)
      axi.issue(sys_burst(1'b0, wait_line(tag, 40 * p + k / 2, k % 2) + WaitCleanBase - WaitBase,
                          0, 0, (tag * Sets + k) % AXI_IDS));
      axi.wait_idle();
    end

    tb_info($sformatf("%0d misses into the sets against a host 300 to 400 cycles away", Misses));
    void'(chx_model_set("latency_min", 300));
    void'(chx_model_set("latency_max", 400));
    wait_evictions_open_max = 0;
    start_cycle = cycle;
    for (int tag = WAYS; issued < Misses; tag++)
    for (int k = 0; k < Sets && issued < Misses; k++) begin
      longint line = wait_line(tag, 40 * p + k / 2, k % 2) + WaitCleanBase - WaitBase;
      bit is_write = issued % 5 == 4;
      axi_burst burst = sys_burst(is_write, line, 0, 100, issued == 0 ? WaitOldId :
                                  issued % WaitOldId);
      while (axi.pending_count() >= 2 * AXI_RD_OUTSTANDING - 32) @(posedge clk);
      if (issued % 16 == 0)
        void'(chx_model_set("rdshared_grant",
                            1 + (issued / 16 % 2 == 0 ? WaitGrantS : WaitGrantE)));
      axi.issue(burst);
      if (issued == 0) old = burst;
      else younger.push_back(burst);
      issued++;
      if (issued % 200 == 0)
        tb_info($sformatf("%0d misses issued, %0d evictions sent, %0d owed an answer", issued,
                          wait_evictions_sent() - evictions, wait_evictions_open));
    end
    axi.wait_idle();
    $display("MEASURE sys_wait_clean_policy_%s_evictions %0d", names[p],
             wait_evictions_sent() - evictions);
    $display("MEASURE sys_wait_clean_policy_%s_evictions_open_max %0d", names[p],
             wait_evictions_open_max);
    tb_info($sformatf("clean policy %s: %0d misses and %0d evictions in %0d cycles", names[p],
                      Misses, wait_evictions_sent() - evictions, cycle - start_cycle));
    if (wait_evictions_sent() - evictions != Misses)
      tb_error($sformatf("%0d evictions for %0d misses into sets with every way valid",
                         wait_evictions_sent() - evictions, Misses));
    wait_report($sformatf("sys_wait_clean_policy_%s", names[p]), old, younger);
  end
  finish_test();
endtask

// Partial writes in write-back mode that may merge, under a snoop storm on bank 0, while
// uncached writes to a streaming region keep the write data buffer port busy and full write
// hits to bank 1 ask for it every cycle. In each round 16 read misses of bank 0 are held, each
// is joined by two partial writes, and the fills are released during the stream, so the
// writes replay as merges that bank 0 may grant only in slot 18.
//
// With both banks, the storm covers both banks, the held misses and their merges alternate
// between the banks, the bank-1 hits are partial writes that may merge themselves, and partial
// write misses of bank 0 add fills that need the port, so each bank asks for the port in its
// share slots while the other does.
task automatic test_wait_merge_pull(input bit both_banks);
  localparam int Rounds = 3;
  localparam int Fills = 16;
  localparam int StreamLines = 256;
  string name = both_banks ? "sys_wait_merge_pull_two_banks" : "sys_wait_merge_pull";
  int banks = both_banks ? 2 : 1;
  longint warm[$];
  axi_burst merges[$];
  longint merge_longest = 0;
  longint uncached = 0;
  longint misses = 0;

  sys_model(0, 0, 2, 4, 1);
  void'(chx_model_set("multi_snoop_permille", 300));
  void'(chx_model_set("queue_limit", 256));
  for (int k = 0; k < 64; k++)
  for (int bank = 0; bank < banks; bank++) chx_model_add_line(WaitSnoopBase + 2 * k + bank);
  axi.watchdog_cycles = 100000;
  sys_start();
  sys_mode_change(0, WaitStreamBase, WaitStreamBase + StreamLines - 1, MODE_STREAM, 1'b1);

  tb_info($sformatf("make the snooped lines of %0d banks and 32 lines of bank 1 modified", banks));
  for (int k = 0; k < 64; k++)
  for (int bank = 0; bank < banks; bank++) warm.push_back(WaitSnoopBase + 2 * k + bank);
  for (int k = 0; k < 32; k++) warm.push_back(WaitHitBase + 2 * k + 1);
  foreach (warm[i]) axi.issue(sys_burst(1'b1, warm[i], 0, 100, i % AXI_IDS));
  axi.wait_idle();
  host.clear_snoop_latency();

  for (int round = 0; round < Rounds; round++) begin
    axi_burst round_merges[$];
    longint released = 0;
    int index = 0;

    // Hold the fills, then join each with two partial writes
    void'(chx_model_set("snoop_permille", 0));
    axi.wait_idle();
    tb_info($sformatf("round %0d: %0d read misses held, each joined by two partial writes", round,
                      Fills));
    for (int j = 0; j < Fills; j++) begin
      longint line = WaitMergeBase + 2 * longint'(round * Fills + j) + j % banks;
      void'(chx_model_set("hold_go", int'(line)));
      void'(chx_model_set("hold_data", int'(line)));
      axi.issue(sys_burst(1'b0, line, 0, 0, j));
    end
    repeat (100) @(posedge clk);
    for (int j = 0; j < 2 * Fills; j++) begin
      axi_burst burst = sys_burst(1'b1, WaitMergeBase + 2 * longint'(round * Fills + j % Fills) +
                                  longint'(j % Fills % banks), 0, 0, 16 + j % 16);
      axi.issue(burst);
      round_merges.push_back(burst);
      merges.push_back(burst);
    end

    // Storm with uncached writes and bank 1 write hits streaming, then the fills
    void'(chx_model_set("snoop_permille", 1000));
    repeat (100) @(posedge clk);
    while (index < 20000) begin
      bit open = 1'b0;
      foreach (round_merges[j]) if (round_merges[j].done_cycle == 0) open = 1'b1;
      if (!open) break;
      if (index == 200 + 7 * round) begin
        tb_info("fills released");
        for (int j = 0; j < Fills; j++) begin
          longint line = WaitMergeBase + 2 * longint'(round * Fills + j) + j % banks;
          void'(chx_model_set("release_go", int'(line)));
          void'(chx_model_set("release_data", int'(line)));
        end
        released = cycle;
      end
      if (axi.write_pending.size() < 3) begin
        axi.issue(sys_burst(1'b1, WaitStreamBase + longint'(uncached % StreamLines), 0, 50,
                            32 + uncached % 16));
        uncached++;
      end
      if (index % 2 == 0 && axi.write_pending.size() < 4)
        axi.issue(sys_burst(1'b1, WaitHitBase + 2 * longint'(index / 2 % 32) + 1, 0,
                            both_banks ? 0 : 100, 48 + index / 2 % 15));
      if (both_banks && index % 8 == 4 && axi.write_pending.size() < 5) begin
        axi.issue(sys_burst(1'b1, WaitMergeBase + 40'h1_0000 + 2 * misses, 0, 0, 40 + misses % 8));
        misses++;
      end
      index++;
      @(posedge clk);
    end
    foreach (round_merges[j]) begin
      if (round_merges[j].done_cycle == 0) continue;
      if (round_merges[j].done_cycle - round_merges[j].accept_cycle > merge_longest)
        merge_longest = round_merges[j].done_cycle - round_merges[j].accept_cycle;
    end
    tb_info($sformatf("round %0d: merges done %0d cycles after the release, %0d uncached writes so far",
                      round, cycle - released, uncached));
  end

  // Stop the storm and write back what is left
  axi.wait_idle();
  void'(chx_model_set("snoop_permille", 0));
  sys_wait_model_idle(20000);
  sys_flush(SysWaitLimit);
  sys_wait_model_idle(20000);
  $display("MEASURE %s_merge_latency_max_cycles %0d", name, merge_longest);
  $display("MEASURE %s_uncached_writes %0d", name, uncached);
  $display("MEASURE port_snoop_response_max_cycles %0d", host.snoop_latency_max);
  if (host.snoop_latency_max > 40)
    tb_error($sformatf("snoop response after %0d cycles, the specification's bound is 40",
                       host.snoop_latency_max));
  finish_test();
endtask

// Random reads and writes on 12 tags of 8 lines while the accelerator holds RREADY (or
// BREADY) low for 500 to 3,000 cycles at a time, with 100 to 800 cycles high between.
task automatic test_wait_ready_low(input bit b_channel);
  localparam int Bursts = 700;
  string name = b_channel ? "sys_wait_bready_low" : "sys_wait_rready_low";
  longint low_cycles = 0;
  longint low_longest = 0;
  longint stretch_end;
  longint stretch_start;
  bit low = 1'b0;
  int issued = 0;

  sys_model(0, 0, 2, 20, 0);
  for (int tag = 0; tag < 12; tag++)
  for (int offset = 0; offset < 8; offset++)
  chx_model_add_line(WaitPoolBase + longint'(tag) * SETS + offset);
  axi.watchdog_cycles = 100000;
  sys_start();

  tb_info($sformatf("%0d bursts with %s held low in stretches", Bursts,
                    b_channel ? "BREADY" : "RREADY"));
  stretch_start = cycle;
  stretch_end = cycle + $urandom_range(800, 100);
  while (issued < Bursts || axi.pending_count() != 0) begin
    if (cycle >= stretch_end) begin
      if (low) begin
        low_cycles += cycle - stretch_start;
        if (cycle - stretch_start > low_longest) low_longest = cycle - stretch_start;
      end
      low = !low && issued < Bursts;
      stretch_start = cycle;
      stretch_end = cycle + (low ? $urandom_range(3000, 500) : $urandom_range(800, 100));
      if (b_channel) axi.b_ready_percent = low ? 0 : 100;
      else axi.r_ready_percent = low ? 0 : 100;
    end
    if (issued < Bursts && axi.pending_count() < 96) begin
      longint line = WaitPoolBase + longint'($urandom_range(11)) * SETS + $urandom_range(7);
      bit is_write = $urandom_range(1);
      axi.issue(sys_burst(is_write, line, $urandom_range(7 - int'(line % 8)), 60,
                          $urandom_range(AXI_IDS - 1)));
      issued++;
      if (issued % 200 == 0) tb_info($sformatf("issued %0d of %0d bursts", issued, Bursts));
    end
    @(posedge clk);
  end
  axi.r_ready_percent = 100;
  axi.b_ready_percent = 100;
  $display("MEASURE %s_low_cycles %0d", name, low_cycles);
  $display("MEASURE %s_low_longest_cycles %0d", name, low_longest);
  finish_test();
endtask

`endif
