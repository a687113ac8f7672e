// Snoop rule checker

module chx_snoop_engine_rules_chk
  import chx_pkg::*;
(
    input logic       clk_i,
    input logic       rst_ni,
    input logic       event_push,
    input logic       event_push_ready,
    input violation_t snp_ctl_vio_o
);

  default clocking @(posedge clk_i);
  endclocking

  default disable iff (!rst_ni);

  // The accept throttle keeps room for every rule break, so none is dropped
  a_event_room :
  assert property (event_push |-> event_push_ready);
  a_nothing_lost :
  assert property (snp_ctl_vio_o.lost == '0);
  c_grant_pull :
  cover property (snp_ctl_vio_o.valid && (snp_ctl_vio_o.kind == VIO_GRANT_SNOOPED) &&
                  (snp_ctl_vio_o.opcode != 4'(H2D_GO)));

endmodule

bind chx_snoop_engine_rules chx_snoop_engine_rules_chk u_chx_snoop_engine_rules_chk (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .event_push      (event_push),
    .event_push_ready(event_push_ready),
    .snp_ctl_vio_o   (snp_ctl_vio_o)
);
