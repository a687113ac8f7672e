// Write data buffer checker

module chx_axi_wdb_chk
  import chx_pkg::*;
#(
    localparam int unsigned DoneSources = BANKS + 1,
    localparam int unsigned SlotWidth   = $clog2(WDB_ENTRIES)
) (
    input logic                                   clk_i,
    input logic                                   rst_ni,
    input logic                                   aw_valid_i,
    input logic                                   burst_push_ready,
    input logic                                   w_store,
    input logic                                   w_fire,
    input logic                                   beat_last,
    input logic                                   free_found,
    input logic  [  SlotWidth-1:0]                free_slot,
    input logic                                   slot_push_ready,
    input logic                                   slot_pop_i,
    input logic                                   slot_valid_o,
    input slot_t                                  slot_o,
    input logic  [WDB_ENTRIES-1:0]                free_q,
    input logic  [WDB_ENTRIES-1:0]                pending_q,
    input logic  [WDB_ENTRIES-1:0]                old_q,
    input logic  [DoneSources-1:0]                done_valid,
    input logic  [DoneSources-1:0][SlotWidth-1:0] done_slot
);

  default clocking @(posedge clk_i);
  endclocking

  default disable iff (!rst_ni);

  // Queues never overflow
  a_burst_room :
  assert property (aw_valid_i |-> burst_push_ready);
  c_aw_with_w :
  cover property (aw_valid_i && w_fire);

  a_slot_room :
  assert property (w_store |-> slot_push_ready && free_found && free_q[free_slot]);
  c_buffer_full :
  cover property (free_q == '0);

  // A write issues with a stored slot that is not yet outstanding
  a_issue_slot :
  assert property (slot_pop_i |-> slot_valid_o && (slot_o < SLOT_W'(WDB_ENTRIES)) &&
                   !pending_q[slot_o[SlotWidth-1:0]] && !free_q[slot_o[SlotWidth-1:0]]);
  c_issue_partial_burst :
  cover property (slot_pop_i && w_fire && !beat_last);

  // Completions name outstanding slots, each once
  for (genvar source = 0; source < DoneSources; source++) begin : gen_done
    a_done_outstanding :
    assert property (done_valid[source] |-> pending_q[done_slot[source]]);
    c_done :
    cover property (done_valid[source]);

    for (genvar other = source + 1; other < DoneSources; other++) begin : gen_other
      a_done_distinct :
      assert property (done_valid[source] && done_valid[other] |->
          done_slot[source] != done_slot[other]);
      c_done_together :
      cover property (done_valid[source] && done_valid[other]);
    end
  end

  a_pending_allocated :
  assert property ((pending_q & free_q) == '0);
  c_many_pending :
  cover property ($countones(pending_q) > 16);

  a_old_pending :
  assert property ((old_q & ~pending_q) == '0);
  c_old :
  cover property (old_q != '0 && pending_q != old_q);

endmodule

bind chx_axi_wdb chx_axi_wdb_chk u_chx_axi_wdb_chk (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .aw_valid_i      (aw_valid_i),
    .burst_push_ready(burst_push_ready),
    .w_store         (w_store),
    .w_fire          (w_fire),
    .beat_last       (beat_last),
    .free_found      (free_found),
    .free_slot       (free_slot),
    .slot_push_ready (slot_push_ready),
    .slot_pop_i      (slot_pop_i),
    .slot_valid_o    (slot_valid_o),
    .slot_o          (slot_o),
    .free_q          (free_q),
    .pending_q       (pending_q),
    .old_q           (old_q),
    .done_valid      (done_valid),
    .done_slot       (done_slot)
);
