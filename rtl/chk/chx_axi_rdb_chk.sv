// Read data buffer checker

module chx_axi_rdb_chk
  import chx_pkg::*;
#(
    parameter int unsigned ENTRIES = RDB_ENTRIES,
    parameter int unsigned IDS = AXI_IDS,
    localparam int unsigned IndexWidth = $clog2(ENTRIES)
) (
    input logic                        clk_i,
    input logic                        rst_ni,
    input logic                        alloc_valid_i,
    input logic       [IndexWidth-1:0] alloc_index,
    input logic       [     BANKS-1:0] bank_axi_rdb_valid_i,
    input rdb_write_t [     BANKS-1:0] bank_axi_rdb_i,
    input logic       [   ENTRIES-1:0] free_q,
    input logic       [   ENTRIES-1:0] present_q,
    input logic       [   ENTRIES-1:0] pending_q,
    input logic       [   ENTRIES-1:0] old_q,
    input logic       [   ENTRIES-1:0] head,
    input logic                        select_fire,
    input logic       [IndexWidth-1:0] select_index,
    input logic                        load_valid_q,
    input logic                        output_push_ready,
    input logic                        drain_active_i,
    input logic       [     BANKS-1:0] free_valid_o,
    input logic                        offer_valid_q,
    input logic       [IndexWidth-1:0] offer_index_q,
    input logic       [   ENTRIES-1:0] offer_onehot_q,
    input axi_id_t                     alloc_id_i,
    input logic                        alloc_last_i,
    input logic                        alloc_error_i,
    input logic                        axi_r_valid_o,
    input logic                        axi_r_ready_i,
    input axi_r_t                      axi_r_o
);

  localparam int unsigned ReadWait = 2;
  localparam int unsigned WaitWidth = $clog2(ReadWait + 2);

  // A line leaves its slot for the read stage and the output queue before R, so an ID can
  // have up to ENTRIES + 4 lines outstanding. Size the expected lists at twice the slots.
  localparam int unsigned PositionWidth = IndexWidth + 1;
  localparam int unsigned Positions = 2 * ENTRIES;
  localparam int unsigned CountWidth = PositionWidth + 1;

  typedef logic [PositionWidth-1:0] position_t;

  // Expected last flag and error of each ID's lines in allocation order
  logic expect_last_q[IDS][Positions];
  logic expect_error_q[IDS][Positions];
  position_t expect_head_q[IDS];
  position_t expect_tail_q[IDS];
  logic [CountWidth-1:0] lines_q[IDS];
  logic [CountWidth-1:0] lines_total_q;
  axi_id_t slot_id_q[ENTRIES];
  position_t slot_position_q[ENTRIES];
  logic [ENTRIES-1:0] at_bank_q;
  logic r_fire;
  logic r_expect_last;
  logic r_expect_error;

  assign r_fire = axi_r_valid_o && axi_r_ready_i;
  assign r_expect_last = expect_last_q[axi_r_o.id][expect_head_q[axi_r_o.id]];
  assign r_expect_error = expect_error_q[axi_r_o.id][expect_head_q[axi_r_o.id]];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned id = 0; id < IDS; id++) begin
        expect_head_q[id] <= '0;
        expect_tail_q[id] <= '0;
        lines_q[id] <= '0;
      end
      lines_total_q <= '0;
      at_bank_q <= '0;
    end else begin
      for (int unsigned bank = 0; bank < BANKS; bank++) begin
        if (bank_axi_rdb_valid_i[bank]) begin
          at_bank_q[IndexWidth'(bank_axi_rdb_i[bank].slot)] <= 1'b0;
        end
      end
      if (alloc_valid_i) begin
        expect_tail_q[alloc_id_i] <= expect_tail_q[alloc_id_i] + 1'b1;
        at_bank_q[alloc_index] <= !alloc_error_i;
      end
      if (r_fire) begin
        expect_head_q[axi_r_o.id] <= expect_head_q[axi_r_o.id] + 1'b1;
      end
      for (int unsigned id = 0; id < IDS; id++) begin
        lines_q[id] <= lines_q[id] + CountWidth'(alloc_valid_i && alloc_id_i == axi_id_t'(id)) -
            CountWidth'(r_fire && axi_r_o.id == axi_id_t'(id));
      end
      lines_total_q <= lines_total_q + CountWidth'(alloc_valid_i) - CountWidth'(r_fire);
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned bank = 0; bank < BANKS; bank++) begin
      if (bank_axi_rdb_valid_i[bank] && at_bank_q[IndexWidth'(bank_axi_rdb_i[bank].slot)]) begin
        expect_error_q[slot_id_q[IndexWidth'(bank_axi_rdb_i[bank].slot)]]
            [slot_position_q[IndexWidth'(bank_axi_rdb_i[bank].slot)]] <= bank_axi_rdb_i[bank].error;
      end
    end
    if (alloc_valid_i) begin
      expect_last_q[alloc_id_i][expect_tail_q[alloc_id_i]] <= alloc_last_i;
      expect_error_q[alloc_id_i][expect_tail_q[alloc_id_i]] <= alloc_error_i;
      slot_id_q[alloc_index] <= alloc_id_i;
      slot_position_q[alloc_index] <= expect_tail_q[alloc_id_i];
    end
  end

  // Count the cycles without an R beat in which R is ready and no line is at a bank
  logic path_cycle;
  logic [WaitWidth-1:0] wait_q;

  assign path_cycle = axi_r_ready_i && at_bank_q == '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wait_q <= '0;
    end else if (r_fire || lines_total_q == '0) begin
      wait_q <= '0;
    end else if (path_cycle && wait_q != '1) begin
      wait_q <= wait_q + 1'b1;
    end
  end

  default clocking @(posedge clk_i);
  endclocking

  default disable iff (!rst_ni);

  // Allocation takes a free slot
  a_alloc_free :
  assert property (alloc_valid_i |-> free_q[alloc_index]);

  // The registered offer is a free slot, and its one-hot form agrees
  a_offer_free :
  assert property (offer_valid_q |-> free_q[offer_index_q] &&
                   (offer_onehot_q == (ENTRIES'(1) << offer_index_q)));
  c_offer_after_alloc :
  cover property (alloc_valid_i ##1 offer_valid_q);

  // A bank fills only a slot that waits for it
  for (genvar bank = 0; bank < BANKS; bank++) begin : gen_bank
    a_fill_pending :
    assert property (bank_axi_rdb_valid_i[bank] |->
                     pending_q[IndexWidth'(bank_axi_rdb_i[bank].slot)]);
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

  // Each ID's beats leave in allocation order, with the line's last flag and response
  a_r_line_order :
  assert property (axi_r_valid_o |-> lines_q[axi_r_o.id] != '0 && axi_r_o.last == r_expect_last &&
                   axi_r_o.resp == (r_expect_error ? AXI_RESP_SLVERR : AXI_RESP_OKAY));
  c_r_behind_same_id :
  cover property (r_fire && lines_q[axi_r_o.id] > CountWidth'(2));
  c_r_bank_error :
  cover property (r_fire && r_expect_error && !r_expect_last);

  // A held line leaves on R within its bound of unstalled cycles
  a_r_wait :
  assert property (wait_q <= WaitWidth'(ReadWait));
  c_r_longest_wait :
  cover property (wait_q == WaitWidth'(ReadWait));

endmodule

bind chx_axi_rdb chx_axi_rdb_chk #(
    .ENTRIES(ENTRIES),
    .IDS    (IDS)
) u_chx_axi_rdb_chk (
    .clk_i               (clk_i),
    .rst_ni              (rst_ni),
    .alloc_valid_i       (alloc_valid_i),
    .alloc_index         (offer_index_q),
    .bank_axi_rdb_valid_i(bank_axi_rdb_valid_i),
    .bank_axi_rdb_i      (bank_axi_rdb_i),
    .free_q              (free_q),
    .present_q           (present_q),
    .pending_q           (pending_q),
    .old_q               (old_q),
    .head                (head),
    .select_fire         (select_fire),
    .select_index        (select_index),
    .load_valid_q        (load_valid_q),
    .output_push_ready   (output_push_ready),
    .drain_active_i      (drain_active_i),
    .free_valid_o        (free_valid_o),
    .offer_valid_q       (offer_valid_q),
    .offer_index_q       (offer_index_q),
    .offer_onehot_q      (u_offer.onehot_q),
    .alloc_id_i          (alloc_id_i),
    .alloc_last_i        (alloc_last_i),
    .alloc_error_i       (alloc_error_i),
    .axi_r_valid_o       (axi_r_valid_o),
    .axi_r_ready_i       (axi_r_ready_i),
    .axi_r_o             (axi_r_o)
);
