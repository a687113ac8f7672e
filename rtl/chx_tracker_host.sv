// Tracker host requests and answers

module chx_tracker_host
  import chx_pkg::*;
#(
    parameter int unsigned ENTRIES = TRK_ENTRIES
) (
    input logic clk_i,
    input logic rst_ni,

    // Entry state
    input logic            [ENTRIES-1:0] entry_valid_i,
    input trk_kind_e       [ENTRIES-1:0] entry_kind_i,
    input line_addr_t      [ENTRIES-1:0] entry_line_i,
    input d2h_req_opcode_e [ENTRIES-1:0] entry_opcode_i,
    input logic            [ENTRIES-1:0] entry_request_pending_i,
    input logic            [ENTRIES-1:0] entry_response_wait_i,
    input logic            [ENTRIES-1:0] entry_data_wait_i,
    input logic            [ENTRIES-1:0] entry_vb_valid_i,
    input vb_idx_t         [ENTRIES-1:0] entry_vb_idx_i,
    input logic            [ENTRIES-1:0] entry_write_pull_pending_i,
    input logic            [ENTRIES-1:0] entry_write_pull_error_i,
    input op_ref_t         [ENTRIES-1:0] entry_primary_i,

    // Resolve results, for the requests they create in this cycle
    input rsv_trk_t [BANKS-1:0] result_i,

    // Host channel interface
    input  logic     hif_trk_rsp_valid_i,
    input  h2d_rsp_t hif_trk_rsp_i,
    input  logic     hif_trk_data_valid_i,
    input  trk_idx_t hif_trk_data_cqid_i,
    output logic     trk_hif_req_valid_o,
    output d2h_req_t trk_hif_req_o,
    input  logic     hif_trk_req_ready_i,

    // Eviction and uncached write answers
    output logic     trk_evb_pull_valid_o,
    output vb_pull_t trk_evb_pull_o,
    output logic     trk_axi_pull_valid_o,
    output wr_pull_t trk_axi_pull_o,
    input  logic     axi_trk_pull_ready_i,

    // Grants seen by the snoop engine
    output snoop_grant_t trk_snp_grant_o,

    // Answers applied to one entry
    output trk_idx_t  rsp_idx_o,
    output logic      grant_o,
    output go_state_e grant_state_o,
    output logic      grant_error_o,
    output logic      evict_pull_o,
    output logic      evict_complete_o,
    output logic      write_pull_o,
    output logic      write_pull_error_o,
    output logic      data_apply_o,
    output logic      data_drop_o,
    output logic      request_sent_o,
    output trk_idx_t  request_sent_idx_o,
    output logic      write_pull_sent_o,
    output trk_idx_t  write_pull_sent_idx_o,

    // Violations and statistics
    output violation_t   rsp_vio_o,
    output violation_t   data_vio_o,
    output stat_events_t stat_o
);

  trk_idx_t rsp_idx;
  logic rsp_live;
  trk_kind_e rsp_kind;
  go_state_e rsp_state;
  logic rsp_state_known;
  logic rsp_go;
  logic rsp_pull;
  logic rsp_drop;
  logic rsp_bad_opcode;
  logic state_allowed;
  logic bad_grant;

  // Only the index of the arbiter result is used
  /* verilator lint_off UNUSEDSIGNAL */
  logic [ENTRIES-1:0] request_grant;
  logic [ENTRIES-1:0] pull_grant;
  /* verilator lint_on UNUSEDSIGNAL */
  logic request_pick_valid;
  trk_idx_t request_pick_idx;
  logic request_load;
  logic direct_valid;
  logic direct_bank;
  logic direct_load;
  logic request_valid_q;
  d2h_req_t request_q;

  logic pull_pick_valid;
  trk_idx_t pull_pick_idx;
  logic pull_load;
  logic pull_valid_q;
  wr_pull_t pull_q;

  logic evb_pull_valid_q;
  vb_pull_t evb_pull_q;

  // Decode the response against the entry it names
  assign rsp_idx = hif_trk_rsp_i.cqid;
  assign rsp_live = hif_trk_rsp_valid_i && entry_response_wait_i[rsp_idx];
  assign rsp_kind = entry_kind_i[rsp_idx];
  assign rsp_state_known = (hif_trk_rsp_i.state <= 3'(GO_ERR));
  assign rsp_state = go_state_e'(hif_trk_rsp_i.state);
  assign rsp_go = (hif_trk_rsp_i.opcode == H2D_GO);
  assign rsp_pull = (hif_trk_rsp_i.opcode == H2D_GO_WRITE_PULL);
  assign rsp_drop = (hif_trk_rsp_i.opcode == H2D_GO_WRITE_DROP);
  assign rsp_bad_opcode = !rsp_go && !rsp_pull && !rsp_drop;

  always_comb begin
    state_allowed = 1'b0;
    if (rsp_go && rsp_state_known) begin
      unique case (rsp_kind)
        TRK_READ: state_allowed = (rsp_state != GO_M);
        TRK_OWN:
        state_allowed = (rsp_state == GO_E) || (rsp_state == GO_M) || (rsp_state == GO_ERR);
        TRK_UPGRADE: state_allowed = (rsp_state == GO_E) || (rsp_state == GO_ERR);
        TRK_EVICT: state_allowed = !entry_vb_valid_i[rsp_idx] && (rsp_state == GO_I);
        default: state_allowed = 1'b0;
      endcase
    end else if (rsp_pull || rsp_drop) begin
      unique case (rsp_kind)
        TRK_EVICT: state_allowed = entry_vb_valid_i[rsp_idx];
        TRK_WRINV: state_allowed = rsp_pull;
        default:   state_allowed = 1'b0;
      endcase
    end
  end

  assign bad_grant = rsp_live && !state_allowed;

  // Apply the answer to its entry
  always_comb begin
    rsp_idx_o = rsp_idx;
    grant_o = 1'b0;
    grant_state_o = GO_ERR;
    grant_error_o = 1'b1;
    evict_pull_o = 1'b0;
    evict_complete_o = 1'b0;
    write_pull_o = 1'b0;
    write_pull_error_o = 1'b0;
    if (rsp_live) begin
      unique case (rsp_kind)
        TRK_EVICT: begin
          evict_pull_o = entry_vb_valid_i[rsp_idx];
          evict_complete_o = !entry_vb_valid_i[rsp_idx];
        end
        TRK_WRINV: begin
          write_pull_o = 1'b1;
          write_pull_error_o = !state_allowed;
        end
        default: begin
          grant_o = 1'b1;
          if (state_allowed && (rsp_state != GO_ERR)) begin
            grant_state_o = rsp_state;
            grant_error_o = 1'b0;
          end
        end
      endcase
    end
  end

  // Answer an eviction through the eviction engine in the next cycle
  // The fields load every cycle and are read only with the valid bit. An enable would join the
  // short path from the response tag to the index with its long one through the decode.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      evb_pull_valid_q <= 1'b0;
      evb_pull_q <= '0;
    end else begin
      evb_pull_valid_q <= evict_pull_o;
      evb_pull_q.idx <= entry_vb_idx_i[rsp_idx];
      evb_pull_q.trk_idx <= rsp_idx;
      evb_pull_q.drop <= state_allowed && rsp_drop;
    end
  end

  assign trk_evb_pull_valid_o = evb_pull_valid_q;
  assign trk_evb_pull_o = evb_pull_q;

  assign trk_snp_grant_o.valid = rsp_live;
  assign trk_snp_grant_o.opcode = hif_trk_rsp_i.opcode;
  assign trk_snp_grant_o.line = entry_line_i[rsp_idx];

  // Log answers that name no waiting entry or break the grant rules
  always_comb begin
    rsp_vio_o = '0;
    rsp_vio_o.channel = CH_H2D_RSP;
    rsp_vio_o.opcode = 4'(hif_trk_rsp_i.opcode);
    rsp_vio_o.tag = UQID_W'(rsp_idx);
    rsp_vio_o.line = entry_line_i[rsp_idx];
    if (hif_trk_rsp_valid_i && !rsp_live) begin
      rsp_vio_o.valid = 1'b1;
      rsp_vio_o.kind  = VIO_NO_ENTRY;
    end else if (bad_grant) begin
      rsp_vio_o.valid = 1'b1;
      rsp_vio_o.kind = rsp_bad_opcode ? VIO_BAD_OPCODE : VIO_BAD_GRANT;
      rsp_vio_o.line_valid = 1'b1;
    end
  end

  // Data messages: record the slot, or drop it and free the slot
  assign data_apply_o = hif_trk_data_valid_i && entry_data_wait_i[hif_trk_data_cqid_i];
  assign data_drop_o  = hif_trk_data_valid_i && !data_apply_o;

  always_comb begin
    data_vio_o = '0;
    data_vio_o.valid = data_drop_o;
    data_vio_o.kind = VIO_NO_ENTRY;
    data_vio_o.channel = CH_H2D_DATA;
    data_vio_o.tag = UQID_W'(hif_trk_data_cqid_i);
    data_vio_o.line_valid = entry_valid_i[hif_trk_data_cqid_i];
    data_vio_o.line = entry_line_i[hif_trk_data_cqid_i];
  end

  // Send host requests one a cycle, round robin over the entries
  chx_rr_arb #(
      .N(ENTRIES)
  ) u_request_arb (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .req_i        (entry_request_pending_i),
      .advance_i    (request_load),
      .grant_o      (request_grant),
      .grant_valid_o(request_pick_valid),
      .grant_index_o(request_pick_idx)
  );

  assign request_load = request_pick_valid && (!request_valid_q || hif_trk_req_ready_i);

  // With no entry waiting to send, a request that a result creates now is sent straight from the
  // result, a cycle before its entry could be picked
  assign direct_valid = result_i[0].request_valid || result_i[1].request_valid;
  assign direct_bank = !result_i[0].request_valid;
  assign direct_load = !request_pick_valid && direct_valid &&
      (!request_valid_q || hif_trk_req_ready_i);

  assign request_sent_o = request_load || direct_load;
  assign request_sent_idx_o = request_load ? request_pick_idx : result_i[direct_bank].request_idx;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      request_valid_q <= 1'b0;
      request_q <= '0;
    end else begin
      if (request_load) begin
        request_valid_q  <= 1'b1;
        request_q.opcode <= entry_opcode_i[request_pick_idx];
        request_q.cqid   <= request_pick_idx;
        request_q.line   <= entry_line_i[request_pick_idx];
      end else if (direct_load) begin
        request_valid_q  <= 1'b1;
        request_q.opcode <= result_i[direct_bank].request_opcode;
        request_q.cqid   <= result_i[direct_bank].request_idx;
        request_q.line   <= result_i[direct_bank].request_line;
      end else if (hif_trk_req_ready_i) begin
        request_valid_q <= 1'b0;
      end
    end
  end

  assign trk_hif_req_valid_o = request_valid_q;
  assign trk_hif_req_o = request_q;

  // Pull uncached write data, round robin over the entries
  chx_rr_arb #(
      .N(ENTRIES)
  ) u_pull_arb (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .req_i        (entry_write_pull_pending_i),
      .advance_i    (pull_load),
      .grant_o      (pull_grant),
      .grant_valid_o(pull_pick_valid),
      .grant_index_o(pull_pick_idx)
  );

  assign pull_load = pull_pick_valid && (!pull_valid_q || axi_trk_pull_ready_i);
  assign write_pull_sent_o = pull_load;
  assign write_pull_sent_idx_o = pull_pick_idx;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pull_valid_q <= 1'b0;
      pull_q <= '0;
    end else begin
      if (pull_load) begin
        pull_valid_q <= 1'b1;
        pull_q.slot <= entry_primary_i[pull_pick_idx].slot;
        pull_q.trk_idx <= pull_pick_idx;
        pull_q.error <= entry_write_pull_error_i[pull_pick_idx];
      end else if (axi_trk_pull_ready_i) begin
        pull_valid_q <= 1'b0;
      end
    end
  end

  assign trk_axi_pull_valid_o = pull_valid_q;
  assign trk_axi_pull_o = pull_q;

  // Count eviction requests as they leave
  always_comb begin
    stat_o = '0;
    if (request_valid_q && hif_trk_req_ready_i) begin
      unique case (request_q.opcode)
        D2H_DIRTY_EVICT: stat_o[STAT_EVICT_DIRTY] = 1'b1;
        D2H_CLEAN_EVICT: stat_o[STAT_EVICT_CLEAN] = 1'b1;
        D2H_CLEAN_EVICT_ND: stat_o[STAT_EVICT_NODATA] = 1'b1;
        default: ;
      endcase
    end
  end

endmodule
