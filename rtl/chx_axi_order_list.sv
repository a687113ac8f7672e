// Per-ID ordered lists

module chx_axi_order_list #(
    parameter int unsigned ENTRIES = 128,
    parameter int unsigned IDS = 64,
    localparam int unsigned EntryWidth = $clog2(ENTRIES),
    localparam int unsigned IdWidth = $clog2(IDS)
) (
    input  logic                  clk_i,
    input  logic                  rst_ni,
    input  logic                  append_valid_i,
    input  logic [   IdWidth-1:0] append_id_i,
    input  logic [EntryWidth-1:0] append_entry_i,
    input  logic                  pop_valid_i,
    input  logic [EntryWidth-1:0] pop_entry_i,
    output logic [   ENTRIES-1:0] head_o,
    output logic [   ENTRIES-1:0] head_held_o,
    output logic [   ENTRIES-1:0] head_next_o,
    output logic [EntryWidth-1:0] head_next_entry_o
);

  // List state, with the pop of the previous cycle still to be applied
  logic [ENTRIES-1:0] head_q;
  logic [ENTRIES-1:0] head_d;
  logic [ENTRIES-1:0] has_prev_q;
  logic [ENTRIES-1:0] has_prev_d;
  logic [IDS-1:0] busy_q;
  logic [IDS-1:0] busy_d;
  logic [EntryWidth-1:0] prev_q[ENTRIES];
  logic [EntryWidth-1:0] tail_q[IDS];

  logic pop_valid_q;
  logic [EntryWidth-1:0] pop_entry_q;
  logic [ENTRIES-1:0] pop_onehot;
  logic [ENTRIES-1:0] pop_successor;
  logic [IDS-1:0] pop_tail;
  logic [ENTRIES-1:0] append_onehot;
  logic append_alone;

  // Register the pop
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pop_valid_q <= 1'b0;
    end else begin
      pop_valid_q <= pop_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (pop_valid_i) begin
      pop_entry_q <= pop_entry_i;
    end
  end

  // Find the successor of the registered pop by its back pointer
  for (genvar entry = 0; entry < ENTRIES; entry++) begin : gen_entry
    assign pop_onehot[entry] = pop_valid_q && (pop_entry_q == EntryWidth'(entry));
    assign pop_successor[entry] = pop_valid_q && has_prev_q[entry] &&
        (prev_q[entry] == pop_entry_q);
    assign append_onehot[entry] = append_entry_i == EntryWidth'(entry);
  end

  // The list whose tail leaves becomes empty
  for (genvar id = 0; id < IDS; id++) begin : gen_id
    assign pop_tail[id] = pop_valid_q && busy_q[id] && (tail_q[id] == pop_entry_q);
  end

  // Heads as they stand once the registered pop is applied
  assign head_o = (head_q & ~pop_onehot) | pop_successor;

  // The same in two parts, for callers that hide the popped entry themselves. The held heads
  // still include it, and the successor compare stays out of the held part.
  assign head_held_o = head_q;
  assign head_next_o = pop_successor;

  // Encode the successor, which is one entry at most
  always_comb begin
    head_next_entry_o = '0;
    for (int unsigned entry = 0; entry < ENTRIES; entry++) begin
      head_next_entry_o |= pop_successor[entry] ? EntryWidth'(entry) : '0;
    end
  end

  // A list whose only entry leaves now counts as empty for the append. An append that links
  // behind an entry popped in this cycle is found as its successor in the next cycle.
  assign append_alone = !busy_q[append_id_i] || pop_tail[append_id_i];

  // Apply the registered pop, then the append
  always_comb begin
    head_d = head_o;
    has_prev_d = has_prev_q & ~pop_successor;
    busy_d = busy_q & ~pop_tail;
    if (append_valid_i) begin
      busy_d[append_id_i] = 1'b1;
      head_d = head_d | (append_alone ? append_onehot : '0);
      has_prev_d = (has_prev_d & ~append_onehot) | (append_alone ? '0 : append_onehot);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_q <= '0;
      has_prev_q <= '0;
      busy_q <= '0;
    end else begin
      head_q <= head_d;
      has_prev_q <= has_prev_d;
      busy_q <= busy_d;
    end
  end

  // Back and tail pointers, qualified by the flags above
  always_ff @(posedge clk_i) begin
    if (append_valid_i) begin
      prev_q[append_entry_i] <= tail_q[append_id_i];
      tail_q[append_id_i] <= append_entry_i;
    end
  end

endmodule
