module enf_tap_ctrl_checker
  import enf_tap_pkg::*;
(
    input logic                         tck,
    input logic                         tck_rst_n,
    input logic                         tms,
    input enf_tap_state_e               state_q,
    input logic           [IrWidth-1:0] ctrl_data_instruction,
    input logic                         ctrl_logic_reset_q
);

  // properties sample the reset synchronously, the design resets asynchronously
  /* verilator lint_off SYNCASYNCNET */

  logic reset_seen;

  enf_first_reset_monitor u_first_reset_monitor (
      .clk       (tck),
      .rst_n     (tck_rst_n),
      .reset_seen(reset_seen)
  );

  logic [4:0] reset_cycles_q;

  default clocking @(posedge tck);
  endclocking

  default disable iff (!tck_rst_n || !reset_seen);

  // reference state diagram, arranged by the value of tms
  function automatic enf_tap_state_e reference_next(input enf_tap_state_e state,
                                                    input logic tms_value);
    if (tms_value) begin
      unique case (state)
        TAP_TEST_LOGIC_RESET, TAP_SELECT_IR: return TAP_TEST_LOGIC_RESET;
        TAP_RUN_TEST_IDLE, TAP_UPDATE_DR, TAP_UPDATE_IR: return TAP_SELECT_DR;
        TAP_SELECT_DR: return TAP_SELECT_IR;
        TAP_CAPTURE_DR, TAP_SHIFT_DR: return TAP_EXIT1_DR;
        TAP_EXIT1_DR, TAP_EXIT2_DR: return TAP_UPDATE_DR;
        TAP_PAUSE_DR: return TAP_EXIT2_DR;
        TAP_CAPTURE_IR, TAP_SHIFT_IR: return TAP_EXIT1_IR;
        TAP_EXIT1_IR, TAP_EXIT2_IR: return TAP_UPDATE_IR;
        TAP_PAUSE_IR: return TAP_EXIT2_IR;
        default: return TAP_TEST_LOGIC_RESET;
      endcase
    end
    unique case (state)
      TAP_TEST_LOGIC_RESET, TAP_RUN_TEST_IDLE, TAP_UPDATE_DR, TAP_UPDATE_IR:
      return TAP_RUN_TEST_IDLE;
      TAP_SELECT_DR: return TAP_CAPTURE_DR;
      TAP_CAPTURE_DR, TAP_SHIFT_DR, TAP_EXIT2_DR: return TAP_SHIFT_DR;
      TAP_EXIT1_DR, TAP_PAUSE_DR: return TAP_PAUSE_DR;
      TAP_SELECT_IR: return TAP_CAPTURE_IR;
      TAP_CAPTURE_IR, TAP_SHIFT_IR, TAP_EXIT2_IR: return TAP_SHIFT_IR;
      TAP_EXIT1_IR, TAP_PAUSE_IR: return TAP_PAUSE_IR;
      default: return TAP_TEST_LOGIC_RESET;
    endcase
  endfunction

  // state diagram
  a_next_state :
  assert property (1'b1 |=> state_q == reference_next($past(state_q), $past(tms)));

  a_five_tms_high :
  assert property (tms [* 5] |=> state_q == TAP_TEST_LOGIC_RESET && ctrl_logic_reset_q);

  a_reset_flag :
  assert property (ctrl_logic_reset_q == (state_q == TAP_TEST_LOGIC_RESET));

  // instruction register
  a_bypass_after_reset_state :
  assert property (state_q == TAP_TEST_LOGIC_RESET |=> ctrl_data_instruction == InstrBypass);

  a_instruction_only_at_update :
  assert property (state_q != TAP_UPDATE_IR && state_q != TAP_TEST_LOGIC_RESET |=> $stable(
      ctrl_data_instruction
  ));

  c_update_ir :
  cover property (state_q == TAP_UPDATE_IR);

  // tck edges since the tck reset, saturating
  always_ff @(posedge tck or negedge tck_rst_n) begin
    if (!tck_rst_n) begin
      reset_cycles_q <= '0;
    end else if (reset_cycles_q != '1) begin
      reset_cycles_q <= reset_cycles_q + 1'b1;
    end
  end

  // an instruction scan from test-logic-reset takes at least eight edges
  c_scan_after_trst :
  cover property (state_q == TAP_UPDATE_IR && reset_cycles_q < 5'd16);

  /* verilator lint_on SYNCASYNCNET */

endmodule

bind enf_tap_ctrl enf_tap_ctrl_checker u_enf_tap_ctrl_checker (
    .tck                  (tck),
    .tck_rst_n            (tck_rst_n),
    .tms                  (tms),
    .state_q              (state_q),
    .ctrl_data_instruction(ctrl_data_instruction),
    .ctrl_logic_reset_q   (ctrl_logic_reset_q)
);
