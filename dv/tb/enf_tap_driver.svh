// The host bit-bangs tck: tms and tdi change while tck is low, and tdo is read just before the
// rising edge, half a period after the TAP moved it on the falling edge.
class enf_tap_driver;
  virtual enf_tap_if vif;
  time               half_period;
  semaphore          lock;
  enf_tap_ir_e       instruction;
  int unsigned       words_pushed;
  int unsigned       words_refused;
  int unsigned       scans;
  bit                trace;

  // words that left the host, for the reference model
  enf_word_t         sent_data        [$];
  bit                sent_last        [$];

  // Update-DR edges that pushed a word with room, with the word, for the reference model
  bit                note_update;
  longint unsigned   update_times     [$];
  enf_word_t         update_data      [$];
  bit                update_last      [$];

  // times at which the TAP entered Test-Logic-Reset from another state, by tms or trst_n, and
  // the TAP state that the host has driven, which trst_n holds there for two more edges
  longint unsigned   reset_times      [$];
  enf_tap_state_e    state;
  int unsigned       held_edges;

  function new(input virtual enf_tap_if vif);
    this.vif = vif;
    half_period = 10ns;
    lock = new(1);
    instruction = TAP_IR_BYPASS;
    trace = $test$plusargs("trace_tap");

    // the testbench clocks the TAP three times with trst_n low at power-up
    state = TAP_STATE_TEST_LOGIC_RESET;
    held_edges = 5;
    vif.tck = 1'b0;
    vif.tms = 1'b1;
    vif.tdi = 1'b0;
  endfunction

  // a period of 20 ns is 50 MHz
  function void set_period(input time period);
    half_period = period / 2;
  endfunction

  task tick(input bit tms, input bit tdi, output bit tdo);
    vif.tms = tms;
    vif.tdi = tdi;
    #(half_period);
    tdo = vif.tdo;
    vif.tck = 1'b1;
    follow(tms);
    #(half_period);
    vif.tck = 1'b0;
  endtask

  // state after a rising edge of tck, with the time of an edge that enters Test-Logic-Reset
  function void follow(input bit tms);
    enf_tap_state_e next;
    if (held_edges != 0) begin
      held_edges--;
      return;
    end
    next = enf_tap_monitor::next_state(state, tms);
    if (next == TAP_STATE_TEST_LOGIC_RESET && state != TAP_STATE_TEST_LOGIC_RESET) begin
      reset_times.push_back($time);
    end
    state = next;
  endfunction

  function bit in_logic_reset();
    return state == TAP_STATE_TEST_LOGIC_RESET;
  endfunction

  task idle(input int unsigned count);
    bit tdo;
    lock.get();
    repeat (count) tick(1'b0, 1'b0, tdo);
    lock.put();
  endtask

  // Test-Logic-Reset through tms, then Run-Test/Idle
  task reset();
    bit tdo;
    lock.get();
    repeat (5) tick(1'b1, 1'b0, tdo);
    tick(1'b0, 1'b0, tdo);
    instruction = TAP_IR_BYPASS;
    lock.put();
  endtask

  // after trst_n the TAP sits in Test-Logic-Reset
  function void forget_state();
    instruction = TAP_IR_BYPASS;
    state = TAP_STATE_TEST_LOGIC_RESET;
    held_edges = 2;
  endfunction

  // tdo_en is read with tdo, before each rising edge of the shift
  task shift(input logic [63:0] data_in, input int unsigned length, output logic [63:0] data_out);
    bit tdo;
    int unsigned disabled = 0;
    data_out = '0;
    for (int unsigned i = 0; i < length; i++) begin
      vif.tms = i == length - 1;
      vif.tdi = data_in[i];
      #(half_period);
      tdo = vif.tdo;
      if (vif.tdo_en !== 1'b1) disabled++;
      vif.tck = 1'b1;
      follow(i == length - 1);
      #(half_period);
      vif.tck = 1'b0;
      data_out[i] = tdo;
    end
    check(disabled == 0, $sformatf("tap: tdo_en low in %0d of %0d shift cycles", disabled, length));
  endtask

  task ir_scan(input enf_tap_ir_e code, output logic [3:0] captured);
    bit tdo;
    logic [63:0] out;
    lock.get();
    tick(1'b1, 1'b0, tdo);
    tick(1'b1, 1'b0, tdo);
    tick(1'b0, 1'b0, tdo);
    tick(1'b0, 1'b0, tdo);
    shift(64'(code), 4, out);
    tick(1'b1, 1'b0, tdo);
    tick(1'b0, 1'b0, tdo);
    #(half_period);
    check(vif.tdo_en === 1'b0, "tap: tdo_en high in Run-Test/Idle");
    captured = out[3:0];
    instruction = code;
    scans++;
    lock.put();
  endtask

  task dr_scan(input logic [63:0] data_in, input int unsigned length, output logic [63:0] data_out);
    bit tdo;
    lock.get();
    tick(1'b1, 1'b0, tdo);
    tick(1'b0, 1'b0, tdo);
    tick(1'b0, 1'b0, tdo);
    shift(data_in, length, data_out);
    tick(1'b1, 1'b0, tdo);
    if (note_update && data_out[0]) begin
      update_times.push_back($time + half_period);
      update_data.push_back(data_in[31:0]);
      update_last.push_back(data_in[32]);
    end
    tick(1'b0, 1'b0, tdo);
    scans++;
    lock.put();
  endtask

  task select(input enf_tap_ir_e code);
    logic [3:0] captured;
    if (instruction == code) return;
    ir_scan(code, captured);
    check(captured == 4'b0001, $sformatf("tap: instruction register captured %b", captured));
  endtask

  task read_status(output enf_tap_status_t status);
    logic [63:0] out;
    select(TAP_IR_TAPSTATUS);
    dr_scan('0, 32, out);
    status = out[31:0];
    check(status.reserved == '0, $sformatf("tap: TAPSTATUS reserved bits %h", status));
  endtask

  // returns whether the FIFO had room at Capture-DR, which decides whether the word was taken
  task push_word(input enf_word_t data, input bit last, output bit room);
    logic [63:0] out;
    select(TAP_IR_PACKET);

    // Update-DR pushes the word half a TCK before the scan ends, and at a slow TCK the word can
    // pass node 0 by then, so it is listed first and taken back if the FIFO had no room.
    sent_data.push_back(data);
    sent_last.push_back(last);
    note_update = 1'b1;
    dr_scan({31'b0, last, data}, 33, out);
    note_update = 1'b0;
    room = out[0];
    check(out[32:1] == '0, $sformatf("tap: PACKET captured %h", out[32:0]));
    if (room) begin
      words_pushed++;
    end else begin
      words_refused++;
      void'(sent_data.pop_back());
      void'(sent_last.pop_back());
    end
    if (trace) $display("[%0d] tap: word %08h last=%0b room=%0b", cycle_count, data, last, room);
  endtask

  task send(input enf_words_t words, output int unsigned refused);
    bit room;
    refused = 0;
    foreach (words[i]) begin
      push_word(words[i], i == words.size() - 1, room);
      if (!room) refused++;
    end
  endtask

  // bypass register: one bit of delay
  task bypass_check(output bit ok);
    logic [63:0] out;
    select(TAP_IR_BYPASS);
    dr_scan(64'h0000_0000_0000_00B5, 9, out);
    ok = out[8:1] == 8'hB5 && out[0] == 1'b0;
  endtask
endclass
