package enf_fuse_pkg;
  import enf_pkg::*;

  // array and record sizes
  localparam int unsigned FuseEndWidth = FuseAddrWidth + 1;
  localparam int unsigned FusePulseWidth = 16;
  localparam int unsigned RecordHeadBits = $bits(enf_fuse_record_head_t);
  localparam int unsigned RecordMaxBits = RecordHeadBits + 2 * RowWidth + 2 * ColumnWidth + 1;
  localparam int unsigned RecordLengthWidth = 6;
  localparam int unsigned BlockBitsWidth = FuseAddrWidth + 5;
  localparam int unsigned RecordBitsWidth = 18;
  localparam int unsigned RecordWordsWidth = RecordBitsWidth - 5;
  localparam int unsigned MemCountWidth = 12;
  localparam int unsigned SkipCountWidth = 7;
  localparam int unsigned OutstandingWidth = 8;
  localparam int unsigned QueueDepth = 4;
  localparam int unsigned QueueLevelWidth = 3;
  localparam int unsigned CommandWidth = $bits(enf_ctrl_cmd_e);

  // parser window, one record plus one word fits with room to spare
  localparam int unsigned ParseBufferBits = 96;
  localparam int unsigned ParseCountWidth = 7;
  localparam int unsigned ParseRoomIdle = ParseBufferBits - WordWidth;
  localparam int unsigned ParseRoomBusy = ParseBufferBits - 2 * WordWidth;

  // packer window, a partial word plus one record
  localparam int unsigned PackBufferBits = WordWidth + RecordMaxBits;
  localparam int unsigned PackCountWidth = 7;

  localparam logic [FuseEndWidth-1:0] FuseWordsTotal = FuseEndWidth'(FuseWords);

  // repair word pair fields
  localparam int unsigned PairEnableLow = 9;
  localparam int unsigned PairFusedLow = 10;
  localparam int unsigned PairEnableHigh = 25;
  localparam int unsigned PairFusedHigh = 26;
  localparam int unsigned PairAddressHigh = 16;
  localparam int unsigned PairFlag = 31;

  // merge and store removal data bits
  localparam int unsigned MergeEnableBit = 9;
  localparam int unsigned MergeFusedBit = 10;
  localparam int unsigned RemoveMaskLsb = 8;

  // fuse status word
  typedef struct packed {
    logic [6:0]                 reserved;
    logic [CommandWidth-1:0]    command;
    logic [QueueLevelWidth-1:0] queue_level;
    logic                       node_error;
    logic                       bira_absent;
    logic                       no_space;
    logic                       burn_error;
    logic                       burn_done;
    logic                       busy;
    logic                       header_error;
    logic                       load_error;
    logic                       load_done;
    logic [FuseEndWidth-1:0]    array_end;
  } enf_fuse_status_t;

  typedef logic [FuseMemNumWidth-1:0] enf_fuse_mem_num_t;

  typedef struct packed {
    logic [NodeIdWidth-1:0] node;
    logic [MemIdWidth-1:0]  memory;
    logic [RepairSlots-1:0] mask;
    logic [RowWidth-1:0]    column1;
    logic [RowWidth-1:0]    column0;
    logic [RowWidth-1:0]    row1;
    logic [RowWidth-1:0]    row0;
  } enf_fuse_record_t;

  typedef struct packed {
    logic [RecordLengthWidth-1:0] length;
    logic [RecordMaxBits-1:0]     bits;
  } enf_fuse_record_bits_t;

  typedef enum logic [3:0] {
    DIST_IDLE,
    DIST_LOAD_CLEAR,
    DIST_LOAD_WALK,
    DIST_ANALYZE,
    DIST_BURN_CHECK,
    DIST_BURN_PROGRAM,
    DIST_BURN_MERGE,
    DIST_SOFT,
    DIST_DRAIN,
    DIST_FINISH
  } enf_dist_state_e;

  typedef enum logic [1:0] {
    FUSE_IDLE,
    FUSE_READ_WAIT,
    FUSE_PULSE,
    FUSE_RECOVER
  } enf_fuse_state_e;

  typedef enum logic [2:0] {
    WALK_IDLE,
    WALK_HEADER_READ,
    WALK_HEADER_WAIT,
    WALK_BLOCK_WAIT,
    WALK_RECORD_READ,
    WALK_RECORD_WAIT
  } enf_walk_state_e;

  typedef enum logic [2:0] {
    BURN_IDLE,
    BURN_FETCH,
    BURN_FETCH_WAIT,
    BURN_PROGRAM,
    BURN_PULSE_WAIT,
    BURN_READ,
    BURN_READ_WAIT
  } enf_burn_state_e;

  // record length from its slot mask
  function automatic logic [RecordLengthWidth-1:0] record_length(
      input logic [RepairSlots-1:0] mask);
    logic [RecordLengthWidth-1:0] length;
    length = RecordLengthWidth'(RecordHeadBits + 1);
    if (mask[0]) length = length + RecordLengthWidth'(RowWidth);
    if (mask[1]) length = length + RecordLengthWidth'(RowWidth);
    if (mask[2]) length = length + RecordLengthWidth'(ColumnWidth);
    if (mask[3]) length = length + RecordLengthWidth'(ColumnWidth);
    return length;
  endfunction

  // record bit stream of one memory, parity last
  function automatic enf_fuse_record_bits_t record_encode(input enf_fuse_record_t record);
    enf_fuse_record_bits_t                     encoded;
    logic                  [RecordMaxBits-1:0] bits;
    int unsigned                               position;
    bits = '0;
    bits[RepairSlots-1:0] = record.mask;
    bits[RecordHeadBits-1:RepairSlots] = {record.node, record.memory};
    position = RecordHeadBits;
    if (record.mask[0]) begin
      bits = bits | (RecordMaxBits'(record.row0) << position);
      position = position + RowWidth;
    end
    if (record.mask[1]) begin
      bits = bits | (RecordMaxBits'(record.row1) << position);
      position = position + RowWidth;
    end
    if (record.mask[2]) begin
      bits = bits | (RecordMaxBits'(record.column0[ColumnWidth-1:0]) << position);
      position = position + ColumnWidth;
    end
    if (record.mask[3]) begin
      bits = bits | (RecordMaxBits'(record.column1[ColumnWidth-1:0]) << position);
      position = position + ColumnWidth;
    end
    bits = bits | (RecordMaxBits'(^bits) << position);
    encoded.bits = bits;
    encoded.length = RecordLengthWidth'(position + 1);
    return encoded;
  endfunction

endpackage
