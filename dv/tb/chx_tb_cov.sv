// Functional coverage at the ports

module chx_tb_cov
  import chx_pkg::*;
  import chx_tb_pkg::*;
  import chx_model_dpi_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic link_ready_i,

    input logic    axi_aw_valid_i,
    input logic    axi_aw_ready_i,
    input axi_ax_t axi_aw_i,
    input logic    axi_w_valid_i,
    input logic    axi_w_ready_i,
    input axi_w_t  axi_w_i,
    input logic    axi_b_valid_i,
    input logic    axi_b_ready_i,
    input axi_b_t  axi_b_i,
    input logic    axi_ar_valid_i,
    input logic    axi_ar_ready_i,
    input axi_ax_t axi_ar_i,

    input logic      h2d_req_valid_i,
    input h2d_req_t  h2d_req_i,
    input logic      h2d_rsp_valid_i,
    input h2d_rsp_t  h2d_rsp_i,
    input logic      h2d_data_valid_i,
    input h2d_data_t h2d_data_i,
    input logic      d2h_req_valid_i,
    input d2h_req_t  d2h_req_i,

    input apb_req_t apb_req_i,
    input apb_rsp_t apb_rsp_i
);

  // Answer kinds of a request
  localparam int AnswerGoI = 0;
  localparam int AnswerGoS = 1;
  localparam int AnswerGoE = 2;
  localparam int AnswerGoM = 3;
  localparam int AnswerGoErr = 4;
  localparam int AnswerPull = 5;
  localparam int AnswerDrop = 6;
  localparam int AnswerOther = 7;

  // Line phases a snoop can meet
  localparam int PhaseStableI = 0;
  localparam int PhaseStableS = 1;
  localparam int PhaseStableE = 2;
  localparam int PhaseStableM = 3;
  localparam int PhaseRequested = 4;
  localparam int PhaseGranted = 5;
  localparam int PhaseDataFirst = 6;
  localparam int PhaseEvicting = 7;
  localparam int PhaseWriteInv = 8;

  // Grant and data order of a read
  localparam int OrderGrantFirst = 0;
  localparam int OrderDataFirst = 1;
  localparam int OrderSameCycle = 2;

  // Access kinds at the accelerator port
  localparam int AccessRead = 0;
  localparam int AccessWriteFull = 1;
  localparam int AccessWritePartial = 2;

  // Sampled values
  int answer_opcode;
  int answer_kind;
  int snoop_opcode;
  int snoop_phase;
  bit snoop_writes_waiting;
  int order_opcode;
  int order_kind;
  int access_mode;
  int access_kind;
  int violation_kind;

  covergroup request_answer_cg;
    opcode: coverpoint answer_opcode {
      bins rd_shared = {D2H_RD_SHARED};
      bins rd_own = {D2H_RD_OWN};
      bins rd_own_no_data = {D2H_RD_OWN_NO_DATA};
      bins dirty_evict = {D2H_DIRTY_EVICT};
      bins clean_evict = {D2H_CLEAN_EVICT};
      bins clean_evict_no_data = {D2H_CLEAN_EVICT_ND};
      bins wr_inv = {D2H_WR_INV};
    }
    answer: coverpoint answer_kind {
      bins go_i = {AnswerGoI};
      bins go_s = {AnswerGoS};
      bins go_e = {AnswerGoE};
      bins go_m = {AnswerGoM};
      bins go_err = {AnswerGoErr};
      bins write_pull = {AnswerPull};
      bins write_pull_drop = {AnswerDrop};
    }
    opcode_x_answer: cross opcode, answer;
  endgroup

  covergroup snoop_line_cg;
    opcode: coverpoint snoop_opcode {
      bins snp_data = {SNP_DATA};
      bins snp_inv = {SNP_INV};
      bins snp_cur = {SNP_CUR};
      bins unknown = {3};
    }
    phase: coverpoint snoop_phase {
      bins stable_i = {PhaseStableI};
      bins stable_s = {PhaseStableS};
      bins stable_e = {PhaseStableE};
      bins stable_m = {PhaseStableM};
      bins requested = {PhaseRequested};
      bins granted_awaiting_data = {PhaseGranted};
      bins data_awaiting_grant = {PhaseDataFirst};
      bins evicting = {PhaseEvicting};
      bins wr_inv = {PhaseWriteInv};
    }
    writes: coverpoint snoop_writes_waiting {
      bins none = {1'b0};
      bins waiting = {1'b1};
    }
    opcode_x_phase: cross opcode, phase;
    opcode_x_writes: cross opcode, writes;
  endgroup

  covergroup grant_data_order_cg;
    opcode: coverpoint order_opcode {
      bins rd_shared = {D2H_RD_SHARED};
      bins rd_own = {D2H_RD_OWN};
      bins rd_own_no_data = {D2H_RD_OWN_NO_DATA};
    }
    order: coverpoint order_kind {
      bins grant_first = {OrderGrantFirst};
      bins data_first = {OrderDataFirst};
      bins same_cycle = {OrderSameCycle};
    }
    opcode_x_order: cross opcode, order;
  endgroup

  covergroup region_access_cg;
    mode: coverpoint access_mode {
      bins write_back = {MODE_WB};
      bins read_shared_only = {MODE_RSO};
      bins streaming = {MODE_STREAM};
    }
    kind: coverpoint access_kind {
      bins read = {AccessRead};
      bins write_full = {AccessWriteFull};
      bins write_partial = {AccessWritePartial};
    }
    mode_x_kind: cross mode, kind;
  endgroup

  covergroup violation_cg;
    kind: coverpoint violation_kind {
      bins no_entry = {VIO_NO_ENTRY};
      bins bad_grant = {VIO_BAD_GRANT};
      bins no_credit = {VIO_NO_CREDIT};
      bins bad_opcode = {VIO_BAD_OPCODE};
      bins grant_snooped = {VIO_GRANT_SNOOPED};
      bins snoop_conflict = {VIO_SNOOP_CONFLICT};
      bins dirty_discard = {VIO_DIRTY_DISCARD};
    }
  endgroup

  request_answer_cg request_answer = new;
  snoop_line_cg snoop_line = new;
  grant_data_order_cg grant_data_order = new;
  region_access_cg region_access = new;
  violation_cg violation = new;

  // Requests the device has open, by cqid
  typedef struct {
    bit open;
    int opcode;
    longint line;
    bit answered;
    bit data_seen;
    longint answer_cycle;
    longint data_cycle;
  } request_t;

  request_t requests[TRK_ENTRIES];
  int line_request[longint];
  bit line_known[longint];
  int line_writes[longint];
  longint write_lines[2**AXI_ID_W][$];
  axi_burst w_bursts[$];
  int w_beat;

  // Region table as software programmed it
  region_t regions[REGIONS];
  int default_mode;
  logic [31:0] next_base_lo;
  logic [31:0] next_base_hi;
  logic [31:0] next_limit_lo;
  logic [31:0] next_limit_hi;
  logic [31:0] next_mode;
  logic [31:0] cmd_target;
  bit mode_busy;
  int vlog_entries;

  function automatic int mode_of(input longint line);
    for (int i = 0; i < REGIONS; i++)
    if (regions[i].valid && line >= longint'(regions[i].base) &&
        line <= longint'(regions[i].limit))
      return int'(regions[i].mode);
    return default_mode;
  endfunction

  function automatic bit is_read(input int opcode);
    return opcode == D2H_RD_SHARED || opcode == D2H_RD_OWN || opcode == D2H_RD_OWN_NO_DATA;
  endfunction

  function automatic int answer_of(input h2d_rsp_t rsp);
    if (rsp.opcode == H2D_GO_WRITE_PULL) return AnswerPull;
    if (rsp.opcode == H2D_GO_WRITE_DROP) return AnswerDrop;
    if (rsp.opcode != H2D_GO || rsp.state > GO_ERR) return AnswerOther;
    return int'(rsp.state);
  endfunction

  // Lines of a burst as the port splits it
  function automatic void burst_lines(input axi_burst burst, ref longint lines[$]);
    longint line;
    for (int unsigned beat = 0; beat <= burst.len; beat++) begin
      line = longint'(burst.beat_addr(beat) >> LINE_OFFSET_W);
      if (lines.size() == 0 || lines[$] != line) lines.push_back(line);
      if (burst.expect_error) break;
    end
  endfunction

  // Phase of a line when a snoop reaches it
  function automatic int phase_of(input longint line);
    request_t request;
    int view;
    if (line_request.exists(line)) begin
      request = requests[line_request[line]];
      if (request.opcode == D2H_WR_INV) return PhaseWriteInv;
      if (!is_read(request.opcode)) return PhaseEvicting;
      if (request.answered) return PhaseGranted;
      if (request.data_seen) return PhaseDataFirst;
      return PhaseRequested;
    end
    if (!line_known.exists(line)) return PhaseStableI;
    view = int'(chx_model_stat("line_view", int'(line)));
    return view == 3 ? PhaseStableM : view == 2 ? PhaseStableE : view == 1 ? PhaseStableS :
        PhaseStableI;
  endfunction

  task automatic forget_all();
    foreach (requests[i]) requests[i].open = 1'b0;
    line_request.delete();
    line_writes.delete();
    foreach (write_lines[i]) write_lines[i].delete();
    w_bursts.delete();
    w_beat = 0;
  endtask

  task automatic close_request(input int cqid);
    if (line_request.exists(requests[cqid].line) && line_request[requests[cqid].line] == cqid)
      line_request.delete(requests[cqid].line);
    requests[cqid].open = 1'b0;
  endtask

  task automatic sample_order(input int cqid);
    request_t request = requests[cqid];
    order_opcode = request.opcode;
    order_kind = request.answer_cycle == request.data_cycle ? OrderSameCycle :
        request.answer_cycle < request.data_cycle ? OrderGrantFirst : OrderDataFirst;
    grant_data_order.sample();
  endtask

  // Region table writes over APB
  task automatic apb_write(input logic [APB_ADDR_W-1:0] addr, input logic [31:0] data);
    case (addr)
      REG_NEXT_BASE_LO: next_base_lo = data;
      REG_NEXT_BASE_HI: next_base_hi = data;
      REG_NEXT_LIMIT_LO: next_limit_lo = data;
      REG_NEXT_LIMIT_HI: next_limit_hi = data;
      REG_NEXT_MODE: next_mode = data;
      REG_CMD_TARGET: cmd_target = data;
      REG_VLOG_POP: if (data[0] && vlog_entries > 0) vlog_entries--;
      REG_CMD:
      if (data[0] && !mode_busy) begin
        mode_busy = 1'b1;
        if (cmd_target[4]) default_mode = int'(next_mode[1:0]);
        else begin
          regions[cmd_target[3:0]].valid = next_mode[2];
          regions[cmd_target[3:0]].mode = region_mode_e'(next_mode[1:0]);
          regions[cmd_target[3:0]].base = line_addr_t'({next_base_hi[13:0], next_base_lo[31:6]});
          regions[cmd_target[3:0]].limit =
              line_addr_t'({next_limit_hi[13:0], next_limit_lo[31:6]});
        end
      end
      default: ;
    endcase
  endtask

  // Violation log and command state read over APB
  task automatic apb_read(input logic [APB_ADDR_W-1:0] addr, input logic [31:0] data);
    case (addr)
      REG_STATUS: if (!data[1]) mode_busy = 1'b0;
      REG_IRQ_STATUS: if (data[1]) mode_busy = 1'b0;
      REG_VLOG_COUNT: vlog_entries = int'(data);
      REG_VLOG_INFO:
      if (vlog_entries > 0) begin
        violation_kind = int'(data[2:0]);
        violation.sample();
      end
      default: ;
    endcase
  endtask

  // Sample on the falling edge, where every port is settled and the model
  // has taken the previous rising edge, so the result does not depend on the
  // order of the rising-edge processes
  always @(negedge clk_i) begin
    if (!rst_ni) begin
      forget_all();
      foreach (regions[i]) regions[i] = '0;
      default_mode = MODE_WB;
      mode_busy = 1'b0;
      vlog_entries = 0;
    end else begin
      if (link_ready_i !== 1'b1) foreach (requests[i]) requests[i].open = 1'b0;
      if (link_ready_i !== 1'b1) line_request.delete();

      // Registers
      if (apb_req_i.psel && apb_req_i.penable && apb_rsp_i.pready === 1'b1 && !apb_rsp_i.pslverr)
      begin
        if (apb_req_i.pwrite) apb_write(apb_req_i.paddr, apb_req_i.pwdata);
        else apb_read(apb_req_i.paddr, apb_rsp_i.prdata);
      end

      // Accelerator accesses by the mode of their first line
      if (axi_ar_valid_i && axi_ar_ready_i === 1'b1) begin
        access_mode = mode_of(longint'(axi_ar_i.addr >> LINE_OFFSET_W));
        access_kind = AccessRead;
        region_access.sample();
      end
      if (axi_aw_valid_i && axi_aw_ready_i === 1'b1) begin
        automatic longint lines[$];
        automatic axi_burst burst = new(
            1'b1, axi_aw_i.id, axi_aw_i.addr, int'(axi_aw_i.len), int'(axi_aw_i.size), axi_aw_i.burst
        );
        burst_lines(burst, lines);
        foreach (lines[i]) begin
          line_writes[lines[i]] = line_writes.exists(lines[i]) ? line_writes[lines[i]] + 1 : 1;
          write_lines[axi_aw_i.id].push_back(lines[i]);
        end
        write_lines[axi_aw_i.id].push_back(-1);
        w_bursts.push_back(burst);
      end
      if (axi_w_valid_i && axi_w_ready_i === 1'b1 && w_bursts.size() != 0) begin
        automatic axi_burst burst = w_bursts[0];
        access_mode = mode_of(longint'(burst.beat_addr(w_beat) >> LINE_OFFSET_W));
        access_kind = burst.size == 6 && &axi_w_i.strb ? AccessWriteFull : AccessWritePartial;
        if (!burst.expect_error) region_access.sample();
        w_beat++;
        if (axi_w_i.last) begin
          void'(w_bursts.pop_front());
          w_beat = 0;
        end
      end
      if (axi_b_valid_i && axi_b_ready_i === 1'b1) begin
        while (write_lines[axi_b_i.id].size() != 0) begin
          automatic longint line = write_lines[axi_b_i.id].pop_front();
          if (line < 0) break;
          if (line_writes.exists(line)) begin
            line_writes[line] = line_writes[line] - 1;
            if (line_writes[line] == 0) line_writes.delete(line);
          end
        end
      end

      // Device requests
      if (d2h_req_valid_i === 1'b1) begin
        automatic int cqid = int'(d2h_req_i.cqid);
        if (requests[cqid].open) close_request(cqid);
        requests[cqid] = '{1'b1, int'(d2h_req_i.opcode), longint'(d2h_req_i.line), 1'b0, 1'b0, 0, 0};
        line_request[longint'(d2h_req_i.line)] = cqid;
        line_known[longint'(d2h_req_i.line)] = 1'b1;
      end

      // Host answers, taken before a snoop of the same cycle
      if (h2d_rsp_valid_i && link_ready_i && requests[h2d_rsp_i.cqid].open &&
          !requests[h2d_rsp_i.cqid].answered) begin
        automatic int cqid = int'(h2d_rsp_i.cqid);
        answer_opcode = requests[cqid].opcode;
        answer_kind = answer_of(h2d_rsp_i);
        request_answer.sample();
        requests[cqid].answered = 1'b1;
        requests[cqid].answer_cycle = cycle;
        if (!is_read(requests[cqid].opcode)) close_request(cqid);
        else if (requests[cqid].data_seen) begin
          sample_order(cqid);
          close_request(cqid);
        end else if (requests[cqid].opcode == D2H_RD_OWN_NO_DATA &&
                     line_request.exists(requests[cqid].line)) begin
          line_request.delete(requests[cqid].line);
        end
      end
      if (h2d_data_valid_i && link_ready_i && requests[h2d_data_i.cqid].open &&
          is_read(requests[h2d_data_i.cqid].opcode) && !requests[h2d_data_i.cqid].data_seen) begin
        automatic int cqid = int'(h2d_data_i.cqid);
        requests[cqid].data_seen = 1'b1;
        requests[cqid].data_cycle = cycle;
        if (requests[cqid].answered) begin
          sample_order(cqid);
          close_request(cqid);
        end
      end

      // Snoops against the line's phase
      if (h2d_req_valid_i && link_ready_i) begin
        snoop_opcode = int'(h2d_req_i.opcode);
        snoop_phase = phase_of(longint'(h2d_req_i.line));
        snoop_writes_waiting = line_writes.exists(longint'(h2d_req_i.line));
        snoop_line.sample();
      end
    end
  end

endmodule
