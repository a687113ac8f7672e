// Statistics counters

module chx_ctrl_stats
  import chx_pkg::*;
#(
    localparam int unsigned Sources = BANKS + 3,
    localparam int unsigned VioW = 5,
    localparam int unsigned StepW = ($clog2(Sources + 1) > VioW) ? $clog2(Sources + 1) : VioW
) (
    input  logic                           clk_i,
    input  logic                           rst_ni,
    input  stat_events_t [BANKS-1:0]       bank_ctl_stat_i,
    input  stat_events_t                   trk_ctl_stat_i,
    input  stat_events_t                   snp_ctl_stat_i,
    input  stat_events_t                   evb_ctl_stat_i,
    input  logic                           snp_ctl_latency_valid_i,
    input  logic         [      7:0]       snp_ctl_latency_i,
    input  logic         [ VioW-1:0]       violations_i,
    output logic         [STATS-1:0][31:0] counter_o
);

  stat_events_t [Sources-1:0] events;
  logic [STATS-1:0][StepW-1:0] step_d;
  logic [STATS-1:0][StepW-1:0] step_q;
  logic latency_valid_q;
  logic [7:0] latency_q;
  logic [STATS-1:0][31:0] counter_q;

  assign events = {evb_ctl_stat_i, snp_ctl_stat_i, trk_ctl_stat_i, bank_ctl_stat_i};

  // Sum the pulses of each event over the sources
  always_comb begin
    for (int unsigned stat = 0; stat < STATS; stat++) begin
      step_d[stat] = '0;
      for (int unsigned source = 0; source < Sources; source++) begin
        step_d[stat] = step_d[stat] + StepW'(events[source][stat]);
      end
    end
    step_d[STAT_VIOLATION] = StepW'(violations_i);
    step_d[STAT_SNOOP_MAX_LAT] = '0;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      step_q <= '0;
      latency_valid_q <= 1'b0;
      latency_q <= '0;
    end else begin
      step_q <= step_d;
      latency_valid_q <= snp_ctl_latency_valid_i;
      latency_q <= snp_ctl_latency_i;
    end
  end

  // Add the steps, keep the largest snoop latency
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      counter_q <= '0;
    end else begin
      for (int unsigned stat = 0; stat < STATS; stat++) begin
        if (stat == int'(STAT_SNOOP_MAX_LAT)) begin
          if (latency_valid_q && (32'(latency_q) > counter_q[stat])) begin
            counter_q[stat] <= 32'(latency_q);
          end
        end else if (step_q[stat] != '0) begin
          counter_q[stat] <= counter_q[stat] + 32'(step_q[stat]);
        end
      end
    end
  end

  assign counter_o = counter_q;

endmodule
