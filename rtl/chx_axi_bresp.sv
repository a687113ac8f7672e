// AW table and B ordering

module chx_axi_bresp
  import chx_pkg::*;
#(
    parameter  int unsigned DONE_SOURCES = BANKS + 1,
    parameter  int unsigned ENTRIES      = AXI_WR_OUTSTANDING,
    parameter  int unsigned IDS          = AXI_IDS,
    localparam int unsigned EntryWidth   = $clog2(ENTRIES),
    localparam int unsigned CountWidth   = AXI_LEN_W + 1
) (
    input  logic                                       clk_i,
    input  logic                                       rst_ni,
    output logic                                       free_valid_o,
    output logic    [  EntryWidth-1:0]                 free_entry_o,
    input  logic                                       alloc_valid_i,
    input  axi_id_t                                    alloc_id_i,
    input  logic    [  CountWidth-1:0]                 alloc_count_i,
    input  logic                                       alloc_error_i,
    input  logic                                       w_done_valid_i,
    input  logic    [  EntryWidth-1:0]                 w_done_entry_i,
    input  logic    [DONE_SOURCES-1:0]                 done_valid_i,
    input  logic    [DONE_SOURCES-1:0][EntryWidth-1:0] done_entry_i,
    input  logic    [DONE_SOURCES-1:0]                 done_error_i,
    output logic                                       axi_b_valid_o,
    input  logic                                       axi_b_ready_i,
    output axi_b_t                                     axi_b_o
);

  localparam int unsigned StepWidth = $clog2(DONE_SOURCES + 1);

  typedef logic [EntryWidth-1:0] entry_t;

  logic [ENTRIES-1:0] free_q;
  logic [ENTRIES-1:0] free_d;
  logic [ENTRIES-1:0] w_done_q;
  logic [ENTRIES-1:0] w_done_d;
  logic [ENTRIES-1:0] error_q;
  logic [ENTRIES-1:0] error_d;
  logic [CountWidth-1:0] remaining_q[ENTRIES];
  logic [CountWidth-1:0] remaining_d[ENTRIES];
  axi_id_t id_q[ENTRIES];
  logic [ENTRIES-1:0] unused_free_onehot;

  logic [ENTRIES-1:0] head;
  logic [ENTRIES-1:0] head_held;
  logic [ENTRIES-1:0] head_next;
  logic [ENTRIES-1:0] complete_q;
  logic [ENTRIES-1:0] complete_d;
  logic [ENTRIES-1:0] successor_eligible;
  logic [ENTRIES-1:0] unused_select_onehot;
  logic held_found;
  entry_t held_entry;
  entry_t successor_entry;
  logic select_found;
  entry_t select_entry;
  logic select_fire;
  logic b_valid_q;
  axi_b_t b_q;

  // Offer the lowest free entry to the next AW
  chx_find_first #(
      .N(ENTRIES)
  ) u_free_first (
      .in_i    (free_q),
      .found_o (free_valid_o),
      .index_o (free_entry_o),
      .onehot_o(unused_free_onehot)
  );

  // Per-entry completion bookkeeping, up to DONE_SOURCES line completions a cycle
  always_comb begin
    free_d   = free_q;
    w_done_d = w_done_q;
    error_d  = error_q;
    for (int unsigned entry = 0; entry < ENTRIES; entry++) begin
      logic [StepWidth-1:0] step;
      step = '0;
      for (int unsigned source = 0; source < DONE_SOURCES; source++) begin
        if (done_valid_i[source] && (done_entry_i[source] == EntryWidth'(entry))) begin
          step = step + 1'b1;
          error_d[entry] = error_d[entry] || done_error_i[source];
        end
      end
      remaining_d[entry] = remaining_q[entry] - CountWidth'(step);
    end
    if (w_done_valid_i) begin
      w_done_d[w_done_entry_i] = 1'b1;
    end

    // Register completion ahead of the allocation. An entry that is free now is never complete
    // in the next cycle, which keeps the free search off these registers.
    for (int unsigned entry = 0; entry < ENTRIES; entry++) begin
      complete_d[entry] = !free_q[entry] && w_done_d[entry] && (remaining_d[entry] == '0);
    end

    if (select_fire) begin
      free_d[select_entry] = 1'b1;
    end
    if (alloc_valid_i) begin
      free_d[free_entry_o] = 1'b0;
      w_done_d[free_entry_o] = 1'b0;
      error_d[free_entry_o] = alloc_error_i;
      remaining_d[free_entry_o] = alloc_count_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      free_q <= '1;
      w_done_q <= '0;
      error_q <= '0;
      complete_q <= '0;
      for (int unsigned entry = 0; entry < ENTRIES; entry++) begin
        remaining_q[entry] <= '0;
      end
    end else begin
      free_q <= free_d;
      w_done_q <= w_done_d;
      error_q <= error_d;
      complete_q <= complete_d;
      for (int unsigned entry = 0; entry < ENTRIES; entry++) begin
        remaining_q[entry] <= remaining_d[entry];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (alloc_valid_i) begin
      id_q[free_entry_o] <= alloc_id_i;
    end
  end

  // Keep each ID's bursts in AW order
  chx_axi_order_list #(
      .ENTRIES(ENTRIES),
      .IDS    (IDS)
  ) u_order (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .append_valid_i   (alloc_valid_i),
      .append_id_i      (alloc_id_i[$clog2(IDS)-1:0]),
      .append_entry_i   (free_entry_o),
      .pop_valid_i      (select_fire),
      .pop_entry_i      (select_entry),
      .head_o           (head),
      .head_held_o      (head_held),
      .head_next_o      (head_next),
      .head_next_entry_o(successor_entry)
  );

  // Pick one complete head for B. The entry selected in the last cycle is free by now, which
  // hides it from the held heads. A successor that the last pop uncovered is taken only when no
  // held head is complete, to keep the successor compare off the B path.
  assign successor_eligible = head_next & complete_q;

  chx_rr_arb #(
      .N(ENTRIES)
  ) u_select (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .req_i        (head_held & complete_q & ~free_q),
      .advance_i    (select_fire),
      .grant_o      (unused_select_onehot),
      .grant_valid_o(held_found),
      .grant_index_o(held_entry)
  );

  assign select_found = held_found || (successor_eligible != '0);
  assign select_entry = held_found ? held_entry : successor_entry;
  assign select_fire  = select_found && (!b_valid_q || axi_b_ready_i);

  // B output register
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      b_valid_q <= 1'b0;
    end else if (!b_valid_q || axi_b_ready_i) begin
      b_valid_q <= select_found;
    end
  end

  always_ff @(posedge clk_i) begin
    if (select_fire) begin
      b_q <= '{
          id: id_q[select_entry],
          resp: error_q[select_entry] ? AXI_RESP_SLVERR : AXI_RESP_OKAY
      };
    end
  end

  assign axi_b_valid_o = b_valid_q;
  assign axi_b_o = b_q;

  logic unused_bresp;
  assign unused_bresp = ^{unused_free_onehot, unused_select_onehot, head};

endmodule
