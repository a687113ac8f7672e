// B response accounting properties

module chx_axi_bresp_props
  import chx_pkg::*;
#(
    parameter int unsigned ENTRIES = 4,
    parameter int unsigned IDS = 2,
    parameter int unsigned MAX_LINES = 2,
    localparam int unsigned DoneSources = BANKS + 1,
    localparam int unsigned EntryWidth = $clog2(ENTRIES),
    localparam int unsigned CountWidth = AXI_LEN_W + 1
) (
    input logic                                      clk_i,
    input logic                                      rst_ni,
    input logic                                      alloc_valid_i,
    input axi_id_t                                   alloc_id_i,
    input logic    [ CountWidth-1:0]                 alloc_count_i,
    input logic                                      alloc_error_i,
    input logic                                      w_done_valid_i,
    input logic    [ EntryWidth-1:0]                 w_done_entry_i,
    input logic    [DoneSources-1:0]                 done_valid_i,
    input logic    [DoneSources-1:0][EntryWidth-1:0] done_entry_i,
    input logic    [DoneSources-1:0]                 done_error_i,
    input logic                                      axi_b_ready_i,
    input logic    [ EntryWidth-1:0]                 watched_entry
);

  logic                    free_valid;
  logic   [EntryWidth-1:0] free_entry;
  logic                    axi_b_valid;
  axi_b_t                  axi_b;

  chx_axi_bresp #(
      .DONE_SOURCES(DoneSources),
      .ENTRIES     (ENTRIES),
      .IDS         (IDS)
  ) dut (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .free_valid_o  (free_valid),
      .free_entry_o  (free_entry),
      .alloc_valid_i (alloc_valid_i),
      .alloc_id_i    (alloc_id_i),
      .alloc_count_i (alloc_count_i),
      .alloc_error_i (alloc_error_i),
      .w_done_valid_i(w_done_valid_i),
      .w_done_entry_i(w_done_entry_i),
      .done_valid_i  (done_valid_i),
      .done_entry_i  (done_entry_i),
      .done_error_i  (done_error_i),
      .axi_b_valid_o (axi_b_valid),
      .axi_b_ready_i (axi_b_ready_i),
      .axi_b_o       (axi_b)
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

  // Bursts held by the table
  logic    [   ENTRIES-1:0] live_q;
  logic    [   ENTRIES-1:0] w_done_q;
  logic    [   ENTRIES-1:0] error_q;
  logic    [           1:0] lines_q      [ENTRIES];
  axi_id_t                  id_q         [ENTRIES];
  logic    [   ENTRIES-1:0] older_q      [ENTRIES];
  logic    [           2:0] lines_done   [ENTRIES];
  logic    [   ENTRIES-1:0] error_done;
  logic    [   ENTRIES-1:0] complete;
  logic    [   ENTRIES-1:0] oldest;
  logic                     select_fire;
  logic    [EntryWidth-1:0] select_entry;

  assign select_fire  = dut.select_fire;
  assign select_entry = dut.select_entry;

  // Line completions of this cycle, per burst
  always_comb begin
    for (int unsigned entry = 0; entry < ENTRIES; entry++) begin
      lines_done[entry] = '0;
      error_done[entry] = 1'b0;
      for (int unsigned source = 0; source < DoneSources; source++) begin
        if (done_valid_i[source] && done_entry_i[source] == EntryWidth'(entry)) begin
          lines_done[entry] = lines_done[entry] + 1'b1;
          error_done[entry] = error_done[entry] || done_error_i[source];
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      live_q   <= '0;
      w_done_q <= '0;
      error_q  <= '0;
      for (int unsigned entry = 0; entry < ENTRIES; entry++) begin
        lines_q[entry] <= '0;
        older_q[entry] <= '0;
      end
    end else begin
      for (int unsigned entry = 0; entry < ENTRIES; entry++) begin
        lines_q[entry] <= lines_q[entry] - 2'(lines_done[entry]);
        error_q[entry] <= error_q[entry] || error_done[entry];
        if (w_done_valid_i && w_done_entry_i == EntryWidth'(entry)) begin
          w_done_q[entry] <= 1'b1;
        end
        if (select_fire && select_entry == EntryWidth'(entry)) begin
          live_q[entry] <= 1'b0;
        end
        if (alloc_valid_i && free_entry == EntryWidth'(entry)) begin
          live_q[entry]   <= 1'b1;
          w_done_q[entry] <= 1'b0;
          error_q[entry]  <= alloc_error_i;
          lines_q[entry]  <= 2'(alloc_count_i);
          older_q[entry]  <= live_q & ~(ENTRIES'(select_fire) << select_entry);
        end else if (alloc_valid_i) begin
          older_q[entry][free_entry] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (alloc_valid_i) begin
      id_q[free_entry] <= alloc_id_i;
    end
  end

  // Write data and line completions arrive once each, for a live burst
  always_comb begin
    if (rst_ni) begin
      if (alloc_valid_i) begin
        assume (free_valid);
        assume (int'(alloc_id_i) < IDS);
        assume (alloc_error_i ? alloc_count_i == '0 :
            (alloc_count_i != '0 && int'(alloc_count_i) <= MAX_LINES));
      end
      if (w_done_valid_i) begin
        assume (live_q[w_done_entry_i] && !w_done_q[w_done_entry_i]);
      end
      for (int unsigned entry = 0; entry < ENTRIES; entry++) begin
        if (lines_done[entry] != '0) begin
          assume (live_q[entry] && int'(lines_done[entry]) <= int'(lines_q[entry]));
        end
      end
    end
  end

  // A burst is complete when its data and every line are in
  always_comb begin
    for (int unsigned entry = 0; entry < ENTRIES; entry++) begin
      complete[entry] = live_q[entry] && w_done_q[entry] && lines_q[entry] == '0;
      oldest[entry]   = live_q[entry];
      for (int unsigned other = 0; other < ENTRIES; other++) begin
        if (live_q[other] && older_q[entry][other] && id_q[other] == id_q[entry]) begin
          oldest[entry] = 1'b0;
        end
      end
    end
  end

  // B owed by the output register, with its ID and response
  logic    b_owed_q;
  axi_id_t b_id_q;
  logic    b_error_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      b_owed_q <= 1'b0;
    end else if (select_fire) begin
      b_owed_q <= 1'b1;
    end else if (axi_b_valid && axi_b_ready_i) begin
      b_owed_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (select_fire) begin
      b_id_q    <= id_q[select_entry];
      b_error_q <= error_q[select_entry];
    end
  end

  // Cycles the watched burst waits for B while the output can take it
  logic [EntryWidth:0] wait_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wait_q <= '0;
    end else if (complete[watched_entry] && oldest[watched_entry] &&
                 !(select_fire && select_entry == watched_entry)) begin
      if (!axi_b_valid || axi_b_ready_i) begin
        wait_q <= wait_q + 1'b1;
      end
    end else begin
      wait_q <= '0;
    end
  end

  logic [EntryWidth-1:0] watched_entry_q;

  always_ff @(posedge clk_i) begin
    watched_entry_q <= watched_entry;
  end

  always_comb begin
    if (!start_q) begin
      assume (watched_entry == watched_entry_q);
    end
  end

  always_comb begin
    if (rst_ni) begin
      // One B a burst, only once complete, in AW order per ID
      if (select_fire) begin
        assert (complete[select_entry] && oldest[select_entry]);
      end
      assert (axi_b_valid == b_owed_q);
      if (axi_b_valid) begin
        assert (axi_b.id == b_id_q);
        assert ((axi_b.resp == AXI_RESP_SLVERR) == b_error_q);
        assert (axi_b.resp == AXI_RESP_SLVERR || axi_b.resp == AXI_RESP_OKAY);
      end

      // A complete head is answered within ENTRIES chances
      assert (int'(wait_q) < ENTRIES);

      // The table offers only free entries
      if (free_valid) begin
        assert (!live_q[free_entry]);
      end
      assert (free_valid || live_q == '1);
    end
  end

  // Reachability
  always_comb begin
    if (rst_ni) begin
      cover (select_fire && $countones(live_q & ~oldest) >= 1 && done_valid_i != '0);
      cover (int'(wait_q) == ENTRIES - 1);
      cover (axi_b_valid && axi_b.resp == AXI_RESP_SLVERR && live_q == '1);
    end
  end

endmodule
