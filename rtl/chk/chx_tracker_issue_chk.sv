// Tracker issue checker

module chx_tracker_issue_chk
  import chx_pkg::*;
#(
    parameter int unsigned ENTRIES = TRK_ENTRIES
) (
    input logic clk_i,
    input logic rst_ni,
    input logic push_valid,
    input logic op_push_ready,
    input logic build_valid_q,
    input logic op_valid_o,
    input logic pick_valid,
    input logic fill_read_valid_o,
    input logic fill_grant_i,
    input logic fill_want_o,
    input logic pick_direct,
    input logic [ENTRIES-1:0] apply_onehot_q,
    input trk_idx_t direct_idx_i
);

  default clocking @(posedge clk_i);
  endclocking

  default disable iff (!rst_ni);

  // The room check keeps a place for every built operation
  a_room :
  assert property (push_valid |-> op_push_ready);
  c_back_to_back :
  cover property (pick_valid ##1 pick_valid);

  // A built operation is offered in the cycle it is built
  a_built_offered :
  assert property (build_valid_q |-> op_valid_o);
  c_built_direct :
  cover property (build_valid_q && !push_valid);

  // A completion made ready by this cycle's grant or data was not picked in the last cycle
  a_direct_fresh :
  assert property (pick_valid && pick_direct |-> !apply_onehot_q[direct_idx_i]);
  c_direct_pick :
  cover property (pick_valid && pick_direct);

  // A fill is read only with the shared port
  a_fill_port :
  assert property (fill_read_valid_o |-> $past(fill_want_o && fill_grant_i));
  c_fill_refused :
  cover property (fill_want_o && !fill_grant_i);

endmodule

bind chx_tracker_issue chx_tracker_issue_chk #(
    .ENTRIES(ENTRIES)
) u_chx_tracker_issue_chk (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .push_valid       (push_valid),
    .op_push_ready    (op_push_ready),
    .build_valid_q    (build_valid_q),
    .op_valid_o       (op_valid_o),
    .pick_valid       (pick_valid),
    .fill_read_valid_o(fill_read_valid_o),
    .fill_grant_i     (fill_grant_i),
    .fill_want_o      (fill_want_o),
    .pick_direct      (pick_direct),
    .apply_onehot_q   (apply_onehot),
    .direct_idx_i     (direct_idx_i)
);
