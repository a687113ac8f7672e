// Snoop engine accounting and response bound

module chx_snoop_engine_props
  import chx_pkg::*;
#(
    parameter int unsigned ENTRIES = 4,
    parameter int unsigned RESULT_DELAY = 3,
    parameter int unsigned BOUND = 0,
    localparam int unsigned CountWidth = $clog2(ENTRIES + 1)
) (
    input logic                        clk_i,
    input logic                        rst_ni,
    input logic                        hif_snp_req_valid_i,
    input h2d_req_t                    hif_snp_req_i,
    input snp_age_t                    hif_snp_req_age_i,
    input logic            [BANKS-1:0] bank_snp_ready_i,
    input d2h_rsp_opcode_e [BANKS-1:0] bank_result_opcode_i,
    input snp_data_src_e   [BANKS-1:0] bank_result_data_src_i,
    input logic                        hif_snp_rsp_ready_i,
    input logic                        hif_snp_data_sent_valid_i,
    input snp_idx_t                    hif_snp_data_sent_idx_i,
    input logic                        trk_snp_grant_valid_i,
    input line_addr_t                  trk_snp_grant_line_i
);

  localparam int unsigned AgeWidth = 6;

  logic                    snp_hif_req_ready;
  logic                    snp_hif_req_credit;
  logic        [BANKS-1:0] snp_bank_valid;
  snp_op_t     [BANKS-1:0] snp_bank_op;
  logic        [BANKS-1:0] bank_snp_result_valid;
  snp_result_t [BANKS-1:0] bank_snp_result;
  logic                    snp_hif_rsp_valid;
  d2h_rsp_t                snp_hif_rsp;

  chx_snoop_engine #(
      .ENTRIES(ENTRIES)
  ) dut (
      .clk_i                    (clk_i),
      .rst_ni                   (rst_ni),
      .hif_snp_req_valid_i      (hif_snp_req_valid_i),
      .hif_snp_req_i            (hif_snp_req_i),
      .hif_snp_req_age_i        (hif_snp_req_age_i),
      .snp_hif_req_ready_o      (snp_hif_req_ready),
      .snp_hif_req_credit_o     (snp_hif_req_credit),
      .snp_bank_valid_o         (snp_bank_valid),
      .snp_bank_op_o            (snp_bank_op),
      .bank_snp_ready_i         (bank_snp_ready_i),
      .bank_snp_result_valid_i  (bank_snp_result_valid),
      .bank_snp_result_i        (bank_snp_result),
      .snp_hif_rsp_valid_o      (snp_hif_rsp_valid),
      .snp_hif_rsp_o            (snp_hif_rsp),
      .hif_snp_rsp_ready_i      (hif_snp_rsp_ready_i),
      .hif_snp_data_sent_valid_i(hif_snp_data_sent_valid_i),
      .hif_snp_data_sent_idx_i  (hif_snp_data_sent_idx_i),
      .trk_snp_grant_valid_i    (trk_snp_grant_valid_i),
      .trk_snp_grant_line_i     (trk_snp_grant_line_i),
      .snp_ctl_latency_valid_o  (),
      .snp_ctl_latency_o        (),
      .snp_ctl_vio_o            (),
      .snp_ctl_stat_o           ()
  );

  // Start in reset
  logic start_q = 1'b1;

  always_ff @(posedge clk_i) begin
    start_q <= 1'b0;
  end

  always_comb begin
    if (start_q) begin
      assume (!rst_ni);
    end
  end

  // Each bank answers a snoop a fixed number of cycles after taking it, as resolve does
  logic     [BANKS-1:0] dispatch;
  logic     [BANKS-1:0] result_valid_q[RESULT_DELAY];
  snp_idx_t [BANKS-1:0] result_idx_q  [RESULT_DELAY];

  assign dispatch = snp_bank_valid & bank_snp_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned stage = 0; stage < RESULT_DELAY; stage++) begin
        result_valid_q[stage] <= '0;
      end
    end else begin
      result_valid_q[0] <= dispatch;
      for (int unsigned stage = 1; stage < RESULT_DELAY; stage++) begin
        result_valid_q[stage] <= result_valid_q[stage-1];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned bank = 0; bank < BANKS; bank++) begin
      result_idx_q[0][bank] <= snp_bank_op[bank].idx;
    end
    for (int unsigned stage = 1; stage < RESULT_DELAY; stage++) begin
      result_idx_q[stage] <= result_idx_q[stage-1];
    end
  end

  always_comb begin
    for (int unsigned bank = 0; bank < BANKS; bank++) begin
      bank_snp_result_valid[bank] = result_valid_q[RESULT_DELAY-1][bank];
      bank_snp_result[bank] = '{
          idx: result_idx_q[RESULT_DELAY-1][bank],
          opcode: bank_result_opcode_i[bank],
          data_src: bank_result_data_src_i[bank]
      };
    end
  end

  // Reference entry table
  logic            [ ENTRIES-1:0] live_q;
  logic            [ ENTRIES-1:0] sent_to_bank_q;
  logic            [ ENTRIES-1:0] resolved_q;
  logic            [ ENTRIES-1:0] bank_q;
  logic            [   BANKS-1:0] bank_stalled;
  logic                           output_stalled;
  logic            [ ENTRIES-1:0] answered_q;
  logic            [ ENTRIES-1:0] data_owed_q;
  logic            [ ENTRIES-1:0] data_sent_q;
  uqid_t                          uqid_q         [ENTRIES];
  d2h_rsp_opcode_e                opcode_q       [ENTRIES];
  logic            [AgeWidth-1:0] age_q          [ENTRIES];
  logic            [CountWidth:0] credits_owed_q;
  logic                           accept;
  snp_idx_t                       accept_idx;
  logic                           rsp_fire;
  logic            [ ENTRIES-1:0] answered_now;
  logic            [ ENTRIES-1:0] sent_now;
  logic            [ ENTRIES-1:0] owed_now;
  logic            [ ENTRIES-1:0] retire;

  assign accept = hif_snp_req_valid_i && snp_hif_req_ready;
  assign accept_idx = dut.free_idx;
  assign rsp_fire = snp_hif_rsp_valid && hif_snp_rsp_ready_i;

  // Wait of a snoop in the engine alone, without its bank's resolve time and stalled cycles
  assign bank_stalled = snp_bank_valid & ~bank_snp_ready_i;
  assign output_stalled = snp_hif_rsp_valid && !hif_snp_rsp_ready_i;

  always_comb begin
    for (int unsigned entry = 0; entry < ENTRIES; entry++) begin
      answered_now[entry] = rsp_fire && dut.rsp_idx == snp_idx_t'(entry);
      sent_now[entry] = hif_snp_data_sent_valid_i && hif_snp_data_sent_idx_i == snp_idx_t'(entry);
      owed_now[entry] = data_owed_q[entry];
      for (int unsigned bank = 0; bank < BANKS; bank++) begin
        if (bank_snp_result_valid[bank] && bank_snp_result[bank].idx == snp_idx_t'(entry) &&
            bank_snp_result[bank].data_src != SNP_DATA_NONE) begin
          owed_now[entry] = 1'b1;
        end
      end
      retire[entry] = live_q[entry] && (answered_q[entry] || answered_now[entry]) &&
          (!owed_now[entry] || data_sent_q[entry] || sent_now[entry]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      live_q         <= '0;
      sent_to_bank_q <= '0;
      resolved_q     <= '0;
      answered_q     <= '0;
      data_owed_q    <= '0;
      data_sent_q    <= '0;
      credits_owed_q <= '0;
      for (int unsigned entry = 0; entry < ENTRIES; entry++) begin
        age_q[entry] <= '0;
      end
    end else begin
      credits_owed_q <= credits_owed_q + (CountWidth + 1)'($countones(
          retire
      )) - (CountWidth + 1)'(snp_hif_req_credit);
      for (int unsigned entry = 0; entry < ENTRIES; entry++) begin
        if (accept && accept_idx == snp_idx_t'(entry)) begin
          live_q[entry]         <= 1'b1;
          sent_to_bank_q[entry] <= 1'b0;
          resolved_q[entry]     <= 1'b0;
          answered_q[entry]     <= 1'b0;
          data_owed_q[entry]    <= 1'b0;
          data_sent_q[entry]    <= 1'b0;
          age_q[entry]          <= '0;
        end else if (retire[entry]) begin
          live_q[entry] <= 1'b0;
        end else if (live_q[entry]) begin
          answered_q[entry]  <= answered_q[entry] || answered_now[entry];
          data_owed_q[entry] <= owed_now[entry];
          data_sent_q[entry] <= data_sent_q[entry] || sent_now[entry];
          if (!answered_q[entry] && !(sent_to_bank_q[entry] && !resolved_q[entry]) &&
              !output_stalled && !bank_stalled[bank_q[entry]] && age_q[entry] != '1) begin
            age_q[entry] <= age_q[entry] + 1'b1;
          end
        end
        for (int unsigned bank = 0; bank < BANKS; bank++) begin
          if (dispatch[bank] && snp_bank_op[bank].idx == snp_idx_t'(entry)) begin
            sent_to_bank_q[entry] <= 1'b1;
          end
          if (bank_snp_result_valid[bank] && bank_snp_result[bank].idx == snp_idx_t'(entry)) begin
            resolved_q[entry] <= 1'b1;
            opcode_q[entry]   <= bank_snp_result[bank].opcode;
          end
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (accept) begin
      uqid_q[accept_idx] <= hif_snp_req_i.uqid;
      bank_q[accept_idx] <= line_bank(hif_snp_req_i.line);
    end
  end

  // Snoop data leaves once, for an entry that owes it
  always_comb begin
    if (rst_ni && hif_snp_data_sent_valid_i) begin
      assume (int'(hif_snp_data_sent_idx_i) < ENTRIES);
      assume (live_q[hif_snp_data_sent_idx_i] && !data_sent_q[hif_snp_data_sent_idx_i]);
      assume (data_owed_q[hif_snp_data_sent_idx_i]);
    end
  end


  // Credit available and banks ready, for the bound
  if (BOUND != 0) begin : g_bound_environment
    always_comb begin
      assume (hif_snp_rsp_ready_i);
      assume (bank_snp_ready_i == '1);
    end
  end

  logic [ENTRIES-1:0] dispatched_twice;
  logic [ENTRIES-1:0] resolved_twice;

  always_comb begin
    dispatched_twice = '0;
    resolved_twice   = '0;
    for (int unsigned bank = 0; bank < BANKS; bank++) begin
      if (dispatch[bank]) begin
        dispatched_twice[snp_bank_op[bank].idx] = sent_to_bank_q[snp_bank_op[bank].idx];
      end
      if (bank_snp_result_valid[bank]) begin
        resolved_twice[bank_snp_result[bank].idx] = resolved_q[bank_snp_result[bank].idx];
      end
    end
  end

  always_comb begin
    if (rst_ni) begin
      // Accepted into a free entry, sent to its bank once
      if (accept) begin
        assert (!live_q[accept_idx] && int'(accept_idx) < ENTRIES);
      end
      for (int unsigned bank = 0; bank < BANKS; bank++) begin
        if (snp_bank_valid[bank]) begin
          assert (live_q[snp_bank_op[bank].idx]);
          assert (line_bank(snp_bank_op[bank].line) == 1'(bank));
        end
      end
      assert (dispatched_twice == '0);

      // One response a snoop, after its result, with the snoop's uqid and the result's opcode
      if (snp_hif_rsp_valid) begin
        assert (live_q[dut.rsp_idx] && resolved_q[dut.rsp_idx] && !answered_q[dut.rsp_idx]);
        assert (snp_hif_rsp.uqid == uqid_q[dut.rsp_idx]);
        assert (snp_hif_rsp.opcode == opcode_q[dut.rsp_idx]);
      end

      // The entry frees exactly when its response and data are out
      assert (dut.entry_valid_q[ENTRIES-1:0] == live_q);

      // One credit for each freed entry, returned while any is owed
      assert (snp_hif_req_credit == (credits_owed_q != '0));
      assert (int'(credits_owed_q) <= ENTRIES);

      // Every snoop is answered within the bound
      if (BOUND != 0) begin
        for (int unsigned entry = 0; entry < ENTRIES; entry++) begin
          assert (!live_q[entry] || answered_q[entry] || int'(age_q[entry]) < BOUND);
        end
      end
    end
  end

  // Reachability
  always_comb begin
    if (rst_ni) begin
      cover (live_q == '1);
      cover (hif_snp_data_sent_valid_i && !answered_q[hif_snp_data_sent_idx_i]);
      cover (rsp_fire && $countones(retire) == 2);
      if (BOUND != 0) begin
        cover (snp_hif_rsp_valid && int'(age_q[dut.rsp_idx]) == BOUND - 1);
      end
    end
  end

endmodule
