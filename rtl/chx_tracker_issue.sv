// Tracker operation issue for one bank

module chx_tracker_issue
  import chx_pkg::*;
#(
    parameter int unsigned ENTRIES = TRK_ENTRIES
) (
    input logic clk_i,
    input logic rst_ni,

    // Entries of this bank with an operation to send
    input logic         [ENTRIES-1:0] ready_i,
    input trk_op_kind_e [ENTRIES-1:0] kind_i,
    input logic         [ENTRIES-1:0] from_list_i,
    input logic         [ENTRIES-1:0] fill_read_i,

    // Entry fields read when the operation is built
    input fill_idx_t    [ENTRIES-1:0] fill_slot_i,
    input logic         [ENTRIES-1:0] data_held_i,
    input line_addr_t   [ENTRIES-1:0] line_i,
    input logic         [ENTRIES-1:0] allocated_i,
    input way_idx_t     [ENTRIES-1:0] way_i,
    input go_state_e    [ENTRIES-1:0] fill_state_i,
    input op_ref_t      [ENTRIES-1:0] primary_i,
    input op_ref_t      [ENTRIES-1:0] head_i,
    input op_ref_t      [ENTRIES-1:0] tail_i,
    input logic         [ENTRIES-1:0] list_empty_i,
    input region_mode_e [ENTRIES-1:0] mode_i,
    input logic         [ENTRIES-1:0] snoop_data_i,
    input snp_idx_t     [ENTRIES-1:0] snoop_idx_i,
    input snp_opcode_e  [ENTRIES-1:0] snoop_opcode_i,
    input uqid_t        [ENTRIES-1:0] snoop_uqid_i,
    input go_state_e    [ENTRIES-1:0] snoop_state_i,

    // A lost shared copy in this cycle's results, which may be for an upgrade about to be picked
    input logic lost_any_i,

    // Completion made ready by this cycle's grant or data, picked when no other entry is ready
    input logic     direct_valid_i,
    input trk_idx_t direct_idx_i,

    // Wait list appends from this bank's resolve
    input logic     join_valid_i,
    input trk_idx_t join_idx_i,
    input op_ref_t  join_op_i,

    // Fill buffer read port, shared by the banks
    output logic       fill_want_o,
    input  logic       fill_grant_i,
    output logic       fill_read_valid_o,
    output fill_idx_t  fill_read_slot_o,
    input  line_data_t fill_data_i,
    output logic       fill_free_valid_o,
    output fill_idx_t  fill_free_slot_o,
    output logic       fill_sent_o,

    // Pick of the previous cycle, applied to its entry
    output logic         apply_valid_o,
    output trk_idx_t     apply_idx_o,
    output trk_op_kind_e apply_kind_o,
    output logic         apply_from_list_o,
    output op_ref_t      apply_next_o,

    // Operations to the bank
    output logic    op_valid_o,
    output trk_op_t op_o,
    input  logic    op_ready_i
);

  localparam int unsigned OpDepth = 3;
  localparam int unsigned OpCountWidth = $clog2(OpDepth + 1);
  localparam int unsigned NodeCount = 2 ** $bits(op_ref_t);

  logic [ENTRIES-1:0] grant_onehot;
  logic [ENTRIES-1:0] request;
  logic grant_valid;
  trk_idx_t grant_idx;
  logic grant_fill;
  trk_op_kind_e grant_kind;
  logic pick_valid;
  logic advance;
  logic pick_direct;
  trk_idx_t pick_idx;
  trk_op_kind_e pick_kind;
  logic pick_from_list;
  logic room;
  logic pick_fill;
  logic [OpCountWidth-1:0] op_count;
  // The room check keeps the FIFO from overflowing; the checker asserts it
  /* verilator lint_off UNUSEDSIGNAL */
  logic op_push_ready;
  /* verilator lint_on UNUSEDSIGNAL */

  // Pick of the previous cycle, applied to its entry in this one
  logic apply_valid_q;
  logic [ENTRIES-1:0] apply_onehot;
  logic apply_fill_q;
  trk_idx_t apply_idx_q;
  trk_op_kind_e apply_kind_q;
  logic apply_from_list_q;

  // Operation built from the entry, waiting one cycle for its fill line
  logic build_valid_q;
  trk_op_t build_q;
  logic build_free_q;
  fill_idx_t build_slot_q;
  trk_op_t build_op;
  trk_op_t ready_op;

  logic fifo_valid;
  trk_op_t fifo_op;
  logic push_valid;

  op_ref_t next_q[NodeCount];
  op_ref_t build_head;

  // Keep room for the operations between pick and push
  assign room = (32'(op_count) + 32'(apply_valid_q) + 32'(build_valid_q)) < OpDepth;

  // The entry picked last cycle still looks ready until its pick is applied
  // Decode it from the pick's registers, since a registered one-hot joined the host tags' short
  // path to its decode with their long one through the pick, and hold repair padded both.
  assign apply_onehot = apply_valid_q ? (ENTRIES'(1) << apply_idx_q) : '0;
  assign request = ready_i & ~apply_onehot;

  chx_rr_arb #(
      .N(ENTRIES)
  ) u_arb (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .req_i        (request),
      .advance_i    (advance),
      .grant_o      (grant_onehot),
      .grant_valid_o(grant_valid),
      .grant_index_o(grant_idx)
  );

  // Read the grant's fields through its one-hot, which is ready before its index
  assign grant_fill = |(fill_read_i & grant_onehot);

  always_comb begin
    grant_kind = TOP_FILL;
    for (int unsigned entry = 0; entry < ENTRIES; entry++) begin
      if (grant_onehot[entry]) begin
        grant_kind = trk_op_kind_e'(grant_kind | kind_i[entry]);
      end
    end
  end

  // Pick one entry a cycle; a fill also needs the shared read port
  // No entry is picked while a result reports a lost shared copy: its entry may be an upgrade whose
  // grant has just been applied, and it must wait for the data that the loss makes it expect.
  assign pick_direct = !grant_valid && direct_valid_i;
  assign pick_idx = grant_valid ? grant_idx : direct_idx_i;
  assign pick_fill = grant_valid ? grant_fill : (direct_valid_i && fill_read_i[direct_idx_i]);
  assign fill_want_o = room && !lost_any_i && pick_fill;
  assign pick_valid = room && !lost_any_i && (grant_valid || pick_direct) &&
      (!pick_fill || fill_grant_i);
  assign pick_kind = grant_valid ? grant_kind : kind_i[direct_idx_i];

  // Advance the arbiter from its own grant, so a completion picked beside it is not on the path
  assign advance = grant_valid && room && !lost_any_i && (!grant_fill || fill_grant_i);
  assign pick_from_list = |(from_list_i & grant_onehot);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      apply_valid_q <= 1'b0;
      apply_fill_q <= 1'b0;
      apply_idx_q <= '0;
      apply_kind_q <= TOP_FILL;
      apply_from_list_q <= 1'b0;
    end else begin
      apply_valid_q <= pick_valid;
      apply_fill_q <= pick_valid && pick_fill;

      // Load the pick's fields every cycle, since they are read only with apply_valid_q. An
      // enable would join the host tags' short path to the index with their long one to the pick.
      apply_idx_q <= pick_idx;
      apply_kind_q <= pick_kind;
      apply_from_list_q <= pick_from_list;
    end
  end

  // Wait list links, one node per waiting operation
  always_ff @(posedge clk_i) begin
    if (join_valid_i && !list_empty_i[join_idx_i]) begin
      next_q[tail_i[join_idx_i]] <= join_op_i;
    end
  end

  assign build_head = head_i[apply_idx_q];
  assign apply_valid_o = apply_valid_q;
  assign apply_idx_o = apply_idx_q;
  assign apply_kind_o = apply_kind_q;
  assign apply_from_list_o = apply_from_list_q;
  assign apply_next_o = next_q[build_head];

  // Read the fill line from the picked entry's slot; it comes back with the built operation
  assign fill_read_valid_o = apply_fill_q;
  assign fill_read_slot_o = fill_slot_i[apply_idx_q];

  // Build the operation from the entry as it is now
  always_comb begin
    build_op = '0;
    build_op.kind = apply_kind_q;
    build_op.idx = apply_idx_q;
    build_op.line = line_i[apply_idx_q];
    build_op.allocated = allocated_i[apply_idx_q];
    build_op.way = way_i[apply_idx_q];
    build_op.mode = mode_i[apply_idx_q];
    build_op.state = fill_state_i[apply_idx_q];
    unique case (apply_kind_q)
      TOP_SNOOP: begin
        build_op.state = snoop_state_i[apply_idx_q];
        build_op.snoop_valid = 1'b1;
        build_op.snoop_idx = snoop_idx_i[apply_idx_q];
        build_op.snoop_opcode = snoop_opcode_i[apply_idx_q];
        build_op.snoop_uqid = snoop_uqid_i[apply_idx_q];
        build_op.snoop_data = snoop_data_i[apply_idx_q];
      end
      TOP_FILL: begin
        build_op.primary_valid = 1'b1;
        build_op.primary = primary_i[apply_idx_q];
      end
      default: begin
        build_op.primary_valid = 1'b1;
        build_op.primary = apply_from_list_q ? build_head : primary_i[apply_idx_q];
      end
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      build_valid_q <= 1'b0;
      build_free_q  <= 1'b0;
      build_slot_q  <= '0;
    end else begin
      build_valid_q <= apply_valid_q;
      build_free_q <= apply_valid_q && ((apply_kind_q == TOP_FILL) ||
                                        ((apply_kind_q == TOP_FILL_ERR) &&
                                         data_held_i[apply_idx_q]));
      if (apply_valid_q) begin
        build_slot_q <= fill_read_slot_o;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (apply_valid_q) begin
      build_q <= build_op;
    end
  end

  // The fill line arrives with the built operation
  always_comb begin
    ready_op = build_q;
    if (build_q.kind == TOP_FILL) begin
      ready_op.data = fill_data_i;
    end
  end

  // Release the fill slot once its line is captured, or unread after an error
  assign fill_free_valid_o = build_free_q;
  assign fill_free_slot_o = build_slot_q;
  assign fill_sent_o = build_valid_q && (build_q.kind == TOP_FILL);

  // Offer the built operation at once when nothing older waits, else queue it
  assign push_valid = build_valid_q && (fifo_valid || !op_ready_i);

  chx_fifo #(
      .WIDTH($bits(trk_op_t)),
      .DEPTH(OpDepth)
  ) u_op_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(push_valid),
      .push_ready_o(op_push_ready),
      .push_data_i (ready_op),
      .pop_valid_o (fifo_valid),
      .pop_ready_i (op_ready_i),
      .pop_data_o  (fifo_op),
      .count_o     (op_count)
  );

  assign op_valid_o = fifo_valid || build_valid_q;
  assign op_o = fifo_valid ? fifo_op : ready_op;

endmodule
