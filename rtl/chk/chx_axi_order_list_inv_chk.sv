// Per-ID list order invariants

module chx_axi_order_list_inv_chk #(
    parameter int unsigned ENTRIES = 128,
    parameter int unsigned IDS = 64,
    localparam int unsigned EntryWidth = $clog2(ENTRIES),
    localparam int unsigned IdWidth = $clog2(IDS)
) (
    input logic                  clk_i,
    input logic                  rst_ni,
    input logic                  append_valid_i,
    input logic [   IdWidth-1:0] append_id_i,
    input logic [EntryWidth-1:0] append_entry_i,
    input logic                  pop_valid_i,
    input logic [EntryWidth-1:0] pop_entry_i,
    input logic [   ENTRIES-1:0] head_o,
    input logic [   ENTRIES-1:0] head_held_o,
    input logic [   ENTRIES-1:0] head_next_o,
    input logic [EntryWidth-1:0] head_next_entry_o
);

  typedef logic [EntryWidth:0] sequence_t;

  // Number every append within its ID, and count the pops of each ID
  logic      [ENTRIES-1:0] live_q;
  logic      [IdWidth-1:0] id_q      [ENTRIES];
  sequence_t               number_q  [ENTRIES];
  sequence_t               appended_q[    IDS];
  sequence_t               popped_q  [    IDS];
  logic      [ENTRIES-1:0] oldest;
  logic      [IdWidth-1:0] pop_id;

  assign pop_id = id_q[pop_entry_i];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      live_q <= '0;
      for (int unsigned id = 0; id < IDS; id++) begin
        appended_q[id] <= '0;
        popped_q[id]   <= '0;
      end
    end else begin
      if (pop_valid_i) begin
        live_q[pop_entry_i] <= 1'b0;
        popped_q[pop_id] <= popped_q[pop_id] + 1'b1;
      end
      if (append_valid_i) begin
        live_q[append_entry_i]  <= 1'b1;
        appended_q[append_id_i] <= appended_q[append_id_i] + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (append_valid_i) begin
      id_q[append_entry_i] <= append_id_i;
      number_q[append_entry_i] <= appended_q[append_id_i];
    end
  end

  // The oldest live entry of an ID carries the number of pops so far
  always_comb begin
    for (int unsigned entry = 0; entry < ENTRIES; entry++) begin
      oldest[entry] = live_q[entry] && (number_q[entry] == popped_q[id_q[entry]]);
    end
  end

  default clocking @(posedge clk_i);
  endclocking

  default disable iff (!rst_ni);

  // Heads are exactly the oldest live entry of each ID
  a_heads_oldest :
  assert property (head_o == oldest);
  c_pop_with_younger :
  cover property (pop_valid_i && live_q[pop_entry_i] &&
      appended_q[pop_id] != popped_q[pop_id] + 1'b1);

  // The held heads and the successor cover the heads, and add at most the popped entry
  a_heads_covered :
  assert property ((head_o & ~(head_held_o | head_next_o)) == '0);
  a_heads_extra :
  assert property ($onehot0((head_held_o | head_next_o) & ~head_o));

  // The successor is one entry at most, and its index names it
  a_successor_one :
  assert property ($onehot0(head_next_o) && (head_next_o == '0 || head_next_o[head_next_entry_o]));

  // A list never holds more entries than there are
  a_list_size :
  assert property (append_valid_i |->
      int'(sequence_t'(appended_q[append_id_i] - popped_q[append_id_i])) < ENTRIES);
  c_long_list :
  cover property (append_valid_i &&
      int'(sequence_t'(appended_q[append_id_i] - popped_q[append_id_i])) >= 4);

endmodule

bind chx_axi_order_list chx_axi_order_list_inv_chk #(
    .ENTRIES(ENTRIES),
    .IDS    (IDS)
) u_chx_axi_order_list_inv_chk (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .append_valid_i   (append_valid_i),
    .append_id_i      (append_id_i),
    .append_entry_i   (append_entry_i),
    .pop_valid_i      (pop_valid_i),
    .pop_entry_i      (pop_entry_i),
    .head_o           (head_o),
    .head_held_o      (head_held_o),
    .head_next_o      (head_next_o),
    .head_next_entry_o(head_next_entry_o)
);
