// Snoop engine

module chx_snoop_engine
  import chx_pkg::*;
#(
    parameter int unsigned ENTRIES = SNP_ENTRIES
) (
    input  logic                     clk_i,
    input  logic                     rst_ni,
    input  logic                     hif_snp_req_valid_i,
    input  h2d_req_t                 hif_snp_req_i,
    input  snp_age_t                 hif_snp_req_age_i,
    output logic                     snp_hif_req_ready_o,
    output logic                     snp_hif_req_credit_o,
    output logic         [BANKS-1:0] snp_bank_valid_o,
    output snp_op_t      [BANKS-1:0] snp_bank_op_o,
    input  logic         [BANKS-1:0] bank_snp_ready_i,
    input  logic         [BANKS-1:0] bank_snp_result_valid_i,
    input  snp_result_t  [BANKS-1:0] bank_snp_result_i,
    output logic                     snp_hif_rsp_valid_o,
    output d2h_rsp_t                 snp_hif_rsp_o,
    input  logic                     hif_snp_rsp_ready_i,
    input  logic                     hif_snp_data_sent_valid_i,
    input  snp_idx_t                 hif_snp_data_sent_idx_i,
    input  snoop_grant_t             trk_snp_grant_i,
    input  logic         [BANKS-1:0] trk_snp_link_valid_i,
    input  snp_link_t    [BANKS-1:0] trk_snp_link_i,
    input  snp_idx_t     [BANKS-1:0] trk_snp_next_idx_i,
    output snp_head_t    [BANKS-1:0] snp_trk_next_o,
    input  logic         [BANKS-1:0] trk_snp_done_valid_i,
    input  snp_idx_t     [BANKS-1:0] trk_snp_done_idx_i,
    input  logic         [BANKS-1:0] trk_snp_fill_valid_i,
    input  trk_idx_t     [BANKS-1:0] trk_snp_fill_idx_i,
    output logic                     snp_ctl_latency_valid_o,
    output logic         [      7:0] snp_ctl_latency_o,
    output violation_t               snp_ctl_vio_o,
    output stat_events_t             snp_ctl_stat_o
);

  localparam int unsigned LatencyWidth = SNP_AGE_W;
  localparam logic [LatencyWidth-1:0] LatencyMax = '1;
  localparam int unsigned PortCycles = 2;
  localparam int unsigned CreditCountWidth = $clog2(ENTRIES + 1);
  localparam logic [1:0] OpcodeUnknown = 2'd3;

  // Entry table
  logic            [         ENTRIES-1:0]                   entry_valid_q;
  logic            [         ENTRIES-1:0]                   entry_answered_q;
  logic            [         ENTRIES-1:0]                   entry_data_wait_q;
  logic            [         ENTRIES-1:0]                   entry_data_sent_q;
  logic            [         ENTRIES-1:0][LatencyWidth-1:0] entry_age_q;
  line_addr_t      [         ENTRIES-1:0]                   entry_line_q;
  htx_t            [         ENTRIES-1:0]                   entry_htx_q;
  uqid_t           [         ENTRIES-1:0]                   entry_uqid_q;
  snp_opcode_e     [         ENTRIES-1:0]                   entry_opcode_q;
  logic            [         ENTRIES-1:0]                   entry_deferred_q;
  logic            [         ENTRIES-1:0]                   entry_performed_q;
  logic            [         ENTRIES-1:0]                   entry_fold_q;
  trk_idx_t        [         ENTRIES-1:0]                   entry_owner_q;
  // Whether an entry has a successor is read by the bound checker only
  /* verilator lint_off UNUSEDSIGNAL */
  logic            [         ENTRIES-1:0]                   entry_linked_q;
  /* verilator lint_on UNUSEDSIGNAL */
  snp_idx_t        [         ENTRIES-1:0]                   entry_next_q;
  snp_action_t     [         ENTRIES-1:0]                   entry_action_q;
  snp_op_t         [         ENTRIES-1:0]                   entry_op;
  logic            [         ENTRIES-1:0]                   entry_open;

  // Acceptance
  logic                                                     free_found;
  snp_idx_t                                                 free_idx;
  logic            [         ENTRIES-1:0]                   free_onehot;
  logic                                                     accept_allow;
  logic                                                     accept;
  logic            [         ENTRIES-1:0]                   accept_onehot;
  snp_opcode_e                                              accept_opcode;
  snp_op_t                                                  accept_op;
  logic            [           BANKS-1:0]                   accept_bank;
  logic            [      LatencyWidth:0]                   accept_age_sum;
  logic            [    LatencyWidth-1:0]                   accept_age;

  // Results, responses and data
  logic            [         ENTRIES-1:0]                   result_data_onehot;
  logic            [         ENTRIES-1:0]                   result_deferred_onehot;
  logic            [         ENTRIES-1:0]                   performed_onehot;
  snp_idx_t        [           BANKS-1:0]                   result_idx;
  d2h_rsp_opcode_e [           BANKS-1:0]                   result_opcode;
  logic                                                     rsp_valid;
  snp_idx_t                                                 rsp_idx;
  d2h_rsp_opcode_e                                          rsp_opcode;
  logic                                                     rsp_fire;
  logic            [         ENTRIES-1:0]                   rsp_onehot;
  logic            [         ENTRIES-1:0]                   data_sent_onehot;
  logic            [         ENTRIES-1:0]                   entry_retire;

  // Credits of freed entries
  logic            [CreditCountWidth-1:0]                   retire_count;
  logic            [CreditCountWidth-1:0]                   credit_total;
  logic            [CreditCountWidth-1:0]                   credit_pending_q;
  logic                                                     credit_valid_q;

  // Outputs to control
  logic                                                     latency_valid_q;
  logic            [    LatencyWidth-1:0]                   latency_q;
  stat_events_t                                             stat_q;
  stat_events_t                                             stat_d;

  // Pick a free entry
  chx_find_first #(
      .N(ENTRIES)
  ) u_free_first (
      .in_i    (~entry_valid_q),
      .found_o (free_found),
      .index_o (free_idx),
      .onehot_o(free_onehot)
  );

  assign snp_hif_req_ready_o = free_found && accept_allow;
  assign accept = hif_snp_req_valid_i && snp_hif_req_ready_o;
  assign accept_onehot = accept ? free_onehot : '0;

  // An unknown opcode is handled as SnpInv
  assign accept_opcode = (hif_snp_req_i.opcode == OpcodeUnknown) ? SNP_INV :
      snp_opcode_e'(hif_snp_req_i.opcode);

  // Start the age at the port figure: the wait in the ingress FIFO, plus the cycle of acceptance
  // on h2d_req and the cycle the response spends in the host interface register
  assign accept_age_sum = (LatencyWidth + 1)'(hif_snp_req_age_i) + (LatencyWidth + 1)'(PortCycles);
  assign accept_age = accept_age_sum[LatencyWidth] ? LatencyMax : accept_age_sum[LatencyWidth-1:0];

  assign accept_op.idx = free_idx;
  assign accept_op.opcode = accept_opcode;
  assign accept_op.uqid = hif_snp_req_i.uqid;
  assign accept_op.line = hif_snp_req_i.line;

  // Decode results, responses and sent data to entries
  for (genvar bank = 0; bank < BANKS; bank++) begin : g_result
    assign result_idx[bank] = bank_snp_result_i[bank].idx;
    assign result_opcode[bank] = bank_snp_result_i[bank].opcode;
  end

  always_comb begin
    result_data_onehot = '0;
    result_deferred_onehot = '0;
    performed_onehot = '0;
    for (int unsigned bank = 0; bank < BANKS; bank++) begin
      if (bank_snp_result_valid_i[bank]) begin
        if (bank_snp_result_i[bank].data_src != SNP_DATA_NONE) begin
          result_data_onehot[bank_snp_result_i[bank].idx] = 1'b1;
        end
        if (bank_snp_result_i[bank].deferred) begin
          result_deferred_onehot[bank_snp_result_i[bank].idx] = 1'b1;
        end
      end
      if (trk_snp_done_valid_i[bank]) begin
        performed_onehot[trk_snp_done_idx_i[bank]] = 1'b1;
      end
      if (trk_snp_link_valid_i[bank] && trk_snp_link_i[bank].complete) begin
        performed_onehot[trk_snp_link_i[bank].idx] = 1'b1;
      end
      for (int unsigned entry = 0; entry < ENTRIES; entry++) begin
        if (trk_snp_fill_valid_i[bank] && entry_valid_q[entry] && entry_fold_q[entry] &&
            !entry_performed_q[entry] && (entry_owner_q[entry] == trk_snp_fill_idx_i[bank])) begin
          performed_onehot[entry] = 1'b1;
        end
      end
    end
  end

  assign rsp_fire = rsp_valid && hif_snp_rsp_ready_i;

  always_comb begin
    rsp_onehot = '0;
    data_sent_onehot = '0;
    rsp_onehot[rsp_idx] = rsp_fire;
    data_sent_onehot[hif_snp_data_sent_idx_i] = hif_snp_data_sent_valid_i;
  end

  // An entry retires once its response has left, any data has been sent and any deferred action
  // has been performed, in any order
  for (genvar entry = 0; entry < ENTRIES; entry++) begin : g_entry
    logic answered;
    logic data_wait;
    logic data_sent;
    logic deferred;
    logic performed;

    assign answered = entry_answered_q[entry] || rsp_onehot[entry];
    assign data_wait = entry_data_wait_q[entry] || result_data_onehot[entry];
    assign data_sent = entry_data_sent_q[entry] || data_sent_onehot[entry];
    assign deferred = entry_deferred_q[entry] || result_deferred_onehot[entry];
    assign performed = entry_performed_q[entry] || performed_onehot[entry];
    assign entry_retire[entry] = entry_valid_q[entry] && answered && (!data_wait || data_sent) &&
        (!deferred || performed);
    assign entry_open[entry] = entry_valid_q[entry] && !entry_answered_q[entry];

    // Track the entry status
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        entry_valid_q[entry] <= 1'b0;
        entry_answered_q[entry] <= 1'b0;
        entry_data_wait_q[entry] <= 1'b0;
        entry_data_sent_q[entry] <= 1'b0;
        entry_deferred_q[entry] <= 1'b0;
        entry_performed_q[entry] <= 1'b0;
        entry_age_q[entry] <= '0;
      end else if (accept_onehot[entry]) begin
        entry_valid_q[entry] <= 1'b1;
        entry_answered_q[entry] <= 1'b0;
        entry_data_wait_q[entry] <= 1'b0;
        entry_data_sent_q[entry] <= 1'b0;
        entry_deferred_q[entry] <= 1'b0;
        entry_performed_q[entry] <= 1'b0;
        entry_age_q[entry] <= accept_age;
      end else if (entry_retire[entry]) begin
        entry_valid_q[entry] <= 1'b0;
        entry_answered_q[entry] <= 1'b0;
        entry_data_wait_q[entry] <= 1'b0;
        entry_data_sent_q[entry] <= 1'b0;
        entry_deferred_q[entry] <= 1'b0;
        entry_performed_q[entry] <= 1'b0;
      end else if (entry_valid_q[entry]) begin
        entry_answered_q[entry]  <= answered;
        entry_data_wait_q[entry] <= data_wait;
        entry_data_sent_q[entry] <= data_sent;
        entry_deferred_q[entry]  <= deferred;
        entry_performed_q[entry] <= performed;
        if (!entry_answered_q[entry] && entry_age_q[entry] != LatencyMax) begin
          entry_age_q[entry] <= entry_age_q[entry] + 1'b1;
        end
      end
    end

    // Keep the deferred action and the link to the next snoop of the list, or the entry whose
    // fill performs a folded snoop; a new snoop starts with neither
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        entry_linked_q[entry] <= 1'b0;
        entry_next_q[entry]   <= '0;
        entry_fold_q[entry]   <= 1'b0;
        entry_owner_q[entry]  <= '0;
      end else if (accept_onehot[entry]) begin
        entry_linked_q[entry] <= 1'b0;
        entry_next_q[entry]   <= '0;
        entry_fold_q[entry]   <= 1'b0;
        entry_owner_q[entry]  <= '0;
      end else begin
        for (int unsigned bank = 0; bank < BANKS; bank++) begin
          if (trk_snp_link_valid_i[bank] && trk_snp_link_i[bank].fold &&
              (trk_snp_link_i[bank].idx == snp_idx_t'(entry))) begin
            entry_fold_q[entry]  <= 1'b1;
            entry_owner_q[entry] <= trk_snp_link_i[bank].owner;
          end
          if (trk_snp_link_valid_i[bank] && trk_snp_link_i[bank].prev_valid &&
              (trk_snp_link_i[bank].prev == snp_idx_t'(entry))) begin
            entry_linked_q[entry] <= 1'b1;
            entry_next_q[entry]   <= trk_snp_link_i[bank].idx;
          end
        end
      end
    end

    always_ff @(posedge clk_i) begin
      for (int unsigned bank = 0; bank < BANKS; bank++) begin
        if (trk_snp_link_valid_i[bank] && (trk_snp_link_i[bank].idx == snp_idx_t'(entry))) begin
          entry_action_q[entry] <= trk_snp_link_i[bank].action;
        end
      end
    end

    // Store the snoop
    always_ff @(posedge clk_i) begin
      if (accept_onehot[entry]) begin
        entry_line_q[entry] <= hif_snp_req_i.line;
        entry_htx_q[entry] <= hif_snp_req_i.htx;
        entry_uqid_q[entry] <= hif_snp_req_i.uqid;
        entry_opcode_q[entry] <= accept_opcode;
      end
    end

    assign entry_op[entry].idx = snp_idx_t'(entry);
    assign entry_op[entry].opcode = entry_opcode_q[entry];
    assign entry_op[entry].uqid = entry_uqid_q[entry];
    assign entry_op[entry].line = entry_line_q[entry];
  end

  // Read the successor of a snoop that has just left its list, through a register
  for (genvar bank = 0; bank < BANKS; bank++) begin : g_next
    snp_idx_t  next_idx;
    snp_head_t next_q;

    assign next_idx = entry_next_q[trk_snp_next_idx_i[bank]];

    always_ff @(posedge clk_i) begin
      next_q.idx <= next_idx;
      next_q.opcode <= entry_opcode_q[next_idx];
      next_q.uqid <= entry_uqid_q[next_idx];
      next_q.action <= entry_action_q[next_idx];
    end

    assign snp_trk_next_o[bank] = next_q;
  end

  // Return one snoop credit a cycle for each freed entry
  always_comb begin
    retire_count = '0;
    for (int unsigned entry = 0; entry < ENTRIES; entry++) begin
      retire_count = retire_count + CreditCountWidth'(entry_retire[entry]);
    end
  end

  assign credit_total = credit_pending_q + retire_count;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      credit_pending_q <= '0;
      credit_valid_q   <= 1'b0;
    end else begin
      credit_valid_q <= (credit_total != '0);
      if (credit_total != '0) begin
        credit_pending_q <= credit_total - 1'b1;
      end
    end
  end

  assign snp_hif_req_credit_o = credit_valid_q;

  // Queue each snoop to its bank in arrival order
  for (genvar bank = 0; bank < BANKS; bank++) begin : g_dispatch
    assign accept_bank[bank] = accept && (line_bank(hif_snp_req_i.line) == 1'(bank));

    chx_snoop_engine_dispatch #(
        .ENTRIES(ENTRIES)
    ) u_dispatch (
        .clk_i           (clk_i),
        .rst_ni          (rst_ni),
        .accept_valid_i  (accept_bank[bank]),
        .accept_op_i     (accept_op),
        .entry_op_i      (entry_op),
        .snp_bank_valid_o(snp_bank_valid_o[bank]),
        .snp_bank_op_o   (snp_bank_op_o[bank]),
        .bank_snp_ready_i(bank_snp_ready_i[bank])
    );
  end

  // Responses in acceptance order
  chx_snoop_engine_rsp #(
      .ENTRIES(ENTRIES)
  ) u_rsp (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .accept_valid_i (accept),
      .accept_idx_i   (free_idx),
      .result_valid_i (bank_snp_result_valid_i),
      .result_idx_i   (result_idx),
      .result_opcode_i(result_opcode),
      .rsp_valid_o    (rsp_valid),
      .rsp_idx_o      (rsp_idx),
      .rsp_opcode_o   (rsp_opcode),
      .rsp_ready_i    (hif_snp_rsp_ready_i)
  );

  assign snp_hif_rsp_valid_o  = rsp_valid;
  assign snp_hif_rsp_o.opcode = rsp_opcode;
  assign snp_hif_rsp_o.uqid   = entry_uqid_q[rsp_idx];

  // Snoop rules
  chx_snoop_engine_rules #(
      .ENTRIES(ENTRIES)
  ) u_rules (
      .clk_i                (clk_i),
      .rst_ni               (rst_ni),
      .accept_valid_i       (accept),
      .accept_req_i         (hif_snp_req_i),
      .entry_open_i         (entry_open),
      .entry_line_i         (entry_line_q),
      .entry_htx_i          (entry_htx_q),
      .entry_uqid_i         (entry_uqid_q),
      .trk_snp_grant_i      (trk_snp_grant_i),
      .accept_allow_o       (accept_allow),
      .snp_ctl_vio_o        (snp_ctl_vio_o)
  );

  // Count accepted snoops by opcode
  always_comb begin
    stat_d = '0;
    if (accept) begin
      case (accept_opcode)
        SNP_DATA: stat_d[STAT_SNOOP_DATA] = 1'b1;
        SNP_CUR:  stat_d[STAT_SNOOP_CUR] = 1'b1;
        default:  stat_d[STAT_SNOOP_INV] = 1'b1;
      endcase
    end
  end

  // Report latency as each response leaves
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      latency_valid_q <= 1'b0;
      latency_q <= '0;
      stat_q <= '0;
    end else begin
      latency_valid_q <= rsp_fire;
      if (rsp_fire) begin
        latency_q <= entry_age_q[rsp_idx];
      end
      stat_q <= stat_d;
    end
  end

  assign snp_ctl_latency_valid_o = latency_valid_q;
  assign snp_ctl_latency_o = latency_q;
  assign snp_ctl_stat_o = stat_q;

endmodule
