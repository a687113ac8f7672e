// Tracker CAM view and one entry a line

module chx_tracker_cam_props
  import chx_pkg::*;
#(
    parameter int unsigned ENTRIES = 4,
    parameter int unsigned TAG_W = 2,
    localparam int unsigned IndexWidth = $clog2(ENTRIES)
) (
    input logic                  clk_i,
    input logic                  rst_ni,
    input logic                  lookup_valid_i,
    input logic [     TAG_W-1:0] lookup_tag_i,
    input logic                  create_i,
    input logic                  create_wait_i,
    input logic [IndexWidth-1:0] create_idx_i,
    input logic                  evict_i,
    input logic [     TAG_W-1:0] evict_tag_i,
    input logic [IndexWidth-1:0] evict_idx_i,
    input logic [   ENTRIES-1:0] free_i
);

  localparam int unsigned Bank = 0;

  typedef logic [TAG_W-1:0] tag_t;

  function automatic line_addr_t tag_line(input tag_t tag);
    return line_addr_t'({tag, 1'(Bank)});
  endfunction

  // Entry table as the entries keep it
  logic     [ENTRIES-1:0] entry_valid_q;
  tag_t     [ENTRIES-1:0] entry_tag_q;
  line_addr_t [ENTRIES-1:0] entry_line;
  trk_match_t             match;
  logic     [ENTRIES-1:0] hold;

  // Resolve result register and the lookup in resolve
  rsv_trk_t               result_q;
  rsv_trk_t               result_d;
  logic                   resolve_valid_q;
  tag_t                   resolve_tag_q;
  logic                   bypass_hit;
  logic                   seen_hit;
  logic     [ENTRIES-1:0] created;
  logic     [ENTRIES-1:0] line_live;

  always_comb begin
    for (int unsigned entry = 0; entry < ENTRIES; entry++) begin
      entry_line[entry] = tag_line(entry_tag_q[entry]);
    end
  end

  chx_tracker_cam #(
      .ENTRIES(ENTRIES),
      .BANK   (Bank)
  ) dut (
      .clk_i                  (clk_i),
      .rst_ni                 (rst_ni),
      .lookup_valid_i         (lookup_valid_i),
      .lookup_line_i          (tag_line(lookup_tag_i)),
      .result_i               (result_q),
      .entry_valid_i          (entry_valid_q),
      .entry_line_i           (entry_line),
      .entry_kind_i           ('0),
      .entry_granted_i        ('0),
      .entry_grant_state_i    ('0),
      .entry_data_here_i      ('0),
      .entry_allocated_i      ('0),
      .entry_way_i            ('0),
      .entry_vb_valid_i       ('0),
      .entry_vb_idx_i         ('0),
      .entry_writes_waiting_i ('0),
      .entry_writes_single_i  ('0),
      .entry_completion_done_i('0),
      .entry_snoop_queued_i   ('0),
      .entry_mode_i           ('0),
      .match_o                (match),
      .hold_o                 (hold)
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

  // Entries that the result now in the register creates, as the entries apply it
  always_comb begin
    created = '0;
    if (result_q.request_valid) begin
      created[result_q.request_idx[IndexWidth-1:0]] = 1'b1;
    end
    if (result_q.wait_valid) begin
      created[result_q.wait_idx[IndexWidth-1:0]] = 1'b1;
    end
    if (result_q.evict_valid) begin
      created[result_q.evict_idx[IndexWidth-1:0]] = 1'b1;
    end
  end

  // Apply each result at the end of s4; an entry that the CAM holds is not freed
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      entry_valid_q <= '0;
      entry_tag_q   <= '0;
    end else begin
      for (int unsigned entry = 0; entry < ENTRIES; entry++) begin
        if (result_q.request_valid && (result_q.request_idx == trk_idx_t'(entry))) begin
          entry_valid_q[entry] <= 1'b1;
          entry_tag_q[entry]   <= result_q.request_line[TAG_W:1];
        end else if (result_q.wait_valid && (result_q.wait_idx == trk_idx_t'(entry))) begin
          entry_valid_q[entry] <= 1'b1;
          entry_tag_q[entry]   <= result_q.wait_line[TAG_W:1];
        end else if (result_q.evict_valid && (result_q.evict_idx == trk_idx_t'(entry))) begin
          entry_valid_q[entry] <= 1'b1;
          entry_tag_q[entry]   <= result_q.evict_line[TAG_W:1];
        end else if (free_i[entry] && !hold[entry]) begin
          entry_valid_q[entry] <= 1'b0;
        end
      end
    end
  end

  // Resolve sees the CAM result with the register's own result applied to it
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      resolve_valid_q <= 1'b0;
      resolve_tag_q   <= '0;
    end else begin
      resolve_valid_q <= lookup_valid_i;
      resolve_tag_q   <= lookup_tag_i;
    end
  end

  assign bypass_hit = (result_q.request_valid && (result_q.request_line == tag_line(resolve_tag_q))) ||
      (result_q.wait_valid && (result_q.wait_line == tag_line(resolve_tag_q))) ||
      (result_q.evict_valid && (result_q.evict_line == tag_line(resolve_tag_q)));
  assign seen_hit = match.hit || bypass_hit;

  // Entries live now on the resolved line
  always_comb begin
    for (int unsigned entry = 0; entry < ENTRIES; entry++) begin
      line_live[entry] = entry_valid_q[entry] && (entry_tag_q[entry] == resolve_tag_q);
    end
  end

  // A miss creates a request or a waiting entry on the reserved entry, and may evict a victim
  always_comb begin
    result_d = '0;
    if (resolve_valid_q && !seen_hit && create_i) begin
      if (create_wait_i) begin
        result_d.wait_valid = 1'b1;
        result_d.wait_idx   = trk_idx_t'(create_idx_i);
        result_d.wait_line  = tag_line(resolve_tag_q);
      end else begin
        result_d.request_valid = 1'b1;
        result_d.request_idx   = trk_idx_t'(create_idx_i);
        result_d.request_line  = tag_line(resolve_tag_q);
      end
    end
    if (evict_i) begin
      result_d.evict_valid = 1'b1;
      result_d.evict_idx   = trk_idx_t'(evict_idx_i);
      result_d.evict_line  = tag_line(evict_tag_i);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      result_q <= '0;
    end else begin
      result_q <= result_d;
    end
  end

  // The offered entries are free and distinct, and a victim line has no live entry
  always_comb begin
    if (rst_ni && create_i) begin
      assume (!entry_valid_q[create_idx_i] && !created[create_idx_i]);
    end
    if (rst_ni && evict_i) begin
      assume (!entry_valid_q[evict_idx_i] && !created[evict_idx_i]);
      assume (!(create_i && (evict_idx_i == create_idx_i)));
      assume (!(resolve_valid_q && (evict_tag_i == resolve_tag_q)));
      for (int unsigned entry = 0; entry < ENTRIES; entry++) begin
        assume (!(entry_valid_q[entry] && (entry_tag_q[entry] == evict_tag_i)));
      end
      assume (!(result_q.request_valid && (result_q.request_line == tag_line(evict_tag_i))));
      assume (!(result_q.wait_valid && (result_q.wait_line == tag_line(evict_tag_i))));
      assume (!(result_q.evict_valid && (result_q.evict_line == tag_line(evict_tag_i))));
    end
  end

  // Properties
  always_comb begin
    if (rst_ni) begin
      // At most one live entry a line
      for (int unsigned first = 0; first < ENTRIES; first++) begin
        for (int unsigned second = first + 1; second < ENTRIES; second++) begin
          assert (!(entry_valid_q[first] && entry_valid_q[second] &&
                    (entry_tag_q[first] == entry_tag_q[second])));
        end
      end

      // The match in resolve names exactly the live entries of the line, and holds them
      assert (match.hit == (resolve_valid_q && (|line_live)));
      if (resolve_valid_q) begin
        assert (dut.hit_vector == line_live);
        for (int unsigned entry = 0; entry < ENTRIES; entry++) begin
          if (line_live[entry]) begin
            assert (match.idx == trk_idx_t'(entry));
            assert (hold[entry]);
          end
        end
      end
    end
  end

  // Reach a request beside an eviction, a bypassed hit and a held entry
  always_comb begin
    if (rst_ni) begin
      cover (result_q.request_valid && result_q.evict_valid && (entry_valid_q != '0));
      cover (resolve_valid_q && bypass_hit && !match.hit);
      cover (resolve_valid_q && match.hit && free_i[match.idx[IndexWidth-1:0]]);
      cover (&entry_valid_q);
    end
  end

endmodule
