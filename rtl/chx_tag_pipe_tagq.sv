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
    input  logic                       pop_i,
    output logic                       head_valid_o,
    output bank_set_t                  head_set_o,
    output logic      [ WordWidth-1:0] head_word_o,
    output logic      [CountWidth-1:0] count_o,
    input  bank_set_t                  lookup_set_i,
    input  logic      [ WordWidth-1:0] lookup_word_i,
    output logic      [ WordWidth-1:0] lookup_word_o
);

  typedef logic [WordWidth-1:0] word_t;

  // Entry 0 is the oldest
  logic      [     DEPTH-1:0] valid_q;
  bank_set_t                  set_q           [DEPTH];
  word_t                      word_q          [DEPTH];
  logic      [CountWidth-1:0] count_q;
  logic      [CountWidth-1:0] count_popped;

  assign head_valid_o = valid_q[0];
  assign head_set_o   = set_q[0];
  assign head_word_o  = word_q[0];
  assign count_o      = count_q;
  assign count_popped = (pop_i && valid_q[0]) ? count_q - 1'b1 : count_q;

  // Control
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
      count_q <= '0;
    end else begin
      for (int unsigned entry = 0; entry < DEPTH; entry++) begin
        if (pop_i && valid_q[0]) begin
          valid_q[entry] <= (entry + 1 < DEPTH) ? valid_q[entry+1] : 1'b0;
        end
        if (push_valid_i && (count_popped == CountWidth'(entry))) begin
          valid_q[entry] <= 1'b1;
        end
      end
      count_q <= count_popped + CountWidth'(push_valid_i);
    end
  end

  // Payload, shifted on a pop and appended on a push
  always_ff @(posedge clk_i) begin
    for (int unsigned entry = 0; entry < DEPTH; entry++) begin
      if (push_valid_i && (count_popped == CountWidth'(entry))) begin
        set_q[entry]  <= push_set_i;
        word_q[entry] <= push_word_i;
      end else if (pop_i && valid_q[0] && (entry + 1 < DEPTH)) begin
        set_q[entry]  <= set_q[(entry+1)%DEPTH];
        word_q[entry] <= word_q[(entry+1)%DEPTH];
      end
    end
  end

  // Forward the newest word of the set
  // The lookup is made in s2 and its word registered for resolve. The queue of the next cycle
  // holds what this one holds and the push, less a popped head that reaches the RAM too late
  // for this read, so the entries and the push of this cycle cover it.
  always_comb begin
    lookup_word_o = lookup_word_i;
    for (int unsigned entry = 0; entry < DEPTH; entry++) begin
      if (valid_q[entry] && (set_q[entry] == lookup_set_i)) begin
        lookup_word_o = word_q[entry];
      end
    end
    if (push_valid_i && (push_set_i == lookup_set_i)) begin
      lookup_word_o = push_word_i;
    end
  end

endmodule
