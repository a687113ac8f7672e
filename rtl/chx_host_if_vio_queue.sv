// Host interface violation queue

module chx_host_if_vio_queue
  import chx_pkg::*;
#(
    parameter int unsigned INPUTS = 3,
    parameter int unsigned DEPTH = 4,
    localparam int unsigned PointerW = $clog2(DEPTH),
    localparam int unsigned CountW = $clog2(DEPTH + 1)
) (
    input  logic                    clk_i,
    input  logic                    rst_ni,
    input  logic       [INPUTS-1:0] vio_valid_i,
    input  violation_t [INPUTS-1:0] vio_i,
    output violation_t              vio_o
);

  violation_t storage_q[DEPTH];
  logic [PointerW-1:0] write_pointer_q;
  logic [PointerW-1:0] read_pointer_q;
  logic [CountW-1:0] count_q;
  logic [CountW-1:0] room;
  logic [CountW-1:0] pushed;
  logic [INPUTS-1:0] push;
  logic [PointerW-1:0] push_pointer[INPUTS];
  logic pop;
  logic [1:0] lost;
  logic [1:0] lost_q;

  // Place the inputs in order behind the tail while there is room, count the rest as lost
  assign room = CountW'(DEPTH) - count_q;

  always_comb begin
    pushed = '0;
    lost   = '0;
    for (int unsigned input_index = 0; input_index < INPUTS; input_index++) begin
      push_pointer[input_index] = write_pointer_q + PointerW'(pushed);
      push[input_index] = vio_valid_i[input_index] && (pushed < room);
      pushed = pushed + CountW'(push[input_index]);
      lost = lost + 2'(vio_valid_i[input_index] && !push[input_index]);
    end
  end

  assign pop = (count_q != '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_pointer_q <= '0;
      read_pointer_q <= '0;
      count_q <= '0;
      lost_q <= '0;
    end else begin
      write_pointer_q <= write_pointer_q + PointerW'(pushed);
      read_pointer_q <= read_pointer_q + PointerW'(pop);
      count_q <= count_q + pushed - CountW'(pop);
      lost_q <= lost;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned input_index = 0; input_index < INPUTS; input_index++) begin
      if (push[input_index]) begin
        storage_q[push_pointer[input_index]] <= vio_i[input_index];
      end
    end
  end

  // Hand the head on, one a cycle, with the count lost in the cycle before
  always_comb begin
    vio_o = '0;
    if (pop) begin
      vio_o = storage_q[read_pointer_q];
      vio_o.valid = 1'b1;
    end
    vio_o.lost = lost_q;
  end

endmodule
