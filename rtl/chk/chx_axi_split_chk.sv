// Burst split checker

module chx_axi_split_chk
  import chx_pkg::*;
#(
    parameter bit IS_WRITE = 1'b0,
    parameter bit BYPASS = 1'b0,
    parameter int unsigned DEPTH = AXI_RD_OUTSTANDING,
    localparam int unsigned CountWidth = $clog2(DEPTH + 1)
) (
    input logic                     clk_i,
    input logic                     rst_ni,
    input logic                     queue_push,
    input logic                     queue_push_ready,
    input logic    [CountWidth-1:0] queued_o,
    input logic                     issue,
    input logic                     current_valid_q,
    input logic                     load_from_input,
    input logic                     current_stalled,
    input logic                     current_error,
    input logic    [           3:0] current_wrap,
    input logic                     current_last,
    input logic                     hold_valid_q,
    input logic                     hold_free,
    input logic                     burst_valid_i,
    input axi_id_t                  burst_id_i,
    input logic    [ AXI_LEN_W-1:0] burst_len_i,
    input logic                     burst_error_i,
    input axi_id_t                  current_id,
    input logic    [     BANKS-1:0] slot_valid_i,
    input logic    [     BANKS-1:0] op_valid_o,
    input logic    [     BANKS-1:0] op_ready_i,
    input logic                     drain_active_i
);

  localparam int unsigned PositionWidth = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam int unsigned IssueWait = BYPASS ? 0 : 1;
  localparam int unsigned WaitWidth = $clog2(IssueWait + 2);

  typedef struct packed {
    axi_id_t id;
    logic [AXI_LEN_W-1:0] len;
    logic error;
  } burst_t;

  // Reference queue of the bursts not fully issued, and the lines issued of the oldest
  burst_t burst_q[DEPTH];
  logic [PositionWidth-1:0] burst_head_q;
  logic [PositionWidth-1:0] burst_tail_q;
  logic [CountWidth-1:0] bursts_q;
  logic [AXI_LEN_W-1:0] lines_q;
  burst_t oldest;
  logic issue_end;
  logic path_cycle;
  logic [WaitWidth-1:0] wait_q;

  assign oldest = burst_q[burst_head_q];
  assign issue_end = issue && current_last;

  function automatic logic [PositionWidth-1:0] step(input logic [PositionWidth-1:0] position);
    return (position == PositionWidth'(DEPTH - 1)) ? '0 : position + 1'b1;
  endfunction

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      burst_head_q <= '0;
      burst_tail_q <= '0;
      bursts_q <= '0;
      lines_q <= '0;
    end else begin
      if (burst_valid_i) begin
        burst_tail_q <= step(burst_tail_q);
      end
      if (issue) begin
        lines_q <= current_last ? '0 : lines_q + 1'b1;
      end
      if (issue_end) begin
        burst_head_q <= step(burst_head_q);
      end
      bursts_q <= bursts_q + CountWidth'(burst_valid_i) - CountWidth'(issue_end);
    end
  end

  always_ff @(posedge clk_i) begin
    if (burst_valid_i) begin
      burst_q[burst_tail_q] <= '{id: burst_id_i, len: burst_len_i, error: burst_error_i};
    end
  end

  // Count the cycles without an issue in which every bank has a slot, none holds back a line and
  // no drain was active in this cycle or the one before, since a line stalled by a drain waits
  // one cycle more to take its mode again
  logic drain_q;

  assign path_cycle = slot_valid_i == '1 && (op_valid_o & ~op_ready_i) == '0 && !drain_active_i &&
      !drain_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      drain_q <= 1'b0;
    end else begin
      drain_q <= drain_active_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wait_q <= '0;
    end else if (issue || bursts_q == '0) begin
      wait_q <= '0;
    end else if (path_cycle && wait_q != '1) begin
      wait_q <= wait_q + 1'b1;
    end
  end

  default clocking @(posedge clk_i);
  endclocking

  default disable iff (!rst_ni);

  // Every burst finds room
  a_queue_room :
  assert property (queue_push |-> queue_push_ready);
  c_queue_deep :
  cover property (queued_o > CountWidth'(4));

  // No line operation of a drained range is issued
  a_no_drained_issue :
  assert property (issue && !current_error |-> !current_stalled);
  c_drain_stall :
  cover property (current_valid_q && current_stalled && !current_error);

  // Error lines pass a drain and a busy register; only reads carry them
  if (!IS_WRITE) begin : gen_error_line
    c_error_line :
    cover property (issue && current_error && !hold_free);
  end

  // An AR on an idle port goes straight to the burst register
  if (BYPASS) begin : gen_bypass
    c_bypass :
    cover property (load_from_input);
  end

  // Wrapping bursts
  c_wrap_last :
  cover property (issue && current_wrap != '0 && current_last);

  a_issue_source :
  assert property (issue |-> current_valid_q);
  c_register_stall :
  cover property (current_valid_q && hold_valid_q && !hold_free);

  // Each burst issues its lines in arrival order, len + 1 of them, with its ID and error
  a_issue_burst :
  assert property (issue |-> bursts_q != '0 && current_id == oldest.id &&
                   current_error == oldest.error && current_last == (lines_q == oldest.len));
  c_issue_behind :
  cover property (issue_end && bursts_q > CountWidth'(2) && oldest.len != '0);

  // A waiting burst issues a line within its bound of unstalled cycles
  a_issue_wait :
  assert property (wait_q <= WaitWidth'(IssueWait));
  if (IssueWait > 0) begin : gen_wait_cover
    c_issue_longest_wait :
    cover property (wait_q == WaitWidth'(IssueWait));
  end else begin : gen_issue_cover
    c_issue_path_cycle :
    cover property (path_cycle && issue && bursts_q > CountWidth'(1));
  end

  logic unused_chk;
  assign unused_chk = load_from_input;

endmodule

bind chx_axi_split chx_axi_split_chk #(
    .IS_WRITE(IS_WRITE),
    .BYPASS(BYPASS),
    .DEPTH(DEPTH)
) u_chx_axi_split_chk (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .queue_push      (queue_push),
    .queue_push_ready(queue_push_ready),
    .queued_o        (queued_o),
    .issue           (issue),
    .current_valid_q (current_valid_q),
    .load_from_input (load_from_input),
    .current_stalled (current_stalled),
    .current_error   (current_q.error),
    .current_wrap    (current_q.wrap),
    .current_last    (current_last),
    .hold_valid_q    (hold_valid_q),
    .hold_free       (hold_free),
    .burst_valid_i   (burst_valid_i),
    .burst_id_i      (burst_id_i),
    .burst_len_i     (burst_len_i),
    .burst_error_i   (burst_error_i),
    .current_id      (current_q.id),
    .slot_valid_i    (slot_valid_i),
    .op_valid_o      (op_valid_o),
    .op_ready_i      (op_ready_i),
    .drain_active_i  (drain_active_i)
);
