// Tag and state pipeline

module chx_tag_pipe
  import chx_pkg::*;
#(
    parameter int unsigned BANK = 0
) (
    input  logic                          clk_i,
    input  logic                          rst_ni,
    input  cfg_t                          cfg_i,
    input  logic                          axi_bank_rd_valid_i,
    input  line_op_t                      axi_bank_rd_op_i,
    output logic                          bank_axi_rd_ready_o,
    input  logic                          axi_bank_wr_valid_i,
    input  line_op_t                      axi_bank_wr_op_i,
    output logic                          bank_axi_wr_ready_o,
    output logic                          bank_axi_wdb_req_o,
    output slot_t                         bank_axi_wdb_slot_o,
    output logic                          bank_axi_share_first_o,
    output logic                          bank_axi_share_last_o,
    input  logic                          axi_bank_wdb_gnt_i,
    input  wdb_word_t                     axi_bank_wdb_data_i,
    output logic                          bank_axi_rdb_valid_o,
    output rdb_write_t                    bank_axi_rdb_o,
    output logic                          bank_axi_wr_done_valid_o,
    output wr_done_t                      bank_axi_wr_done_o,
    input  logic                          snp_bank_valid_i,
    input  snp_op_t                       snp_bank_op_i,
    output logic                          bank_snp_ready_o,
    output logic                          bank_snp_result_valid_o,
    output snp_result_t                   bank_snp_result_o,
    output logic                          bank_hif_snp_data_valid_o,
    output snp_data_t                     bank_hif_snp_data_o,
    input  logic                          hif_bank_snp_data_ready_i,
    input  logic                          trk_bank_token_valid_i,
    input  trk_idx_t                      trk_bank_token_idx_i,
    output logic                          bank_trk_token_take_o,
    input  logic                          trk_bank_evict_token_valid_i,
    input  trk_idx_t                      trk_bank_evict_token_idx_i,
    output logic                          bank_trk_evict_token_take_o,
    output logic                          bank_trk_lookup_valid_o,
    output line_addr_t                    bank_trk_lookup_line_o,
    input  trk_match_t                    trk_bank_match_i,
    output rsv_trk_t                      bank_trk_result_o,
    input  logic                          trk_bank_op_valid_i,
    input  trk_op_t                       trk_bank_op_i,
    output logic                          bank_trk_op_ready_o,
    input  logic                          evb_bank_token_valid_i,
    input  vb_idx_t                       evb_bank_token_idx_i,
    output logic                          bank_evb_alloc_valid_o,
    output vb_alloc_t                     bank_evb_alloc_o,
    output logic                          bank_evb_data_valid_o,
    output vb_data_t                      bank_evb_data_o,
    output logic                          bank_evb_snoop_valid_o,
    output vb_snoop_t                     bank_evb_snoop_o,
    input  logic         [VB_ENTRIES-1:0] evb_bank_dirty_i,
    input  logic         [VB_ENTRIES-1:0] evb_bank_stale_i,
    output dat_cmd_t                      bank_dat_cmd_o,
    input  line_data_t                    dat_bank_rd_data_i,
    input  logic                          ctl_bank_walk_valid_i,
    input  walk_op_t                      ctl_bank_walk_i,
    input  line_range_t  [           1:0] ctl_bank_walk_range_i,
    output logic                          bank_ctl_walk_ready_o,
    output logic                          bank_ctl_walk_done_valid_o,
    output logic                          bank_ctl_walk_retry_o,
    output stat_events_t                  bank_ctl_stat_o
);

  localparam int unsigned TagQueueDepth = 4;
  localparam int unsigned TagQueueCountWidth = $clog2(TagQueueDepth + 1);
  localparam int unsigned TagWordWidth = WAYS * TAG_W;
  localparam int unsigned SnoopCountWidth = $clog2(SNP_DATA_FIFO_DEPTH + 1);

  typedef logic [DATA_ROW_W-1:0] row_t;
  typedef logic [TagWordWidth-1:0] tag_word_t;

  // Out of reset
  logic                                  active_q;

  // Arbitration
  logic                                  tracker_no_tags;
  logic                                  tracker_uses_array;
  logic                                  tracker_write_class;
  logic                                  tracker_may_merge;
  logic                                  tracker_may_alloc;
  logic                                  write_write_class;
  logic                                  write_may_merge;
  logic                                  merge_valid_q1;
  row_t                                  merge_row_q1;
  logic                                  merge_valid_q2;
  row_t                                  merge_row_q2;
  logic                                  tag_room;
  logic         [         DATA_ROWS-1:0] row_open;
  logic                                  hold_valid;
  bank_set_t                             hold_set;
  tag_word_t                             hold_word;
  logic                                  read_held;
  logic                                  write_held;
  logic                                  snoop_request;
  logic                                  tracker_request;
  logic                                  walk_request;
  logic                                  read_request;
  logic                                  write_request;
  logic                                  wdb_for_tracker;
  logic                                  grant_snoop;
  logic                                  grant_tracker;
  logic                                  grant_walk;
  logic                                  grant_read;
  logic                                  grant_write;
  logic                                  grant_any;
  logic                                  grant_may_merge;
  row_t                                  grant_row;
  bank_op_t                              grant_stage;
  bank_set_t                             grant_set;
  line_addr_t                            grant_line;

  // Tag RAM and pending tag writes
  logic                                  tag_write_fire;
  logic                                  tag_ram_enable;
  bank_set_t                             tag_ram_address;
  tag_word_t                             tag_ram_read_data;
  logic                                  tag_queue_head_valid;
  bank_set_t                             tag_queue_head_set;
  tag_word_t                             tag_queue_head_word;
  logic         [TagQueueCountWidth-1:0] tag_queue_count;
  tag_word_t                             tag_word_forwarded;
  tag_word_t                             tag_queue_newest_word;
  logic                                  push_hit_q3;

  // Pipeline stages
  logic                                  valid_q2;
  bank_op_t                              stage_q2;
  bank_set_t                             set_q2;
  line_addr_t                            line_q2;
  logic                                  valid_q3;
  // Each operation reads only its own fields in resolve
  /* verilator lint_off UNUSEDSIGNAL */
  bank_op_t                              stage_q3;
  /* verilator lint_on UNUSEDSIGNAL */
  tag_word_t                             tag_word_q3;
  wdb_word_t                             wdb_word_q3;
  way_state_e   [              WAYS-1:0] state_q3;
  logic         [            PLRU_W-1:0] plru_q3;

  // Resolve outputs
  logic                                  state_write_valid;
  bank_set_t                             state_write_set;
  way_state_e   [              WAYS-1:0] state_write;
  logic         [            PLRU_W-1:0] plru_write;
  logic                                  tag_push_valid;
  bank_set_t                             tag_push_set;
  tag_word_t                             tag_push_word;
  tag_t                                  tag_push_tag;
  logic         [              WAYS-1:0] tag_push_way;
  dat_cmd_t                              dat_cmd;
  logic                                  snoop_result_valid;
  snp_result_t                           snoop_result;
  logic                                  rdb_valid;
  rsv_late_t                             late;
  logic                                  wr_done_valid;
  wr_done_t                              wr_done;
  logic                                  evb_data_valid;
  logic                                  snoop_push_valid;
  logic                                  walk_done_valid;
  logic                                  walk_retry;
  stat_events_t                          stat;

  // s4 and s5
  logic                                  dat_read_valid_q4;
  logic                                  dat_write_valid_q4;
  logic                                  dat_merge_valid_q4;
  dat_cmd_t                              dat_cmd_q4;
  logic                                  rdb_valid_q4;
  rsv_late_t                             late_q4;
  logic                                  evb_data_valid_q4;
  logic                                  snoop_push_valid_q4;
  logic                                  wr_done_valid_q4;
  wr_done_t                              wr_done_q4;
  logic                                  snoop_result_valid_q4;
  snp_result_t                           snoop_result_q4;
  logic                                  walk_done_valid_q4;
  logic                                  walk_retry_q4;
  stat_events_t                          stat_q4;
  logic                                  rdb_valid_q5;
  rsv_late_t                             late_q5;
  line_data_t                            fill_line_q5;
  logic                                  evb_data_valid_q5;
  logic                                  snoop_push_valid_q5;

  // Snoop data queue
  snp_data_t                             snoop_push_data;
  // The queue holds a line for every snoop the engine can have open, so the bound checker only
  // asserts that a push is never refused
  /* verilator lint_off UNUSEDSIGNAL */
  logic                                  snoop_push_ready;
  logic         [   SnoopCountWidth-1:0] snoop_queue_count;
  /* verilator lint_on UNUSEDSIGNAL */

  // Accept nothing until the cycle after reset
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
    end else begin
      active_q <= 1'b1;
    end
  end

  // Tracker operation class
  assign tracker_may_alloc = (trk_bank_op_i.kind == TOP_REPLAY);
  assign tracker_no_tags = !tracker_may_alloc && (trk_bank_op_i.kind != TOP_SNOOP);
  assign tracker_uses_array = !tracker_no_tags || (trk_bank_op_i.kind == TOP_FILL);
  assign tracker_may_merge = tracker_may_alloc && trk_bank_op_i.primary.is_write &&
      (trk_bank_op_i.mode == MODE_WB);
  assign tracker_write_class = tracker_may_merge || ((trk_bank_op_i.kind == TOP_FILL) &&
      trk_bank_op_i.primary_valid && trk_bank_op_i.primary.is_write);

  assign write_write_class = (axi_bank_wr_op_i.mode == MODE_WB);
  assign write_may_merge = write_write_class && !axi_bank_wr_op_i.full_strobe;

  // Room for every operation in flight
  assign tag_room = (TagQueueCountWidth + 1)'(tag_queue_count) +
      (TagQueueCountWidth + 1)'(valid_q2 && stage_q2.may_alloc) +
      (TagQueueCountWidth + 1)'(valid_q3 && stage_q3.may_alloc) <
      (TagQueueCountWidth + 1)'(TagQueueDepth);

  // Rows closed by a possible merge in the last two cycles
  always_comb begin
    for (int unsigned r = 0; r < DATA_ROWS; r++) begin
      row_open[r] = !(merge_valid_q1 && (merge_row_q1 == row_t'(r))) &&
          !(merge_valid_q2 && (merge_row_q2 == row_t'(r)));
    end
  end

  // Hold new operations to a line of the set in which the turn holder finds no way
  always_comb begin
    read_held  = 1'b0;
    write_held = 1'b0;
    for (int unsigned way = 0; way < WAYS; way++) begin
      read_held  = read_held || (hold_word[way*TAG_W+:TAG_W] == line_tag(axi_bank_rd_op_i.line));
      write_held = write_held || (hold_word[way*TAG_W+:TAG_W] == line_tag(axi_bank_wr_op_i.line));
    end
    read_held  = read_held && hold_valid && (line_bank_set(axi_bank_rd_op_i.line) == hold_set);
    write_held = write_held && hold_valid && (line_bank_set(axi_bank_wr_op_i.line) == hold_set);
  end

  // Source requests
  assign snoop_request = active_q && snp_bank_valid_i && row_open[line_row(snp_bank_op_i.line)];
  assign tracker_request = active_q && trk_bank_op_valid_i && (!tracker_may_alloc || tag_room) &&
      (!tracker_uses_array || row_open[trk_bank_op_i.line[DATA_ROW_W:1]]);
  assign walk_request = active_q && ctl_bank_walk_valid_i &&
      row_open[ctl_bank_walk_i.set[DATA_ROW_W-1:0]];
  assign read_request = active_q && axi_bank_rd_valid_i && trk_bank_token_valid_i && tag_room &&
      row_open[axi_bank_rd_op_i.line[DATA_ROW_W:1]] && !read_held;
  assign write_request = active_q && axi_bank_wr_valid_i && trk_bank_token_valid_i && tag_room &&
      row_open[axi_bank_wr_op_i.line[DATA_ROW_W:1]] && !write_held;

  chx_tag_pipe_arb u_arb (
      .clk_i                (clk_i),
      .rst_ni               (rst_ni),
      .snoop_waiting_i      (active_q && snp_bank_valid_i),
      .snoop_request_i      (snoop_request),
      .tag_write_request_i  (tag_queue_head_valid),
      .tracker_request_i    (tracker_request),
      .tracker_write_class_i(tracker_write_class),
      .tracker_no_tags_i    (tracker_no_tags),
      .tracker_may_merge_i  (tracker_may_merge),
      .walk_request_i       (walk_request),
      .read_request_i       (read_request),
      .write_request_i      (write_request),
      .write_write_class_i  (write_write_class),
      .write_may_merge_i    (write_may_merge),
      .wdb_grant_i          (axi_bank_wdb_gnt_i),
      .wdb_request_o        (bank_axi_wdb_req_o),
      .wdb_for_tracker_o    (wdb_for_tracker),
      .share_first_o        (bank_axi_share_first_o),
      .share_last_o         (bank_axi_share_last_o),
      .grant_snoop_o        (grant_snoop),
      .grant_tracker_o      (grant_tracker),
      .grant_walk_o         (grant_walk),
      .grant_read_o         (grant_read),
      .grant_write_o        (grant_write)
  );

  assign bank_axi_wdb_slot_o = wdb_for_tracker ? trk_bank_op_i.primary.slot : axi_bank_wr_op_i.slot;

  // Handshakes
  assign bank_snp_ready_o = grant_snoop;
  assign bank_trk_op_ready_o = grant_tracker;
  assign bank_ctl_walk_ready_o = grant_walk;
  assign bank_axi_rd_ready_o = grant_read;
  assign bank_axi_wr_ready_o = grant_write;
  assign bank_trk_token_take_o = grant_read || grant_write;

  // Granted operation
  always_comb begin
    grant_stage = '0;
    grant_stage.read = grant_read;
    grant_stage.write = grant_write;
    grant_stage.snoop = grant_snoop;
    grant_stage.tracker = grant_tracker;
    grant_stage.walk = grant_walk;
    grant_stage.new_op = grant_write ? axi_bank_wr_op_i : axi_bank_rd_op_i;
    grant_stage.token_idx = trk_bank_token_idx_i;
    grant_stage.snoop_op = snp_bank_op_i;
    grant_stage.tracker_op = trk_bank_op_i;
    grant_stage.walk_op = ctl_bank_walk_i;
    grant_stage.reads_tags = grant_snoop || grant_walk || grant_read || grant_write ||
        (grant_tracker && !tracker_no_tags);
    grant_stage.may_alloc = grant_read || grant_write || (grant_tracker && tracker_may_alloc);
    grant_stage.write_class = (grant_write && write_write_class) ||
        (grant_tracker && tracker_write_class);
  end

  assign grant_any = grant_snoop || grant_tracker || grant_walk || grant_read || grant_write;
  assign grant_may_merge = (grant_write && write_may_merge) || (grant_tracker && tracker_may_merge);

  assign grant_line = grant_snoop ? snp_bank_op_i.line :
      (grant_tracker ? trk_bank_op_i.line : grant_stage.new_op.line);

  assign grant_set = grant_walk ? ctl_bank_walk_i.set : line_bank_set(grant_line);

  assign grant_row = grant_set[DATA_ROW_W-1:0];

  // Merge history for the row hazard
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      merge_valid_q1 <= 1'b0;
      merge_row_q1   <= '0;
      merge_valid_q2 <= 1'b0;
      merge_row_q2   <= '0;
    end else begin
      merge_valid_q1 <= grant_may_merge;
      merge_row_q1   <= grant_row;
      merge_valid_q2 <= merge_valid_q1;
      merge_row_q2   <= merge_row_q1;
    end
  end

  // Tag RAM, with a pending tag write in any slot that leaves the port free
  assign tag_write_fire  = tag_queue_head_valid && !grant_stage.reads_tags;
  assign tag_ram_enable  = grant_stage.reads_tags || tag_write_fire;
  assign tag_ram_address = tag_write_fire ? tag_queue_head_set : grant_set;

  chx_ram_sp #(
      .DEPTH(BANK_SETS),
      .WIDTH(TagWordWidth)
  ) u_tag_ram (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .enable_i    (tag_ram_enable),
      .write_i     (tag_write_fire),
      .address_i   (tag_ram_address),
      .write_data_i(tag_queue_head_word),
      .read_data_o (tag_ram_read_data)
  );

  chx_tag_pipe_tagq #(
      .DEPTH(TagQueueDepth)
  ) u_tag_queue (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .push_valid_i (tag_push_valid),
      .push_set_i   (tag_push_set),
      .push_word_i  (tag_push_word),
      .push_tag_i   (tag_push_tag),
      .push_way_i   (tag_push_way),
      .pop_i        (tag_write_fire),
      .head_valid_o (tag_queue_head_valid),
      .head_set_o   (tag_queue_head_set),
      .head_word_o  (tag_queue_head_word),
      .count_o      (tag_queue_count),
      .lookup_set_i (set_q2),
      .lookup_word_i(tag_ram_read_data),
      .lookup_word_o(tag_word_forwarded),
      .newest_word_o(tag_queue_newest_word)
  );

  // s2 and s3 control
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q2 <= 1'b0;
      valid_q3 <= 1'b0;
      push_hit_q3 <= 1'b0;
    end else begin
      valid_q2 <= grant_any;
      valid_q3 <= valid_q2;
      push_hit_q3 <= tag_push_valid && (tag_push_set == set_q2);
    end
  end

  // s2 and s3 payload
  always_ff @(posedge clk_i) begin
    if (grant_any) begin
      stage_q2 <= grant_stage;
      set_q2   <= grant_set;
      line_q2  <= grant_line;
    end
    if (valid_q2) begin
      stage_q3 <= stage_q2;
    end
    if (valid_q2 && stage_q2.reads_tags) begin
      tag_word_q3 <= tag_word_forwarded;
    end
    if (valid_q2 && stage_q2.write_class) begin
      wdb_word_q3 <= axi_bank_wdb_data_i;
    end
  end

  // Tracker lookup in s2
  assign bank_trk_lookup_valid_o = valid_q2 && !stage_q2.walk;
  assign bank_trk_lookup_line_o  = line_q2;

  // Way state and replacement
  chx_tag_pipe_state u_state (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .read_valid_i (valid_q2),
      .read_set_i   (set_q2),
      .state_o      (state_q3),
      .plru_o       (plru_q3),
      .write_valid_i(state_write_valid),
      .write_set_i  (state_write_set),
      .write_state_i(state_write),
      .write_plru_i (plru_write)
  );

  // Resolve
  chx_tag_pipe_resolve #(
      .BANK(BANK)
  ) u_resolve (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .cfg_i               (cfg_i),
      .op_valid_i          (valid_q3),
      .op_i                (stage_q3),
      .wdb_word_i          (wdb_word_q3),
      .tag_word_i          (push_hit_q3 ? tag_queue_newest_word : tag_word_q3),
      .state_i             (state_q3),
      .plru_i              (plru_q3),
      .trk_match_i         (trk_bank_match_i),
      .evb_dirty_i         (evb_bank_dirty_i),
      .evb_stale_i         (evb_bank_stale_i),
      .evict_token_valid_i (trk_bank_evict_token_valid_i),
      .evict_token_idx_i   (trk_bank_evict_token_idx_i),
      .vb_token_valid_i    (evb_bank_token_valid_i),
      .vb_token_idx_i      (evb_bank_token_idx_i),
      .walk_range_i        (ctl_bank_walk_range_i),
      .result_o            (bank_trk_result_o),
      .evict_token_take_o  (bank_trk_evict_token_take_o),
      .evb_alloc_valid_o   (bank_evb_alloc_valid_o),
      .evb_alloc_o         (bank_evb_alloc_o),
      .evb_snoop_valid_o   (bank_evb_snoop_valid_o),
      .evb_snoop_o         (bank_evb_snoop_o),
      .snoop_result_valid_o(snoop_result_valid),
      .snoop_result_o      (snoop_result),
      .state_write_valid_o (state_write_valid),
      .state_write_set_o   (state_write_set),
      .state_write_o       (state_write),
      .plru_write_o        (plru_write),
      .tag_push_valid_o    (tag_push_valid),
      .tag_push_set_o      (tag_push_set),
      .tag_push_word_o     (tag_push_word),
      .tag_push_tag_o      (tag_push_tag),
      .tag_push_way_o      (tag_push_way),
      .dat_cmd_o           (dat_cmd),
      .rdb_valid_o         (rdb_valid),
      .late_o              (late),
      .wr_done_valid_o     (wr_done_valid),
      .wr_done_o           (wr_done),
      .evb_data_valid_o    (evb_data_valid),
      .snoop_push_valid_o  (snoop_push_valid),
      .walk_done_valid_o   (walk_done_valid),
      .walk_retry_o        (walk_retry),
      .hold_valid_o        (hold_valid),
      .hold_set_o          (hold_set),
      .hold_word_o         (hold_word),
      .stat_o              (stat)
  );

  // s4 and s5 control
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dat_read_valid_q4     <= 1'b0;
      dat_write_valid_q4    <= 1'b0;
      dat_merge_valid_q4    <= 1'b0;
      rdb_valid_q4          <= 1'b0;
      evb_data_valid_q4     <= 1'b0;
      snoop_push_valid_q4   <= 1'b0;
      wr_done_valid_q4      <= 1'b0;
      snoop_result_valid_q4 <= 1'b0;
      walk_done_valid_q4    <= 1'b0;
      walk_retry_q4         <= 1'b0;
      stat_q4               <= '0;
      rdb_valid_q5          <= 1'b0;
      evb_data_valid_q5     <= 1'b0;
      snoop_push_valid_q5   <= 1'b0;
    end else begin
      dat_read_valid_q4     <= dat_cmd.read_valid;
      dat_write_valid_q4    <= dat_cmd.write_valid;
      dat_merge_valid_q4    <= dat_cmd.merge_valid;
      rdb_valid_q4          <= rdb_valid;
      evb_data_valid_q4     <= evb_data_valid;
      snoop_push_valid_q4   <= snoop_push_valid;
      wr_done_valid_q4      <= wr_done_valid;
      snoop_result_valid_q4 <= snoop_result_valid;
      walk_done_valid_q4    <= walk_done_valid;
      walk_retry_q4         <= walk_retry && walk_done_valid;
      stat_q4               <= stat;
      rdb_valid_q5          <= rdb_valid_q4;
      evb_data_valid_q5     <= evb_data_valid_q4;
      snoop_push_valid_q5   <= snoop_push_valid_q4;
    end
  end

  // s4 and s5 payload
  always_ff @(posedge clk_i) begin
    if (valid_q3) begin
      dat_cmd_q4      <= dat_cmd;
      late_q4         <= late;
      wr_done_q4      <= wr_done;
      snoop_result_q4 <= snoop_result;
    end
    if (rdb_valid_q4) begin
      fill_line_q5 <= late_q4.rdb_error ? '0 : dat_cmd_q4.write_data;
    end
    if (rdb_valid_q4 || evb_data_valid_q4 || snoop_push_valid_q4) begin
      late_q5 <= late_q4;
    end
  end

  always_comb begin
    bank_dat_cmd_o = dat_cmd_q4;
    bank_dat_cmd_o.read_valid = dat_read_valid_q4;
    bank_dat_cmd_o.write_valid = dat_write_valid_q4;
    bank_dat_cmd_o.merge_valid = dat_merge_valid_q4;
  end

  // s4 outputs
  assign bank_axi_wr_done_valid_o = wr_done_valid_q4;
  assign bank_axi_wr_done_o = wr_done_q4;
  assign bank_snp_result_valid_o = snoop_result_valid_q4;
  assign bank_snp_result_o = snoop_result_q4;
  assign bank_ctl_walk_done_valid_o = walk_done_valid_q4;
  assign bank_ctl_walk_retry_o = walk_retry_q4;
  assign bank_ctl_stat_o = stat_q4;

  // s5 outputs
  assign bank_axi_rdb_valid_o = rdb_valid_q5;
  assign bank_axi_rdb_o = '{
          slot: late_q5.rdb_slot,
          error: late_q5.rdb_error,
          data: late_q5.rdb_from_fill ? fill_line_q5 : dat_bank_rd_data_i
      };
  assign bank_evb_data_valid_o = evb_data_valid_q5;
  assign bank_evb_data_o = '{idx: late_q5.evb_data_idx, data: dat_bank_rd_data_i};

  // Snoop data queue
  assign snoop_push_data = '{
          idx: late_q5.snoop_push_idx,
          uqid: late_q5.snoop_push_uqid,
          bogus: late_q5.snoop_push_bogus,
          data: dat_bank_rd_data_i
      };

  chx_tag_pipe_snoop_queue #(
      .DEPTH(SNP_DATA_FIFO_DEPTH)
  ) u_snoop_data (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(snoop_push_valid_q5),
      .push_ready_o(snoop_push_ready),
      .push_data_i (snoop_push_data),
      .pop_valid_o (bank_hif_snp_data_valid_o),
      .pop_ready_i (hif_bank_snp_data_ready_i),
      .pop_data_o  (bank_hif_snp_data_o),
      .count_o     (snoop_queue_count)
  );

endmodule
