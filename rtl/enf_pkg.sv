package enf_pkg;

  // sizes
  localparam int unsigned WordWidth = 32;
  localparam int unsigned NodeIdWidth = 6;
  localparam int unsigned MaxNodeCount = 64;
  localparam int unsigned GroupCount = 16;
  localparam int unsigned GroupIdWidth = 4;
  localparam int unsigned LengthWidth = 16;
  localparam int unsigned ChainCount = 64;
  localparam int unsigned ChainIdWidth = 6;
  localparam int unsigned SliceMaxWidth = 8;
  localparam int unsigned FieldOffsetWidth = 5;
  localparam int unsigned FieldWidthWidth = 4;
  localparam int unsigned ShiftWidth = 16;
  localparam int unsigned DivWidth = 7;
  localparam int unsigned PatternIdWidth = 12;
  localparam int unsigned PageWidth = 4;
  localparam int unsigned PageWords = 16;
  localparam int unsigned ScanLogDepth = 16;
  localparam int unsigned MemLogDepth = 16;
  localparam int unsigned PatternListDepth = 8;
  localparam int unsigned MemPerNode = 32;
  localparam int unsigned MemIdWidth = 5;
  localparam int unsigned LaneCount = 4;
  localparam int unsigned MemAddrWidth = 12;
  localparam int unsigned MemDataWidth = 32;
  localparam int unsigned RowWidth = 9;
  localparam int unsigned ColumnWidth = 8;
  localparam int unsigned SpareRows = 2;
  localparam int unsigned SpareColumns = 2;
  localparam int unsigned RepairSlots = SpareRows + SpareColumns;
  localparam int unsigned FuseWords = 256;
  localparam int unsigned FuseAddrWidth = 8;
  localparam int unsigned FuseBitWidth = 5;
  localparam int unsigned FuseMemNumWidth = 11;
  localparam int unsigned MarchElements = 8;
  localparam int unsigned MarchOpsPerElement = 4;
  localparam int unsigned CounterWidth = 16;
  localparam int unsigned CtrlAddrWidth = 7;
  localparam int unsigned ApbAddrWidth = 16;

  // packet lengths
  localparam logic [LengthWidth-1:0] CfgLength = 16'd3;
  localparam logic [LengthWidth-1:0] StreamPrefixLength = 16'd2;
  localparam logic [LengthWidth-1:0] CaptureLength = 16'd0;
  localparam logic [LengthWidth-1:0] StatusPageLength = 16'd17;
  localparam logic [LengthWidth-1:0] MbistLength = 16'd10;
  localparam logic [LengthWidth-1:0] RepairLength = 16'd1;
  localparam logic [LengthWidth-1:0] CtrlLength = 16'd1;

  // crc-32, reflected
  localparam logic [31:0] CrcPolynomial = 32'hEDB8_8320;
  localparam logic [31:0] CrcInit = 32'hFFFF_FFFF;
  localparam logic [31:0] CrcFinalXor = 32'hFFFF_FFFF;

  // status word markers
  localparam logic [7:0] StatusMarker = 8'hA5;
  localparam logic [7:0] UnavailableMarker = 8'h5A;

  // register reset values
  localparam int unsigned IngressResetStages = 4;
  localparam logic [CounterWidth-1:0] ReleaseTimeReset = 16'd16;
  localparam logic [CounterWidth-1:0] StallLimitReset = 16'd1024;

  typedef enum logic [3:0] {
    OP_RESERVED = 4'd0,
    OP_CFG      = 4'd1,
    OP_STREAM   = 4'd2,
    OP_CAPTURE  = 4'd3,
    OP_STATUS   = 4'd4,
    OP_MBIST    = 4'd5,
    OP_REPAIR   = 4'd6,
    OP_CTRL     = 4'd7
  } enf_opcode_e;

  typedef enum logic [1:0] {
    DEST_UNICAST    = 2'd0,
    DEST_GROUP      = 2'd1,
    DEST_BROADCAST  = 2'd2,
    DEST_CONTROLLER = 2'd3
  } enf_dest_mode_e;

  typedef enum logic [1:0] {
    KIND_NONE    = 2'd0,
    KIND_HEADER  = 2'd1,
    KIND_PAYLOAD = 2'd2,
    KIND_TRAILER = 2'd3
  } enf_kind_e;

  typedef enum logic [1:0] {
    SRC_TEST_PORT = 2'd0,
    SRC_TAP       = 2'd1,
    SRC_AXIS      = 2'd2,
    SRC_RESERVED  = 2'd3
  } enf_source_e;

  typedef enum logic [1:0] {
    OWNER_NONE      = 2'd0,
    OWNER_TEST_PORT = 2'd1,
    OWNER_TAP       = 2'd2,
    OWNER_AXIS      = 2'd3
  } enf_owner_e;

  typedef enum logic [3:0] {
    ERR_NONE         = 4'd0,
    ERR_OPCODE       = 4'd1,
    ERR_DEST         = 4'd2,
    ERR_RESERVED     = 4'd3,
    ERR_LENGTH       = 4'd4,
    ERR_STATUS_NORET = 4'd5,
    ERR_CRC          = 4'd6,
    ERR_STALL        = 4'd7,
    ERR_EARLY_LAST   = 4'd8,
    ERR_TAP_ABORT    = 4'd9,
    ERR_OWNERSHIP    = 4'd10,
    ERR_NO_LAST      = 4'd11
  } enf_err_code_e;

  typedef enum logic [1:0] {
    SCAN_OFF     = 2'd0,
    SCAN_COMPARE = 2'd1,
    SCAN_RETURN  = 2'd2,
    SCAN_LOAD    = 2'd3
  } enf_scan_mode_e;

  typedef enum logic [3:0] {
    CTRL_NOP            = 4'd0,
    CTRL_REPAIR_ANALYZE = 4'd1,
    CTRL_REPAIR_BURN    = 4'd2,
    CTRL_LOAD_FUSE      = 4'd3,
    CTRL_LOAD_BIRA      = 4'd4,
    CTRL_CLEAR_ERRORS   = 4'd5
  } enf_ctrl_cmd_e;

  typedef enum logic [3:0] {
    REPAIR_NOP           = 4'd0,
    REPAIR_SOFT          = 4'd1,
    REPAIR_CLEAR_STORE   = 4'd2,
    REPAIR_CLEAR_RESULTS = 4'd3
  } enf_repair_action_e;

  typedef enum logic [2:0] {
    ALG_PROGRAM = 3'd0,
    ALG_MARCH_C_MINUS = 3'd1,
    ALG_MATS_PLUS = 3'd2
  } enf_mbist_alg_e;

  typedef enum logic [1:0] {
    MARCH_R0 = 2'd0,
    MARCH_R1 = 2'd1,
    MARCH_W0 = 2'd2,
    MARCH_W1 = 2'd3
  } enf_march_op_e;

  typedef enum logic [1:0] {
    DIR_UP   = 2'd0,
    DIR_DOWN = 2'd1,
    DIR_ANY  = 2'd2
  } enf_march_dir_e;

  typedef enum logic [1:0] {
    CTRL_RING_READ  = 2'd0,
    CTRL_RING_WRITE = 2'd1,
    CTRL_RING_BCAST = 2'd2,
    CTRL_RING_MERGE = 2'd3
  } enf_ctrl_ring_op_e;

  // packet words
  typedef struct packed {
    enf_opcode_e            opcode;
    enf_dest_mode_e         dest_mode;
    logic [5:0]             dest;
    logic                   ret;
    logic [2:0]             reserved;
    logic [LengthWidth-1:0] length;
  } enf_header_t;

  typedef struct packed {
    logic                 valid;
    enf_kind_e            kind;
    logic                 trailer_ok;
    enf_source_e          source;
    logic [WordWidth-1:0] data;
  } enf_ring_word_t;

  localparam int unsigned RingWordWidth = $bits(enf_ring_word_t);

  typedef struct packed {
    logic                 valid;
    logic                 last;
    logic [WordWidth-1:0] data;
  } enf_port_word_t;

  typedef struct packed {
    logic [3:0]                reserved;
    logic                      unload_valid;
    logic                      load_valid;
    logic                      last_segment;
    logic                      first_segment;
    logic [PatternIdWidth-1:0] unload_index;
    logic [PatternIdWidth-1:0] load_index;
  } enf_stream_prefix_t;

  typedef struct packed {
    logic [15:0]           reserved;
    logic [ShiftWidth-1:0] start_shift;
  } enf_stream_segment_t;

  typedef struct packed {
    logic [5:0]                  reserved;
    enf_scan_mode_e              mode;
    logic [FieldOffsetWidth-1:0] ret_offset;
    logic [FieldOffsetWidth-1:0] mask_offset;
    logic [FieldOffsetWidth-1:0] exp_offset;
    logic [FieldWidthWidth-1:0]  width;
    logic [FieldOffsetWidth-1:0] stim_offset;
  } enf_cfg_slice_t;

  typedef struct packed {
    logic [1:0]            reserved;
    logic [DivWidth-1:0]   div;
    logic [6:0]            chain_count;
    logic [ShiftWidth-1:0] chain_length;
  } enf_cfg_chain_t;

  typedef struct packed {
    logic [GroupCount-1:0] groups;
    logic [4:0]            pulse_spacing;
    logic [2:0]            pulse_count;
    logic [7:0]            se_settle;
  } enf_cfg_capture_t;

  typedef struct packed {
    enf_cfg_capture_t capture;
    enf_cfg_chain_t   chain;
    enf_cfg_slice_t   slice;
  } enf_cfg_t;

  typedef struct packed {
    logic                 clear_lost;
    logic [26:0]          reserved;
    logic [PageWidth-1:0] page;
  } enf_status_select_t;

  typedef struct packed {
    logic [7:0]             marker;
    logic [1:0]             reserved;
    logic                   stream_error;
    logic                   repair_pending;
    logic                   unrepairable;
    logic                   mbist_fail;
    logic                   mbist_done;
    logic                   mbist_busy;
    logic                   fail_log_overflow;
    logic                   capture_overrun;
    logic                   unobserved_pattern;
    logic                   invalid_pattern;
    logic                   scan_fail;
    logic                   config_error;
    logic                   config_valid;
    logic                   results_pending;
    logic                   results_lost;
    logic                   available;
    logic [NodeIdWidth-1:0] node_id;
  } enf_node_status_t;

  // undefined marks codes 6 to 15 or a set reserved bit, which are only counted
  typedef struct packed {
    logic          valid;
    logic          undefined;
    enf_ctrl_cmd_e command;
  } enf_ctrl_cmd_t;

  typedef struct packed {
    logic [CounterWidth-1:0] header_errors;
    logic [CounterWidth-1:0] crc_errors;
    logic [CounterWidth-1:0] truncations;
    logic [CounterWidth-1:0] ownership_errors;
    logic [CounterWidth-1:0] framing_errors;
    enf_err_code_e           last_code;
    logic [WordWidth-1:0]    last_header;
  } enf_ingress_errors_t;

  // control ring
  typedef enum logic {
    CTRL_REQUESTER_APB  = 1'b0,
    CTRL_REQUESTER_FUSE = 1'b1
  } enf_ctrl_requester_e;

  typedef struct packed {
    logic                     valid;
    enf_ctrl_requester_e      requester;
    enf_ctrl_ring_op_e        op;
    logic [NodeIdWidth-1:0]   node;
    logic [CtrlAddrWidth-1:0] addr;
    logic [WordWidth-1:0]     data;
    logic                     response;
    logic                     error;
  } enf_ctrl_word_t;

  typedef struct packed {
    logic                     valid;
    enf_ctrl_ring_op_e        op;
    logic [NodeIdWidth-1:0]   node;
    logic [CtrlAddrWidth-1:0] addr;
    logic [WordWidth-1:0]     data;
  } enf_ctrl_req_t;

  typedef struct packed {
    logic                 valid;
    logic                 error;
    logic [WordWidth-1:0] data;
  } enf_ctrl_resp_t;

  // node register addresses
  localparam logic [CtrlAddrWidth-1:0] NodeRegInfo = 7'h00;
  localparam logic [CtrlAddrWidth-1:0] NodeRegStatus = 7'h01;
  localparam logic [CtrlAddrWidth-1:0] NodeRegIrqStatus = 7'h02;
  localparam logic [CtrlAddrWidth-1:0] NodeRegIrqEnable = 7'h03;
  localparam logic [CtrlAddrWidth-1:0] NodeRegUnrepairable = 7'h04;
  localparam logic [CtrlAddrWidth-1:0] NodeRegRepairClear = 7'h05;
  localparam logic [CtrlAddrWidth-1:0] NodeRegCfgStage0 = 7'h08;
  localparam logic [CtrlAddrWidth-1:0] NodeRegCfgCommit = 7'h0B;
  localparam logic [CtrlAddrWidth-1:0] NodeRegAction = 7'h0C;
  localparam logic [CtrlAddrWidth-1:0] NodeRegStoreRemove = 7'h0D;
  localparam logic [CtrlAddrWidth-1:0] NodeRegPage = 7'h10;
  localparam logic [CtrlAddrWidth-1:0] NodeRegRepair = 7'h40;

  // memories
  typedef struct packed {
    logic                    rd_en;
    logic [MemAddrWidth-1:0] rd_addr;
    logic                    wr_en;
    logic [MemAddrWidth-1:0] wr_addr;
    logic [MemDataWidth-1:0] wr_data;
  } enf_mem_req_t;

  typedef struct packed {
    logic       present;
    logic       two_port;
    logic [3:0] addr_bits;
    logic [1:0] column_mux_log2;
    logic [5:0] data_width_minus_one;
  } enf_mem_desc_t;

  typedef struct packed {
    logic                   valid;
    logic                   multi;
    logic                   column1_valid;
    logic [ColumnWidth-1:0] column1;
    logic                   column0_valid;
    logic [ColumnWidth-1:0] column0;
    logic [RowWidth-1:0]    row;
  } enf_mem_fail_t;

  typedef struct packed {
    logic                      valid;
    logic                      invalid;
    logic [PatternIdWidth-1:0] pattern;
    logic [ChainIdWidth-1:0]   chain;
    logic [ShiftWidth-1:0]     shift;
  } enf_scan_log_entry_t;

  typedef struct packed {
    logic                   column1_enable;
    logic [ColumnWidth-1:0] column1;
    logic                   column0_enable;
    logic [ColumnWidth-1:0] column0;
    logic                   row1_enable;
    logic [RowWidth-1:0]    row1;
    logic                   row0_enable;
    logic [RowWidth-1:0]    row0;
  } enf_repair_reg_t;

  typedef struct packed {
    logic [RepairSlots-1:0] fused;
    enf_repair_reg_t        slots;
  } enf_repair_state_t;

  // memory test
  localparam int unsigned BackgroundCount = 4;
  localparam int unsigned MarchElementIdWidth = 3;
  localparam int unsigned LaneCountWidth = 3;
  localparam int unsigned BistCapWidth = 9;
  localparam int unsigned CmdErrorWidth = 4;

  typedef enum logic [CmdErrorWidth-1:0] {
    CMD_ERR_NONE         = 4'd0,
    CMD_ERR_SCAN_BUSY    = 4'd1,
    CMD_ERR_SESSION_BUSY = 4'd2,
    CMD_ERR_ILLEGAL      = 4'd3,
    CMD_ERR_ACTION_BUSY  = 4'd4,
    CMD_ERR_NO_BIRA      = 4'd5,
    CMD_ERR_ACTION_CODE  = 4'd6,
    CMD_ERR_STOPPED      = 4'd7
  } enf_cmd_error_e;

  typedef enum logic [1:0] {
    BG_SOLID        = 2'd0,
    BG_CHECKERBOARD = 2'd1,
    BG_ROW_STRIPE   = 2'd2,
    BG_COLUMN       = 2'd3
  } enf_background_e;

  typedef struct packed {
    logic                  valid;
    logic [MemIdWidth-1:0] memory;
  } enf_lane_event_t;

  typedef struct packed {
    logic           valid;
    enf_cmd_error_e code;
  } enf_cmd_error_t;

  typedef struct packed {
    logic                           valid;
    enf_background_e                background;
    logic [MarchElementIdWidth-1:0] element;
    logic                           multi;
    logic                           column1_valid;
    logic                           column0_valid;
    logic [MemIdWidth-1:0]          memory;
    logic [RowWidth-1:0]            row;
    logic [MemAddrWidth-1:0]        address;
    logic [ColumnWidth-1:0]         column1;
    logic [ColumnWidth-1:0]         column0;
  } enf_mem_log_entry_t;

  typedef struct packed {
    logic [LaneCountWidth-1:0] lanes_requested;
    logic [LaneCountWidth-1:0] lanes_granted;
    logic                      busy;
    logic                      done;
    logic                      fail;
    enf_cmd_error_e            last_error;
    logic [7:0]                error_count;
    logic [MemPerNode-1:0]     select;
    logic [MemPerNode-1:0]     tested;
    logic [MemPerNode-1:0]     failed;
    logic [4:0]                log_count;
    logic [7:0]                log_overflow;
    logic [WordWidth-1:0]      setup;
  } enf_mbist_status_t;

  typedef struct packed {
    logic                  valid;
    logic [MemIdWidth-1:0] memory;
    logic                  failed;
    logic                  repairable;
    enf_repair_reg_t       slots;
  } enf_bira_result_t;

  typedef struct packed {
    logic            repairable;
    enf_repair_reg_t slots;
  } enf_store_entry_t;

  typedef struct packed {
    logic                   valid;
    logic [MemIdWidth-1:0]  memory;
    logic [RepairSlots-1:0] mask;
  } enf_store_remove_t;

  typedef struct packed {
    logic                  valid;
    logic [MemIdWidth-1:0] memory;
    logic [1:0]            slot;
    logic                  enable;
    logic                  fused;
    logic [RowWidth-1:0]   address;
  } enf_slot_merge_t;

  typedef struct packed {
    logic               valid;
    logic               reserved_set;
    enf_repair_action_e code;
  } enf_action_req_t;

  typedef struct packed {
    logic       valid;
    logic [3:0] code;
  } enf_command_req_t;

  typedef struct packed {
    logic                     done;
    logic [14:0]              reserved;
    logic [FuseAddrWidth-1:0] length_n;
    logic [FuseAddrWidth-1:0] length;
  } enf_fuse_block_header_t;

  typedef struct packed {
    logic [FuseMemNumWidth-1:0] memory;
    logic [RepairSlots-1:0]     slot_mask;
  } enf_fuse_record_head_t;

  typedef struct packed {
    logic                     read_en;
    logic                     program_en;
    logic [FuseAddrWidth-1:0] addr;
    logic [FuseBitWidth-1:0]  bit_index;
  } enf_fuse_req_t;

  function automatic logic [31:0] crc32_word(input logic [31:0] crc, input logic [31:0] data);
    logic [31:0] state;
    state = crc ^ data;
    for (int unsigned step = 0; step < 32; step++) begin
      state = {1'b0, state[31:1]} ^ (state[0] ? CrcPolynomial : 32'd0);
    end
    return state;
  endfunction

  function automatic enf_owner_e owner_of_source(input enf_source_e source);
    unique case (source)
      SRC_TAP:  return OWNER_TAP;
      SRC_AXIS: return OWNER_AXIS;
      default:  return OWNER_TEST_PORT;
    endcase
  endfunction

endpackage
