// Tracker progress with the eviction reserve

module chx_tracker_deadlock_props
  import chx_pkg::*;
#(
    parameter int unsigned ENTRIES = 4,
    parameter int unsigned EVICT_RESERVE = 2,
    parameter int unsigned HOST_BOUND = 2,
    parameter int unsigned RETRY_BOUND = 2,
    parameter int unsigned PROGRESS_BOUND = 7,
    parameter int unsigned OFFER_BOUND = 4,
    parameter bit CHECK_PROGRESS = 1'b1,
    parameter bit CHECK_OFFER = 1'b1,
    localparam int unsigned IndexWidth = $clog2(ENTRIES)
) (
    input logic                               clk_i,
    input logic                               rst_ni,
    input logic [  BANKS-1:0]                 take_i,
    input logic [  BANKS-1:0][           3:0] result_i,
    input logic [  BANKS-1:0][IndexWidth-1:0] result_idx_i,
    input logic [  BANKS-1:0][IndexWidth-1:0] join_idx_i,
    input logic [ENTRIES-1:0]                 answer_i
);

  localparam int unsigned ListMax = 2;
  localparam int unsigned AgeWidth = 3;
  localparam int unsigned CountWidth = 5;

  typedef enum logic [2:0] {
    FREE,
    RESERVED,
    REQUEST,
    WAITING,
    REPLAY,
    EVICT
  } entry_state_e;

  // Bank results
  typedef enum logic [3:0] {
    RESULT_NONE,
    RESULT_HIT,
    RESULT_JOIN,
    RESULT_REQUEST,
    RESULT_REQUEST_EVICT,
    RESULT_WAIT,
    RESULT_RETRY,
    RESULT_RETRY_EVICT,
    RESULT_RETRY_WAIT,
    RESULT_REPLAY_HIT,
    RESULT_REPLAY_MISS,
    RESULT_REPLAY_EVICT,
    RESULT_REPLAY_WAIT
  } result_e;

  typedef logic [AgeWidth-1:0] age_t;
  typedef logic [CountWidth-1:0] count_t;

  logic         [  BANKS-1:0]      token_valid;
  trk_idx_t     [  BANKS-1:0]      token_idx;
  logic         [  BANKS-1:0]      evict_token_valid;
  trk_idx_t     [  BANKS-1:0]      evict_token_idx;
  logic         [  BANKS-1:0]      evict_take;
  result_e      [  BANKS-1:0]      result;

  entry_state_e [ENTRIES-1:0]      state_q;
  entry_state_e [ENTRIES-1:0]      state_d;
  logic         [ENTRIES-1:0]      bank_q;
  logic         [ENTRIES-1:0]      bank_d;
  logic         [ENTRIES-1:0]      joined_q;
  logic         [ENTRIES-1:0]      joined_d;
  logic         [ENTRIES-1:0][1:0] list_q;
  logic         [ENTRIES-1:0][1:0] list_d;
  age_t         [ENTRIES-1:0]      age_q;
  logic         [ENTRIES-1:0]      live;
  logic         [ENTRIES-1:0]      settle;
  logic         [ENTRIES-1:0]      release_hit;
  logic         [ENTRIES-1:0]      free;
  logic         [ENTRIES-1:0]      named;
  logic         [  BANKS-1:0]      bank_busy;
  logic                            progress;

  always_comb begin
    for (int unsigned bank = 0; bank < BANKS; bank++) begin
      result[bank] = result_e'(result_i[bank]);
      evict_take[bank] = result[bank] inside {RESULT_REQUEST_EVICT, RESULT_RETRY_EVICT,
                                              RESULT_REPLAY_EVICT};
    end
    for (int unsigned entry = 0; entry < ENTRIES; entry++) begin
      live[entry] = !(state_q[entry] inside {FREE, RESERVED});
    end
  end

  chx_tracker_tokens #(
      .ENTRIES      (ENTRIES),
      .EVICT_RESERVE(EVICT_RESERVE)
  ) dut (
      .clk_i                       (clk_i),
      .rst_ni                      (rst_ni),
      .entry_valid_i               (live),
      .entry_settle_i              (settle),
      .entry_release_i             (release_hit),
      .entry_free_i                ('0),
      .entry_free_on_done_i        ('0),
      .done_valid_i                ('0),
      .done_alone_i                ('0),
      .done_idx_i                  ('0),
      .trk_bank_token_valid_o      (token_valid),
      .trk_bank_token_idx_o        (token_idx),
      .bank_trk_token_take_i       (take_i),
      .trk_bank_evict_token_valid_o(evict_token_valid),
      .trk_bank_evict_token_idx_o  (evict_token_idx),
      .bank_trk_evict_token_take_i (evict_take)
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

  // A bank whose other entries hold a request, a replay or an eviction may find its way locked
  // or its victim buffer entry in use
  always_comb begin
    bank_busy = '0;
    for (int unsigned bank = 0; bank < BANKS; bank++) begin
      for (int unsigned entry = 0; entry < ENTRIES; entry++) begin
        if (state_q[entry] inside {REQUEST, REPLAY, EVICT} && bank_q[entry] == 1'(bank) &&
            !(result[bank] != RESULT_NONE && entry == int'(result_idx_i[bank]))) begin
          bank_busy[bank] = 1'b1;
        end
      end
    end
  end

  // Bank contract
  always_comb begin
    if (rst_ni) begin
      for (int unsigned bank = 0; bank < BANKS; bank++) begin
        automatic trk_idx_t index = trk_idx_t'(result_idx_i[bank]);
        automatic trk_idx_t target = trk_idx_t'(join_idx_i[bank]);
        if (take_i[bank]) begin
          assume (token_valid[bank]);
        end

        // New operations resolve on the entry their bank reserved
        if (result[bank] inside {RESULT_HIT, RESULT_JOIN, RESULT_REQUEST, RESULT_REQUEST_EVICT,
                                 RESULT_WAIT}) begin
          assume (state_q[index] == RESERVED && bank_q[index] == 1'(bank));
        end
        if (result[bank] == RESULT_JOIN) begin
          assume (live[target] && bank_q[target] == 1'(bank) && list_q[target] < 2'(ListMax));
        end

        // Retries and replays name a waiting or replaying entry of the bank
        if (result[bank] inside {RESULT_RETRY, RESULT_RETRY_EVICT, RESULT_RETRY_WAIT}) begin
          assume (state_q[index] == WAITING && bank_q[index] == 1'(bank));
        end
        if (result[bank] inside {RESULT_REPLAY_HIT, RESULT_REPLAY_MISS, RESULT_REPLAY_EVICT,
                                 RESULT_REPLAY_WAIT}) begin
          assume (state_q[index] == REPLAY && bank_q[index] == 1'(bank) && list_q[index] != '0);
        end

        // A miss takes the eviction offer only while it is offered, and waits only when it is not
        // or the bank holds other work
        if (evict_take[bank]) begin
          assume (evict_token_valid[bank]);
        end
        if (result[bank] inside {RESULT_WAIT, RESULT_RETRY_WAIT, RESULT_REPLAY_WAIT}) begin
          assume (!evict_token_valid[bank] || bank_busy[bank]);
        end
        assume (result[bank] <= RESULT_REPLAY_WAIT);
      end

      // Each waiting entry is retried, each replaying entry replays and each reserved entry
      // resolves within its bound, and the host answers within its own
      for (int unsigned entry = 0; entry < ENTRIES; entry++) begin
        if (state_q[entry] inside {RESERVED, WAITING, REPLAY} &&
            age_q[entry] >= age_t'(RETRY_BOUND)) begin
          assume (named[entry]);
        end
        if (answer_i[entry]) begin
          assume (state_q[entry] inside {REQUEST, EVICT});
        end
        if (state_q[entry] inside {REQUEST, EVICT} && age_q[entry] >= age_t'(HOST_BOUND)) begin
          assume (answer_i[entry]);
        end
      end
    end
  end

  // Apply the takes, results and answers
  always_comb begin
    state_d = state_q;
    bank_d = bank_q;
    joined_d = joined_q;
    list_d = list_q;
    settle = '0;
    release_hit = '0;
    named = '0;
    progress = 1'b0;

    for (int unsigned entry = 0; entry < ENTRIES; entry++) begin
      if (answer_i[entry]) begin
        progress = 1'b1;
        if (state_q[entry] == EVICT && !joined_q[entry]) begin
          state_d[entry] = FREE;
        end else if (state_q[entry] == REQUEST && list_q[entry] == '0) begin
          state_d[entry] = FREE;
        end else begin
          state_d[entry] = REPLAY;
        end
        joined_d[entry] = 1'b0;
      end
    end

    for (int unsigned bank = 0; bank < BANKS; bank++) begin
      automatic trk_idx_t index = trk_idx_t'(result_idx_i[bank]);
      automatic trk_idx_t target = trk_idx_t'(join_idx_i[bank]);
      if (result[bank] != RESULT_NONE) begin
        named[index] = 1'b1;
      end
      unique case (result[bank])
        RESULT_HIT: begin
          release_hit[index] = 1'b1;
          state_d[index] = FREE;
          progress = 1'b1;
        end
        RESULT_JOIN: begin
          release_hit[index] = 1'b1;
          state_d[index] = FREE;
          list_d[target] = list_q[target] + 1'b1;
          if (state_q[target] == EVICT) begin
            joined_d[target] = 1'b1;
          end
        end
        RESULT_REQUEST, RESULT_RETRY: begin
          settle[index]  = 1'b1;
          state_d[index] = REQUEST;
        end
        RESULT_WAIT, RESULT_RETRY_WAIT: begin
          settle[index]  = 1'b1;
          state_d[index] = WAITING;
        end
        RESULT_REQUEST_EVICT, RESULT_RETRY_EVICT: begin
          settle[index]  = 1'b1;
          state_d[index] = REQUEST;
        end
        RESULT_REPLAY_HIT: begin
          list_d[index] = list_q[index] - 1'b1;
          progress = 1'b1;
          if (list_q[index] == 2'd1) begin
            state_d[index] = FREE;
          end
        end
        RESULT_REPLAY_MISS, RESULT_REPLAY_EVICT: begin
          list_d[index]  = list_q[index] - 1'b1;
          state_d[index] = REQUEST;
        end
        RESULT_REPLAY_WAIT: begin
          list_d[index]  = list_q[index] - 1'b1;
          state_d[index] = WAITING;
        end
        default: ;
      endcase
      if (evict_take[bank]) begin
        settle[evict_token_idx[bank]]   = 1'b1;
        state_d[evict_token_idx[bank]]  = EVICT;
        bank_d[evict_token_idx[bank]]   = 1'(bank);
        joined_d[evict_token_idx[bank]] = 1'b0;
        list_d[evict_token_idx[bank]]   = '0;
      end
      if (take_i[bank]) begin
        state_d[token_idx[bank]] = RESERVED;
        bank_d[token_idx[bank]]  = 1'(bank);
        list_d[token_idx[bank]]  = '0;
      end
    end

    for (int unsigned entry = 0; entry < ENTRIES; entry++) begin
      free[entry] = live[entry] && (state_d[entry] == FREE);
    end
  end

  // Each entry is named by one event a cycle
  always_comb begin
    if (rst_ni) begin
      for (int unsigned bank = 0; bank < BANKS; bank++) begin
        if (result[bank] != RESULT_NONE) begin
          assume (!answer_i[result_idx_i[bank]]);
          if (result[BANKS-1-bank] != RESULT_NONE) begin
            assume (result_idx_i[bank] != result_idx_i[BANKS-1-bank]);
          end
        end
        if (result[bank] == RESULT_JOIN) begin
          assume (!answer_i[join_idx_i[bank]]);
          assume (!(result[BANKS-1-bank] != RESULT_NONE &&
                    result_idx_i[BANKS-1-bank] == join_idx_i[bank]));
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= '0;
      bank_q <= '0;
      joined_q <= '0;
      list_q <= '0;
      age_q <= '0;
    end else begin
      state_q  <= state_d;
      bank_q   <= bank_d;
      joined_q <= joined_d;
      list_q   <= list_d;
      for (int unsigned entry = 0; entry < ENTRIES; entry++) begin
        if (state_d[entry] != state_q[entry] || named[entry]) begin
          age_q[entry] <= '0;
        end else if (age_q[entry] < age_t'(HOST_BOUND) || age_q[entry] < age_t'(RETRY_BOUND)) begin
          age_q[entry] <= age_q[entry] + 1'b1;
        end
      end
    end
  end

  // Cycles while an entry is live in which no operation completes and no entry frees
  count_t idle_q;
  logic [BANKS-1:0] waiting;
  count_t [BANKS-1:0] unoffered_q;

  always_comb begin
    waiting = '0;
    for (int unsigned entry = 0; entry < ENTRIES; entry++) begin
      if (state_q[entry] == WAITING) begin
        waiting[bank_q[entry]] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      idle_q <= '0;
      unoffered_q <= '0;
    end else begin
      if (live == '0 || progress) begin
        idle_q <= '0;
      end else if (idle_q < count_t'(PROGRESS_BOUND)) begin
        idle_q <= idle_q + 1'b1;
      end
      for (int unsigned bank = 0; bank < BANKS; bank++) begin
        if (!waiting[bank] || evict_token_valid[bank]) begin
          unoffered_q[bank] <= '0;
        end else if (unoffered_q[bank] < count_t'(OFFER_BOUND)) begin
          unoffered_q[bank] <= unoffered_q[bank] + 1'b1;
        end
      end
    end
  end

  always_comb begin
    if (rst_ni) begin
      if (CHECK_PROGRESS) begin
        assert (idle_q < count_t'(PROGRESS_BOUND));
      end
      for (int unsigned bank = 0; bank < BANKS; bank++) begin
        if (CHECK_OFFER) begin
          assert (unoffered_q[bank] < count_t'(OFFER_BOUND));
        end
      end
    end
  end

  // Reach a waiter beside an empty eviction offer, and the longest idle stretch
  always_comb begin
    if (rst_ni) begin
      cover (unoffered_q[0] == count_t'(OFFER_BOUND - 1));
      cover (idle_q == count_t'(PROGRESS_BOUND - 1));
    end
  end

endmodule
