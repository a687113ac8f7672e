// System tests: modes, performance, reset and registers

// This file is read twice. Inside the test dispatch it adds the case items,
// and at module level, after the common tests, it adds the tasks.
`ifndef CHX_TB_TESTS_SYS_CASES
`define CHX_TB_TESTS_SYS_CASES

    "sys_stream_fill_rate": test_sys_fill_rate(MODE_STREAM, SysFillSequential);
    "sys_stream_fill_random": test_sys_fill_rate(MODE_STREAM, SysFillRandom);
    "sys_stream_fill_even_five": test_sys_fill_rate(MODE_STREAM, SysFillEvenFive);
    "sys_wb_fill_rate": test_sys_fill_rate(MODE_WB, SysFillSequential);
    "sys_snoop_latency": test_sys_snoop_latency(SysSnoopBothBanks);
    "sys_snoop_latency_one_bank": test_sys_snoop_latency(SysSnoopOneBank);
    "sys_snoop_latency_one_row": test_sys_snoop_latency(SysSnoopOneRow);
    "sys_hit_per_bank": test_sys_hit_per_bank();
    "sys_same_id_full_set": test_sys_same_id_full_set();
    "sys_merge_rate": test_sys_merge_rate();
    "sys_region_rso": test_sys_region_rso();
    "sys_region_stream": test_sys_region_stream();
    "sys_region_overlap": test_sys_region_overlap();
    "sys_snoop_before_data": test_sys_snoop_before_data();
    "sys_mode_change": test_sys_mode_change();
    "sys_flush": test_sys_flush();
    "sys_reset": test_sys_reset();
    "sys_registers": test_sys_registers();
    "sys_statistics": test_sys_statistics();
    "sys_snpcur_storm": test_sys_snpcur_storm();
    "sys_evict_thrash": test_sys_evict_thrash();

