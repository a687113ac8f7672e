// Snoop engine unit testbench

module chx_snoop_engine_tb;
  import chx_pkg::*;

  parameter int unsigned CYCLES = 60000;

  localparam int unsigned LinePool = 24;
  localparam longint MaxAge = 5000;
  localparam longint ViolationWindow = 64;
  localparam int unsigned LatencyLimit = 255;

  // Phases of the run
  typedef enum int unsigned {
    PHASE_NORMAL,
    PHASE_ONE_BANK,
    PHASE_CREDIT_STALL,
    PHASE_VIOLATIONS,
    PHASE_DRAIN
  } phase_e;

  // One snoop as the model sees it
  typedef struct {
    logic [1:0]      raw_opcode;
    snp_opcode_e     opcode;
    uqid_t           uqid;
    htx_t            htx;
    line_addr_t      line;
    longint          accept_cycle;
    int unsigned     wait_base;
    int unsigned     wait_cycles;
    longint          create_cycle;
    int              dut_idx;
    bit              resolved;
    d2h_rsp_opcode_e response;
    snp_data_src_e   data_src;
    bit              answered;
    longint          answer_cycle;
    bit              data_sent;
    bit              freed;
    bit              deferred;
    bit              linked;
    longint          link_cycle;
    bit              performed;
    bit              fold;
    snp_action_t     action;
  } snoop_t;

  typedef struct {
    int     uid;
    longint due;
  } timed_t;

  // Successor read of a snoop that has just left its list
  typedef struct {
    int uid;
    int next_uid;
  } read_t;

  typedef struct {
    vio_type_e  kind;
    logic [3:0] opcode;
    line_addr_t line;
    uqid_t      tags[$];
    longint     cycle;
  } expected_vio_t;

  logic clk;
  logic rst_n;

  logic hif_snp_req_valid;
  h2d_req_t hif_snp_req;
  snp_age_t hif_snp_req_age;
  logic snp_hif_req_ready;
  logic snp_hif_req_credit;
  logic [BANKS-1:0] snp_bank_valid;
  snp_op_t [BANKS-1:0] snp_bank_op;
  logic [BANKS-1:0] bank_snp_ready;
  logic [BANKS-1:0] bank_snp_result_valid;
  snp_result_t [BANKS-1:0] bank_snp_result;
  logic snp_hif_rsp_valid;
  d2h_rsp_t snp_hif_rsp;
  logic hif_snp_rsp_ready;
  logic hif_snp_data_sent_valid;
  snp_idx_t hif_snp_data_sent_idx;
  logic trk_snp_grant_valid;
  logic [1:0] trk_snp_grant_opcode;
  line_addr_t trk_snp_grant_line;
  snoop_grant_t trk_snp_grant;
  logic [BANKS-1:0] trk_snp_link_valid;
  snp_link_t [BANKS-1:0] trk_snp_link;
  snp_idx_t [BANKS-1:0] trk_snp_next_idx;
  snp_head_t [BANKS-1:0] snp_trk_next;
  logic [BANKS-1:0] trk_snp_done_valid;
  snp_idx_t [BANKS-1:0] trk_snp_done_idx;
  logic [BANKS-1:0] trk_snp_fill_valid;
  trk_idx_t [BANKS-1:0] trk_snp_fill_idx;
  logic snp_ctl_latency_valid;
  logic [7:0] snp_ctl_latency;
  violation_t snp_ctl_vio;
  stat_events_t snp_ctl_stat;

  assign trk_snp_grant = '{
          valid: trk_snp_grant_valid,
          opcode: trk_snp_grant_opcode,
          line: trk_snp_grant_line
      };

  chx_snoop_engine u_dut (
      .clk_i                    (clk),
      .rst_ni                   (rst_n),
      .hif_snp_req_valid_i      (hif_snp_req_valid),
      .hif_snp_req_i            (hif_snp_req),
      .hif_snp_req_age_i        (hif_snp_req_age),
      .snp_hif_req_ready_o      (snp_hif_req_ready),
      .snp_hif_req_credit_o     (snp_hif_req_credit),
      .snp_bank_valid_o         (snp_bank_valid),
      .snp_bank_op_o            (snp_bank_op),
      .bank_snp_ready_i         (bank_snp_ready),
      .bank_snp_result_valid_i  (bank_snp_result_valid),
      .bank_snp_result_i        (bank_snp_result),
      .snp_hif_rsp_valid_o      (snp_hif_rsp_valid),
      .snp_hif_rsp_o            (snp_hif_rsp),
      .hif_snp_rsp_ready_i      (hif_snp_rsp_ready),
      .hif_snp_data_sent_valid_i(hif_snp_data_sent_valid),
      .hif_snp_data_sent_idx_i  (hif_snp_data_sent_idx),
      .trk_snp_grant_i          (trk_snp_grant),
      .trk_snp_link_valid_i     (trk_snp_link_valid),
      .trk_snp_link_i           (trk_snp_link),
      .trk_snp_next_idx_i       (trk_snp_next_idx),
      .snp_trk_next_o           (snp_trk_next),
      .trk_snp_done_valid_i     (trk_snp_done_valid),
      .trk_snp_done_idx_i       (trk_snp_done_idx),
      .trk_snp_fill_valid_i     (trk_snp_fill_valid),
      .trk_snp_fill_idx_i       (trk_snp_fill_idx),
      .snp_ctl_latency_valid_o  (snp_ctl_latency_valid),
      .snp_ctl_latency_o        (snp_ctl_latency),
      .snp_ctl_vio_o            (snp_ctl_vio),
      .snp_ctl_stat_o           (snp_ctl_stat)
  );

  // Model state
  snoop_t snoops[$];
  int live[$];
  int bank_expect[BANKS][$];
  int answer_order[$];
  timed_t bank_results[BANKS][$];
  timed_t data_schedule[$];
  expected_vio_t expected_vios[$];
  longint expected_latency_cycle[$];
  int unsigned expected_latency_value[$];
  longint expected_stat_cycle[$];
  stat_e expected_stat_kind[$];
  line_addr_t line_pool[LinePool];

  // Tracker model: deferred snoops of each line in arrival order, links still to be written,
  // the snoop of each line in the bank and successor reads
  int defer_list[line_addr_t][$];
  int defer_busy[line_addr_t];
  int link_queue[BANKS][$];
  timed_t done_schedule[BANKS][$];
  read_t read_due[BANKS][$];
  int read_driven_uid[BANKS];
  read_t read_check[BANKS];
  bit read_check_valid[BANKS];
  int link_driven_uid[BANKS];
  int done_driven_uid[BANKS];

  // Snoops folded into a tracker entry's fill, and the fill that performs them
  int fold_members[trk_idx_t][$];
  longint fold_fill_due[trk_idx_t];
  int fill_driven_members[BANKS][$];

  // Stimulus state
  bit request_held;
  int request_uid;
  int result_driven_uid[BANKS];
  int data_driven_uid;
  int unsigned percent_snoop;
  int unsigned percent_bank_ready;
  int unsigned percent_rsp_ready;
  int unsigned percent_grant;
  int unsigned percent_bad_opcode;
  int unsigned percent_conflict;
  int unsigned percent_snooped_grant;
  int unsigned percent_defer;
  int unsigned percent_perform;
  int unsigned rsp_stall_left;
  int unsigned one_bank;
  phase_e phase;
  bit first_after_reset;
  longint cycle;
  longint last_violation_cycle;

  // Snoop credits held by the host, and credits owed for freed entries
  int host_credits;
  int credits_owed;

  // Statistics of the run
  int unsigned errors;
  int unsigned accepted;
  int unsigned answered_count;
  int unsigned data_count;
  int unsigned conflicts;
  int unsigned bad_opcodes;
  int unsigned grant_violations;
  int unsigned saturated_latencies;
  int unsigned resets;
  int unsigned full_cycles;
  int unsigned data_before_response;
  int unsigned credits_returned;
  int unsigned credit_backlogs;
  int unsigned long_waits;
  int unsigned deferred_count;
  int unsigned performed_count;
  int unsigned performed_first;
  int unsigned reads_checked;
  int unsigned longest_list;
  int unsigned folded_count;
  int unsigned younger_resolved_waits;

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

  function automatic bit line_open(line_addr_t line, output htx_t htx);
    foreach (live[position]) begin
      snoop_t entry = snoops[live[position]];
      if (entry.line == line && !entry.answered) begin
        htx = entry.htx;
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  function automatic bit uqid_in_use(uqid_t uqid);
    foreach (live[position]) begin
      if (snoops[live[position]].uqid == uqid) return 1'b1;
    end
    if (request_held && snoops[request_uid].uqid == uqid) return 1'b1;
    return 1'b0;
  endfunction

  // Build a new host snoop, keeping to the rules unless this phase breaks them
  function automatic int new_snoop();
    snoop_t entry;
    htx_t open_htx;
    line_addr_t line;
    if (phase == PHASE_ONE_BANK) begin
      do line = line_pool[$urandom_range(LinePool-1)]; while (line_bank(line) != 1'(one_bank));
      // Half the snoops go to one line, so its deferred list grows long
      if (chance(50) != 0) line = line_pool[one_bank];
    end else begin
      line = line_pool[$urandom_range(LinePool-1)];
    end
    entry.accept_cycle = 0;
    entry.resolved = 1'b0;
    entry.response = RSP_I_HIT_I;
    entry.data_src = SNP_DATA_NONE;
    entry.answered = 1'b0;
    entry.answer_cycle = 0;
    entry.data_sent = 1'b0;
    entry.freed = 1'b0;
    entry.deferred = 1'b0;
    entry.linked = 1'b0;
    entry.link_cycle = 0;
    entry.performed = 1'b0;
    entry.fold = 1'b0;
    entry.action = '0;
    entry.line = line;
    entry.raw_opcode = chance(percent_bad_opcode) ? 2'd3 : 2'($urandom_range(2));
    entry.opcode = (entry.raw_opcode == 2'd3) ? SNP_INV : snp_opcode_e'(entry.raw_opcode);
    do entry.uqid = uqid_t'($urandom()); while (uqid_in_use(entry.uqid));
    entry.htx = htx_t'($urandom());
    if (line_open(line, open_htx) && !chance(percent_conflict)) begin
      entry.htx = open_htx;
    end
    // Time already spent in the ingress FIFO when the snoop is first offered
    case ($urandom_range(
        19
    ))
      0: entry.wait_base = $urandom_range(200, 260);
      1, 2, 3, 4, 5: entry.wait_base = $urandom_range(2, 40);
      default: entry.wait_base = 1;
    endcase
    entry.wait_cycles = 0;
    entry.create_cycle = cycle;
    entry.dut_idx = -1;
    snoops.push_back(entry);
    return snoops.size() - 1;
  endfunction

  function automatic void expect_violation(vio_type_e kind, logic [3:0] opcode, line_addr_t line,
                                           uqid_t tags[$]);
    expected_vio_t item;
    item.kind  = kind;
    item.opcode = opcode;
    item.line  = line;
    item.tags  = tags;
    item.cycle = cycle;
    expected_vios.push_back(item);
    last_violation_cycle = cycle;
  endfunction

  // Open snoops to a line at the start of this cycle
  function automatic void open_tags(line_addr_t line, bit other_htx, htx_t htx, ref uqid_t tags[$]);
    tags.delete();
    foreach (live[position]) begin
      snoop_t entry = snoops[live[position]];
      if (entry.line == line && entry.accept_cycle < cycle &&
          (!entry.answered || entry.answer_cycle >= cycle) && (!other_htx || entry.htx != htx)) begin
        tags.push_back(entry.uqid);
      end
    end
  endfunction

  // Drive the inputs of one cycle
  task automatic drive();
    hif_snp_req_valid = 1'b0;
    bank_snp_ready = '0;
    bank_snp_result_valid = '0;
    hif_snp_data_sent_valid = 1'b0;
    trk_snp_grant_valid = 1'b0;
    hif_snp_rsp_ready = 1'b0;
    trk_snp_link_valid = '0;
    trk_snp_link = snp_link_t'({$urandom(), $urandom()});
    trk_snp_done_valid = '0;
    trk_snp_fill_valid = '0;
    for (int bank = 0; bank < BANKS; bank++) begin
      fill_driven_members[bank].delete();
      trk_snp_fill_idx[bank] = trk_idx_t'($urandom());
      result_driven_uid[bank] = -1;
      read_driven_uid[bank] = -1;
      link_driven_uid[bank] = -1;
      done_driven_uid[bank] = -1;
      trk_snp_next_idx[bank] = snp_idx_t'($urandom());
      trk_snp_done_idx[bank] = snp_idx_t'($urandom());
    end
    data_driven_uid = -1;
    if (!rst_n) return;

    // Host snoop, sent only against a credit
    if (!request_held && phase != PHASE_DRAIN && host_credits > 0 && (first_after_reset || chance(
            percent_snoop
        ))) begin
      request_uid  = new_snoop();
      request_held = 1'b1;
      host_credits--;
    end
    hif_snp_req_age = snp_age_t'($urandom());
    if (request_held) begin
      longint age;
      age = longint'(snoops[request_uid].wait_base) + cycle - snoops[request_uid].create_cycle;
      hif_snp_req_age = (age > 255) ? snp_age_t'(255) : snp_age_t'(age);
      hif_snp_req_valid = 1'b1;
      hif_snp_req.opcode = snoops[request_uid].raw_opcode;
      hif_snp_req.uqid = snoops[request_uid].uqid;
      hif_snp_req.htx = snoops[request_uid].htx;
      hif_snp_req.line = snoops[request_uid].line;
    end else begin
      hif_snp_req = h2d_req_t'($urandom());
    end

    // Banks take snoops and return results in grant order
    for (int bank = 0; bank < BANKS; bank++) begin
      bank_snp_ready[bank]  = chance(percent_bank_ready);
      bank_snp_result[bank] = snp_result_t'($urandom());
      if (bank_results[bank].size() > 0 && bank_results[bank][0].due <= cycle) begin
        int uid = bank_results[bank][0].uid;
        bank_snp_result_valid[bank] = 1'b1;
        bank_snp_result[bank].idx = snp_idx_t'(snoops[uid].dut_idx);
        bank_snp_result[bank].opcode = snoops[uid].response;
        bank_snp_result[bank].data_src = snoops[uid].data_src;
        bank_snp_result[bank].deferred = snoops[uid].deferred;
        result_driven_uid[bank] = uid;
      end
    end

    drive_lists();

    // Response credit, with long stalls
    if (rsp_stall_left > 0) begin
      rsp_stall_left--;
    end else if (phase == PHASE_CREDIT_STALL && chance(2)) begin
      rsp_stall_left = (chance(20) != 0) ? $urandom_range(260, 320) : $urandom_range(5, 60);
    end else begin
      hif_snp_rsp_ready = chance(percent_rsp_ready);
    end

    // Snoop data leaving the host interface
    hif_snp_data_sent_idx = snp_idx_t'($urandom());
    foreach (data_schedule[position]) begin
      if (data_schedule[position].due <= cycle) begin
        data_driven_uid = data_schedule[position].uid;
        hif_snp_data_sent_valid = 1'b1;
        hif_snp_data_sent_idx = snp_idx_t'(snoops[data_driven_uid].dut_idx);
        data_schedule.delete(position);
        break;
      end
    end

    // Grants, legal unless this phase breaks the rule
    trk_snp_grant_line = line_pool[$urandom_range(LinePool-1)];
    trk_snp_grant_opcode = 2'($urandom_range(2));
    if (chance(percent_grant)) begin
      htx_t unused_htx;
      trk_snp_grant_valid = 1'b1;
      if (line_open(trk_snp_grant_line, unused_htx) && !chance(percent_snooped_grant)) begin
        trk_snp_grant_valid = 1'b0;
      end
    end
  endtask

  // Tracker side of the deferred snoops: link each one behind its list tail a cycle after its
  // result, send a list head to the bank with at most one in flight a line, read its successor
  // in the next cycle, and report the head performed a few cycles later
  task automatic drive_lists();
    for (int bank = 0; bank < BANKS; bank++) begin
      // One fill a bank a cycle performs the snoops folded into it before this cycle
      foreach (fold_fill_due[owner]) begin
        if (!trk_snp_fill_valid[bank] && (owner[0] == 1'(bank)) && (fold_fill_due[owner] <= cycle)) begin
          trk_snp_fill_valid[bank] = 1'b1;
          trk_snp_fill_idx[bank] = owner;
          fill_driven_members[bank] = fold_members[owner];
        end
      end
      if (trk_snp_fill_valid[bank]) begin
        fold_members.delete(trk_snp_fill_idx[bank]);
        fold_fill_due.delete(trk_snp_fill_idx[bank]);
      end

      if ((link_queue[bank].size() > 0) && snoops[link_queue[bank][0]].fold) begin
        int uid = link_queue[bank].pop_front();
        trk_idx_t owner = trk_idx_t'(snoops[uid].line);
        trk_snp_link_valid[bank] = 1'b1;
        trk_snp_link[bank].idx = snp_idx_t'(snoops[uid].dut_idx);
        trk_snp_link[bank].complete = 1'b0;
        trk_snp_link[bank].fold = 1'b1;
        trk_snp_link[bank].owner = owner;
        trk_snp_link[bank].prev_valid = 1'b0;
        trk_snp_link[bank].action.data = 1'b0;
        snoops[uid].linked = 1'b1;
        snoops[uid].link_cycle = cycle;
        fold_members[owner].push_back(uid);
        if (!fold_fill_due.exists(owner)) fold_fill_due[owner] = cycle + $urandom_range(1, 30);
        link_driven_uid[bank] = uid;
        folded_count++;
      end else if (link_queue[bank].size() > 0) begin
        int uid = link_queue[bank].pop_front();
        line_addr_t line = snoops[uid].line;
        snoop_t entry = snoops[uid];
        trk_snp_link_valid[bank] = 1'b1;
        trk_snp_link[bank].idx = snp_idx_t'(entry.dut_idx);
        trk_snp_link[bank].complete = 1'b0;
        trk_snp_link[bank].fold = 1'b0;
        trk_snp_link[bank].prev_valid = defer_list.exists(line) && (defer_list[line].size() > 0);
        if (trk_snp_link[bank].prev_valid) begin
          trk_snp_link[bank].prev = snp_idx_t'(snoops[defer_list[line][$]].dut_idx);
        end
        trk_snp_link[bank].action = snp_action_t'($urandom());
        trk_snp_link[bank].action.data = (entry.data_src == SNP_DATA_FILL);
        snoops[uid].action = trk_snp_link[bank].action;
        snoops[uid].linked = 1'b1;
        snoops[uid].link_cycle = cycle;
        defer_list[line].push_back(uid);
        if (defer_list[line].size() > longest_list) longest_list = defer_list[line].size();
        link_driven_uid[bank] = uid;
      end

      if (read_due[bank].size() > 0) begin
        read_driven_uid[bank] = read_due[bank][0].uid;
        trk_snp_next_idx[bank] = snp_idx_t'(snoops[read_due[bank][0].uid].dut_idx);
      end

      if ((done_schedule[bank].size() > 0) && (done_schedule[bank][0].due <= cycle)) begin
        done_driven_uid[bank] = done_schedule[bank][0].uid;
        trk_snp_done_valid[bank] = 1'b1;
        trk_snp_done_idx[bank] = snp_idx_t'(snoops[done_driven_uid[bank]].dut_idx);
      end
    end
  endtask

  task automatic observe_lists();
    for (int bank = 0; bank < BANKS; bank++) begin
      bit popped = 1'b0;

      // The engine answers a read in the cycle after it
      if (read_check_valid[bank]) begin
        read_t read = read_check[bank];
        snoop_t next = snoops[read.next_uid];
        check(
            snp_trk_next[bank].idx == snp_idx_t'(next.dut_idx) &&
              snp_trk_next[bank].opcode == next.opcode && snp_trk_next[bank].uqid == next.uqid &&
              snp_trk_next[bank].action == next.action,
            $sformatf(
            "successor of uqid %0h read as idx %0d uqid %0h, expected idx %0d uqid %0h",
            snoops[read.uid].uqid,
            snp_trk_next[bank].idx,
            snp_trk_next[bank].uqid,
            next.dut_idx,
            next.uqid
            ));
        reads_checked++;
      end
      read_check_valid[bank] = (read_driven_uid[bank] >= 0);
      if (read_check_valid[bank]) read_check[bank] = read_due[bank].pop_front();

      if (done_driven_uid[bank] >= 0) begin
        int uid = done_driven_uid[bank];
        void'(done_schedule[bank].pop_front());
        snoops[uid].performed = 1'b1;
        defer_busy[snoops[uid].line] = 0;
        performed_count++;
        if (!snoops[uid].answered) performed_first++;
        if (snoops[uid].data_src != SNP_DATA_NONE) begin
          data_schedule.push_back('{uid, cycle + $urandom_range(1, 30)});
        end
      end

      foreach (fill_driven_members[bank][member]) begin
        snoops[fill_driven_members[bank][member]].performed = 1'b1;
        performed_count++;
      end

      // Send one list head of this bank to be performed
      foreach (defer_list[line]) begin
        if (!popped && (line_bank(line) == 1'(bank)) && (defer_list[line].size() > 0) &&
            !(defer_busy.exists(line) && defer_busy[line] != 0) && chance(percent_perform)) begin
          int uid = defer_list[line].pop_front();
          longint last_due = cycle;
          popped = 1'b1;
          defer_busy[line] = 1;
          if (defer_list[line].size() > 0) begin
            read_due[bank].push_back('{uid, defer_list[line][0]});
          end
          if (done_schedule[bank].size() > 0) last_due = done_schedule[bank][$].due;
          done_schedule[bank].push_back('{uid, last_due + $urandom_range(3, 12)});
        end
      end
    end
  endtask

  // Retire model snoops whose response and data are done, each owing the host a credit
  function automatic void retire();
    for (int position = live.size() - 1; position >= 0; position--) begin
      snoop_t entry = snoops[live[position]];
      if (entry.answered && (entry.data_src == SNP_DATA_NONE || entry.data_sent) &&
          (!entry.deferred || entry.performed)) begin
        snoops[live[position]].freed = 1'b1;
        live.delete(position);
        credits_owed++;
      end
    end
  endfunction

  // Observe the handshakes of one cycle and update the model
  task automatic observe();
    int unsigned live_before;
    if (!rst_n) return;
    live_before = live.size();

    // One credit a cycle while any freed entry has not returned its own
    check(snp_hif_req_credit == (credits_owed > 0), $sformatf(
          "snoop credit %0d with %0d owed", snp_hif_req_credit, credits_owed));
    if (credits_owed > 1) credit_backlogs++;
    if (snp_hif_req_credit && credits_owed > 0) begin
      credits_owed--;
      host_credits++;
      credits_returned++;
    end
    check(host_credits + live_before + credits_owed + int'(request_held) <= SNP_ENTRIES,
          "snoop credits above the entries");

    // Entry availability
    if (live_before == SNP_ENTRIES) full_cycles++;
    check(!snp_hif_req_ready || live_before < SNP_ENTRIES, "ready with every entry in use");
    if (phase != PHASE_VIOLATIONS && cycle - last_violation_cycle > ViolationWindow) begin
      check(snp_hif_req_ready == (live_before < SNP_ENTRIES), $sformatf(
            "ready %0d with %0d live snoops", snp_hif_req_ready, live_before));
    end

    // Snoop accepted
    if (hif_snp_req_valid && snp_hif_req_ready) begin
      uqid_t tags[$];
      snoop_t entry = snoops[request_uid];
      snoops[request_uid].accept_cycle = cycle;
      snoops[request_uid].wait_cycles = int'(hif_snp_req_age);
      entry.accept_cycle = cycle;
      if (hif_snp_req_age > snp_age_t'(100)) long_waits++;
      if (entry.raw_opcode == 2'd3) begin
        tags = '{entry.uqid};
        expect_violation(VIO_BAD_OPCODE, 4'(entry.raw_opcode), entry.line, tags);
        bad_opcodes++;
      end
      open_tags(entry.line, 1'b1, entry.htx, tags);
      if (tags.size() > 0) begin
        tags = '{entry.uqid};
        expect_violation(VIO_SNOOP_CONFLICT, 4'(entry.raw_opcode), entry.line, tags);
        conflicts++;
      end
      live.push_back(request_uid);
      bank_expect[line_bank(entry.line)].push_back(request_uid);
      answer_order.push_back(request_uid);
      expected_stat_cycle.push_back(cycle + 1);
      expected_stat_kind.push_back(
          entry.opcode == SNP_DATA ? STAT_SNOOP_DATA :
                                   entry.opcode == SNP_CUR ? STAT_SNOOP_CUR : STAT_SNOOP_INV);
      request_held = 1'b0;
      accepted++;
    end

    // Grant against open snoops
    if (trk_snp_grant_valid) begin
      uqid_t tags[$];
      open_tags(trk_snp_grant_line, 1'b0, '0, tags);
      if (tags.size() > 0) begin
        expect_violation(VIO_GRANT_SNOOPED, 4'(trk_snp_grant_opcode), trk_snp_grant_line, tags);
        grant_violations++;
      end
    end

    // Bank dispatch in arrival order per bank
    for (int bank = 0; bank < BANKS; bank++) begin
      if (snp_bank_valid[bank] && bank_snp_ready[bank]) begin
        if (bank_expect[bank].size() == 0) begin
          check(0, $sformatf("bank %0d got a snoop that was never sent", bank));
        end else begin
          int uid = bank_expect[bank].pop_front();
          longint last_due = cycle;
          check(
              snp_bank_op[bank].opcode == snoops[uid].opcode &&
                snp_bank_op[bank].uqid == snoops[uid].uqid &&
                snp_bank_op[bank].line == snoops[uid].line,
              $sformatf(
              "bank %0d got uqid %0h line %0h, expected uqid %0h line %0h",
              bank,
              snp_bank_op[bank].uqid,
              snp_bank_op[bank].line,
              snoops[uid].uqid,
              snoops[uid].line
              ));
          snoops[uid].dut_idx  = snp_bank_op[bank].idx;
          snoops[uid].response = d2h_rsp_opcode_e'($urandom_range(6));
          snoops[uid].deferred = chance(percent_defer);
          if (snoops[uid].deferred) begin
            // Data of a deferred snoop leaves only after the bank has performed it; some without
            // data are folded into their entry's fill
            snoops[uid].data_src = chance(50) ? SNP_DATA_FILL : SNP_DATA_NONE;
            snoops[uid].fold = (snoops[uid].data_src == SNP_DATA_NONE) && chance(40);
            deferred_count++;
          end else begin
            snoops[uid].data_src = snp_data_src_e'($urandom_range(3));
          end
          if (bank_results[bank].size() > 0) last_due = bank_results[bank][$].due;
          bank_results[bank].push_back('{uid, last_due + $urandom_range(1, 4)});
          if (snoops[uid].data_src != SNP_DATA_NONE && !snoops[uid].deferred) begin
            data_schedule.push_back('{uid, cycle + $urandom_range(1, 30)});
          end
        end
      end
      if (result_driven_uid[bank] >= 0) begin
        snoops[result_driven_uid[bank]].resolved = 1'b1;
        void'(bank_results[bank].pop_front());
        if (snoops[result_driven_uid[bank]].deferred) begin
          link_queue[bank].push_back(result_driven_uid[bank]);
        end
      end
    end

    observe_lists();

    // The oldest unanswered snoop is offered from the cycle it resolves
    if (answer_order.size() > 0 && snoops[answer_order[0]].resolved) begin
      check(snp_hif_rsp_valid && snp_hif_rsp.uqid == snoops[answer_order[0]].uqid, $sformatf(
            "uqid %0h resolved and oldest but not offered", snoops[answer_order[0]].uqid));
    end

    // Response leaves
    if (snp_hif_rsp_valid && hif_snp_rsp_ready) begin
      int found = -1;
      foreach (live[position]) begin
        if (snoops[live[position]].uqid == snp_hif_rsp.uqid && !snoops[live[position]].answered &&
            snoops[live[position]].accept_cycle < cycle) begin
          found = live[position];
        end
      end
      if (found < 0) begin
        check(0, $sformatf("response for unknown uqid %0h", snp_hif_rsp.uqid));
      end else begin
        check(snoops[found].resolved, $sformatf(
              "uqid %0h answered before it resolved", snp_hif_rsp.uqid));
        check(snp_hif_rsp.opcode == snoops[found].response, $sformatf(
              "uqid %0h answered %0d, expected %0d",
              snp_hif_rsp.uqid,
              snp_hif_rsp.opcode,
              snoops[found].response
              ));
        // Responses leave in acceptance order across both banks
        if (answer_order.size() > 0 && answer_order[0] == found) begin
          for (int position = 1; position < answer_order.size(); position++) begin
            if (snoops[answer_order[position]].resolved) begin
              younger_resolved_waits++;
              break;
            end
          end
          void'(answer_order.pop_front());
        end else begin
          check(0, $sformatf("uqid %0h answered before older snoops", snp_hif_rsp.uqid));
          foreach (answer_order[position]) begin
            if (answer_order[position] == found) begin
              answer_order.delete(position);
              break;
            end
          end
        end
        snoops[found].answered = 1'b1;
        snoops[found].answer_cycle = cycle;
        // Port figure: the ingress wait, the cycles here, and the host interface register
        expected_latency_cycle.push_back(cycle + 1);
        begin
          longint port_latency;
          port_latency = cycle - snoops[found].accept_cycle + snoops[found].wait_cycles + 1;
          if (port_latency >= LatencyLimit) begin
            expected_latency_value.push_back(LatencyLimit);
            saturated_latencies++;
          end else begin
            expected_latency_value.push_back(int'(port_latency));
          end
        end
        answered_count++;
      end
    end

    // Snoop data left
    if (data_driven_uid >= 0) begin
      if (!snoops[data_driven_uid].answered) data_before_response++;
      snoops[data_driven_uid].data_sent = 1'b1;
      data_count++;
    end

    // Latency and statistics reports
    if (expected_latency_cycle.size() > 0 && expected_latency_cycle[0] == cycle) begin
      int unsigned value = expected_latency_value.pop_front();
      void'(expected_latency_cycle.pop_front());
      check(snp_ctl_latency_valid && snp_ctl_latency == 8'(value), $sformatf(
            "latency %0d/%0d, expected %0d", snp_ctl_latency_valid, snp_ctl_latency, value));
    end else begin
      check(!snp_ctl_latency_valid, "latency report without a response");
    end
    begin
      stat_events_t expected_stat = '0;
      if (expected_stat_cycle.size() > 0 && expected_stat_cycle[0] == cycle) begin
        void'(expected_stat_cycle.pop_front());
        expected_stat[expected_stat_kind.pop_front()] = 1'b1;
      end
      check(snp_ctl_stat == expected_stat, $sformatf(
            "statistics %b, expected %b", snp_ctl_stat, expected_stat));
    end

    // Violation reports against the expected list
    if (snp_ctl_vio.valid) begin
      int found = -1;
      foreach (expected_vios[position]) begin
        if (found < 0 && expected_vios[position].kind == snp_ctl_vio.kind &&
            expected_vios[position].opcode == snp_ctl_vio.opcode &&
            expected_vios[position].line == snp_ctl_vio.line) begin
          for (int tag = 0; tag < expected_vios[position].tags.size(); tag++) begin
            if (expected_vios[position].tags[tag] == snp_ctl_vio.tag) found = position;
          end
        end
      end
      check(found >= 0, $sformatf(
            "unexpected violation kind %0d opcode %0d line %0h tag %0h",
            snp_ctl_vio.kind,
            snp_ctl_vio.opcode,
            snp_ctl_vio.line,
            snp_ctl_vio.tag
            ));
      if (found >= 0) begin
        check(snp_ctl_vio.line_valid, "violation without its line");
        check(snp_ctl_vio.lost == '0, "snoop rule reports counted as lost");
        check(
            snp_ctl_vio.channel == (snp_ctl_vio.kind == VIO_GRANT_SNOOPED ? CH_H2D_RSP :
                                      CH_H2D_REQ),
            "violation on the wrong channel");
        expected_vios.delete(found);
      end
    end
    foreach (expected_vios[position]) begin
      check(cycle - expected_vios[position].cycle < ViolationWindow, $sformatf(
            "violation kind %0d line %0h never reported",
            expected_vios[position].kind,
            expected_vios[position].line
            ));
    end
    if (expected_vios.size() > 0 && cycle - expected_vios[0].cycle >= ViolationWindow) begin
      expected_vios.delete(0);
    end

    // Watchdog on every snoop
    foreach (live[position]) begin
      check(cycle - snoops[live[position]].accept_cycle < MaxAge, $sformatf(
            "uqid %0h stuck", snoops[live[position]].uqid));
    end

    retire();
  endtask

  task automatic model_reset();
    live.delete();
    answer_order.delete();
    defer_list.delete();
    defer_busy.delete();
    fold_members.delete();
    fold_fill_due.delete();
    for (int bank = 0; bank < BANKS; bank++) begin
      bank_expect[bank].delete();
      bank_results[bank].delete();
      link_queue[bank].delete();
      done_schedule[bank].delete();
      read_due[bank].delete();
      read_check_valid[bank] = 1'b0;
    end
    data_schedule.delete();
    expected_vios.delete();
    expected_latency_cycle.delete();
    expected_latency_value.delete();
    expected_stat_cycle.delete();
    expected_stat_kind.delete();
    request_held   = 1'b0;
    rsp_stall_left = 0;
    host_credits   = SNP_ENTRIES;
    credits_owed   = 0;
  endtask

  task automatic apply_reset(int unsigned length);
    rst_n = 1'b0;
    model_reset();
    resets++;
    repeat (length) begin
      @(posedge clk);
      #1;
      drive();
      @(negedge clk);
    end
    check(!snp_hif_rsp_valid && snp_bank_valid == '0 && !snp_ctl_vio.valid,
          "outputs active in reset");
    // Offer a snoop in the first cycle out of reset
    @(posedge clk);
    #1;
    rst_n = 1'b1;
    last_violation_cycle = cycle;
    first_after_reset = 1'b1;
    drive();
    first_after_reset = 1'b0;
    @(negedge clk);
    check(hif_snp_req_valid && snp_hif_req_ready, "snoop refused in the first cycle out of reset");
    observe();
  endtask

  task automatic set_phase(phase_e next);
    phase = next;
    percent_snoop = 60;
    percent_bank_ready = 70;
    percent_rsp_ready = 80;
    percent_grant = 10;
    percent_bad_opcode = 0;
    percent_conflict = 0;
    percent_snooped_grant = 0;
    percent_defer = 25;
    percent_perform = 20;
    case (next)
      PHASE_ONE_BANK: begin
        one_bank = $urandom_range(BANKS - 1);
        percent_snoop = 100;
        percent_bank_ready = 90;
        percent_rsp_ready = 100;
        percent_defer = 70;
        percent_perform = 4;
      end
      PHASE_CREDIT_STALL: begin
        percent_snoop = 80;
        percent_rsp_ready = 50;
        percent_defer = 60;
        percent_perform = 5;
      end
      PHASE_VIOLATIONS: begin
        percent_bad_opcode = 10;
        percent_conflict = 30;
        percent_snooped_grant = 50;
        percent_grant = 30;
      end
      default: begin
      end
    endcase
    $display("cycle %0d: phase %s, %0d snoops answered so far", cycle, next.name(), answered_count);
  endtask

  // Run one cycle
  task automatic step();
    @(posedge clk);
    #1;
    drive();
    @(negedge clk);
    observe();
  endtask

  // Wait until every snoop is done
  task automatic drain(int unsigned limit);
    set_phase(PHASE_DRAIN);
    percent_rsp_ready  = 100;
    percent_bank_ready = 100;
    percent_perform    = 100;
    for (int unsigned waited = 0; waited < limit; waited++) begin
      if (live.size() == 0 && !request_held && expected_vios.size() == 0 && credits_owed == 0) begin
        break;
      end
      step();
    end
    check(live.size() == 0, $sformatf("%0d snoops still live after drain", live.size()));
    step();
    check(host_credits == SNP_ENTRIES, $sformatf("%0d snoop credits back after drain", host_credits
          ));
  endtask

  // Every entry must come back: fill all 32 without a stall
  task automatic leak_check();
    int unsigned taken = 0;
    int unsigned stalls = 0;
    set_phase(PHASE_NORMAL);
    percent_snoop = 100;
    percent_bank_ready = 0;
    percent_rsp_ready = 0;
    percent_grant = 0;
    while (taken < SNP_ENTRIES && stalls < 100) begin
      step();
      if (hif_snp_req_valid && snp_hif_req_ready) taken++;
      else if (hif_snp_req_valid) stalls++;
    end
    check(taken == SNP_ENTRIES, $sformatf("only %0d entries free after drain", taken));
    step();
    check(!snp_hif_req_ready, "ready with all 32 entries taken");
    drain(4000);
  endtask

  initial begin
    int unsigned phase_cycles;
    errors = 0;
    cycle = 0;
    resets = 0;
    last_violation_cycle = 0;
    request_held = 1'b0;
    first_after_reset = 1'b0;
    rsp_stall_left = 0;
    hif_snp_req_valid = 1'b0;
    hif_snp_req = '0;
    hif_snp_req_age = '0;
    host_credits = SNP_ENTRIES;
    credits_owed = 0;
    bank_snp_ready = '0;
    bank_snp_result_valid = '0;
    bank_snp_result = '0;
    hif_snp_rsp_ready = 1'b0;
    hif_snp_data_sent_valid = 1'b0;
    hif_snp_data_sent_idx = '0;
    trk_snp_grant_valid = 1'b0;
    trk_snp_grant_opcode = '0;
    trk_snp_grant_line = '0;
    trk_snp_link_valid = '0;
    trk_snp_link = '0;
    trk_snp_next_idx = '0;
    trk_snp_done_valid = '0;
    trk_snp_done_idx = '0;
    trk_snp_fill_valid = '0;
    trk_snp_fill_idx = '0;
    for (int unsigned line = 0; line < LinePool; line++) begin
      line_pool[line] = line_addr_t'({$urandom(), $urandom()});
      line_pool[line][0] = line[0];
    end
    set_phase(PHASE_NORMAL);
    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    apply_reset(3);

    phase_cycles = CYCLES / 10;
    for (int unsigned round = 0; round < 2; round++) begin
      set_phase(PHASE_NORMAL);
      repeat (phase_cycles) step();
      set_phase(PHASE_ONE_BANK);
      repeat (phase_cycles / 2) step();
      set_phase(PHASE_CREDIT_STALL);
      repeat (phase_cycles) step();
      drain(4000);
      set_phase(PHASE_VIOLATIONS);
      repeat (phase_cycles) step();
      drain(4000);
      leak_check();

      // Reset in mid-traffic
      set_phase(PHASE_CREDIT_STALL);
      repeat ($urandom_range(200, 600)) step();
      $display("cycle %0d: reset with %0d snoops live", cycle, live.size());
      apply_reset($urandom_range(1, 5));
      set_phase(PHASE_NORMAL);
      repeat (phase_cycles) step();
      drain(4000);
      leak_check();
    end

    $display("accepted %0d, answered %0d, data %0d (%0d before the response)", accepted,
             answered_count, data_count, data_before_response);
    $display("violations: %0d conflicts, %0d unknown opcodes, %0d grants; %0d saturated latencies",
             conflicts, bad_opcodes, grant_violations, saturated_latencies);
    $display("%0d cycles with every entry in use, %0d resets", full_cycles, resets);
    check(conflicts > 0 && bad_opcodes > 0 && grant_violations > 0, "a violation kind never ran");
    $display("%0d credits returned, %0d cycles with a credit backlog, %0d long ingress waits",
             credits_returned, credit_backlogs, long_waits);
    check(saturated_latencies > 0 && full_cycles > 0 && data_before_response > 0,
          "a corner case never ran");
    check(credit_backlogs > 0 && long_waits > 0, "a credit or age corner case never ran");
    $display("%0d deferred snoops (%0d performed, %0d before their response), %0d successor reads",
             deferred_count, performed_count, performed_first, reads_checked);
    $display("longest deferred list %0d, %0d snoops folded into a fill", longest_list,
             folded_count);
    check(performed_first > 0 && reads_checked > 100 && folded_count > 100,
          "a deferred snoop case never ran");
    check(longest_list > 4, "no line kept more than four deferred snoops");
    $display("%0d responses left while a younger snoop was already resolved",
             younger_resolved_waits);
    check(younger_resolved_waits > 0, "no resolved snoop waited behind an older one");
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
