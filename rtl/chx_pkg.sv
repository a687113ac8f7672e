// Chamonix-DCOH shared definitions

package chx_pkg;

  // Geometry
  localparam int unsigned ADDR_W = 46;
  localparam int unsigned LINE_OFFSET_W = 6;
  localparam int unsigned LINE_ADDR_W = ADDR_W - LINE_OFFSET_W;
  localparam int unsigned LINE_BYTES = 64;
  localparam int unsigned LINE_W = LINE_BYTES * 8;
  localparam int unsigned SETS = 256;
  localparam int unsigned SET_W = 8;
  localparam int unsigned WAYS = 8;
  localparam int unsigned WAY_W = 3;
  localparam int unsigned BANKS = 2;
  localparam int unsigned BANK_SETS = SETS / BANKS;
  localparam int unsigned BANK_SET_W = SET_W - 1;
  localparam int unsigned TAG_W = LINE_ADDR_W - SET_W;
  localparam int unsigned PLRU_W = WAYS - 1;
  localparam int unsigned DATA_ROWS = 4;
  localparam int unsigned DATA_ROW_W = 2;
  localparam int unsigned ROW_SETS = BANK_SETS / DATA_ROWS;
  localparam int unsigned ROW_ADDR_W = $clog2(ROW_SETS * WAYS);

  // Queues and tables
  localparam int unsigned TRK_ENTRIES = 128;
  localparam int unsigned TRK_IDX_W = 7;
  localparam int unsigned TRK_EVICT_RESERVE = 8;
  localparam int unsigned SNP_ENTRIES = 32;
  localparam int unsigned SNP_IDX_W = 5;
  localparam int unsigned VB_ENTRIES = 16;
  localparam int unsigned TRK_EVICT_LIVE = 32;
  localparam int unsigned VB_BANK_ENTRIES = VB_ENTRIES / BANKS;
  localparam int unsigned VB_IDX_W = 4;
  localparam int unsigned FILL_ENTRIES = 16;
  localparam int unsigned FILL_IDX_W = 4;
  localparam int unsigned RDB_ENTRIES = 128;
  localparam int unsigned WDB_ENTRIES = 64;
  localparam int unsigned SLOT_W = 7;
  localparam int unsigned SNP_DATA_FIFO_DEPTH = SNP_ENTRIES;
  localparam int unsigned SNP_AGE_W = 8;
  localparam int unsigned TRK_LIST_W = 8;

  // AXI
  localparam int unsigned AXI_ID_W = 6;
  localparam int unsigned AXI_IDS = 64;
  localparam int unsigned AXI_DATA_W = 512;
  localparam int unsigned AXI_STRB_W = AXI_DATA_W / 8;
  localparam int unsigned AXI_LEN_W = 8;
  localparam int unsigned AXI_RD_OUTSTANDING = 64;
  localparam int unsigned AXI_WR_OUTSTANDING = 64;

  // APB
  localparam int unsigned APB_ADDR_W = 12;
  localparam int unsigned APB_DATA_W = 32;

  // Host channel tags and credits
  localparam int unsigned CQID_W = TRK_IDX_W;
  localparam int unsigned UQID_W = 8;
  localparam int unsigned HTX_W = 8;
  localparam int unsigned CREDIT_W = 8;
  localparam int unsigned H2D_REQ_CREDITS = SNP_ENTRIES;
  localparam int unsigned H2D_RSP_CREDITS = 16;
  localparam int unsigned H2D_DATA_CREDITS = FILL_ENTRIES;

  // Control
  localparam int unsigned REGIONS = 16;
  localparam int unsigned REGION_IDX_W = 4;
  localparam int unsigned VLOG_ENTRIES = 16;
  localparam int unsigned BANK_SHARE_PERIOD = 20;
  localparam int unsigned D2H_DATA_SHARE_PERIOD = 16;

  typedef logic [ADDR_W-1:0] addr_t;
  typedef logic [LINE_ADDR_W-1:0] line_addr_t;
  typedef logic [TAG_W-1:0] tag_t;
  typedef logic [SET_W-1:0] set_idx_t;
  typedef logic [BANK_SET_W-1:0] bank_set_t;
  typedef logic [WAY_W-1:0] way_idx_t;
  typedef logic [LINE_W-1:0] line_data_t;
  typedef logic [LINE_BYTES-1:0] byte_mask_t;
  typedef logic [TRK_IDX_W-1:0] trk_idx_t;
  typedef logic [SNP_IDX_W-1:0] snp_idx_t;
  typedef logic [VB_IDX_W-1:0] vb_idx_t;
  typedef logic [FILL_IDX_W-1:0] fill_idx_t;
  typedef logic [SLOT_W-1:0] slot_t;
  typedef logic [UQID_W-1:0] uqid_t;
  typedef logic [HTX_W-1:0] htx_t;
  typedef logic [CREDIT_W-1:0] credit_t;
  typedef logic [SNP_AGE_W-1:0] snp_age_t;
  typedef logic [TRK_LIST_W-1:0] list_pos_t;
  typedef logic [AXI_ID_W-1:0] axi_id_t;

  // Way state, in flops beside the tag RAM
  typedef enum logic [2:0] {
    WAY_I  = 3'd0,
    WAY_S  = 3'd1,
    WAY_E  = 3'd2,
    WAY_M  = 3'd3,
    WAY_SU = 3'd4,
    WAY_FP = 3'd5
  } way_state_e;

  typedef enum logic [1:0] {
    MODE_WB     = 2'd0,
    MODE_RSO    = 2'd1,
    MODE_STREAM = 2'd2
  } region_mode_e;

  typedef enum logic [1:0] {
    CLEAN_SILENT = 2'd0,
    CLEAN_NODATA = 2'd1,
    CLEAN_E_DATA = 2'd2
  } clean_policy_e;

  // D2H request channel
  typedef enum logic [3:0] {
    D2H_RD_SHARED      = 4'd0,
    D2H_RD_OWN         = 4'd1,
    D2H_RD_OWN_NO_DATA = 4'd2,
    D2H_DIRTY_EVICT    = 4'd3,
    D2H_CLEAN_EVICT    = 4'd4,
    D2H_CLEAN_EVICT_ND = 4'd5,
    D2H_WR_INV         = 4'd6
  } d2h_req_opcode_e;

  typedef struct packed {
    d2h_req_opcode_e opcode;
    logic [CQID_W-1:0] cqid;
    line_addr_t line;
  } d2h_req_t;

  // H2D response channel
  typedef enum logic [1:0] {
    H2D_GO            = 2'd0,
    H2D_GO_WRITE_PULL = 2'd1,
    H2D_GO_WRITE_DROP = 2'd2
  } h2d_rsp_opcode_e;

  typedef enum logic [2:0] {
    GO_I   = 3'd0,
    GO_S   = 3'd1,
    GO_E   = 3'd2,
    GO_M   = 3'd3,
    GO_ERR = 3'd4
  } go_state_e;

  typedef struct packed {
    logic [1:0] opcode;
    logic [2:0] state;
    logic [CQID_W-1:0] cqid;
  } h2d_rsp_t;

  typedef struct packed {
    logic valid;
    logic [1:0] opcode;
    line_addr_t line;
  } snoop_grant_t;

  // H2D data channel
  typedef struct packed {
    logic [CQID_W-1:0] cqid;
    line_data_t data;
  } h2d_data_t;

  // H2D request channel (snoops)
  typedef enum logic [1:0] {
    SNP_DATA = 2'd0,
    SNP_INV  = 2'd1,
    SNP_CUR  = 2'd2
  } snp_opcode_e;

  typedef struct packed {
    logic [1:0] opcode;
    uqid_t uqid;
    htx_t htx;
    line_addr_t line;
  } h2d_req_t;

  // D2H response channel
  typedef enum logic [2:0] {
    RSP_I_HIT_I  = 3'd0,
    RSP_V_HIT_V  = 3'd1,
    RSP_I_HIT_SE = 3'd2,
    RSP_S_HIT_SE = 3'd3,
    RSP_S_FWD_M  = 3'd4,
    RSP_I_FWD_M  = 3'd5,
    RSP_V_FWD_V  = 3'd6
  } d2h_rsp_opcode_e;

  typedef struct packed {
    d2h_rsp_opcode_e opcode;
    uqid_t uqid;
  } d2h_rsp_t;

  // D2H data channel
  typedef struct packed {
    logic is_snoop;
    logic [UQID_W-1:0] tag;
    logic bogus;
    byte_mask_t mask;
    line_data_t data;
  } d2h_data_t;

  // AXI4 channels
  typedef struct packed {
    axi_id_t id;
    addr_t addr;
    logic [AXI_LEN_W-1:0] len;
    logic [2:0] size;
    logic [1:0] burst;
    logic lock;
    logic [3:0] cache;
    logic [2:0] prot;
  } axi_ax_t;

  typedef struct packed {
    logic [AXI_DATA_W-1:0] data;
    logic [AXI_STRB_W-1:0] strb;
    logic last;
  } axi_w_t;

  typedef struct packed {
    axi_id_t id;
    logic [1:0] resp;
  } axi_b_t;

  typedef struct packed {
    axi_id_t id;
    logic [AXI_DATA_W-1:0] data;
    logic [1:0] resp;
    logic last;
  } axi_r_t;

  localparam logic [1:0] AXI_BURST_FIXED = 2'b00;
  localparam logic [1:0] AXI_BURST_INCR = 2'b01;
  localparam logic [1:0] AXI_BURST_WRAP = 2'b10;
  localparam logic [1:0] AXI_RESP_OKAY = 2'b00;
  localparam logic [1:0] AXI_RESP_SLVERR = 2'b10;

  // APB4
  typedef struct packed {
    logic psel;
    logic penable;
    logic pwrite;
    logic [APB_ADDR_W-1:0] paddr;
    logic [APB_DATA_W-1:0] pwdata;
    logic [3:0] pstrb;
    logic [2:0] pprot;
  } apb_req_t;

  typedef struct packed {
    logic pready;
    logic [APB_DATA_W-1:0] prdata;
    logic pslverr;
  } apb_rsp_t;

  // Register map (byte offsets)
  localparam logic [APB_ADDR_W-1:0] REG_ID = 12'h000;
  localparam logic [APB_ADDR_W-1:0] REG_GEOMETRY = 12'h004;
  localparam logic [APB_ADDR_W-1:0] REG_CTRL = 12'h008;
  localparam logic [APB_ADDR_W-1:0] REG_STATUS = 12'h00C;
  localparam logic [APB_ADDR_W-1:0] REG_IRQ_STATUS = 12'h010;
  localparam logic [APB_ADDR_W-1:0] REG_IRQ_ENABLE = 12'h014;
  localparam logic [APB_ADDR_W-1:0] REG_CMD = 12'h018;
  localparam logic [APB_ADDR_W-1:0] REG_CMD_TARGET = 12'h01C;
  localparam logic [APB_ADDR_W-1:0] REG_NEXT_BASE_LO = 12'h020;
  localparam logic [APB_ADDR_W-1:0] REG_NEXT_BASE_HI = 12'h024;
  localparam logic [APB_ADDR_W-1:0] REG_NEXT_LIMIT_LO = 12'h028;
  localparam logic [APB_ADDR_W-1:0] REG_NEXT_LIMIT_HI = 12'h02C;
  localparam logic [APB_ADDR_W-1:0] REG_NEXT_MODE = 12'h030;
  localparam logic [APB_ADDR_W-1:0] REG_VLOG_COUNT = 12'h040;
  localparam logic [APB_ADDR_W-1:0] REG_VLOG_OVERFLOW = 12'h044;
  localparam logic [APB_ADDR_W-1:0] REG_VLOG_POP = 12'h048;
  localparam logic [APB_ADDR_W-1:0] REG_VLOG_INFO = 12'h050;
  localparam logic [APB_ADDR_W-1:0] REG_VLOG_ADDR_LO = 12'h054;
  localparam logic [APB_ADDR_W-1:0] REG_VLOG_ADDR_HI = 12'h058;
  localparam logic [APB_ADDR_W-1:0] REG_STAT_BASE = 12'h080;
  localparam logic [APB_ADDR_W-1:0] REG_REGION_BASE = 12'h100;
  localparam int unsigned REG_REGION_STRIDE = 32;
  localparam logic [31:0] CHX_ID_VALUE = 32'h4348_0100;

  localparam int unsigned IRQ_VIOLATION = 0;
  localparam int unsigned IRQ_MODE_DONE = 1;
  localparam int unsigned IRQ_FLUSH_DONE = 2;
  localparam int unsigned IRQ_W = 3;

  // Statistics counters, in register order
  typedef enum logic [3:0] {
    STAT_READ_HIT      = 4'd0,
    STAT_READ_MISS     = 4'd1,
    STAT_WRITE_HIT     = 4'd2,
    STAT_WRITE_MISS    = 4'd3,
    STAT_FILL          = 4'd4,
    STAT_EVICT_DIRTY   = 4'd5,
    STAT_EVICT_CLEAN   = 4'd6,
    STAT_EVICT_NODATA  = 4'd7,
    STAT_SNOOP_DATA    = 4'd8,
    STAT_SNOOP_INV     = 4'd9,
    STAT_SNOOP_CUR     = 4'd10,
    STAT_SNOOP_MAX_LAT = 4'd11,
    STAT_DISCARD       = 4'd12,
    STAT_VIOLATION     = 4'd13
  } stat_e;
  localparam int unsigned STATS = 14;

  // Host protocol violations
  typedef enum logic [2:0] {
    VIO_NO_ENTRY       = 3'd0,
    VIO_BAD_GRANT      = 3'd1,
    VIO_NO_CREDIT      = 3'd2,
    VIO_BAD_OPCODE     = 3'd3,
    VIO_GRANT_SNOOPED  = 3'd4,
    VIO_SNOOP_CONFLICT = 3'd5,
    VIO_DIRTY_DISCARD  = 3'd6
  } vio_type_e;

  typedef enum logic [2:0] {
    CH_H2D_REQ  = 3'd0,
    CH_H2D_RSP  = 3'd1,
    CH_H2D_DATA = 3'd2,
    CH_D2H_REQ  = 3'd3,
    CH_D2H_RSP  = 3'd4,
    CH_D2H_DATA = 3'd5
  } channel_e;

  typedef struct packed {
    logic valid;
    vio_type_e kind;
    channel_e channel;
    logic [3:0] opcode;
    logic [UQID_W-1:0] tag;
    logic line_valid;
    line_addr_t line;
    logic [1:0] lost;
  } violation_t;

  // Region table and configuration
  typedef struct packed {
    logic valid;
    region_mode_e mode;
    line_addr_t base;
    line_addr_t limit;
  } region_t;

  typedef struct packed {
    logic discard_enable;
    clean_policy_e clean_policy;
    region_mode_e default_mode;
    region_t [REGIONS-1:0] regions;
  } cfg_t;

  // Accelerator line operation, AXI port to bank
  typedef struct packed {
    logic is_write;
    slot_t slot;
    line_addr_t line;
    region_mode_e mode;
    logic full_strobe;
  } line_op_t;

  // A waiting operation, as kept on a tracker wait list
  typedef struct packed {
    logic  is_write;
    slot_t slot;
  } op_ref_t;

  // Snoop dispatched to a bank
  typedef struct packed {
    snp_idx_t idx;
    snp_opcode_e opcode;
    uqid_t uqid;
    line_addr_t line;
  } snp_op_t;

  // Tracker entry kinds, as seen by a lookup
  typedef enum logic [2:0] {
    TRK_READ    = 3'd0,
    TRK_OWN     = 3'd1,
    TRK_UPGRADE = 3'd2,
    TRK_WRINV   = 3'd3,
    TRK_EVICT   = 3'd4,
    TRK_WAIT    = 3'd5,
    TRK_REPLAY  = 3'd6
  } trk_kind_e;

  // Tracker CAM result for a lookup, valid in resolve
  typedef struct packed {
    logic hit;
    trk_idx_t idx;
    trk_kind_e kind;
    logic granted;
    go_state_e grant_state;
    logic data_here;
    logic allocated;
    way_idx_t way;
    logic vb_valid;
    vb_idx_t vb_idx;
    logic writes_waiting;
    logic writes_single;
    logic completion_done;
    logic snoop_queued;
    logic result_join;
    logic result_done;
    logic result_snoop;
    region_mode_e mode;
    logic [WAYS-1:0] locked_ways;
  } trk_match_t;

  // Operation sent by the tracker to a bank: fills, grants and replays
  typedef enum logic [2:0] {
    TOP_FILL       = 3'd0,
    TOP_GRANT      = 3'd1,
    TOP_FILL_ERR   = 3'd2,
    TOP_REPLAY     = 3'd3,
    TOP_REPLAY_ERR = 3'd4,
    TOP_SNOOP      = 3'd5
  } trk_op_kind_e;

  typedef struct packed {
    trk_op_kind_e kind;
    trk_idx_t idx;
    line_addr_t line;
    logic allocated;
    way_idx_t way;
    go_state_e state;
    logic primary_valid;
    op_ref_t primary;
    region_mode_e mode;
    logic snoop_valid;
    snp_idx_t snoop_idx;
    snp_opcode_e snoop_opcode;
    uqid_t snoop_uqid;
    logic snoop_data;
    line_data_t data;
  } trk_op_t;

  // Resolve result, bank to tracker, one a bank a cycle
  typedef struct packed {
    logic release_valid;
    trk_idx_t release_idx;
    logic join_valid;
    trk_idx_t join_idx;
    op_ref_t join_op;
    region_mode_e join_mode;
    logic request_valid;
    trk_idx_t request_idx;
    d2h_req_opcode_e request_opcode;
    line_addr_t request_line;
    op_ref_t request_op;
    region_mode_e request_mode;
    logic request_allocated;
    way_idx_t request_way;
    logic wait_valid;
    trk_idx_t wait_idx;
    op_ref_t wait_op;
    line_addr_t wait_line;
    region_mode_e wait_mode;
    logic wait_resource;
    logic evict_valid;
    trk_idx_t evict_idx;
    d2h_req_opcode_e evict_opcode;
    line_addr_t evict_line;
    logic evict_vb_valid;
    vb_idx_t evict_vb_idx;
    logic done_valid;
    trk_idx_t done_idx;
    logic snoop_valid;
    trk_idx_t snoop_trk_idx;
    snp_idx_t snoop_idx;
    snp_opcode_e snoop_opcode;
    uqid_t snoop_uqid;
    logic snoop_data;
    go_state_e snoop_state;
    logic snoop_done_valid;
    snp_idx_t snoop_done_idx;
    logic upgrade_lost_valid;
    trk_idx_t upgrade_lost_idx;
    logic turn_valid;
    trk_idx_t turn_idx;
  } rsv_trk_t;

  // Resolve outputs that the bank registers to s5: read data slot, victim data and snoop data
  typedef struct packed {
    logic     rdb_from_fill;
    slot_t    rdb_slot;
    logic     rdb_error;
    vb_idx_t  evb_data_idx;
    snp_idx_t snoop_push_idx;
    uqid_t    snoop_push_uqid;
    logic     snoop_push_bogus;
  } rsv_late_t;

  // Deferred snoop action, kept in the snoop's engine entry
  typedef struct packed {
    list_pos_t position;
    logic data;
    go_state_e state;
  } snp_action_t;

  // Deferred snoop linked behind its list tail, folded into its entry's fill, or complete with
  // nothing left to do, tracker to snoop engine
  typedef struct packed {
    snp_idx_t idx;
    logic complete;
    logic fold;
    trk_idx_t owner;
    logic prev_valid;
    snp_idx_t prev;
    snp_action_t action;
  } snp_link_t;

  // Head of a deferred snoop list, snoop engine to tracker
  typedef struct packed {
    snp_idx_t idx;
    snp_opcode_e opcode;
    uqid_t uqid;
    snp_action_t action;
  } snp_head_t;

  // Snoop resolution, bank to snoop engine
  typedef enum logic [1:0] {
    SNP_DATA_NONE = 2'd0,
    SNP_DATA_BANK = 2'd1,
    SNP_DATA_VB   = 2'd2,
    SNP_DATA_FILL = 2'd3
  } snp_data_src_e;

  typedef struct packed {
    snp_idx_t idx;
    d2h_rsp_opcode_e opcode;
    snp_data_src_e data_src;
    logic deferred;
  } snp_result_t;

  // Snoop data leaving a bank or the victim buffer
  typedef struct packed {
    snp_idx_t idx;
    uqid_t uqid;
    logic bogus;
    line_data_t data;
  } snp_data_t;

  // Victim buffer allocation and snoop, bank to eviction engine
  typedef struct packed {
    vb_idx_t idx;
    trk_idx_t trk_idx;
    line_addr_t line;
    logic dirty;
  } vb_alloc_t;

  typedef struct packed {
    vb_idx_t idx;
    snp_idx_t snoop_idx;
    uqid_t snoop_uqid;
    snp_opcode_e opcode;
  } vb_snoop_t;

  typedef struct packed {
    vb_idx_t idx;
    line_data_t data;
  } vb_data_t;

  // Eviction answer, tracker to eviction engine
  typedef struct packed {
    vb_idx_t idx;
    trk_idx_t trk_idx;
    logic drop;
  } vb_pull_t;

  // Uncached write data pull, tracker to AXI port
  typedef struct packed {
    slot_t slot;
    trk_idx_t trk_idx;
    logic error;
  } wr_pull_t;

  // Read data and write completion, bank to AXI port
  typedef struct packed {
    slot_t slot;
    logic error;
    line_data_t data;
  } rdb_write_t;

  typedef struct packed {
    slot_t slot;
    logic  error;
  } wr_done_t;

  // Write data buffer word
  typedef struct packed {
    byte_mask_t strb;
    line_data_t data;
  } wdb_word_t;

  // Data array command, issued in resolve and performed in the next cycle
  typedef struct packed {
    logic read_valid;
    logic write_valid;
    logic merge_valid;
    logic [DATA_ROW_W-1:0] read_row;
    logic [ROW_ADDR_W-1:0] read_addr;
    logic [DATA_ROW_W-1:0] write_row;
    logic [ROW_ADDR_W-1:0] write_addr;
    byte_mask_t write_strb;
    line_data_t write_data;
  } dat_cmd_t;

  // D2H data from the eviction engine, with the snoop it answers
  typedef struct packed {
    logic snoop_valid;
    snp_idx_t snoop_idx;
    d2h_data_t msg;
  } evb_d2h_data_t;

  // Drain walk, control to bank
  typedef struct packed {
    bank_set_t set;
    way_idx_t  way;
  } walk_op_t;

  typedef struct packed {
    line_addr_t base;
    line_addr_t limit;
  } line_range_t;

  // Operation carried down a bank's pipeline
  typedef struct packed {
    logic     read;
    logic     write;
    logic     snoop;
    logic     tracker;
    logic     walk;
    logic     reads_tags;
    logic     may_alloc;
    logic     write_class;
    line_op_t new_op;
    trk_idx_t token_idx;
    snp_op_t  snoop_op;
    trk_op_t  tracker_op;
    walk_op_t walk_op;
  } bank_op_t;

  // Statistic event pulses
  typedef logic [STATS-1:0] stat_events_t;

  // Address helpers
  function automatic logic line_bank(input line_addr_t line);
    return line[0];
  endfunction

  function automatic bank_set_t line_bank_set(input line_addr_t line);
    return line[SET_W-1:1];
  endfunction

  function automatic tag_t line_tag(input line_addr_t line);
    return line[LINE_ADDR_W-1:SET_W];
  endfunction

  function automatic logic [DATA_ROW_W-1:0] line_row(input line_addr_t line);
    return line[DATA_ROW_W:1];
  endfunction

  // Tracker entry kind of a request
  function automatic trk_kind_e request_kind(input d2h_req_opcode_e opcode);
    case (opcode)
      D2H_RD_OWN:         return TRK_OWN;
      D2H_RD_OWN_NO_DATA: return TRK_UPGRADE;
      D2H_WR_INV:         return TRK_WRINV;
      default:            return TRK_READ;
    endcase
  endfunction

  function automatic logic in_range(input line_addr_t line, input line_range_t range);
    return (line >= range.base) && (line <= range.limit);
  endfunction

endpackage
