// Pending tag writes and tag word forwarding

module chx_tag_pipe_tagq
  import chx_pkg::*;
#(
    parameter  int unsigned DEPTH      = 4,
    localparam int unsigned CountWidth = $clog2(DEPTH + 1),
    localparam int unsigned WordWidth  = WAYS * TAG_W
) (
    input  logic                       clk_i,
    input  logic                       rst_ni,
    input  logic                       push_valid_i,
    input  bank_set_t                  push_set_i,
    input  logic      [ WordWidth-1:0] push_word_i,
    input  tag_t                       push_tag_i,
    input  logic      [      WAYS-1:0] push_way_i,
    input  logic                       pop_i,
    output logic                       head_valid_o,
    output bank_set_t                  head_set_o,
    output logic      [ WordWidth-1:0] head_word_o,
    output logic      [CountWidth-1:0] count_o,
    input  bank_set_t                  lookup_set_i,
    input  logic      [ WordWidth-1:0] lookup_word_i,
    output logic      [ WordWidth-1:0] lookup_word_o,
    output logic      [ WordWidth-1:0] newest_word_o
);

  // The pointers wrap, so DEPTH must be a power of two
  localparam int unsigned PointerWidth = $clog2(DEPTH);

  typedef logic [WordWidth-1:0] word_t;
  typedef logic [PointerWidth-1:0] pointer_t;

  // The new tag is kept apart from the word and merged on the way out
  typedef struct packed {
    bank_set_t       set;
    word_t           word;
    tag_t            tag;
    logic [WAYS-1:0] way;
  } entry_t;

  // Oldest entry at the head
  entry_t                    entry_q [DEPTH];
  pointer_t                  head_q;
  logic     [CountWidth-1:0] count_q;

  // The set is not needed for the word
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic word_t merged(input entry_t entry);
    word_t word = entry.word;
    for (int unsigned way = 0; way < WAYS; way++) begin
      word[way*TAG_W+:TAG_W] = entry.way[way] ? entry.tag : entry.word[way*TAG_W+:TAG_W];
    end
    return word;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  assign head_valid_o = (count_q != '0);
  assign head_set_o = entry_q[head_q].set;
  assign head_word_o = merged(entry_q[head_q]);
  assign count_o = count_q;

  // Control; a pop only comes with a valid head
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_q  <= '0;
      count_q <= '0;
    end else begin
      if (pop_i) begin
        head_q <= head_q + 1'b1;
      end
      count_q <= count_q - CountWidth'(pop_i) + CountWidth'(push_valid_i);
    end
  end

  // Write the tail in every cycle, so the victim choice never reaches the write enables. The
  // tail is free unless the queue is full, and a push never meets a full queue.
  always_ff @(posedge clk_i) begin
    if (count_q != CountWidth'(DEPTH)) begin
      entry_q[head_q+PointerWidth'(count_q)] <= '{
          set: push_set_i,
          word: push_word_i,
          tag: push_tag_i,
          way: push_way_i
      };
    end
  end

  // Forward the newest word of the set
  // The lookup is made in s2 and its word registered for resolve. The queue of the next cycle
  // holds what this one holds and the push, less a popped head that reaches the RAM too late
  // for this read. The push of this cycle is taken from the newest entry in resolve instead,
  // which keeps the victim choice off the lookup.
  always_comb begin
    lookup_word_o = lookup_word_i;
    for (int unsigned age = 0; age < DEPTH; age++) begin
      automatic pointer_t entry = head_q + PointerWidth'(age);
      if ((CountWidth'(age) < count_q) && (entry_q[entry].set == lookup_set_i)) begin
        lookup_word_o = merged(entry_q[entry]);
      end
    end
  end

  assign newest_word_o = merged(entry_q[head_q+PointerWidth'(count_q)-1'b1]);

endmodule
