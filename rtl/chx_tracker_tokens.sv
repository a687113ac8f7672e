// Tracker entry offers

module chx_tracker_tokens
  import chx_pkg::*;
#(
    parameter int unsigned ENTRIES = TRK_ENTRIES,
    parameter int unsigned EVICT_RESERVE = TRK_EVICT_RESERVE
) (
    input logic clk_i,
    input logic rst_ni,

    input logic [ENTRIES-1:0] entry_valid_i,
    input logic [ENTRIES-1:0] entry_settle_i,
    input logic [ENTRIES-1:0] entry_release_i,
    input logic [ENTRIES-1:0] entry_free_i,
    input logic [ENTRIES-1:0] entry_free_on_done_i,
    input logic     [BANKS-1:0] done_valid_i,
    input logic     [BANKS-1:0] done_alone_i,
    input trk_idx_t [BANKS-1:0] done_idx_i,

    output logic     [BANKS-1:0] trk_bank_token_valid_o,
    output trk_idx_t [BANKS-1:0] trk_bank_token_idx_o,
    input  logic     [BANKS-1:0] bank_trk_token_take_i,
    output logic     [BANKS-1:0] trk_bank_evict_token_valid_o,
    output trk_idx_t [BANKS-1:0] trk_bank_evict_token_idx_o,
    input  logic     [BANKS-1:0] bank_trk_evict_token_take_i
);

  localparam int unsigned Half = ENTRIES / 2;
  localparam int unsigned HalfIdxWidth = $clog2(ENTRIES) - 1;
  localparam int unsigned Offers = 2 * BANKS;
  localparam int unsigned Picks = 4;
  localparam int unsigned Candidates = Picks + BANKS;
  localparam int unsigned CountWidth = $clog2(ENTRIES) + 1;

  typedef logic [CountWidth-1:0] free_count_t;

  // Offer slots: eviction offers first, so they win the last free entries
  logic [Offers-1:0] offer_valid_q;
  trk_idx_t [Offers-1:0] offer_idx_q;
  logic [Offers-1:0] offer_valid_d;
  trk_idx_t [Offers-1:0] offer_idx_d;
  logic [Offers-1:0] offer_take;
  logic [ENTRIES-1:0] offered;
  logic [ENTRIES-1:0] reserved_q;
  logic [ENTRIES-1:0] reserved_d;
  logic [ENTRIES-1:0] taken;
  logic [ENTRIES-1:0] free_vector;
  logic [BANKS-1:0] done_freeing;
  logic [BANKS-1:0] done_free;
  logic freeing;
  free_count_t free_count_q;
  free_count_t free_count_d;
  logic [2:0] filled_q;
  logic [2:0] filled_d;
  logic [Offers-1:0] offer_fill;
  logic [1:0] refill_turn_q;
  logic [1:0] refill_turn_d;
  free_count_t free_estimate;
  logic freed_q;

  // Candidate picks from the low and high end of each half
  logic [Candidates-1:0] candidate_valid;
  trk_idx_t [Candidates-1:0] candidate_idx;
  logic low_found;
  logic high_found;
  logic upper_low_found;
  logic upper_high_found;
  logic [HalfIdxWidth-1:0] low_index;
  logic [HalfIdxWidth-1:0] high_index_reversed;
  logic [HalfIdxWidth-1:0] upper_low_index;
  logic [HalfIdxWidth-1:0] upper_high_index_reversed;
  // Only the index of each pick is used
  /* verilator lint_off UNUSEDSIGNAL */
  logic [Half-1:0] candidate_onehot[Picks];
  /* verilator lint_on UNUSEDSIGNAL */
  logic [Half-1:0] lower_reversed;
  logic [Half-1:0] upper_reversed;

  assign offer_take = {
    bank_trk_evict_token_take_i & trk_bank_evict_token_valid_o,
    bank_trk_token_take_i & trk_bank_token_valid_o
  };

  always_comb begin
    offered = '0;
    taken   = '0;
    for (int unsigned offer = 0; offer < Offers; offer++) begin
      if (offer_valid_q[offer]) begin
        offered[offer_idx_q[offer]] = 1'b1;
      end
      if (offer_take[offer]) begin
        taken[offer_idx_q[offer]] = 1'b1;
      end
    end
  end

  assign free_vector = ~entry_valid_i & ~reserved_q & ~offered;

  // Entries that free at the done of their last operation may be offered for the next cycle
  // Only the entry named by a bank's done can free at done, so each bank's done index is a
  // candidate of its own, after the searches, which see registered state alone. The done index
  // only selects the entry's registered readiness and is compared with the other indexes of the
  // results, so a result passes few gates on its way to the refill.
  always_comb begin
    for (int unsigned bank = 0; bank < BANKS; bank++) begin
      done_freeing[bank] = done_valid_i[bank] && done_alone_i[bank] &&
          entry_free_on_done_i[done_idx_i[bank]];
      done_free[bank] = done_freeing[bank] && !reserved_q[done_idx_i[bank]] &&
          !offered[done_idx_i[bank]];
    end
  end
  assign freeing = |done_freeing;

  always_comb begin
    for (int unsigned bit_index = 0; bit_index < Half; bit_index++) begin
      lower_reversed[bit_index] = free_vector[Half-1-bit_index];
      upper_reversed[bit_index] = free_vector[ENTRIES-1-bit_index];
    end
  end

  chx_find_first #(
      .N(Half)
  ) u_lower_low (
      .in_i    (free_vector[Half-1:0]),
      .found_o (low_found),
      .index_o (low_index),
      .onehot_o(candidate_onehot[0])
  );

  chx_find_first #(
      .N(Half)
  ) u_lower_high (
      .in_i    (lower_reversed),
      .found_o (high_found),
      .index_o (high_index_reversed),
      .onehot_o(candidate_onehot[1])
  );

  chx_find_first #(
      .N(Half)
  ) u_upper_low (
      .in_i    (free_vector[ENTRIES-1:Half]),
      .found_o (upper_low_found),
      .index_o (upper_low_index),
      .onehot_o(candidate_onehot[2])
  );

  chx_find_first #(
      .N(Half)
  ) u_upper_high (
      .in_i    (upper_reversed),
      .found_o (upper_high_found),
      .index_o (upper_high_index_reversed),
      .onehot_o(candidate_onehot[3])
  );

  always_comb begin
    candidate_idx[0]   = trk_idx_t'({1'b0, low_index});
    candidate_idx[1]   = trk_idx_t'({1'b1, upper_low_index});
    candidate_idx[2]   = trk_idx_t'({1'b0, ~high_index_reversed});
    candidate_idx[3]   = trk_idx_t'({1'b1, ~upper_high_index_reversed});
    candidate_valid[0] = low_found;
    candidate_valid[1] = upper_low_found;
    candidate_valid[2] = high_found && (candidate_idx[2] != candidate_idx[0]);
    candidate_valid[3] = upper_high_found && (candidate_idx[3] != candidate_idx[1]);
    for (int unsigned bank = 0; bank < BANKS; bank++) begin
      candidate_idx[Picks+bank]   = done_idx_i[bank];
      candidate_valid[Picks+bank] = done_free[bank];
    end
  end

  // The count lags one cycle. Entries freed in the previous cycle are free now but not yet
  // counted, and entries freeing now are free when the offer is seen, so at least one of each is
  // added back; the estimate still never overstates. Entries held in eviction offers count as
  // free, so the reserve includes them.
  assign free_estimate = free_count_q - free_count_t'(filled_q) + free_count_t'(freed_q) +
      free_count_t'(freeing);

  // Refill empty or taken offers from the candidates in order
  always_comb begin
    int unsigned used;
    logic [Candidates-1:0] remaining;
    offer_valid_d = offer_valid_q & ~offer_take;
    offer_idx_d = offer_idx_q;
    remaining = candidate_valid;
    used = 0;
    filled_d = '0;
    offer_fill = '0;
    for (int unsigned bank = 0; bank < BANKS; bank++) begin
      filled_d = filled_d + 3'(offer_take[BANKS+bank]);
    end
    for (int unsigned step = 0; step < Offers; step++) begin
      // Eviction offers are slots BANKS and up, refilled before the reserved ones, and each
      // kind starts at the bank whose turn it is, so one bank cannot take every entry
      automatic int unsigned offer = (step < BANKS) ?
          BANKS + (step + int'(refill_turn_q[1])) % BANKS :
          (step - BANKS + int'(refill_turn_q[0])) % BANKS;
      automatic
      logic
      reserve_ok = (offer >= BANKS) || (free_estimate > free_count_t'(EVICT_RESERVE + used));
      if (!offer_valid_d[offer] && reserve_ok) begin
        for (int unsigned candidate = 0; candidate < Candidates; candidate++) begin
          if (remaining[candidate] && !offer_valid_d[offer]) begin
            offer_valid_d[offer] = 1'b1;
            offer_idx_d[offer]   = candidate_idx[candidate];
            remaining[candidate] = 1'b0;
            offer_fill[offer] = 1'b1;
            // An eviction offer moves an entry within the reserve, so only the others count
            if (offer < BANKS) begin
              used++;
              filled_d = filled_d + 1'b1;
            end
          end
        end
      end
    end
  end

  // Hand each turn on while the other bank's offer of that kind stays empty
  always_comb begin
    for (int unsigned kind = 0; kind < 2; kind++) begin
      refill_turn_d[kind] = refill_turn_q[kind] ^
          (offer_fill[kind*BANKS+int'(refill_turn_q[kind])] &&
           !offer_valid_d[kind*BANKS+int'(!refill_turn_q[kind])]);
    end
  end

  // Count the free entries and the eviction offers for the reserve rule
  always_comb begin
    free_count_d = '0;
    for (int unsigned entry = 0; entry < ENTRIES; entry++) begin
      free_count_d = free_count_d + free_count_t'(free_vector[entry]);
    end
    for (int unsigned bank = 0; bank < BANKS; bank++) begin
      free_count_d = free_count_d + free_count_t'(offer_valid_q[BANKS+bank]);
    end
  end

  // Reserved entries wait for their resolve
  assign reserved_d = (reserved_q | taken) & ~entry_release_i & ~entry_settle_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      offer_valid_q <= '0;
      offer_idx_q <= '0;
      reserved_q <= '0;
      free_count_q <= '0;
      filled_q <= '0;
      freed_q <= 1'b0;
      refill_turn_q <= '0;
    end else begin
      refill_turn_q <= refill_turn_d;
      freed_q <= |entry_free_i;
      offer_valid_q <= offer_valid_d;
      offer_idx_q <= offer_idx_d;
      reserved_q <= reserved_d;
      free_count_q <= free_count_d;
      filled_q <= filled_d;
    end
  end

  for (genvar bank = 0; bank < BANKS; bank++) begin : g_offer
    assign trk_bank_token_valid_o[bank] = offer_valid_q[bank];
    assign trk_bank_token_idx_o[bank] = offer_idx_q[bank];
    assign trk_bank_evict_token_valid_o[bank] = offer_valid_q[BANKS+bank];
    assign trk_bank_evict_token_idx_o[bank] = offer_idx_q[BANKS+bank];
  end

endmodule
