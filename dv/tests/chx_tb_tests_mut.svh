// Replacement, drain and reserve tests

// This file is read twice, like the system tests: first for the case items,
// then at module level for the tasks.
`ifndef CHX_TB_TESTS_MUT_CASES
`define CHX_TB_TESTS_MUT_CASES

    "mut_plru_order": test_mut_plru_order();
    "mut_flush_snoop_storm": test_mut_flush_snoop_storm();
    "mut_tracker_reserve": test_mut_tracker_reserve();
    "mut_tracker_reserve_evict": test_mut_tracker_reserve_evict();
    "mut_tracker_evict_waiters": test_mut_tracker_evict_waiters();

`else

localparam longint MutBase = 40'h00_0300_0000;
localparam longint MutStormBase = 40'h00_0380_0000;

longint mut_dirty_evicts[$];
int mut_requests;

// Record the victims named by DirtyEvict and count every request
always @(posedge clk) begin
  if (rst_n && d2h_req_valid === 1'b1) begin
    mut_requests++;
    if (d2h_req.opcode == D2H_DIRTY_EVICT) mut_dirty_evicts.push_back(longint'(d2h_req.line));
  end
end

// Count the RdShared requests that have no grant yet
int mut_reads_open;
int mut_reads_open_max;
bit mut_read_waiting[1<<CQID_W];

always @(posedge clk) begin
  if (rst_n && d2h_req_valid === 1'b1 && d2h_req.opcode == D2H_RD_SHARED) begin
    mut_read_waiting[d2h_req.cqid] = 1'b1;
    mut_reads_open++;
    if (mut_reads_open > mut_reads_open_max) mut_reads_open_max = mut_reads_open;
  end
  if (rst_n && h2d_rsp_valid === 1'b1 && mut_read_waiting[h2d_rsp.cqid]) begin
    mut_read_waiting[h2d_rsp.cqid] = 1'b0;
    mut_reads_open--;
  end
end

// Line of a tag in one set of bank 0
function automatic longint mut_line(input int tag, input int set);
  return MutBase + longint'(tag) * SETS + 2 * longint'(set);
endfunction

// Tree pseudo-LRU over eight ways: each node keeps the side touched last
typedef struct {
  bit root;
  bit half[2];
  bit pair[4];
} mut_tree_t;

function automatic void mut_touch(ref mut_tree_t tree, input int way);
  tree.root = way[2];
  tree.half[way[2]] = way[1];
  tree.pair[way[2:1]] = way[0];
endfunction

function automatic int mut_victim(input mut_tree_t tree);
  bit right = !tree.root;
  bit right_half = !tree.half[right];
  bit right_pair = !tree.pair[{right, right_half}];
  return int'({right, right_half, right_pair});
endfunction

// Access one line and wait until the port is idle
task automatic mut_access(input bit is_write, input longint line);
  axi.issue(sys_burst(is_write, line, 0, 100, $urandom_range(AXI_IDS - 1)));
  axi.wait_idle();
endtask

// The victim of a full set follows the tree pseudo-LRU order of its hits. Every
// round touches another set of the bank just before the miss, and the set is
// filled in tag order, so tag N is expected in way N because invalid ways are
// taken lowest first.
task automatic test_mut_plru_order();
  int rounds = 6;
  int order[8];

  sys_model(0, 0, 2, 20, 0);
  for (int round = 0; round < rounds; round++)
    for (int tag = 0; tag < 9; tag++) begin
      chx_model_add_line(mut_line(tag, 10 + round));
      if (tag == 0) chx_model_add_line(mut_line(tag, 60 + round));
    end
  sys_start();

  for (int round = 0; round < rounds; round++) begin
    int set = 10 + round;
    int other = 60 + round;
    int expected;
    mut_tree_t tree;

    tb_info($sformatf("round %0d: fill set %0d of bank 0 with modified lines", round, set));
    for (int tag = 0; tag < 8; tag++) mut_access(1'b1, mut_line(tag, set));
    mut_access(1'b1, mut_line(0, other));

    // Hit every way in a random order
    foreach (order[i]) order[i] = i;
    order.shuffle();
    foreach (order[i]) begin
      mut_access(1'b0, mut_line(order[i], set));
      mut_touch(tree, order[i]);
    end
    expected = mut_victim(tree);

    // Touch another set, then miss
    mut_access(1'b0, mut_line(0, other));
    mut_dirty_evicts.delete();
    mut_access(1'b0, mut_line(8, set));
    sys_wait_model_idle(20000);
    tb_info($sformatf("hits in order %p, expected victim tag %0d", order, expected));
    if (mut_dirty_evicts.size() != 1)
      tb_error($sformatf("%0d DirtyEvict for one miss in a full set", mut_dirty_evicts.size()));
    else if (mut_dirty_evicts[0] != mut_line(expected, set))
      tb_error($sformatf(
               "victim line %h, the pseudo-LRU victim is tag %0d (line %h)",
               mut_dirty_evicts[0],
               expected,
               mut_line(expected, set)
               ));
  end
  finish_test();
endtask

// A flush finishes while the host keeps bank 0 full of snoops, because the
// walk has its own share of the bank's slots
task automatic test_mut_flush_snoop_storm();
  int flush_limit = 100000;
  bit storm_stop = 1'b0;
  bit done;
  int sent = 0;
  int answered = 0;
  longint start;

  sys_model(0, 0, 2, 20, 0);
  for (int k = 0; k < 64; k++) chx_model_add_line(MutBase + 2 * k);
  sys_start();
  tb_info("make 64 lines of bank 0 modified");
  for (int k = 0; k < 64; k += 8)
    for (int j = 0; j < 8; j++) axi.issue(sys_burst(1'b1, MutBase + 2 * (k + j), 0, 100, k + j));
  axi.wait_idle();

  host.clear_snoop_latency();
  start = cycle;
  fork
    begin
      // Snoop uncached lines of bank 0 as fast as credits allow
      while (!storm_stop) begin
        int uqid = 128 + sent % 128;
        longint line = MutStormBase + 2 * (sent % 512);
        h2d_req_t snoop = '0;
        while (host.local_uqid[uqid] || host.inject_req.size() > 1) @(posedge clk);
        snoop.opcode = SNP_INV;
        snoop.uqid = uqid_t'(uqid);
        snoop.htx = htx_t'(line);
        snoop.line = line_addr_t'(line);
        host.local_uqid[uqid] = 1'b1;
        host.inject_req.push_back(snoop);
        sent++;
      end
    end
    begin
      while (!storm_stop || answered < sent) begin
        @(posedge clk);
        while (host.local_rsp.size() != 0) begin
          d2h_rsp_t response = host.local_rsp.pop_front();
          void'(host.local_rsp_cycle.pop_front());
          if (response.opcode != RSP_I_HIT_I)
            tb_error($sformatf("snoop of an uncached line answered %0d", response.opcode));
          host.local_uqid[response.uqid] = 1'b0;
          answered++;
        end
        if (cycle - start > 2 * flush_limit) begin
          tb_error("snoops still open after the storm");
          break;
        end
      end
    end
    begin
      repeat (500) @(posedge clk);
      tb_info("flush under the snoop storm");
      apb.write(REG_CMD, 32'(1) << 1);
      sys_wait_irq(IRQ_FLUSH_DONE, flush_limit, done);
      if (done) tb_info($sformatf("flush done after %0d cycles, %0d snoops sent", cycle - start, sent));
      storm_stop = 1'b1;
    end
  join
  $display("MEASURE flush_under_storm_cycles %0d", cycle - start);
  if (sent < 1000) tb_error($sformatf("only %0d snoops in the storm", sent));
  finish_test();
endtask

// With every grant held back, exactly TRK_ENTRIES less the eviction reserve can
// be open, because accelerator operations never take the reserve and the
// eviction offers are part of it
task automatic test_mut_tracker_reserve();
  int limit = TRK_ENTRIES - TRK_EVICT_RESERVE;
  int open;

  sys_model(0, 0, 3000, 3000, 0);
  for (int k = 0; k < 256; k++) chx_model_add_line(MutBase + k);
  axi.watchdog_cycles = 50000;
  sys_start();

  tb_info("160 read and 64 write misses with the host's answers 3000 cycles away");
  mut_requests = 0;
  for (int k = 0; k < 10; k++) axi.issue(sys_burst(1'b0, MutBase + 16 * k, 15, 100, k));
  for (int k = 0; k < 4; k++) axi.issue(sys_burst(1'b1, MutBase + 160 + 16 * k, 15, 100, 32 + k));
  repeat (2500) @(posedge clk);
  open = mut_requests;
  $display("MEASURE tracker_requests_open %0d", open);
  if (open > limit)
    tb_error($sformatf("%0d requests open, the eviction reserve allows %0d", open, limit));
  if (open < limit) tb_error($sformatf("only %0d requests open, the limit of %0d was not reached", open, limit));
  axi.wait_idle();
  finish_test();
endtask

// The last two entries that accelerator operations may hold go to read misses whose victims
// are dirty. Their evictions still get entries from the reserve, and every access completes.
task automatic test_mut_tracker_reserve_evict();
  localparam int DirtySets = 10;
  localparam int AtLimit = 2;
  localparam longint ColdBase = MutBase + 40'h1_0000 + 32;
  int limit = TRK_ENTRIES - TRK_EVICT_RESERVE;
  int cold = limit - AtLimit;
  int evictions_before;
  int evictions;

  // Sets 0 to 9 of the cache, both banks, hold the dirty lines; the cold lines use sets 32 and up
  sys_model(0, 0, 2, 20, 0);
  for (int set = 0; set < DirtySets; set++)
  for (int tag = 0; tag < WAYS + 2; tag++) chx_model_add_line(MutBase + longint'(tag) * SETS + set);
  for (int k = 0; k < cold; k++) chx_model_add_line(ColdBase + k);
  axi.watchdog_cycles = 50000;
  sys_start();

  tb_info($sformatf("make every way of %0d sets dirty", DirtySets));
  for (int set = 0; set < DirtySets; set++)
  for (int tag = 0; tag < WAYS; tag++)
  axi.issue(sys_burst(1'b1, MutBase + longint'(tag) * SETS + set, 0, 100, tag));
  axi.wait_idle();

  void'(chx_model_set("latency_min", 3000));
  void'(chx_model_set("latency_max", 3000));
  mut_reads_open = 0;
  mut_reads_open_max = 0;
  evictions_before = mut_dirty_evicts.size();

  tb_info($sformatf(
          "%0d read misses without victims, then %0d with dirty victims, answers 3000 cycles away",
          cold,
          2 * DirtySets
          ));
  for (int k = 0; k < cold; k += 16)
  axi.issue(sys_burst(1'b0, ColdBase + k, (cold - k > 16) ? 15 : cold - k - 1, 0, k / 16));
  repeat (500) @(posedge clk);
  for (int tag = WAYS; tag < WAYS + 2; tag++)
  for (int set = 0; set < DirtySets; set++)
  axi.issue(sys_burst(1'b0, MutBase + longint'(tag) * SETS + set, 0, 0, 32 + set));
  repeat (1500) @(posedge clk);

  evictions = mut_dirty_evicts.size() - evictions_before;
  $display("MEASURE tracker_reads_open %0d", mut_reads_open);
  $display("MEASURE tracker_dirty_evictions_at_limit %0d", evictions);
  if (mut_reads_open_max > limit)
    tb_error($sformatf("%0d reads open, the eviction reserve allows %0d", mut_reads_open_max, limit));
  if (mut_reads_open < limit)
    tb_error($sformatf("only %0d reads open, the limit of %0d was not reached", mut_reads_open,
                       limit));
  if (evictions < AtLimit)
    tb_error($sformatf("only %0d dirty evictions with the requests at their limit", evictions));
  axi.wait_idle();
  finish_test();
endtask

// Aim for a tracker where every entry waits: bank 1 only, so bank 0's eviction offer stays
// idle. Eight dirty misses fill bank 1's half of the victim buffer and a read of each victim
// joins its eviction, so every eviction's replay misses into a full dirty set. Then dirty
// read and write misses, single lines so the AR and AW tables hold enough of them, take most
// of the entries that new operations may hold and wait for victim buffer entries. Every
// access must still complete.
task automatic test_mut_tracker_evict_waiters();
  localparam int Sets = 16;
  localparam int Tags = 22;
  localparam int Joined = VB_BANK_ENTRIES;
  localparam int Latency = 400;
  longint first = MutBase + 40'h2_0000 + 1;
  int limit = TRK_ENTRIES - TRK_EVICT_RESERVE;
  int issued = 0;

  sys_model(0, 0, 2, 20, 0);
  for (int set = 0; set < Sets; set++)
  for (int tag = 0; tag < Tags; tag++) chx_model_add_line(first + longint'(tag) * SETS + 2 * set);
  axi.watchdog_cycles = 40 * Latency;
  sys_start();

  tb_info($sformatf("make every way of %0d bank-1 sets dirty", Sets));
  for (int tag = 0; tag < WAYS; tag++)
  for (int set = 0; set < Sets; set++)
  axi.issue(sys_burst(1'b1, first + longint'(tag) * SETS + 2 * set, 0, 100, tag));
  axi.wait_idle();

  void'(chx_model_set("latency_min", Latency));
  void'(chx_model_set("latency_max", Latency));
  tb_info($sformatf("%0d dirty misses, each followed by a read of its victim", Joined));
  for (int set = 0; set < Joined; set++) begin
    axi.issue(sys_burst(1'b0, first + longint'(WAYS) * SETS + 2 * set, 0, 0, set));
    repeat (4) @(posedge clk);
    axi.issue(sys_burst(1'b0, first + 2 * set, 0, 0, 16 + set));
  end
  repeat (40) @(posedge clk);

  tb_info("dirty read and write misses up to the limit of new operations");
  for (int tag = WAYS; tag < Tags && issued < limit; tag++)
  for (int set = Joined; set < Sets && issued < limit; set++) begin
    bit is_write = issued < AXI_WR_OUTSTANDING;
    axi.issue(sys_burst(is_write, first + longint'(tag) * SETS + 2 * set, 0, 100,
                        is_write ? issued : 2 * Joined + issued % (AXI_IDS - 2 * Joined)));
    issued++;
  end
  repeat (Latency / 2) @(posedge clk);
  $display("MEASURE evict_waiters_reads_open %0d", mut_reads_open);
  axi.wait_idle();
  finish_test();
endtask

`endif
