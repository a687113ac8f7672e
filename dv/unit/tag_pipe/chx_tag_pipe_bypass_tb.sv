// Tag pipeline bypass directed tests

module chx_tag_pipe_bypass_tb;
  import chx_pkg::*;

  parameter int unsigned BANK = 0;

  localparam trk_idx_t OwnEntry = 7'd5;
  localparam way_idx_t OwnWay = 3'd2;
  localparam line_addr_t LineX = {32'h0000_2000, 7'd9, 1'b0};

  `include "chx_tag_pipe_dut.svh"

  chx_data_array u_data_array (
      .clk_i             (clk),
      .rst_ni            (rst_n),
      .bank_dat_cmd_i    (bank_dat_cmd),
      .dat_bank_rd_data_o(dat_bank_rd_data)
  );

  assign axi_bank_wdb_gnt = 1'b0;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  int errors;
  int cycle;

  always @(posedge clk) cycle <= cycle + 1;

  task automatic fail(string message);
    errors++;
    $error("cycle %0d: %s", cycle, message);
  endtask

  task automatic drive_idle();
    axi_bank_rd_valid = 1'b0;
    axi_bank_rd_op = '0;
    axi_bank_wr_valid = 1'b0;
    axi_bank_wr_op = '0;
    axi_bank_wdb_data = '0;
    snp_bank_valid = 1'b0;
    snp_bank_op = '0;
    hif_bank_snp_data_ready = 1'b1;
    trk_bank_token_valid = 1'b0;
    trk_bank_token_idx = '0;
    trk_bank_evict_token_valid = 1'b0;
    trk_bank_evict_token_idx = '0;
    trk_bank_match = '0;
    trk_bank_op_valid = 1'b0;
    trk_bank_op = '0;
    evb_bank_token_valid = 1'b0;
    evb_bank_token_idx = '0;
    evb_bank_dirty = '0;
    evb_bank_stale = '0;
    ctl_bank_walk_valid = 1'b0;
    ctl_bank_walk = '0;
    ctl_bank_walk_range[0] = '{base: '1, limit: '0};
    ctl_bank_walk_range[1] = '{base: '1, limit: '0};
  endtask

  // Entry of a read for ownership granted M whose data has not arrived
  function automatic trk_match_t granted_own_entry();
    trk_match_t match;
    match = '0;
    match.hit = 1'b1;
    match.idx = OwnEntry;
    match.kind = TRK_OWN;
    match.granted = 1'b1;
    match.grant_state = GO_M;
    match.allocated = 1'b1;
    match.way = OwnWay;
    match.writes_waiting = 1'b1;
    match.writes_single = 1'b1;
    match.mode = MODE_WB;
    return match;
  endfunction

  function automatic snp_op_t snoop(snp_idx_t index, snp_opcode_e opcode);
    return '{idx: index, opcode: opcode, uqid: 8'h40 + 8'(index), line: LineX};
  endfunction

  // SnpInv and SnpData of one host transaction, granted in consecutive cycles
  task automatic snoops_back_to_back();
    snp_op_t first;
    snp_op_t second;
    int first_grant;
    int second_grant;

    $display("case: SnpInv then SnpData on a line granted M with its data pending");
    first = snoop(5'd1, SNP_INV);
    second = snoop(5'd2, SNP_DATA);

    // Offer both snoops, one after the other, and note their grant cycles
    @(negedge clk);
    snp_bank_valid = 1'b1;
    snp_bank_op = first;
    while (!bank_snp_ready) @(negedge clk);
    first_grant = cycle;
    @(negedge clk);
    snp_bank_op = second;
    if (!bank_snp_ready) fail("second snoop not granted in the next cycle");
    second_grant = cycle;
    @(negedge clk);
    snp_bank_valid = 1'b0;

    // The CAM shows the entry as it is before either record is applied, in both resolves, and in
    // the second it reports that the result now applied names the entry
    trk_bank_match = granted_own_entry();
    @(negedge clk);
    trk_bank_match = granted_own_entry();
    trk_bank_match.result_snoop = 1'b1;

    // First answer: from the grant, data owed after the fill
    if (!bank_snp_result_valid) fail("no result for SnpInv");
    else if (bank_snp_result.idx != first.idx) fail("first result names another snoop");
    else begin
      $display("  SnpInv answered %s, data %s", bank_snp_result.opcode.name(),
               bank_snp_result.data_src.name());
      if (bank_snp_result.opcode != RSP_I_FWD_M) fail("SnpInv not answered RspIFwdM");
      if (bank_snp_result.data_src != SNP_DATA_FILL) fail("SnpInv owes no data from the fill");
    end
    if (!bank_trk_result.snoop_valid || bank_trk_result.snoop_trk_idx != OwnEntry ||
        bank_trk_result.snoop_state != GO_I || !bank_trk_result.snoop_data) begin
      fail($sformatf("SnpInv record differs: %p", bank_trk_result));
    end
    @(negedge clk);
    trk_bank_match = '0;

    // Second answer: from the state the first left, with no data
    if (!bank_snp_result_valid) fail("no result for SnpData");
    else if (bank_snp_result.idx != second.idx) fail("second result names another snoop");
    else begin
      $display("  SnpData answered %s, data %s", bank_snp_result.opcode.name(),
               bank_snp_result.data_src.name());
      if (bank_snp_result.opcode != RSP_I_HIT_I) fail("SnpData not answered RspIHitI");
      if (bank_snp_result.data_src != SNP_DATA_NONE) fail("SnpData owes data");
    end
    if (!bank_trk_result.snoop_valid || bank_trk_result.snoop_trk_idx != OwnEntry ||
        bank_trk_result.snoop_state != GO_I || bank_trk_result.snoop_data) begin
      fail($sformatf("SnpData record differs: %p", bank_trk_result));
    end
    if (second_grant != first_grant + 1) fail("snoops were not granted back to back");
    repeat (4) @(negedge clk);
  endtask

  // Without a record in the register, the same SnpData is answered from the grant
  task automatic snoop_alone();
    snp_op_t only;

    $display("case: SnpData alone on a line granted M with its data pending");
    only = snoop(5'd3, SNP_DATA);
    @(negedge clk);
    snp_bank_valid = 1'b1;
    snp_bank_op = only;
    while (!bank_snp_ready) @(negedge clk);
    @(negedge clk);
    snp_bank_valid = 1'b0;
    @(negedge clk);
    trk_bank_match = granted_own_entry();
    @(negedge clk);
    trk_bank_match = '0;
    if (!bank_snp_result_valid) fail("no result for SnpData");
    else begin
      $display("  SnpData answered %s, data %s", bank_snp_result.opcode.name(),
               bank_snp_result.data_src.name());
      if (bank_snp_result.opcode != RSP_S_FWD_M) fail("SnpData not answered RspSFwdM");
      if (bank_snp_result.data_src != SNP_DATA_FILL) fail("SnpData owes no data from the fill");
    end
    if (!bank_trk_result.snoop_valid || bank_trk_result.snoop_state != GO_S ||
        !bank_trk_result.snoop_data) begin
      fail($sformatf("SnpData record differs: %p", bank_trk_result));
    end
    repeat (4) @(negedge clk);
  endtask

  initial begin
    errors = 0;
    cycle = 0;
    cfg = '0;
    drive_idle();
    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    rst_n = 1'b1;
    repeat (2) @(posedge clk);

    snoop_alone();
    snoops_back_to_back();

    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED (%0d errors)", errors);
    $finish;
  end

endmodule
