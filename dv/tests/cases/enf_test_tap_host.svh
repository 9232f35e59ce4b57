typedef enum int {
  HOST_TEST_LOGIC_RESET,
  HOST_RUN_TEST_IDLE,
  HOST_SELECT_DR,
  HOST_CAPTURE_DR,
  HOST_SHIFT_DR,
  HOST_EXIT1_DR,
  HOST_PAUSE_DR,
  HOST_EXIT2_DR,
  HOST_UPDATE_DR,
  HOST_SELECT_IR,
  HOST_CAPTURE_IR,
  HOST_SHIFT_IR,
  HOST_EXIT1_IR,
  HOST_PAUSE_IR,
  HOST_EXIT2_IR,
  HOST_UPDATE_IR
} enf_host_tap_state_e;

// TAP periods driven one by one against an IEEE 1149.1 state diagram of the host's own, which
// holds the first two edges after trst_n as the specification gives, with tdo_en checked in every
// period
virtual class enf_test_tap_host extends enf_test_ports;
  enf_host_tap_state_e host_state;
  int unsigned         host_held_edges;
  int unsigned         host_visits        [enf_host_tap_state_e];
  int unsigned         host_tdo_en_errors;

  function new(input enf_env env, input string name);
    super.new(env, name, PORTS_TAP_ROUTE);
    host_state = HOST_TEST_LOGIC_RESET;
  endfunction

  static function enf_host_tap_state_e host_next(input enf_host_tap_state_e state, input bit tms);
    case (state)
      HOST_TEST_LOGIC_RESET: return tms ? HOST_TEST_LOGIC_RESET : HOST_RUN_TEST_IDLE;
      HOST_RUN_TEST_IDLE:    return tms ? HOST_SELECT_DR : HOST_RUN_TEST_IDLE;
      HOST_SELECT_DR:        return tms ? HOST_SELECT_IR : HOST_CAPTURE_DR;
      HOST_CAPTURE_DR:       return tms ? HOST_EXIT1_DR : HOST_SHIFT_DR;
      HOST_SHIFT_DR:         return tms ? HOST_EXIT1_DR : HOST_SHIFT_DR;
      HOST_EXIT1_DR:         return tms ? HOST_UPDATE_DR : HOST_PAUSE_DR;
      HOST_PAUSE_DR:         return tms ? HOST_EXIT2_DR : HOST_PAUSE_DR;
      HOST_EXIT2_DR:         return tms ? HOST_UPDATE_DR : HOST_SHIFT_DR;
      HOST_UPDATE_DR:        return tms ? HOST_SELECT_DR : HOST_RUN_TEST_IDLE;
      HOST_SELECT_IR:        return tms ? HOST_TEST_LOGIC_RESET : HOST_CAPTURE_IR;
      HOST_CAPTURE_IR:       return tms ? HOST_EXIT1_IR : HOST_SHIFT_IR;
      HOST_SHIFT_IR:         return tms ? HOST_EXIT1_IR : HOST_SHIFT_IR;
      HOST_EXIT1_IR:         return tms ? HOST_UPDATE_IR : HOST_PAUSE_IR;
      HOST_PAUSE_IR:         return tms ? HOST_EXIT2_IR : HOST_PAUSE_IR;
      HOST_EXIT2_IR:         return tms ? HOST_UPDATE_IR : HOST_SHIFT_IR;
      default:               return tms ? HOST_SELECT_DR : HOST_RUN_TEST_IDLE;
    endcase
  endfunction

  // trst_n pulse, after which the TAP holds Test-Logic-Reset for two edges
  task host_trst(input int unsigned low_cycles);
    trst_pulse(low_cycles);
    host_state = HOST_TEST_LOGIC_RESET;
    host_held_edges = 2;
  endtask

  // the driver's own scans end in Run-Test/Idle
  function void host_idle();
    host_state = HOST_RUN_TEST_IDLE;
    host_held_edges = 0;
  endfunction

  task host_step(input bit tms, input bit tdi, output bit tdo);
    virtual enf_tap_if vif = env.tap.vif;
    bit shifting = host_state == HOST_SHIFT_DR || host_state == HOST_SHIFT_IR;
    vif.tms = tms;
    vif.tdi = tdi;
    #(env.tap.half_period);
    tdo = vif.tdo;
    if (vif.tdo_en !== shifting) begin
      host_tdo_en_errors++;
      check(1'b0, $sformatf("tap: tdo_en %b in %s", vif.tdo_en, host_state.name()));
    end
    vif.tck = 1'b1;
    env.tap.follow(tms);
    if (host_held_edges != 0) begin
      host_held_edges--;
    end else begin
      host_state = host_next(host_state, tms);
      host_visits[host_state]++;
    end
    #(env.tap.half_period);
    vif.tck = 1'b0;
  endtask

  task host_steps(input string pattern);
    bit tdo;
    foreach (pattern[i]) host_step(pattern[i] == "1", 1'b0, tdo);
  endtask

  // From Run-Test/Idle into Shift-DR or Shift-IR. The shift stops after bit pause_at - 1 and
  // waits in the pause state for pause_cycles more periods. With pause_at equal to the length it
  // pauses after the last bit and leaves through Exit2 to Update. pause_at 0 never pauses.
  task host_scan(input bit instruction, input int unsigned length, input logic [63:0] data_in,
                 input int unsigned pause_at, input int unsigned pause_cycles,
                 input bit stop_in_pause, output logic [63:0] data_out);
    bit tdo;
    data_out = '0;
    check(host_state == HOST_RUN_TEST_IDLE, $sformatf("tap: scan from %s", host_state.name()));
    host_steps(instruction ? "1100" : "100");
    for (int unsigned index = 0; index < length; index++) begin
      host_step(index == length - 1 || index + 1 == pause_at, data_in[index], tdo);
      data_out[index] = tdo;
      if (index + 1 == pause_at) begin
        repeat (pause_cycles + 1) host_step(1'b0, 1'b0, tdo);
        if (stop_in_pause && index == length - 1) return;
        host_step(1'b1, 1'b0, tdo);
        if (index != length - 1) host_step(1'b0, 1'b0, tdo);
      end
    end
    host_steps("10");
  endtask

  task host_ir_scan(input enf_tap_ir_e code, input int unsigned pause_at,
                    input int unsigned pause_cycles);
    logic [63:0] out;
    host_scan(1'b1, 4, 64'(code), pause_at, pause_cycles, 1'b0, out);
    check(out[3:0] == 4'b0001, $sformatf("tap: paused IR scan captured %b", out[3:0]));
    env.tap.instruction = code;
  endtask

  // a PACKET word with a pause, listed for the model before its Update-DR
  task host_push_word(input enf_word_t data, input bit last, input int unsigned pause_at,
                      input int unsigned pause_cycles, output bit room);
    logic [63:0] out;
    env.tap.sent_data.push_back(data);
    env.tap.sent_last.push_back(last);
    host_scan(1'b0, 33, {31'b0, last, data}, pause_at, pause_cycles, 1'b0, out);
    room = out[0];
    check(out[32:1] == '0, $sformatf("tap: paused PACKET scan captured %h", out[32:0]));
    if (!room) begin
      void'(env.tap.sent_data.pop_back());
      void'(env.tap.sent_last.pop_back());
    end
  endtask

  function bit host_visited(input enf_host_tap_state_e state);
    return host_visits.exists(state) && host_visits[state] != 0;
  endfunction
endclass
