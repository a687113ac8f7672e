// Eviction engine against its mutated copy

module chx_evict_engine_miter
  import chx_pkg::*;
(
    input logic                       clk_i,
    input logic                       rst_ni,
    input cfg_t                       cfg_i,
    input logic      [     BANKS-1:0] bank_evb_alloc_valid_i,
    input vb_alloc_t [     BANKS-1:0] bank_evb_alloc_i,
    input logic      [     BANKS-1:0] bank_evb_data_valid_i,
    input vb_data_t  [     BANKS-1:0] bank_evb_data_i,
    input logic      [     BANKS-1:0] bank_evb_snoop_valid_i,
    input vb_snoop_t [     BANKS-1:0] bank_evb_snoop_i,
    input logic                       trk_evb_pull_valid_i,
    input vb_pull_t                   trk_evb_pull_i,
    input logic                       hif_evb_data_ready_i,
    input logic                       ctl_evb_snapshot_i
);

  typedef struct packed {
    logic [BANKS-1:0] token_valid;
    vb_idx_t [BANKS-1:0] token_idx;
    logic [VB_ENTRIES-1:0] dirty;
    logic [VB_ENTRIES-1:0] stale;
    logic done_valid;
    trk_idx_t done_idx;
    logic data_valid;
    evb_d2h_data_t data;
    logic busy;
    violation_t vio;
    stat_events_t stat;
  } outputs_t;

  outputs_t gold;
  outputs_t gate;
  logic start_q = 1'b1;
  logic [VB_ENTRIES-1:0] allocated_q;

  chx_evict_engine u_gold (
      .*,
      .evb_bank_token_valid_o(gold.token_valid),
      .evb_bank_token_idx_o  (gold.token_idx),
      .evb_bank_dirty_o      (gold.dirty),
      .evb_bank_stale_o      (gold.stale),
      .evb_trk_done_valid_o  (gold.done_valid),
      .evb_trk_done_idx_o    (gold.done_idx),
      .evb_hif_data_valid_o  (gold.data_valid),
      .evb_hif_data_o        (gold.data),
      .evb_ctl_busy_o        (gold.busy),
      .evb_ctl_vio_o         (gold.vio),
      .evb_ctl_stat_o        (gold.stat)
  );

  chx_evict_engine_mutant u_gate (
      .*,
      .evb_bank_token_valid_o(gate.token_valid),
      .evb_bank_token_idx_o  (gate.token_idx),
      .evb_bank_dirty_o      (gate.dirty),
      .evb_bank_stale_o      (gate.stale),
      .evb_trk_done_valid_o  (gate.done_valid),
      .evb_trk_done_idx_o    (gate.done_idx),
      .evb_hif_data_valid_o  (gate.data_valid),
      .evb_hif_data_o        (gate.data),
      .evb_ctl_busy_o        (gate.busy),
      .evb_ctl_vio_o         (gate.vio),
      .evb_ctl_stat_o        (gate.stat)
  );

  // Start in reset
  always_ff @(posedge clk_i) begin
    start_q <= 1'b0;
  end

  // Entries allocated since reset
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      allocated_q <= '0;
    end else begin
      for (int unsigned bank = 0; bank < BANKS; bank++) begin
        if (bank_evb_alloc_valid_i[bank]) begin
          allocated_q[bank_evb_alloc_i[bank].idx] <= 1'b1;
        end
      end
    end
  end

  // Victim snoops name allocated entries only, as a_snoop_live asserts in simulation
  always_comb begin
    if (start_q) begin
      assume (!rst_ni);
    end
    for (int unsigned bank = 0; bank < BANKS; bank++) begin
      if (bank_evb_snoop_valid_i[bank]) begin
        assume (allocated_q[bank_evb_snoop_i[bank].idx]);
      end
    end

    // Payloads are compared only where valid, because their flops are not reset and start
    // apart in the two copies
    if (rst_ni) begin
      assert (gold.token_valid == gate.token_valid);
      assert (gold.dirty == gate.dirty);
      assert (gold.stale == gate.stale);
      assert (gold.done_valid == gate.done_valid);
      assert (gold.data_valid == gate.data_valid);
      assert (gold.busy == gate.busy);
      assert (gold.vio == gate.vio);
      assert (gold.stat == gate.stat);
      for (int unsigned bank = 0; bank < BANKS; bank++) begin
        if (gold.token_valid[bank]) begin
          assert (gold.token_idx[bank] == gate.token_idx[bank]);
        end
      end
      if (gold.done_valid) begin
        assert (gold.done_idx == gate.done_idx);
      end
      if (gold.data_valid) begin
        assert (gold.data == gate.data);
      end
    end
  end

endmodule
