package enf_scan_pkg;

  import enf_pkg::*;

  // sizes
  localparam int unsigned ShiftCountWidth = ShiftWidth + 1;
  localparam int unsigned BitPosWidth = 7;
  localparam int unsigned LagWidth = 4;
  localparam int unsigned SlotWidth = 3;
  localparam int unsigned CaptureCountWidth = 10;
  localparam int unsigned ListCountWidth = 4;
  localparam int unsigned LogCountWidth = 5;
  localparam int unsigned OverflowWidth = 8;
  localparam int unsigned GenerationWidth = 3;
  localparam int unsigned PopCountWidth = 7;

  // bit position at or past the last chain
  localparam logic [BitPosWidth-1:0] BitPosEnd = BitPosWidth'(ChainCount);

  typedef enum logic [1:0] {
    PHASE_IDLE    = 2'd0,
    PHASE_PREFIX0 = 2'd1,
    PHASE_PREFIX1 = 2'd2,
    PHASE_DATA    = 2'd3
  } enf_scan_phase_e;

  typedef enum logic [2:0] {
    SCAN_WORD_NONE            = 3'd0,
    SCAN_WORD_STREAM_HEADER   = 3'd1,
    SCAN_WORD_PREFIX0         = 3'd2,
    SCAN_WORD_PREFIX1         = 3'd3,
    SCAN_WORD_DATA            = 3'd4,
    SCAN_WORD_STREAM_TRAILER  = 3'd5,
    SCAN_WORD_CAPTURE_TRAILER = 3'd6
  } enf_scan_word_e;

  // position of a shift-data word inside its pattern
  typedef struct packed {
    enf_scan_phase_e            phase;
    logic [ShiftCountWidth-1:0] shift;
    logic [SlotWidth-1:0]       slot;
    logic [DivWidth-1:0]        word;
    logic [BitPosWidth-1:0]     bit_pos;
    logic                       last;
    logic                       returning;
  } enf_scan_cursor_t;

  // a delivered word of a stream or capture packet, one stage behind the hop register
  typedef struct packed {
    logic                 valid;
    enf_scan_word_e       kind;
    logic                 ignored;
    logic                 trailer_ok;
    logic [WordWidth-1:0] data;
    enf_scan_cursor_t     cursor;
  } enf_scan_word_t;

  // verdict of a result, pending until its pattern ends
  typedef struct packed {
    logic pending;
    logic good;
  } enf_scan_state_t;

  typedef struct packed {
    logic valid;
    logic good;
  } enf_scan_verdict_t;

  // a shift on its way from the vector to the comparator and the return buffer
  typedef struct packed {
    logic                       compare;
    logic                       return_write;
    logic                       generation;
    enf_scan_state_t            state;
    logic [PatternIdWidth-1:0]  pattern;
    logic [ShiftCountWidth-1:0] shift;
    logic [SlotWidth-1:0]       slot;
  } enf_scan_item_t;

  // a pattern that failed, with the indices it names
  typedef struct packed {
    logic                      load_valid;
    logic [PatternIdWidth-1:0] load_index;
    logic                      unload_valid;
    logic [PatternIdWidth-1:0] unload_index;
  } enf_scan_failure_t;

  // scan results as page 1 shows them
  typedef struct packed {
    logic [ChainCount-1:0]                           sticky;
    logic [LogCountWidth-1:0]                        log_count;
    logic [OverflowWidth-1:0]                        log_overflow;
    logic [ListCountWidth-1:0]                       invalid_count;
    logic [ListCountWidth-1:0]                       unobserved_count;
    logic [PatternListDepth-1:0][PatternIdWidth-1:0] invalid_list;
    logic [PatternListDepth-1:0][PatternIdWidth-1:0] unobserved_list;
  } enf_scan_results_t;

  // scan bits of the node status word
  typedef struct packed {
    logic results_pending;
    logic scan_fail;
    logic invalid_pattern;
    logic unobserved_pattern;
    logic capture_overrun;
    logic fail_log_overflow;
    logic stream_error;
  } enf_scan_flags_t;

  function automatic enf_scan_state_t resolve(input enf_scan_state_t state,
                                              input enf_scan_verdict_t verdict);
    enf_scan_state_t result;
    result = state;
    if (state.pending && verdict.valid) begin
      result.pending = 1'b0;
      result.good    = verdict.good;
    end
    return result;
  endfunction

  // chains below the count
  function automatic logic [ChainCount-1:0] chain_mask(input logic [6:0] count);
    logic [ChainCount-1:0] mask;
    for (int unsigned chain = 0; chain < ChainCount; chain++) begin
      mask[chain] = 7'(chain) < count;
    end
    return mask;
  endfunction

  // return lag, the smallest number of shifts that spans eight words
  function automatic logic [LagWidth-1:0] return_lag(input logic [DivWidth-1:0] div);
    if (div >= DivWidth'(8)) return LagWidth'(1);
    if (div >= DivWidth'(4)) return LagWidth'(2);
    if (div == DivWidth'(3)) return LagWidth'(3);
    if (div == DivWidth'(2)) return LagWidth'(4);
    return LagWidth'(8);
  endfunction

  function automatic logic [SliceMaxWidth-1:0] width_mask(input logic [FieldWidthWidth-1:0] width);
    logic [SliceMaxWidth-1:0] mask;
    for (int unsigned index = 0; index < SliceMaxWidth; index++) begin
      mask[index] = FieldWidthWidth'(index) < width;
    end
    return mask;
  endfunction

endpackage
