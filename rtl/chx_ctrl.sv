// Control

module chx_ctrl
  import chx_pkg::*;
(
    input  logic                     clk_i,
    input  logic                     rst_ni,
    input  apb_req_t                 apb_req_i,
    output apb_rsp_t                 apb_rsp_o,
    output logic                     irq_o,
    output cfg_t                     cfg_o,
    input  logic                     link_ready_i,
    output logic                     ctl_drain_active_o,
    output line_range_t  [      1:0] ctl_drain_range_o,
    input  logic                     axi_ctl_idle_i,
    input  logic                     trk_ctl_range_busy_i,
    input  logic                     trk_ctl_evict_busy_i,
    input  logic                     evb_ctl_busy_i,
    output logic                     ctl_evict_snapshot_o,
    output logic         [BANKS-1:0] ctl_bank_walk_valid_o,
    output walk_op_t     [BANKS-1:0] ctl_bank_walk_o,
    input  logic         [BANKS-1:0] bank_ctl_walk_ready_i,
    input  logic         [BANKS-1:0] bank_ctl_walk_done_valid_i,
    input  logic         [BANKS-1:0] bank_ctl_walk_retry_i,
    input  violation_t               hif_ctl_vio_i,
    input  violation_t               trk_ctl_vio_i,
    input  violation_t               snp_ctl_vio_i,
    input  violation_t               evb_ctl_vio_i,
    input  stat_events_t [BANKS-1:0] bank_ctl_stat_i,
    input  stat_events_t             trk_ctl_stat_i,
    input  stat_events_t             snp_ctl_stat_i,
    input  logic                     snp_ctl_latency_valid_i,
    input  logic         [      7:0] snp_ctl_latency_i,
    input  stat_events_t             evb_ctl_stat_i
);

  localparam int unsigned VioSources = 4;
  // A source gives a report and up to three lost ones a cycle
  localparam int unsigned VioCountW = $clog2(VioSources * 4 + 1);
  localparam int unsigned VlogCountW = $clog2(VLOG_ENTRIES + 1);

  violation_t [VioSources-1:0] vio;
  violation_t [VioSources-1:0] vio_q;
  logic [VioCountW-1:0] vio_count;
  logic mode_start;
  logic flush_start;
  line_range_t [1:0] start_range;
  logic mode_busy;
  logic flush_busy;
  logic switch_mode;
  logic mode_done;
  logic flush_done;
  logic vlog_pop;
  logic vlog_overflow_clear;
  logic [VlogCountW-1:0] vlog_count;
  logic [31:0] vlog_overflow;
  violation_t vlog_head;
  logic [STATS-1:0][31:0] stat;

  // Violations in log order
  assign vio = {evb_ctl_vio_i, snp_ctl_vio_i, trk_ctl_vio_i, hif_ctl_vio_i};

  // Count the reports and those the queues before the log dropped
  always_comb begin
    vio_count = '0;
    for (int unsigned source = 0; source < VioSources; source++) begin
      vio_count = vio_count + VioCountW'(vio[source].valid) + VioCountW'(vio[source].lost);
    end
  end

  // Register the reports before the log. They arrive late from the other units, and the log's
  // room and overflow count cannot take them in the same cycle.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      vio_q <= '0;
    end else begin
      vio_q <= vio;
    end
  end

  // Registers
  chx_ctrl_regs u_regs (
      .clk_i                (clk_i),
      .rst_ni               (rst_ni),
      .apb_req_i            (apb_req_i),
      .apb_rsp_o            (apb_rsp_o),
      .irq_o                (irq_o),
      .cfg_o                (cfg_o),
      .link_ready_i         (link_ready_i),
      .mode_start_o         (mode_start),
      .flush_start_o        (flush_start),
      .start_range_o        (start_range),
      .mode_busy_i          (mode_busy),
      .flush_busy_i         (flush_busy),
      .switch_i             (switch_mode),
      .mode_done_i          (mode_done),
      .flush_done_i         (flush_done),
      .violation_i          (vio_count != '0),
      .vlog_pop_o           (vlog_pop),
      .vlog_overflow_clear_o(vlog_overflow_clear),
      .vlog_count_i         (vlog_count),
      .vlog_overflow_i      (vlog_overflow),
      .vlog_head_i          (vlog_head),
      .stat_i               (stat)
  );

  // Drain and flush
  chx_ctrl_drain u_drain (
      .clk_i                     (clk_i),
      .rst_ni                    (rst_ni),
      .mode_start_i              (mode_start),
      .flush_start_i             (flush_start),
      .start_range_i             (start_range),
      .mode_busy_o               (mode_busy),
      .flush_busy_o              (flush_busy),
      .switch_o                  (switch_mode),
      .mode_done_o               (mode_done),
      .flush_done_o              (flush_done),
      .ctl_drain_active_o        (ctl_drain_active_o),
      .ctl_drain_range_o         (ctl_drain_range_o),
      .axi_ctl_idle_i            (axi_ctl_idle_i),
      .trk_ctl_range_busy_i      (trk_ctl_range_busy_i),
      .trk_ctl_evict_busy_i      (trk_ctl_evict_busy_i),
      .evb_ctl_busy_i            (evb_ctl_busy_i),
      .ctl_evict_snapshot_o      (ctl_evict_snapshot_o),
      .ctl_bank_walk_valid_o     (ctl_bank_walk_valid_o),
      .ctl_bank_walk_o           (ctl_bank_walk_o),
      .bank_ctl_walk_ready_i     (bank_ctl_walk_ready_i),
      .bank_ctl_walk_done_valid_i(bank_ctl_walk_done_valid_i),
      .bank_ctl_walk_retry_i     (bank_ctl_walk_retry_i)
  );

  // Violation log
  chx_ctrl_vlog #(
      .INPUTS(VioSources)
  ) u_vlog (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .vio_i           (vio_q),
      .pop_i           (vlog_pop),
      .overflow_clear_i(vlog_overflow_clear),
      .count_o         (vlog_count),
      .overflow_o      (vlog_overflow),
      .head_o          (vlog_head)
  );

  // Statistics
  chx_ctrl_stats u_stats (
      .clk_i                  (clk_i),
      .rst_ni                 (rst_ni),
      .bank_ctl_stat_i        (bank_ctl_stat_i),
      .trk_ctl_stat_i         (trk_ctl_stat_i),
      .snp_ctl_stat_i         (snp_ctl_stat_i),
      .evb_ctl_stat_i         (evb_ctl_stat_i),
      .snp_ctl_latency_valid_i(snp_ctl_latency_valid_i),
      .snp_ctl_latency_i      (snp_ctl_latency_i),
      .violations_i           (vio_count),
      .counter_o              (stat)
  );

endmodule
