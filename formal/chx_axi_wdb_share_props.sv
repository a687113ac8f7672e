// Bank arbiter waits behind the write data buffer port

module chx_axi_wdb_share_props
  import chx_pkg::*;
#(
    parameter int unsigned BOUND = 6,
    parameter int unsigned TRACKER_PERIODS = 4,
    parameter int unsigned TRACKER_CYCLES = 80,
    localparam int unsigned WaitWidth = $clog2(BOUND + 2),
    localparam int unsigned PeriodWidth = $clog2(TRACKER_PERIODS + 2),
    localparam int unsigned CycleWidth = $clog2(TRACKER_CYCLES + 2)
) (
    input logic       clk_i,
    input logic       rst_ni,
    input logic       snoop_valid_i,
    input logic [1:0] row_hit_i,
    input logic       tag_write_request_i,
    input logic       tracker_request_i,
    input logic       tracker_write_class_i,
    input logic       tracker_no_tags_i,
    input logic       tracker_may_merge_i,
    input logic       walk_request_i,
    input logic       read_request_i,
    input logic       write_request_i,
    input logic       write_write_class_i,
    input logic       write_may_merge_i,
    input logic       other_waiting_i,
    input logic       other_request_i,
    input logic       pull_request_i
);

  logic active_q;
  logic snoop_waiting;
  logic row_closed;
  logic grant_snoop;
  logic grant_tracker;
  logic grant_walk;
  logic grant_read;
  logic grant_write;
  logic wdb_request;
  logic wdb_grant_i;
  logic share_first;
  logic share_last;
  logic merge_now;
  logic [1:0] merge_q;
  logic [1:0] merge_closed_q;
  logic [1:0] merge_same_snoop_q;
  logic [1:0] closing;

  // Offer the snoop as the bank does, once active and while its data row is open
  assign snoop_waiting = active_q && snoop_valid_i;

  chx_tag_pipe_arb dut (
      .clk_i                (clk_i),
      .rst_ni               (rst_ni),
      .snoop_waiting_i      (snoop_waiting),
      .snoop_request_i      (snoop_waiting && !row_closed),
      .tag_write_request_i  (tag_write_request_i),
      .tracker_request_i    (tracker_request_i),
      .tracker_write_class_i(tracker_write_class_i),
      .tracker_no_tags_i    (tracker_no_tags_i),
      .tracker_may_merge_i  (tracker_may_merge_i),
      .walk_request_i       (walk_request_i),
      .read_request_i       (read_request_i),
      .write_request_i      (write_request_i),
      .write_write_class_i  (write_write_class_i),
      .write_may_merge_i    (write_may_merge_i),
      .wdb_grant_i          (wdb_grant_i),
      .wdb_request_o        (wdb_request),
      .wdb_for_tracker_o    (),
      .share_first_o        (share_first),
      .share_last_o         (share_last),
      .grant_snoop_o        (grant_snoop),
      .grant_tracker_o      (grant_tracker),
      .grant_walk_o         (grant_walk),
      .grant_read_o         (grant_read),
      .grant_write_o        (grant_write)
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

  // An offered snoop stays until it is granted
  logic snoop_valid_q;
  logic grant_snoop_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
      snoop_valid_q <= 1'b0;
      grant_snoop_q <= 1'b0;
    end else begin
      active_q <= 1'b1;
      snoop_valid_q <= snoop_valid_i;
      grant_snoop_q <= grant_snoop;
    end
  end

  always_comb begin
    if (rst_ni && snoop_valid_q && !grant_snoop_q) begin
      assume (snoop_valid_i);
    end
  end

  // A grant that may merge closes its data row for two cycles, and the snoop may share that
  // row. A merge to a closed row is never granted, so a merge granted while the same snoop's
  // row was closed is on another row.
  assign merge_now = (grant_write && write_may_merge_i) || (grant_tracker && tracker_may_merge_i);

  for (genvar stage = 0; stage < 2; stage++) begin : gen_stage
    assign closing[stage] = merge_q[stage] && row_hit_i[stage] &&
        !(merge_closed_q[stage] && merge_same_snoop_q[stage]);
  end

  assign row_closed = snoop_valid_i && (closing != '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      merge_q <= '0;
      merge_closed_q <= '0;
      merge_same_snoop_q <= '0;
    end else begin
      merge_q <= {merge_q[0], merge_now};
      merge_closed_q <= {merge_closed_q[0], row_closed};
      merge_same_snoop_q <= {merge_same_snoop_q[0] && !grant_snoop, !grant_snoop};
    end
  end

  // Count the cycles a waiting snoop is held back
  logic [WaitWidth-1:0] wait_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wait_q <= '0;
    end else if (!snoop_waiting || grant_snoop) begin
      wait_q <= '0;
    end else if (wait_q != '1) begin
      wait_q <= wait_q + 1'b1;
    end
  end

  // A waiting snoop is granted within the bound, whatever else the bank has to do
  always_comb begin
    if (rst_ni) begin
      assert (wait_q <= WaitWidth'(BOUND));
      if (grant_snoop) begin
        assert (snoop_waiting);
      end
    end
  end

  // Every other offered operation also stays, unchanged, until it is granted
  logic tracker_valid_q;
  logic walk_valid_q;
  logic read_valid_q;
  logic write_valid_q;
  logic [2:0] tracker_class_q;
  logic [1:0] write_class_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tracker_valid_q <= 1'b0;
      walk_valid_q <= 1'b0;
      read_valid_q <= 1'b0;
      write_valid_q <= 1'b0;
      tracker_class_q <= '0;
      write_class_q <= '0;
    end else begin
      tracker_valid_q <= tracker_request_i && !grant_tracker;
      walk_valid_q <= walk_request_i && !grant_walk;
      read_valid_q <= read_request_i && !grant_read;
      write_valid_q <= write_request_i && !grant_write;
      tracker_class_q <= {tracker_write_class_i, tracker_no_tags_i, tracker_may_merge_i};
      write_class_q <= {write_write_class_i, write_may_merge_i};
    end
  end

  always_comb begin
    if (rst_ni) begin
      if (tracker_valid_q) begin
        assume (tracker_request_i);
        assume ({tracker_write_class_i, tracker_no_tags_i, tracker_may_merge_i} == tracker_class_q);
      end
      if (walk_valid_q) begin
        assume (walk_request_i);
      end
      if (read_valid_q) begin
        assume (read_request_i);
      end
      if (write_valid_q) begin
        assume (write_request_i);
        assume ({write_write_class_i, write_may_merge_i} == write_class_q);
      end
    end
  end

  // The write data buffer port, shared with a second bank of free requests and share slots and
  // with the pull
  localparam int unsigned ShareWidth = $clog2(BANK_SHARE_PERIOD);

  logic [ShareWidth-1:0] share_q;
  logic [ShareWidth-1:0] other_share_q;
  logic other_first;
  logic other_last;
  logic [BANKS-1:0] port_grant;
  logic unused_pull_grant;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      share_q <= '0;
      other_share_q <= '0;
    end else begin
      if (snoop_waiting) begin
        share_q <= (share_q == ShareWidth'(BANK_SHARE_PERIOD - 1)) ? '0 : share_q + 1'b1;
      end
      if (other_waiting_i) begin
        other_share_q <= other_last ? '0 : other_share_q + 1'b1;
      end
    end
  end

  assign other_first = other_waiting_i && (other_share_q == ShareWidth'(BANK_SHARE_PERIOD - 2));
  assign other_last  = other_waiting_i && (other_share_q == ShareWidth'(BANK_SHARE_PERIOD - 1));

  chx_axi_wdb_arb port (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .enable_i          (active_q),
      .bank_request_i    ({other_request_i, wdb_request}),
      .bank_share_first_i({other_first, share_first}),
      .bank_share_last_i ({other_last, share_last}),
      .pull_request_i    (pull_request_i),
      .bank_grant_o      (port_grant),
      .pull_grant_o      (unused_pull_grant)
  );

  assign wdb_grant_i = port_grant[0];

  // The bank's share outputs are its own slots 18 and 19
  always_comb begin
    if (rst_ni) begin
      assert (share_first == (snoop_waiting && share_q == ShareWidth'(BANK_SHARE_PERIOD - 2)));
      assert (share_last == (snoop_waiting && share_q == ShareWidth'(BANK_SHARE_PERIOD - 1)));
    end
  end

  // Count the share periods that end while a new or tracker operation is held back
  logic                   period_end;
  logic [PeriodWidth-1:0] tracker_wait_q;
  logic [CycleWidth-1:0]  tracker_cycles_q;

  assign period_end = snoop_waiting && (share_q == ShareWidth'(BANK_SHARE_PERIOD - 1));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tracker_wait_q <= '0;
      tracker_cycles_q <= '0;
    end else begin
      if (!tracker_request_i || grant_tracker) begin
        tracker_wait_q <= '0;
      end else if (period_end && (tracker_wait_q != '1)) begin
        tracker_wait_q <= tracker_wait_q + 1'b1;
      end
      if (!tracker_request_i || grant_tracker) begin
        tracker_cycles_q <= '0;
      end else if (snoop_waiting && (tracker_cycles_q != '1)) begin
        tracker_cycles_q <= tracker_cycles_q + 1'b1;
      end
    end
  end

  // While snoops wait, tracker work is granted within its share periods
  always_comb begin
    if (rst_ni) begin
      assert (tracker_wait_q <= PeriodWidth'(TRACKER_PERIODS));
      assert (tracker_cycles_q < CycleWidth'(TRACKER_CYCLES));
    end
  end

  // Reachability
  always_comb begin
    if (rst_ni) begin
      cover (grant_tracker && tracker_may_merge_i && tracker_wait_q == PeriodWidth'(TRACKER_PERIODS));
    end
  end

endmodule
