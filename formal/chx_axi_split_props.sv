// Burst split properties

module chx_axi_split_props
  import chx_pkg::*;
#(
    parameter int unsigned IDS = 2,
    parameter int unsigned DEPTH = 2,
    parameter int unsigned LEN_W = 2,
    parameter int BOUND = -1,
    parameter bit WRITE = 1'b0,
    localparam int unsigned IdWidth = $clog2(IDS),
    localparam int unsigned CountWidth = $clog2(DEPTH + 1),
    localparam int unsigned LineCountWidth = LEN_W + 1,
    localparam int unsigned WaitWidth = (BOUND > 0) ? $clog2(BOUND + 2) : 1
) (
    input logic                      clk_i,
    input logic                      rst_ni,
    input logic                      burst_valid_i,
    input logic        [IdWidth-1:0] burst_id_i,
    input logic        [  LEN_W-1:0] burst_len_i,
    input logic        [        3:0] burst_wrap_i,
    input logic                      burst_error_i,
    input logic        [        2:0] burst_line_i,
    input logic                      burst_watch_i,
    input logic                      drain_active_i,
    input line_range_t [        1:0] drain_range_i,
    input logic        [  BANKS-1:0] slot_valid_i,
    input slot_t       [  BANKS-1:0] slot_i,
    input logic        [  BANKS-1:0] op_ready_i
);

  logic [BANKS-1:0] op_valid;
  line_op_t [BANKS-1:0] op;
  logic issue_valid;
  axi_id_t issue_id;
  logic issue_last;
  logic issue_error;
  logic [CountWidth-1:0] queued;

  chx_axi_split #(
      .IS_WRITE(WRITE),
      .BYPASS  (!WRITE),
      .DEPTH   (DEPTH)
  ) dut (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .cfg_i         ('0),
      .drain_active_i(drain_active_i),
      .drain_range_i (drain_range_i),
      .burst_valid_i (burst_valid_i),
      .burst_id_i    (axi_id_t'(burst_id_i)),
      .burst_line_i  (line_addr_t'(burst_line_i)),
      .burst_len_i   (AXI_LEN_W'(burst_len_i)),
      .burst_wrap_i  (burst_wrap_i),
      .burst_error_i (burst_error_i && !WRITE),
      .slot_valid_i  (slot_valid_i),
      .slot_i        (slot_i),
      .full_strobe_i (1'b0),
      .op_valid_o    (op_valid),
      .op_o          (op),
      .op_ready_i    (op_ready_i),
      .issue_valid_o (issue_valid),
      .issue_id_o    (issue_id),
      .issue_last_o  (issue_last),
      .issue_error_o (issue_error),
      .queued_o      (queued)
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

  // Bursts whose last line has not been issued. The port admits at most DEPTH bursts a
  // direction, and a burst stays outstanding beyond its last issue, so this limit is looser.
  logic [CountWidth-1:0] bursts_q;
  logic issue_end;

  assign issue_end = issue_valid && issue_last;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bursts_q <= '0;
    end else begin
      bursts_q <= bursts_q + CountWidth'(burst_valid_i) - CountWidth'(issue_end);
    end
  end

  always_comb begin
    if (rst_ni && burst_valid_i) begin
      assume (bursts_q != CountWidth'(DEPTH));
    end
  end

  // Watch one burst picked by the prover, with the bursts still ahead of it
  logic watch_valid_q;
  logic [IdWidth-1:0] watch_id_q;
  logic [LEN_W-1:0] watch_len_q;
  logic watch_error_q;
  logic [CountWidth-1:0] watch_ahead_q;
  logic [LineCountWidth-1:0] watch_lines_q;
  logic watch_start;
  logic watch_issue;

  assign watch_start = burst_valid_i && burst_watch_i && !watch_valid_q;
  assign watch_issue = watch_valid_q && issue_valid && watch_ahead_q == '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      watch_valid_q <= 1'b0;
      watch_ahead_q <= '0;
      watch_lines_q <= '0;
    end else if (watch_start) begin
      watch_valid_q <= 1'b1;
      watch_ahead_q <= bursts_q - CountWidth'(issue_end);
      watch_lines_q <= '0;
    end else if (watch_valid_q && issue_end && watch_ahead_q != '0) begin
      watch_ahead_q <= watch_ahead_q - 1'b1;
    end else if (watch_issue) begin
      watch_valid_q <= !issue_last;
      watch_lines_q <= watch_lines_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (watch_start) begin
      watch_id_q <= burst_id_i;
      watch_len_q <= burst_len_i;
      watch_error_q <= burst_error_i && !WRITE;
    end
  end

  // Count the cycles without an issue in which a slot is offered, no bank holds back a line and
  // no drain was active in this cycle or the one before, since a line stalled by a drain waits
  // one cycle more to take its mode again
  logic path_cycle;
  logic drain_q;
  logic [WaitWidth-1:0] wait_q;

  assign path_cycle = slot_valid_i == '1 && (op_valid & ~op_ready_i) == '0 && !drain_active_i &&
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
    end else if (issue_valid || bursts_q == '0) begin
      wait_q <= '0;
    end else if (path_cycle && wait_q != '1) begin
      wait_q <= wait_q + 1'b1;
    end
  end

  // Each burst issues its lines in AR order, exactly len + 1 of them, with its ID and error,
  // and the last one marked
  always_comb begin
    if (rst_ni) begin
      if (issue_valid) begin
        assert (bursts_q != '0);
      end
      if (watch_issue) begin
        assert (issue_id == axi_id_t'(watch_id_q));
        assert (issue_error == watch_error_q);
        assert (issue_last == (watch_lines_q == LineCountWidth'(watch_len_q)));
      end
      if (BOUND >= 0) begin
        assert (wait_q <= WaitWidth'(BOUND));
      end
    end
  end

  // Reachability
  always_comb begin
    if (rst_ni) begin
      cover (watch_issue && issue_last && watch_len_q == '1 && bursts_q == CountWidth'(DEPTH));
      if (!WRITE) begin
        cover (watch_issue && watch_error_q && watch_lines_q != '0);
      end
      cover (watch_valid_q && issue_end && watch_ahead_q != '0 && queued != '0);
      cover (path_cycle && issue_valid && queued != '0);
      if (BOUND > 0) begin
        cover (wait_q == WaitWidth'(BOUND));
      end
    end
  end

endmodule
