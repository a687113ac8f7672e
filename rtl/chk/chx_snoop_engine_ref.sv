// Snoop engine reference entry table

module chx_snoop_engine_ref
  import chx_pkg::*;
#(
    parameter int unsigned ENTRIES = SNP_ENTRIES,
    parameter int unsigned WAIT_WIDTH = 8,
    localparam int unsigned CountWidth = $clog2(ENTRIES + 1)
) (
    input  logic                                           clk_i,
    input  logic                                           rst_ni,
    input  logic                                           accept_i,
    input  snp_idx_t                                       accept_idx_i,
    input  uqid_t                                          accept_uqid_i,
    input  logic                                           accept_bank_i,
    input  logic            [   BANKS-1:0]                 dispatch_i,
    input  snp_idx_t        [   BANKS-1:0]                 dispatch_idx_i,
    input  logic            [   BANKS-1:0]                 bank_stalled_i,
    input  logic            [   BANKS-1:0]                 result_valid_i,
    input  snp_result_t     [   BANKS-1:0]                 result_i,
    input  logic                                           rsp_fire_i,
    input  snp_idx_t                                       rsp_idx_i,
    input  logic                                           output_stalled_i,
    input  logic                                           data_sent_valid_i,
    input  snp_idx_t                                       data_sent_idx_i,
    input  logic                                           credit_i,
    output logic            [ ENTRIES-1:0]                 live_o,
    output logic            [ ENTRIES-1:0]                 resolved_o,
    output logic            [ ENTRIES-1:0]                 answered_o,
    output logic            [ ENTRIES-1:0]                 data_owed_o,
    output logic            [ ENTRIES-1:0]                 data_sent_o,
    output uqid_t           [ ENTRIES-1:0]                 uqid_o,
    output d2h_rsp_opcode_e [ ENTRIES-1:0]                 opcode_o,
    output logic            [ ENTRIES-1:0][WAIT_WIDTH-1:0] wait_o,
    output logic            [CountWidth:0]                 credits_owed_o,
    output logic            [ ENTRIES-1:0]                 retire_o,
    output logic            [ ENTRIES-1:0]                 dispatched_o,
    output logic            [ ENTRIES-1:0]                 dispatched_again_o
);

  logic [ENTRIES-1:0] live_q;
  logic [ENTRIES-1:0] in_bank_q;
  logic [ENTRIES-1:0] resolved_q;
  logic [ENTRIES-1:0] answered_q;
  logic [ENTRIES-1:0] data_owed_q;
  logic [ENTRIES-1:0] data_sent_q;
  logic [ENTRIES-1:0] bank_q;
  logic [ENTRIES-1:0] answered_now;
  logic [ENTRIES-1:0] sent_now;
  logic [ENTRIES-1:0] owed_now;
  logic [ENTRIES-1:0] resolved_now;
  logic [ENTRIES-1:0] dispatched_now;
  logic [ENTRIES-1:0] retire;

  // Events of this cycle, per entry
  always_comb begin
    for (int unsigned entry = 0; entry < ENTRIES; entry++) begin
      answered_now[entry] = rsp_fire_i && rsp_idx_i == snp_idx_t'(entry);
      sent_now[entry] = data_sent_valid_i && data_sent_idx_i == snp_idx_t'(entry);
      owed_now[entry] = data_owed_q[entry];
      resolved_now[entry] = 1'b0;
      dispatched_now[entry] = 1'b0;
      for (int unsigned bank = 0; bank < BANKS; bank++) begin
        if (dispatch_i[bank] && dispatch_idx_i[bank] == snp_idx_t'(entry)) begin
          dispatched_now[entry] = 1'b1;
        end
        if (result_valid_i[bank] && result_i[bank].idx == snp_idx_t'(entry)) begin
          resolved_now[entry] = 1'b1;
          owed_now[entry] = owed_now[entry] || (result_i[bank].data_src != SNP_DATA_NONE);
        end
      end
      retire[entry] = live_q[entry] && (answered_q[entry] || answered_now[entry]) &&
          (!owed_now[entry] || data_sent_q[entry] || sent_now[entry]);
    end
  end

  // Update the table. The wait leaves out the bank's own resolve time and cycles lost to a busy
  // bank or a stalled response, so it measures the engine alone.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      live_q         <= '0;
      in_bank_q      <= '0;
      resolved_q     <= '0;
      answered_q     <= '0;
      data_owed_q    <= '0;
      data_sent_q    <= '0;
      wait_o         <= '0;
      credits_owed_o <= '0;
    end else begin
      credits_owed_o <= credits_owed_o + (CountWidth + 1)'($countones(
          retire
      )) - (CountWidth + 1)'(credit_i);
      for (int unsigned entry = 0; entry < ENTRIES; entry++) begin
        if (accept_i && accept_idx_i == snp_idx_t'(entry)) begin
          live_q[entry]      <= 1'b1;
          in_bank_q[entry]   <= 1'b0;
          resolved_q[entry]  <= 1'b0;
          answered_q[entry]  <= 1'b0;
          data_owed_q[entry] <= 1'b0;
          data_sent_q[entry] <= 1'b0;
          wait_o[entry]      <= '0;
        end else if (retire[entry]) begin
          live_q[entry] <= 1'b0;
        end else if (live_q[entry]) begin
          in_bank_q[entry]   <= (in_bank_q[entry] || dispatched_now[entry]) && !resolved_now[entry];
          resolved_q[entry]  <= resolved_q[entry] || resolved_now[entry];
          answered_q[entry]  <= answered_q[entry] || answered_now[entry];
          data_owed_q[entry] <= owed_now[entry];
          data_sent_q[entry] <= data_sent_q[entry] || sent_now[entry];
          if (!answered_q[entry] && !in_bank_q[entry] && !output_stalled_i &&
              !bank_stalled_i[bank_q[entry]] && wait_o[entry] != '1) begin
            wait_o[entry] <= wait_o[entry] + 1'b1;
          end
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (accept_i) begin
      uqid_o[accept_idx_i] <= accept_uqid_i;
      bank_q[accept_idx_i] <= accept_bank_i;
    end
    for (int unsigned bank = 0; bank < BANKS; bank++) begin
      if (result_valid_i[bank]) begin
        opcode_o[result_i[bank].idx] <= result_i[bank].opcode;
      end
    end
  end

  assign live_o = live_q;
  assign resolved_o = resolved_q;
  assign answered_o = answered_q;
  assign data_owed_o = data_owed_q;
  assign data_sent_o = data_sent_q;
  assign retire_o = retire;
  assign dispatched_o = dispatched_now;
  assign dispatched_again_o = dispatched_now & (in_bank_q | resolved_q);

endmodule
