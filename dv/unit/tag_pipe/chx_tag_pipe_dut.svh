// Tag pipeline unit under test and its signals

  logic clk;
  logic rst_n;

  cfg_t cfg;
  logic axi_bank_rd_valid;
  line_op_t axi_bank_rd_op;
  logic bank_axi_rd_ready;
  logic axi_bank_wr_valid;
  line_op_t axi_bank_wr_op;
  logic bank_axi_wr_ready;
  logic bank_axi_wdb_req;
  slot_t bank_axi_wdb_slot;
  logic axi_bank_wdb_gnt;
  wdb_word_t axi_bank_wdb_data;
  logic bank_axi_rdb_valid;
  rdb_write_t bank_axi_rdb;
  logic bank_axi_wr_done_valid;
  wr_done_t bank_axi_wr_done;
  logic snp_bank_valid;
  snp_op_t snp_bank_op;
  logic bank_snp_ready;
  logic bank_snp_result_valid;
  snp_result_t bank_snp_result;
  logic bank_hif_snp_data_valid;
  snp_data_t bank_hif_snp_data;
  logic hif_bank_snp_data_ready;
  logic trk_bank_token_valid;
  trk_idx_t trk_bank_token_idx;
  logic bank_trk_token_take;
  logic trk_bank_evict_token_valid;
  trk_idx_t trk_bank_evict_token_idx;
  logic bank_trk_evict_token_take;
  logic bank_trk_lookup_valid;
  line_addr_t bank_trk_lookup_line;
  trk_match_t trk_bank_match;
  rsv_trk_t bank_trk_result;
  logic trk_bank_op_valid;
  trk_op_t trk_bank_op;
  logic bank_trk_op_ready;
  logic evb_bank_token_valid;
  vb_idx_t evb_bank_token_idx;
  logic bank_evb_alloc_valid;
  vb_alloc_t bank_evb_alloc;
  logic bank_evb_data_valid;
  vb_data_t bank_evb_data;
  logic bank_evb_snoop_valid;
  vb_snoop_t bank_evb_snoop;
  logic [VB_ENTRIES-1:0] evb_bank_dirty;
  logic [VB_ENTRIES-1:0] evb_bank_stale;
  dat_cmd_t bank_dat_cmd;
  line_data_t dat_bank_rd_data;
  logic ctl_bank_walk_valid;
  walk_op_t ctl_bank_walk;
  line_range_t [1:0] ctl_bank_walk_range;
  logic bank_ctl_walk_ready;
  logic bank_ctl_walk_done_valid;
  logic bank_ctl_walk_retry;
  stat_events_t bank_ctl_stat;

  chx_tag_pipe #(
      .BANK(BANK)
  ) u_dut (
      .clk_i                       (clk),
      .rst_ni                      (rst_n),
      .cfg_i                       (cfg),
      .axi_bank_rd_valid_i         (axi_bank_rd_valid),
      .axi_bank_rd_op_i            (axi_bank_rd_op),
      .bank_axi_rd_ready_o         (bank_axi_rd_ready),
      .axi_bank_wr_valid_i         (axi_bank_wr_valid),
      .axi_bank_wr_op_i            (axi_bank_wr_op),
      .bank_axi_wr_ready_o         (bank_axi_wr_ready),
      .bank_axi_wdb_req_o          (bank_axi_wdb_req),
      .bank_axi_wdb_slot_o         (bank_axi_wdb_slot),
      .axi_bank_wdb_gnt_i          (axi_bank_wdb_gnt),
      .axi_bank_wdb_data_i         (axi_bank_wdb_data),
      .bank_axi_rdb_valid_o        (bank_axi_rdb_valid),
      .bank_axi_rdb_o              (bank_axi_rdb),
      .bank_axi_wr_done_valid_o    (bank_axi_wr_done_valid),
      .bank_axi_wr_done_o          (bank_axi_wr_done),
      .snp_bank_valid_i            (snp_bank_valid),
      .snp_bank_op_i               (snp_bank_op),
      .bank_snp_ready_o            (bank_snp_ready),
      .bank_snp_result_valid_o     (bank_snp_result_valid),
      .bank_snp_result_o           (bank_snp_result),
      .bank_hif_snp_data_valid_o   (bank_hif_snp_data_valid),
      .bank_hif_snp_data_o         (bank_hif_snp_data),
      .hif_bank_snp_data_ready_i   (hif_bank_snp_data_ready),
      .trk_bank_token_valid_i      (trk_bank_token_valid),
      .trk_bank_token_idx_i        (trk_bank_token_idx),
      .bank_trk_token_take_o       (bank_trk_token_take),
      .trk_bank_evict_token_valid_i(trk_bank_evict_token_valid),
      .trk_bank_evict_token_idx_i  (trk_bank_evict_token_idx),
      .bank_trk_evict_token_take_o (bank_trk_evict_token_take),
      .bank_trk_lookup_valid_o     (bank_trk_lookup_valid),
      .bank_trk_lookup_line_o      (bank_trk_lookup_line),
      .trk_bank_match_i            (trk_bank_match),
      .bank_trk_result_o           (bank_trk_result),
      .trk_bank_op_valid_i         (trk_bank_op_valid),
      .trk_bank_op_i               (trk_bank_op),
      .bank_trk_op_ready_o         (bank_trk_op_ready),
      .evb_bank_token_valid_i      (evb_bank_token_valid),
      .evb_bank_token_idx_i        (evb_bank_token_idx),
      .bank_evb_alloc_valid_o      (bank_evb_alloc_valid),
      .bank_evb_alloc_o            (bank_evb_alloc),
      .bank_evb_data_valid_o       (bank_evb_data_valid),
      .bank_evb_data_o             (bank_evb_data),
      .bank_evb_snoop_valid_o      (bank_evb_snoop_valid),
      .bank_evb_snoop_o            (bank_evb_snoop),
      .evb_bank_dirty_i            (evb_bank_dirty),
      .evb_bank_stale_i            (evb_bank_stale),
      .bank_dat_cmd_o              (bank_dat_cmd),
      .dat_bank_rd_data_i          (dat_bank_rd_data),
      .ctl_bank_walk_valid_i       (ctl_bank_walk_valid),
      .ctl_bank_walk_i             (ctl_bank_walk),
      .ctl_bank_walk_range_i       (ctl_bank_walk_range),
      .bank_ctl_walk_ready_o       (bank_ctl_walk_ready),
      .bank_ctl_walk_done_valid_o  (bank_ctl_walk_done_valid),
      .bank_ctl_walk_retry_o       (bank_ctl_walk_retry),
      .bank_ctl_stat_o             (bank_ctl_stat)
  );

