// Tracker entry

module chx_tracker_entry
  import chx_pkg::*;
#(
    parameter int unsigned SNOOPS = SNP_ENTRIES
) (
    input logic clk_i,
    input logic rst_ni,

    // Resolve results naming this entry
    input logic            request_i,
    input d2h_req_opcode_e request_opcode_i,
    input line_addr_t      request_line_i,
    input op_ref_t         request_op_i,
    input region_mode_e    request_mode_i,
    input logic            request_allocated_i,
    input way_idx_t        request_way_i,
    input logic            wait_i,
    input op_ref_t         wait_op_i,
    input line_addr_t      wait_line_i,
    input region_mode_e    wait_mode_i,
    input logic            evict_i,
    input d2h_req_opcode_e evict_opcode_i,
    input line_addr_t      evict_line_i,
    input logic            evict_vb_valid_i,
    input vb_idx_t         evict_vb_idx_i,
    input logic            join_i,
    input op_ref_t         join_op_i,
    input region_mode_e    join_mode_i,
    input logic            done_i,
    input logic            snoop_i,
    input snp_idx_t        snoop_idx_i,
    input snp_opcode_e     snoop_opcode_i,
    input uqid_t           snoop_uqid_i,
    input logic            snoop_data_i,
    input go_state_e       snoop_state_i,
    input logic            upgrade_lost_i,

    // Host answers naming this entry
    input logic      grant_i,
    input go_state_e grant_state_i,
    input logic      grant_error_i,
    input logic      evict_pull_i,
    input logic      evict_complete_i,
    input logic      write_pull_i,
    input logic      write_pull_error_i,
    input logic      data_i,
    input fill_idx_t data_slot_i,
    input logic      evict_done_i,
    input logic      write_done_i,

    // Host answers naming this entry in this cycle, seen before they are applied
    input logic      clean_grant_now_i,
    input logic      data_now_i,
    input fill_idx_t data_now_slot_i,

    // Issue events
    input logic         request_sent_i,
    input logic         write_pull_sent_i,
    input logic         pick_i,
    input trk_op_kind_e pick_kind_i,
    input logic         pick_from_list_i,
    input op_ref_t      pick_next_i,
    input logic         wake_i,
    input logic         snoop_reload_i,
    input snp_head_t    snoop_reload_head_i,

    // Matched by a lookup now in resolve, whose result is not yet applied
    input logic hold_i,

    // Status for lookups
    output logic         valid_o,
    output trk_kind_e    kind_o,
    output line_addr_t   line_o,
    output logic         granted_o,
    output go_state_e    grant_state_o,
    output logic         data_here_o,
    output logic         allocated_o,
    output way_idx_t     way_o,
    output logic         vb_valid_o,
    output vb_idx_t      vb_idx_o,
    output logic         writes_waiting_o,
    output logic         writes_single_o,
    output logic         completion_done_o,
    output logic         snoop_queued_o,
    output region_mode_e mode_o,

    // Host side status
    output d2h_req_opcode_e opcode_o,
    output logic            request_pending_o,
    output logic            response_wait_o,
    output logic            data_wait_o,
    output logic            write_pull_pending_o,
    output logic            write_pull_error_o,

    // Next tracker operation
    output logic         op_ready_o,
    output trk_op_kind_e op_kind_o,
    output logic         op_from_list_o,
    output logic         op_fill_read_o,
    output logic         op_ready_now_o,
    output logic         data_held_o,
    output fill_idx_t    fill_slot_o,
    output go_state_e    fill_state_o,
    output op_ref_t      primary_o,
    output op_ref_t      head_o,
    output op_ref_t      tail_o,
    output logic         list_empty_o,
    output logic         snoop_head_data_o,
    output snp_idx_t     snoop_head_idx_o,
    output snp_opcode_e  snoop_head_opcode_o,
    output uqid_t        snoop_head_uqid_o,
    output go_state_e    snoop_head_state_o,
    output logic         snoop_listed_o,
    output logic         snoop_more_o,
    output snp_idx_t     snoop_tail_o,
    output list_pos_t    snoop_position_o,
    output logic         snoop_fold_o,
    output logic         fill_performed_o,
    output logic         free_o,
    output logic         free_at_done_o,
    output logic         free_on_done_o
);

  localparam int unsigned WriteCountWidth = 7;
  localparam int unsigned SnoopCountWidth = $clog2(SNOOPS + 1);

  typedef list_pos_t list_count_t;
  typedef logic [SnoopCountWidth-1:0] snoop_count_t;

  typedef struct packed {
    logic                             valid;
    trk_kind_e                        kind;
    d2h_req_opcode_e                  opcode;
    line_addr_t                       line;
    region_mode_e                     mode;
    logic                             mode_known;
    logic                             allocated;
    way_idx_t                         way;
    logic                             vb_valid;
    vb_idx_t                          vb_idx;
    op_ref_t                          primary;
    logic                             request_pending;
    logic                             response_wait;
    logic                             granted;
    go_state_e                        grant_state;
    go_state_e                        fill_state;
    logic                             error;
    logic                             upgrade_lost;
    logic                             data_here;
    fill_idx_t                        fill_slot;
    logic                             completion_issued;
    logic                             completion_done;
    logic                             primary_replay;
    logic                             write_pull_pending;
    logic                             write_pull_error;
    logic                             pull_wait;
    logic                             op_in_flight;
    trk_op_kind_e                     op_kind;
    logic                             op_from_list;
    logic                             op_write;
    logic                             snoop_in_flight;
    op_ref_t                          head;
    op_ref_t                          tail;
    list_count_t                      appended;
    list_count_t                      popped;
    logic [WriteCountWidth-1:0]       write_count;
    logic                             error_active;
    list_count_t                      error_position;
    snoop_count_t                     snoop_count;
    snoop_count_t                     snoop_fill_count;
    snp_head_t                        snoop_head;
    snp_idx_t                         snoop_tail;
    list_count_t                      snoop_tail_position;
  } entry_t;

  entry_t entry_q;
  entry_t entry_p;
  entry_t entry_d;

  // What the issue arbiter reads of the entry
  typedef struct packed {
    logic         ready;
    trk_op_kind_e kind;
    logic         from_list;
    logic         fill_read;
  } issue_view_t;

  issue_view_t issue_d;
  issue_view_t issue_q;

  // Choose the next operation
  // The write of a granted upgrade goes before a kept snoop; a waiting entry's retry does not.
  // The snoops that wait for the fill are the youngest, so the head waits only when all of them do.
  // Only the fields that decide the operation are read
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic issue_view_t issue_view(input entry_t entry);
    issue_view_t view;
    logic list_empty_now;
    logic data_expected_now;
    logic completion_kind_now;
    logic snoop_at_head;
    logic snoop_head_ready;
    logic completion_ready_now;
    logic primary_ready;
    logic list_ready;

    list_empty_now = (entry.appended == entry.popped);
    data_expected_now = (entry.kind == TRK_READ) || (entry.kind == TRK_OWN) ||
        ((entry.kind == TRK_UPGRADE) && entry.upgrade_lost);
    completion_kind_now = (entry.kind == TRK_READ) || (entry.kind == TRK_OWN) ||
        (entry.kind == TRK_UPGRADE);
    snoop_at_head = (entry.snoop_count != '0) &&
        (entry.snoop_head.action.position == entry.popped);
    snoop_head_ready = snoop_at_head && (entry.snoop_fill_count != entry.snoop_count) &&
        !(entry.primary_replay && (entry.kind == TRK_REPLAY));
    completion_ready_now = completion_kind_now && entry.granted &&
        (entry.data_here || !data_expected_now) && !entry.completion_issued;
    primary_ready = entry.primary_replay &&
        ((entry.kind == TRK_WAIT) || (entry.kind == TRK_REPLAY));
    list_ready = (entry.kind == TRK_REPLAY) && !list_empty_now && !entry.primary_replay &&
        !snoop_at_head;

    view.ready = entry.valid && !entry.op_in_flight &&
        (snoop_head_ready || completion_ready_now || primary_ready || list_ready);
    view.kind = TOP_REPLAY;
    view.from_list = 1'b0;
    if (snoop_head_ready) begin
      view.kind = TOP_SNOOP;
    end else if (completion_kind_now) begin
      if (entry.granted && entry.error) begin
        view.kind = TOP_FILL_ERR;
      end else if ((entry.kind == TRK_UPGRADE) && !entry.upgrade_lost) begin
        view.kind = TOP_GRANT;
      end else begin
        view.kind = TOP_FILL;
      end
    end else if (!primary_ready) begin
      view.from_list = 1'b1;
      view.kind = entry.error_active ? TOP_REPLAY_ERR : TOP_REPLAY;
    end
    view.fill_read = !snoop_head_ready && completion_kind_now &&
        !(entry.granted && entry.error) && data_expected_now;
    return view;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */
  logic any_event;
  logic list_empty;
  logic data_expected;
  logic completion_ready;
  logic completion_ready_q;
  logic completion_kind;
  logic data_ready_q;
  logic granted_now;
  logic data_arriving;
  logic data_ready;
  logic free_idle;
  logic free_at_done;
  logic free_on_done;
  logic result_event;
  logic completion_done_now;
  trk_kind_e kind_after_done;
  logic free_ready;
  logic snoop_pending;
  logic fill_pending;
  logic snoop_fold;
  snp_head_t new_snoop;

  // Derived state
  assign list_empty = (entry_q.appended == entry_q.popped);
  assign data_expected = (entry_q.kind == TRK_READ) || (entry_q.kind == TRK_OWN) ||
      ((entry_q.kind == TRK_UPGRADE) && entry_q.upgrade_lost);
  assign snoop_pending = (entry_q.snoop_count != '0);

  // A completion may leave in the cycle its grant or data arrives
  assign granted_now = entry_q.granted || clean_grant_now_i;
  assign data_arriving = entry_q.valid && data_now_i && data_expected && !entry_q.data_here &&
      !entry_q.request_pending;
  assign data_ready = entry_q.data_here || data_arriving || !data_expected;
  assign completion_ready = ((entry_q.kind == TRK_READ) || (entry_q.kind == TRK_OWN) ||
                             (entry_q.kind == TRK_UPGRADE)) && granted_now && data_ready &&
      !entry_q.completion_issued;

  // An entry of a request kind has no operation but its completion
  assign completion_kind = (entry_q.kind == TRK_READ) || (entry_q.kind == TRK_OWN) ||
      (entry_q.kind == TRK_UPGRADE);

  // The same from registered state alone
  assign data_ready_q = entry_q.data_here || !data_expected;
  assign completion_ready_q = completion_kind && entry_q.granted && data_ready_q &&
      !entry_q.completion_issued;

  // A completion that a grant or data message of this cycle makes ready is offered apart from the
  // others, so the host channel registers do not reach the issue arbiter
  assign op_ready_now_o = entry_q.valid && !entry_q.op_in_flight && completion_ready &&
      !completion_ready_q;

  // Register the issue view
  // The view is loaded from the next state with the entry itself (below), so it always equals the
  // view of entry_q, and the issue arbiter starts at a flop instead of behind the ready decode.
  assign issue_d = issue_view(entry_d);

  assign op_ready_o = issue_q.ready;
  assign op_kind_o = issue_q.kind;
  assign op_from_list_o = issue_q.from_list;
  assign op_fill_read_o = issue_q.fill_read;

  // Free once the host transaction and every replay are over
  assign any_event = request_i || wait_i || evict_i || join_i || done_i || snoop_i ||
      upgrade_lost_i || grant_i || evict_pull_i || evict_complete_i || write_pull_i || data_i ||
      evict_done_i || write_done_i || request_sent_i || write_pull_sent_i || pick_i ||
      snoop_reload_i;
  assign result_event = request_i || wait_i || evict_i || join_i || snoop_i || upgrade_lost_i;

  // The done of an entry's last operation frees it at once. The decision uses the registered state
  // and the resolve results only, so the offers can take the entry in the same cycle; no host
  // answer can name an entry whose last operation is completing.
  assign completion_done_now = (entry_p.op_kind == TOP_FILL) || (entry_p.op_kind == TOP_FILL_ERR) ||
      (entry_p.op_kind == TOP_GRANT);
  always_comb begin
    kind_after_done = entry_p.kind;
    if (entry_p.op_in_flight && (completion_done_now || (entry_p.kind == TRK_WAIT))) begin
      kind_after_done = TRK_REPLAY;
    end
  end

  // Report the registered part to the offers, where the done index selects it
  assign free_on_done = entry_p.valid && !pick_i &&
      (kind_after_done == TRK_REPLAY) && (entry_p.appended == entry_p.popped) &&
      (entry_p.snoop_count == '0) &&
      !(entry_p.snoop_in_flight && !(entry_p.op_in_flight && (entry_p.op_kind == TOP_SNOOP))) &&
      !(entry_p.op_in_flight ? (completion_done_now ? (entry_p.op_kind == TOP_GRANT) :
                                                     entry_p.primary_replay) :
                               entry_p.primary_replay);
  assign free_at_done = free_on_done && done_i && !result_event;
  assign free_at_done_o = free_at_done && !hold_i;
  assign free_on_done_o = free_on_done && !hold_i;

  assign free_ready = entry_q.valid && (entry_q.kind == TRK_REPLAY) && !entry_q.op_in_flight &&
      list_empty && !snoop_pending && !entry_q.snoop_in_flight && !entry_q.primary_replay;
  assign free_idle = free_ready && !any_event;

  // Apply the pick of the previous cycle before this cycle's events, so they see the operation
  // in flight
  always_comb begin
    entry_p = entry_q;
    if (pick_i) begin
      entry_p.op_in_flight = 1'b1;
      entry_p.op_kind = pick_kind_i;
      entry_p.op_from_list = pick_from_list_i;
      entry_p.op_write = 1'b0;
      unique case (pick_kind_i)
        TOP_FILL, TOP_FILL_ERR: begin
          entry_p.completion_issued = 1'b1;
          entry_p.op_write = entry_q.primary.is_write;
        end
        TOP_GRANT: begin
          entry_p.completion_issued = 1'b1;
        end
        TOP_REPLAY, TOP_REPLAY_ERR: begin
          if (pick_from_list_i) begin
            entry_p.op_write = entry_q.head.is_write;
          end else begin
            entry_p.op_write = entry_q.primary.is_write;
            entry_p.primary_replay = 1'b0;
          end
        end
        default: begin
          entry_p.snoop_in_flight = 1'b1;
        end
      endcase
    end
  end

  // A snoop without data that meets a fill not yet issued, with no deferred snoop ahead of it, is
  // folded into the fill's state and kept in no list
  assign fill_pending = !entry_p.completion_done &&
      ((entry_p.kind == TRK_READ) || (entry_p.kind == TRK_OWN) || (entry_p.kind == TRK_UPGRADE));
  assign snoop_fold = !snoop_data_i && fill_pending && !entry_p.completion_issued &&
      (entry_p.snoop_count == '0) && !entry_p.snoop_in_flight;

  // A snoop without data that leaves the state the snoops before it leave has nothing to do, so it
  // is complete at once. Keeping it would let a stream of such snoops hold the wait list for ever.
  logic snoop_complete;
  assign snoop_complete = !snoop_data_i && (snoop_state_i == entry_p.grant_state);

  // A deferred snoop with data goes behind every waiting operation. One without data goes right
  // behind the youngest deferred snoop, or to the head of the wait list when there is none.
  always_comb begin
    new_snoop = '0;
    new_snoop.idx = snoop_idx_i;
    new_snoop.opcode = snoop_opcode_i;
    new_snoop.uqid = snoop_uqid_i;
    new_snoop.action.data = snoop_data_i;
    new_snoop.action.state = snoop_state_i;
    if (snoop_data_i) begin
      new_snoop.action.position = entry_p.appended;
    end else if (entry_p.snoop_count != '0) begin
      new_snoop.action.position = entry_p.snoop_tail_position;
    end else begin
      new_snoop.action.position = entry_p.popped;
    end
  end

  // Next state
  always_comb begin
    entry_d = entry_p;

    // Start a new entry or turn a replay into a request or a wait
    if (request_i) begin
      if (!entry_p.valid) begin
        entry_d = '0;
        entry_d.write_count = WriteCountWidth'(request_op_i.is_write);
      end
      entry_d.valid = 1'b1;
      entry_d.kind = request_kind(request_opcode_i);
      entry_d.opcode = request_opcode_i;
      entry_d.line = request_line_i;
      entry_d.mode = request_mode_i;
      entry_d.mode_known = 1'b1;
      entry_d.allocated = request_allocated_i;
      entry_d.way = request_way_i;
      entry_d.vb_valid = 1'b0;
      entry_d.primary = request_op_i;
      entry_d.request_pending = 1'b1;
      entry_d.response_wait = 1'b0;
      entry_d.granted = 1'b0;
      entry_d.error = 1'b0;
      entry_d.upgrade_lost = 1'b0;
      entry_d.data_here = 1'b0;
      entry_d.completion_issued = 1'b0;
      entry_d.completion_done = 1'b0;
      entry_d.primary_replay = 1'b0;
      entry_d.write_pull_pending = 1'b0;
      entry_d.write_pull_error = 1'b0;
      entry_d.pull_wait = 1'b0;
      entry_d.op_in_flight = 1'b0;
    end else if (wait_i) begin
      if (!entry_p.valid) begin
        entry_d = '0;
        entry_d.write_count = WriteCountWidth'(wait_op_i.is_write);
      end
      entry_d.valid = 1'b1;
      entry_d.kind = TRK_WAIT;
      entry_d.line = wait_line_i;
      entry_d.mode = wait_mode_i;
      entry_d.mode_known = 1'b1;
      entry_d.allocated = 1'b0;
      entry_d.primary = wait_op_i;
      entry_d.granted = 1'b0;
      entry_d.completion_issued = 1'b0;
      entry_d.completion_done = 1'b0;
      entry_d.primary_replay = 1'b0;
      entry_d.op_in_flight = 1'b0;
    end else if (evict_i) begin
      entry_d = '0;
      entry_d.valid = 1'b1;
      entry_d.kind = TRK_EVICT;
      entry_d.opcode = evict_opcode_i;
      entry_d.line = evict_line_i;
      entry_d.vb_valid = evict_vb_valid_i;
      entry_d.vb_idx = evict_vb_idx_i;
      entry_d.request_pending = 1'b1;
    end

    // Pop the head of the picked operation; the next snoop's head arrives in the next cycle
    if (pick_i) begin
      if (entry_p.op_kind == TOP_SNOOP) begin
        entry_d.snoop_count = entry_p.snoop_count - 1'b1;
      end else if (entry_p.op_from_list) begin
        entry_d.head   = pick_next_i;
        entry_d.popped = entry_p.popped + 1'b1;
        if (entry_p.error_active && (entry_d.popped == entry_p.error_position)) begin
          entry_d.error_active = 1'b0;
        end
      end
    end

    // Completion of the operation in flight
    if (done_i && entry_p.op_in_flight) begin
      entry_d.op_in_flight = 1'b0;
      if (entry_p.op_write) begin
        entry_d.write_count = entry_d.write_count - 1'b1;
      end
      unique case (entry_p.op_kind)
        TOP_FILL, TOP_FILL_ERR, TOP_GRANT: begin
          entry_d.completion_done = 1'b1;
          entry_d.kind = TRK_REPLAY;
          entry_d.primary_replay = (entry_p.op_kind == TOP_GRANT);
          entry_d.snoop_fill_count = '0;
        end
        TOP_SNOOP: begin
          entry_d.snoop_in_flight = 1'b0;
        end
        default: begin
          if (entry_p.kind == TRK_WAIT) begin
            entry_d.kind = TRK_REPLAY;
          end
        end
      endcase
    end

    // Append a waiting operation
    if (join_i) begin
      if (entry_d.appended == entry_d.popped) begin
        entry_d.head = join_op_i;
      end
      entry_d.tail = join_op_i;
      entry_d.appended = entry_d.appended + 1'b1;
      entry_d.write_count = entry_d.write_count + WriteCountWidth'(join_op_i.is_write);

      // An eviction learns the mode of its line from the first operation that waits on it
      if (!entry_d.mode_known) begin
        entry_d.mode = join_mode_i;
        entry_d.mode_known = 1'b1;
      end
    end

    // Load the head that follows the one picked in the previous cycle
    if (snoop_reload_i) begin
      entry_d.snoop_head = snoop_reload_head_i;
    end

    // Fold or append a snoop that met a granted line before its fill or its waiting writes
    if (snoop_i) begin
      entry_d.grant_state = snoop_state_i;
    end
    if (snoop_i && !snoop_complete && snoop_fold) begin
      entry_d.fill_state = snoop_state_i;
    end else if (snoop_i && !snoop_complete) begin
      if (entry_d.snoop_count == '0) begin
        entry_d.snoop_head = new_snoop;
      end
      entry_d.snoop_tail = snoop_idx_i;
      entry_d.snoop_tail_position = new_snoop.action.position;
      entry_d.snoop_count = entry_d.snoop_count + 1'b1;
      if (fill_pending) begin
        entry_d.snoop_fill_count = entry_d.snoop_fill_count + 1'b1;
      end
    end

    if (upgrade_lost_i) begin
      entry_d.upgrade_lost = 1'b1;
    end

    // Host answers
    if (request_sent_i) begin
      entry_d.request_pending = 1'b0;
      entry_d.response_wait   = 1'b1;
    end
    if (grant_i) begin
      entry_d.response_wait = 1'b0;
      entry_d.granted = 1'b1;
      entry_d.grant_state = grant_state_i;
      entry_d.fill_state = grant_state_i;
      entry_d.error = grant_error_i;
      if (grant_error_i) begin
        entry_d.error_active   = (entry_d.appended != entry_d.popped);
        entry_d.error_position = entry_d.appended;
      end
    end
    if (data_i) begin
      entry_d.data_here = 1'b1;
      entry_d.fill_slot = data_slot_i;
    end
    if (evict_pull_i) begin
      entry_d.response_wait = 1'b0;
      entry_d.granted = 1'b1;
      entry_d.pull_wait = 1'b1;
    end
    if (write_pull_i) begin
      entry_d.response_wait = 1'b0;
      entry_d.granted = 1'b1;
      entry_d.write_pull_pending = 1'b1;
      entry_d.write_pull_error = write_pull_error_i;
      if (write_pull_error_i) begin
        entry_d.error_active   = (entry_d.appended != entry_d.popped);
        entry_d.error_position = entry_d.appended;
      end
    end
    if (write_pull_sent_i) begin
      entry_d.write_pull_pending = 1'b0;
      entry_d.pull_wait = 1'b1;
    end

    // End of an eviction or an uncached write: the line is not cached, waiters replay
    if (evict_complete_i || evict_done_i || write_done_i) begin
      entry_d.response_wait = 1'b0;
      entry_d.pull_wait = 1'b0;
      entry_d.granted = 1'b0;
      entry_d.vb_valid = 1'b0;
      entry_d.kind = TRK_REPLAY;
      if (write_done_i) begin
        entry_d.write_count = entry_d.write_count - 1'b1;
      end
    end

    // Retry a waiting entry
    if (wake_i && (entry_d.kind == TRK_WAIT)) begin
      entry_d.primary_replay = 1'b1;
    end

    // Free when idle, or right at the done of the last operation
    free_o = (free_idle || free_at_done) && !hold_i;
    if (free_o) begin
      entry_d.valid = 1'b0;
    end
  end

  // Load every cycle, since the next state holds without an event. An enable would put the
  // decode of every event, host tags included, in front of all the entry's bits.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      entry_q <= '0;
      issue_q <= issue_view(entry_t'('0));
    end else begin
      entry_q <= entry_d;
      issue_q <= issue_d;
    end
  end

  // Status
  assign valid_o = entry_q.valid;
  assign kind_o = entry_q.kind;
  assign line_o = entry_q.line;
  assign granted_o = entry_q.granted;
  assign grant_state_o = entry_q.grant_state;
  assign data_here_o = entry_q.completion_done && !snoop_pending && !entry_q.snoop_in_flight;
  assign allocated_o = entry_q.allocated;
  assign way_o = entry_q.way;
  assign vb_valid_o = entry_q.vb_valid;
  assign vb_idx_o = entry_q.vb_idx;
  assign writes_waiting_o = (entry_q.write_count != '0);
  assign writes_single_o = (entry_q.write_count == WriteCountWidth'(1));
  assign completion_done_o = entry_q.completion_done;
  assign snoop_queued_o = snoop_pending;
  assign mode_o = entry_q.mode;

  assign opcode_o = entry_q.opcode;
  assign request_pending_o = entry_q.valid && entry_q.request_pending;
  assign response_wait_o = entry_q.valid && entry_q.response_wait;
  assign data_wait_o = entry_q.valid && data_expected && !entry_q.data_here &&
      !entry_q.request_pending;
  assign write_pull_pending_o = entry_q.valid && entry_q.write_pull_pending;
  assign write_pull_error_o = entry_q.write_pull_error;

  assign data_held_o = entry_q.data_here;
  assign fill_slot_o = data_arriving ? data_now_slot_i : entry_q.fill_slot;
  assign fill_state_o = entry_q.fill_state;
  assign primary_o = entry_q.primary;
  assign head_o = entry_q.head;
  assign tail_o = entry_q.tail;
  assign list_empty_o = list_empty;
  assign snoop_head_data_o = entry_q.snoop_head.action.data;
  assign snoop_head_idx_o = entry_q.snoop_head.idx;
  assign snoop_head_opcode_o = entry_q.snoop_head.opcode;
  assign snoop_head_uqid_o = entry_q.snoop_head.uqid;
  assign snoop_head_state_o = entry_q.snoop_head.action.state;
  assign snoop_listed_o = snoop_pending;
  assign snoop_more_o = (entry_q.snoop_count > snoop_count_t'(1));
  assign snoop_tail_o = entry_q.snoop_tail;
  assign snoop_position_o = new_snoop.action.position;
  assign snoop_fold_o = snoop_fold && !snoop_complete;
  assign fill_performed_o = done_i && ((entry_q.op_kind == TOP_FILL) ||
      (entry_q.op_kind == TOP_FILL_ERR) || (entry_q.op_kind == TOP_GRANT));

endmodule
