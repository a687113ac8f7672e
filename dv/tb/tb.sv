// Chamonix-DCOH top-level testbench

module tb;
  timeunit 1ns; timeprecision 1ps;

  import chx_pkg::*;
  import chx_tb_pkg::*;
  import chx_model_dpi_pkg::*;

  logic clk;
  logic rst_n;

  // AXI
  logic axi_aw_valid;
  logic axi_aw_ready;
  axi_ax_t axi_aw;
  logic axi_w_valid;
  logic axi_w_ready;
  axi_w_t axi_w;
  logic axi_b_valid;
  logic axi_b_ready;
  axi_b_t axi_b;
  logic axi_ar_valid;
  logic axi_ar_ready;
  axi_ax_t axi_ar;
  logic axi_r_valid;
  logic axi_r_ready;
  axi_r_t axi_r;

  // Host channels
  logic h2d_req_valid;
  h2d_req_t h2d_req;
  credit_t h2d_req_credit;
  logic h2d_rsp_valid;
  h2d_rsp_t h2d_rsp;
  credit_t h2d_rsp_credit;
  logic h2d_data_valid;
  h2d_data_t h2d_data;
  credit_t h2d_data_credit;
  logic d2h_req_valid;
  d2h_req_t d2h_req;
  credit_t d2h_req_credit;
  logic d2h_rsp_valid;
  d2h_rsp_t d2h_rsp;
  credit_t d2h_rsp_credit;
  logic d2h_data_valid;
  d2h_data_t d2h_data;
  credit_t d2h_data_credit;
  logic link_ready;

  // APB
  apb_req_t apb_req;
  apb_rsp_t apb_rsp;
  logic irq;

  // Clock at 400 MHz
  initial clk = 1'b0;
  always #1.25 clk = ~clk;

  always @(posedge clk) cycle <= cycle + 1;

  chx_dcoh dut (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .axi_aw_valid_i   (axi_aw_valid),
      .axi_aw_ready_o   (axi_aw_ready),
      .axi_aw_i         (axi_aw),
      .axi_w_valid_i    (axi_w_valid),
      .axi_w_ready_o    (axi_w_ready),
      .axi_w_i          (axi_w),
      .axi_b_valid_o    (axi_b_valid),
      .axi_b_ready_i    (axi_b_ready),
      .axi_b_o          (axi_b),
      .axi_ar_valid_i   (axi_ar_valid),
      .axi_ar_ready_o   (axi_ar_ready),
      .axi_ar_i         (axi_ar),
      .axi_r_valid_o    (axi_r_valid),
      .axi_r_ready_i    (axi_r_ready),
      .axi_r_o          (axi_r),
      .h2d_req_valid_i  (h2d_req_valid),
      .h2d_req_i        (h2d_req),
      .h2d_req_credit_o (h2d_req_credit),
      .h2d_rsp_valid_i  (h2d_rsp_valid),
      .h2d_rsp_i        (h2d_rsp),
      .h2d_rsp_credit_o (h2d_rsp_credit),
      .h2d_data_valid_i (h2d_data_valid),
      .h2d_data_i       (h2d_data),
      .h2d_data_credit_o(h2d_data_credit),
      .d2h_req_valid_o  (d2h_req_valid),
      .d2h_req_o        (d2h_req),
      .d2h_req_credit_i (d2h_req_credit),
      .d2h_rsp_valid_o  (d2h_rsp_valid),
      .d2h_rsp_o        (d2h_rsp),
      .d2h_rsp_credit_i (d2h_rsp_credit),
      .d2h_data_valid_o (d2h_data_valid),
      .d2h_data_o       (d2h_data),
      .d2h_data_credit_i(d2h_data_credit),
      .link_ready_o     (link_ready),
      .apb_req_i        (apb_req),
      .apb_rsp_o        (apb_rsp),
      .irq_o            (irq)
  );

  chx_tb_axi axi (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .axi_aw_valid_o(axi_aw_valid),
      .axi_aw_ready_i(axi_aw_ready),
      .axi_aw_o      (axi_aw),
      .axi_w_valid_o (axi_w_valid),
      .axi_w_ready_i (axi_w_ready),
      .axi_w_o       (axi_w),
      .axi_b_valid_i (axi_b_valid),
      .axi_b_ready_o (axi_b_ready),
      .axi_b_i       (axi_b),
      .axi_ar_valid_o(axi_ar_valid),
      .axi_ar_ready_i(axi_ar_ready),
      .axi_ar_o      (axi_ar),
      .axi_r_valid_i (axi_r_valid),
      .axi_r_ready_o (axi_r_ready),
      .axi_r_i       (axi_r)
  );

  chx_tb_host host (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .h2d_req_valid_o  (h2d_req_valid),
      .h2d_req_o        (h2d_req),
      .h2d_req_credit_i (h2d_req_credit),
      .h2d_rsp_valid_o  (h2d_rsp_valid),
      .h2d_rsp_o        (h2d_rsp),
      .h2d_rsp_credit_i (h2d_rsp_credit),
      .h2d_data_valid_o (h2d_data_valid),
      .h2d_data_o       (h2d_data),
      .h2d_data_credit_i(h2d_data_credit),
      .d2h_req_valid_i  (d2h_req_valid),
      .d2h_req_i        (d2h_req),
      .d2h_req_credit_o (d2h_req_credit),
      .d2h_rsp_valid_i  (d2h_rsp_valid),
      .d2h_rsp_i        (d2h_rsp),
      .d2h_rsp_credit_o (d2h_rsp_credit),
      .d2h_data_valid_i (d2h_data_valid),
      .d2h_data_i       (d2h_data),
      .d2h_data_credit_o(d2h_data_credit),
      .link_ready_i     (link_ready)
  );

  chx_tb_apb apb (
      .clk_i    (clk),
      .rst_ni   (rst_n),
      .apb_req_o(apb_req),
      .apb_rsp_i(apb_rsp)
  );

  chx_tb_cov cov (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .link_ready_i    (link_ready),
      .axi_aw_valid_i  (axi_aw_valid),
      .axi_aw_ready_i  (axi_aw_ready),
      .axi_aw_i        (axi_aw),
      .axi_w_valid_i   (axi_w_valid),
      .axi_w_ready_i   (axi_w_ready),
      .axi_w_i         (axi_w),
      .axi_b_valid_i   (axi_b_valid),
      .axi_b_ready_i   (axi_b_ready),
      .axi_b_i         (axi_b),
      .axi_ar_valid_i  (axi_ar_valid),
      .axi_ar_ready_i  (axi_ar_ready),
      .axi_ar_i        (axi_ar),
      .h2d_req_valid_i (h2d_req_valid),
      .h2d_req_i       (h2d_req),
      .h2d_rsp_valid_i (h2d_rsp_valid),
      .h2d_rsp_i       (h2d_rsp),
      .h2d_data_valid_i(h2d_data_valid),
      .h2d_data_i      (h2d_data),
      .d2h_req_valid_i (d2h_req_valid),
      .d2h_req_i       (d2h_req),
      .apb_req_i       (apb_req),
      .apb_rsp_i       (apb_rsp)
  );

  longint host_oldest_open;
  always @(negedge clk) host_oldest_open = host.answer_oldest_open();

  chx_tb_bound bound (
      .clk_i             (clk),
      .rst_ni            (rst_n),
      .axi_aw_valid_i    (axi_aw_valid),
      .axi_aw_ready_i    (axi_aw_ready),
      .axi_aw_i          (axi_aw),
      .axi_w_valid_i     (axi_w_valid),
      .axi_w_ready_i     (axi_w_ready),
      .axi_b_valid_i     (axi_b_valid),
      .axi_b_ready_i     (axi_b_ready),
      .axi_b_i           (axi_b),
      .axi_ar_valid_i    (axi_ar_valid),
      .axi_ar_ready_i    (axi_ar_ready),
      .axi_ar_i          (axi_ar),
      .axi_r_valid_i     (axi_r_valid),
      .axi_r_ready_i     (axi_r_ready),
      .axi_r_i           (axi_r),
      .h2d_req_valid_i   (h2d_req_valid),
      .h2d_req_i         (h2d_req),
      .h2d_rsp_valid_i   (h2d_rsp_valid),
      .h2d_rsp_i         (h2d_rsp),
      .h2d_data_valid_i  (h2d_data_valid),
      .h2d_data_i        (h2d_data),
      .d2h_req_valid_i   (d2h_req_valid),
      .d2h_req_i         (d2h_req),
      .link_ready_i      (link_ready),
      .apb_req_i         (apb_req),
      .apb_rsp_i         (apb_rsp),
      .irq_i             (irq),
      .host_latency_max_i(host.answer_latency_max),
      .host_oldest_open_i(host_oldest_open),
      .host_credit_gap_i (host.credit_gap_max)
  );

  // Model errors become testbench errors
  int model_errors_seen;
  always @(negedge clk) begin
    while (chx_model_error_count() > model_errors_seen) begin
      automatic string message = chx_model_next_error();
      model_errors_seen++;
      if (message.len() != 0) tb_error({"model: ", message});
      else if (model_errors_seen == chx_model_error_count())
        tb_error("model: further errors not kept");
    end
  end

  // Give the reset a falling edge before the first clock edge, because a reset
  // held low from time zero never triggers the asynchronous reset of a random
  // start state
  initial begin
    #0.5 rst_n = 1'b1;
    #0.2 rst_n = 1'b0;
  end

  // Nothing is accepted or offered while reset is asserted. The first edge is
  // not checked: a flop behind the internal reset whose random start value is
  // already low sees no reset edge, so the simulator clears it only there.
  always @(posedge clk) begin
    if (!rst_n && cycle > 0) begin
      if (link_ready !== 1'b0) tb_error("link_ready_o is not low in reset");
      if (d2h_req_valid === 1'b1 || d2h_rsp_valid === 1'b1 || d2h_data_valid === 1'b1)
        tb_error("D2H valid high in reset");
      if (h2d_req_credit != 0 || h2d_rsp_credit != 0 || h2d_data_credit != 0)
        tb_error("H2D credit returned in reset");
      if (axi_ar_ready === 1'b1 || axi_aw_ready === 1'b1 || axi_w_ready === 1'b1)
        tb_error("AXI ready high in reset");
    end
  end

  `include "chx_tb_tests.svh"
  `include "chx_tb_tests_sys.svh"
  `include "chx_tb_tests_mut.svh"
  `include "chx_tb_tests_progress.svh"
  `include "chx_tb_tests_share.svh"
  `include "chx_tb_tests_wait.svh"
  `include "chx_tb_tests_order.svh"
  `include "chx_tb_tests_evict.svh"

endmodule
