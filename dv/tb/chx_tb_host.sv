// Host driver for the six credited channels

module chx_tb_host
  import chx_pkg::*;
  import chx_tb_pkg::*;
  import chx_model_dpi_pkg::*;
#(
    parameter int unsigned D2H_REQ_SLOTS  = 16,
    parameter int unsigned D2H_RSP_SLOTS  = 32,
    parameter int unsigned D2H_DATA_SLOTS = 16
) (
    input logic clk_i,
    input logic rst_ni,

    output logic      h2d_req_valid_o,
    output h2d_req_t  h2d_req_o,
    input  credit_t   h2d_req_credit_i,
    output logic      h2d_rsp_valid_o,
    output h2d_rsp_t  h2d_rsp_o,
    input  credit_t   h2d_rsp_credit_i,
    output logic      h2d_data_valid_o,
    output h2d_data_t h2d_data_o,
    input  credit_t   h2d_data_credit_i,

    input  logic      d2h_req_valid_i,
    input  d2h_req_t  d2h_req_i,
    output credit_t   d2h_req_credit_o,
    input  logic      d2h_rsp_valid_i,
    input  d2h_rsp_t  d2h_rsp_i,
    output credit_t   d2h_rsp_credit_o,
    input  logic      d2h_data_valid_i,
    input  d2h_data_t d2h_data_i,
    output credit_t   d2h_data_credit_o,
    input  logic      link_ready_i
);

  // Pacing, set by the test
  int send_percent = 100;
  int credit_return_percent = 100;
  bit model_running;

  // Hooks for directed tests: hold an H2D channel, send raw messages ahead of
  // the model's (with or without a credit), delay the first D2H credits
  bit hold[3];
  h2d_req_t inject_req[$];
  h2d_rsp_t inject_rsp[$];
  h2d_data_t inject_data[$];
  bit inject_without_credit;
  int first_credit_delay;
  longint first_credit_cycle;
  longint first_d2h_cycle;

  // A held D2H channel returns only the credits the test releases
  bit hold_credit[3];
  int credit_release[3];

  // Snoops the test sends itself: their responses and data stay here
  bit local_uqid[256];
  d2h_rsp_t local_rsp[$];
  longint local_rsp_cycle[$];
  d2h_data_t local_data[$];
  longint local_data_cycle[$];

  // Credits the device returned, per H2D channel
  int h2d_credits[3];
  int h2d_limit[3];

  // Credits given to the device and credits still to return, per D2H channel
  int d2h_given[3];
  int d2h_owed[3];
  int d2h_slots[3];

  bit link_up_q;
  bit unknown_seen;
  longint link_up_cycle;
  longint h2d_sent[3];
  longint d2h_seen[3];
  longint link_ups;

  // Port statistics: D2H requests and responses by opcode, grants by state
  longint d2h_req_count[16];
  longint d2h_rsp_count[8];
  longint h2d_go_count[8];
  longint h2d_pull_count;
  longint h2d_drop_count;

  // Snoop latency at the ports, acceptance to response departure
  longint snoop_accept_cycle[256];
  bit snoop_open[256];
  int snoops_open;
  longint snoop_latency_max;
  longint snoop_latency_sum;
  longint snoop_latency_count;
  longint rsp_credit_starved_cycles;
  longint link_up_credit[3];

  // Host answer time, from a request leaving the device to each grant or data message for it.
  // The longest answer seen is the L of the access completion bound.
  longint answer_request_cycle[1<<CQID_W];
  bit answer_go_owed[1<<CQID_W];
  bit answer_data_owed[1<<CQID_W];
  bit answer_data_late[1<<CQID_W];
  bit answer_upgrade[1<<CQID_W];
  bit answer_write_owed[1<<CQID_W];
  longint answer_latency_max;
  longint answer_count;

  // Credit gaps: the longest run of cycles without a credit while the device has something to
  // send, the C of the bound. The device's queue is not seen, so a request is taken to have
  // waited through every cycle without a request credit since the request before it, and data
  // is owed from a write-pull or a forwarding snoop response until it leaves.
  longint credit_gap_max;
  longint request_gap;
  longint data_gap;
  int snoop_data_owed;
  bit snoop_data_early[256];
  function automatic longint answer_oldest_open();
    longint oldest = -1;
    for (int cq = 0; cq < (1 << CQID_W); cq++)
    if ((answer_go_owed[cq] || answer_data_owed[cq]) &&
        (oldest < 0 || answer_request_cycle[cq] < oldest))
      oldest = answer_request_cycle[cq];
    return oldest;
  endfunction

  task automatic answer_clear();
    foreach (answer_go_owed[cq]) begin
      answer_go_owed[cq] = 1'b0;
      answer_data_owed[cq] = 1'b0;
      answer_data_late[cq] = 1'b0;
      answer_write_owed[cq] = 1'b0;
    end
    request_gap = 0;
    data_gap = 0;
    snoop_data_owed = 0;
    foreach (snoop_data_early[uqid]) snoop_data_early[uqid] = 1'b0;
  endtask

  task automatic answer_take(input int cq, input bit is_data);
    longint latency = cycle - answer_request_cycle[cq];
    if (is_data ? !(answer_data_owed[cq] || answer_data_late[cq]) : !answer_go_owed[cq]) return;
    if (is_data) begin
      answer_data_owed[cq] = 1'b0;
      answer_data_late[cq] = 1'b0;
    end else answer_go_owed[cq] = 1'b0;
    answer_count++;
    if (latency > answer_latency_max) answer_latency_max = latency;
  endtask

  task automatic clear_snoop_latency();
    snoop_latency_max = 0;
    snoop_latency_sum = 0;
    snoop_latency_count = 0;
    rsp_credit_starved_cycles = 0;
  endtask

  initial begin
    h2d_limit[0] = H2D_REQ_CREDITS;
    h2d_limit[1] = H2D_RSP_CREDITS;
    h2d_limit[2] = H2D_DATA_CREDITS;
    d2h_slots[0] = D2H_REQ_SLOTS;
    d2h_slots[1] = D2H_RSP_SLOTS;
    d2h_slots[2] = D2H_DATA_SLOTS;
    void'($value$plusargs("d2h_req_credits=%d", d2h_slots[0]));
    void'($value$plusargs("d2h_rsp_credits=%d", d2h_slots[1]));
    void'($value$plusargs("d2h_data_credits=%d", d2h_slots[2]));
  end

  function automatic int model_req_opcode(input d2h_req_opcode_e opcode);
    case (opcode)
      D2H_RD_SHARED:      return MREQ_RDSHARED;
      D2H_RD_OWN:         return MREQ_RDOWN;
      D2H_RD_OWN_NO_DATA: return MREQ_RDOWNNODATA;
      D2H_DIRTY_EVICT:    return MREQ_DIRTYEVICT;
      D2H_CLEAN_EVICT:    return MREQ_CLEANEVICT;
      D2H_CLEAN_EVICT_ND: return MREQ_CLEANEVICTNODATA;
      D2H_WR_INV:         return MREQ_WRINV;
      default:            return -1;
    endcase
  endfunction

  function automatic int model_rsp_opcode(input d2h_rsp_opcode_e opcode);
    case (opcode)
      RSP_I_HIT_I:  return 0;
      RSP_V_HIT_V:  return 1;
      RSP_I_HIT_SE: return 2;
      RSP_S_HIT_SE: return 3;
      RSP_S_FWD_M:  return 4;
      RSP_I_FWD_M:  return 5;
      RSP_V_FWD_V:  return 6;
      default:      return -1;
    endcase
  endfunction

  // Take one D2H message into the model
  task automatic take_d2h(input int channel);
    d2h_seen[channel]++;
    if (!link_up_q)
      tb_error($sformatf("device sent on D2H channel %0d with the link down", channel));
    d2h_given[channel]--;
    if (d2h_given[channel] < 0)
      tb_error($sformatf("device sent on D2H channel %0d without credit", channel));
    d2h_owed[channel]++;
  endtask

  always @(posedge clk_i or negedge rst_ni) begin
    int opcode, state, tag, host_tag;
    longint addr;
    bit [511:0] data;
    bit injected[3];

    if (!rst_ni) begin
      h2d_req_valid_o <= 1'b0;
      h2d_rsp_valid_o <= 1'b0;
      h2d_data_valid_o <= 1'b0;
      h2d_req_o <= '0;
      h2d_rsp_o <= '0;
      h2d_data_o <= '0;
      d2h_req_credit_o <= '0;
      d2h_rsp_credit_o <= '0;
      d2h_data_credit_o <= '0;
      if (link_up_q && model_running) chx_model_reset(cycle);
      link_up_q <= 1'b0;
      for (int c = 0; c < 3; c++) begin
        h2d_credits[c] = 0;
        d2h_given[c] = 0;
        d2h_owed[c] = 0;
      end
      foreach (snoop_open[i]) snoop_open[i] = 1'b0;
      snoops_open = 0;
      answer_clear();
    end else begin
      // Link state
      if (link_ready_i !== 1'b1 && link_ready_i !== 1'b0 && !unknown_seen) begin
        unknown_seen = 1'b1;
        tb_error("link_ready_o is unknown out of reset");
      end
      if (link_up_q && !link_ready_i) begin
        tb_info("link went down, host abandons the device's transactions");
        if (model_running) chx_model_reset(cycle);
        for (int c = 0; c < 3; c++) begin
          h2d_credits[c] = 0;
          d2h_given[c] = 0;
          d2h_owed[c] = 0;
        end
        foreach (snoop_open[i]) snoop_open[i] = 1'b0;
        snoops_open = 0;
        answer_clear();
      end
      if (!link_up_q && link_ready_i) begin
        link_up_cycle = cycle;
        link_ups++;
        first_credit_cycle = -1;
        first_d2h_cycle = -1;
        link_up_credit[0] = longint'(h2d_req_credit_i);
        link_up_credit[1] = longint'(h2d_rsp_credit_i);
        link_up_credit[2] = longint'(h2d_data_credit_i);
        for (int c = 0; c < 3; c++) d2h_owed[c] = d2h_slots[c];
      end
      link_up_q <= link_ready_i;

      // Responses close their snoop's latency window
      if (d2h_rsp_valid_i === 1'b1 && snoop_open[d2h_rsp_i.uqid]) begin
        automatic longint latency = cycle - snoop_accept_cycle[d2h_rsp_i.uqid];
        snoop_open[d2h_rsp_i.uqid] = 1'b0;
        snoops_open--;
        snoop_latency_count++;
        snoop_latency_sum += latency;
        if (latency > snoop_latency_max) snoop_latency_max = latency;
      end
      if (h2d_req_valid_o && link_up_q) begin
        if (!snoop_open[h2d_req_o.uqid]) snoops_open++;
        snoop_open[h2d_req_o.uqid] = 1'b1;
        snoop_accept_cycle[h2d_req_o.uqid] = cycle;
      end
      if (snoops_open > 0 && d2h_given[1] <= 0) rsp_credit_starved_cycles++;

      // Open and close host answers. An upgrade granted E may still get data, when a snoop
      // took its shared copy first, so its data stays owed until the next request on the tag.
      if (d2h_req_valid_i === 1'b1) begin
        automatic int cq = int'(d2h_req_i.cqid);
        answer_request_cycle[cq] = cycle;
        answer_write_owed[cq] = 1'b0;
        answer_go_owed[cq] = 1'b1;
        answer_data_owed[cq] = d2h_req_i.opcode inside {D2H_RD_SHARED, D2H_RD_OWN};
        answer_data_late[cq] = 1'b0;
        answer_upgrade[cq] = d2h_req_i.opcode == D2H_RD_OWN_NO_DATA;
        if (request_gap > credit_gap_max) credit_gap_max = request_gap;
        request_gap = 0;
      end
      if (h2d_rsp_valid_o && link_up_q) begin
        automatic int cq = int'(h2d_rsp_o.cqid);
        if (answer_go_owed[cq] && answer_upgrade[cq] && h2d_rsp_o.opcode == H2D_GO &&
            h2d_rsp_o.state == GO_E)
          answer_data_late[cq] = 1'b1;
        if (answer_go_owed[cq] && h2d_rsp_o.opcode != H2D_GO) answer_write_owed[cq] = 1'b1;
        answer_take(cq, 1'b0);
      end
      if (h2d_data_valid_o && link_up_q) answer_take(int'(h2d_data_o.cqid), 1'b1);

      // Credit gaps
      if (d2h_rsp_valid_i === 1'b1 && d2h_rsp_i.opcode inside {RSP_S_FWD_M, RSP_I_FWD_M, RSP_V_FWD_V})
      begin
        if (snoop_data_early[d2h_rsp_i.uqid]) snoop_data_early[d2h_rsp_i.uqid] = 1'b0;
        else snoop_data_owed++;
      end
      if (d2h_data_valid_i === 1'b1 && d2h_data_i.is_snoop) begin
        if (snoop_data_owed > 0) snoop_data_owed--;
        else snoop_data_early[d2h_data_i.tag] = 1'b1;
      end
      if (d2h_data_valid_i === 1'b1 && !d2h_data_i.is_snoop)
        answer_write_owed[d2h_data_i.tag[CQID_W-1:0]] = 1'b0;
      if (link_up_q && d2h_given[0] <= 0) request_gap++;
      if (link_up_q && d2h_given[2] <= 0 && (snoop_data_owed > 0 || answer_write_owed.or() != 0))
        data_gap++;
      else data_gap = 0;
      if (data_gap > credit_gap_max) credit_gap_max = data_gap;

      // Count messages by kind
      if (d2h_req_valid_i === 1'b1) d2h_req_count[d2h_req_i.opcode]++;
      if (d2h_rsp_valid_i === 1'b1) d2h_rsp_count[d2h_rsp_i.opcode]++;
      if (h2d_rsp_valid_o && link_up_q) begin
        if (h2d_rsp_o.opcode == H2D_GO) h2d_go_count[h2d_rsp_o.state]++;
        else if (h2d_rsp_o.opcode == H2D_GO_WRITE_PULL) h2d_pull_count++;
        else h2d_drop_count++;
      end
      if ((d2h_req_valid_i === 1'b1 || d2h_rsp_valid_i === 1'b1 || d2h_data_valid_i === 1'b1) &&
          first_d2h_cycle < 0)
        first_d2h_cycle = cycle;

      // D2H messages into the model
      if ((d2h_req_valid_i === 1'bx || d2h_rsp_valid_i === 1'bx || d2h_data_valid_i === 1'bx) &&
          !unknown_seen) begin
        unknown_seen = 1'b1;
        tb_error($sformatf(
                 "D2H valid unknown out of reset (req %b rsp %b data %b)",
                 d2h_req_valid_i,
                 d2h_rsp_valid_i,
                 d2h_data_valid_i
                 ));
      end
      if (d2h_req_valid_i === 1'b1) begin
        take_d2h(0);
        if (model_req_opcode(d2h_req_i.opcode) < 0)
          tb_error($sformatf("D2H request with unknown opcode %0d", d2h_req_i.opcode));
        else
          chx_model_d2h_req(cycle, model_req_opcode(d2h_req_i.opcode), longint'(d2h_req_i.line),
                            int'(d2h_req_i.cqid));
      end
      if (d2h_rsp_valid_i === 1'b1 && local_uqid[d2h_rsp_i.uqid]) begin
        take_d2h(1);
        local_rsp.push_back(d2h_rsp_i);
        local_rsp_cycle.push_back(cycle);
      end else if (d2h_rsp_valid_i === 1'b1) begin
        take_d2h(1);
        if (model_rsp_opcode(d2h_rsp_i.opcode) < 0)
          tb_error($sformatf("D2H response with unknown opcode %0d", d2h_rsp_i.opcode));
        else chx_model_d2h_rsp(cycle, model_rsp_opcode(d2h_rsp_i.opcode), int'(d2h_rsp_i.uqid));
      end
      if (d2h_data_valid_i === 1'b1 && d2h_data_i.is_snoop && local_uqid[d2h_data_i.tag]) begin
        take_d2h(2);
        local_data.push_back(d2h_data_i);
        local_data_cycle.push_back(cycle);
      end else if (d2h_data_valid_i === 1'b1) begin
        take_d2h(2);
        chx_model_d2h_data(cycle, int'(d2h_data_i.tag), int'(d2h_data_i.is_snoop),
                           int'(d2h_data_i.bogus), longint'(d2h_data_i.mask), d2h_data_i.data);
      end

      // Credits the device returns
      if (link_ready_i) begin
        h2d_credits[0] += int'(h2d_req_credit_i);
        h2d_credits[1] += int'(h2d_rsp_credit_i);
        h2d_credits[2] += int'(h2d_data_credit_i);
        for (int c = 0; c < 3; c++)
        if (h2d_credits[c] > h2d_limit[c])
          tb_error($sformatf(
                   "device returned more H2D credits than channel %0d has (%0d of %0d)",
                   c,
                   h2d_credits[c],
                   h2d_limit[c]
                   ));
      end else if (h2d_req_credit_i != 0 || h2d_rsp_credit_i != 0 || h2d_data_credit_i != 0) begin
        tb_error("device returned H2D credits with the link down");
      end

      if (model_running) chx_model_tick(cycle);

      // H2D messages: grants first, so a snoop may go with the grant it follows
      h2d_rsp_valid_o  <= 1'b0;
      h2d_data_valid_o <= 1'b0;
      h2d_req_valid_o  <= 1'b0;
      injected = '{default: 1'b0};
      if (link_ready_i && link_up_q && inject_rsp.size() != 0 &&
          (h2d_credits[1] > 0 || inject_without_credit)) begin
        if (!inject_without_credit) h2d_credits[1]--;
        h2d_sent[1]++;
        h2d_rsp_valid_o <= 1'b1;
        h2d_rsp_o <= inject_rsp.pop_front();
        injected[1] = 1'b1;
      end
      if (link_ready_i && link_up_q && inject_data.size() != 0 &&
          (h2d_credits[2] > 0 || inject_without_credit)) begin
        if (!inject_without_credit) h2d_credits[2]--;
        h2d_sent[2]++;
        h2d_data_valid_o <= 1'b1;
        h2d_data_o <= inject_data.pop_front();
        injected[2] = 1'b1;
      end
      if (link_ready_i && link_up_q && inject_req.size() != 0 &&
          (h2d_credits[0] > 0 || inject_without_credit)) begin
        if (!inject_without_credit) h2d_credits[0]--;
        h2d_sent[0]++;
        h2d_req_valid_o <= 1'b1;
        h2d_req_o <= inject_req.pop_front();
        injected[0] = 1'b1;
      end
      if (link_ready_i && link_up_q && model_running) begin
        if (!hold[1] && !injected[1] && h2d_credits[1] > 0 && $urandom_range(
                99
            ) < send_percent && chx_model_h2d_peek(
                cycle, CH_RSP, opcode, state, tag, host_tag, addr, data
            )) begin
          chx_model_h2d_pop(cycle, CH_RSP);
          h2d_credits[1]--;
          h2d_sent[1]++;
          h2d_rsp_valid_o  <= 1'b1;
          h2d_rsp_o.opcode <= 2'(opcode);
          h2d_rsp_o.state  <= 3'(state);
          h2d_rsp_o.cqid   <= CQID_W'(tag);
        end
        if (!hold[2] && !injected[2] && h2d_credits[2] > 0 && $urandom_range(
                99
            ) < send_percent && chx_model_h2d_peek(
                cycle, CH_DATA, opcode, state, tag, host_tag, addr, data
            )) begin
          chx_model_h2d_pop(cycle, CH_DATA);
          h2d_credits[2]--;
          h2d_sent[2]++;
          h2d_data_valid_o <= 1'b1;
          h2d_data_o.cqid  <= CQID_W'(tag);
          h2d_data_o.data  <= data;
        end
        if (!hold[0] && !injected[0] && h2d_credits[0] > 0 && $urandom_range(
                99
            ) < send_percent && chx_model_h2d_peek(
                cycle, CH_SNOOP, opcode, state, tag, host_tag, addr, data
            )) begin
          chx_model_h2d_pop(cycle, CH_SNOOP);
          h2d_credits[0]--;
          h2d_sent[0]++;
          h2d_req_valid_o <= 1'b1;
          h2d_req_o.opcode <= 2'(opcode);
          h2d_req_o.uqid <= UQID_W'(tag);
          h2d_req_o.htx <= HTX_W'(host_tag);
          h2d_req_o.line <= LINE_ADDR_W'(addr);
        end
      end

      // D2H credits back to the device, sometimes held back
      d2h_req_credit_o  <= '0;
      d2h_rsp_credit_o  <= '0;
      d2h_data_credit_o <= '0;
      if (link_ready_i && cycle - link_up_cycle >= first_credit_delay) begin
        for (int c = 0; c < 3; c++) begin
          int count;
          count = 0;
          if (hold_credit[c]) begin
            count = d2h_owed[c] < credit_release[c] ? d2h_owed[c] : credit_release[c];
            credit_release[c] -= count;
          end else if (d2h_owed[c] > 0 && $urandom_range(99) < credit_return_percent)
            count = d2h_owed[c] > 4 && credit_return_percent < 100 ? $urandom_range(
                d2h_owed[c], 1
            ) : d2h_owed[c];
          d2h_owed[c] -= count;
          d2h_given[c] += count;
          if (count != 0 && first_credit_cycle < 0) first_credit_cycle = cycle;
          case (c)
            0: d2h_req_credit_o <= credit_t'(count);
            1: d2h_rsp_credit_o <= credit_t'(count);
            default: d2h_data_credit_o <= credit_t'(count);
          endcase
        end
      end
    end
  end

endmodule
