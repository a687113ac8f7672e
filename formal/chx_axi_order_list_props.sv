// Per-ID list order properties

module chx_axi_order_list_props #(
    parameter int unsigned ENTRIES = 4,
    parameter int unsigned IDS = 2,
    localparam int unsigned EntryWidth = $clog2(ENTRIES),
    localparam int unsigned IdWidth = $clog2(IDS)
) (
    input logic                  clk_i,
    input logic                  rst_ni,
    input logic                  append_valid_i,
    input logic [   IdWidth-1:0] append_id_i,
    input logic [EntryWidth-1:0] append_entry_i,
    input logic                  pop_valid_i,
    input logic [EntryWidth-1:0] pop_entry_i
);

  logic [ENTRIES-1:0] head;

  chx_axi_order_list #(
      .ENTRIES(ENTRIES),
      .IDS    (IDS)
  ) dut (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .append_valid_i(append_valid_i),
      .append_id_i   (append_id_i),
      .append_entry_i(append_entry_i),
      .pop_valid_i   (pop_valid_i),
      .pop_entry_i   (pop_entry_i),
      .head_o        (head)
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

  // Entries on a list, their IDs and their append order
  logic [ENTRIES-1:0] live_q;
  logic [IdWidth-1:0] id_q   [ENTRIES];
  logic [ENTRIES-1:0] older_q[ENTRIES];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      live_q <= '0;
      for (int unsigned entry = 0; entry < ENTRIES; entry++) begin
        older_q[entry] <= '0;
      end
    end else begin
      for (int unsigned entry = 0; entry < ENTRIES; entry++) begin
        if (pop_valid_i && pop_entry_i == EntryWidth'(entry)) begin
          live_q[entry] <= 1'b0;
        end
        if (append_valid_i && append_entry_i == EntryWidth'(entry)) begin
          live_q[entry]  <= 1'b1;
          older_q[entry] <= live_q & ~(ENTRIES'(pop_valid_i) << pop_entry_i);
        end else if (append_valid_i) begin
          older_q[entry][append_entry_i] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (append_valid_i) begin
      id_q[append_entry_i] <= append_id_i;
    end
  end

  // Callers append a free entry and pop only a head
  always_comb begin
    if (rst_ni) begin
      if (append_valid_i) begin
        assume (!live_q[append_entry_i]);
      end
      if (pop_valid_i) begin
        assume (head[pop_entry_i]);
      end
    end
  end

  // Heads are exactly the oldest live entry of each ID
  logic [ENTRIES-1:0] oldest;

  always_comb begin
    for (int unsigned entry = 0; entry < ENTRIES; entry++) begin
      oldest[entry] = live_q[entry];
      for (int unsigned other = 0; other < ENTRIES; other++) begin
        if (live_q[other] && older_q[entry][other] && id_q[other] == id_q[entry]) begin
          oldest[entry] = 1'b0;
        end
      end
    end
  end

  always_comb begin
    if (rst_ni) begin
      assert (head == oldest);
    end
  end

  // Reachability
  logic [IdWidth-1:0] cover_id;

  assign cover_id = id_q[pop_entry_i];

  always_comb begin
    if (rst_ni) begin
      cover (pop_valid_i && $countones(live_q & ~oldest) >= 2);
      cover (pop_valid_i && append_valid_i && append_id_i == cover_id);
      cover (live_q == '1 && $countones(head) == 1);
    end
  end

endmodule
