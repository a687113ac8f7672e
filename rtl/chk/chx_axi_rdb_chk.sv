// Read data buffer checker

module chx_axi_rdb_chk
  import chx_pkg::*;
#(
    localparam int unsigned IndexWidth = RDB_IDX_W
) (
    input logic                         clk_i,
    input logic                         rst_ni,
    input logic                         alloc_valid_i,
    input logic       [ IndexWidth-1:0] alloc_index,
    input logic       [      BANKS-1:0] bank_axi_rdb_valid_i,
    input rdb_write_t [      BANKS-1:0] bank_axi_rdb_i,
    input logic       [RDB_ENTRIES-1:0] free_q,
    input logic       [RDB_ENTRIES-1:0] present_q,
    input logic       [RDB_ENTRIES-1:0] pending_q,
    input logic       [RDB_ENTRIES-1:0] old_q,
    input logic       [RDB_ENTRIES-1:0] head,
    input logic       [RDB_ENTRIES-1:0] bank_q,
    input logic                         select_fire,
    input logic       [ IndexWidth-1:0] select_index,
    input logic                         load_valid_q,
    input logic                         output_push_ready,
    input logic                         drain_active_i,
    input logic       [      BANKS-1:0] free_valid_o,
    input logic                         offer_valid_q,
    input logic       [ IndexWidth-1:0] offer_index_q,
    input logic       [RDB_ENTRIES-1:0] offer_onehot_q
);

  default clocking @(posedge clk_i);
  endclocking

  default disable iff (!rst_ni);

  // Allocation takes a free slot
  a_alloc_free :
  assert property (alloc_valid_i |-> free_q[alloc_index]);
  c_bank_over_half :
  cover property ($countones(pending_q & ~bank_q) > RDB_ENTRIES / 2);

  // The registered offer is a free slot, and its one-hot form agrees
  a_offer_free :
  assert property (offer_valid_q |-> free_q[offer_index_q] &&
                   (offer_onehot_q == (RDB_ENTRIES'(1) << offer_index_q)));
  c_offer_after_alloc :
  cover property (alloc_valid_i ##1 offer_valid_q);

  // A bank fills only a slot that waits for it
  for (genvar bank = 0; bank < BANKS; bank++) begin : gen_bank
    a_fill_pending :
    assert property (bank_axi_rdb_valid_i[bank] |-> pending_q[bank_axi_rdb_i[bank].slot] &&
                     (bank_q[bank_axi_rdb_i[bank].slot] == 1'(bank)));
    c_fill_error :
    cover property (bank_axi_rdb_valid_i[bank] && bank_axi_rdb_i[bank].error);
  end

  // Only a present head leaves on R
  a_select_head :
  assert property (select_fire |-> present_q[select_index] && head[select_index]);
  c_select_behind :
  cover property (select_fire && ((present_q & ~head) != '0));

  // Slot flags agree
  a_flags_allocated :
  assert property (((present_q | pending_q | head) & free_q) == '0);
  c_all_busy :
  cover property (free_q == '0);

  a_present_not_pending :
  assert property ((present_q & pending_q) == '0);
  c_present_waiting :
  cover property ($countones(present_q) > 8);

  a_old_pending :
  assert property ((old_q & ~pending_q) == '0);
  c_old_during_drain :
  cover property (drain_active_i && old_q != '0);

  // The output queue always has room for a read in flight
  a_output_room :
  assert property (load_valid_q |-> output_push_ready);
  c_output_push :
  cover property (load_valid_q && select_fire);

endmodule

bind chx_axi_rdb chx_axi_rdb_chk u_chx_axi_rdb_chk (
    .clk_i               (clk_i),
    .rst_ni              (rst_ni),
    .alloc_valid_i       (alloc_valid_i),
    .alloc_index         (alloc_index),
    .bank_axi_rdb_valid_i(bank_axi_rdb_valid_i),
    .bank_axi_rdb_i      (bank_axi_rdb_i),
    .free_q              (free_q),
    .present_q           (present_q),
    .pending_q           (pending_q),
    .old_q               (old_q),
    .head                (head),
    .bank_q              (bank_q),
    .select_fire         (select_fire),
    .select_index        (select_index),
    .load_valid_q        (load_valid_q),
    .output_push_ready   (output_push_ready),
    .drain_active_i      (drain_active_i),
    .free_valid_o        (free_valid_o),
    .offer_valid_q       (offer_valid_q),
    .offer_index_q       (offer_index_q),
    .offer_onehot_q      (offer_onehot_q)
);
