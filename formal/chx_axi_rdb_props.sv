// Read data buffer R burst properties

module chx_axi_rdb_props
  import chx_pkg::*;
#(
    parameter int unsigned ENTRIES = 4,
    parameter int unsigned IDS = 2,
    parameter int BOUND = -1,
    parameter bit ORDER = 1'b1,
    parameter bit BEATS = 1'b1,
    localparam int unsigned IndexWidth = $clog2(ENTRIES),
    localparam int unsigned IdWidth = $clog2(IDS),
    localparam int unsigned WaitWidth = (BOUND > 0) ? $clog2(BOUND + 2) : 1
) (
    input logic                     clk_i,
    input logic                     rst_ni,
    input logic                     alloc_valid_i,
    input logic                     alloc_bank_i,
    input logic       [IdWidth-1:0] alloc_id_i,
    input logic                     alloc_last_i,
    input logic                     alloc_error_i,
    input logic       [  BANKS-1:0] rdb_valid_i,
    input rdb_write_t [  BANKS-1:0] rdb_i,
    input logic                     r_ready_i,
    input logic                     drain_active_i
);

  // Beats between the select and R: the read stage and the three-beat output queue
  localparam int unsigned BeatDepth = 4;
  localparam int unsigned BeatCountWidth = $clog2(BeatDepth + 1);
  localparam int unsigned BeatPointerWidth = $clog2(BeatDepth);

  typedef logic [IndexWidth-1:0] index_t;

  typedef struct packed {
    logic [IdWidth-1:0] id;
    logic last;
    logic error;
  } line_t;

  logic [BANKS-1:0] free_valid;
  slot_t [BANKS-1:0] free_slot;
  slot_t alloc_slot;
  logic r_valid;
  axi_r_t r;
  logic unused_idle;

  // The split allocates the slot offered to the line's bank
  assign alloc_slot = free_slot[alloc_bank_i];

  chx_axi_rdb #(
      .ENTRIES(ENTRIES),
      .IDS    (IDS)
  ) dut (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .free_valid_o        (free_valid),
      .free_slot_o         (free_slot),
      .alloc_valid_i       (alloc_valid_i),
      .alloc_id_i          (axi_id_t'(alloc_id_i)),
      .alloc_last_i        (alloc_last_i),
      .alloc_error_i       (alloc_error_i),
      .bank_axi_rdb_valid_i(rdb_valid_i),
      .bank_axi_rdb_i      (rdb_i),
      .axi_r_valid_o       (r_valid),
      .axi_r_ready_i       (r_ready_i),
      .axi_r_o             (r),
      .drain_active_i      (drain_active_i),
      .idle_o              (unused_idle)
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

  // Lines in slots, their allocation order, and those still at their bank
  logic [ENTRIES-1:0] live_q;
  logic [ENTRIES-1:0] older_q[ENTRIES];
  logic [ENTRIES-1:0] at_bank_q;
  logic [ENTRIES-1:0] bank_of_q;
  line_t line_q[ENTRIES];
  logic select_fire;
  index_t select_index;
  index_t alloc_index;
  logic [ENTRIES-1:0] select_onehot;

  assign select_fire = dut.select_fire;
  assign select_index = dut.select_index;
  assign alloc_index = index_t'(alloc_slot);
  assign select_onehot = ENTRIES'(select_fire) << select_index;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      live_q <= '0;
      at_bank_q <= '0;
      for (int unsigned entry = 0; entry < ENTRIES; entry++) begin
        older_q[entry] <= '0;
      end
    end else begin
      for (int unsigned bank = 0; bank < BANKS; bank++) begin
        if (rdb_valid_i[bank]) begin
          at_bank_q[index_t'(rdb_i[bank].slot)] <= 1'b0;
        end
      end
      for (int unsigned entry = 0; entry < ENTRIES; entry++) begin
        if (select_onehot[entry]) begin
          live_q[entry] <= 1'b0;
        end
        if (alloc_valid_i && alloc_index == index_t'(entry)) begin
          live_q[entry] <= 1'b1;
          at_bank_q[entry] <= !alloc_error_i;
          older_q[entry] <= live_q & ~select_onehot;
        end else if (select_fire) begin
          older_q[entry][select_index] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned bank = 0; bank < BANKS; bank++) begin
      if (rdb_valid_i[bank]) begin
        line_q[index_t'(rdb_i[bank].slot)].error <= rdb_i[bank].error;
      end
    end
    if (alloc_valid_i) begin
      line_q[alloc_index] <= '{id: alloc_id_i, last: alloc_last_i, error: alloc_error_i};
      bank_of_q[alloc_index] <= alloc_bank_i;
    end
  end

  // The split allocates only an offered slot, and a bank writes a line it holds, once
  always_comb begin
    if (rst_ni) begin
      if (alloc_valid_i) begin
        assume (free_valid[alloc_bank_i]);
      end
      for (int unsigned bank = 0; bank < BANKS; bank++) begin
        if (rdb_valid_i[bank]) begin
          assume (rdb_i[bank].slot < slot_t'(ENTRIES));
          assume (at_bank_q[index_t'(rdb_i[bank].slot)]);
          assume (bank_of_q[index_t'(rdb_i[bank].slot)] == 1'(bank));
        end
      end
    end
  end

  // Selected lines in select order, until their beat leaves on R
  line_t beat_q[BeatDepth];
  logic [BeatPointerWidth-1:0] beat_head_q;
  logic [BeatPointerWidth-1:0] beat_tail_q;
  logic [BeatCountWidth-1:0] beats_q;
  line_t beat;
  logic r_fire;

  assign r_fire = r_valid && r_ready_i;
  assign beat = beat_q[beat_head_q];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beat_head_q <= '0;
      beat_tail_q <= '0;
      beats_q <= '0;
    end else begin
      if (select_fire) begin
        beat_tail_q <= beat_tail_q + 1'b1;
      end
      if (r_fire) begin
        beat_head_q <= beat_head_q + 1'b1;
      end
      beats_q <= beats_q + BeatCountWidth'(select_fire) - BeatCountWidth'(r_fire);
    end
  end

  always_ff @(posedge clk_i) begin
    if (select_fire) begin
      beat_q[beat_tail_q] <= line_q[select_index];
    end
  end

  // Count the cycles without an R beat in which R is ready and no line is at a bank
  logic path_cycle;
  logic [WaitWidth-1:0] wait_q;

  assign path_cycle = r_ready_i && at_bank_q == '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wait_q <= '0;
    end else if (r_fire || (live_q == '0 && beats_q == '0)) begin
      wait_q <= '0;
    end else if (path_cycle && wait_q != '1) begin
      wait_q <= wait_q + 1'b1;
    end
  end

  // A line leaves its slot only as the oldest of its ID and once its data is in, and R gives
  // the selected lines in select order with their ID, last flag and response
  logic older_same_id;

  always_comb begin
    older_same_id = 1'b0;
    for (int unsigned entry = 0; entry < ENTRIES; entry++) begin
      if (live_q[entry] && older_q[select_index][entry] &&
          line_q[entry].id == line_q[select_index].id) begin
        older_same_id = 1'b1;
      end
    end
  end

  always_comb begin
    if (rst_ni) begin
      if (ORDER && alloc_valid_i) begin
        assert (int'(alloc_slot) < ENTRIES && !live_q[alloc_index]);
      end
      if (ORDER && select_fire) begin
        assert (live_q[select_index] && !at_bank_q[select_index] && !older_same_id);
      end
      if (BEATS && r_valid) begin
        assert (beats_q != '0);
        assert (r.id == axi_id_t'(beat.id) && r.last == beat.last);
        assert (r.resp == (beat.error ? AXI_RESP_SLVERR : AXI_RESP_OKAY));
      end
      if (BOUND >= 0) begin
        assert (wait_q <= WaitWidth'(BOUND));
      end
    end
  end

  // Reachability
  always_comb begin
    if (rst_ni) begin
      cover (select_fire && live_q == '1 && older_q[select_index] != '0);
      cover (r_fire && beat.error && !beat.last && beats_q == BeatCountWidth'(BeatDepth - 1));
      cover (select_fire && (live_q & ~older_q[select_index] & ~select_onehot) != '0);
      if (BOUND > 0) begin
        cover (wait_q == WaitWidth'(BOUND));
      end
    end
  end

  logic unused_props;
  assign unused_props = unused_idle;

endmodule
