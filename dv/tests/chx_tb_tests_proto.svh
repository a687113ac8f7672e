// Protocol race tests, as items of the test case statement

`define PROTO_SET(name, value) void'(chx_model_set(name, int'(value)))
`define PROTO_GET(name, line) chx_model_stat(name, int'(line))

// Wait for a condition, or fail after the given number of cycles
`define PROTO_WAIT(cond, cycles, what) \
  begin \
    automatic int waited = 0; \
    while (!(cond) && waited < (cycles)) begin \
      @(posedge clk); \
      waited++; \
    end \
    if (!(cond)) tb_error($sformatf("no %s within %0d cycles", what, cycles)); \
  end

"proto_grant_data", "proto_two_snoops", "proto_evict_race", "proto_grant_error",
    "proto_upgrade_lost", "proto_vio_orphan", "proto_vio_no_credit", "proto_vio_snoop_opcode",
    "proto_vio_grant_snooped", "proto_vio_snoop_conflict", "proto_victim_reread",
    "proto_evict_reread", "proto_stress", "proto_fill_race", "proto_evict_free_race": begin : proto
  string request;
  string grant;
  string victim;
  string snoop;
  string answer;
  int waiting;
  int discard;
  int tail_bursts;
  int value;
  int count_before;
  int snoop_codes[$];
  int pair_first[$];
  int pair_second[$];
  longint line;
  longint lines[$];
  longint victim_line;
  axi_burst burst;
  h2d_data_t raw_data;
  logic [APB_DATA_W-1:0] register;

  // Scenario parameters
  if (!$value$plusargs("request=%s", request)) request = "read";
  if (!$value$plusargs("grant=%s", grant)) grant = "E";
  if (!$value$plusargs("victim=%s", victim)) victim = "dirty";
  if (!$value$plusargs("snoop=%s", snoop)) snoop = "none";
  if (!$value$plusargs("answer=%s", answer)) answer = "pull";
  if (!$value$plusargs("waiting=%d", waiting)) waiting = 0;
  if (!$value$plusargs("discard=%d", discard)) discard = 0;
  if (!$value$plusargs("tail=%d", tail_bursts)) tail_bursts = 0;

  if (test_name == "proto_victim_reread" || test_name == "proto_evict_free_race")
    build_pool(9, 24);
  else if (test_name == "proto_stress") build_pool(2, 2);
  else if (test_name == "proto_evict_reread") build_pool(12, 2);
  else build_pool(10, 8);
  start_test();

  // Device and model agree on the discard bit and the clean-victim policy
  value = discard;
  if ((test_name == "proto_evict_race" && victim == "clean") || $test$plusargs("clean_evict"))
    value |= CLEAN_E_DATA << 1;
  if ($test$plusargs("clean_nodata")) value = discard | (CLEAN_NODATA << 1);
  apb.write(REG_CTRL, value);
  `PROTO_SET("discard_enable", discard);
  if (test_name != "proto_stress" && test_name != "proto_evict_reread")
    `PROTO_SET("strict", 1);

  case (test_name)
    // Snoop between a grant and its data
    "proto_grant_data": begin
      snoop_codes = '{SNP_DATA, SNP_INV, SNP_CUR};
      foreach (snoop_codes[i]) begin
        line = pool_line(0, i);
        tb_info($sformatf(
                "%s miss on %h granted %s, %0d writes waiting, snoop %0d before the data",
                request,
                line,
                grant,
                waiting,
                snoop_codes[i]
                ));
        `PROTO_SET("hold_data", line);
        if (waiting != 0) `PROTO_SET("hold_go", line);
        `PROTO_SET("go_opcode", H2D_GO);
        `PROTO_SET("go_state",
                   grant == "M" ? GO_M : grant == "S" ? GO_S : grant == "I" ? GO_I : GO_E);
        `PROTO_SET("force_go", line);
        burst = new(
            request == "write",
            axi_id_t'(i),
            addr_t'(line) << LINE_OFFSET_W,
            0,
            6,
            AXI_BURST_INCR
        );
        if (request == "write") fill_write(burst, 0);
        axi.issue(burst);
        `PROTO_WAIT(`PROTO_GET("line_requests", line) != 0, 2000, "request for the miss")
        if (waiting != 0) begin
          burst = new(1'b1, axi_id_t'(8 + i), addr_t'(line) << LINE_OFFSET_W, 0, 6,
                      AXI_BURST_INCR);
          fill_write(burst, 0);
          axi.issue(burst);
          repeat (100) @(posedge clk);
          `PROTO_SET("release_go", line);
        end
        `PROTO_WAIT(`PROTO_GET("line_go_sent", line) != 0, 2000, "grant")
        repeat (16) @(posedge clk);
        `PROTO_SET("snoop_first", snoop_codes[i]);
        `PROTO_SET("inject_snoop", line);
        `PROTO_WAIT(`PROTO_GET("line_responses", line) != 0, 200,
                    "snoop response while the data is held")
        repeat (20) @(posedge clk);
        if (`PROTO_GET("line_data_sent", line) != 0)
          tb_error("read data left the host while it was held");

        // Snoop from a later transaction while the waiting write's upgrade is outstanding
        if ($value$plusargs("late=%s", snoop)) begin
          `PROTO_SET("hold_start", line);
          `PROTO_SET("release_data", line);
          `PROTO_WAIT(`PROTO_GET("line_requests", line) == 2, 2000,
                      "request of the waiting write")
          repeat (16) @(posedge clk);
          `PROTO_SET("snoop_first",
                     snoop == "data" ? SNP_DATA : snoop == "inv" ? SNP_INV : SNP_CUR);
          `PROTO_SET("inject_snoop", line);
          `PROTO_WAIT(`PROTO_GET("line_responses", line) == 2, 200, "late snoop response")
          `PROTO_SET("release_start", line);
        end
        `PROTO_SET("release_data", line);
        axi.wait_idle();
        axi.issue(line_burst(1'b0, line, 0));
        axi.wait_idle();
      end
    end

    // Two snoops from one host transaction
    "proto_two_snoops": begin
      pair_first  = '{SNP_DATA, SNP_CUR, SNP_CUR, SNP_DATA, SNP_INV, SNP_CUR};
      pair_second = '{SNP_INV, SNP_INV, SNP_DATA, SNP_DATA, SNP_CUR, SNP_CUR};
      foreach (pair_first[i]) begin
        line = pool_line(1, i);
        tb_info($sformatf(
                "line %h in %s, snoops %0d then %0d from one transaction",
                line,
                grant,
                pair_first[i],
                pair_second[i]
                ));
        if (grant == "M") begin
          axi.issue(line_burst(1'b1, line, 0));
        end else if (grant == "granted") begin
          `PROTO_SET("hold_data", line);
          `PROTO_SET("go_opcode", H2D_GO);
          `PROTO_SET("go_state", GO_M);
          `PROTO_SET("force_go", line);
          burst =
              new(1'b1, axi_id_t'(i), addr_t'(line) << LINE_OFFSET_W, 0, 6, AXI_BURST_INCR);
          fill_write(burst, 0);
          axi.issue(burst);
          `PROTO_WAIT(`PROTO_GET("line_go_sent", line) != 0, 2000, "grant")
          repeat (16) @(posedge clk);
        end else begin
          `PROTO_SET("go_opcode", H2D_GO);
          `PROTO_SET("go_state", grant == "S" ? GO_S : GO_E);
          `PROTO_SET("force_go", line);
          axi.issue(line_burst(1'b0, line, 0));
        end
        if (grant != "granted") axi.wait_idle();
        `PROTO_SET("snoop_first", pair_first[i]);
        `PROTO_SET("snoop_second", pair_second[i]);
        `PROTO_SET("inject_snoop", line);
        `PROTO_WAIT(`PROTO_GET("line_responses", line) == 2, 200, "two snoop responses")
        if (grant == "granted") `PROTO_SET("release_data", line);
        axi.wait_idle();
        `PROTO_WAIT(`PROTO_GET("line_busy", line) == 0, 4000, "end of the host transaction")
        axi.issue(line_burst(1'b0, line, 0));
        axi.wait_idle();
      end
    end

    // Dirty or clean eviction crossed by a snoop, then a write-pull or a discard
    "proto_evict_race", "proto_grant_error", "proto_upgrade_lost": begin
      if (test_name == "proto_evict_race" || request == "evict") begin
        tb_info($sformatf("fill set of line %h with %s lines", pool_line(0, 5), victim));
        for (int t = 0; t < WAYS; t++)
        axi.issue(line_burst(victim == "dirty", pool_line(t, 5), 0));
        axi.wait_idle();
        for (int t = 0; t <= WAYS; t++) `PROTO_SET("hold_start", pool_line(t, 5));
        count_before = int'(`PROTO_GET("host_evictions", 0));
        axi.issue(line_burst(1'b0, pool_line(WAYS, 5), 0));
        `PROTO_WAIT(`PROTO_GET("host_evictions", 0) != count_before, 2000, "eviction request")
        victim_line = `PROTO_GET("host_last_evict_line", 0);
        value = int'(`PROTO_GET("line_last_request", victim_line));
        tb_info($sformatf("victim %h evicted with request %0d", victim_line, value));
        if (value != (victim == "dirty" ? D2H_DIRTY_EVICT :
                      $test$plusargs("clean_nodata") ? D2H_CLEAN_EVICT_ND : D2H_CLEAN_EVICT))
          tb_error($sformatf(
                   "%s victim %h evicted with request %0d", victim, victim_line, value));
        // A peer's write goes ahead of the held eviction and snoops the victim
        if (snoop == "peer_write") begin
          `PROTO_SET("peer_ahead", 1);
          `PROTO_SET("peer_write", victim_line);
        end else if (snoop != "none") begin
          `PROTO_SET("snoop_first",
                     snoop == "data" ? SNP_DATA : snoop == "inv" ? SNP_INV : SNP_CUR);
          `PROTO_SET("inject_snoop", victim_line);
        end
        if (snoop != "none") begin
          `PROTO_WAIT(`PROTO_GET("line_responses", victim_line) != 0, 200,
                      "victim snoop response")
          repeat (8) @(posedge clk);
        end
        if (test_name == "proto_grant_error") begin
          if (!$value$plusargs("go_opcode=%d", value)) value = H2D_GO;
          `PROTO_SET("go_opcode", value);
          if (!$value$plusargs("go_state=%d", value)) value = GO_E;
          `PROTO_SET("go_state", value);
        end else begin
          `PROTO_SET("go_opcode", answer == "drop" ? H2D_GO_WRITE_DROP : H2D_GO_WRITE_PULL);
          `PROTO_SET("go_state", GO_I);
        end
        `PROTO_SET("force_go", victim_line);
        for (int t = 0; t <= WAYS; t++) `PROTO_SET("release_start", pool_line(t, 5));
        axi.wait_idle();
        `PROTO_WAIT(`PROTO_GET("line_busy", victim_line) == 0, 4000, "end of the eviction")
        tb_info($sformatf(
                "victim %h: %0d write-backs, last bogus %0d",
                victim_line,
                `PROTO_GET("line_writebacks", victim_line),
                `PROTO_GET("line_last_bogus", victim_line)
                ));
        axi.issue(line_burst(1'b0, victim_line, 0));
        axi.wait_idle();
      end else if (test_name == "proto_upgrade_lost") begin
        // Upgrade whose S copy a snoop removed count_before the grant
        line = pool_line(2, 1);
        `PROTO_SET("go_opcode", H2D_GO);
        `PROTO_SET("go_state", GO_S);
        `PROTO_SET("force_go", line);
        axi.issue(line_burst(1'b0, line, 0));
        axi.wait_idle();
        `PROTO_SET("hold_start", line);
        burst = new(1'b1, 6'd3, addr_t'(line) << LINE_OFFSET_W, 0, 6, AXI_BURST_INCR);
        fill_write(burst, 0);
        axi.issue(burst);
        `PROTO_WAIT(`PROTO_GET("line_requests", line) == 2, 2000, "upgrade request")
        if (`PROTO_GET("line_last_request", line) != D2H_RD_OWN_NO_DATA)
          tb_error($sformatf(
                   "write on S line %h sent request %0d, not RdOwnNoData",
                   line,
                   `PROTO_GET("line_last_request", line)
                   ));
        `PROTO_SET("snoop_first", SNP_INV);
        `PROTO_SET("inject_snoop", line);
        `PROTO_WAIT(`PROTO_GET("line_responses", line) != 0, 200, "snoop response")

        // A later host transaction finds the upgrade without its S copy
        if ($value$plusargs("second=%s", snoop)) begin
          `PROTO_SET("snoop_first",
                     snoop == "data" ? SNP_DATA : snoop == "inv" ? SNP_INV : SNP_CUR);
          `PROTO_SET("inject_snoop", line);
          `PROTO_WAIT(`PROTO_GET("line_responses", line) == 2, 200, "second snoop response")
        end
        `PROTO_SET("release_start", line);
        axi.wait_idle();
        if (`PROTO_GET("line_data_sent", line) != 2)
          tb_error("the upgrade's grant came without its data message");
        axi.issue(line_burst(1'b0, line, 0));
        axi.wait_idle();
      end else begin
        // GO-Err or a disallowed grant on a read, an upgrade or an uncached write
        line = pool_line(3, 2);
        if (request == "wrinv") begin
          tb_info("make the test line's region read-shared only");
          apb.write(REG_NEXT_BASE_LO, 32'(line << LINE_OFFSET_W));
          apb.write(REG_NEXT_BASE_HI, 32'(line >> (32 - LINE_OFFSET_W)));
          apb.write(REG_NEXT_LIMIT_LO, 32'(line << LINE_OFFSET_W));
          apb.write(REG_NEXT_LIMIT_HI, 32'(line >> (32 - LINE_OFFSET_W)));
          apb.write(REG_NEXT_MODE, 32'(MODE_RSO) | 32'h4);
          apb.write(REG_CMD_TARGET, 0);
          apb.write(REG_CMD, 1);
          register = '0;
          for (int poll = 0; poll < 2000 && register[IRQ_MODE_DONE] == 1'b0; poll++)
          apb.read(REG_IRQ_STATUS, register);
          if (register[IRQ_MODE_DONE] == 1'b0) tb_error("mode change did not complete");
          apb.write(REG_IRQ_STATUS, 32'(1) << IRQ_MODE_DONE);
        end
        if (request == "upgrade") begin
          `PROTO_SET("go_opcode", H2D_GO);
          `PROTO_SET("go_state", GO_S);
          `PROTO_SET("force_go", line);
          axi.issue(line_burst(1'b0, line, 0));
          axi.wait_idle();
        end
        count_before = int'(`PROTO_GET("line_requests", line));
        `PROTO_SET("hold_go", line);
        if (!$value$plusargs("go_opcode=%d", value)) value = H2D_GO;
        `PROTO_SET("go_opcode", value);
        if (!$value$plusargs("go_state=%d", value)) value = GO_ERR;
        `PROTO_SET("go_state", value);
        `PROTO_SET("force_go", line);
        tb_info($sformatf("%s on %h, its grant forced to state %0d", request, line, value));

        // Accesses that wait on the request; a read could hit the S copy of an upgrade
        for (int n = 0; n < 3; n++) begin
          automatic bit is_write = request != "read" && !(request == "own" && n == 1);
          burst = new(
              is_write,
              axi_id_t'(16 + n),
              addr_t'(line) << LINE_OFFSET_W,
              0,
              6,
              AXI_BURST_INCR
          );
          if (is_write) fill_write(burst, 0);
          axi.issue(burst);
          repeat (4) @(posedge clk);
        end
        `PROTO_WAIT(`PROTO_GET("line_requests", line) != count_before, 2000, "request")
        repeat (100) @(posedge clk);
        `PROTO_SET("release_go", line);
        axi.wait_idle();
        value = int
            '(chx_model_stat("axi_slverr_reads", 0) + chx_model_stat("axi_slverr_writes", 0));
        tb_info($sformatf("%0d accesses answered SLVERR", value));
        if (value != 3)
          tb_error($sformatf("%0d of 3 waiting accesses answered SLVERR", value));

        // Nothing installed: the next read misses again
        if (request != "wrinv") begin
          count_before = int'(`PROTO_GET("line_requests", line));
          axi.issue(line_burst(1'b0, line, 0));
          axi.wait_idle();
          if (`PROTO_GET("line_requests", line) != count_before + 1)
            tb_error($sformatf("read of %h after the error grant did not miss", line));
        end
      end
    end

    // Snoop pair racing the fill of a granted read with a write waiting
    "proto_fill_race": begin
      for (int delay = 0; delay < 8; delay++) begin
        line = pool_line(7, delay);
        tb_info($sformatf(
                "read of %h granted %s with a write waiting, snoops %0d cycles later",
                line,
                grant,
                delay
                ));
        `PROTO_SET($test$plusargs("early") ? "hold_start" : "hold_go", line);
        `PROTO_SET("go_opcode", H2D_GO);
        `PROTO_SET("go_state", grant == "S" ? GO_S : GO_E);
        `PROTO_SET("force_go", line);
        if ($value$plusargs("data_after=%d", value)) begin
          `PROTO_SET("data_delay", value);
          `PROTO_SET("data_after_go", line);
        end
        axi.issue(line_burst(1'b0, line, 0));
        `PROTO_WAIT(`PROTO_GET("line_requests", line) != 0, 2000, "read request")
        burst = new(1'b1, 6'd9, addr_t'(line) << LINE_OFFSET_W, 0, 6, AXI_BURST_INCR);
        fill_write(burst, 0);
        axi.issue(burst);
        repeat (100) @(posedge clk);

        // Snoops that find the read not yet granted
        if ($test$plusargs("early")) begin
          `PROTO_SET("snoop_first", SNP_DATA);
          `PROTO_SET("snoop_second", SNP_INV);
          `PROTO_SET("inject_snoop", line);
          `PROTO_WAIT(`PROTO_GET("line_responses", line) == 2, 200, "early snoop responses")
          `PROTO_SET("snoop_first", SNP_CUR);
          `PROTO_SET("inject_snoop", line);
          `PROTO_WAIT(`PROTO_GET("line_responses", line) == 3, 200, "early snoop response")
          `PROTO_SET("hold_go", line);
          `PROTO_SET("release_start", line);
          repeat (8) @(posedge clk);
        end
        count_before = int'(`PROTO_GET("line_responses", line));
        `PROTO_SET("release_go", line);
        repeat (delay) @(posedge clk);
        `PROTO_SET("snoop_first", snoop == "inv" ? SNP_INV : SNP_DATA);
        `PROTO_SET("snoop_second", SNP_INV);
        `PROTO_SET("hold_start", line);
        `PROTO_SET("inject_snoop", line);
        `PROTO_WAIT(`PROTO_GET("line_responses", line) == count_before + 2, 200,
                    "snoop pair responses")
        if ($value$plusargs("later_step=%d", value)) repeat (value * delay) @(posedge clk);
        else repeat (40) @(posedge clk);
        `PROTO_SET("snoop_first", SNP_DATA);
        `PROTO_SET("inject_snoop", line);
        `PROTO_WAIT(`PROTO_GET("line_responses", line) == count_before + 3, 200,
                    "later snoop response")
        `PROTO_SET("release_start", line);
        axi.wait_idle();
        `PROTO_WAIT(`PROTO_GET("line_busy", line) == 0, 4000, "end of the host transactions")
      end
    end

    // Response and data naming no waiting entry
    "proto_vio_orphan": begin
      tb_info("grant, write-pull and data for idle tracker entries");
      `PROTO_SET("orphan_go", (H2D_GO << 3) | GO_E);
      repeat (100) @(posedge clk);
      `PROTO_SET("orphan_go", H2D_GO_WRITE_PULL << 3);
      repeat (100) @(posedge clk);
      `PROTO_SET("orphan_data", 0);
      repeat (100) @(posedge clk);
    end

    // Data message without a credit while the fill buffer is full
    "proto_vio_no_credit": begin
      tb_info("fill every fill buffer slot with data whose grant is held");
      for (int n = 0; n <= H2D_DATA_CREDITS; n++) begin
        lines.push_back(pool_line(n / 8, n % 8));
        `PROTO_SET("hold_go", lines[n]);
        axi.issue(line_burst(1'b0, lines[n], 0));
      end
      `PROTO_WAIT(host.h2d_credits[2] == 0, 4000, "use of every H2D data credit")
      repeat (50) @(posedge clk);
      line = -1;
      foreach (lines[n]) if (`PROTO_GET("line_data_sent", lines[n]) == 0) line = lines[n];
      if (line < 0) tb_error("every read got its data although the credits ran out");
      else begin
        value = int'(`PROTO_GET("line_tag", line));
        tb_info($sformatf("send data for tag %0d without a credit", value));
        `PROTO_SET("vio_kind", VIO_NO_CREDIT);
        `PROTO_SET("vio_channel", CH_H2D_DATA);
        `PROTO_SET("vio_tag", value);
        `PROTO_SET("expect_violation", 0);
        @(negedge clk);
        if (host.h2d_credits[2] != 0)
          tb_error("a data credit came back count_before the uncredited send");
        raw_data.cqid = CQID_W'(value);
        raw_data.data = random_line();

        // Send it through the host driver's hook, not by forcing the port: after a
        // release Verilator keeps the forced value until the driver's next assignment,
        // which sent the message twice
        host.inject_without_credit = 1'b1;
        host.inject_data.push_back(raw_data);
        while (host.inject_data.size() != 0) @(negedge clk);
        @(negedge clk);
        host.inject_without_credit = 1'b0;
      end
      repeat (100) @(posedge clk);
      foreach (lines[n]) `PROTO_SET("release_go", lines[n]);
      axi.wait_idle();
    end

    // Unknown snoop opcode, handled as SnpInv
    "proto_vio_snoop_opcode": begin
      line = pool_line(4, 3);
      axi.issue(line_burst(1'b1, line, 0));
      axi.wait_idle();
      tb_info($sformatf("snoop opcode 3 to modified line %h", line));
      `PROTO_SET("snoop_first", SNP_INV);
      `PROTO_SET("snoop_wire", 3);
      `PROTO_SET("inject_snoop", line);
      `PROTO_WAIT(`PROTO_GET("line_responses", line) != 0, 200, "snoop response")
      axi.issue(line_burst(1'b0, line, 0));
      axi.wait_idle();
    end

    // Grant one cycle after a snoop to its line
    "proto_vio_grant_snooped": begin
      line = pool_line(5, 4);
      `PROTO_SET("hold_go", line);
      `PROTO_SET("go_opcode", H2D_GO);
      `PROTO_SET("go_state", GO_E);
      `PROTO_SET("force_go", line);
      axi.issue(line_burst(1'b0, line, 0));
      `PROTO_WAIT(`PROTO_GET("line_requests", line) != 0, 2000, "read request")
      repeat (40) @(posedge clk);
      value = int'(`PROTO_GET("line_tag", line));
      tb_info($sformatf(
              "SnpCur to %h, then its grant for tag %0d one cycle later", line, value));
      `PROTO_SET("snoop_first", SNP_CUR);
      `PROTO_SET("snoop_overtake", 1);
      `PROTO_SET("go_after_snoop", 1);
      `PROTO_SET("inject_snoop", line);

      // The report names the grant's line and the unanswered snoop
      `PROTO_SET("vio_kind", VIO_GRANT_SNOOPED);
      `PROTO_SET("vio_channel", CH_H2D_RSP);
      `PROTO_SET("vio_opcode", H2D_GO);
      `PROTO_SET("vio_tag", `PROTO_GET("line_last_snoop_tag", line));
      `PROTO_SET("vio_line", line);
      `PROTO_SET("expect_violation", 0);
      axi.wait_idle();
      `PROTO_WAIT(`PROTO_GET("line_busy", line) == 0, 4000, "end of the read")
    end

    // Second snoop to a line from another host transaction
    "proto_vio_snoop_conflict": begin
      line = pool_line(6, 5);
      `PROTO_SET("go_opcode", H2D_GO);
      `PROTO_SET("go_state", GO_S);
      `PROTO_SET("force_go", line);
      axi.issue(line_burst(1'b0, line, 0));
      axi.wait_idle();
      tb_info($sformatf("two SnpCur to %h from different host transactions", line));
      `PROTO_SET("snoop_first", SNP_CUR);
      `PROTO_SET("snoop_second", SNP_CUR);
      `PROTO_SET("snoop_conflict", 1);
      `PROTO_SET("inject_snoop", line);
      `PROTO_WAIT(`PROTO_GET("line_responses", line) == 2, 200, "both snoop responses")
    end

    // Read of a dirty victim right behind the miss that evicts it
    "proto_victim_reread": begin
      for (int gap = 0; gap < 3; gap++)
      for (int k = 0; k < WAYS; k++) begin
        automatic int offset = gap * WAYS + k;
        for (int t = 0; t < WAYS; t++) axi.issue(line_burst(1'b1, pool_line(t, offset), 0));
        axi.wait_idle();
        tb_info($sformatf(
                "set of %h: miss, then read of tag %0d %0d cycles later",
                pool_line(
                    0, offset
                ),
                k,
                gap
                ));
        axi.issue(line_burst(1'b0, pool_line(WAYS, offset), 0));
        repeat (gap) @(posedge clk);
        axi.issue(line_burst(1'b0, pool_line(k, offset), 0));
        axi.wait_idle();
      end
    end

    // Read of a victim while its eviction's answer completes
    "proto_evict_free_race": begin
      for (int offset = 0; offset < 24; offset++) begin
        for (int t = 0; t < WAYS; t++) axi.issue(line_burst(1'b1, pool_line(t, offset), 0));
        axi.wait_idle();
        for (int t = 0; t <= WAYS; t++) `PROTO_SET("hold_start", pool_line(t, offset));
        count_before = int'(`PROTO_GET("host_evictions", 0));
        axi.issue(line_burst(1'b0, pool_line(WAYS, offset), 0));
        `PROTO_WAIT(`PROTO_GET("host_evictions", 0) != count_before, 2000, "eviction request")
        victim_line = `PROTO_GET("host_last_evict_line", 0);
        repeat (20) @(posedge clk);
        tb_info($sformatf("release the eviction of %h, read it %0d cycles later", victim_line,
                          offset));
        for (int t = 0; t <= WAYS; t++) `PROTO_SET("release_start", pool_line(t, offset));
        repeat (offset) @(posedge clk);
        axi.issue(line_burst(1'b0, victim_line, 0));
        axi.wait_idle();
      end
    end

    // Evictions and reads of their victims under a fast host
    "proto_evict_reread": run_random(bursts, 60);

    // Three peers on a few lines, every grant type
    "proto_stress": run_random(bursts, 50);

    default: ;
  endcase

  // Violation log against the model's expected entries
  `PROTO_SET(
      "strict",
      tail_bursts == 0 && test_name != "proto_stress" && test_name != "proto_evict_reread");
  check_violation_log();

  // The block keeps running after the violation
  if (tail_bursts != 0) begin
    tb_info($sformatf("%0d random bursts after the scenario", tail_bursts));
    run_random(tail_bursts, 50);
  end
  finish_test();
end

`undef PROTO_SET
`undef PROTO_GET
`undef PROTO_WAIT
