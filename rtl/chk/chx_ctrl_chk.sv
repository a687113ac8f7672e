// Control checker

module chx_ctrl_chk
  import chx_pkg::*;
(
    input logic                                     clk_i,
    input logic                                     rst_ni,
    input logic                                     psel,
    input logic                                     penable,
    input logic                                     pwrite,
    input logic                                     pready,
    input logic                                     pslverr,
    input logic                                     ctl_drain_active_o,
    input line_range_t [                       1:0] ctl_drain_range_o,
    input logic        [                 BANKS-1:0] ctl_bank_walk_valid_o,
    input walk_op_t    [                 BANKS-1:0] ctl_bank_walk_o,
    input logic        [                 BANKS-1:0] bank_ctl_walk_ready_i,
    input logic                                     mode_busy,
    input logic                                     flush_busy,
    input logic                                     switch_mode,
    input logic                                     mode_done,
    input logic                                     flush_done,
    input logic        [$clog2(VLOG_ENTRIES+1)-1:0] vlog_count,
    input logic                                     vlog_pop,
    input logic                                     vlog_overflow_clear,
    input logic        [                      31:0] vlog_overflow,
    input violation_t  [                       3:0] vio_q,
    input logic                                     irq_o
);

  default clocking @(posedge clk_i);
  endclocking

  default disable iff (!rst_ni);

  // APB answers after exactly one wait state
  a_apb_wait_state :
  assert property (psel && penable && !pready |=> pready);
  c_apb_wait_state :
  cover property (psel && penable && pready);

  a_apb_ready_in_access :
  assert property (pready |-> $past(psel && penable));
  c_apb_error :
  cover property (pready && pslverr);

  a_apb_error_with_ready :
  assert property (pslverr |-> pready);
  c_apb_write :
  cover property (pready && pwrite && !pslverr);

  // Walk ops only inside a drain, held until taken
  for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank
    a_walk_in_drain :
    assert property (ctl_bank_walk_valid_o[bank] |-> ctl_drain_active_o);
    c_walk_in_drain :
    cover property (ctl_bank_walk_valid_o[bank] && bank_ctl_walk_ready_i[bank]);

    a_walk_held :
    assert property (ctl_bank_walk_valid_o[bank] && !bank_ctl_walk_ready_i[bank] |=>
                     ctl_bank_walk_valid_o[bank] && $stable(
        ctl_bank_walk_o[bank]
    ));
    c_walk_held :
    cover property (ctl_bank_walk_valid_o[bank] && !bank_ctl_walk_ready_i[bank]);
  end

  // One kind of drain at a time, ranges fixed while it runs
  a_one_drain :
  assert property (!(mode_busy && flush_busy));
  c_mode_drain :
  cover property (mode_busy);

  a_busy_is_active :
  assert property (ctl_drain_active_o == (mode_busy || flush_busy));
  c_flush_drain :
  cover property (flush_busy);

  a_ranges_stable :
  assert property (ctl_drain_active_o && $past(ctl_drain_active_o) |-> $stable(ctl_drain_range_o));
  c_ranges_stable :
  cover property (ctl_drain_active_o ##1 !ctl_drain_active_o);

  // The configuration switches only inside a mode change, before it ends
  a_switch_in_mode_drain :
  assert property (switch_mode |-> mode_busy ##1 mode_done);
  c_switch :
  cover property (switch_mode);

  a_done_ends_drain :
  assert property ((mode_done || flush_done) |=> !ctl_drain_active_o);
  c_flush_done :
  cover property (flush_done);

  // Log count in range
  a_vlog_bound :
  assert property (vlog_count <= ($clog2(VLOG_ENTRIES + 1))'(VLOG_ENTRIES));
  c_vlog_full :
  cover property (vlog_count == ($clog2(VLOG_ENTRIES + 1))'(VLOG_ENTRIES));

  // Every report reaching the log is held or counted as lost, with those lost before it
  logic [31:0] reported;
  logic [31:0] log_gain;

  always_comb begin
    reported = '0;
    for (int unsigned source = 0; source < 4; source++) begin
      reported += 32'(vio_q[source].valid) + 32'(vio_q[source].lost);
    end
  end

  assign log_gain = 32'(vlog_count) + 32'($past(vlog_pop && (vlog_count != '0))) -
      32'($past(vlog_count));

  a_vlog_accounted :
  assert property (!$past(vlog_overflow_clear) && ($past(vlog_overflow) < 32'hffff_ff00) |->
      (log_gain + vlog_overflow - $past(vlog_overflow) == $past(reported)));
  c_vlog_queue_lost :
  cover property (|{vio_q[0].lost, vio_q[1].lost, vio_q[2].lost, vio_q[3].lost});

  a_outputs_known :
  assert property (!$isunknown(
      {irq_o, ctl_drain_active_o, ctl_bank_walk_valid_o, pready, pslverr}
  ));
  c_irq :
  cover property (irq_o);

endmodule

bind chx_ctrl chx_ctrl_chk u_chx_ctrl_chk (
    .clk_i                (clk_i),
    .rst_ni               (rst_ni),
    .psel                 (apb_req_i.psel),
    .penable              (apb_req_i.penable),
    .pwrite               (apb_req_i.pwrite),
    .pready               (apb_rsp_o.pready),
    .pslverr              (apb_rsp_o.pslverr),
    .ctl_drain_active_o   (ctl_drain_active_o),
    .ctl_drain_range_o    (ctl_drain_range_o),
    .ctl_bank_walk_valid_o(ctl_bank_walk_valid_o),
    .ctl_bank_walk_o      (ctl_bank_walk_o),
    .bank_ctl_walk_ready_i(bank_ctl_walk_ready_i),
    .mode_busy            (mode_busy),
    .flush_busy           (flush_busy),
    .switch_mode          (switch_mode),
    .mode_done            (mode_done),
    .flush_done           (flush_done),
    .vlog_count           (vlog_count),
    .vlog_pop             (vlog_pop),
    .vlog_overflow_clear  (vlog_overflow_clear),
    .vlog_overflow        (vlog_overflow),
    .vio_q                (vio_q),
    .irq_o                (irq_o)
);
