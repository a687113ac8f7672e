// Exclusive ownership in the bank

module chx_tag_pipe_state_props
  import chx_pkg::*;
#(
    parameter  int unsigned SET_COUNT = 2,
    parameter  int unsigned TAG_BITS  = 2,
    localparam int unsigned WordWidth = WAYS * TAG_W
) (
    input logic                         clk_i,
    input logic                         rst_ni,
    input logic                         op_valid_i,
    input bank_set_t                    op_set_i,
    input cfg_t                         cfg_i,
    input logic                         op_read_i,
    input logic                         op_write_i,
    input logic                         op_snoop_i,
    input logic                         op_tracker_i,
    input logic                         op_walk_i,
    input line_op_t                     new_op_i,
    input trk_idx_t                     token_idx_i,
    input snp_op_t                      snoop_op_i,
    input trk_op_t                      tracker_op_i,
    input walk_op_t                     walk_op_i,
    input wdb_word_t                    wdb_word_i,
    input trk_match_t                   trk_match_i,
    input logic        [VB_ENTRIES-1:0] evb_dirty_i,
    input logic        [VB_ENTRIES-1:0] evb_stale_i,
    input logic                         evict_token_valid_i,
    input trk_idx_t                     evict_token_idx_i,
    input logic                         vb_token_valid_i,
    input vb_idx_t                      vb_token_idx_i,
    input line_range_t [           1:0] walk_range_i,
    input logic        [ WordWidth-1:0] stale_word_i
);

  typedef logic [TAG_BITS-1:0] short_tag_t;

  // Pipeline registers from the state read (s2) to resolve (s3)
  logic      valid_q3;
  bank_set_t set_q3;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q3 <= 1'b0;
      set_q3   <= '0;
    end else begin
      valid_q3 <= op_valid_i;
      set_q3   <= op_set_i;
    end
  end

  // Reference tag store, updated by every resolve as the bank's forwarding presents it
  short_tag_t                 tag_q    [SET_COUNT][WAYS];
  logic       [WordWidth-1:0] tag_word;

  // Fills, grants and error completions skip the tag read and see a stale word
  always_comb begin
    tag_word = '0;
    for (int unsigned way = 0; way < WAYS; way++) begin
      tag_word[way*TAG_W+:TAG_W] = TAG_W'(tag_q[set_q3][way]);
    end
    if (op_tracker_i && tracker_op_i.kind != TOP_REPLAY && tracker_op_i.kind != TOP_SNOOP) begin
      tag_word = stale_word_i;
    end
  end

  // State module and resolve, closed in a loop
  way_state_e [     WAYS-1:0] state_q3;
  logic       [   PLRU_W-1:0] plru_q3;
  logic                       state_write_valid;
  bank_set_t                  state_write_set;
  way_state_e [     WAYS-1:0] state_write;
  logic       [   PLRU_W-1:0] plru_write;
  logic                       tag_push_valid;
  bank_set_t                  tag_push_set;
  logic       [WordWidth-1:0] tag_push_word;
  tag_t                       tag_push_tag;
  logic       [     WAYS-1:0] tag_push_way;

  chx_tag_pipe_state #(
      .SET_COUNT(SET_COUNT)
  ) u_state (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .read_valid_i (op_valid_i),
      .read_set_i   (op_set_i),
      .state_o      (state_q3),
      .plru_o       (plru_q3),
      .write_valid_i(state_write_valid),
      .write_set_i  (state_write_set),
      .write_state_i(state_write),
      .write_plru_i (plru_write)
  );

  // Operation in resolve as the bank carries it
  bank_op_t op;

  always_comb begin
    op = '0;
    op.read = op_read_i;
    op.write = op_write_i;
    op.snoop = op_snoop_i;
    op.tracker = op_tracker_i;
    op.walk = op_walk_i;
    op.new_op = new_op_i;
    op.token_idx = token_idx_i;
    op.snoop_op = snoop_op_i;
    op.tracker_op = tracker_op_i;
    op.walk_op = walk_op_i;
  end

  chx_tag_pipe_resolve #(
      .BANK(0)
  ) u_resolve (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .cfg_i               (cfg_i),
      .op_valid_i          (valid_q3),
      .op_i                (op),
      .wdb_word_i          (wdb_word_i),
      .tag_word_i          (tag_word),
      .state_i             (state_q3),
      .plru_i              (plru_q3),
      .trk_match_i         (trk_match_i),
      .evb_dirty_i         (evb_dirty_i),
      .evb_stale_i         (evb_stale_i),
      .evict_token_valid_i (evict_token_valid_i),
      .evict_token_idx_i   (evict_token_idx_i),
      .vb_token_valid_i    (vb_token_valid_i),
      .vb_token_idx_i      (vb_token_idx_i),
      .walk_range_i        (walk_range_i),
      .result_o            (),
      .evict_token_take_o  (),
      .evb_alloc_valid_o   (),
      .evb_alloc_o         (),
      .evb_snoop_valid_o   (),
      .evb_snoop_o         (),
      .snoop_result_valid_o(),
      .snoop_result_o      (),
      .state_write_valid_o (state_write_valid),
      .state_write_set_o   (state_write_set),
      .state_write_o       (state_write),
      .plru_write_o        (plru_write),
      .tag_push_valid_o    (tag_push_valid),
      .tag_push_set_o      (tag_push_set),
      .tag_push_word_o     (tag_push_word),
      .tag_push_tag_o      (tag_push_tag),
      .tag_push_way_o      (tag_push_way),
      .dat_cmd_o           (),
      .rdb_valid_o         (),
      .late_o              (),
      .wr_done_valid_o     (),
      .wr_done_o           (),
      .evb_data_valid_o    (),
      .snoop_push_valid_o  (),
      .walk_done_valid_o   (),
      .walk_retry_o        (),
      .hold_valid_o        (),
      .hold_set_o          (),
      .hold_word_o         (),
      .stat_o              ()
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

  // Reference state of every set, as written by resolve
  way_state_e [WAYS-1:0] state_ref_q[SET_COUNT];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned set = 0; set < SET_COUNT; set++) begin
        state_ref_q[set] <= {WAYS{WAY_I}};
      end
    end else if (state_write_valid) begin
      state_ref_q[state_write_set] <= state_write;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned set = 0; set < SET_COUNT; set++) begin
        for (int unsigned way = 0; way < WAYS; way++) begin
          tag_q[set][way] <= '0;
        end
      end
    end else if (tag_push_valid) begin
      for (int unsigned way = 0; way < WAYS; way++) begin
        tag_q[tag_push_set][way] <= tag_push_way[way] ? short_tag_t'(tag_push_tag) :
            short_tag_t'(tag_push_word[way*TAG_W+:TAG_W]);
      end
    end
  end

  // Operation in resolve
  line_addr_t   line;
  bank_set_t    set;
  tag_t         tag;
  trk_op_kind_e tracker_kind;
  way_state_e   tracker_way_state;
  logic         access_write;

  assign line = u_resolve.line;
  assign set = u_resolve.set;
  assign tag = u_resolve.tag;
  assign tracker_kind = tracker_op_i.kind;
  assign tracker_way_state = state_ref_q[set_q3][tracker_op_i.way];
  assign access_write = op_write_i ||
      (op_tracker_i && tracker_kind == TOP_REPLAY && tracker_op_i.primary.is_write);

  // Keep sets and tags small and tracker operations on their allocated way
  always_comb begin
    assume (int'(op_set_i) < SET_COUNT);
    if (valid_q3) begin
      assume ($countones({op_read_i, op_write_i, op_snoop_i, op_tracker_i, op_walk_i}) == 1);
      assume (set == set_q3);
      assume (op_walk_i || (line_bank(line) == 1'b0 && (tag >> TAG_BITS) == '0));
      if (op_tracker_i && tracker_op_i.allocated &&
          (tracker_kind == TOP_FILL || tracker_kind == TOP_FILL_ERR || tracker_kind == TOP_GRANT)) begin
        assume (tracker_way_state == WAY_FP || tracker_way_state == WAY_SU);
        assume (tag_q[set_q3][tracker_op_i.way] == short_tag_t'(tag));
      end
    end
  end

  function automatic logic owned(input way_state_e state);
    return (state == WAY_E) || (state == WAY_M);
  endfunction

  // Ownership gained by grant or by a write to an owned line
  logic [WAYS-1:0] grant_way;
  logic [WAYS-1:0] write_way;

  always_comb begin
    for (int unsigned way = 0; way < WAYS; way++) begin
      grant_way[way] = op_tracker_i && tracker_op_i.allocated &&
          tracker_op_i.way == way_idx_t'(way) &&
          (tracker_kind == TOP_FILL || tracker_kind == TOP_GRANT) &&
          (tracker_op_i.state == GO_E || tracker_op_i.state == GO_M);
      write_way[way] = access_write && state_q3[way] == WAY_E && tag_word[way*TAG_W+:TAG_W] == tag;
    end
  end

  always_comb begin
    if (rst_ni) begin
      // The state presented to resolve is the newest one written
      if (valid_q3) begin
        assert (state_q3 == state_ref_q[set_q3]);
        if (!u_state.newer_hit_q) begin
          assert (u_state.read_state_q == state_ref_q[set_q3]);
        end
      end
      for (int unsigned check_set = 0; check_set < SET_COUNT; check_set++) begin
        if (u_state.write_valid_q && u_state.write_set_q == bank_set_t'(check_set)) begin
          assert (u_state.write_state_q == state_ref_q[check_set]);
        end else begin
          assert (u_state.state_q[check_set] == state_ref_q[check_set]);
        end
        for (int unsigned way = 0; way < WAYS; way++) begin
          assert (state_ref_q[check_set][way] inside {WAY_I, WAY_S, WAY_E, WAY_M, WAY_SU, WAY_FP});
        end
      end
      assert (!u_state.write_valid_q || int'(u_state.write_set_q) < SET_COUNT);
      assert (int'(set_q3) < SET_COUNT);

      // A line is valid in at most one way of its set
      for (int unsigned check_set = 0; check_set < SET_COUNT; check_set++) begin
        for (int unsigned way = 0; way < WAYS; way++) begin
          for (int unsigned other = way + 1; other < WAYS; other++) begin
            assert (!(state_ref_q[check_set][way] != WAY_I &&
                state_ref_q[check_set][other] != WAY_I &&
                tag_q[check_set][way] == tag_q[check_set][other]));
          end
        end
      end

      // Pushed tags stay within the reference store
      if (tag_push_valid) begin
        for (int unsigned way = 0; way < WAYS; way++) begin
          assert (tag_push_word[way*TAG_W+TAG_BITS+:TAG_W-TAG_BITS] == '0);
        end
        assert ((tag_push_way != '0) && ((tag_push_way & (tag_push_way - 1'b1)) == '0));
        assert ((tag_push_tag >> TAG_BITS) == '0);
      end

      // E or M only from a grant of E or M, and M from E only by a write
      if (state_write_valid) begin
        for (int unsigned way = 0; way < WAYS; way++) begin
          if (owned(state_write[way]) && !owned(state_q3[way])) begin
            assert (grant_way[way]);
          end
          if (state_write[way] == WAY_M && state_q3[way] == WAY_E) begin
            assert (write_way[way]);
          end
        end
      end
    end
  end

  // Reachability
  always_comb begin
    if (rst_ni && state_write_valid) begin
      cover (state_q3[1] == WAY_E && state_write[1] == WAY_M);
      cover (state_q3[2] == WAY_SU && state_write[2] == WAY_E);
      cover (state_q3[3] == WAY_FP && state_write[3] == WAY_M);
      cover ($countones(
          {state_ref_q[0][0] != WAY_I, state_ref_q[0][1] != WAY_I,
          state_ref_q[0][2] != WAY_I, state_ref_q[0][3] != WAY_I}
      ) == 4 && tag_push_valid);
    end
  end

endmodule
