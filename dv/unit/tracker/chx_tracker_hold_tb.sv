// Tracker free hold directed tests

module chx_tracker_hold_tb;
  import chx_pkg::*;

  localparam line_addr_t LineV = {32'h0000_3000, 7'd4, 1'b0};
  localparam vb_idx_t VictimSlot = 4'd2;
  localparam op_ref_t ReadOp = '{is_write: 1'b0, slot: 6'd9};
  localparam line_addr_t LineC = {32'h0000_3001, 7'd4, 1'b0};
  localparam line_addr_t LineW = {32'h0000_3002, 7'd4, 1'b0};
  localparam way_idx_t WayC = 3'd6;

  `include "chx_tracker_dut.svh"

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  int errors;
  int cycle;

  always @(posedge clk) cycle <= cycle + 1;

  // Requests seen leaving, by entry
  bit request_seen[TRK_ENTRIES];

  always @(posedge clk) begin
    if (req_valid && req_ready) request_seen[req.cqid] <= 1'b1;
  end

  task automatic wait_request(trk_idx_t entry);
    for (int wait_cycles = 0; wait_cycles < 20 && !request_seen[entry]; wait_cycles++) begin
      @(negedge clk);
    end
    if (!request_seen[entry]) fail($sformatf("no request from entry %0d", entry));
    request_seen[entry] = 1'b0;
  endtask

  task automatic fail(string message);
    errors++;
    $error("cycle %0d: %s", cycle, message);
  endtask

  task automatic drive_idle();
    token_take = '0;
    evict_token_take = '0;
    lookup_valid = '0;
    lookup_line = '0;
    result = '0;
    op_ready = '0;
    rsp_valid = 1'b0;
    rsp = '0;
    data_valid = 1'b0;
    data_cqid = '0;
    data_slot = '0;
    fill_data = '0;
    req_ready = 1'b1;
    evb_done_valid = 1'b0;
    evb_done_idx = '0;
    axi_pull_ready = 1'b1;
    axi_done_valid = 1'b0;
    axi_done_idx = '0;
    drain_active = 1'b0;
    evict_snapshot = 1'b0;
    drain_range[0] = '{base: '1, limit: '0};
    drain_range[1] = '{base: '1, limit: '0};
  endtask

  // Create a dirty eviction of V and answer it with GO_WritePull
  task automatic evict_with_pull(output trk_idx_t entry);
    @(negedge clk);
    while (!evict_token_valid[0]) @(negedge clk);
    entry = evict_token_idx[0];
    evict_token_take[0] = 1'b1;
    result[0].evict_valid = 1'b1;
    result[0].evict_idx = entry;
    result[0].evict_opcode = D2H_DIRTY_EVICT;
    result[0].evict_line = LineV;
    result[0].evict_vb_valid = 1'b1;
    result[0].evict_vb_idx = VictimSlot;
    @(negedge clk);
    drive_idle();
    wait_request(entry);
    @(negedge clk);
    rsp_valid = 1'b1;
    rsp = '{opcode: H2D_GO_WRITE_PULL, state: 3'(GO_I), cqid: entry};
    @(negedge clk);
    rsp_valid = 1'b0;
    repeat (2) begin
      if (!evb_pull_valid) @(negedge clk);
    end
    if (!evb_pull_valid) fail("no write-back pull");
    else if (evb_pull.trk_idx != entry || evb_pull.idx != VictimSlot) fail("pull differs");
    repeat (2) @(negedge clk);
  endtask

  // A read of V looks up in s2, finds the entry in s3 and joins it from the result register in
  // s4; V's data leaves the victim buffer in the cycle given by data_offset from s3
  task automatic join_as_data_leaves(input int data_offset);
    trk_idx_t entry;
    trk_idx_t token;
    int picked;

    $display("case: read of V joins its write-back entry, data leaving %0d cycle(s) before s4",
             1 - data_offset);
    evict_with_pull(entry);

    // Reserve an entry for the read, as the bank does at its grant
    while (!token_valid[0]) @(negedge clk);
    token = token_idx[0];
    token_take[0] = 1'b1;
    @(negedge clk);
    token_take[0] = 1'b0;

    // s2: compare
    lookup_valid[0] = 1'b1;
    lookup_line[0] = LineV;
    evb_done_valid = (data_offset == -1);
    evb_done_idx = entry;
    @(negedge clk);
    lookup_valid[0] = 1'b0;

    // s3: the match names the entry
    evb_done_valid = (data_offset == 0);
    if (!match[0].hit || match[0].idx != entry) fail("lookup of V does not find its entry");
    @(negedge clk);
    evb_done_valid = 1'b0;

    // s4: the join is applied from the result register
    if (!u_dut.entry_valid[entry]) fail("entry freed before the join in the register was applied");
    result[0].join_valid = 1'b1;
    result[0].join_idx = entry;
    result[0].join_op = ReadOp;
    result[0].join_mode = MODE_WB;
    result[0].release_valid = 1'b1;
    result[0].release_idx = token;
    @(negedge clk);
    result[0] = '0;

    // The read replays from the entry's wait list
    picked = 0;
    for (int wait_cycles = 0; wait_cycles < 30 && !picked; wait_cycles++) begin
      if (op_valid[0]) begin
        picked = 1;
        if (op[0].kind != TOP_REPLAY || op[0].idx != entry || op[0].primary != ReadOp ||
            op[0].line != LineV) begin
          fail($sformatf("expected the read's replay, got %p", op[0]));
        end
        op_ready[0] = 1'b1;
      end
      @(negedge clk);
      op_ready[0] = 1'b0;
    end
    if (!picked) fail("the joined read never replayed");
    else $display("  the read replayed from entry %0d", entry);

    // The replay hits and completes, then the entry frees
    @(negedge clk);
    result[0].done_valid = 1'b1;
    result[0].done_idx = entry;
    @(negedge clk);
    result[0] = '0;
    repeat (3) @(negedge clk);
    if (u_dut.entry_valid[entry]) fail("entry still live after its last replay");
    repeat (4) @(negedge clk);
  endtask

  // A lookup compared in the cycle a result creates its entries finds them in s3: a read miss of
  // C that evicts W, with lookups of W and then C right behind it
  task automatic compare_beside_new_entries();
    trk_idx_t request_entry;
    trk_idx_t evict_entry;

    $display("case: lookups compared while the result that creates their entries is applied");
    @(negedge clk);
    while (!(token_valid[0] && evict_token_valid[0])) @(negedge clk);
    request_entry = token_idx[0];
    evict_entry = evict_token_idx[0];
    token_take[0] = 1'b1;
    @(negedge clk);
    token_take[0] = 1'b0;

    // The result is applied while W is compared
    evict_token_take[0] = 1'b1;
    result[0].request_valid = 1'b1;
    result[0].request_idx = request_entry;
    result[0].request_opcode = D2H_RD_SHARED;
    result[0].request_line = LineC;
    result[0].request_op = ReadOp;
    result[0].request_mode = MODE_WB;
    result[0].request_allocated = 1'b1;
    result[0].request_way = WayC;
    result[0].evict_valid = 1'b1;
    result[0].evict_idx = evict_entry;
    result[0].evict_opcode = D2H_DIRTY_EVICT;
    result[0].evict_line = LineW;
    result[0].evict_vb_valid = 1'b1;
    result[0].evict_vb_idx = VictimSlot;
    lookup_valid[0] = 1'b1;
    lookup_line[0] = LineW;
    @(negedge clk);
    drive_idle();
    lookup_valid[0] = 1'b1;
    lookup_line[0] = LineC;

    // W's match is the eviction entry, with its victim buffer entry
    if (!match[0].hit || match[0].idx != evict_entry || match[0].kind != TRK_EVICT ||
        !match[0].vb_valid || match[0].vb_idx != VictimSlot) begin
      fail($sformatf("lookup of W does not find its new eviction entry: %p", match[0]));
    end
    if (!match[0].locked_ways[WayC]) fail("the way allocated for C is not locked for its set");
    @(negedge clk);
    lookup_valid[0] = 1'b0;

    // C's match is the request entry
    if (!match[0].hit || match[0].idx != request_entry || match[0].kind != TRK_READ) begin
      fail($sformatf("lookup of C does not find its new request entry: %p", match[0]));
    end
    $display("  W found entry %0d, C found entry %0d", evict_entry, request_entry);

    // Finish both so later cases start clean
    wait_request(request_entry);
    repeat (2) @(negedge clk);
    rsp_valid = 1'b1;
    rsp = '{opcode: H2D_GO, state: 3'(GO_S), cqid: request_entry};
    data_valid = 1'b1;
    data_cqid = request_entry;
    data_slot = 4'd3;
    @(negedge clk);
    rsp_valid = 1'b0;
    data_valid = 1'b0;
    for (int wait_cycles = 0; wait_cycles < 20 && !op_valid[0]; wait_cycles++) @(negedge clk);
    if (!op_valid[0] || op[0].kind != TOP_FILL || op[0].idx != request_entry) begin
      fail("no fill for C");
    end
    op_ready[0] = 1'b1;
    @(negedge clk);
    op_ready[0] = 1'b0;
    repeat (2) @(negedge clk);
    result[0].done_valid = 1'b1;
    result[0].done_idx = request_entry;
    @(negedge clk);
    result[0] = '0;
    wait_request(evict_entry);
    repeat (2) @(negedge clk);
    rsp_valid = 1'b1;
    rsp = '{opcode: H2D_GO_WRITE_PULL, state: 3'(GO_I), cqid: evict_entry};
    @(negedge clk);
    rsp_valid = 1'b0;
    repeat (3) @(negedge clk);
    evb_done_valid = 1'b1;
    evb_done_idx = evict_entry;
    @(negedge clk);
    evb_done_valid = 1'b0;
    repeat (4) @(negedge clk);
    if (u_dut.entry_valid[request_entry] || u_dut.entry_valid[evict_entry]) begin
      fail("entries of C and W still live");
    end
  endtask

  initial begin
    errors = 0;
    cycle = 0;
    drive_idle();
    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    rst_n = 1'b1;
    repeat (3) @(negedge clk);

    join_as_data_leaves(-1);
    join_as_data_leaves(0);
    compare_beside_new_entries();

    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED (%0d errors)", errors);
    $finish;
  end

endmodule
