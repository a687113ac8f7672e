// Snoop order and violation report tests

// This file is read twice, like the system tests: first for the case items,
// then at module level for the tasks.
`ifndef CHX_TB_TESTS_ORDER_CASES
`define CHX_TB_TESTS_ORDER_CASES

    "order_snoop_backlog": test_order_snoop_backlog();
    "order_snoop_one_credit": test_order_snoop_one_credit();
    "order_vlog_every_violation": test_order_vlog_every_violation();
    "order_vlog_grant_snooped": test_order_vlog_grant_snooped();

`else

localparam longint OrderBase = 40'h00_0600_0000;
localparam int OrderSnoopBound = 40;
localparam int OrderReportsMax = 10;

// Ways the host returns D2H response credits
typedef enum int {
  ORDER_CREDIT_AT_ONCE,
  ORDER_CREDIT_PER_RESPONSE,
  ORDER_CREDIT_DELAYED,
  ORDER_CREDIT_NONE
} order_credit_e;

// Port monitor state. A snoop is accepted in the cycle its valid is high, because the host
// sends only with a credit. Credits are counted as the device sees them, so a credit on
// d2h_rsp_credit_i in cycle t can be spent from cycle t+1.
bit order_watch;
bit order_latency_check;
order_credit_e order_credit_mode;
longint order_credits;
longint order_responses;

// Snoops accepted and not yet answered, oldest first
int order_open_uqid[$];
longint order_open_accept[$];
longint order_open_line[$];
bit order_open_credit[$];
bit order_open_passed[$];

longint order_answer_cycle[256];
int order_answer_opcode[256];

initial foreach (order_answer_cycle[u]) order_answer_cycle[u] = -1;

// Latency of snoops that had credit throughout their wait
longint order_checked;
longint order_late;
longint order_latency_max;
longint order_latency_any_max;
longint order_overtakes;

// Younger snoops answered while one chosen snoop waits
int order_watch_uqid = -1;
longint order_younger_answered;

// Delayed credit returns, as cycles
longint order_credit_due[$];

// H2D messages and grants seen, for the scenario checks
longint order_h2d_first[3];
longint order_h2d_last[3];
longint order_h2d_count[3];
longint order_grant_cycle[$];
int order_grant_cqid[$];
int order_evict_cqid[longint];

task automatic order_clear();
  order_credits = 0;
  order_open_uqid.delete();
  order_open_accept.delete();
  order_open_line.delete();
  order_open_credit.delete();
  order_open_passed.delete();
  order_credit_due.delete();
endtask

function automatic int order_find_open(input int uqid);
  foreach (order_open_uqid[i]) if (order_open_uqid[i] == uqid) return i;
  return -1;
endfunction

// Check one response against the open snoops
task automatic order_take_response(input int uqid, input int opcode);
  int index = order_find_open(uqid);
  longint latency;

  order_responses++;
  order_answer_cycle[uqid] = cycle;
  order_answer_opcode[uqid] = opcode;
  if (index < 0) begin
    tb_error($sformatf("response %0d for uqid %0d, which names no open snoop", opcode, uqid));
    return;
  end

  // Every older snoop still open has been passed
  for (int i = 0; i < index; i++)
    if (!order_open_passed[i]) begin
      order_open_passed[i] = 1'b1;
      order_overtakes++;
      if (order_overtakes <= OrderReportsMax)
        tb_error($sformatf(
                 "snoop uqid %0d to line %h answered before uqid %0d to line %h, accepted %0d cycles earlier",
                 uqid, order_open_line[index], order_open_uqid[i], order_open_line[i],
                 order_open_accept[index] - order_open_accept[i]));
    end

  if (order_watch_uqid >= 0 && order_find_open(order_watch_uqid) >= 0 &&
      index > order_find_open(order_watch_uqid))
    order_younger_answered++;

  latency = cycle - order_open_accept[index];
  if (latency > order_latency_any_max) order_latency_any_max = latency;
  if (order_open_credit[index]) begin
    order_checked++;
    if (latency > order_latency_max) order_latency_max = latency;
    if (order_latency_check && latency > OrderSnoopBound) begin
      order_late++;
      if (order_late <= OrderReportsMax)
        tb_error($sformatf(
                 "snoop uqid %0d to line %h answered %0d cycles after acceptance with credit in hand throughout, bound %0d",
                 uqid, order_open_line[index], latency, OrderSnoopBound));
    end
  end
  order_open_uqid.delete(index);
  order_open_accept.delete(index);
  order_open_line.delete(index);
  order_open_credit.delete(index);
  order_open_passed.delete(index);

  case (order_credit_mode)
    ORDER_CREDIT_PER_RESPONSE: host.credit_release[1]++;
    ORDER_CREDIT_DELAYED: order_credit_due.push_back(cycle + longint'($urandom_range(4, 2)));
    default: ;
  endcase
endtask

always @(posedge clk) begin
  if (!rst_n || link_ready !== 1'b1) order_clear();
  else if (order_watch) begin
    // New snoops
    if (h2d_req_valid === 1'b1) begin
      automatic int uqid = int'(h2d_req.uqid);
      order_open_uqid.push_back(uqid);
      order_open_accept.push_back(cycle);
      order_open_line.push_back(longint'(h2d_req.line));
      order_open_credit.push_back(1'b1);
      order_open_passed.push_back(1'b0);
      order_answer_cycle[uqid] = -1;
    end

    // A snoop has its credit in hand while the device holds more credits than there are
    // older snoops still waiting to be answered
    foreach (order_open_uqid[i]) if (order_credits <= i) order_open_credit[i] = 1'b0;

    if (d2h_rsp_valid === 1'b1) order_take_response(int'(d2h_rsp.uqid), int'(d2h_rsp.opcode));
    order_credits += longint'(d2h_rsp_credit) - longint'(d2h_rsp_valid === 1'b1);

    // H2D traffic and device requests
    if (h2d_req_valid === 1'b1) order_note_h2d(0);
    if (h2d_rsp_valid === 1'b1) begin
      order_note_h2d(1);
      order_grant_cycle.push_back(cycle);
      order_grant_cqid.push_back(int'(h2d_rsp.cqid));
    end
    if (h2d_data_valid === 1'b1) order_note_h2d(2);
    if (d2h_req_valid === 1'b1 && d2h_req.opcode == D2H_DIRTY_EVICT)
      order_evict_cqid[longint'(d2h_req.line)] = int'(d2h_req.cqid);

    // Responses to the test's own snoops free their uqid; every line is absent
    while (host.local_rsp.size() != 0) begin
      automatic d2h_rsp_t response = host.local_rsp.pop_front();
      void'(host.local_rsp_cycle.pop_front());
      if (response.opcode != RSP_I_HIT_I)
        tb_error($sformatf("snoop uqid %0d to an absent line answered %0d, not RspIHitI",
                           response.uqid, response.opcode));
      host.local_uqid[response.uqid] = 1'b0;
    end
    if (host.local_data.size() != 0) begin
      tb_error("snoop data sent for a line the device does not hold");
      host.local_data.delete();
      host.local_data_cycle.delete();
    end
  end
end

task automatic order_note_h2d(input int channel);
  if (order_h2d_count[channel] == 0) order_h2d_first[channel] = cycle;
  order_h2d_last[channel] = cycle;
  order_h2d_count[channel]++;
endtask

// Return delayed credits on the falling edge, so the host driver sends them at the next
// rising edge whatever order the processes run in
always @(negedge clk) begin
  for (int i = order_credit_due.size() - 1; i >= 0; i--)
  if (order_credit_due[i] <= cycle) begin
    host.credit_release[1]++;
    order_credit_due.delete(i);
  end
end

task automatic order_set_credit_mode(input order_credit_e mode);
  order_credit_mode = mode;
  host.hold_credit[1] = mode != ORDER_CREDIT_AT_ONCE;
endtask

// Queue one snoop of the test's own; the host driver sends it with a snoop credit
task automatic order_send_snoop(input int opcode, input int uqid, input longint line);
  h2d_req_t snoop = '0;
  snoop.opcode = 2'(opcode);
  snoop.uqid = uqid_t'(uqid);
  snoop.htx = htx_t'(line);
  snoop.line = line_addr_t'(line);
  host.local_uqid[uqid] = 1'b1;
  host.inject_req.push_back(snoop);
endtask

// Next free uqid from a rotating pointer, below the reserved top of the range
function automatic int order_free_uqid(inout int next, input int limit);
  for (int n = 0; n < limit; n++) begin
    int uqid = next;
    next = (next + 1) % limit;
    if (!host.local_uqid[uqid]) return uqid;
  end
  return -1;
endfunction

// Keep the host's snoop queue two deep, so a snoop goes out in every cycle with a snoop credit
task automatic order_feed_snoop(input longint line, inout int next_uqid, input int limit);
  int uqid;
  if (host.inject_req.size() >= 2) return;
  uqid = order_free_uqid(next_uqid, limit);
  if (uqid >= 0) order_send_snoop(SNP_CUR, uqid, line);
endtask

task automatic order_wait_open_empty(input int cycles, input string what);
  int waited = 0;
  while ((order_open_uqid.size() != 0 || host.inject_req.size() != 0) && waited < cycles) begin
    @(posedge clk);
    waited++;
  end
  if (order_open_uqid.size() != 0)
    tb_error($sformatf("%0d snoops still unanswered %0d cycles after %s, oldest uqid %0d to line %h",
                       order_open_uqid.size(), cycles, what, order_open_uqid[0],
                       order_open_line[0]));
endtask

// SnpCur storm on both banks with the response credits held and then returned in one burst
task automatic test_order_snoop_backlog();
  longint phase_start;
  longint release_cycle;
  int next_uqid = 0;
  int waiting_at_release;
  longint credits_at_release;

  host.d2h_slots[1] = 255;
  order_set_credit_mode(ORDER_CREDIT_AT_ONCE);
  order_watch = 1'b1;
  order_latency_check = 1'b1;
  start_test();

  tb_info("SnpCur a cycle to 64 absent lines of both banks, credits returned at once");
  phase_start = cycle;
  while (cycle - phase_start < 500) begin
    order_feed_snoop(OrderBase + $urandom_range(63), next_uqid, 250);
    @(posedge clk);
  end
  tb_info($sformatf("%0d snoops answered, longest %0d cycles; response credits held for 300 cycles",
                    order_responses, order_latency_any_max));

  order_set_credit_mode(ORDER_CREDIT_NONE);
  host.credit_release[1] = 0;
  phase_start = cycle;
  while (cycle - phase_start < 300) begin
    order_feed_snoop(OrderBase + $urandom_range(63), next_uqid, 250);
    @(posedge clk);
  end
  waiting_at_release = order_open_uqid.size();
  credits_at_release = order_credits;
  $display("MEASURE order_backlog_snoops_waiting %0d", waiting_at_release);
  if (waiting_at_release < SNP_ENTRIES || credits_at_release != 0)
    tb_error($sformatf(
             "after the pause %0d snoops wait with %0d credits, the test needs %0d waiting and none",
             waiting_at_release, credits_at_release, SNP_ENTRIES));

  tb_info("return 64 credits at once, then one a response, for 1500 cycles");
  order_checked = 0;
  order_latency_max = 0;
  order_set_credit_mode(ORDER_CREDIT_PER_RESPONSE);
  host.credit_release[1] = 64;
  release_cycle = cycle;
  while (cycle - release_cycle < 1500) begin
    order_feed_snoop(OrderBase + $urandom_range(63), next_uqid, 250);
    @(posedge clk);
    if ((cycle - release_cycle) % 500 == 0)
      tb_info($sformatf("%0d snoops checked, %0d over %0d cycles, longest %0d", order_checked,
                        order_late, OrderSnoopBound, order_latency_max));
  end
  order_set_credit_mode(ORDER_CREDIT_AT_ONCE);
  order_wait_open_empty(2000, "the storm");

  $display("MEASURE order_backlog_snoops_checked %0d", order_checked);
  $display("MEASURE order_backlog_latency_max_cycles %0d", order_latency_max);
  $display("MEASURE order_backlog_over_bound %0d", order_late);
  $display("MEASURE order_backlog_overtakes %0d", order_overtakes);
  if (order_checked < 1000)
    tb_error($sformatf("only %0d snoops had credit throughout their wait, the test needs 1000",
                       order_checked));
  if (order_late != 0)
    tb_error($sformatf("%0d snoops with credit in hand answered over %0d cycles, longest %0d",
                       order_late, OrderSnoopBound, order_latency_max));
  if (order_overtakes != 0)
    tb_error($sformatf("%0d snoops answered after a younger one", order_overtakes));
  order_watch = 1'b0;
  finish_test();
endtask

// A bank-1 snoop behind 31 bank-0 snoops while the host has one response buffer slot
task automatic test_order_snoop_one_credit();
  localparam int Waiting = SNP_ENTRIES - 1;
  // Each of the 32 responses waits up to 4 cycles for the host to free its slot, one more
  // before the device may spend the credit, and 5 in the device
  localparam int Bound = SNP_ENTRIES * 10;
  localparam int LastUqid = 255;
  longint first_bank1 = OrderBase + 2 * 200 + 1;
  longint last_bank1 = OrderBase + 2 * 201 + 1;
  longint release_cycle;
  longint answered_before;
  int next_uqid = 0;
  int waited;

  host.d2h_slots[1] = 1;
  order_set_credit_mode(ORDER_CREDIT_DELAYED);
  host.credit_release[1] = 1;
  order_watch = 1'b1;
  start_test();

  tb_info("20 SnpCur with one response slot, its credit back 2 to 4 cycles after each response");
  for (int n = 0; n < 20; n++) order_send_snoop(SNP_CUR, n, OrderBase + $urandom_range(127));
  waited = 0;
  while ((order_open_uqid.size() != 0 || order_credit_due.size() != 0 || order_credits != 1 ||
          host.inject_req.size() != 0) && waited < 2000) begin
    @(posedge clk);
    waited++;
  end
  if (order_credits != 1) tb_error($sformatf("the device holds %0d response credits, not 1",
                                             order_credits));

  tb_info($sformatf("stop returning credit; SnpCur to bank-1 line %h", first_bank1));
  order_set_credit_mode(ORDER_CREDIT_NONE);
  order_send_snoop(SNP_CUR, 200, first_bank1);
  waited = 0;
  while (order_answer_cycle[200] < 0 && waited < 200) begin
    @(posedge clk);
    waited++;
  end
  if (order_answer_cycle[200] < 0) tb_error("the first bank-1 snoop was not answered");
  repeat (10) @(posedge clk);

  tb_info($sformatf("SnpCur to %0d bank-0 lines, then to bank-1 line %h", Waiting, last_bank1));
  answered_before = order_responses;
  for (int n = 0; n < Waiting; n++) order_send_snoop(SNP_CUR, 100 + n, OrderBase + 2 * n);
  order_send_snoop(SNP_CUR, LastUqid, last_bank1);
  order_watch_uqid = LastUqid;
  waited = 0;
  while (host.inject_req.size() != 0 && waited < 500) begin
    @(posedge clk);
    waited++;
  end
  repeat (100) @(posedge clk);
  if (host.inject_req.size() != 0 || order_open_uqid.size() != SNP_ENTRIES)
    tb_error($sformatf("%0d snoops open and %0d not sent, expected %0d open", order_open_uqid.size(),
                       host.inject_req.size(), SNP_ENTRIES));
  if (order_responses != answered_before)
    tb_error("a snoop was answered with no response credit");

  tb_info("return the credit, then SnpCur to a bank-0 line for every snoop credit");
  order_set_credit_mode(ORDER_CREDIT_DELAYED);
  host.credit_release[1]++;
  release_cycle = cycle;
  answered_before = order_responses;
  next_uqid = 0;
  while (cycle - release_cycle < 3000) begin
    order_feed_snoop(OrderBase + 2 * $urandom_range(127), next_uqid, 200);
    @(posedge clk);
    if ((cycle - release_cycle) % 500 == 0)
      tb_info($sformatf("%0d responses since the release, %0d of them younger than bank-1 uqid %0d, which is %s",
                        order_responses - answered_before, order_younger_answered, LastUqid,
                        order_answer_cycle[LastUqid] < 0 ? "still open" : "answered"));
  end
  order_set_credit_mode(ORDER_CREDIT_AT_ONCE);
  order_wait_open_empty(2000, "the stream");

  $display("MEASURE order_one_credit_overtakes %0d", order_overtakes);
  $display("MEASURE order_one_credit_younger_before_last %0d", order_younger_answered);
  if (order_answer_cycle[LastUqid] < 0)
    tb_error($sformatf("bank-1 snoop uqid %0d to %h never answered, %0d cycles after the credit",
                       LastUqid, last_bank1, cycle - release_cycle));
  else begin
    $display("MEASURE order_one_credit_last_answer_cycles %0d",
             order_answer_cycle[LastUqid] - release_cycle);
    if (order_answer_cycle[LastUqid] - release_cycle > Bound)
      tb_error($sformatf("bank-1 snoop uqid %0d answered %0d cycles after the credit, bound %0d",
                         LastUqid, order_answer_cycle[LastUqid] - release_cycle, Bound));
  end
  if (order_overtakes != 0)
    tb_error($sformatf("%0d snoops answered after a younger one", order_overtakes));
  order_watch = 1'b0;
  finish_test();
endtask

// Violation log, overflow count and STAT 13 against the violations sent
task automatic test_order_vlog_every_violation();
  int rounds = 12;
  bit with_snoops;
  int sent;
  int matched;
  int expected_count;
  logic [APB_DATA_W-1:0] count;
  logic [APB_DATA_W-1:0] overflow;
  logic [APB_DATA_W-1:0] stat_before;
  logic [APB_DATA_W-1:0] stat_after;
  logic [APB_DATA_W-1:0] info;
  logic [APB_DATA_W-1:0] address_lo;
  logic [APB_DATA_W-1:0] address_hi;
  int kind[$];
  int channel[$];
  int opcode[$];
  int tag[$];
  longint line[$];
  bit taken[$];

  void'($value$plusargs("rounds=%d", rounds));
  with_snoops = $test$plusargs("bad_snoops");
  order_watch = 1'b1;
  start_test();
  apb.read(REG_VLOG_COUNT, count);
  apb.read(REG_VLOG_OVERFLOW, overflow);
  apb.read(REG_STAT_BASE + 4 * STAT_VIOLATION, stat_before);
  if (count != 0 || overflow != 0)
    tb_error($sformatf("violation log holds %0d entries and %0d lost after reset", count,
                       overflow));

  // Build the messages and the entries they must log
  tb_info($sformatf("%0d cycles of an orphan GO and orphan data%s", rounds,
                    with_snoops ? " and a snoop with opcode 3" : ""));
  foreach (order_h2d_count[c]) order_h2d_count[c] = 0;
  @(posedge clk);
  for (int k = 0; k < rounds; k++) begin
    h2d_rsp_t grant = '0;
    h2d_data_t data = '0;
    grant.opcode = H2D_GO;
    grant.state = GO_E;
    grant.cqid = CQID_W'(16 + k);
    data.cqid = CQID_W'(64 + k);
    data.data = random_line();
    host.inject_rsp.push_back(grant);
    host.inject_data.push_back(data);
    kind.push_back(VIO_NO_ENTRY);
    channel.push_back(CH_H2D_RSP);
    opcode.push_back(H2D_GO);
    tag.push_back(16 + k);
    line.push_back(-1);
    kind.push_back(VIO_NO_ENTRY);
    channel.push_back(CH_H2D_DATA);
    opcode.push_back(-1);
    tag.push_back(64 + k);
    line.push_back(-1);
    if (with_snoops) begin
      order_send_snoop(3, 128 + k, OrderBase + 2 * k);
      kind.push_back(VIO_BAD_OPCODE);
      channel.push_back(CH_H2D_REQ);
      opcode.push_back(3);
      tag.push_back(128 + k);
      line.push_back(OrderBase + 2 * k);
    end
  end
  sent = kind.size();
  foreach (kind[i]) taken.push_back(1'b0);
  repeat (rounds + 4) @(posedge clk);
  order_wait_open_empty(200, "the last bad snoop");

  // The messages went out together, one of each a cycle
  for (int c = 0; c < 3; c++) begin
    if (c == 0 && !with_snoops) continue;
    if (order_h2d_count[c] != rounds || order_h2d_last[c] - order_h2d_first[c] != rounds - 1 ||
        order_h2d_first[c] != order_h2d_first[1])
      tb_error($sformatf("H2D channel %0d sent %0d messages from cycle %0d to %0d, expected %0d in a row from %0d",
                         c, order_h2d_count[c], order_h2d_first[c], order_h2d_last[c], rounds,
                         order_h2d_first[1]));
  end

  repeat (100) @(posedge clk);
  apb.read(REG_VLOG_COUNT, count);
  apb.read(REG_VLOG_OVERFLOW, overflow);
  apb.read(REG_STAT_BASE + 4 * STAT_VIOLATION, stat_after);
  expected_count = sent < VLOG_ENTRIES ? sent : VLOG_ENTRIES;
  tb_info($sformatf("%0d violations sent: %0d logged, %0d lost, STAT 13 grew by %0d", sent, count,
                    overflow, stat_after - stat_before));
  $display("MEASURE order_vlog_logged %0d", count);
  $display("MEASURE order_vlog_lost %0d", overflow);
  if (int'(count) + int'(overflow) != sent)
    tb_error($sformatf("%0d logged and %0d lost, but %0d violations were sent", count, overflow,
                       sent));
  // A report queue in front of the log may drop a report and count it as lost, so the log can
  // hold fewer than it has room for
  if (int'(count) > expected_count)
    tb_error($sformatf("the log holds %0d entries, at most %0d expected for %0d violations", count,
                       expected_count, sent));
  if (int'(stat_after - stat_before) != sent)
    tb_error($sformatf("STAT 13 grew by %0d for %0d violations", stat_after - stat_before, sent));
  apb.read(REG_IRQ_STATUS, info);
  if (info[IRQ_VIOLATION] !== 1'b1) tb_error("IRQ_STATUS violation bit clear after violations");

  // Each entry matches one violation sent
  for (int n = 0; n < int'(count); n++) begin
    int entry_kind;
    int entry_channel;
    int entry_opcode;
    int entry_tag;
    bit entry_line_valid;
    longint entry_line;
    int found = -1;
    apb.read(REG_VLOG_INFO, info);
    apb.read(REG_VLOG_ADDR_LO, address_lo);
    apb.read(REG_VLOG_ADDR_HI, address_hi);
    apb.write(REG_VLOG_POP, 1);
    entry_kind = int'(info[2:0]);
    entry_channel = int'(info[5:3]);
    entry_opcode = int'(info[9:6]);
    entry_tag = int'(info[17:10]);
    entry_line_valid = info[18];
    entry_line = longint'({address_hi, address_lo}) >> LINE_OFFSET_W;
    foreach (kind[i])
    if (found < 0 && !taken[i] && kind[i] == entry_kind && channel[i] == entry_channel &&
        (opcode[i] < 0 || opcode[i] == entry_opcode) && tag[i] == entry_tag &&
        entry_line_valid == (line[i] >= 0) && (line[i] < 0 || line[i] == entry_line))
      found = i;
    tb_info($sformatf("log entry %0d: type %0d channel %0d opcode %0d tag %0d line %s%h%s", n,
                      entry_kind, entry_channel, entry_opcode, entry_tag,
                      entry_line_valid ? "" : "(not valid) ", entry_line,
                      found < 0 ? ", matches nothing sent" : ""));
    if (found < 0)
      tb_error($sformatf("log entry %0d (type %0d channel %0d opcode %0d tag %0d) matches no violation sent",
                         n, entry_kind, entry_channel, entry_opcode, entry_tag));
    else begin
      taken[found] = 1'b1;
      matched++;
    end
  end
  $display("MEASURE order_vlog_matched %0d", matched);
  apb.read(REG_VLOG_COUNT, count);
  if (count != 0) tb_error($sformatf("%0d log entries left after popping them all", count));
  apb.write(REG_VLOG_OVERFLOW, 0);
  apb.read(REG_VLOG_OVERFLOW, overflow);
  if (overflow != 0) tb_error("VLOG_OVERFLOW not cleared by a write");
  order_watch = 1'b0;
  finish_test();
endtask

// GO_WritePull (or GO_WritePull_Drop) one cycle behind SnpCur to its evicted line
task automatic test_order_vlog_grant_snooped();
  string answer;
  int discard;
  int evictions_before;
  int expected_opcode;
  int cqid;
  int snoop_uqid = -1;
  longint victim;
  longint snoop_cycle = -1;
  longint grant_cycle = -1;
  longint response_cycle;
  int waited;
  logic [APB_DATA_W-1:0] count;
  logic [APB_DATA_W-1:0] overflow;
  logic [APB_DATA_W-1:0] info;
  logic [APB_DATA_W-1:0] address_lo;
  logic [APB_DATA_W-1:0] address_hi;

  if (!$value$plusargs("answer=%s", answer)) answer = "pull";
  if (!$value$plusargs("discard=%d", discard)) discard = 0;
  expected_opcode = answer == "drop" ? H2D_GO_WRITE_DROP : H2D_GO_WRITE_PULL;
  build_pool(10, 8);
  order_watch = 1'b1;
  start_test();
  apb.write(REG_CTRL, discard);
  void'(chx_model_set("discard_enable", discard));
  void'(chx_model_set("strict", 1));

  // Dirty set, then a miss whose DirtyEvict the host holds
  tb_info($sformatf("fill the set of %h with modified lines", pool_line(0, 5)));
  for (int t = 0; t < WAYS; t++) axi.issue(line_burst(1'b1, pool_line(t, 5), 0));
  axi.wait_idle();
  for (int t = 0; t <= WAYS; t++) void'(chx_model_set("hold_start", int'(pool_line(t, 5))));
  evictions_before = int'(chx_model_stat("host_evictions", 0));
  axi.issue(line_burst(1'b0, pool_line(WAYS, 5), 0));
  waited = 0;
  while (chx_model_stat("host_evictions", 0) == evictions_before && waited < 2000) begin
    @(posedge clk);
    waited++;
  end
  victim = chx_model_stat("host_last_evict_line", 0);
  if (!order_evict_cqid.exists(victim)) begin
    tb_error($sformatf("no DirtyEvict seen for the victim %h", victim));
    verdict();
  end
  cqid = order_evict_cqid[victim];
  tb_info($sformatf("DirtyEvict of %h with cqid %0d held; SnpInv to it", victim, cqid));

  // SnpInv takes the dirty data
  void'(chx_model_set("snoop_first", SNP_INV));
  void'(chx_model_set("inject_snoop", int'(victim)));
  waited = 0;
  while (chx_model_stat("line_responses", int'(victim)) == 0 && waited < 200) begin
    @(posedge clk);
    if (h2d_req_valid === 1'b1 && longint'(h2d_req.line) == victim) snoop_uqid = int'(h2d_req.uqid);
    waited++;
  end
  repeat (8) @(posedge clk);
  if (snoop_uqid < 0 || order_answer_cycle[snoop_uqid] < 0)
    tb_error("SnpInv to the victim not answered");
  else if (order_answer_opcode[snoop_uqid] != RSP_I_FWD_M)
    tb_error($sformatf("SnpInv to the victim answered %0d, not RspIFwdM",
                       order_answer_opcode[snoop_uqid]));
  snoop_uqid = -1;

  // The eviction's answer waits for the SnpCur, then follows it by one cycle
  void'(chx_model_set("go_opcode", expected_opcode));
  void'(chx_model_set("go_state", GO_I));
  void'(chx_model_set("force_go", int'(victim)));
  void'(chx_model_set("hold_go", int'(victim)));
  for (int t = 0; t <= WAYS; t++) void'(chx_model_set("release_start", int'(pool_line(t, 5))));
  repeat (40) @(posedge clk);
  tb_info($sformatf("SnpCur to %h, then %s one cycle later", victim,
                    answer == "drop" ? "GO_WritePull_Drop" : "GO_WritePull"));
  order_grant_cycle.delete();
  order_grant_cqid.delete();
  void'(chx_model_set("snoop_first", SNP_CUR));
  void'(chx_model_set("snoop_overtake", 1));
  void'(chx_model_set("go_after_snoop", 1));
  void'(chx_model_set("inject_snoop", int'(victim)));
  waited = 0;
  while (chx_model_stat("line_responses", int'(victim)) < 2 && waited < 400) begin
    @(posedge clk);
    if (h2d_req_valid === 1'b1 && longint'(h2d_req.line) == victim && snoop_cycle < 0) begin
      snoop_uqid = int'(h2d_req.uqid);
      snoop_cycle = cycle;
    end
    waited++;
  end
  axi.wait_idle();
  repeat (50) @(posedge clk);

  // The scenario: the grant reached the device before the SnpCur was answered
  foreach (order_grant_cqid[i])
  if (order_grant_cqid[i] == cqid && grant_cycle < 0) grant_cycle = order_grant_cycle[i];
  response_cycle = snoop_uqid >= 0 ? order_answer_cycle[snoop_uqid] : -1;
  tb_info($sformatf("SnpCur uqid %0d at cycle %0d, grant at %0d, response at %0d", snoop_uqid,
                    snoop_cycle, grant_cycle, response_cycle));
  if (snoop_cycle < 0 || grant_cycle != snoop_cycle + 1 || response_cycle <= grant_cycle + 1)
    tb_error("the grant did not reach the device one cycle after the SnpCur and before its response");

  // One report, with the grant's opcode and line and the snoop's uqid
  apb.read(REG_VLOG_COUNT, count);
  apb.read(REG_VLOG_OVERFLOW, overflow);
  if (count != 1 || overflow != 0)
    tb_error($sformatf("violation log holds %0d entries and %0d lost, expected 1 and 0", count,
                       overflow));
  if (count != 0) begin
    apb.read(REG_VLOG_INFO, info);
    apb.read(REG_VLOG_ADDR_LO, address_lo);
    apb.read(REG_VLOG_ADDR_HI, address_hi);
    apb.write(REG_VLOG_POP, 1);
    tb_info($sformatf("log entry: type %0d channel %0d opcode %0d tag %0d line valid %0d address %h%h",
                      info[2:0], info[5:3], info[9:6], info[17:10], info[18], address_hi,
                      address_lo));
    if (info[2:0] != VIO_GRANT_SNOOPED) tb_error($sformatf("entry type %0d, expected %0d",
                                                           info[2:0], VIO_GRANT_SNOOPED));
    if (info[5:3] != CH_H2D_RSP) tb_error($sformatf("entry channel %0d, expected %0d", info[5:3],
                                                    CH_H2D_RSP));
    if (int'(info[9:6]) != expected_opcode)
      tb_error($sformatf("entry opcode %0d, expected the grant's opcode %0d", info[9:6],
                         expected_opcode));
    if (int'(info[17:10]) != snoop_uqid)
      tb_error($sformatf("entry tag %0d, expected the SnpCur's uqid %0d", info[17:10],
                         snoop_uqid));
    if (info[18] !== 1'b1 || (longint'({address_hi, address_lo}) >> LINE_OFFSET_W) != victim)
      tb_error($sformatf("entry line %h (valid %0d), expected %h", {address_hi, address_lo} >>
                         LINE_OFFSET_W, info[18], victim));
  end
  order_watch = 1'b0;
  finish_test();
endtask

`endif
