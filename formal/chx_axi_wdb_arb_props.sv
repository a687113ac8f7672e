// Write data buffer read port bounds

module chx_axi_wdb_arb_props
  import chx_pkg::*;
#(
    parameter  int unsigned SHARE_REFUSALS = 2,
    parameter  int unsigned PULL_REFUSALS  = 19,
    localparam int unsigned ShareWidth     = $clog2(BANK_SHARE_PERIOD),
    localparam int unsigned WaitWidth      = $clog2(PULL_REFUSALS + 2)
) (
    input logic             clk_i,
    input logic             rst_ni,
    input logic [BANKS-1:0] snoop_waiting_i,
    input logic [BANKS-1:0] bank_request_i,
    input logic             pull_request_i
);

  localparam logic [ShareWidth-1:0] SlotFirst = ShareWidth'(BANK_SHARE_PERIOD - 2);
  localparam logic [ShareWidth-1:0] SlotLast = ShareWidth'(BANK_SHARE_PERIOD - 1);

  logic enable_q;
  logic [BANKS-1:0][ShareWidth-1:0] share_count_q;
  logic [BANKS-1:0] share_first;
  logic [BANKS-1:0] share_last;
  logic [BANKS-1:0] bank_grant;
  logic pull_grant;

  // Share slots as each bank's arbiter counts them, only while its snoops wait
  for (genvar bank = 0; bank < BANKS; bank++) begin : gen_bank
    assign share_first[bank] = snoop_waiting_i[bank] && (share_count_q[bank] == SlotFirst);
    assign share_last[bank]  = snoop_waiting_i[bank] && (share_count_q[bank] == SlotLast);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        share_count_q[bank] <= '0;
      end else if (snoop_waiting_i[bank]) begin
        share_count_q[bank] <= share_last[bank] ? '0 : share_count_q[bank] + 1'b1;
      end
    end
  end

  // Enable from the first cycle after reset, as in the port
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      enable_q <= 1'b0;
    end else begin
      enable_q <= 1'b1;
    end
  end

  chx_axi_wdb_arb dut (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .enable_i          (enable_q),
      .bank_request_i    (bank_request_i),
      .bank_share_first_i(share_first),
      .bank_share_last_i (share_last),
      .pull_request_i    (pull_request_i),
      .bank_grant_o      (bank_grant),
      .pull_grant_o      (pull_grant)
  );

  // Start in reset
  logic start_q = 1'b1;

  always_ff @(posedge clk_i) begin
    start_q <= 1'b0;
  end

  always_comb begin
    if (start_q) begin
      assume (!rst_ni);
    end
  end

  // Refusals in a row of each bank's requests in each share slot, and of the pull
  logic [BANKS-1:0][1:0] asked;
  logic [BANKS-1:0][1:0][1:0] refused_q;
  logic [WaitWidth-1:0] pull_wait_q;

  for (genvar bank = 0; bank < BANKS; bank++) begin : gen_count
    assign asked[bank][0] = enable_q && bank_request_i[bank] && share_first[bank];
    assign asked[bank][1] = enable_q && bank_request_i[bank] && share_last[bank];

    for (genvar slot = 0; slot < 2; slot++) begin : gen_slot
      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          refused_q[bank][slot] <= '0;
        end else if (asked[bank][slot]) begin
          refused_q[bank][slot] <= bank_grant[bank] ? '0 :
              (refused_q[bank][slot] == '1) ? '1 : refused_q[bank][slot] + 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pull_wait_q <= '0;
    end else if (!pull_request_i || pull_grant) begin
      pull_wait_q <= '0;
    end else if (pull_wait_q != '1) begin
      pull_wait_q <= pull_wait_q + 1'b1;
    end
  end

  // Bounds, one grant a cycle, and the grant goes to a requester
  always_comb begin
    if (rst_ni) begin
      for (int unsigned bank = 0; bank < BANKS; bank++) begin
        for (int unsigned slot = 0; slot < 2; slot++) begin
          assert (refused_q[bank][slot] <= 2'(SHARE_REFUSALS));
        end
        if (bank_grant[bank]) begin
          assert (bank_request_i[bank] && enable_q);
        end
      end
      assert (pull_wait_q <= WaitWidth'(PULL_REFUSALS));
      assert ($countones({bank_grant, pull_grant}) <= 1);
      if (pull_grant) begin
        assert (pull_request_i);
      end
      if (enable_q && (bank_request_i != '0 || pull_request_i)) begin
        assert (bank_grant != '0 || pull_grant);
      end
    end
  end

  // Reachability of the bounds
  always_comb begin
    if (rst_ni) begin
      cover (asked[0][0] && bank_grant[0] && refused_q[0][0] == 2'd2);
      cover (asked[1][1] && bank_grant[1] && refused_q[1][1] == 2'd2);
      cover (pull_grant && pull_wait_q == WaitWidth'(PULL_REFUSALS));
    end
  end

endmodule
