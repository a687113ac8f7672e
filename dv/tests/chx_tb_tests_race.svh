// Race tests from the design review and the protocol models

// This file is read twice. At module level it adds the port monitor and the
// helper tasks, and inside the test dispatch it adds the case items.
`ifndef CHX_TB_TESTS_RACE_TASKS
`define CHX_TB_TESTS_RACE_TASKS

// Device view of a line in the model
localparam int RaceViewI = 0;
localparam int RaceViewS = 1;
localparam int RaceViewE = 2;
localparam int RaceViewM = 3;

typedef struct {
  longint cycle;
  int uqid;
  int opcode;
  longint line;
} race_event_t;

bit race_watch;
race_event_t race_snoops[$];
race_event_t race_responses[$];
longint race_snoop_line[256];
longint race_snoop_data_cycle[256];
longint race_grant_cycle[TRK_ENTRIES];
longint race_fill_cycle[TRK_ENTRIES];
longint race_writeback_cycle[TRK_ENTRIES];
int race_line_cqid[longint];
longint race_data_credit_cycles[$];
bit race_data_owed[256];
bit race_answer_owed[256];
longint race_snoops_done;
longint race_snoop_credits;

// Watch the host channels
always @(posedge clk) begin
  if (rst_n && race_watch) begin
    if (h2d_req_valid && link_ready) begin
      race_snoops.push_back('{cycle, int'(h2d_req.uqid), int'(h2d_req.opcode),
                             longint'(h2d_req.line)});
      race_snoop_line[h2d_req.uqid] = longint'(h2d_req.line);
      race_answer_owed[h2d_req.uqid] = 1'b1;
    end
    if (d2h_rsp_valid === 1'b1) begin
      race_responses.push_back('{cycle, int'(d2h_rsp.uqid), int'(d2h_rsp.opcode),
                                race_snoop_line[d2h_rsp.uqid]});
      race_answer_owed[d2h_rsp.uqid] = 1'b0;
      race_data_owed[d2h_rsp.uqid] = d2h_rsp.opcode inside {RSP_S_FWD_M, RSP_I_FWD_M, RSP_V_FWD_V};
      if (!race_data_owed[d2h_rsp.uqid]) race_snoops_done++;
    end
    if (d2h_data_valid === 1'b1 && d2h_data.is_snoop) begin
      race_snoop_data_cycle[d2h_data.tag] = cycle;
      if (race_data_owed[d2h_data.tag] && !race_answer_owed[d2h_data.tag]) race_snoops_done++;
      race_data_owed[d2h_data.tag] = 1'b0;
    end

    // A snoop credit comes back only for a snoop whose response and data have left
    race_snoop_credits += longint'(h2d_req_credit);
    if (h2d_req_credit > 1)
      tb_error($sformatf("%0d snoop credits returned in one cycle", h2d_req_credit));
    if (race_snoop_credits > race_snoops_done)
      tb_error($sformatf("%0d snoop credits returned for %0d completed snoops",
                         race_snoop_credits, race_snoops_done));
    if (d2h_data_valid === 1'b1 && !d2h_data.is_snoop)
      race_writeback_cycle[d2h_data.tag[CQID_W-1:0]] = cycle;
    if (d2h_req_valid === 1'b1) race_line_cqid[longint'(d2h_req.line)] = int'(d2h_req.cqid);
    if (h2d_rsp_valid && link_ready) race_grant_cycle[h2d_rsp.cqid] = cycle;
    if (h2d_data_valid && link_ready) race_fill_cycle[h2d_data.cqid] = cycle;
    if (h2d_data_credit != 0 && link_ready) race_data_credit_cycles.push_back(cycle);
  end
end

task automatic race_set(input string name, input longint value);
  void'(chx_model_set(name, int'(value)));
endtask

function automatic longint race_stat(input string name, input longint line);
  return chx_model_stat(name, int'(line));
endfunction

task automatic race_grant(input longint line, input int opcode, input int state);
  race_set("go_opcode", opcode);
  race_set("go_state", state);
  race_set("force_go", line);
endtask

// Wait until a model count reaches a value
task automatic race_wait_stat(input string name, input longint line, input longint value,
                              input int limit, input string what);
  int waited = 0;
  while (race_stat(name, line) < value && waited < limit) begin
    @(posedge clk);
    waited++;
  end
  if (race_stat(name, line) < value)
    tb_error($sformatf("no %s on line %h within %0d cycles", what, line, limit));
endtask

task automatic race_wait_free(input longint line, input int limit, input string what);
  int waited = 0;
  while (race_stat("line_busy", line) != 0 && waited < limit) begin
    @(posedge clk);
    waited++;
  end
  if (race_stat("line_busy", line) != 0)
    tb_error($sformatf("host transactions of line %h still open %0d cycles after %s", line,
                       limit, what));
endtask

task automatic race_wait_idle(input int limit, input string what);
  int waited = 0;
  while (axi.pending_count() != 0 && waited < limit) begin
    @(posedge clk);
    waited++;
  end
  if (axi.pending_count() != 0)
    tb_error($sformatf("%0d bursts still open %0d cycles after %s", axi.pending_count(), limit,
                       what));
endtask

// Every snoop credit is back at the host once the snoops are answered
task automatic race_wait_credits(input int limit);
  int waited = 0;
  while (host.h2d_credits[0] != H2D_REQ_CREDITS && waited < limit) begin
    @(posedge clk);
    waited++;
  end
  if (host.h2d_credits[0] != H2D_REQ_CREDITS)
    tb_error($sformatf("%0d of %0d snoop credits back %0d cycles after the last snoop completed",
                       host.h2d_credits[0], H2D_REQ_CREDITS, limit));
endtask

// Each snoop to the line since the marks is answered once, in arrival order
task automatic race_check_answers(input longint line, input int snoop_mark,
                                  input int response_mark, output bit good);
  int sent[$];
  int answered[$];

  // Let the monitor record the messages the model has already taken
  repeat (2) @(posedge clk);
  good = 1'b0;
  for (int i = snoop_mark; i < race_snoops.size(); i++)
  if (race_snoops[i].line == line) sent.push_back(race_snoops[i].uqid);
  for (int i = response_mark; i < race_responses.size(); i++)
  if (race_responses[i].line == line) answered.push_back(race_responses[i].uqid);
  if (answered.size() != sent.size()) begin
    tb_error($sformatf("%0d snoops to line %h got %0d responses", sent.size(), line,
                       answered.size()));
    return;
  end
  foreach (sent[i])
  if (answered[i] != sent[i]) begin
    tb_error($sformatf("response %0d to line %h answers snoop %0d, but snoop %0d arrived first",
                       i, line, answered[i], sent[i]));
    return;
  end
  good = 1'b1;
endtask

// Every line's snoops of the whole test, answered once and in order
task automatic race_check_all_answers();
  bit checked[longint];
  bit good;
  int failed = 0;

  foreach (race_snoops[i])
  if (!checked.exists(race_snoops[i].line)) begin
    checked[race_snoops[i].line] = 1'b1;
    race_check_answers(race_snoops[i].line, 0, 0, good);
    if (!good) failed++;
  end
  tb_info($sformatf("%0d snoops to %0d lines, %0d lines answered once each in arrival order",
                    race_snoops.size(), checked.num(), checked.num() - failed));
  tb_info($sformatf("%0d snoops completed, %0d snoop credits returned", race_snoops_done,
                    race_snoop_credits));
endtask

// Cycles from a data message to the fill's pick, from the data credit return.
// The credit comes back in the cycle after the fill takes the line, and the
// fill takes it when its operation is first offered, two cycles after the pick.
function automatic longint race_pick_offset(input longint data_cycle);
  foreach (race_data_credit_cycles[i])
  if (race_data_credit_cycles[i] > data_cycle) return race_data_credit_cycles[i] - 3 - data_cycle;
  return -1000;
endfunction

// Cycle of the first snoop to the line since the mark, or -1
function automatic longint race_snoop_cycle(input longint line, input int snoop_mark);
  for (int i = snoop_mark; i < race_snoops.size(); i++)
  if (race_snoops[i].line == line) return race_snoops[i].cycle;
  return -1;
endfunction

// Fill a set with dirty or clean lines and miss on a ninth tag with every start held
task automatic race_evict(input int offset, input bit dirty, output longint victim);
  longint evictions;

  for (int t = 0; t < WAYS; t++) axi.issue(line_burst(dirty, pool_line(t, offset), 0));
  race_wait_idle(4000, "the accesses that fill the set");
  for (int t = 0; t <= WAYS; t++) race_set("hold_start", pool_line(t, offset));
  evictions = race_stat("host_evictions", 0);
  axi.issue(line_burst(1'b0, pool_line(WAYS, offset), 0));
  race_wait_stat("host_evictions", 0, evictions + 1, 2000, "eviction request");
  victim = race_stat("host_last_evict_line", 0);
  if (race_stat("line_last_request", victim) != (dirty ? D2H_DIRTY_EVICT : D2H_CLEAN_EVICT))
    tb_error($sformatf("%s victim %h evicted with request %0d", dirty ? "dirty" : "clean",
                       victim, race_stat("line_last_request", victim)));
endtask

task automatic race_release_set(input int offset);
  for (int t = 0; t <= WAYS; t++) race_set("release_start", pool_line(t, offset));
endtask

`else

"race_nodata_snoop_fill", "race_snoop_pair_pending_m", "race_join_evict_free",
    "race_eight_snoops_one_htx", "proto_data_before_grant", "proto_upgrade_err",
    "proto_snoop_behind_grant", "proto_grant_after_snoop_data",
    "proto_two_snoops_two_transactions", "bank_lookup_behind_freeing_fill",
    "bank_eviction_waiters_replay", "race_snoop_early_data", "race_snoop_data_held",
    "race_dirty_misses_back_to_back", "race_reset_first_reads", "race_replay_answer",
    "race_victim_buffer_full", "race_answer_sweep": begin : race
  longint line;
  longint victim;
  longint requests;
  longint measured;
  longint seen_min;
  longint seen_max;
  int cq;
  int snoop_mark;
  int response_mark;
  int count;
  string snoop;
  string grant;
  string victim_kind;
  string answer;
  string pair;
  int discard;
  int delays[];
  bit good;
  int snoop_lists[2][8];
  axi_burst first;
  axi_burst second;
  axi_burst third;

  // Read the scenario parameters
  if (!$value$plusargs("snoop=%s", snoop)) snoop = "data";
  if (!$value$plusargs("victim=%s", victim_kind)) victim_kind = "dirty";
  if (!$value$plusargs("answer=%s", answer)) answer = "pull";
  if (!$value$plusargs("discard=%d", discard)) discard = 0;
  if (!$value$plusargs("grant=%s", grant))
    grant = test_name == "race_snoop_pair_pending_m" ? "M" : "E";
  if (!$value$plusargs("pair=%s", pair)) pair = "inv_data";

  // Let the host answer at once unless a plusarg says otherwise
  void'(chx_model_set("latency_min", 0));
  void'(chx_model_set("latency_max", 0));
  build_pool(9, 32);
  start_test();
  race_set("strict", 1);
  race_watch = 1'b1;
  seen_min = 1 << 30;
  seen_max = -(1 << 30);

  case (test_name)
    // Review case R10: a peer's snoop between the grant and the data of a lone read
    "race_nodata_snoop_fill": begin
      string snoop_name;
      int view;
      longint pick;
      longint pick_min;
      longint pick_max;

      snoop_name = snoop == "inv" ? "SnpInv" : "SnpData";
      pick_min = 1 << 30;
      pick_max = -(1 << 30);
      race_set("peers", 1);
      for (int shift = -12; shift <= 20; shift++) begin
        count = shift + 12;
        line  = pool_line(count / 32, count % 32);
        race_set("hold_data", line);
        race_grant(line, H2D_GO, grant == "S" ? GO_S : GO_E);
        axi.issue(line_burst(1'b0, line, 0));
        race_wait_stat("line_go_sent", line, 1, 2000, "grant for the read");
        repeat (16) @(posedge clk);
        cq = race_line_cqid[line];
        snoop_mark = race_snoops.size();

        // Send the peer's snoop and release the data shift cycles apart
        if (shift < 0) begin
          race_set(snoop == "inv" ? "peer_write" : "peer_read", line);
          repeat (-shift) @(posedge clk);
          race_set("release_data", line);
        end else begin
          race_set("release_data", line);
          repeat (shift) @(posedge clk);
          race_set(snoop == "inv" ? "peer_write" : "peer_read", line);
        end
        race_wait_free(line, 2000, "the peer's snoop");
        race_wait_idle(2000, "the read");
        if (race_snoop_cycle(line, snoop_mark) < 0) begin
          tb_error($sformatf("the peer's transaction on %h sent no snoop", line));
          continue;
        end
        measured = race_snoop_cycle(line, snoop_mark) - race_fill_cycle[cq];
        if (measured < seen_min) seen_min = measured;
        if (measured > seen_max) seen_max = measured;
        view = int'(race_stat("line_view", line));
        pick = race_pick_offset(race_fill_cycle[cq]);
        if (pick < pick_min) pick_min = pick;
        if (pick > pick_max) pick_max = pick;
        tb_info($sformatf(
                "line %h: %s %0d cycles from the data, fill picked %0d after it, answered %0d, view %0d",
                line, snoop_name, measured, pick, race_stat("line_last_response", line), view));

        // Write the line, which must ask for ownership while the peer holds it
        if (view == RaceViewE || view == RaceViewM)
          tb_error($sformatf("model view of %h is %0d after the peer's snoop", line, view));
        requests = race_stat("line_requests", line);
        axi.issue(line_burst(1'b1, line, 0));
        race_wait_idle(2000, "the write");
        if (race_stat("line_requests", line) != requests + 1)
          tb_error($sformatf(
                   "write to %h sent no request after the peer's %s (%0d cycles from the data), so the line was kept writable while the peer holds it",
                   line, snoop_name, measured));
        else if (race_stat("line_last_request", line) != D2H_RD_OWN &&
                 (view == RaceViewI || race_stat("line_last_request", line) != D2H_RD_OWN_NO_DATA))
          tb_error($sformatf("write to %h in model view %0d sent request %0d", line, view,
                             race_stat("line_last_request", line)));
      end
      tb_info($sformatf("%s arrived %0d to %0d cycles from the data, fills picked %0d to %0d after it",
                        snoop_name, seen_min, seen_max, pick_min, pick_max));
      if (pick_min < seen_min || pick_max > seen_max)
        tb_error("the snoops did not cover the cycles in which the fills were picked");
    end

    // Review case R11: two snoops of one transaction on a line granted M
    "race_snoop_pair_pending_m": begin
      count = 0;
      for (int gap = 0; gap < 4; gap++)
      for (int delay = -4; delay < 10; delay++) begin
        line = pool_line(2 + count / 32, count % 32);
        count++;
        race_set("hold_data", line);

        // Miss with a write granted M, or with a read granted E and a write waiting
        if (grant == "E") begin
          race_set("hold_go", line);
          race_grant(line, H2D_GO, GO_E);
          axi.issue(line_burst(1'b0, line, 0));
          race_wait_stat("line_requests", line, 1, 2000, "read request");
        end else begin
          race_grant(line, H2D_GO, GO_M);
        end
        first = new(1'b1, axi_id_t'(count), addr_t'(line) << LINE_OFFSET_W, 0, 6,
                    AXI_BURST_INCR);
        fill_write(first, 0);
        axi.issue(first);
        if (grant == "E") begin
          repeat (40) @(posedge clk);
          race_set("release_go", line);
        end
        race_wait_stat("line_go_sent", line, 1, 2000, "grant");
        repeat (16) @(posedge clk);
        cq = race_line_cqid[line];
        snoop_mark = race_snoops.size();
        response_mark = race_responses.size();

        // Send the pair gap idle cycles apart and the data delay cycles from the first
        if (delay < 0) begin
          race_set("release_data", line);
          repeat (-delay) @(posedge clk);
        end
        race_set("snoop_first", pair == "data_inv" ? SNP_DATA : pair == "cur_data" ? SNP_CUR : SNP_INV);
        race_set("snoop_second", pair == "data_inv" ? SNP_INV : SNP_DATA);
        race_set("snoop_gap", gap);
        race_set("inject_snoop", line);
        if (delay >= 0) begin
          repeat (delay) @(posedge clk);
          race_set("release_data", line);
        end
        race_wait_free(line, 2000, "the snoop pair");
        race_wait_idle(2000, "the write");
        race_check_answers(line, snoop_mark, response_mark, good);
        race_wait_credits(200);
        measured = race_fill_cycle[cq] - race_snoop_cycle(line, snoop_mark);
        if (measured < seen_min) seen_min = measured;
        if (measured > seen_max) seen_max = measured;
        if (race_snoops.size() >= snoop_mark + 2 && race_responses.size() >= response_mark + 2)
          tb_info($sformatf(
                  "line %h: snoops %0d idle cycles apart, data %0d cycles from the first, answered %0d and %0d",
                  line, race_snoops[snoop_mark+1].cycle - race_snoops[snoop_mark].cycle - 1,
                  measured, race_responses[response_mark].opcode,
                  race_responses[response_mark+1].opcode));
      end
      tb_info($sformatf("data arrived %0d to %0d cycles from the first snoop", seen_min, seen_max));
    end

    // Review case R12: read of a victim while its eviction completes
    "race_join_evict_free": begin
      int grants;
      longint pull_cycle;
      longint data_cycle;
      bit lookup_seen;

      // Set the clean-victim policy and the discard bit
      apb.write(REG_CTRL, discard | (victim_kind == "clean" ? CLEAN_E_DATA << 1 : 0));
      race_set("discard_enable", discard);
      for (int shift = -8; shift <= 16; shift++) begin
        race_evict(shift + 8, victim_kind != "clean", victim);
        cq = race_line_cqid[victim];
        race_set("hold_go", victim);
        if (answer == "drop") race_grant(victim, H2D_GO_WRITE_DROP, GO_I);
        race_release_set(shift + 8);
        repeat (30) @(posedge clk);
        requests = race_stat("line_writebacks", victim);
        grants = int'(race_stat("line_go_sent", victim));

        // Read the victim shift cycles from the write-pull's release
        first = line_burst(1'b0, victim, 0);
        if (shift < 0) begin
          axi.issue(first);
          repeat (-shift) @(posedge clk);
          race_set("release_go", victim);
        end else begin
          race_set("release_go", victim);
          repeat (shift) @(posedge clk);
          axi.issue(first);
        end
        // Take the cycles before the eviction's entry can be reused. The model
        // counts a grant one cycle before the monitor sees it on the wire.
        race_wait_stat("line_go_sent", victim, grants + 1, 2000, "write-pull");
        repeat (2) @(posedge clk);
        pull_cycle = race_grant_cycle[cq];
        if (answer == "drop" && discard != 0 && victim_kind == "clean") begin
          repeat (8) @(posedge clk);
        end else begin
          race_wait_stat("line_writebacks", victim, requests + 1, 2000, "write-back");
          repeat (2) @(posedge clk);
          data_cycle = race_writeback_cycle[cq];
        end

        // Follow with a write and a read, which must not be lost
        axi.issue(line_burst(1'b1, victim, 0));
        axi.issue(line_burst(1'b0, victim, 0));
        race_wait_idle(4000, "the read of the victim");
        race_wait_free(victim, 2000, "the read of the victim");
        measured = first.accept_cycle - pull_cycle;
        if (measured < seen_min) seen_min = measured;
        if (measured > seen_max) seen_max = measured;
        if (race_stat("line_writebacks", victim) != requests) begin
          if (first.accept_cycle - data_cycle == -2) lookup_seen = 1'b1;
          tb_info($sformatf("victim %h: read accepted %0d cycles from the write-pull, %0d from the write-back data",
                            victim, measured, first.accept_cycle - data_cycle));
        end else
          tb_info($sformatf("victim %h: read accepted %0d cycles from the write-pull, no write-back",
                            victim, measured));
      end
      tb_info($sformatf("reads accepted %0d to %0d cycles from the write-pull", seen_min,
                        seen_max));

      // A read accepted two cycles before the data leaves compares its line in that cycle
      if (answer == "pull" && !lookup_seen)
        tb_error("no read looked its line up in the cycle the write-back data left");
    end

    // Eight snoops of one transaction between a grant and its data
    "race_eight_snoops_one_htx": begin
      // The usual lists need data for six and seven snoops, the short ones for four
      if ($test$plusargs("four_data")) begin
        snoop_lists[0] = '{SNP_CUR, SNP_CUR, SNP_CUR, SNP_DATA, SNP_CUR, SNP_DATA, SNP_INV, SNP_CUR};
        snoop_lists[1] = '{SNP_CUR, SNP_CUR, SNP_CUR, SNP_INV, SNP_CUR, SNP_DATA, SNP_INV, SNP_CUR};
      end else begin
        snoop_lists[0] = '{SNP_CUR, SNP_CUR, SNP_CUR, SNP_CUR, SNP_CUR, SNP_DATA, SNP_CUR, SNP_INV};
        snoop_lists[1] = '{SNP_CUR, SNP_CUR, SNP_CUR, SNP_CUR, SNP_CUR, SNP_CUR, SNP_INV, SNP_DATA};
      end
      for (int variant = 0; variant < 2; variant++) begin
        line = pool_line(4, variant);
        tb_info($sformatf("line %h: %s with two writes waiting, eight snoops before the data",
                          line, variant == 0 ? "RdOwn granted M" : "RdShared granted E"));
        race_set("hold_go", line);
        race_set("hold_data", line);
        race_grant(line, H2D_GO, variant == 0 ? GO_M : GO_E);
        first = new(variant == 0, 6'd20, addr_t'(line) << LINE_OFFSET_W, 0, 6, AXI_BURST_INCR);
        if (variant == 0) fill_write(first, 0);
        axi.issue(first);
        race_wait_stat("line_requests", line, 1, 2000, "request");
        for (int k = 0; k < 2; k++) begin
          second = new(1'b1, axi_id_t'(21 + k), addr_t'(line) << LINE_OFFSET_W, 0, 6,
                       AXI_BURST_INCR);
          fill_write(second, 0);
          axi.issue(second);
        end
        repeat (60) @(posedge clk);
        race_set("release_go", line);
        race_wait_stat("line_go_sent", line, 1, 200, "grant");
        repeat (16) @(posedge clk);
        snoop_mark = race_snoops.size();
        response_mark = race_responses.size();

        race_set("snoop_first", snoop_lists[variant][0]);
        race_set("snoop_second", snoop_lists[variant][1]);
        for (int k = 2; k < 8; k++) race_set("snoop_more", snoop_lists[variant][k]);
        race_set("inject_snoop", line);
        race_wait_stat("line_responses", line, 8, 400, "eight snoop responses");
        race_set("release_data", line);
        race_wait_free(line, 4000, "the eight snoops");
        race_wait_idle(4000, "the writes");
        race_check_answers(line, snoop_mark, response_mark, good);
        race_wait_credits(200);
      end
    end

    // Data ahead of its grant
    "proto_data_before_grant": begin
      delays = '{1, 2, 3, 4, 6, 10, 40};
      foreach (delays[i]) begin
        line = pool_line(5, i);
        race_set("hold_go", line);
        race_set("hold_data", line);
        race_grant(line, H2D_GO, GO_E);
        first = line_burst(1'b0, line, 0);
        axi.issue(first);
        race_wait_stat("line_requests", line, 1, 2000, "read request");
        repeat (16) @(posedge clk);
        race_set("release_data", line);
        repeat (delays[i]) @(posedge clk);
        if (first.done_cycle != 0) tb_error($sformatf("read of %h returned before its grant", line));
        race_set("release_go", line);
        race_wait_idle(2000, "the grant");
        cq = race_line_cqid[line];
        tb_info($sformatf("line %h: grant %0d cycles after the data, view %0d", line,
                          race_grant_cycle[cq] - race_fill_cycle[cq],
                          race_stat("line_view", line)));

        // Check the line is E: a read hits and a write upgrades silently
        requests = race_stat("line_requests", line);
        axi.issue(line_burst(1'b0, line, 0));
        axi.issue(line_burst(1'b1, line, 0));
        race_wait_idle(2000, "the hit and the write");
        if (race_stat("line_requests", line) != requests)
          tb_error($sformatf("line %h granted E after its data was not installed E", line));
      end
    end

    // Upgrade answered GO-Err, then a snoop
    "proto_upgrade_err": begin
      line = pool_line(5, 10);
      race_grant(line, H2D_GO, GO_S);
      axi.issue(line_burst(1'b0, line, 0));
      race_wait_idle(2000, "the read");
      race_set("hold_go", line);
      race_grant(line, H2D_GO, GO_ERR);
      first = new(1'b1, 6'd7, addr_t'(line) << LINE_OFFSET_W, 0, 6, AXI_BURST_INCR);
      fill_write(first, 0);
      axi.issue(first);
      race_wait_stat("line_requests", line, 2, 2000, "upgrade request");
      if (race_stat("line_last_request", line) != D2H_RD_OWN_NO_DATA)
        tb_error($sformatf("write to S line %h sent request %0d, not RdOwnNoData", line,
                           race_stat("line_last_request", line)));
      repeat (50) @(posedge clk);
      race_set("release_go", line);
      race_wait_idle(2000, "the GO-Err");
      if (first.resp.size() == 0 || first.resp[0] != AXI_RESP_SLVERR)
        tb_error($sformatf("write completed by GO-Err answered %0d, not SLVERR",
                           first.resp.size() ? first.resp[0] : 2'bxx));

      tb_info($sformatf("SnpInv to %h after the GO-Err", line));
      race_set("snoop_first", SNP_INV);
      race_set("inject_snoop", line);
      race_wait_stat("line_responses", line, 1, 200, "snoop response");
      if (race_stat("line_last_response", line) != RSP_I_HIT_I)
        tb_error($sformatf("SnpInv after the GO-Err answered %0d, not RspIHitI",
                           race_stat("line_last_response", line)));
      requests = race_stat("line_requests", line);
      axi.issue(line_burst(1'b0, line, 0));
      race_wait_idle(2000, "the read after the error");
      if (race_stat("line_requests", line) != requests + 1)
        tb_error($sformatf("read of %h after the GO-Err did not miss", line));
    end

    // SnpInv right behind a grant whose data is held
    "proto_snoop_behind_grant": begin
      count = 0;
      for (int is_write = 0; is_write < 2; is_write++)
      for (int delay = 0; delay < 3; delay++) begin
        line = pool_line(6, count);
        count++;
        race_set("hold_go", line);
        race_set("hold_data", line);
        race_grant(line, H2D_GO, is_write ? GO_M : GO_E);
        axi.issue(line_burst(is_write, line, 0));
        race_wait_stat("line_requests", line, 1, 2000, "request");
        repeat (20) @(posedge clk);
        cq = race_line_cqid[line];
        snoop_mark = race_snoops.size();
        race_set("release_go", line);
        repeat (delay) @(posedge clk);
        race_set("snoop_first", SNP_INV);
        race_set("inject_snoop", line);
        race_wait_stat("line_responses", line, 1, 200, "snoop response");
        measured = race_snoop_cycle(line, snoop_mark) - race_grant_cycle[cq];
        tb_info($sformatf("%s miss on %h: SnpInv %0d cycles after the grant, answered %0d",
                          is_write ? "write" : "read", line, measured,
                          race_stat("line_last_response", line)));
        if (race_stat("line_last_response", line) == RSP_I_HIT_I)
          tb_error($sformatf("SnpInv %0d cycles behind the grant of %h answered RspIHitI",
                             measured, line));
        race_set("release_data", line);
        race_wait_idle(2000, "the miss");
        race_wait_free(line, 2000, "the snoop");
      end
    end

    // The host grants a peer only after the device's response and data
    "proto_grant_after_snoop_data": begin
      race_set("peers", 1);
      for (int kind = 0; kind < 2; kind++) begin
        automatic longint response_cycle = -1;
        automatic longint data_cycle = -1;
        automatic longint done_cycle;
        automatic int uqid;
        automatic int waited = 0;

        line = pool_line(7, kind);
        axi.issue(line_burst(1'b1, line, 0));
        race_wait_idle(2000, "the write");
        snoop_mark = race_snoops.size();
        response_mark = race_responses.size();
        race_set(kind == 0 ? "peer_read" : "peer_write", line);
        while (race_stat("line_busy", line) != 0 && waited < 2000) begin
          @(posedge clk);
          waited++;
        end
        done_cycle = cycle;
        repeat (2) @(posedge clk);
        if (race_snoops.size() == snoop_mark) begin
          tb_error($sformatf("the peer's %s sent no snoop to modified line %h",
                             kind == 0 ? "read" : "write", line));
          continue;
        end
        uqid = race_snoops[snoop_mark].uqid;
        for (int i = response_mark; i < race_responses.size(); i++)
        if (race_responses[i].uqid == uqid) response_cycle = race_responses[i].cycle;
        if (race_snoop_data_cycle[uqid] > race_snoops[snoop_mark].cycle)
          data_cycle = race_snoop_data_cycle[uqid];
        tb_info($sformatf("line %h: snoop %0d answered %0d in cycle %0d, data in %0d, peer done in %0d",
                          line, race_snoops[snoop_mark].opcode,
                          race_stat("line_last_response", line), response_cycle, data_cycle,
                          done_cycle));
        if (response_cycle < 0 || data_cycle < 0)
          tb_error($sformatf("snoop of modified line %h got no response or no data", line));
        else if (done_cycle < response_cycle || done_cycle < data_cycle)
          tb_error($sformatf("host completed the peer's transaction on %h in cycle %0d, before the device's response and data",
                             line, done_cycle));

        // Read the line, which hits after SnpData and misses after SnpInv
        requests = race_stat("line_requests", line);
        measured = race_stat("line_view", line);
        axi.issue(line_burst(1'b0, line, 0));
        race_wait_idle(2000, "the read after the peer");
        if ((race_stat("line_requests", line) != requests) != (measured == RaceViewI))
          tb_error($sformatf("read of %h after the peer's %s sent %0d requests", line,
                             kind == 0 ? "read" : "write",
                             race_stat("line_requests", line) - requests));
      end
    end

    // SnpData and SnpCur from two host transactions on a modified line
    "proto_two_snoops_two_transactions": begin
      line = pool_line(7, 4);
      axi.issue(line_burst(1'b1, line, 0));
      race_wait_idle(2000, "the write");
      snoop_mark = race_snoops.size();
      response_mark = race_responses.size();
      race_set("snoop_first", SNP_DATA);
      race_set("snoop_second", SNP_CUR);
      race_set("snoop_conflict", 1);
      race_set("inject_snoop", line);
      race_wait_stat("line_responses", line, 2, 200, "two snoop responses");
      race_wait_free(line, 2000, "the two snoops");
      race_check_answers(line, snoop_mark, response_mark, good);
      race_wait_credits(200);
    end

    // Second read whose lookup meets the fill that frees the entry
    "bank_lookup_behind_freeing_fill": begin
      for (int shift = -4; shift <= 16; shift++) begin
        line = pool_line(8, shift + 4);
        race_set("hold_data", line);
        race_grant(line, H2D_GO, GO_E);
        axi.issue(line_burst(1'b0, line, 0));
        race_wait_stat("line_go_sent", line, 1, 2000, "GO-E for the read");
        repeat (16) @(posedge clk);
        cq = race_line_cqid[line];
        second = line_burst(1'b0, line, 0);
        if (shift < 0) begin
          axi.issue(second);
          repeat (-shift) @(posedge clk);
          race_set("release_data", line);
        end else begin
          race_set("release_data", line);
          repeat (shift) @(posedge clk);
          axi.issue(second);
        end
        race_wait_idle(2000, "the two reads");
        measured = second.accept_cycle - race_fill_cycle[cq];
        if (measured < seen_min) seen_min = measured;
        if (measured > seen_max) seen_max = measured;
        if (race_stat("line_requests", line) != 1)
          tb_error($sformatf("second read of %h, accepted %0d cycles from the data, sent a request",
                             line, measured));
      end
      tb_info($sformatf("second reads accepted %0d to %0d cycles from the data", seen_min,
                        seen_max));
    end

    // Two reads wait on an eviction, a third arrives while they replay
    "bank_eviction_waiters_replay": begin
      for (int shift = 0; shift <= 20; shift += 2) begin
        race_evict(shift / 2, 1'b1, victim);
        requests = race_stat("line_requests", victim);
        // One ID, because only reads of one ID must return in arrival order
        first = new(1'b0, 6'd1, addr_t'(victim) << LINE_OFFSET_W, 0, 6, AXI_BURST_INCR);
        second = new(1'b0, 6'd1, addr_t'(victim) << LINE_OFFSET_W, 0, 6, AXI_BURST_INCR);
        third = new(1'b0, 6'd1, addr_t'(victim) << LINE_OFFSET_W, 0, 6, AXI_BURST_INCR);
        axi.issue(first);
        axi.issue(second);
        repeat (40) @(posedge clk);
        measured = race_stat("line_writebacks", victim);
        race_release_set(shift / 2);
        race_wait_stat("line_writebacks", victim, measured + 1, 2000, "write-back");
        repeat (shift) @(posedge clk);
        axi.issue(third);
        race_wait_idle(4000, "the three reads");
        tb_info($sformatf("victim %h: third read %0d cycles after the write-back, reads done in %0d, %0d, %0d",
                          victim, shift, first.done_cycle, second.done_cycle, third.done_cycle));
        if (race_stat("line_requests", victim) != requests + 1 ||
            race_stat("line_last_request", victim) != D2H_RD_SHARED)
          tb_error($sformatf("reads of victim %h sent %0d requests, expected one RdShared", victim,
                             race_stat("line_requests", victim) - requests));
        if (!(first.done_cycle < second.done_cycle && second.done_cycle < third.done_cycle))
          tb_error($sformatf("reads of %h completed in cycles %0d, %0d and %0d, not in arrival order",
                             victim, first.done_cycle, second.done_cycle, third.done_cycle));
      end
    end

    // Snoop after a read's data and before its grant
    "race_snoop_early_data": begin
      string request;
      int grants[$];
      int snoop_codes[3];
      int gaps[3];
      int grant_state;
      int final_state;
      int expected_response;
      int responses;
      longint data_cycle;
      longint snoop_cycle;
      longint grant_cycle;
      longint expected_requests;
      longint grants_before;
      bit writes;

      if (!$value$plusargs("request=%s", request)) request = "shared";
      if (request == "shared") grants = '{GO_E, GO_S};
      else if (request == "own") grants = '{GO_M, GO_E};
      else grants = '{GO_E};
      snoop_codes = '{SNP_DATA, SNP_INV, SNP_CUR};
      gaps = '{0, 1, 4};
      count = 0;
      foreach (grants[g])
      for (int waiting = 0; waiting < 2; waiting++)
      foreach (snoop_codes[s])
      foreach (gaps[d]) begin
        line = pool_line(count / 32, count % 32);
        count++;
        grant_state = grants[g];
        writes = request != "shared" || waiting != 0;
        tb_info($sformatf("line %h: %s granted %0d, %0d accesses waiting, snoop %0d %0d cycles after the data",
                          line, request, grant_state, 2 * waiting, snoop_codes[s], gaps[d]));

        // Upgrade whose S copy SnpInv removes, so its grant needs data
        if (request == "upgrade") begin
          race_grant(line, H2D_GO, GO_S);
          axi.issue(line_burst(1'b0, line, 0));
          race_wait_idle(2000, "the read that makes the line shared");
          race_set("hold_start", line);
          first = new(1'b1, axi_id_t'(1), addr_t'(line) << LINE_OFFSET_W, 0, 6, AXI_BURST_INCR);
          fill_write(first, 0);
          axi.issue(first);
          race_wait_stat("line_requests", line, 2, 2000, "upgrade request");
          if (race_stat("line_last_request", line) != D2H_RD_OWN_NO_DATA)
            tb_error($sformatf("write to S line %h sent request %0d, not RdOwnNoData", line,
                               race_stat("line_last_request", line)));
          responses = int'(race_stat("line_responses", line));
          race_set("snoop_first", SNP_INV);
          race_set("inject_snoop", line);
          race_wait_stat("line_responses", line, responses + 1, 200, "SnpInv response");
          if (race_stat("line_last_response", line) != RSP_I_HIT_SE)
            tb_error($sformatf("SnpInv to %h with its upgrade not granted answered %0d, not RspIHitSE",
                               line, race_stat("line_last_response", line)));
        end

        // Hold the grant and the data of the request
        race_set("hold_go", line);
        race_set("hold_data", line);
        race_grant(line, H2D_GO, grant_state);
        if (request == "upgrade") begin
          race_set("release_start", line);
        end else begin
          first = new(request == "own", axi_id_t'(1), addr_t'(line) << LINE_OFFSET_W, 0, 6,
                      AXI_BURST_INCR);
          if (request == "own") fill_write(first, 100);
          axi.issue(first);
          race_wait_stat("line_requests", line, 1, 2000, "request");
          if (race_stat("line_last_request", line) != (request == "own" ? D2H_RD_OWN : D2H_RD_SHARED))
            tb_error($sformatf("%s miss on %h sent request %0d", request == "own" ? "write" : "read",
                               line, race_stat("line_last_request", line)));
        end
        expected_requests = race_stat("line_requests", line);

        // Add a read and a partial write that wait on the request
        if (waiting != 0) begin
          second = new(1'b0, axi_id_t'(2), addr_t'(line) << LINE_OFFSET_W, 0, 6, AXI_BURST_INCR);
          third = new(1'b1, axi_id_t'(3), addr_t'(line) << LINE_OFFSET_W, 0, 6, AXI_BURST_INCR);
          fill_write(third, 0);
          axi.issue(second);
          axi.issue(third);
        end
        repeat (30) @(posedge clk);
        cq = race_line_cqid[line];
        snoop_mark = race_snoops.size();
        response_mark = race_responses.size();
        responses = int'(race_stat("line_responses", line));
        grants_before = race_stat("line_go_sent", line);

        // Data first, then the snoop; the model sends the grant once the snoop is answered
        race_set("release_data", line);
        repeat (gaps[d]) @(posedge clk);
        race_set("snoop_before_go", 1);
        race_set("snoop_first", snoop_codes[s]);
        race_set("inject_snoop", line);
        race_set("release_go", line);
        race_wait_stat("line_responses", line, responses + 1, 200, "snoop response");
        if (race_stat("line_last_response", line) != RSP_I_HIT_I)
          tb_error($sformatf("snoop %0d to %h between the data and the grant answered %0d, not RspIHitI",
                             snoop_codes[s], line, race_stat("line_last_response", line)));
        race_wait_stat("line_go_sent", line, grants_before + 1, 200, "grant");
        repeat (2) @(posedge clk);
        data_cycle = race_fill_cycle[cq];
        snoop_cycle = race_snoop_cycle(line, snoop_mark);
        grant_cycle = race_grant_cycle[cq];
        race_wait_idle(4000, "the accesses on the request");
        race_wait_free(line, 2000, "the request");
        race_check_answers(line, snoop_mark, response_mark, good);
        if (!(data_cycle <= snoop_cycle && snoop_cycle < grant_cycle))
          tb_error($sformatf("line %h: data in cycle %0d, snoop in %0d, grant in %0d, so the snoop missed the window",
                             line, data_cycle, snoop_cycle, grant_cycle));

        // The grant installs its state and the writes make it M; a write on S upgrades
        final_state = writes ? GO_M : grant_state;
        if (writes && grant_state == GO_S) expected_requests++;
        if (race_stat("line_requests", line) != expected_requests)
          tb_error($sformatf("line %h granted %0d: %0d requests, %0d expected", line, grant_state,
                             race_stat("line_requests", line), expected_requests));

        // Check the final state: a read hits, SnpCur sees it, a write upgrades only from S
        axi.issue(line_burst(1'b0, line, 0));
        race_wait_idle(2000, "the read after the grant");
        if (race_stat("line_requests", line) != expected_requests)
          tb_error($sformatf("read of %h after its grant missed", line));
        responses = int'(race_stat("line_responses", line));
        race_set("snoop_first", SNP_CUR);
        race_set("inject_snoop", line);
        race_wait_stat("line_responses", line, responses + 1, 200, "SnpCur response");
        expected_response = final_state == GO_M ? RSP_V_FWD_V : RSP_V_HIT_V;
        if (race_stat("line_last_response", line) != expected_response)
          tb_error($sformatf("SnpCur to %h in state %0d answered %0d, not %0d", line, final_state,
                             race_stat("line_last_response", line), expected_response));
        race_wait_free(line, 2000, "the SnpCur");
        axi.issue(line_burst(1'b1, line, 0));
        race_wait_idle(2000, "the write after the grant");
        if (final_state == GO_S) expected_requests++;
        if (race_stat("line_requests", line) != expected_requests)
          tb_error($sformatf("write to %h in state %0d sent %0d requests", line, final_state,
                             race_stat("line_requests", line) - expected_requests +
                             (final_state == GO_S)));
        tb_info($sformatf("line %h: data %0d, snoop %0d, grant %0d, state %0d", line, data_cycle,
                          snoop_cycle, grant_cycle, final_state));
      end
    end

    // Snoop data held by the D2H data channel while 32 snoops wait in bank 0
    "race_snoop_data_held": begin
      longint held_lines[$];
      longint other_lines[$];
      longint both_lines[$];
      longint done_mark;
      int data_before;
      int data_seen;
      int next_line;

      for (int t = 0; t < WAYS; t++)
      for (int o = 0; o < 32; o += 2) held_lines.push_back(pool_line(t, o));
      for (int t = 0; t < WAYS; t++)
      for (int o = 1; o < 32; o += 2) other_lines.push_back(pool_line(t, o));
      tb_info($sformatf("make %0d lines of bank 0 and %0d of bank 1 modified", held_lines.size(),
                        other_lines.size()));
      foreach (held_lines[i]) axi.issue(line_burst(1'b1, held_lines[i], 0));
      foreach (other_lines[i]) axi.issue(line_burst(1'b1, other_lines[i], 0));
      race_wait_idle(20000, "the writes");
      repeat (50) @(posedge clk);

      // Stop the D2H data credits and snoop every line
      host.clear_snoop_latency();
      host.credit_release[2] = 0;
      host.hold_credit[2] = 1'b1;
      data_before = int'(host.d2h_seen[2]);
      snoop_mark = race_snoops.size();
      response_mark = race_responses.size();
      for (int i = 0; i < 48; i++) begin
        race_set("snoop_first", i % 3);
        race_set("inject_snoop", held_lines[i]);
      end
      repeat (400) @(posedge clk);
      data_seen = int'(host.d2h_seen[2]) - data_before;
      tb_info($sformatf("%0d snoops sent, %0d answered, %0d data messages, %0d snoop credits at the host",
                        race_snoops.size() - snoop_mark, race_responses.size() - response_mark,
                        data_seen, host.h2d_credits[0]));
      if (data_seen != host.d2h_slots[2])
        tb_error($sformatf("%0d data messages left with %0d D2H data credits", data_seen,
                           host.d2h_slots[2]));
      if (race_snoops.size() - snoop_mark != 48)
        tb_error($sformatf("%0d of 48 snoops sent", race_snoops.size() - snoop_mark));
      if (host.h2d_credits[0] != 0)
        tb_error($sformatf("%0d snoop credits back while 32 snoops wait for their data",
                           host.h2d_credits[0]));
      if (host.snoop_latency_max > 40)
        tb_error($sformatf("a snoop response took %0d cycles with the data channel held",
                           host.snoop_latency_max));

      // Release credits one at a time with gaps, then at random, then all
      for (int i = 0; i < 16; i++) begin
        host.credit_release[2] = 1;
        repeat (1 + i % 4) @(posedge clk);
      end
      for (int i = 0; i < 200; i++) begin
        host.credit_release[2] = $urandom_range(1);
        @(posedge clk);
      end
      race_wait_credits(2000);

      // SnpCur to the other lines, 40 ahead of their completion, while data credits come
      // back in two cycles of five
      next_line = 48;
      done_mark = race_snoops_done;
      for (int i = 0; i < 600; i++) begin
        while (next_line < held_lines.size() &&
               longint'(next_line - 48) - (race_snoops_done - done_mark) < 40) begin
          race_set("snoop_first", SNP_CUR);
          race_set("inject_snoop", held_lines[next_line]);
          next_line++;
        end
        host.credit_release[2] = $urandom_range(4) < 2;
        @(posedge clk);
      end
      race_wait_credits(2000);

      // The same with the modified lines of both banks in turn, so the banks' queues compete
      for (int i = 0; i < other_lines.size(); i++) begin
        both_lines.push_back(other_lines[i]);
        if (48 + i < held_lines.size()) both_lines.push_back(held_lines[48 + i]);
      end
      next_line = 0;
      done_mark = race_snoops_done;
      for (int i = 0; i < 1000; i++) begin
        while (next_line < both_lines.size() &&
               longint'(next_line) - (race_snoops_done - done_mark) < 40) begin
          race_set("snoop_first", SNP_CUR);
          race_set("inject_snoop", both_lines[next_line]);
          next_line++;
        end
        host.credit_release[2] = $urandom_range(4) < 2;
        @(posedge clk);
      end
      host.hold_credit[2] = 1'b0;
      race_wait_credits(2000);
      foreach (held_lines[i]) race_wait_free(held_lines[i], 2000, "the held snoop data");
      foreach (other_lines[i]) race_wait_free(other_lines[i], 2000, "the held snoop data");
      tb_info($sformatf("slowest response %0d cycles", host.snoop_latency_max));
      if (host.snoop_latency_max > 40)
        tb_error($sformatf("a snoop response took %0d cycles with the data channel held",
                           host.snoop_latency_max));
    end

    // Misses that evict modified victims in one bank, in consecutive cycles
    "race_dirty_misses_back_to_back": begin
      int misses;
      int sets[$];
      longint evictions;
      longint reads[$];

      // Clean victims of the read-back send CleanEvictNoData, so the model sees them leave
      apb.write(REG_CTRL, CLEAN_NODATA << 1);
      count = 0;
      for (int gap = 0; gap < 4; gap++)
      for (int group = 2; group <= 8; group *= 2) begin
        misses = group;
        sets.delete();
        for (int n = 0; n < misses; n++) begin
          sets.push_back(2 * (count % (SETS / 2)));
          for (int t = 0; t <= WAYS; t++) chx_model_add_line(pool_line(t, sets[n]));
          count++;
        end
        tb_info($sformatf("%0d read misses %0d cycles apart on modified sets of bank 0 from set %0d",
                          misses, gap, sets[0]));
        foreach (sets[n])
        for (int t = 0; t < WAYS; t++) axi.issue(line_burst(1'b1, pool_line(t, sets[n]), 0));
        race_wait_idle(20000, "the writes that fill the sets");
        repeat (20) @(posedge clk);

        // Issue the misses together, so the port accepts them back to back
        evictions = race_stat("host_evictions", 0);
        reads.delete();
        foreach (sets[n]) begin
          first = new(1'b0, axi_id_t'(n), addr_t'(pool_line(WAYS, sets[n])) << LINE_OFFSET_W, 0,
                      6, AXI_BURST_INCR);
          axi.issue(first);
          reads.push_back(pool_line(WAYS, sets[n]));
          repeat (gap) @(posedge clk);
        end
        race_wait_idle(4000, "the misses");
        foreach (reads[n]) race_wait_free(reads[n], 2000, "the miss");
        if (race_stat("host_evictions", 0) != evictions + misses)
          tb_error($sformatf("%0d misses on full modified sets sent %0d evictions", misses,
                             race_stat("host_evictions", 0) - evictions));
        foreach (reads[n])
        if (race_stat("line_requests", reads[n]) == 0 ||
            race_stat("line_last_request", reads[n]) != D2H_RD_SHARED)
          tb_error($sformatf("read miss on %h sent no RdShared", reads[n]));

        // Read every line of the sets back, so each write-back is checked by a refill
        foreach (sets[n])
        for (int t = 0; t < WAYS; t++) axi.issue(line_burst(1'b0, pool_line(t, sets[n]), 0));
        race_wait_idle(20000, "the reads of the victims");
      end
    end

    // Reads offered in the first cycles after a reset
    "race_reset_first_reads": begin
      longint accepted;
      longint requests_before[$];
      axi_burst bursts[$];
      int delay;
      int reads;

      race_watch = 1'b0;
      for (int round = 0; round < 12; round++) begin
        delay = round % 4;
        reads = 2 + round % 3 * 3;
        bursts.delete();
        requests_before.delete();

        // Some modified lines, so the reset drops traffic and cached data
        for (int n = 0; n < 4; n++) axi.issue(line_burst(1'b1, pool_line(round % 9, 16 + n), 0));
        repeat (10) @(posedge clk);
        tb_info($sformatf("reset round %0d: %0d reads offered from cycle %0d after reset", round,
                          reads, delay));
        axi.hold_ar_in_reset = delay == 0;
        #0.7;
        rst_n = 1'b0;
        repeat (3 + round) @(posedge clk);
        @(negedge clk);
        for (int n = 0; n < reads; n++) begin
          first = new(1'b0, axi_id_t'(n), addr_t'(pool_line(round % 9, n)) << LINE_OFFSET_W, 0, 6,
                      AXI_BURST_INCR);
          bursts.push_back(first);
          requests_before.push_back(race_stat("line_requests", pool_line(round % 9, n)));
          if (delay == 0) axi.issue(first);
        end
        rst_n = 1'b1;
        axi.hold_ar_in_reset = 1'b0;
        repeat (delay) @(posedge clk);
        if (delay != 0) foreach (bursts[n]) axi.issue(bursts[n]);
        @(posedge clk);
        #0.1;
        if (delay == 0 && !axi_ar_valid)
          tb_error("the first read was not offered in the cycle after reset");
        if (axi.reset_accepts != 0) tb_error("an AXI ready was high in reset");
        wait_link();
        race_wait_idle(4000, "the reads after reset");

        // No read is accepted before the credits are advertised, and each misses once
        foreach (bursts[n]) begin
          accepted = bursts[n].accept_cycle;
          if (accepted < host.link_up_cycle)
            tb_error($sformatf("read %0d accepted in cycle %0d, before link-up in cycle %0d", n,
                               accepted, host.link_up_cycle));
          if (race_stat("line_requests", pool_line(round % 9, n)) != requests_before[n] + 1)
            tb_error($sformatf("read of %h after reset sent %0d requests",
                               pool_line(round % 9, n),
                               race_stat("line_requests", pool_line(round % 9, n)) -
                               requests_before[n]));
        end
        tb_info($sformatf("link up in cycle %0d, reads accepted from cycle %0d",
                          host.link_up_cycle, bursts[0].accept_cycle));
      end
    end

    // Host answers a fixed time after a request that a replayed access sends
    "race_replay_answer": begin
      int grant_states[2];

      grant_states = '{GO_S, GO_I};
      count = 0;
      for (int latency = 0; latency < 6; latency++)
      for (int extra = 0; extra <= 2; extra += 2)
      foreach (grant_states[g]) begin
        line = pool_line(count / 32, count % 32);
        count++;
        tb_info($sformatf("line %h: read granted %0d with six accesses waiting, host latency %0d and %0d",
                          line, grant_states[g], latency, latency + extra));
        race_set("hold_go", line);
        race_grant(line, H2D_GO, grant_states[g]);
        axi.issue(line_burst(1'b0, line, 0));
        race_wait_stat("line_requests", line, 1, 2000, "read request");
        for (int n = 0; n < 6; n++) begin
          second = new(n % 2 == 0, axi_id_t'(8 + n), addr_t'(line) << LINE_OFFSET_W, 0, 6,
                       AXI_BURST_INCR);
          if (n % 2 == 0) fill_write(second, 50);
          axi.issue(second);
        end
        repeat (40) @(posedge clk);

        // The replayed write sends a second request, answered at the set latency
        race_set("latency_min", latency);
        race_set("latency_max", latency);
        race_set("data_latency_min", latency + extra);
        race_set("data_latency_max", latency + extra);
        race_set("release_go", line);
        race_wait_idle(4000, "the waiting accesses");
        race_wait_free(line, 2000, "the second request");
        race_set("latency_min", 0);
        race_set("latency_max", 0);
        race_set("data_latency_min", 0);
        race_set("data_latency_max", 0);
        if (race_stat("line_requests", line) != 2)
          tb_error($sformatf("read of %h granted %0d with writes waiting sent %0d requests, expected 2",
                             line, grant_states[g], race_stat("line_requests", line)));
        if (grant_states[g] == GO_S && race_stat("line_last_request", line) != D2H_RD_OWN_NO_DATA)
          tb_error($sformatf("write waiting on %h granted S sent request %0d, not RdOwnNoData", line,
                             race_stat("line_last_request", line)));
      end
    end

    // Misses in bank 0 while the host holds every eviction, so the victim buffer fills
    "race_victim_buffer_full": begin
      int sets[$];
      int misses;
      longint evictions;
      longint held_evictions;

      apb.write(REG_CTRL, CLEAN_NODATA << 1);
      count = 0;
      for (int round = 0; round < 3; round++) begin
        misses = 12 + 6 * round;
        sets.delete();
        for (int n = 0; n < 2 * misses; n++) begin
          sets.push_back(2 * (count % (SETS / 2)));
          for (int t = 0; t <= WAYS; t++) chx_model_add_line(pool_line(t, sets[n]));
          count++;
        end
        tb_info($sformatf("round %0d: %0d misses on modified sets of bank 0 with the evictions held, %0d more at the release",
                          round, misses, misses));
        foreach (sets[n])
        for (int t = 0; t < WAYS; t++) axi.issue(line_burst(1'b1, pool_line(t, sets[n]), 0));
        race_wait_idle(40000, "the writes that fill the sets");
        repeat (20) @(posedge clk);
        foreach (sets[n])
        for (int t = 0; t < WAYS; t++) race_set("hold_start", pool_line(t, sets[n]));

        // The first misses take every victim buffer entry of the bank, the rest wait
        evictions = race_stat("host_evictions", 0);
        for (int n = 0; n < misses; n++) begin
          first = new(1'b0, axi_id_t'(n), addr_t'(pool_line(WAYS, sets[n])) << LINE_OFFSET_W, 0, 6,
                      AXI_BURST_INCR);
          axi.issue(first);
        end
        repeat (300) @(posedge clk);
        held_evictions = race_stat("host_evictions", 0) - evictions;
        tb_info($sformatf("%0d evictions requested while the host holds them", held_evictions));
        if (held_evictions == 0 || held_evictions > misses)
          tb_error($sformatf("%0d misses on full modified sets sent %0d evictions", misses,
                             held_evictions));

        // Release the evictions while more misses arrive
        foreach (sets[n])
        for (int t = 0; t < WAYS; t++) race_set("release_start", pool_line(t, sets[n]));
        for (int n = misses; n < 2 * misses; n++) begin
          first = new(1'b0, axi_id_t'(n), addr_t'(pool_line(WAYS, sets[n])) << LINE_OFFSET_W, 0, 6,
                      AXI_BURST_INCR);
          axi.issue(first);
        end
        race_wait_idle(8000, "the misses");
        foreach (sets[n]) race_wait_free(pool_line(WAYS, sets[n]), 2000, "the miss");
        if (race_stat("host_evictions", 0) != evictions + 2 * misses)
          tb_error($sformatf("%0d misses on full modified sets sent %0d evictions", 2 * misses,
                             race_stat("host_evictions", 0) - evictions));
        foreach (sets[n])
        if (race_stat("line_last_request", pool_line(WAYS, sets[n])) != D2H_RD_SHARED)
          tb_error($sformatf("read miss on %h sent no RdShared", pool_line(WAYS, sets[n])));

        // Read the victims back, which checks their write-back data
        foreach (sets[n])
        for (int t = 0; t < WAYS; t++) axi.issue(line_burst(1'b0, pool_line(t, sets[n]), 0));
        race_wait_idle(40000, "the reads of the victims");
      end
    end

    // Grant and data of a request with waiting accesses, 0 to 10 cycles apart in either order
    "race_answer_sweep": begin
      int states[2];
      longint slverr_before;
      longint slverr_seen;

      states = '{GO_ERR, GO_E};
      count = 0;
      foreach (states[g])
      for (int data_first = 0; data_first < 2; data_first++)
      for (int delay = 0; delay <= 10; delay++) begin
        line = pool_line(count / 32, count % 32);
        count++;
        tb_info($sformatf("line %h: %s %0d cycles before the %s, six accesses waiting", line,
                          data_first ? "data" : "grant", delay, data_first ? "grant" : "data"));
        slverr_before = chx_model_stat("axi_slverr_reads", 0) +
            chx_model_stat("axi_slverr_writes", 0);
        race_set("hold_go", line);
        race_set("hold_data", line);
        race_grant(line, H2D_GO, states[g]);
        axi.issue(line_burst(1'b0, line, 0));
        race_wait_stat("line_requests", line, 1, 2000, "read request");
        for (int n = 0; n < 6; n++) begin
          second = new(n % 2 == 1, axi_id_t'(8 + n), addr_t'(line) << LINE_OFFSET_W, 0, 6,
                       AXI_BURST_INCR);
          if (n % 2 == 1) fill_write(second, 50);
          axi.issue(second);
        end
        repeat (40) @(posedge clk);
        if (data_first) begin
          race_set("release_data", line);
          repeat (delay) @(posedge clk);
          race_set("release_go", line);
        end else if (delay == 0) begin
          race_set("release_data", line);
          race_set("release_go", line);
        end else begin
          race_set("data_delay", delay);
          race_set("data_after_go", line);
          race_set("release_go", line);
        end
        race_wait_idle(4000, "the accesses on the request");
        race_wait_free(line, 2000, "the request");
        slverr_seen = chx_model_stat("axi_slverr_reads", 0) +
            chx_model_stat("axi_slverr_writes", 0) - slverr_before;
        cq = race_line_cqid[line];
        tb_info($sformatf("line %h: grant in cycle %0d, data in %0d, %0d SLVERR", line,
                          race_grant_cycle[cq], race_fill_cycle[cq], slverr_seen));

        // GO-Err fails the read and every access waiting on it; GO-E serves them all
        if (slverr_seen != (states[g] == GO_ERR ? 7 : 0))
          tb_error($sformatf("line %h granted %0d: %0d of 7 accesses answered SLVERR", line,
                             states[g], slverr_seen));
        if (race_stat("line_requests", line) != 1)
          tb_error($sformatf("line %h granted %0d: %0d requests while the accesses waited", line,
                             states[g], race_stat("line_requests", line)));
      end
    end

    default: ;
  endcase

  race_wait_idle(4000, "the scenario");
  race_check_all_answers();
  race_wait_credits(200);
  check_violation_log();
  finish_test();
end

`endif
