// B response accounting invariants

module chx_axi_bresp_inv_chk
  import chx_pkg::*;
#(
    parameter int unsigned DONE_SOURCES = BANKS + 1,
    parameter int unsigned ENTRIES = AXI_WR_OUTSTANDING,
    parameter int unsigned IDS = AXI_IDS,
    localparam int unsigned EntryWidth = $clog2(ENTRIES),
    localparam int unsigned CountWidth = AXI_LEN_W + 1,
    localparam int unsigned IdWidth = $clog2(IDS)
) (
    input logic                                       clk_i,
    input logic                                       rst_ni,
    input logic                                       free_valid_o,
    input logic    [  EntryWidth-1:0]                 free_entry_o,
    input logic                                       alloc_valid_i,
    input axi_id_t                                    alloc_id_i,
    input logic    [  CountWidth-1:0]                 alloc_count_i,
    input logic                                       alloc_error_i,
    input logic                                       w_done_valid_i,
    input logic    [  EntryWidth-1:0]                 w_done_entry_i,
    input logic    [DONE_SOURCES-1:0]                 done_valid_i,
    input logic    [DONE_SOURCES-1:0][EntryWidth-1:0] done_entry_i,
    input logic    [DONE_SOURCES-1:0]                 done_error_i,
    input logic                                       axi_b_valid_o,
    input logic                                       axi_b_ready_i,
    input axi_b_t                                     axi_b_o,
    input logic                                       select_fire,
    input logic    [  EntryWidth-1:0]                 select_entry
);

  localparam int unsigned WaitWidth = $clog2(ENTRIES + 1);

  typedef logic [EntryWidth:0] sequence_t;

  // Bursts in the table, from the inputs alone
  logic      [   ENTRIES-1:0] live_q;
  logic      [   ENTRIES-1:0] w_done_q;
  logic      [   ENTRIES-1:0] error_q;
  logic      [CountWidth-1:0] lines_q     [ENTRIES];
  axi_id_t                    id_q        [ENTRIES];
  sequence_t                  number_q    [ENTRIES];
  sequence_t                  appended_q  [    IDS];
  sequence_t                  answered_q  [    IDS];
  logic      [ WaitWidth-1:0] wait_q      [ENTRIES];
  logic      [   ENTRIES-1:0] complete;
  logic      [   ENTRIES-1:0] oldest;
  logic      [CountWidth-1:0] lines_done  [ENTRIES];
  logic      [   ENTRIES-1:0] error_done;
  logic                       b_owed_q;
  axi_id_t                    b_id_q;
  logic                       b_error_q;
  logic                       output_free;
  logic      [   IdWidth-1:0] select_id;

  assign select_id   = IdWidth'(id_q[select_entry]);
  assign output_free = !axi_b_valid_o || axi_b_ready_i;

  always_comb begin
    for (int unsigned entry = 0; entry < ENTRIES; entry++) begin
      lines_done[entry] = '0;
      error_done[entry] = 1'b0;
      for (int unsigned source = 0; source < DONE_SOURCES; source++) begin
        if (done_valid_i[source] && done_entry_i[source] == EntryWidth'(entry)) begin
          lines_done[entry] = lines_done[entry] + 1'b1;
          error_done[entry] = error_done[entry] || done_error_i[source];
        end
      end
      complete[entry] = live_q[entry] && w_done_q[entry] && lines_q[entry] == '0;
      oldest[entry]   = live_q[entry] && (number_q[entry] == answered_q[IdWidth'(id_q[entry])]);
    end
  end

  // Update the table model
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      live_q   <= '0;
      w_done_q <= '0;
      error_q  <= '0;
      b_owed_q <= 1'b0;
      for (int unsigned entry = 0; entry < ENTRIES; entry++) begin
        lines_q[entry] <= '0;
        wait_q[entry]  <= '0;
      end
      for (int unsigned id = 0; id < IDS; id++) begin
        appended_q[id] <= '0;
        answered_q[id] <= '0;
      end
    end else begin
      for (int unsigned entry = 0; entry < ENTRIES; entry++) begin
        lines_q[entry] <= lines_q[entry] - lines_done[entry];
        error_q[entry] <= error_q[entry] || error_done[entry];
        if (complete[entry] && oldest[entry] && output_free &&
            !(select_fire && select_entry == EntryWidth'(entry))) begin
          wait_q[entry] <= wait_q[entry] + 1'b1;
        end else if (!(complete[entry] && oldest[entry])) begin
          wait_q[entry] <= '0;
        end
      end
      if (w_done_valid_i) begin
        w_done_q[w_done_entry_i] <= 1'b1;
      end
      if (select_fire) begin
        live_q[select_entry]  <= 1'b0;
        answered_q[select_id] <= answered_q[select_id] + 1'b1;
      end
      if (alloc_valid_i) begin
        live_q[free_entry_o] <= 1'b1;
        w_done_q[free_entry_o] <= 1'b0;
        error_q[free_entry_o] <= alloc_error_i;
        lines_q[free_entry_o] <= alloc_count_i;
        wait_q[free_entry_o] <= '0;
        appended_q[IdWidth'(alloc_id_i)] <= appended_q[IdWidth'(alloc_id_i)] + 1'b1;
      end
      if (select_fire) begin
        b_owed_q <= 1'b1;
      end else if (axi_b_valid_o && axi_b_ready_i) begin
        b_owed_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (alloc_valid_i) begin
      id_q[free_entry_o]     <= alloc_id_i;
      number_q[free_entry_o] <= appended_q[IdWidth'(alloc_id_i)];
    end
    if (select_fire) begin
      b_id_q    <= id_q[select_entry];
      b_error_q <= error_q[select_entry];
    end
  end

  default clocking @(posedge clk_i);
  endclocking

  default disable iff (!rst_ni);

  // One B a burst, once its data and lines are in, in AW order per ID
  a_b_once_complete :
  assert property (select_fire |-> complete[select_entry] && oldest[select_entry]);
  c_b_with_older_waiting :
  cover property (select_fire && (complete & ~oldest) != '0);

  a_b_owed :
  assert property (axi_b_valid_o == b_owed_q);
  c_b_back_to_back :
  cover property (axi_b_valid_o && axi_b_ready_i && select_fire);

  a_b_fields :
  assert property (axi_b_valid_o |-> axi_b_o.id == b_id_q &&
      axi_b_o.resp == (b_error_q ? AXI_RESP_SLVERR : AXI_RESP_OKAY));
  c_b_slverr :
  cover property (axi_b_valid_o && axi_b_o.resp == AXI_RESP_SLVERR);

  // Line completions name a live burst that still expects them
  for (genvar entry = 0; entry < ENTRIES; entry++) begin : gen_entry
    a_lines_expected :
    assert property (lines_done[entry] != '0 |-> live_q[entry] &&
        lines_done[entry] <= lines_q[entry]);

    // A complete head is answered within ENTRIES chances of the output
    a_b_within_bound :
    assert property (int'(wait_q[entry]) < ENTRIES);
  end
  c_b_waits :
  cover property (wait_q[0] >= WaitWidth'(2));

  a_offer_free :
  assert property (free_valid_o |-> !live_q[free_entry_o]);
  c_table_full :
  cover property (live_q == '1);

endmodule

bind chx_axi_bresp chx_axi_bresp_inv_chk #(
    .DONE_SOURCES(DONE_SOURCES),
    .ENTRIES     (ENTRIES),
    .IDS         (IDS)
) u_chx_axi_bresp_inv_chk (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .free_valid_o  (free_valid_o),
    .free_entry_o  (free_entry_o),
    .alloc_valid_i (alloc_valid_i),
    .alloc_id_i    (alloc_id_i),
    .alloc_count_i (alloc_count_i),
    .alloc_error_i (alloc_error_i),
    .w_done_valid_i(w_done_valid_i),
    .w_done_entry_i(w_done_entry_i),
    .done_valid_i  (done_valid_i),
    .done_entry_i  (done_entry_i),
    .done_error_i  (done_error_i),
    .axi_b_valid_o (axi_b_valid_o),
    .axi_b_ready_i (axi_b_ready_i),
    .axi_b_o       (axi_b_o),
    .select_fire   (select_fire),
    .select_entry  (select_entry)
);
