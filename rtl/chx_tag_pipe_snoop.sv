// Snoop response choice

module chx_tag_pipe_snoop
  import chx_pkg::*;
(
    input  snp_opcode_e     opcode_i,
    // The victim buffer index and the ways are read by the resolve stage
    /* verilator lint_off UNUSEDSIGNAL */
    input  trk_match_t      match_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic            line_hit_i,
    input  way_state_e      line_state_i,
    input  logic            victim_dirty_i,
    input  logic            victim_stale_i,
    output d2h_rsp_opcode_e response_o,
    output snp_data_src_e   data_src_o,
    output logic            victim_snoop_o,
    output logic            record_valid_o,
    output go_state_e       record_state_o,
    output logic            record_data_o,
    output logic            state_update_o,
    output way_state_e      state_next_o,
    output logic            upgrade_lost_o
);

  typedef struct packed {
    d2h_rsp_opcode_e response;
    way_state_e      next;
    logic            data;
  } answer_t;

  logic       grant_owned;
  logic       writes_first;
  logic       deferred;
  way_state_e deferred_state;
  way_state_e found_state;
  answer_t    deferred_answer;
  answer_t    found_answer;

  // Response table on a stable state
  function automatic answer_t answer(input snp_opcode_e opcode, input way_state_e state);
    answer_t result;
    result = '{response: RSP_I_HIT_I, next: WAY_I, data: 1'b0};
    case (state)
      WAY_S: begin
        case (opcode)
          SNP_DATA: result = '{response: RSP_S_HIT_SE, next: WAY_S, data: 1'b0};
          SNP_CUR:  result = '{response: RSP_V_HIT_V, next: WAY_S, data: 1'b0};
          default:  result = '{response: RSP_I_HIT_SE, next: WAY_I, data: 1'b0};
        endcase
      end
      WAY_E: begin
        case (opcode)
          SNP_DATA: result = '{response: RSP_S_HIT_SE, next: WAY_S, data: 1'b0};
          SNP_CUR:  result = '{response: RSP_V_HIT_V, next: WAY_E, data: 1'b0};
          default:  result = '{response: RSP_I_HIT_SE, next: WAY_I, data: 1'b0};
        endcase
      end
      WAY_M: begin
        case (opcode)
          SNP_DATA: result = '{response: RSP_S_FWD_M, next: WAY_S, data: 1'b1};
          SNP_CUR:  result = '{response: RSP_V_FWD_V, next: WAY_M, data: 1'b1};
          default:  result = '{response: RSP_I_FWD_M, next: WAY_I, data: 1'b1};
        endcase
      end
      default: ;
    endcase
    return result;
  endfunction

  function automatic go_state_e to_go_state(input way_state_e state);
    case (state)
      WAY_S:   return GO_S;
      WAY_E:   return GO_E;
      WAY_M:   return GO_M;
      default: return GO_I;
    endcase
  endfunction

  // Granted entries whose completion is not yet performed answer from the grant. Once the
  // entry has settled, a snoop answered from the way leaves the grant state behind, so
  // ownership is taken from the way.
  assign grant_owned = (match_i.mode == MODE_WB) && (match_i.data_here ?
      (line_hit_i && ((line_state_i == WAY_E) || (line_state_i == WAY_M))) :
      ((match_i.grant_state == GO_E) || (match_i.grant_state == GO_M)));
  assign writes_first = grant_owned && (match_i.writes_waiting ||
      (!match_i.data_here && ((match_i.kind == TRK_OWN) || (match_i.kind == TRK_UPGRADE))));
  assign deferred = match_i.hit && (match_i.kind != TRK_EVICT) && match_i.granted &&
      (!match_i.data_here || (grant_owned && match_i.writes_waiting));

  always_comb begin
    if (writes_first) begin
      deferred_state = WAY_M;
    end else begin
      case (match_i.grant_state)
        GO_S:    deferred_state = WAY_S;
        GO_E:    deferred_state = (match_i.mode == MODE_WB) ? WAY_E : WAY_S;
        GO_M:    deferred_state = WAY_M;
        default: deferred_state = WAY_I;
      endcase
    end
  end

  // An SU way answers as S; FP and missing lines answer as I
  always_comb begin
    found_state = WAY_I;
    if (line_hit_i) begin
      case (line_state_i)
        WAY_S, WAY_SU: found_state = WAY_S;
        WAY_E:         found_state = WAY_E;
        WAY_M:         found_state = WAY_M;
        default:       found_state = WAY_I;
      endcase
    end
  end

  assign deferred_answer = answer(opcode_i, deferred_state);
  assign found_answer = answer(opcode_i, found_state);

  always_comb begin
    response_o = RSP_I_HIT_I;
    data_src_o = SNP_DATA_NONE;
    victim_snoop_o = 1'b0;
    record_valid_o = 1'b0;
    record_state_o = GO_I;
    record_data_o = 1'b0;
    state_update_o = 1'b0;
    state_next_o = line_state_i;
    upgrade_lost_o = 1'b0;

    if (match_i.hit && (match_i.kind == TRK_EVICT)) begin
      // Victim in the buffer: the eviction engine keeps the flags
      // Once the host's answer is applied the line has left, so the snoop gets RspIHitI and
      // leaves the victim alone. The write-back keeps the bogus bit of the snoops before it.
      victim_snoop_o = match_i.vb_valid && !match_i.granted;
      if (victim_snoop_o && !victim_stale_i) begin
        response_o = answer(opcode_i, victim_dirty_i ? WAY_M : WAY_E).response;
        data_src_o = victim_dirty_i ? SNP_DATA_VB : SNP_DATA_NONE;
      end
    end else if (deferred) begin
      response_o = deferred_answer.response;
      data_src_o = deferred_answer.data ? SNP_DATA_FILL : SNP_DATA_NONE;
      record_valid_o = 1'b1;
      record_state_o = to_go_state(deferred_answer.next);
      record_data_o = deferred_answer.data;
    end else if (match_i.hit && ((match_i.kind == TRK_WRINV) ||
                 (!match_i.granted && ((match_i.kind == TRK_READ) || (match_i.kind == TRK_OWN))))) begin
      response_o = RSP_I_HIT_I;
    end else begin
      // Stable line in the array, or an upgrade not yet granted
      response_o = found_answer.response;
      data_src_o = found_answer.data ? SNP_DATA_BANK : SNP_DATA_NONE;
      if (line_hit_i && (found_state != WAY_I) && (found_answer.next != found_state)) begin
        state_update_o = 1'b1;
        if (line_state_i == WAY_SU) begin
          state_next_o   = WAY_FP;
          upgrade_lost_o = 1'b1;
        end else begin
          state_next_o = found_answer.next;
        end
      end
    end
  end

endmodule
