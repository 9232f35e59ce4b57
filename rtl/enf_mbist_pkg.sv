package enf_mbist_pkg;
  import enf_pkg::*;

  localparam int unsigned OpIdWidth = 2;
  localparam int unsigned OffsetWidth = 3;
  localparam int unsigned ColumnMuxWidth = 2;
  localparam int unsigned DataBitWidth = 5;
  localparam int unsigned ElementCountWidth = 4;
  localparam int unsigned AddrBitsWidth = 4;
  localparam int unsigned MbistWords = 10;
  localparam int unsigned MbistSlotWidth = 4;
  localparam int unsigned SaturatedWidth = 8;
  localparam int unsigned LogCountWidth = 5;

  // cycles from the request edge of a read to its fail record
  localparam int unsigned CollarLatency = 4;

  // packet words
  typedef struct packed {
    logic [15:0]                  reserved_high;
    logic [ElementCountWidth-1:0] element_count;
    logic [2:0]                   algorithm;
    logic                         fast_column;
    logic [BackgroundCount-1:0]   backgrounds;
    logic                         reserved_low;
    logic [LaneCountWidth-1:0]    lanes;
  } enf_mbist_setup_t;

  typedef struct packed {
    logic [15:0]     reserved;
    logic [3:0][2:0] ops;
    logic [1:0]      op_count;
    logic [1:0]      direction;
  } enf_mbist_element_word_t;

  // program as the lanes run it
  typedef struct packed {
    logic                                   down;
    logic [OpIdWidth-1:0]                   last_op;
    enf_march_op_e [MarchOpsPerElement-1:0] ops;
  } enf_march_element_t;

  typedef struct packed {
    enf_march_element_t [MarchElements-1:0] elements;
    logic [MarchElementIdWidth-1:0]         last_element;
    logic [BackgroundCount-1:0]             backgrounds;
    logic                                   fast_column;
  } enf_march_program_t;

  // memory shape of the lane
  typedef struct packed {
    logic [MemPerNode-1:0]     select;
    logic [ColumnMuxWidth-1:0] column_mux_log2;
    logic [RowWidth-1:0]       row_max;
    logic [OffsetWidth-1:0]    offset_max;
    logic [MemDataWidth-1:0]   width_mask;
  } enf_mbist_shape_t;

  // one operation between the lane stages
  typedef struct packed {
    logic                           valid;
    logic                           last;
    enf_march_op_e                  op;
    enf_background_e                background;
    logic [MarchElementIdWidth-1:0] element;
    logic [RowWidth-1:0]            row;
    logic [OffsetWidth-1:0]         offset;
  } enf_march_step_t;

  // read expected by the collar
  typedef struct packed {
    logic                           valid;
    logic                           read;
    logic                           last;
    enf_background_e                background;
    logic [MarchElementIdWidth-1:0] element;
    logic [MemAddrWidth-1:0]        address;
    logic [MemDataWidth-1:0]        expected;
  } enf_collar_check_t;

  typedef struct packed {
    logic                  valid;
    logic                  failed;
    logic [MemIdWidth-1:0] memory;
  } enf_lane_done_t;

  // built-in algorithms
  function automatic enf_march_element_t march_element(input logic down, input int unsigned count,
                                                       input enf_march_op_e op0,
                                                       input enf_march_op_e op1);
    enf_march_element_t element;
    element         = '0;
    element.down    = down;
    element.last_op = OpIdWidth'(count - 1);
    element.ops[0]  = op0;
    element.ops[1]  = op1;
    return element;
  endfunction

endpackage
