// Tracker entry readiness

module chx_tracker_replay_props
  import chx_pkg::*;
#(
    parameter int unsigned DONE_DELAY = 4,
    parameter int unsigned LIST_MAX = 2,
    parameter bit SNOOPS = 1'b1
) (
    input logic            clk_i,
    input logic            rst_ni,
    input logic            start_request_i,
    input logic            start_wait_i,
    input logic            start_evict_i,
    input d2h_req_opcode_e request_opcode_i,
    input logic            request_allocated_i,
    input logic            request_write_i,
    input logic            evict_vb_valid_i,
    input logic            pick_i,
    input logic            done_i,
    input logic            replay_miss_i,
    input logic            replay_wait_i,
    input logic            join_i,
    input logic            join_write_i,
    input logic            next_write_i,
    input logic            snoop_in_i,
    input logic            snoop_data_i,
    input go_state_e       snoop_state_i,
    input logic            request_sent_i,
    input logic            grant_i,
    input go_state_e       grant_state_i,
    input logic            data_i,
    input logic            evict_pull_i,
    input logic            evict_complete_i,
    input logic            write_pull_i,
    input logic            write_pull_sent_i,
    input logic            evict_done_i,
    input logic            write_done_i,
    input logic            wake_i,
    input logic            hold_i
);

  localparam int unsigned AgeWidth = $clog2(DONE_DELAY + 1);

  op_ref_t   request_op_i;
  op_ref_t   join_op_i;
  op_ref_t   next_op_i;
  logic      snoop_i;
  snp_idx_t  snoop_idx_i;
  fill_idx_t data_slot_i;

  // Operations differ only in being writes, and the slots and snoop indices are fixed
  assign request_op_i = '{is_write: request_write_i, slot: '0};
  assign join_op_i = '{is_write: join_write_i, slot: '0};
  assign next_op_i = '{is_write: next_write_i, slot: '0};
  assign snoop_i = SNOOPS && snoop_in_i;
  assign snoop_idx_i = '0;
  assign data_slot_i = '0;

  logic            entry_valid;
  trk_kind_e       entry_kind;
  logic            entry_granted;
  logic            entry_completion_done;
  logic            entry_request_pending;
  logic            entry_response_wait;
  logic            entry_data_wait;
  logic            entry_write_pull_pending;
  logic            entry_op_ready;
  logic            entry_op_ready_now;
  trk_op_kind_e    entry_op_kind;
  logic            entry_op_from_list;
  logic            entry_op_fill_read;
  logic            entry_data_held;
  fill_idx_t       entry_fill_slot;
  go_state_e       entry_fill_state;
  op_ref_t         entry_primary;
  logic            entry_list_empty;
  logic            entry_snoop_listed;
  logic            entry_snoop_more;
  list_pos_t       entry_snoop_position;
  logic            entry_snoop_fold;
  logic            entry_free;
  logic            clean_grant_now;
  logic            pick;
  logic            done;
  logic            request_i;
  logic            wait_i;
  logic            evict_i;

  // The issue applies a pick one cycle after it, with the view of that cycle
  logic            ready_q;
  trk_op_kind_e    pick_kind_q;
  logic            pick_from_list_q;
  logic            pick_q;
  logic            in_flight_q;
  trk_op_kind_e    flight_kind_q;
  logic [AgeWidth-1:0] flight_age_q;
  logic            result_replay;
  logic            result_request;
  logic            result_wait;
  logic [1:0]      reload_q;
  snp_head_t       reload_head_q;
  snp_head_t       second_head_q;

  always_comb begin
    unique case (entry_kind)
      TRK_READ: clean_grant_now = grant_state_i inside {GO_I, GO_S, GO_E};
      TRK_OWN: clean_grant_now = grant_state_i inside {GO_E, GO_M};
      default: clean_grant_now = 1'b0;
    endcase
    clean_grant_now = clean_grant_now && grant_i;
  end

  assign pick = pick_i;

  // Start the entry, or turn a replay into a request or a wait
  assign request_i = start_request_i || result_request;
  assign wait_i = start_wait_i || result_wait;
  assign evict_i = start_evict_i;

  chx_tracker_entry #(
      .SNOOPS(2)
  ) u_entry (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .request_i          (request_i),
      .request_opcode_i   (request_opcode_i),
      .request_line_i     ('0),
      .request_op_i       (request_op_i),
      .request_mode_i     (MODE_WB),
      .request_allocated_i(request_allocated_i),
      .request_way_i      ('0),
      .wait_i             (wait_i),
      .wait_op_i          (request_op_i),
      .wait_line_i        ('0),
      .wait_mode_i        (MODE_WB),
      .evict_i            (evict_i),
      .evict_opcode_i     (D2H_DIRTY_EVICT),
      .evict_line_i       ('0),
      .evict_vb_valid_i   (evict_vb_valid_i),
      .evict_vb_idx_i     ('0),
      .join_i             (join_i),
      .join_op_i          (join_op_i),
      .join_mode_i        (MODE_WB),
      .done_i             (done),
      .snoop_i            (snoop_i),
      .snoop_idx_i        (snoop_idx_i),
      .snoop_opcode_i     (SNP_DATA),
      .snoop_uqid_i       ('0),
      .snoop_data_i       (snoop_data_i),
      .snoop_state_i      (snoop_state_i),
      .upgrade_lost_i     (1'b0),
      .grant_i            (grant_i),
      .grant_state_i      (grant_state_i),
      .grant_error_i      (grant_state_i == GO_ERR),
      .evict_pull_i       (evict_pull_i),
      .evict_complete_i   (evict_complete_i),
      .write_pull_i       (write_pull_i),
      .write_pull_error_i (1'b0),
      .data_i             (data_i),
      .data_slot_i        (data_slot_i),
      .evict_done_i       (evict_done_i),
      .write_done_i       (write_done_i),
      .clean_grant_now_i  (clean_grant_now),
      .data_now_i         (data_i),
      .data_now_slot_i    (data_slot_i),
      .request_sent_i     (request_sent_i),
      .write_pull_sent_i  (write_pull_sent_i),
      .pick_i             (pick),
      .pick_kind_i        (pick_kind_q),
      .pick_from_list_i   (pick_from_list_q),
      .pick_next_i        (next_op_i),
      .wake_i             (wake_i),
      .snoop_reload_i     (reload_q[1]),
      .snoop_reload_head_i(reload_head_q),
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
      .write_pull_pending_o(entry_write_pull_pending),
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
      .list_empty_o       (entry_list_empty),
      .snoop_head_data_o  (),
      .snoop_head_idx_o   (),
      .snoop_head_opcode_o(),
      .snoop_head_uqid_o  (),
      .snoop_head_state_o (),
      .snoop_listed_o     (entry_snoop_listed),
      .snoop_more_o       (entry_snoop_more),
      .snoop_tail_o       (),
      .snoop_position_o   (entry_snoop_position),
      .snoop_fold_o       (entry_snoop_fold),
      .fill_performed_o   (),
      .free_o             (entry_free),
      .free_at_done_o     ()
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

  // Track the pick and the operation in flight. The bank completes an operation no earlier than
  // DONE_DELAY cycles after its pick is applied, and a replay may instead miss or wait.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ready_q <= 1'b0;
      pick_kind_q <= TOP_FILL;
      pick_from_list_q <= 1'b0;
      pick_q <= 1'b0;
      in_flight_q <= 1'b0;
      flight_kind_q <= TOP_FILL;
      flight_age_q <= '0;
    end else begin
      ready_q <= entry_op_ready && !pick_i;
      pick_kind_q <= entry_op_kind;
      pick_from_list_q <= entry_op_from_list;
      pick_q <= pick_i;
      if (pick_i) begin
        in_flight_q <= 1'b1;
        flight_kind_q <= pick_kind_q;
        flight_age_q <= '0;
      end else if (done_i || result_request || result_wait) begin
        in_flight_q <= 1'b0;
      end else if (in_flight_q && (flight_age_q != '1)) begin
        flight_age_q <= flight_age_q + 1'b1;
      end
    end
  end

  assign result_replay = in_flight_q && (flight_kind_q == TOP_REPLAY) && (replay_miss_i || replay_wait_i);
  assign result_request = result_replay && replay_miss_i;
  assign result_wait = result_replay && !replay_miss_i;
  assign done = done_i;

  // The snoop engine hands back the next deferred snoop two cycles after the head's pick
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reload_q <= '0;
      reload_head_q <= '0;
      second_head_q <= '0;
    end else begin
      reload_q <= {reload_q[0], pick && (pick_kind_q == TOP_SNOOP) && entry_snoop_more};
      if (reload_q[0]) begin
        reload_head_q <= second_head_q;
      end
      if (snoop_i && entry_snoop_listed) begin
        second_head_q <= '{
            idx: snoop_idx_i,
            opcode: SNP_DATA,
            uqid: '0,
            action: '{position: entry_snoop_position, data: snoop_data_i, state: snoop_state_i}
        };
      end
    end
  end

  // A join or a snoop result comes from a lookup that held the entry in the cycle before
  logic hold_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hold_q <= 1'b0;
    end else begin
      hold_q <= hold_i;
    end
  end

  // The entry sees only the events that its neighbours send it in its state
  always_comb begin
    if (rst_ni) begin
      if (join_i || snoop_i) begin
        assume (hold_q);
      end

      // The bank applies one result a cycle, and an entry belongs to one bank
      assume ($countones({join_i, snoop_i, done_i, result_request, result_wait}) <= 1);
      if (pick_i) begin
        assume (ready_q && !pick_q && !done_i && !request_i && !wait_i);
      end
      if (done_i) begin
        assume (in_flight_q && (flight_age_q >= AgeWidth'(DONE_DELAY)));
      end
      if (replay_miss_i || replay_wait_i) begin
        assume (in_flight_q && (flight_kind_q == TOP_REPLAY) && !done_i &&
                (flight_age_q >= AgeWidth'(DONE_DELAY)));
      end
      if (start_request_i || start_wait_i || start_evict_i) begin
        assume (!entry_valid);
        assume ($countones({start_request_i, start_wait_i, start_evict_i}) == 1);
      end
      if (request_i) begin
        assume (request_opcode_i inside {D2H_RD_SHARED, D2H_RD_OWN, D2H_RD_OWN_NO_DATA, D2H_WR_INV});
      end
      if (join_i) begin
        assume (entry_valid && !start_request_i && !start_wait_i && !start_evict_i);
        assume ((u_entry.entry_q.appended - u_entry.entry_q.popped) < list_pos_t'(LIST_MAX));
      end
      if (snoop_i) begin
        assume (entry_valid && !entry_snoop_more && !reload_q[0] && !reload_q[1]);
        // After the fill a snoop with no other snoop pending is deferred only ahead of writes on
        // an owned line, so it answers from M and owes data
        assume (((entry_kind inside {TRK_READ, TRK_OWN, TRK_UPGRADE}) && entry_granted) ||
                ((entry_kind == TRK_REPLAY) && entry_completion_done &&
                 (snoop_data_i || entry_snoop_listed || u_entry.entry_q.snoop_in_flight)));
      end
      if (request_sent_i) begin
        assume (entry_request_pending);
      end
      if (grant_i) begin
        assume (entry_response_wait && (entry_kind inside {TRK_READ, TRK_OWN, TRK_UPGRADE}));
      end
      if (data_i) begin
        assume (entry_data_wait);
      end
      if (evict_pull_i || evict_complete_i) begin
        assume (entry_response_wait && (entry_kind == TRK_EVICT) && !(evict_pull_i && evict_complete_i));
      end
      if (write_pull_i) begin
        assume (entry_response_wait && (entry_kind == TRK_WRINV));
      end
      if (write_pull_sent_i) begin
        assume (entry_write_pull_pending);
      end
      if (evict_done_i) begin
        assume (u_entry.entry_q.pull_wait && (entry_kind == TRK_EVICT));
      end
      if (write_done_i) begin
        assume (u_entry.entry_q.pull_wait && !entry_write_pull_pending && (entry_kind == TRK_WRINV));
      end
    end
  end

  // An entry that waits for no one outside the tracker has an operation ready, in flight, or
  // frees, except for one cycle after an operation completes. Cycles in which a lookup holds the
  // entry, or in which a join or snoop result names it, are not counted.
  logic owed;
  logic idle;
  logic idle_q;
  logic stall;

  assign owed = entry_valid && ((entry_kind == TRK_REPLAY) ||
      ((entry_kind inside {TRK_READ, TRK_OWN, TRK_UPGRADE}) && entry_granted && !entry_data_wait));
  assign idle = owed && !u_entry.entry_q.op_in_flight && !entry_op_ready && !entry_free;
  assign stall = hold_i || join_i || snoop_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      idle_q <= 1'b0;
    end else begin
      idle_q <= idle && (idle_q || !stall);
    end
  end

  always_comb begin
    if (rst_ni) begin
      assert (!(idle_q && idle && !stall));
      assert (!(in_flight_q ^ u_entry.entry_q.op_in_flight) || !entry_valid);
    end
  end

  // Reach a joined eviction replaying, two deferred snoops and a replay that misses
  always_comb begin
    if (rst_ni) begin
      cover (pick && !entry_list_empty && (u_entry.entry_q.opcode inside {D2H_DIRTY_EVICT,
             D2H_CLEAN_EVICT, D2H_CLEAN_EVICT_ND}) && (entry_kind == TRK_REPLAY));
      cover (pick && (pick_kind_q == TOP_SNOOP) && entry_snoop_more);
      cover (result_request && (entry_kind == TRK_REPLAY));
      cover (idle && !hold_i);
    end
  end

endmodule
