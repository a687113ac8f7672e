// Eviction engine

module chx_evict_engine
  import chx_pkg::*;
(
    input  logic                           clk_i,
    input  logic                           rst_ni,
    // Only the discard enable is used here
    /* verilator lint_off UNUSEDSIGNAL */
    input  cfg_t                           cfg_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic          [     BANKS-1:0] evb_bank_token_valid_o,
    output vb_idx_t       [     BANKS-1:0] evb_bank_token_idx_o,
    input  logic          [     BANKS-1:0] bank_evb_alloc_valid_i,
    input  vb_alloc_t     [     BANKS-1:0] bank_evb_alloc_i,
    input  logic          [     BANKS-1:0] bank_evb_data_valid_i,
    input  vb_data_t      [     BANKS-1:0] bank_evb_data_i,
    input  logic          [     BANKS-1:0] bank_evb_snoop_valid_i,
    input  vb_snoop_t     [     BANKS-1:0] bank_evb_snoop_i,
    output logic          [VB_ENTRIES-1:0] evb_bank_dirty_o,
    output logic          [VB_ENTRIES-1:0] evb_bank_stale_o,
    input  logic                           trk_evb_pull_valid_i,
    input  vb_pull_t                       trk_evb_pull_i,
    output logic                           evb_trk_done_valid_o,
    output trk_idx_t                       evb_trk_done_idx_o,
    output logic                           evb_hif_data_valid_o,
    output evb_d2h_data_t                  evb_hif_data_o,
    input  logic                           hif_evb_data_ready_i,
    input  logic                           ctl_evb_snapshot_i,
    output logic                           evb_ctl_busy_o,
    output violation_t                     evb_ctl_vio_o,
    output stat_events_t                   evb_ctl_stat_o
);

  localparam int unsigned BankEntryWidth = VB_IDX_W - 1;

  // Victim entries
  logic         [ VB_ENTRIES-1:0] entry_valid_q;
  logic         [ VB_ENTRIES-1:0] entry_dirty_q;
  logic         [ VB_ENTRIES-1:0] entry_stale_q;
  logic         [ VB_ENTRIES-1:0] entry_data_here_q;
  logic         [ VB_ENTRIES-1:0] entry_send_q;
  logic         [ VB_ENTRIES-1:0] entry_done_q;
  logic         [ VB_ENTRIES-1:0] entry_reported_q;
  trk_idx_t     [ VB_ENTRIES-1:0] entry_trk_idx_q;
  line_addr_t   [ VB_ENTRIES-1:0] entry_line_q;
  logic         [ VB_ENTRIES-1:0] entry_stale_d;
  logic         [ VB_ENTRIES-1:0] entry_retire;
  logic         [ VB_ENTRIES-1:0] entry_live;
  logic         [ VB_ENTRIES-1:0] token_onehot;
  logic         [ VB_ENTRIES-1:0] alloc_held_q;
  logic         [ VB_ENTRIES-1:0] evict_snap_q;

  // Snoops waiting for victim data, one slot a snoop engine entry
  logic         [SNP_ENTRIES-1:0] snoop_pending_q;
  vb_idx_t      [SNP_ENTRIES-1:0] snoop_vb_q;
  uqid_t        [SNP_ENTRIES-1:0] snoop_uqid_q;
  logic         [SNP_ENTRIES-1:0] snoop_request;
  logic         [SNP_ENTRIES-1:0] snoop_issue;
  logic         [SNP_ENTRIES-1:0] snoop_record;
  logic         [ VB_ENTRIES-1:0] entry_snoop_waiting;
  logic         [      BANKS-1:0] snoop_take_data;
  logic         [      BANKS-1:0] snoop_make_stale;

  // Per-cycle events decoded to entries
  logic         [ VB_ENTRIES-1:0] data_onehot;
  logic         [ VB_ENTRIES-1:0] snoop_onehot;
  logic         [ VB_ENTRIES-1:0] snoop_stale_onehot;
  logic         [ VB_ENTRIES-1:0] pull_onehot;
  logic         [ VB_ENTRIES-1:0] wb_issue;
  logic         [ VB_ENTRIES-1:0] wb_sent_onehot;
  logic                           wb_sent_valid;
  vb_idx_t                        wb_sent_idx;

  // Eviction answer
  vb_idx_t                        pull_idx;
  logic                           pull_dirty;
  logic                           pull_stale;
  logic                           pull_discard;
  logic                           pull_dirty_discard;

  // Completion
  logic                           done_found;
  vb_idx_t                        done_idx;
  logic         [ VB_ENTRIES-1:0] done_onehot;
  logic         [ VB_ENTRIES-1:0] done_report;

  violation_t                     vio_q;
  violation_t                     vio_d;
  stat_events_t                   stat_q;
  stat_events_t                   stat_d;

  // Offer each bank a free entry of its half
  for (genvar bank = 0; bank < BANKS; bank++) begin : g_token
    logic [VB_BANK_ENTRIES-1:0] half_free;
    logic [ BankEntryWidth-1:0] half_idx;

    assign half_free = ~entry_live[bank*VB_BANK_ENTRIES+:VB_BANK_ENTRIES];

    chx_find_first #(
        .N(VB_BANK_ENTRIES)
    ) u_free_first (
        .in_i    (half_free),
        .found_o (evb_bank_token_valid_o[bank]),
        .index_o (half_idx),
        .onehot_o(token_onehot[bank*VB_BANK_ENTRIES+:VB_BANK_ENTRIES])
    );

    assign evb_bank_token_idx_o[bank] = {1'(bank), half_idx};
  end

  // Classify each victim snoop by the flags the bank resolved it with
  for (genvar bank = 0; bank < BANKS; bank++) begin : g_snoop_class
    vb_idx_t victim;

    assign victim = bank_evb_snoop_i[bank].idx;

    // Dirty data leaves on every snoop until a snoop takes ownership or invalidates
    assign snoop_take_data[bank] = bank_evb_snoop_valid_i[bank] && entry_dirty_q[victim] &&
        !entry_stale_q[victim];
    assign snoop_make_stale[bank] = bank_evb_snoop_valid_i[bank] && !entry_stale_q[victim] &&
        (bank_evb_snoop_i[bank].opcode != SNP_CUR) &&
        (entry_dirty_q[victim] || bank_evb_snoop_i[bank].opcode != SNP_DATA);
  end

  // Decode bank events; a victim entry belongs to one bank, so at most one event of a kind hits it
  always_comb begin
    data_onehot = '0;
    snoop_onehot = '0;
    snoop_stale_onehot = '0;
    snoop_record = '0;
    for (int unsigned bank = 0; bank < BANKS; bank++) begin
      if (bank_evb_data_valid_i[bank]) begin
        data_onehot[bank_evb_data_i[bank].idx] = 1'b1;
      end
      if (bank_evb_snoop_valid_i[bank]) begin
        snoop_onehot[bank_evb_snoop_i[bank].idx] = 1'b1;
      end
      if (snoop_take_data[bank]) begin
        snoop_record[bank_evb_snoop_i[bank].snoop_idx] = 1'b1;
      end
      if (snoop_make_stale[bank]) begin
        snoop_stale_onehot[bank_evb_snoop_i[bank].idx] = 1'b1;
      end
    end
  end

  assign entry_live = entry_valid_q | alloc_held_q;
  assign entry_stale_d = entry_stale_q | snoop_stale_onehot;

  // Decide the eviction answer against the flags after this cycle's snoops
  assign pull_idx = trk_evb_pull_i.idx;
  assign pull_dirty = entry_dirty_q[pull_idx];
  assign pull_stale = entry_stale_d[pull_idx];
  assign pull_discard = trk_evb_pull_i.drop && cfg_i.discard_enable && (!pull_dirty || pull_stale);
  assign pull_dirty_discard = trk_evb_pull_i.drop && pull_dirty && !pull_stale;
  assign pull_onehot = trk_evb_pull_valid_i ? (VB_ENTRIES'(1) << pull_idx) : '0;

  assign wb_sent_onehot = wb_sent_valid ? (VB_ENTRIES'(1) << wb_sent_idx) : '0;

  // Report one finished eviction a cycle
  chx_find_first #(
      .N(VB_ENTRIES)
  ) u_done_first (
      .in_i    (entry_done_q),
      .found_o (done_found),
      .index_o (done_idx),
      .onehot_o(done_onehot)
  );

  assign done_report = done_found ? done_onehot : '0;
  assign evb_trk_done_valid_o = done_found;
  assign evb_trk_done_idx_o = entry_trk_idx_q[done_idx];

  // Victim entries with outstanding snoop reads
  always_comb begin
    entry_snoop_waiting = '0;
    for (int unsigned snoop = 0; snoop < SNP_ENTRIES; snoop++) begin
      if (snoop_pending_q[snoop]) begin
        entry_snoop_waiting[snoop_vb_q[snoop]] = 1'b1;
      end
    end
  end

  // Entry state
  for (genvar entry = 0; entry < VB_ENTRIES; entry++) begin : g_entry
    // Free an answered entry once its line is in and no snoop still has to read it
    // Its flags are cleared as well, because the next allocation is live a cycle before it reaches
    // the flops.
    assign entry_retire[entry] = entry_reported_q[entry] && entry_data_here_q[entry] &&
        !entry_snoop_waiting[entry] && !snoop_onehot[entry];

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        entry_valid_q[entry] <= 1'b0;
        entry_stale_q[entry] <= 1'b0;
        entry_data_here_q[entry] <= 1'b0;
        entry_send_q[entry] <= 1'b0;
        entry_done_q[entry] <= 1'b0;
        entry_reported_q[entry] <= 1'b0;
      end else if (entry_retire[entry]) begin
        entry_valid_q[entry] <= 1'b0;
        entry_stale_q[entry] <= 1'b0;
        entry_data_here_q[entry] <= 1'b0;
        entry_reported_q[entry] <= 1'b0;
      end else if (entry_live[entry]) begin
        entry_valid_q[entry] <= 1'b1;
        entry_stale_q[entry] <= entry_stale_d[entry];
        if (data_onehot[entry]) begin
          entry_data_here_q[entry] <= 1'b1;
        end
        if (pull_onehot[entry]) begin
          entry_send_q[entry] <= !pull_discard;
        end else if (wb_issue[entry]) begin
          entry_send_q[entry] <= 1'b0;
        end
        if ((pull_onehot[entry] && pull_discard) || wb_sent_onehot[entry]) begin
          entry_done_q[entry] <= 1'b1;
        end else if (done_report[entry]) begin
          entry_done_q[entry] <= 1'b0;
        end
        if (done_report[entry]) begin
          entry_reported_q[entry] <= 1'b1;
        end
      end
    end

    // Hold an allocation for a cycle, and load the offered entry's fields every cycle
    // The bank decides an eviction late in its resolve cycle, so the flags take it from a register
    // and the entry counts as live meanwhile. A bank allocates only the entry it is offered.
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        alloc_held_q[entry]  <= 1'b0;
        entry_dirty_q[entry] <= 1'b0;
        evict_snap_q[entry]  <= 1'b0;
      end else begin
        alloc_held_q[entry] <= token_onehot[entry] && bank_evb_alloc_valid_i[entry/VB_BANK_ENTRIES];

        // Keep the entries live at the drain snapshot until they free
        evict_snap_q[entry] <= (ctl_evb_snapshot_i ? entry_live[entry] : evict_snap_q[entry]) &&
            !entry_retire[entry];

        if (token_onehot[entry]) begin
          entry_dirty_q[entry] <= bank_evb_alloc_i[entry/VB_BANK_ENTRIES].dirty;
        end
      end
    end

    always_ff @(posedge clk_i) begin
      if (token_onehot[entry]) begin
        entry_line_q[entry] <= bank_evb_alloc_i[entry/VB_BANK_ENTRIES].line;
      end
      if (pull_onehot[entry]) begin
        entry_trk_idx_q[entry] <= trk_evb_pull_i.trk_idx;
      end else if (token_onehot[entry]) begin
        entry_trk_idx_q[entry] <= bank_evb_alloc_i[entry/VB_BANK_ENTRIES].trk_idx;
      end
    end
  end

  assign evb_bank_dirty_o = entry_dirty_q;
  assign evb_bank_stale_o = entry_stale_q;
  assign evb_ctl_busy_o   = |evict_snap_q;

  // Snoop reads wait for their victim line
  for (genvar snoop = 0; snoop < SNP_ENTRIES; snoop++) begin : g_snoop
    assign snoop_request[snoop] = snoop_pending_q[snoop] && entry_data_here_q[snoop_vb_q[snoop]];

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        snoop_pending_q[snoop] <= 1'b0;
      end else if (snoop_record[snoop]) begin
        snoop_pending_q[snoop] <= 1'b1;
      end else if (snoop_issue[snoop]) begin
        snoop_pending_q[snoop] <= 1'b0;
      end
    end

    always_ff @(posedge clk_i) begin
      for (int unsigned bank = 0; bank < BANKS; bank++) begin
        if (bank_evb_snoop_valid_i[bank] && bank_evb_snoop_i[bank].snoop_idx == snoop) begin
          snoop_vb_q[snoop]   <= bank_evb_snoop_i[bank].idx;
          snoop_uqid_q[snoop] <= bank_evb_snoop_i[bank].snoop_uqid;
        end
      end
    end
  end

  // Data sender
  chx_evict_engine_send u_send (
      .clk_i                (clk_i),
      .rst_ni               (rst_ni),
      .bank_evb_data_valid_i(bank_evb_data_valid_i),
      .bank_evb_data_i      (bank_evb_data_i),
      .wb_request_i         (entry_send_q & entry_data_here_q),
      .wb_tag_i             (entry_trk_idx_q),
      .wb_bogus_i           (entry_stale_d),
      .snoop_request_i      (snoop_request),
      .snoop_vb_i           (snoop_vb_q),
      .snoop_uqid_i         (snoop_uqid_q),
      .wb_issue_o           (wb_issue),
      .snoop_issue_o        (snoop_issue),
      .wb_sent_valid_o      (wb_sent_valid),
      .wb_sent_idx_o        (wb_sent_idx),
      .evb_hif_data_valid_o (evb_hif_data_valid_o),
      .evb_hif_data_o       (evb_hif_data_o),
      .hif_evb_data_ready_i (hif_evb_data_ready_i)
  );

  // Report a discard of dirty data that no snoop took, and count honoured discards
  always_comb begin
    vio_d  = '0;
    stat_d = '0;
    if (trk_evb_pull_valid_i) begin
      if (pull_dirty_discard) begin
        vio_d.valid = 1'b1;
        vio_d.kind = VIO_DIRTY_DISCARD;
        vio_d.channel = CH_H2D_RSP;
        vio_d.opcode = 4'(H2D_GO_WRITE_DROP);
        vio_d.tag = UQID_W'(trk_evb_pull_i.trk_idx);
        vio_d.line_valid = 1'b1;
        vio_d.line = entry_line_q[pull_idx];
      end
      stat_d[STAT_DISCARD] = pull_discard;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      vio_q  <= '0;
      stat_q <= '0;
    end else begin
      vio_q  <= vio_d;
      stat_q <= stat_d;
    end
  end

  assign evb_ctl_vio_o  = vio_q;
  assign evb_ctl_stat_o = stat_q;

endmodule
