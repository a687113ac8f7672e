// Tracker issue pick and offer bound

module chx_tracker_issue_props
  import chx_pkg::*;
#(
    parameter int unsigned ENTRIES = 4,
    parameter int unsigned BOUND = 8,
    localparam int unsigned IndexWidth = $clog2(ENTRIES)
) (
    input logic                                clk_i,
    input logic                                rst_ni,
    input logic         [   IndexWidth-1:0]   target_i,
    input logic         [      ENTRIES-1:0]   ready_i,
    input trk_op_kind_e [      ENTRIES-1:0]   kind_i,
    input logic         [      ENTRIES-1:0]   from_list_i,
    input logic         [      ENTRIES-1:0]   fill_read_i,
    input logic                               direct_valid_i,
    input logic         [   IndexWidth-1:0]   direct_idx_i,
    input logic                               fill_grant_i,
    input logic                               op_ready_i
);

  localparam int unsigned CountWidth = $clog2(BOUND + 2);

  logic                          fill_want;
  logic                          apply_valid;
  trk_idx_t                      apply_idx;
  logic                          op_valid;
  trk_op_t                       op;

  chx_tracker_issue #(
      .ENTRIES(ENTRIES)
  ) dut (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .ready_i          (ready_i),
      .kind_i           (kind_i),
      .from_list_i      (from_list_i),
      .fill_read_i      (fill_read_i),
      .fill_slot_i      ('0),
      .data_held_i      ('0),
      .line_i           ('0),
      .allocated_i      ('0),
      .way_i            ('0),
      .fill_state_i     ('0),
      .primary_i        ('0),
      .head_i           ('0),
      .tail_i           ('0),
      .list_empty_i     ('1),
      .mode_i           ('0),
      .snoop_data_i     ('0),
      .snoop_idx_i      ('0),
      .snoop_opcode_i   ('0),
      .snoop_uqid_i     ('0),
      .snoop_state_i    ('0),
      .lost_any_i       (1'b0),
      .direct_valid_i   (direct_valid_i),
      .direct_idx_i     (trk_idx_t'(direct_idx_i)),
      .join_valid_i     (1'b0),
      .join_idx_i       ('0),
      .join_op_i        ('0),
      .fill_want_o      (fill_want),
      .fill_grant_i     (fill_grant_i),
      .fill_read_valid_o(),
      .fill_read_slot_o (),
      .fill_data_i      ('0),
      .fill_free_valid_o(),
      .fill_free_slot_o (),
      .fill_sent_o      (),
      .apply_valid_o    (apply_valid),
      .apply_idx_o      (apply_idx),
      .apply_kind_o     (),
      .apply_from_list_o(),
      .apply_next_o     (),
      .op_valid_o       (op_valid),
      .op_o             (op),
      .op_ready_i       (op_ready_i)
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

  // Watch one entry throughout
  logic [IndexWidth-1:0] target_q;

  always_ff @(posedge clk_i) begin
    target_q <= target_i;
  end

  always_comb begin
    if (!start_q) begin
      assume (target_i == target_q);
    end
  end

  // The watched entry stays ready until its pick is applied, and then waits for its operation
  logic picked_q;
  logic pick_now;
  logic accepted;

  assign pick_now = apply_valid && (apply_idx == trk_idx_t'(target_i));
  assign accepted = op_valid && op_ready_i && (op.idx == trk_idx_t'(target_i));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      picked_q <= 1'b0;
    end else if (pick_now) begin
      picked_q <= 1'b1;
    end else if (accepted) begin
      picked_q <= 1'b0;
    end
  end

  logic ready_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ready_q <= 1'b0;
    end else begin
      ready_q <= ready_i[target_i] && !pick_now;
    end
  end

  always_comb begin
    if (rst_ni) begin
      if (ready_q && !pick_now) begin
        assume (ready_i[target_i]);
      end
      if (picked_q || pick_now) begin
        assume (!ready_i[target_i]);
        assume (!(direct_valid_i && (direct_idx_i == target_i)));
      end
      if (direct_valid_i && (direct_idx_i == target_i)) begin
        assume (!ready_i[target_i]);
      end
    end
  end

  // Tracker cycles from ready to the bank taking the operation
  logic                  waiting;
  logic                  stalled;
  logic [CountWidth-1:0] wait_q;

  assign waiting = ready_i[target_i] || picked_q;
  assign stalled = (op_valid && !op_ready_i) || (fill_want && !fill_grant_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wait_q <= '0;
    end else if (!waiting || accepted) begin
      wait_q <= '0;
    end else if (!stalled && (wait_q <= CountWidth'(BOUND))) begin
      wait_q <= wait_q + 1'b1;
    end
  end

  always_comb begin
    if (rst_ni) begin
      assert (wait_q < CountWidth'(BOUND));
    end
  end

  // Reach the longest wait
  always_comb begin
    if (rst_ni) begin
      cover (wait_q == CountWidth'(BOUND - 1));
    end
  end

endmodule
