// Drain sequencer checker

module chx_ctrl_drain_chk
  import chx_pkg::*;
(
    input logic             clk_i,
    input logic             rst_ni,
    input logic [      2:0] state_q,
    input logic [      2:0] state_d,
    input logic             trk_ctl_evict_busy_i,
    input logic             evb_ctl_busy_i,
    input logic             ctl_evict_snapshot_o,
    input logic [BANKS-1:0] walk_active,
    input logic [BANKS-1:0] bank_ctl_walk_done_valid_i
);

  localparam logic [2:0] SettleEvict = 3'd4;
  localparam logic [2:0] WaitEvict = 3'd5;

  default clocking @(posedge clk_i);
  endclocking

  default disable iff (!rst_ni);

  // The wait ends only when no member of either snapshot is open
  a_wait_ends_idle :
  assert property (state_q == WaitEvict && state_d != WaitEvict |->
      !trk_ctl_evict_busy_i && !evb_ctl_busy_i);
  c_wait_held :
  cover property (state_q == WaitEvict && (trk_ctl_evict_busy_i || evb_ctl_busy_i));

  // Snapshots come at least three cycles after the last walk answer
  a_snapshot_after_walk :
  assert property (ctl_evict_snapshot_o |-> walk_active == '0 &&
      bank_ctl_walk_done_valid_i == '0 && $past(
      bank_ctl_walk_done_valid_i
  ) == '0 && $past(
      bank_ctl_walk_done_valid_i, 2
  ) == '0);
  c_snapshot :
  cover property (ctl_evict_snapshot_o);

  // The last snapshot is two cycles before the wait's first sample, so the registered busy
  // inputs have followed it
  a_busy_fresh_at_wait :
  assert property (state_q == WaitEvict && $past(
      state_q
  ) != WaitEvict |-> !$past(
      ctl_evict_snapshot_o
  ) && $past(
      ctl_evict_snapshot_o, 2
  ));
  c_wait_entered :
  cover property (state_q == WaitEvict && $past(state_q) == SettleEvict);

endmodule

bind chx_ctrl_drain chx_ctrl_drain_chk u_chx_ctrl_drain_chk (
    .clk_i                     (clk_i),
    .rst_ni                    (rst_ni),
    .state_q                   (state_q),
    .state_d                   (state_d),
    .trk_ctl_evict_busy_i      (trk_ctl_evict_busy_i),
    .evb_ctl_busy_i            (evb_ctl_busy_i),
    .ctl_evict_snapshot_o      (ctl_evict_snapshot_o),
    .walk_active               (walk_active),
    .bank_ctl_walk_done_valid_i(bank_ctl_walk_done_valid_i)
);
