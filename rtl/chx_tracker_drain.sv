// Tracker drain range check

module chx_tracker_drain
  import chx_pkg::*;
#(
    parameter int unsigned ENTRIES = TRK_ENTRIES
) (
    input logic clk_i,
    input logic rst_ni,

    input logic ctl_trk_drain_active_i,

    input logic       [ENTRIES-1:0] entry_valid_i,
    input trk_kind_e  [ENTRIES-1:0] entry_kind_i,
    input line_addr_t [ENTRIES-1:0] entry_line_i,

    input logic       [BANKS-1:0] settle_valid_i,
    input line_addr_t [BANKS-1:0] settle_line_i,

    input  line_range_t [        1:0] ctl_trk_drain_range_i,
    input  logic                      snapshot_i,
    input  logic        [ENTRIES-1:0] evict_end_i,
    output logic                      trk_ctl_range_busy_o,
    output logic                      trk_ctl_evict_busy_o
);

  localparam int unsigned Lanes = (ENTRIES < 8) ? ENTRIES : 8;
  localparam int unsigned Groups = ENTRIES / Lanes;
  localparam int unsigned GroupWidth = (Groups > 1) ? $clog2(Groups) : 1;

  // The check sweeps the entries eight a cycle. An entry that starts while the sweep is past
  // it is caught when it starts, so the flag is never low while such an entry lives. The
  // starting lines are registered before their range check, which is too long for the port.
  logic [GroupWidth-1:0] group_q;
  logic [BANKS-1:0] settle_valid_q;
  line_addr_t [BANKS-1:0] settle_line_q;
  logic found_q;
  logic busy_q;
  logic [Lanes-1:0] lane_hit;
  logic [BANKS-1:0] settle_hit;
  logic sweep_end;
  logic [1:0] sweeps_q;

  function automatic logic in_either(input line_addr_t line, input line_range_t [1:0] ranges);
    return in_range(line, ranges[0]) || in_range(line, ranges[1]);
  endfunction

  always_comb begin
    for (int unsigned lane = 0; lane < Lanes; lane++) begin
      automatic int unsigned entry = int'(group_q) * Lanes + lane;
      lane_hit[lane] = entry_valid_i[entry] && (entry_kind_i[entry] != TRK_EVICT) &&
          in_either(entry_line_i[entry], ctl_trk_drain_range_i);
    end
    for (int unsigned bank = 0; bank < BANKS; bank++) begin
      settle_hit[bank] = settle_valid_q[bank] &&
          in_either(settle_line_q[bank], ctl_trk_drain_range_i);
    end
  end

  assign sweep_end = (group_q == GroupWidth'(Groups - 1));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      group_q <= '0;
      found_q <= '0;
      busy_q  <= 1'b1;
      settle_valid_q <= '0;
      settle_line_q <= '0;
    end else begin
      group_q <= sweep_end ? '0 : group_q + 1'b1;
      settle_valid_q <= settle_valid_i;
      settle_line_q <= settle_line_i;
      if (sweep_end) begin
        busy_q  <= found_q || (|lane_hit) || (|settle_hit);
        found_q <= 1'b0;
      end else begin
        found_q <= found_q || (|lane_hit) || (|settle_hit);
      end
    end
  end

  // The first full sweep under new ranges ends within two sweeps of the drain start
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sweeps_q <= '0;
    end else if (!ctl_trk_drain_active_i) begin
      sweeps_q <= '0;
    end else if (sweep_end && (sweeps_q != 2'd2)) begin
      sweeps_q <= sweeps_q + 1'b1;
    end
  end

  assign trk_ctl_range_busy_o = ctl_trk_drain_active_i &&
      ((sweeps_q != 2'd2) || busy_q || found_q || (|settle_hit));

  // Evictions still waiting for the host
  logic [ENTRIES-1:0] evict_live;
  logic [ENTRIES-1:0] evict_snap_q;

  for (genvar entry = 0; entry < ENTRIES; entry++) begin : g_evict_live
    assign evict_live[entry] = entry_valid_i[entry] && (entry_kind_i[entry] == TRK_EVICT);
  end

  // Keep the evictions live at the snapshot until each one's own answer or data done. An entry
  // that readers joined replays after that and can stay valid, so its freeing is not awaited.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      evict_snap_q <= '0;
      trk_ctl_evict_busy_o <= 1'b0;
    end else begin
      evict_snap_q <= (snapshot_i ? evict_live : evict_snap_q) & ~evict_end_i;
      trk_ctl_evict_busy_o <= |evict_snap_q;
    end
  end

endmodule
