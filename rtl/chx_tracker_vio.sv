// Tracker violation queue

module chx_tracker_vio
  import chx_pkg::*;
#(
    parameter int unsigned SOURCES = 3,
    parameter int unsigned DEPTH   = 4
) (
    input  logic                     clk_i,
    input  logic                     rst_ni,
    input  violation_t [SOURCES-1:0] vio_i,
    output violation_t               vio_o
);

  localparam int unsigned CountWidth = $clog2(DEPTH + 1);

  violation_t [DEPTH-1:0] queue_q;
  violation_t [DEPTH-1:0] queue_d;
  logic [CountWidth-1:0] count_q;
  logic [CountWidth-1:0] count_d;
  logic queue_enable;
  logic [1:0] lost;

  // Pop the head to the output, then append the new reports in source order
  always_comb begin
    queue_d = queue_q;
    count_d = count_q;
    lost = '0;
    if (count_d != '0) begin
      for (int unsigned position = 0; position < DEPTH - 1; position++) begin
        queue_d[position] = queue_q[position+1];
      end
      queue_d[DEPTH-1] = '0;
      count_d = count_d - 1'b1;
    end
    for (int unsigned source = 0; source < SOURCES; source++) begin
      if (vio_i[source].valid) begin
        if (count_d < CountWidth'(DEPTH)) begin
          queue_d[count_d] = vio_i[source];
          count_d = count_d + 1'b1;
        end else begin
          lost = lost + 1'b1;
        end
      end
    end

    // Pass the reports dropped for want of room with the next head, which leaves next cycle
    queue_d[0].lost = lost;
  end

  assign queue_enable = (count_q != '0) || (|vio_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      queue_q <= '0;
      count_q <= '0;
    end else if (queue_enable) begin
      queue_q <= queue_d;
      count_q <= count_d;
    end
  end

  assign vio_o = queue_q[0];

endmodule
