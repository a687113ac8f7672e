// AW table and B ordering checker

module chx_axi_bresp_chk
  import chx_pkg::*;
#(
    parameter int unsigned DONE_SOURCES = BANKS + 1,
    localparam int unsigned EntryWidth = $clog2(AXI_WR_OUTSTANDING),
    localparam int unsigned CountWidth = AXI_LEN_W + 1,
    localparam int unsigned Entries = AXI_WR_OUTSTANDING
) (
    input logic                                    clk_i,
    input logic                                    rst_ni,
    input logic                                    alloc_valid_i,
    input logic                                    free_valid_o,
    input logic [  EntryWidth-1:0]                 free_entry_o,
    input logic                                    w_done_valid_i,
    input logic [  EntryWidth-1:0]                 w_done_entry_i,
    input logic [DONE_SOURCES-1:0]                 done_valid_i,
    input logic [DONE_SOURCES-1:0][EntryWidth-1:0] done_entry_i,
    input logic [DONE_SOURCES-1:0]                 done_error_i,
    input logic [     Entries-1:0]                 free_q,
    input logic [     Entries-1:0]                 w_done_q,
    input logic [  CountWidth-1:0]                 remaining_q   [Entries],
    input logic [  CountWidth-1:0]                 remaining_d   [Entries],
    input logic [     Entries-1:0]                 head,
    input logic [     Entries-1:0]                 complete,
    input logic                                    select_fire,
    input logic [  EntryWidth-1:0]                 select_entry
);

  default clocking @(posedge clk_i);
  endclocking

  default disable iff (!rst_ni);

  // An AW takes a free entry
  a_alloc_free :
  assert property (alloc_valid_i |-> free_valid_o && free_q[free_entry_o]);
  c_table_full :
  cover property (!free_valid_o);

  // W beats and line completions name live entries
  a_w_done_live :
  assert property (w_done_valid_i |-> !free_q[w_done_entry_i] && !w_done_q[w_done_entry_i]);
  c_w_done :
  cover property (w_done_valid_i && alloc_valid_i);

  for (genvar source = 0; source < DONE_SOURCES; source++) begin : gen_done
    a_done_live :
    assert property (done_valid_i[source] |-> !free_q[done_entry_i[source]]);
    c_done_error :
    cover property (done_valid_i[source] && done_error_i[source]);
  end

  // Counts only fall, and never below zero
  for (genvar entry = 0; entry < Entries; entry++) begin : gen_entry
    a_no_underflow :
    assert property (!(alloc_valid_i && free_entry_o == EntryWidth'(entry)) |->
        remaining_d[entry] <= remaining_q[entry]);
    c_two_at_once :
    cover property (remaining_q[entry] >= CountWidth'(2) &&
        remaining_d[entry] == remaining_q[entry] - CountWidth'(2));
  end

  // B leaves from a complete head
  a_select_complete :
  assert property (select_fire |-> head[select_entry] && complete[select_entry]);
  c_complete_behind :
  cover property ((complete & ~head) != '0);

  a_heads_live :
  assert property ((head & free_q) == '0);
  c_many_heads :
  cover property ($countones(head) > 8);

endmodule

bind chx_axi_bresp chx_axi_bresp_chk #(
    .DONE_SOURCES(DONE_SOURCES)
) u_chx_axi_bresp_chk (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .alloc_valid_i (alloc_valid_i),
    .free_valid_o  (free_valid_o),
    .free_entry_o  (free_entry_o),
    .w_done_valid_i(w_done_valid_i),
    .w_done_entry_i(w_done_entry_i),
    .done_valid_i  (done_valid_i),
    .done_entry_i  (done_entry_i),
    .done_error_i  (done_error_i),
    .free_q        (free_q),
    .w_done_q      (w_done_q),
    .remaining_q   (remaining_q),
    .remaining_d   (remaining_d),
    .head          (head),
    .complete      (complete_q),
    .select_fire   (select_fire),
    .select_entry  (select_entry)
);
