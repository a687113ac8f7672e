// Accelerator port unit testbench

module chx_axi_port_tb;
  import chx_pkg::*;

  parameter int unsigned CYCLES = 30000;
  parameter int unsigned RESETS = 2;
  parameter int unsigned FEW_IDS = 0;
  parameter int unsigned BACKPRESSURE = 30;

  localparam int unsigned WatchdogCycles = 6000;
  localparam int unsigned DrainLimit = 8000;
  localparam int unsigned TimingRuns = 12;
  localparam int unsigned Pages = 6;
  localparam int unsigned PullLimit = 300;

  // Clock and reset
  logic clk;
  logic rst_n;
  int unsigned cycle;
  int unsigned errors;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // Port signals
  cfg_t cfg;
  logic ar_valid;
  logic ar_ready;
  axi_ax_t ar;
  logic aw_valid;
  logic aw_ready;
  axi_ax_t aw;
  logic w_valid;
  logic w_ready;
  axi_w_t w;
  logic b_valid;
  logic b_ready;
  axi_b_t b;
  logic r_valid;
  logic r_ready;
  axi_r_t r;
  logic drain_active;
  line_range_t [1:0] drain_range;
  logic idle;
  logic [BANKS-1:0] bank_rd_valid;
  line_op_t [BANKS-1:0] bank_rd_op;
  logic [BANKS-1:0] bank_rd_ready;
  logic [BANKS-1:0] bank_wr_valid;
  line_op_t [BANKS-1:0] bank_wr_op;
  logic [BANKS-1:0] bank_wr_ready;
  logic [BANKS-1:0] wdb_req;
  slot_t [BANKS-1:0] wdb_slot;
  logic [BANKS-1:0] wdb_gnt;
  logic [BANKS-1:0] share_first;
  logic [BANKS-1:0] share_last;
  wdb_word_t wdb_data;
  logic [BANKS-1:0] rdb_valid;
  rdb_write_t [BANKS-1:0] rdb;
  logic [BANKS-1:0] wr_done_valid;
  wr_done_t [BANKS-1:0] wr_done;
  logic pull_valid;
  wr_pull_t pull;
  logic pull_ready;
  logic pull_done_valid;
  trk_idx_t pull_done_idx;
  logic hif_valid;
  d2h_data_t hif_data;
  logic hif_ready;

  chx_axi_port u_dut (
      .clk_i                    (clk),
      .rst_ni                   (rst_n),
      .cfg_i                    (cfg),
      .axi_aw_valid_i           (aw_valid),
      .axi_aw_ready_o           (aw_ready),
      .axi_aw_i                 (aw),
      .axi_w_valid_i            (w_valid),
      .axi_w_ready_o            (w_ready),
      .axi_w_i                  (w),
      .axi_b_valid_o            (b_valid),
      .axi_b_ready_i            (b_ready),
      .axi_b_o                  (b),
      .axi_ar_valid_i           (ar_valid),
      .axi_ar_ready_o           (ar_ready),
      .axi_ar_i                 (ar),
      .axi_r_valid_o            (r_valid),
      .axi_r_ready_i            (r_ready),
      .axi_r_o                  (r),
      .ctl_axi_drain_active_i   (drain_active),
      .ctl_axi_drain_range_i    (drain_range),
      .axi_ctl_idle_o           (idle),
      .axi_bank_rd_valid_o      (bank_rd_valid),
      .axi_bank_rd_op_o         (bank_rd_op),
      .bank_axi_rd_ready_i      (bank_rd_ready),
      .axi_bank_wr_valid_o      (bank_wr_valid),
      .axi_bank_wr_op_o         (bank_wr_op),
      .bank_axi_wr_ready_i      (bank_wr_ready),
      .bank_axi_wdb_req_i       (wdb_req),
      .bank_axi_wdb_slot_i      (wdb_slot),
      .bank_axi_share_first_i   (share_first),
      .bank_axi_share_last_i    (share_last),
      .axi_bank_wdb_gnt_o       (wdb_gnt),
      .axi_bank_wdb_data_o      (wdb_data),
      .bank_axi_rdb_valid_i     (rdb_valid),
      .bank_axi_rdb_i           (rdb),
      .bank_axi_wr_done_valid_i (wr_done_valid),
      .bank_axi_wr_done_i       (wr_done),
      .trk_axi_pull_valid_i     (pull_valid),
      .trk_axi_pull_i           (pull),
      .axi_trk_pull_ready_o     (pull_ready),
      .axi_trk_pull_done_valid_o(pull_done_valid),
      .axi_trk_pull_done_idx_o  (pull_done_idx),
      .axi_hif_data_valid_o     (hif_valid),
      .axi_hif_data_o           (hif_data),
      .hif_axi_data_ready_i     (hif_ready)
  );

  // ---------------------------------------------------------------------------------------------
  // Reference: burst rules, lines and regions

  function automatic bit burst_error(logic [1:0] burst, logic [2:0] size, logic [7:0] len);
    if (burst == 2'b00 || burst == 2'b11) return 1'b1;
    if (size > 3'd6) return 1'b1;
    if (len != 0 && size != 3'd6) return 1'b1;
    if (burst == 2'b10 && !(len == 1 || len == 3 || len == 7 || len == 15)) return 1'b1;
    return 1'b0;
  endfunction

  function automatic line_addr_t beat_line(axi_ax_t ax, int unsigned beat);
    logic [ADDR_W-1:0] address;
    logic [ADDR_W-1:0] total;
    logic [ADDR_W-1:0] base;
    if (ax.burst == 2'b10) begin
      total = ADDR_W'((int'(ax.len) + 1) * 64);
      base = ax.addr & ~(total - 1);
      address = base + ((ax.addr - base + ADDR_W'(beat * 64)) % total);
    end else begin
      address = {ax.addr[ADDR_W-1:6], 6'd0} + ADDR_W'(beat * 64);
    end
    return address[ADDR_W-1:6];
  endfunction

  function automatic region_mode_e expected_mode(line_addr_t line);
    for (int region = 0; region < REGIONS; region++) begin
      if (cfg.regions[region].valid && line >= cfg.regions[region].base &&
          line <= cfg.regions[region].limit) begin
        return cfg.regions[region].mode;
      end
    end
    return cfg.default_mode;
  endfunction

  function automatic bit in_drain(line_addr_t line, line_range_t [1:0] ranges);
    return (line >= ranges[0].base && line <= ranges[0].limit) ||
        (line >= ranges[1].base && line <= ranges[1].limit);
  endfunction

  function automatic line_data_t read_pattern(line_addr_t line, int unsigned version);
    line_data_t data;
    for (int word = 0; word < 16; word++) begin
      data[word*32+:32] = line[31:0] ^ {line[39:32], 24'd0} ^ (version * 32'h9E37_79B9) ^
          (word * 32'h0100_0193);
    end
    return data;
  endfunction

  function automatic bit masked_equal(line_data_t left, line_data_t right, byte_mask_t mask);
    for (int lane = 0; lane < LINE_BYTES; lane++) begin
      if (mask[lane] && left[lane*8+:8] != right[lane*8+:8]) return 1'b0;
    end
    return 1'b1;
  endfunction

  task automatic fail(string message);
    errors++;
    if (errors <= 20) $error("cycle %0d: %s", cycle, message);
  endtask

  // ---------------------------------------------------------------------------------------------
  // Scoreboard state

  typedef struct {
    axi_id_t id;
    line_addr_t line;
    bit error_burst;
    bit last;
    int unsigned version;
    bit returned;
    bit bank_error;
  } read_beat_t;

  typedef struct {
    int burst;
    line_addr_t line;
    bit error_burst;
    bit has_data;
    bit last;
    byte_mask_t strb;
    line_data_t data;
    bit done;
  } write_beat_t;

  typedef struct {
    axi_id_t id;
    bit error_burst;
    int ops_total;
    int ops_done;
    bit any_error;
    int w_left;
    int unsigned aw_cycle;
  } write_burst_t;

  typedef struct {
    int beat;
    slot_t slot;
    int unsigned due;
    bit error;
    bit leaving;
  } bank_read_t;

  typedef struct {
    int beat;
    slot_t slot;
    int reads;
    int unsigned due;
    bit uncached;
    bit error;
    bit leaving;
  } bank_write_t;

  typedef struct {
    int beat;
    slot_t slot;
    trk_idx_t idx;
    bit error;
    bit sent;
    int unsigned start;
  } pull_entry_t;

  typedef struct {
    axi_ax_t ax;
    int first_beat;
  } master_burst_t;

  read_beat_t read_beats[int];
  int read_beat_count;
  int read_op_queue[$];
  int read_order[AXI_IDS][$];

  write_beat_t write_beats[int];
  int write_beat_count;
  write_burst_t write_bursts[int];
  int write_burst_count;
  int write_w_queue[$];
  int write_op_queue[$];
  int write_order[AXI_IDS][$];

  bank_read_t bank_reads[BANKS][$];
  bank_write_t bank_writes[BANKS][$];
  bit read_slot_busy[RDB_ENTRIES];
  bit write_slot_busy[WDB_ENTRIES];
  bit drain_old_reads[int];
  bit drain_old_writes[int];
  pull_entry_t pull_waiting[$];
  pull_entry_t pull_active[$];
  int wdb_expect_beat;
  int wdb_expect_bank;
  int unsigned version_count;
  int unsigned pull_index_count;

  master_burst_t ar_pending[$];
  master_burst_t aw_pending[$];
  int w_pending[$];
  write_beat_t master_w_beats[int];
  int master_w_count;

  // Test control
  bit generate_traffic;
  bit timing_mode;
  bit flood;
  int unsigned reset_count;
  int unsigned last_progress;
  int unsigned drain_start;
  bit drain_seen_idle;
  bit previous_drain_active;
  line_range_t [1:0] previous_drain_range;
  line_addr_t page_base[Pages];
  int unsigned timing_ar_cycle;
  int unsigned timing_accept_cycle;
  int timing_beat;
  int unsigned timing_checked;
  int unsigned stat_reads;
  int unsigned stat_writes;
  int unsigned stat_slverr_reads;
  int unsigned stat_slverr_writes;
  int unsigned stat_pulls;
  int unsigned stat_drains;

  // Bank model drive state
  bit [BANKS-1:0] write_style_grant;
  bit [BANKS-1:0] write_allow;
  bit [BANKS-1:0] write_random_ready;
  bit [BANKS-1:0] reread_valid;
  slot_t [BANKS-1:0] reread_slot;
  int reread_beat[BANKS];

  // A bank either reads the buffer for its presented write and takes it in the same cycle, or
  // takes it at random and reads the buffer later, as a replay would.
  for (genvar bank = 0; bank < BANKS; bank++) begin : gen_bank_drive
    assign wdb_req[bank] = write_style_grant[bank] ? bank_wr_valid[bank] : reread_valid[bank];
    assign wdb_slot[bank] = write_style_grant[bank] ? bank_wr_op[bank].slot : reread_slot[bank];
    assign bank_wr_ready[bank] = write_style_grant[bank] ?
        (bank_wr_valid[bank] && wdb_gnt[bank] && write_allow[bank]) : write_random_ready[bank];
  end

  // Share slots of each bank arbiter, counted while its snoops wait
  bit [BANKS-1:0] snoop_waiting;
  int unsigned share_count[BANKS];

  for (genvar bank = 0; bank < BANKS; bank++) begin : gen_share
    assign share_first[bank] = snoop_waiting[bank] && (share_count[bank] == BANK_SHARE_PERIOD - 2);
    assign share_last[bank] = snoop_waiting[bank] && (share_count[bank] == BANK_SHARE_PERIOD - 1);

    always @(posedge clk) begin
      if (!rst_n) begin
        snoop_waiting[bank] <= 1'b0;
        share_count[bank] <= 0;
      end else begin
        if (snoop_waiting[bank]) share_count[bank] <= (share_count[bank] + 1) % BANK_SHARE_PERIOD;
        if (chance(2)) snoop_waiting[bank] <= chance(60);
      end
    end
  end

  function automatic bit chance(int unsigned percent);
    return ($urandom_range(99) < percent);
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Stimulus generation

  function automatic line_addr_t random_line();
    return page_base[$urandom_range(Pages-1)] + line_addr_t'($urandom_range(63));
  endfunction

  function automatic axi_ax_t random_burst(bit allow_long);
    axi_ax_t ax;
    int unsigned kind;
    line_addr_t line;
    ax = '0;
    ax.id = FEW_IDS != 0 ? axi_id_t'($urandom_range(FEW_IDS - 1)) : axi_id_t'($urandom);
    line = random_line();
    ax.addr = {line, 6'd0};
    ax.size = 3'd6;
    ax.burst = 2'b01;
    ax.lock = chance(5);
    ax.cache = 4'($urandom);
    ax.prot = 3'($urandom);
    kind = $urandom_range(99);
    if (kind < 35) begin
      ax.len = 8'd0;
    end else if (kind < 65) begin
      ax.len = 8'($urandom_range(1, 7));
    end else if (kind < 75) begin
      ax.len = 8'($urandom_range(8, allow_long ? 40 : 15));
    end else if (kind < 77 && allow_long) begin
      ax.len = 8'd255;
    end else if (kind < 87) begin
      ax.burst = 2'b10;
      case ($urandom_range(
          3
      ))
        0: ax.len = 8'd1;
        1: ax.len = 8'd3;
        2: ax.len = 8'd7;
        default: ax.len = 8'd15;
      endcase
    end else if (kind < 94) begin
      ax.size = 3'($urandom_range(5));
      ax.len = 8'd0;
      ax.addr[5:0] = 6'($urandom);
    end else begin
      case ($urandom_range(
          4
      ))
        0: begin
          ax.burst = 2'b00;
          ax.len   = 8'($urandom_range(3));
        end
        1: begin
          ax.size = 3'($urandom_range(5));
          ax.len  = 8'($urandom_range(1, 3));
        end
        2: begin
          ax.burst = 2'b10;
          ax.len   = 8'd2;
        end
        3: ax.burst = 2'b11;
        default: ax.size = 3'd7;
      endcase
    end
    return ax;
  endfunction

  task automatic new_read();
    master_burst_t item;
    item.ax = random_burst(1'b1);
    item.first_beat = 0;
    ar_pending.push_back(item);
  endtask

  task automatic new_write();
    master_burst_t item;
    int beats;
    item.ax = random_burst(1'b1);
    item.first_beat = master_w_count;
    beats = int'(item.ax.len) + 1;
    for (int beat = 0; beat < beats; beat++) begin
      write_beat_t data_beat;
      data_beat = '{default: '0};
      for (int word = 0; word < 16; word++) data_beat.data[word*32+:32] = $urandom;
      data_beat.strb = chance(50) ? '1 : {$urandom, $urandom};
      data_beat.last = (beat == beats - 1);
      master_w_beats[master_w_count] = data_beat;
      w_pending.push_back(master_w_count);
      master_w_count++;
    end
    aw_pending.push_back(item);
  endtask

  task automatic random_config();
    cfg = '0;
    cfg.discard_enable = chance(50);
    cfg.clean_policy = clean_policy_e'($urandom_range(2));
    cfg.default_mode = region_mode_e'($urandom_range(2));
    for (int page = 0; page < Pages; page++) begin
      page_base[page] = {30'($urandom), 4'($urandom_range(15)), 6'd0};
    end
    for (int region = 0; region < REGIONS; region++) begin
      line_addr_t base;
      base = page_base[$urandom_range(Pages-1)] + line_addr_t'($urandom_range(63));
      cfg.regions[region].valid = chance(40);
      cfg.regions[region].mode = region_mode_e'($urandom_range(2));
      cfg.regions[region].base = base;
      cfg.regions[region].limit = base + line_addr_t'($urandom_range(80));
    end
  endtask

  // ---------------------------------------------------------------------------------------------
  // Scoreboard steps

  task automatic clear_models();
    read_beats.delete();
    write_beats.delete();
    write_bursts.delete();
    read_op_queue.delete();
    write_w_queue.delete();
    write_op_queue.delete();
    for (int id = 0; id < AXI_IDS; id++) begin
      read_order[id].delete();
      write_order[id].delete();
    end
    for (int bank = 0; bank < BANKS; bank++) begin
      bank_reads[bank].delete();
      bank_writes[bank].delete();
    end
    for (int slot = 0; slot < RDB_ENTRIES; slot++) read_slot_busy[slot] = 1'b0;
    for (int slot = 0; slot < WDB_ENTRIES; slot++) write_slot_busy[slot] = 1'b0;
    pull_waiting.delete();
    pull_active.delete();
    drain_old_reads.delete();
    drain_old_writes.delete();
    ar_pending.delete();
    aw_pending.delete();
    w_pending.delete();
    master_w_beats.delete();
    wdb_expect_beat = -1;
  endtask

  task automatic accept_ar(axi_ax_t ax);
    bit error;
    error = burst_error(ax.burst, ax.size, ax.len);
    if (error) stat_slverr_reads++;
    for (int beat = 0; beat <= int'(ax.len); beat++) begin
      read_beat_t item;
      item = '{default: '0};
      item.id = ax.id;
      item.line = error ? '0 : beat_line(ax, beat);
      item.error_burst = error;
      item.last = (beat == int'(ax.len));
      read_beats[read_beat_count] = item;
      read_order[ax.id].push_back(read_beat_count);
      if (!error) read_op_queue.push_back(read_beat_count);
      read_beat_count++;
    end
  endtask

  task automatic accept_aw(axi_ax_t ax);
    write_burst_t burst;
    bit error;
    error = burst_error(ax.burst, ax.size, ax.len);
    if (error) stat_slverr_writes++;
    burst = '{default: '0};
    burst.id = ax.id;
    burst.error_burst = error;
    burst.ops_total = error ? 0 : int'(ax.len) + 1;
    burst.w_left = int'(ax.len) + 1;
    burst.aw_cycle = cycle;
    write_bursts[write_burst_count] = burst;
    write_order[ax.id].push_back(write_burst_count);
    for (int beat = 0; beat <= int'(ax.len); beat++) begin
      write_beat_t item;
      item = '{default: '0};
      item.burst = write_burst_count;
      item.line = error ? '0 : beat_line(ax, beat);
      item.error_burst = error;
      write_beats[write_beat_count] = item;
      write_w_queue.push_back(write_beat_count);
      if (!error) write_op_queue.push_back(write_beat_count);
      write_beat_count++;
    end
    write_burst_count++;
  endtask

  task automatic complete_write(int beat, bit error);
    int burst;
    if (write_beats[beat].done) fail($sformatf("write beat %0d completed twice", beat));
    write_beats[beat].done = 1'b1;
    burst = write_beats[beat].burst;
    write_bursts[burst].ops_done++;
    write_bursts[burst].any_error |= error;
  endtask

  task automatic check_read_beat();
    int beat;
    read_beat_t item;
    if (read_order[r.id].size() == 0) begin
      fail($sformatf("R beat for ID %0d with nothing expected", r.id));
      return;
    end
    beat = read_order[r.id].pop_front();
    item = read_beats[beat];
    if (r.last != item.last)
      fail($sformatf("RLAST %0b, expected %0b (ID %0d)", r.last, item.last, r.id));
    if (item.error_burst) begin
      if (r.resp != AXI_RESP_SLVERR)
        fail($sformatf("ID %0d: SLVERR burst answered %0d", r.id, r.resp));
    end else if (!item.returned) begin
      fail($sformatf("ID %0d: R beat for line %h before the bank returned it", r.id, item.line));
    end else if (item.bank_error) begin
      if (r.resp != AXI_RESP_SLVERR)
        fail($sformatf("ID %0d: bank error answered %0d", r.id, r.resp));
    end else begin
      if (r.resp != AXI_RESP_OKAY)
        fail($sformatf("ID %0d: RRESP %0d, expected OKAY", r.id, r.resp));
      if (r.data != read_pattern(item.line, item.version)) begin
        fail($sformatf("ID %0d: R data of line %h is wrong", r.id, item.line));
      end
    end
    read_beats.delete(beat);
    last_progress = cycle;
  endtask

  task automatic check_write_response();
    int burst;
    write_burst_t item;
    logic [1:0] expected;
    if (write_order[b.id].size() == 0) begin
      fail($sformatf("B for ID %0d with nothing expected", b.id));
      return;
    end
    burst = write_order[b.id].pop_front();
    item  = write_bursts[burst];
    if (item.w_left != 0) fail($sformatf("B for ID %0d before all W beats", b.id));
    if (item.ops_done != item.ops_total) begin
      fail($sformatf("B for ID %0d with %0d of %0d lines done", b.id, item.ops_done, item.ops_total
           ));
    end
    expected = (item.error_burst || item.any_error) ? AXI_RESP_SLVERR : AXI_RESP_OKAY;
    if (b.resp != expected)
      fail($sformatf("BRESP %0d for ID %0d, expected %0d", b.resp, b.id, expected));
    write_bursts.delete(burst);
    last_progress = cycle;
  endtask

  // Check a read operation taken by a bank against the next expected line
  task automatic accept_read_op(int bank);
    line_op_t op;
    int beat;
    bank_read_t entry;
    op = bank_rd_op[bank];
    if (read_op_queue.size() == 0) begin
      fail($sformatf("bank %0d took a read nobody asked for", bank));
      return;
    end
    beat = read_op_queue.pop_front();
    if (op.line != read_beats[beat].line) begin
      fail($sformatf("read op line %h, expected %h", op.line, read_beats[beat].line));
    end
    if (line_bank(op.line) != 1'(bank))
      fail($sformatf("read op line %h at bank %0d", op.line, bank));
    if (op.mode != expected_mode(op.line))
      fail($sformatf("read op mode %0d for line %h", op.mode, op.line));
    if (op.is_write) fail("read op marked as a write");
    if (read_slot_busy[op.slot]) fail($sformatf("read slot %0d reused", op.slot));
    read_slot_busy[op.slot] = 1'b1;
    read_beats[beat].version = version_count++;
    entry.beat = beat;
    entry.slot = op.slot;
    entry.error = chance(4);
    entry.leaving = 1'b0;
    if (timing_mode) begin
      entry.due = cycle + 4;
      if (timing_accept_cycle == 0) timing_accept_cycle = cycle;
    end else begin
      entry.due = cycle + (chance(60) ? 4 : $urandom_range(5, chance(20) ? 300 : 40));
    end
    bank_reads[bank].push_back(entry);
    stat_reads++;
  endtask

  task automatic accept_write_op(int bank);
    line_op_t op;
    int beat;
    bank_write_t entry;
    op = bank_wr_op[bank];
    if (write_op_queue.size() == 0) begin
      fail($sformatf("bank %0d took a write nobody asked for", bank));
      return;
    end
    beat = write_op_queue.pop_front();
    if (!write_beats[beat].has_data) fail("write op issued before its W beat");
    if (op.line != write_beats[beat].line) begin
      fail($sformatf("write op line %h, expected %h", op.line, write_beats[beat].line));
    end
    if (line_bank(op.line) != 1'(bank))
      fail($sformatf("write op line %h at bank %0d", op.line, bank));
    if (op.mode != expected_mode(op.line))
      fail($sformatf("write op mode %0d for line %h", op.mode, op.line));
    if (!op.is_write) fail("write op not marked as a write");
    if (op.full_strobe != (&write_beats[beat].strb)) fail("write op full_strobe is wrong");
    if (write_slot_busy[op.slot]) fail($sformatf("write slot %0d reused", op.slot));
    write_slot_busy[op.slot] = 1'b1;
    entry.beat = beat;
    entry.slot = op.slot;
    entry.reads = 0;
    entry.due = cycle + $urandom_range(2, (flood || chance(20)) ? 200 : 30);
    entry.uncached = (op.mode != MODE_WB);
    entry.error = chance(4);
    entry.leaving = 1'b0;
    bank_writes[bank].push_back(entry);
    stat_writes++;
  endtask

  task automatic check_wdb_word(int beat);
    if (!write_beats.exists(beat)) begin
      fail($sformatf("buffer read for an unknown beat %0d", beat));
      return;
    end
    if (wdb_data.strb != write_beats[beat].strb) fail("write buffer strobes are wrong");
    if (!masked_equal(wdb_data.data, write_beats[beat].data, write_beats[beat].strb)) begin
      fail("write buffer data is wrong");
    end
  endtask

  task automatic check_pull_message();
    int found;
    found = -1;
    foreach (pull_active[index]) begin
      if (pull_active[index].idx == trk_idx_t'(hif_data.tag) && !pull_active[index].sent) begin
        found = index;
      end
    end
    if (found < 0) begin
      fail($sformatf("D2H data for tracker entry %0d that has no pull", hif_data.tag));
      return;
    end
    if (pull_active[found].error) fail("D2H data sent for an error pull");
    if (hif_data.is_snoop || hif_data.bogus) fail("uncached D2H data has is_snoop or bogus set");
    if (hif_data.tag[UQID_W-1:TRK_IDX_W] != '0) fail("D2H data tag is not zero-extended");
    if (hif_data.mask != write_beats[pull_active[found].beat].strb) fail("D2H data mask is wrong");
    if (!masked_equal(
            hif_data.data,
            write_beats[pull_active[found].beat].data,
            write_beats[pull_active[found].beat].strb
        )) begin
      fail("D2H data is wrong");
    end
    pull_active[found].sent = 1'b1;
  endtask

  task automatic check_pull_done();
    int found;
    found = -1;
    foreach (pull_active[index]) if (pull_active[index].idx == pull_done_idx) found = index;
    if (found < 0) begin
      fail($sformatf("pull done for tracker entry %0d that has no pull", pull_done_idx));
      return;
    end
    if (!pull_active[found].error && !pull_active[found].sent)
      fail("pull done before its data left");
    write_slot_busy[pull_active[found].slot] = 1'b0;
    drain_old_writes.delete(pull_active[found].beat);
    complete_write(pull_active[found].beat, pull_active[found].error);
    pull_active.delete(found);
    stat_pulls++;
  endtask

  function automatic int outstanding_ops(bit in_range_only);
    int count;
    count = 0;
    for (int bank = 0; bank < BANKS; bank++) begin
      for (int index = 0; index < bank_reads[bank].size(); index++) begin
        if (!in_range_only || in_drain(
                read_beats[bank_reads[bank][index].beat].line, drain_range
            )) begin
          count++;
        end
      end
      for (int index = 0; index < bank_writes[bank].size(); index++) begin
        if (!in_range_only || in_drain(
                write_beats[bank_writes[bank][index].beat].line, drain_range
            )) begin
          count++;
        end
      end
      if (bank_rd_valid[bank] && (!in_range_only || in_drain(
              bank_rd_op[bank].line, drain_range
          ))) begin
        count++;
      end
      if (bank_wr_valid[bank] && (!in_range_only || in_drain(
              bank_wr_op[bank].line, drain_range
          ))) begin
        count++;
      end
    end
    foreach (pull_waiting[index]) begin
      if (!in_range_only || in_drain(write_beats[pull_waiting[index].beat].line, drain_range))
        count++;
    end
    foreach (pull_active[index]) begin
      if (!in_range_only || in_drain(write_beats[pull_active[index].beat].line, drain_range))
        count++;
    end
    return count;
  endfunction

  function automatic bit work_left();
    return ar_pending.size() != 0 || aw_pending.size() != 0 || w_pending.size() != 0 ||
        read_beats.num() != 0 || write_bursts.num() != 0;
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Cycle process: sample the cycle that ends, then drive the next

  bit [BANKS-1:0] previous_rd_fire;
  bit [BANKS-1:0] previous_wr_fire;
  bit [BANKS-1:0] previous_rd_valid;
  bit [BANKS-1:0] previous_wr_valid;

  always @(posedge clk) begin
    cycle++;
    if (!rst_n) begin
      // Nothing may be offered or accepted in reset
      if (ar_ready || aw_ready || w_ready || r_valid || b_valid)
        fail("AXI ready or valid high in reset");
      if (bank_rd_valid != '0 || bank_wr_valid != '0 || wdb_gnt != '0)
        fail("bank valid high in reset");
      if (pull_ready || pull_done_valid || hif_valid) fail("tracker or host valid high in reset");
      clear_models();
      ar_valid <= 1'b0;
      aw_valid <= 1'b0;
      w_valid <= 1'b0;
      r_ready <= 1'b0;
      b_ready <= 1'b0;
      drain_active <= 1'b0;
      drain_range <= '0;
      rdb_valid <= '0;
      rdb <= '0;
      wr_done_valid <= '0;
      wr_done <= '0;
      bank_rd_ready <= '0;
      write_style_grant <= '0;
      write_allow <= '0;
      write_random_ready <= '0;
      reread_valid <= '0;
      reread_slot <= '0;
      pull_valid <= 1'b0;
      pull <= '0;
      hif_ready <= 1'b0;
      previous_rd_fire = '0;
      previous_wr_fire = '0;
      previous_rd_valid = '0;
      previous_wr_valid = '0;
      previous_drain_active = 1'b0;
      last_progress = cycle;
    end else begin
      // Write buffer word read in the previous cycle
      if (wdb_expect_beat >= 0) begin
        check_wdb_word(wdb_expect_beat);
        for (int index = 0; index < bank_writes[wdb_expect_bank].size(); index++) begin
          if (bank_writes[wdb_expect_bank][index].beat == wdb_expect_beat) begin
            bank_writes[wdb_expect_bank][index].reads++;
          end
        end
      end
      wdb_expect_beat = -1;
      if ($countones(wdb_gnt) > 1) fail("write buffer granted to both banks");
      if ((wdb_gnt & ~wdb_req) != '0) fail("write buffer granted without a request");
      for (int bank = 0; bank < BANKS; bank++) begin
        if (wdb_gnt[bank]) begin
          if (write_style_grant[bank]) begin
            wdb_expect_beat = write_op_queue.size() != 0 ? write_op_queue[0] : -2;
          end else begin
            wdb_expect_beat = reread_beat[bank];
          end
          wdb_expect_bank = bank;
          if (wdb_expect_beat == -2) fail("buffer granted for a write nobody asked for");
        end
      end

      // A line newly offered in the middle of a drain lies outside its ranges. The split's checker
      // holds each issue to the drain of its own cycle, which covers the edges of a drain.
      for (int bank = 0; bank < BANKS; bank++) begin
        if (bank_rd_valid[bank] && (!previous_rd_valid[bank] || previous_rd_fire[bank]) &&
            previous_drain_active && drain_active && in_drain(
                bank_rd_op[bank].line, previous_drain_range
            ) && in_drain(
                bank_rd_op[bank].line, drain_range
            )) begin
          fail($sformatf("read of line %h issued during a drain of its range", bank_rd_op[bank].line
               ));
        end
        if (bank_wr_valid[bank] && (!previous_wr_valid[bank] || previous_wr_fire[bank]) &&
            previous_drain_active && drain_active && in_drain(
                bank_wr_op[bank].line, previous_drain_range
            ) && in_drain(
                bank_wr_op[bank].line, drain_range
            )) begin
          fail($sformatf(
               "write of line %h issued during a drain of its range", bank_wr_op[bank].line));
        end
      end
      if ($countones(bank_rd_valid) > 1) fail("read op offered to both banks");
      if ($countones(bank_wr_valid) > 1) fail("write op offered to both banks");

      // Remember what was outstanding when a drain began
      if (drain_active && !previous_drain_active) begin
        drain_old_reads.delete();
        drain_old_writes.delete();
        for (int bank = 0; bank < BANKS; bank++) begin
          for (int index = 0; index < bank_reads[bank].size(); index++) begin
            drain_old_reads[bank_reads[bank][index].beat] = 1'b1;
          end
          for (int index = 0; index < bank_writes[bank].size(); index++) begin
            drain_old_writes[bank_writes[bank][index].beat] = 1'b1;
          end
        end
        if (bank_rd_valid != '0 && read_op_queue.size() != 0)
          drain_old_reads[read_op_queue[0]] = 1'b1;
        if (bank_wr_valid != '0 && write_op_queue.size() != 0)
          drain_old_writes[write_op_queue[0]] = 1'b1;
        foreach (pull_waiting[index]) drain_old_writes[pull_waiting[index].beat] = 1'b1;
        foreach (pull_active[index]) drain_old_writes[pull_active[index].beat] = 1'b1;
      end

      // Idle flag against the outstanding operations
      if (!drain_active && !previous_drain_active) begin
        if (idle != (outstanding_ops(1'b0) == 0)) begin
          fail($sformatf("idle is %0b with %0d operations outstanding", idle, outstanding_ops(1'b0)
               ));
        end
      end else if (drain_active && previous_drain_active) begin
        if (idle && outstanding_ops(1'b1) != 0) begin
          fail("idle during a drain with operations in its ranges outstanding");
        end
        if (!idle && drain_old_reads.num() == 0 && drain_old_writes.num() == 0) begin
          fail("not idle during a drain after every older operation completed");
        end
      end

      // Drop the bank entries that completed in this cycle
      for (int bank = 0; bank < BANKS; bank++) begin
        for (int index = bank_reads[bank].size() - 1; index >= 0; index--) begin
          if (bank_reads[bank][index].leaving) begin
            drain_old_reads.delete(bank_reads[bank][index].beat);
            bank_reads[bank].delete(index);
          end
        end
        for (int index = bank_writes[bank].size() - 1; index >= 0; index--) begin
          if (bank_writes[bank][index].leaving) begin
            drain_old_writes.delete(bank_writes[bank][index].beat);
            bank_writes[bank].delete(index);
          end
        end
      end

      // AXI requests
      if (ar_valid && ar_ready) begin
        master_burst_t item;
        item = ar_pending.pop_front();
        accept_ar(item.ax);
        if (timing_mode) begin
          timing_ar_cycle = cycle;
          timing_accept_cycle = 0;
          timing_beat = 0;
        end
      end
      if (aw_valid && aw_ready) begin
        master_burst_t item;
        item = aw_pending.pop_front();
        accept_aw(item.ax);
      end
      if (w_valid && w_ready) begin
        int master_beat;
        int beat;
        master_beat = w_pending.pop_front();
        if (write_w_queue.size() == 0) begin
          fail("W beat accepted before its AW");
        end else begin
          beat = write_w_queue.pop_front();
          if (write_bursts[write_beats[beat].burst].aw_cycle >= cycle)
            fail("W beat accepted with its AW");
          write_beats[beat].has_data = 1'b1;
          write_beats[beat].strb = master_w_beats[master_beat].strb;
          write_beats[beat].data = master_w_beats[master_beat].data;
          write_bursts[write_beats[beat].burst].w_left--;
        end
        master_w_beats.delete(master_beat);
      end

      // Bank side
      for (int bank = 0; bank < BANKS; bank++) begin
        if (bank_rd_valid[bank] && bank_rd_ready[bank]) accept_read_op(bank);
        if (bank_wr_valid[bank] && bank_wr_ready[bank]) accept_write_op(bank);
        if (rdb_valid[bank]) begin
          read_slot_busy[rdb[bank].slot] = 1'b0;
        end
        if (wr_done_valid[bank]) write_slot_busy[wr_done[bank].slot] = 1'b0;
      end
      previous_rd_fire  = bank_rd_valid & bank_rd_ready;
      previous_wr_fire  = bank_wr_valid & bank_wr_ready;
      previous_rd_valid = bank_rd_valid;
      previous_wr_valid = bank_wr_valid;

      // Uncached writes
      if (pull_valid && pull_ready) begin
        pull_entry_t item;
        item = pull_waiting.pop_front();
        item.start = cycle;
        pull_active.push_back(item);
      end
      foreach (pull_active[index]) begin
        if (cycle - pull_active[index].start == PullLimit) begin
          fail($sformatf(
               "pull of tracker entry %0d waited %0d cycles", pull_active[index].idx, PullLimit));
        end
      end
      if (hif_valid && hif_ready) check_pull_message();
      if (pull_done_valid) check_pull_done();

      // Responses
      if (r_valid && r_ready) begin
        if (timing_mode) begin
          if (cycle - timing_ar_cycle != 8 + timing_beat) begin
            fail($sformatf(
                 "R beat %0d came %0d cycles after AR, expected %0d",
                 timing_beat,
                 cycle - timing_ar_cycle,
                 8 + timing_beat
                 ));
          end
          if (timing_beat == 0) begin
            if (timing_accept_cycle != timing_ar_cycle + 1) begin
              fail($sformatf(
                   "read reached its bank %0d cycles after AR, expected 1",
                   timing_accept_cycle - timing_ar_cycle
                   ));
            end
            timing_checked++;
          end
          timing_beat++;
        end
        check_read_beat();
      end
      if (b_valid && b_ready) check_write_response();

      previous_drain_active = drain_active;
      previous_drain_range  = drain_range;

      // Watchdog on progress
      if (work_left() && cycle - last_progress > WatchdogCycles) begin
        fail($sformatf("no R or B for %0d cycles", WatchdogCycles));
        last_progress = cycle;
      end

      drive_next();
    end
  end

  // Drive every input for the next cycle
  task automatic drive_next();
    // Master requests
    if (generate_traffic) begin
      if (ar_pending.size() < 4 && chance(40)) new_read();
      if (aw_pending.size() < 4 && chance(30)) new_write();
    end
    if (!(ar_valid && !ar_ready)) begin
      if (ar_pending.size() != 0 && (timing_mode || chance(80))) begin
        ar_valid <= 1'b1;
        ar <= ar_pending[0].ax;
      end else begin
        ar_valid <= 1'b0;
        ar <= random_burst(1'b0);
      end
    end
    if (!(aw_valid && !aw_ready)) begin
      if (aw_pending.size() != 0 && chance(80)) begin
        aw_valid <= 1'b1;
        aw <= aw_pending[0].ax;
      end else begin
        aw_valid <= 1'b0;
      end
    end
    if (!(w_valid && !w_ready)) begin
      if (w_pending.size() != 0 && chance(85)) begin
        w_valid <= 1'b1;
        w.data  <= master_w_beats[w_pending[0]].data;
        w.strb  <= master_w_beats[w_pending[0]].strb;
        w.last  <= master_w_beats[w_pending[0]].last;
      end else begin
        w_valid <= 1'b0;
      end
    end
    r_ready   <= timing_mode || !chance(BACKPRESSURE);
    b_ready   <= !chance(BACKPRESSURE);
    hif_ready <= !chance(BACKPRESSURE);

    // Banks: read ops, read data, write ops, buffer reads, write completions
    for (int bank = 0; bank < BANKS; bank++) begin
      int pick;
      bank_rd_ready[bank] <= timing_mode || !chance(BACKPRESSURE);

      pick = -1;
      for (int index = 0; index < bank_reads[bank].size(); index++) begin
        if (pick < 0 && !bank_reads[bank][index].leaving && bank_reads[bank][index].due <= cycle + 1) begin
          pick = index;
        end
      end
      if (pick >= 0) begin
        bank_read_t entry;
        entry = bank_reads[bank][pick];
        bank_reads[bank][pick].leaving = 1'b1;
        rdb_valid[bank] <= 1'b1;
        rdb[bank].slot <= entry.slot;
        rdb[bank].error <= entry.error;
        rdb[bank].data <= entry.error ? line_data_t'({16{$urandom}}) : read_pattern(
            read_beats[entry.beat].line, read_beats[entry.beat].version
        );
        read_beats[entry.beat].returned   = 1'b1;
        read_beats[entry.beat].bank_error = entry.error;
      end else begin
        rdb_valid[bank] <= 1'b0;
      end

      if (chance(10)) write_style_grant[bank] <= !flood && chance(50);
      write_allow[bank] <= !chance(BACKPRESSURE);
      write_random_ready[bank] <= !chance(BACKPRESSURE);

      // Read the buffer for an accepted write that has not read it yet, or again
      pick = -1;
      for (int index = 0; index < bank_writes[bank].size(); index++) begin
        if (pick < 0 && !bank_writes[bank][index].leaving && !bank_writes[bank][index].uncached &&
            (bank_writes[bank][index].reads == 0 || flood || chance(
                3
            ))) begin
          pick = index;
        end
      end
      if (pick >= 0 && (flood || chance(70))) begin
        reread_valid[bank] <= 1'b1;
        reread_slot[bank]  <= bank_writes[bank][pick].slot;
        reread_beat[bank] = bank_writes[bank][pick].beat;
      end else begin
        reread_valid[bank] <= 1'b0;
      end

      // Complete a write that has read its data, or hand an uncached one to the tracker
      pick = -1;
      for (int index = 0; index < bank_writes[bank].size(); index++) begin
        if (pick < 0 && !bank_writes[bank][index].leaving && bank_writes[bank][index].due <= cycle + 1 &&
            (bank_writes[bank][index].uncached || (bank_writes[bank][index].reads > 0 && !flood))) begin
          pick = index;
        end
      end
      wr_done_valid[bank] <= 1'b0;
      if (pick >= 0) begin
        bank_write_t entry;
        entry = bank_writes[bank][pick];
        if (entry.uncached) begin
          pull_entry_t item;
          bank_writes[bank].delete(pick);
          item.beat  = entry.beat;
          item.slot  = entry.slot;
          item.idx   = trk_idx_t'(pull_index_count++);
          item.error = chance(8);
          item.sent  = 1'b0;
          pull_waiting.push_back(item);
        end else begin
          bank_writes[bank][pick].leaving = 1'b1;
          wr_done_valid[bank] <= 1'b1;
          wr_done[bank].slot  <= entry.slot;
          wr_done[bank].error <= entry.error;
          complete_write(entry.beat, entry.error);
        end
      end
    end

    // Tracker pulls
    if (!(pull_valid && !pull_ready)) begin
      if (pull_waiting.size() != 0 && chance(70)) begin
        pull_valid <= 1'b1;
        pull.slot <= pull_waiting[0].slot;
        pull.trk_idx <= pull_waiting[0].idx;
        pull.error <= pull_waiting[0].error;
      end else begin
        pull_valid <= 1'b0;
      end
    end
  endtask

  // ---------------------------------------------------------------------------------------------
  // Test sequence

  task automatic apply_reset(int unsigned length);
    rst_n = 1'b0;
    repeat (length) @(negedge clk);
    random_config();
    rst_n = 1'b1;
    reset_count++;
  endtask

  task automatic run_drain();
    line_range_t [1:0] ranges;
    int unsigned waited;
    for (int index = 0; index < 2; index++) begin
      ranges[index].base  = random_line();
      ranges[index].limit = ranges[index].base + line_addr_t'($urandom_range(64));
    end
    @(negedge clk);
    drain_range = ranges;
    drain_active = 1'b1;
    waited = 0;
    repeat (2) @(negedge clk);
    while (!idle && waited < DrainLimit) begin
      @(negedge clk);
      waited++;
    end
    if (!idle) fail("drain never saw the port idle");
    repeat ($urandom_range(20)) @(negedge clk);
    drain_active = 1'b0;
    stat_drains++;
  endtask

  task automatic wait_quiet(int unsigned limit);
    int unsigned waited;
    waited = 0;
    while ((work_left() || outstanding_ops(
        1'b0
    ) != 0) && waited < limit) begin
      @(negedge clk);
      waited++;
    end
    if (work_left()) begin
      fail($sformatf(
           "traffic did not finish: %0d reads, %0d writes, %0d AR, %0d AW, %0d W left",
           read_beats.num(),
           write_bursts.num(),
           ar_pending.size(),
           aw_pending.size(),
           w_pending.size()
           ));
    end
  endtask

  task automatic run_timing();
    timing_mode = 1'b1;
    repeat (10) @(negedge clk);
    for (int run = 0; run < TimingRuns; run++) begin
      master_burst_t item;
      item.ax = '0;
      item.ax.id = axi_id_t'($urandom);
      item.ax.addr = {random_line(), 6'd0};
      item.ax.size = 3'd6;
      item.ax.burst = 2'b01;
      item.ax.len = (run % 3 == 2) ? 8'd3 : 8'd0;
      ar_pending.push_back(item);
      repeat (20) @(negedge clk);
    end
    wait_quiet(2000);
    timing_mode = 1'b0;
  endtask

  initial begin
    errors = 0;
    cycle = 0;
    reset_count = 0;
    generate_traffic = 1'b0;
    timing_mode = 1'b0;
    flood = 1'b0;
    read_beat_count = 0;
    write_beat_count = 0;
    write_burst_count = 0;
    master_w_count = 0;
    version_count = 0;
    pull_index_count = 0;
    timing_checked = 0;
    stat_reads = 0;
    stat_writes = 0;
    stat_slverr_reads = 0;
    stat_slverr_writes = 0;
    stat_pulls = 0;
    stat_drains = 0;
    wdb_expect_beat = -1;
    wdb_expect_bank = 0;
    timing_ar_cycle = 0;
    timing_accept_cycle = 0;
    timing_beat = 0;
    drain_active = 1'b0;
    drain_range = '0;

    // Give the asynchronous reset an edge, also from a random start state
    rst_n = 1'b1;
    #1 rst_n = 1'b0;
    random_config();
    $display("chx_axi_port_tb: %0d cycles, %0d resets, backpressure %0d%%, %s IDs", CYCLES, RESETS,
             BACKPRESSURE, FEW_IDS != 0 ? "few" : "all");
    apply_reset(5);

    // Read hit timing on an idle port
    $display("phase: read hit timing");
    run_timing();

    // Random traffic with drains, and resets in the middle
    for (int epoch = 0; epoch <= int'(RESETS); epoch++) begin
      int unsigned length;
      length = CYCLES / (RESETS + 1);
      $display("phase: random traffic, epoch %0d, %0d cycles (cycle %0d)", epoch, length, cycle);
      generate_traffic = 1'b1;
      for (int unsigned step = 0; step < length; step += 100) begin
        flood = (step >= length / 3) && (step < length / 3 + 1500);
        repeat (100) @(negedge clk);
        flood = 1'b0;
        if (chance(8)) run_drain();
      end
      if (epoch < int'(RESETS)) begin
        $display("phase: reset in mid-traffic (cycle %0d)", cycle);
        generate_traffic = 1'b0;
        apply_reset($urandom_range(1, 6));
      end
    end
    generate_traffic = 1'b0;
    $display("phase: finish outstanding traffic (cycle %0d)", cycle);
    wait_quiet(40000);

    $display("phase: read hit timing after traffic");
    run_timing();

    $display("reads %0d, writes %0d, SLVERR bursts %0d/%0d, pulls %0d, drains %0d, timing runs %0d",
             stat_reads, stat_writes, stat_slverr_reads, stat_slverr_writes, stat_pulls,
             stat_drains, timing_checked);
    if (stat_reads == 0 || stat_writes == 0 || stat_pulls == 0 || timing_checked == 0) begin
      fail("a part of the test did not run");
    end
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED (%0d errors)", errors);
    $finish;
  end

  // Cycle limit
  initial begin
    #(64'(CYCLES + 200000) * 10);
    $display("TEST FAILED (cycle limit)");
    $fatal(1, "cycle limit reached");
  end

endmodule
