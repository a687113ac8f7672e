// Tracker CAM checker

module chx_tracker_cam_chk
  import chx_pkg::*;
#(
    parameter int unsigned ENTRIES = TRK_ENTRIES
) (
    input logic               clk_i,
    input logic               rst_ni,
    input logic [ENTRIES-1:0] match_s2,
    input logic [ENTRIES-1:0] match_q3,
    input logic [ENTRIES-1:0] lookup_match,
    input logic [ENTRIES-1:0] hit_vector
);

  default clocking @(posedge clk_i);
  endclocking

  default disable iff (!rst_ni);

  // At most one live or created entry a line
  a_one_match :
  assert property ($onehot0(match_s2));
  c_match :
  cover property (|match_s2);
  a_one_match_created :
  assert property ($onehot0(lookup_match));
  c_match_created :
  cover property ((lookup_match & ~match_q3) != '0);

  // An entry freed between compare and resolve is not reported
  a_masked :
  assert property ($onehot0(hit_vector));
  c_masked :
  cover property ((|lookup_match) && !(|hit_vector));

endmodule

bind chx_tracker_cam chx_tracker_cam_chk #(
    .ENTRIES(ENTRIES)
) u_chx_tracker_cam_chk (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .match_s2    (match_s2),
    .match_q3    (match_q3),
    .lookup_match(lookup_match),
    .hit_vector  (hit_vector)
);
