// Top-level tests, selected with +test=NAME

localparam longint BaseLine = 40'h00_0100_0000;

string test_name;
int unsigned model_seed;
longint max_cycles = 3000000;
int pool_tags = 12;
int pool_offsets = 8;
int bursts = 2000;
bit test_done;

// Line pool: more tags a set than ways, so lines are evicted
function automatic longint pool_line(input int tag, input int offset);
  return BaseLine + longint'(tag) * SETS + longint'(offset);
endfunction

task automatic build_pool(input int tags, input int offsets);
  pool_tags = tags;
  pool_offsets = offsets;
  for (int t = 0; t < tags; t++)
    for (int o = 0; o < offsets; o++) chx_model_add_line(pool_line(t, o));
endtask

function automatic logic [AXI_DATA_W-1:0] random_line();
  logic [AXI_DATA_W-1:0] value;
  for (int w = 0; w < AXI_DATA_W / 32; w++) value[32*w+:32] = $urandom;
  return value;
endfunction

function automatic logic [AXI_STRB_W-1:0] random_strobe(input int full_percent);
  if ($urandom_range(99) < full_percent) return '1;
  return {$urandom, $urandom};
endfunction

// Fill write beats; strobes stay inside the lanes of narrow beats
function automatic void fill_write(input axi_burst burst, input int full_percent);
  for (int unsigned beat = 0; beat <= burst.len; beat++) begin
    burst.data.push_back(random_line());
    burst.strb.push_back(random_strobe(full_percent) & AXI_STRB_W'(burst.beat_mask(beat)));
  end
endfunction

function automatic axi_burst line_burst(input bit is_write, input longint line, input int len);
  axi_burst burst = new(
      is_write, axi_id_t'($urandom), addr_t'(line) << LINE_OFFSET_W, len, 6, AXI_BURST_INCR
  );
  if (is_write) fill_write(burst, 100);
  return burst;
endfunction

function automatic axi_burst random_burst(input bit is_write);
  int tag = $urandom_range(pool_tags - 1);
  int kind = $urandom_range(99);
  int unsigned len = 0;
  int unsigned size = 6;
  logic [1:0] burst_type = AXI_BURST_INCR;
  addr_t addr;
  axi_burst burst;

  if (kind < 70) begin
    int first = $urandom_range(pool_offsets - 1);
    len  = $urandom_range(pool_offsets - 1 - first);
    addr = addr_t'(pool_line(tag, first)) << LINE_OFFSET_W;
  end else if (kind < 85 && pool_offsets >= 2) begin
    int choice = $urandom_range(2);
    len = choice == 0 ? 1 : choice == 1 ? 3 : 7;
    if (len >= pool_offsets) len = 1;
    burst_type = AXI_BURST_WRAP;
    addr = addr_t'(pool_line(tag, $urandom_range(pool_offsets - 1))) << LINE_OFFSET_W;
  end else begin
    size = $urandom_range(5);
    addr = (addr_t'(pool_line(tag, $urandom_range(pool_offsets - 1))) << LINE_OFFSET_W) +
        addr_t'($urandom_range(63) & ~((1 << size) - 1));
  end
  burst = new(is_write, axi_id_t'($urandom), addr, len, size, burst_type);
  burst.lock = $urandom_range(19) == 0;
  if (is_write) fill_write(burst, 60);
  return burst;
endfunction

// Bursts the accelerator port must refuse with SLVERR
function automatic axi_burst error_burst(input bit is_write);
  int tag = $urandom_range(pool_tags - 1);
  int unsigned len = $urandom_range(3, 1);
  int unsigned size = $urandom_range(1) ? 6 : $urandom_range(5);
  logic [1:0] burst_type = size == 6 ? AXI_BURST_FIXED : ($urandom_range(
      1
  ) ? AXI_BURST_INCR : AXI_BURST_FIXED);
  addr_t addr = addr_t'(pool_line(tag, 0)) << LINE_OFFSET_W;
  axi_burst burst = new(is_write, axi_id_t'($urandom), addr, len, size, burst_type);
  if (is_write) fill_write(burst, 50);
  return burst;
endfunction

// Model settings from plusargs
task automatic apply_settings();
  string names[] = '{
      "peers",
      "peer_permille",
      "snoop_permille",
      "multi_snoop_permille",
      "snoops_max",
      "latency_min",
      "latency_max",
      "data_latency_min",
      "data_latency_max",
      "go_mix",
      "err_permille",
      "drop_permille",
      "discard_enable",
      "snoop_bound",
      "writepull_bound",
      "queue_limit",
      "trace"
  };
  int value;
  foreach (names[i])
    if ($value$plusargs({names[i], "=%d"}, value)) begin
      void'(chx_model_set(names[i], value));
      tb_info($sformatf("model %s = %0d", names[i], value));
    end
  if ($value$plusargs("r_ready=%d", value)) axi.r_ready_percent = value;
  if ($value$plusargs("b_ready=%d", value)) axi.b_ready_percent = value;
  if ($value$plusargs("host_send=%d", value)) host.send_percent = value;
  if ($value$plusargs("credit_return=%d", value)) host.credit_return_percent = value;
  if ($value$plusargs("bursts=%d", value)) bursts = value;
  if ($value$plusargs("max_cycles=%d", value)) max_cycles = value;
  if ($value$plusargs("watchdog=%d", value)) axi.watchdog_cycles = value;
endtask

task automatic reset_dut(input int cycles);
  rst_n = 1'b0;
  repeat (cycles) @(posedge clk);
  @(negedge clk);
  rst_n = 1'b1;
endtask

task automatic wait_link();
  int waited = 0;
  while (link_ready !== 1'b1 && waited < 1000) begin
    @(posedge clk);
    waited++;
  end
  if (link_ready !== 1'b1) tb_error("link_ready_o not high 1000 cycles after reset");
endtask

task automatic start_test();
  logic [APB_DATA_W-1:0] id_value;
  void'(chx_model_set("snoop_tags", 64));
  void'(chx_model_set("host_tag_bits", HTX_W));
  void'(chx_model_set("peers", 0));
  case (test_name)
    "random_coherent", "snoop_storm", "reset_mid_traffic": begin
      void'(chx_model_set("peers", 2));
      void'(chx_model_set("peer_permille", 40));
      void'(chx_model_set("go_mix", 1));
      void'(chx_model_set("latency_max", 60));
      void'(chx_model_set("multi_snoop_permille", 100));
    end
    default: ;
  endcase
  if (test_name == "snoop_storm") begin
    void'(chx_model_set("snoop_permille", 500));
    void'(chx_model_set("multi_snoop_permille", 300));
  end
  if (test_name == "random_rw") begin
    axi.r_ready_percent = 80;
    axi.b_ready_percent = 80;
  end
  apply_settings();
  host.model_running = 1'b1;

  tb_info($sformatf("test %s, model seed %0d", test_name, model_seed));
  reset_dut(20);
  wait_link();
  apb.read(REG_ID, id_value);
  if (id_value !== CHX_ID_VALUE)
    tb_error($sformatf("ID register reads %h, expected %h", id_value, CHX_ID_VALUE));
endtask

// Random traffic with a bounded number of bursts queued
task automatic run_random(input int count, input int write_percent);
  for (int i = 0; i < count; i++) begin
    while (axi.pending_count() > 96) @(posedge clk);
    axi.issue(random_burst($urandom_range(99) < write_percent));
    if (i % 500 == 499) tb_info($sformatf("issued %0d of %0d bursts", i + 1, count));
    if ($urandom_range(3) == 0) @(posedge clk);
  end
endtask

// Drain: every line is snooped away, then memory is compared with the model
task automatic finish_test();
  int waited = 0;
  string line;

  tb_info("waiting for the accelerator port to go idle");
  axi.wait_idle();
  tb_info("final snoops of every line");
  chx_model_final_begin(cycle);
  while (!chx_model_idle() && waited < 200000) begin
    @(posedge clk);
    waited++;
  end
  if (!chx_model_idle()) tb_error("host transactions still open 200000 cycles into the drain");
  chx_model_final_check(cycle);
  repeat (4) @(posedge clk);

  for (int i = 0;; i++) begin
    line = chx_model_stat_line(i);
    if (line.len() == 0) break;
    $display("model stat %s", line);
  end
  $display("MEASURE snoop_response_max_cycles %0d", chx_model_stat("snoop_response", 2));
  if (chx_model_stat("snoop_response", 0) != 0)
    $display(
        "MEASURE snoop_response_mean_cycles %0.2f",
        real'(chx_model_stat(
            "snoop_response", 1
        )) / real'(chx_model_stat(
            "snoop_response", 0
        ))
    );
  $display("AXI: %0d R beats, %0d W beats, %0d B, max read latency %0d", axi.r_beats, axi.w_beats,
           axi.b_count, axi.max_read_latency);
  verdict();
endtask

task automatic verdict();
  bound.finish();
  test_done = 1'b1;
  if (error_count == 0) $display("TEST PASSED");
  else begin
    $display("%0d errors", error_count);
    $display("TEST FAILED");
  end
  $finish;
endtask

// Violation log, read over APB, against the model's expected entries
task automatic check_violation_log();
  logic [APB_DATA_W-1:0] count;
  logic [APB_DATA_W-1:0] info;
  logic [APB_DATA_W-1:0] address_lo;
  logic [APB_DATA_W-1:0] address_hi;

  repeat (50) @(posedge clk);
  apb.read(REG_VLOG_COUNT, count);
  tb_info($sformatf(
          "violation log holds %0d entries, %0d expected",
          count,
          chx_model_stat(
              "host_violations_expected", 0
          )
          ));
  void'(chx_model_set("vlog_count", int'(count)));
  apb.read(REG_IRQ_STATUS, info);
  if (info[IRQ_VIOLATION] !== (count != 0))
    tb_error($sformatf(
             "IRQ_STATUS violation bit %b with %0d log entries", info[IRQ_VIOLATION], count));
  for (int n = 0; n < int'(count); n++) begin
    apb.read(REG_VLOG_INFO, info);
    apb.read(REG_VLOG_ADDR_LO, address_lo);
    apb.read(REG_VLOG_ADDR_HI, address_hi);
    tb_info($sformatf("log entry %0d: info %h address %h%h", n, info, address_hi, address_lo));
    void'(chx_model_set("vlog_info", int'(info)));
    void'(chx_model_set("vlog_addr_lo", int'(address_lo)));
    void'(chx_model_set("vlog_addr_hi", int'(address_hi)));
    apb.write(REG_VLOG_POP, 1);
  end
