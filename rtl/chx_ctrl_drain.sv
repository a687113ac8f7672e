// Drain and flush sequencer

module chx_ctrl_drain
  import chx_pkg::*;
#(
    parameter int unsigned SETTLE_CYCLES = 4
) (
    input  logic                    clk_i,
    input  logic                    rst_ni,
    input  logic                    mode_start_i,
    input  logic                    flush_start_i,
    input  line_range_t [      1:0] start_range_i,
    output logic                    mode_busy_o,
    output logic                    flush_busy_o,
    output logic                    switch_o,
    output logic                    mode_done_o,
    output logic                    flush_done_o,
    output logic                    ctl_drain_active_o,
    output line_range_t [      1:0] ctl_drain_range_o,
    input  logic                    axi_ctl_idle_i,
    input  logic                    trk_ctl_range_busy_i,
    input  logic                    trk_ctl_evict_busy_i,
    input  logic                    evb_ctl_busy_i,
    output logic                    ctl_evict_snapshot_o,
    output logic        [BANKS-1:0] ctl_bank_walk_valid_o,
    output walk_op_t    [BANKS-1:0] ctl_bank_walk_o,
    input  logic        [BANKS-1:0] bank_ctl_walk_ready_i,
    input  logic        [BANKS-1:0] bank_ctl_walk_done_valid_i,
    input  logic        [BANKS-1:0] bank_ctl_walk_retry_i
);

  localparam int unsigned SettleW = $clog2(SETTLE_CYCLES + 1);

  typedef enum logic [2:0] {
    DRAIN_IDLE         = 3'd0,
    DRAIN_SETTLE_RANGE = 3'd1,
    DRAIN_WAIT_QUIET   = 3'd2,
    DRAIN_WALK         = 3'd3,
    DRAIN_SETTLE_EVICT = 3'd4,
    DRAIN_WAIT_EVICT   = 3'd5,
    DRAIN_SWITCH       = 3'd6,
    DRAIN_DONE         = 3'd7
  } drain_state_e;

  drain_state_e state_q;
  drain_state_e state_d;
  logic flush_q;
  logic [SettleW-1:0] settle_q;
  line_range_t [1:0] range_q;
  logic start;
  logic settled;
  logic walk_start;
  logic [BANKS-1:0] walk_active;

  assign start = (state_q == DRAIN_IDLE) && (mode_start_i || flush_start_i);
  assign settled = (settle_q == '0);
  assign walk_start = (state_q == DRAIN_WAIT_QUIET) && settled && axi_ctl_idle_i &&
      !trk_ctl_range_busy_i;

  // Step through the drain
  always_comb begin
    state_d = state_q;
    unique case (state_q)
      DRAIN_IDLE: begin
        if (start) state_d = DRAIN_SETTLE_RANGE;
      end
      DRAIN_SETTLE_RANGE: begin
        if (settled) state_d = DRAIN_WAIT_QUIET;
      end
      DRAIN_WAIT_QUIET: begin
        if (walk_start) state_d = DRAIN_WALK;
      end
      DRAIN_WALK: begin
        if (walk_active == '0) state_d = DRAIN_SETTLE_EVICT;
      end
      DRAIN_SETTLE_EVICT: begin
        if (settled) state_d = DRAIN_WAIT_EVICT;
      end
      DRAIN_WAIT_EVICT: begin
        if (!trk_ctl_evict_busy_i && !evb_ctl_busy_i) state_d = flush_q ? DRAIN_DONE : DRAIN_SWITCH;
      end
      DRAIN_SWITCH: begin
        state_d = DRAIN_DONE;
      end
      DRAIN_DONE: begin
        state_d = DRAIN_IDLE;
      end
      default: begin
        state_d = DRAIN_IDLE;
      end
    endcase
  end

  // The busy and idle inputs are registered in their units, so they are sampled only after a
  // few cycles in which the new ranges and the last walk answers can reach them. The eviction
  // busy inputs cover only the evictions of the snapshot below.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q  <= DRAIN_IDLE;
      flush_q  <= 1'b0;
      settle_q <= '0;
    end else begin
      state_q <= state_d;
      if (start) begin
        flush_q <= !mode_start_i;
      end
      if ((state_d == DRAIN_SETTLE_RANGE || state_d == DRAIN_SETTLE_EVICT) &&
          (state_d != state_q)) begin
        settle_q <= SettleW'(SETTLE_CYCLES);
      end else if (!settled) begin
        settle_q <= settle_q - 1'b1;
      end
    end
  end

  // Ranges, held until the next command
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned index = 0; index < 2; index++) begin
        range_q[index].base  <= '1;
        range_q[index].limit <= '0;
      end
    end else if (start) begin
      range_q <= start_range_i;
    end
  end

  assign ctl_drain_active_o = (state_q != DRAIN_IDLE);
  assign ctl_drain_range_o = range_q;
  assign mode_busy_o = (state_q != DRAIN_IDLE) && !flush_q;
  assign flush_busy_o = (state_q != DRAIN_IDLE) && flush_q;
  assign switch_o = (state_q == DRAIN_SWITCH);
  assign mode_done_o = (state_q == DRAIN_DONE) && !flush_q;
  assign flush_done_o = (state_q == DRAIN_DONE) && flush_q;

  // Snapshot the live evictions in every settle cycle but the last. The walk's last eviction is
  // in both units a cycle after its answer, two cycles before the settle starts, and the
  // registered busy follows the snapshot in the last settle cycle.
  assign ctl_evict_snapshot_o = (state_q == DRAIN_SETTLE_EVICT) && !settled;

  // Walk both banks at once
  for (genvar bank = 0; bank < BANKS; bank++) begin : g_walk
    chx_ctrl_walk u_walk (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .start_i     (walk_start),
        .active_o    (walk_active[bank]),
        .walk_valid_o(ctl_bank_walk_valid_o[bank]),
        .walk_o      (ctl_bank_walk_o[bank]),
        .walk_ready_i(bank_ctl_walk_ready_i[bank]),
        .done_valid_i(bank_ctl_walk_done_valid_i[bank]),
        .retry_i     (bank_ctl_walk_retry_i[bank])
    );
  end

endmodule
