// Host interface violation queue checker

module chx_host_if_vio_queue_chk
  import chx_pkg::*;
#(
    parameter int unsigned INPUTS = 3,
    parameter int unsigned DEPTH  = 4
) (
    input logic              clk_i,
    input logic              rst_ni,
    input logic [INPUTS-1:0] vio_valid_i,
    input logic [       3:0] count_q,
    input violation_t        vio_o
);

  default clocking @(posedge clk_i);
  endclocking

  default disable iff (!rst_ni);

  int unsigned arriving;
  int unsigned dropped;

  // Reports beyond the room at the start of the cycle are dropped
  always_comb begin
    arriving = 0;
    for (int unsigned input_index = 0; input_index < INPUTS; input_index++) begin
      arriving += int'(vio_valid_i[input_index]);
    end
    dropped = (int'(count_q) + arriving > DEPTH) ? int'(count_q) + arriving - DEPTH : 0;
  end

  // Every dropped report is counted in the next cycle, beside a report
  a_lost_counted :
  assert property (32'(vio_o.lost) == $past(dropped));
  a_lost_with_report :
  assert property (vio_o.lost != '0 |-> vio_o.valid);
  a_count_bound :
  assert property (int'(count_q) <= DEPTH);
  c_lost :
  cover property (vio_o.lost != '0);
  c_lost_all :
  cover property (int'(vio_o.lost) == INPUTS);

endmodule

bind chx_host_if_vio_queue chx_host_if_vio_queue_chk #(
    .INPUTS(INPUTS),
    .DEPTH (DEPTH)
) u_chx_host_if_vio_queue_chk (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .vio_valid_i(vio_valid_i),
    .count_q    (4'(count_q)),
    .vio_o      (vio_o)
);
