// Control registers

module chx_ctrl_regs
  import chx_pkg::*;
#(
    localparam int unsigned VlogCountW = $clog2(VLOG_ENTRIES + 1)
) (
    input  logic                               clk_i,
    input  logic                               rst_ni,
    input  apb_req_t                           apb_req_i,
    output apb_rsp_t                           apb_rsp_o,
    output logic                               irq_o,
    output cfg_t                               cfg_o,
    input  logic                               link_ready_i,
    output logic                               mode_start_o,
    output logic                               flush_start_o,
    output line_range_t [           1:0]       start_range_o,
    input  logic                               mode_busy_i,
    input  logic                               flush_busy_i,
    input  logic                               switch_i,
    input  logic                               mode_done_i,
    input  logic                               flush_done_i,
    input  logic                               violation_i,
    output logic                               vlog_pop_o,
    output logic                               vlog_overflow_clear_o,
    input  logic        [VlogCountW-1:0]       vlog_count_i,
    input  logic        [          31:0]       vlog_overflow_i,
    input  violation_t                         vlog_head_i,
    input  logic        [     STATS-1:0][31:0] stat_i
);

  localparam int unsigned HiBits = ADDR_W - 32;
  localparam int unsigned LoLineBits = 32 - LINE_OFFSET_W;
  localparam int unsigned RegionOffsetW = $clog2(REG_REGION_STRIDE);
  localparam logic [APB_ADDR_W-1:0] RegionEnd = REG_REGION_BASE +
      APB_ADDR_W'(REGIONS * REG_REGION_STRIDE);
  localparam logic [APB_ADDR_W-1:0] StatEnd = REG_STAT_BASE + APB_ADDR_W'(STATS * 4);
  localparam logic [RegionOffsetW-1:0] RegionBaseLo = 5'h00;
  localparam logic [RegionOffsetW-1:0] RegionBaseHi = 5'h04;
  localparam logic [RegionOffsetW-1:0] RegionLimitLo = 5'h08;
  localparam logic [RegionOffsetW-1:0] RegionLimitHi = 5'h0C;
  localparam logic [RegionOffsetW-1:0] RegionMode = 5'h10;
  localparam logic [1:0] ModeReserved = 2'd3;
  localparam logic [1:0] CleanReserved = 2'd3;
  localparam int unsigned CmdModeBit = 0;
  localparam int unsigned CmdFlushBit = 1;
  localparam int unsigned TargetDefaultBit = REGION_IDX_W;
  localparam int unsigned NextValidBit = 2;
  localparam int unsigned StatusLinkBit = 0;
  localparam int unsigned StatusDrainBit = 1;
  localparam int unsigned StatusFlushBit = 2;

  localparam line_range_t FullRange = '{base: '0, limit: '1};
  localparam line_range_t EmptyRange = '{base: '1, limit: '0};
  localparam logic [31:0] GeometryValue = {8'(SNP_ENTRIES), 8'(TRK_ENTRIES), 8'(SET_W), 8'(WAYS)};

  // Configuration and staging
  logic discard_enable_q;
  clean_policy_e clean_policy_q;
  region_mode_e default_mode_q;
  region_t [REGIONS-1:0] regions_q;
  logic [IRQ_W-1:0] irq_status_q;
  logic [IRQ_W-1:0] irq_enable_q;
  logic irq_q;
  logic [REGION_IDX_W:0] cmd_target_q;
  line_addr_t next_base_q;
  line_addr_t next_limit_q;
  region_mode_e next_mode_q;
  logic next_valid_q;

  // Command snapshot
  logic command_mode_q;
  logic command_flush_q;
  logic cmd_default_q;
  logic [REGION_IDX_W-1:0] cmd_entry_q;
  region_t cmd_region_q;

  // APB access
  logic access;
  logic access_first;
  logic wait_done_q;
  logic [31:0] read_data_q;
  logic error_q;
  logic [APB_ADDR_W-1:0] address;
  logic [31:0] write_data;
  logic write;
  logic [31:0] read_value;
  logic read_only;
  logic defined;
  logic value_bad;
  logic error;
  logic write_ok;
  logic in_region;
  logic in_stat;
  logic [RegionOffsetW+REGION_IDX_W-1:0] region_address;
  logic [REGION_IDX_W-1:0] region_index;
  logic [RegionOffsetW-1:0] region_offset;
  logic [$clog2(STATS)-1:0] stat_index;
  logic [2**$clog2(STATS)-1:0][31:0] stat_table;
  region_t region_read;
  logic busy;
  logic [IRQ_W-1:0] irq_set;
  logic [IRQ_W-1:0] irq_clear;
  logic command_mode;
  logic command_flush;

  // Strobes and protection are not used, every write sets the whole register
  logic [6:0] unused_apb_fields;
  logic [2:0] unused_head_fields;

  assign unused_apb_fields = {apb_req_i.pstrb, apb_req_i.pprot};
  assign unused_head_fields = {vlog_head_i.valid, vlog_head_i.lost};
  assign address = apb_req_i.paddr;
  assign write_data = apb_req_i.pwdata;
  assign write = apb_req_i.pwrite;

  // One wait state: decode in the first access cycle, answer in the next
  assign access = apb_req_i.psel && apb_req_i.penable;
  assign access_first = access && !wait_done_q;

  // Decode the windows
  assign in_region = (address >= REG_REGION_BASE) && (address < RegionEnd);
  assign in_stat = (address >= REG_STAT_BASE) && (address < StatEnd);
  assign region_address = (RegionOffsetW + REGION_IDX_W)'(address - REG_REGION_BASE);
  assign region_index = region_address[RegionOffsetW+:REGION_IDX_W];
  assign region_offset = region_address[RegionOffsetW-1:0];
  assign stat_index = address[2+:$clog2(STATS)];
  assign region_read = regions_q[region_index];

  // Pad the counters to a power of two so the read mux has no index past its end
  assign stat_table = (2 ** $clog2(STATS) * 32)'(stat_i);

  always_comb begin
    read_value = '0;
    read_only = 1'b0;
    defined = 1'b1;
    if (address[1:0] != 2'b00) begin
      defined = 1'b0;
    end else if (in_region) begin
      read_only = 1'b1;
      unique case (region_offset)
        RegionBaseLo: read_value = {region_read.base[LoLineBits-1:0], LINE_OFFSET_W'(0)};
        RegionBaseHi: read_value = 32'(region_read.base[LINE_ADDR_W-1:LoLineBits]);
        RegionLimitLo: read_value = {region_read.limit[LoLineBits-1:0], LINE_OFFSET_W'(0)};
        RegionLimitHi: read_value = 32'(region_read.limit[LINE_ADDR_W-1:LoLineBits]);
        RegionMode: read_value = 32'({region_read.valid, region_read.mode});
        default: defined = 1'b0;
      endcase
    end else if (in_stat) begin
      read_only  = 1'b1;
      read_value = stat_table[stat_index];
    end else begin
      unique case (address)
        REG_ID: begin
          read_only  = 1'b1;
          read_value = CHX_ID_VALUE;
        end
        REG_GEOMETRY: begin
          read_only  = 1'b1;
          read_value = GeometryValue;
        end
        REG_CTRL: read_value = 32'({clean_policy_q, discard_enable_q});
        REG_STATUS: begin
          read_only = 1'b1;
          read_value[StatusLinkBit] = link_ready_i;
          read_value[StatusDrainBit] = mode_busy_i;
          read_value[StatusFlushBit] = flush_busy_i;
        end
        REG_IRQ_STATUS: read_value = 32'(irq_status_q);
        REG_IRQ_ENABLE: read_value = 32'(irq_enable_q);
        REG_CMD: read_value = '0;
        REG_CMD_TARGET: read_value = 32'(cmd_target_q);
        REG_NEXT_BASE_LO: read_value = {next_base_q[LoLineBits-1:0], LINE_OFFSET_W'(0)};
        REG_NEXT_BASE_HI: read_value = 32'(next_base_q[LINE_ADDR_W-1:LoLineBits]);
        REG_NEXT_LIMIT_LO: read_value = {next_limit_q[LoLineBits-1:0], LINE_OFFSET_W'(0)};
        REG_NEXT_LIMIT_HI: read_value = 32'(next_limit_q[LINE_ADDR_W-1:LoLineBits]);
        REG_NEXT_MODE: read_value = 32'({next_valid_q, next_mode_q});
        REG_VLOG_COUNT: begin
          read_only  = 1'b1;
          read_value = 32'(vlog_count_i);
        end
        REG_VLOG_OVERFLOW: read_value = vlog_overflow_i;
        REG_VLOG_POP: read_value = '0;
        REG_VLOG_INFO: begin
          read_only = 1'b1;
          read_value = 32'({
            vlog_head_i.line_valid,
            vlog_head_i.tag,
            vlog_head_i.opcode,
            vlog_head_i.channel,
            vlog_head_i.kind
          });
        end
        REG_VLOG_ADDR_LO: begin
          read_only  = 1'b1;
          read_value = {vlog_head_i.line[LoLineBits-1:0], LINE_OFFSET_W'(0)};
        end
        REG_VLOG_ADDR_HI: begin
          read_only  = 1'b1;
          read_value = 32'(vlog_head_i.line[LINE_ADDR_W-1:LoLineBits]);
        end
        default: defined = 1'b0;
      endcase
    end
  end

  // Reserved values are refused rather than stored
  always_comb begin
    value_bad = 1'b0;
    unique case (address)
      REG_CTRL: value_bad = (write_data[2:1] == CleanReserved);
      REG_NEXT_MODE: value_bad = (write_data[1:0] == ModeReserved);
      REG_CMD: value_bad = write_data[CmdModeBit] && write_data[CmdFlushBit];
      default: value_bad = 1'b0;
    endcase
  end

  assign error = !defined || (write && (read_only || value_bad));
  assign write_ok = access_first && write && !error;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wait_done_q <= 1'b0;
      read_data_q <= '0;
      error_q <= 1'b0;
    end else begin
      wait_done_q <= access_first;
      if (access_first) begin
        read_data_q <= write ? '0 : read_value;
        error_q <= error;
      end
    end
  end

  assign apb_rsp_o.pready  = wait_done_q;
  assign apb_rsp_o.prdata  = read_data_q;
  assign apb_rsp_o.pslverr = wait_done_q && error_q;

  // Plain read-write registers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      discard_enable_q <= 1'b0;
      clean_policy_q <= CLEAN_SILENT;
      irq_enable_q <= '0;
      cmd_target_q <= '0;
      next_base_q <= '0;
      next_limit_q <= '0;
      next_mode_q <= MODE_WB;
      next_valid_q <= 1'b0;
    end else if (write_ok) begin
      unique case (address)
        REG_CTRL: begin
          discard_enable_q <= write_data[0];
          clean_policy_q   <= clean_policy_e'(write_data[2:1]);
        end
        REG_IRQ_ENABLE: irq_enable_q <= write_data[IRQ_W-1:0];
        REG_CMD_TARGET: cmd_target_q <= write_data[REGION_IDX_W:0];
        REG_NEXT_BASE_LO: next_base_q[LoLineBits-1:0] <= write_data[31:LINE_OFFSET_W];
        REG_NEXT_BASE_HI: next_base_q[LINE_ADDR_W-1:LoLineBits] <= write_data[HiBits-1:0];
        REG_NEXT_LIMIT_LO: next_limit_q[LoLineBits-1:0] <= write_data[31:LINE_OFFSET_W];
        REG_NEXT_LIMIT_HI: next_limit_q[LINE_ADDR_W-1:LoLineBits] <= write_data[HiBits-1:0];
        REG_NEXT_MODE: begin
          next_mode_q  <= region_mode_e'(write_data[1:0]);
          next_valid_q <= write_data[NextValidBit];
        end
        default: begin
        end
      endcase
    end
  end

  // Interrupts, a new event wins over a clear in the same cycle
  assign irq_set[IRQ_VIOLATION] = violation_i;
  assign irq_set[IRQ_MODE_DONE] = mode_done_i;
  assign irq_set[IRQ_FLUSH_DONE] = flush_done_i;
  assign irq_clear = (write_ok && (address == REG_IRQ_STATUS)) ? write_data[IRQ_W-1:0] : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      irq_status_q <= '0;
      irq_q <= 1'b0;
    end else begin
      irq_status_q <= (irq_status_q & ~irq_clear) | irq_set;
      irq_q <= |(irq_status_q & irq_enable_q);
    end
  end

  assign irq_o = irq_q;

  // Log controls
  assign vlog_pop_o = write_ok && (address == REG_VLOG_POP) && write_data[0];
  assign vlog_overflow_clear_o = write_ok && (address == REG_VLOG_OVERFLOW);

  // Commands, ignored while a drain runs
  assign busy = mode_busy_i || flush_busy_i;
  assign command_mode = write_ok && (address == REG_CMD) && write_data[CmdModeBit] && !busy;
  assign command_flush = write_ok && (address == REG_CMD) && write_data[CmdFlushBit] && !busy;

  // A default-mode change can affect any line, so it drains everything
  always_comb begin
    start_range_o[0] = FullRange;
    start_range_o[1] = FullRange;
    if (command_mode_q && !cmd_target_q[TargetDefaultBit]) begin
      start_range_o[0] = EmptyRange;
      start_range_o[1] = EmptyRange;
      if (regions_q[cmd_target_q[REGION_IDX_W-1:0]].valid) begin
        start_range_o[0].base  = regions_q[cmd_target_q[REGION_IDX_W-1:0]].base;
        start_range_o[0].limit = regions_q[cmd_target_q[REGION_IDX_W-1:0]].limit;
      end
      if (next_valid_q) begin
        start_range_o[1].base  = next_base_q;
        start_range_o[1].limit = next_limit_q;
      end
    end
  end

  assign mode_start_o  = command_mode_q;
  assign flush_start_o = command_flush_q;

  // Start the sequencer and take a snapshot of the target a cycle after the write, so the APB
  // decode reaches two registers only. No staging write can land in that cycle, which answers
  // the access, and later ones leave the running command alone.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      command_mode_q <= 1'b0;
      command_flush_q <= 1'b0;
      cmd_default_q <= 1'b0;
      cmd_entry_q <= '0;
      cmd_region_q <= '0;
    end else begin
      command_mode_q  <= command_mode;
      command_flush_q <= command_flush;
      if (command_mode_q) begin
        cmd_default_q <= cmd_target_q[TargetDefaultBit];
        cmd_entry_q <= cmd_target_q[REGION_IDX_W-1:0];
        cmd_region_q.valid <= next_valid_q;
        cmd_region_q.mode <= next_mode_q;
        cmd_region_q.base <= next_base_q;
        cmd_region_q.limit <= next_limit_q;
      end
    end
  end

  // Switch the entry or the default mode at the end of the drain
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      default_mode_q <= MODE_WB;
      regions_q <= '0;
    end else if (switch_i) begin
      if (cmd_default_q) begin
        default_mode_q <= cmd_region_q.mode;
      end else begin
        regions_q[cmd_entry_q] <= cmd_region_q;
      end
    end
  end

  assign cfg_o.discard_enable = discard_enable_q;
  assign cfg_o.clean_policy = clean_policy_q;
  assign cfg_o.default_mode = default_mode_q;
  assign cfg_o.regions = regions_q;

endmodule
