module enf_tap_ctrl
  import enf_tap_pkg::*;
(
    input logic tck,
    input logic tck_rst_n,
    input logic tms,
    input logic tdi,

    input  logic tdo_data_serial,
    output logic tdo,
    output logic tdo_en,

    output logic               [IrWidth-1:0] ctrl_data_instruction,
    output enf_tap_dr_strobe_t               ctrl_data_strobe,
    output logic                             ctrl_data_update_next,
    output logic                             ctrl_logic_reset_q
);

  enf_tap_state_e               state_q;
  enf_tap_state_e               state_d;

  logic           [IrWidth-1:0] ir_shift_q;
  logic           [IrWidth-1:0] ir_shift_d;
  logic                         ir_shift_enable;
  logic           [IrWidth-1:0] ir_q;
  logic           [IrWidth-1:0] ir_d;
  logic                         ir_enable;

  logic                         shift_ir;
  logic                         shift_dr;
  logic                         tdo_q;
  logic                         tdo_en_q;

  // ieee 1149.1 state machine
  always_comb begin
    unique case (state_q)
      TAP_TEST_LOGIC_RESET: state_d = tms ? TAP_TEST_LOGIC_RESET : TAP_RUN_TEST_IDLE;
      TAP_RUN_TEST_IDLE:    state_d = tms ? TAP_SELECT_DR : TAP_RUN_TEST_IDLE;
      TAP_SELECT_DR:        state_d = tms ? TAP_SELECT_IR : TAP_CAPTURE_DR;
      TAP_CAPTURE_DR:       state_d = tms ? TAP_EXIT1_DR : TAP_SHIFT_DR;
      TAP_SHIFT_DR:         state_d = tms ? TAP_EXIT1_DR : TAP_SHIFT_DR;
      TAP_EXIT1_DR:         state_d = tms ? TAP_UPDATE_DR : TAP_PAUSE_DR;
      TAP_PAUSE_DR:         state_d = tms ? TAP_EXIT2_DR : TAP_PAUSE_DR;
      TAP_EXIT2_DR:         state_d = tms ? TAP_UPDATE_DR : TAP_SHIFT_DR;
      TAP_UPDATE_DR:        state_d = tms ? TAP_SELECT_DR : TAP_RUN_TEST_IDLE;
      TAP_SELECT_IR:        state_d = tms ? TAP_TEST_LOGIC_RESET : TAP_CAPTURE_IR;
      TAP_CAPTURE_IR:       state_d = tms ? TAP_EXIT1_IR : TAP_SHIFT_IR;
      TAP_SHIFT_IR:         state_d = tms ? TAP_EXIT1_IR : TAP_SHIFT_IR;
      TAP_EXIT1_IR:         state_d = tms ? TAP_UPDATE_IR : TAP_PAUSE_IR;
      TAP_PAUSE_IR:         state_d = tms ? TAP_EXIT2_IR : TAP_PAUSE_IR;
      TAP_EXIT2_IR:         state_d = tms ? TAP_UPDATE_IR : TAP_SHIFT_IR;
      TAP_UPDATE_IR:        state_d = tms ? TAP_SELECT_DR : TAP_RUN_TEST_IDLE;
      default:              state_d = TAP_TEST_LOGIC_RESET;
    endcase
  end

  always_ff @(posedge tck or negedge tck_rst_n) begin
    if (!tck_rst_n) begin
      state_q <= TAP_TEST_LOGIC_RESET;
    end else begin
      state_q <= state_d;
    end
  end

  // a flop of its own, so the flag crosses into the core domain free of decode glitches
  always_ff @(posedge tck or negedge tck_rst_n) begin
    if (!tck_rst_n) begin
      ctrl_logic_reset_q <= 1'b1;
    end else begin
      ctrl_logic_reset_q <= state_d == TAP_TEST_LOGIC_RESET;
    end
  end

  // instruction register
  assign shift_ir = state_q == TAP_SHIFT_IR;
  assign shift_dr = state_q == TAP_SHIFT_DR;

  always_comb begin
    ir_shift_d      = ir_shift_q;
    ir_shift_enable = 1'b0;
    if (state_q == TAP_CAPTURE_IR) begin
      ir_shift_d      = IrCaptureValue;
      ir_shift_enable = 1'b1;
    end else if (shift_ir) begin
      ir_shift_d      = {tdi, ir_shift_q[IrWidth-1:1]};
      ir_shift_enable = 1'b1;
    end
  end

  always_ff @(posedge tck or negedge tck_rst_n) begin
    if (!tck_rst_n) begin
      ir_shift_q <= IrCaptureValue;
    end else if (ir_shift_enable) begin
      ir_shift_q <= ir_shift_d;
    end
  end

  always_comb begin
    ir_d      = ir_q;
    ir_enable = 1'b0;
    if (state_q == TAP_TEST_LOGIC_RESET) begin
      ir_d      = InstrBypass;
      ir_enable = ir_q != InstrBypass;
    end else if (state_q == TAP_UPDATE_IR) begin
      ir_d      = ir_shift_q;
      ir_enable = 1'b1;
    end
  end

  always_ff @(posedge tck or negedge tck_rst_n) begin
    if (!tck_rst_n) begin
      ir_q <= InstrBypass;
    end else if (ir_enable) begin
      ir_q <= ir_d;
    end
  end

  assign ctrl_data_instruction = ir_q;
  assign ctrl_data_strobe.capture = state_q == TAP_CAPTURE_DR;
  assign ctrl_data_strobe.shift = shift_dr;
  assign ctrl_data_strobe.update = state_q == TAP_UPDATE_DR;
  assign ctrl_data_update_next = state_d == TAP_UPDATE_DR;

  // test data out, on the falling edge
  always_ff @(negedge tck or negedge tck_rst_n) begin
    if (!tck_rst_n) begin
      tdo_q    <= 1'b0;
      tdo_en_q <= 1'b0;
    end else begin
      tdo_q    <= shift_ir ? ir_shift_q[0] : shift_dr && tdo_data_serial;
      tdo_en_q <= shift_ir || shift_dr;
    end
  end

  assign tdo    = tdo_q;
  assign tdo_en = tdo_en_q;

endmodule
