// Reset from unknown state

module tb_reset_x;
  timeunit 1ns; timeprecision 1ps;

  import chx_pkg::*;

  localparam int ResetCycles = 8;
  localparam int CheckCycles = 32;

  logic clk;
  logic rst_n;
  int cycle;
  int errors;
  string names;

  logic axi_aw_ready;
  logic axi_w_ready;
  logic axi_b_valid;
  axi_b_t axi_b;
  logic axi_ar_ready;
  logic axi_r_valid;
  axi_r_t axi_r;
  credit_t h2d_req_credit;
  credit_t h2d_rsp_credit;
  credit_t h2d_data_credit;
  logic d2h_req_valid;
  d2h_req_t d2h_req;
  logic d2h_rsp_valid;
  d2h_rsp_t d2h_rsp;
  logic d2h_data_valid;
  d2h_data_t d2h_data;
  logic link_ready;
  apb_rsp_t apb_rsp;
  logic irq;

  initial clk = 1'b0;
  always #1.25 clk = ~clk;

  // Hold every input idle, so only the start state is unknown
  chx_dcoh dut (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .axi_aw_valid_i   (1'b0),
      .axi_aw_ready_o   (axi_aw_ready),
      .axi_aw_i         ('0),
      .axi_w_valid_i    (1'b0),
      .axi_w_ready_o    (axi_w_ready),
      .axi_w_i          ('0),
      .axi_b_valid_o    (axi_b_valid),
      .axi_b_ready_i    (1'b0),
      .axi_b_o          (axi_b),
      .axi_ar_valid_i   (1'b0),
      .axi_ar_ready_o   (axi_ar_ready),
      .axi_ar_i         ('0),
      .axi_r_valid_o    (axi_r_valid),
      .axi_r_ready_i    (1'b0),
      .axi_r_o          (axi_r),
      .h2d_req_valid_i  (1'b0),
      .h2d_req_i        ('0),
      .h2d_req_credit_o (h2d_req_credit),
      .h2d_rsp_valid_i  (1'b0),
      .h2d_rsp_i        ('0),
      .h2d_rsp_credit_o (h2d_rsp_credit),
      .h2d_data_valid_i (1'b0),
      .h2d_data_i       ('0),
      .h2d_data_credit_o(h2d_data_credit),
      .d2h_req_valid_o  (d2h_req_valid),
      .d2h_req_o        (d2h_req),
      .d2h_req_credit_i ('0),
      .d2h_rsp_valid_o  (d2h_rsp_valid),
      .d2h_rsp_o        (d2h_rsp),
      .d2h_rsp_credit_i ('0),
      .d2h_data_valid_o (d2h_data_valid),
      .d2h_data_o       (d2h_data),
      .d2h_data_credit_i('0),
      .link_ready_o     (link_ready),
      .apb_req_i        ('0),
      .apb_rsp_o        (apb_rsp),
      .irq_o            (irq)
  );

  // Gather the control outputs, payloads left out
  function automatic string unknown_controls();
    string names = "";
    if ($isunknown(axi_aw_ready)) names = {names, " axi_aw_ready_o"};
    if ($isunknown(axi_w_ready)) names = {names, " axi_w_ready_o"};
    if ($isunknown(axi_b_valid)) names = {names, " axi_b_valid_o"};
    if ($isunknown(axi_ar_ready)) names = {names, " axi_ar_ready_o"};
    if ($isunknown(axi_r_valid)) names = {names, " axi_r_valid_o"};
    if ($isunknown(h2d_req_credit)) names = {names, " h2d_req_credit_o"};
    if ($isunknown(h2d_rsp_credit)) names = {names, " h2d_rsp_credit_o"};
    if ($isunknown(h2d_data_credit)) names = {names, " h2d_data_credit_o"};
    if ($isunknown(d2h_req_valid)) names = {names, " d2h_req_valid_o"};
    if ($isunknown(d2h_rsp_valid)) names = {names, " d2h_rsp_valid_o"};
    if ($isunknown(d2h_data_valid)) names = {names, " d2h_data_valid_o"};
    if ($isunknown(link_ready)) names = {names, " link_ready_o"};
    if ($isunknown(apb_rsp.pready)) names = {names, " apb_rsp_o.pready"};
    if ($isunknown(apb_rsp.pslverr)) names = {names, " apb_rsp_o.pslverr"};
    if ($isunknown(irq)) names = {names, " irq_o"};
    return names;
  endfunction

  // Drive the reset, then check the controls on every falling edge
  initial begin
    errors = 0;
    rst_n = 1'b1;
    #0.5 rst_n = 1'b0;
    $display("reset_x: reset asserted for %0d cycles", ResetCycles);
    repeat (ResetCycles) @(posedge clk);
    @(negedge clk) rst_n = 1'b1;
    $display("reset_x: reset released, checking %0d cycles", CheckCycles);
    for (cycle = 0; cycle < CheckCycles; cycle++) begin
      @(negedge clk);
      names = unknown_controls();
      if (names.len() != 0) begin
        errors++;
        $error("reset_x: cycle %0d after reset, unknown:%s", cycle, names);
      end
    end
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED (%0d cycles with unknown controls)", errors);
    $finish;
  end

endmodule
