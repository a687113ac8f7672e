// Tracker violation queue checker

module chx_tracker_vio_chk
  import chx_pkg::*;
#(
    parameter int unsigned SOURCES = 3,
    parameter int unsigned DEPTH   = 4
) (
    input logic                     clk_i,
    input logic                     rst_ni,
    input violation_t [SOURCES-1:0] vio_i,
    input logic       [        3:0] count_q,
    input violation_t               vio_o
);

  default clocking @(posedge clk_i);
  endclocking

  default disable iff (!rst_ni);

  int unsigned arriving;
  int unsigned kept;
  int unsigned dropped;

  // Reports beyond the room left after the head leaves are dropped
  always_comb begin
    arriving = 0;
    for (int unsigned source = 0; source < SOURCES; source++) begin
      arriving += int'(vio_i[source].valid);
    end
    kept = int'(count_q) - int'(count_q != '0);
    dropped = (kept + arriving > DEPTH) ? kept + arriving - DEPTH : 0;
  end

  // Every dropped report is counted with the next head, and that head is a report
  a_lost_counted :
  assert property (32'(vio_o.lost) == $past(dropped));
  a_lost_with_report :
  assert property (vio_o.lost != '0 |-> vio_o.valid);
  c_report :
  cover property (vio_o.valid ##1 vio_o.valid);
  c_lost :
  cover property (vio_o.lost != '0);

endmodule

bind chx_tracker_vio chx_tracker_vio_chk #(
    .SOURCES(SOURCES),
    .DEPTH  (DEPTH)
) u_chx_tracker_vio_chk (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .vio_i  (vio_i),
    .count_q(4'(count_q)),
    .vio_o  (vio_o)
);
