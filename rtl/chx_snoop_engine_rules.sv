// Snoop rule checks and violation reports

module chx_snoop_engine_rules
  import chx_pkg::*;
#(
    parameter int unsigned ENTRIES = SNP_ENTRIES
) (
    input  logic                     clk_i,
    input  logic                     rst_ni,
    input  logic                     accept_valid_i,
    input  h2d_req_t                 accept_req_i,
    input  logic       [ENTRIES-1:0] entry_open_i,
    input  line_addr_t [ENTRIES-1:0] entry_line_i,
    input  htx_t       [ENTRIES-1:0] entry_htx_i,
    input  uqid_t      [ENTRIES-1:0] entry_uqid_i,
    input  snoop_grant_t             trk_snp_grant_i,
    output logic                     accept_allow_o,
    output violation_t               snp_ctl_vio_o
);

  localparam int unsigned EventDepth = 4;
  localparam int unsigned EventCountWidth = $clog2(EventDepth + 1);
  localparam logic [1:0] OpcodeUnknown = 2'd3;

  // A snoop that broke a rule, waiting to be reported
  typedef struct packed {
    logic       bad_opcode;
    logic       conflict;
    logic [1:0] opcode;
    uqid_t      uqid;
    line_addr_t line;
  } rule_event_t;

  localparam int unsigned EventWidth = $bits(rule_event_t);

  logic                              check_valid_q;
  h2d_req_t                          check_req_q;
  logic        [        ENTRIES-1:0] check_open_q;
  logic                              grant_valid_q;
  logic        [                1:0] grant_opcode_q;
  line_addr_t                        grant_line_q;
  logic        [        ENTRIES-1:0] grant_open_q;
  logic        [        ENTRIES-1:0] conflict_match;
  logic        [        ENTRIES-1:0] grant_match;
  logic                              grant_snooped;
  snp_idx_t                          grant_first_idx;
  /* verilator lint_off UNUSEDSIGNAL */
  logic        [        ENTRIES-1:0] grant_first_onehot;
  logic                              event_push_ready;
  /* verilator lint_on UNUSEDSIGNAL */
  rule_event_t                       event_push_data;
  logic                              event_push;
  logic                              event_pop_valid;
  logic                              event_pop;
  rule_event_t                       event_head;
  logic        [EventCountWidth-1:0] event_count;
  logic                              opcode_reported_q;
  logic                              opcode_reported_d;
  logic                              opcode_reported_enable;
  violation_t                        vio_q;
  violation_t                        vio_d;

  // Capture each new snoop and each grant with the snoops still unanswered
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      check_valid_q <= 1'b0;
      grant_valid_q <= 1'b0;
    end else begin
      check_valid_q <= accept_valid_i;
      grant_valid_q <= trk_snp_grant_i.valid;
    end
  end

  always_ff @(posedge clk_i) begin
    if (accept_valid_i) begin
      check_req_q  <= accept_req_i;
      check_open_q <= entry_open_i;
    end
    if (trk_snp_grant_i.valid) begin
      grant_opcode_q <= trk_snp_grant_i.opcode;
      grant_line_q <= trk_snp_grant_i.line;
      grant_open_q <= entry_open_i;
    end
  end

  // Compare against the captured unanswered snoops
  for (genvar entry = 0; entry < ENTRIES; entry++) begin : g_compare
    assign conflict_match[entry] = check_open_q[entry] &&
        (entry_line_i[entry] == check_req_q.line) && (entry_htx_i[entry] != check_req_q.htx);
    assign grant_match[entry] = grant_open_q[entry] && (entry_line_i[entry] == grant_line_q);
  end

  chx_find_first #(
      .N(ENTRIES)
  ) u_grant_first (
      .in_i    (grant_match),
      .found_o (grant_snooped),
      .index_o (grant_first_idx),
      .onehot_o(grant_first_onehot)
  );

  // Queue snoop rule breaks
  assign event_push_data.bad_opcode = (check_req_q.opcode == OpcodeUnknown);
  assign event_push_data.conflict = |conflict_match;
  assign event_push_data.opcode = check_req_q.opcode;
  assign event_push_data.uqid = check_req_q.uqid;
  assign event_push_data.line = check_req_q.line;
  assign event_push = check_valid_q && (event_push_data.bad_opcode || event_push_data.conflict);

  chx_fifo #(
      .WIDTH(EventWidth),
      .DEPTH(EventDepth)
  ) u_event_queue (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(event_push),
      .push_ready_o(event_push_ready),
      .push_data_i (event_push_data),
      .pop_valid_o (event_pop_valid),
      .pop_ready_i (event_pop),
      .pop_data_o  (event_head),
      .count_o     (event_count)
  );

  // Leave room for the snoop under check and the one being accepted
  assign accept_allow_o = (event_count <= EventCountWidth'(EventDepth - 2));

  // Report one violation a cycle, a grant first because grants never wait
  always_comb begin
    vio_d = '0;
    event_pop = 1'b0;
    opcode_reported_d = opcode_reported_q;
    opcode_reported_enable = 1'b0;
    if (grant_valid_q && grant_snooped) begin
      vio_d.valid = 1'b1;
      vio_d.kind = VIO_GRANT_SNOOPED;
      vio_d.channel = CH_H2D_RSP;
      vio_d.opcode = 4'(grant_opcode_q);
      vio_d.tag = entry_uqid_i[grant_first_idx];
      vio_d.line_valid = 1'b1;
      vio_d.line = grant_line_q;
    end else if (event_pop_valid) begin
      vio_d.valid = 1'b1;
      vio_d.channel = CH_H2D_REQ;
      vio_d.opcode = 4'(event_head.opcode);
      vio_d.tag = event_head.uqid;
      vio_d.line_valid = 1'b1;
      vio_d.line = event_head.line;
      opcode_reported_enable = 1'b1;
      if (event_head.bad_opcode && !opcode_reported_q) begin
        vio_d.kind = VIO_BAD_OPCODE;
        event_pop = !event_head.conflict;
        opcode_reported_d = event_head.conflict;
      end else begin
        vio_d.kind = VIO_SNOOP_CONFLICT;
        event_pop = 1'b1;
        opcode_reported_d = 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      opcode_reported_q <= 1'b0;
      vio_q <= '0;
    end else begin
      if (opcode_reported_enable) begin
        opcode_reported_q <= opcode_reported_d;
      end
      vio_q <= vio_d;
    end
  end

  assign snp_ctl_vio_o = vio_q;

endmodule
