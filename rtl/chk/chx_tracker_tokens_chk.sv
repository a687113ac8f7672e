// Tracker offer checker

module chx_tracker_tokens_chk
  import chx_pkg::*;
#(
    parameter int unsigned ENTRIES = TRK_ENTRIES,
    parameter int unsigned EVICT_RESERVE = TRK_EVICT_RESERVE
) (
    input logic                   clk_i,
    input logic                   rst_ni,
    input logic [ENTRIES-1:0] free_vector,
    input logic [            3:0] offer_valid_q,
    input logic [            3:0] offer_valid_d,
    input logic [            3:0] offer_take,
    input logic [ENTRIES-1:0] reserved_q,
    input logic [ENTRIES-1:0] entry_valid_i
);

  localparam int unsigned CountWidth = $clog2(ENTRIES) + 1;

  logic reserved_refill;
  logic running_q;
  logic [CountWidth-1:0] free_count;
  logic [CountWidth-1:0] reserve_count;
  logic [BANKS-1:0] reserved_filled;
  logic [BANKS-1:0] evict_filled;

  assign free_count = CountWidth'($countones(free_vector));
  assign reserved_filled = offer_valid_d[BANKS-1:0] &
      ~(offer_valid_q[BANKS-1:0] & ~offer_take[BANKS-1:0]);
  assign reserved_refill = |reserved_filled;
  assign evict_filled = offer_valid_d[2*BANKS-1:BANKS] &
      ~(offer_valid_q[2*BANKS-1:BANKS] & ~offer_take[2*BANKS-1:BANKS]);

  // Free entries and eviction offers that the reserved offers leave
  assign reserve_count = free_count + CountWidth'($countones(offer_valid_q[2*BANKS-1:BANKS])) -
      CountWidth'($countones(reserved_filled));

  // Out of reset for a full cycle, so the offers have had their first refill
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      running_q <= 1'b0;
    end else begin
      running_q <= 1'b1;
    end
  end

  default clocking @(posedge clk_i);
  endclocking

  default disable iff (!rst_ni);

  // A reserved offer leaves at least the eviction reserve free or offered to evictions
  a_reserve_rule :
  assert property (reserved_refill |-> reserve_count >= CountWidth'(EVICT_RESERVE));
  c_reserve_edge :
  cover property (reserved_refill && (reserve_count == CountWidth'(EVICT_RESERVE)));

  // Eviction offers go on while any entry is free
  a_evict_offered :
  assert property (running_q && (free_count >= CountWidth'(BANKS)) |=>
                   (&offer_valid_q[2*BANKS-1:BANKS]));
  c_evict_only :
  cover property ((&offer_valid_q[2*BANKS-1:BANKS]) && !(|offer_valid_q[BANKS-1:0]));

  // An offer left empty beside a refilled one of its kind is refilled first next time
  for (genvar bank = 0; bank < BANKS; bank++) begin : g_turn
    a_offer_turn :
    assert property (reserved_filled[bank] && !offer_valid_d[BANKS-1-bank] |=>
                     (reserved_refill |-> reserved_filled[BANKS-1-bank]));
    c_offer_turn :
    cover property (reserved_filled[bank] && !offer_valid_d[BANKS-1-bank] ##1
                    reserved_refill);
    a_evict_offer_turn :
    assert property (evict_filled[bank] && !offer_valid_d[2*BANKS-1-bank] |=>
                     ((|evict_filled) |-> evict_filled[BANKS-1-bank]));
    c_evict_offer_turn :
    cover property (evict_filled[bank] && !offer_valid_d[2*BANKS-1-bank] ##1 (|evict_filled));
  end

  // Reserved entries are never live
  a_reserved_not_valid :
  assert property (!(|(reserved_q & entry_valid_i)));
  c_reserved :
  cover property (|reserved_q);

endmodule

bind chx_tracker_tokens chx_tracker_tokens_chk #(
    .ENTRIES      (ENTRIES),
    .EVICT_RESERVE(EVICT_RESERVE)
) u_chx_tracker_tokens_chk (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .free_vector  (free_vector | (entry_free_i & ~reserved_q & ~offered)),
    .offer_valid_q(offer_valid_q),
    .offer_valid_d(offer_valid_d),
    .offer_take   (offer_take),
    .reserved_q   (reserved_q),
    .entry_valid_i(entry_valid_i)
);
