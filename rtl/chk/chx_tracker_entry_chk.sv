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
    input logic            list_empty_o,
    input logic            data_i,
    input logic            grant_i,
    input logic            snoop_i,
    input logic            snoop_overflow_o,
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
    input logic      [7:0] list_length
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

  // Snoops kept past the two slots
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
  c_snoop_overflow :
  cover property (snoop_i && snoop_overflow_o);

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
    .list_empty_o     (list_empty_o),
    .data_i           (data_i),
    .grant_i          (grant_i),
    .snoop_i          (snoop_i),
    .snoop_overflow_o (snoop_overflow_o),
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
    .list_length      (entry_q.appended - entry_q.popped)
);
