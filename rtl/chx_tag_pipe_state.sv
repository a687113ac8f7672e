// Way state and replacement flops

module chx_tag_pipe_state
  import chx_pkg::*;
#(
    parameter int unsigned SET_COUNT = BANK_SETS
) (
    input  logic                    clk_i,
    input  logic                    rst_ni,
    input  logic                    read_valid_i,
    input  bank_set_t               read_set_i,
    output way_state_e [  WAYS-1:0] state_o,
    output logic       [PLRU_W-1:0] plru_o,
    input  logic                    write_valid_i,
    input  bank_set_t               write_set_i,
    input  way_state_e [  WAYS-1:0] write_state_i,
    input  logic       [PLRU_W-1:0] write_plru_i
);

  way_state_e [  WAYS-1:0] state_q       [SET_COUNT];
  logic       [PLRU_W-1:0] plru_q        [SET_COUNT];

  // Resolve write, held for a cycle before it reaches the array
  logic                    write_valid_q;
  bank_set_t               write_set_q;
  way_state_e [  WAYS-1:0] write_state_q;
  logic       [PLRU_W-1:0] write_plru_q;

  // Copy of the resolve write for the newer-hit bypass alone
  way_state_e [  WAYS-1:0] newer_state_q;
  logic       [PLRU_W-1:0] newer_plru_q;

  // Set read in s2, for the operation now in resolve
  way_state_e [  WAYS-1:0] read_state_q;
  logic       [PLRU_W-1:0] read_plru_q;
  logic                    older_hit;
  logic                    newer_hit_q;

  // Hold the resolve write
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_valid_q <= 1'b0;
      write_set_q   <= '0;
      write_state_q <= {WAYS{WAY_I}};
      write_plru_q  <= '0;
    end else begin
      write_valid_q <= write_valid_i;
      if (write_valid_i) begin
        write_set_q   <= write_set_i;
        write_state_q <= write_state_i;
        write_plru_q  <= write_plru_i;
      end
    end
  end

  // Copy the resolve write every cycle for the bypass
  // The held write fans out to every set of the array, and its buffer tree sat in front of the
  // victim choice and the eviction plan. The copy has no enable, so synthesis keeps it apart. It
  // is read only behind newer_hit_q, which is reset.
  always_ff @(posedge clk_i) begin
    newer_state_q <= write_state_i;
    newer_plru_q  <= write_plru_i;
  end

  // State array
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned set = 0; set < SET_COUNT; set++) begin
        state_q[set] <= {WAYS{WAY_I}};
        plru_q[set]  <= '0;
      end
    end else if (write_valid_q) begin
      state_q[write_set_q] <= write_state_q;
      plru_q[write_set_q]  <= write_plru_q;
    end
  end

  // Read in s2, taking the held write that the array misses until the clock edge
  assign older_hit = write_valid_q && (write_set_q == read_set_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_state_q <= {WAYS{WAY_I}};
      read_plru_q  <= '0;
      newer_hit_q  <= 1'b0;
    end else if (read_valid_i) begin
      read_state_q <= older_hit ? write_state_q : state_q[read_set_i];
      read_plru_q  <= older_hit ? write_plru_q : plru_q[read_set_i];
      newer_hit_q  <= write_valid_i && (write_set_i == read_set_i);
    end
  end

  // Take the newer copy when the previous resolve wrote this set
  assign state_o = newer_hit_q ? newer_state_q : read_state_q;
  assign plru_o  = newer_hit_q ? newer_plru_q : read_plru_q;

endmodule
