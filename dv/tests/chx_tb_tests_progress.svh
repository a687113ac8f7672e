// Tracker progress tests

// This file is read twice, like the system tests: first for the case items,
// then at module level for the tasks.
`ifndef CHX_TB_TESTS_PROGRESS_CASES
`define CHX_TB_TESTS_PROGRESS_CASES

    "sys_reserve_joined_evictions": test_progress_joined_evictions();

`else

localparam longint ProgressBase = 40'h00_0400_0000;

// Host transactions by tag, as seen at the ports
int progress_req_opcode[TRK_ENTRIES];
longint progress_req_line[TRK_ENTRIES];
longint progress_req_cycle[TRK_ENTRIES];
bit progress_req_open[TRK_ENTRIES];
bit progress_go_seen[TRK_ENTRIES];
bit progress_data_seen[TRK_ENTRIES];

// Last request and last write-back of each line
longint progress_line_request[longint];
longint progress_line_writeback[longint];

// Joined evictions of the full tracker: 1 in flight, 2 written back, 3 missed on replay
int progress_replay_state[longint];

// Evictions the test has not yet answered with an access
bit progress_watch;
longint progress_evicted[$];

// Accesses of the test: joins on evictions and misses into full dirty sets
axi_burst progress_joiners[$];
longint progress_joiner_line[$];
axi_burst progress_misses[$];

function automatic bit progress_is_eviction(input int opcode);
  return opcode == D2H_DIRTY_EVICT || opcode == D2H_CLEAN_EVICT || opcode == D2H_CLEAN_EVICT_ND;
endfunction

// Watch requests, answers and write-backs
always @(posedge clk) begin
  if (!rst_n || (link_ready !== 1'b1)) begin
    foreach (progress_req_open[cq]) progress_req_open[cq] = 1'b0;
  end else begin
    if (d2h_req_valid === 1'b1) begin
      automatic int cq = int'(d2h_req.cqid);
      automatic longint line = longint'(d2h_req.line);
      progress_req_opcode[cq] = int'(d2h_req.opcode);
      progress_req_line[cq] = line;
      progress_req_cycle[cq] = cycle;
      progress_req_open[cq] = 1'b1;
      progress_go_seen[cq] = 1'b0;
      progress_data_seen[cq] = 1'b0;
      progress_line_request[line] = cycle;
      if (progress_replay_state.exists(line) && progress_replay_state[line] == 2)
        progress_replay_state[line] = 3;
      if (progress_watch && d2h_req.opcode == D2H_DIRTY_EVICT) progress_evicted.push_back(line);
    end
    if (h2d_rsp_valid) begin
      automatic int cq = int'(h2d_rsp.cqid);
      progress_go_seen[cq] = 1'b1;
      if (progress_req_opcode[cq] == D2H_RD_OWN_NO_DATA || progress_req_opcode[cq] == D2H_CLEAN_EVICT_ND ||
          (progress_data_seen[cq] && !progress_is_eviction(progress_req_opcode[cq])))
        progress_req_open[cq] = 1'b0;
    end
    if (h2d_data_valid) begin
      automatic int cq = int'(h2d_data.cqid);
      progress_data_seen[cq] = 1'b1;
      if (progress_go_seen[cq]) progress_req_open[cq] = 1'b0;
    end
    if (d2h_data_valid === 1'b1 && !d2h_data.is_snoop) begin
      automatic int cq = int'(d2h_data.tag[CQID_W-1:0]);
      progress_req_open[cq] = 1'b0;
      progress_line_writeback[progress_req_line[cq]] = cycle;
      if (progress_replay_state.exists(progress_req_line[cq]) &&
          progress_replay_state[progress_req_line[cq]] == 1)
        progress_replay_state[progress_req_line[cq]] = 2;
    end
  end
end

function automatic longint progress_requested_since(input longint line, input longint since);
  return progress_line_request.exists(line) && progress_line_request[line] > since;
endfunction

// Counts from the ports. A miss accepted without a request for its line may not yet hold an
// entry, so the entry count is an upper bound.
typedef struct {
  int evictions;
  int evictions_joined;
  int requests;
  int joined_waiting;
  int replays_waiting;
  int misses_waiting;
  int accesses_open;
} progress_counts_t;

function automatic progress_counts_t progress_count();
  progress_counts_t counts = '{default: 0};
  for (int cq = 0; cq < TRK_ENTRIES; cq++) begin
    if (!progress_req_open[cq]) continue;
    if (progress_is_eviction(progress_req_opcode[cq])) begin
      counts.evictions++;
      foreach (progress_joiners[j])
      if (progress_joiner_line[j] == progress_req_line[cq] &&
          progress_joiners[j].accept_cycle > progress_req_cycle[cq]) begin
        counts.evictions_joined++;
        break;
      end
    end else counts.requests++;
  end
  foreach (progress_joiners[j]) begin
    automatic axi_burst burst = progress_joiners[j];
    automatic longint line = progress_joiner_line[j];
    if (burst.accept_cycle == 0 || burst.done_cycle != 0) continue;
    counts.accesses_open++;
    if (progress_requested_since(line, burst.accept_cycle)) continue;
    if (progress_line_writeback.exists(line) && progress_line_writeback[line] > burst.accept_cycle)
      counts.replays_waiting++;
    else counts.joined_waiting++;
  end
  foreach (progress_misses[m]) begin
    automatic axi_burst burst = progress_misses[m];
    if (burst.accept_cycle == 0 || burst.done_cycle != 0) continue;
    counts.accesses_open++;
    for (int beat = 0; beat <= burst.len; beat++)
    if (!progress_requested_since(longint'(burst.beat_addr(beat) >> LINE_OFFSET_W),
                                  burst.accept_cycle))
      counts.misses_waiting++;
  end
  return counts;
endfunction

function automatic void progress_report(input string stage, input progress_counts_t counts);
  tb_info($sformatf(
          "%s: %0d evictions in flight, %0d of them joined; %0d requests open; %0d joined accesses on evictions, %0d replays and %0d misses waiting; at most %0d entries live; %0d accesses open",
          stage,
          counts.evictions,
          counts.evictions_joined,
          counts.requests,
          counts.joined_waiting,
          counts.replays_waiting,
          counts.misses_waiting,
          counts.evictions + counts.requests + counts.replays_waiting + counts.misses_waiting,
          counts.accesses_open
          ));
endfunction

// Join every eviction the watch has seen with a read or a write of its victim
task automatic progress_join_evictions(input int per_eviction, inout int joins);
  while (progress_evicted.size() != 0) begin
    longint line = progress_evicted.pop_front();
    for (int n = 0; n < per_eviction; n++) begin
      bit is_write = (joins + n) % 2 == 1;
      axi_burst burst = sys_burst(is_write, line, 0, 60, joins % 16);
      progress_joiners.push_back(burst);
      progress_joiner_line.push_back(line);
      axi.issue(burst);
    end
    joins++;
  end
endtask

// Wait until no request leaves and no access is accepted for a while
task automatic progress_settle(input int quiet_cycles, input int limit_cycles);
  longint requests = host.d2h_seen[0];
  int quiet = 0;
  int waited = 0;
  while (quiet < quiet_cycles && waited < limit_cycles) begin
    @(posedge clk);
    waited++;
    quiet++;
    if (host.d2h_seen[0] != requests || (axi_ar_valid && axi_ar_ready) ||
        (axi_aw_valid && axi_aw_ready))
      quiet = 0;
    requests = host.d2h_seen[0];
  end
endtask

// Every eviction in flight has accesses joined to it that miss when they replay, and every
// other live entry waits for an eviction entry, with the host holding back the write-pulls.
// The dirty lines fill every way of a few sets. Two write misses a set take every victim
// buffer entry, each eviction is joined by reads and writes of its victim, and further
// misses into the same sets, whose victims are dirty, fill the rest of the tracker. Then the
// host answers, and every access must complete with the model's data.
task automatic test_progress_joined_evictions();
  int bank = -1;
  int sets = 4;
  int offsets[$];
  longint dirty[$];
  int tags;
  int joins = 0;
  int misses = 0;
  int evictions_expected;
  progress_counts_t counts;
  longint release_cycle;
  int replays_missed = 0;

  // Pick the line offsets: 4 sets of each bank, or 4 sets of one bank (+progress_bank=N)
  void'($value$plusargs("progress_bank=%d", bank));
  for (int s = 0; s < sets; s++)
  if (bank < 0) begin
    offsets.push_back(2 * s);
    offsets.push_back(2 * s + 1);
  end else offsets.push_back(2 * s + bank);
  evictions_expected = 2 * offsets.size();
  tags = WAYS + 2 + (bank < 0 ? 14 : 28);

  sys_model(0, 0, 2, 20, 0);
  foreach (offsets[o])
  for (int tag = 0; tag < tags; tag++)
  chx_model_add_line(ProgressBase + longint'(tag) * SETS + offsets[o]);
  axi.watchdog_cycles = 40000;
  sys_start();

  // Make every way of the sets dirty
  tb_info($sformatf("make every way of %0d sets dirty", offsets.size()));
  foreach (offsets[o])
  for (int tag = 0; tag < WAYS; tag++) begin
    longint line = ProgressBase + longint'(tag) * SETS + offsets[o];
    dirty.push_back(line);
    axi.issue(sys_burst(1'b1, line, 0, 100, tag));
  end
  axi.wait_idle();

  // Hold the write-pull of every dirty line
  foreach (dirty[d]) void'(chx_model_set("hold_go", int'(dirty[d])));

  // Evict two dirty lines a set, which takes every victim buffer entry of the banks used
  tb_info($sformatf("%0d write misses, each evicting a dirty line, with the write-pulls held",
                    evictions_expected));
  progress_watch = 1'b1;
  for (int tag = WAYS; tag < WAYS + 2; tag++)
  foreach (offsets[o])
  axi.issue(sys_burst(1'b1, ProgressBase + longint'(tag) * SETS + offsets[o], 0, 100,
                      16 + o));
  // Join each eviction as it leaves, twice for every other one
  release_cycle = cycle;
  while (joins < evictions_expected && cycle - release_cycle < 4000) begin
    @(posedge clk);
    progress_join_evictions(1 + joins % 2, joins);
  end
  progress_settle(100, 4000);
  counts = progress_count();
  progress_report("evictions joined", counts);

  // Fill the tracker with misses whose victims are dirty, so they wait for the victim buffer
  tb_info("misses into the same sets until the tracker stops taking new operations");
  for (int tag = WAYS + 2; tag < tags; tag++) begin
    bit is_write = tag % 2 == 1;
    if (bank < 0) begin
      axi_burst burst = sys_burst(is_write, ProgressBase + longint'(tag) * SETS, 2 * sets - 1,
                                  60, 32 + tag % 32);
      progress_misses.push_back(burst);
      axi.issue(burst);
      misses += 2 * sets;
    end else begin
      foreach (offsets[o]) begin
        axi_burst burst = sys_burst(is_write, ProgressBase + longint'(tag) * SETS + offsets[o], 0,
                                    60, 32 + (tag * sets + o) % 32);
        progress_misses.push_back(burst);
        axi.issue(burst);
        misses++;
      end
    end
  end
  progress_settle(300, 6000);
  counts = progress_count();
  progress_report("tracker full", counts);
  $display("MEASURE progress_evictions_joined %0d", counts.evictions_joined);
  $display("MEASURE progress_misses_waiting %0d", counts.misses_waiting);
  if (counts.evictions != evictions_expected || counts.evictions_joined != counts.evictions)
    tb_error($sformatf(
             "the test reached %0d evictions in flight with %0d joined, it aims at %0d, all joined",
             counts.evictions,
             counts.evictions_joined,
             evictions_expected
             ));
  if (counts.requests != 0)
    tb_error($sformatf("%0d requests open with the tracker full, none expected", counts.requests));
  if (counts.misses_waiting + counts.joined_waiting < TRK_ENTRIES - TRK_EVICT_RESERVE - counts.evictions)
    tb_error($sformatf(
             "only %0d accesses wait, too few to fill the entries new operations may take",
             counts.misses_waiting + counts.joined_waiting
             ));

  for (int cq = 0; cq < TRK_ENTRIES; cq++)
  if (progress_req_open[cq] && progress_is_eviction(progress_req_opcode[cq]))
    progress_replay_state[progress_req_line[cq]] = 1;

  // Release the host and keep joining the evictions that follow
  tb_info("the host answers every write-pull");
  release_cycle = cycle;
  foreach (dirty[d]) void'(chx_model_set("release_go", int'(dirty[d])));
  while (axi.pending_count() != 0 && cycle - release_cycle < 100000) begin
    @(posedge clk);
    if (joins < 4 * evictions_expected) progress_join_evictions(1, joins);
    if ((cycle - release_cycle) % 500 == 0) begin
      counts = progress_count();
      progress_report($sformatf("%0d cycles after the release", cycle - release_cycle), counts);
    end
  end
  progress_watch = 1'b0;
  foreach (progress_replay_state[line]) if (progress_replay_state[line] == 3) replays_missed++;
  $display("MEASURE progress_joined_replays_missed %0d", replays_missed);
  if (replays_missed != progress_replay_state.size())
    tb_error($sformatf("%0d of the %0d joined evictions had a replay that missed", replays_missed,
                       progress_replay_state.size()));
  counts = progress_count();
  progress_report("accelerator port idle", counts);
  tb_info($sformatf("%0d evictions joined by %0d accesses, %0d misses, done %0d cycles after the release",
                    joins, progress_joiners.size(), misses, cycle - release_cycle));
  finish_test();
endtask

`endif
