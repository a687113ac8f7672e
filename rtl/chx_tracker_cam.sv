// Tracker line CAM for one bank

module chx_tracker_cam
  import chx_pkg::*;
#(
    parameter int unsigned ENTRIES = TRK_ENTRIES,
    parameter int unsigned BANK = 0
) (
    input logic clk_i,
    input logic rst_ni,

    input logic       lookup_valid_i,
    input line_addr_t lookup_line_i,

    // Resolve result applied in this cycle, whose new entries are not yet valid; only the
    // fields that create an entry are read
    /* verilator lint_off UNUSEDSIGNAL */
    input rsv_trk_t result_i,
    /* verilator lint_on UNUSEDSIGNAL */

    input logic         [ENTRIES-1:0] entry_valid_i,
    input line_addr_t   [ENTRIES-1:0] entry_line_i,
    input trk_kind_e    [ENTRIES-1:0] entry_kind_i,
    input logic         [ENTRIES-1:0] entry_granted_i,
    input go_state_e    [ENTRIES-1:0] entry_grant_state_i,
    input logic         [ENTRIES-1:0] entry_data_here_i,
    input logic         [ENTRIES-1:0] entry_allocated_i,
    input way_idx_t     [ENTRIES-1:0] entry_way_i,
    input logic         [ENTRIES-1:0] entry_vb_valid_i,
    input vb_idx_t      [ENTRIES-1:0] entry_vb_idx_i,
    input logic         [ENTRIES-1:0] entry_writes_waiting_i,
    input logic         [ENTRIES-1:0] entry_writes_single_i,
    input logic         [ENTRIES-1:0] entry_completion_done_i,
    input logic         [ENTRIES-1:0] entry_snoop_queued_i,
    input region_mode_e [ENTRIES-1:0] entry_mode_i,

    output trk_match_t match_o,
    output logic [ENTRIES-1:0] hold_o
);

  // Entries that a result creates: request, wait and eviction
  localparam int unsigned NewKinds = 3;

  logic [ENTRIES-1:0] match_s2;
  logic [ENTRIES-1:0] match_q3;
  logic [ENTRIES-1:0] created_q3;
  logic [ENTRIES-1:0] lookup_match;
  bank_set_t lookup_set;
  logic [WAYS-1:0] locked_s2;
  logic [WAYS-1:0] locked_q3;
  logic lookup_valid_q3;
  logic [ENTRIES-1:0] hit_vector;
  logic [NewKinds-1:0] new_hit_s2;
  logic [NewKinds-1:0] new_valid_q3;
  trk_idx_t [NewKinds-1:0] new_idx_q3;
  logic [NewKinds-1:0] new_hit_q3;

  // Compare the s2 line against every live entry and the lines of the entries being created
  // The valid bits and indexes of the result are registered apart from the compare and applied in
  // s3, so no short path from a result bit shares a flop with the long compare.
  assign new_hit_s2 = {
    result_i.request_line == lookup_line_i,
    result_i.wait_line == lookup_line_i,
    result_i.evict_line == lookup_line_i
  };

  always_comb begin
    for (int unsigned entry = 0; entry < ENTRIES; entry++) begin
      match_s2[entry] = entry_valid_i[entry] && (entry_line_i[entry] == lookup_line_i);
    end
  end

  // Collect the ways of the lookup's set held by live entries
  assign lookup_set = line_bank_set(lookup_line_i);

  always_comb begin
    locked_s2 = '0;
    for (int unsigned entry = 0; entry < ENTRIES; entry++) begin
      if (entry_valid_i[entry] && entry_allocated_i[entry] && (line_bank(
              entry_line_i[entry]
          ) == 1'(BANK)) && (line_bank_set(
              entry_line_i[entry]
          ) == lookup_set)) begin
        locked_s2[entry_way_i[entry]] = 1'b1;
      end
    end
    if (result_i.request_valid && result_i.request_allocated && (line_bank_set(
            result_i.request_line
        ) == lookup_set)) begin
      locked_s2[result_i.request_way] = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lookup_valid_q3 <= 1'b0;
      match_q3 <= '0;
      locked_q3 <= '0;
      new_valid_q3 <= '0;
      new_idx_q3 <= '0;
      new_hit_q3 <= '0;
    end else begin
      lookup_valid_q3 <= lookup_valid_i;
      match_q3 <= match_s2;
      locked_q3 <= locked_s2;
      new_valid_q3 <= {result_i.request_valid, result_i.wait_valid, result_i.evict_valid};
      new_idx_q3 <= {result_i.request_idx, result_i.wait_idx, result_i.evict_idx};
      new_hit_q3 <= new_hit_s2;
    end
  end

  // Add the created entries, drop entries freed since the compare, then encode
  always_comb begin
    created_q3 = '0;
    for (int unsigned kind = 0; kind < NewKinds; kind++) begin
      if (new_valid_q3[kind] && new_hit_q3[kind]) begin
        created_q3[new_idx_q3[kind]] = 1'b1;
      end
    end
  end

  assign lookup_match = lookup_valid_q3 ? (match_q3 | created_q3) : '0;
  assign hit_vector   = lookup_match & entry_valid_i;

  always_comb begin
    match_o = '0;
    match_o.hit = lookup_valid_q3 && (|hit_vector);
    for (int unsigned entry = 0; entry < ENTRIES; entry++) begin
      if (hit_vector[entry]) begin
        match_o.idx = match_o.idx | trk_idx_t'(entry);
        match_o.kind = trk_kind_e'(match_o.kind | entry_kind_i[entry]);
        match_o.granted = match_o.granted | entry_granted_i[entry];
        match_o.grant_state = go_state_e'(match_o.grant_state | entry_grant_state_i[entry]);
        match_o.data_here = match_o.data_here | entry_data_here_i[entry];
        match_o.allocated = match_o.allocated | entry_allocated_i[entry];
        match_o.way = match_o.way | entry_way_i[entry];
        match_o.vb_valid = match_o.vb_valid | entry_vb_valid_i[entry];
        match_o.vb_idx = match_o.vb_idx | entry_vb_idx_i[entry];
        match_o.writes_waiting = match_o.writes_waiting | entry_writes_waiting_i[entry];
        match_o.writes_single = match_o.writes_single | entry_writes_single_i[entry];
        match_o.completion_done = match_o.completion_done | entry_completion_done_i[entry];
        match_o.snoop_queued = match_o.snoop_queued | entry_snoop_queued_i[entry];
        match_o.mode = region_mode_e'(match_o.mode | entry_mode_i[entry]);
      end
    end
    match_o.locked_ways = lookup_valid_q3 ? locked_q3 : '0;

    // Whether the result now applied joins, completes or records a snoop on the matched entry,
    // read from the match vector so the bank needs no index compare
    match_o.result_join = lookup_valid_q3 && result_i.join_valid && hit_vector[result_i.join_idx];
    match_o.result_done = lookup_valid_q3 && result_i.done_valid && hit_vector[result_i.done_idx];
    match_o.result_snoop = lookup_valid_q3 && result_i.snoop_valid &&
        hit_vector[result_i.snoop_trk_idx];
  end

  // Keep a matched entry until the result of its lookup is applied
  assign hold_o = lookup_match;

endmodule
