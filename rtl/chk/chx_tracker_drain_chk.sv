// Tracker drain checker

module chx_tracker_drain_chk
  import chx_pkg::*;
#(
    parameter int unsigned ENTRIES = TRK_ENTRIES
) (
    input logic                      clk_i,
    input logic                      rst_ni,
    input logic                      ctl_trk_drain_active_i,
    input line_range_t [        1:0] ctl_trk_drain_range_i,
    input logic        [ENTRIES-1:0] entry_valid_i,
    input line_addr_t  [ENTRIES-1:0] entry_line_i,
    input logic                      snapshot_i,
    input logic        [ENTRIES-1:0] evict_end_i,
    input logic        [ENTRIES-1:0] evict_live,
    input logic        [ENTRIES-1:0] evict_snap_q,
    input logic                      trk_ctl_evict_busy_o
);

  default clocking @(posedge clk_i);
  endclocking

  default disable iff (!rst_ni);

  logic held_q;

  // Mark the drain as past its first snapshot
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q <= 1'b0;
    end else begin
      held_q <= ctl_trk_drain_active_i && (held_q || snapshot_i);
    end
  end

  // A member is a live eviction, never a replaying entry or a reused index
  a_member_live :
  assert property ((evict_snap_q & ~evict_live) == '0);
  c_member_live :
  cover property (!snapshot_i && (evict_snap_q != '0));

  // A member leaves only on its own answer or data done
  a_member_ends_by_completion :
  assert property (1'b1 |=> ($past(evict_snap_q & ~evict_end_i) & ~evict_snap_q) == '0);
  c_member_ends :
  cover property ((evict_snap_q & evict_end_i) != '0);

  a_member_joins_at_snapshot :
  assert property (!snapshot_i |=> (evict_snap_q & ~$past(evict_snap_q)) == '0);
  c_eviction_outside_snapshot :
  cover property (held_q && !snapshot_i && (evict_snap_q != '0) && ((evict_live & ~evict_snap_q) != '0));

  // Completions name live evictions
  a_end_is_eviction :
  assert property ((evict_end_i & ~evict_live) == '0);
  c_member_replays :
  cover property ((entry_valid_i & $past(evict_snap_q & evict_end_i)) != '0);

  a_busy_follows_members :
  assert property (1'b1 |=> trk_ctl_evict_busy_o == $past(evict_snap_q != '0));
  c_busy :
  cover property (held_q && trk_ctl_evict_busy_o);

  // No eviction of a drained line starts once the snapshot has been taken
  for (genvar entry = 0; entry < ENTRIES; entry++) begin : g_entry
    a_no_range_eviction_after_snapshot :
    assert property (held_q && evict_live[entry] && !$past(
        evict_live[entry]
    ) |-> !in_range(
        entry_line_i[entry], ctl_trk_drain_range_i[0]
    ) && !in_range(
        entry_line_i[entry], ctl_trk_drain_range_i[1]
    ));
  end

endmodule

bind chx_tracker_drain chx_tracker_drain_chk #(
    .ENTRIES(ENTRIES)
) u_chx_tracker_drain_chk (
    .clk_i                 (clk_i),
    .rst_ni                (rst_ni),
    .ctl_trk_drain_active_i(ctl_trk_drain_active_i),
    .ctl_trk_drain_range_i (ctl_trk_drain_range_i),
    .entry_valid_i         (entry_valid_i),
    .entry_line_i          (entry_line_i),
    .snapshot_i            (snapshot_i),
    .evict_end_i           (evict_end_i),
    .evict_live            (evict_live),
    .evict_snap_q          (evict_snap_q),
    .trk_ctl_evict_busy_o  (trk_ctl_evict_busy_o)
);
