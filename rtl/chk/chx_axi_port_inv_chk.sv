// Accelerator port burst accounting invariants

module chx_axi_port_inv_chk
  import chx_pkg::*;
(
    input logic    clk_i,
    input logic    rst_ni,
    input logic    axi_aw_valid_i,
    input logic    axi_aw_ready_o,
    input axi_ax_t axi_aw_i,
    input logic    axi_b_valid_o,
    input logic    axi_b_ready_i,
    input axi_b_t  axi_b_o,
    input logic    axi_ar_valid_i,
    input logic    axi_ar_ready_o,
    input axi_ax_t axi_ar_i,
    input logic    axi_r_valid_o,
    input logic    axi_r_ready_i,
    input axi_r_t  axi_r_o
);

  localparam int unsigned ReadWidth = $clog2(AXI_RD_OUTSTANDING);
  localparam int unsigned CountWidth = $clog2(AXI_RD_OUTSTANDING + 1);
  localparam int unsigned WriteCountWidth = $clog2(AXI_WR_OUTSTANDING + 1);

  typedef logic [ReadWidth-1:0] position_t;

  logic                            ar_fire;
  logic                            r_fire;
  logic                            aw_fire;
  logic                            b_fire;
  logic      [      AXI_LEN_W-1:0] read_len_q  [AXI_IDS] [AXI_RD_OUTSTANDING];
  position_t                       read_head_q [AXI_IDS];
  position_t                       read_tail_q [AXI_IDS];
  logic      [     CountWidth-1:0] reads_q     [AXI_IDS];
  logic      [      AXI_LEN_W-1:0] beat_q      [AXI_IDS];
  logic      [WriteCountWidth-1:0] writes_q    [AXI_IDS];
  logic      [      AXI_LEN_W-1:0] r_burst_len;
  logic      [      AXI_LEN_W-1:0] r_beat;

  assign ar_fire = axi_ar_valid_i && axi_ar_ready_o;
  assign r_fire = axi_r_valid_o && axi_r_ready_i;
  assign aw_fire = axi_aw_valid_i && axi_aw_ready_o;
  assign b_fire = axi_b_valid_o && axi_b_ready_i;
  assign r_burst_len = read_len_q[axi_r_o.id][read_head_q[axi_r_o.id]];
  assign r_beat = beat_q[axi_r_o.id];

  // Keep each ID's read bursts in AR order, with the beats sent of the oldest
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned id = 0; id < AXI_IDS; id++) begin
        read_head_q[id] <= '0;
        read_tail_q[id] <= '0;
        reads_q[id]     <= '0;
        beat_q[id]      <= '0;
        writes_q[id]    <= '0;
      end
    end else begin
      if (r_fire) begin
        beat_q[axi_r_o.id] <= axi_r_o.last ? '0 : r_beat + 1'b1;
        if (axi_r_o.last) begin
          read_head_q[axi_r_o.id] <= read_head_q[axi_r_o.id] + 1'b1;
        end
      end
      if (ar_fire) begin
        read_tail_q[axi_ar_i.id] <= read_tail_q[axi_ar_i.id] + 1'b1;
      end
      for (int unsigned id = 0; id < AXI_IDS; id++) begin
        reads_q[id] <= reads_q[id] + CountWidth'(ar_fire && axi_ar_i.id == axi_id_t'(id)) -
            CountWidth'(r_fire && axi_r_o.last && axi_r_o.id == axi_id_t'(id));
        writes_q[id] <= writes_q[id] + WriteCountWidth'(aw_fire && axi_aw_i.id == axi_id_t'(id)) -
            WriteCountWidth'(b_fire && axi_b_o.id == axi_id_t'(id));
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (ar_fire) begin
      read_len_q[axi_ar_i.id][read_tail_q[axi_ar_i.id]] <= axi_ar_i.len;
    end
  end

  default clocking @(posedge clk_i);
  endclocking

  default disable iff (!rst_ni);

  // Every R beat belongs to the oldest read of its ID, and RLAST ends exactly its burst
  a_r_outstanding :
  assert property (axi_r_valid_o |-> reads_q[axi_r_o.id] != '0);
  c_r_two_outstanding :
  cover property (r_fire && reads_q[axi_r_o.id] >= CountWidth'(2));

  a_r_last_exact :
  assert property (axi_r_valid_o |-> axi_r_o.last == (r_beat == r_burst_len));
  c_r_long_burst :
  cover property (r_fire && axi_r_o.last && r_burst_len >= 8'd3);

  // Every B answers an outstanding write of its ID
  a_b_outstanding :
  assert property (axi_b_valid_o |-> writes_q[axi_b_o.id] != '0);
  c_b_two_outstanding :
  cover property (b_fire && writes_q[axi_b_o.id] >= WriteCountWidth'(2));

endmodule

bind chx_axi_port chx_axi_port_inv_chk u_chx_axi_port_inv_chk (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .axi_aw_valid_i(axi_aw_valid_i),
    .axi_aw_ready_o(axi_aw_ready_o),
    .axi_aw_i      (axi_aw_i),
    .axi_b_valid_o (axi_b_valid_o),
    .axi_b_ready_i (axi_b_ready_i),
    .axi_b_o       (axi_b_o),
    .axi_ar_valid_i(axi_ar_valid_i),
    .axi_ar_ready_o(axi_ar_ready_o),
    .axi_ar_i      (axi_ar_i),
    .axi_r_valid_o (axi_r_valid_o),
    .axi_r_ready_i (axi_r_ready_i),
    .axi_r_o       (axi_r_o)
);
