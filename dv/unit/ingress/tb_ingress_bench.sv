// opcode, mode and error enums are passed around as plain integers here
/* verilator lint_off WIDTHEXPAND */
module tb_ingress_bench #(
    parameter int unsigned NODE_COUNT  = 64,
    parameter bit          ENABLE_AXIS = 1'b1
) (
    output bit          done,
    output int unsigned errors
);
  import enf_pkg::*;
  import ingress_model_pkg::*;

  timeunit 1ns; timeprecision 1ps;

  localparam int unsigned HalfPeriod = 5;
  localparam int unsigned ReportLimit = 20;
  localparam int unsigned RandomCycles = 400000;

  typedef bit [31:0] word_queue_t[$];

  typedef struct {
    bit        valid;
    bit [31:0] data;
  } tp_item_t;

  typedef struct {
    bit [31:0]   data;
    bit          last;
    int unsigned gap;
  } stream_item_t;

  class ring_packet;
    enf_source_e        source;
    bit          [31:0] words  [$];
    int unsigned        cycles [$];
    bit                 ok;
  endclass

  // dut ports
  logic                                   clk;
  logic                                   rst_n;
  logic                                   tp_in_valid;
  logic                [   WordWidth-1:0] tp_in_data;
  enf_port_word_t                         tap_ingress_word;
  logic                                   ingress_tap_ready;
  logic                                   tap_ingress_abort;
  enf_port_word_t                         axis_ingress_word;
  logic                                   ingress_axis_ready;
  logic                                   axis_ingress_credit;
  logic                [CounterWidth-1:0] regs_ingress_release_time;
  logic                [CounterWidth-1:0] regs_ingress_stall_limit;
  logic                                   regs_ingress_lock_valid;
  enf_owner_e                             regs_ingress_lock_owner;
  logic                                   regs_ingress_clear_errors;
  logic                [   WordWidth-1:0] fuse_ingress_status;
  logic                [   WordWidth-1:0] sched_ingress_status;
  enf_ring_word_t                         ingress_ring_word;
  enf_owner_e                             ingress_regs_owner;
  enf_ingress_errors_t                    ingress_regs_errors;
  enf_ctrl_cmd_t                          ingress_fuse_command;

  // stimulus state
  tp_item_t                               tp_queue                  [$];
  stream_item_t                           tap_queue                 [$];
  stream_item_t                           axis_queue                [$];
  int unsigned                            tap_wait;
  int unsigned                            axis_wait;
  bit                                     tap_presented;
  bit                                     axis_presented;
  int unsigned                            abort_cycles;
  bit                                     reset_request;
  bit                                     clear_request;
  bit                                     sink_ready;
  int unsigned                            credit_times              [$];
  bit                                     egress_return;
  bit                  [            15:0] knob_release_time;
  bit                  [            15:0] knob_stall_limit;
  bit                                     knob_lock_valid;
  enf_owner_e                             knob_lock_owner;
  bit                  [            31:0] knob_fuse_status;
  bit                  [            31:0] knob_sched_status;

  // checking state
  ingress_model                           model;
  model_inputs_t                          inputs;
  int unsigned                            cycle;
  bit                                     checking;
  ring_packet                             open_packet;
  ring_packet                             ring_packets              [$];
  enf_ctrl_cmd_e                          fuse_pulses               [$];
  bit                                     fuse_pulse_undefined      [$];
  enf_owner_e                             owner_trace               [$];
  int unsigned                            owner_trace_cycle         [$];
  int unsigned                            tp_sample_cycle           [$];
  bit                  [            31:0] tp_sample_data            [$];

  enf_ingress #(
      .NODE_COUNT (NODE_COUNT),
      .ENABLE_AXIS(ENABLE_AXIS)
  ) u_dut (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .rst_released             (rst_n),
      .tp_in_valid              (tp_in_valid),
      .tp_in_data               (tp_in_data),
      .tap_ingress_word         (tap_ingress_word),
      .ingress_tap_ready        (ingress_tap_ready),
      .tap_ingress_abort        (tap_ingress_abort),
      .axis_ingress_word        (axis_ingress_word),
      .ingress_axis_ready       (ingress_axis_ready),
      .axis_ingress_credit      (axis_ingress_credit),
      .regs_ingress_release_time(regs_ingress_release_time),
      .regs_ingress_stall_limit (regs_ingress_stall_limit),
      .regs_ingress_lock_valid  (regs_ingress_lock_valid),
      .regs_ingress_lock_owner  (regs_ingress_lock_owner),
      .regs_ingress_clear_errors(regs_ingress_clear_errors),
      .fuse_ingress_status      (fuse_ingress_status),
      .sched_ingress_status     (sched_ingress_status),
      .ingress_ring_word        (ingress_ring_word),
      .ingress_regs_owner       (ingress_regs_owner),
      .ingress_regs_errors      (ingress_regs_errors),
      .ingress_fuse_command     (ingress_fuse_command)
  );

  initial begin
    clk = 1'b0;
    forever #(HalfPeriod) clk = !clk;
  end

  function automatic void fail(string message);
    errors++;
    if (errors <= ReportLimit) begin
      $display("ERROR nodes %0d axis %0d cycle %0d: %s", NODE_COUNT, ENABLE_AXIS, cycle, message);
    end
  endfunction

  function automatic void expect_equal(longint unsigned actual, longint unsigned expected,
                                       string what);
    if (actual != expected) begin
      fail($sformatf("%s is 0x%0h, expected 0x%0h", what, actual, expected));
    end
  endfunction

  // crc over bytes, least significant byte of each word first
  function automatic bit [31:0] bitwise_crc(word_queue_t words);
    bit [31:0] crc = 32'hFFFF_FFFF;
    foreach (words[index]) begin
      for (int unsigned byte_index = 0; byte_index < 4; byte_index++) begin
        crc ^= 32'(words[index][8*byte_index+:8]);
        repeat (8) crc = crc[0] ? (crc >> 1) ^ 32'hEDB8_8320 : crc >> 1;
      end
    end
    return ~crc;
  endfunction

  function automatic bit [31:0] zlib_crc(word_queue_t words);
    bit [31:0] crc = 0;
    foreach (words[index]) crc = tb_ingress_crc32(crc, words[index]);
    return crc;
  endfunction

  function automatic bit [31:0] header_word(int unsigned opcode, int unsigned mode,
                                            int unsigned dest, bit ret, int unsigned reserved,
                                            int unsigned length);
    return {4'(opcode), 2'(mode), 6'(dest), ret, 3'(reserved), 16'(length)};
  endfunction

  function automatic word_queue_t one_word(bit [31:0] word);
    word_queue_t words;
    words.push_back(word);
    return words;
  endfunction

  function automatic void expect_no_errors(string what);
    if (ingress_regs_errors != '0) fail($sformatf("%s: error state %h", what, ingress_regs_errors));
  endfunction

  function automatic word_queue_t random_words(int unsigned count);
    word_queue_t words;
    repeat (count) words.push_back($urandom);
    return words;
  endfunction

  function automatic word_queue_t make_packet(bit [31:0] header, word_queue_t payload,
                                              bit bad_crc = 0);
    word_queue_t words;
    words.push_back(header);
    foreach (payload[index]) words.push_back(payload[index]);
    words.push_back(zlib_crc(words) ^ (bad_crc ? 32'h0000_0100 : 32'h0));
    return words;
  endfunction

  function automatic word_queue_t legal_packet(int unsigned opcode, bit ret);
    int unsigned mode = $urandom_range(0, 2);
    int unsigned dest = mode == 0 ? $urandom_range(
        0, NODE_COUNT - 1
    ) : mode == 1 ? $urandom_range(
        0, 15
    ) : 0;
    int unsigned length;
    case (opcode)
      OP_CFG: length = 3;
      OP_STREAM: length = $urandom_range(2, 24);
      OP_CAPTURE: length = 0;
      OP_STATUS: begin
        ret = 1;
        mode = $urandom_range(0, 2);
        dest = mode == 0 ? $urandom_range(0, NODE_COUNT - 1) :
            mode == 1 ? $urandom_range(0, 15) : 0;
        length = (mode == 1 || mode == 2) ? NODE_COUNT + 1 : 17;
      end
      OP_MBIST: length = 10;
      OP_REPAIR: length = 1;
      default: begin
        mode   = 3;
        dest   = 0;
        length = 1;
      end
    endcase
    return make_packet(header_word(opcode, mode, dest, ret, 0, length), random_words(length));
  endfunction

  function automatic word_queue_t controller_status(int unsigned page, bit ret = 1);
    word_queue_t payload = random_words(17);
    payload[0] = {$urandom_range(0, 1) == 1, 27'($urandom), 4'(page)};
    return make_packet(header_word(OP_STATUS, DEST_CONTROLLER, 0, ret, 0, 17), payload);
  endfunction

  function automatic word_queue_t ctrl_packet(int unsigned command, bit bad_crc = 0,
                                              bit reserved = 0);
    word_queue_t payload;
    payload.push_back({reserved ? 28'($urandom_range(1, 28'hFFF_FFFF)) : 28'h0, 4'(command)});
    return make_packet(header_word(OP_CTRL, DEST_CONTROLLER, 0, 0, 0, 1), payload, bad_crc);
  endfunction

  // sources
  task automatic sync();
    @(posedge clk);
    #1;
  endtask

  task automatic send_tp(word_queue_t words, int unsigned max_gap = 0);
    foreach (words[index]) begin
      if (index > 0) begin
        repeat ($urandom_range(0, max_gap)) tp_queue.push_back('{valid: 1'b0, data: $urandom});
      end
      tp_queue.push_back('{valid: 1'b1, data: words[index]});
    end
  endtask

  task automatic tp_idle(int unsigned count);
    repeat (count) tp_queue.push_back('{valid: 1'b0, data: $urandom});
  endtask

  // last_index below zero leaves every word without last
  task automatic send_stream(bit to_axis, word_queue_t words, int unsigned max_gap = 0,
                             int last_index = -1);
    if (last_index == -1) last_index = words.size() - 1;
    foreach (words[index]) begin
      stream_item_t item;
      item.data = words[index];
      item.last = index == last_index;
      item.gap  = index == 0 ? 0 : $urandom_range(0, max_gap);
      if (to_axis) axis_queue.push_back(item);
      else tap_queue.push_back(item);
    end
  endtask

  task automatic send_tap(word_queue_t words, int unsigned max_gap = 0);
    send_stream(0, words, max_gap);
  endtask

  task automatic send_axis(word_queue_t words, int unsigned max_gap = 0);
    send_stream(1, words, max_gap);
  endtask

  task automatic wait_drained(int unsigned extra = 4);
    while (tp_queue.size() != 0 || tap_queue.size() != 0 || axis_queue.size() != 0) sync();
    repeat (extra) sync();
  endtask

  task automatic wait_owner_none();
    while (ingress_regs_owner != OWNER_NONE) sync();
  endtask

  task automatic wait_credits_home();
    while (credit_times.size() != 0 || model.credits != 96) sync();
  endtask

  task automatic wait_quiet();
    wait_drained();
    wait_owner_none();
    if (ENABLE_AXIS) wait_credits_home();
    repeat (2) sync();
  endtask

  task automatic apply_reset(int unsigned count);
    reset_request = 1'b1;
    tp_queue.delete();
    tap_queue.delete();
    axis_queue.delete();
    credit_times.delete();
    repeat (count) sync();
  endtask

  task automatic clear_observed();
    ring_packets.delete();
    fuse_pulses.delete();
    fuse_pulse_undefined.delete();
    owner_trace.delete();
    owner_trace_cycle.delete();
  endtask

  // spec-level checks on what left the check register
  task automatic expect_packet(int unsigned index, word_queue_t words, enf_source_e source, bit ok,
                               string what);
    if (index >= ring_packets.size()) begin
      fail($sformatf("%s: packet %0d missing (%0d seen)", what, index, ring_packets.size()));
      return;
    end
    if (ring_packets[index].source != source) fail($sformatf("%s: wrong source", what));
    if (ring_packets[index].ok != ok) fail($sformatf("%s: trailer_ok %0b", what, !ok));
    if (ring_packets[index].words.size() != words.size()) begin
      fail($sformatf(
           "%s: %0d words, expected %0d", what, ring_packets[index].words.size(), words.size()));
      return;
    end
    foreach (words[word_index]) begin
      if (ring_packets[index].words[word_index] != words[word_index]) begin
        fail($sformatf(
             "%s: word %0d is 0x%08h, expected 0x%08h",
             what,
             word_index,
             ring_packets[index].words[word_index],
             words[word_index]
             ));
      end
    end
  endtask

  task automatic expect_packet_count(int unsigned count, string what);
    expect_equal(ring_packets.size(), count, {what, ": packet count"});
  endtask

  task automatic expect_last_error(enf_err_code_e code, bit [31:0] header, string what);
    expect_equal(ingress_regs_errors.last_code, code, {what, ": last error code"});
    expect_equal(ingress_regs_errors.last_header, header, {what, ": last error header"});
  endtask

  task automatic set_default_knobs();
    knob_release_time = ReleaseTimeReset;
    knob_stall_limit  = StallLimitReset;
    knob_lock_valid   = 1'b0;
    knob_lock_owner   = OWNER_NONE;
    sink_ready        = 1'b1;
  endtask

  // one cycle: compare, drive, compare handshakes, clock the model
  function automatic void compare_outputs();
    if (ingress_ring_word !== model.ring) begin
      fail($sformatf("ring word %h, model %h", ingress_ring_word, model.ring));
    end
    if (ingress_regs_owner !== model.owner) begin
      fail($sformatf("owner %s, model %s", ingress_regs_owner.name(), model.owner.name()));
    end
    if (ingress_regs_errors !== model.errors) begin
      fail($sformatf("errors %h, model %h", ingress_regs_errors, model.errors));
    end
    if (ingress_fuse_command !== model.fuse_command) begin
      fail($sformatf("fuse command %h, model %h", ingress_fuse_command, model.fuse_command));
    end
  endfunction

  function automatic void observe();
    if (owner_trace.size() == 0 || owner_trace[$] != ingress_regs_owner) begin
      owner_trace.push_back(ingress_regs_owner);
      owner_trace_cycle.push_back(cycle);
    end
    if (ingress_fuse_command.valid) begin
      fuse_pulses.push_back(ingress_fuse_command.command);
      fuse_pulse_undefined.push_back(ingress_fuse_command.undefined);
    end
    if (!ingress_ring_word.valid) return;
    if (ingress_ring_word.kind == KIND_HEADER) begin
      open_packet = new();
      open_packet.source = ingress_ring_word.source;
    end
    if (open_packet == null) begin
      fail("ring word outside a packet");
      return;
    end
    open_packet.words.push_back(ingress_ring_word.data);
    open_packet.cycles.push_back(cycle);
    if (ingress_ring_word.kind == KIND_TRAILER) begin
      open_packet.ok = ingress_ring_word.trailer_ok;
      ring_packets.push_back(open_packet);
      open_packet = null;
    end
  endfunction

  function automatic void drive();
    rst_n = !reset_request;

    if (tp_queue.size() != 0) begin
      tp_item_t item = tp_queue.pop_front();
      tp_in_valid = item.valid;
      tp_in_data  = item.data;
    end else begin
      tp_in_valid = 1'b0;
      tp_in_data  = $urandom;
    end

    tap_ingress_abort = abort_cycles != 0;
    if (abort_cycles != 0) begin
      abort_cycles--;
      tap_queue.delete();
      tap_wait = 0;
    end
    tap_presented = tap_queue.size() != 0 && tap_wait == 0;
    tap_ingress_word.valid = tap_presented;
    tap_ingress_word.last = tap_presented ? tap_queue[0].last : 1'($urandom);
    tap_ingress_word.data = tap_presented ? tap_queue[0].data : $urandom;

    axis_presented = axis_queue.size() != 0 && axis_wait == 0;
    axis_ingress_word.valid = axis_presented;
    axis_ingress_word.last = axis_presented ? axis_queue[0].last : 1'($urandom);
    axis_ingress_word.data = axis_presented ? axis_queue[0].data : $urandom;

    axis_ingress_credit = 1'b0;
    if (sink_ready && credit_times.size() != 0 && credit_times[0] <= cycle) begin
      void'(credit_times.pop_front());
      axis_ingress_credit = 1'b1;
    end

    regs_ingress_release_time = knob_release_time;
    regs_ingress_stall_limit  = knob_stall_limit;
    regs_ingress_lock_valid   = knob_lock_valid;
    regs_ingress_lock_owner   = knob_lock_owner;
    regs_ingress_clear_errors = clear_request;
    clear_request             = 1'b0;
    fuse_ingress_status       = knob_fuse_status;
    sched_ingress_status      = knob_sched_status;
  endfunction

  function automatic void sample_inputs();
    inputs.rst_n        = rst_n;
    inputs.tp_valid     = tp_in_valid;
    inputs.tp_data      = tp_in_data;
    inputs.tap_valid    = tap_ingress_word.valid;
    inputs.tap_last     = tap_ingress_word.last;
    inputs.tap_data     = tap_ingress_word.data;
    inputs.tap_abort    = tap_ingress_abort;
    inputs.axis_valid   = axis_ingress_word.valid;
    inputs.axis_last    = axis_ingress_word.last;
    inputs.axis_data    = axis_ingress_word.data;
    inputs.axis_credit  = axis_ingress_credit;
    inputs.release_time = regs_ingress_release_time;
    inputs.stall_limit  = regs_ingress_stall_limit;
    inputs.lock_valid   = regs_ingress_lock_valid;
    inputs.lock_owner   = regs_ingress_lock_owner;
    inputs.clear        = regs_ingress_clear_errors;
    inputs.fuse_status  = fuse_ingress_status;
    inputs.sched_status = sched_ingress_status;
  endfunction

  // the egress returns a credit for every returned stream word some time after it left
  function automatic void egress_credits();
    int unsigned due;
    if (!model.ring.valid || model.ring.source != SRC_AXIS) return;
    if (model.ring.kind == KIND_HEADER) egress_return = model.ring.data[19];
    if (!egress_return) return;
    due = cycle + $urandom_range(66, 72);
    if (credit_times.size() != 0 && credit_times[$] > due) due = credit_times[$];
    credit_times.push_back(due);
  endfunction

  function automatic void advance_sources(bit tap_ready, bit axis_ready);
    if (tap_presented && tap_ready) begin
      void'(tap_queue.pop_front());
      tap_wait = tap_queue.size() != 0 ? tap_queue[0].gap : 0;
    end else if (!tap_presented && tap_wait != 0) begin
      tap_wait--;
    end
    if (axis_presented && axis_ready) begin
      void'(axis_queue.pop_front());
      axis_wait = axis_queue.size() != 0 ? axis_queue[0].gap : 0;
    end else if (!axis_presented && axis_wait != 0) begin
      axis_wait--;
    end
    if (tp_in_valid && rst_n) begin
      tp_sample_cycle.push_back(cycle);
      tp_sample_data.push_back(tp_in_data);
      if (tp_sample_cycle.size() > 4096) begin
        void'(tp_sample_cycle.pop_front());
        void'(tp_sample_data.pop_front());
      end
    end
  endfunction

  initial begin : clocking_loop
    bit tap_ready_seen;
    bit axis_ready_seen;
    forever begin
      @(negedge clk);
      if (checking) begin
        compare_outputs();
        observe();
      end
      drive();
      #1;
      sample_inputs();
      model.comb(inputs);
      tap_ready_seen  = ingress_tap_ready;
      axis_ready_seen = ingress_axis_ready;
      if (checking && tap_ready_seen !== model.tap_ready) begin
        fail($sformatf("tap ready %b, model %b", tap_ready_seen, model.tap_ready));
      end
      if (checking && axis_ready_seen !== model.axis_ready) begin
        fail($sformatf("axis ready %b, model %b", axis_ready_seen, model.axis_ready));
      end
      @(posedge clk);
      cycle++;
      model.clock(inputs);
      if (!rst_n) egress_return = 1'b0;
      else egress_credits();
      advance_sources(tap_ready_seen, axis_ready_seen);
      if (!rst_n) checking = 1'b1;
    end
  end

  // scenarios
  task automatic test_crc_reference();
    word_queue_t check_value;
    word_queue_t words;
    check_value.push_back(32'h3433_3231);
    check_value.push_back(32'h3837_3635);
    // "12345678" as words, crc-32 is 0x9ae0daaf
    expect_equal(zlib_crc(check_value), 32'h9AE0_DAAF, "zlib crc of 12345678");
    expect_equal(bitwise_crc(check_value), 32'h9AE0_DAAF, "bitwise crc of 12345678");
    repeat (200) begin
      words = random_words($urandom_range(1, 40));
      expect_equal(bitwise_crc(words), zlib_crc(words), "bitwise and zlib crc");
    end
  endtask

  task automatic test_legal_test_port();
    word_queue_t packets[$];
    int unsigned first_sample;
    clear_observed();
    packets.push_back(make_packet(header_word(OP_CFG, DEST_UNICAST, 5, 0, 0, 3), random_words(3)));
    packets.push_back(make_packet(
                      header_word(OP_STREAM, DEST_BROADCAST, 0, 0, 0, 6), random_words(6)));
    packets.push_back(make_packet(header_word(OP_CAPTURE, DEST_GROUP, 3, 0, 0, 0), random_words(0)
                      ));
    packets.push_back(
        make_packet(header_word(OP_STATUS, DEST_UNICAST, NODE_COUNT - 1, 1, 0, 17), random_words(17)
        ));
    packets.push_back(
        make_packet(
        header_word(OP_STATUS, DEST_GROUP, 15, 1, 0, NODE_COUNT + 1), random_words(NODE_COUNT + 1)
        ));
    packets.push_back(make_packet(
                      header_word(OP_MBIST, DEST_BROADCAST, 0, 1, 0, 10), random_words(10)));
    packets.push_back(make_packet(header_word(OP_REPAIR, DEST_UNICAST, 0, 0, 0, 1), random_words(1)
                      ));
    packets.push_back(make_packet(header_word(OP_STREAM, DEST_UNICAST, 1, 0, 0, 2), random_words(2)
                      ));
    packets.push_back(ctrl_packet(CTRL_REPAIR_ANALYZE));
    foreach (packets[index]) send_tp(packets[index], index % 2 == 1 ? 3 : 0);
    wait_drained(8);

    foreach (packets[index]) begin
      expect_packet(index, packets[index], SRC_TEST_PORT, 1, $sformatf("test port %0d", index));
    end
    expect_packet_count(packets.size(), "test port");

    // sampled at edge t, in the check register after edge t+1
    first_sample = 0;
    foreach (tp_sample_data[index]) begin
      if (tp_sample_data[index] == packets[0][0]) first_sample = tp_sample_cycle[index];
    end
    if (ring_packets.size() != 0) begin
      expect_equal(ring_packets[0].cycles[0], first_sample + 1, "test port latency");
    end
    expect_equal(fuse_pulses.size(), 1, "fuse command pulses");
    if (fuse_pulses.size() == 1) expect_equal(fuse_pulses[0], CTRL_REPAIR_ANALYZE, "fuse command");
    expect_no_errors("error state after legal packets");
  endtask

  task automatic test_legal_tap();
    word_queue_t packets[$];
    wait_quiet();
    clear_observed();
    packets.push_back(legal_packet(OP_STREAM, 0));
    packets.push_back(legal_packet(OP_CFG, 1));
    packets.push_back(legal_packet(OP_STATUS, 1));
    packets.push_back(legal_packet(OP_CAPTURE, 0));
    foreach (packets[index]) send_tap(packets[index], 3);
    wait_drained(8);
    foreach (packets[index]) begin
      expect_packet(index, packets[index], SRC_TAP, 1, $sformatf("tap %0d", index));
    end
    expect_packet_count(packets.size(), "tap");
    expect_no_errors("error state after tap packets");
  endtask

  task automatic test_legal_axis();
    word_queue_t packets[$];
    wait_quiet();
    clear_observed();
    packets.push_back(legal_packet(OP_STATUS, 1));
    packets.push_back(legal_packet(OP_STREAM, 0));
    packets.push_back(legal_packet(OP_MBIST, 1));
    packets.push_back(legal_packet(OP_REPAIR, 0));
    packets.push_back(ctrl_packet(CTRL_LOAD_BIRA));
    foreach (packets[index]) send_axis(packets[index], index == 1 ? 2 : 0);
    wait_drained(8);
    foreach (packets[index]) begin
      expect_packet(index, packets[index], SRC_AXIS, 1, $sformatf("axis %0d", index));
    end
    expect_packet_count(packets.size(), "axis");
    expect_equal(fuse_pulses.size(), 1, "axis fuse command pulses");
    wait_credits_home();
  endtask

  // headers that break one rule, or several to show the priority
  task automatic bad_headers(output word_queue_t headers, output enf_err_code_e codes[$]);
    headers.delete();
    codes.delete();
    headers.push_back(header_word(0, 0, 0, 0, 0, 3));
    codes.push_back(ERR_OPCODE);
    headers.push_back(header_word(9, 0, 0, 0, 0, 3));
    codes.push_back(ERR_OPCODE);
    headers.push_back(header_word(15, 2, 0, 1, 0, 0));
    codes.push_back(ERR_OPCODE);
    headers.push_back(header_word(OP_CTRL, DEST_UNICAST, 0, 0, 0, 1));
    codes.push_back(ERR_DEST);
    headers.push_back(header_word(OP_CFG, DEST_CONTROLLER, 0, 0, 0, 3));
    codes.push_back(ERR_DEST);
    if (NODE_COUNT < 64) begin
      headers.push_back(header_word(OP_CFG, DEST_UNICAST, NODE_COUNT, 0, 0, 3));
      codes.push_back(ERR_DEST);
    end
    headers.push_back(header_word(OP_CFG, DEST_GROUP, 16, 0, 0, 3));
    codes.push_back(ERR_DEST);
    headers.push_back(header_word(OP_STREAM, DEST_BROADCAST, 1, 0, 0, 4));
    codes.push_back(ERR_DEST);
    headers.push_back(header_word(OP_STATUS, DEST_CONTROLLER, 2, 1, 0, 17));
    codes.push_back(ERR_DEST);
    headers.push_back(header_word(OP_CFG, DEST_UNICAST, 0, 0, 4, 3));
    codes.push_back(ERR_RESERVED);
    headers.push_back(header_word(OP_CFG, DEST_UNICAST, 0, 0, 0, 4));
    codes.push_back(ERR_LENGTH);
    headers.push_back(header_word(OP_STREAM, DEST_GROUP, 2, 0, 0, 1));
    codes.push_back(ERR_LENGTH);
    headers.push_back(header_word(OP_CAPTURE, DEST_UNICAST, 0, 0, 0, 1));
    codes.push_back(ERR_LENGTH);
    headers.push_back(header_word(OP_STATUS, DEST_BROADCAST, 0, 1, 0, 17));
    codes.push_back(NODE_COUNT == 16 ? ERR_NONE : ERR_LENGTH);
    headers.push_back(header_word(OP_STATUS, DEST_UNICAST, 0, 1, 0, NODE_COUNT + 1));
    codes.push_back(NODE_COUNT == 16 ? ERR_NONE : ERR_LENGTH);
    headers.push_back(header_word(OP_MBIST, DEST_UNICAST, 0, 0, 0, 9));
    codes.push_back(ERR_LENGTH);
    headers.push_back(header_word(OP_REPAIR, DEST_UNICAST, 0, 0, 0, 2));
    codes.push_back(ERR_LENGTH);
    headers.push_back(header_word(OP_CTRL, DEST_CONTROLLER, 0, 0, 0, 2));
    codes.push_back(ERR_LENGTH);
    headers.push_back(header_word(OP_STATUS, DEST_UNICAST, 0, 0, 0, 17));
    codes.push_back(ERR_STATUS_NORET);
    headers.push_back(header_word(0, DEST_CONTROLLER, 5, 0, 7, 99));
    codes.push_back(ERR_OPCODE);
    headers.push_back(header_word(OP_CFG, DEST_CONTROLLER, 0, 0, 1, 4));
    codes.push_back(ERR_DEST);
    headers.push_back(header_word(OP_CFG, DEST_UNICAST, 0, 0, 1, 4));
    codes.push_back(ERR_RESERVED);
    headers.push_back(header_word(OP_STATUS, DEST_UNICAST, 0, 0, 0, 5));
    codes.push_back(ERR_LENGTH);
  endtask

  task automatic test_header_errors(enf_source_e source);
    word_queue_t headers;
    enf_err_code_e codes[$];
    word_queue_t body;
    word_queue_t good;
    int unsigned count;
    string what;

    wait_quiet();
    bad_headers(headers, codes);
    foreach (headers[index]) begin
      if (codes[index] == ERR_NONE) continue;
      what = $sformatf("header error %0d on source %0d", index, source);
      clear_observed();
      count = ingress_regs_errors.header_errors;
      // a legal header inside the discarded words must not start a packet
      body  = make_packet(headers[index], random_words(3));
      body.insert(2, header_word(OP_CAPTURE, DEST_BROADCAST, 0, 0, 0, 0));
      good = legal_packet(OP_CFG, 0);
      case (source)
        SRC_TEST_PORT: begin
          send_tp(body);
          tp_idle(1);
          send_tp(good);
        end
        SRC_TAP: begin
          send_tap(body, 1);
          send_tap(good);
        end
        default: begin
          send_axis(body, 1);
          send_axis(good);
        end
      endcase
      wait_drained(6);
      expect_equal(ingress_regs_errors.header_errors, count + 1, {what, ": header errors"});
      expect_last_error(codes[index], headers[index], what);
      expect_packet_count(1, what);
      expect_packet(0, good, source, 1, what);
    end
  endtask

  task automatic test_crc_error();
    word_queue_t bad;
    word_queue_t good;
    int unsigned count;
    wait_quiet();
    clear_observed();
    count = ingress_regs_errors.crc_errors;
    bad   = make_packet(header_word(OP_CFG, DEST_UNICAST, 7, 0, 0, 3), random_words(3), 1);
    good  = legal_packet(OP_STREAM, 0);
    send_tp(bad);
    send_tp(good);
    wait_drained(6);
    expect_packet(0, bad, SRC_TEST_PORT, 0, "crc error");
    expect_packet(1, good, SRC_TEST_PORT, 1, "packet after crc error");
    expect_equal(ingress_regs_errors.crc_errors, count + 1, "crc errors");
    expect_last_error(ERR_CRC, bad[0], "crc error");
  endtask

  task automatic test_stall(enf_source_e source);
    word_queue_t full;
    word_queue_t sent;
    word_queue_t expected;
    int unsigned count;
    int unsigned limit = 8;
    string what = $sformatf("stall on source %0d", source);
    wait_quiet();
    clear_observed();
    knob_stall_limit = 16'(limit);
    sync();
    count = ingress_regs_errors.truncations;
    full = make_packet(header_word(OP_STREAM, DEST_BROADCAST, 0, 1, 0, 5), random_words(5));
    sent = full[0:2];
    expected = sent;
    expected.push_back(0);
    if (source == SRC_TEST_PORT) send_tp(sent);
    else send_stream(source == SRC_AXIS, sent, 0, -2);
    wait_drained(limit + 6);
    expect_packet(0, expected, source, 0, what);
    if (ring_packets.size() != 0 && ring_packets[0].cycles.size() == 4) begin
      expect_equal(ring_packets[0].cycles[3] - ring_packets[0].cycles[2], limit, {what, ": timing"
                   });
    end
    expect_equal(ingress_regs_errors.truncations, count + 1, {what, ": truncations"});
    expect_last_error(ERR_STALL, full[0], what);
    knob_stall_limit = StallLimitReset;
  endtask

  task automatic test_ownership();
    word_queue_t packet;
    word_queue_t dropped;
    int unsigned count;
    wait_quiet();
    clear_observed();
    count  = ingress_regs_errors.ownership_errors;
    packet = legal_packet(OP_MBIST, 0);
    send_tap(packet, 5);
    while (ingress_regs_owner != OWNER_TAP) sync();
    repeat (4) sync();
    dropped = random_words(3);
    send_tp(dropped, 2);
    wait_drained(6);
    expect_packet(0, packet, SRC_TAP, 1, "tap packet under test-port drops");
    expect_packet_count(1, "ownership");
    expect_equal(ingress_regs_errors.ownership_errors, count + 3, "ownership errors");
    expect_last_error(ERR_OWNERSHIP, dropped[2], "ownership");
  endtask

  task automatic test_same_cycle_request();
    word_queue_t tap_packet;
    word_queue_t axis_packet;
    int unsigned release_time = 6;
    wait_quiet();
    knob_release_time = 16'(release_time);
    repeat (2) sync();
    clear_observed();
    tap_packet  = legal_packet(OP_STREAM, 0);
    axis_packet = legal_packet(OP_CFG, 1);
    send_tap(tap_packet);
    send_axis(axis_packet);
    wait_drained(release_time + 6);
    expect_packet(0, tap_packet, SRC_TAP, 1, "same cycle tap");
    expect_packet(1, axis_packet, SRC_AXIS, 1, "same cycle axis");
    if (owner_trace.size() >= 4) begin
      expect_equal(owner_trace[1], OWNER_TAP, "first grant");
      expect_equal(owner_trace[2], OWNER_NONE, "release");
      expect_equal(owner_trace[3], OWNER_AXIS, "second grant");
    end else begin
      fail("same cycle request: owner trace too short");
    end
    // trailer sampled at edge t, released after t+R, stream header sampled at t+R+1
    if (ring_packets.size() == 2) begin
      expect_equal(ring_packets[1].cycles[0] - ring_packets[0].cycles[$], release_time + 1,
                   "handover gap");
    end
    knob_release_time = ReleaseTimeReset;
  endtask

  task automatic test_credits();
    word_queue_t packets[$];
    word_queue_t plain;
    word_queue_t cut;
    int unsigned truncations;
    int unsigned waited;
    wait_quiet();
    clear_observed();
    knob_stall_limit = 16;
    sink_ready = 1'b0;
    truncations = ingress_regs_errors.truncations;

    // six status frames need 114 credits
    repeat (6) begin
      packets.push_back(make_packet(
                        header_word(OP_STATUS, DEST_UNICAST, 1, 1, 0, 17), random_words(17)));
    end
    foreach (packets[index]) send_axis(packets[index]);
    waited = model.credit_wait_count;
    repeat (300) sync();
    expect_equal(model.credits, 0, "credits exhausted");
    if (model.credit_wait_count - waited < 150) fail("stream port was not held by credits");
    expect_equal(ingress_regs_errors.truncations, truncations, "no truncation while held");
    sink_ready = 1'b1;
    wait_drained(8);
    wait_credits_home();
    foreach (packets[index]) begin
      expect_packet(index, packets[index], SRC_AXIS, 1, $sformatf("credit frame %0d", index));
    end

    // exactly 96 returned words, then a packet that needs no credit
    clear_observed();
    packets.delete();
    sink_ready = 1'b0;
    repeat (32)
      packets.push_back(make_packet(
                        header_word(OP_REPAIR, DEST_BROADCAST, 0, 1, 0, 1), random_words(1)));
    foreach (packets[index]) send_axis(packets[index]);
    wait_drained(4);
    expect_equal(model.credits, 0, "credits after 96 words");
    plain = legal_packet(OP_STREAM, 0);
    send_axis(plain);
    wait_drained(4);
    expect_packet_count(33, "packet without return at zero credits");
    if (ring_packets.size() == 33) expect_packet(32, plain, SRC_AXIS, 1, "plain packet");
    sink_ready = 1'b1;
    wait_credits_home();

    // a stall closing a returned packet waits for a credit
    clear_observed();
    sink_ready = 1'b0;
    cut = make_packet(header_word(OP_STREAM, DEST_BROADCAST, 0, 1, 0, 200), random_words(200));
    cut = cut[0:95];
    send_stream(1, cut, 0, -2);
    wait_drained(60);
    expect_equal(ring_packets.size(), 0, "closing trailer held");
    if (model.close_wait_count == 0) fail("stall close did not wait for a credit");
    sink_ready = 1'b1;
    wait_credits_home();
    repeat (4) sync();
    cut.push_back(0);
    expect_packet(0, cut, SRC_AXIS, 0, "stall close after credit");
    expect_last_error(ERR_STALL, cut[0], "stall close after credit");
    knob_stall_limit = StallLimitReset;
  endtask

  task automatic test_ctrl();
    int unsigned crc_count;
    wait_quiet();
    clear_observed();

    // make sure there is something to clear
    send_tp(one_word(header_word(0, 0, 0, 0, 0, 0)));
    tp_idle(2);
    send_tp(ctrl_packet(CTRL_CLEAR_ERRORS, 1));
    wait_drained(4);
    crc_count = ingress_regs_errors.crc_errors;
    if (ingress_regs_errors.header_errors == 0) fail("no header error before the clear");
    expect_last_error(ERR_CRC, header_word(OP_CTRL, DEST_CONTROLLER, 0, 0, 0, 1), "bad clear");
    send_tp(ctrl_packet(CTRL_CLEAR_ERRORS));
    wait_drained(4);
    expect_no_errors("errors after ctrl clear");
    expect_equal(fuse_pulses.size(), 0, "clear is not a fuse command");

    send_tp(one_word(header_word(0, 0, 0, 0, 0, 0)));
    wait_drained(4);
    expect_equal(ingress_regs_errors.header_errors, 1, "header error before register clear");
    clear_request = 1'b1;
    repeat (3) sync();
    expect_no_errors("errors after register clear");

    clear_observed();
    send_tp(ctrl_packet(CTRL_REPAIR_BURN));
    send_tp(ctrl_packet(CTRL_LOAD_FUSE));
    send_tp(ctrl_packet(0));
    send_tp(ctrl_packet(9));
    send_tp(ctrl_packet(15));
    send_tp(ctrl_packet(CTRL_REPAIR_ANALYZE, 1));
    send_tp(ctrl_packet(CTRL_LOAD_BIRA));
    send_tp(ctrl_packet(CTRL_REPAIR_ANALYZE, 0, 1));
    send_tp(ctrl_packet(CTRL_CLEAR_ERRORS, 0, 1));
    wait_drained(4);
    expect_equal(fuse_pulses.size(), 7, "fuse command pulses");
    if (fuse_pulses.size() == 7) begin
      expect_equal(fuse_pulses[0], CTRL_REPAIR_BURN, "first command");
      expect_equal(fuse_pulses[1], CTRL_LOAD_FUSE, "second command");
      expect_equal(fuse_pulses[2], 9, "third command");
      expect_equal(fuse_pulses[3], 15, "fourth command");
      expect_equal(fuse_pulses[4], CTRL_LOAD_BIRA, "fifth command");
      expect_equal(fuse_pulses[5], CTRL_REPAIR_ANALYZE, "sixth command");
      expect_equal(fuse_pulses[6], CTRL_CLEAR_ERRORS, "seventh command");
      expect_equal(fuse_pulse_undefined[0] + fuse_pulse_undefined[1] + fuse_pulse_undefined[4],
                   0, "defined commands");
      expect_equal(fuse_pulse_undefined[2] + fuse_pulse_undefined[3] + fuse_pulse_undefined[5] +
                   fuse_pulse_undefined[6], 4, "undefined commands");
    end
    expect_equal(ingress_regs_errors.header_errors, 0, "undefined commands are not errors");
    expect_equal(ingress_regs_errors.crc_errors, 1, "bad command crc");
  endtask

  task automatic test_controller_status();
    word_queue_t crc_packet;
    word_queue_t frame;
    word_queue_t expected;
    enf_owner_e  source_owner;
    wait_quiet();
    clear_request = 1'b1;
    sync();
    clear_observed();
    knob_fuse_status  = 32'hCAFE_0001;
    knob_sched_status = 32'h5EED_0002;

    send_tp(one_word(header_word(0, 0, 0, 0, 0, 0)));
    tp_idle(1);
    send_tp(one_word(header_word(OP_CFG, DEST_UNICAST, 0, 0, 2, 3)));
    tp_idle(1);
    crc_packet = make_packet(header_word(OP_REPAIR, DEST_GROUP, 9, 0, 0, 1), random_words(1), 1);
    send_tp(crc_packet);
    frame = controller_status(0);
    send_tp(frame, 1);
    wait_drained(4);

    expected = frame;
    for (int unsigned word = 2; word <= 17; word++) expected[word] = 0;
    expected[2] = {16'd1, 16'd2};
    expected[5] = {23'h0, 2'(OWNER_NONE), 1'b0, 2'(OWNER_TEST_PORT), 4'(ERR_CRC)};
    expected[6] = crc_packet[0];
    expected[7] = 32'hCAFE_0001;
    expected[8] = 32'h5EED_0002;
    expected[9] = {23'h0, ENABLE_AXIS, 8'(NODE_COUNT)};
    expect_packet(1, expected, SRC_TEST_PORT, 1, "controller status page 0");

    frame = controller_status(3);
    send_tp(frame);
    wait_drained(4);
    expected = frame;
    for (int unsigned word = 2; word <= 17; word++) expected[word] = 0;
    expect_packet(2, expected, SRC_TEST_PORT, 1, "controller status page 3");

    // through a waiting port, under a lock
    wait_owner_none();
    clear_observed();
    source_owner = ENABLE_AXIS ? OWNER_AXIS : OWNER_TAP;
    knob_lock_valid = 1'b1;
    knob_lock_owner = source_owner;
    frame = controller_status(0);
    send_stream(source_owner == OWNER_AXIS, frame);
    wait_drained(4);
    expected = frame;
    for (int unsigned word = 2; word <= 17; word++) expected[word] = 0;
    expected[2] = {16'd1, 16'd2};
    expected[5] = {23'h0, 2'(source_owner), 1'b1, 2'(source_owner), 4'(ERR_CRC)};
    expected[6] = crc_packet[0];
    expected[7] = 32'hCAFE_0001;
    expected[8] = 32'h5EED_0002;
    expected[9] = {23'h0, ENABLE_AXIS, 8'(NODE_COUNT)};
    expect_packet(0, expected, ENABLE_AXIS ? SRC_AXIS : SRC_TAP, 1, "locked controller status");
    knob_lock_valid = 1'b0;
    knob_lock_owner = OWNER_NONE;
  endtask

  task automatic test_tap_abort();
    word_queue_t packet;
    word_queue_t expected;
    int unsigned count;
    wait_quiet();
    clear_observed();
    count  = ingress_regs_errors.truncations;
    packet = make_packet(header_word(OP_STREAM, DEST_UNICAST, 3, 0, 0, 20), random_words(20));
    send_tap(packet);
    while (tap_queue.size() > 17) sync();
    abort_cycles = 3;
    wait_drained(6);
    expected = packet[0:4];
    expected.push_back(0);
    expect_packet(0, expected, SRC_TAP, 0, "tap abort");
    expect_equal(ingress_regs_errors.truncations, count + 1, "tap abort truncations");
    expect_last_error(ERR_TAP_ABORT, packet[0], "tap abort");
    expect_equal(ingress_regs_owner, OWNER_NONE, "owner after tap abort");

    // abort between packets only releases the port
    clear_observed();
    packet = legal_packet(OP_CFG, 0);
    send_tap(packet);
    wait_drained(2);
    expect_equal(ingress_regs_owner, OWNER_TAP, "tap owns before the abort");
    abort_cycles = 1;
    repeat (3) sync();
    expect_equal(ingress_regs_owner, OWNER_NONE, "owner after idle abort");
    expect_equal(ingress_regs_errors.truncations, count + 1, "idle abort is no truncation");
    expect_packet(0, packet, SRC_TAP, 1, "packet before idle abort");
  endtask

  task automatic test_axis_last();
    word_queue_t packet;
    word_queue_t expected;
    word_queue_t good;
    word_queue_t header_only;
    int unsigned truncations;
    int unsigned framing;
    int unsigned crc_count;
    wait_quiet();

    // tlast on the fourth word closes the packet there
    clear_observed();
    truncations = ingress_regs_errors.truncations;
    packet = make_packet(header_word(OP_STREAM, DEST_BROADCAST, 0, 1, 0, 6), random_words(6));
    send_stream(1, packet[0:3], 1);
    good = legal_packet(OP_CFG, 0);
    send_axis(good);
    wait_drained(6);
    expected = packet[0:2];
    expected.push_back(0);
    expect_packet(0, expected, SRC_AXIS, 0, "early tlast");
    expect_packet(1, good, SRC_AXIS, 1, "packet after early tlast");
    expect_equal(ingress_regs_errors.truncations, truncations + 1, "early tlast truncations");
    expect_last_error(ERR_EARLY_LAST, packet[0], "early tlast");

    // a good header with tlast never enters the ring
    clear_observed();
    header_only = one_word(header_word(OP_CFG, DEST_UNICAST, 1, 0, 0, 3));
    send_axis(header_only);
    send_axis(good);
    wait_drained(6);
    expect_packet_count(1, "header with tlast");
    expect_packet(0, good, SRC_AXIS, 1, "packet after header with tlast");
    expect_equal(ingress_regs_errors.truncations, truncations + 2, "header tlast truncations");
    expect_last_error(ERR_EARLY_LAST, header_only[0], "header with tlast");

    // a bad header with tlast resynchronizes at once
    clear_observed();
    send_axis(one_word(header_word(OP_CFG, DEST_UNICAST, 1, 0, 0, 7)));
    send_axis(good);
    wait_drained(6);
    expect_packet_count(1, "bad header with tlast");
    expect_last_error(ERR_LENGTH, header_word(OP_CFG, DEST_UNICAST, 1, 0, 0, 7),
                      "bad header with tlast");

    // trailer without tlast, words discarded through tlast
    clear_observed();
    framing = ingress_regs_errors.framing_errors;
    packet  = legal_packet(OP_REPAIR, 1);
    packet.push_back(header_word(OP_CAPTURE, DEST_BROADCAST, 0, 0, 0, 0));
    packet.push_back($urandom);
    send_stream(1, packet, 1, packet.size() - 1);
    send_axis(good);
    wait_drained(6);
    expect_packet(0, packet[0:2], SRC_AXIS, 1, "trailer without tlast");
    expect_packet(1, good, SRC_AXIS, 1, "packet after missing tlast");
    expect_packet_count(2, "missing tlast");
    expect_equal(ingress_regs_errors.framing_errors, framing + 1, "framing errors");
    expect_last_error(ERR_NO_LAST, packet[0], "missing tlast");

    // a bad crc outranks the missing tlast
    clear_observed();
    crc_count = ingress_regs_errors.crc_errors;
    packet = make_packet(header_word(OP_REPAIR, DEST_UNICAST, 2, 0, 0, 1), random_words(1), 1);
    packet.push_back($urandom);
    send_stream(1, packet, 0, packet.size() - 1);
    send_axis(good);
    wait_drained(6);
    expect_packet(0, packet[0:2], SRC_AXIS, 0, "bad trailer without tlast");
    expect_packet(1, good, SRC_AXIS, 1, "packet after bad trailer without tlast");
    expect_equal(ingress_regs_errors.framing_errors, framing + 1, "framing errors unchanged");
    expect_equal(ingress_regs_errors.crc_errors, crc_count + 1, "crc before framing");
    wait_credits_home();
  endtask

  task automatic test_lock();
    word_queue_t tap_packet;
    word_queue_t axis_packet;
    word_queue_t dropped;
    int unsigned count;
    wait_quiet();
    clear_observed();
    count = ingress_regs_errors.ownership_errors;
    knob_lock_valid = 1'b1;
    knob_lock_owner = OWNER_AXIS;
    knob_release_time = 4;
    sync();
    dropped = random_words(2);
    tap_packet = legal_packet(OP_CFG, 0);
    axis_packet = legal_packet(OP_STREAM, 0);
    send_tp(dropped);
    send_tap(tap_packet);
    repeat (6) sync();
    expect_equal(ingress_regs_owner, OWNER_NONE, "nothing granted before the locked port asks");
    send_axis(axis_packet);
    while (tp_queue.size() != 0 || (ENABLE_AXIS && axis_queue.size() != 0)) sync();
    repeat (4) sync();
    if (!ENABLE_AXIS) begin
      expect_packet_count(0, "lock on a missing stream port");
      tap_queue.delete();
      axis_queue.delete();
    end else begin
      expect_packet_count(1, "locked stream port");
      expect_packet(0, axis_packet, SRC_AXIS, 1, "locked stream packet");
      expect_equal(tap_queue.size(), tap_packet.size(), "tap held by the lock");
    end
    expect_equal(ingress_regs_errors.ownership_errors, count + 2, "drops under the lock");

    // a lock with no owner grants nobody
    knob_lock_owner = OWNER_NONE;
    wait_owner_none();
    repeat (10) sync();
    expect_equal(ingress_regs_owner, OWNER_NONE, "lock without owner");
    knob_lock_valid = 1'b0;
    wait_drained(8);
    if (ENABLE_AXIS) expect_packet(1, tap_packet, SRC_TAP, 1, "tap after unlock");
    knob_release_time = ReleaseTimeReset;
  endtask

  task automatic test_reset();
    word_queue_t packet;
    word_queue_t first;
    word_queue_t held;
    wait_quiet();
    clear_observed();

    // tap mid-packet, stream and test port pushing into the reset
    packet = make_packet(header_word(OP_STREAM, DEST_UNICAST, 3, 0, 0, 30), random_words(30));
    send_tap(packet, 1);
    while (tap_queue.size() > 20) sync();
    apply_reset(1);
    held = legal_packet(OP_CFG, 1);
    send_tap(held);
    send_axis(held);
    send_tp(random_words(2));
    repeat (3) sync();
    expect_equal(tap_queue.size(), held.size(), "tap words held in reset");
    expect_equal(axis_queue.size(), held.size(), "stream words held in reset");
    tap_queue.delete();
    axis_queue.delete();

    // a test-port header in the first cycle after reset
    clear_observed();
    first = legal_packet(OP_CFG, 0);
    reset_request = 1'b0;
    send_tp(first);
    wait_drained(4);
    expect_no_errors("errors after reset");
    expect_packet_count(1, "first packet after reset");
    expect_packet(0, first, SRC_TEST_PORT, 1, "first packet after reset");
    if (ring_packets.size() == 1 && owner_trace_cycle.size() > 1) begin
      expect_equal(ring_packets[0].cycles[0], owner_trace_cycle[1] + 1,
                   "header one cycle after the grant");
    end

    // a stream header in the first cycle after reset
    if (ENABLE_AXIS) begin
      wait_quiet();
      apply_reset(2);
      clear_observed();
      first = legal_packet(OP_STATUS, 1);
      reset_request = 1'b0;
      send_axis(first);
      wait_drained(4);
      expect_packet(0, first, SRC_AXIS, 1, "stream packet after reset");
      if (owner_trace.size() >= 2 && ring_packets.size() != 0) begin
        expect_equal(owner_trace[1], OWNER_AXIS, "stream granted after reset");
        expect_equal(ring_packets[0].cycles[0], owner_trace_cycle[1] + 1, "stream first cycle");
      end
    end
    wait_quiet();
  endtask

  task automatic test_saturation();
    wait_quiet();
    knob_lock_valid = 1'b1;
    knob_lock_owner = OWNER_TAP;
    repeat (65_540) tp_queue.push_back('{valid: 1'b1, data: $urandom});
    wait_drained(4);
    expect_equal(ingress_regs_errors.ownership_errors, 16'hFFFF, "saturated ownership errors");
    knob_lock_valid = 1'b0;
    knob_lock_owner = OWNER_NONE;
    clear_request   = 1'b1;
    repeat (2) sync();
    expect_no_errors("errors after clear");
  endtask

  // random traffic on every port
  function automatic word_queue_t random_packet(bit stream_port);
    int unsigned pick = $urandom_range(0, 99);
    word_queue_t words;
    bit [31:0] header;
    if (pick < 8) begin
      header = $urandom;
      words  = make_packet(header, random_words($urandom_range(0, 5)));
    end else if (pick < 14) begin
      words = legal_packet($urandom_range(1, 7), 1'($urandom_range(0, 1)));
      words[$] ^= 32'h1 << $urandom_range(0, 31);
    end else if (pick < 18) begin
      words = controller_status($urandom_range(0, 1) == 1 ? 0 : $urandom_range(0, 15));
    end else if (pick < 22) begin
      words = ctrl_packet($urandom_range(0, 15), $urandom_range(0, 3) == 0,
                          $urandom_range(0, 3) == 0);
    end else if (pick < 26) begin
      words = legal_packet($urandom_range(1, 7), 1'($urandom_range(0, 1)));
      words = words[0:$urandom_range(0, words.size()-2)];
    end else begin
      words = legal_packet($urandom_range(1, 7), stream_port ? 1'($urandom_range(0, 1)) : 1'b0);
    end
    return words;
  endfunction

  task automatic test_port_thread(int unsigned stop);
    word_queue_t words;
    while (cycle < stop) begin
      words = random_packet(0);
      send_tp(words, $urandom_range(0, 3) == 0 ? 2 : 0);
      while (tp_queue.size() != 0) sync();
      tp_idle($urandom_range(0, 40));
      if ($urandom_range(0, 3) == 0) repeat ($urandom_range(0, 400)) sync();
    end
  endtask

  task automatic tap_thread(int unsigned stop);
    word_queue_t words;
    while (cycle < stop) begin
      words = random_packet(0);
      send_tap(words, $urandom_range(0, 3));
      if ($urandom_range(0, 19) == 0) begin
        repeat ($urandom_range(1, 30)) sync();
        abort_cycles = $urandom_range(1, 3);
      end
      while (tap_queue.size() != 0) sync();
      repeat ($urandom_range(0, 60)) sync();
    end
  endtask

  task automatic axis_thread(int unsigned stop);
    word_queue_t words;
    int unsigned pick;
    while (cycle < stop) begin
      words = random_packet(1);
      pick  = $urandom_range(0, 19);
      if (pick == 0) begin
        send_stream(1, words, 1, $urandom_range(0, words.size() - 1));
      end else if (pick == 1) begin
        words.push_back($urandom);
        send_stream(1, words, 1, words.size() - 1);
      end else if (pick == 2) begin
        send_stream(1, words, 1, -2);
      end else begin
        send_stream(1, words, $urandom_range(0, 2) == 0 ? 2 : 0);
      end
      // a port left out of the build never drains
      if (!ENABLE_AXIS) begin
        repeat ($urandom_range(1, 300)) sync();
        axis_queue.delete();
      end
      while (axis_queue.size() != 0) sync();
      repeat ($urandom_range(0, 50)) sync();
    end
  endtask

  task automatic knob_thread(int unsigned stop);
    int unsigned pick;
    while (cycle < stop) begin
      repeat ($urandom_range(50, 1500)) sync();
      pick = $urandom_range(0, 9);
      case (pick)
        0: knob_release_time = 16'($urandom_range(0, 24));
        1:
        knob_stall_limit =
            16'($urandom_range(0, 3) == 0 ? $urandom_range(0, 2) : $urandom_range(3, 64));
        2: begin
          knob_lock_valid = 1'b1;
          knob_lock_owner = enf_owner_e'($urandom_range(0, 3));
          repeat ($urandom_range(20, 300)) sync();
          knob_lock_valid = 1'b0;
        end
        3: clear_request = 1'b1;
        4: begin
          sink_ready = 1'b0;
          repeat ($urandom_range(20, 400)) sync();
          sink_ready = 1'b1;
        end
        5: knob_fuse_status = $urandom;
        6: knob_sched_status = $urandom;
        default: ;
      endcase
    end
  endtask

  task automatic test_random(int unsigned cycles);
    int unsigned stop = cycle + cycles;
    knob_release_time = 8;
    knob_stall_limit  = 24;
    fork
      test_port_thread(stop);
      tap_thread(stop);
      axis_thread(stop);
      knob_thread(stop);
    join
    set_default_knobs();
    // a port left inside a packet closes through the stall limit
    wait_drained(8);
    knob_stall_limit = 8;
    repeat (40) sync();
    wait_quiet();
    set_default_knobs();
    for (int code = 1; code <= 11; code++) begin
      if (!ENABLE_AXIS && (code == ERR_EARLY_LAST || code == ERR_NO_LAST)) continue;
      if (model.code_count[code] == 0) begin
        fail($sformatf("random traffic never raised error code %0d", code));
      end
    end
    if (model.grant_count[OWNER_TEST_PORT] == 0 || model.grant_count[OWNER_TAP] == 0 ||
        (ENABLE_AXIS && model.grant_count[OWNER_AXIS] == 0)) begin
      fail("random traffic missed a grant");
    end
    $display("nodes %0d axis %0d random: grants %0d/%0d/%0d, fills %0d, commands %0d", NODE_COUNT,
             ENABLE_AXIS, model.grant_count[1], model.grant_count[2], model.grant_count[3],
             model.fill_count, model.command_count);
    $display("nodes %0d axis %0d random: clears %0d, credit waits %0d, closes held %0d", NODE_COUNT,
             ENABLE_AXIS, model.clear_count, model.credit_wait_count, model.close_wait_count);
  endtask

  initial begin : main
    int unsigned random_cycles;
    random_cycles = RandomCycles;
    void'($value$plusargs("random_cycles=%d", random_cycles));
    done   = 1'b0;
    errors = 0;
    model  = new(NODE_COUNT, ENABLE_AXIS);
    set_default_knobs();
    knob_fuse_status          = 0;
    knob_sched_status         = 0;
    abort_cycles              = 0;
    tap_wait                  = 0;
    axis_wait                 = 0;
    reset_request             = 1'b1;
    rst_n                     = 1'b0;
    tp_in_valid               = 1'b0;
    tp_in_data                = '0;
    tap_ingress_word          = '0;
    tap_ingress_abort         = 1'b0;
    axis_ingress_word         = '0;
    axis_ingress_credit       = 1'b0;
    regs_ingress_release_time = ReleaseTimeReset;
    regs_ingress_stall_limit  = StallLimitReset;
    regs_ingress_lock_valid   = 1'b0;
    regs_ingress_lock_owner   = OWNER_NONE;
    regs_ingress_clear_errors = 1'b0;
    fuse_ingress_status       = '0;
    sched_ingress_status      = '0;
    repeat (4) sync();
    reset_request = 1'b0;
    repeat (2) sync();

    $display("nodes %0d axis %0d cycle %0d: crc reference", NODE_COUNT, ENABLE_AXIS, cycle);
    test_crc_reference();
    $display("nodes %0d axis %0d cycle %0d: legal test port", NODE_COUNT, ENABLE_AXIS, cycle);
    test_legal_test_port();
    $display("nodes %0d axis %0d cycle %0d: legal tap", NODE_COUNT, ENABLE_AXIS, cycle);
    test_legal_tap();
    if (ENABLE_AXIS) begin
      $display("nodes %0d axis %0d cycle %0d: legal axis", NODE_COUNT, ENABLE_AXIS, cycle);
      test_legal_axis();
    end
    $display("nodes %0d axis %0d cycle %0d: header errors test port", NODE_COUNT, ENABLE_AXIS,
             cycle);
    test_header_errors(SRC_TEST_PORT);
    $display("nodes %0d axis %0d cycle %0d: header errors tap", NODE_COUNT, ENABLE_AXIS, cycle);
    test_header_errors(SRC_TAP);
    if (ENABLE_AXIS) begin
      $display("nodes %0d axis %0d cycle %0d: header errors axis", NODE_COUNT, ENABLE_AXIS, cycle);
      test_header_errors(SRC_AXIS);
    end
    $display("nodes %0d axis %0d cycle %0d: crc error", NODE_COUNT, ENABLE_AXIS, cycle);
    test_crc_error();
    $display("nodes %0d axis %0d cycle %0d: stall test port", NODE_COUNT, ENABLE_AXIS, cycle);
    test_stall(SRC_TEST_PORT);
    $display("nodes %0d axis %0d cycle %0d: stall tap", NODE_COUNT, ENABLE_AXIS, cycle);
    test_stall(SRC_TAP);
    if (ENABLE_AXIS) begin
      $display("nodes %0d axis %0d cycle %0d: stall axis", NODE_COUNT, ENABLE_AXIS, cycle);
      test_stall(SRC_AXIS);
    end
    $display("nodes %0d axis %0d cycle %0d: ownership", NODE_COUNT, ENABLE_AXIS, cycle);
    test_ownership();
    if (ENABLE_AXIS) begin
      $display("nodes %0d axis %0d cycle %0d: same cycle request", NODE_COUNT, ENABLE_AXIS, cycle);
      test_same_cycle_request();
    end
    if (ENABLE_AXIS) begin
      $display("nodes %0d axis %0d cycle %0d: credits", NODE_COUNT, ENABLE_AXIS, cycle);
      test_credits();
    end
    $display("nodes %0d axis %0d cycle %0d: ctrl", NODE_COUNT, ENABLE_AXIS, cycle);
    test_ctrl();
    $display("nodes %0d axis %0d cycle %0d: controller status", NODE_COUNT, ENABLE_AXIS, cycle);
    test_controller_status();
    $display("nodes %0d axis %0d cycle %0d: tap abort", NODE_COUNT, ENABLE_AXIS, cycle);
    test_tap_abort();
    if (ENABLE_AXIS) begin
      $display("nodes %0d axis %0d cycle %0d: axis last", NODE_COUNT, ENABLE_AXIS, cycle);
      test_axis_last();
    end
    $display("nodes %0d axis %0d cycle %0d: lock", NODE_COUNT, ENABLE_AXIS, cycle);
    test_lock();
    $display("nodes %0d axis %0d cycle %0d: reset", NODE_COUNT, ENABLE_AXIS, cycle);
    test_reset();
    $display("nodes %0d axis %0d cycle %0d: saturation", NODE_COUNT, ENABLE_AXIS, cycle);
    test_saturation();
    $display("nodes %0d axis %0d cycle %0d: random", NODE_COUNT, ENABLE_AXIS, cycle);
    test_random(random_cycles);
    $display("nodes %0d axis %0d cycle %0d: reset", NODE_COUNT, ENABLE_AXIS, cycle);
    test_reset();

    $display("nodes %0d axis %0d: %0d cycles, %0d errors", NODE_COUNT, ENABLE_AXIS, cycle, errors);
    done = 1'b1;
  end

endmodule
