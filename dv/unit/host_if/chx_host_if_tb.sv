// Host channel interface unit testbench

module chx_host_if_tb;
  import chx_pkg::*;

  parameter int unsigned CYCLES = 30000;
  parameter int unsigned WATCHDOG_CYCLES = 200000;

  localparam int unsigned PhaseCycles = 500;
  localparam int unsigned VioQueueDepth = 4;
  localparam int unsigned StarveLimit = 200;
  localparam int unsigned SnoopSources = 3;

  typedef enum int {
    PHASE_NORMAL,
    PHASE_BAD_HOST,
    PHASE_SNOOP_FLOOD,
    PHASE_STARVE,
    PHASE_VIO_FLOOD
  } phase_e;

  logic clk;
  logic rst_n;

  // DUT ports
  logic h2d_req_valid;
  h2d_req_t h2d_req;
  credit_t h2d_req_credit;
  logic h2d_rsp_valid;
  h2d_rsp_t h2d_rsp;
  credit_t h2d_rsp_credit;
  logic h2d_data_valid;
  h2d_data_t h2d_data;
  credit_t h2d_data_credit;
  logic d2h_req_valid;
  d2h_req_t d2h_req;
  credit_t d2h_req_credit;
  logic d2h_rsp_valid;
  d2h_rsp_t d2h_rsp;
  credit_t d2h_rsp_credit;
  logic d2h_data_valid;
  d2h_data_t d2h_data;
  credit_t d2h_data_credit;
  logic link_ready;
  logic hif_snp_req_valid;
  h2d_req_t hif_snp_req;
  snp_age_t hif_snp_req_age;
  logic snp_hif_req_ready;
  logic snp_hif_req_credit;
  logic hif_trk_rsp_valid;
  h2d_rsp_t hif_trk_rsp;
  logic hif_trk_data_valid;
  trk_idx_t hif_trk_data_cqid;
  fill_idx_t hif_trk_data_slot;
  logic trk_hif_fill_read_valid;
  fill_idx_t trk_hif_fill_read_slot;
  line_data_t hif_trk_fill_data;
  logic trk_hif_fill_free_valid;
  fill_idx_t trk_hif_fill_free_slot;
  logic trk_hif_req_valid;
  d2h_req_t trk_hif_req;
  logic hif_trk_req_ready;
  logic snp_hif_rsp_valid;
  d2h_rsp_t snp_hif_rsp;
  logic hif_snp_rsp_ready;
  logic [BANKS-1:0] bank_hif_snp_data_valid;
  snp_data_t [BANKS-1:0] bank_hif_snp_data;
  logic [BANKS-1:0] hif_bank_snp_data_ready;
  logic evb_hif_data_valid;
  evb_d2h_data_t evb_hif_data;
  logic hif_evb_data_ready;
  logic axi_hif_data_valid;
  d2h_data_t axi_hif_data;
  logic hif_axi_data_ready;
  logic hif_snp_data_sent_valid;
  snp_idx_t hif_snp_data_sent_idx;
  violation_t hif_ctl_vio;

  chx_host_if u_dut (
      .clk_i                    (clk),
      .rst_ni                   (rst_n),
      .h2d_req_valid_i          (h2d_req_valid),
      .h2d_req_i                (h2d_req),
      .h2d_req_credit_o         (h2d_req_credit),
      .h2d_rsp_valid_i          (h2d_rsp_valid),
      .h2d_rsp_i                (h2d_rsp),
      .h2d_rsp_credit_o         (h2d_rsp_credit),
      .h2d_data_valid_i         (h2d_data_valid),
      .h2d_data_i               (h2d_data),
      .h2d_data_credit_o        (h2d_data_credit),
      .d2h_req_valid_o          (d2h_req_valid),
      .d2h_req_o                (d2h_req),
      .d2h_req_credit_i         (d2h_req_credit),
      .d2h_rsp_valid_o          (d2h_rsp_valid),
      .d2h_rsp_o                (d2h_rsp),
      .d2h_rsp_credit_i         (d2h_rsp_credit),
      .d2h_data_valid_o         (d2h_data_valid),
      .d2h_data_o               (d2h_data),
      .d2h_data_credit_i        (d2h_data_credit),
      .link_ready_o             (link_ready),
      .hif_snp_req_valid_o      (hif_snp_req_valid),
      .hif_snp_req_o            (hif_snp_req),
      .hif_snp_req_age_o        (hif_snp_req_age),
      .snp_hif_req_ready_i      (snp_hif_req_ready),
      .snp_hif_req_credit_i     (snp_hif_req_credit),
      .hif_trk_rsp_valid_o      (hif_trk_rsp_valid),
      .hif_trk_rsp_o            (hif_trk_rsp),
      .hif_trk_data_valid_o     (hif_trk_data_valid),
      .hif_trk_data_cqid_o      (hif_trk_data_cqid),
      .hif_trk_data_slot_o      (hif_trk_data_slot),
      .trk_hif_fill_read_valid_i(trk_hif_fill_read_valid),
      .trk_hif_fill_read_slot_i (trk_hif_fill_read_slot),
      .hif_trk_fill_data_o      (hif_trk_fill_data),
      .trk_hif_fill_free_valid_i(trk_hif_fill_free_valid),
      .trk_hif_fill_free_slot_i (trk_hif_fill_free_slot),
      .trk_hif_req_valid_i      (trk_hif_req_valid),
      .trk_hif_req_i            (trk_hif_req),
      .hif_trk_req_ready_o      (hif_trk_req_ready),
      .snp_hif_rsp_valid_i      (snp_hif_rsp_valid),
      .snp_hif_rsp_i            (snp_hif_rsp),
      .hif_snp_rsp_ready_o      (hif_snp_rsp_ready),
      .bank_hif_snp_data_valid_i(bank_hif_snp_data_valid),
      .bank_hif_snp_data_i      (bank_hif_snp_data),
      .hif_bank_snp_data_ready_o(hif_bank_snp_data_ready),
      .evb_hif_data_valid_i     (evb_hif_data_valid),
      .evb_hif_data_i           (evb_hif_data),
      .hif_evb_data_ready_o     (hif_evb_data_ready),
      .axi_hif_data_valid_i     (axi_hif_data_valid),
      .axi_hif_data_i           (axi_hif_data),
      .hif_axi_data_ready_o     (hif_axi_data_ready),
      .hif_snp_data_sent_valid_o(hif_snp_data_sent_valid),
      .hif_snp_data_sent_idx_o  (hif_snp_data_sent_idx),
      .hif_ctl_vio_o            (hif_ctl_vio)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // Reference state
  int host_req_credits;
  int host_rsp_credits;
  int host_data_credits;
  int dev_req_credits;
  int dev_rsp_credits;
  int dev_data_credits;
  bit link_seen;
  int cycles_since_reset;
  h2d_req_t snoop_queue[$];
  longint unsigned snoop_arrival[$];
  longint unsigned tb_cycle;
  int engine_held;
  int unsigned saturated_ages;
  violation_t vio_queue[$];
  bit slot_held[FILL_ENTRIES];
  line_data_t slot_line[FILL_ENTRIES];
  trk_idx_t slot_cqid[FILL_ENTRIES];
  bit expect_rsp;
  h2d_rsp_t expected_rsp;
  bit expect_data;
  trk_idx_t expected_data_cqid;
  line_data_t expected_data_line;
  bit expect_fill_read;
  line_data_t expected_fill_line;
  bit expect_req_out;
  d2h_req_t expected_req_out;
  bit expect_rsp_out;
  d2h_rsp_t expected_rsp_out;
  bit expect_data_out;
  d2h_data_t expected_data_out;
  bit expect_sent;
  snp_idx_t expected_sent_idx;
  int pending_req_return;
  int pending_rsp_return;
  int pending_data_return;
  int vio_room;
  int vio_lost_due;
  int expected_req_return;
  int expected_rsp_return;
  int expected_rsp_return_next;
  int expected_data_return;
  int rr_last;
  int share_count;
  bit turn_uncached;

  // Statistics of the run
  int unsigned errors;
  int unsigned snoops_passed;
  int unsigned responses_passed;
  int unsigned fills_passed;
  int unsigned fill_reads;
  int unsigned violations_seen;
  int unsigned violations_lost;
  int unsigned requests_sent;
  int unsigned responses_sent;
  int unsigned data_sent;
  int unsigned share_slots;
  int unsigned snoop_data_sent;
  int unsigned resets;
  int unsigned wait_cycles[6];
  phase_e phase;

  function automatic line_data_t random_line();
    line_data_t line;
    for (int unsigned word = 0; word < LINE_W / 32; word++) begin
      line[word*32+:32] = $urandom();
    end
    return line;
  endfunction

  function automatic line_addr_t random_line_addr();
    return {$urandom(), $urandom()};
  endfunction

  always @(posedge clk) tb_cycle <= tb_cycle + 1;

  task automatic check(bit condition, string message);
    if (!condition) begin
      errors++;
      if (errors <= 20) $error("%s at %0t", message, $time);
    end
  endtask

  // Drive every input to its idle value
  task automatic idle_inputs();
    h2d_req_valid = 1'b0;
    h2d_req = '0;
    h2d_rsp_valid = 1'b0;
    h2d_rsp = '0;
    h2d_data_valid = 1'b0;
    h2d_data = '0;
    d2h_req_credit = '0;
    d2h_rsp_credit = '0;
    d2h_data_credit = '0;
    snp_hif_req_ready = 1'b0;
    snp_hif_req_credit = 1'b0;
    trk_hif_fill_read_valid = 1'b0;
    trk_hif_fill_read_slot = '0;
    trk_hif_fill_free_valid = 1'b0;
    trk_hif_fill_free_slot = '0;
    trk_hif_req_valid = 1'b0;
    trk_hif_req = '0;
    snp_hif_rsp_valid = 1'b0;
    snp_hif_rsp = '0;
    bank_hif_snp_data_valid = '0;
    bank_hif_snp_data = '0;
    evb_hif_data_valid = 1'b0;
    evb_hif_data = '0;
    axi_hif_data_valid = 1'b0;
    axi_hif_data = '0;
  endtask

  task automatic clear_model();
    host_req_credits = 0;
    host_rsp_credits = 0;
    host_data_credits = 0;
    dev_req_credits = 0;
    dev_rsp_credits = 0;
    dev_data_credits = 0;
    link_seen = 1'b0;
    cycles_since_reset = 0;
    pending_req_return = 0;
    pending_rsp_return = 0;
    pending_data_return = 0;
    vio_room = int'(VioQueueDepth);
    expected_req_return = 0;
    expected_rsp_return = 0;
    expected_rsp_return_next = 0;
    expected_data_return = 0;
    snoop_queue.delete();
    snoop_arrival.delete();
    engine_held = 0;
    vio_queue.delete();
    vio_lost_due = 0;
    for (int unsigned slot = 0; slot < FILL_ENTRIES; slot++) slot_held[slot] = 1'b0;
    expect_rsp = 1'b0;
    expect_data = 1'b0;
    expect_fill_read = 1'b0;
    expect_req_out = 1'b0;
    expect_rsp_out = 1'b0;
    expect_data_out = 1'b0;
    expect_sent = 1'b0;
    rr_last = SnoopSources - 1;
    share_count = 0;
    turn_uncached = 1'b0;
    for (int unsigned source = 0; source < 6; source++) wait_cycles[source] = 0;
  endtask

  task automatic apply_reset(int unsigned length);
    idle_inputs();
    rst_n = 1'b0;
    clear_model();
    drop_taken();
    repeat (length) begin
      @(negedge clk);
      check(!link_ready, "link_ready high in reset");
      check(h2d_req_credit == 0 && h2d_rsp_credit == 0 && h2d_data_credit == 0,
            "credits returned in reset");
      check(!d2h_req_valid && !d2h_rsp_valid && !d2h_data_valid, "D2H message in reset");
      check(!hif_snp_req_valid && !hif_trk_rsp_valid && !hif_trk_data_valid,
            "ingress output in reset");
      check(!hif_ctl_vio.valid, "violation in reset");
    end
    rst_n = 1'b1;
  endtask

  // Registered outputs of this cycle against the model
  task automatic check_registered_outputs();
    int returned_req;
    int returned_rsp;
    int returned_data;
    returned_req  = int'(h2d_req_credit);
    returned_rsp  = int'(h2d_rsp_credit);
    returned_data = int'(h2d_data_credit);

    // Link comes up with the full credits
    if (!link_seen) begin
      if (link_ready) begin
        link_seen = 1'b1;
        check(
            returned_req == H2D_REQ_CREDITS && returned_rsp == H2D_RSP_CREDITS &&
                  returned_data == H2D_DATA_CREDITS,
            "link_ready rose without the full credits");
      end else begin
        check(returned_req == 0 && returned_rsp == 0 && returned_data == 0,
              "credits before link_ready");
        check(cycles_since_reset < 3, "link_ready late after reset");
      end
    end else begin
      check(link_ready, "link_ready dropped");
      check(returned_req <= 1 && returned_rsp <= 1 && returned_data <= 1,
            "more than one credit returned in a cycle");
    end
    if (link_seen && !(link_ready && returned_req == H2D_REQ_CREDITS)) begin
      check(returned_req == expected_req_return,
            "snoop credit not returned the cycle after the engine freed the entry");
      check(returned_rsp == expected_rsp_return,
            "response credit not returned as the response left");
      check(returned_data == expected_data_return,
            "data credit not returned the cycle after the free");
    end
    expected_rsp_return = expected_rsp_return_next;
    expected_rsp_return_next = 0;
    expected_req_return = 0;
    expected_data_return = 0;
    pending_req_return = returned_req;
    pending_rsp_return = returned_rsp;
    pending_data_return = returned_data;

    // Ingress outputs
    check(hif_trk_rsp_valid == expect_rsp, "response to the tracker differs in valid");
    if (expect_rsp && hif_trk_rsp_valid) begin
      check(hif_trk_rsp == expected_rsp, "response to the tracker differs");
      responses_passed++;
    end
    check(hif_trk_data_valid == expect_data, "data notice differs in valid");
    if (expect_data && hif_trk_data_valid) begin
      check(hif_trk_data_cqid == expected_data_cqid, "data notice cqid differs");
      check(!slot_held[hif_trk_data_slot], "data landed in a slot in use");
      slot_held[hif_trk_data_slot] = 1'b1;
      slot_line[hif_trk_data_slot] = expected_data_line;
      slot_cqid[hif_trk_data_slot] = expected_data_cqid;
      fills_passed++;
    end
    if (expect_fill_read) begin
      check(hif_trk_fill_data == expected_fill_line, "fill buffer read returned the wrong line");
      fill_reads++;
    end

    // Violations leave one a cycle, room is what was free at the start of the cycle, and those
    // dropped in the cycle before are counted beside them
    vio_room = int'(VioQueueDepth) - vio_queue.size();
    check(int'(hif_ctl_vio.lost) == vio_lost_due, "lost violation count differs from the reference");
    violations_lost += vio_lost_due;
    vio_lost_due = 0;
    if (vio_queue.size() > 0) begin
      violation_t vio_out;
      vio_out = hif_ctl_vio;
      vio_out.lost = '0;
      check(vio_out == vio_queue[0], "violation differs from the reference");
      void'(vio_queue.pop_front());
      violations_seen++;
    end else begin
      check(!hif_ctl_vio.valid, "unexpected violation");
    end

    // Egress outputs
    check(d2h_req_valid == expect_req_out, "D2H request valid differs");
    if (expect_req_out && d2h_req_valid) begin
      check(d2h_req == expected_req_out, "D2H request differs");
    end
    check(d2h_rsp_valid == expect_rsp_out, "D2H response valid differs");
    if (expect_rsp_out && d2h_rsp_valid) begin
      check(d2h_rsp == expected_rsp_out, "D2H response differs");
    end
    check(d2h_data_valid == expect_data_out, "D2H data valid differs");
    if (expect_data_out && d2h_data_valid) begin
      check(d2h_data == expected_data_out, "D2H data differs");
    end
    check(hif_snp_data_sent_valid == expect_sent, "snoop data sent pulse differs");
    if (expect_sent && hif_snp_data_sent_valid) begin
      check(hif_snp_data_sent_idx == expected_sent_idx, "snoop data sent index differs");
    end
  endtask

  // Host side stimulus for this cycle
  task automatic drive_host();
    int percent;
    bit obey;
    obey = (phase != PHASE_BAD_HOST) && (phase != PHASE_VIO_FLOOD);
    percent = (phase == PHASE_STARVE) ? 20 : (phase == PHASE_VIO_FLOOD) ? 100 : 70;

    // The first cycle after reset sends on every channel, which the host may not do
    if (cycles_since_reset == 0 && $urandom_range(0, 1) == 1) obey = 1'b0;

    h2d_req_valid = ($urandom_range(1, 100) <= percent) && (!obey || host_req_credits > 0);
    h2d_req.opcode = 2'($urandom_range(0, 3));
    h2d_req.uqid = uqid_t'($urandom());
    h2d_req.htx = htx_t'($urandom());
    h2d_req.line = random_line_addr();

    h2d_rsp_valid = ($urandom_range(1, 100) <= percent) && (!obey || host_rsp_credits > 0);
    h2d_rsp.opcode = 2'($urandom_range(0, 3));
    h2d_rsp.state = 3'($urandom_range(0, 7));
    h2d_rsp.cqid = trk_idx_t'($urandom());

    h2d_data_valid = ($urandom_range(1, 100) <= percent) && (!obey || host_data_credits > 0);
    h2d_data.cqid = trk_idx_t'($urandom());
    h2d_data.data = random_line();

    // Device credits, withheld while starving, also offered before the link is up
    if (phase == PHASE_STARVE) begin
      d2h_req_credit  = credit_t'($urandom_range(0, 9) == 0);
      d2h_rsp_credit  = credit_t'($urandom_range(0, 9) == 0);
      d2h_data_credit = credit_t'($urandom_range(0, 9) == 0);
    end else begin
      d2h_req_credit = credit_t'($urandom_range(0, 2));
      d2h_rsp_credit = credit_t'($urandom_range(0, 2));
      d2h_data_credit =
          credit_t'(($urandom_range(0, 20) == 0) ? $urandom_range(3, 12) : $urandom_range(0, 2));
    end
  endtask

  // Engine side stimulus: sources hold their message until taken
  task automatic drive_engines();
    int source_percent;
    source_percent = (phase == PHASE_SNOOP_FLOOD) ? 100 : 40;

    snp_hif_req_ready = ($urandom_range(1, 100) <= ((phase == PHASE_VIO_FLOOD) ? 3 : 60));

    // The snoop engine frees entries in its own time and returns their credits
    snp_hif_req_credit = (engine_held > 0) && ($urandom_range(1, 100) <= 40);

    // Tracker reads and frees fill slots it holds
    trk_hif_fill_read_valid = 1'b0;
    trk_hif_fill_free_valid = 1'b0;
    for (int unsigned attempt = 0; attempt < 4; attempt++) begin
      int unsigned slot = $urandom_range(0, FILL_ENTRIES - 1);
      if (slot_held[slot] && !trk_hif_fill_read_valid && $urandom_range(0, 1) == 1) begin
        trk_hif_fill_read_valid = 1'b1;
        trk_hif_fill_read_slot  = fill_idx_t'(slot);
      end
    end
    for (int unsigned attempt = 0; attempt < 4; attempt++) begin
      int unsigned slot = $urandom_range(0, FILL_ENTRIES - 1);
      if (slot_held[slot] && !trk_hif_fill_free_valid && phase != PHASE_VIO_FLOOD && $urandom_range(
              0, 2
          ) == 0 && !(trk_hif_fill_read_valid && trk_hif_fill_read_slot == fill_idx_t'(slot))) begin
        trk_hif_fill_free_valid = 1'b1;
        trk_hif_fill_free_slot  = fill_idx_t'(slot);
      end
    end

    if (!trk_hif_req_valid && $urandom_range(1, 100) <= source_percent) begin
      trk_hif_req_valid  = 1'b1;
      trk_hif_req.opcode = d2h_req_opcode_e'($urandom_range(0, 6));
      trk_hif_req.cqid   = trk_idx_t'($urandom());
      trk_hif_req.line   = random_line_addr();
    end
    if (!snp_hif_rsp_valid && $urandom_range(1, 100) <= source_percent) begin
      snp_hif_rsp_valid  = 1'b1;
      snp_hif_rsp.opcode = d2h_rsp_opcode_e'($urandom_range(0, 6));
      snp_hif_rsp.uqid   = uqid_t'($urandom());
    end
    for (int unsigned bank = 0; bank < BANKS; bank++) begin
      if (!bank_hif_snp_data_valid[bank] && $urandom_range(1, 100) <= source_percent) begin
        bank_hif_snp_data_valid[bank] = 1'b1;
        bank_hif_snp_data[bank].idx   = snp_idx_t'($urandom());
        bank_hif_snp_data[bank].uqid  = uqid_t'($urandom());
        bank_hif_snp_data[bank].bogus = 1'($urandom());
        bank_hif_snp_data[bank].data  = random_line();
      end
    end
    if (!evb_hif_data_valid && $urandom_range(1, 100) <= source_percent) begin
      evb_hif_data_valid = 1'b1;
      evb_hif_data.snoop_valid = (phase == PHASE_SNOOP_FLOOD) ? ($urandom_range(0, 3) == 0) :
          1'($urandom());
      evb_hif_data.snoop_idx = snp_idx_t'($urandom());
      evb_hif_data.msg.is_snoop = evb_hif_data.snoop_valid;
      evb_hif_data.msg.tag = uqid_t'($urandom());
      evb_hif_data.msg.bogus = 1'($urandom());
      evb_hif_data.msg.mask = '1;
      evb_hif_data.msg.data = random_line();
    end
    if (!axi_hif_data_valid && $urandom_range(1, 100) <= source_percent) begin
      axi_hif_data_valid = 1'b1;
      axi_hif_data.is_snoop = 1'b0;
      axi_hif_data.tag = uqid_t'($urandom_range(0, 127));
      axi_hif_data.bogus = 1'b0;
      axi_hif_data.mask = {$urandom(), $urandom()};
      axi_hif_data.data = random_line();
    end
  endtask

  // Expected D2H data winner: 0..1 banks, 2 eviction engine snoop, 3 eviction, 4 uncached
  function automatic int expected_data_winner(output bit share);
    bit snoop_valid[SnoopSources];
    bit evict_valid;
    bit uncached_valid;
    share = 1'b0;
    snoop_valid[0] = bank_hif_snp_data_valid[0];
    snoop_valid[1] = bank_hif_snp_data_valid[1];
    snoop_valid[2] = evb_hif_data_valid && evb_hif_data.snoop_valid;
    evict_valid = evb_hif_data_valid && !evb_hif_data.snoop_valid;
    uncached_valid = axi_hif_data_valid;
    if (share_count == D2H_DATA_SHARE_PERIOD - 1 && (evict_valid || uncached_valid)) begin
      share = 1'b1;
      if (evict_valid && uncached_valid) return turn_uncached ? 4 : 3;
      return evict_valid ? 3 : 4;
    end
    for (int unsigned step = 1; step <= SnoopSources; step++) begin
      int unsigned candidate = (rr_last + step) % SnoopSources;
      if (snoop_valid[candidate]) return candidate;
    end
    if (evict_valid) return 3;
    if (uncached_valid) return 4;
    return -1;
  endfunction

  // Ready outputs of this cycle and the transfers they make
  task automatic check_handshakes();
    int winner;
    bit share;
    bit low_waiting;
    bit [4:0] expected_ready;
    bit req_accept;
    bit rsp_accept;
    bit data_accept;

    // Host messages against the credits it holds
    req_accept  = link_seen && h2d_req_valid && host_req_credits > 0;
    rsp_accept  = link_seen && h2d_rsp_valid && host_rsp_credits > 0;
    data_accept = link_seen && h2d_data_valid && host_data_credits > 0;
    if (req_accept) host_req_credits--;
    if (rsp_accept) host_rsp_credits--;
    if (data_accept) host_data_credits--;

    // Snoop credits come back as the engine frees entries
    if (snp_hif_req_credit) begin
      check(engine_held > 0, "snoop credit driven with no snoop in the engine");
      engine_held--;
      expected_req_return = 1;
    end

    // Snoops leave the FIFO in order, with the cycles since their acceptance
    check(hif_snp_req_valid == (snoop_queue.size() > 0), "snoop valid differs from the queue");
    if (hif_snp_req_valid && snoop_queue.size() > 0) begin
      longint unsigned age;
      age = tb_cycle - snoop_arrival[0];
      if (age >= 255) begin
        age = 255;
        saturated_ages++;
      end
      check(hif_snp_req == snoop_queue[0], "snoop differs from the queue");
      check(hif_snp_req_age == snp_age_t'(age), $sformatf(
            "snoop age %0d, expected %0d", hif_snp_req_age, age));
      if (snp_hif_req_ready) begin
        void'(snoop_queue.pop_front());
        void'(snoop_arrival.pop_front());
        engine_held++;
        snoops_passed++;
      end
    end
    if (req_accept) begin
      snoop_queue.push_back(h2d_req);
      snoop_arrival.push_back(tb_cycle);
    end

    expect_rsp = rsp_accept;
    expected_rsp = h2d_rsp;
    expect_data = data_accept;
    expected_data_cqid = h2d_data.cqid;
    expected_data_line = h2d_data.data;
    expect_fill_read = trk_hif_fill_read_valid;
    if (trk_hif_fill_read_valid) expected_fill_line = slot_line[trk_hif_fill_read_slot];
    if (trk_hif_fill_free_valid) begin
      slot_held[trk_hif_fill_free_slot] = 1'b0;
      expected_data_return = 1;
    end
    if (expect_rsp) expected_rsp_return_next = 1;

    // Violations queue behind the ones not yet out, while the queue has room, and the rest are lost
    begin
      violation_t vio;
      int room;
      room = vio_room;
      vio_lost_due = int'(h2d_req_valid && !req_accept) + int'(h2d_rsp_valid && !rsp_accept) +
          int'(h2d_data_valid && !data_accept) - ((room > 0) ? room : 0);
      if (vio_lost_due < 0) vio_lost_due = 0;
      if (h2d_req_valid && !req_accept && room > 0) begin
        vio = '0;
        vio.valid = 1'b1;
        vio.kind = VIO_NO_CREDIT;
        vio.channel = CH_H2D_REQ;
        vio.opcode = 4'(h2d_req.opcode);
        vio.tag = h2d_req.uqid;
        vio.line_valid = 1'b1;
        vio.line = h2d_req.line;
        vio_queue.push_back(vio);
        room--;
      end
      if (h2d_rsp_valid && !rsp_accept && room > 0) begin
        vio = '0;
        vio.valid = 1'b1;
        vio.kind = VIO_NO_CREDIT;
        vio.channel = CH_H2D_RSP;
        vio.opcode = 4'(h2d_rsp.opcode);
        vio.tag = uqid_t'(h2d_rsp.cqid);
        vio_queue.push_back(vio);
        room--;
      end
      if (h2d_data_valid && !data_accept && room > 0) begin
        vio = '0;
        vio.valid = 1'b1;
        vio.kind = VIO_NO_CREDIT;
        vio.channel = CH_H2D_DATA;
        vio.tag = uqid_t'(h2d_data.cqid);
        vio_queue.push_back(vio);
      end
    end

    // Requests and responses go out on a credit
    check(hif_trk_req_ready == (dev_req_credits > 0), "request ready differs from the credits");
    check(hif_snp_rsp_ready == (dev_rsp_credits > 0), "response ready differs from the credits");
    expect_req_out   = trk_hif_req_valid && dev_req_credits > 0;
    expected_req_out = trk_hif_req;
    expect_rsp_out   = snp_hif_rsp_valid && dev_rsp_credits > 0;
    expected_rsp_out = snp_hif_rsp;
    if (expect_req_out) begin
      dev_req_credits--;
      requests_sent++;
    end
    if (expect_rsp_out) begin
      dev_rsp_credits--;
      responses_sent++;
    end

    // Data arbitration
    winner = expected_data_winner(share);
    low_waiting = (evb_hif_data_valid && !evb_hif_data.snoop_valid) || axi_hif_data_valid;
    expected_ready = '0;
    expect_data_out = 1'b0;
    expect_sent = 1'b0;
    if (winner >= 0 && dev_data_credits > 0) begin
      expect_data_out = 1'b1;
      dev_data_credits--;
      data_sent++;
      case (winner)
        0, 1: begin
          expected_ready[winner] = 1'b1;
          expected_data_out.is_snoop = 1'b1;
          expected_data_out.tag = bank_hif_snp_data[winner].uqid;
          expected_data_out.bogus = bank_hif_snp_data[winner].bogus;
          expected_data_out.mask = '1;
          expected_data_out.data = bank_hif_snp_data[winner].data;
          expect_sent = 1'b1;
          expected_sent_idx = bank_hif_snp_data[winner].idx;
        end
        2: begin
          expected_ready[2] = 1'b1;
          expected_data_out = evb_hif_data.msg;
          expect_sent = 1'b1;
          expected_sent_idx = evb_hif_data.snoop_idx;
        end
        3: begin
          expected_ready[2] = 1'b1;
          expected_data_out = evb_hif_data.msg;
        end
        default: begin
          expected_ready[4] = 1'b1;
          expected_data_out = axi_hif_data;
        end
      endcase
      if (winner <= 2 && !share) rr_last = winner;
      if (share) begin
        share_count   = 0;
        turn_uncached = (winner == 3);
        share_slots++;
      end else if (low_waiting) begin
        share_count++;
      end
      if (expect_sent) snoop_data_sent++;
    end
    check(hif_bank_snp_data_ready == expected_ready[1:0], "bank data ready differs");
    check(hif_evb_data_ready == expected_ready[2], "eviction data ready differs");
    check(hif_axi_data_ready == expected_ready[4], "uncached data ready differs");

    // Count the wait of each held source while credit was there
    wait_cycles[0] = (trk_hif_req_valid && !hif_trk_req_ready && dev_req_credits > 0) ?
        wait_cycles[0] + 1 : 0;
    wait_cycles[1] = (bank_hif_snp_data_valid[0] && !hif_bank_snp_data_ready[0]) ?
        wait_cycles[1] + 1 : 0;
    wait_cycles[2] = (bank_hif_snp_data_valid[1] && !hif_bank_snp_data_ready[1]) ?
        wait_cycles[2] + 1 : 0;
    wait_cycles[3] = (evb_hif_data_valid && !hif_evb_data_ready) ? wait_cycles[3] + 1 : 0;
    wait_cycles[4] = (axi_hif_data_valid && !hif_axi_data_ready) ? wait_cycles[4] + 1 : 0;
    for (int unsigned source = 0; source < 5; source++) begin
      check(wait_cycles[source] < StarveLimit || phase == PHASE_STARVE, $sformatf(
            "source %0d starved", source));
    end

    // Credits returned this cycle count from the next
    host_req_credits += pending_req_return;
    host_rsp_credits += pending_rsp_return;
    host_data_credits += pending_data_return;
    pending_req_return  = 0;
    pending_rsp_return  = 0;
    pending_data_return = 0;
    check(host_req_credits <= H2D_REQ_CREDITS, "snoop credits above the limit");
    check(host_rsp_credits <= H2D_RSP_CREDITS, "response credits above the limit");
    check(host_data_credits <= H2D_DATA_CREDITS, "data credits above the limit");
    if (link_ready) begin
      dev_req_credits += int'(d2h_req_credit);
      dev_rsp_credits += int'(d2h_rsp_credit);
      dev_data_credits += int'(d2h_data_credit);
    end
  endtask

  // Note the messages the sources handed over, dropped after the clock edge
  bit taken_req;
  bit taken_rsp;
  bit [BANKS-1:0] taken_bank;
  bit taken_evb;
  bit taken_axi;

  task automatic retire_sources();
    taken_req  = trk_hif_req_valid && hif_trk_req_ready;
    taken_rsp  = snp_hif_rsp_valid && hif_snp_rsp_ready;
    taken_bank = bank_hif_snp_data_valid & hif_bank_snp_data_ready;
    taken_evb  = evb_hif_data_valid && hif_evb_data_ready;
    taken_axi  = axi_hif_data_valid && hif_axi_data_ready;
  endtask

  task automatic drop_taken();
    if (taken_req) trk_hif_req_valid = 1'b0;
    if (taken_rsp) snp_hif_rsp_valid = 1'b0;
    bank_hif_snp_data_valid = bank_hif_snp_data_valid & ~taken_bank;
    if (taken_evb) evb_hif_data_valid = 1'b0;
    if (taken_axi) axi_hif_data_valid = 1'b0;
    taken_req  = 1'b0;
    taken_rsp  = 1'b0;
    taken_bank = '0;
    taken_evb  = 1'b0;
    taken_axi  = 1'b0;
  endtask

  // Share of eviction and uncached data under a snoop flood
  task automatic check_share_bound();
    int unsigned low_sent;
    int unsigned flood_sent;
    low_sent   = 0;
    flood_sent = 0;
    $display("share check: both banks stream snoop data, eviction data waits");
    for (int unsigned cycle = 0; cycle < 16 * 20; cycle++) begin
      @(negedge clk);
      drop_taken();
      check_registered_outputs();
      h2d_req_valid = 1'b0;
      h2d_rsp_valid = 1'b0;
      h2d_data_valid = 1'b0;
      d2h_req_credit = '0;
      d2h_rsp_credit = '0;
      d2h_data_credit = 8'd1;
      snp_hif_req_ready = 1'b1;
      snp_hif_req_credit = (engine_held > 0);
      trk_hif_fill_read_valid = 1'b0;
      trk_hif_fill_free_valid = 1'b0;
      for (int unsigned bank = 0; bank < BANKS; bank++) begin
        if (!bank_hif_snp_data_valid[bank]) begin
          bank_hif_snp_data_valid[bank] = 1'b1;
          bank_hif_snp_data[bank].idx   = snp_idx_t'($urandom());
          bank_hif_snp_data[bank].uqid  = uqid_t'($urandom());
          bank_hif_snp_data[bank].data  = random_line();
        end
      end
      if (!evb_hif_data_valid) begin
        evb_hif_data_valid = 1'b1;
        evb_hif_data = '0;
        evb_hif_data.msg.tag = uqid_t'($urandom());
        evb_hif_data.msg.mask = '1;
      end
      axi_hif_data_valid = 1'b0;
      #1;
      if (dev_data_credits > 0) begin
        flood_sent++;
        if (hif_evb_data_ready) low_sent++;
      end
      check_handshakes();
      retire_sources();
      cycles_since_reset++;
    end
    $display("share check: %0d of %0d slots went to eviction data", low_sent, flood_sent);
    check(flood_sent > 16 * 10, "share check sent too little");
    check(low_sent * 16 >= flood_sent - 16 && low_sent * 16 <= flood_sent + 16,
          "eviction data did not get one slot in 16");
  endtask

  initial begin
    int unsigned reset_cycle;
    int unsigned cycle;
    errors = 0;
    tb_cycle = 0;
    saturated_ages = 0;
    snoops_passed = 0;
    responses_passed = 0;
    fills_passed = 0;
    fill_reads = 0;
    violations_seen = 0;
    violations_lost = 0;
    requests_sent = 0;
    responses_sent = 0;
    data_sent = 0;
    share_slots = 0;
    snoop_data_sent = 0;
    resets = 0;
    phase = PHASE_NORMAL;
    idle_inputs();
    rst_n = 1'b0;
    reset_cycle = CYCLES / 2 + $urandom_range(0, PhaseCycles);
    $display("chx_host_if_tb: %0d cycles, reset in traffic at cycle %0d", CYCLES, reset_cycle);

    // Watchdog
    fork
      begin
        repeat (WATCHDOG_CYCLES) @(posedge clk);
        $error("watchdog expired");
        $display("TEST FAILED");
        $finish;
      end
    join_none

    @(negedge clk);
    apply_reset(3);

    for (cycle = 0; cycle < CYCLES; cycle++) begin
      if (cycle % PhaseCycles == 0) begin
        phase = phase_e'($urandom_range(0, 4));
        if (cycle < PhaseCycles) phase = PHASE_NORMAL;
        for (int unsigned source = 0; source < 6; source++) wait_cycles[source] = 0;
        $display("cycle %0d: phase %s, %0d snoops, %0d fills, %0d violations, %0d data out", cycle,
                 phase.name(), snoops_passed, fills_passed, violations_seen, data_sent);
      end

      // Reset in mid-traffic
      if (cycle == reset_cycle || (cycle % 7919 == 4000)) begin
        $display("cycle %0d: reset with %0d snoops queued", cycle, snoop_queue.size());
        apply_reset($urandom_range(1, 4));
        resets++;
      end

      @(negedge clk);
      drop_taken();
      check_registered_outputs();
      drive_host();
      drive_engines();
      #1;
      check_handshakes();
      retire_sources();
      cycles_since_reset++;
    end

    check_share_bound();

    // Drain: stop sending, return every credit, and expect the full counts back
    $display("draining");
    h2d_req_valid  = 1'b0;
    h2d_rsp_valid  = 1'b0;
    h2d_data_valid = 1'b0;
    repeat (200) begin
      @(negedge clk);
      drop_taken();
      check_registered_outputs();
      h2d_req_valid = 1'b0;
      h2d_rsp_valid = 1'b0;
      h2d_data_valid = 1'b0;
      d2h_req_credit = 8'd1;
      d2h_rsp_credit = 8'd1;
      d2h_data_credit = 8'd1;
      snp_hif_req_ready = 1'b1;
      snp_hif_req_credit = (engine_held > 0);
      trk_hif_fill_read_valid = 1'b0;
      trk_hif_fill_free_valid = 1'b0;
      for (int unsigned slot = 0; slot < FILL_ENTRIES; slot++) begin
        if (slot_held[slot] && !trk_hif_fill_free_valid) begin
          trk_hif_fill_free_valid = 1'b1;
          trk_hif_fill_free_slot  = fill_idx_t'(slot);
        end
      end
      #1;
      check_handshakes();
      retire_sources();
    end
    @(negedge clk);
    check_registered_outputs();
    check(host_req_credits == H2D_REQ_CREDITS, "snoop credits not all returned");
    check(host_rsp_credits == H2D_RSP_CREDITS, "response credits not all returned");
    check(host_data_credits == H2D_DATA_CREDITS, "data credits not all returned");

    // The run must have exercised every path
    check(snoops_passed > 1000, "too few snoops");
    check(saturated_ages > 0, "no snoop waited long enough to saturate its age");
    check(fills_passed > 1000 && fill_reads > 500, "too few fills");
    check(violations_seen > 20, "too few violations");
    check(violations_lost > 0, "no violation was lost to a full queue");
    check(share_slots > 5, "too few shared slots");
    check(snoop_data_sent > 1000, "too little snoop data");
    check(requests_sent > 1000 && responses_sent > 1000, "too few requests or responses");
    check(resets >= 2, "too few resets");

    $display(
        "%0d snoops, %0d responses, %0d fills, %0d fill reads, %0d violations (%0d lost), %0d requests, %0d data, %0d shared slots, %0d errors",
        snoops_passed, responses_passed, fills_passed, fill_reads, violations_seen,
        violations_lost, requests_sent, data_sent, share_slots, errors);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

endmodule
