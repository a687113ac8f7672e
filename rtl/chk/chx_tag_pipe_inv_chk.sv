// Exclusive ownership invariants of a bank

module chx_tag_pipe_inv_chk
  import chx_pkg::*;
#(
    localparam int unsigned WordWidth = WAYS * TAG_W
) (
    input logic                       clk_i,
    input logic                       rst_ni,
    input logic                       op_valid_i,
    input logic                       op_write_i,
    input logic                       op_tracker_i,
    input trk_op_t                    tracker_op_i,
    input tag_t                       tag,
    input logic       [WordWidth-1:0] tag_word_i,
    input way_state_e [     WAYS-1:0] state_i,
    input logic                       state_write_valid_o,
    input way_state_e [     WAYS-1:0] state_write_o
);

  logic            duplicate;
  logic [WAYS-1:0] gained;
  logic [WAYS-1:0] dirtied;
  logic [WAYS-1:0] granted;
  logic [WAYS-1:0] written;
  logic            access_write;
  logic            tags_read;

  function automatic logic owned(input way_state_e state);
    return (state == WAY_E) || (state == WAY_M);
  endfunction

  // Find two valid ways holding one tag
  always_comb begin
    duplicate = 1'b0;
    for (int unsigned way = 0; way < WAYS; way++) begin
      for (int unsigned other = way + 1; other < WAYS; other++) begin
        if (state_i[way] != WAY_I && state_i[other] != WAY_I &&
            tag_word_i[way*TAG_W+:TAG_W] == tag_word_i[other*TAG_W+:TAG_W]) begin
          duplicate = 1'b1;
        end
      end
    end
  end

  // Fills, grants and error completions skip the tag read, so their tag word is stale
  assign tags_read = !op_tracker_i || tracker_op_i.kind == TOP_REPLAY ||
      tracker_op_i.kind == TOP_SNOOP;

  // Classify each way's change and its cause
  assign access_write = op_write_i || (op_tracker_i && tracker_op_i.kind == TOP_REPLAY &&
      tracker_op_i.primary.is_write);

  always_comb begin
    for (int unsigned way = 0; way < WAYS; way++) begin
      gained[way] = owned(state_write_o[way]) && !owned(state_i[way]);
      dirtied[way] = state_write_o[way] == WAY_M && state_i[way] == WAY_E;
      granted[way] = op_tracker_i && tracker_op_i.allocated &&
          tracker_op_i.way == way_idx_t'(way) &&
          (tracker_op_i.kind == TOP_FILL || tracker_op_i.kind == TOP_GRANT) &&
          (tracker_op_i.state == GO_E || tracker_op_i.state == GO_M);
      written[way] = access_write && state_i[way] == WAY_E && tag_word_i[way*TAG_W+:TAG_W] == tag;
    end
  end

  default clocking @(posedge clk_i);
  endclocking

  default disable iff (!rst_ni);

  // A line is valid in at most one way of its set
  a_line_in_one_way :
  assert property (op_valid_i && tags_read |-> !duplicate);
  c_line_in_one_way :
  cover property (op_valid_i && tags_read && state_i[0] != WAY_I && state_i[WAYS-1] != WAY_I);

  // E or M only from a grant of E or M, and M from E only by a write to the line
  a_owned_by_grant :
  assert property (state_write_valid_o |-> (gained & ~granted) == '0);
  c_owned_by_grant :
  cover property (state_write_valid_o && gained != '0);

  a_dirty_by_write :
  assert property (state_write_valid_o |-> (dirtied & ~written) == '0);
  c_dirty_by_write :
  cover property (state_write_valid_o && dirtied != '0);

endmodule

bind chx_tag_pipe_resolve chx_tag_pipe_inv_chk u_chx_tag_pipe_inv_chk (
    .clk_i              (clk_i),
    .rst_ni             (rst_ni),
    .op_valid_i         (op_valid_i),
    .op_write_i         (op_i.write),
    .op_tracker_i       (op_i.tracker),
    .tracker_op_i       (op_i.tracker_op),
    .tag                (tag),
    .tag_word_i         (tag_word_i),
    .state_i            (state_i),
    .state_write_valid_o(state_write_valid_o),
    .state_write_o      (state_write_o)
);
