// Eviction tests: mode change with open evictions, snoops after an answer

// This file is read twice, like the system tests: first for the case items,
// then at module level for the tasks.
`ifndef CHX_TB_TESTS_EVICT_CASES
`define CHX_TB_TESTS_EVICT_CASES

    "sys_mode_change_evicting": test_evict_mode_change();
    "evict_snoop_after_answer": test_evict_snoop_after_answer();
    "sys_stream_fill_single": test_evict_stream_fill_single();

`else

localparam longint EvictTrafficBase = 40'h00_0600_0000;
localparam longint EvictRangeBase = 40'h00_0608_0000;
localparam int EvictTrafficLines = 12;
localparam int EvictTrafficOpen = 48;
localparam int EvictFillers = 16;

// Traffic of the mode change test
bit evict_traffic_run;
longint evict_traffic_issued;

// Port view of the victim under test
bit evict_watch;
longint evict_line;
int evict_cqid;
longint evict_grant_cycle;
int evict_grant_opcode;
int evict_uqid;
longint evict_snoop_cycle;
int evict_response;
int evict_snoop_data;
int evict_writebacks;
bit evict_writeback_bogus;
logic [AXI_DATA_W-1:0] evict_writeback_data;
longint evict_writeback_cycle;

// Watch the victim's answer, snoop, response and write-back
always @(posedge clk) begin
  if (rst_n && evict_watch) begin
    if (h2d_rsp_valid && link_ready && int'(h2d_rsp.cqid) == evict_cqid &&
        evict_grant_cycle < 0) begin
      evict_grant_cycle  = cycle;
      evict_grant_opcode = int'(h2d_rsp.opcode);
    end
    if (h2d_req_valid && link_ready && longint'(h2d_req.line) == evict_line &&
        evict_uqid < 0) begin
      evict_uqid = int'(h2d_req.uqid);
      evict_snoop_cycle = cycle;
    end
    if (d2h_rsp_valid === 1'b1 && evict_uqid >= 0 && int'(d2h_rsp.uqid) == evict_uqid &&
        evict_response < 0)
      evict_response = int'(d2h_rsp.opcode);
    if (d2h_data_valid === 1'b1 && d2h_data.is_snoop && evict_uqid >= 0 &&
        int'(d2h_data.tag) == evict_uqid)
      evict_snoop_data++;
    if (d2h_data_valid === 1'b1 && !d2h_data.is_snoop &&
        int'(d2h_data.tag[CQID_W-1:0]) == evict_cqid && evict_grant_cycle >= 0) begin
      evict_writebacks++;
      evict_writeback_bogus = d2h_data.bogus;
      evict_writeback_data  = d2h_data.data;
      evict_writeback_cycle = cycle;
    end
  end
end

function automatic string evict_rsp_name(input int opcode);
  case (opcode)
    RSP_I_HIT_I: return "RspIHitI";
    RSP_V_HIT_V: return "RspVHitV";
    RSP_I_HIT_SE: return "RspIHitSE";
    RSP_S_HIT_SE: return "RspSHitSE";
    RSP_S_FWD_M: return "RspSFwdM";
    RSP_I_FWD_M: return "RspIFwdM";
    RSP_V_FWD_V: return "RspVFwdV";
    default: return $sformatf("no response (%0d)", opcode);
  endcase
endfunction

task automatic evict_watch_start(input longint line, input int cqid);
  evict_line = line;
  evict_cqid = cqid;
  evict_grant_cycle = -1;
  evict_grant_opcode = -1;
  evict_uqid = -1;
  evict_snoop_cycle = -1;
  evict_response = -1;
  evict_snoop_data = 0;
  evict_writebacks = 0;
  evict_writeback_bogus = 1'b0;
  evict_writeback_cycle = -1;
  evict_watch = 1'b1;
endtask

// One-line reads and writes to lines of one set, one every two cycles
task automatic evict_traffic();
  int count = 0;
  while (evict_traffic_run) begin
    longint line = EvictTrafficBase + longint'($urandom_range(EvictTrafficLines - 1)) * SETS;
    if (axi.pending_count() < EvictTrafficOpen) begin
      axi.issue(sys_burst($urandom_range(1), line, 0, 60, $urandom_range(AXI_IDS - 1)));
      evict_traffic_issued++;
      count++;
      if (count % 1000 == 0) tb_info($sformatf("traffic: %0d accesses issued", count));
    end
    repeat (2) @(posedge clk);
  end
endtask

task automatic test_evict_mode_change();
  longint range_first = EvictRangeBase;
  longint range_last = EvictRangeBase + 255;
  bit valid = !$test$plusargs("entry_invalid");
  int latency = 60;
  int bound;
  int waited = 0;
  longint issued_at_command;
  longint completed_at_command;
  longint completed_at_done;
  int open_at_done;
  longint evictions_at_command;
  logic [31:0] status;
  bit done;

  sys_model(0, 0, 60, 60, 0);
  for (int k = 0; k < EvictTrafficLines; k++)
    chx_model_add_line(EvictTrafficBase + longint'(k) * SETS);
  sys_start();
  void'($value$plusargs("latency_max=%d", latency));
  apb.write(REG_CTRL, 32'(CLEAN_NODATA) << 1);

  tb_info($sformatf("traffic to %0d lines of set %0d, up to %0d open, host answers in %0d cycles",
                    EvictTrafficLines, EvictTrafficBase % SETS, EvictTrafficOpen, latency));
  evict_traffic_run = 1'b1;
  fork
    evict_traffic();
  join_none
  sys_wait_cycles(900);

  // The walk visits 1024 set-ways a bank. In the traffic bank fills, tag writes
  // and replays go ahead of it, which leaves it at least one slot in four, so
  // 4096 cycles. The evictions open when the walk ends are answered within the
  // host's L and their data (16 victims at most) leaves one a cycle. Twice that
  // tail and 200 cycles for the command and the interrupt give the bound.
  if (host.answer_latency_max > latency) latency = int'(host.answer_latency_max);
  bound = 4 * 1024 + 2 * (latency + 16) + 200;
  sys_stage(0, range_first, range_last, MODE_RSO, valid);
  sys_cmd_cycle = cycle;
  issued_at_command = evict_traffic_issued;
  completed_at_command = axi.r_beats + axi.b_count;
  evictions_at_command = host.d2h_req_count[D2H_DIRTY_EVICT] +
      host.d2h_req_count[D2H_CLEAN_EVICT] + host.d2h_req_count[D2H_CLEAN_EVICT_ND];
  tb_info($sformatf("mode change of entry 0 to lines %h..%h, %s, bound %0d cycles",
                    range_first, range_last, valid ? "read-shared only" : "entry invalid", bound));
  sys_mode_check = 1'b0;
  apb.write(REG_CMD, 32'(1) << 0);
  apb.read(REG_STATUS, status);
  if (!status[1]) tb_error("STATUS does not show the mode change busy after the command");

  // Wait for mode done while the traffic goes on
  while (irq !== 1'b1 && cycle - sys_cmd_cycle < bound) begin
    @(posedge clk);
    if ((cycle - sys_cmd_cycle) % 1000 == 0)
      tb_info($sformatf("mode change busy for %0d cycles, %0d accesses issued since the command",
                        cycle - sys_cmd_cycle, evict_traffic_issued - issued_at_command));
  end
  completed_at_done = axi.r_beats + axi.b_count;
  open_at_done = axi.pending_count();
  if (irq === 1'b1) begin
    tb_info($sformatf("mode change done after %0d cycles, %0d accesses completed meanwhile",
                      cycle - sys_cmd_cycle, completed_at_done - completed_at_command));
    $display("MEASURE mode_change_evicting_cycles %0d", cycle - sys_cmd_cycle);
    if (!evict_traffic_run || open_at_done == 0)
      tb_error("the traffic was not running when the mode change completed");
    if (completed_at_done == completed_at_command)
      tb_error("no access to lines outside the ranges completed during the mode change");
    sys_wait_irq(IRQ_MODE_DONE, 10, done);
  end else begin
    apb.read(REG_STATUS, status);
    tb_error($sformatf(
             "mode change not done %0d cycles after the command while traffic outside the ranges went on (STATUS %h, %0d evictions since the command)",
             bound, status, host.d2h_req_count[D2H_DIRTY_EVICT] +
             host.d2h_req_count[D2H_CLEAN_EVICT] + host.d2h_req_count[D2H_CLEAN_EVICT_ND] -
             evictions_at_command));
  end

  // Stop the traffic, then let a stuck change finish for the log
  sys_wait_cycles(500);
  evict_traffic_run = 1'b0;
  axi.wait_idle();
  if (!done) begin
    while (irq !== 1'b1 && waited < 20000) begin
      @(posedge clk);
      waited++;
    end
    tb_info(irq === 1'b1 ?
            $sformatf("mode change done %0d cycles after the traffic stopped", waited) :
            "mode change still busy 20000 cycles after the traffic stopped");
    if (irq === 1'b1) sys_wait_irq(IRQ_MODE_DONE, 10, done);
  end
  if (done) begin
    sys_regions[0] = '{valid, MODE_RSO, range_first, range_last};
    sys_expect_reg(sys_region_addr(0, 'h10), {29'd0, valid, 2'(MODE_RSO)}, 32'h7, "REGION MODE");
    apb.read(REG_STATUS, status);
    if (status[2:1] != 0) tb_error($sformatf("STATUS %h still busy after mode-done", status));
  end
  sys_mode_check = 1'b1;
  tb_info($sformatf("%0d accesses issued in all", evict_traffic_issued));
  finish_test();
endtask

// Snoop to a victim d cycles after its eviction's answer
task automatic test_evict_snoop_after_answer();
  int delays[] = '{0, 1, 2, 3, 5};
  int snoop_codes[] = '{SNP_INV, SNP_DATA};
  string victim;
  string answer;
  int discard;
  bit dirty;
  bit data_expected;
  int ctrl;
  int step = 0;
  int failures = 0;
  int evict_opcode;
  longint victim_line;
  longint mark;
  logic [AXI_DATA_W-1:0] written[longint];
  axi_burst bursts[$];
  axi_burst burst;

  if (!$value$plusargs("victim=%s", victim)) victim = "dirty";
  if (!$value$plusargs("answer=%s", answer)) answer = "pull";
  if (!$value$plusargs("discard=%d", discard)) discard = 0;
  dirty = victim == "dirty";
  data_expected = !(answer == "drop" && discard != 0);
  evict_opcode = dirty ? D2H_DIRTY_EVICT : D2H_CLEAN_EVICT;

  void'(chx_model_set("latency_min", 0));
  void'(chx_model_set("latency_max", 0));
  build_pool(9, 32);
  start_test();
  ctrl = discard | ((dirty ? int'(CLEAN_NODATA) : int'(CLEAN_E_DATA)) << 1);
  apb.write(REG_CTRL, ctrl);
  race_set("discard_enable", discard);
  race_set("strict", 1);
  tb_info($sformatf("%s victims answered %s, CTRL %h", victim,
                    answer == "pull" ? "GO_WritePull" : "GO_WritePull_Drop", ctrl));

  // Modified lines whose snoop data uses up the device's data credits
  for (int k = 0; k < EvictFillers; k++) axi.issue(line_burst(1'b1, pool_line(k / 8, 24 + k % 8), 0));
  axi.wait_idle();

  foreach (delays[i])
  foreach (snoop_codes[s])
  for (int hold = 0; hold < 2; hold++) begin
    int offset = step;
    int cq;
    bit good = 1'b1;
    step++;

    // Fill the set: writes granted M, or reads granted E
    bursts.delete();
    for (int t = 0; t < WAYS; t++) begin
      race_grant(pool_line(t, offset), H2D_GO, dirty ? GO_M : GO_E);
      burst = line_burst(dirty, pool_line(t, offset), 0);
      bursts.push_back(burst);
      axi.issue(burst);
    end
    axi.wait_idle();
    foreach (bursts[t])
      written[pool_line(t, offset)] = dirty ? bursts[t].data[0] : bursts[t].rdata[0];

    // A write to a ninth line evicts one of them
    for (int t = 0; t <= WAYS; t++) race_set("hold_start", pool_line(t, offset));
    mark = race_stat("host_evictions", 0);
    axi.issue(line_burst(1'b1, pool_line(WAYS, offset), 0));
    race_wait_stat("host_evictions", 0, mark + 1, 2000, "eviction request");
    victim_line = race_stat("host_last_evict_line", 0);
    if (race_stat("line_last_request", victim_line) != evict_opcode)
      tb_error($sformatf("%s victim %h evicted with request %0d", victim, victim_line,
                         race_stat("line_last_request", victim_line)));
    cq = int'(race_stat("line_tag", victim_line));

    // Use up the device's data credits, so the write-back waits
    if (hold != 0) begin
      int credits;
      host.credit_release[2] = 0;
      host.hold_credit[2] = 1'b1;
      credits = host.d2h_given[2];
      for (int k = 0; k < credits; k++) begin
        longint filler = pool_line(k % EvictFillers / 8, 24 + k % 8);
        mark = race_stat("line_responses", filler);
        race_set("snoop_first", SNP_CUR);
        race_set("inject_snoop", filler);
        race_wait_stat("line_responses", filler, mark + 1, 500, "filler snoop response");
        race_wait_free(filler, 500, "the filler snoop");
      end
      if (host.d2h_given[2] != 0)
        tb_error($sformatf("device still holds %0d data credits", host.d2h_given[2]));
    end

    // Answer the eviction, and snoop the victim d cycles after the answer
    evict_watch_start(victim_line, cq);
    race_set("hold_go", victim_line);
    race_grant(victim_line, answer == "pull" ? H2D_GO_WRITE_PULL : H2D_GO_WRITE_DROP, GO_I);
    mark = race_stat("line_go_enqueued", victim_line);
    race_release_set(offset);
    race_wait_stat("line_go_enqueued", victim_line, mark + 1, 2000, "answer of the eviction");
    race_set("snoop_first", snoop_codes[s]);
    race_set("snoop_after_go", delays[i]);
    race_set("inject_snoop", victim_line);
    race_set("release_go", victim_line);
    tb_info($sformatf("victim %h (tag %0d): %s %0d cycles after the answer%s", victim_line, cq,
                      snoop_codes[s] == SNP_INV ? "SnpInv" : "SnpData", delays[i],
                      hold != 0 ? ", no data credit for 30 cycles" : ""));

    // Return the data credits 30 cycles after the answer
    if (hold != 0) begin
      while (evict_grant_cycle < 0) @(posedge clk);
      while (cycle < evict_grant_cycle + 30) @(posedge clk);
      host.hold_credit[2] = 1'b0;
    end
    race_wait_idle(4000, "the eviction");
    race_wait_free(victim_line, 4000, "the snoop after the answer");
    repeat (20) @(posedge clk);
    evict_watch = 1'b0;

    // Snoop placed as asked
    if (evict_grant_cycle < 0 || evict_snoop_cycle < 0) begin
      tb_error($sformatf("victim %h: answer in cycle %0d, snoop in cycle %0d", victim_line,
                         evict_grant_cycle, evict_snoop_cycle));
      continue;
    end
    if (evict_snoop_cycle - evict_grant_cycle != delays[i])
      tb_error($sformatf("victim %h: snoop %0d cycles after the answer, %0d intended",
                         victim_line, evict_snoop_cycle - evict_grant_cycle, delays[i]));

    // The line is invalid once the answer is applied
    if (evict_response != RSP_I_HIT_I) begin
      tb_error($sformatf(
               "victim %h: %s %0d cycles after %s answered %s with %0d data messages, expected RspIHitI without data",
               victim_line, snoop_codes[s] == SNP_INV ? "SnpInv" : "SnpData", delays[i],
               answer == "pull" ? "GO_WritePull" : "GO_WritePull_Drop",
               evict_rsp_name(evict_response),
               evict_snoop_data));
      good = 1'b0;
    end else if (evict_snoop_data != 0) begin
      tb_error($sformatf("victim %h: RspIHitI followed by %0d snoop data messages", victim_line,
                         evict_snoop_data));
      good = 1'b0;
    end

    // The write-back is the one decided when the answer was applied
    if (!data_expected) begin
      if (evict_writebacks != 0) begin
        tb_error($sformatf("victim %h: clean data dropped by the directive was sent",
                           victim_line));
        good = 1'b0;
      end
    end else if (evict_writebacks != 1) begin
      tb_error($sformatf("victim %h: %0d write-backs, expected one", victim_line,
                         evict_writebacks));
      good = 1'b0;
    end else if (evict_writeback_bogus) begin
      tb_error($sformatf(
               "victim %h: write-back marked bogus after a snoop %0d cycles after the answer, so the line's data is lost",
               victim_line, delays[i]));
      good = 1'b0;
    end else if (evict_writeback_data !== written[victim_line]) begin
      tb_error($sformatf("victim %h: write-back data differs from the line's %s value",
                         victim_line, dirty ? "written" : "read"));
      good = 1'b0;
    end
    if (hold != 0 && evict_writebacks != 0 && evict_writeback_cycle < evict_grant_cycle + 30)
      tb_error($sformatf("victim %h: write-back left in cycle %0d, before its credit came back",
                         victim_line, evict_writeback_cycle));
    if (!good) failures++;

    // Read the log each case, since a dirty discard is logged and 20 cases overfill it, and
    // clear the sticky status bit that the next check compares with the count
    check_violation_log();
    apb.write(REG_IRQ_STATUS, APB_DATA_W'(1) << IRQ_VIOLATION);
  end
  tb_info($sformatf("%0d of %0d answers crossed by a snoop handled as specified",
                    step - failures, step));
  race_set("strict", 0);
  check_violation_log();
  finish_test();
endtask

// Fill rate of one-line reads to distinct lines against a 200-cycle host
task automatic test_evict_stream_fill_single();
  localparam int TotalLines = 5120;
  longint first = SysBase + 40'h2_0000;
  int margin = 400;
  longint start_fills;
  longint start_cycle;
  longint end_fills;
  longint end_cycle;
  longint fills_before;
  real rate;

  sys_model(0, 0, 200, 200, 0);
  sys_start();
  sys_mode_change(0, first, first + 40'hffff, MODE_STREAM, 1'b1);

  // Keep reads queued behind the port's 64, so an AR always waits
  fills_before = host.h2d_sent[2];
  tb_info($sformatf("stream %0d one-line reads in streaming mode", TotalLines));
  fork
    for (int i = 0; i < TotalLines; i++) begin
      while (axi.pending_count() >= 2 * AXI_RD_OUTSTANDING) @(posedge clk);
      axi.issue(sys_burst(1'b0, first + longint'(i), 0, 0, i % AXI_IDS));
      if (i % 1024 == 1023) tb_info($sformatf("issued %0d reads", i + 1));
    end
  join_none
  while (host.h2d_sent[2] - fills_before < margin) @(posedge clk);
  start_fills = host.h2d_sent[2];
  start_cycle = cycle;
  while (host.h2d_sent[2] - fills_before < TotalLines - margin) @(posedge clk);
  end_fills = host.h2d_sent[2];
  end_cycle = cycle;
  axi.wait_idle();

  rate = real'(end_fills - start_fills) / real'(end_cycle - start_cycle);
  $display("MEASURE stream_single_fills_per_cycle %0.3f", rate);
  tb_info($sformatf("%0d fills in cycles %0d to %0d", end_fills - start_fills, start_cycle,
                    end_cycle));
  if (rate < 0.55)
    tb_error($sformatf("%0.3f fills a cycle for one-line streaming reads, below the specification's 0.55",
                       rate));
  if (host.h2d_sent[2] - fills_before != TotalLines)
    tb_error($sformatf("%0d fills for %0d distinct lines", host.h2d_sent[2] - fills_before,
                       TotalLines));
  finish_test();
endtask

`endif
