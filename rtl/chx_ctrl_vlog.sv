// Violation log

module chx_ctrl_vlog
  import chx_pkg::*;
#(
    parameter int unsigned INPUTS = 4,
    localparam int unsigned PointerW = $clog2(VLOG_ENTRIES),
    localparam int unsigned CountW = $clog2(VLOG_ENTRIES + 1),
    localparam int unsigned InputCountW = $clog2(INPUTS * 4 + 1)
) (
    input  logic                    clk_i,
    input  logic                    rst_ni,
    input  violation_t [INPUTS-1:0] vio_i,
    input  logic                    pop_i,
    input  logic                    overflow_clear_i,
    output logic       [CountW-1:0] count_o,
    output logic       [      31:0] overflow_o,
    output violation_t              head_o
);

  violation_t storage_q[VLOG_ENTRIES];
  logic [VLOG_ENTRIES-1:0] write_position_q;
  logic [PointerW-1:0] read_pointer_q;
  logic [CountW-1:0] count_q;
  logic [CountW-1:0] count_d;
  logic [CountW-1:0] count_kept;
  logic [CountW-1:0] count_popped;
  // room_q[k] is set while at least k + 1 entries are free
  logic [INPUTS-1:0] room_q;
  logic [INPUTS-1:0] room_d;
  logic [INPUTS-1:0] room_kept;
  logic [INPUTS-1:0] room_popped;
  logic [31:0] overflow_q;
  logic [InputCountW-1:0] pushed;
  logic [InputCountW-1:0] lost;
  logic [INPUTS-1:0] push;
  logic [VLOG_ENTRIES-1:0] push_position[INPUTS];
  logic [VLOG_ENTRIES-1:0] write_position_d;
  logic pop;
  logic [31:0] overflow_plus[2**InputCountW];

  function automatic logic [VLOG_ENTRIES-1:0] rotate(input logic [VLOG_ENTRIES-1:0] position,
                                                     input logic [InputCountW-1:0] steps);
    logic [VLOG_ENTRIES-1:0] rotated;
    for (int unsigned entry = 0; entry < VLOG_ENTRIES; entry++) begin
      rotated[(entry+int'(steps))%VLOG_ENTRIES] = position[entry];
    end
    return rotated;
  endfunction

  // Log the inputs in order while there is room, count the rest and those dropped before as lost
  always_comb begin
    pushed = '0;
    lost   = '0;
    for (int unsigned input_index = 0; input_index < INPUTS; input_index++) begin
      automatic logic [InputCountW-1:0] ahead = '0;
      automatic logic room = 1'b0;
      for (int unsigned other = 0; other < input_index; other++) begin
        ahead = ahead + InputCountW'(vio_i[other].valid);
      end
      for (int unsigned free = 0; free < INPUTS; free++) begin
        room = room || (room_q[free] && (ahead == InputCountW'(free)));
      end
      push[input_index] = vio_i[input_index].valid && room;
      push_position[input_index] = rotate(write_position_q, ahead);
      pushed = pushed + InputCountW'(push[input_index]);
      lost = lost + InputCountW'(vio_i[input_index].valid && !push[input_index]) +
          InputCountW'(vio_i[input_index].lost);
    end
  end

  // Form the count and room flags with and without a pop
  // The pop comes from the register bus input late in the cycle, so it only picks one of the two.
  assign pop = pop_i && (count_q != '0);
  assign count_kept = count_q + CountW'(pushed);
  assign count_popped = count_kept - 1'b1;
  assign count_d = pop ? count_popped : count_kept;
  assign write_position_d = rotate(write_position_q, pushed);

  always_comb begin
    for (int unsigned free = 0; free < INPUTS; free++) begin
      room_kept[free] = (32'(count_kept) + free + 1) <= VLOG_ENTRIES;
      room_popped[free] = (32'(count_popped) + free + 1) <= VLOG_ENTRIES;
    end
  end

  assign room_d = pop ? room_popped : room_kept;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_position_q <= VLOG_ENTRIES'(1);
      read_pointer_q <= '0;
      count_q <= '0;
      room_q <= '1;
    end else begin
      write_position_q <= write_position_d;
      read_pointer_q <= read_pointer_q + PointerW'(pop);
      count_q <= count_d;
      room_q <= room_d;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned entry = 0; entry < VLOG_ENTRIES; entry++) begin
      for (int unsigned input_index = 0; input_index < INPUTS; input_index++) begin
        if (push[input_index] && push_position[input_index][entry]) begin
          storage_q[entry] <= vio_i[input_index];
        end
      end
    end
  end

  // Count lost entries, saturating. The sum for every possible loss is formed from the register
  // alone (below), so the loss count, which comes late, only selects one and stays off the
  // carry chain.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      overflow_q <= '0;
    end else if (overflow_clear_i) begin
      overflow_q <= 32'(lost);
    end else if (lost != '0) begin
      overflow_q <= overflow_plus[lost];
    end
  end

  // Form the saturated sums
  always_comb begin
    for (int unsigned step = 0; step < 2 ** InputCountW; step++) begin
      automatic logic [32:0] sum = {1'b0, overflow_q} + 33'(step);
      overflow_plus[step] = sum[32] ? '1 : sum[31:0];
    end
  end

  // Head of the log, zero when empty
  always_comb begin
    head_o = '0;
    if (count_q != '0) begin
      head_o = storage_q[read_pointer_q];
    end
  end

  assign count_o = count_q;
  assign overflow_o = overflow_q;

endmodule
