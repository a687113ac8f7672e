// Chamonix-DCOH device coherency agent

module chx_dcoh
  import chx_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // AXI4 slave
    input  logic    axi_aw_valid_i,
    output logic    axi_aw_ready_o,
    input  axi_ax_t axi_aw_i,
    input  logic    axi_w_valid_i,
    output logic    axi_w_ready_o,
    input  axi_w_t  axi_w_i,
    output logic    axi_b_valid_o,
    input  logic    axi_b_ready_i,
    output axi_b_t  axi_b_o,
    input  logic    axi_ar_valid_i,
    output logic    axi_ar_ready_o,
    input  axi_ax_t axi_ar_i,
    output logic    axi_r_valid_o,
    input  logic    axi_r_ready_i,
    output axi_r_t  axi_r_o,

    // Host to device
    input  logic      h2d_req_valid_i,
    input  h2d_req_t  h2d_req_i,
    output credit_t   h2d_req_credit_o,
    input  logic      h2d_rsp_valid_i,
    input  h2d_rsp_t  h2d_rsp_i,
    output credit_t   h2d_rsp_credit_o,
    input  logic      h2d_data_valid_i,
    input  h2d_data_t h2d_data_i,
    output credit_t   h2d_data_credit_o,

    // Device to host
    output logic      d2h_req_valid_o,
    output d2h_req_t  d2h_req_o,
    input  credit_t   d2h_req_credit_i,
    output logic      d2h_rsp_valid_o,
    output d2h_rsp_t  d2h_rsp_o,
    input  credit_t   d2h_rsp_credit_i,
    output logic      d2h_data_valid_o,
    output d2h_data_t d2h_data_o,
    input  credit_t   d2h_data_credit_i,
    output logic      link_ready_o,

    // APB4 slave
    input  apb_req_t apb_req_i,
    output apb_rsp_t apb_rsp_o,
    output logic     irq_o
);

  logic                           rst_n;

  // Configuration and drain control
  cfg_t                           cfg;
  logic                           ctl_drain_active;
  line_range_t   [           1:0] ctl_drain_range;
  logic                           axi_ctl_idle;
  logic                           trk_ctl_range_busy;
  logic                           trk_ctl_evict_busy;
  logic                           evb_ctl_busy;
  logic                           ctl_evict_snapshot;
  logic                           snp_ctl_latency_valid;
  logic          [           7:0] snp_ctl_latency;

  // Accelerator port to banks
  logic          [     BANKS-1:0] axi_bank_rd_valid;
  line_op_t      [     BANKS-1:0] axi_bank_rd_op;
  logic          [     BANKS-1:0] bank_axi_rd_ready;
  logic          [     BANKS-1:0] axi_bank_wr_valid;
  line_op_t      [     BANKS-1:0] axi_bank_wr_op;
  logic          [     BANKS-1:0] bank_axi_wr_ready;
  logic          [     BANKS-1:0] bank_axi_wdb_req;
  slot_t         [     BANKS-1:0] bank_axi_wdb_slot;
  logic          [     BANKS-1:0] bank_axi_share_first;
  logic          [     BANKS-1:0] bank_axi_share_last;
  logic          [     BANKS-1:0] axi_bank_wdb_gnt;
  wdb_word_t                      axi_bank_wdb_data;
  logic          [     BANKS-1:0] bank_axi_rdb_valid;
  rdb_write_t    [     BANKS-1:0] bank_axi_rdb;
  logic          [     BANKS-1:0] bank_axi_wr_done_valid;
  wr_done_t      [     BANKS-1:0] bank_axi_wr_done;

  // Tracker and banks
  logic          [     BANKS-1:0] trk_bank_token_valid;
  trk_idx_t      [     BANKS-1:0] trk_bank_token_idx;
  logic          [     BANKS-1:0] bank_trk_token_take;
  logic          [     BANKS-1:0] trk_bank_evict_token_valid;
  trk_idx_t      [     BANKS-1:0] trk_bank_evict_token_idx;
  logic          [     BANKS-1:0] bank_trk_evict_token_take;
  logic          [     BANKS-1:0] bank_trk_lookup_valid;
  line_addr_t    [     BANKS-1:0] bank_trk_lookup_line;
  trk_match_t    [     BANKS-1:0] trk_bank_match;
  rsv_trk_t      [     BANKS-1:0] bank_trk_result;
  logic          [     BANKS-1:0] trk_bank_op_valid;
  trk_op_t       [     BANKS-1:0] trk_bank_op;
  logic          [     BANKS-1:0] bank_trk_op_ready;

  // Snoop engine and banks
  logic          [     BANKS-1:0] snp_bank_valid;
  snp_op_t       [     BANKS-1:0] snp_bank_op;
  logic          [     BANKS-1:0] bank_snp_ready;
  logic          [     BANKS-1:0] bank_snp_result_valid;
  snp_result_t   [     BANKS-1:0] bank_snp_result;
  logic          [     BANKS-1:0] bank_hif_snp_data_valid;
  snp_data_t     [     BANKS-1:0] bank_hif_snp_data;
  logic          [     BANKS-1:0] hif_bank_snp_data_ready;

  // Eviction engine and banks
  logic          [     BANKS-1:0] evb_bank_token_valid;
  vb_idx_t       [     BANKS-1:0] evb_bank_token_idx;
  logic          [     BANKS-1:0] bank_evb_alloc_valid;
  vb_alloc_t     [     BANKS-1:0] bank_evb_alloc;
  logic          [     BANKS-1:0] bank_evb_data_valid;
  vb_data_t      [     BANKS-1:0] bank_evb_data;
  logic          [     BANKS-1:0] bank_evb_snoop_valid;
  vb_snoop_t     [     BANKS-1:0] bank_evb_snoop;
  logic          [VB_ENTRIES-1:0] evb_bank_dirty;
  logic          [VB_ENTRIES-1:0] evb_bank_stale;

  // Data arrays
  dat_cmd_t      [     BANKS-1:0] bank_dat_cmd;
  line_data_t    [     BANKS-1:0] dat_bank_rd_data;

  // Drain walk
  logic          [     BANKS-1:0] ctl_bank_walk_valid;
  walk_op_t      [     BANKS-1:0] ctl_bank_walk;
  logic          [     BANKS-1:0] bank_ctl_walk_ready;
  logic          [     BANKS-1:0] bank_ctl_walk_done_valid;
  logic          [     BANKS-1:0] bank_ctl_walk_retry;

  // Host channel interface and the engines
  logic                           hif_snp_req_valid;
  h2d_req_t                       hif_snp_req;
  snp_age_t                       hif_snp_req_age;
  logic                           snp_hif_req_ready;
  logic                           snp_hif_req_credit;
  logic                           hif_trk_rsp_valid;
  h2d_rsp_t                       hif_trk_rsp;
  logic                           hif_trk_data_valid;
  trk_idx_t                       hif_trk_data_cqid;
  fill_idx_t                      hif_trk_data_slot;
  logic                           trk_hif_fill_read_valid;
  fill_idx_t                      trk_hif_fill_read_slot;
  line_data_t                     hif_trk_fill_data;
  logic                           trk_hif_fill_free_valid;
  fill_idx_t                      trk_hif_fill_free_slot;
  logic                           trk_hif_req_valid;
  d2h_req_t                       trk_hif_req;
  logic                           hif_trk_req_ready;
  logic                           snp_hif_rsp_valid;
  d2h_rsp_t                       snp_hif_rsp;
  logic                           hif_snp_rsp_ready;
  logic                           evb_hif_data_valid;
  evb_d2h_data_t                  evb_hif_data;
  logic                           hif_evb_data_ready;
  logic                           axi_hif_data_valid;
  d2h_data_t                      axi_hif_data;
  logic                           hif_axi_data_ready;
  logic                           hif_snp_data_sent_valid;
  snp_idx_t                       hif_snp_data_sent_idx;

  // Tracker side paths
  logic                           trk_evb_pull_valid;
  vb_pull_t                       trk_evb_pull;
  logic                           evb_trk_done_valid;
  trk_idx_t                       evb_trk_done_idx;
  logic                           trk_axi_pull_valid;
  wr_pull_t                       trk_axi_pull;
  logic                           axi_trk_pull_ready;
  logic                           axi_trk_pull_done_valid;
  trk_idx_t                       axi_trk_pull_done_idx;
  snoop_grant_t                   trk_snp_grant;
  logic          [     BANKS-1:0] trk_snp_link_valid;
  snp_link_t     [     BANKS-1:0] trk_snp_link;
  snp_idx_t      [     BANKS-1:0] trk_snp_next_idx;
  snp_head_t     [     BANKS-1:0] snp_trk_next;
  logic          [     BANKS-1:0] trk_snp_done_valid;
  snp_idx_t      [     BANKS-1:0] trk_snp_done_idx;
  logic          [     BANKS-1:0] trk_snp_fill_valid;
  trk_idx_t      [     BANKS-1:0] trk_snp_fill_idx;

  // Violations and statistics
  violation_t                     hif_ctl_vio;
  violation_t                     trk_ctl_vio;
  violation_t                     snp_ctl_vio;
  violation_t                     evb_ctl_vio;
  stat_events_t  [     BANKS-1:0] bank_ctl_stat;
  stat_events_t                   trk_ctl_stat;
  stat_events_t                   snp_ctl_stat;
  stat_events_t                   evb_ctl_stat;

  // Reset synchronizer
  chx_reset_sync u_reset_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .rst_no(rst_n)
  );

  // Accelerator port
  chx_axi_port u_axi_port (
      .clk_i                    (clk_i),
      .rst_ni                   (rst_n),
      .cfg_i                    (cfg),
      .axi_aw_valid_i           (axi_aw_valid_i),
      .axi_aw_ready_o           (axi_aw_ready_o),
      .axi_aw_i                 (axi_aw_i),
      .axi_w_valid_i            (axi_w_valid_i),
      .axi_w_ready_o            (axi_w_ready_o),
      .axi_w_i                  (axi_w_i),
      .axi_b_valid_o            (axi_b_valid_o),
      .axi_b_ready_i            (axi_b_ready_i),
      .axi_b_o                  (axi_b_o),
      .axi_ar_valid_i           (axi_ar_valid_i),
      .axi_ar_ready_o           (axi_ar_ready_o),
      .axi_ar_i                 (axi_ar_i),
      .axi_r_valid_o            (axi_r_valid_o),
      .axi_r_ready_i            (axi_r_ready_i),
      .axi_r_o                  (axi_r_o),
      .ctl_axi_drain_active_i   (ctl_drain_active),
      .ctl_axi_drain_range_i    (ctl_drain_range),
      .axi_ctl_idle_o           (axi_ctl_idle),
      .axi_bank_rd_valid_o      (axi_bank_rd_valid),
      .axi_bank_rd_op_o         (axi_bank_rd_op),
      .bank_axi_rd_ready_i      (bank_axi_rd_ready),
      .axi_bank_wr_valid_o      (axi_bank_wr_valid),
      .axi_bank_wr_op_o         (axi_bank_wr_op),
      .bank_axi_wr_ready_i      (bank_axi_wr_ready),
      .bank_axi_wdb_req_i       (bank_axi_wdb_req),
      .bank_axi_wdb_slot_i      (bank_axi_wdb_slot),
      .bank_axi_share_first_i   (bank_axi_share_first),
      .bank_axi_share_last_i    (bank_axi_share_last),
      .axi_bank_wdb_gnt_o       (axi_bank_wdb_gnt),
      .axi_bank_wdb_data_o      (axi_bank_wdb_data),
      .bank_axi_rdb_valid_i     (bank_axi_rdb_valid),
      .bank_axi_rdb_i           (bank_axi_rdb),
      .bank_axi_wr_done_valid_i (bank_axi_wr_done_valid),
      .bank_axi_wr_done_i       (bank_axi_wr_done),
      .trk_axi_pull_valid_i     (trk_axi_pull_valid),
      .trk_axi_pull_i           (trk_axi_pull),
      .axi_trk_pull_ready_o     (axi_trk_pull_ready),
      .axi_trk_pull_done_valid_o(axi_trk_pull_done_valid),
      .axi_trk_pull_done_idx_o  (axi_trk_pull_done_idx),
      .axi_hif_data_valid_o     (axi_hif_data_valid),
      .axi_hif_data_o           (axi_hif_data),
      .hif_axi_data_ready_i     (hif_axi_data_ready)
  );

  // Tag and state pipelines with their data arrays, one a bank
  for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank
    chx_tag_pipe #(
        .BANK(bank)
    ) u_tag_pipe (
        .clk_i                       (clk_i),
        .rst_ni                      (rst_n),
        .cfg_i                       (cfg),
        .axi_bank_rd_valid_i         (axi_bank_rd_valid[bank]),
        .axi_bank_rd_op_i            (axi_bank_rd_op[bank]),
        .bank_axi_rd_ready_o         (bank_axi_rd_ready[bank]),
        .axi_bank_wr_valid_i         (axi_bank_wr_valid[bank]),
        .axi_bank_wr_op_i            (axi_bank_wr_op[bank]),
        .bank_axi_wr_ready_o         (bank_axi_wr_ready[bank]),
        .bank_axi_wdb_req_o          (bank_axi_wdb_req[bank]),
        .bank_axi_wdb_slot_o         (bank_axi_wdb_slot[bank]),
        .bank_axi_share_first_o      (bank_axi_share_first[bank]),
        .bank_axi_share_last_o       (bank_axi_share_last[bank]),
        .axi_bank_wdb_gnt_i          (axi_bank_wdb_gnt[bank]),
        .axi_bank_wdb_data_i         (axi_bank_wdb_data),
        .bank_axi_rdb_valid_o        (bank_axi_rdb_valid[bank]),
        .bank_axi_rdb_o              (bank_axi_rdb[bank]),
        .bank_axi_wr_done_valid_o    (bank_axi_wr_done_valid[bank]),
        .bank_axi_wr_done_o          (bank_axi_wr_done[bank]),
        .snp_bank_valid_i            (snp_bank_valid[bank]),
        .snp_bank_op_i               (snp_bank_op[bank]),
        .bank_snp_ready_o            (bank_snp_ready[bank]),
        .bank_snp_result_valid_o     (bank_snp_result_valid[bank]),
        .bank_snp_result_o           (bank_snp_result[bank]),
        .bank_hif_snp_data_valid_o   (bank_hif_snp_data_valid[bank]),
        .bank_hif_snp_data_o         (bank_hif_snp_data[bank]),
        .hif_bank_snp_data_ready_i   (hif_bank_snp_data_ready[bank]),
        .trk_bank_token_valid_i      (trk_bank_token_valid[bank]),
        .trk_bank_token_idx_i        (trk_bank_token_idx[bank]),
        .bank_trk_token_take_o       (bank_trk_token_take[bank]),
        .trk_bank_evict_token_valid_i(trk_bank_evict_token_valid[bank]),
        .trk_bank_evict_token_idx_i  (trk_bank_evict_token_idx[bank]),
        .bank_trk_evict_token_take_o (bank_trk_evict_token_take[bank]),
        .bank_trk_lookup_valid_o     (bank_trk_lookup_valid[bank]),
        .bank_trk_lookup_line_o      (bank_trk_lookup_line[bank]),
        .trk_bank_match_i            (trk_bank_match[bank]),
        .bank_trk_result_o           (bank_trk_result[bank]),
        .trk_bank_op_valid_i         (trk_bank_op_valid[bank]),
        .trk_bank_op_i               (trk_bank_op[bank]),
        .bank_trk_op_ready_o         (bank_trk_op_ready[bank]),
        .evb_bank_token_valid_i      (evb_bank_token_valid[bank]),
        .evb_bank_token_idx_i        (evb_bank_token_idx[bank]),
        .bank_evb_alloc_valid_o      (bank_evb_alloc_valid[bank]),
        .bank_evb_alloc_o            (bank_evb_alloc[bank]),
        .bank_evb_data_valid_o       (bank_evb_data_valid[bank]),
        .bank_evb_data_o             (bank_evb_data[bank]),
        .bank_evb_snoop_valid_o      (bank_evb_snoop_valid[bank]),
        .bank_evb_snoop_o            (bank_evb_snoop[bank]),
        .evb_bank_dirty_i            (evb_bank_dirty),
        .evb_bank_stale_i            (evb_bank_stale),
        .bank_dat_cmd_o              (bank_dat_cmd[bank]),
        .dat_bank_rd_data_i          (dat_bank_rd_data[bank]),
        .ctl_bank_walk_valid_i       (ctl_bank_walk_valid[bank]),
        .ctl_bank_walk_i             (ctl_bank_walk[bank]),
        .ctl_bank_walk_range_i       (ctl_drain_range),
        .bank_ctl_walk_ready_o       (bank_ctl_walk_ready[bank]),
        .bank_ctl_walk_done_valid_o  (bank_ctl_walk_done_valid[bank]),
        .bank_ctl_walk_retry_o       (bank_ctl_walk_retry[bank]),
        .bank_ctl_stat_o             (bank_ctl_stat[bank])
    );

    chx_data_array u_data_array (
        .clk_i             (clk_i),
        .rst_ni            (rst_n),
        .bank_dat_cmd_i    (bank_dat_cmd[bank]),
        .dat_bank_rd_data_o(dat_bank_rd_data[bank])
    );
  end

  // Transaction tracker
  chx_tracker u_tracker (
      .clk_i                       (clk_i),
      .rst_ni                      (rst_n),
      .trk_bank_token_valid_o      (trk_bank_token_valid),
      .trk_bank_token_idx_o        (trk_bank_token_idx),
      .bank_trk_token_take_i       (bank_trk_token_take),
      .trk_bank_evict_token_valid_o(trk_bank_evict_token_valid),
      .trk_bank_evict_token_idx_o  (trk_bank_evict_token_idx),
      .bank_trk_evict_token_take_i (bank_trk_evict_token_take),
      .bank_trk_lookup_valid_i     (bank_trk_lookup_valid),
      .bank_trk_lookup_line_i      (bank_trk_lookup_line),
      .trk_bank_match_o            (trk_bank_match),
      .bank_trk_result_i           (bank_trk_result),
      .trk_bank_op_valid_o         (trk_bank_op_valid),
      .trk_bank_op_o               (trk_bank_op),
      .bank_trk_op_ready_i         (bank_trk_op_ready),
      .hif_trk_rsp_valid_i         (hif_trk_rsp_valid),
      .hif_trk_rsp_i               (hif_trk_rsp),
      .hif_trk_data_valid_i        (hif_trk_data_valid),
      .hif_trk_data_cqid_i         (hif_trk_data_cqid),
      .hif_trk_data_slot_i         (hif_trk_data_slot),
      .trk_hif_fill_read_valid_o   (trk_hif_fill_read_valid),
      .trk_hif_fill_read_slot_o    (trk_hif_fill_read_slot),
      .hif_trk_fill_data_i         (hif_trk_fill_data),
      .trk_hif_fill_free_valid_o   (trk_hif_fill_free_valid),
      .trk_hif_fill_free_slot_o    (trk_hif_fill_free_slot),
      .trk_hif_req_valid_o         (trk_hif_req_valid),
      .trk_hif_req_o               (trk_hif_req),
      .hif_trk_req_ready_i         (hif_trk_req_ready),
      .trk_evb_pull_valid_o        (trk_evb_pull_valid),
      .trk_evb_pull_o              (trk_evb_pull),
      .evb_trk_done_valid_i        (evb_trk_done_valid),
      .evb_trk_done_idx_i          (evb_trk_done_idx),
      .trk_axi_pull_valid_o        (trk_axi_pull_valid),
      .trk_axi_pull_o              (trk_axi_pull),
      .axi_trk_pull_ready_i        (axi_trk_pull_ready),
      .axi_trk_pull_done_valid_i   (axi_trk_pull_done_valid),
      .axi_trk_pull_done_idx_i     (axi_trk_pull_done_idx),
      .trk_snp_grant_o             (trk_snp_grant),
      .trk_snp_link_valid_o        (trk_snp_link_valid),
      .trk_snp_link_o              (trk_snp_link),
      .trk_snp_next_idx_o          (trk_snp_next_idx),
      .snp_trk_next_i              (snp_trk_next),
      .trk_snp_done_valid_o        (trk_snp_done_valid),
      .trk_snp_done_idx_o          (trk_snp_done_idx),
      .trk_snp_fill_valid_o        (trk_snp_fill_valid),
      .trk_snp_fill_idx_o          (trk_snp_fill_idx),
      .ctl_trk_drain_active_i      (ctl_drain_active),
      .ctl_trk_drain_range_i       (ctl_drain_range),
      .ctl_trk_snapshot_i          (ctl_evict_snapshot),
      .trk_ctl_range_busy_o        (trk_ctl_range_busy),
      .trk_ctl_evict_busy_o        (trk_ctl_evict_busy),
      .trk_ctl_vio_o               (trk_ctl_vio),
      .trk_ctl_stat_o              (trk_ctl_stat)
  );

  // Snoop engine
  chx_snoop_engine u_snoop_engine (
      .clk_i                    (clk_i),
      .rst_ni                   (rst_n),
      .hif_snp_req_valid_i      (hif_snp_req_valid),
      .hif_snp_req_i            (hif_snp_req),
      .hif_snp_req_age_i        (hif_snp_req_age),
      .snp_hif_req_ready_o      (snp_hif_req_ready),
      .snp_hif_req_credit_o     (snp_hif_req_credit),
      .snp_bank_valid_o         (snp_bank_valid),
      .snp_bank_op_o            (snp_bank_op),
      .bank_snp_ready_i         (bank_snp_ready),
      .bank_snp_result_valid_i  (bank_snp_result_valid),
      .bank_snp_result_i        (bank_snp_result),
      .snp_hif_rsp_valid_o      (snp_hif_rsp_valid),
      .snp_hif_rsp_o            (snp_hif_rsp),
      .hif_snp_rsp_ready_i      (hif_snp_rsp_ready),
      .hif_snp_data_sent_valid_i(hif_snp_data_sent_valid),
      .hif_snp_data_sent_idx_i  (hif_snp_data_sent_idx),
      .trk_snp_grant_i          (trk_snp_grant),
      .trk_snp_link_valid_i     (trk_snp_link_valid),
      .trk_snp_link_i           (trk_snp_link),
      .trk_snp_next_idx_i       (trk_snp_next_idx),
      .snp_trk_next_o           (snp_trk_next),
      .trk_snp_done_valid_i     (trk_snp_done_valid),
      .trk_snp_done_idx_i       (trk_snp_done_idx),
      .trk_snp_fill_valid_i     (trk_snp_fill_valid),
      .trk_snp_fill_idx_i       (trk_snp_fill_idx),
      .snp_ctl_latency_valid_o  (snp_ctl_latency_valid),
      .snp_ctl_latency_o        (snp_ctl_latency),
      .snp_ctl_vio_o            (snp_ctl_vio),
      .snp_ctl_stat_o           (snp_ctl_stat)
  );

  // Eviction engine
  chx_evict_engine u_evict_engine (
      .clk_i                 (clk_i),
      .rst_ni                (rst_n),
      .cfg_i                 (cfg),
      .evb_bank_token_valid_o(evb_bank_token_valid),
      .evb_bank_token_idx_o  (evb_bank_token_idx),
      .bank_evb_alloc_valid_i(bank_evb_alloc_valid),
      .bank_evb_alloc_i      (bank_evb_alloc),
      .bank_evb_data_valid_i (bank_evb_data_valid),
      .bank_evb_data_i       (bank_evb_data),
      .bank_evb_snoop_valid_i(bank_evb_snoop_valid),
      .bank_evb_snoop_i      (bank_evb_snoop),
      .evb_bank_dirty_o      (evb_bank_dirty),
      .evb_bank_stale_o      (evb_bank_stale),
      .trk_evb_pull_valid_i  (trk_evb_pull_valid),
      .trk_evb_pull_i        (trk_evb_pull),
      .evb_trk_done_valid_o  (evb_trk_done_valid),
      .evb_trk_done_idx_o    (evb_trk_done_idx),
      .evb_hif_data_valid_o  (evb_hif_data_valid),
      .evb_hif_data_o        (evb_hif_data),
      .hif_evb_data_ready_i  (hif_evb_data_ready),
      .evb_ctl_busy_o        (evb_ctl_busy),
      .ctl_evb_snapshot_i    (ctl_evict_snapshot),
      .evb_ctl_vio_o         (evb_ctl_vio),
      .evb_ctl_stat_o        (evb_ctl_stat)
  );

  // Host channel interface
  chx_host_if u_host_if (
      .clk_i                    (clk_i),
      .rst_ni                   (rst_n),
      .h2d_req_valid_i          (h2d_req_valid_i),
      .h2d_req_i                (h2d_req_i),
      .h2d_req_credit_o         (h2d_req_credit_o),
      .h2d_rsp_valid_i          (h2d_rsp_valid_i),
      .h2d_rsp_i                (h2d_rsp_i),
      .h2d_rsp_credit_o         (h2d_rsp_credit_o),
      .h2d_data_valid_i         (h2d_data_valid_i),
      .h2d_data_i               (h2d_data_i),
      .h2d_data_credit_o        (h2d_data_credit_o),
      .d2h_req_valid_o          (d2h_req_valid_o),
      .d2h_req_o                (d2h_req_o),
      .d2h_req_credit_i         (d2h_req_credit_i),
      .d2h_rsp_valid_o          (d2h_rsp_valid_o),
      .d2h_rsp_o                (d2h_rsp_o),
      .d2h_rsp_credit_i         (d2h_rsp_credit_i),
      .d2h_data_valid_o         (d2h_data_valid_o),
      .d2h_data_o               (d2h_data_o),
      .d2h_data_credit_i        (d2h_data_credit_i),
      .link_ready_o             (link_ready_o),
      .hif_snp_req_valid_o      (hif_snp_req_valid),
      .hif_snp_req_o            (hif_snp_req),
      .hif_snp_req_age_o        (hif_snp_req_age),
      .snp_hif_req_ready_i      (snp_hif_req_ready),
      .snp_hif_req_credit_i     (snp_hif_req_credit),
      .hif_trk_rsp_valid_o      (hif_trk_rsp_valid),
      .hif_trk_rsp_o            (hif_trk_rsp),
      .hif_trk_data_valid_o     (hif_trk_data_valid),
      .hif_trk_data_cqid_o      (hif_trk_data_cqid),
      .hif_trk_data_slot_o      (hif_trk_data_slot),
      .trk_hif_fill_read_valid_i(trk_hif_fill_read_valid),
      .trk_hif_fill_read_slot_i (trk_hif_fill_read_slot),
      .hif_trk_fill_data_o      (hif_trk_fill_data),
      .trk_hif_fill_free_valid_i(trk_hif_fill_free_valid),
      .trk_hif_fill_free_slot_i (trk_hif_fill_free_slot),
      .trk_hif_req_valid_i      (trk_hif_req_valid),
      .trk_hif_req_i            (trk_hif_req),
      .hif_trk_req_ready_o      (hif_trk_req_ready),
      .snp_hif_rsp_valid_i      (snp_hif_rsp_valid),
      .snp_hif_rsp_i            (snp_hif_rsp),
      .hif_snp_rsp_ready_o      (hif_snp_rsp_ready),
      .bank_hif_snp_data_valid_i(bank_hif_snp_data_valid),
      .bank_hif_snp_data_i      (bank_hif_snp_data),
      .hif_bank_snp_data_ready_o(hif_bank_snp_data_ready),
      .evb_hif_data_valid_i     (evb_hif_data_valid),
      .evb_hif_data_i           (evb_hif_data),
      .hif_evb_data_ready_o     (hif_evb_data_ready),
      .axi_hif_data_valid_i     (axi_hif_data_valid),
      .axi_hif_data_i           (axi_hif_data),
      .hif_axi_data_ready_o     (hif_axi_data_ready),
      .hif_snp_data_sent_valid_o(hif_snp_data_sent_valid),
      .hif_snp_data_sent_idx_o  (hif_snp_data_sent_idx),
      .hif_ctl_vio_o            (hif_ctl_vio)
  );

  // Control
  chx_ctrl u_ctrl (
      .clk_i                     (clk_i),
      .rst_ni                    (rst_n),
      .apb_req_i                 (apb_req_i),
      .apb_rsp_o                 (apb_rsp_o),
      .irq_o                     (irq_o),
      .cfg_o                     (cfg),
      .link_ready_i              (link_ready_o),
      .ctl_drain_active_o        (ctl_drain_active),
      .ctl_drain_range_o         (ctl_drain_range),
      .axi_ctl_idle_i            (axi_ctl_idle),
      .trk_ctl_range_busy_i      (trk_ctl_range_busy),
      .trk_ctl_evict_busy_i      (trk_ctl_evict_busy),
      .evb_ctl_busy_i            (evb_ctl_busy),
      .ctl_evict_snapshot_o      (ctl_evict_snapshot),
      .ctl_bank_walk_valid_o     (ctl_bank_walk_valid),
      .ctl_bank_walk_o           (ctl_bank_walk),
      .bank_ctl_walk_ready_i     (bank_ctl_walk_ready),
      .bank_ctl_walk_done_valid_i(bank_ctl_walk_done_valid),
      .bank_ctl_walk_retry_i     (bank_ctl_walk_retry),
      .hif_ctl_vio_i             (hif_ctl_vio),
      .trk_ctl_vio_i             (trk_ctl_vio),
      .snp_ctl_vio_i             (snp_ctl_vio),
      .evb_ctl_vio_i             (evb_ctl_vio),
      .bank_ctl_stat_i           (bank_ctl_stat),
      .trk_ctl_stat_i            (trk_ctl_stat),
      .snp_ctl_stat_i            (snp_ctl_stat),
      .snp_ctl_latency_valid_i   (snp_ctl_latency_valid),
      .snp_ctl_latency_i         (snp_ctl_latency),
      .evb_ctl_stat_i            (evb_ctl_stat)
  );

endmodule
