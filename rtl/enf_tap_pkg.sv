package enf_tap_pkg;

  // sizes
  localparam int unsigned IrWidth = 4;
  localparam int unsigned PacketWidth = 33;
  localparam int unsigned TapStatusWidth = 32;
  localparam int unsigned TapFifoDepth = 8;
  localparam int unsigned TapFifoCountWidth = $clog2(TapFifoDepth + 1);

  // instructions, every other code selects bypass
  localparam logic [IrWidth-1:0] IrCaptureValue = 4'b0001;
  localparam logic [IrWidth-1:0] InstrPacket = 4'h2;
  localparam logic [IrWidth-1:0] InstrTapStatus = 4'h3;
  localparam logic [IrWidth-1:0] InstrBypass = 4'hF;

  typedef enum logic [3:0] {
    TAP_TEST_LOGIC_RESET = 4'd0,
    TAP_RUN_TEST_IDLE    = 4'd1,
    TAP_SELECT_DR        = 4'd2,
    TAP_CAPTURE_DR       = 4'd3,
    TAP_SHIFT_DR         = 4'd4,
    TAP_EXIT1_DR         = 4'd5,
    TAP_PAUSE_DR         = 4'd6,
    TAP_EXIT2_DR         = 4'd7,
    TAP_UPDATE_DR        = 4'd8,
    TAP_SELECT_IR        = 4'd9,
    TAP_CAPTURE_IR       = 4'd10,
    TAP_SHIFT_IR         = 4'd11,
    TAP_EXIT1_IR         = 4'd12,
    TAP_PAUSE_IR         = 4'd13,
    TAP_EXIT2_IR         = 4'd14,
    TAP_UPDATE_IR        = 4'd15
  } enf_tap_state_e;

  typedef struct packed {
    logic capture;
    logic shift;
    logic update;
  } enf_tap_dr_strobe_t;

  typedef struct packed {
    logic [TapStatusWidth-10:0]   reserved;
    logic [TapFifoCountWidth-1:0] fifo_level;
    logic                         owner;
    logic                         dropped;
    logic                         fifo_empty;
    logic                         fifo_full;
    logic                         core_reset;
  } enf_tap_status_t;

  typedef struct packed {
    logic                          last;
    logic [enf_pkg::WordWidth-1:0] data;
  } enf_tap_word_t;

endpackage
