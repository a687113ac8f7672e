// Write data buffer read port arbiter checker

module chx_axi_wdb_arb_chk
  import chx_pkg::*;
#(
    parameter  int unsigned SHARE_REFUSALS = 2,
    parameter  int unsigned PULL_REFUSALS  = 19,
    localparam int unsigned WaitWidth      = $clog2(PULL_REFUSALS + 2)
) (
    input logic             clk_i,
    input logic             rst_ni,
    input logic             enable_i,
    input logic [BANKS-1:0] bank_request_i,
    input logic [BANKS-1:0] bank_share_first_i,
    input logic [BANKS-1:0] bank_share_last_i,
    input logic             pull_request_i,
    input logic [BANKS-1:0] bank_grant_o,
    input logic             pull_grant_o,
    input logic [BANKS-1:0] share_request,
    input logic             share_conflict,
    input logic             loss_q_at_limit
);

  typedef logic [1:0] refusals_t;

  refusals_t [BANKS-1:0][1:0] refused_q;
  logic [WaitWidth-1:0] pull_wait_q;

  default clocking @(posedge clk_i);
  endclocking

  default disable iff (!rst_ni);

  // Count refusals in a row of each bank's requests in each share slot
  for (genvar bank = 0; bank < BANKS; bank++) begin : gen_bank
    for (genvar slot = 0; slot < 2; slot++) begin : gen_slot
      logic asked;
      assign asked = enable_i && share_request[bank] && (bank_share_last_i[bank] == 1'(slot));

      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          refused_q[bank][slot] <= '0;
        end else if (asked) begin
          refused_q[bank][slot] <= bank_grant_o[bank] ? '0 :
              (refused_q[bank][slot] == '1) ? '1 : refused_q[bank][slot] + 1'b1;
        end
      end

      a_share_bound :
      assert property (refused_q[bank][slot] <= refusals_t'(SHARE_REFUSALS));
      c_share_refused_most :
      cover property (asked && bank_grant_o[bank] &&
                      refused_q[bank][slot] == refusals_t'(SHARE_REFUSALS));
    end

    // A share request loses only to the other bank's share request
    a_share_loser :
    assert property (enable_i && share_request[bank] && !bank_grant_o[bank] |->
                     share_conflict && bank_grant_o[1-bank]);

    a_share_slots_apart :
    assert property (!(bank_share_first_i[bank] && bank_share_last_i[bank]));

    a_bank_grant_asked :
    assert property (bank_grant_o[bank] |-> bank_request_i[bank]);
  end

  for (genvar first = 0; first < 2; first++) begin : gen_pair0
    for (genvar last = 0; last < 2; last++) begin : gen_pair1
      c_share_pair :
      cover property (share_conflict && bank_share_last_i == {1'(last), 1'(first)});
    end
  end

  // Count cycles the pull has asked in vain
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pull_wait_q <= '0;
    end else if (!pull_request_i || pull_grant_o) begin
      pull_wait_q <= '0;
    end else if (pull_wait_q != '1) begin
      pull_wait_q <= pull_wait_q + 1'b1;
    end
  end

  a_pull_bound :
  assert property (pull_wait_q <= WaitWidth'(PULL_REFUSALS));
  c_pull_waited_long :
  cover property (pull_grant_o && pull_wait_q > WaitWidth'(15));
  c_pull_held_by_share :
  cover property (pull_request_i && loss_q_at_limit && (share_request != '0));

  // One grant a cycle, only to a requester, and none lost while someone asks
  a_pull_grant_asked :
  assert property (pull_grant_o |-> pull_request_i);
  a_one_grant :
  assert property ($onehot0({bank_grant_o, pull_grant_o}));
  a_work_conserving :
  assert property (enable_i && (bank_request_i != '0 || pull_request_i) |->
                   (bank_grant_o != '0) || pull_grant_o);

endmodule

bind chx_axi_wdb_arb chx_axi_wdb_arb_chk u_chx_axi_wdb_arb_chk (
    .clk_i             (clk_i),
    .rst_ni            (rst_ni),
    .enable_i          (enable_i),
    .bank_request_i    (bank_request_i),
    .bank_share_first_i(bank_share_first_i),
    .bank_share_last_i (bank_share_last_i),
    .pull_request_i    (pull_request_i),
    .bank_grant_o      (bank_grant_o),
    .pull_grant_o      (pull_grant_o),
    .share_request     (share_request),
    .share_conflict    (share_conflict),
    .loss_q_at_limit   (loss_q == LossLimit)
);
