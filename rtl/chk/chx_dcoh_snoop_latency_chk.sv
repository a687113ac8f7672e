// Snoop response latency checker

module chx_dcoh_snoop_latency_chk
  import chx_pkg::*;
#(
    parameter int unsigned LATENCY = 38,
    localparam int unsigned Uqids = 2 ** UQID_W,
    localparam int unsigned CycleWidth = 32
) (
    input logic     clk_i,
    input logic     rst_ni,
    input logic     hif_snp_req_valid,
    input h2d_req_t hif_snp_req,
    input logic     snp_hif_req_ready,
    input logic     snp_hif_rsp_valid,
    input d2h_rsp_t snp_hif_rsp,
    input logic     hif_snp_rsp_ready
);

  typedef logic [CycleWidth-1:0] cycle_t;

  // Acceptance time of each outstanding uqid, in cycles the host did not hold a response
  logic [Uqids-1:0] open_q;
  cycle_t start_q[Uqids];
  cycle_t time_q;
  logic accept;
  logic rsp_fire;
  logic rsp_held;
  cycle_t latency;

  assign accept   = hif_snp_req_valid && snp_hif_req_ready;
  assign rsp_fire = snp_hif_rsp_valid && hif_snp_rsp_ready;
  assign rsp_held = snp_hif_rsp_valid && !hif_snp_rsp_ready;
  assign latency  = time_q - start_q[snp_hif_rsp.uqid];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q <= '0;
      time_q <= '0;
    end else begin
      if (!rsp_held) begin
        time_q <= time_q + 1'b1;
      end
      if (rsp_fire) begin
        open_q[snp_hif_rsp.uqid] <= 1'b0;
      end
      if (accept) begin
        open_q[hif_snp_req.uqid] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (accept) begin
      start_q[hif_snp_req.uqid] <= time_q;
    end
  end

  default clocking @(posedge clk_i);
  endclocking

  default disable iff (!rst_ni);

  // Every snoop is answered within the latency bound of the engine and its banks' arbitration.
  // The default is the specification's 40 cycles at the ports less the two the port adds.
  a_snoop_latency :
  assert property (snp_hif_rsp_valid && open_q[snp_hif_rsp.uqid] |-> latency <= cycle_t'(LATENCY));
  c_snoop_latency_long :
  cover property (rsp_fire && open_q[snp_hif_rsp.uqid] && latency >= cycle_t'(24));

endmodule

bind chx_dcoh chx_dcoh_snoop_latency_chk u_chx_dcoh_snoop_latency_chk (
    .clk_i            (clk_i),
    .rst_ni           (rst_n),
    .hif_snp_req_valid(hif_snp_req_valid),
    .hif_snp_req      (hif_snp_req),
    .snp_hif_req_ready(snp_hif_req_ready),
    .snp_hif_rsp_valid(snp_hif_rsp_valid),
    .snp_hif_rsp      (snp_hif_rsp),
    .hif_snp_rsp_ready(hif_snp_rsp_ready)
);
