typedef enum int {
  TAP_STATE_TEST_LOGIC_RESET,
  TAP_STATE_RUN_TEST_IDLE,
  TAP_STATE_SELECT_DR,
  TAP_STATE_CAPTURE_DR,
  TAP_STATE_SHIFT_DR,
  TAP_STATE_EXIT1_DR,
  TAP_STATE_PAUSE_DR,
  TAP_STATE_EXIT2_DR,
  TAP_STATE_UPDATE_DR,
  TAP_STATE_SELECT_IR,
  TAP_STATE_CAPTURE_IR,
  TAP_STATE_SHIFT_IR,
  TAP_STATE_EXIT1_IR,
  TAP_STATE_PAUSE_IR,
  TAP_STATE_EXIT2_IR,
  TAP_STATE_UPDATE_IR
} enf_tap_state_e;

// Follows the TAP from its pins and hands the TAPSTATUS model its edges and the PACKET words.
// tdo is taken half a period before the rising edge that shifts it, as the host reads it.
class enf_tap_monitor;
  virtual enf_tap_if          vif;
  virtual enf_tb_if           tb_vif;
  enf_tap_status_model        status;
  enf_tap_state_e             state;
  enf_tap_ir_e                instruction;
  logic                [ 3:0] ir_shift;
  int unsigned                held_edges;
  logic                       tdo_seen;
  bit                         reading;
  int                         read_id;
  logic                [31:0] read_bits;
  int unsigned                read_count;
  logic                [32:0] packet_bits;
  int unsigned                packet_count;

  function new(input virtual enf_tap_if vif, input virtual enf_tb_if tb_vif,
               input enf_tap_status_model status);
    this.vif = vif;
    this.tb_vif = tb_vif;
    this.status = status;
    state = TAP_STATE_TEST_LOGIC_RESET;
    instruction = TAP_IR_BYPASS;
    held_edges = 2;
  endfunction

  static function enf_tap_state_e next_state(input enf_tap_state_e current, input bit tms);
    case (current)
      TAP_STATE_TEST_LOGIC_RESET: return tms ? TAP_STATE_TEST_LOGIC_RESET : TAP_STATE_RUN_TEST_IDLE;
      TAP_STATE_RUN_TEST_IDLE: return tms ? TAP_STATE_SELECT_DR : TAP_STATE_RUN_TEST_IDLE;
      TAP_STATE_SELECT_DR: return tms ? TAP_STATE_SELECT_IR : TAP_STATE_CAPTURE_DR;
      TAP_STATE_CAPTURE_DR: return tms ? TAP_STATE_EXIT1_DR : TAP_STATE_SHIFT_DR;
      TAP_STATE_SHIFT_DR: return tms ? TAP_STATE_EXIT1_DR : TAP_STATE_SHIFT_DR;
      TAP_STATE_EXIT1_DR: return tms ? TAP_STATE_UPDATE_DR : TAP_STATE_PAUSE_DR;
      TAP_STATE_PAUSE_DR: return tms ? TAP_STATE_EXIT2_DR : TAP_STATE_PAUSE_DR;
      TAP_STATE_EXIT2_DR: return tms ? TAP_STATE_UPDATE_DR : TAP_STATE_SHIFT_DR;
      TAP_STATE_SELECT_IR: return tms ? TAP_STATE_TEST_LOGIC_RESET : TAP_STATE_CAPTURE_IR;
      TAP_STATE_CAPTURE_IR: return tms ? TAP_STATE_EXIT1_IR : TAP_STATE_SHIFT_IR;
      TAP_STATE_SHIFT_IR: return tms ? TAP_STATE_EXIT1_IR : TAP_STATE_SHIFT_IR;
      TAP_STATE_EXIT1_IR: return tms ? TAP_STATE_UPDATE_IR : TAP_STATE_PAUSE_IR;
      TAP_STATE_PAUSE_IR: return tms ? TAP_STATE_EXIT2_IR : TAP_STATE_PAUSE_IR;
      TAP_STATE_EXIT2_IR: return tms ? TAP_STATE_UPDATE_IR : TAP_STATE_SHIFT_IR;
      default: return tms ? TAP_STATE_SELECT_DR : TAP_STATE_RUN_TEST_IDLE;
    endcase
  endfunction

  static function enf_tap_ir_e decode(input logic [3:0] code);
    case (code)
      4'h2: return TAP_IR_PACKET;
      4'h3: return TAP_IR_TAPSTATUS;
      default: return TAP_IR_BYPASS;
    endcase
  endfunction

  task run();
    status.node_count = tb_vif.node_count;
    fork
      watch_tdo();
      watch_trst();
      watch_core_reset();
      watch_tck();
    join_none
  endtask

  task watch_tdo();
    forever begin
      @(negedge vif.tck);
      #1;
      tdo_seen = vif.tdo;
    end
  endtask

  function void enter_reset(input longint time_ps);
    if (reading) end_read();
    state = TAP_STATE_TEST_LOGIC_RESET;
    instruction = TAP_IR_BYPASS;
    status.add_event(TAP_EVENT_TAP_RESET, time_ps);
  endfunction

  task watch_trst();
    forever begin
      @(negedge tb_vif.trst_n);
      enter_reset($time);
      @(posedge tb_vif.trst_n);
      held_edges = 2;
    end
  endtask

  task watch_core_reset();
    forever begin
      @(tb_vif.rst_n);
      status.add_event(tb_vif.rst_n === 1'b1 ? TAP_EVENT_CORE_HIGH : TAP_EVENT_CORE_LOW, $time);
    end
  endtask

  function void end_read();
    status.shifted(read_id, read_bits, read_count);
    reading = 1'b0;
  endfunction

  task watch_tck();
    forever begin
      enf_tap_state_e leaving;
      @(posedge vif.tck);
      status.add_event(TAP_EVENT_EDGE, $time);
      if (tb_vif.trst_n !== 1'b1) continue;
      if (held_edges != 0) begin
        held_edges--;
        continue;
      end
      leaving = state;
      state   = next_state(leaving, vif.tms);

      // actions of the state that the edge leaves
      case (leaving)
        TAP_STATE_CAPTURE_DR: begin
          packet_count = 0;
          if (instruction == TAP_IR_TAPSTATUS) begin
            read_id = status.capture($time);
            read_bits = '0;
            read_count = 0;
            reading = 1'b1;
          end
        end
        TAP_STATE_SHIFT_DR: begin
          if (reading && read_count < 32) read_bits[read_count] = tdo_seen;
          if (reading) read_count++;
          packet_bits = {vif.tdi, packet_bits[32:1]};
          packet_count++;
        end
        TAP_STATE_SHIFT_IR: ir_shift = {vif.tdi, ir_shift[3:1]};
        TAP_STATE_UPDATE_IR: instruction = decode(ir_shift);
        TAP_STATE_UPDATE_DR: begin
          // a scan of fewer than 33 bits leaves captured bits in the word
          if (instruction == TAP_IR_PACKET) begin
            status.update($time, packet_count >= 33, packet_bits[31:0], packet_bits[32]);
          end
        end
        default: ;
      endcase

      if (reading && !(state inside {TAP_STATE_SHIFT_DR, TAP_STATE_EXIT1_DR, TAP_STATE_PAUSE_DR,
                                     TAP_STATE_EXIT2_DR})) begin
        end_read();
      end
      if (state == TAP_STATE_TEST_LOGIC_RESET && leaving != TAP_STATE_TEST_LOGIC_RESET) begin
        enter_reset($time);
      end
    end
  endtask
endclass
