// Accelerator port checker

module chx_axi_port_chk
  import chx_pkg::*;
#(
    localparam int unsigned ReadCountWidth = $clog2(AXI_RD_OUTSTANDING + 1)
) (
    input logic                            clk_i,
    input logic                            rst_ni,
    input logic                            running_q,
    input logic       [ReadCountWidth-1:0] read_count_q,
    input logic                            axi_aw_valid_i,
    input logic                            axi_aw_ready_o,
    input logic                            axi_w_valid_i,
    input logic                            axi_w_ready_o,
    input logic                            axi_b_valid_o,
    input logic                            axi_b_ready_i,
    input axi_b_t                          axi_b_o,
    input logic                            axi_ar_valid_i,
    input logic                            axi_ar_ready_o,
    input axi_ax_t                         axi_ar_i,
    input logic                            axi_r_valid_o,
    input logic                            axi_r_ready_i,
    input axi_r_t                          axi_r_o,
    input logic                            ctl_axi_drain_active_i,
    input logic                            axi_ctl_idle_o,
    input logic       [         BANKS-1:0] axi_bank_rd_valid_o,
    input line_op_t   [         BANKS-1:0] axi_bank_rd_op_o,
    input logic       [         BANKS-1:0] bank_axi_rd_ready_i,
    input logic       [         BANKS-1:0] axi_bank_wr_valid_o,
    input line_op_t   [         BANKS-1:0] axi_bank_wr_op_o,
    input logic       [         BANKS-1:0] bank_axi_wr_ready_i,
    input logic       [         BANKS-1:0] bank_axi_wdb_req_i,
    input logic       [         BANKS-1:0] axi_bank_wdb_gnt_o,
    input logic       [         BANKS-1:0] bank_axi_rdb_valid_i,
    input rdb_write_t [         BANKS-1:0] bank_axi_rdb_i,
    input logic       [         BANKS-1:0] bank_axi_wr_done_valid_i,
    input logic                            trk_axi_pull_valid_i,
    input wr_pull_t                        trk_axi_pull_i,
    input logic                            axi_trk_pull_ready_o,
    input logic                            axi_trk_pull_done_valid_o,
    input logic                            axi_hif_data_valid_o,
    input d2h_data_t                       axi_hif_data_o,
    input logic                            hif_axi_data_ready_i
);

  localparam logic [ReadCountWidth-1:0] ReadLimit = ReadCountWidth'(AXI_RD_OUTSTANDING);

  default clocking @(posedge clk_i);
  endclocking

  default disable iff (!rst_ni);

  // Nothing is offered or accepted in reset
  // The first edge is skipped because a simulation from a random start state
  // only applies the asynchronous reset at that edge.
  a_quiet_in_reset :
  assert property (disable iff (1'b0) !rst_ni ##1 !rst_ni |-> !(axi_ar_ready_o || axi_aw_ready_o ||
      axi_w_ready_o || axi_r_valid_o || axi_b_valid_o || (axi_bank_rd_valid_o != '0) ||
      (axi_bank_wr_valid_o != '0) || (axi_bank_wdb_gnt_o != '0) || axi_trk_pull_ready_o ||
      axi_trk_pull_done_valid_o || axi_hif_data_valid_o));
  c_reset_released :
  cover property (disable iff (1'b0) !rst_ni ##1 rst_ni);

  // Record the bank that took each read slot, until it fills the slot
  logic [RDB_ENTRIES-1:0] slot_out_q;
  logic [RDB_ENTRIES-1:0] slot_bank_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_out_q  <= '0;
      slot_bank_q <= '0;
    end else begin
      for (int unsigned bank = 0; bank < BANKS; bank++) begin
        if (bank_axi_rdb_valid_i[bank]) begin
          slot_out_q[bank_axi_rdb_i[bank].slot] <= 1'b0;
        end
        if (axi_bank_rd_valid_o[bank] && bank_axi_rd_ready_i[bank]) begin
          slot_out_q[axi_bank_rd_op_o[bank].slot]  <= 1'b1;
          slot_bank_q[axi_bank_rd_op_o[bank].slot] <= 1'(bank);
        end
      end
    end
  end

  // A bank fills only a read slot that it took
  for (genvar bank = 0; bank < BANKS; bank++) begin : gen_fill
    a_fill_taken :
    assert property (bank_axi_rdb_valid_i[bank] |-> slot_out_q[bank_axi_rdb_i[bank].slot] &&
                     (slot_bank_q[bank_axi_rdb_i[bank].slot] == 1'(bank)));
  end

  // One bank can hold most of the read slot pool
  c_bank_over_half :
  cover property ($countones(slot_out_q & ~slot_bank_q) > RDB_ENTRIES / 2);

  // Controls known
  a_controls_known :
  assert property (!$isunknown(
      {
        axi_ar_ready_o,
        axi_aw_ready_o,
        axi_w_ready_o,
        axi_r_valid_o,
        axi_b_valid_o,
        axi_bank_rd_valid_o,
        axi_bank_wr_valid_o,
        axi_bank_wdb_gnt_o,
        axi_trk_pull_ready_o,
        axi_trk_pull_done_valid_o,
        axi_hif_data_valid_o,
        axi_ctl_idle_o
      }
  ));
  c_all_ready :
  cover property (axi_ar_ready_o && axi_aw_ready_o && axi_w_ready_o);

  // Outputs hold while stalled
  a_r_stable :
  assert property (axi_r_valid_o && !axi_r_ready_i |=> axi_r_valid_o && $stable(axi_r_o));
  c_r_stall :
  cover property (axi_r_valid_o && !axi_r_ready_i);

  a_b_stable :
  assert property (axi_b_valid_o && !axi_b_ready_i |=> axi_b_valid_o && $stable(axi_b_o));
  c_b_stall :
  cover property (axi_b_valid_o && !axi_b_ready_i);

  a_hif_stable :
  assert property (axi_hif_data_valid_o && !hif_axi_data_ready_i |=> axi_hif_data_valid_o &&
      $stable(
      axi_hif_data_o
  ));
  c_hif_stall :
  cover property (axi_hif_data_valid_o && !hif_axi_data_ready_i);

  a_r_known :
  assert property (axi_r_valid_o |-> !$isunknown(axi_r_o));
  c_r_slverr :
  cover property (axi_r_valid_o && axi_r_ready_i && axi_r_o.resp == AXI_RESP_SLVERR);

  a_b_known :
  assert property (axi_b_valid_o |-> !$isunknown(axi_b_o));
  c_b_slverr :
  cover property (axi_b_valid_o && axi_b_ready_i && axi_b_o.resp == AXI_RESP_SLVERR);

  a_hif_known :
  assert property (axi_hif_data_valid_o |-> !$isunknown(axi_hif_data_o));
  c_hif_partial :
  cover property (axi_hif_data_valid_o && hif_axi_data_ready_i && !(&axi_hif_data_o.mask));

  a_hif_uncached :
  assert property (axi_hif_data_valid_o |-> !axi_hif_data_o.is_snoop && !axi_hif_data_o.bogus);
  c_hif_sent :
  cover property (axi_hif_data_valid_o && hif_axi_data_ready_i);

  // One operation register a direction, offered to the bank of its line
  a_rd_one_bank :
  assert property ($onehot0(axi_bank_rd_valid_o));
  c_rd_both_banks :
  cover property (axi_bank_rd_valid_o[0] ##1 axi_bank_rd_valid_o[1]);

  a_wr_one_bank :
  assert property ($onehot0(axi_bank_wr_valid_o));
  c_rd_and_wr :
  cover property ((axi_bank_rd_valid_o != '0) && (axi_bank_wr_valid_o != '0));

  for (genvar bank = 0; bank < BANKS; bank++) begin : gen_bank
    a_rd_op_stable :
    assert property (axi_bank_rd_valid_o[bank] && !bank_axi_rd_ready_i[bank] |=>
        axi_bank_rd_valid_o[bank] && $stable(
        axi_bank_rd_op_o[bank]
    ));
    c_rd_op_stall :
    cover property (axi_bank_rd_valid_o[bank] && !bank_axi_rd_ready_i[bank]);

    a_wr_op_stable :
    assert property (axi_bank_wr_valid_o[bank] && !bank_axi_wr_ready_i[bank] |=>
        axi_bank_wr_valid_o[bank] && $stable(
        axi_bank_wr_op_o[bank]
    ));
    c_wr_op_stall :
    cover property (axi_bank_wr_valid_o[bank] && !bank_axi_wr_ready_i[bank]);

    a_rd_op_bank :
    assert property (axi_bank_rd_valid_o[bank] |-> line_bank(
        axi_bank_rd_op_o[bank].line
    ) == 1'(bank) && !axi_bank_rd_op_o[bank].is_write && !$isunknown(
        axi_bank_rd_op_o[bank]
    ));
    c_rd_op_stream :
    cover property (axi_bank_rd_valid_o[bank] && bank_axi_rd_ready_i[bank] &&
        axi_bank_rd_op_o[bank].mode == MODE_STREAM);

    a_wr_op_bank :
    assert property (axi_bank_wr_valid_o[bank] |-> line_bank(
        axi_bank_wr_op_o[bank].line
    ) == 1'(bank) && axi_bank_wr_op_o[bank].is_write && !$isunknown(
        axi_bank_wr_op_o[bank]
    ));
    c_wr_op_partial :
    cover property (axi_bank_wr_valid_o[bank] && bank_axi_wr_ready_i[bank] &&
        !axi_bank_wr_op_o[bank].full_strobe);
  end

  // Write buffer read port
  a_wdb_grant_onehot :
  assert property ($onehot0(axi_bank_wdb_gnt_o));
  c_wdb_contention :
  cover property (bank_axi_wdb_req_i == '1);

  a_wdb_grant_requested :
  assert property ((axi_bank_wdb_gnt_o & ~bank_axi_wdb_req_i) == '0);
  c_wdb_pull_loses :
  cover property (trk_axi_pull_valid_i && (bank_axi_wdb_req_i != '0));

  // Completions from both banks in one cycle
  c_rdb_both :
  cover property (bank_axi_rdb_valid_i == '1);
  c_wr_done_both :
  cover property (bank_axi_wr_done_valid_i == '1);

  // Read bursts in flight
  a_read_count :
  assert property (read_count_q <= ReadLimit);
  c_read_full :
  cover property (read_count_q == ReadLimit);

  a_ar_ready_limit :
  assert property (axi_ar_ready_o |-> running_q && read_count_q != ReadLimit);
  c_ar_wrap :
  cover property (axi_ar_valid_i && axi_ar_ready_o && axi_ar_i.burst == AXI_BURST_WRAP);

  // Pull payload
  a_pull_error_known :
  assert property (trk_axi_pull_valid_i |-> !$isunknown(trk_axi_pull_i));
  c_pull_error :
  cover property (trk_axi_pull_valid_i && axi_trk_pull_ready_o && trk_axi_pull_i.error);

  // Idle during a drain
  c_drain_idle :
  cover property (ctl_axi_drain_active_i && axi_ctl_idle_o && (axi_bank_rd_valid_o != '0));
  c_drain_busy :
  cover property (ctl_axi_drain_active_i && !axi_ctl_idle_o);

  logic unused_chk;
  assign unused_chk = ^axi_ar_i;

  // Write channels
  c_w_before_aw :
  cover property (axi_w_valid_i && !axi_w_ready_o && axi_aw_valid_i);
  c_aw_full :
  cover property (axi_aw_valid_i && !axi_aw_ready_o);

endmodule

bind chx_axi_port chx_axi_port_chk u_chx_axi_port_chk (
    .clk_i                    (clk_i),
    .rst_ni                   (rst_ni),
    .running_q                (running_q),
    .read_count_q             (read_count_q),
    .axi_aw_valid_i           (axi_aw_valid_i),
    .axi_aw_ready_o           (axi_aw_ready_o),
    .axi_w_valid_i            (axi_w_valid_i),
    .axi_w_ready_o            (axi_w_ready_o),
    .axi_b_valid_o            (axi_b_valid_o),
    .axi_b_ready_i            (axi_b_ready_i),
    .axi_b_o                  (axi_b_o),
    .axi_ar_valid_i           (axi_ar_valid_i),
    .axi_ar_ready_o           (axi_ar_ready_o),
    .axi_ar_i                 (axi_ar_i),
    .axi_r_valid_o            (axi_r_valid_o),
    .axi_r_ready_i            (axi_r_ready_i),
    .axi_r_o                  (axi_r_o),
    .ctl_axi_drain_active_i   (ctl_axi_drain_active_i),
    .axi_ctl_idle_o           (axi_ctl_idle_o),
    .axi_bank_rd_valid_o      (axi_bank_rd_valid_o),
    .axi_bank_rd_op_o         (axi_bank_rd_op_o),
    .bank_axi_rd_ready_i      (bank_axi_rd_ready_i),
    .axi_bank_wr_valid_o      (axi_bank_wr_valid_o),
    .axi_bank_wr_op_o         (axi_bank_wr_op_o),
    .bank_axi_wr_ready_i      (bank_axi_wr_ready_i),
    .bank_axi_wdb_req_i       (bank_axi_wdb_req_i),
    .axi_bank_wdb_gnt_o       (axi_bank_wdb_gnt_o),
    .bank_axi_rdb_valid_i     (bank_axi_rdb_valid_i),
    .bank_axi_rdb_i           (bank_axi_rdb_i),
    .bank_axi_wr_done_valid_i (bank_axi_wr_done_valid_i),
    .trk_axi_pull_valid_i     (trk_axi_pull_valid_i),
    .trk_axi_pull_i           (trk_axi_pull_i),
    .axi_trk_pull_ready_o     (axi_trk_pull_ready_o),
    .axi_trk_pull_done_valid_o(axi_trk_pull_done_valid_o),
    .axi_hif_data_valid_o     (axi_hif_data_valid_o),
    .axi_hif_data_o           (axi_hif_data_o),
    .hif_axi_data_ready_i     (hif_axi_data_ready_i)
);
