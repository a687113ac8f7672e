// Tracker host answers applied or reported

module chx_tracker_props
  import chx_pkg::*;
#(
    parameter int unsigned ENTRIES = 4,
    localparam int unsigned IndexWidth = $clog2(ENTRIES)
) (
    input logic                                 clk_i,
    input logic                                 rst_ni,
    input logic            [       BANKS-1:0]   bank_trk_token_take_i,
    input logic            [       BANKS-1:0]   bank_trk_evict_token_take_i,
    input logic            [       BANKS-1:0]   bank_trk_lookup_valid_i,
    input line_addr_t      [       BANKS-1:0]   bank_trk_lookup_line_i,
    input rsv_trk_t        [       BANKS-1:0]   bank_trk_result_i,
    input logic            [       BANKS-1:0]   bank_trk_op_ready_i,
    input logic                                 hif_trk_rsp_valid_i,
    input logic            [             1:0]   rsp_opcode_i,
    input logic            [             2:0]   rsp_state_i,
    input logic            [  IndexWidth-1:0]   rsp_cqid_i,
    input logic                                 hif_trk_data_valid_i,
    input logic            [  IndexWidth-1:0]   data_cqid_i,
    input fill_idx_t                            hif_trk_data_slot_i,
    input logic                                 hif_trk_req_ready_i,
    input logic                                 evb_trk_done_valid_i,
    input trk_idx_t                             evb_trk_done_idx_i,
    input logic                                 axi_trk_pull_ready_i,
    input logic                                 axi_trk_pull_done_valid_i,
    input trk_idx_t                             axi_trk_pull_done_idx_i,
    input snp_head_t       [       BANKS-1:0]   snp_trk_next_i,
    input logic                                 ctl_trk_drain_active_i,
    input line_range_t     [             1:0]   ctl_trk_drain_range_i
);

  h2d_rsp_t   rsp;
  trk_idx_t   data_cqid;
  violation_t vio_unused;

  assign rsp = '{opcode: rsp_opcode_i, state: rsp_state_i, cqid: trk_idx_t'(rsp_cqid_i)};
  assign data_cqid = trk_idx_t'(data_cqid_i);

  chx_tracker #(
      .ENTRIES      (ENTRIES),
      .EVICT_RESERVE(1),
      .SNOOPS       (2)
  ) dut (
      .clk_i                       (clk_i),
      .rst_ni                      (rst_ni),
      .trk_bank_token_valid_o      (),
      .trk_bank_token_idx_o        (),
      .bank_trk_token_take_i       (bank_trk_token_take_i),
      .trk_bank_evict_token_valid_o(),
      .trk_bank_evict_token_idx_o  (),
      .bank_trk_evict_token_take_i (bank_trk_evict_token_take_i),
      .bank_trk_lookup_valid_i     (bank_trk_lookup_valid_i),
      .bank_trk_lookup_line_i      (bank_trk_lookup_line_i),
      .trk_bank_match_o            (),
      .bank_trk_result_i           (bank_trk_result_i),
      .trk_bank_op_valid_o         (),
      .trk_bank_op_o               (),
      .bank_trk_op_ready_i         (bank_trk_op_ready_i),
      .hif_trk_rsp_valid_i         (hif_trk_rsp_valid_i),
      .hif_trk_rsp_i               (rsp),
      .hif_trk_data_valid_i        (hif_trk_data_valid_i),
      .hif_trk_data_cqid_i         (data_cqid),
      .hif_trk_data_slot_i         (hif_trk_data_slot_i),
      .trk_hif_fill_read_valid_o   (),
      .trk_hif_fill_read_slot_o    (),
      .hif_trk_fill_data_i         ('0),
      .trk_hif_fill_free_valid_o   (),
      .trk_hif_fill_free_slot_o    (),
      .trk_hif_req_valid_o         (),
      .trk_hif_req_o               (),
      .hif_trk_req_ready_i         (hif_trk_req_ready_i),
      .trk_evb_pull_valid_o        (),
      .trk_evb_pull_o              (),
      .evb_trk_done_valid_i        (evb_trk_done_valid_i),
      .evb_trk_done_idx_i          (evb_trk_done_idx_i),
      .trk_axi_pull_valid_o        (),
      .trk_axi_pull_o              (),
      .axi_trk_pull_ready_i        (axi_trk_pull_ready_i),
      .axi_trk_pull_done_valid_i   (axi_trk_pull_done_valid_i),
      .axi_trk_pull_done_idx_i     (axi_trk_pull_done_idx_i),
      .trk_snp_grant_o             (),
      .trk_snp_link_valid_o        (),
      .trk_snp_link_o              (),
      .trk_snp_next_idx_o          (),
      .snp_trk_next_i              (snp_trk_next_i),
      .trk_snp_done_valid_o        (),
      .trk_snp_done_idx_o          (),
      .trk_snp_fill_valid_o        (),
      .trk_snp_fill_idx_o          (),
      .ctl_trk_drain_active_i      (ctl_trk_drain_active_i),
      .ctl_trk_drain_range_i       (ctl_trk_drain_range_i),
      .ctl_trk_snapshot_i          (1'b0),
      .trk_ctl_range_busy_o        (),
      .trk_ctl_evict_busy_o        (),
      .trk_ctl_vio_o               (vio_unused),
      .trk_ctl_stat_o              ()
  );

  // Start in reset
  logic start_q = 1'b1;

  always_ff @(posedge clk_i) begin
    start_q <= 1'b0;
  end

  always_comb begin
    if (start_q) begin
      assume (!rst_ni);
    end
  end

  // Classify this cycle's answers against the entries they name
  logic                  rsp_live;
  logic                  data_live;
  logic                  rsp_applied;
  logic                  rsp_live_q;
  logic                  data_live_q;
  logic [IndexWidth-1:0] rsp_cqid_q;
  logic [IndexWidth-1:0] data_cqid_q;
  trk_kind_e             rsp_kind_q;
  logic                  running_q;

  assign rsp_live = hif_trk_rsp_valid_i && dut.entry_response_wait[rsp_cqid_i];
  assign data_live = hif_trk_data_valid_i && dut.entry_data_wait[data_cqid_i];
  assign rsp_applied = dut.host_grant || dut.host_evict_pull || dut.host_evict_complete ||
      dut.host_write_pull;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      running_q   <= 1'b0;
      rsp_live_q  <= 1'b0;
      data_live_q <= 1'b0;
      rsp_cqid_q  <= '0;
      data_cqid_q <= '0;
      rsp_kind_q  <= TRK_READ;
    end else begin
      running_q   <= 1'b1;
      rsp_live_q  <= rsp_live;
      data_live_q <= data_live;
      rsp_cqid_q  <= rsp_cqid_i;
      data_cqid_q <= data_cqid_i;
      rsp_kind_q  <= dut.entry_kind[rsp_cqid_i];
    end
  end

  // The eviction engine and the accelerator port report a done only after the pull that an
  // answer starts, so never in the cycle of that answer
  always_comb begin
    if (rst_ni && rsp_live) begin
      assume (!(evb_trk_done_valid_i && (evb_trk_done_idx_i == trk_idx_t'(rsp_cqid_i))));
      assume (!(axi_trk_pull_done_valid_i && (axi_trk_pull_done_idx_i == trk_idx_t'(rsp_cqid_i))));
    end
  end

  // Entry state of the previous cycle, for the CAM proof's view of the entries
  logic       [ENTRIES-1:0] entry_valid_q;
  line_addr_t [ENTRIES-1:0] entry_line_q;
  logic       [ENTRIES-1:0] entry_settle_q;
  logic       [ENTRIES-1:0] entry_hold_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      entry_valid_q  <= '0;
      entry_line_q   <= '0;
      entry_settle_q <= '0;
      entry_hold_q   <= '0;
    end else begin
      entry_valid_q  <= dut.entry_valid[ENTRIES-1:0];
      entry_line_q   <= dut.entry_line[ENTRIES-1:0];
      entry_settle_q <= dut.entry_settle[ENTRIES-1:0];
      entry_hold_q   <= dut.entry_hold[ENTRIES-1:0];
    end
  end

  // An entry starts and changes its line only by a result that names it, and an entry that a
  // lookup holds is not freed
  always_comb begin
    if (rst_ni && running_q) begin
      for (int unsigned entry = 0; entry < ENTRIES; entry++) begin
        if (dut.entry_valid[entry] && !entry_valid_q[entry]) begin
          assert (entry_settle_q[entry]);
        end
        if (dut.entry_valid[entry] && entry_valid_q[entry] &&
            (dut.entry_line[entry] != entry_line_q[entry])) begin
          assert (entry_settle_q[entry]);
        end
        if (entry_valid_q[entry] && !dut.entry_valid[entry]) begin
          assert (!entry_hold_q[entry]);
        end
      end
    end
  end

  always_comb begin
    if (rst_ni) begin
      // An answer that names a waiting entry is applied to that entry, exactly once
      if (rsp_live) begin
        assert (rsp_applied);
        assert ($countones({dut.host_grant, dut.host_evict_pull, dut.host_evict_complete,
                            dut.host_write_pull}) == 1);
        assert (dut.rsp_idx == trk_idx_t'(rsp_cqid_i));
        assert (!dut.rsp_vio.valid || (dut.rsp_vio.kind != VIO_NO_ENTRY));
      end
      if (data_live) begin
        assert (dut.data_apply && !dut.data_drop);
        assert (!dut.data_vio.valid);
      end

      // One that names no waiting entry is reported and applied to none
      if (hif_trk_rsp_valid_i && !rsp_live) begin
        assert (!rsp_applied);
        assert (dut.rsp_vio.valid && (dut.rsp_vio.kind == VIO_NO_ENTRY));
      end
      if (hif_trk_data_valid_i && !data_live) begin
        assert (!dut.data_apply && dut.data_drop);
        assert (dut.data_vio.valid && (dut.data_vio.kind == VIO_NO_ENTRY));
      end

      // The entry has taken the answer in the next cycle
      if (running_q && rsp_live_q) begin
        assert (!dut.entry_response_wait[rsp_cqid_q]);
        if (rsp_kind_q inside {TRK_READ, TRK_OWN, TRK_UPGRADE, TRK_WRINV}) begin
          assert (dut.entry_granted[rsp_cqid_q]);
        end
      end
      if (running_q && data_live_q) begin
        assert (dut.entry_data_held[data_cqid_q] && !dut.entry_data_wait[data_cqid_q]);
      end
    end
  end

  // Reach a grant, a data message, a pull and both answers to one entry in one cycle
  always_comb begin
    if (rst_ni) begin
      cover (rsp_live && dut.host_grant);
      cover (rsp_live && dut.host_write_pull);
      cover (rsp_live && dut.host_evict_complete);
      cover (data_live && rsp_live && (data_cqid_i == rsp_cqid_i));
      cover (hif_trk_data_valid_i && !data_live);
    end
  end

endmodule
