// Tracker operation limit

module chx_tracker_limit_props
  import chx_pkg::*;
#(
    parameter int unsigned ENTRIES = 4,
    parameter int unsigned EVICT_RESERVE = 2,
    localparam int unsigned IndexWidth = $clog2(ENTRIES)
) (
    input logic                                clk_i,
    input logic                                rst_ni,
    input logic [     BANKS-1:0]               take_i,
    input logic [     BANKS-1:0]               evict_take_i,
    input logic [     BANKS-1:0]               release_i,
    input logic [     BANKS-1:0][IndexWidth-1:0] release_idx_i,
    input logic [     BANKS-1:0]               join_i,
    input logic [     BANKS-1:0][IndexWidth-1:0] join_idx_i,
    input logic [     BANKS-1:0]               request_i,
    input logic [     BANKS-1:0][IndexWidth-1:0] request_idx_i,
    input logic [     BANKS-1:0]               evict_i,
    input logic [     BANKS-1:0][IndexWidth-1:0] evict_idx_i,
    input logic [     BANKS-1:0]               done_i,
    input logic [     BANKS-1:0][IndexWidth-1:0] done_idx_i,
    input logic [   ENTRIES-1:0]               free_idle_i,
    input logic [   ENTRIES-1:0]               free_at_done_i
);

  localparam int unsigned CountWidth = $clog2(ENTRIES) + 2;
  localparam int unsigned OperationLimit = ENTRIES - EVICT_RESERVE;

  typedef logic [CountWidth-1:0] count_t;

  logic     [BANKS-1:0] token_valid;
  trk_idx_t [BANKS-1:0] token_idx;
  logic     [BANKS-1:0] evict_token_valid;
  trk_idx_t [BANKS-1:0] evict_token_idx;
  trk_idx_t [BANKS-1:0] done_idx;

  // Entries as the tracker keeps them: live, allocated to an eviction, joined
  logic [ENTRIES-1:0] valid_q;
  logic [ENTRIES-1:0] evicting_q;
  logic [ENTRIES-1:0] joined_q;
  logic [ENTRIES-1:0] valid_d;
  logic [ENTRIES-1:0] evicting_d;
  logic [ENTRIES-1:0] joined_d;
  logic [ENTRIES-1:0] bank_q;
  logic [ENTRIES-1:0] bank_d;

  // Offers taken by each bank and not yet named by a result
  logic [BANKS-1:0][ENTRIES-1:0] taken_q;
  logic [BANKS-1:0][ENTRIES-1:0] evict_taken_q;
  logic [BANKS-1:0][ENTRIES-1:0] taken_d;
  logic [BANKS-1:0][ENTRIES-1:0] evict_taken_d;

  logic [ENTRIES-1:0] settle;
  logic [ENTRIES-1:0] release_hit;
  logic [ENTRIES-1:0] join_hit;
  logic [ENTRIES-1:0] done_hit;
  logic [ENTRIES-1:0] free_at_done;
  logic [ENTRIES-1:0] free;
  logic [ENTRIES-1:0] carrying;
  count_t operation_count;

  always_comb begin
    for (int unsigned bank = 0; bank < BANKS; bank++) begin
      done_idx[bank] = trk_idx_t'(done_idx_i[bank]);
    end
  end

  chx_tracker_tokens #(
      .ENTRIES      (ENTRIES),
      .EVICT_RESERVE(EVICT_RESERVE)
  ) dut (
      .clk_i                       (clk_i),
      .rst_ni                      (rst_ni),
      .entry_valid_i               (valid_q),
      .entry_settle_i              (settle),
      .entry_release_i             (release_hit),
      .entry_free_i                (free_at_done),
      .entry_free_on_done_i        (free_at_done),
      .done_valid_i                (done_i),
      .done_alone_i                ({BANKS{1'b1}}),
      .done_idx_i                  (done_idx),
      .trk_bank_token_valid_o      (token_valid),
      .trk_bank_token_idx_o        (token_idx),
      .bank_trk_token_take_i       (take_i),
      .trk_bank_evict_token_valid_o(evict_token_valid),
      .trk_bank_evict_token_idx_o  (evict_token_idx),
      .bank_trk_evict_token_take_i (evict_take_i)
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

  // Decode the results by entry
  always_comb begin
    settle = '0;
    release_hit = '0;
    join_hit = '0;
    done_hit = '0;
    for (int unsigned bank = 0; bank < BANKS; bank++) begin
      if (request_i[bank]) settle[request_idx_i[bank]] = 1'b1;
      if (evict_i[bank]) settle[evict_idx_i[bank]] = 1'b1;
      if (release_i[bank]) release_hit[release_idx_i[bank]] = 1'b1;
      if (join_i[bank]) join_hit[join_idx_i[bank]] = 1'b1;
      if (done_i[bank]) done_hit[done_idx_i[bank]] = 1'b1;
    end
    free_at_done = free_at_done_i & done_hit & ~settle & ~join_hit;
    free = (free_idle_i & ~done_hit | free_at_done) & ~settle & ~join_hit;
  end

  // The bank's side of each result: a new operation names an offer it took, a replay names its
  // own live entry, a joiner gives back its offer, and an eviction names an eviction offer
  always_comb begin
    if (rst_ni) begin
      for (int unsigned bank = 0; bank < BANKS; bank++) begin
        if (release_i[bank]) begin
          assume (taken_q[bank][release_idx_i[bank]]);
          assume (!(request_i[bank] && (request_idx_i[bank] == release_idx_i[bank])));
        end
        if (join_i[bank]) begin
          assume (release_i[bank]);
          assume (valid_q[join_idx_i[bank]] && (bank_q[join_idx_i[bank]] == 1'(bank)));
        end
        if (request_i[bank]) begin
          assume (taken_q[bank][request_idx_i[bank]] ||
                  (valid_q[request_idx_i[bank]] && (bank_q[request_idx_i[bank]] == 1'(bank)) &&
                   (!evicting_q[request_idx_i[bank]] || joined_q[request_idx_i[bank]])));
          assume (!(done_i[bank] && (done_idx_i[bank] == request_idx_i[bank])));
        end
        if (evict_i[bank]) begin
          assume (evict_taken_q[bank][evict_idx_i[bank]]);
        end
        if (done_i[bank]) begin
          assume (valid_q[done_idx_i[bank]] && (bank_q[done_idx_i[bank]] == 1'(bank)));
        end
      end
      for (int unsigned entry = 0; entry < ENTRIES; entry++) begin
        if (free_idle_i[entry] || free_at_done_i[entry]) begin
          assume (valid_q[entry]);
        end
      end
    end
  end

  // Offers taken, and the entries that results start, join and free
  always_comb begin
    taken_d = taken_q;
    evict_taken_d = evict_taken_q;
    valid_d = valid_q & ~free;
    evicting_d = evicting_q;
    joined_d = joined_q;
    bank_d = bank_q;
    for (int unsigned bank = 0; bank < BANKS; bank++) begin
      if (release_i[bank]) taken_d[bank][release_idx_i[bank]] = 1'b0;
      if (request_i[bank]) begin
        taken_d[bank][request_idx_i[bank]] = 1'b0;
        valid_d[request_idx_i[bank]] = 1'b1;
        bank_d[request_idx_i[bank]] = 1'(bank);
      end
      if (evict_i[bank]) begin
        evict_taken_d[bank][evict_idx_i[bank]] = 1'b0;
        valid_d[evict_idx_i[bank]] = 1'b1;
        bank_d[evict_idx_i[bank]] = 1'(bank);
        evicting_d[evict_idx_i[bank]] = 1'b1;
        joined_d[evict_idx_i[bank]] = 1'b0;
      end
      if (join_i[bank] && evicting_q[join_idx_i[bank]]) joined_d[join_idx_i[bank]] = 1'b1;
    end
    for (int unsigned bank = 0; bank < BANKS; bank++) begin
      if (token_valid[bank] && take_i[bank]) begin
        taken_d[bank][token_idx[bank]] = 1'b1;
        evicting_d[token_idx[bank]] = 1'b0;
        joined_d[token_idx[bank]] = 1'b0;
      end
      if (evict_token_valid[bank] && evict_take_i[bank]) begin
        evict_taken_d[bank][evict_token_idx[bank]] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
      evicting_q <= '0;
      joined_q <= '0;
      bank_q <= '0;
      taken_q <= '0;
      evict_taken_q <= '0;
    end else begin
      valid_q <= valid_d;
      evicting_q <= evicting_d;
      joined_q <= joined_d;
      bank_q <= bank_d;
      taken_q <= taken_d;
      evict_taken_q <= evict_taken_d;
    end
  end

  // Count offers for new operations, their taken entries and every live entry but an eviction
  // that nothing joined
  always_comb begin
    carrying = valid_q & (~evicting_q | joined_q);
    operation_count = count_t'($countones(token_valid)) + count_t'($countones(carrying));
    for (int unsigned bank = 0; bank < BANKS; bank++) begin
      operation_count = operation_count + count_t'($countones(taken_q[bank]));
    end
  end

  always_comb begin
    if (rst_ni) begin
      assert (operation_count <= count_t'(OperationLimit));
      for (int unsigned bank = 0; bank < BANKS; bank++) begin
        if (token_valid[bank]) begin
          assert (token_idx[bank] < trk_idx_t'(ENTRIES));
          assert (!valid_q[token_idx[bank]]);
        end
        if (evict_token_valid[bank]) begin
          assert (evict_token_idx[bank] < trk_idx_t'(ENTRIES));
          assert (!valid_q[evict_token_idx[bank]]);
        end
      end
    end
  end

  // An empty eviction offer is refilled in the next cycle while two entries are free, or one
  // is and the other eviction offer is full or it is this bank's turn.
  logic [BANKS-1:0] refill_due_q;
  logic [BANKS-1:0] refill_due;
  logic [BANKS-1:0] evict_offer_kept;
  int unsigned free_now;

  always_comb begin
    free_now = $countones(dut.free_vector);
    for (int unsigned bank = 0; bank < BANKS; bank++) begin
      evict_offer_kept[bank] = evict_token_valid[bank] && !evict_take_i[bank];
    end
    for (int unsigned bank = 0; bank < BANKS; bank++) begin
      refill_due[bank] = !evict_offer_kept[bank] &&
          ((free_now >= 2) || ((free_now == 1) &&
          ((bank == int'(dut.refill_turn_q[1])) || evict_offer_kept[BANKS-1-bank])));
    end
  end

  // Note each eviction offer left empty beside a refill of the other bank's
  logic [BANKS-1:0] evict_filled;
  logic [BANKS-1:0] evict_owed_q;

  assign evict_filled = dut.offer_valid_d[2*BANKS-1:BANKS] &
      ~(dut.offer_valid_q[2*BANKS-1:BANKS] & ~dut.offer_take[2*BANKS-1:BANKS]);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      refill_due_q <= '0;
      evict_owed_q <= '0;
    end else begin
      refill_due_q <= refill_due;
      for (int unsigned bank = 0; bank < BANKS; bank++) begin
        evict_owed_q[bank] <= evict_filled[BANKS-1-bank] && !dut.offer_valid_d[BANKS+bank];
      end
    end
  end

  always_comb begin
    if (rst_ni) begin
      for (int unsigned bank = 0; bank < BANKS; bank++) begin
        if (refill_due_q[bank]) begin
          assert (evict_token_valid[bank]);
        end
        if (evict_owed_q[bank] && (evict_filled != '0)) begin
          assert (evict_filled[bank]);
        end
      end
    end
  end

  // Reach the limit with a joined eviction live and with an eviction taken
  always_comb begin
    if (rst_ni) begin
      cover ((operation_count == count_t'(OperationLimit)) &&
             ((valid_q & evicting_q & joined_q) != '0));
      cover ((operation_count == count_t'(OperationLimit)) && ((evict_take_i & evict_token_valid) != '0));
      cover ((evict_owed_q[1] && evict_filled[1]) || (evict_owed_q[0] && evict_filled[0]));
    end
  end

endmodule
