// Tracker entry checker

module chx_tracker_entry_chk
  import chx_pkg::*;
(
    input logic            clk_i,
    input logic            rst_ni,
    input logic            valid_o,
    input trk_kind_e       kind_o,
    input logic            request_i,
    input logic            wait_i,
    input logic            evict_i,
    input logic            join_i,
    input logic            done_i,
    input logic            pick_i,
    input logic            op_ready_o,
    input logic            free_o,
    input logic            pick_snoop,
    input logic            list_empty_o,
    input logic            data_i,
    input logic            grant_i,
    input logic            snoop_i,
    input logic            snoop_data_i,
    input logic            snoop_reload_i,
    input logic            clean_grant_now_i,
    input logic            grant_error_i,
    input logic            data_arriving,
    input logic            free_at_done,
    input logic            free_idle,
    input logic            hold_i,
    input logic            evict_done_i,
    input logic            write_done_i,
    input logic            evict_complete_i,
    input logic            evict_pull_i,
    input logic            write_pull_i,
    input logic            op_in_flight,
    input logic            op_write,
    input logic      [6:0] write_count,
    input logic      [7:0] list_length,
    input logic            snoop_in_flight,
    input logic      [5:0] snoop_count,
    input logic      [5:0] snoop_fill_count,
    input list_pos_t       popped,
    input list_pos_t       snoop_tail_position,
    input list_pos_t       snoop_head_position,
    input list_pos_t       snoop_position_o,
    input logic            issue_view_current,
    input logic            granted_o,
    input logic            data_wait_o
);

  localparam int unsigned ListLimit = RDB_ENTRIES + WDB_ENTRIES;

  default clocking @(posedge clk_i);
  endclocking

  default disable iff (!rst_ni);

  // Results name a live entry, except the ones that start it
  a_join_live :
  assert property (join_i |-> valid_o);
  c_join :
  cover property (join_i && (kind_o == TRK_EVICT));

  a_evict_new :
  assert property (evict_i |-> !valid_o);
  c_evict :
  cover property (evict_i);

  a_restart_in_flight :
  assert property ((request_i || wait_i) && valid_o |-> op_in_flight);
  c_restart :
  cover property (request_i && valid_o);

  // One operation in flight
  a_pick_ready :
  assert property (pick_i |-> op_ready_o);
  c_pick :
  cover property (pick_i && !list_empty_o);

  a_done_in_flight :
  assert property (done_i |-> op_in_flight);
  c_done :
  cover property (done_i && (kind_o == TRK_REPLAY));

  a_write_count :
  assert property (done_i && op_write |-> (write_count != '0));
  c_write_count :
  cover property (write_count > 7'd2);

  a_list_length :
  assert property (list_length <= 8'(ListLimit));
  c_list_long :
  cover property (list_length > 8'd4);

  // Grant and data in either order
  c_data_first :
  cover property (data_i && (kind_o == TRK_READ) ##[1:$] grant_i);
  c_grant_first :
  cover property (grant_i && (kind_o == TRK_READ) ##[1:$] data_i);

  // Free only when idle
  a_free_only_idle :
  assert property (free_o |-> list_empty_o && (!op_in_flight || done_i));
  c_free_at_done :
  cover property (free_at_done);

  // The done that frees an entry meets no host answer for it
  a_free_at_done_quiet :
  assert property (free_at_done |-> !(grant_i || data_i || evict_done_i || write_done_i ||
                                      evict_complete_i || evict_pull_i || write_pull_i));
  c_free_at_done_offer :
  cover property (free_at_done && !hold_i);

  // A lookup in resolve keeps its entry until its result is applied
  a_free_hold :
  assert property (hold_i |-> !free_o);
  c_free_hold :
  cover property (hold_i && (free_idle || free_at_done));
  c_free_hold_join :
  cover property (hold_i && (free_idle || free_at_done) ##1 join_i);

  // Early views of the host answers agree with the applied ones
  a_clean_grant :
  assert property (clean_grant_now_i |-> grant_i && !grant_error_i);
  c_clean_grant :
  cover property (clean_grant_now_i && pick_i);

  a_data_arriving :
  assert property (data_arriving |-> data_i);
  c_data_arriving :
  cover property (data_arriving && pick_i);

  // Deferred snoops: the fill waiters are the youngest, positions never decrease along the list,
  // and a head is loaded only behind one that has just left
  a_snoop_fill_count :
  assert property (snoop_fill_count <= snoop_count);
  c_snoop_fill_wait :
  cover property (snoop_fill_count > 6'd2);

  a_snoop_count :
  assert property (snoop_count <= 6'(SNP_ENTRIES));
  c_snoop_list_long :
  cover property (snoop_count > 6'd4);

  a_snoop_position :
  assert property (snoop_i && (snoop_count != '0) |->
      list_pos_t'(snoop_position_o - popped) >= list_pos_t'(snoop_tail_position - popped));
  c_snoop_data_behind :
  cover property (snoop_i && snoop_data_i && (snoop_count != '0) &&
      (snoop_position_o != snoop_tail_position));

  a_snoop_reload :
  assert property (snoop_reload_i |-> snoop_in_flight && (snoop_count != '0));
  c_snoop_reload :
  cover property (snoop_reload_i && snoop_i);
  c_snoop_pop_append :
  cover property (pick_snoop && (snoop_count == 6'd1) && snoop_i);

  // The wait list never passes a pending snoop, and an entry never frees with one
  a_snoop_not_passed :
  assert property ((snoop_count != '0) && !snoop_in_flight |->
      list_pos_t'(snoop_head_position - popped) <= list_length);
  c_snoop_waits_behind :
  cover property ((snoop_count != '0) && (snoop_tail_position != popped));

  // The registered issue view follows the entry
  a_issue_view_current :
  assert property (issue_view_current);
  c_issue_ready_rise :
  cover property (!op_ready_o ##1 op_ready_o);

  a_free_no_snoops :
  assert property (free_o |-> (snoop_count == '0));
  c_free_after_snoop :
  cover property (snoop_in_flight && free_o);


  // An entry that waits for no one outside the tracker has an operation ready or in flight, or
  // frees, except for one cycle after an operation completes. Cycles in which a lookup holds the
  // entry or a join or snoop result names it are not counted.
  logic owed;
  logic idle;
  logic idle_q;
  logic stall;

  assign owed = valid_o && ((kind_o == TRK_REPLAY) ||
      ((kind_o inside {TRK_READ, TRK_OWN, TRK_UPGRADE}) && granted_o && !data_wait_o));
  assign idle = owed && !op_in_flight && !op_ready_o && !free_o;
  assign stall = hold_i || join_i || snoop_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      idle_q <= 1'b0;
    end else begin
      idle_q <= idle && (idle_q || !stall);
    end
  end

  a_idle_once :
  assert property (!(idle_q && idle && !stall));

  // A snoop deferred after the fill with no other snoop pending answers from M and owes data.
  // One without data would take the list head's position, which a list replay picked in the
  // same cycle pops past it.
  a_late_snoop_data :
  assert property (snoop_i && valid_o && (kind_o == TRK_REPLAY) |->
                   snoop_data_i || (snoop_count != '0) || snoop_in_flight);
  c_idle :
  cover property (idle && !stall);

endmodule

bind chx_tracker_entry chx_tracker_entry_chk u_chx_tracker_entry_chk (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .valid_o          (valid_o),
    .kind_o           (kind_o),
    .request_i        (request_i),
    .wait_i           (wait_i),
    .evict_i          (evict_i),
    .join_i           (join_i),
    .done_i           (done_i),
    .pick_i           (pick_i),
    .op_ready_o       (op_ready_o),
    .free_o           (free_o),
    .pick_snoop       (pick_i && (pick_kind_i == TOP_SNOOP)),
    .list_empty_o     (list_empty_o),
    .data_i           (data_i),
    .grant_i          (grant_i),
    .snoop_i          (snoop_i),
    .snoop_data_i     (snoop_data_i),
    .snoop_reload_i   (snoop_reload_i),
    .clean_grant_now_i(clean_grant_now_i),
    .grant_error_i    (grant_error_i),
    .data_arriving    (data_arriving),
    .free_at_done     (free_at_done),
    .free_idle        (free_idle),
    .hold_i           (hold_i),
    .evict_done_i     (evict_done_i),
    .write_done_i     (write_done_i),
    .evict_complete_i (evict_complete_i),
    .evict_pull_i     (evict_pull_i),
    .write_pull_i     (write_pull_i),
    .op_in_flight     (entry_q.op_in_flight),
    .op_write         (entry_q.op_write),
    .write_count      (entry_q.write_count),
    .list_length      (entry_q.appended - entry_q.popped),
    .snoop_in_flight  (entry_q.snoop_in_flight),
    .snoop_count      (entry_q.snoop_count),
    .snoop_fill_count (entry_q.snoop_fill_count),
    .popped           (entry_q.popped),
    .snoop_tail_position(entry_q.snoop_tail_position),
    .snoop_head_position(entry_q.snoop_head.action.position),
    .snoop_position_o (snoop_position_o),
    .granted_o        (granted_o),
    .data_wait_o      (data_wait_o),
    .issue_view_current(issue_q == issue_view(entry_q))
);
