// Tracker completion bound

module chx_tracker_progress_props
  import chx_pkg::*;
#(
    parameter int unsigned ENTRIES = 4,
    parameter int unsigned DONE_DELAY = 3,
    parameter int unsigned BOUND = 16,
    localparam int unsigned IndexWidth = $clog2(ENTRIES)
) (
    input logic                                  clk_i,
    input logic                                  rst_ni,
    input logic            [   IndexWidth-1:0]   target_i,
    input logic                                  request_i,
    input d2h_req_opcode_e                       request_opcode_i,
    input logic                                  request_allocated_i,
    input logic                                  request_sent_i,
    input logic                                  grant_i,
    input go_state_e                             grant_state_i,
    input logic                                  data_i,
    input fill_idx_t                             data_slot_i,
    input logic                                  wake_i,
    input logic                                  hold_i,
    input logic            [      ENTRIES-1:0]   other_ready_i,
    input trk_op_kind_e    [      ENTRIES-1:0]   other_kind_i,
    input logic            [      ENTRIES-1:0]   other_from_list_i,
    input logic            [      ENTRIES-1:0]   other_fill_read_i,
    input logic                                  other_direct_i,
    input logic                                  other_direct_first_i,
    input logic            [   IndexWidth-1:0]   other_direct_idx_i,
    input logic                                  fill_grant_i,
    input logic                                  op_ready_i
);

  localparam int unsigned CountWidth = $clog2(BOUND + 2);

  trk_idx_t target;

  assign target = trk_idx_t'(target_i);

  // Entry under watch
  logic            entry_valid;
  trk_kind_e       entry_kind;
  logic            entry_granted;
  logic            entry_completion_done;
  logic            entry_request_pending;
  logic            entry_response_wait;
  logic            entry_data_wait;
  logic            entry_op_ready;
  logic            entry_op_ready_now;
  trk_op_kind_e    entry_op_kind;
  logic            entry_op_from_list;
  logic            entry_op_fill_read;
  logic            entry_data_held;
  fill_idx_t       entry_fill_slot;
  go_state_e       entry_fill_state;
  op_ref_t         entry_primary;
  logic            clean_grant_now;
  logic            pick;
  logic            done;

  // Issue of bank 0
  logic            [ENTRIES-1:0] ready;
  trk_op_kind_e    [ENTRIES-1:0] kind;
  logic            [ENTRIES-1:0] from_list;
  logic            [ENTRIES-1:0] fill_read;
  fill_idx_t       [ENTRIES-1:0] fill_slot;
  logic            [ENTRIES-1:0] data_held;
  go_state_e       [ENTRIES-1:0] fill_state;
  op_ref_t         [ENTRIES-1:0] primary;
  logic                          direct_valid;
  trk_idx_t                      direct_idx;
  logic                          fill_want;
  logic                          apply_valid;
  trk_idx_t                      apply_idx;
  trk_op_kind_e                  apply_kind;
  logic                          apply_from_list;
  op_ref_t                       apply_next;
  logic                          op_valid;
  trk_op_t                       op;

  // A clean grant is seen by the entry in the cycle it is applied
  always_comb begin
    unique case (entry_kind)
      TRK_READ: clean_grant_now = grant_state_i inside {GO_I, GO_S, GO_E};
      TRK_OWN: clean_grant_now = grant_state_i inside {GO_E, GO_M};
      default: clean_grant_now = 1'b0;
    endcase
    clean_grant_now = clean_grant_now && grant_i;
  end

  assign pick = apply_valid && (apply_idx == target);

  chx_tracker_entry #(
      .SNOOPS(2)
  ) u_entry (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .request_i          (request_i),
      .request_opcode_i   (request_opcode_i),
      .request_line_i     ('0),
      .request_op_i       ('0),
      .request_mode_i     (MODE_WB),
      .request_allocated_i(request_allocated_i),
      .request_way_i      ('0),
      .wait_i             (1'b0),
      .wait_op_i          ('0),
      .wait_line_i        ('0),
      .wait_mode_i        (MODE_WB),
      .evict_i            (1'b0),
      .evict_opcode_i     (D2H_DIRTY_EVICT),
      .evict_line_i       ('0),
      .evict_vb_valid_i   (1'b0),
      .evict_vb_idx_i     ('0),
      .join_i             (1'b0),
      .join_op_i          ('0),
      .join_mode_i        (MODE_WB),
      .done_i             (done),
      .snoop_i            (1'b0),
      .snoop_idx_i        ('0),
      .snoop_opcode_i     (SNP_DATA),
      .snoop_uqid_i       ('0),
      .snoop_data_i       (1'b0),
      .snoop_state_i      (GO_I),
      .upgrade_lost_i     (1'b0),
      .grant_i            (grant_i),
      .grant_state_i      (grant_state_i),
      .grant_error_i      (grant_state_i == GO_ERR),
      .evict_pull_i       (1'b0),
      .evict_complete_i   (1'b0),
      .write_pull_i       (1'b0),
      .write_pull_error_i (1'b0),
      .data_i             (data_i),
      .data_slot_i        (data_slot_i),
      .evict_done_i       (1'b0),
      .write_done_i       (1'b0),
      .clean_grant_now_i  (clean_grant_now),
      .data_now_i         (data_i),
      .data_now_slot_i    (data_slot_i),
      .request_sent_i     (request_sent_i),
      .write_pull_sent_i  (1'b0),
      .pick_i             (pick),
      .pick_kind_i        (apply_kind),
      .pick_from_list_i   (apply_from_list),
      .pick_next_i        (apply_next),
      .wake_i             (wake_i),
      .snoop_reload_i     (1'b0),
      .snoop_reload_head_i('0),
      .hold_i             (hold_i),
      .valid_o            (entry_valid),
      .kind_o             (entry_kind),
      .line_o             (),
      .granted_o          (entry_granted),
      .grant_state_o      (),
      .data_here_o        (),
      .allocated_o        (),
      .way_o              (),
      .vb_valid_o         (),
      .vb_idx_o           (),
      .writes_waiting_o   (),
      .writes_single_o    (),
      .completion_done_o  (entry_completion_done),
      .snoop_queued_o     (),
      .mode_o             (),
      .opcode_o           (),
      .request_pending_o  (entry_request_pending),
      .response_wait_o    (entry_response_wait),
      .data_wait_o        (entry_data_wait),
      .write_pull_pending_o(),
      .write_pull_error_o (),
      .op_ready_o         (entry_op_ready),
      .op_kind_o          (entry_op_kind),
      .op_from_list_o     (entry_op_from_list),
      .op_fill_read_o     (entry_op_fill_read),
      .op_ready_now_o     (entry_op_ready_now),
      .data_held_o        (entry_data_held),
      .fill_slot_o        (entry_fill_slot),
      .fill_state_o       (entry_fill_state),
      .primary_o          (entry_primary),
      .head_o             (),
      .tail_o             (),
      .list_empty_o       (),
      .snoop_head_data_o  (),
      .snoop_head_idx_o   (),
      .snoop_head_opcode_o(),
      .snoop_head_uqid_o  (),
      .snoop_head_state_o (),
      .snoop_listed_o     (),
      .snoop_more_o       (),
      .snoop_tail_o       (),
      .snoop_position_o   (),
      .snoop_fold_o       (),
      .fill_performed_o   (),
      .free_o             (),
      .free_at_done_o     ()
  );

  // The other entries compete with any operation at any time
  always_comb begin
    for (int unsigned entry = 0; entry < ENTRIES; entry++) begin
      ready[entry]      = other_ready_i[entry];
      kind[entry]       = other_kind_i[entry];
      from_list[entry]  = other_from_list_i[entry];
      fill_read[entry]  = other_fill_read_i[entry];
      fill_slot[entry]  = '0;
      data_held[entry]  = 1'b0;
      fill_state[entry] = GO_I;
      primary[entry]    = '0;
    end
    ready[target_i]      = entry_op_ready;
    kind[target_i]       = entry_op_kind;
    from_list[target_i]  = entry_op_from_list;
    fill_read[target_i]  = entry_op_fill_read;
    fill_slot[target_i]  = entry_fill_slot;
    data_held[target_i]  = entry_data_held;
    fill_state[target_i] = entry_fill_state;
    primary[target_i]    = entry_primary;
  end

  // Only the entries named by this cycle's answers can become ready now, the grant's before the
  // data's
  assign direct_valid = entry_op_ready_now || other_direct_i;
  assign direct_idx = (entry_op_ready_now && !(other_direct_i && other_direct_first_i)) ? target :
      trk_idx_t'(other_direct_idx_i);

  chx_tracker_issue #(
      .ENTRIES(ENTRIES)
  ) u_issue (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .ready_i          (ready),
      .kind_i           (kind),
      .from_list_i      (from_list),
      .fill_read_i      (fill_read),
      .fill_slot_i      (fill_slot),
      .data_held_i      (data_held),
      .line_i           ('0),
      .allocated_i      ('0),
      .way_i            ('0),
      .fill_state_i     (fill_state),
      .primary_i        (primary),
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
      .direct_valid_i   (direct_valid),
      .direct_idx_i     (direct_idx),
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
      .apply_kind_o     (apply_kind),
      .apply_from_list_o(apply_from_list),
      .apply_next_o     (apply_next),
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

  // The bank completes an operation of the entry a fixed time after taking it
  logic [DONE_DELAY-1:0] done_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      done_q <= '0;
    end else begin
      done_q <= {done_q[DONE_DELAY-2:0], op_valid && op_ready_i && (op.idx == target)};
    end
  end

  assign done = done_q[DONE_DELAY-1];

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

  // The entry sees only the events that its neighbours send it in its state
  always_comb begin
    if (rst_ni) begin
      if (request_i) begin
        assume (!entry_valid);
        assume (request_opcode_i inside {D2H_RD_SHARED, D2H_RD_OWN, D2H_RD_OWN_NO_DATA});
      end
      if (request_sent_i) begin
        assume (entry_request_pending);
      end
      if (grant_i) begin
        assume (entry_response_wait);
      end
      if (data_i) begin
        assume (entry_data_wait);
      end
      if (other_direct_i) begin
        assume (other_direct_idx_i != target_i);
      end
    end
  end

  // Tracker cycles since both answers are in and the completion is not done. A cycle in which
  // the bank holds an operation back or the fill read port is refused does not count.
  logic                  answered;
  logic                  stalled;
  logic [CountWidth-1:0] wait_q;

  assign answered = entry_valid && (entry_kind inside {TRK_READ, TRK_OWN, TRK_UPGRADE}) &&
      entry_granted && !entry_completion_done && !entry_data_wait;
  assign stalled = (op_valid && !op_ready_i) || (fill_want && !fill_grant_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wait_q <= '0;
    end else if (!answered) begin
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
