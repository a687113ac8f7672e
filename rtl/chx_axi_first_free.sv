// Lowest set bit in two levels

module chx_axi_first_free #(
    parameter  int unsigned N          = 64,
    parameter  int unsigned GROUP      = 8,
    localparam int unsigned IndexWidth = $clog2(N)
) (
    input  logic [         N-1:0] in_i,
    output logic                  found_o,
    output logic [IndexWidth-1:0] index_o,
    output logic [         N-1:0] onehot_o
);

  localparam int unsigned Groups = N / GROUP;
  localparam int unsigned MemberWidth = $clog2(GROUP);
  localparam int unsigned GroupWidth = $clog2(Groups);

  logic [Groups-1:0] group_request;
  logic [Groups-1:0] group_onehot;
  logic [GroupWidth-1:0] group_index;
  logic [MemberWidth-1:0][Groups-1:0] member_index;
  logic [MemberWidth-1:0] member;

  // Search every group and the groups at once
  for (genvar group = 0; group < Groups; group++) begin : gen_group
    logic unused_found;
    logic [GROUP-1:0] onehot;
    logic [MemberWidth-1:0] index;

    assign group_request[group] = |in_i[group*GROUP+:GROUP];

    chx_find_first #(
        .N(GROUP)
    ) u_member_first (
        .in_i    (in_i[group*GROUP+:GROUP]),
        .found_o (unused_found),
        .index_o (index),
        .onehot_o(onehot)
    );

    assign onehot_o[group*GROUP+:GROUP] = group_onehot[group] ? onehot : '0;

    for (genvar bit_index = 0; bit_index < MemberWidth; bit_index++) begin : gen_bit
      assign member_index[bit_index][group] = index[bit_index];
    end
  end

  chx_find_first #(
      .N(Groups)
  ) u_group_first (
      .in_i    (group_request),
      .found_o (found_o),
      .index_o (group_index),
      .onehot_o(group_onehot)
  );

  // Pick the member index of the first group
  for (genvar bit_index = 0; bit_index < MemberWidth; bit_index++) begin : gen_member
    assign member[bit_index] = |(member_index[bit_index] & group_onehot);
  end

  assign index_o = {group_index, member};

endmodule
