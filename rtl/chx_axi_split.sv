// Burst to line operation split

module chx_axi_split
  import chx_pkg::*;
#(
    parameter bit IS_WRITE = 1'b0,
    parameter bit BYPASS = 1'b0,
    parameter int unsigned DEPTH = AXI_RD_OUTSTANDING,
    localparam int unsigned CountWidth = $clog2(DEPTH + 1)
) (
    input  logic                         clk_i,
    input  logic                         rst_ni,
    input  cfg_t                         cfg_i,
    input  logic                         drain_active_i,
    input  line_range_t [           1:0] drain_range_i,
    input  logic                         burst_valid_i,
    input  axi_id_t                      burst_id_i,
    input  line_addr_t                   burst_line_i,
    input  logic        [ AXI_LEN_W-1:0] burst_len_i,
    input  logic        [           3:0] burst_wrap_i,
    input  logic                         burst_error_i,
    input  logic        [     BANKS-1:0] slot_valid_i,
    input  slot_t       [     BANKS-1:0] slot_i,
    input  logic                         full_strobe_i,
    output logic        [     BANKS-1:0] op_valid_o,
    output line_op_t    [     BANKS-1:0] op_o,
    input  logic        [     BANKS-1:0] op_ready_i,
    output logic                         issue_valid_o,
    output axi_id_t                      issue_id_o,
    output logic                         issue_last_o,
    output logic                         issue_error_o,
    output logic        [CountWidth-1:0] queued_o
);

  localparam int unsigned WrapWidth = 4;
  localparam int unsigned CompareWidth = 1 << $clog2(LINE_ADDR_W);
  localparam int unsigned ModeWidth = $bits(region_mode_e);

  // Compare in a tree of bit pairs, because synthesis keeps a plain magnitude compare as a chain
  // (about 1 ns over a line address)
  function automatic logic at_least(input line_addr_t value, input line_addr_t bound);
    logic [CompareWidth-1:0] greater;
    logic [CompareWidth-1:0] equal;
    greater = CompareWidth'(value) & ~CompareWidth'(bound);
    equal   = ~(CompareWidth'(value) ^ CompareWidth'(bound));
    for (int unsigned pairs = CompareWidth / 2; pairs > 0; pairs = pairs / 2) begin
      for (int unsigned pair = 0; pair < pairs; pair++) begin
        greater[pair] = greater[2*pair+1] || (equal[2*pair+1] && greater[2*pair]);
        equal[pair]   = equal[2*pair+1] && equal[2*pair];
      end
    end
    return greater[0] || equal[0];
  endfunction

  // Check the line against both drain ranges
  function automatic logic in_drain(input line_addr_t line, input line_range_t [1:0] ranges);
    return (at_least(line, ranges[0].base) && at_least(ranges[0].limit, line)) ||
        (at_least(line, ranges[1].base) && at_least(ranges[1].limit, line));
  endfunction

  // Take the mode of the lowest-numbered valid region that holds the line. The lower matches are
  // found by a prefix OR in log depth, as in chx_find_first.
  function automatic region_mode_e region_mode(input region_t [REGIONS-1:0] regions,
                                               input region_mode_e default_mode,
                                               input line_addr_t line);
    logic [  REGIONS-1:0] match;
    logic [  REGIONS-1:0] lower;
    logic [ModeWidth-1:0] mode;
    for (int unsigned region = 0; region < REGIONS; region++) begin
      match[region] = regions[region].valid && at_least(line, regions[region].base) &&
          at_least(regions[region].limit, line);
    end
    lower = match;
    for (int unsigned span = 1; span < REGIONS; span = span * 2) begin
      for (int unsigned region = REGIONS - 1; region >= span; region--) begin
        lower[region] = lower[region] || lower[region-span];
      end
    end
    lower = lower << 1;
    mode  = (match == '0) ? default_mode : '0;
    for (int unsigned region = 0; region < REGIONS; region++) begin
      mode = mode | ((match[region] && !lower[region]) ? regions[region].mode : '0);
    end
    return region_mode_e'(mode);
  endfunction

  typedef struct packed {
    axi_id_t id;
    line_addr_t line;
    logic [AXI_LEN_W-1:0] left;
    logic [WrapWidth-1:0] wrap;
    logic error;
  } burst_t;

  burst_t burst_in;
  burst_t queue_head;
  logic queue_push;
  logic queue_push_ready;
  logic queue_pop;
  logic queue_valid;

  // Burst being split, loaded at the handshake on an idle port
  burst_t current_q;
  burst_t current_d;
  logic current_valid_q;
  logic current_bank;
  logic current_last;
  logic current_done;
  logic load_from_queue;
  logic load_from_input;
  line_addr_t line_next;
  logic [WrapWidth-1:0] wrap_low;

  region_mode_e mode_q;
  line_addr_t step_line;
  region_mode_e queue_mode;
  region_mode_e input_mode;
  region_mode_e load_mode;
  region_mode_e step_mode;
  logic current_drain_hit;
  logic refresh_q;
  logic current_stalled;
  logic issue;
  line_op_t current_op;

  // Operation held for a bank that did not take it at once
  line_op_t hold_q;
  logic hold_valid_q;
  logic hold_bank;
  logic hold_free;
  logic present_current;

  // Waiting bursts, oldest first
  assign burst_in = '{
          id: burst_id_i,
          line: burst_line_i,
          left: burst_len_i,
          wrap: burst_wrap_i,
          error: burst_error_i
      };

  chx_fifo #(
      .WIDTH($bits(burst_t)),
      .DEPTH(DEPTH)
  ) u_queue (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(queue_push),
      .push_ready_o(queue_push_ready),
      .push_data_i (burst_in),
      .pop_valid_o (queue_valid),
      .pop_ready_i (queue_pop),
      .pop_data_o  (queue_head),
      .count_o     (queued_o)
  );

  // Refill the burst register when it is empty or hands out its last line
  assign current_last = (current_q.left == '0);
  assign current_done = !current_valid_q || (issue && current_last);
  assign load_from_queue = current_done && queue_valid;
  assign load_from_input = BYPASS && current_done && !queue_valid && burst_valid_i;
  assign queue_pop = load_from_queue;
  assign queue_push = burst_valid_i && !load_from_input;

  // Step to the next line, wrapping inside the burst for WRAP. An INCR burst that crosses a
  // 4 KiB boundary is the master's error, and its lines simply keep counting up.
  assign wrap_low = current_q.line[WrapWidth-1:0] + 1'b1;

  always_comb begin
    line_next = current_q.line + 1'b1;
    if (current_q.wrap != '0) begin
      line_next = current_q.line;
      line_next[WrapWidth-1:0] = (current_q.line[WrapWidth-1:0] & ~current_q.wrap) |
          (wrap_low & current_q.wrap);
    end
  end

  always_comb begin
    current_d = current_q;
    if (load_from_queue) begin
      current_d = queue_head;
    end else if (load_from_input) begin
      current_d = burst_in;
    end else if (issue) begin
      current_d.line = line_next;
      current_d.left = current_q.left - 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      current_valid_q <= 1'b0;
    end else if (current_done) begin
      current_valid_q <= load_from_queue || load_from_input;
    end
  end

  always_ff @(posedge clk_i) begin
    if (current_done || issue) begin
      current_q <= current_d;
    end
  end

  // Look up the mode of the line that the burst register holds next, so no lookup lies between
  // the register and the banks. The configuration changes only while the lines in the drain
  // ranges are stalled, so a stalled line is looked up again until a cycle after its stall.
  assign current_bank = line_bank(current_q.line);
  assign current_drain_hit = in_drain(current_q.line, drain_range_i);
  assign current_stalled = refresh_q || (drain_active_i && current_drain_hit);
  assign step_line = refresh_q ? current_q.line : line_next;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      refresh_q <= 1'b0;
    end else begin
      refresh_q <= drain_active_i && current_drain_hit;
    end
  end

  assign queue_mode = region_mode(cfg_i.regions, cfg_i.default_mode, queue_head.line);
  assign input_mode = region_mode(cfg_i.regions, cfg_i.default_mode, burst_in.line);
  assign step_mode  = region_mode(cfg_i.regions, cfg_i.default_mode, step_line);

  // Choose with the late issue last, as for the burst register
  assign load_mode  = (BYPASS && !queue_valid) ? input_mode : queue_mode;
  always_ff @(posedge clk_i) begin
    mode_q <= issue ? (current_last ? load_mode : step_mode) :
        (!current_valid_q ? load_mode : (refresh_q ? step_mode : mode_q));
  end

  assign current_op = '{
          is_write: IS_WRITE,
          slot: slot_i[current_bank],
          line: current_q.line,
          mode: mode_q,
          full_strobe: IS_WRITE && full_strobe_i
      };

  // Issue the line when its slot is there and no held operation is in the way. Error lines
  // never reach a bank, so they neither wait for the hold register nor for a drain.
  assign hold_bank = line_bank(hold_q.line);
  assign hold_free = !hold_valid_q || op_ready_i[hold_bank];
  assign issue = current_valid_q && slot_valid_i[current_bank] &&
      (current_q.error || (hold_free && !current_stalled));

  // Offer the line straight from the burst register, and hold it if its bank is busy. The offer
  // must not depend on a bank's ready, which depends on the offer.
  assign present_current = current_valid_q && !hold_valid_q && !current_q.error &&
      slot_valid_i[current_bank] && !current_stalled;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hold_valid_q <= 1'b0;
    end else if (hold_free) begin
      hold_valid_q <= issue && !current_q.error && (hold_valid_q || !op_ready_i[current_bank]);
    end
  end

  always_ff @(posedge clk_i) begin
    if (hold_free && issue && !current_q.error) begin
      hold_q <= current_op;
    end
  end

  for (genvar bank = 0; bank < BANKS; bank++) begin : gen_bank
    assign op_valid_o[bank] = hold_valid_q ? (hold_bank == 1'(bank)) :
        (present_current && (current_bank == 1'(bank)));
    assign op_o[bank] = hold_valid_q ? hold_q : current_op;
  end

  // Issue report
  assign issue_valid_o = issue;
  assign issue_id_o = current_q.id;
  assign issue_last_o = current_last;
  assign issue_error_o = current_q.error;

  // Every burst finds room, because the ports admit no more than DEPTH
  logic unused_split;
  assign unused_split = ^{queue_push_ready, cfg_i.discard_enable, cfg_i.clean_policy};

endmodule
