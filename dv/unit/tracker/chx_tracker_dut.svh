// Tracker under test and its signals

  logic clk;
  logic rst_n;
  logic [BANKS-1:0] token_valid;
  trk_idx_t [BANKS-1:0] token_idx;
  logic [BANKS-1:0] token_take;
  logic [BANKS-1:0] evict_token_valid;
  trk_idx_t [BANKS-1:0] evict_token_idx;
  logic [BANKS-1:0] evict_token_take;
  logic [BANKS-1:0] lookup_valid;
  line_addr_t [BANKS-1:0] lookup_line;
  trk_match_t [BANKS-1:0] match;
  rsv_trk_t [BANKS-1:0] result;
  logic [BANKS-1:0] op_valid;
  trk_op_t [BANKS-1:0] op;
  logic [BANKS-1:0] op_ready;
  logic rsp_valid;
  h2d_rsp_t rsp;
  logic data_valid;
  trk_idx_t data_cqid;
  fill_idx_t data_slot;
  logic fill_read_valid;
  fill_idx_t fill_read_slot;
  line_data_t fill_data;
  logic fill_free_valid;
  fill_idx_t fill_free_slot;
  logic req_valid;
  d2h_req_t req;
  logic req_ready;
  logic evb_pull_valid;
  vb_pull_t evb_pull;
  logic evb_done_valid;
  trk_idx_t evb_done_idx;
  logic axi_pull_valid;
  wr_pull_t axi_pull;
  logic axi_pull_ready;
  logic axi_done_valid;
  trk_idx_t axi_done_idx;
  snoop_grant_t grant;
  logic [BANKS-1:0] snoop_link_valid;
  snp_link_t [BANKS-1:0] snoop_link;
  snp_idx_t [BANKS-1:0] snoop_next_idx;
  snp_head_t [BANKS-1:0] snoop_next;
  logic [BANKS-1:0] snoop_done_valid;
  snp_idx_t [BANKS-1:0] snoop_done_idx;
  logic [BANKS-1:0] snoop_fill_valid;
  trk_idx_t [BANKS-1:0] snoop_fill_idx;
  logic drain_active;
  line_range_t [1:0] drain_range;
  logic range_busy;
  logic evict_busy;
  logic evict_snapshot;
  violation_t vio;
  stat_events_t stat;

  chx_tracker u_dut (
      .clk_i                       (clk),
      .rst_ni                      (rst_n),
      .trk_bank_token_valid_o      (token_valid),
      .trk_bank_token_idx_o        (token_idx),
      .bank_trk_token_take_i       (token_take),
      .trk_bank_evict_token_valid_o(evict_token_valid),
      .trk_bank_evict_token_idx_o  (evict_token_idx),
      .bank_trk_evict_token_take_i (evict_token_take),
      .bank_trk_lookup_valid_i     (lookup_valid),
      .bank_trk_lookup_line_i      (lookup_line),
      .trk_bank_match_o            (match),
      .bank_trk_result_i           (result),
      .trk_bank_op_valid_o         (op_valid),
      .trk_bank_op_o               (op),
      .bank_trk_op_ready_i         (op_ready),
      .hif_trk_rsp_valid_i         (rsp_valid),
      .hif_trk_rsp_i               (rsp),
      .hif_trk_data_valid_i        (data_valid),
      .hif_trk_data_cqid_i         (data_cqid),
      .hif_trk_data_slot_i         (data_slot),
      .trk_hif_fill_read_valid_o   (fill_read_valid),
      .trk_hif_fill_read_slot_o    (fill_read_slot),
      .hif_trk_fill_data_i         (fill_data),
      .trk_hif_fill_free_valid_o   (fill_free_valid),
      .trk_hif_fill_free_slot_o    (fill_free_slot),
      .trk_hif_req_valid_o         (req_valid),
      .trk_hif_req_o               (req),
      .hif_trk_req_ready_i         (req_ready),
      .trk_evb_pull_valid_o        (evb_pull_valid),
      .trk_evb_pull_o              (evb_pull),
      .evb_trk_done_valid_i        (evb_done_valid),
      .evb_trk_done_idx_i          (evb_done_idx),
      .trk_axi_pull_valid_o        (axi_pull_valid),
      .trk_axi_pull_o              (axi_pull),
      .axi_trk_pull_ready_i        (axi_pull_ready),
      .axi_trk_pull_done_valid_i   (axi_done_valid),
      .axi_trk_pull_done_idx_i     (axi_done_idx),
      .trk_snp_grant_o             (grant),
      .trk_snp_link_valid_o        (snoop_link_valid),
      .trk_snp_link_o              (snoop_link),
      .trk_snp_next_idx_o          (snoop_next_idx),
      .snp_trk_next_i              (snoop_next),
      .trk_snp_done_valid_o        (snoop_done_valid),
      .trk_snp_done_idx_o          (snoop_done_idx),
      .trk_snp_fill_valid_o        (snoop_fill_valid),
      .trk_snp_fill_idx_o          (snoop_fill_idx),
      .ctl_trk_drain_active_i      (drain_active),
      .ctl_trk_drain_range_i       (drain_range),
      .ctl_trk_snapshot_i          (evict_snapshot),
      .trk_ctl_range_busy_o        (range_busy),
      .trk_ctl_evict_busy_o        (evict_busy),
      .trk_ctl_vio_o               (vio),
      .trk_ctl_stat_o              (stat)
  );
