// Read data buffer and R ordering

module chx_axi_rdb
  import chx_pkg::*;
#(
    parameter int unsigned ENTRIES = RDB_ENTRIES,
    parameter int unsigned IDS = AXI_IDS
) (
    input  logic                   clk_i,
    input  logic                   rst_ni,
    output logic       [BANKS-1:0] free_valid_o,
    output slot_t      [BANKS-1:0] free_slot_o,
    input  logic                   alloc_valid_i,
    input  axi_id_t                alloc_id_i,
    input  logic                   alloc_last_i,
    input  logic                   alloc_error_i,
    input  logic       [BANKS-1:0] bank_axi_rdb_valid_i,
    input  rdb_write_t [BANKS-1:0] bank_axi_rdb_i,
    output logic                   axi_r_valid_o,
    input  logic                   axi_r_ready_i,
    output axi_r_t                 axi_r_o,
    input  logic                   drain_active_i,
    output logic                   idle_o
);

  localparam int unsigned IndexWidth = $clog2(ENTRIES);
  localparam int unsigned IdWidth = $clog2(IDS);
  localparam int unsigned OutputDepth = 3;
  localparam int unsigned OutputCountWidth = $clog2(OutputDepth + 1);
  localparam logic [OutputCountWidth-1:0] OutputCredits = OutputCountWidth'(OutputDepth);

  typedef logic [IndexWidth-1:0] rdb_index_t;

  // Slot state
  logic [ENTRIES-1:0] free_q;
  logic [ENTRIES-1:0] free_d;
  logic [ENTRIES-1:0] present_q;
  logic [ENTRIES-1:0] present_d;
  logic [ENTRIES-1:0] error_q;
  logic [ENTRIES-1:0] error_d;
  logic [ENTRIES-1:0] pending_q;
  logic [ENTRIES-1:0] pending_d;
  logic [ENTRIES-1:0] old_q;
  logic [ENTRIES-1:0] old_mask;
  axi_id_t id_q[ENTRIES];
  logic [ENTRIES-1:0] last_q;
  logic [ENTRIES-1:0] bank_q;
  logic offer_valid_q;
  rdb_index_t offer_index_q;

  // Ordering and selection
  logic [ENTRIES-1:0] head;
  logic [ENTRIES-1:0] head_held;
  logic [ENTRIES-1:0] head_next;
  logic [ENTRIES-1:0] held_eligible;
  logic [ENTRIES-1:0] successor_eligible;
  logic [ENTRIES-1:0] priority_mask_q;
  logic [ENTRIES-1:0] priority_mask_d;
  logic winner_below;
  logic masked_found;
  rdb_index_t masked_index;
  logic [ENTRIES-1:0] masked_onehot;
  logic held_found;
  rdb_index_t held_index;
  logic [ENTRIES-1:0] held_onehot;
  rdb_index_t successor_index;
  logic select_found;
  rdb_index_t select_index;
  logic [ENTRIES-1:0] select_onehot;
  logic select_fire;
  logic credit_ok;

  // Read stage
  logic read_enable;
  logic load_valid_q;
  rdb_index_t load_index_q;
  logic load_bank;
  line_data_t [BANKS-1:0] ram_read_data;
  axi_r_t load_beat;
  logic output_push_ready;
  logic [OutputCountWidth-1:0] output_count;

  // Pick one head whose data is here, round robin from above the last winner. A slot leaves
  // present_q as it is selected, so the held heads need no pop decode. The head that the last
  // pop uncovered is taken only when no held head is ready, to keep the successor compare off
  // the select path, and it joins the held heads a cycle later.
  assign held_eligible = present_q & head_held;
  assign successor_eligible = present_q & head_next;
  assign credit_ok = (output_count + OutputCountWidth'(load_valid_q)) < OutputCredits;

  chx_find_first #(
      .N(ENTRIES)
  ) u_masked_first (
      .in_i    (held_eligible & priority_mask_q),
      .found_o (masked_found),
      .index_o (masked_index),
      .onehot_o(masked_onehot)
  );

  chx_find_first #(
      .N(ENTRIES)
  ) u_held_first (
      .in_i    (held_eligible),
      .found_o (held_found),
      .index_o (held_index),
      .onehot_o(held_onehot)
  );

  assign select_found = held_found || (successor_eligible != '0);
  assign select_index = masked_found ? masked_index : held_found ? held_index : successor_index;
  assign select_onehot = masked_found ? masked_onehot :
      held_found ? held_onehot : successor_eligible;
  assign select_fire = select_found && credit_ok;

  // Favour the slots above the last winner. The mask is registered and built from the winner's
  // one-hot form, so no decode of the winner comes before the search.
  always_comb begin
    winner_below = 1'b0;
    for (int unsigned entry = 0; entry < ENTRIES; entry++) begin
      priority_mask_d[entry] = winner_below;
      winner_below = winner_below || select_onehot[entry];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      priority_mask_q <= '0;
    end else if (select_fire) begin
      priority_mask_q <= priority_mask_d;
    end
  end

  chx_axi_order_list #(
      .ENTRIES(ENTRIES),
      .IDS    (IDS)
  ) u_order (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .append_valid_i   (alloc_valid_i),
      .append_id_i      (IdWidth'(alloc_id_i)),
      .append_entry_i   (offer_index_q),
      .pop_valid_i      (select_fire),
      .pop_entry_i      (select_index),
      .head_o           (head),
      .head_held_o      (head_held),
      .head_next_o      (head_next),
      .head_next_entry_o(successor_index)
  );

  // Keep only the reads of before the drain; the mask is ready before the allocation arrives
  assign old_mask = drain_active_i ? old_q : '1;

  // Slot flags: allocate at issue, fill from the banks, leave present_q at the select and free
  // in the cycle after it
  always_comb begin
    free_d = free_q;
    present_d = present_q & ~(credit_ok ? select_onehot : '0);
    error_d = error_q;
    pending_d = pending_q;
    if (load_valid_q) begin
      free_d[load_index_q] = 1'b1;
    end
    if (alloc_valid_i) begin
      free_d[offer_index_q] = 1'b0;
      present_d[offer_index_q] = alloc_error_i;
      error_d[offer_index_q] = alloc_error_i;
      pending_d[offer_index_q] = !alloc_error_i;
    end
    for (int unsigned bank = 0; bank < BANKS; bank++) begin
      if (bank_axi_rdb_valid_i[bank]) begin
        present_d[rdb_index_t'(bank_axi_rdb_i[bank].slot)] = 1'b1;
        error_d[rdb_index_t'(bank_axi_rdb_i[bank].slot)]   = bank_axi_rdb_i[bank].error;
        pending_d[rdb_index_t'(bank_axi_rdb_i[bank].slot)] = 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      free_q <= '1;
      present_q <= '0;
      error_q <= '0;
      pending_q <= '0;
      old_q <= '0;
    end else begin
      free_q <= free_d;
      present_q <= present_d;
      error_q <= error_d;
      pending_q <= pending_d;
      old_q <= pending_d & old_mask;
    end
  end

  // Offer a registered free slot of the pool to both banks
  chx_axi_offer #(
      .N(ENTRIES)
  ) u_offer (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .free_i (free_q),
      .take_i (alloc_valid_i),
      .valid_o(offer_valid_q),
      .index_o(offer_index_q)
  );

  assign free_valid_o = {BANKS{offer_valid_q}};
  assign free_slot_o  = {BANKS{slot_t'(offer_index_q)}};

  always_ff @(posedge clk_i) begin
    if (alloc_valid_i) begin
      id_q[offer_index_q]   <= alloc_id_i;
      last_q[offer_index_q] <= alloc_last_i;
    end
    for (int unsigned bank = 0; bank < BANKS; bank++) begin
      if (bank_axi_rdb_valid_i[bank]) begin
        bank_q[rdb_index_t'(bank_axi_rdb_i[bank].slot)] <= 1'(bank);
      end
    end
  end

  // Line storage, one half a bank with a word for every slot of the pool, so both banks can
  // write in one cycle. Both halves are read whenever a line is present, and the entry's bank
  // picks the line in the load cycle. That keeps the bank lookup and the select result off the
  // read enables of the sixteen macros.
  assign read_enable = (present_q != '0);

  for (genvar bank = 0; bank < BANKS; bank++) begin : gen_ram
    chx_ram_1r1w #(
        .DEPTH(ENTRIES),
        .WIDTH(LINE_W)
    ) u_ram (
        .clk_i          (clk_i),
        .rst_ni         (rst_ni),
        .write_i        (bank_axi_rdb_valid_i[bank]),
        .write_address_i(rdb_index_t'(bank_axi_rdb_i[bank].slot)),
        .write_data_i   (bank_axi_rdb_i[bank].data),
        .read_i         (read_enable),
        .read_address_i (select_index),
        .read_data_o    (ram_read_data[bank])
    );
  end

  // Read stage beside the RAM access
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      load_valid_q <= 1'b0;
    end else begin
      load_valid_q <= select_fire;
    end
  end

  always_ff @(posedge clk_i) begin
    if (select_fire) begin
      load_index_q <= select_index;
    end
  end

  // Load the R output queue; an error beat carries zero data
  assign load_bank = bank_q[load_index_q];
  assign load_beat = '{
          id: id_q[load_index_q],
          data: error_q[load_index_q] ? '0 : ram_read_data[load_bank],
          resp: error_q[load_index_q] ? AXI_RESP_SLVERR : AXI_RESP_OKAY,
          last: last_q[load_index_q]
      };

  chx_fifo #(
      .WIDTH($bits(axi_r_t)),
      .DEPTH(OutputDepth)
  ) u_output (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(load_valid_q),
      .push_ready_o(output_push_ready),
      .push_data_i (load_beat),
      .pop_valid_o (axi_r_valid_o),
      .pop_ready_i (axi_r_ready_i),
      .pop_data_o  (axi_r_o),
      .count_o     (output_count)
  );

  // Idle once every read that was issued before the drain has its data
  assign idle_o = (old_q == '0);

  logic unused_rdb;
  assign unused_rdb = ^{output_push_ready, head};

endmodule
