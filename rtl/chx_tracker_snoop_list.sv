// Tracker side of the deferred snoop lists

module chx_tracker_snoop_list
  import chx_pkg::*;
#(
    parameter int unsigned ENTRIES = TRK_ENTRIES
) (
    input logic clk_i,
    input logic rst_ni,

    // Resolve results and applied picks of each bank
    input rsv_trk_t     [BANKS-1:0] result_i,
    input logic         [BANKS-1:0] apply_valid_i,
    input trk_idx_t     [BANKS-1:0] apply_idx_i,
    input trk_op_kind_e [BANKS-1:0] apply_kind_i,

    // Entry status
    input snp_idx_t  [ENTRIES-1:0] entry_head_idx_i,
    input logic      [ENTRIES-1:0] entry_listed_i,
    input logic      [ENTRIES-1:0] entry_more_i,
    input snp_idx_t  [ENTRIES-1:0] entry_tail_i,
    input list_pos_t [ENTRIES-1:0] entry_position_i,
    input logic      [ENTRIES-1:0] entry_fold_i,
    input go_state_e [ENTRIES-1:0] entry_state_i,
    input logic      [ENTRIES-1:0] entry_fill_performed_i,

    // Head loads, one a bank
    output logic     [BANKS-1:0] reload_valid_o,
    output trk_idx_t [BANKS-1:0] reload_entry_o,

    // Snoop engine
    output logic      [BANKS-1:0] trk_snp_link_valid_o,
    output snp_link_t [BANKS-1:0] trk_snp_link_o,
    output snp_idx_t  [BANKS-1:0] trk_snp_next_idx_o,
    output logic      [BANKS-1:0] trk_snp_done_valid_o,
    output snp_idx_t  [BANKS-1:0] trk_snp_done_idx_o,
    output logic      [BANKS-1:0] trk_snp_fill_valid_o,
    output trk_idx_t  [BANKS-1:0] trk_snp_fill_idx_o
);

  snp_link_t [BANKS-1:0] link_d;
  logic      [BANKS-1:0] link_valid_q;
  snp_link_t [BANKS-1:0] link_q;
  logic      [BANKS-1:0] reload_d;
  logic      [BANKS-1:0] reload_q;
  trk_idx_t  [BANKS-1:0] reload_entry_q;
  snp_idx_t  [BANKS-1:0] reload_idx_q;
  logic      [BANKS-1:0] load_q;
  trk_idx_t  [BANKS-1:0] load_entry_q;
  logic      [BANKS-1:0] done_valid_q;
  snp_idx_t  [BANKS-1:0] done_idx_q;
  logic      [BANKS-1:0] fill_valid_q;
  trk_idx_t  [BANKS-1:0] fill_idx_q;

  // Link each deferred snoop behind its list tail, with the position its entry gave it, or mark
  // it folded into its entry's fill
  always_comb begin
    for (int unsigned bank = 0; bank < BANKS; bank++) begin
      link_d[bank].idx = result_i[bank].snoop_idx;
      link_d[bank].complete = !result_i[bank].snoop_data &&
          (result_i[bank].snoop_state == entry_state_i[result_i[bank].snoop_trk_idx]);
      link_d[bank].fold = entry_fold_i[result_i[bank].snoop_trk_idx];
      link_d[bank].owner = result_i[bank].snoop_trk_idx;
      link_d[bank].prev_valid = entry_listed_i[result_i[bank].snoop_trk_idx] &&
          !link_d[bank].complete;
      link_d[bank].prev = entry_tail_i[result_i[bank].snoop_trk_idx];
      link_d[bank].action.position = entry_position_i[result_i[bank].snoop_trk_idx];
      link_d[bank].action.data = result_i[bank].snoop_data;
      link_d[bank].action.state = result_i[bank].snoop_state;
    end
  end

  // Read the successor of a snoop whose pick is applied in the next cycle, and load it as the
  // entry's head in the cycle after, when the engine's read register holds it
  always_comb begin
    for (int unsigned bank = 0; bank < BANKS; bank++) begin
      reload_d[bank] = apply_valid_i[bank] && (apply_kind_i[bank] == TOP_SNOOP) &&
          entry_more_i[apply_idx_i[bank]];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      link_valid_q <= '0;
      reload_q <= '0;
      load_q <= '0;
      done_valid_q <= '0;
      fill_valid_q <= '0;
    end else begin
      for (int unsigned bank = 0; bank < BANKS; bank++) begin
        link_valid_q[bank] <= result_i[bank].snoop_valid;
        reload_q[bank] <= reload_d[bank];
        load_q[bank] <= reload_q[bank];
        done_valid_q[bank] <= result_i[bank].snoop_done_valid;
        fill_valid_q[bank] <= result_i[bank].done_valid &&
            entry_fill_performed_i[result_i[bank].done_idx];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned bank = 0; bank < BANKS; bank++) begin
      if (result_i[bank].snoop_valid) begin
        link_q[bank] <= link_d[bank];
      end
      if (reload_d[bank]) begin
        reload_entry_q[bank] <= apply_idx_i[bank];
        reload_idx_q[bank] <= entry_head_idx_i[apply_idx_i[bank]];
      end
      if (reload_q[bank]) begin
        load_entry_q[bank] <= reload_entry_q[bank];
      end
      if (result_i[bank].snoop_done_valid) begin
        done_idx_q[bank] <= result_i[bank].snoop_done_idx;
      end
      if (result_i[bank].done_valid) begin
        fill_idx_q[bank] <= result_i[bank].done_idx;
      end
    end
  end

  assign reload_valid_o = load_q;
  assign reload_entry_o = load_entry_q;
  assign trk_snp_link_valid_o = link_valid_q;
  assign trk_snp_link_o = link_q;
  assign trk_snp_next_idx_o = reload_idx_q;
  assign trk_snp_done_valid_o = done_valid_q;
  assign trk_snp_done_idx_o = done_idx_q;
  assign trk_snp_fill_valid_o = fill_valid_q;
  assign trk_snp_fill_idx_o = fill_idx_q;

endmodule
