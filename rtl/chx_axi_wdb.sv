// Write data buffer

module chx_axi_wdb
  import chx_pkg::*;
#(
    localparam int unsigned DoneSources = BANKS + 1,
    localparam int unsigned EntryWidth = $clog2(AXI_WR_OUTSTANDING),
    localparam int unsigned QueueCountWidth = $clog2(AXI_WR_OUTSTANDING + 1)
) (
    input  logic                                        clk_i,
    input  logic                                        rst_ni,
    input  logic                                        enable_i,
    input  logic                                        aw_valid_i,
    input  logic      [ EntryWidth-1:0]                 aw_entry_i,
    input  logic      [  AXI_LEN_W-1:0]                 aw_len_i,
    input  logic                                        aw_discard_i,
    input  logic                                        axi_w_valid_i,
    output logic                                        axi_w_ready_o,
    input  axi_w_t                                      axi_w_i,
    output logic                                        w_done_valid_o,
    output logic      [ EntryWidth-1:0]                 w_done_entry_o,
    output logic                                        slot_valid_o,
    output slot_t                                       slot_o,
    output logic                                        slot_full_o,
    input  logic                                        slot_pop_i,
    input  logic      [      BANKS-1:0]                 bank_axi_wdb_req_i,
    input  slot_t     [      BANKS-1:0]                 bank_axi_wdb_slot_i,
    input  logic      [      BANKS-1:0]                 bank_axi_share_first_i,
    input  logic      [      BANKS-1:0]                 bank_axi_share_last_i,
    output logic      [      BANKS-1:0]                 axi_bank_wdb_gnt_o,
    output wdb_word_t                                   axi_bank_wdb_data_o,
    input  logic                                        pull_request_i,
    input  slot_t                                       pull_slot_i,
    output logic                                        pull_grant_o,
    input  logic      [      BANKS-1:0]                 bank_axi_wr_done_valid_i,
    input  wr_done_t  [      BANKS-1:0]                 bank_axi_wr_done_i,
    input  logic                                        pull_done_valid_i,
    input  slot_t                                       pull_done_slot_i,
    input  logic                                        pull_done_error_i,
    output logic      [DoneSources-1:0]                 done_valid_o,
    output logic      [DoneSources-1:0][EntryWidth-1:0] done_entry_o,
    output logic      [DoneSources-1:0]                 done_error_o,
    input  logic                                        drain_active_i,
    output logic                                        idle_o
);

  typedef logic [EntryWidth-1:0] entry_t;
  typedef logic [$clog2(WDB_ENTRIES)-1:0] wdb_slot_t;

  typedef struct packed {
    entry_t entry;
    logic [AXI_LEN_W-1:0] len;
    logic discard;
  } burst_t;

  typedef struct packed {
    wdb_slot_t slot;
    logic      full;
  } slot_ref_t;

  // Bursts waiting for W beats
  burst_t burst_in;
  burst_t burst_head;
  logic burst_valid;
  logic burst_pop;
  logic burst_push_ready;
  logic [QueueCountWidth-1:0] unused_burst_count;
  logic [AXI_LEN_W-1:0] beat_q;
  logic beat_last;
  logic w_fire;
  logic w_store;
  wdb_word_t word_in;

  // Slots
  logic [WDB_ENTRIES-1:0] free_q;
  logic [WDB_ENTRIES-1:0] free_d;
  logic [WDB_ENTRIES-1:0] pending_q;
  logic [WDB_ENTRIES-1:0] pending_d;
  logic [WDB_ENTRIES-1:0] old_q;
  entry_t slot_entry_q[WDB_ENTRIES];
  logic free_found;
  wdb_slot_t free_slot;
  slot_ref_t slot_in;
  slot_ref_t slot_head;
  logic slot_push_ready;
  logic [$clog2(WDB_ENTRIES+1)-1:0] unused_slot_count;

  // Read port
  logic read_valid;
  wdb_slot_t read_slot;

  // Completions
  logic [DoneSources-1:0] done_valid;
  wdb_slot_t [DoneSources-1:0] done_slot;

  // Walk the bursts in AW order
  assign burst_in = '{entry: aw_entry_i, len: aw_len_i, discard: aw_discard_i};

  chx_fifo #(
      .WIDTH($bits(burst_t)),
      .DEPTH(AXI_WR_OUTSTANDING)
  ) u_bursts (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(aw_valid_i),
      .push_ready_o(burst_push_ready),
      .push_data_i (burst_in),
      .pop_valid_o (burst_valid),
      .pop_ready_i (burst_pop),
      .pop_data_o  (burst_head),
      .count_o     (unused_burst_count)
  );

  // Accept a beat once its AW is known and a slot is free; a discarded beat needs no slot.
  // Beats are counted against AWLEN, and WLAST is not used.
  assign axi_w_ready_o = enable_i && burst_valid && (burst_head.discard || free_found);
  assign w_fire = axi_w_valid_i && axi_w_ready_o;
  assign w_store = w_fire && !burst_head.discard;
  assign beat_last = (beat_q == burst_head.len);
  assign burst_pop = w_fire && beat_last;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beat_q <= '0;
    end else if (w_fire) begin
      beat_q <= beat_last ? '0 : beat_q + 1'b1;
    end
  end

  assign w_done_valid_o = burst_pop;
  assign w_done_entry_o = burst_head.entry;

  // Offer a registered free slot to the next stored beat
  chx_axi_offer #(
      .N(WDB_ENTRIES)
  ) u_offer (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .free_i (free_q),
      .take_i (w_store),
      .valid_o(free_found),
      .index_o(free_slot)
  );

  // Stored beats in order, for the write split
  assign slot_in = '{slot: free_slot, full: &axi_w_i.strb};

  chx_fifo #(
      .WIDTH($bits(slot_ref_t)),
      .DEPTH(WDB_ENTRIES)
  ) u_slots (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(w_store),
      .push_ready_o(slot_push_ready),
      .push_data_i (slot_in),
      .pop_valid_o (slot_valid_o),
      .pop_ready_i (slot_pop_i),
      .pop_data_o  (slot_head),
      .count_o     (unused_slot_count)
  );

  assign slot_o = slot_t'(slot_head.slot);
  assign slot_full_o = slot_head.full;

  always_ff @(posedge clk_i) begin
    if (w_store) begin
      slot_entry_q[free_slot] <= burst_head.entry;
    end
  end

  // Read port
  chx_axi_wdb_arb u_arb (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .enable_i          (enable_i),
      .bank_request_i    (bank_axi_wdb_req_i),
      .bank_share_first_i(bank_axi_share_first_i),
      .bank_share_last_i (bank_axi_share_last_i),
      .pull_request_i    (pull_request_i),
      .bank_grant_o      (axi_bank_wdb_gnt_o),
      .pull_grant_o      (pull_grant_o)
  );

  assign read_valid = pull_grant_o || (axi_bank_wdb_gnt_o != '0);
  assign read_slot = wdb_slot_t'(pull_grant_o ? pull_slot_i :
      bank_axi_wdb_slot_i[axi_bank_wdb_gnt_o[1]]);

  assign word_in = '{strb: axi_w_i.strb, data: axi_w_i.data};

  chx_ram_1r1w #(
      .DEPTH(WDB_ENTRIES),
      .WIDTH($bits(wdb_word_t))
  ) u_ram (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .write_i        (w_store),
      .write_address_i(free_slot),
      .write_data_i   (word_in),
      .read_i         (read_valid),
      .read_address_i (read_slot),
      .read_data_o    (axi_bank_wdb_data_o)
  );

  // Completions from both banks and from the pull
  for (genvar bank = 0; bank < BANKS; bank++) begin : gen_bank_done
    assign done_valid[bank] = bank_axi_wr_done_valid_i[bank];
    assign done_slot[bank] = wdb_slot_t'(bank_axi_wr_done_i[bank].slot);
    assign done_error_o[bank] = bank_axi_wr_done_i[bank].error;
  end
  assign done_valid[BANKS] = pull_done_valid_i;
  assign done_slot[BANKS] = wdb_slot_t'(pull_done_slot_i);
  assign done_error_o[BANKS] = pull_done_error_i;

  for (genvar source = 0; source < DoneSources; source++) begin : gen_done
    assign done_valid_o[source] = done_valid[source];
    assign done_entry_o[source] = slot_entry_q[done_slot[source]];
  end

  // Slot flags: taken by a stored beat, outstanding from issue, freed on completion
  always_comb begin
    free_d = free_q;
    pending_d = pending_q;
    if (w_store) begin
      free_d[free_slot] = 1'b0;
    end
    if (slot_pop_i) begin
      pending_d[slot_head.slot] = 1'b1;
    end
    for (int unsigned source = 0; source < DoneSources; source++) begin
      if (done_valid[source]) begin
        free_d[done_slot[source]] = 1'b1;
        pending_d[done_slot[source]] = 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      free_q <= '1;
      pending_q <= '0;
      old_q <= '0;
    end else begin
      free_q <= free_d;
      pending_q <= pending_d;
      old_q <= drain_active_i ? (old_q & pending_d) : pending_d;
    end
  end

  // Idle once every write issued before the drain has completed
  assign idle_o = (old_q == '0);

  logic unused_wdb;
  assign unused_wdb = ^{
          burst_push_ready,
          unused_burst_count,
          slot_push_ready,
          unused_slot_count,
          axi_w_i.last,
          pull_done_slot_i
      };

endmodule
