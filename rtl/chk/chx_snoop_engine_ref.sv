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
    input  logic            [   BANKS-1:0]                 link_valid_i,
    input  snp_link_t       [   BANKS-1:0]                 link_i,
    input  logic            [   BANKS-1:0]                 done_valid_i,
    input  snp_idx_t        [   BANKS-1:0]                 done_idx_i,
    input  logic            [   BANKS-1:0]                 fill_valid_i,
    input  trk_idx_t        [   BANKS-1:0]                 fill_idx_i,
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
    output logic            [ ENTRIES-1:0]                 dispatched_again_o,
    output logic            [ ENTRIES-1:0]                 deferred_o,
    output logic            [ ENTRIES-1:0]                 performed_now_o,
    output logic            [ ENTRIES-1:0]                 listed_o,
    output logic            [ ENTRIES-1:0]                 behind_o,
    output snp_idx_t        [ ENTRIES-1:0]                 ahead_o,
    output logic            [ ENTRIES-1:0]                 has_next_o,
    output snp_idx_t        [ ENTRIES-1:0]                 next_o,
    output logic            [ ENTRIES-1:0][   ENTRIES-1:0] older_o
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
  d2h_rsp_opcode_e [ENTRIES-1:0] opcode_q;
  logic [ENTRIES-1:0] deferred_q;
  logic [ENTRIES-1:0] performed_q;
  logic [ENTRIES-1:0] fold_q;
  trk_idx_t [ENTRIES-1:0] owner_q;
  logic [ENTRIES-1:0] listed_q;
  logic [ENTRIES-1:0] behind_q;
  snp_idx_t [ENTRIES-1:0] ahead_q;
  logic [ENTRIES-1:0] has_next_q;
  snp_idx_t [ENTRIES-1:0] next_q;
  logic [ENTRIES-1:0] deferred_now;
  logic [ENTRIES-1:0] performed_now;
  logic [ENTRIES-1:0] linked_now;
  logic [ENTRIES-1:0] folded_now;
  trk_idx_t [ENTRIES-1:0] owner_now;
  logic [ENTRIES-1:0] gains_next;
  snp_idx_t [ENTRIES-1:0] next_now;
  logic [ENTRIES-1:0] gains_ahead;
  snp_idx_t [ENTRIES-1:0] ahead_now;
  logic [ENTRIES-1:0][ENTRIES-1:0] older_q;
  logic [ENTRIES-1:0] held_back;
  logic [ENTRIES-1:0] blocking;

  // Deferred actions performed this cycle, by the tracker or by the fill a snoop was folded into
  always_comb begin
    for (int unsigned entry = 0; entry < ENTRIES; entry++) begin
      performed_now[entry] = 1'b0;
      for (int unsigned bank = 0; bank < BANKS; bank++) begin
        if (done_valid_i[bank] && done_idx_i[bank] == snp_idx_t'(entry)) begin
          performed_now[entry] = 1'b1;
        end
        if (link_valid_i[bank] && link_i[bank].complete && link_i[bank].idx == snp_idx_t'(entry)) begin
          performed_now[entry] = 1'b1;
        end
        if (fill_valid_i[bank] && fold_q[entry] && !performed_q[entry] &&
            owner_q[entry] == fill_idx_i[bank]) begin
          performed_now[entry] = 1'b1;
        end
      end
    end
  end

  // Events of this cycle, per entry
  always_comb begin
    for (int unsigned entry = 0; entry < ENTRIES; entry++) begin
      answered_now[entry] = rsp_fire_i && rsp_idx_i == snp_idx_t'(entry);
      sent_now[entry] = data_sent_valid_i && data_sent_idx_i == snp_idx_t'(entry);
      owed_now[entry] = data_owed_q[entry];
      resolved_now[entry] = 1'b0;
      dispatched_now[entry] = 1'b0;
      deferred_now[entry] = deferred_q[entry];
      linked_now[entry] = 1'b0;
      folded_now[entry] = 1'b0;
      owner_now[entry] = owner_q[entry];
      gains_next[entry] = 1'b0;
      next_now[entry] = next_q[entry];
      gains_ahead[entry] = 1'b0;
      ahead_now[entry] = ahead_q[entry];
      for (int unsigned bank = 0; bank < BANKS; bank++) begin
        if (result_valid_i[bank] && result_i[bank].idx == snp_idx_t'(entry) &&
            result_i[bank].deferred) begin
          deferred_now[entry] = 1'b1;
        end
        if (link_valid_i[bank] && link_i[bank].idx == snp_idx_t'(entry)) begin
          linked_now[entry] = 1'b1;
          if (link_i[bank].fold) begin
            folded_now[entry] = 1'b1;
            owner_now[entry]  = link_i[bank].owner;
          end
          if (link_i[bank].prev_valid && !performed_q[link_i[bank].prev] &&
              !performed_now[link_i[bank].prev]) begin
            gains_ahead[entry] = 1'b1;
            ahead_now[entry]   = link_i[bank].prev;
          end
        end
        if (link_valid_i[bank] && link_i[bank].prev_valid &&
            link_i[bank].prev == snp_idx_t'(entry)) begin
          gains_next[entry] = 1'b1;
          next_now[entry]   = link_i[bank].idx;
        end
        if (dispatch_i[bank] && dispatch_idx_i[bank] == snp_idx_t'(entry)) begin
          dispatched_now[entry] = 1'b1;
        end
        if (result_valid_i[bank] && result_i[bank].idx == snp_idx_t'(entry)) begin
          resolved_now[entry] = 1'b1;
          owed_now[entry] = owed_now[entry] || (result_i[bank].data_src != SNP_DATA_NONE);
        end
      end
      retire[entry] = live_q[entry] && (answered_q[entry] || answered_now[entry]) &&
          (!owed_now[entry] || data_sent_q[entry] || sent_now[entry]) &&
          (!deferred_now[entry] || performed_q[entry] || performed_now[entry]);
    end
  end

  // Follow the deferred snoops, their lists and the actions performed
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      deferred_q  <= '0;
      performed_q <= '0;
      fold_q      <= '0;
      listed_q    <= '0;
      behind_q    <= '0;
      has_next_q  <= '0;
    end else begin
      for (int unsigned entry = 0; entry < ENTRIES; entry++) begin
        if ((accept_i && accept_idx_i == snp_idx_t'(entry)) || retire[entry]) begin
          deferred_q[entry]  <= 1'b0;
          performed_q[entry] <= 1'b0;
          fold_q[entry]      <= 1'b0;
          listed_q[entry]    <= 1'b0;
          behind_q[entry]    <= 1'b0;
          has_next_q[entry]  <= 1'b0;
        end else begin
          deferred_q[entry] <= deferred_now[entry];
          performed_q[entry] <= performed_q[entry] || performed_now[entry];
          fold_q[entry] <= fold_q[entry] || folded_now[entry];
          listed_q[entry] <= (listed_q[entry] || linked_now[entry]) && !performed_now[entry];
          has_next_q[entry] <= has_next_q[entry] || gains_next[entry];
          behind_q[entry]    <= (behind_q[entry] || gains_ahead[entry]) &&
              !(behind_q[entry] && performed_now[ahead_q[entry]]);
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    owner_q <= owner_now;
    next_q  <= next_now;
    ahead_q <= ahead_now;
  end

  // Keep the unanswered snoops accepted before each one, which its response follows
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      older_q <= '0;
    end else begin
      for (int unsigned entry = 0; entry < ENTRIES; entry++) begin
        if (accept_i && accept_idx_i == snp_idx_t'(entry)) begin
          older_q[entry] <= live_q & ~answered_q & ~answered_now;
        end else begin
          older_q[entry] <= older_q[entry] & ~answered_now;
        end
      end
    end
  end

  // Find the snoops held back by an older one that is resolving or waiting at a busy bank. The
  // blocking set is formed once and masked per entry, which keeps the simulation cost linear.
  always_comb begin
    for (int unsigned other = 0; other < ENTRIES; other++) begin
      blocking[other] = in_bank_q[other] || (!resolved_q[other] && bank_stalled_i[bank_q[other]]);
    end
    for (int unsigned entry = 0; entry < ENTRIES; entry++) begin
      held_back[entry] = |(older_q[entry] & blocking);
    end
  end

  // Update the table. The wait leaves out the resolve time and busy bank cycles of the snoop and
  // of the older snoops its response follows, and cycles of a stalled response, so it measures
  // the engine alone.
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
              !bank_stalled_i[bank_q[entry]] && !held_back[entry] && wait_o[entry] != '1) begin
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
        opcode_q[result_i[bank].idx] <= result_i[bank].opcode;
      end
    end
  end

  // Show a result in the cycle it arrives, when the response may already leave
  always_comb begin
    opcode_o = opcode_q;
    for (int unsigned bank = 0; bank < BANKS; bank++) begin
      if (result_valid_i[bank]) begin
        opcode_o[result_i[bank].idx] = result_i[bank].opcode;
      end
    end
  end

  assign live_o = live_q;
  assign resolved_o = resolved_q | resolved_now;
  assign answered_o = answered_q;
  assign data_owed_o = data_owed_q;
  assign data_sent_o = data_sent_q;
  assign retire_o = retire;
  assign dispatched_o = dispatched_now;
  assign dispatched_again_o = dispatched_now & (in_bank_q | resolved_q);
  assign deferred_o = deferred_q;
  assign performed_now_o = performed_now;
  assign listed_o = listed_q;
  assign behind_o = behind_q;
  assign ahead_o = ahead_q;
  assign has_next_o = has_next_q;
  assign next_o = next_q;
  assign older_o = older_q;

endmodule
