// Snoop dispatch properties

module chx_snoop_engine_dispatch_props
  import chx_pkg::*;
#(
    parameter int unsigned ENTRIES = 4
) (
    input logic                   clk_i,
    input logic                   rst_ni,
    input logic                   accept_valid_i,
    input snp_op_t                accept_op_i,
    input snp_op_t  [ENTRIES-1:0] entry_op_i,
    input logic                   bank_snp_ready_i,
    input snp_idx_t               first_idx,
    input snp_idx_t               second_idx
);

  logic    snp_bank_valid;
  snp_op_t snp_bank_op;
  logic    dispatch;

  chx_snoop_engine_dispatch #(
      .ENTRIES(ENTRIES)
  ) dut (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .accept_valid_i  (accept_valid_i),
      .accept_op_i     (accept_op_i),
      .entry_op_i      (entry_op_i),
      .snp_bank_valid_o(snp_bank_valid),
      .snp_bank_op_o   (snp_bank_op),
      .bank_snp_ready_i(bank_snp_ready_i)
  );

  assign dispatch = snp_bank_valid && bank_snp_ready_i;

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

  // Track the snoops held by the queue
  logic [ENTRIES-1:0] pending_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_q <= '0;
    end else begin
      pending_q <= (pending_q & ~(ENTRIES'(dispatch) << snp_bank_op.idx)) |
          (ENTRIES'(accept_valid_i) << accept_op_i.idx);
    end
  end

  // Entry table and engine contract
  always_comb begin
    for (int unsigned entry = 0; entry < ENTRIES; entry++) begin
      assume (entry_op_i[entry].idx == snp_idx_t'(entry));
    end
    if (rst_ni && accept_valid_i) begin
      assume (!pending_q[accept_op_i.idx] && int'(accept_op_i.idx) < ENTRIES);
    end
  end

  // Two snoops picked at random and held, the first older than the second
  snp_idx_t first_idx_q;
  snp_idx_t second_idx_q;
  logic first_ahead_q;

  always_ff @(posedge clk_i) begin
    first_idx_q  <= first_idx;
    second_idx_q <= second_idx;
  end

  always_comb begin
    assume (int'(first_idx) < ENTRIES && int'(second_idx) < ENTRIES);
    if (!start_q) begin
      assume (first_idx == first_idx_q && second_idx == second_idx_q);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      first_ahead_q <= 1'b0;
    end else if (accept_valid_i && accept_op_i.idx == second_idx) begin
      first_ahead_q <= pending_q[first_idx] && !(dispatch && snp_bank_op.idx == first_idx);
    end else if (dispatch && snp_bank_op.idx == first_idx) begin
      first_ahead_q <= 1'b0;
    end
  end

  always_comb begin
    if (rst_ni) begin
      // Dispatched exactly once
      assert (!snp_bank_valid || pending_q[snp_bank_op.idx]);

      // Nothing left behind an empty head
      assert (snp_bank_valid || pending_q == '0);

      // Arrival order
      assert (!(dispatch && snp_bank_op.idx == second_idx && first_ahead_q));
    end
  end

  // Queue invariants, so the proof closes by induction
  localparam int unsigned CountWidth = $clog2(ENTRIES + 1);
  localparam int unsigned PointerWidth = $clog2(ENTRIES);

  typedef logic [PointerWidth-1:0] pointer_t;

  logic     [CountWidth-1:0] queue_count;
  pointer_t                  queue_read;
  pointer_t                  queue_write;
  pointer_t                  slot_age             [ENTRIES];
  logic                      slot_used            [ENTRIES];
  snp_idx_t                  slot_idx             [ENTRIES];
  logic                      first_ahead_in_queue;

  assign queue_count = dut.u_queue.count_q;
  assign queue_read  = dut.u_queue.read_pointer_q;
  assign queue_write = dut.u_queue.write_pointer_q;

  // Age of each physical slot, oldest first
  always_comb begin
    for (int unsigned slot = 0; slot < ENTRIES; slot++) begin
      slot_age[slot]  = pointer_t'(pointer_t'(slot) - queue_read);
      slot_used[slot] = int'(slot_age[slot]) < int'(queue_count);
      slot_idx[slot]  = dut.u_queue.storage_q[slot];
    end
  end

  always_comb begin
    first_ahead_in_queue = 1'b0;
    for (int unsigned slot = 0; slot < ENTRIES; slot++) begin
      for (int unsigned other = 0; other < ENTRIES; other++) begin
        if (slot_used[slot] && slot_used[other] && slot_idx[slot] == first_idx &&
            slot_idx[other] == second_idx && slot_age[slot] < slot_age[other]) begin
          first_ahead_in_queue = 1'b1;
        end
      end
    end
  end

  always_comb begin
    if (rst_ni) begin
      assert (int'(queue_count) <= ENTRIES);
      assert (queue_write == pointer_t'(queue_read + pointer_t'(queue_count)));
      assert ($countones(pending_q) == int'(queue_count) + int'(snp_bank_valid));
      assert (!snp_bank_valid || int'(snp_bank_op.idx) < ENTRIES);
      for (int unsigned slot = 0; slot < ENTRIES; slot++) begin
        if (slot_used[slot]) begin
          assert (int'(slot_idx[slot]) < ENTRIES);
          assert (pending_q[slot_idx[slot]]);
          assert (!snp_bank_valid || slot_idx[slot] != snp_bank_op.idx);
          for (int unsigned other = slot + 1; other < ENTRIES; other++) begin
            if (slot_used[other]) begin
              assert (slot_idx[slot] != slot_idx[other]);
            end
          end
        end
      end
      if (first_ahead_q) begin
        assert (pending_q[first_idx] && pending_q[second_idx]);
        assert (!(snp_bank_valid && snp_bank_op.idx == second_idx));
        assert ((snp_bank_valid && snp_bank_op.idx == first_idx) || first_ahead_in_queue);
      end
    end
  end

  // Reachability of the ordered case
  always_comb begin
    if (rst_ni) begin
      cover (dispatch && snp_bank_op.idx == first_idx && first_ahead_q);
    end
  end

endmodule