`else

localparam longint SysBase = 40'h00_0200_0000;
localparam int SysWaitLimit = 200000;

// Read patterns of the fill rate tests
typedef enum int {
  SysFillSequential,
  SysFillRandom,
  SysFillEvenFive
} sys_fill_pattern_e;

// Snoop targets of the latency tests
typedef enum int {
  SysSnoopBothBanks,
  SysSnoopOneBank,
  SysSnoopOneRow
} sys_snoop_target_e;

// Region table as software set it
typedef struct {
  bit valid;
  int mode;
  longint base;
  longint limit;
} sys_region_t;

typedef struct {
  longint line;
  longint cycle;
  longint mask;
} sys_event_t;

typedef struct {
  logic [APB_ADDR_W-1:0] addr;
  logic [31:0] reset;
  logic [31:0] mask;
  string name;
} sys_reg_t;

sys_region_t sys_regions[REGIONS];
int sys_default_mode;
bit sys_mode_check;
bit sys_no_forward;
longint sys_cmd_cycle;

// Port monitor state
int sys_req_opcode[TRK_ENTRIES];
longint sys_req_line[TRK_ENTRIES];
longint sys_req_cycle[TRK_ENTRIES];
int sys_req_grant[TRK_ENTRIES];
longint sys_req_data_cycle[TRK_ENTRIES];
longint sys_pull_cycle[TRK_ENTRIES];
longint sys_pull_data_max;
longint sys_line_ops[longint];
int sys_line_last_cqid[longint];
sys_event_t sys_wrinv_events[$];
longint sys_snoop_line[256];
int sys_snoop_opcode[256];
longint sys_snoops_by_opcode[4];
longint sys_evict_data_count;
longint sys_wrinv_data_count;
longint sys_snoop_data_count;
int sys_snoops_open_max;

function automatic int sys_mode_of(input longint line);
  for (int i = 0; i < REGIONS; i++)
  if (sys_regions[i].valid && line >= sys_regions[i].base && line <= sys_regions[i].limit)
    return sys_regions[i].mode;
  return sys_default_mode;
endfunction

function automatic string sys_mode_name(input int mode);
  case (mode)
    MODE_WB: return "write-back";
    MODE_RSO: return "read-shared-only";
    MODE_STREAM: return "streaming";
    default: return "unknown";
  endcase
endfunction

function automatic longint sys_ops(input longint line, input int opcode);
  longint key = line * 8 + longint'(opcode);
  return sys_line_ops.exists(key) ? sys_line_ops[key] : 0;
endfunction

// Requests a region mode forbids
function automatic void sys_check_request_mode(input longint line, input int opcode);
  int mode = sys_mode_of(line);
  bit bad;
  case (mode)
    MODE_WB: bad = opcode == D2H_WR_INV;
    MODE_RSO:
    bad = opcode == D2H_RD_OWN || opcode == D2H_RD_OWN_NO_DATA || opcode == D2H_DIRTY_EVICT ||
    opcode == D2H_CLEAN_EVICT;
    default: bad = opcode != D2H_RD_SHARED && opcode != D2H_WR_INV;
  endcase
  if (bad)
    tb_error($sformatf(
             "request opcode %0d for line %h in a %s region", opcode, line, sys_mode_name(mode)));
endfunction

// Watch the host channels
always @(posedge clk) begin
  if (rst_n) begin
    if (d2h_req_valid === 1'b1) begin
      automatic int cq = int'(d2h_req.cqid);
      automatic longint line = longint'(d2h_req.line);
      sys_req_opcode[cq] = int'(d2h_req.opcode);
      sys_req_line[cq] = line;
      sys_req_cycle[cq] = cycle;
      sys_req_grant[cq] = -1;
      sys_req_data_cycle[cq] = -1;
      sys_line_ops[line*8+longint'(d2h_req.opcode)] = sys_ops(line, int'(d2h_req.opcode)) + 1;
      sys_line_last_cqid[line] = cq;
      if (sys_mode_check) sys_check_request_mode(line, int'(d2h_req.opcode));
    end
    if (h2d_rsp_valid && link_ready) begin
      automatic int cq = int'(h2d_rsp.cqid);
      sys_req_grant[cq] = int'(h2d_rsp.opcode) * 8 + int'(h2d_rsp.state);
      if (h2d_rsp.opcode != H2D_GO) sys_pull_cycle[cq] = cycle;
    end
    if (h2d_data_valid && link_ready) sys_req_data_cycle[h2d_data.cqid] = cycle;
    if (d2h_data_valid === 1'b1 && !d2h_data.is_snoop) begin
      automatic int cq = int'(d2h_data.tag[CQID_W-1:0]);
      if (cycle - sys_pull_cycle[cq] > sys_pull_data_max)
        sys_pull_data_max = cycle - sys_pull_cycle[cq];
      if (sys_req_opcode[cq] == D2H_WR_INV) begin
        sys_wrinv_events.push_back('{sys_req_line[cq], cycle, longint'(d2h_data.mask)});
        sys_wrinv_data_count++;
      end else sys_evict_data_count++;
    end
    if (d2h_data_valid === 1'b1 && d2h_data.is_snoop) sys_snoop_data_count++;
    if (h2d_req_valid && link_ready) begin
      sys_snoop_line[h2d_req.uqid]   = longint'(h2d_req.line);
      sys_snoop_opcode[h2d_req.uqid] = int'(h2d_req.opcode);
      sys_snoops_by_opcode[h2d_req.opcode]++;
    end
    if (host.snoops_open > sys_snoops_open_max) sys_snoops_open_max = host.snoops_open;
    if (sys_no_forward) begin
      if (d2h_rsp_valid === 1'b1 && (d2h_rsp.opcode == RSP_S_FWD_M ||
                                 d2h_rsp.opcode == RSP_I_FWD_M ||
                                 d2h_rsp.opcode == RSP_V_FWD_V))
        tb_error($sformatf(
                 "snoop on line %h answered %0d after the flush, so dirty data stayed",
                 sys_snoop_line[d2h_rsp.uqid],
                 d2h_rsp.opcode
                 ));
      if (d2h_data_valid === 1'b1 && d2h_data.is_snoop)
        tb_error("snoop data sent after the flush, so dirty data stayed");
    end
  end
end

// Model settings of a test, before plusargs
task automatic sys_model(input int peers, input int peer_permille, input int latency_min,
                         input int latency_max, input int go_mix);
  void'(chx_model_set("peers", peers));
  void'(chx_model_set("peer_permille", peer_permille));
  void'(chx_model_set("latency_min", latency_min));
  void'(chx_model_set("latency_max", latency_max));
  void'(chx_model_set("go_mix", go_mix));
endtask

task automatic sys_start();
  logic [APB_DATA_W-1:0] value;
  void'(chx_model_set("snoop_tags", 64));
  void'(chx_model_set("host_tag_bits", HTX_W));
  apply_settings();
  host.model_running = 1'b1;
  tb_info($sformatf("test %s, model seed %0d", test_name, model_seed));
  for (int i = 0; i < REGIONS; i++) sys_regions[i] = '{1'b0, MODE_WB, 0, 0};
  sys_default_mode = MODE_WB;
  reset_dut(20);
  wait_link();
  apb.read(REG_ID, value);
  if (value !== CHX_ID_VALUE)
    tb_error($sformatf("ID register reads %h, expected %h", value, CHX_ID_VALUE));
  apb.write(REG_IRQ_ENABLE, (1 << IRQ_MODE_DONE) | (1 << IRQ_FLUSH_DONE));
endtask

function automatic axi_burst sys_burst(input bit is_write, input longint line, input int len,
                                       input int full_percent, input int id);
  axi_burst burst = new(
      is_write, axi_id_t'(id), addr_t'(line) << LINE_OFFSET_W, len, 6, AXI_BURST_INCR
  );
  if (is_write) fill_write(burst, full_percent);
  return burst;
endfunction

// Random bursts inside lines first..first+count-1, never across 4 KiB
function automatic axi_burst sys_random_burst(input longint first, input int count,
                                              input bit is_write);
  longint line = first + longint'($urandom_range(count - 1));
  int room = 63 - int'(line % 64);
  int left = int'(first + count - 1 - line);
  int len = $urandom_range(3);
  if (len > room) len = room;
  if (len > left) len = left;
  if ($urandom_range(4) == 0) len = 0;
  return sys_burst(is_write, line, len, 60, $urandom_range(AXI_IDS - 1));
endfunction

task automatic sys_traffic(input longint first, input int count, input int total,
                           input int write_percent, input int max_pending);
  for (int i = 0; i < total; i++) begin
    while (axi.pending_count() >= max_pending) @(posedge clk);
    axi.issue(sys_random_burst(first, count, $urandom_range(99) < write_percent));
  end
endtask

task automatic sys_wait_cycles(input int count);
  repeat (count) @(posedge clk);
endtask

// Registers
function automatic logic [31:0] sys_addr_lo(input longint line);
  return 32'(line << LINE_OFFSET_W) & 32'hffff_ffc0;
endfunction

function automatic logic [31:0] sys_addr_hi(input longint line);
  return 32'((line << LINE_OFFSET_W) >> 32) & 32'h3fff;
endfunction

function automatic logic [APB_ADDR_W-1:0] sys_stat_addr(input int index);
  return REG_STAT_BASE + APB_ADDR_W'(4 * index);
endfunction

function automatic logic [APB_ADDR_W-1:0] sys_region_addr(input int index, input int offset);
  return REG_REGION_BASE + APB_ADDR_W'(REG_REGION_STRIDE * index + offset);
endfunction

task automatic sys_expect_reg(input logic [APB_ADDR_W-1:0] addr, input logic [31:0] expected,
                              input logic [31:0] mask, input string what);
  logic [31:0] value;
  apb.read(addr, value);
  if ((value & mask) !== (expected & mask))
    tb_error($sformatf(
             "%s (%h) reads %h, expected %h under mask %h", what, addr, value, expected, mask));
endtask

// Wait for an interrupt, then check and clear its status bit
task automatic sys_wait_irq(input int irq_bit, input int timeout_cycles, output bit done);
  int waited = 0;
  logic [31:0] value;
  while (irq !== 1'b1 && waited < timeout_cycles) begin
    @(posedge clk);
    waited++;
  end
  done = irq === 1'b1;
  if (!done) begin
    tb_error($sformatf("interrupt %0d not raised within %0d cycles", irq_bit, timeout_cycles));
    return;
  end
  apb.read(REG_IRQ_STATUS, value);
  if (!value[irq_bit])
    tb_error($sformatf("irq_o high but IRQ_STATUS %h lacks bit %0d", value, irq_bit));
  apb.write(REG_IRQ_STATUS, 32'(1) << irq_bit);
  apb.read(REG_IRQ_STATUS, value);
  if (value[irq_bit]) tb_error($sformatf("IRQ_STATUS bit %0d not cleared by W1C", irq_bit));
  @(posedge clk);
  if (irq !== 1'b0) tb_error("irq_o still high after its status bit was cleared");
endtask

task automatic sys_stage(input int entry, input longint base, input longint limit, input int mode,
                         input bit valid);
  apb.write(REG_CMD_TARGET, entry < 0 ? 32'h10 : 32'(entry));
  apb.write(REG_NEXT_BASE_LO, sys_addr_lo(base));
  apb.write(REG_NEXT_BASE_HI, sys_addr_hi(base));
  apb.write(REG_NEXT_LIMIT_LO, sys_addr_lo(limit));
  apb.write(REG_NEXT_LIMIT_HI, sys_addr_hi(limit));
  apb.write(REG_NEXT_MODE, {29'd0, valid, 2'(mode)});
endtask

// Change a region entry (or the default mode, entry -1) and wait for it
task automatic sys_mode_change(input int entry, input longint base, input longint limit,
                               input int mode, input bit valid);
  logic [31:0] status;
  bit done;
  sys_stage(entry, base, limit, mode, valid);
  sys_mode_check = 1'b0;
  sys_cmd_cycle  = cycle;
  tb_info($sformatf(
          "mode change of %s to %s%s",
          entry < 0 ? "the default" : $sformatf(
              "entry %0d", entry
          ),
          sys_mode_name(
              mode
          ),
          valid ? "" : " (entry invalid)"
          ));
  apb.write(REG_CMD, 32'(1) << 0);
  apb.read(REG_STATUS, status);
  if (!status[1]) tb_error("STATUS does not show the mode change busy after the command");
  sys_wait_irq(IRQ_MODE_DONE, SysWaitLimit, done);
  tb_info($sformatf("mode change done after %0d cycles", cycle - sys_cmd_cycle));
  if (entry < 0) sys_default_mode = mode;
  else sys_regions[entry] = '{valid, mode, base, limit};
  apb.read(REG_STATUS, status);
  if (status[2:1] != 0) tb_error($sformatf("STATUS %h still busy after mode-done", status));
  if (entry >= 0) begin
    sys_expect_reg(sys_region_addr(entry, 'h00), sys_addr_lo(base), '1, "REGION BASE_LO");
    sys_expect_reg(sys_region_addr(entry, 'h04), sys_addr_hi(base), 32'h3fff, "REGION BASE_HI");
    sys_expect_reg(sys_region_addr(entry, 'h08), sys_addr_lo(limit), '1, "REGION LIMIT_LO");
    sys_expect_reg(sys_region_addr(entry, 'h0c), sys_addr_hi(limit), 32'h3fff, "REGION LIMIT_HI");
    sys_expect_reg(sys_region_addr(entry, 'h10), {29'd0, valid, 2'(mode)}, 32'h7, "REGION MODE");
  end
  sys_mode_check = 1'b1;
endtask

task automatic sys_flush(input int timeout_cycles);
  logic [31:0] status;
  bit done;
  longint dirty_before = host.d2h_req_count[D2H_DIRTY_EVICT];
  longint clean_before = host.d2h_req_count[D2H_CLEAN_EVICT] +
    host.d2h_req_count[D2H_CLEAN_EVICT_ND];
  sys_mode_check = 1'b0;
  sys_cmd_cycle  = cycle;
  tb_info("global flush");
  apb.write(REG_CMD, 32'(1) << 1);
  apb.read(REG_STATUS, status);
  if (!status[2]) tb_error("STATUS does not show the flush busy after the command");
  sys_wait_irq(IRQ_FLUSH_DONE, timeout_cycles, done);
  tb_info($sformatf(
          "flush done after %0d cycles with %0d DirtyEvict and %0d clean evictions",
          cycle - sys_cmd_cycle,
          host.d2h_req_count[D2H_DIRTY_EVICT] - dirty_before,
          host.d2h_req_count[D2H_CLEAN_EVICT] + host.d2h_req_count[D2H_CLEAN_EVICT_ND] - clean_before
          ));
  apb.read(REG_STATUS, status);
  if (status[2:1] != 0) tb_error($sformatf("STATUS %h still busy after flush-done", status));
  sys_mode_check = 1'b1;
endtask

task automatic sys_wait_model_idle(input int timeout_cycles);
  int waited = 0;
  while (!chx_model_idle() && waited < timeout_cycles) begin
    @(posedge clk);
    waited++;
  end
  if (!chx_model_idle())
    tb_error($sformatf("host transactions still open after %0d cycles", timeout_cycles));
endtask

// Probe the mode a fresh line behaves in: the write's request, then whether a
// read hits once a RdShared was granted S or E (GO-I installs nothing)
task automatic sys_probe_mode(input longint line, input int expected_mode);
  longint rdshared_before = sys_ops(line, D2H_RD_SHARED);
  longint rdown_before = sys_ops(line, D2H_RD_OWN);
  longint wrinv_before = sys_ops(line, D2H_WR_INV);
  bit granted = 1'b0;
  bit hit_after_grant = 1'b0;
  bit miss_after_grant = 1'b0;
  longint rdown;
  longint wrinv;
  int seen_mode;
  axi.issue(sys_burst(1'b1, line, 0, 100, 1));
  axi.wait_idle();
  // Read until a read follows a grant of S or E, or hits
  for (int read = 0; read < 16 && !hit_after_grant && !miss_after_grant; read++) begin
    longint rdshared = sys_ops(line, D2H_RD_SHARED);
    axi.issue(sys_burst(1'b0, line, 0, 0, 2));
    axi.wait_idle();
    if (sys_ops(line, D2H_RD_SHARED) == rdshared) begin
      if (granted || read == 0) hit_after_grant = 1'b1;
    end else begin
      if (granted) miss_after_grant = 1'b1;
      if (sys_req_grant[sys_line_last_cqid[line]] != H2D_GO * 8 + GO_I) granted = 1'b1;
    end
  end
  rdown = sys_ops(line, D2H_RD_OWN) - rdown_before;
  wrinv = sys_ops(line, D2H_WR_INV) - wrinv_before;
  if (rdown == 1 && wrinv == 0 && sys_ops(line, D2H_RD_SHARED) == rdshared_before)
    seen_mode = MODE_WB;
  else if (rdown == 0 && wrinv == 1 && granted && hit_after_grant) seen_mode = MODE_RSO;
  else if (rdown == 0 && wrinv == 1 && miss_after_grant) seen_mode = MODE_STREAM;
  else seen_mode = -1;
  tb_info($sformatf(
          "line %h behaves as %s, expected %s",
          line,
          sys_mode_name(
              seen_mode
          ),
          sys_mode_name(
              expected_mode
          )
          ));
  if (seen_mode != expected_mode)
    tb_error($sformatf(
             "line %h: RdOwn %0d, WrInv %0d, RdShared %0d, granted S or E %0d, hit %0d; expected %s mode",
             line,
             rdown,
             wrinv,
             sys_ops(
                 line, D2H_RD_SHARED
             ) - rdshared_before,
             granted,
             hit_after_grant,
             sys_mode_name(
                 expected_mode
             )
             ));
endtask

// Every B of a write to an uncached line follows the WrInv data of that line
task automatic sys_check_wrinv_order(input axi_burst writes[$], input longint first,
                                     input int count);
  longint b_cycles[$];
  longint data_cycles[$];
  int checked = 0;
  for (longint line = first; line < first + count; line++) begin
    if (sys_mode_of(line) == MODE_WB) continue;
    b_cycles.delete();
    data_cycles.delete();
    foreach (writes[i])
    for (int beat = 0; beat <= writes[i].len; beat++)
    if (longint'(writes[i].beat_addr(beat) >> LINE_OFFSET_W) == line)
      b_cycles.push_back(writes[i].done_cycle);
    foreach (sys_wrinv_events[i])
    if (sys_wrinv_events[i].line == line) data_cycles.push_back(sys_wrinv_events[i].cycle);
    b_cycles.sort();
    data_cycles.sort();
    if (data_cycles.size() != b_cycles.size())
      tb_error($sformatf(
               "line %h: %0d writes answered but %0d WrInv data messages",
               line,
               b_cycles.size(),
               data_cycles.size()
               ));
    foreach (b_cycles[k])
    if (k < data_cycles.size() && data_cycles[k] >= b_cycles[k])
      tb_error($sformatf(
               "line %h: write B in cycle %0d before its WrInv data (cycle %0d)",
               line,
               b_cycles[k],
               data_cycles[k]
               ));
    checked += b_cycles.size();
  end
  tb_info($sformatf("%0d uncached writes checked for data before B", checked));
  if (checked == 0) tb_error("no uncached write to check");
endtask

// Fill rate of reads to distinct lines against a 200-cycle host
function automatic string sys_fill_name(input int mode, input sys_fill_pattern_e pattern);
  if (mode != MODE_STREAM) return "wb_warm";
  case (pattern)
    SysFillRandom: return "stream_random";
    SysFillEvenFive: return "stream_even_five";
    default: return "stream";
  endcase
endfunction

// Bursts of a pattern, as first line and length, never across 4 KiB
task automatic sys_fill_bursts(input sys_fill_pattern_e pattern, input longint first,
                               input int total_lines, output longint lines[$], output int lengths[$]);
  longint cursor = first;
  int placed = 0;

  lines = {};
  lengths = {};
  while (placed < total_lines) begin
    longint line = cursor;
    int length = 8;
    case (pattern)
      SysFillRandom: begin
        line   = cursor + longint'($urandom_range(16));
        length = $urandom_range(16, 1);
      end
      SysFillEvenFive: begin
        length = 5;
        if ((line % 64) + 5 > 64) line = line + 64 - (line % 64);
      end
      default: ;
    endcase
    if (int'(line % 64) + length > 64) length = 64 - int'(line % 64);
    if (placed + length > total_lines) length = total_lines - placed;
    lines.push_back(line);
    lengths.push_back(length);
    placed += length;
    cursor = (pattern == SysFillEvenFive) ? line + 10 : line + longint'(length);
  end
endtask

task automatic test_sys_fill_rate(input int mode, input sys_fill_pattern_e pattern);
  localparam int Lines = 8;
  localparam int TotalLines = 5120;
  longint first = SysBase + 40'h2_0000;
  longint warm = SysBase + 40'h1_0000;
  int margin = 400;
  longint burst_lines[$];
  int burst_lengths[$];
  longint bank_lines[BANKS];
  longint start_fills;
  longint start_cycle = 0;
  longint end_fills;
  longint end_cycle = 0;
  longint evictions_before;
  longint fills_before;
  real rate;

  sys_model(0, 0, 200, 200, 0);
  sys_start();
  if (mode == MODE_STREAM) begin
    sys_mode_change(0, first, first + 40'hffff, MODE_STREAM, 1'b1);
  end else begin
    tb_info("warm all 2048 ways with clean lines");
    for (int i = 0; i < SETS * WAYS / Lines; i++) begin
      while (axi.pending_count() >= AXI_RD_OUTSTANDING) @(posedge clk);
      axi.issue(sys_burst(1'b0, warm + Lines * i, Lines - 1, 0, i % AXI_IDS));
    end
    axi.wait_idle();
  end

  // Build the bursts and count their lines in each bank
  sys_fill_bursts(pattern, first, TotalLines, burst_lines, burst_lengths);
  bank_lines = '{default: 0};
  foreach (burst_lines[i])
  for (int k = 0; k < burst_lengths[i]; k++) bank_lines[(burst_lines[i]+k)%BANKS]++;
  tb_info($sformatf(
          "%0d bursts, %0d lines, %0d in bank 0 and %0d in bank 1",
          burst_lines.size(),
          TotalLines,
          bank_lines[0],
          bank_lines[1]
          ));

  evictions_before = host.d2h_req_count[D2H_DIRTY_EVICT] + host.d2h_req_count[D2H_CLEAN_EVICT] +
  host.d2h_req_count[D2H_CLEAN_EVICT_ND];
  fills_before = host.h2d_sent[2];
  tb_info($sformatf("stream the bursts in %s mode", sys_mode_name(mode)));
  fork
    foreach (burst_lines[i]) begin
      while (axi.pending_count() >= AXI_RD_OUTSTANDING) @(posedge clk);
      axi.issue(sys_burst(1'b0, burst_lines[i], burst_lengths[i] - 1, 0, i % AXI_IDS));
      if (i % 160 == 159) tb_info($sformatf("issued %0d bursts", i + 1));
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
  $display("MEASURE %s_fills_per_cycle %0.3f", sys_fill_name(mode, pattern), rate);
  tb_info($sformatf(
          "%0d fills in cycles %0d to %0d", end_fills - start_fills, start_cycle, end_cycle));
  if (rate < 0.55)
    tb_error($sformatf(
             "%0.3f fills a cycle in %s mode, below the specification's 0.55",
             rate,
             sys_mode_name(
                 mode
             )
             ));
  if (mode == MODE_WB && host.d2h_req_count[D2H_DIRTY_EVICT] + host.d2h_req_count[D2H_CLEAN_EVICT] +
  host.d2h_req_count[D2H_CLEAN_EVICT_ND] != evictions_before)
    tb_error("clean victims sent eviction messages under the reset clean-victim policy");
  if (host.h2d_sent[2] - fills_before != TotalLines)
    tb_error($sformatf(
             "%0d fills for %0d distinct lines", host.h2d_sent[2] - fills_before, TotalLines));
  finish_test();
endtask

// Snoop response latency under saturated accelerator traffic
task automatic test_sys_snoop_latency(input sys_snoop_target_e target);
  longint first = SysBase;
  int traffic_lines = 3072;
  logic [31:0] register_max;

  // Hold the data of the one-row storm back, so that later writes to a line replay
  if (target == SysSnoopOneRow) begin
    sys_model(0, 0, 2, 4, 1);
    void'(chx_model_set("data_latency_min", 100));
    void'(chx_model_set("data_latency_max", 150));
  end else begin
    sys_model(0, 0, 2, 40, 1);
  end
  void'(chx_model_set("snoop_permille", 1000));
  void'(chx_model_set("multi_snoop_permille", 300));
  void'(chx_model_set("queue_limit", 256));

  // Snoop lines, where bank-0 lines of data row 0 are every eighth line
  for (int k = 0; k < 64; k++)
  case (target)
    SysSnoopOneBank: chx_model_add_line(first + 2 * k);
    SysSnoopOneRow: chx_model_add_line(first + 8 * k);
    default: chx_model_add_line(first + k);
  endcase
  axi.watchdog_cycles = 5000;
  sys_start();
  host.clear_snoop_latency();
  case (target)
    SysSnoopOneBank: tb_info("snoop storm on bank 0 with the accelerator port saturated");
    SysSnoopOneRow:
    tb_info("snoop storm on one row of bank 0, partial write misses to other lines of the row");
    default: tb_info("snoop storm on both banks with the accelerator port saturated");
  endcase
  for (int i = 0; i < 4000; i++) begin
    axi_burst burst;
    while (axi.pending_count() >= 2 * AXI_RD_OUTSTANDING) @(posedge clk);
    if (target == SysSnoopOneRow) begin
      burst = sys_burst(1'b1, first + 8 * (64 + i / 4), 0, 0, $urandom);
    end else if ($urandom_range(1)) begin
      burst = sys_random_burst(first, traffic_lines, 1'b0);
    end else if (target == SysSnoopOneBank) begin
      burst = sys_burst(1'b1, first + 2 * $urandom_range(63), 0, 60, $urandom);
    end else begin
      burst = sys_random_burst(first, 64, 1'b1);
    end
    axi.issue(burst);
    if (i % 1000 == 999) tb_info($sformatf("issued %0d bursts", i + 1));
  end
  axi.wait_idle();
  void'(chx_model_set("snoop_permille", 0));
  sys_wait_model_idle(20000);

  // Write back the written lines, which lie outside the snooped lines
  if (target == SysSnoopOneRow) begin
    sys_flush(SysWaitLimit);
    sys_wait_model_idle(20000);
  end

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
  if (host.snoop_latency_count < 1000) tb_error("fewer than 1000 snoops in the storm");
  if (host.rsp_credit_starved_cycles != 0)
    tb_error("the device ran out of response credit, so the latency bound does not apply");
  if (host.snoop_latency_max > 40)
    tb_error(
        $sformatf(
        "snoop response after %0d cycles, the specification's bound is 40", host.snoop_latency_max
        ));
  finish_test();
endtask

// One hit a cycle in each bank
task automatic test_sys_hit_per_bank();
  longint first = SysBase;
  int count = 512;
  longint requests_before;
  real read_rate;
  real write_rate;
  real b_rate;

  sys_model(0, 0, 2, 20, 0);
  for (int k = 0; k < 128; k++) chx_model_add_line(first + k);
  sys_start();
  tb_info("warm 128 lines as modified");
  for (int k = 0; k < 128; k += 8) axi.issue(sys_burst(1'b1, first + k, 7, 100, k / 8));
  axi.wait_idle();

  for (int bank = 0; bank < BANKS; bank++) begin
    requests_before = host.d2h_seen[0];
    axi.clear_measures();
    for (int i = 0; i < count; i++)
    axi.issue(sys_burst(1'b0, first + 2 * (i % 64) + bank, 0, 0, i % AXI_IDS));
    axi.wait_idle();
    read_rate = real'(axi.r_beats) / real'(axi.last_r_cycle - axi.first_r_cycle + 1);
    axi.clear_measures();
    for (int i = 0; i < count; i++)
    axi.issue(sys_burst(1'b1, first + 2 * (i % 64) + bank, 0, 100, i % AXI_IDS));
    axi.wait_idle();
    write_rate = real'(axi.w_beats) / real'(axi.last_w_cycle - axi.first_w_cycle + 1);
    b_rate = real'(axi.b_count) / real'(axi.last_b_cycle - axi.first_b_cycle + 1);
    $display("MEASURE bank%0d_read_hits_per_cycle %0.3f", bank, read_rate);
    $display("MEASURE bank%0d_write_hits_per_cycle %0.3f", bank, write_rate);
    $display("MEASURE bank%0d_write_b_per_cycle %0.3f", bank, b_rate);
    if (host.d2h_seen[0] != requests_before)
      tb_error($sformatf("bank %0d: hits sent host requests", bank));
    if (read_rate < 0.95 || write_rate < 0.95 || b_rate < 0.95)
      tb_error($sformatf(
               "bank %0d sustains %0.3f read and %0.3f write hits a cycle, below one a cycle",
               bank,
               read_rate,
               write_rate
               ));
  end
  finish_test();
endtask

// Two same-ID writes to a ninth line while all eight ways of its set wait
task automatic test_sys_same_id_full_set();
  int sets[] = '{5, 6, 130, 131};
  axi_burst older;
  axi_burst younger;
  axi_burst check;
  logic [AXI_DATA_W-1:0] expected;

  sys_model(0, 0, 400, 400, 0);
  foreach (sets[i]) chx_model_add_line(SysBase + WAYS * SETS + sets[i]);
  sys_start();
  foreach (sets[i]) begin
    longint set = sets[i];
    longint target = SysBase + WAYS * SETS + set;
    longint rdshared_before = host.d2h_req_count[D2H_RD_SHARED];
    int waited = 0;
    tb_info($sformatf("set %0d: eight read misses, then two ID 5 writes to line %h", set, target
            ));
    for (int t = 0; t < WAYS; t++) axi.issue(sys_burst(1'b0, SysBase + t * SETS + set, 0, 0, t));
    while (host.d2h_req_count[D2H_RD_SHARED] - rdshared_before < WAYS && waited < 2000) begin
      @(posedge clk);
      waited++;
    end
    if (host.d2h_req_count[D2H_RD_SHARED] - rdshared_before < WAYS)
      tb_error("the eight read misses were not all sent");
    older   = sys_burst(1'b1, target, 0, 100, 5);
    younger = sys_burst(1'b1, target, 0, 0, 5);
    axi.issue(older);
    axi.issue(younger);
    axi.wait_idle();
    if (sys_ops(target, D2H_RD_OWN) == 0) tb_error("the writes did not miss");
    if (cycle - older.accept_cycle < 300)
      tb_error("the writes completed before the ways were filled, so the set was not full");
    for (int b = 0; b < AXI_STRB_W; b++)
    expected[8*b+:8] = younger.strb[0][b] ? younger.data[0][8*b+:8] : older.data[0][8*b+:8];
    check = sys_burst(1'b0, target, 0, 0, 9);
    axi.issue(check);
    axi.wait_idle();
    if (check.rdata.size() != 1 || check.rdata[0] !== expected)
      tb_error($sformatf("line %h does not hold the younger write over the older one", target));
  end
  finish_test();
endtask

// Partial-write hits to consecutive lines of a bank
task automatic test_sys_merge_rate();
  longint first = SysBase;
  int count = 1024;
  longint requests_before;
  real write_rate;
  real b_rate;

  sys_model(0, 0, 2, 20, 0);
  for (int k = 0; k < 256; k++) chx_model_add_line(first + k);
  sys_start();
  tb_info("warm 256 lines as modified");
  for (int k = 0; k < 256; k += 8) axi.issue(sys_burst(1'b1, first + k, 7, 100, k / 8));
  axi.wait_idle();
  for (int bank = 0; bank < BANKS; bank++) begin
    requests_before = host.d2h_seen[0];
    axi.clear_measures();
    for (int i = 0; i < count; i++)
    axi.issue(sys_burst(1'b1, first + 2 * (i % 128) + bank, 0, 0, i % AXI_IDS));
    axi.wait_idle();
    write_rate = real'(axi.w_beats) / real'(axi.last_w_cycle - axi.first_w_cycle + 1);
    b_rate = real'(axi.b_count) / real'(axi.last_b_cycle - axi.first_b_cycle + 1);
    $display("MEASURE bank%0d_merge_w_per_cycle %0.3f", bank, write_rate);
    $display("MEASURE bank%0d_merge_b_per_cycle %0.3f", bank, b_rate);
    if (host.d2h_seen[0] != requests_before)
      tb_error($sformatf("bank %0d: partial write hits sent host requests", bank));
    if (write_rate < 0.95 || b_rate < 0.95)
      tb_error($sformatf(
               "bank %0d merges %0.3f lines a cycle (B %0.3f), below one a cycle",
               bank,
               write_rate,
               b_rate
               ));
  end
  finish_test();
endtask

// Read-shared-only region: GO-I not installed, writes uncached
task automatic test_sys_region_rso();
  longint first = SysBase;
  int count = 64;
  longint target = first + 7;
  int go_i_rounds = 0;
  axi_burst writes[$];
  axi_burst burst;

  sys_model(1, 0, 2, 30, 1);
  chx_model_add_line(target);
  sys_start();
  sys_mode_change(2, first, first + count - 1, MODE_RSO, 1'b1);

  // GO-I, a peer write, then a read that must miss and see the peer's data
  for (int round = 0; round < 40 && go_i_rounds < 4; round++) begin
    longint rdshared_before = sys_ops(target, D2H_RD_SHARED);
    longint peer_writes = chx_model_stat("peer_writes", 0);
    int waited = 0;
    axi.issue(sys_burst(1'b0, target, 0, 0, 3));
    axi.wait_idle();
    if (sys_ops(target, D2H_RD_SHARED) == rdshared_before) continue;
    if (sys_req_grant[sys_line_last_cqid[target]] != H2D_GO * 8 + GO_I) begin
      // Drop the installed copy before the next round
      burst = sys_burst(1'b1, target, 0, 0, 4);
      axi.issue(burst);
      writes.push_back(burst);
      axi.wait_idle();
      continue;
    end
    go_i_rounds++;
    void'(chx_model_set("peer_permille", 300));
    while (chx_model_stat(
        "peer_writes", 0
    ) == peer_writes && waited < 5000) begin
      @(posedge clk);
      waited++;
    end
    void'(chx_model_set("peer_permille", 0));
    sys_wait_model_idle(2000);
    rdshared_before = sys_ops(target, D2H_RD_SHARED);
    axi.issue(sys_burst(1'b0, target, 0, 0, 3));
    axi.wait_idle();
    if (sys_ops(target, D2H_RD_SHARED) == rdshared_before)
      tb_error($sformatf("line %h granted GO-I was installed: the next read hit", target));
  end
  $display("MEASURE rso_go_i_rounds %0d", go_i_rounds);
  if (go_i_rounds == 0) tb_error("no RdShared was granted GO-I, so R4 was not exercised");

  // Partial writes go out as WrInv with their strobes
  for (int i = 0; i < 16; i++) begin
    longint line = first + 16 + i;
    int events_before = sys_wrinv_events.size();
    burst = sys_burst(1'b1, line, 0, 0, 6);
    axi.issue(burst);
    writes.push_back(burst);
    axi.wait_idle();
    if (sys_wrinv_events.size() != events_before + 1)
      tb_error($sformatf("partial write to line %h sent no WrInv data", line));
    else if (sys_wrinv_events[$].mask != longint'(burst.strb[0]))
      tb_error(
          $sformatf(
          "WrInv mask %h for line %h, strobes %h", sys_wrinv_events[$].mask, line, burst.strb[0]
          ));
  end

  // Random coherent traffic in and beside the region
  tb_info("random traffic with peers in and beside the region");
  for (int k = 0; k < 2 * count; k++) chx_model_add_line(first + k);
  void'(chx_model_set("peers", 2));
  void'(chx_model_set("peer_permille", 40));
  void'(chx_model_set("latency_max", 60));
  for (int i = 0; i < 1500; i++) begin
    while (axi.pending_count() >= 64) @(posedge clk);
    burst = sys_random_burst(first, 2 * count, $urandom_range(1));
    if (burst.is_write) writes.push_back(burst);
    axi.issue(burst);
  end
  axi.wait_idle();
  void'(chx_model_set("peer_permille", 0));
  sys_wait_model_idle(20000);
  sys_check_wrinv_order(writes, first, count);
  finish_test();
endtask

// Streaming region: nothing kept, writes uncached
task automatic test_sys_region_stream();
  longint first = SysBase + 40'h100;
  int count = 128;
  axi_burst writes[$];
  axi_burst burst;

  sys_model(0, 0, 2, 30, 1);
  sys_start();
  sys_mode_change(5, first, first + count - 1, MODE_STREAM, 1'b1);

  tb_info("read 32 lines twice: every read goes to the host");
  for (int i = 0; i < 32; i++) begin
    longint line = first + i;
    for (int pass = 0; pass < 2; pass++) begin
      axi.issue(sys_burst(1'b0, line, 0, 0, i));
      axi.wait_idle();
    end
    if (sys_ops(line, D2H_RD_SHARED) != 2)
      tb_error($sformatf(
               "line %h: %0d RdShared for two reads in a streaming region",
               line,
               sys_ops(
                   line, D2H_RD_SHARED
               )
               ));
  end

  tb_info("partial writes go out as WrInv");
  for (int i = 0; i < 16; i++) begin
    longint line = first + 40 + i;
    int events_before = sys_wrinv_events.size();
    axi.issue(sys_burst(1'b0, line, 0, 0, 7));
    axi.wait_idle();
    burst = sys_burst(1'b1, line, 0, 0, 6);
    axi.issue(burst);
    writes.push_back(burst);
    axi.wait_idle();
    if (sys_wrinv_events.size() != events_before + 1)
      tb_error($sformatf("partial write to line %h sent no WrInv data", line));
    else if (sys_wrinv_events[$].mask != longint'(burst.strb[0]))
      tb_error(
          $sformatf(
          "WrInv mask %h for line %h, strobes %h", sys_wrinv_events[$].mask, line, burst.strb[0]
          ));
  end

  tb_info("random traffic with peers in and beside the region");
  for (int k = 0; k < 2 * count; k++) chx_model_add_line(first + k);
  void'(chx_model_set("peers", 2));
  void'(chx_model_set("peer_permille", 40));
  void'(chx_model_set("latency_max", 60));
  for (int i = 0; i < 1500; i++) begin
    while (axi.pending_count() >= 64) @(posedge clk);
    burst = sys_random_burst(first, 2 * count, $urandom_range(1));
    if (burst.is_write) writes.push_back(burst);
    axi.issue(burst);
  end
  axi.wait_idle();
  void'(chx_model_set("peer_permille", 0));
  sys_wait_model_idle(20000);
  for (int k = 0; k < count; k++)
    if (sys_ops(
            first + k, D2H_DIRTY_EVICT
        ) + sys_ops(
            first + k, D2H_CLEAN_EVICT
        ) + sys_ops(
            first + k, D2H_CLEAN_EVICT_ND
        ) != 0)
      tb_error($sformatf("line %h of a streaming region was evicted, so it was kept", first + k));
  sys_check_wrinv_order(writes, first, count);
  finish_test();
endtask

// Overlapping entries and the default mode
task automatic test_sys_region_overlap();
  longint first = SysBase + 40'h400;

  sys_model(0, 0, 2, 20, 0);
  for (int k = 0; k < 80; k++) chx_model_add_line(first + k);
  sys_start();
  sys_mode_change(1, first, first + 31, MODE_RSO, 1'b1);
  sys_mode_change(0, first, first + 15, MODE_STREAM, 1'b1);
  sys_mode_change(4, first + 32, first + 47, MODE_STREAM, 1'b0);
  sys_mode_change(9, first + 8, first + 11, MODE_WB, 1'b1);

  sys_probe_mode(first + 3, MODE_STREAM);
  sys_probe_mode(first + 9, MODE_STREAM);
  sys_probe_mode(first + 20, MODE_RSO);
  sys_probe_mode(first + 40, MODE_WB);
  sys_probe_mode(first + 60, MODE_WB);

  sys_mode_change(-1, 0, 0, MODE_STREAM, 1'b1);
  sys_probe_mode(first + 61, MODE_STREAM);
  sys_probe_mode(first + 41, MODE_STREAM);
  sys_probe_mode(first + 21, MODE_RSO);
  sys_mode_change(-1, 0, 0, MODE_RSO, 1'b1);
  sys_probe_mode(first + 62, MODE_RSO);
  sys_probe_mode(first + 4, MODE_STREAM);
  sys_mode_change(-1, 0, 0, MODE_WB, 1'b1);
  sys_probe_mode(first + 63, MODE_WB);
  sys_probe_mode(first + 42, MODE_WB);
  finish_test();
endtask

// A snoop between GO-E and the data of a read that an uncached write waits on
task automatic test_sys_snoop_before_data();
  int opcodes[] = '{SNP_INV, SNP_DATA, SNP_CUR};
  int modes[] = '{MODE_RSO, MODE_STREAM};
  longint first = SysBase + 40'h800;
  int cases = 0;

  sys_model(0, 0, 2, 10, 0);
  for (int k = 0; k < 64; k++) chx_model_add_line(first + k);
  sys_start();
  sys_mode_change(0, first, first + 31, MODE_RSO, 1'b1);
  sys_mode_change(1, first + 32, first + 63, MODE_STREAM, 1'b1);

  foreach (modes[m])
    foreach (opcodes[o]) begin
      longint line = first + 32 * m + 4 * o + 1;
      int uqid = 200 + 3 * m + o;
      int expected_rsp = opcodes[o] == SNP_INV ? RSP_I_HIT_SE :
    opcodes[o] == SNP_DATA ? RSP_S_HIT_SE : RSP_V_HIT_V;
      int cq;
      int waited = 0;
      longint wrinv_before = sys_ops(line, D2H_WR_INV);
      h2d_req_t snoop;
      axi_burst read;
      axi_burst write;

      tb_info($sformatf(
              "%s region, line %h: GO-E, write waiting, snoop %0d before the data",
              sys_mode_name(
                  modes[m]
              ),
              line,
              opcodes[o]
              ));
      host.hold[2] = 1'b1;
      read = sys_burst(1'b0, line, 0, 0, 10);
      axi.issue(read);
      while (sys_ops(
          line, D2H_RD_SHARED
      ) == 0 && waited < 500) begin
        @(posedge clk);
        waited++;
      end
      if (sys_ops(line, D2H_RD_SHARED) == 0) begin
        tb_error("no RdShared for the read");
        host.hold[2] = 1'b0;
        continue;
      end
      cq = sys_line_last_cqid[line];
      write = sys_burst(1'b1, line, 0, 0, 11);
      axi.issue(write);
      waited = 0;
      while (sys_req_grant[cq] < 0 && waited < 500) begin
        @(posedge clk);
        waited++;
      end
      if (sys_req_grant[cq] != H2D_GO * 8 + GO_E) begin
        tb_error($sformatf("the read was granted %0d, not GO-E", sys_req_grant[cq]));
        host.hold[2] = 1'b0;
        axi.wait_idle();
        continue;
      end
      sys_wait_cycles(6);

      snoop = '0;
      snoop.opcode = 2'(opcodes[o]);
      snoop.uqid = uqid_t'(uqid);
      snoop.htx = htx_t'(uqid);
      snoop.line = line_addr_t'(line);
      host.local_uqid[uqid] = 1'b1;
      host.inject_req.push_back(snoop);
      waited = 0;
      while (host.local_rsp.size() == 0 && waited < 200) begin
        @(posedge clk);
        waited++;
      end
      if (host.local_rsp.size() == 0) begin
        tb_error("the snoop was not answered while the read data was held: deadlock");
      end else begin
        d2h_rsp_t response = host.local_rsp.pop_front();
        void'(host.local_rsp_cycle.pop_front());
        if (response.opcode != d2h_rsp_opcode_e'(expected_rsp))
          tb_error($sformatf(
                   "snoop %0d on a GO-E line of a %s region answered %0d, expected %0d",
                   opcodes[o],
                   sys_mode_name(
                       modes[m]
                   ),
                   response.opcode,
                   expected_rsp
                   ));
        else cases++;
      end
      if (sys_ops(line, D2H_WR_INV) != wrinv_before)
        tb_error("WrInv sent while the read of its line was outstanding");
      host.hold[2] = 1'b0;
      axi.wait_idle();
      if (sys_ops(line, D2H_WR_INV) != wrinv_before + 1)
        tb_error("the write did not go out as one WrInv after the read");
      else if (sys_req_cycle[sys_line_last_cqid[line]] <= sys_req_data_cycle[cq])
        tb_error("WrInv sent before the read data arrived");
      if (host.local_data.size() != 0) tb_error("data sent for a clean snoop response");
      host.local_uqid[uqid] = 1'b0;
      axi.issue(sys_burst(1'b0, line, 0, 0, 12));
      axi.wait_idle();
    end
  $display("MEASURE snoop_before_data_cases %0d", cases);
  finish_test();
endtask

// Mode changes between every pair of modes with misses and snoops in flight
task automatic test_sys_mode_change();
  int sequence_modes[] = '{MODE_RSO, MODE_STREAM, MODE_WB, MODE_STREAM, MODE_RSO, MODE_WB};
  longint first = SysBase;
  int count = 2048;
  longint traffic = first + count - 128;
  int probe = 0;

  sys_model(2, 30, 2, 200, 1);
  void'(chx_model_set("snoop_permille", 20));
  void'(chx_model_set("multi_snoop_permille", 100));
  for (int k = 0; k < 256; k++) chx_model_add_line(traffic + k);
  sys_start();
  sys_mode_change(3, first, first + count - 1, MODE_WB, 1'b1);
  foreach (sequence_modes[i]) begin
    longint snoops_before;
    longint requests_before;
    int from = sys_regions[3].mode;
    tb_info($sformatf(
            "change %s to %s under traffic", sys_mode_name(from), sys_mode_name(sequence_modes[i])
            ));
    fork
      sys_traffic(traffic, 256, 600, 50, 96);
    join_none
    sys_wait_cycles(400);
    requests_before = host.d2h_seen[0];
    snoops_before   = host.h2d_sent[0];
    sys_mode_change(3, first, first + count - 1, sequence_modes[i], 1'b1);
    $display("MEASURE mode_change_%0d_to_%0d_cycles %0d", from, sequence_modes[i],
             cycle - sys_cmd_cycle);
    if (host.h2d_sent[0] == snoops_before) tb_error("no snoop arrived during the mode change");
    wait fork;
    axi.wait_idle();
    sys_probe_mode(first + 1024 + probe, sequence_modes[i]);
    sys_probe_mode(first + 4096 + probe, MODE_WB);
    probe++;
  end
  void'(chx_model_set("peer_permille", 0));
  void'(chx_model_set("snoop_permille", 0));
  sys_wait_model_idle(20000);
  sys_flush(SysWaitLimit);
  finish_test();
endtask

// Global flush: nothing dirty stays, and a reset right after it loses nothing
task automatic test_sys_flush();
  longint first = SysBase;
  int count = 1024;

  sys_model(2, 40, 2, 100, 1);
  void'(chx_model_set("multi_snoop_permille", 100));
  for (int k = 0; k < count; k++) chx_model_add_line(first + k);
  sys_start();

  for (int round = 0; round < 2; round++) begin
    tb_info($sformatf("round %0d: coherent traffic, mostly writes", round));
    void'(chx_model_set("peer_permille", 40));
    sys_traffic(first, count, 1500, 70, 96);
    axi.wait_idle();
    void'(chx_model_set("peer_permille", 0));
    sys_wait_model_idle(20000);

    if (round == 0) begin
      sys_flush(SysWaitLimit);
      sys_wait_model_idle(100);
      tb_info("memory must hold every accelerator write");
      chx_model_final_check(cycle);
      tb_info("peers read and write, reads only from the accelerator: no dirty line may answer");
      sys_no_forward = 1'b1;
      void'(chx_model_set("peer_permille", 200));
      sys_traffic(first, count, 800, 0, 64);
      axi.wait_idle();
      void'(chx_model_set("peer_permille", 0));
      sys_wait_model_idle(20000);
      sys_no_forward = 1'b0;
    end else begin
      bit done;
      int waited = 0;
      sys_mode_check = 1'b0;
      tb_info("flush, then reset right after flush-done");
      apb.write(REG_CMD, 32'(1) << 1);
      while (irq !== 1'b1 && waited < SysWaitLimit) begin
        @(posedge clk);
        waited++;
      end
      @(negedge clk);
      if (irq !== 1'b1) tb_error("flush-done not raised");
      tb_info("memory must hold every accelerator write at flush-done");
      if (!chx_model_idle()) tb_error("host transactions still open at flush-done");
      chx_model_final_check(cycle);
      rst_n = 1'b0;
      sys_wait_cycles(8);
      @(negedge clk);
      rst_n = 1'b1;
      wait_link();
      apb.write(REG_IRQ_ENABLE, (1 << IRQ_MODE_DONE) | (1 << IRQ_FLUSH_DONE));
      sys_mode_check = 1'b1;
      sys_traffic(first, count, 300, 50, 64);
      axi.wait_idle();
    end
  end
  finish_test();
endtask

// Reset with credits outstanding, then accesses in the first cycle after it
task automatic test_sys_reset();
  longint first = SysBase;
  int count = 96;

  sys_model(2, 40, 2, 60, 1);
  void'(chx_model_set("multi_snoop_permille", 100));
  void'(chx_model_set("snoop_permille", 30));
  for (int k = 0; k < count; k++) chx_model_add_line(first + k);
  host.credit_return_percent = 60;
  sys_start();

  for (int round = 0; round < 3; round++) begin
    longint stop = cycle + $urandom_range(4000, 2000);
    longint release_cycle;
    longint ar_accept = -1;
    longint aw_accept = -1;
    bit outstanding = 1'b0;
    int waited = 0;
    int reset_cycles = $urandom_range(20, 5);
    axi_burst first_read;
    axi_burst first_write;
    logic [31:0] value;
    logic [31:0] info;
    h2d_req_t snoop;
    h2d_rsp_t grant;
    h2d_data_t data;
    int vlog_seen;

    tb_info($sformatf("round %0d: traffic, then reset with credits outstanding", round));
    while (cycle < stop || !outstanding) begin
      if (axi.pending_count() < 96) axi.issue(sys_random_burst(first, count, $urandom_range(1)));
      @(posedge clk);
      outstanding = h2d_req_valid && h2d_rsp_valid && h2d_data_valid;
      for (int c = 0; c < 3; c++) if (host.d2h_given[c] == 0) outstanding = 1'b0;
      if (cycle > stop + 20000) begin
        tb_error("credits were never outstanding on every channel at once");
        break;
      end
    end
    tb_info($sformatf(
            "reset with H2D credits held %0d/%0d/%0d and D2H credits owed %0d/%0d/%0d",
            host.h2d_limit[0] - host.h2d_credits[0],
            host.h2d_limit[1] - host.h2d_credits[1],
            host.h2d_limit[2] - host.h2d_credits[2],
            host.d2h_owed[0],
            host.d2h_owed[1],
            host.d2h_owed[2]
            ));
    axi.hold_ar_in_reset = 1'b1;
    #0.7;
    rst_n = 1'b0;
    sys_wait_cycles(reset_cycles);
    @(negedge clk);

    // Queue an access on every port for the first cycle after reset
    first_read  = sys_burst(1'b0, first + $urandom_range(count - 1), 0, 0, 20);
    first_write = sys_burst(1'b1, first + $urandom_range(count - 1), 0, 50, 21);
    axi.issue(first_read);
    axi.issue(first_write);
    host.first_credit_delay = 40;
    snoop = '0;
    snoop.opcode = SNP_INV;
    snoop.uqid = 8'd250;
    snoop.htx = 8'd250;
    snoop.line = line_addr_t'(first + count + 5);
    host.local_uqid[250] = 1'b1;
    host.inject_req.push_back(snoop);
    grant = '0;
    grant.opcode = H2D_GO;
    grant.state = GO_S;
    grant.cqid = 7'd127;
    host.inject_rsp.push_back(grant);
    data = '0;
    data.cqid = 7'd126;
    host.inject_data.push_back(data);
    axi.hold_ar_in_reset = 1'b0;
    rst_n = 1'b1;
    release_cycle = cycle;

    fork
      apb.read(REG_ID, value);
      begin
        for (int c = 0; c < 200 && (ar_accept < 0 || aw_accept < 0); c++) begin
          @(posedge clk);
          if (c < 2 && (axi_ar_ready === 1'b1 || axi_aw_ready === 1'b1 || axi_w_ready === 1'b1 ||
                    link_ready === 1'b1 || apb_rsp.pready === 1'b1))
            tb_error($sformatf("a port is ready in cycle %0d after reset release", c + 1));
          if (ar_accept < 0 && axi_ar_valid && axi_ar_ready === 1'b1) ar_accept = cycle;
          if (aw_accept < 0 && axi_aw_valid && axi_aw_ready === 1'b1) aw_accept = cycle;
        end
      end
    join
    if (value !== CHX_ID_VALUE)
      tb_error("ID register read in the first cycle after reset is wrong");
    tb_info($sformatf(
            "AR accepted %0d and AW %0d cycles after release, link up after %0d",
            ar_accept - release_cycle,
            aw_accept - release_cycle,
            host.link_up_cycle - release_cycle
            ));
    if (ar_accept < 0 || aw_accept < 0) tb_error("first AXI accesses after reset not accepted");
    wait_link();
    if (host.link_up_credit[0] != H2D_REQ_CREDITS || host.link_up_credit[1] != H2D_RSP_CREDITS ||
    host.link_up_credit[2] != H2D_DATA_CREDITS)
      tb_error($sformatf(
               "credits returned with link-ready: %0d/%0d/%0d, expected %0d/%0d/%0d",
               host.link_up_credit[0],
               host.link_up_credit[1],
               host.link_up_credit[2],
               H2D_REQ_CREDITS,
               H2D_RSP_CREDITS,
               H2D_DATA_CREDITS
               ));
    axi.wait_idle();
    if (host.first_d2h_cycle >= 0 && host.first_d2h_cycle <= host.first_credit_cycle)
      tb_error($sformatf(
               "device sent on a D2H channel in cycle %0d, before the host returned credits in %0d",
               host.first_d2h_cycle,
               host.first_credit_cycle
               ));
    host.first_credit_delay = 0;
    while (host.local_rsp.size() == 0 && waited < 200) begin
      @(posedge clk);
      waited++;
    end
    if (host.local_rsp.size() == 0) tb_error("the first snoop after reset was not answered");
    else begin
      d2h_rsp_t response = host.local_rsp.pop_front();
      void'(host.local_rsp_cycle.pop_front());
      if (response.opcode != RSP_I_HIT_I)
        tb_error($sformatf(
                 "first snoop after reset answered %0d, expected RspIHitI", response.opcode));
    end
    host.local_uqid[250] = 1'b0;

    // Both stray messages are logged as naming no entry
    vlog_seen = 0;
    apb.read(REG_VLOG_COUNT, value);
    for (int i = 0; i < int'(value); i++) begin
      apb.read(REG_VLOG_INFO, info);
      if (info[2:0] == VIO_NO_ENTRY && ((info[5:3] == CH_H2D_RSP && info[17:10] == 127) ||
                                    (info[5:3] == CH_H2D_DATA && info[17:10] == 126)))
        vlog_seen++;
      apb.write(REG_VLOG_POP, 32'd1);
    end
    if (vlog_seen != 2)
      tb_error($sformatf(
               "%0d of the two stray first-cycle messages logged (%0d entries)", vlog_seen, value
               ));
    apb.write(REG_IRQ_STATUS, 32'(1) << IRQ_VIOLATION);
    apb.write(REG_IRQ_ENABLE, (1 << IRQ_MODE_DONE) | (1 << IRQ_FLUSH_DONE));
  end
  tb_info("traffic after the last reset");
  sys_traffic(first, count, 500, 50, 96);
  finish_test();
endtask

// Reset values, access types, undefined addresses, interrupts, violation log
task automatic test_sys_registers();
  sys_reg_t read_only[$];
  sys_reg_t read_write[$];
  logic [APB_ADDR_W-1:0] undefined[$];
  logic [31:0] value;
  logic [31:0] original;
  logic [31:0] geometry;
  bit slverr;
  bit done;
  h2d_rsp_t grant;

  sys_model(0, 0, 2, 20, 0);
  sys_start();
  apb.write(REG_IRQ_ENABLE, 32'd0);
  geometry = {8'(SNP_ENTRIES), 8'(TRK_ENTRIES), 8'(SET_W), 8'(WAYS)};

  read_only = '{
      '{REG_ID, CHX_ID_VALUE, '1, "ID"},
      '{REG_GEOMETRY, geometry, '1, "GEOMETRY"},
      '{REG_STATUS, 32'h1, 32'h7, "STATUS"},
      '{REG_VLOG_COUNT, 0, '1, "VLOG_COUNT"},
      '{REG_VLOG_INFO, 0, '1, "VLOG_INFO"},
      '{REG_VLOG_ADDR_LO, 0, '1, "VLOG_ADDR_LO"},
      '{REG_VLOG_ADDR_HI, 0, '1, "VLOG_ADDR_HI"}
  };
  for (int i = 0; i < STATS; i++)
    read_only.push_back('{sys_stat_addr(i), 0, '1, $sformatf("STAT %0d", i)});
  for (int i = 0; i < REGIONS; i++) begin
    read_only.push_back('{sys_region_addr(i, 'h00), 0, 0, $sformatf("REGION %0d BASE_LO", i)});
    read_only.push_back('{sys_region_addr(i, 'h04), 0, 0, $sformatf("REGION %0d BASE_HI", i)});
    read_only.push_back('{sys_region_addr(i, 'h08), 0, 0, $sformatf("REGION %0d LIMIT_LO", i)});
    read_only.push_back('{sys_region_addr(i, 'h0c), 0, 0, $sformatf("REGION %0d LIMIT_HI", i)});
    read_only.push_back('{sys_region_addr(i, 'h10), 0, 32'h4, $sformatf("REGION %0d MODE", i)});
  end
  read_write = '{
      '{REG_CTRL, 0, 32'h7, "CTRL"},
      '{REG_IRQ_ENABLE, 0, 32'h7, "IRQ_ENABLE"},
      '{REG_CMD_TARGET, 0, 32'h1f, "CMD_TARGET"},
      '{REG_NEXT_BASE_LO, 0, 32'hffff_ffc0, "NEXT_BASE_LO"},
      '{REG_NEXT_BASE_HI, 0, 32'h3fff, "NEXT_BASE_HI"},
      '{REG_NEXT_LIMIT_LO, 0, 32'hffff_ffc0, "NEXT_LIMIT_LO"},
      '{REG_NEXT_LIMIT_HI, 0, 32'h3fff, "NEXT_LIMIT_HI"},
      '{REG_NEXT_MODE, 0, 32'h7, "NEXT_MODE"}
  };
  undefined = '{12'h034, 12'h038, 12'h03c, 12'h04c, 12'h05c, 12'h060, 12'h07c};
  for (int i = STATS; i < 32; i++) undefined.push_back(sys_stat_addr(i));
  for (int i = 0; i < REGIONS; i++)
    for (int offset = 'h14; offset < REG_REGION_STRIDE; offset += 4)
      undefined.push_back(sys_region_addr(i, offset));
  for (int addr = 'h300; addr < 'h1000; addr += 'h40) undefined.push_back(APB_ADDR_W'(addr));
  undefined.push_back(12'hffc);

  tb_info("reset values");
  sys_expect_reg(REG_IRQ_STATUS, 0, '1, "IRQ_STATUS");
  sys_expect_reg(REG_VLOG_OVERFLOW, 0, '1, "VLOG_OVERFLOW");
  foreach (read_only[i])
    sys_expect_reg(read_only[i].addr, read_only[i].reset, read_only[i].mask, read_only[i].name);
  foreach (read_write[i]) sys_expect_reg(read_write[i].addr, 0, '1, read_write[i].name);

  tb_info("read-write fields");
  foreach (read_write[i]) begin
    logic [31:0] pattern = read_write[i].addr == REG_CTRL ? 32'h5 :
    read_write[i].addr == REG_NEXT_MODE ? 32'h6 : 32'hffff_ffff;
    apb.write(read_write[i].addr, pattern);
    sys_expect_reg(read_write[i].addr, pattern, read_write[i].mask, read_write[i].name);
    if (read_write[i].addr == REG_NEXT_BASE_LO || read_write[i].addr == REG_NEXT_LIMIT_LO)
      sys_expect_reg(read_write[i].addr, 0, 32'h3f, {read_write[i].name, " bits 5:0"});
    apb.write(read_write[i].addr, 32'h0);
    sys_expect_reg(read_write[i].addr, 0, read_write[i].mask, read_write[i].name);
  end

  tb_info("writes to read-only registers");
  foreach (read_only[i]) begin
    apb.read(read_only[i].addr, original);
    apb.transfer(1'b1, read_only[i].addr, ~original, value, slverr);
    if (!slverr)
      tb_error($sformatf("write to read-only %s not answered PSLVERR", read_only[i].name));
    sys_expect_reg(read_only[i].addr, original, '1, {read_only[i].name, " after a refused write"
                   });
  end

  tb_info("write-only registers take writes");
  apb.write(REG_CMD, 32'h0);
  apb.write(REG_VLOG_POP, 32'h1);
  sys_expect_reg(REG_VLOG_COUNT, 0, '1, "VLOG_COUNT after popping an empty log");

  tb_info("undefined addresses");
  apb.write(REG_CTRL, 32'h3);
  apb.write(REG_CMD_TARGET, 32'h5);
  foreach (undefined[i]) begin
    apb.transfer(1'b0, undefined[i], 0, value, slverr);
    if (!slverr)
      tb_error($sformatf("read of undefined address %h not answered PSLVERR", undefined[i]));
    apb.transfer(1'b1, undefined[i], 32'hffff_ffff, value, slverr);
    if (!slverr)
      tb_error($sformatf("write to undefined address %h not answered PSLVERR", undefined[i]));
  end
  sys_expect_reg(REG_CTRL, 32'h3, '1, "CTRL after writes to undefined addresses");
  sys_expect_reg(REG_CMD_TARGET, 32'h5, '1, "CMD_TARGET after writes to undefined addresses");
  apb.write(REG_CTRL, 32'h0);
  apb.write(REG_CMD_TARGET, 32'h0);

  tb_info("violation log and its interrupt");
  grant = '0;
  grant.opcode = H2D_GO;
  grant.state = GO_E;
  grant.cqid = 7'd99;
  host.inject_rsp.push_back(grant);
  sys_wait_cycles(20);
  sys_expect_reg(REG_IRQ_STATUS, 32'h1, '1, "IRQ_STATUS after a violation");
  if (irq !== 1'b0) tb_error("irq_o high with its enable clear");
  sys_expect_reg(REG_VLOG_COUNT, 1, '1, "VLOG_COUNT");
  sys_expect_reg(REG_VLOG_INFO, {13'd0, 1'b0, 8'd99, 4'(H2D_GO), 3'(CH_H2D_RSP), 3'(VIO_NO_ENTRY)
                 }, 32'h7_ffff, "VLOG_INFO of a grant naming no entry");
  apb.write(REG_IRQ_ENABLE, 32'h1);
  @(posedge clk);
  if (irq !== 1'b1) tb_error("irq_o low with a violation enabled");
  apb.write(REG_IRQ_STATUS, 32'h1);
  sys_expect_reg(REG_IRQ_STATUS, 0, '1, "IRQ_STATUS after W1C");
  @(posedge clk);
  if (irq !== 1'b0) tb_error("irq_o high after the violation was cleared");
  apb.write(REG_VLOG_POP, 32'h1);
  sys_expect_reg(REG_VLOG_COUNT, 0, '1, "VLOG_COUNT after pop");
  for (int i = 0; i < VLOG_ENTRIES + 4; i++) begin
    grant.cqid = 7'(100 + i);
    host.inject_rsp.push_back(grant);
  end
  sys_wait_cycles(60);
  sys_expect_reg(REG_VLOG_COUNT, VLOG_ENTRIES, '1, "VLOG_COUNT with the log full");
  sys_expect_reg(REG_VLOG_OVERFLOW, 4, '1, "VLOG_OVERFLOW");
  apb.transfer(1'b1, REG_VLOG_OVERFLOW, 32'h5a5a_5a5a, value, slverr);
  if (slverr) tb_error("write to VLOG_OVERFLOW answered PSLVERR");
  sys_expect_reg(REG_VLOG_OVERFLOW, 0, '1, "VLOG_OVERFLOW after a write");
  sys_expect_reg(sys_stat_addr(STAT_VIOLATION), VLOG_ENTRIES + 5, '1, "STAT_VIOLATION");
  for (int i = 0; i < VLOG_ENTRIES; i++) begin
    sys_expect_reg(REG_VLOG_INFO, {
                   13'd0, 1'b0, 8'(100 + i), 4'(H2D_GO), 3'(CH_H2D_RSP), 3'(VIO_NO_ENTRY)},
                   32'h7_ffff, "VLOG_INFO in order");
    apb.write(REG_VLOG_POP, 32'h1);
  end
  sys_expect_reg(REG_VLOG_COUNT, 0, '1, "VLOG_COUNT after popping all");
  apb.write(REG_IRQ_STATUS, 32'h7);
  apb.write(REG_IRQ_ENABLE, 32'h0);

  tb_info("mode-done and flush-done status with and without enable");
  sys_stage(15, SysBase, SysBase + 3, MODE_RSO, 1'b1);
  apb.write(REG_CMD, 32'h1);
  sys_wait_cycles(20000);
  sys_expect_reg(REG_IRQ_STATUS, 32'h2, '1, "IRQ_STATUS after a mode change");
  if (irq !== 1'b0) tb_error("irq_o high with mode-done disabled");
  apb.write(REG_IRQ_ENABLE, 32'h2);
  @(posedge clk);
  if (irq !== 1'b1) tb_error("irq_o low with mode-done enabled");
  apb.write(REG_IRQ_STATUS, 32'h2);
  sys_expect_reg(REG_IRQ_STATUS, 0, '1, "IRQ_STATUS after W1C");
  apb.write(REG_IRQ_ENABLE, 32'h0);
  sys_expect_reg(sys_region_addr(15, 'h10), 32'h5, 32'h7, "REGION 15 MODE");
  apb.write(REG_CMD, 32'h2);
  sys_wait_cycles(20000);
  sys_expect_reg(REG_IRQ_STATUS, 32'h4, '1, "IRQ_STATUS after a flush");
  if (irq !== 1'b0) tb_error("irq_o high with flush-done disabled");
  apb.write(REG_IRQ_ENABLE, 32'h4);
  @(posedge clk);
  if (irq !== 1'b1) tb_error("irq_o low with flush-done enabled");
  apb.write(REG_IRQ_STATUS, 32'h4);
  @(posedge clk);
  if (irq !== 1'b0) tb_error("irq_o high after flush-done was cleared");

  tb_info("commands while busy are ignored");
  apb.write(REG_IRQ_ENABLE, 32'h6);
  sys_stage(14, SysBase + 8, SysBase + 9, MODE_STREAM, 1'b1);
  apb.write(REG_CMD, 32'h1);
  apb.write(REG_CMD, 32'h2);
  sys_wait_irq(IRQ_MODE_DONE, SysWaitLimit, done);
  sys_wait_cycles(20000);
  sys_expect_reg(REG_IRQ_STATUS, 32'h0, '1,
                 "IRQ_STATUS after a flush command during a mode change");
  finish_test();
endtask

// Statistics counters against the testbench's own counts
task automatic test_sys_statistics();
  longint first = SysBase;
  logic [31:0] counters[STATS];
  logic [31:0] previous[STATS];
  logic [31:0] value;
  longint fills_before;
  longint snoops_before[4];
  longint drops_before;

  sys_model(0, 0, 2, 20, 0);
  for (int k = 0; k < 4096; k++) chx_model_add_line(first + k);
  for (int k = 0; k < 64; k++) chx_model_add_line(first + 8 * SETS + k);
  sys_start();
  for (int i = 0; i < STATS; i++)
    sys_expect_reg(sys_stat_addr(i), 0, '1, $sformatf("STAT %0d", i));

  tb_info("32 read misses, 32 read hits, 32 write hits, 32 write misses");
  fills_before = host.h2d_sent[2];
  for (int i = 0; i < 32; i++) begin
    axi.issue(sys_burst(1'b0, first + 8 * SETS + i, 0, 0, 1));
    axi.wait_idle();
  end
  for (int i = 0; i < 32; i++) begin
    axi.issue(sys_burst(1'b0, first + 8 * SETS + i, 0, 0, 1));
    axi.wait_idle();
  end
  for (int i = 0; i < 32; i++) begin
    axi.issue(sys_burst(1'b1, first + 8 * SETS + i, 0, 50, 1));
    axi.wait_idle();
  end
  for (int i = 0; i < 32; i++) begin
    axi.issue(sys_burst(1'b1, first + 8 * SETS + 32 + i, 0, 50, 1));
    axi.wait_idle();
  end
  sys_expect_reg(sys_stat_addr(STAT_READ_MISS), 32, '1, "STAT_READ_MISS");
  sys_expect_reg(sys_stat_addr(STAT_READ_HIT), 32, '1, "STAT_READ_HIT");
  sys_expect_reg(sys_stat_addr(STAT_WRITE_HIT), 32, '1, "STAT_WRITE_HIT");
  sys_expect_reg(sys_stat_addr(STAT_WRITE_MISS), 32, '1, "STAT_WRITE_MISS");
  sys_expect_reg(sys_stat_addr(STAT_FILL), 32'(host.h2d_sent[2] - fills_before), '1, "STAT_FILL");

  tb_info("evictions under each clean-victim policy");
  for (int policy = 0; policy < 3; policy++) begin
    apb.write(REG_CTRL, 32'(policy) << 1);
    for (int k = 0; k < 40; k++) begin
      axi.issue(sys_burst(1'b0, first + (k + 8 * policy) * SETS, 0, 0, 2));
      axi.wait_idle();
    end
  end
  apb.write(REG_CTRL, 32'h0);
  sys_expect_reg(sys_stat_addr(STAT_EVICT_DIRTY), 32'(host.d2h_req_count[D2H_DIRTY_EVICT]), '1,
                 "STAT_EVICT_DIRTY");
  sys_expect_reg(sys_stat_addr(STAT_EVICT_CLEAN), 32'(host.d2h_req_count[D2H_CLEAN_EVICT]), '1,
                 "STAT_EVICT_CLEAN");
  sys_expect_reg(sys_stat_addr(STAT_EVICT_NODATA), 32'(host.d2h_req_count[D2H_CLEAN_EVICT_ND]),
                 '1, "STAT_EVICT_NODATA");
  if (host.d2h_req_count[D2H_CLEAN_EVICT] == 0 || host.d2h_req_count[D2H_CLEAN_EVICT_ND] == 0)
    tb_error("the clean-victim policies sent no CleanEvict or no CleanEvictNoData");

  tb_info("random coherent traffic with discards enabled; counters must only grow");
  apb.write(REG_CTRL, 32'h1 | (32'(CLEAN_E_DATA) << 1));
  void'(chx_model_set("discard_enable", 1));
  void'(chx_model_set("drop_permille", 300));
  void'(chx_model_set("peers", 2));
  void'(chx_model_set("peer_permille", 40));
  void'(chx_model_set("snoop_permille", 100));
  void'(chx_model_set("go_mix", 1));
  for (int i = 0; i < 4; i++) snoops_before[i] = sys_snoops_by_opcode[i];
  drops_before = host.h2d_drop_count;
  host.clear_snoop_latency();
  for (int i = 0; i < STATS; i++) apb.read(sys_stat_addr(i), previous[i]);
  for (int round = 0; round < 6; round++) begin
    sys_traffic(first, 4096, 300, 50, 64);
    for (int i = 0; i < STATS; i++) begin
      apb.read(sys_stat_addr(i), counters[i]);
      if (counters[i] < previous[i])
        tb_error($sformatf("STAT %0d went down from %0d to %0d", i, previous[i], counters[i]));
      previous[i] = counters[i];
    end
  end
  axi.wait_idle();
  void'(chx_model_set("peer_permille", 0));
  void'(chx_model_set("snoop_permille", 0));
  sys_wait_model_idle(20000);
  for (int i = 0; i < STATS; i++) apb.read(sys_stat_addr(i), counters[i]);
  foreach (counters[i]) $display("MEASURE stat_%0d %0d", i, counters[i]);
  if (counters[STAT_READ_HIT] <= 32 || counters[STAT_READ_MISS] <= 32 ||
  counters[STAT_WRITE_HIT] <= 32 || counters[STAT_WRITE_MISS] <= 32)
    tb_error("hit and miss counters did not move under random traffic");
  if (longint'(counters[STAT_SNOOP_DATA]) != sys_snoops_by_opcode[SNP_DATA] ||
  longint'(counters[STAT_SNOOP_INV]) != sys_snoops_by_opcode[SNP_INV] ||
  longint'(counters[STAT_SNOOP_CUR]) != sys_snoops_by_opcode[SNP_CUR])
    tb_error($sformatf(
             "snoop counters %0d/%0d/%0d, the host sent %0d/%0d/%0d",
             counters[STAT_SNOOP_DATA],
             counters[STAT_SNOOP_INV],
             counters[STAT_SNOOP_CUR],
             sys_snoops_by_opcode[SNP_DATA],
             sys_snoops_by_opcode[SNP_INV],
             sys_snoops_by_opcode[SNP_CUR]
             ));
  if (longint'(counters[STAT_FILL]) != host.h2d_sent[2])
    tb_error($sformatf(
             "STAT_FILL %0d, %0d data messages sent", counters[STAT_FILL], host.h2d_sent[2]));
  if (longint'(counters[STAT_EVICT_DIRTY]) != host.d2h_req_count[D2H_DIRTY_EVICT])
    tb_error("STAT_EVICT_DIRTY differs from the DirtyEvict count");
  if (longint'(counters[STAT_DISCARD]) != host.h2d_drop_count)
    tb_error(
        $sformatf(
        "STAT_DISCARD %0d, %0d discard directives", counters[STAT_DISCARD], host.h2d_drop_count));
  if (host.h2d_drop_count == drops_before) tb_error("no discard directive was sent");
  if (counters[STAT_VIOLATION] != 0) tb_error("violations counted in legal traffic");
  if (longint'(counters[STAT_SNOOP_MAX_LAT]) > host.snoop_latency_max + 1 ||
  longint'(counters[STAT_SNOOP_MAX_LAT]) + 1 < host.snoop_latency_max)
    tb_error($sformatf(
             "STAT_SNOOP_MAX_LAT %0d, the ports saw %0d",
             counters[STAT_SNOOP_MAX_LAT],
             host.snoop_latency_max
             ));
  finish_test();
endtask

// SnpCur storm on modified lines while eviction and uncached data wait
task automatic test_sys_snpcur_storm();
  longint first = SysBase;
  longint uncached = SysBase + 40'h1_0000;
  int snoop_sets = 32;
  int storm = 6000;
  logic [AXI_DATA_W-1:0] values[longint];
  longint evict_before;
  longint wrinv_before;
  longint snoop_data_before;
  longint storm_start;
  int answered = 0;
  int data_seen = 0;
  bit storm_done = 1'b0;
  axi_burst writes[$];
  longint write_max = 0;

  sys_model(0, 0, 2, 20, 0);
  for (int t = 0; t < WAYS; t++)
    for (int s = 0; s < snoop_sets; s++) chx_model_add_line(first + t * SETS + s);
  for (int t = 0; t < 16; t++)
    for (int s = 64; s < 72; s++) chx_model_add_line(first + t * SETS + s);
  sys_start();
  sys_mode_change(0, uncached, uncached + 511, MODE_RSO, 1'b1);

  tb_info("make the snooped lines modified");
  for (int t = 0; t < WAYS; t++)
    for (int s = 0; s < snoop_sets; s++) begin
      axi_burst burst = sys_burst(1'b1, first + t * SETS + s, 0, 100, s);
      values[first+t*SETS+s] = burst.data[0];
      axi.issue(burst);
    end
  axi.wait_idle();

  evict_before = sys_evict_data_count;
  wrinv_before = sys_wrinv_data_count;
  snoop_data_before = sys_snoop_data_count;
  host.clear_snoop_latency();
  sys_pull_data_max = 0;
  storm_start = cycle;
  tb_info("SnpCur a cycle, alternating banks, with dirty evictions and WrInv writes");
  fork
    begin
      for (int n = 0; n < storm; n++) begin
        int uqid = 128 + n % 128;
        longint line = first + ((n / snoop_sets) % WAYS) * SETS + n % snoop_sets;
        h2d_req_t snoop;
        while (host.local_uqid[uqid] || host.inject_req.size() > 1) @(posedge clk);
        snoop = '0;
        snoop.opcode = SNP_CUR;
        snoop.uqid = uqid_t'(uqid);
        snoop.htx = htx_t'(line);
        snoop.line = line_addr_t'(line);
        sys_snoop_line[uqid] = line;
        host.local_uqid[uqid] = 1'b1;
        host.inject_req.push_back(snoop);
      end
      storm_done = 1'b1;
    end
    begin
      for (int i = 0; i < 1200; i++) begin
        longint line = i % 2 ? uncached + $urandom_range(
            511
        ) : first + ($urandom_range(
            15
        )) * SETS + $urandom_range(
            71, 64
        );
        axi_burst burst = sys_burst(1'b1, line, 0, 50, $urandom_range(AXI_IDS - 1));
        while (axi.pending_count() >= 16) @(posedge clk);
        axi.issue(burst);
        writes.push_back(burst);
        if (storm_done) break;
      end
    end
    begin
      while (!storm_done || answered < storm || data_seen < storm) begin
        @(posedge clk);
        while (host.local_rsp.size() != 0) begin
          d2h_rsp_t response = host.local_rsp.pop_front();
          void'(host.local_rsp_cycle.pop_front());
          if (response.opcode != RSP_V_FWD_V)
            tb_error($sformatf(
                     "SnpCur on modified line %h answered %0d",
                     sys_snoop_line[response.uqid],
                     response.opcode
                     ));
          answered++;
        end
        while (host.local_data.size() != 0) begin
          d2h_data_t message = host.local_data.pop_front();
          longint line = sys_snoop_line[message.tag];
          void'(host.local_data_cycle.pop_front());
          if (message.bogus || message.mask != '1 || message.data !== values[line])
            tb_error($sformatf("SnpCur data for line %h is not the line's value", line));
          host.local_uqid[message.tag] = 1'b0;
          data_seen++;
        end
        if (cycle - storm_start > 200000) begin
          tb_error("snoop storm did not finish");
          break;
        end
      end
    end
  join
  axi.wait_idle();
  $display("MEASURE snpcur_storm_snoop_data_per_cycle %0.3f",
           real'(sys_snoop_data_count - snoop_data_before) / real'(cycle - storm_start));
  $display("MEASURE snpcur_storm_writepull_to_data_max_cycles %0d", sys_pull_data_max);
  $display("MEASURE snpcur_storm_response_max_cycles %0d", host.snoop_latency_max);
  foreach (writes[i])
    if (writes[i].done_cycle - writes[i].accept_cycle > write_max)
      write_max = writes[i].done_cycle - writes[i].accept_cycle;
  $display("MEASURE snpcur_storm_write_max_cycles %0d", write_max);
  if (host.rsp_credit_starved_cycles != 0)
    tb_error("the device ran out of response credit during the storm");
  tb_info($sformatf(
          "%0d eviction and %0d WrInv data messages during the storm",
          sys_evict_data_count - evict_before,
          sys_wrinv_data_count - wrinv_before
          ));
  if (sys_evict_data_count == evict_before || sys_wrinv_data_count == wrinv_before)
    tb_error("no eviction or no WrInv data left during the storm");
  if (host.snoop_latency_max > 40)
    tb_error($sformatf(
             "SnpCur answered after %0d cycles, the specification's bound is 40",
             host.snoop_latency_max
             ));
  finish_test();
endtask

// Nine lines a set accessed in turn against a 200-cycle host, so a miss evicts a line that is
// accessed again soon, often while its eviction is open. Writes make every victim dirty;
// with +clean_nodata the thrash reads, and every clean victim sends CleanEvictNoData.
task automatic test_sys_evict_thrash();
  localparam int Tags = WAYS + 1;
  localparam int BurstLines = 8;
  longint first = SysBase + 40'h8_0000;
  bit clean = $test$plusargs("clean_nodata");
  int sets = 64;
  int rounds = 2;
  int accesses = 0;
  longint start_cycle;
  longint start_fills;
  longint start_evictions;
  longint evictions;
  real rate;

  void'($value$plusargs("thrash_sets=%d", sets));
  void'($value$plusargs("thrash_rounds=%d", rounds));
  sys_model(0, 0, 200, 200, 0);
  for (int tag = 0; tag < Tags; tag++)
  for (int set = 0; set < sets; set++) chx_model_add_line(first + longint'(tag) * SETS + set);
  axi.watchdog_cycles = 50000;
  sys_start();
  if (clean) apb.write(REG_CTRL, 32'(CLEAN_NODATA) << 1);

  tb_info($sformatf("fill every way of %0d sets with %s lines", sets, clean ? "clean" : "dirty"));
  for (int tag = 0; tag < WAYS; tag++)
  for (int set = 0; set < sets; set += BurstLines)
  axi.issue(sys_burst(!clean, first + longint'(tag) * SETS + set, BurstLines - 1, 100,
                      (tag * sets + set) / BurstLines % AXI_IDS));
  axi.wait_idle();

  tb_info($sformatf("%0d rounds over %0d lines a set, %0d bursts outstanding", rounds, Tags,
                    2 * AXI_RD_OUTSTANDING));
  start_cycle = cycle;
  start_fills = host.h2d_sent[2];
  start_evictions = host.d2h_req_count[D2H_DIRTY_EVICT] + host.d2h_req_count[D2H_CLEAN_EVICT] +
      host.d2h_req_count[D2H_CLEAN_EVICT_ND];
  for (int step = 0; step < rounds * Tags; step++) begin
    int tag = (WAYS + step) % Tags;
    for (int set = 0; set < sets; set += BurstLines) begin
      while (axi.pending_count() >= 2 * AXI_RD_OUTSTANDING) @(posedge clk);
      axi.issue(sys_burst(!clean, first + longint'(tag) * SETS + set, BurstLines - 1, 100,
                          accesses % AXI_IDS));
      accesses++;
    end
    tb_info($sformatf("issued %0d of %0d passes", step + 1, rounds * Tags));
  end
  axi.wait_idle();

  evictions = host.d2h_req_count[D2H_DIRTY_EVICT] + host.d2h_req_count[D2H_CLEAN_EVICT] +
      host.d2h_req_count[D2H_CLEAN_EVICT_ND] - start_evictions;
  rate = real'(host.h2d_sent[2] - start_fills) / real'(cycle - start_cycle);
  $display("MEASURE evict_thrash_%s_fills_per_cycle %0.3f", clean ? "clean_nodata" : "dirty",
           rate);
  tb_info($sformatf("%0d bursts, %0d fills and %0d evictions in %0d cycles", accesses,
                    host.h2d_sent[2] - start_fills, evictions, cycle - start_cycle));
  if (host.h2d_sent[2] == start_fills) tb_error("no miss in the thrash");
  if (evictions != host.h2d_sent[2] - start_fills)
    tb_error($sformatf("%0d evictions for %0d fills into full sets", evictions,
                       host.h2d_sent[2] - start_fills));
  finish_test();
endtask

`endif
