// chx_axi_port

module chx_axi_port
  import chx_pkg::*;
(
    input  logic                    clk_i,
    input  logic                    rst_ni,
    input  cfg_t                    cfg_i,
    input  logic                    axi_aw_valid_i,
    output logic                    axi_aw_ready_o,
    input  axi_ax_t                 axi_aw_i,
    input  logic                    axi_w_valid_i,
    output logic                    axi_w_ready_o,
    input  axi_w_t                  axi_w_i,
    output logic                    axi_b_valid_o,
    input  logic                    axi_b_ready_i,
    output axi_b_t                  axi_b_o,
    input  logic                    axi_ar_valid_i,
    output logic                    axi_ar_ready_o,
    input  axi_ax_t                 axi_ar_i,
    output logic                    axi_r_valid_o,
    input  logic                    axi_r_ready_i,
    output axi_r_t                  axi_r_o,
    input  logic                    ctl_axi_drain_active_i,
    input  line_range_t [      1:0] ctl_axi_drain_range_i,
    output logic                    axi_ctl_idle_o,
    output logic        [BANKS-1:0] axi_bank_rd_valid_o,
    output line_op_t    [BANKS-1:0] axi_bank_rd_op_o,
    input  logic        [BANKS-1:0] bank_axi_rd_ready_i,
    output logic        [BANKS-1:0] axi_bank_wr_valid_o,
    output line_op_t    [BANKS-1:0] axi_bank_wr_op_o,
    input  logic        [BANKS-1:0] bank_axi_wr_ready_i,
    input  logic        [BANKS-1:0] bank_axi_wdb_req_i,
    input  slot_t       [BANKS-1:0] bank_axi_wdb_slot_i,
    input  logic        [BANKS-1:0] bank_axi_share_first_i,
    input  logic        [BANKS-1:0] bank_axi_share_last_i,
    output logic        [BANKS-1:0] axi_bank_wdb_gnt_o,
    output wdb_word_t               axi_bank_wdb_data_o,
    input  logic        [BANKS-1:0] bank_axi_rdb_valid_i,
    input  rdb_write_t  [BANKS-1:0] bank_axi_rdb_i,
    input  logic        [BANKS-1:0] bank_axi_wr_done_valid_i,
    input  wr_done_t    [BANKS-1:0] bank_axi_wr_done_i,
    input  logic                    trk_axi_pull_valid_i,
    input  wr_pull_t                trk_axi_pull_i,
    output logic                    axi_trk_pull_ready_o,
    output logic                    axi_trk_pull_done_valid_o,
    output trk_idx_t                axi_trk_pull_done_idx_o,
    output logic                    axi_hif_data_valid_o,
    output d2h_data_t               axi_hif_data_o,
    input  logic                    hif_axi_data_ready_i
);


  localparam int unsigned AwEntryWidth = $clog2(AXI_WR_OUTSTANDING);
  localparam int unsigned DoneSources = BANKS + 1;
  localparam int unsigned ReadCountWidth = $clog2(AXI_RD_OUTSTANDING + 1);
  localparam int unsigned QueueCountWidth = $clog2(AXI_RD_OUTSTANDING + 1);
  localparam logic [ReadCountWidth-1:0] ReadLimit = ReadCountWidth'(AXI_RD_OUTSTANDING);
  localparam logic [2:0] SizeLine = 3'(LINE_OFFSET_W);

  // Burst classification
  typedef struct packed {
    logic error;
    logic [3:0] wrap;
  } burst_class_t;

  function automatic burst_class_t classify(input logic [1:0] burst, input logic [2:0] size,
                                            input logic [AXI_LEN_W-1:0] len);
    burst_class_t result;
    logic wrap_length;
    wrap_length = (len == 8'd1) || (len == 8'd3) || (len == 8'd7) || (len == 8'd15);
    result.wrap = '0;
    case (burst)
      AXI_BURST_INCR: result.error = (size > SizeLine) || ((len != '0) && (size != SizeLine));
      AXI_BURST_WRAP: begin
        result.wrap  = len[3:0];
        result.error = (size != SizeLine) || !wrap_length;
      end
      AXI_BURST_FIXED: result.error = 1'b1;
      default: result.error = 1'b1;
    endcase
    return result;
  endfunction

  logic running_q;
  burst_class_t ar_class;
  burst_class_t aw_class;

  // Read side
  logic ar_fire;
  logic r_last_fire;
  logic [ReadCountWidth-1:0] read_count_q;
  logic [BANKS-1:0] rdb_free_valid;
  slot_t [BANKS-1:0] rdb_free_slot;
  logic rd_issue_valid;
  axi_id_t rd_issue_id;
  logic rd_issue_last;
  logic rd_issue_error;
  logic [QueueCountWidth-1:0] unused_rd_queued;
  logic rd_idle;

  // Write side
  logic aw_fire;
  logic aw_free_valid;
  logic [AwEntryWidth-1:0] aw_free_entry;
  logic w_done_valid;
  logic [AwEntryWidth-1:0] w_done_entry;
  logic wdb_slot_valid;
  slot_t wdb_slot;
  logic wdb_slot_full;
  logic wr_issue_valid;
  axi_id_t unused_wr_issue_id;
  logic unused_wr_issue_last;
  logic unused_wr_issue_error;
  logic [QueueCountWidth-1:0] unused_wr_queued;
  logic pull_read_request;
  slot_t pull_read_slot;
  logic pull_read_grant;
  logic pull_done_valid;
  trk_idx_t pull_done_idx;
  slot_t pull_done_slot;
  logic pull_done_error;
  logic [DoneSources-1:0] done_valid;
  logic [DoneSources-1:0][AwEntryWidth-1:0] done_entry;
  logic [DoneSources-1:0] done_error;
  logic wr_idle;

  // Hold every AXI ready low until the first cycle after reset
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      running_q <= 1'b0;
    end else begin
      running_q <= 1'b1;
    end
  end

  assign ar_class = classify(axi_ar_i.burst, axi_ar_i.size, axi_ar_i.len);
  assign aw_class = classify(axi_aw_i.burst, axi_aw_i.size, axi_aw_i.len);

  // Count read bursts until their last beat leaves
  assign axi_ar_ready_o = running_q && (read_count_q != ReadLimit);
  assign ar_fire = axi_ar_valid_i && axi_ar_ready_o;
  assign r_last_fire = axi_r_valid_o && axi_r_ready_i && axi_r_o.last;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_count_q <= '0;
    end else if (ar_fire != r_last_fire) begin
      read_count_q <= ar_fire ? read_count_q + 1'b1 : read_count_q - 1'b1;
    end
  end

  // Read split, with a bypass so that an AR on an idle port reaches its bank in the next cycle
  chx_axi_split #(
      .IS_WRITE(1'b0),
      .BYPASS  (1'b1),
      .DEPTH   (AXI_RD_OUTSTANDING)
  ) u_rd_split (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .cfg_i         (cfg_i),
      .drain_active_i(ctl_axi_drain_active_i),
      .drain_range_i (ctl_axi_drain_range_i),
      .burst_valid_i (ar_fire),
      .burst_id_i    (axi_ar_i.id),
      .burst_line_i  (axi_ar_i.addr[ADDR_W-1:LINE_OFFSET_W]),
      .burst_len_i   (axi_ar_i.len),
      .burst_wrap_i  (ar_class.wrap),
      .burst_error_i (ar_class.error),
      .slot_valid_i  (rdb_free_valid),
      .slot_i        (rdb_free_slot),
      .full_strobe_i (1'b0),
      .op_valid_o    (axi_bank_rd_valid_o),
      .op_o          (axi_bank_rd_op_o),
      .op_ready_i    (bank_axi_rd_ready_i),
      .issue_valid_o (rd_issue_valid),
      .issue_id_o    (rd_issue_id),
      .issue_last_o  (rd_issue_last),
      .issue_error_o (rd_issue_error),
      .queued_o      (unused_rd_queued)
  );

  chx_axi_rdb u_rdb (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .free_valid_o        (rdb_free_valid),
      .free_slot_o         (rdb_free_slot),
      .alloc_valid_i       (rd_issue_valid),
      .alloc_id_i          (rd_issue_id),
      .alloc_last_i        (rd_issue_last),
      .alloc_error_i       (rd_issue_error),
      .bank_axi_rdb_valid_i(bank_axi_rdb_valid_i),
      .bank_axi_rdb_i      (bank_axi_rdb_i),
      .axi_r_valid_o       (axi_r_valid_o),
      .axi_r_ready_i       (axi_r_ready_i),
      .axi_r_o             (axi_r_o),
      .drain_active_i      (ctl_axi_drain_active_i),
      .idle_o              (rd_idle)
  );

  // Take an AW table entry; a burst answered SLVERR expects no line completions
  assign axi_aw_ready_o = running_q && aw_free_valid;
  assign aw_fire = axi_aw_valid_i && axi_aw_ready_o;

  chx_axi_bresp #(
      .DONE_SOURCES(DoneSources)
  ) u_bresp (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .free_valid_o  (aw_free_valid),
      .free_entry_o  (aw_free_entry),
      .alloc_valid_i (aw_fire),
      .alloc_id_i    (axi_aw_i.id),
      .alloc_count_i (aw_class.error ? '0 : {1'b0, axi_aw_i.len} + 1'b1),
      .alloc_error_i (aw_class.error),
      .w_done_valid_i(w_done_valid),
      .w_done_entry_i(w_done_entry),
      .done_valid_i  (done_valid),
      .done_entry_i  (done_entry),
      .done_error_i  (done_error),
      .axi_b_valid_o (axi_b_valid_o),
      .axi_b_ready_i (axi_b_ready_i),
      .axi_b_o       (axi_b_o)
  );

  chx_axi_wdb u_wdb (
      .clk_i                   (clk_i),
      .rst_ni                  (rst_ni),
      .enable_i                (running_q),
      .aw_valid_i              (aw_fire),
      .aw_entry_i              (aw_free_entry),
      .aw_len_i                (axi_aw_i.len),
      .aw_discard_i            (aw_class.error),
      .axi_w_valid_i           (axi_w_valid_i),
      .axi_w_ready_o           (axi_w_ready_o),
      .axi_w_i                 (axi_w_i),
      .w_done_valid_o          (w_done_valid),
      .w_done_entry_o          (w_done_entry),
      .slot_valid_o            (wdb_slot_valid),
      .slot_o                  (wdb_slot),
      .slot_full_o             (wdb_slot_full),
      .slot_pop_i              (wr_issue_valid),
      .bank_axi_wdb_req_i      (bank_axi_wdb_req_i),
      .bank_axi_wdb_slot_i     (bank_axi_wdb_slot_i),
      .bank_axi_share_first_i  (bank_axi_share_first_i),
      .bank_axi_share_last_i   (bank_axi_share_last_i),
      .axi_bank_wdb_gnt_o      (axi_bank_wdb_gnt_o),
      .axi_bank_wdb_data_o     (axi_bank_wdb_data_o),
      .pull_request_i          (pull_read_request),
      .pull_slot_i             (pull_read_slot),
      .pull_grant_o            (pull_read_grant),
      .bank_axi_wr_done_valid_i(bank_axi_wr_done_valid_i),
      .bank_axi_wr_done_i      (bank_axi_wr_done_i),
      .pull_done_valid_i       (pull_done_valid),
      .pull_done_slot_i        (pull_done_slot),
      .pull_done_error_i       (pull_done_error),
      .done_valid_o            (done_valid),
      .done_entry_o            (done_entry),
      .done_error_o            (done_error),
      .drain_active_i          (ctl_axi_drain_active_i),
      .idle_o                  (wr_idle)
  );

  // Write split; only bursts with line operations enter it
  chx_axi_split #(
      .IS_WRITE(1'b1),
      .BYPASS  (1'b0),
      .DEPTH   (AXI_WR_OUTSTANDING)
  ) u_wr_split (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .cfg_i         (cfg_i),
      .drain_active_i(ctl_axi_drain_active_i),
      .drain_range_i (ctl_axi_drain_range_i),
      .burst_valid_i (aw_fire && !aw_class.error),
      .burst_id_i    (axi_aw_i.id),
      .burst_line_i  (axi_aw_i.addr[ADDR_W-1:LINE_OFFSET_W]),
      .burst_len_i   (axi_aw_i.len),
      .burst_wrap_i  (aw_class.wrap),
      .burst_error_i (1'b0),
      .slot_valid_i  ({BANKS{wdb_slot_valid}}),
      .slot_i        ({BANKS{wdb_slot}}),
      .full_strobe_i (wdb_slot_full),
      .op_valid_o    (axi_bank_wr_valid_o),
      .op_o          (axi_bank_wr_op_o),
      .op_ready_i    (bank_axi_wr_ready_i),
      .issue_valid_o (wr_issue_valid),
      .issue_id_o    (unused_wr_issue_id),
      .issue_last_o  (unused_wr_issue_last),
      .issue_error_o (unused_wr_issue_error),
      .queued_o      (unused_wr_queued)
  );

  // Uncached write data
  chx_axi_pull u_pull (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .enable_i            (running_q),
      .trk_axi_pull_valid_i(trk_axi_pull_valid_i),
      .trk_axi_pull_i      (trk_axi_pull_i),
      .axi_trk_pull_ready_o(axi_trk_pull_ready_o),
      .read_request_o      (pull_read_request),
      .read_slot_o         (pull_read_slot),
      .read_grant_i        (pull_read_grant),
      .read_data_i         (axi_bank_wdb_data_o),
      .axi_hif_data_valid_o(axi_hif_data_valid_o),
      .axi_hif_data_o      (axi_hif_data_o),
      .hif_axi_data_ready_i(hif_axi_data_ready_i),
      .done_valid_o        (pull_done_valid),
      .done_idx_o          (pull_done_idx),
      .done_slot_o         (pull_done_slot),
      .done_error_o        (pull_done_error)
  );

  assign axi_trk_pull_done_valid_o = pull_done_valid;
  assign axi_trk_pull_done_idx_o = pull_done_idx;

  // Idle for the drain sequencer. A line offered straight from a split is allocated in the cycle
  // it is offered, so it is not yet pending and must hold idle low itself outside a drain.
  assign axi_ctl_idle_o = rd_idle && wr_idle && (ctl_axi_drain_active_i ||
      ((axi_bank_rd_valid_o == '0) && (axi_bank_wr_valid_o == '0)));

  logic unused_port;
  assign unused_port = ^{
          unused_rd_queued,
          unused_wr_issue_id,
          unused_wr_issue_last,
          unused_wr_issue_error,
          unused_wr_queued,
          axi_ar_i.lock,
          axi_ar_i.cache,
          axi_ar_i.prot,
          axi_ar_i.addr[LINE_OFFSET_W-1:0],
          axi_aw_i.lock,
          axi_aw_i.cache,
          axi_aw_i.prot,
          axi_aw_i.addr[LINE_OFFSET_W-1:0]
      };

endmodule
