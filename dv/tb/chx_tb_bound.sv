// Accelerator access completion bound

module chx_tb_bound
  import chx_pkg::*;
  import chx_tb_pkg::*;
  import chx_model_dpi_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic    axi_aw_valid_i,
    input logic    axi_aw_ready_i,
    input axi_ax_t axi_aw_i,
    input logic    axi_w_valid_i,
    input logic    axi_w_ready_i,
    input logic    axi_b_valid_i,
    input logic    axi_b_ready_i,
    input axi_b_t  axi_b_i,
    input logic    axi_ar_valid_i,
    input logic    axi_ar_ready_i,
    input axi_ax_t axi_ar_i,
    input logic    axi_r_valid_i,
    input logic    axi_r_ready_i,
    input axi_r_t  axi_r_i,

    input logic      h2d_req_valid_i,
    input h2d_req_t  h2d_req_i,
    input logic      h2d_rsp_valid_i,
    input h2d_rsp_t  h2d_rsp_i,
    input logic      h2d_data_valid_i,
    input h2d_data_t h2d_data_i,
    input logic      d2h_req_valid_i,
    input d2h_req_t  d2h_req_i,
    input logic      link_ready_i,

    input apb_req_t apb_req_i,
    input apb_rsp_t apb_rsp_i,
    input logic     irq_i,

    // Host answer time from the host driver: longest so far, and the oldest request still owed
    // an answer (-1 when none is)
    input longint host_latency_max_i,
    input longint host_oldest_open_i,

    // Longest run without a device-to-host credit while the device has something to send
    input longint host_credit_gap_i
);

  localparam longint TrackerRound = 80 * (TRK_ENTRIES - 1 + 3 + 1);
  localparam longint HostQueue = 700;

  // Resource waits: a waiter waits out at most WaiterTurns turns of the bank, and a new line is
  // held at its bank for at most HeldTurns turns
  localparam longint WaiterTurns = TRK_ENTRIES;
  localparam longint HeldTurns = 321;

  // Entries a direction of a bank gets in a window, with silent clean victims or not
  localparam longint ShareSilent = 25;
  localparam longint ShareClean = 13;

  // Conditions the specification's bound does not cover
  typedef enum int {
    OutsideWData,
    OutsideDrain,
    OutsideIllegalHost,
    OutsideCount
  } outside_e;

  typedef struct {
    bit is_write;
    axi_id_t id;
    addr_t addr;
    int unsigned lines;
    longint line[$];
    longint start;
    longint t0;
    bit started;
    int unsigned beats;
    int unsigned older_lines;
    int unsigned same_line_ops;
    int unsigned line_ops_max;
    longint deferred_start;
    longint stalled_start;
    longint clean_start;
    bit clean_at_open;
    longint outside_start[OutsideCount];
    bit noted;
  } access_t;

  access_t reads_open[AXI_IDS][$];
  access_t writes_open[AXI_IDS][$];

  // Writes still owed W beats, in AW order
  axi_id_t w_order_id[$];
  int unsigned w_order_beats[$];

  // Line operations in flight on each line, and how many lines have each count
  int unsigned line_ops[longint];
  int unsigned line_ops_lines[int unsigned];
  int unsigned line_ops_max;

  // Snoops that met a grant whose data has not arrived
  longint request_line[1<<CQID_W];
  bit request_reads[1<<CQID_W];
  bit request_granted[1<<CQID_W];
  int unsigned granted_lines[longint];
  longint snoops_deferred;

  // Cycles in which RVALID or BVALID waited for its ready (S)
  longint stalled_cycles;

  // Cycles with a clean-victim policy other than silent
  longint clean_cycles;
  bit clean_policy_set;

  // Cycles in which a condition outside the bound held
  longint outside_cycles[OutsideCount];
  bit drain_active;
  bit irq_q;

  // Results
  longint accesses_done;
  longint accesses_checked;
  longint accesses_outside[OutsideCount];
  longint accesses_outside_over[OutsideCount];
  longint slowest_latency = -1;
  access_t slowest_access;
  longint slowest_deferred;
  longint slowest_stalled;
  bit slowest_clean;
  int slowest_outside = -1;
  real closest_ratio = -1.0;
  longint closest_latency;
  longint closest_bound;
  access_t over_access[$];
  longint over_latency[$];
  longint over_deferred[$];
  longint over_stalled[$];
  bit over_clean[$];

  // Access completion bound, in cycles from t0 (the AR handshake, or for a write the later of
  // its AW and its last W beat) to the last R beat or the B
  function automatic longint access_bound(input access_t access, input longint host_latency,
                                          input longint credit_gap, input longint deferred,
                                          input longint stalled, input bit clean);
    longint lines = access.lines;
    longint queued = longint'(access.older_lines) + lines;
    longint joined = access.same_line_ops;
    longint per_line = access.line_ops_max == 0 ? 1 : access.line_ops_max;
    longint round_trip = host_latency + 128 * credit_gap + HostQueue;
    longint turn = 4 * round_trip + (198 + deferred) * TrackerRound + 474;
    longint waiter = WaiterTurns * (turn + 2);
    longint held = HeldTurns * (turn + 2);
    longint window = per_line * (round_trip + 2 * TrackerRound) + deferred * TrackerRound + waiter;
    longint output_wait = access.is_write ? 64 : 64 * lines;
    longint share = clean ? ShareClean : ShareSilent;
    return 100 + 160 * queued + ((queued + share - 1) / share) * window + queued * held + waiter +
        (2 + joined) * round_trip + (3 + 2 * joined + deferred) * TrackerRound + output_wait +
        stalled;
  endfunction

  // Whether a clean-victim policy other than silent was set while the access was open
  function automatic bit clean_during(input access_t access);
    return access.clean_at_open || clean_cycles != access.clean_start;
  endfunction

  function automatic string outside_name(input int which);
    case (which)
      OutsideWData: return "WVALID low with W beats owed";
      OutsideDrain: return "a mode change or flush";
      default: return "an illegal host";
    endcase
  endfunction

  // Strings are chosen with if, because Verilator pads a conditional between literals
  function automatic string describe(input access_t access);
    string kind = "read";
    if (access.is_write) kind = "write";
    return $sformatf("%s ID %0d addr %h (%0d lines)", kind, access.id, access.addr, access.lines);
  endfunction

  // Line of each beat, by the AXI burst rules
  function automatic void burst_lines(input axi_ax_t ax, ref longint line[$]);
    addr_t bytes = addr_t'(1) << ax.size;
    addr_t aligned = (ax.addr / bytes) * bytes;
    addr_t total = bytes * (addr_t'(ax.len) + 1);
    addr_t wrap_base = (ax.addr / total) * total;
    for (int unsigned beat = 0; beat <= ax.len; beat++) begin
      addr_t address;
      if (beat == 0 || ax.burst == AXI_BURST_FIXED) address = ax.addr;
      else if (ax.burst == AXI_BURST_WRAP)
        address = wrap_base + ((aligned + beat * bytes - wrap_base) % total);
      else address = aligned + beat * bytes;
      line.push_back(longint'(address >> LINE_OFFSET_W));
    end
  endfunction

  // Count line operations in flight per line
  task automatic line_op_add(input longint line);
    int unsigned count = line_ops.exists(line) ? line_ops[line] : 0;
    if (count != 0) line_ops_lines[count]--;
    count++;
    line_ops[line] = count;
    line_ops_lines[count] = line_ops_lines.exists(count) ? line_ops_lines[count] + 1 : 1;
    if (count > line_ops_max) begin
      line_ops_max = count;
      for (int id = 0; id < AXI_IDS; id++) begin
        for (int n = 0; n < reads_open[id].size(); n++)
        if (reads_open[id][n].line_ops_max < count) reads_open[id][n].line_ops_max = count;
        for (int n = 0; n < writes_open[id].size(); n++)
        if (writes_open[id][n].line_ops_max < count) writes_open[id][n].line_ops_max = count;
      end
    end
  endtask

  task automatic line_op_remove(input longint line);
    int unsigned count = line_ops[line];
    line_ops_lines[count]--;
    count--;
    if (count == 0) line_ops.delete(line);
    else begin
      line_ops[line] = count;
      line_ops_lines[count]++;
    end
    while (line_ops_max != 0 && line_ops_lines[line_ops_max] == 0) line_ops_max--;
  endtask

  // Older work at t0: line operations of the same direction, and of either direction on
  // the access's own lines
  task automatic take_t0(ref access_t access);
    bit own[longint];
    foreach (access.line[k]) own[access.line[k]] = 1'b1;
    access.t0 = cycle;
    access.started = 1'b1;
    access.stalled_start = stalled_cycles;
    access.older_lines = 0;
    access.same_line_ops = 0;
    if (access.line_ops_max < line_ops_max) access.line_ops_max = line_ops_max;
    for (int id = 0; id < AXI_IDS; id++) begin
      for (int n = 0; n < reads_open[id].size(); n++) begin
        if (reads_open[id][n].start > access.start ||
            (reads_open[id][n].start == access.start && !access.is_write))
          continue;
        if (!access.is_write) access.older_lines += reads_open[id][n].lines - reads_open[id][n].beats;
        for (int unsigned k = reads_open[id][n].beats; k < reads_open[id][n].lines; k++)
        if (own.exists(reads_open[id][n].line[k])) access.same_line_ops++;
      end
      for (int n = 0; n < writes_open[id].size(); n++) begin
        if (writes_open[id][n].start > access.start ||
            (writes_open[id][n].start == access.start && access.is_write))
          continue;
        if (access.is_write) access.older_lines += writes_open[id][n].lines;
        for (int unsigned k = 0; k < writes_open[id][n].lines; k++)
        if (own.exists(writes_open[id][n].line[k])) access.same_line_ops++;
      end
    end
  endtask

  function automatic bit is_outside(input access_t access, input int which);
    return outside_cycles[which] != access.outside_start[which];
  endfunction

  function automatic int outside_first(input access_t access);
    for (int which = 0; which < OutsideCount; which++) if (is_outside(access, which)) return which;
    return -1;
  endfunction

  // Return whether the access has been noted as over its bound, so that it is noted once. L
  // and C can still grow, so a completed access over its bound is judged again at the end of
  // the test, and an open one is compared with the longest answer so far or the age of the
  // oldest answer still owed.
  function automatic bit judge(input access_t access, input bit complete);
    longint latency;
    longint bound;
    longint latency_used;
    int outside;
    string state;
    string reason;
    if (!access.started) return access.noted;
    latency = cycle - access.t0;
    latency_used = host_latency_max_i;
    if (!complete && host_oldest_open_i >= 0 && cycle - host_oldest_open_i > latency_used)
      latency_used = cycle - host_oldest_open_i;
    bound = access_bound(access, latency_used, host_credit_gap_i,
                         snoops_deferred - access.deferred_start,
                         stalled_cycles - access.stalled_start, clean_during(access));
    outside = outside_first(access);
    if (complete) begin
      accesses_done++;
      if (latency > slowest_latency) begin
        slowest_latency = latency;
        slowest_access = access;
        slowest_deferred = snoops_deferred - access.deferred_start;
        slowest_stalled = stalled_cycles - access.stalled_start;
        slowest_clean = clean_during(access);
        slowest_outside = outside;
      end
      if (outside >= 0) begin
        for (int which = 0; which < OutsideCount; which++)
        if (is_outside(access, which)) begin
          accesses_outside[which]++;
          if (latency > bound) accesses_outside_over[which]++;
        end
      end else begin
        accesses_checked++;
        if (real'(latency) / real'(bound) > closest_ratio) begin
          closest_ratio = real'(latency) / real'(bound);
          closest_latency = latency;
          closest_bound = bound;
        end
      end
    end
    if (latency <= bound) return access.noted;
    if (complete && outside < 0) begin
      over_access.push_back(access);
      over_latency.push_back(latency);
      over_deferred.push_back(snoops_deferred - access.deferred_start);
      over_stalled.push_back(stalled_cycles - access.stalled_start);
      over_clean.push_back(clean_during(access));
    end
    if (access.noted) return 1'b1;
    state = "still open after";
    if (complete) state = "completed after";
    if (outside >= 0) reason = {", not applied with ", outside_name(outside)};
    tb_info($sformatf(
            "access bound: %s from cycle %0d %s %0d cycles, over %0d with L %0d so far%s",
            describe(access),
            access.t0,
            state,
            latency,
            bound,
            latency_used,
            reason
            ));
    return 1'b1;
  endfunction

  // Cycle at which the oldest open access of an ID passes its bound, with L and C so far, or -1
  // when that access has not started
  function automatic longint open_deadline(input bit is_write, input axi_id_t id);
    access_t access;
    longint latency_used = host_latency_max_i;
    if (is_write ? writes_open[id].size() == 0 : reads_open[id].size() == 0) return -1;
    access = is_write ? writes_open[id][0] : reads_open[id][0];
    if (!access.started) return -1;
    if (host_oldest_open_i >= 0 && cycle - host_oldest_open_i > latency_used)
      latency_used = cycle - host_oldest_open_i;
    return access.t0 + access_bound(access, latency_used, host_credit_gap_i,
                                    snoops_deferred - access.deferred_start,
                                    stalled_cycles - access.stalled_start, clean_during(access));
  endfunction

  task automatic judge_open(input int id);
    for (int n = 0; n < reads_open[id].size(); n++)
    reads_open[id][n].noted = judge(reads_open[id][n], 1'b0);
    for (int n = 0; n < writes_open[id].size(); n++)
    writes_open[id][n].noted = judge(writes_open[id][n], 1'b0);
  endtask

  function automatic access_t open_access(input bit is_write, input axi_ax_t ax);
    access_t access;
    access.is_write = is_write;
    access.id = ax.id;
    access.addr = ax.addr;
    burst_lines(ax, access.line);
    access.lines = access.line.size();
    access.start = cycle;
    access.started = 1'b0;
    access.beats = 0;
    access.line_ops_max = 0;
    access.deferred_start = snoops_deferred;
    access.clean_start = clean_cycles;
    access.clean_at_open = clean_policy_set;
    access.noted = 1'b0;
    for (int which = 0; which < OutsideCount; which++)
    access.outside_start[which] = outside_cycles[which];
    return access;
  endfunction

  task automatic clear_all();
    foreach (reads_open[id]) begin
      reads_open[id].delete();
      writes_open[id].delete();
    end
    w_order_id.delete();
    w_order_beats.delete();
    line_ops.delete();
    line_ops_lines.delete();
    line_ops_max = 0;
    foreach (request_granted[cq]) request_granted[cq] = 1'b0;
    granted_lines.delete();
    drain_active = 1'b0;
    clean_policy_set = 1'b0;
  endtask

  // Track the conditions outside the bound
  always @(posedge clk_i) begin
    if (rst_ni) begin
      if (w_order_id.size() != 0 && axi_w_valid_i !== 1'b1) outside_cycles[OutsideWData]++;
      if (drain_active) outside_cycles[OutsideDrain]++;
      if (clean_policy_set) clean_cycles++;
      if (chx_model_stat("host_violations_expected", 0) != 0)
        outside_cycles[OutsideIllegalHost]++;

      // Follow the register accesses that start and end a drain or set the clean-victim field
      if (apb_req_i.psel && apb_req_i.penable && apb_rsp_i.pready && !apb_rsp_i.pslverr) begin
        if (apb_req_i.pwrite && apb_req_i.paddr == REG_CMD && apb_req_i.pwdata[1:0] != 0)
          drain_active = 1'b1;
        if (apb_req_i.pwrite && apb_req_i.paddr == REG_CTRL)
          clean_policy_set = apb_req_i.pwdata[2:1] != 0;
        if (!apb_req_i.pwrite && apb_req_i.paddr == REG_STATUS && apb_rsp_i.prdata[2:1] == 0)
          drain_active = 1'b0;
        if (!apb_req_i.pwrite && apb_req_i.paddr == REG_IRQ_STATUS && apb_rsp_i.prdata[2:1] != 0)
          drain_active = 1'b0;
      end
      if (irq_i === 1'b1 && !irq_q) drain_active = 1'b0;
    end
    irq_q = irq_i === 1'b1;
  end

  // Count the snoops that meet a grant without its data
  always @(posedge clk_i) begin
    if (rst_ni && link_ready_i === 1'b1) begin
      if (h2d_req_valid_i && granted_lines.exists(longint'(h2d_req_i.line))) snoops_deferred++;
      if (d2h_req_valid_i === 1'b1) begin
        automatic int cq = int'(d2h_req_i.cqid);
        if (request_granted[cq]) begin
          granted_lines[request_line[cq]]--;
          if (granted_lines[request_line[cq]] == 0) granted_lines.delete(request_line[cq]);
        end
        request_line[cq] = longint'(d2h_req_i.line);
        request_reads[cq] = d2h_req_i.opcode inside {D2H_RD_SHARED, D2H_RD_OWN};
        request_granted[cq] = 1'b0;
      end
      if (h2d_data_valid_i && request_granted[h2d_data_i.cqid]) begin
        automatic int cq = int'(h2d_data_i.cqid);
        request_granted[cq] = 1'b0;
        granted_lines[request_line[cq]]--;
        if (granted_lines[request_line[cq]] == 0) granted_lines.delete(request_line[cq]);
        request_reads[cq] = 1'b0;
      end else if (h2d_data_valid_i) request_reads[h2d_data_i.cqid] = 1'b0;
      if (h2d_rsp_valid_i && h2d_rsp_i.opcode == H2D_GO && request_reads[h2d_rsp_i.cqid]) begin
        automatic int cq = int'(h2d_rsp_i.cqid);
        request_granted[cq] = 1'b1;
        granted_lines[request_line[cq]] =
            granted_lines.exists(request_line[cq]) ? granted_lines[request_line[cq]] + 1 : 1;
      end
    end else if (!rst_ni || link_ready_i !== 1'b1) begin
      foreach (request_granted[cq]) begin
        request_granted[cq] = 1'b0;
        request_reads[cq] = 1'b0;
      end
      granted_lines.delete();
    end
  end

  // Record handshakes, close accesses at their last R beat or their B
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      clear_all();
    end else begin
      if ((axi_r_valid_i === 1'b1 && axi_r_ready_i !== 1'b1) ||
          (axi_b_valid_i === 1'b1 && axi_b_ready_i !== 1'b1))
        stalled_cycles++;

      if (axi_ar_valid_i === 1'b1 && axi_ar_ready_i === 1'b1) begin
        automatic access_t access = open_access(1'b0, axi_ar_i);
        take_t0(access);
        foreach (access.line[k]) line_op_add(access.line[k]);
        if (access.line_ops_max < line_ops_max) access.line_ops_max = line_ops_max;
        reads_open[axi_ar_i.id].push_back(access);
      end
      if (axi_aw_valid_i === 1'b1 && axi_aw_ready_i === 1'b1) begin
        automatic access_t access = open_access(1'b1, axi_aw_i);
        foreach (access.line[k]) line_op_add(access.line[k]);
        writes_open[axi_aw_i.id].push_back(access);
        w_order_id.push_back(axi_aw_i.id);
        w_order_beats.push_back(int'(axi_aw_i.len) + 1);
      end

      // Start a write's bound at its last W beat
      if (axi_w_valid_i === 1'b1 && axi_w_ready_i === 1'b1 && w_order_id.size() != 0) begin
        w_order_beats[0]--;
        if (w_order_beats[0] == 0) begin
          automatic axi_id_t id = w_order_id.pop_front();
          void'(w_order_beats.pop_front());
          for (int n = 0; n < writes_open[id].size(); n++)
          if (!writes_open[id][n].started) begin
            automatic access_t access = writes_open[id][n];
            take_t0(access);
            writes_open[id][n] = access;
            break;
          end
        end
      end

      if (axi_r_valid_i === 1'b1 && axi_r_ready_i === 1'b1 && reads_open[axi_r_i.id].size() != 0)
      begin
        automatic access_t access = reads_open[axi_r_i.id][0];
        line_op_remove(access.line[access.beats]);
        reads_open[axi_r_i.id][0].beats++;
        if (reads_open[axi_r_i.id][0].beats >= access.lines) begin
          void'(judge(reads_open[axi_r_i.id][0], 1'b1));
          void'(reads_open[axi_r_i.id].pop_front());
        end
      end
      if (axi_b_valid_i === 1'b1 && axi_b_ready_i === 1'b1 && writes_open[axi_b_i.id].size() != 0)
      begin
        automatic access_t access = writes_open[axi_b_i.id][0];
        foreach (access.line[k]) line_op_remove(access.line[k]);
        void'(judge(access, 1'b1));
        void'(writes_open[axi_b_i.id].pop_front());
      end

      // Check the accesses still open every 64 cycles
      if (cycle % 64 == 0) for (int id = 0; id < AXI_IDS; id++) judge_open(id);
    end
  end

  // Judge the accesses over their bound with the final L and C, check what is still open, and
  // print the figures, before the verdict
  task automatic finish();
    longint latency = host_latency_max_i;
    string reason;
    for (int id = 0; id < AXI_IDS; id++) judge_open(id);
    foreach (over_access[n]) begin
      longint bound = access_bound(over_access[n], latency, host_credit_gap_i, over_deferred[n],
                                   over_stalled[n], over_clean[n]);
      if (over_latency[n] > bound)
        tb_error($sformatf(
                 "access bound: %s started in cycle %0d completed after %0d cycles, bound %0d (L %0d, C %0d, Q %0d, J %0d, M %0d, D %0d, S %0d)",
                 describe(over_access[n]),
                 over_access[n].t0,
                 over_latency[n],
                 bound,
                 latency,
                 host_credit_gap_i,
                 over_access[n].older_lines,
                 over_access[n].same_line_ops,
                 over_access[n].line_ops_max,
                 over_deferred[n],
                 over_stalled[n]
                 ));
    end
    for (int id = 0; id < AXI_IDS; id++) begin
      for (int n = 0; n < reads_open[id].size(); n++) check_open(reads_open[id][n]);
      for (int n = 0; n < writes_open[id].size(); n++) check_open(writes_open[id][n]);
    end

    $display("MEASURE host_answer_max_cycles %0d", latency);
    $display("MEASURE credit_gap_max_cycles %0d", host_credit_gap_i);
    if (slowest_latency >= 0) begin
      $display("MEASURE access_latency_max_cycles %0d", slowest_latency);
      $display("MEASURE access_latency_max_bound_cycles %0d",
               access_bound(slowest_access, latency, host_credit_gap_i, slowest_deferred,
                            slowest_stalled, slowest_clean));
      if (slowest_outside >= 0)
        reason = {", outside the bound with ", outside_name(slowest_outside)};
      tb_info($sformatf("access bound: slowest access %s in %0d cycles%s", describe(slowest_access),
                        slowest_latency, reason));
    end
    $display("MEASURE access_bound_checked %0d", accesses_checked);
    if (accesses_checked != 0) begin
      $display("MEASURE access_bound_ratio_max %0.3e", closest_ratio);
      tb_info($sformatf(
              "access bound: %0d of %0d accesses checked, the closest in %0d cycles against %0d",
              accesses_checked,
              accesses_done,
              closest_latency,
              closest_bound
              ));
    end else begin
      tb_info($sformatf("access bound: none of %0d accesses checked", accesses_done));
    end
    for (int which = 0; which < OutsideCount; which++)
    if (accesses_outside[which] != 0)
      tb_info($sformatf(
              "access bound not applied to %0d accesses with %s, %0d of them over the formula",
              accesses_outside[which],
              outside_name(which),
              accesses_outside_over[which]
              ));
  endtask

  // An access still open at the end is over its bound when the bound has passed
  task automatic check_open(input access_t access);
    longint latency = cycle - access.t0;
    longint bound;
    if (!access.started || outside_first(access) >= 0) return;
    bound = access_bound(access, host_latency_max_i, host_credit_gap_i,
                         snoops_deferred - access.deferred_start,
                         stalled_cycles - access.stalled_start, clean_during(access));
    if (latency > bound)
      tb_error($sformatf(
               "access bound: %s started in cycle %0d still open after %0d cycles, bound %0d (L %0d, C %0d)",
               describe(access),
               access.t0,
               latency,
               bound,
               host_latency_max_i,
               host_credit_gap_i
               ));
  endtask

endmodule
