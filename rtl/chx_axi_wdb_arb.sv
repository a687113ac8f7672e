// Write data buffer read port arbiter

module chx_axi_wdb_arb
  import chx_pkg::*;
(
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic             enable_i,
    input  logic [BANKS-1:0] bank_request_i,
    input  logic [BANKS-1:0] bank_share_first_i,
    input  logic [BANKS-1:0] bank_share_last_i,
    input  logic             pull_request_i,
    output logic [BANKS-1:0] bank_grant_o,
    output logic             pull_grant_o
);

  localparam int unsigned PullSharePeriod = 16;
  localparam int unsigned LossWidth = $clog2(PullSharePeriod);
  localparam logic [LossWidth-1:0] LossLimit = LossWidth'(PullSharePeriod - 1);

  logic [BANKS-1:0] share_request;
  logic share_any;
  logic share_conflict;
  logic [1:0] share_pair;
  logic [3:0] favor_q;
  logic turn_q;
  logic [BANKS-1:0] contest;
  logic second_first;
  logic [BANKS-1:0] bank_choice;
  logic [LossWidth-1:0] loss_q;
  logic loss_enable;
  logic pull_turn;

  // Requests in a share slot go first. When both banks are in share slots, the bit of their
  // pair of slots picks the bank and is flipped, so the loser wins the next conflict of the pair.
  // Otherwise the banks take turns.
  assign share_request = bank_request_i & (bank_share_first_i | bank_share_last_i);
  assign share_any = |share_request;
  assign share_conflict = &share_request;
  assign share_pair = {bank_share_last_i[0], bank_share_last_i[1]};
  assign contest = share_any ? share_request : bank_request_i;
  assign second_first = share_any ? favor_q[share_pair] : turn_q;
  assign bank_choice[0] = contest[0] && !(contest[1] && second_first);
  assign bank_choice[1] = contest[1] && !(contest[0] && !second_first);

  // The pull takes every cycle that no bank wants, and one more after losing LossLimit cycles,
  // but never a share slot
  assign pull_turn = pull_request_i && !share_any &&
      ((bank_request_i == '0) || (loss_q == LossLimit));
  assign loss_enable = pull_turn || !pull_request_i || (loss_q != LossLimit);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      favor_q <= '0;
      turn_q  <= 1'b0;
      loss_q  <= '0;
    end else begin
      if (enable_i && share_conflict) begin
        favor_q[share_pair] <= !second_first;
      end
      if (enable_i && !share_any && !pull_turn && (bank_request_i != '0)) begin
        turn_q <= bank_choice[0];
      end
      if (loss_enable) begin
        loss_q <= (pull_turn || !pull_request_i) ? '0 : loss_q + 1'b1;
      end
    end
  end

  assign bank_grant_o = (enable_i && !pull_turn) ? bank_choice : '0;
  assign pull_grant_o = pull_turn;

endmodule