endtask

// Tests
task automatic test_smoke();
  longint   line_a = pool_line(0, 0);
  longint   line_b = pool_line(1, 3);
  axi_burst burst;

  build_pool(2, 8);
  start_test();
  tb_info("read miss");
  axi.issue(line_burst(1'b0, line_a, 0));
  axi.wait_idle();
  tb_info("read hit");
  axi.issue(line_burst(1'b0, line_a, 0));
  axi.wait_idle();
  tb_info("write hit");
  axi.issue(line_burst(1'b1, line_a, 0));
  axi.wait_idle();
  axi.issue(line_burst(1'b0, line_a, 0));
  axi.wait_idle();
  tb_info("write miss, partial strobe");
  burst = new(1'b1, 6'd5, addr_t'(line_b) << LINE_OFFSET_W, 0, 6, AXI_BURST_INCR);
  fill_write(burst, 0);
  axi.issue(burst);
  axi.wait_idle();
  axi.issue(line_burst(1'b0, line_b, 0));
  axi.wait_idle();
  if (axi.r_beats != 4 || axi.b_count != 2)
    tb_error($sformatf("smoke saw %0d R beats and %0d B, expected 4 and 2", axi.r_beats, axi.b_count
             ));
  finish_test();
endtask

task automatic test_random(input int write_percent);
  int tags = 12;
  int offsets = 8;

  void'($value$plusargs("pool_tags=%d", tags));
  void'($value$plusargs("pool_offsets=%d", offsets));

  // A WRAP burst stays inside the pool only when the offsets are a power of two
  if (offsets < 2 || (offsets & (offsets - 1)) != 0)
    tb_error($sformatf("pool_offsets %0d is not a power of two of at least 2", offsets));
  build_pool(tags, offsets);
  start_test();
  run_random(bursts, write_percent);
  finish_test();
endtask

task automatic test_read_hit_latency();
  longint latency_min = 1 << 30;
  longint latency_max = 0;

  build_pool(1, 8);
  start_test();
  for (int o = 0; o < 8; o++) axi.issue(line_burst(1'b0, pool_line(0, o), 0));
  axi.wait_idle();
  for (int o = 0; o < 8; o++) begin
    repeat (20) @(posedge clk);
    axi.issue(line_burst(1'b0, pool_line(0, o), 0));
    axi.wait_idle();
    if (axi.last_read_latency < latency_min) latency_min = axi.last_read_latency;
    if (axi.last_read_latency > latency_max) latency_max = axi.last_read_latency;
  end
  $display("MEASURE read_hit_latency_cycles %0d", latency_max);
  if (latency_min != 8 || latency_max != 8)
    tb_error($sformatf(
             "read hit latency %0d to %0d cycles, the specification's figure is 8",
             latency_min,
             latency_max
             ));
  finish_test();
endtask

task automatic test_hit_throughput();
  real read_rate;
  real write_rate;

  build_pool(1, 64);
  start_test();
  tb_info("warm 64 lines as modified");
  for (int o = 0; o < 64; o += 16) axi.issue(line_burst(1'b1, pool_line(0, o), 15));
  axi.wait_idle();
  axi.clear_measures();
  tb_info("stream read hits on lines 0-31 and write hits on lines 32-63");
  for (int i = 0; i < 64; i++) begin
    axi.issue(line_burst(1'b0, pool_line(0, (i % 2) * 16), 15));
    axi.issue(line_burst(1'b1, pool_line(0, 32 + (i % 2) * 16), 15));
  end
  axi.wait_idle();
  read_rate  = real'(axi.r_beats) / real'(axi.last_r_cycle - axi.first_r_cycle + 1);
  write_rate = real'(axi.w_beats) / real'(axi.last_w_cycle - axi.first_w_cycle + 1);
  $display("MEASURE hit_read_beats_per_cycle %0.3f", read_rate);
  $display("MEASURE hit_write_beats_per_cycle %0.3f", write_rate);
  if (read_rate < 0.95 || write_rate < 0.95)
    tb_error($sformatf(
             "hit throughput %0.3f reads and %0.3f writes a cycle, below one a bank",
             read_rate,
             write_rate
             ));
  finish_test();
endtask

task automatic test_axi_errors();
  build_pool(2, 8);
  start_test();
  for (int i = 0; i < 200; i++) begin
    int pick = $urandom_range(3);
    while (axi.pending_count() > 32) @(posedge clk);
    if (pick == 0) axi.issue(error_burst(1'b0));
    else if (pick == 1) axi.issue(error_burst(1'b1));
    else axi.issue(random_burst(pick == 3));
  end
  finish_test();
endtask

task automatic test_reset_mid_traffic();
  build_pool(12, 8);
  start_test();
  for (int round = 0; round < 3; round++) begin
    int run_cycles = $urandom_range(5000, 2000);
    longint stop = cycle + run_cycles;
    tb_info($sformatf("reset round %0d: traffic for %0d cycles", round, run_cycles));
    while (cycle < stop) begin
      if (axi.pending_count() < 96) axi.issue(random_burst($urandom_range(1)));
      @(posedge clk);
    end

    // Reset mid-cycle with traffic and credits outstanding
    tb_info($sformatf("reset with %0d bursts outstanding", axi.pending_count()));
    axi.hold_ar_in_reset = 1'b1;
    #0.7;
    rst_n = 1'b0;
    repeat ($urandom_range(20, 5)) @(posedge clk);
    @(negedge clk);
    axi.issue(line_burst(1'b0, pool_line($urandom_range(11), $urandom_range(7)), 0));
    axi.hold_ar_in_reset = 1'b0;
    rst_n = 1'b1;
    @(posedge clk);
    #0.1;
    if (!axi_ar_valid) tb_error("the first AXI read was not offered in the cycle after reset");
    if (axi.reset_accepts != 0) tb_error("an AXI ready was high in reset");
    wait_link();
  end
  run_random(500, 50);
  finish_test();
endtask

`include "chx_tb_tests_race.svh"

// Cycle bound on the whole test
initial begin
  wait (cycle >= max_cycles);
  $error("test did not finish in %0d cycles", max_cycles);
  $display("TEST FAILED");
  $finish;
end

initial begin
  rst_n = 1'b0;
  cycle = 0;
  if (!$value$plusargs("test=%s", test_name)) test_name = "smoke";
  model_seed = $urandom;
  chx_model_init(int'(model_seed));
  case (test_name)
    "smoke": test_smoke();
    "random_rw": test_random(50);
    "random_coherent": test_random(50);
    "snoop_storm": test_random(50);
    "read_hit_latency": test_read_hit_latency();
    "hit_throughput": test_hit_throughput();
    "axi_errors": test_axi_errors();
    "reset_mid_traffic": test_reset_mid_traffic();
`include "chx_tb_tests_sys.svh"
`include "chx_tb_tests_mut.svh"
`include "chx_tb_tests_progress.svh"
`include "chx_tb_tests_share.svh"
`include "chx_tb_tests_wait.svh"
`include "chx_tb_tests_order.svh"
`include "chx_tb_tests_evict.svh"
`include "chx_tb_tests_proto.svh"
`include "chx_tb_tests_race.svh"
    default: begin
      tb_error($sformatf("unknown test %s", test_name));
      verdict();
    end
  endcase
end
