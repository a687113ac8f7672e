// Write data port request checker

module chx_tag_pipe_wdb_chk
  import chx_pkg::*;
(
    input logic     clk_i,
    input logic     rst_ni,
    input logic     axi_bank_wr_valid_i,
    // Only some fields of these structures are checked
    /* verilator lint_off UNUSEDSIGNAL */
    input line_op_t axi_bank_wr_op_i,
    input logic     trk_bank_op_valid_i,
    input trk_op_t  trk_bank_op_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic     bank_axi_wdb_req_o,
    input slot_t    bank_axi_wdb_slot_o
);

  logic write_candidate;
  logic tracker_candidate;

  // Write-class candidates with the requested slot
  assign write_candidate = axi_bank_wr_valid_i && (axi_bank_wr_op_i.mode == MODE_WB) &&
      (axi_bank_wr_op_i.slot == bank_axi_wdb_slot_o);
  assign tracker_candidate = trk_bank_op_valid_i && trk_bank_op_i.primary.is_write &&
      (((trk_bank_op_i.kind == TOP_FILL) && trk_bank_op_i.primary_valid) ||
       (trk_bank_op_i.kind == TOP_REPLAY)) &&
      (trk_bank_op_i.primary.slot == bank_axi_wdb_slot_o);

  default clocking @(posedge clk_i);
  endclocking

  default disable iff (!rst_ni);

  // The read port is asked for only on behalf of a write
  a_wdb_request_write_class :
  assert property (bank_axi_wdb_req_o |-> write_candidate || tracker_candidate);
  c_wdb_request_tracker :
  cover property (bank_axi_wdb_req_o && tracker_candidate && !write_candidate);

endmodule

bind chx_tag_pipe chx_tag_pipe_wdb_chk u_chx_tag_pipe_wdb_chk (
    .clk_i              (clk_i),
    .rst_ni             (rst_ni),
    .axi_bank_wr_valid_i(axi_bank_wr_valid_i),
    .axi_bank_wr_op_i   (axi_bank_wr_op_i),
    .trk_bank_op_valid_i(trk_bank_op_valid_i),
    .trk_bank_op_i      (trk_bank_op_i),
    .bank_axi_wdb_req_o (bank_axi_wdb_req_o),
    .bank_axi_wdb_slot_o(bank_axi_wdb_slot_o)
);
