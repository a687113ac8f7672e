// Snoop engine accounting and response bound

module chx_snoop_engine_props
  import chx_pkg::*;
#(
    parameter int unsigned ENTRIES = 4,
    parameter int unsigned RESULT_DELAY = 3,
    parameter int unsigned BOUND = 0,
    parameter bit HEAD_MODEL = 1'b1,
    localparam int unsigned CountWidth = $clog2(ENTRIES + 1)
) (
    input logic                        clk_i,
    input logic                        rst_ni,
    input logic                        hif_snp_req_valid_i,
    input h2d_req_t                    hif_snp_req_i,
    input snp_age_t                    hif_snp_req_age_i,
    input logic            [BANKS-1:0] bank_snp_ready_i,
    input d2h_rsp_opcode_e [BANKS-1:0] bank_result_opcode_i,
    input snp_data_src_e   [BANKS-1:0] bank_result_data_src_i,
    input logic            [BANKS-1:0] bank_result_deferred_i,
    input logic                        hif_snp_rsp_ready_i,
    input logic                        hif_snp_data_sent_valid_i,
    input snp_idx_t                    hif_snp_data_sent_idx_i,
    input snoop_grant_t                trk_snp_grant_i,
    input logic            [BANKS-1:0] trk_snp_link_valid_i,
    input snp_link_t       [BANKS-1:0] trk_snp_link_i,
    input snp_idx_t        [BANKS-1:0] trk_snp_next_idx_i,
    input logic            [BANKS-1:0] trk_snp_done_valid_i,
    input snp_idx_t        [BANKS-1:0] trk_snp_done_idx_i,
    input logic            [BANKS-1:0] trk_snp_fill_valid_i,
    input trk_idx_t        [BANKS-1:0] trk_snp_fill_idx_i,
    input logic            [BANKS-1:0] trk_reload_i
);

  logic                    snp_hif_req_ready;
  logic                    snp_hif_req_credit;
  logic        [BANKS-1:0] snp_bank_valid;
  snp_op_t     [BANKS-1:0] snp_bank_op;
  logic        [BANKS-1:0] bank_snp_result_valid;
  snp_result_t [BANKS-1:0] bank_snp_result;
  logic                    snp_hif_rsp_valid;
  d2h_rsp_t                snp_hif_rsp;
  snp_head_t   [BANKS-1:0] snp_trk_next;

  chx_snoop_engine #(
      .ENTRIES(ENTRIES)
  ) dut (
      .clk_i                    (clk_i),
      .rst_ni                   (rst_ni),
      .hif_snp_req_valid_i      (hif_snp_req_valid_i),
      .hif_snp_req_i            (hif_snp_req_i),
      .hif_snp_req_age_i        (hif_snp_req_age_i),
      .snp_hif_req_ready_o      (snp_hif_req_ready),
      .snp_hif_req_credit_o     (snp_hif_req_credit),
      .snp_bank_valid_o         (snp_bank_valid),
      .snp_bank_op_o            (snp_bank_op),
      .bank_snp_ready_i         (bank_snp_ready_i),
      .bank_snp_result_valid_i  (bank_snp_result_valid),
      .bank_snp_result_i        (bank_snp_result),
      .snp_hif_rsp_valid_o      (snp_hif_rsp_valid),
      .snp_hif_rsp_o            (snp_hif_rsp),
      .hif_snp_rsp_ready_i      (hif_snp_rsp_ready_i),
      .hif_snp_data_sent_valid_i(hif_snp_data_sent_valid_i),
      .hif_snp_data_sent_idx_i  (hif_snp_data_sent_idx_i),
      .trk_snp_grant_i          (trk_snp_grant_i),
      .trk_snp_link_valid_i     (trk_snp_link_valid_i),
      .trk_snp_link_i           (trk_snp_link_i),
      .trk_snp_next_idx_i       (trk_snp_next_idx_i),
      .snp_trk_next_o           (snp_trk_next),
      .trk_snp_done_valid_i     (trk_snp_done_valid_i),
      .trk_snp_done_idx_i       (trk_snp_done_idx_i),
      .trk_snp_fill_valid_i     (trk_snp_fill_valid_i),
      .trk_snp_fill_idx_i       (trk_snp_fill_idx_i),
      .snp_ctl_latency_valid_o  (),
      .snp_ctl_latency_o        (),
      .snp_ctl_vio_o            (),
      .snp_ctl_stat_o           ()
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

  // Each bank answers a snoop a fixed number of cycles after taking it, as resolve does
  logic     [BANKS-1:0] dispatch;
  logic     [BANKS-1:0] result_valid_q[RESULT_DELAY];
  snp_idx_t [BANKS-1:0] result_idx_q  [RESULT_DELAY];

  assign dispatch = snp_bank_valid & bank_snp_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned stage = 0; stage < RESULT_DELAY; stage++) begin
        result_valid_q[stage] <= '0;
      end
    end else begin
      result_valid_q[0] <= dispatch;
      for (int unsigned stage = 1; stage < RESULT_DELAY; stage++) begin
        result_valid_q[stage] <= result_valid_q[stage-1];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned bank = 0; bank < BANKS; bank++) begin
      result_idx_q[0][bank] <= snp_bank_op[bank].idx;
    end
    for (int unsigned stage = 1; stage < RESULT_DELAY; stage++) begin
      result_idx_q[stage] <= result_idx_q[stage-1];
    end
  end

  always_comb begin
    for (int unsigned bank = 0; bank < BANKS; bank++) begin
      bank_snp_result_valid[bank] = result_valid_q[RESULT_DELAY-1][bank];
      bank_snp_result[bank] = '{
          idx: result_idx_q[RESULT_DELAY-1][bank],
          opcode: bank_result_opcode_i[bank],
          data_src: bank_result_data_src_i[bank],
          deferred: bank_result_deferred_i[bank]
      };
    end
  end

  // Reference entry table
  localparam int unsigned WaitWidth = (BOUND > 0) ? $clog2(BOUND + 1) : 1;

  logic            [ ENTRIES-1:0]                live;
  logic            [ ENTRIES-1:0]                resolved;
  logic            [ ENTRIES-1:0]                answered;
  logic            [ ENTRIES-1:0]                data_owed;
  logic            [ ENTRIES-1:0]                data_sent;
  uqid_t           [ ENTRIES-1:0]                uqid;
  d2h_rsp_opcode_e [ ENTRIES-1:0]                opcode;
  logic            [ ENTRIES-1:0][WaitWidth-1:0] wait_count;
  logic            [CountWidth:0]                credits_owed;
  logic            [ ENTRIES-1:0]                retire;
  logic            [ ENTRIES-1:0]                dispatched;
  logic            [ ENTRIES-1:0]                dispatched_again;
  snp_idx_t        [   BANKS-1:0]                dispatch_idx;
  logic                                          accept;
  snp_idx_t                                      accept_idx;
  logic                                          rsp_fire;
  snp_idx_t                                      rsp_idx;
  logic            [ ENTRIES-1:0]                deferred;
  logic            [ ENTRIES-1:0]                performed_now;
  logic            [ ENTRIES-1:0]                listed;
  logic            [ ENTRIES-1:0]                behind;
  snp_idx_t        [ ENTRIES-1:0]                ahead;
  logic            [ ENTRIES-1:0]                has_next;
  snp_idx_t        [ ENTRIES-1:0]                next;
  logic            [ ENTRIES-1:0][  ENTRIES-1:0] older;
  logic            [   BANKS-1:0]                successor_known_q;
  snp_idx_t        [   BANKS-1:0]                successor_idx_q;
  uqid_t           [   BANKS-1:0]                successor_uqid_q;

  assign accept = hif_snp_req_valid_i && snp_hif_req_ready;
  assign accept_idx = dut.free_idx;
  assign rsp_fire = snp_hif_rsp_valid && hif_snp_rsp_ready_i;
  assign rsp_idx = dut.rsp_idx;

  always_comb begin
    for (int unsigned bank = 0; bank < BANKS; bank++) begin
      dispatch_idx[bank] = snp_bank_op[bank].idx;
    end
  end

  chx_snoop_engine_ref #(
      .ENTRIES   (ENTRIES),
      .WAIT_WIDTH(WaitWidth)
  ) u_ref (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .accept_i          (accept),
      .accept_idx_i      (accept_idx),
      .accept_uqid_i     (hif_snp_req_i.uqid),
      .accept_bank_i     (line_bank(hif_snp_req_i.line)),
      .dispatch_i        (dispatch),
      .dispatch_idx_i    (dispatch_idx),
      .bank_stalled_i    (snp_bank_valid & ~bank_snp_ready_i),
      .result_valid_i    (bank_snp_result_valid),
      .result_i          (bank_snp_result),
      .rsp_fire_i        (rsp_fire),
      .rsp_idx_i         (rsp_idx),
      .output_stalled_i  (snp_hif_rsp_valid && !hif_snp_rsp_ready_i),
      .data_sent_valid_i (hif_snp_data_sent_valid_i),
      .data_sent_idx_i   (hif_snp_data_sent_idx_i),
      .credit_i          (snp_hif_req_credit),
      .live_o            (live),
      .resolved_o        (resolved),
      .answered_o        (answered),
      .data_owed_o       (data_owed),
      .data_sent_o       (data_sent),
      .uqid_o            (uqid),
      .opcode_o          (opcode),
      .wait_o            (wait_count),
      .credits_owed_o    (credits_owed),
      .retire_o          (retire),
      .dispatched_o      (dispatched),
      .dispatched_again_o(dispatched_again),
      .link_valid_i      (trk_snp_link_valid_i),
      .link_i            (trk_snp_link_i),
      .done_valid_i      (trk_snp_done_valid_i),
      .done_idx_i        (trk_snp_done_idx_i),
      .fill_valid_i      (trk_snp_fill_valid_i),
      .fill_idx_i        (trk_snp_fill_idx_i),
      .deferred_o        (deferred),
      .performed_now_o   (performed_now),
      .listed_o          (listed),
      .behind_o          (behind),
      .ahead_o           (ahead),
      .has_next_o        (has_next),
      .next_o            (next),
      .older_o           (older)
  );

  // Remember the successor the engine must hand back for the index named
  always_ff @(posedge clk_i) begin
    for (int unsigned bank = 0; bank < BANKS; bank++) begin
      successor_known_q[bank] <= rst_ni && has_next[trk_snp_next_idx_i[bank]] &&
          live[next[trk_snp_next_idx_i[bank]]];
      successor_idx_q[bank] <= next[trk_snp_next_idx_i[bank]];
      successor_uqid_q[bank] <= uqid[next[trk_snp_next_idx_i[bank]]];
    end
  end

  // Snoop data leaves once, for an entry that owes it
  always_comb begin
    if (rst_ni && hif_snp_data_sent_valid_i) begin
      assume (int'(hif_snp_data_sent_idx_i) < ENTRIES);
      assume (live[hif_snp_data_sent_idx_i] && data_owed[hif_snp_data_sent_idx_i] &&
          !data_sent[hif_snp_data_sent_idx_i]);
    end
  end

  // Heads the tracker holds: a snoop linked to an empty list, or the successor that the engine
  // handed back when the tracker reloaded behind the head it holds. The bank performs a list's
  // snoops in the order it took them, so a reloaded head waits for the head it replaced.
  logic [ENTRIES-1:0] tracker_head_q;
  logic [ENTRIES-1:0] tracker_head_d;
  logic [BANKS-1:0] reload_q;
  logic [ENTRIES-1:0] reloaded_q;
  logic [ENTRIES-1:0] reload_head;
  logic [ENTRIES-1:0] linked_q;
  logic [ENTRIES-1:0] linked_d;
  logic [ENTRIES-1:0] performed_q;
  logic [ENTRIES-1:0] waiting_q;
  logic [ENTRIES-1:0] waiting_d;
  snp_idx_t [ENTRIES-1:0] waiting_on_q;
  snp_idx_t [BANKS-1:0] reload_idx_q;

  always_comb begin
    tracker_head_d = tracker_head_q & ~performed_now;
    reload_head = '0;
    linked_d = linked_q;
    waiting_d = waiting_q;
    for (int unsigned entry = 0; entry < ENTRIES; entry++) begin
      if (performed_now[waiting_on_q[entry]]) begin
        waiting_d[entry] = 1'b0;
      end
    end
    for (int unsigned bank = 0; bank < BANKS; bank++) begin
      if (trk_snp_link_valid_i[bank]) begin
        linked_d[trk_snp_link_i[bank].idx] = 1'b1;
      end
      if (trk_snp_link_valid_i[bank] && !trk_snp_link_i[bank].complete &&
          (!trk_snp_link_i[bank].prev_valid || performed_now[trk_snp_link_i[bank].prev])) begin
        tracker_head_d[trk_snp_link_i[bank].idx] = 1'b1;
      end
      if (reload_q[bank] && int'(snp_trk_next[bank].idx) < ENTRIES) begin
        tracker_head_d[snp_trk_next[bank].idx] = 1'b1;
        reload_head[snp_trk_next[bank].idx] = 1'b1;
        waiting_d[snp_trk_next[bank].idx] = !performed_q[reload_idx_q[bank]] &&
            !performed_now[reload_idx_q[bank]];
      end
    end
    if (accept) begin
      tracker_head_d[accept_idx] = 1'b0;
      linked_d[accept_idx] = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tracker_head_q <= '0;
      reload_q <= '0;
      reloaded_q <= '0;
      linked_q <= '0;
      performed_q <= '0;
      waiting_q <= '0;
    end else begin
      linked_q <= linked_d;
      waiting_q <= waiting_d;
      performed_q <= (performed_q | performed_now) & ~(ENTRIES'(accept) << accept_idx);
      tracker_head_q <= tracker_head_d;
      reload_q <= trk_reload_i;
      reloaded_q <= (reloaded_q & ~performed_now) | reload_head;
    end
  end

  always_ff @(posedge clk_i) begin
    reload_idx_q <= trk_snp_next_idx_i;
    for (int unsigned bank = 0; bank < BANKS; bank++) begin
      if (reload_q[bank] && int'(snp_trk_next[bank].idx) < ENTRIES) begin
        waiting_on_q[snp_trk_next[bank].idx] <= reload_idx_q[bank];
      end
    end
  end

  // The tracker reloads only behind a head it holds whose successor is still waiting. A folded
  // successor can be performed by its fill before the head.
  always_comb begin
    if (rst_ni) begin
      for (int unsigned bank = 0; bank < BANKS; bank++) begin
        if (trk_reload_i[bank]) begin
          assume (HEAD_MODEL);
          assume (tracker_head_q[trk_snp_next_idx_i[bank]] && listed[trk_snp_next_idx_i[bank]] &&
              has_next[trk_snp_next_idx_i[bank]] && listed[next[trk_snp_next_idx_i[bank]]]);
        end
      end
    end
  end

  // The tracker names live entries only, links a deferred snoop once behind a listed tail, with
  // one link a tail in a cycle and never a complete snoop behind one. It performs a head it
  // holds, or with the head model off, the head of the reference lists.
  always_comb begin
    if (rst_ni) begin
      for (int unsigned bank = 0; bank < BANKS; bank++) begin
        assume (int'(trk_snp_next_idx_i[bank]) < ENTRIES);
        if (trk_snp_link_valid_i[bank]) begin
          assume (int'(trk_snp_link_i[bank].idx) < ENTRIES);
          assume (live[trk_snp_link_i[bank].idx] && !listed[trk_snp_link_i[bank].idx]);
          assume (!linked_q[trk_snp_link_i[bank].idx] && deferred[trk_snp_link_i[bank].idx]);
          assume (!(trk_snp_link_i[bank].complete && trk_snp_link_i[bank].prev_valid));
          if (trk_snp_link_i[bank].prev_valid) begin
            assume (int'(trk_snp_link_i[bank].prev) < ENTRIES);
            assume (trk_snp_link_i[bank].prev != trk_snp_link_i[bank].idx);
            assume (listed[trk_snp_link_i[bank].prev] && !has_next[trk_snp_link_i[bank].prev]);
          end
          for (int unsigned other = 0; other < BANKS; other++) begin
            if (other != bank && trk_snp_link_valid_i[other]) begin
              assume (trk_snp_link_i[other].idx != trk_snp_link_i[bank].idx);
              assume (!(trk_snp_link_i[other].prev_valid && trk_snp_link_i[bank].prev_valid &&
                  trk_snp_link_i[other].prev == trk_snp_link_i[bank].prev));
            end
          end
        end
        if (trk_snp_done_valid_i[bank]) begin
          assume (int'(trk_snp_done_idx_i[bank]) < ENTRIES);
          assume (listed[trk_snp_done_idx_i[bank]]);
          if (HEAD_MODEL) begin
            assume (tracker_head_q[trk_snp_done_idx_i[bank]] &&
                !waiting_q[trk_snp_done_idx_i[bank]]);
          end else begin
            assume (!behind[trk_snp_done_idx_i[bank]]);
          end
        end
      end
    end
  end

  always_comb begin
    if (rst_ni) begin
      // Accepted into a free entry, sent to its bank once
      if (accept) begin
        assert (!live[accept_idx] && int'(accept_idx) < ENTRIES);
      end
      for (int unsigned bank = 0; bank < BANKS; bank++) begin
        if (snp_bank_valid[bank]) begin
          assert (line_bank(snp_bank_op[bank].line) == 1'(bank));
        end
      end
      assert (dispatched == (dispatched & live) && dispatched_again == '0);

      // One response a snoop, after its result, with the snoop's uqid and the result's opcode
      if (snp_hif_rsp_valid) begin
        assert (live[rsp_idx] && resolved[rsp_idx] && !answered[rsp_idx]);
        assert (snp_hif_rsp.uqid == uqid[rsp_idx]);
        assert (snp_hif_rsp.opcode == opcode[rsp_idx]);
      end

      // The response offered is that of the oldest unanswered snoop, as soon as it is resolved
      if (snp_hif_rsp_valid) begin
        assert (older[rsp_idx] == '0);
      end
      for (int unsigned entry = 0; entry < ENTRIES; entry++) begin
        if (live[entry] && !answered[entry] && resolved[entry] && older[entry] == '0) begin
          assert (snp_hif_rsp_valid && rsp_idx == snp_idx_t'(entry));
        end
      end

      // The entry frees exactly when its response, data and deferred action are done
      assert (dut.entry_valid_q[ENTRIES-1:0] == live);

      // A linked snoop keeps its entry, and the successor read back is the one linked behind
      assert ((listed & ~live) == '0);
      if (accept) begin
        assert (!listed[accept_idx]);
      end
      for (int unsigned bank = 0; bank < BANKS; bank++) begin
        if (successor_known_q[bank]) begin
          assert (snp_trk_next[bank].idx == successor_idx_q[bank]);
          assert (snp_trk_next[bank].uqid == successor_uqid_q[bank]);
        end
      end

      // The tracker, following the successors it is handed, performs each list in link order
      for (int unsigned bank = 0; bank < BANKS; bank++) begin
        if (trk_snp_done_valid_i[bank]) begin
          assert (!behind[trk_snp_done_idx_i[bank]]);
        end
      end

      // One credit for each freed entry, returned while any is owed
      assert (snp_hif_req_credit == (credits_owed != '0));
      assert (int'(credits_owed) <= ENTRIES);

      // Every snoop is answered within the bound of engine cycles
      if (BOUND != 0) begin
        for (int unsigned entry = 0; entry < ENTRIES; entry++) begin
          assert (!live[entry] || answered[entry] || int'(wait_count[entry]) < BOUND);
        end
      end
    end
  end

  // A younger snoop already resolved waits behind the response that leaves
  logic younger_resolved;

  always_comb begin
    younger_resolved = 1'b0;
    for (int unsigned entry = 0; entry < ENTRIES; entry++) begin
      if (live[entry] && !answered[entry] && resolved[entry] && older[entry][rsp_idx]) begin
        younger_resolved = 1'b1;
      end
    end
  end

  // Reachability
  always_comb begin
    if (rst_ni) begin
      cover (live == '1);
      cover (hif_snp_data_sent_valid_i && !answered[hif_snp_data_sent_idx_i]);
      cover (rsp_fire && $countones(retire) == 2);
      cover (|(retire & deferred & performed_now));
      cover (|(performed_now & has_next));
      cover (|successor_known_q);
      if (HEAD_MODEL) begin
        cover (|(performed_now & reloaded_q));
      end
      cover (|(performed_now & tracker_head_q & has_next));
      cover (rsp_fire && younger_resolved);
      if (BOUND != 0) begin
        cover (snp_hif_rsp_valid && int'(wait_count[rsp_idx]) == BOUND - 1);
      end
    end
  end

endmodule
