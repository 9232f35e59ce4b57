module tb_tap;
  import enf_pkg::*;

  localparam realtime CoreHalfPeriod = 1.302ns;
  localparam int unsigned FifoDepth = 8;
  localparam int unsigned ReportLimit = 10;
  localparam int unsigned PointerWidth = $clog2(FifoDepth) + 1;

  // instruction codes, from the specification
  localparam logic [3:0] CodePacket = 4'h2;
  localparam logic [3:0] CodeTapStatus = 4'h3;
  localparam logic [3:0] CodeBypass = 4'hF;

  typedef enum int {
    TEST_LOGIC_RESET,
    RUN_TEST_IDLE,
    SELECT_DR,
    CAPTURE_DR,
    SHIFT_DR,
    EXIT1_DR,
    PAUSE_DR,
    EXIT2_DR,
    UPDATE_DR,
    SELECT_IR,
    CAPTURE_IR,
    SHIFT_IR,
    EXIT1_IR,
    PAUSE_IR,
    EXIT2_IR,
    UPDATE_IR
  } tap_state_e;

  // a pushed word and whether the fifo had room when it was captured
  typedef struct {
    logic [32:0] word;
    bit          room;
  } pushed_t;

  logic                  clk;
  logic                  rst_n;
  logic                  tck;
  logic                  trst_n;
  logic                  tms;
  logic                  tdi;
  logic                  tdo;
  logic                  tdo_en;
  enf_port_word_t        tap_ingress_word;
  logic                  ingress_tap_ready;
  logic                  tap_ingress_abort;
  logic                  ingress_tap_owner;

  realtime               tck_half;
  bit                    tap_checks_on;
  logic                  request_mode;
  logic                  request_data;
  logic                  request_pending;
  logic                  response_data;
  int unsigned           ready_percent;
  int unsigned           errors;
  int unsigned           cycles;
  int unsigned           cycle_limit;

  // reference tap state
  tap_state_e            model_state;
  int unsigned           model_hold_edges;
  logic           [ 3:0] model_ir;
  logic           [ 3:0] model_ir_shift;

  // scoreboard
  pushed_t               pushed_queue           [$];
  logic           [32:0] received_queue         [$];
  int unsigned           received_count;
  int unsigned           abort_count;
  int unsigned           words_offered_in_reset;
  int unsigned           matched_count;
  int unsigned           skipped_count;
  bit                    drop_expected;
  bit                    drop_possible;
  logic           [31:0] sequence_number;

  // coverage counters
  int unsigned           room_zero_count;
  int unsigned           streamed_count;
  int unsigned           tck_resets;
  int unsigned           tms_resets;
  int unsigned           core_resets;
  int unsigned           status_reads;
  int unsigned           paused_scans;

  // A twin bridge takes the same inputs, except that at a reset edge its trst_n falls just after
  // the tck edge while that of the bridge under test falls just before it. Each write-side flop
  // of the bridge under test then takes, bit by bit, the value of one of the two.
  logic                  twin_trst_hold;
  logic                  twin_trst_n;
  logic                  twin_tdo;
  logic                  twin_tdo_en;
  enf_port_word_t        twin_ingress_word;
  logic                  twin_ingress_abort;
  bit                    tear_armed;
  int unsigned           tear_mode;
  event                  tear_entries;
  logic           [32:0] late_queue             [$];
  bit                    tear_watch;
  int unsigned           tear_abort_base;
  int unsigned           tear_cases;
  int unsigned           tear_offset_cases      [4];
  int unsigned           tear_differed;
  int unsigned           tear_torn;
  int unsigned           tear_push_kept;
  int unsigned           tear_entries_torn;

  enf_tap_bridge u_dut (
      .tck              (tck),
      .trst_n           (trst_n),
      .tms              (tms),
      .tdi              (tdi),
      .tdo              (tdo),
      .tdo_en           (tdo_en),
      .clk              (clk),
      .rst_n            (rst_n),
      .tap_ingress_word (tap_ingress_word),
      .ingress_tap_ready(ingress_tap_ready),
      .tap_ingress_abort(tap_ingress_abort),
      .ingress_tap_owner(ingress_tap_owner)
  );

  assign twin_trst_n = trst_n || twin_trst_hold;

  enf_tap_bridge u_twin (
      .tck              (tck),
      .trst_n           (twin_trst_n),
      .tms              (tms),
      .tdi              (tdi),
      .tdo              (twin_tdo),
      .tdo_en           (twin_tdo_en),
      .clk              (clk),
      .rst_n            (rst_n),
      .tap_ingress_word (twin_ingress_word),
      .ingress_tap_ready(ingress_tap_ready),
      .tap_ingress_abort(twin_ingress_abort),
      .ingress_tap_owner(ingress_tap_owner)
  );

  // edges that ended in each state
  int unsigned state_visits[16];

  function automatic void fail(input string message);
    errors++;
    if (errors <= ReportLimit) begin
      $display("%0t ERROR %s", $time, message);
    end
  endfunction

  // core clock and the ingress stand-in
  initial begin
    clk = 1'b0;
    forever #(CoreHalfPeriod) clk = ~clk;
  end

  always @(posedge clk) begin
    cycles++;
    if (cycles > cycle_limit) begin
      $display("TEST FAILED: watchdog at cycle %0d", cycles);
      $finish;
    end
  end

  always @(posedge clk) begin
    if (!rst_n && tap_ingress_word.valid) begin
      words_offered_in_reset++;
    end
    if (rst_n && tap_ingress_word.valid && ingress_tap_ready) begin
      if (tear_watch && abort_count != tear_abort_base) begin
        late_queue.push_back({tap_ingress_word.last, tap_ingress_word.data});
      end else begin
        received_queue.push_back({tap_ingress_word.last, tap_ingress_word.data});
      end
      received_count++;
    end
    if (rst_n && tap_ingress_abort) begin
      abort_count++;
    end
    #0.2ns;
    ingress_tap_ready <= $urandom_range(99) < ready_percent;
  end

  // ieee 1149.1 reference, with the reset synchronizer holding the first two edges after trst_n
  function automatic tap_state_e next_state(input tap_state_e state, input logic mode);
    unique case (state)
      TEST_LOGIC_RESET: return mode ? TEST_LOGIC_RESET : RUN_TEST_IDLE;
      RUN_TEST_IDLE:    return mode ? SELECT_DR : RUN_TEST_IDLE;
      SELECT_DR:        return mode ? SELECT_IR : CAPTURE_DR;
      CAPTURE_DR:       return mode ? EXIT1_DR : SHIFT_DR;
      SHIFT_DR:         return mode ? EXIT1_DR : SHIFT_DR;
      EXIT1_DR:         return mode ? UPDATE_DR : PAUSE_DR;
      PAUSE_DR:         return mode ? EXIT2_DR : PAUSE_DR;
      EXIT2_DR:         return mode ? UPDATE_DR : SHIFT_DR;
      UPDATE_DR:        return mode ? SELECT_DR : RUN_TEST_IDLE;
      SELECT_IR:        return mode ? TEST_LOGIC_RESET : CAPTURE_IR;
      CAPTURE_IR:       return mode ? EXIT1_IR : SHIFT_IR;
      SHIFT_IR:         return mode ? EXIT1_IR : SHIFT_IR;
      EXIT1_IR:         return mode ? UPDATE_IR : PAUSE_IR;
      PAUSE_IR:         return mode ? EXIT2_IR : PAUSE_IR;
      EXIT2_IR:         return mode ? UPDATE_IR : SHIFT_IR;
      default:          return mode ? SELECT_DR : RUN_TEST_IDLE;
    endcase
  endfunction

  always @(negedge trst_n) begin
    model_state = TEST_LOGIC_RESET;
    model_ir = CodeBypass;
    model_hold_edges = 2;
  end

  // bit by bit, the value of the bridge under test or that of the twin
  function automatic logic [63:0] tear_mix(input logic [63:0] own, input logic [63:0] twin);
    logic [63:0] keep;
    unique case (tear_mode)
      0: keep = '1;
      1: keep = '0;
      default: keep = {$urandom, $urandom};
    endcase
    return (own & keep) | (twin & ~keep);
  endfunction

  logic        [PointerWidth-1:0] pointer_mix;
  logic        [PointerWidth-1:0] gray_mix;
  logic                           ready_mix;
  logic                           push_mix;
  logic                           tear_push;
  int unsigned                    tear_index;

  for (genvar entry = 0; entry < FifoDepth; entry++) begin : g_tear_entry
    logic [32:0] entry_mix;
    logic [32:0] own_entry;
    logic [32:0] twin_entry;
    always @(tear_entries) begin
      own_entry  = u_dut.u_fifo.entry_q[entry];
      twin_entry = u_twin.u_fifo.entry_q[entry];
      entry_mix  = 33'(tear_mix(64'(own_entry), 64'(twin_entry)));
      force u_dut.u_fifo.entry_q[entry] = entry_mix;

      // the checker keeps its own copy of a pushed word, which tears with the entry
      if (tear_push && tear_index == entry) begin
        u_dut.u_fifo.u_enf_fifo_async_checker.model_queue[$] = entry_mix;
        if (entry_mix != own_entry && entry_mix != twin_entry) begin
          tear_entries_torn++;
        end
      end
      #0.05ns;
      release u_dut.u_fifo.entry_q[entry];
    end
  end

  // the write-side flops that captured at the reset edge
  task automatic tear_write_side();
    logic [PointerWidth-1:0] own_pointer;
    logic [PointerWidth-1:0] twin_pointer;
    logic [PointerWidth-1:0] own_gray;
    logic [PointerWidth-1:0] twin_gray;
    bit                      push_apart;
    own_pointer = u_dut.u_fifo.write_pointer_q;
    twin_pointer = u_twin.u_fifo.write_pointer_q;
    own_gray = u_dut.u_fifo.write_gray_q;
    twin_gray = u_twin.u_fifo.write_gray_q;
    pointer_mix = PointerWidth'(tear_mix(64'(own_pointer), 64'(twin_pointer)));
    gray_mix = PointerWidth'(tear_mix(64'(own_gray), 64'(twin_gray)));
    ready_mix = 1'(tear_mix(64'(u_dut.u_fifo.write_ready_q), 64'(u_twin.u_fifo.write_ready_q)));
    push_mix = 1'(tear_mix(64'(u_dut.data_fifo_push_q), 64'(u_twin.data_fifo_push_q)));
    push_apart = u_dut.data_fifo_push_q != u_twin.data_fifo_push_q;
    if (own_pointer != twin_pointer || own_gray != twin_gray ||
        u_dut.u_fifo.write_ready_q != u_twin.u_fifo.write_ready_q || push_apart) begin
      tear_differed++;
    end
    if (push_apart && push_mix) begin
      tear_push_kept++;
    end
    if ((pointer_mix != own_pointer && pointer_mix != twin_pointer) ||
        (gray_mix != own_gray && gray_mix != twin_gray)) begin
      tear_torn++;
    end
    force u_dut.u_fifo.write_pointer_q = pointer_mix;
    force u_dut.u_fifo.write_gray_q = gray_mix;
    force u_dut.u_fifo.write_ready_q = ready_mix;
    force u_dut.data_fifo_push_q = push_mix;
    ->tear_entries;
    #0.05ns;
    release u_dut.u_fifo.write_pointer_q;
    release u_dut.u_fifo.write_gray_q;
    release u_dut.u_fifo.write_ready_q;
    release u_dut.data_fifo_push_q;
  endtask

  // trst_n of the bridge under test falls just before the rising edge and that of the twin just
  // after it
  task automatic tear_edge();
    if (u_dut.u_fifo.write_pointer_q != u_twin.u_fifo.write_pointer_q ||
        u_dut.u_fifo.write_gray_q != u_twin.u_fifo.write_gray_q) begin
      fail("the twin bridge is out of step before the reset edge");
    end
    twin_trst_hold = 1'b1;
    trst_n = 1'b0;
    #0.05ns;
    tear_push = u_dut.u_fifo.push_fire;
    tear_index = int'(u_dut.u_fifo.write_pointer_q) % FifoDepth;
    tck = 1'b1;
    #0.05ns;
    twin_trst_hold = 1'b0;
    #0.05ns;
    tear_write_side();
    #0.3ns;
    tear_armed = 1'b0;
  endtask

  // one tck period, tdo sampled at the rising edge as a host does
  task automatic drive_tap_cycle(input logic mode, input logic data_in, output logic data_out);
    logic tdo_before;
    logic tdo_en_before;
    bit   shifting;
    bit   tearing;
    tms = mode;
    tdi = data_in;
    #(tck_half);
    shifting = model_state == SHIFT_DR || model_state == SHIFT_IR;
    tdo_before = tdo;
    tdo_en_before = tdo_en;
    if (tap_checks_on && tdo_en !== shifting) begin
      fail($sformatf("tdo_en %b in state %s", tdo_en, model_state.name()));
    end
    data_out = tdo;
    tearing  = tear_armed;
    if (tearing) begin
      tear_edge();
    end else begin
      tck = 1'b1;
      #0.5ns;
    end
    if (tap_checks_on && !tearing && (tdo !== tdo_before || tdo_en !== tdo_en_before)) begin
      fail("tdo or tdo_en changed on the rising edge of tck");
    end
    if (!trst_n) begin
      model_state = TEST_LOGIC_RESET;
    end else if (model_hold_edges != 0) begin
      model_hold_edges--;
    end else begin
      if (model_state == CAPTURE_IR) begin
        model_ir_shift = 4'b0001;
      end else if (model_state == SHIFT_IR) begin
        model_ir_shift = {data_in, model_ir_shift[3:1]};
      end else if (model_state == UPDATE_IR) begin
        model_ir = model_ir_shift;
      end else if (model_state == TEST_LOGIC_RESET) begin
        model_ir = CodeBypass;
      end
      model_state = next_state(model_state, mode);
      if (tap_checks_on) state_visits[int'(model_state)]++;
    end
    #(tck_half - 0.5ns);
    tck = 1'b0;
  endtask

  // every tap cycle goes through one driver process, because the simulator inlines each call
  // of a task that waits and the image would grow with every call
  initial begin : tap_driver
    logic data_out;
    request_pending = 1'b0;
    forever begin
      wait (request_pending);
      drive_tap_cycle(request_mode, request_data, data_out);
      response_data   = data_out;
      request_pending = 1'b0;
    end
  end

  task automatic clock_tap(input logic mode, input logic data_in, output logic data_out);
    request_mode = mode;
    request_data = data_in;
    request_pending = 1'b1;
    wait (!request_pending);
    data_out = response_data;
  endtask

  task automatic idle_tap(input int unsigned count);
    logic unused;
    repeat (count) clock_tap(1'b0, 1'b0, unused);
  endtask

  // to run-test/idle unless a scan can start from here
  task automatic enter_idle();
    logic unused;
    for (int unsigned step = 0; step < 8; step++) begin
      if (model_state inside {RUN_TEST_IDLE, UPDATE_DR, UPDATE_IR, SELECT_DR}) begin
        break;
      end
      clock_tap(1'b0, 1'b0, unused);
    end
  endtask

  // five tck periods with tms high reach test-logic-reset from any state, and the short form
  // from run-test/idle stays there for one period only
  task automatic reset_by_tms(input bit short_stay = 1'b0);
    logic unused;
    if (short_stay) begin
      enter_idle();
      repeat (3) clock_tap(1'b1, 1'b0, unused);
    end else begin
      repeat (5) clock_tap(1'b1, 1'b0, unused);
    end
    if (model_state != TEST_LOGIC_RESET) begin
      fail("model not in test-logic-reset after tms ones");
    end
    tms_resets++;
    clock_tap(1'b0, 1'b0, unused);
  endtask

  // from run-test/idle or update, back to run-test/idle
  task automatic scan_ir(input logic [3:0] code, output logic [3:0] captured);
    logic bit_out;
    enter_idle();
    if (model_state != SELECT_DR) begin
      clock_tap(1'b1, 1'b0, bit_out);
    end
    clock_tap(1'b1, 1'b0, bit_out);
    clock_tap(1'b0, 1'b0, bit_out);
    clock_tap(1'b0, 1'b0, bit_out);
    for (int unsigned index = 0; index < 4; index++) begin
      clock_tap(index == 3, code[index], bit_out);
      captured[index] = bit_out;
    end
    clock_tap(1'b1, 1'b0, bit_out);
    clock_tap(1'b0, 1'b0, bit_out);
    if (model_state != RUN_TEST_IDLE || model_ir != code) begin
      fail($sformatf("ir scan left the model in %s with ir %h", model_state.name(), model_ir));
    end
  endtask

  // a data scan; with chain set it leaves through select-dr-scan for the next scan
  task automatic scan_dr(input int unsigned length, input logic [63:0] data_in, input bit chain,
                         output logic [63:0] data_out);
    logic bit_out;
    data_out = '0;
    enter_idle();
    if (model_state != SELECT_DR) begin
      clock_tap(1'b1, 1'b0, bit_out);
    end
    clock_tap(1'b0, 1'b0, bit_out);
    clock_tap(1'b0, 1'b0, bit_out);
    for (int unsigned index = 0; index < length; index++) begin
      clock_tap(index == length - 1, data_in[index], bit_out);
      data_out[index] = bit_out;
    end
    clock_tap(1'b1, 1'b0, bit_out);
    clock_tap(chain, 1'b0, bit_out);
  endtask

  // A scan that leaves shift after bit pause_at - 1, waits in pause for pause_cycles more periods
  // and returns through exit2. With pause_at equal to the length it pauses after the last bit and
  // goes from exit2 to update.
  task automatic scan_paused(input bit instruction, input int unsigned length,
                             input logic [63:0] data_in, input int unsigned pause_at,
                             input int unsigned pause_cycles, output logic [63:0] data_out);
    logic bit_out;
    data_out = '0;
    enter_idle();
    if (model_state != SELECT_DR) begin
      clock_tap(1'b1, 1'b0, bit_out);
    end
    if (instruction) begin
      clock_tap(1'b1, 1'b0, bit_out);
    end
    clock_tap(1'b0, 1'b0, bit_out);
    clock_tap(1'b0, 1'b0, bit_out);
    for (int unsigned index = 0; index < length; index++) begin
      clock_tap(index == length - 1 || index + 1 == pause_at, data_in[index], bit_out);
      data_out[index] = bit_out;
      if (index + 1 == pause_at) begin
        repeat (pause_cycles + 1) clock_tap(1'b0, 1'b0, bit_out);
        if (model_state != (instruction ? PAUSE_IR : PAUSE_DR)) begin
          fail($sformatf("paused scan left the model in %s", model_state.name()));
        end
        clock_tap(1'b1, 1'b0, bit_out);
        if (index != length - 1) begin
          clock_tap(1'b0, 1'b0, bit_out);
        end
      end
    end
    clock_tap(1'b1, 1'b0, bit_out);
    clock_tap(1'b0, 1'b0, bit_out);
    paused_scans++;
  endtask

  task automatic load_ir_paused(input logic [3:0] code);
    logic [63:0] data_out;
    scan_paused(1'b1, 4, 64'(code), $urandom_range(1, 4), $urandom_range(0, 3), data_out);
    if (data_out[3:0] !== 4'b0001 || model_ir != code) begin
      fail($sformatf("paused ir scan captured %b, model ir %h", data_out[3:0], model_ir));
    end
  endtask

  task automatic load_ir(input logic [3:0] code);
    logic [3:0] captured;
    scan_ir(code, captured);
    if (captured !== 4'b0001) begin
      fail($sformatf("ir captured %b, expected 0001", captured));
    end
  endtask

  // one packet word, recorded with the room bit that was shifted out
  task automatic push_word(input logic [32:0] word, input bit chain, input bit expect_accept);
    logic    [63:0] data_out;
    pushed_t        entry;
    scan_dr(33, 64'(word), chain, data_out);
    if (data_out[32:1] !== '0) begin
      fail($sformatf("packet capture %h has bits above bit 0", data_out[32:0]));
    end
    entry.word = word;
    entry.room = data_out[0];
    if (!entry.room) begin
      room_zero_count++;
      drop_possible = 1'b1;
    end
    if (expect_accept && !entry.room) begin
      fail("packet capture shows no room where the fifo must have room");
    end
    pushed_queue.push_back(entry);
  endtask

  function automatic logic [32:0] next_word(input bit last);
    sequence_number++;
    return {last, sequence_number ^ 32'h5A00_0000};
  endfunction

  // received words against the pushed ones: a word pushed without room may be missing
  task automatic match_received();
    logic [32:0] word;
    while (received_queue.size() != 0) begin
      word = received_queue.pop_front();
      while (pushed_queue.size() != 0 && pushed_queue[0].word !== word && !pushed_queue[0].room)
      begin
        void'(pushed_queue.pop_front());
        skipped_count++;
        drop_expected = 1'b1;
      end
      if (pushed_queue.size() == 0) begin
        fail($sformatf("word %h received but never pushed, or out of order", word));
      end else if (pushed_queue[0].word !== word) begin
        fail($sformatf("word %h received where %h was due", word, pushed_queue[0].word));
        void'(pushed_queue.pop_front());
      end else begin
        void'(pushed_queue.pop_front());
        matched_count++;
      end
    end
  endtask

  // every pushed word with room has arrived, the rest were dropped
  task automatic expect_all_delivered();
    repeat (200) @(posedge clk);
    match_received();
    foreach (pushed_queue[index]) begin
      if (pushed_queue[index].room) begin
        fail($sformatf("word %h pushed with room never arrived", pushed_queue[index].word));
      end else begin
        drop_expected = 1'b1;
        skipped_count++;
      end
    end
    pushed_queue.delete();
  endtask

  // words still in the fifo at a reset may be lost
  task automatic forget_after_reset();
    repeat (100) @(posedge clk);
    match_received();
    pushed_queue.delete();
  endtask

  task automatic read_status(output logic [31:0] status);
    logic [63:0] data_out;
    load_ir(CodeTapStatus);
    scan_dr(32, 64'($urandom), 1'b0, data_out);
    status = data_out[31:0];
    status_reads++;
    if (status[31:9] !== '0) begin
      fail($sformatf("tapstatus %h has reserved bits set", status));
    end
    if (status[1] !== (status[8:5] == 4'd8) || status[2] !== (status[8:5] == 4'd0) ||
        status[8:5] > 4'd8) begin
      fail($sformatf("tapstatus %h: full, empty and level disagree", status));
    end
  endtask

  task automatic check_status(input string label, input logic [31:0] expected,
                              input logic [31:0] mask);
    logic [31:0] status;
    read_status(status);
    if ((status & mask) !== (expected & mask)) begin
      fail($sformatf("%s: tapstatus %h, expected %h under mask %h", label, status, expected, mask));
    end
  endtask

  function automatic logic [31:0] status_word(input bit core_reset, input bit full, input bit empty,
                                              input bit dropped, input bit owner,
                                              input int unsigned level);
    return {23'd0, 4'(level), owner, dropped, empty, full, core_reset};
  endfunction

  // bypass shifts through one bit that captures 0
  task automatic check_bypass(input string label);
    logic [63:0] data_in;
    logic [63:0] data_out;
    data_in = {$urandom, $urandom};
    scan_dr(24, data_in, 1'b0, data_out);
    if (data_out[23:0] !== {data_in[22:0], 1'b0}) begin
      fail($sformatf("%s: bypass shifted out %h for %h", label, data_out[23:0], data_in[23:0]));
    end
  endtask

  // back-to-back packet words through select-dr-scan, 37 tck periods each
  task automatic stream_words(input int unsigned count, input bit expect_accept);
    logic unused;
    load_ir(CodePacket);
    for (int unsigned index = 0; index < count; index++) begin
      push_word(next_word($urandom_range(3) == 0), index != count - 1, expect_accept);
      streamed_count++;
    end
    if (model_state != RUN_TEST_IDLE) begin
      clock_tap(1'b0, 1'b0, unused);
    end
  endtask

  task automatic pulse_trst();
    #($urandom_range(1, 7) * 1ns);
    trst_n = 1'b0;
    #($urandom_range(5, 40) * 1ns);
    trst_n = 1'b1;
    tck_resets++;
    drop_expected = 1'b0;
    drop_possible = 1'b0;
  endtask

  task automatic pulse_core_reset(input int unsigned hold_cycles);
    @(negedge clk);
    #0.3ns;
    rst_n = 1'b0;
    repeat (hold_cycles) @(posedge clk);
    #0.3ns;
    rst_n = 1'b1;
    core_resets++;
  endtask

  // basic access
  task automatic phase_basics();
    logic [3:0] captured;
    logic [3:0] code;
    check_bypass("after reset");
    scan_ir(CodeBypass, captured);
    if (captured !== 4'b0001) begin
      fail($sformatf("ir captured %b", captured));
    end
    check_bypass("bypass");
    for (int unsigned round = 0; round < 6; round++) begin
      do begin
        code = 4'($urandom);
      end while (code == CodePacket || code == CodeTapStatus);
      load_ir(code);
      check_bypass($sformatf("code %h", code));
    end
    load_ir(CodePacket);
    reset_by_tms();
    check_bypass("after test-logic-reset");
    check_status("idle", status_word(0, 0, 1, 0, 0, 0), '1);
  endtask

  // the core drains faster than the tap fills
  task automatic phase_stream(input int unsigned count);
    ready_percent = 50;
    stream_words(count, 1'b1);
    expect_all_delivered();
    check_status("after stream", status_word(0, 0, 1, 0, 0, 0), '1);
  endtask

  // a full fifo drops and keeps the dropped bit until test-logic-reset
  task automatic phase_full();
    int unsigned received_before;
    ready_percent = 0;
    repeat (10) @(posedge clk);
    load_ir(CodePacket);
    received_before = received_count;
    for (int unsigned index = 0; index < FifoDepth + 3; index++) begin
      push_word(next_word(index == FifoDepth + 2), index != FifoDepth + 2, index < FifoDepth);
      if (index >= FifoDepth && pushed_queue[$].room) begin
        fail("packet capture shows room in a full fifo");
      end
    end
    idle_tap(4);
    check_status("full", status_word(0, 1, 0, 1, 0, FifoDepth), '1);
    if (received_count != received_before) begin
      fail("words left the fifo while ready was low");
    end
    ready_percent = 30;
    expect_all_delivered();
    if (skipped_count < 3) begin
      fail("dropped words were delivered");
    end
    idle_tap(4);
    check_status("drained", status_word(0, 0, 1, 1, 0, 0), '1);
    reset_by_tms();
    drop_expected = 1'b0;
    drop_possible = 1'b0;
    check_status("dropped cleared", status_word(0, 0, 1, 0, 0, 0), '1);
  endtask

  task automatic phase_owner();
    ingress_tap_owner = 1'b1;
    idle_tap(4);
    check_status("owner", status_word(0, 0, 1, 0, 1, 0), '1);
    ingress_tap_owner = 1'b0;
    idle_tap(4);
    check_status("owner released", status_word(0, 0, 1, 0, 0, 0), '1);
  endtask

  // tck reset with words in the fifo and a packet partly delivered
  task automatic phase_tck_reset(input bit by_trst, input bit short_stay = 1'b0);
    int unsigned aborts_before;
    int unsigned received_before;
    logic        unused;
    ready_percent = 0;
    load_ir(CodePacket);
    for (int unsigned index = 0; index < (short_stay ? FifoDepth : 4); index++) begin
      push_word(next_word(1'b0), index != (short_stay ? FifoDepth - 1 : 3), 1'b1);
    end
    clock_tap(1'b0, 1'b0, unused);
    ready_percent = $urandom_range(2) == 0 || short_stay ? 0 : 5;
    repeat ($urandom_range(20, 60)) @(posedge clk);
    aborts_before = abort_count;
    if (by_trst) begin
      pulse_trst();
      idle_tap(3);
    end else begin
      reset_by_tms(short_stay);
    end
    repeat (30) @(posedge clk);
    received_before = received_count;
    if (abort_count != aborts_before + 1) begin
      fail($sformatf("%0d aborts after a tck reset", abort_count - aborts_before));
    end
    ready_percent = 100;
    repeat (60) @(posedge clk);
    if (received_count != received_before) begin
      fail("words left the fifo after the tck reset");
    end
    forget_after_reset();
    check_status("after tck reset", status_word(0, 0, 1, 0, 0, 0), '1);

    // a word right after the reset
    stream_words(1, 1'b1);
    expect_all_delivered();
  endtask

  // core reset: updates ignored, fifo emptied, status shows the reset
  task automatic phase_core_reset();
    logic [31:0] status;
    logic [63:0] data_out;
    ready_percent = 0;
    stream_words(3, 1'b1);
    @(negedge clk);
    #0.3ns;
    rst_n = 1'b0;
    idle_tap(4);
    check_status("in core reset", status_word(1, 0, 1, 0, 0, 0), '1);
    load_ir(CodePacket);
    scan_dr(33, 64'(next_word(1'b1)), 1'b0, data_out);
    if (data_out[32:0] !== '0) begin
      fail($sformatf("packet capture %h in core reset", data_out[32:0]));
    end
    read_status(status);
    if (status[3] !== 1'b0 || status[2] !== 1'b1) begin
      fail($sformatf("tapstatus %h after an update in core reset", status));
    end
    ready_percent = 100;
    repeat (20) @(posedge clk);
    #0.3ns;
    rst_n = 1'b1;
    core_resets++;
    received_queue.delete();
    pushed_queue.delete();

    // the first update after the status shows the core running
    idle_tap(3);
    check_status("after core reset", status_word(0, 0, 1, 0, 0, 0), '1);
    stream_words(2, 1'b1);
    expect_all_delivered();
  endtask

  // scans through pause-dr, pause-ir and both exit2 states, pausing inside the shift and after its
  // last bit
  task automatic phase_pause(input int unsigned count);
    logic       [63:0] data_in;
    logic       [63:0] data_out;
    logic       [32:0] word;
    pushed_t           entry;
    tap_state_e        pause_states[4] = '{PAUSE_DR, EXIT2_DR, PAUSE_IR, EXIT2_IR};
    ready_percent = 50;
    ingress_tap_owner = 1'b0;
    reset_by_tms();
    drop_expected = 1'b0;
    drop_possible = 1'b0;
    forget_after_reset();

    load_ir_paused(CodeBypass);
    data_in = {$urandom, $urandom};
    scan_paused(1'b0, 24, data_in, $urandom_range(1, 24), $urandom_range(0, 5), data_out);
    if (data_out[23:0] !== {data_in[22:0], 1'b0}) begin
      fail($sformatf("paused bypass shifted out %h for %h", data_out[23:0], data_in[23:0]));
    end

    load_ir_paused(CodeTapStatus);
    scan_paused(1'b0, 32, 64'($urandom), $urandom_range(1, 31), $urandom_range(0, 5), data_out);
    if (data_out[31:0] !== status_word(0, 0, 1, 0, 0, 0)) begin
      fail($sformatf("paused tapstatus scan gave %h", data_out[31:0]));
    end

    // packet words, every one paused somewhere in its 33 bits or after them
    load_ir_paused(CodePacket);
    for (int unsigned index = 0; index < count; index++) begin
      word = next_word(index == count - 1 || $urandom_range(5) == 0);
      scan_paused(1'b0, 33, 64'(word), (index % 4 == 3) ? 33 : $urandom_range(1, 32),
                  $urandom_range(0, 6), data_out);
      if (data_out[32:1] !== '0 || data_out[0] !== 1'b1) begin
        fail($sformatf("paused packet capture %h, expected room", data_out[32:0]));
      end
      entry.word = word;
      entry.room = data_out[0];
      pushed_queue.push_back(entry);
      streamed_count++;
    end
    expect_all_delivered();
    check_status("after paused scans", status_word(0, 0, 1, 0, 0, 0), '1);

    foreach (state_visits[index]) begin
      tap_state_e state = tap_state_e'(index);
      $display("state %s reached by %0d edges", state.name(), state_visits[index]);
    end
    foreach (pause_states[i]) begin
      if (state_visits[int'(pause_states[i])] == 0) begin
        fail($sformatf("%s was never entered", pause_states[i].name()));
      end
    end
  endtask

  // random mix with resets in mid-traffic
  task automatic phase_random(input int unsigned rounds);
    logic [31:0] status;
    for (int unsigned round = 0; round < rounds; round++) begin
      ready_percent = $urandom_range(4) == 0 ? $urandom_range(0, 5) : $urandom_range(10, 100);
      ingress_tap_owner = 1'($urandom_range(1));
      unique case ($urandom_range(
          9
      ))
        0, 1, 2, 3: stream_words($urandom_range(1, 12), 1'b0);
        4: begin
          read_status(status);
          if (status[4] !== ingress_tap_owner) begin
            fail($sformatf("tapstatus %h, owner %b", status, ingress_tap_owner));
          end
          if (drop_expected && !status[3]) begin
            fail($sformatf("tapstatus %h misses a dropped word", status));
          end
          if (!drop_possible && status[3]) begin
            fail($sformatf("tapstatus %h shows a drop that cannot have happened", status));
          end
        end
        5: begin
          match_received();
          load_ir($urandom_range(1) == 0 ? CodeBypass : 4'($urandom_range(4, 14)));
          check_bypass("random");
        end
        6: begin
          pulse_trst();
          idle_tap(3);
          forget_after_reset();
        end
        7: begin
          reset_by_tms(1'($urandom_range(1)));
          drop_expected = 1'b0;
          drop_possible = 1'b0;
          forget_after_reset();
        end
        8: begin
          pulse_core_reset($urandom_range(1, 20));
          forget_after_reset();
          idle_tap(3);
        end
        default: begin
          repeat ($urandom_range(1, 400)) @(posedge clk);
        end
      endcase
      match_received();
    end
    ready_percent = 100;
    expect_all_delivered();
  endtask

  // A packet word whose scan meets trst_n at the edge before the last shift edge (offset 0), at
  // the edge into update-dr (1), at the edge out of it (2) or at the next edge (3).
  task automatic push_word_with_reset(input logic [32:0] word, input int unsigned offset);
    logic    [32:0] data_out;
    logic           bit_out;
    pushed_t        entry;
    enter_idle();
    if (model_state != SELECT_DR) begin
      clock_tap(1'b1, 1'b0, bit_out);
    end
    clock_tap(1'b0, 1'b0, bit_out);
    clock_tap(1'b0, 1'b0, bit_out);
    for (int unsigned index = 0; index < 33; index++) begin
      tear_armed = index == 32 && offset == 0;
      clock_tap(index == 32, word[index], bit_out);
      data_out[index] = bit_out;
    end
    tear_armed = offset == 1;
    clock_tap(1'b1, 1'b0, bit_out);
    tear_armed = offset == 2;
    clock_tap(1'b1, 1'b0, bit_out);
    tear_armed = offset == 3;
    clock_tap(1'b0, 1'b0, bit_out);
    if (trst_n || tear_armed) begin
      fail("the reset edge of a packet word was missed");
    end
    entry.word = word;
    entry.room = data_out[0];
    pushed_queue.push_back(entry);
  endtask

  // Words taken by the ingress up to the abort are earlier words in order, and after it only the
  // words written after the reset arrive, each once.
  task automatic reset_edge_case();
    int unsigned old_count;
    int unsigned new_count;
    int unsigned offset;
    int unsigned ready_choice;
    logic [32:0] new_words[$];

    // both bridges from a core reset and a tck reset, the twin in step again
    ready_percent = 0;
    pulse_core_reset($urandom_range(1, 6));
    pulse_trst();
    idle_tap(3);
    repeat (40) @(posedge clk);
    received_queue.delete();
    pushed_queue.delete();

    // earlier words, taken by the ingress or still waiting
    ready_choice = $urandom_range(3);
    unique case (ready_choice)
      0, 1: ready_percent = 100;
      2: ready_percent = $urandom_range(10, 90);
      default: ready_percent = 0;
    endcase
    old_count = ready_percent == 100 ? $urandom_range(0, 2 * FifoDepth - 1) :
        $urandom_range(0, FifoDepth - 1);
    load_ir(CodePacket);
    for (int unsigned index = 0; index < old_count; index++) begin
      push_word(next_word($urandom_range(3) == 0), 1'b1, 1'b1);
    end

    // the word that meets the reset
    offset = $urandom_range(3);
    tear_mode = $urandom_range(3);
    tear_offset_cases[offset]++;
    tear_cases++;
    tear_abort_base = abort_count;
    tear_watch = 1'b1;
    late_queue.delete();
    push_word_with_reset(next_word($urandom_range(1) == 0), offset);
    #($urandom_range(5, 60) * 1ns);
    trst_n = 1'b1;
    tck_resets++;
    idle_tap(3);
    repeat (40) @(posedge clk);
    if (abort_count != tear_abort_base + 1) begin
      fail($sformatf("%0d aborts after a reset edge", abort_count - tear_abort_base));
    end
    match_received();
    pushed_queue.delete();

    // new words, counted alone by the level until the ingress takes them
    ready_percent = 0;
    check_status("after a reset edge", status_word(0, 0, 1, 0, 0, 0), '1);
    new_count = $urandom_range(1, 3);
    load_ir(CodePacket);
    for (int unsigned index = 0; index < new_count; index++) begin
      new_words.push_back(next_word(index == new_count - 1));
      push_word(new_words[$], index != new_count - 1, 1'b1);
    end
    pushed_queue.delete();
    check_status("new words after a reset edge", status_word(0, 0, 0, 0, 0, new_count), '1);
    ready_percent = 100;
    repeat (100) @(posedge clk);
    if (received_queue.size() != 0) begin
      fail($sformatf("%0d words reached the ingress outside the watch", received_queue.size()));
      received_queue.delete();
    end
    if (late_queue != new_words) begin
      fail($sformatf(
           "after a reset edge at offset %0d the ingress took %0d words for %0d",
           offset,
           late_queue.size(),
           new_words.size()
           ));
      foreach (late_queue[index]) begin
        $display("  taken %h", late_queue[index]);
      end
    end
    tear_watch = 1'b0;
    check_status("drained after a reset edge", status_word(0, 0, 1, 0, 0, 0), '1);
  endtask

  task automatic phase_reset_edge(input int unsigned cases);
    ingress_tap_owner = 1'b0;
    for (int unsigned index = 0; index < cases; index++) begin
      reset_edge_case();
    end
    $display("reset edges: %0d cases, offsets %0d %0d %0d %0d", tear_cases, tear_offset_cases[0],
             tear_offset_cases[1], tear_offset_cases[2], tear_offset_cases[3]);
    $display("reset edges: %0d with write-side flops apart, %0d with a pointer torn",
             tear_differed, tear_torn);
    $display("reset edges: %0d pushes kept at the edge into update-dr, %0d written words torn",
             tear_push_kept, tear_entries_torn);
    if (tear_differed == 0 || tear_offset_cases.min() == '{0}) begin
      fail("a reset edge case was not reached");
    end
  endtask

  initial begin
    int unsigned tck_period_ps;
    int unsigned stream_count;
    int unsigned rounds;
    int unsigned reset_edge_cases;

    tck_period_ps = 20000;
    stream_count = 200;
    rounds = 150;
    reset_edge_cases = 0;
    void'($value$plusargs("tck_period_ps=%d", tck_period_ps));
    void'($value$plusargs("stream_words=%d", stream_count));
    void'($value$plusargs("rounds=%d", rounds));
    void'($value$plusargs("reset_edge_cases=%d", reset_edge_cases));
    tck_half = tck_period_ps * 0.5ps;
    cycle_limit = (stream_count + rounds * 12 + reset_edge_cases * 30 + 200) * 40 *
        (tck_period_ps / 2604 + 1) + 200000;

    errors = 0;
    cycles = 0;
    sequence_number = $urandom;
    ready_percent = 0;
    ingress_tap_owner = 1'b0;
    twin_trst_hold = 1'b0;
    tear_armed = 1'b0;
    tear_watch = 1'b0;
    tck = 1'b0;
    tms = 1'b1;
    tdi = 1'b0;
    // both resets fall after time zero, so every asynchronous reset sees an edge
    rst_n = 1'b1;
    trst_n = 1'b1;
    #1ns;
    rst_n = 1'b0;
    trst_n = 1'b0;
    model_state = TEST_LOGIC_RESET;
    model_ir = CodeBypass;
    model_ir_shift = 4'b0001;
    model_hold_edges = 2;

    // tck runs in reset, so flops whose reset was low from time zero see it at an edge
    tap_checks_on = 1'b0;
    idle_tap(3);
    tap_checks_on = 1'b1;
    rst_n = 1'b1;
    #13ns;
    trst_n = 1'b1;

    // the first tms after trst_n counts from the third edge
    idle_tap(1);
    phase_basics();
    if (reset_edge_cases != 0) begin
      phase_reset_edge(reset_edge_cases);
    end else begin
      phase_stream(stream_count);
      phase_full();
      phase_owner();
      phase_tck_reset(1'b1);
      phase_tck_reset(1'b0);
      phase_tck_reset(1'b0, 1'b1);
      phase_core_reset();
      phase_random(rounds);
      phase_pause(40);
    end

    if (words_offered_in_reset != 0) begin
      fail($sformatf("%0d words offered in core reset", words_offered_in_reset));
    end
    $display("words %0d matched, %0d dropped, %0d streamed, %0d captured without room",
             matched_count, skipped_count, streamed_count, room_zero_count);
    $display("resets: %0d trst, %0d tms, %0d core; %0d aborts, %0d status reads, %0d paused scans",
             tck_resets, tms_resets, core_resets, abort_count, status_reads, paused_scans);
    if (matched_count == 0 || (skipped_count == 0 && reset_edge_cases == 0) || abort_count == 0)
    begin
      fail("a case was not reached");
    end
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d errors", errors);
    end
    $finish;
  end

endmodule
