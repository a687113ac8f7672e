// Control unit testbench

module chx_ctrl_tb;
  import chx_pkg::*;

  parameter int unsigned DRAINS = 8;
  parameter int unsigned WATCHDOG_CYCLES = 400000;

  localparam int unsigned VioSources = 4;
  localparam int unsigned WalkOps = BANK_SETS * WAYS;
  localparam int unsigned ModeDoneBit = IRQ_MODE_DONE;
  localparam int unsigned FlushDoneBit = IRQ_FLUSH_DONE;

  logic clk;
  logic rst_n;

  // DUT ports
  apb_req_t apb_req;
  apb_rsp_t apb_rsp;
  logic irq;
  cfg_t cfg;
  logic link_ready;
  logic drain_active;
  line_range_t [1:0] drain_range;
  logic axi_idle;
  logic trk_range_busy;
  logic trk_evict_busy;
  logic evb_busy;
  logic evict_snapshot;
  logic [BANKS-1:0] walk_valid;
  walk_op_t [BANKS-1:0] walk_op;
  logic [BANKS-1:0] walk_ready;
  logic [BANKS-1:0] walk_done_valid;
  logic [BANKS-1:0] walk_retry;
  violation_t [VioSources-1:0] vio_in;
  stat_events_t [BANKS-1:0] bank_stat;
  stat_events_t trk_stat;
  stat_events_t snp_stat;
  stat_events_t evb_stat;
  logic latency_valid;
  logic [7:0] latency;

  chx_ctrl u_dut (
      .clk_i                     (clk),
      .rst_ni                    (rst_n),
      .apb_req_i                 (apb_req),
      .apb_rsp_o                 (apb_rsp),
      .irq_o                     (irq),
      .cfg_o                     (cfg),
      .link_ready_i              (link_ready),
      .ctl_drain_active_o        (drain_active),
      .ctl_drain_range_o         (drain_range),
      .axi_ctl_idle_i            (axi_idle),
      .trk_ctl_range_busy_i      (trk_range_busy),
      .trk_ctl_evict_busy_i      (trk_evict_busy),
      .evb_ctl_busy_i            (evb_busy),
      .ctl_evict_snapshot_o      (evict_snapshot),
      .ctl_bank_walk_valid_o     (walk_valid),
      .ctl_bank_walk_o           (walk_op),
      .bank_ctl_walk_ready_i     (walk_ready),
      .bank_ctl_walk_done_valid_i(walk_done_valid),
      .bank_ctl_walk_retry_i     (walk_retry),
      .hif_ctl_vio_i             (vio_in[0]),
      .trk_ctl_vio_i             (vio_in[1]),
      .snp_ctl_vio_i             (vio_in[2]),
      .evb_ctl_vio_i             (vio_in[3]),
      .bank_ctl_stat_i           (bank_stat),
      .trk_ctl_stat_i            (trk_stat),
      .snp_ctl_stat_i            (snp_stat),
      .snp_ctl_latency_valid_i   (latency_valid),
      .snp_ctl_latency_i         (latency),
      .evb_ctl_stat_i            (evb_stat)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  int unsigned errors;
  longint unsigned cycle_count;

  task automatic check(bit condition, string message);
    if (!condition) begin
      errors++;
      if (errors <= 20) $error("%s at %0t", message, $time);
    end
  endtask

  // Reference register state
  logic ref_discard;
  logic [1:0] ref_clean;
  logic [1:0] ref_default_mode;
  region_t ref_regions[REGIONS];
  logic [2:0] ref_irq_enable;
  logic [2:0] ref_irq_status;
  logic [4:0] ref_target;
  logic [31:0] ref_next_base_lo;
  logic [31:0] ref_next_base_hi;
  logic [31:0] ref_next_limit_lo;
  logic [31:0] ref_next_limit_hi;
  logic [2:0] ref_next_mode;
  violation_t ref_vlog[$];
  longint unsigned ref_overflow;
  longint unsigned ref_stat[STATS];

  // Environment controls
  bit vio_enable;
  int vio_percent;
  bit stat_enable;
  int retry_percent;
  localparam int unsigned SettleCycles = 4;
  bit quiet_seen;
  longint unsigned drain_start_cycle;
  longint unsigned last_walk_answer;
  longint unsigned first_walk_cycle;
  bit walk_seen;
  int done_count[BANKS][WalkOps];
  int retries_seen;
  int evictions_started;
  int violations_generated;
  int queue_lost;
  int axi_busy_timer;
  int range_busy_timer;
  longint unsigned last_walk_evict_end;
  longint unsigned last_member_end;
  int snapshots_seen;
  int background_evictions;
  bit trk_busy_q;
  bit drain_active_q;

  function automatic void clear_reference();
    ref_discard = 1'b0;
    ref_clean = CLEAN_SILENT;
    ref_default_mode = MODE_WB;
    for (int unsigned index = 0; index < REGIONS; index++) ref_regions[index] = '0;
    ref_irq_enable = '0;
    ref_irq_status = '0;
    ref_target = '0;
    ref_next_base_lo = '0;
    ref_next_base_hi = '0;
    ref_next_limit_lo = '0;
    ref_next_limit_hi = '0;
    ref_next_mode = '0;
    ref_vlog.delete();
    ref_overflow = 0;
    queue_lost = 0;
    for (int unsigned stat = 0; stat < STATS; stat++) ref_stat[stat] = 0;
  endfunction

  function automatic logic [31:0] geometry_value();
    logic [31:0] value;
    value[7:0]   = 8'(WAYS);
    value[15:8]  = 8'($clog2(SETS));
    value[23:16] = 8'(TRK_ENTRIES);
    value[31:24] = 8'(SNP_ENTRIES);
    return value;
  endfunction

  function automatic line_addr_t staged_line(logic [31:0] low, logic [31:0] high);
    logic [ADDR_W-1:0] byte_address;
    byte_address = {high[ADDR_W-33:0], low};
    return byte_address[ADDR_W-1:LINE_OFFSET_W];
  endfunction

  // Expected read value and access kind of an address: 0 undefined, 1 read-only, 2 read-write
  function automatic int describe(logic [11:0] address, output logic [31:0] value);
    value = '0;
    if (address[1:0] != 0) return 0;
    if (address >= REG_REGION_BASE && address < REG_REGION_BASE + REGIONS * REG_REGION_STRIDE) begin
      int unsigned index = (address - REG_REGION_BASE) / REG_REGION_STRIDE;
      int unsigned offset = (address - REG_REGION_BASE) % REG_REGION_STRIDE;
      logic [ADDR_W-1:0] base_byte = {ref_regions[index].base, 6'b0};
      logic [ADDR_W-1:0] limit_byte = {ref_regions[index].limit, 6'b0};
      case (offset)
        0: value = base_byte[31:0];
        4: value = 32'(base_byte[ADDR_W-1:32]);
        8: value = limit_byte[31:0];
        12: value = 32'(limit_byte[ADDR_W-1:32]);
        16: value = {29'b0, ref_regions[index].valid, ref_regions[index].mode};
        default: return 0;
      endcase
      return 1;
    end
    if (address >= REG_STAT_BASE && address < REG_STAT_BASE + 4 * STATS) begin
      value = ref_stat[(address-REG_STAT_BASE)/4][31:0];
      return 1;
    end
    case (address)
      REG_ID: begin
        value = CHX_ID_VALUE;
        return 1;
      end
      REG_GEOMETRY: begin
        value = geometry_value();
        return 1;
      end
      REG_CTRL: begin
        value = {29'b0, ref_clean, ref_discard};
        return 2;
      end
      REG_STATUS: begin
        value = {29'b0, 1'b0, 1'b0, link_ready};
        return 1;
      end
      REG_IRQ_STATUS: begin
        value = {29'b0, ref_irq_status};
        return 2;
      end
      REG_IRQ_ENABLE: begin
        value = {29'b0, ref_irq_enable};
        return 2;
      end
      REG_CMD: return 2;
      REG_CMD_TARGET: begin
        value = {27'b0, ref_target};
        return 2;
      end
      REG_NEXT_BASE_LO: begin
        value = ref_next_base_lo;
        return 2;
      end
      REG_NEXT_BASE_HI: begin
        value = ref_next_base_hi;
        return 2;
      end
      REG_NEXT_LIMIT_LO: begin
        value = ref_next_limit_lo;
        return 2;
      end
      REG_NEXT_LIMIT_HI: begin
        value = ref_next_limit_hi;
        return 2;
      end
      REG_NEXT_MODE: begin
        value = {29'b0, ref_next_mode};
        return 2;
      end
      REG_VLOG_COUNT: begin
        value = ref_vlog.size();
        return 1;
      end
      REG_VLOG_OVERFLOW: begin
        value = ref_overflow[31:0];
        return 2;
      end
      REG_VLOG_POP: return 2;
      REG_VLOG_INFO: begin
        if (ref_vlog.size() > 0) begin
          value[2:0] = ref_vlog[0].kind;
          value[5:3] = ref_vlog[0].channel;
          value[9:6] = ref_vlog[0].opcode;
          value[17:10] = ref_vlog[0].tag;
          value[18] = ref_vlog[0].line_valid;
        end
        return 1;
      end
      REG_VLOG_ADDR_LO: begin
        if (ref_vlog.size() > 0) value = {ref_vlog[0].line[25:0], 6'b0};
        return 1;
      end
      REG_VLOG_ADDR_HI: begin
        if (ref_vlog.size() > 0) value = 32'(ref_vlog[0].line[39:26]);
        return 1;
      end
      default: return 0;
    endcase
  endfunction

  // Apply a write that the reference accepts, return whether it should be refused
  function automatic bit reference_write(logic [11:0] address, logic [31:0] data);
    logic [31:0] value;
    int kind;
    kind = describe(address, value);
    if (kind != 2) return 1'b1;
    case (address)
      REG_CTRL: begin
        if (data[2:1] == 2'd3) return 1'b1;
        ref_discard = data[0];
        ref_clean   = data[2:1];
      end
      REG_IRQ_STATUS: ref_irq_status &= ~data[2:0];
      REG_IRQ_ENABLE: ref_irq_enable = data[2:0];
      REG_CMD: if (data[0] && data[1]) return 1'b1;
      REG_CMD_TARGET: ref_target = data[4:0];
      REG_NEXT_BASE_LO: ref_next_base_lo = {data[31:6], 6'b0};
      REG_NEXT_BASE_HI: ref_next_base_hi = {18'b0, data[13:0]};
      REG_NEXT_LIMIT_LO: ref_next_limit_lo = {data[31:6], 6'b0};
      REG_NEXT_LIMIT_HI: ref_next_limit_hi = {18'b0, data[13:0]};
      REG_NEXT_MODE: begin
        if (data[1:0] == 2'd3) return 1'b1;
        ref_next_mode = data[2:0];
      end
      REG_VLOG_OVERFLOW: ref_overflow = 0;
      REG_VLOG_POP: if (data[0] && ref_vlog.size() > 0) void'(ref_vlog.pop_front());
      default: ;
    endcase
    return 1'b0;
  endfunction

  // APB master, one wait state expected
  task automatic apb_transfer(logic [11:0] address, bit write, logic [31:0] write_data,
                              output logic [31:0] read_data, output bit error);
    apb_req.psel = 1'b1;
    apb_req.penable = 1'b0;
    apb_req.pwrite = write;
    apb_req.paddr = address;
    apb_req.pwdata = write ? write_data : 32'($urandom());
    apb_req.pstrb = write ? 4'hf : 4'h0;
    apb_req.pprot = 3'($urandom());
    @(negedge clk);
    apb_req.penable = 1'b1;
    #1;
    check(!apb_rsp.pready, "pready without the wait state");
    @(negedge clk);
    check(apb_rsp.pready, "pready missing after one wait state");
    read_data = apb_rsp.prdata;
    error = apb_rsp.pslverr;
    @(negedge clk);
    apb_req = '0;
    check(!apb_rsp.pready, "pready outside a transfer");
  endtask

  task automatic reg_read(logic [11:0] address, output logic [31:0] data, output bit error);
    apb_transfer(address, 1'b0, '0, data, error);
  endtask

  task automatic reg_write(logic [11:0] address, logic [31:0] data, output bit error);
    logic [31:0] unused_data;
    apb_transfer(address, 1'b1, data, unused_data, error);
  endtask

  // Read and compare with the reference
  task automatic read_check(logic [11:0] address);
    logic [31:0] expected;
    logic [31:0] data;
    bit error;
    int kind;
    kind = describe(address, expected);
    reg_read(address, data, error);
    check(error == (kind == 0), $sformatf("read of %03h: pslverr %0d", address, error));
    if (kind != 0) begin
      check(data == expected, $sformatf("read of %03h: %08h, expected %08h", address, data, expected
            ));
    end
  endtask

  task automatic write_check(logic [11:0] address, logic [31:0] data);
    bit error;
    bit refused;
    refused = reference_write(address, data);
    reg_write(address, data, error);
    check(error == refused, $sformatf(
          "write of %03h: pslverr %0d, expected %0d", address, error, refused));
  endtask

  // Environment: violations, statistics, idle and busy inputs, bank walk answers
  typedef struct {
    int bank_op;
    longint unsigned due;
  } walk_answer_t;

  walk_answer_t walk_pending[BANKS][$];

  // Evictions in the tracker and the victim buffer, live from start to before finish. Members of
  // the snapshot are held until they finish.
  typedef struct {
    longint unsigned start;
    longint unsigned finish;
    bit from_walk;
    bit member;
  } evict_model_t;

  evict_model_t evictions[$];

  function automatic bit evict_live(evict_model_t eviction, longint unsigned cycle);
    return (eviction.start <= cycle) && (cycle < eviction.finish);
  endfunction

  function automatic void start_eviction(bit from_walk, int unsigned length);
    evict_model_t eviction;
    eviction.start = cycle_count + 1;
    eviction.finish = cycle_count + 1 + length;
    eviction.from_walk = from_walk;
    eviction.member = 1'b0;
    evictions.push_back(eviction);
    if (from_walk && eviction.finish > last_walk_evict_end) last_walk_evict_end = eviction.finish;
  endfunction
  int stray_seed = 1;

  task automatic drive_environment();
    // Violations and their reference log
    begin
      int room;
      int logged;
      room   = VLOG_ENTRIES - ref_vlog.size();
      logged = 0;
      for (int unsigned source = 0; source < VioSources; source++) begin
        vio_in[source] = '0;
        if (vio_enable && $urandom_range(1, 100) <= vio_percent) begin
          vio_in[source].valid = 1'b1;
          vio_in[source].kind = vio_type_e'($urandom_range(0, 6));
          vio_in[source].channel = channel_e'($urandom_range(0, 5));
          vio_in[source].opcode = 4'($urandom());
          vio_in[source].tag = 8'($urandom());
          vio_in[source].line_valid = 1'($urandom());
          vio_in[source].line = {$urandom(), $urandom()};
          ref_stat[STAT_VIOLATION]++;
          violations_generated++;
          ref_irq_status[IRQ_VIOLATION] = 1'b1;
          if (logged < room) begin
            ref_vlog.push_back(vio_in[source]);
            logged++;
          end else begin
            ref_overflow++;
          end
        end

        // Reports a queue before the log dropped count as lost violations
        if (vio_enable && $urandom_range(1, 400) <= vio_percent) begin
          vio_in[source].lost = 2'($urandom_range(1, 3));
          ref_stat[STAT_VIOLATION] += vio_in[source].lost;
          ref_overflow += vio_in[source].lost;
          violations_generated += vio_in[source].lost;
          queue_lost += vio_in[source].lost;
          ref_irq_status[IRQ_VIOLATION] = 1'b1;
        end
      end
    end

    // Statistic pulses
    for (int unsigned bank = 0; bank < BANKS; bank++) bank_stat[bank] = '0;
    trk_stat = '0;
    snp_stat = '0;
    evb_stat = '0;
    latency_valid = 1'b0;
    latency = 8'($urandom());
    if (stat_enable) begin
      for (int unsigned bank = 0; bank < BANKS; bank++) bank_stat[bank] = STATS'($urandom());
      trk_stat = STATS'($urandom());
      snp_stat = STATS'($urandom());
      evb_stat = STATS'($urandom());
      latency_valid = ($urandom_range(0, 3) == 0);
      latency = ($urandom_range(0, 50) == 0) ? 8'($urandom()) : 8'($urandom_range(0, 60));
      for (int unsigned stat = 0; stat < STATS; stat++) begin
        if (stat == STAT_SNOOP_MAX_LAT || stat == STAT_VIOLATION) continue;
        ref_stat[stat] += bank_stat[0][stat] + bank_stat[1][stat] + trk_stat[stat] +
            snp_stat[stat] + evb_stat[stat];
      end
      if (latency_valid && latency > ref_stat[STAT_SNOOP_MAX_LAT]) begin
        ref_stat[STAT_SNOOP_MAX_LAT] = latency;
      end
    end

    // Neighbours react to the drain one cycle late, as registered units do
    if (drain_active && !drain_active_q) begin
      drain_start_cycle = cycle_count;
      quiet_seen = 1'b0;
      axi_busy_timer = $urandom_range(0, 40);
      range_busy_timer = $urandom_range(0, 60);
    end
    drain_active_q = drain_active;
    axi_idle = (axi_busy_timer == 0) && ($urandom_range(0, 9) != 0 || !drain_active);
    trk_range_busy = (range_busy_timer > 0) || ($urandom_range(0, 9) == 0 && !drain_active);
    if (axi_busy_timer > 0) axi_busy_timer--;
    if (range_busy_timer > 0) range_busy_timer--;
    if (drain_active && axi_idle && !trk_range_busy &&
        cycle_count >= drain_start_cycle + SettleCycles) begin
      quiet_seen = 1'b1;
    end
    // Unit busy covers the snapshot members, a cycle later in the tracker
    begin
      bit members_live = 1'b0;
      foreach (evictions[index]) members_live |= evictions[index].member;
      trk_evict_busy = trk_busy_q;
      evb_busy = members_live;
      trk_busy_q = members_live;
      if (evict_snapshot) begin
        check(drain_active, "eviction snapshot outside a drain");
        snapshots_seen++;
      end
      foreach (evictions[index]) begin
        if (evict_snapshot) evictions[index].member = evict_live(evictions[index], cycle_count);
        evictions[index].member &= evict_live(evictions[index], cycle_count + 1);
        if (evict_snapshot && evictions[index].member &&
            evictions[index].finish > last_member_end) begin
          last_member_end = evictions[index].finish;
        end
      end
      evictions = evictions.find(eviction) with (eviction.finish > cycle_count + 1);
    end

    // Traffic elsewhere keeps evictions open through the whole drain
    if (drain_active && $urandom_range(0, 9) == 0) begin
      start_eviction(1'b0, $urandom_range(1, 200));
      background_evictions++;
    end

    // Walk answers in order, some of them retries
    for (int unsigned bank = 0; bank < BANKS; bank++) begin
      walk_done_valid[bank] = 1'b0;
      walk_retry[bank] = 1'b0;
      if (walk_pending[bank].size() > 0 && walk_pending[bank][0].due <= cycle_count) begin
        walk_answer_t answer = walk_pending[bank].pop_front();
        if ($urandom_range(1, 100) <= retry_percent) begin
          walk_retry[bank] = 1'b1;
          walk_done_valid[bank] = 1'b1;
          retries_seen++;
        end else begin
          walk_done_valid[bank] = 1'b1;
          done_count[bank][answer.bank_op]++;
          last_walk_answer = cycle_count;
          if ($urandom_range(0, 99) < 3) begin
            start_eviction(1'b1, $urandom_range(5, 80));
            evictions_started++;
          end
        end
      end else begin
        // Raise retry without an answer, which the walker must ignore. A stream of its own keeps
        // the other stimulus as it was.
        walk_retry[bank] = (($random(stray_seed) & 32'hff) < 32'(retry_percent * 2));
      end
      walk_ready[bank] = ($urandom_range(0, 3) != 0);
    end
  endtask

  // Accepted walk ops, sampled after the inputs settle
  task automatic sample_walks();
    for (int unsigned bank = 0; bank < BANKS; bank++) begin
      if (walk_valid[bank]) begin
        check(drain_active, "walk op outside a drain");
        if (!walk_seen) begin
          walk_seen = 1'b1;
          first_walk_cycle = cycle_count;
          check(quiet_seen, "walk began before the port was idle and the tracker range quiet");
        end
      end
      if (walk_valid[bank] && walk_ready[bank]) begin
        walk_answer_t answer;
        answer.bank_op = {walk_op[bank].set, walk_op[bank].way};
        answer.due = cycle_count + $urandom_range(2, 6);
        if (walk_pending[bank].size() > 0 && walk_pending[bank][$].due > answer.due) begin
          answer.due = walk_pending[bank][$].due;
        end
        walk_pending[bank].push_back(answer);
      end
    end
  endtask

  // A violation in the cycle a write reaches its access phase, for the set-over-clear case
  bit inject_on_access;
  initial begin
    inject_on_access = 1'b0;
    forever begin
      @(negedge clk);
      #1;
      if (rst_n && inject_on_access && apb_req.psel && apb_req.penable && !apb_rsp.pready) begin
        vio_in[0] = '0;
        vio_in[0].valid = 1'b1;
        vio_in[0].kind = VIO_BAD_OPCODE;
        vio_in[0].channel = CH_H2D_REQ;
        ref_stat[STAT_VIOLATION]++;
        ref_irq_status[IRQ_VIOLATION] = 1'b1;
        if (ref_vlog.size() < VLOG_ENTRIES) ref_vlog.push_back(vio_in[0]);
        else ref_overflow++;
        inject_on_access = 1'b0;
      end
    end
  end

  // Every cycle: drive at the falling edge, sample once the inputs settle
  initial begin
    cycle_count = 0;
    forever begin
      @(negedge clk);
      cycle_count++;
      if (rst_n) begin
        drive_environment();
        #2;
        sample_walks();
      end
    end
  end

  // Scenario steps
  task automatic apply_reset(int unsigned length);
    rst_n = 1'b0;
    apb_req = '0;
    vio_in = '0;
    bank_stat = '0;
    trk_stat = '0;
    snp_stat = '0;
    evb_stat = '0;
    latency_valid = 1'b0;
    latency = '0;
    axi_idle = 1'b1;
    trk_range_busy = 1'b0;
    trk_evict_busy = 1'b0;
    evb_busy = 1'b0;
    walk_ready = '0;
    walk_done_valid = '0;
    walk_retry = '0;
    axi_busy_timer = 0;
    range_busy_timer = 0;
    evictions.delete();
    trk_busy_q = 1'b0;
    drain_active_q = 1'b0;
    for (int unsigned bank = 0; bank < BANKS; bank++) walk_pending[bank].delete();
    clear_reference();
    repeat (length) begin
      @(negedge clk);
      check(!apb_rsp.pready && !irq && !drain_active && walk_valid == '0, "outputs in reset");
    end
    rst_n = 1'b1;
  endtask

  task automatic check_cfg();
    check(cfg.discard_enable == ref_discard, "cfg discard differs");
    check(cfg.clean_policy == ref_clean, "cfg clean policy differs");
    check(cfg.default_mode == ref_default_mode, "cfg default mode differs");
    for (int unsigned index = 0; index < REGIONS; index++) begin
      check(cfg.regions[index] == ref_regions[index], $sformatf("cfg region %0d differs", index));
    end
  endtask

  task automatic check_all_registers();
    for (int unsigned address = 0; address < 12'h040; address += 4) read_check(12'(address));
    for (int unsigned address = 12'h040; address < 12'h060; address += 4) begin
      read_check(12'(address));
    end
    for (int unsigned stat = 0; stat < 16; stat++) read_check(12'(REG_STAT_BASE + 4 * stat));
    for (
        int unsigned address = REG_REGION_BASE; address < REG_REGION_BASE + 12'h220; address += 4
    ) begin
      read_check(12'(address));
    end
  endtask

  // Access types over the whole map
  task automatic sweep_access_types();
    logic [31:0] expected;
    logic [31:0] data;
    bit error;
    int kind;
    $display("access types: every word address, writes to read-only and undefined ones");
    for (int unsigned address = 0; address < 4096; address += 4) begin
      kind = describe(12'(address), expected);
      if (address == REG_CMD || address == REG_VLOG_POP || address == REG_IRQ_STATUS) continue;
      if (kind == 2) begin
        write_check(12'(address), $urandom());
        write_check(12'(address), $urandom());
        read_check(12'(address));
      end else begin
        write_check(12'(address), $urandom());
        read_check(12'(address));
      end
    end
    for (int unsigned trial = 0; trial < 50; trial++) begin
      logic [11:0] address = 12'($urandom()) | 12'd1 << $urandom_range(0, 1);
      write_check(address, $urandom());
      reg_read(address, data, error);
      check(error, "unaligned read without pslverr");
    end
    check_cfg();
  endtask

  // Violation log with overflow and interrupt
  task automatic exercise_vlog();
    logic [31:0] data;
    bit error;
    $display("violation log: bursts, overflow, pop and clear");
    write_check(REG_IRQ_ENABLE, 32'h7);
    for (int unsigned round = 0; round < 6; round++) begin
      vio_percent = (round % 2 == 0) ? 5 : 60;
      violations_generated = 0;
      vio_enable = 1'b1;
      repeat ($urandom_range(3, 40)) @(negedge clk);
      vio_enable = 1'b0;
      repeat (3) @(negedge clk);
      check(irq == (violations_generated > 0), "interrupt differs after violations");
      read_check(REG_VLOG_COUNT);
      read_check(REG_VLOG_OVERFLOW);
      read_check(REG_STAT_BASE + 4 * STAT_VIOLATION);
      repeat ($urandom_range(
          1, 20
      )) begin
        read_check(REG_VLOG_INFO);
        read_check(REG_VLOG_ADDR_LO);
        read_check(REG_VLOG_ADDR_HI);
        write_check(REG_VLOG_POP, 32'($urandom_range(0, 3)));
      end
      reg_read(REG_IRQ_STATUS, data, error);
      check(data[IRQ_VIOLATION] == (violations_generated > 0),
            "violation interrupt status differs");
      write_check(REG_IRQ_STATUS, 32'h1 << IRQ_VIOLATION);
      if (round == 3) write_check(REG_VLOG_OVERFLOW, $urandom());
      repeat (2) @(negedge clk);
      check(!irq, "interrupt still high after clearing");
    end
    // A new violation wins over a clear in the same cycle
    inject_on_access = 1'b1;
    write_check(REG_IRQ_STATUS, 32'h7);
    repeat (2) @(negedge clk);
    read_check(REG_IRQ_STATUS);
    write_check(REG_IRQ_STATUS, 32'h7);
    while (ref_vlog.size() > 0) write_check(REG_VLOG_POP, 32'h1);
    read_check(REG_VLOG_COUNT);
    read_check(REG_VLOG_INFO);
    check(ref_overflow > 0, "the log never overflowed");
    check(queue_lost > 0, "no report was lost before the log");
    write_check(REG_IRQ_ENABLE, 32'h0);
  endtask

  // Counters against the sum of the pulses
  task automatic exercise_stats();
    $display("statistics: random pulses from every source");
    stat_enable = 1'b1;
    repeat (2000) @(negedge clk);
    stat_enable = 1'b0;
    repeat (3) @(negedge clk);
    for (int unsigned stat = 0; stat < STATS; stat++) read_check(12'(REG_STAT_BASE + 4 * stat));
  endtask

  // One mode change or flush, with the neighbours answering at random
  task automatic run_drain(bit flush, bit to_default, int unsigned entry, bit check_busy_ignored);
    logic [31:0] data;
    bit error;
    line_range_t expected_old;
    line_range_t expected_new;
    region_t new_region;
    longint unsigned start_cycle;
    longint unsigned switch_cycle;
    bit switch_seen;
    line_range_t full_range;
    line_range_t empty_range;
    full_range.base   = '0;
    full_range.limit  = '1;
    empty_range.base  = '1;
    empty_range.limit = '0;

    // Stage the new region
    if (!flush) begin
      logic [31:0] base_hi = $urandom_range(0, 3);
      logic [31:0] limit_hi = base_hi + $urandom_range(0, 1);
      write_check(REG_NEXT_BASE_LO, $urandom());
      write_check(REG_NEXT_BASE_HI, base_hi);
      write_check(REG_NEXT_LIMIT_LO, $urandom());
      write_check(REG_NEXT_LIMIT_HI, limit_hi);
      write_check(REG_NEXT_MODE, {29'b0, 1'($urandom_range(0, 4) != 0), 2'($urandom_range(0, 2))});
      write_check(REG_CMD_TARGET, {27'b0, to_default, 4'(entry)});
    end

    new_region.valid = ref_next_mode[2];
    new_region.mode  = region_mode_e'(ref_next_mode[1:0]);
    new_region.base  = staged_line(ref_next_base_lo, ref_next_base_hi);
    new_region.limit = staged_line(ref_next_limit_lo, ref_next_limit_hi);
    if (flush || to_default) begin
      expected_old = full_range;
      expected_new = full_range;
    end else begin
      expected_old = empty_range;
      expected_new = empty_range;
      if (ref_regions[entry].valid) begin
        expected_old.base  = ref_regions[entry].base;
        expected_old.limit = ref_regions[entry].limit;
      end
      if (new_region.valid) begin
        expected_new.base  = new_region.base;
        expected_new.limit = new_region.limit;
      end
    end

    for (int unsigned bank = 0; bank < BANKS; bank++) begin
      for (int unsigned op = 0; op < WalkOps; op++) done_count[bank][op] = 0;
    end
    walk_seen = 1'b0;
    retries_seen = 0;
    retry_percent = $urandom_range(0, 30);
    write_check(REG_IRQ_ENABLE, 32'h7);
    last_member_end = 0;
    snapshots_seen = 0;
    write_check(REG_CMD, flush ? 32'h2 : 32'h1);
    start_cycle = cycle_count;
    check(drain_active, "drain not active after the command");
    check(drain_range[0] == expected_old && drain_range[1] == expected_new, "drain ranges differ");
    reg_read(REG_STATUS, data, error);
    check(data[1] == !flush && data[2] == flush, "status does not show the drain");

    // Commands while busy are ignored
    if (check_busy_ignored) begin
      write_check(REG_CMD, flush ? 32'h1 : 32'h2);
      reg_read(REG_STATUS, data, error);
      check(data[1] == !flush && data[2] == flush, "a command while busy changed the drain");
      write_check(REG_NEXT_MODE, 32'h0);
      write_check(REG_CMD_TARGET, 32'h0);
    end

    // Wait for the end, watching the configuration change inside the drain
    switch_seen = 1'b0;
    while (drain_active) begin
      @(negedge clk);
      check(drain_range[0] == expected_old && drain_range[1] == expected_new,
            "drain ranges changed during the drain");
      if (!switch_seen && !flush) begin
        bit changed = to_default ? (cfg.default_mode != ref_default_mode) :
            (cfg.regions[entry] != ref_regions[entry]);
        if (changed) begin
          switch_seen  = 1'b1;
          switch_cycle = cycle_count;
          check(cycle_count > last_walk_evict_end,
                "configuration switched before the walk's evictions finished");
          check(walk_pending[0].size() == 0 && walk_pending[1].size() == 0,
                "configuration switched with walk ops unanswered");
        end
      end
      check(cycle_count - start_cycle < 50000, "drain did not finish");
      if (cycle_count - start_cycle >= 50000) break;
    end
    check(cycle_count > last_walk_evict_end, "drain ended before the walk's evictions finished");
    check(snapshots_seen > 0, "no eviction snapshot in the drain");
    check((cycle_count <= last_walk_answer + SettleCycles + 8) ||
          (cycle_count <= last_member_end + 8), $sformatf(
          "drain ended %0d cycles after the walk and %0d after the last snapshot member",
          cycle_count - last_walk_answer, cycle_count - last_member_end));
    check(walk_seen, "no walk op seen");
    for (int unsigned bank = 0; bank < BANKS; bank++) begin
      for (int unsigned op = 0; op < WalkOps; op++) begin
        check(done_count[bank][op] == 1, $sformatf(
              "bank %0d walk op %0d answered done %0d times", bank, op, done_count[bank][op]));
      end
    end

    // Reference switch and interrupt
    if (!flush) begin
      check(
          switch_seen || (to_default ? (new_region.mode == ref_default_mode) :
                                         (new_region == ref_regions[entry])),
          "configuration did not switch inside the drain");
      if (to_default) ref_default_mode = new_region.mode;
      else ref_regions[entry] = new_region;
      ref_irq_status[ModeDoneBit] = 1'b1;
    end else begin
      ref_irq_status[FlushDoneBit] = 1'b1;
    end
    @(negedge clk);
    @(negedge clk);
    check(irq, "no interrupt at the end of the drain");
    reg_read(REG_IRQ_STATUS, data, error);
    check(data[2:1] == ref_irq_status[2:1], "done interrupt status differs");
    check_cfg();
    write_check(REG_IRQ_STATUS, 32'h7);
    write_check(REG_IRQ_ENABLE, 32'h0);
    $display("  %s %s%0d: %0d cycles, %0d retries, %0d evictions, %0d elsewhere",
             flush ? "flush" : "mode change", to_default ? "default " : "entry ", entry,
             cycle_count - start_cycle, retries_seen, evictions_started, background_evictions);
  endtask

  // Reset in the middle of a drain, then an access in the first cycle after it
  task automatic reset_in_drain();
    logic [31:0] data;
    bit error;
    $display("reset in the middle of a drain");
    write_check(REG_NEXT_MODE, 32'h5);
    write_check(REG_CMD_TARGET, 32'h3);
    write_check(REG_CMD, 32'h1);
    repeat ($urandom_range(50, 400)) @(negedge clk);
    check(drain_active, "drain ended too early for the reset test");
    apply_reset($urandom_range(1, 3));
    reg_read(REG_STATUS, data, error);
    check(!error && data[2:1] == 2'b00, "status after reset shows a drain");
    check_cfg();
    check_all_registers();
  endtask

  initial begin
    errors = 0;
    vio_enable = 1'b0;
    vio_percent = 0;
    stat_enable = 1'b0;
    retry_percent = 0;
    evictions_started = 0;
    violations_generated = 0;
    quiet_seen = 1'b0;
    drain_start_cycle = 0;
    last_walk_evict_end = 0;
    last_walk_answer = 0;
    last_member_end = 0;
    snapshots_seen = 0;
    background_evictions = 0;
    link_ready = 1'b0;
    $display("chx_ctrl_tb: %0d drains", DRAINS);

    fork
      begin
        repeat (WATCHDOG_CYCLES) @(posedge clk);
        $error("watchdog expired");
        $display("TEST FAILED");
        $finish;
      end
    join_none

    apply_reset(3);

    // Reset values, with an access in the first cycle after reset
    $display("reset values");
    check_cfg();
    check_all_registers();
    link_ready = 1'b1;
    read_check(REG_STATUS);

    sweep_access_types();
    exercise_vlog();
    exercise_stats();

    $display("drains");
    for (int unsigned drain = 0; drain < DRAINS; drain++) begin
      automatic int unsigned kind = $urandom_range(0, 5);
      run_drain(kind == 0, kind == 1, $urandom_range(0, REGIONS - 1), drain % 3 == 0);
    end
    run_drain(1'b1, 1'b0, 0, 1'b1);
    check_all_registers();

    reset_in_drain();
    run_drain(1'b0, 1'b0, 7, 1'b0);

    $display("%0d errors", errors);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

endmodule
