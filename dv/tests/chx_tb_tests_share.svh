// Bank share slot and offer tests

// This file is read twice, like the system tests: first for the case items,
// then at module level for the tasks.
`ifndef CHX_TB_TESTS_SHARE_CASES
`define CHX_TB_TESTS_SHARE_CASES

    "share_merge_rows": test_share_merge_rows();
    "share_merge_alternate": test_share_merge_alternate();
    "share_port_parity": test_share_port_parity();
    "share_offer_refill": test_share_offer_refill();

`else

localparam longint ShareHitBase = SysBase;
localparam longint ShareSnoopBase = SysBase + 40'h1_0000;
localparam longint ShareMissBase = SysBase + 40'h2_0000;
localparam longint ShareReadBase = SysBase + 40'h4_0000;
localparam int ShareRowLines = 32;
localparam int ShareSnoopsMin = 1000;
localparam int ShareInjectLimit = 40;
localparam longint ShareRound = 10480;

// Allow 16 cycles without D2H credit (C in the completion bound). The host driver returns
// credits at once, so a longer run would itself be a failure.
localparam int ShareCreditRun = 16;

int share_fills_open;
int share_fills_open_max;

// Line of a bank and data row, one set per index
function automatic longint share_line(input longint base, input int bank, input int row,
                                      input int index);
  return base + 8 * longint'(index) + 2 * longint'(row) + longint'(bank);
endfunction

// Completion bound for an access with no older operation on its lines (J = D = 0, M = 1)
function automatic longint share_bound(input int older, input int lines, input int host_cycles,
                                       input bit is_read);
  longint host = longint'(host_cycles) + 128 * ShareCreditRun + 700;
  longint lambda = host + 2 * ShareRound;
  longint total = longint'(older + lines);
  return 100 + 160 * total + ((total + 24) / 25) * lambda + 2 * host + 3 * ShareRound +
      (is_read ? 64 * longint'(lines) : 64);
endfunction

function automatic int share_reads_ahead();
  return axi.read_pending.size() + axi.reads_out + (axi.ar_current != null);
endfunction

function automatic int share_writes_ahead();
  return axi.write_pending.size() + axi.writes_out + (axi.aw_current != null);
endfunction

// Count fills the host still owes
always @(posedge clk) begin
  if (!rst_n) begin
    share_fills_open <= 0;
  end else begin
    automatic int change = 0;
    if (d2h_req_valid === 1'b1 &&
        (d2h_req.opcode == D2H_RD_SHARED || d2h_req.opcode == D2H_RD_OWN))
      change++;
    if (h2d_data_valid && link_ready) change--;
    share_fills_open <= share_fills_open + change;
    if (share_fills_open + change > share_fills_open_max)
      share_fills_open_max <= share_fills_open + change;
  end
end

// Model settings of a storm
task automatic share_model(input int latency_min, input int latency_max);
  sys_model(0, 0, latency_min, latency_max, 1);
  void'(chx_model_set("multi_snoop_permille", 300));
  void'(chx_model_set("queue_limit", 256));
endtask

// Make lines modified with full writes
task automatic share_warm(input longint lines[$]);
  foreach (lines[i]) axi.issue(sys_burst(1'b1, lines[i], 0, 100, i % AXI_IDS));
  axi.wait_idle();
endtask

// Report the snoop latency and check it against the bound
task automatic share_snoop_report();
  logic [31:0] register_max;

  apb.read(sys_stat_addr(STAT_SNOOP_MAX_LAT), register_max);
  $display("MEASURE port_snoop_response_max_cycles %0d", host.snoop_latency_max);
  $display("MEASURE port_snoop_response_mean_cycles %0.2f",
           real'(host.snoop_latency_sum) / real'(host.snoop_latency_count));
  $display("MEASURE stat_snoop_max_lat %0d", register_max);
  $display("MEASURE snoops_in_flight_max %0d", sys_snoops_open_max);
  tb_info($sformatf(
          "%0d snoops answered, %0d cycles without response credit",
          host.snoop_latency_count,
          host.rsp_credit_starved_cycles
          ));
  if (host.snoop_latency_count < ShareSnoopsMin)
    tb_error($sformatf("fewer than %0d snoops in the storm", ShareSnoopsMin));
  if (host.rsp_credit_starved_cycles != 0)
    tb_error("the device ran out of response credit, so the latency bound does not apply");
  if (host.snoop_latency_max > 40)
    tb_error(
        $sformatf(
        "snoop response after %0d cycles, the specification's bound is 40", host.snoop_latency_max
        ));
endtask

// Stop the storm and write back the lines outside the snooped pool
task automatic share_drain();
  axi.wait_idle();
  void'(chx_model_set("snoop_permille", 0));
  sys_wait_model_idle(20000);
  sys_flush(SysWaitLimit);
  sys_wait_model_idle(20000);
endtask

// Longest access among the given bursts, from AR or AW handshake to last R beat or B
function automatic longint share_longest(input axi_burst bursts[$]);
  longint longest = 0;
  foreach (bursts[i])
  if (bursts[i].done_cycle - bursts[i].accept_cycle > longest)
    longest = bursts[i].done_cycle - bursts[i].accept_cycle;
  return longest;
endfunction

// Check that every burst is done, and report the first one open past its bound
function automatic bit share_all_done(input axi_burst bursts[$], input longint bounds[$],
                                      inout bit late_seen);
  bit done = 1'b1;
  foreach (bursts[i]) begin
    if (bursts[i].done_cycle != 0) continue;
    done = 1'b0;
    if (i < bounds.size() && bursts[i].accept_cycle != 0 &&
        cycle - bursts[i].accept_cycle > bounds[i] &&
        !late_seen) begin
      late_seen = 1'b1;
      tb_error($sformatf(
               "%s of line %h open %0d cycles, the specification's bound is %0d",
               bursts[i].is_write ? "write" : "read",
               bursts[i].addr >> LINE_OFFSET_W,
               cycle - bursts[i].accept_cycle,
               bounds[i]
               ));
    end
  end
  return done;
endfunction

// One-row storm against closing merges on two rows
task automatic test_share_merge_rows();
  int row_q = 0;
  int row_r = 1;
  longint warm[$];

  share_model(2, 4);
  for (int k = 0; k < 64; k++) chx_model_add_line(share_line(ShareSnoopBase, 0, row_r, k));
  axi.watchdog_cycles = 5000;
  bursts = 800;
  sys_start();

  tb_info("make lines of rows q and r of bank 0 modified");
  for (int k = 0; k < ShareRowLines; k++) begin
    warm.push_back(share_line(ShareHitBase, 0, row_q, k));
    warm.push_back(share_line(ShareHitBase, 0, row_r, k));
  end
  share_warm(warm);

  tb_info("snoop storm on row r of bank 0, partial write hits on rows q, r, q, r");
  host.clear_snoop_latency();
  sys_snoops_open_max = 0;
  void'(chx_model_set("snoop_permille", 1000));
  for (int i = 0; i < bursts; i++) begin
    int row = i % 2 == 0 ? row_q : row_r;
    while (axi.pending_count() >= 2 * AXI_WR_OUTSTANDING) @(posedge clk);
    axi.issue(sys_burst(1'b1, share_line(ShareHitBase, 0, row, (i / 2) % ShareRowLines), 0, 0,
                        $urandom_range(AXI_IDS - 1)));
    if (i % 200 == 199) tb_info($sformatf("issued %0d of %0d writes", i + 1, bursts));
  end
  share_drain();
  share_snoop_report();
  finish_test();
endtask

// Snoops alternating between two rows of bank 0
task automatic test_share_merge_alternate();
  int rows[3] = '{1, 2, 3};

  // Write rows r, y, x, y, so a write waits on the row of the snoop behind the head
  int write_rows[4] = '{1, 3, 2, 3};
  longint warm[$];
  longint injected = 0;
  bit storm_done = 1'b0;

  share_model(2, 2);
  for (int k = 0; k < ShareRowLines; k++) begin
    chx_model_add_line(share_line(ShareSnoopBase, 0, rows[0], k));
    chx_model_add_line(share_line(ShareSnoopBase, 0, rows[1], k));
  end
  axi.watchdog_cycles = 5000;
  bursts = 800;
  sys_start();

  tb_info("make lines of rows r, x and y of bank 0 modified");
  foreach (rows[j])
  for (int k = 0; k < ShareRowLines; k++) warm.push_back(share_line(ShareHitBase, 0, rows[j], k));
  share_warm(warm);

  tb_info("snoops on rows r and x in turn, partial write hits on rows r, y, x, y");
  host.clear_snoop_latency();
  sys_snoops_open_max = 0;
  void'(chx_model_set("snoop_first", SNP_CUR));
  fork
    begin
      for (int i = 0; i < bursts; i++) begin
        int row = write_rows[i % 4];
        while (axi.pending_count() >= 2 * AXI_WR_OUTSTANDING) @(posedge clk);
        axi.issue(sys_burst(1'b1, share_line(ShareHitBase, 0, row, (i / 4) % ShareRowLines), 0, 0,
                            $urandom_range(AXI_IDS - 1)));
        if (i % 200 == 199) tb_info($sformatf("issued %0d of %0d writes", i + 1, bursts));
      end
      axi.wait_idle();
      storm_done = 1'b1;
    end

    // Keep more snoops queued than the device has credits, in strict row order
    while (!storm_done) begin
      longint line = share_line(ShareSnoopBase, 0, rows[injected % 2],
                                int'((injected / 2) % ShareRowLines));
      if (injected - host.snoop_latency_count < ShareInjectLimit &&
          chx_model_stat("line_busy", int'(line)) == 0) begin
        void'(chx_model_set("inject_snoop", int'(line)));
        injected++;
      end
      @(posedge clk);
    end
  join
  tb_info($sformatf("%0d snoops injected", injected));
  share_drain();
  share_snoop_report();
  finish_test();
endtask

// Write-class fills in a stormed bank while the other bank keeps the write data port busy
task automatic test_share_port_parity();
  int rounds = 4;
  int fills = 16;
  longint warm[$];
  axi_burst stream[$];
  longint longest_fill = 0;
  longint stream_cycles = 0;
  bit late_seen = 1'b0;

  share_model(2, 4);
  for (int k = 0; k < 64; k++) chx_model_add_line(ShareSnoopBase + 2 * k);
  axi.watchdog_cycles = 120000;
  sys_start();

  tb_info("make 32 lines of each bank modified");
  for (int k = 0; k < 32; k++) begin
    warm.push_back(ShareHitBase + 2 * k);
    warm.push_back(ShareHitBase + 2 * k + 1);
  end
  share_warm(warm);
  host.clear_snoop_latency();
  sys_snoops_open_max = 0;

  for (int round = 0; round < rounds && !late_seen; round++) begin
    axi_burst misses[$];
    longint ahead[$];
    longint bounds[$];
    int index = 0;
    longint released;
    longint waited = 0;

    // Let the misses reach their entries before the storm, with the answers held
    axi.wait_idle();
    void'(chx_model_set("snoop_permille", 0));
    tb_info($sformatf("round %0d: %0d partial write misses in bank 0, answers held", round, fills));
    for (int j = 0; j < fills; j++) begin
      longint line = ShareMissBase + 2 * (fills * round + j);
      axi_burst burst = sys_burst(1'b1, line, 0, 0, j);
      void'(chx_model_set("hold_go", int'(line)));
      void'(chx_model_set("hold_data", int'(line)));
      ahead.push_back(share_writes_ahead());
      axi.issue(burst);
      misses.push_back(burst);
    end
    foreach (misses[j]) begin
      longint line = misses[j].addr >> LINE_OFFSET_W;
      while (chx_model_stat("line_requests", int'(line)) == 0 && waited < 20000) begin
        @(posedge clk);
        waited++;
      end
    end
    if (waited >= 20000) tb_error("the held misses did not send their requests");

    // Start the storm, then the stream, and answer the misses
    void'(chx_model_set("snoop_permille", 1000));
    repeat (100) @(posedge clk);
    tb_info("full write hits in bank 1 and read hits in bank 0 every cycle");
    repeat (round % 2) @(posedge clk);
    released = cycle;
    while (!share_all_done(misses, bounds, late_seen) && !late_seen) begin
      if (index == 8) begin
        tb_info("grants and data of the misses released");
        foreach (misses[j]) begin
          void'(chx_model_set("release_go", int'(misses[j].addr >> LINE_OFFSET_W)));
          void'(chx_model_set("release_data", int'(misses[j].addr >> LINE_OFFSET_W)));
          bounds.push_back(share_bound(int'(ahead[j]), 1, int'(cycle - misses[j].accept_cycle) + 20,
                                       1'b0));
        end
        released = cycle;
      end
      if (axi.write_pending.size() < 2) begin
        axi_burst burst = sys_burst(1'b1, ShareHitBase + 2 * (index % 32) + 1, 0, 100,
                                    fills + index % (AXI_IDS - fills));
        axi.issue(burst);
        stream.push_back(burst);
      end
      if (axi.read_pending.size() < 2) begin
        axi_burst burst = sys_burst(1'b0, ShareHitBase + 2 * (index % 32), 0, 0, index % AXI_IDS);
        axi.issue(burst);
        stream.push_back(burst);
      end
      index++;
      stream_cycles++;
      @(posedge clk);
    end
    tb_info($sformatf(
            "round %0d: misses done %0d cycles after the release, longest %0d cycles from AW",
            round,
            cycle - released,
            share_longest(misses)
            ));
    if (cycle - released > longest_fill) longest_fill = cycle - released;
  end
  share_drain();
  $display("MEASURE share_fill_release_to_b_max_cycles %0d", longest_fill);
  $display("MEASURE share_stream_access_max_cycles %0d", share_longest(stream));
  $display("MEASURE share_stream_bursts_per_cycle %0.3f",
           real'(stream.size()) / real'(stream_cycles));
  share_snoop_report();
  finish_test();
endtask

// Bank-1 reads while bank 0 keeps the tracker at its limit
task automatic test_share_offer_refill();
  int data_cycles = 200;
  int stream_cycles = 3000;
  int probe_lines = 8;
  longint warm[$];
  axi_burst reads[$];
  longint bounds[$];
  longint index = 0;
  longint stop;
  int lines_open_max = 0;
  bit late_seen = 1'b0;

  // Hold the data, not the snoops, for the host's 200 cycles so the storm keeps its rate
  share_model(2, 4);
  void'(chx_model_set("queue_limit", 1024));
  void'(chx_model_set("data_latency_min", data_cycles));
  void'(chx_model_set("data_latency_max", data_cycles));
  for (int k = 0; k < 64; k++) chx_model_add_line(ShareSnoopBase + 2 * k + 1);
  axi.watchdog_cycles = 120000;
  sys_start();

  tb_info($sformatf("make %0d lines of bank 1 modified", probe_lines));
  for (int k = 0; k < probe_lines; k++) warm.push_back(ShareHitBase + 2 * k + 1);
  share_warm(warm);

  // Reads alone hold at most 64 lines, so partial write misses fill the rest of the tracker.
  // Two bank-1 reads are kept waiting so that bank 1 takes share slots and its snoops queue.
  tb_info("snoop storm on bank 1, read and write misses to distinct lines of bank 0");
  host.clear_snoop_latency();
  sys_snoops_open_max = 0;
  share_fills_open_max = 0;
  void'(chx_model_set("snoop_permille", 1000));
  stop = cycle + stream_cycles;
  while (cycle < stop || !share_all_done(reads, bounds, late_seen)) begin
    int probes_open = 0;
    if (late_seen) break;
    foreach (reads[i]) if (reads[i].done_cycle == 0) probes_open++;
    if (cycle < stop) begin
      if (axi.read_pending.size() < 2)
        axi.issue(sys_burst(1'b0, ShareReadBase + 2 * index, 0, 0, index % AXI_IDS));
      if (axi.write_pending.size() < 2)
        axi.issue(sys_burst(1'b1, ShareMissBase + 2 * index, 0, 0, index % AXI_IDS));
      if (probes_open < 2) begin
        axi_burst burst = sys_burst(1'b0, ShareHitBase + 2 * (reads.size() % probe_lines) + 1, 0,
                                    0, (index + 1) % AXI_IDS);
        bounds.push_back(share_bound(share_reads_ahead(), 1, data_cycles + 16, 1'b1));
        axi.issue(burst);
        reads.push_back(burst);
      end
    end
    if (axi.reads_out + axi.writes_out > lines_open_max)
      lines_open_max = axi.reads_out + axi.writes_out;
    if (index % 1000 == 999)
      tb_info($sformatf(
              "%0d bank-1 reads issued, %0d fills open, %0d snoops open",
              reads.size(),
              share_fills_open,
              host.snoops_open
              ));
    index++;
    @(posedge clk);
  end
  tb_info($sformatf("%0d lines streamed to bank 0, %0d bank-1 reads", index, reads.size()));
  share_drain();
  $display("MEASURE share_bank1_read_max_cycles %0d", share_longest(reads));
  $display("MEASURE share_fills_open_max %0d", share_fills_open_max);
  $display("MEASURE share_accesses_open_max %0d", lines_open_max);
  share_snoop_report();
  finish_test();
endtask

`endif
