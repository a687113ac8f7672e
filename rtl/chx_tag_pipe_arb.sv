// Bank arbiter

module chx_tag_pipe_arb
  import chx_pkg::*;
(
    input  logic clk_i,
    input  logic rst_ni,
    input  logic snoop_waiting_i,
    input  logic snoop_request_i,
    input  logic tag_write_request_i,
    input  logic tracker_request_i,
    input  logic tracker_write_class_i,
    input  logic tracker_no_tags_i,
    input  logic tracker_may_merge_i,
    input  logic walk_request_i,
    input  logic read_request_i,
    input  logic write_request_i,
    input  logic write_write_class_i,
    input  logic write_may_merge_i,
    input  logic wdb_grant_i,
    output logic wdb_request_o,
    output logic wdb_for_tracker_o,
    output logic share_first_o,
    output logic share_last_o,
    output logic grant_snoop_o,
    output logic grant_tracker_o,
    output logic grant_walk_o,
    output logic grant_read_o,
    output logic grant_write_o
);

  localparam int unsigned ShareWidth = $clog2(BANK_SHARE_PERIOD);
  localparam logic [ShareWidth-1:0] ShareSlotTracker = ShareWidth'(BANK_SHARE_PERIOD - 2);
  localparam logic [ShareWidth-1:0] ShareSlotNew = ShareWidth'(BANK_SHARE_PERIOD - 1);

  typedef struct packed {
    logic snoop;
    logic tag_write;
    logic tracker;
    logic walk;
    logic read;
    logic write;
  } source_t;

  logic    [ShareWidth-1:0] share_count_q;
  logic                     walk_turn_q;
  logic                     write_turn_q;
  logic                     retry_q;
  logic                     deferred_q;
  logic                     new_turn_q;
  logic                     walk_turn_now;
  logic                     write_turn_now;
  logic                     share_tracker;
  logic                     share_new;
  source_t                  barred;
  source_t                  request_granted;
  source_t                  request_refused;
  source_t                  pick_granted;
  source_t                  pick_refused;
  // A tag write takes its slot without a grant output
  /* verilator lint_off UNUSEDSIGNAL */
  source_t                  pick;
  /* verilator lint_on UNUSEDSIGNAL */

  // Pick one source by priority and the share slots
  function automatic source_t pick_source(input source_t request, input source_t blocked,
                                          input logic tracker_slot, input logic new_slot,
                                          input logic walk_turn, input logic write_turn);
    source_t result;
    source_t allowed;
    logic    new_read;
    logic    new_write;
    logic    share_walk;
    logic    group_tracker;
    logic    group_new;

    // A barred write still holds its turn, so reads behind it leave the slot to tracker work
    result = '0;
    allowed = request & ~blocked;
    new_read = allowed.read && !(request.write && write_turn);
    new_write = allowed.write && !new_read;
    share_walk = allowed.walk && (walk_turn || !(request.read || request.write));
    group_tracker = allowed.tag_write || allowed.tracker;
    group_new = share_walk || new_read || new_write;

    if ((tracker_slot || (new_slot && !group_new)) && group_tracker) begin
      result.tracker   = allowed.tracker;
      result.tag_write = !allowed.tracker;
    end else if ((tracker_slot || new_slot) && group_new) begin
      result.walk  = share_walk;
      result.read  = new_read && !share_walk;
      result.write = new_write && !share_walk;
    end else if (allowed.snoop) begin
      result.snoop = 1'b1;
    end else if (allowed.tag_write) begin
      result.tag_write = 1'b1;
    end else if (allowed.tracker) begin
      result.tracker = 1'b1;
    end else if (allowed.walk) begin
      result.walk = 1'b1;
    end else begin
      result.read  = new_read;
      result.write = new_write;
    end
    return result;
  endfunction

  // Share slots while snoops wait, slot 18 for tracker work first and slot 19 for new work first.
  // A tracker operation refused the write data buffer port in slot 18 retries in slot 19. A
  // possible merge barred from slot 19 goes first in the next slot 18, but never in two periods
  // running, so tracker work keeps every other slot 18. It also waits while a tracker operation
  // refused in slot 18 is still not granted, so that operation is offered again in slot 18.
  assign share_tracker = snoop_waiting_i && ((share_count_q == ShareSlotTracker) ? !deferred_q :
      (share_count_q == ShareSlotNew) && (retry_q || !new_turn_q));
  assign share_new = snoop_waiting_i && ((share_count_q == ShareSlotTracker) ? deferred_q :
      (share_count_q == ShareSlotNew) && !retry_q && new_turn_q);

  // Grant a possible merge only in slot 18 while snoops wait, because its row stays closed for
  // the next two cycles and from there at most one of them is a snoop slot
  assign barred = (snoop_waiting_i && (share_count_q != ShareSlotTracker)) ?
      '{tracker: tracker_may_merge_i, write: write_may_merge_i, default: 1'b0}
      : '0;

  // The write that was barred takes the turn in its deferred slot
  assign walk_turn_now = walk_turn_q && !(share_new && (share_count_q == ShareSlotTracker));
  assign write_turn_now = write_turn_q || (share_new && (share_count_q == ShareSlotTracker));

  // Requests with and without the write data buffer grant
  always_comb begin
    request_granted.snoop = snoop_request_i;
    request_granted.tracker = tracker_request_i;
    request_granted.walk = walk_request_i;
    request_granted.read = read_request_i;
    request_granted.write = write_request_i;
    request_granted.tag_write = tag_write_request_i && !(tracker_request_i && tracker_no_tags_i);

    request_refused = request_granted;
    request_refused.tracker = tracker_request_i && !tracker_write_class_i;
    request_refused.write = write_request_i && !write_write_class_i;
    request_refused.tag_write = tag_write_request_i &&
        !(request_refused.tracker && tracker_no_tags_i);
  end

  assign pick_granted = pick_source(
      request_granted, barred, share_tracker, share_new, walk_turn_now, write_turn_now
  );
  assign pick_refused = pick_source(
      request_refused, barred, share_tracker, share_new, walk_turn_now, write_turn_now
  );

  // Ask for the read port only for the winner that needs it
  assign wdb_request_o = (pick_granted.tracker && tracker_write_class_i) ||
      (pick_granted.write && write_write_class_i);
  assign wdb_for_tracker_o = pick_granted.tracker;
  assign share_first_o = snoop_waiting_i && (share_count_q == ShareSlotTracker);
  assign share_last_o = snoop_waiting_i && (share_count_q == ShareSlotNew);

  assign pick = (wdb_request_o && !wdb_grant_i) ? pick_refused : pick_granted;

  assign grant_snoop_o = pick.snoop;
  assign grant_tracker_o = pick.tracker;
  assign grant_walk_o = pick.walk;
  assign grant_read_o = pick.read;
  assign grant_write_o = pick.write;

  // Share counter, turns and carried slots
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      share_count_q <= '0;
      walk_turn_q <= 1'b0;
      write_turn_q <= 1'b0;
      retry_q <= 1'b0;
      deferred_q <= 1'b0;
      new_turn_q <= 1'b0;
    end else begin
      if (snoop_waiting_i) begin
        share_count_q <= (share_count_q == ShareSlotNew) ? '0 : share_count_q + 1'b1;
        retry_q <= (share_count_q == ShareSlotTracker) && pick_granted.tracker && !pick.tracker;
      end
      if (snoop_waiting_i && (share_count_q == ShareSlotNew)) begin
        new_turn_q <= !new_turn_q;
        deferred_q <= !deferred_q && !(retry_q && !pick.tracker) && write_request_i &&
            write_may_merge_i && (write_turn_q || !read_request_i);
      end
      if ((share_tracker || share_new) && (pick.walk || pick.read || pick.write)) begin
        walk_turn_q <= !pick.walk;
      end
      if (pick.read || pick.write) begin
        write_turn_q <= pick.read;
      end
    end
  end

endmodule
