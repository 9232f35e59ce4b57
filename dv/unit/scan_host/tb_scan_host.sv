module tb_scan_host;
  import enf_pkg::*;
  import scan_host_model_pkg::*;

  localparam int unsigned HalfPeriod = 5;
  localparam int unsigned NodeId = 9;
  localparam int unsigned Nodes = 2;
  localparam int unsigned IdleLimit = 200000;
  localparam int unsigned SettleAfterPulse = 31;
  // a passing run takes about these cycles, the watchdog allows twice that
  localparam longint unsigned DirectedCycles = 40_000;
  localparam longint unsigned RoundCycles = 300;

  typedef logic [WordWidth-1:0] word_queue_t[$];

  // scenario options of one pattern
  typedef struct {
    bit load_valid;
    bit unload_valid;
    int unsigned load_index;
    int unsigned unload_index;
    int unsigned segments;
    int bad_segment;
    int missing_segment;
    int wrong_start_segment;
    int unsigned flips;
    bit fail_all;
    int unsigned fail_last;
    int unsigned fail_skip;
    int unsigned short_by;
    int unsigned pad;
    int unsigned extra_words;
    int unsigned hold_gap;
    int unsigned hold_at;
    bit fail_pad;
    int unsigned idle_percent;
    int unsigned gap;
  } pattern_options_t;

  // chain controls and the hop-register word of one cycle
  typedef struct {
    longint cycle;
    logic [Nodes-1:0] scan_en;
    logic [Nodes-1:0] cg_en;
    enf_ring_word_t hop_word;
  } trace_t;

  logic clk;
  logic rst_n;
  logic node_power_on;
  logic regs_node_enable;
  enf_ring_word_t ring_in_word;
  enf_ring_word_t ring_out_word[Nodes];
  enf_ctrl_word_t ctrl_out_word[Nodes];
  logic [Nodes-1:0][2:0] node_sched_request;
  logic [Nodes-1:0] node_regs_irq;
  logic [Nodes-1:0][ChainCount-1:0] scan_si;
  logic [Nodes-1:0][ChainCount-1:0] scan_so;
  logic [Nodes-1:0] scan_en;
  logic [Nodes-1:0] cg_en;
  enf_mem_req_t [Nodes-1:0][MemPerNode-1:0] mem_req;
  enf_repair_reg_t [Nodes-1:0][MemPerNode-1:0] mem_repair;

  chain_model chains[Nodes];
  scan_reference models[Nodes];

  longint cycle;
  longint watchdog_limit;
  enf_ring_word_t drive_queue[$];
  enf_ring_word_t driven_now;
  enf_ring_word_t driven_last;
  bit running;

  // generator state: configuration in force and the guessed content of the chains
  logic [WordWidth-1:0] config_words[3];
  config_t current;
  bit guess[Chains][];
  bit guess_valid;
  int unsigned next_index;
  int unsigned log_overflows;
  int unsigned held_without_overrun;

  // cycles recorded for the checks typed from the capture table
  trace_t trace[$];
  bit tracing;
  int unsigned reconfigure_cases;
  int unsigned held_pulses_seen;
  longint unsigned table_checks;

  // clock
  initial begin
    clk = 1'b0;
    forever #(HalfPeriod) clk = !clk;
  end

  // the full node and a node built without the comparator, side by side on the same words, from
  // the node libraries of the default and nocompare builds
  for (genvar node = 0; node < Nodes; node++) begin : g_node
    if (node == 0) begin : g_full
      enf_node_c1_b1 u_node (
          .clk               (clk),
          .rst_n             (rst_n),
          .node_id           (6'(NodeId)),
          .node_power_on     (node_power_on),
          .regs_node_enable  (regs_node_enable),
          .ring_in_word      (ring_in_word),
          .ring_out_word     (ring_out_word[node]),
          .ctrl_in_word      ('0),
          .ctrl_out_word     (ctrl_out_word[node]),
          .node_sched_request(node_sched_request[node]),
          .sched_node_grant  ('0),
          .node_regs_irq     (node_regs_irq[node]),
          .scan_si           (scan_si[node]),
          .scan_so           (scan_so[node]),
          .scan_en           (scan_en[node]),
          .cg_en             (cg_en[node]),
          .mem_req           (mem_req[node]),
          .mem_rdata         ('0),
          .mem_desc          ('0),
          .mem_repair        (mem_repair[node])
      );
    end else begin : g_lean
      enf_node_c0_b1 u_node (
          .clk               (clk),
          .rst_n             (rst_n),
          .node_id           (6'(NodeId)),
          .node_power_on     (node_power_on),
          .regs_node_enable  (regs_node_enable),
          .ring_in_word      (ring_in_word),
          .ring_out_word     (ring_out_word[node]),
          .ctrl_in_word      ('0),
          .ctrl_out_word     (ctrl_out_word[node]),
          .node_sched_request(node_sched_request[node]),
          .sched_node_grant  ('0),
          .node_regs_irq     (node_regs_irq[node]),
          .scan_si           (scan_si[node]),
          .scan_so           (scan_so[node]),
          .scan_en           (scan_en[node]),
          .cg_en             (cg_en[node]),
          .mem_req           (mem_req[node]),
          .mem_rdata         ('0),
          .mem_desc          ('0),
          .mem_repair        (mem_repair[node])
      );
    end
  end

  // chains and reference, one step per rising edge with the values of the cycle that ends
  always @(posedge clk) begin
    vector_t unload_bits;
    if (running) begin
      for (int node = 0; node < Nodes; node++) begin
        unload_bits = chains[node].outputs();
        models[node].step(cycle, scan_en[node], cg_en[node], scan_si[node], unload_bits,
                          driven_last, ring_out_word[node]);
        if (cg_en[node]) begin
          if (scan_en[node]) chains[node].shift(scan_si[node]);
          else chains[node].capture();
        end
        // the test core behind a node has the chain length that node is configured with
        if (models[node].live.chain_length != chains[node].length &&
            models[node].live.chain_length != 0) begin
          chains[node].resize(models[node].live.chain_length);
        end
        scan_so[node] <= chains[node].outputs();
      end
      if (tracing) trace.push_back('{cycle, scan_en, cg_en, driven_last});
    end
    driven_last = driven_now;
    cycle++;
  end

  // cycle watchdog
  always @(posedge clk) begin
    if (cycle > watchdog_limit) begin
      $display("TEST FAILED watchdog at cycle %0d", cycle);
      $finish;
    end
  end

  // ring input, one word a cycle, changed on the falling edge
  always @(negedge clk) begin
    driven_now = '0;
    if (rst_n && drive_queue.size() != 0) driven_now = drive_queue.pop_front();
    ring_in_word = driven_now;
  end

  // the bench is a class, because verilator inlines every task of a module into its caller
  class scan_bench;

    task tick(input int unsigned cycles = 1);
      repeat (cycles) @(posedge clk);
    endtask

    task wait_until_left(input int unsigned words);
      while (drive_queue.size() > words) tick();
    endtask

    task drain();
      while (drive_queue.size() != 0) tick();
      tick(4);
    endtask

    task wait_quiet();
      int unsigned waited = 0;
      drain();
      while (!(models[0].quiet(
          cycle
      ) && models[1].quiet(
          cycle
      ))) begin
        tick();
        waited++;
        if (waited > IdleLimit) begin
          fail("scan path never became quiet");
          return;
        end
      end
    endtask

    // packets
    function enf_ring_word_t ring_word(input enf_kind_e kind, input logic [31:0] data,
                                       input bit trailer_ok = 1'b0);
      enf_ring_word_t word;
      word            = '0;
      word.valid      = 1'b1;
      word.kind       = kind;
      word.trailer_ok = kind == KIND_TRAILER && trailer_ok;
      word.data       = data;
      return word;
    endfunction

    function void queue_idle(input int unsigned cycles);
      repeat (cycles) drive_queue.push_back('0);
    endfunction

    function void queue_packet(input enf_opcode_e opcode, input enf_dest_mode_e mode,
                               input int unsigned dest, input word_queue_t payload,
                               input bit trailer_ok = 1'b1, input int unsigned idle_percent = 0,
                               input int unsigned pause = 0, input int unsigned pause_at = 0);
      enf_header_t header;
      header           = '0;
      header.opcode    = opcode;
      header.dest_mode = mode;
      header.dest      = 6'(dest);
      header.ret       = 1'b1;
      header.length    = 16'(payload.size());
      drive_queue.push_back(ring_word(KIND_HEADER, header));
      foreach (payload[index]) begin
        if (pause != 0 && index == pause_at) queue_idle(pause);
        if (idle_percent != 0 && $urandom_range(0, 99) < idle_percent) begin
          queue_idle($urandom_range(1, 3));
        end
        drive_queue.push_back(ring_word(KIND_PAYLOAD, payload[index]));
      end
      drive_queue.push_back(ring_word(KIND_TRAILER, $urandom(), trailer_ok));
    endfunction

    function void queue_status(input int unsigned page, input bit clear_lost = 1'b0);
      word_queue_t payload;
      payload.push_back({clear_lost, 27'($urandom()), 4'(page)});
      repeat (PageWords) payload.push_back($urandom());
      queue_packet(OP_STATUS, DEST_UNICAST, NodeId, payload);
    endfunction

    // configuration
    function void make_config(input int unsigned mode, input int unsigned width,
                              input int unsigned div, input int unsigned count,
                              input int unsigned length, input int unsigned settle,
                              input int unsigned pulses, input int unsigned spacing);
      int unsigned offsets[4];
      int unsigned slots  [$];
      // fields on disjoint slots of eight bits, each at a random place inside its slot
      slots = '{0, 1, 2, 3};
      slots.shuffle();
      foreach (offsets[field]) offsets[field] = slots[field] * 8 + $urandom_range(0, 8 - width);
      config_words[0] = {
        6'd0, 2'(mode), 5'(offsets[3]), 5'(offsets[2]), 5'(offsets[1]), 4'(width), 5'(offsets[0])
      };
      config_words[1] = {2'd0, 7'(div), 7'(count), 16'(length)};
      config_words[2] = {16'($urandom()), 5'(spacing), 3'(pulses), 8'(settle)};
      current = decode(config_words);
    endfunction

    task send_config(input bit trailer_ok = 1'b1);
      word_queue_t payload;
      payload = '{config_words[0], config_words[1], config_words[2]};
      queue_packet(OP_CFG, DEST_UNICAST, NodeId, payload, trailer_ok);
      if (trailer_ok && guess[0].size() != current.chain_length) guess_valid = 1'b0;
    endtask

    task send_capture(input int unsigned gap = 0, input bit trailer_ok = 1'b1);
      word_queue_t payload;
      queue_packet(OP_CAPTURE, DEST_BROADCAST, 0, payload, trailer_ok);
      if (trailer_ok && guess_valid) begin
        repeat (current.pulses) respond(guess, current.chain_length);
      end
      queue_idle(gap);
    endtask

    // gap after a capture that can never cause an overrun
    function int unsigned capture_gap();
      return 3 * current.settle + (current.pulses - 1) * current.spacing;
    endfunction

    function pattern_options_t default_options(input bit load, input bit unload);
      pattern_options_t options;
      options.load_valid = load;
      options.unload_valid = unload;
      options.load_index = next_index;
      options.unload_index = next_index == 0 ? 4095 : next_index - 1;
      options.segments = 1;
      options.bad_segment = -1;
      options.missing_segment = -1;
      options.wrong_start_segment = -1;
      options.flips = 0;
      options.fail_all = 1'b0;
      options.fail_last = 0;
      options.fail_skip = 0;
      options.short_by = 0;
      options.pad = current.mode == 2 ? lag_of(current.div) : 0;
      options.extra_words = 0;
      options.hold_gap = 0;
      options.hold_at = 2 + current.div;
      options.fail_pad = 1'b0;
      options.idle_percent = 0;
      options.gap = 0;
      return options;
    endfunction

    // one pattern, split into segments, loading random stimulus and unloading the guess
    task send_pattern(input pattern_options_t options);
      int unsigned shifts = current.chain_length + options.pad - options.short_by;
      int unsigned boundaries[$];
      vector_t stimulus[];
      vector_t expected[];
      vector_t mask[];
      vector_t used = count_mask(current.chain_count);
      word_queue_t payload;
      logic [WordWidth-1:0] word;
      int unsigned first_shift;
      int unsigned last_shift;
      int unsigned base;

      stimulus = new[shifts];
      expected = new[shifts];
      mask = new[shifts];
      for (int unsigned shift = 0; shift < shifts; shift++) begin
        stimulus[shift] = {$urandom(), $urandom()} & used;
        mask[shift] = ({$urandom(), $urandom()} | {$urandom(), $urandom()}) & used;
        expected[shift] = {$urandom(), $urandom()} & used;
        if (guess_valid && shift < current.chain_length) begin
          for (int unsigned chain = 0; chain < current.chain_count; chain++) begin
            expected[shift][chain] = guess[chain][shift];
          end
        end
      end
      if (options.fail_all) begin
        for (int unsigned shift = 0; shift < shifts; shift++) begin
          expected[shift] = ~expected[shift] & used;
          mask[shift] = used;
        end
      end
      for (
          int unsigned shift = current.chain_length - options.fail_last - options.fail_skip;
          shift < current.chain_length - options.fail_skip;
          shift++
      ) begin
        expected[shift] = ~expected[shift] & used;
        mask[shift] = used;
      end
      if (options.fail_pad) begin
        for (int unsigned shift = current.chain_length; shift < shifts; shift++) begin
          expected[shift] = ~expected[shift] & used;
          mask[shift] = used;
        end
      end
      repeat (options.flips) begin
        int unsigned shift = $urandom_range(0, current.chain_length - 1);
        int unsigned chain = $urandom_range(0, current.chain_count - 1);
        expected[shift][chain] = !expected[shift][chain];
        mask[shift][chain] = 1'b1;
      end

      // segment boundaries in shifts
      boundaries.push_back(0);
      for (int unsigned segment = 1; segment < options.segments; segment++) begin
        boundaries.push_back(shifts * segment / options.segments);
      end
      boundaries.push_back(shifts);

      for (int unsigned segment = 0; segment < options.segments; segment++) begin
        first_shift = boundaries[segment];
        last_shift  = boundaries[segment+1];
        payload.delete();
        word = '0;
        word[11:0] = options.load_index;
        word[23:12] = options.unload_index;
        word[24] = segment == 0;
        word[25] = segment == options.segments - 1;
        word[26] = options.load_valid;
        word[27] = options.unload_valid;
        payload.push_back(word);
        payload.push_back(
            32'(first_shift + (int'(segment) == options.wrong_start_segment ? 1 : 0)));
        for (int unsigned shift = first_shift; shift < last_shift; shift++) begin
          for (int unsigned index = 0; index < current.div; index++) begin
            word = $urandom();
            base = index * current.width;
            for (int unsigned bit_index = 0; bit_index < current.width; bit_index++) begin
              if (base + bit_index < Chains) begin
                word[current.stim_offset+bit_index] = stimulus[shift][base+bit_index];
                if (current.mode == 1) begin
                  word[current.exp_offset+bit_index]  = expected[shift][base+bit_index];
                  word[current.mask_offset+bit_index] = mask[shift][base+bit_index];
                end
              end else begin
                word[current.stim_offset+bit_index] = 1'b0;
              end
            end
            payload.push_back(word);
          end
        end
        if (segment == options.segments - 1) begin
          repeat (options.extra_words) payload.push_back($urandom());
        end
        if (int'(segment) != options.missing_segment) begin
          queue_packet(OP_STREAM, DEST_UNICAST, NodeId, payload,
                       int'(segment) != options.bad_segment, options.idle_percent,
                       segment == 0 ? options.hold_gap : 0, options.hold_at);
        end
      end
      queue_idle(options.gap);

      // the chains hold the new stimulus once it is loaded in full
      if (options.load_valid) begin
        foreach (guess[chain]) begin
          guess[chain] = new[current.chain_length];
          for (int unsigned position = 0; position < current.chain_length; position++) begin
            guess[chain][position] = chain < current.chain_count ? stimulus[position][chain] : 1'b0;
          end
        end
        guess_valid = 1'b1;
      end
      next_index = (next_index + 1) % 4096;
    endtask

    task check_pages();
      wait_quiet();
      for (int unsigned page = 0; page < 4; page++) queue_status(page);
      drain();
      tick(6);
    endtask

    // a run of patterns with captures between them, the first load-only and the last unload-only
    task pattern_run(input int unsigned patterns, input int unsigned flip_chance,
                     input int unsigned idle_percent);
      pattern_options_t options;
      options = default_options(1'b1, 1'b0);
      options.idle_percent = idle_percent;
      send_pattern(options);
      for (int unsigned index = 0; index < patterns; index++) begin
        send_capture(capture_gap());
        options = default_options(index + 1 < patterns, 1'b1);
        options.idle_percent = idle_percent;
        if ($urandom_range(0, 99) < flip_chance) options.flips = $urandom_range(1, 6);
        send_pattern(options);
      end
    endtask

    // a legal configuration for a mode, width and div
    task configure(input int unsigned mode, input int unsigned width, input int unsigned div,
                   input int unsigned length_max = 8);
      int unsigned count_max = div * width > Chains ? Chains : div * width;
      make_config(mode, width, div, $urandom_range(1, count_max), $urandom_range(1, length_max),
                  $urandom_range(0, 6), $urandom_range(1, 4), $urandom_range(1, 4));
      send_config();
      queue_idle(2);
    endtask

    // scenarios
    task scenario_widths(input int unsigned mode);
      int unsigned divs[4] = '{1, 2, 3, 8};
      foreach (divs[index]) begin
        restart();
        for (int unsigned width = 1; width <= 8; width++) begin
          configure(mode, width, divs[index]);
          pattern_run(3, 40, width == 3 ? 20 : 0);
        end
        check_pages();
      end
    endtask

    task scenario_segments();
      pattern_options_t options;
      restart();
      configure(1, 4, 2, 12);
      pattern_run(2, 60, 0);
      send_capture(capture_gap());

      // three segments in sequence
      options = default_options(1'b1, 1'b1);
      options.segments = 3;
      options.flips = 3;
      send_pattern(options);
      send_capture(capture_gap());

      // a bad middle segment, then a lost one
      options = default_options(1'b1, 1'b1);
      options.segments = 3;
      options.bad_segment = 1;
      options.flips = 2;
      send_pattern(options);
      send_capture(capture_gap());
      options = default_options(1'b1, 1'b1);
      options.segments = 4;
      options.missing_segment = 2;
      send_pattern(options);
      send_capture(capture_gap());

      // a segment that starts at the wrong shift, and a first segment that does
      options = default_options(1'b1, 1'b1);
      options.segments = 2;
      options.wrong_start_segment = 1;
      send_pattern(options);
      send_capture(capture_gap());
      options = default_options(1'b1, 1'b1);
      options.wrong_start_segment = 0;
      send_pattern(options);
      send_capture(capture_gap());

      // a first segment while another pattern awaits its last, then a capture in the middle
      options = default_options(1'b1, 1'b0);
      options.segments = 3;
      options.missing_segment = 2;
      send_pattern(options);
      options = default_options(1'b1, 1'b1);
      options.segments = 2;
      options.missing_segment = 1;
      send_pattern(options);
      send_capture(capture_gap());
      options = default_options(1'b1, 1'b1);
      options.extra_words = 1;
      send_pattern(options);
      check_pages();

      // an open pattern with fails keeps its results pending
      send_capture(capture_gap());
      options = default_options(1'b1, 1'b1);
      options.segments = 2;
      options.missing_segment = 1;
      options.flips = 4;
      send_pattern(options);
      check_pages();
      options = default_options(1'b1, 1'b1);
      send_pattern(options);
      check_pages();
    endtask

    task scenario_bad_trailers();
      pattern_options_t options;
      restart();
      configure(1, 8, 1, 10);
      pattern_run(1, 0, 0);
      send_capture(capture_gap());

      // bad trailer on the packet that loads, its pattern then reads as unobserved
      options = default_options(1'b1, 1'b1);
      options.flips = 5;
      options.bad_segment = 0;
      send_pattern(options);
      send_capture(capture_gap());
      options = default_options(1'b1, 1'b1);
      options.flips = 5;
      send_pattern(options);
      send_capture(capture_gap());

      // bad trailer on the packet that unloads a real fail
      options = default_options(1'b1, 1'b1);
      options.flips = 8;
      options.bad_segment = 0;
      send_pattern(options);
      send_capture(capture_gap());

      // many fails, past the log depth
      options = default_options(1'b1, 1'b1);
      options.flips = 40;
      send_pattern(options);
      send_capture(capture_gap());
      options = default_options(1'b1, 1'b1);
      options.flips = 30;
      send_pattern(options);
      check_pages();

      // fails at the end of a packet are still queued when its verdict comes
      for (int unsigned round = 0; round < 2; round++) begin
        restart();
        make_config(1, 8, 1, 8, 8, 1, 1, 1);
        send_config();
        options = default_options(1'b1, 1'b0);
        send_pattern(options);
        send_capture(capture_gap());
        options = default_options(1'b1, 1'b1);
        options.fail_last = 2;
        options.fail_skip = 4;
        options.bad_segment = round;
        send_pattern(options);
        check_pages();
      end

      // a load-only packet never compares, whatever its unload field holds
      restart();
      make_config(1, 8, 1, 8, 6, 1, 1, 1);
      send_config();
      options = default_options(1'b1, 1'b0);
      send_pattern(options);
      send_capture(capture_gap());
      options = default_options(1'b1, 1'b0);
      options.unload_index = options.load_index - 1;
      options.flips = 6;
      send_pattern(options);
      check_pages();

      // every chain fails on every shift, so the overflow count saturates
      make_config(1, 8, 8, 64, 8, 1, 1, 1);
      send_config();
      pattern_run(1, 0, 0);
      repeat (2) begin
        send_capture(capture_gap());
        options = default_options(1'b1, 1'b1);
        options.fail_all = 1'b1;
        send_pattern(options);
      end
      check_pages();
      log_overflows += models[0].log_overflow() == 255;

      // a last segment that leaves the pattern short of the chain length
      send_capture(capture_gap());
      options = default_options(1'b1, 1'b1);
      options.segments = 2;
      options.short_by = 3;
      send_pattern(options);
      send_capture(capture_gap());
      options = default_options(1'b1, 1'b1);
      send_pattern(options);
      check_pages();
    endtask

    task scenario_overrun();
      pattern_options_t options;
      int unsigned overruns_before;
      int unsigned held_before;
      restart();
      make_config(1, 4, 2, 8, 6, 12, 2, 5);
      send_config();
      queue_idle(2);
      pattern_run(1, 0, 0);

      // no gap after the capture: one shift waits, the next word overruns
      send_capture(0);
      options = default_options(1'b1, 1'b1);
      options.flips = 3;
      send_pattern(options);
      send_capture(capture_gap());
      options = default_options(1'b1, 1'b1);
      send_pattern(options);
      check_pages();

      // one complete shift waits for the window to end and the next words come after it
      overruns_before = models[0].overruns;
      held_before = models[0].held_pulses;
      make_config(1, 4, 2, 8, 6, 12, 2, 5);
      send_config();
      queue_idle(2);
      pattern_run(1, 0, 0);
      send_capture(3 * current.settle + (current.pulses - 1) * current.spacing - 7);
      options = default_options(1'b1, 1'b1);
      options.flips = 2;
      options.hold_gap = 6;
      send_pattern(options);
      send_capture(capture_gap());
      options = default_options(1'b0, 1'b1);
      send_pattern(options);
      check_pages();
      held_without_overrun += models[0].held_pulses > held_before &&
          models[0].overruns == overruns_before;

      // captures that queue behind one another, and one behind a waiting shift
      make_config(1, 4, 2, 8, 6, 3, 3, 2);
      send_config();
      queue_idle(2);
      pattern_run(1, 0, 0);
      send_capture(0);
      send_capture(0);
      send_capture(1);
      options = default_options(1'b1, 1'b1);
      options.hold_gap = 40;
      send_pattern(options);
      send_capture(0);
      send_capture(capture_gap());
      options = default_options(1'b0, 1'b1);
      send_pattern(options);
      check_pages();

      // captures keep the settings of their own trailer when configurations change while they queue
      make_config(1, 4, 2, 8, 6, 30, 2, 3);
      send_config();
      queue_idle(2);
      pattern_run(1, 0, 0);
      send_capture(0);
      send_capture(0);
      make_config(1, 4, 2, 8, 6, 2, 4, 1);
      send_config();
      send_capture(0);
      config_words[2][10:8] = 3'd0;
      send_config();
      queue_idle(20);
      make_config(1, 4, 2, 8, 6, 1, 1, 1);
      send_config();
      send_capture(0);
      queue_idle(300);
      options = default_options(1'b1, 1'b0);
      send_pattern(options);
      check_pages();

      // the last shift waits while its trailer commits the pattern, and its fails count
      make_config(1, 8, 1, 8, 1, 20, 1, 1);
      send_config();
      queue_idle(2);
      pattern_run(1, 0, 0);
      for (int unsigned round = 0; round < 3; round++) begin
        send_capture(0);
        options = default_options(1'b1, 1'b1);
        options.flips = 3;
        options.bad_segment = round == 1 ? 0 : -1;
        send_pattern(options);
        queue_idle(80);
      end
      check_pages();

      // a first segment cancels the held update of a running capture, a later capture keeps its own
      make_config(1, 8, 1, 8, 1, 60, 1, 1);
      send_config();
      queue_idle(2);
      pattern_run(1, 0, 0);
      send_capture(0);
      options = default_options(1'b1, 1'b1);
      send_pattern(options);
      send_capture(capture_gap() + 20);
      options = default_options(1'b1, 1'b1);
      options.flips = 2;
      send_pattern(options);
      check_pages();
    endtask

    task scenario_return_segments();
      pattern_options_t options;
      int unsigned divs[4] = '{1, 2, 3, 5};
      restart();

      // the last shift of one pattern waits for a window while the next pattern starts
      make_config(2, 8, 8, 64, 1, 25, 1, 1);
      send_config();
      queue_idle(2);
      pattern_run(1, 0, 0);
      send_capture(capture_gap());
      options = default_options(1'b1, 1'b1);
      send_pattern(options);
      send_capture(0);
      options = default_options(1'b1, 1'b1);
      options.pad = 0;
      send_pattern(options);
      options = default_options(1'b1, 1'b1);
      options.hold_gap = 3 * current.settle;
      options.hold_at = 2;
      send_pattern(options);
      send_capture(capture_gap());
      options = default_options(1'b0, 1'b1);
      send_pattern(options);
      check_pages();

      foreach (divs[index]) begin
        make_config(2, 8, divs[index], divs[index] * 8 > 64 ? 64 : divs[index] * 8, 11, 2, 1, 1);
        send_config();
        queue_idle(2);
        options = default_options(1'b1, 1'b0);
        options.segments = 3;
        send_pattern(options);
        repeat (3) begin
          send_capture(capture_gap());
          options = default_options(1'b1, 1'b1);
          options.segments = $urandom_range(2, 4);
          options.idle_percent = 20;
          send_pattern(options);
        end
        check_pages();
      end
    endtask

    task scenario_reconfigure();
      pattern_options_t options;
      restart();
      configure(1, 3, 3, 6);
      pattern_run(1, 50, 0);
      // a new slice takes effect between back-to-back packets
      for (int unsigned round = 0; round < 6; round++) begin
        send_capture(capture_gap());
        make_config($urandom_range(1, 3), $urandom_range(1, 8), 8, $urandom_range(1, 8),
                    current.chain_length, $urandom_range(0, 3), $urandom_range(1, 2),
                    $urandom_range(1, 3));
        send_config();
        options = default_options(1'b1, 1'b1);
        options.flips = 2;
        send_pattern(options);
      end
      check_pages();
    endtask

    task scenario_power();
      pattern_options_t options;
      restart();
      configure(2, 5, 2, 10);
      pattern_run(1, 0, 0);
      send_capture(capture_gap());
      drain();
      options = default_options(1'b1, 1'b1);
      send_pattern(options);

      // power drops while the pattern passes, the partition starts over
      wait_until_left(drive_queue.size() / 2);
      power(1'b0);
      drain();
      tick(20);
      power(1'b1);
      tick(20);
      check_pages();
      queue_status(0, 1'b1);
      drain();
      configure(1, 6, 3, 6);
      pattern_run(2, 50, 0);
      check_pages();

      // the node is disabled in the middle of a packet, which cuts it
      send_capture(capture_gap());
      drain();
      options = default_options(1'b1, 1'b1);
      options.flips = 2;
      send_pattern(options);
      wait_until_left(drive_queue.size() / 2);
      enable(1'b0);
      drain();
      enable(1'b1);
      tick(4);
      options = default_options(1'b1, 1'b1);
      send_pattern(options);
      check_pages();
    endtask

    task scenario_sequence();
      pattern_options_t options;
      int unsigned load_index;
      int unsigned unload_index;
      restart();
      configure(1, 4, 2, 8);
      pattern_run(1, 0, 0);
      send_capture(capture_gap());
      drain();

      // a first segment out of sequence that a disable cuts is still listed
      options = default_options(1'b1, 1'b1);
      options.wrong_start_segment = 0;
      load_index = options.load_index;
      unload_index = options.unload_index;
      send_pattern(options);
      wait_until_left(drive_queue.size() / 2);
      enable(1'b0);
      drain();
      enable(1'b1);
      tick(4);
      check_pages();

      // so is a repeat of the same first segment that ends with a bad trailer
      options = default_options(1'b1, 1'b1);
      options.load_index = load_index;
      options.unload_index = unload_index;
      options.wrong_start_segment = 0;
      options.bad_segment = 0;
      send_pattern(options);
      check_pages();
    endtask

    // return mode returns the unload of every pattern in sequence, also load-only and unobserved
    task scenario_return_unobserved();
      pattern_options_t options;
      restart();
      make_config(2, 8, 2, 16, 6, 2, 1, 1);
      send_config();
      queue_idle(2);
      options = default_options(1'b1, 1'b0);
      send_pattern(options);
      send_capture(capture_gap());
      options = default_options(1'b1, 1'b1);
      options.unload_index = (options.unload_index + 9) % 4096;
      send_pattern(options);
      send_capture(capture_gap());
      options = default_options(1'b1, 1'b0);
      options.segments = 2;
      send_pattern(options);
      check_pages();
    endtask

    // shifts at or past the chain length pulse nothing, compare nothing and return only in the lag
    task scenario_padding();
      pattern_options_t options;
      restart();
      make_config(1, 8, 1, 8, 5, 1, 1, 1);
      send_config();
      queue_idle(2);
      options = default_options(1'b1, 1'b0);
      options.pad = 4;
      send_pattern(options);
      repeat (2) begin
        send_capture(capture_gap());
        options = default_options(1'b1, 1'b1);
        options.pad = 4;
        options.fail_pad = 1'b1;
        options.extra_words = 1;
        send_pattern(options);
      end
      check_pages();

      for (int unsigned div = 1; div <= 9; div += 4) begin
        make_config(2, 8, div, div * 8 > 64 ? 64 : div * 8, 5, 1, 1, 1);
        send_config();
        queue_idle(2);
        options = default_options(1'b1, 1'b0);
        send_pattern(options);
        send_capture(capture_gap());
        options = default_options(1'b1, 1'b1);
        options.pad = lag_of(div) + 3;
        options.extra_words = div > 1 ? div - 1 : 0;
        send_pattern(options);
        send_capture(capture_gap());
        options = default_options(1'b1, 1'b1);
        options.pad = 0;
        options.extra_words = div > 1 ? div - 1 : 0;
        send_pattern(options);
        check_pages();
      end
    endtask

    // a capture whose trailer follows a shift held in a window starts in the cycle after its pulse
    task scenario_held_capture();
      pattern_options_t options;
      restart();
      for (int unsigned round = 0; round < 4; round++) begin
        make_config(round % 2 == 0 ? 1 : 2, 8, 2, 16, 1, 10 + 7 * round, 1 + round % 3, 3);
        send_config();
        queue_idle(2);
        options = default_options(1'b1, 1'b0);
        send_pattern(options);
        send_capture(capture_gap());
        send_capture(round);
        options = default_options(1'b1, 1'b1);
        options.pad = 0;
        options.flips = 2;
        send_pattern(options);
        send_capture(round);
        options = default_options(1'b1, 1'b1);
        options.pad = 0;
        send_pattern(options);
        queue_idle(capture_gap());
        check_pages();
      end
    endtask

    // a first segment with a bad trailer lists its unload index as unobserved when it was
    task scenario_bad_first();
      pattern_options_t options;
      restart();
      make_config(1, 8, 1, 8, 6, 1, 1, 1);
      send_config();
      queue_idle(2);
      options = default_options(1'b1, 1'b0);
      send_pattern(options);
      send_capture(capture_gap());
      options = default_options(1'b1, 1'b1);
      options.unload_index = (options.unload_index + 5) % 4096;
      options.bad_segment = 0;
      options.segments = 2;
      send_pattern(options);
      send_capture(capture_gap());
      options = default_options(1'b1, 1'b1);
      options.bad_segment = 0;
      send_pattern(options);
      check_pages();
    endtask

    // results_pending while a pattern waits for its next segment, without and with fails
    task scenario_waiting();
      pattern_options_t options;
      restart();
      make_config(1, 8, 1, 8, 6, 1, 1, 1);
      send_config();
      queue_idle(2);
      options = default_options(1'b1, 1'b0);
      send_pattern(options);
      send_capture(capture_gap());
      options = default_options(1'b1, 1'b1);
      options.segments = 2;
      options.missing_segment = 1;
      send_pattern(options);
      check_pages();
      send_capture(capture_gap());
      options = default_options(1'b1, 1'b1);
      options.segments = 2;
      options.missing_segment = 1;
      options.fail_all = 1'b1;
      send_pattern(options);
      check_pages();
      send_capture(capture_gap());
      options = default_options(1'b1, 1'b1);
      send_pattern(options);
      check_pages();
    endtask

    // a status frame in the first cycle the settle rule allows, after a shift held in a window
    task scenario_settle_held();
      pattern_options_t options;
      longint pulse_before;
      restart();
      for (int unsigned round = 0; round < 3; round++) begin
        make_config(1, 8, 2, 16, 1, 20 + 10 * round, 1 + round, 2);
        send_config();
        queue_idle(2);
        options = default_options(1'b1, 1'b0);
        send_pattern(options);
        send_capture(capture_gap());
        wait_quiet();
        send_capture(0);
        options = default_options(1'b1, 1'b1);
        options.fail_all = 1'b1;
        send_pattern(options);
        drain();
        #1;
        pulse_before = models[0].last_pulse;
        while (models[0].last_pulse == pulse_before) begin
          tick();
          #1;
        end
        // a word queued now reaches the hop register in the next cycle
        while (cycle < models[0].last_pulse + SettleAfterPulse - 1) begin
          tick();
          #1;
        end
        queue_status(0);
        queue_status(1);
        queue_status(2);
        check_pages();
      end
    endtask

    // return mode with capture gaps below the minimum and a short settle count
    task scenario_return_short_gap();
      pattern_options_t options;
      restart();
      for (int unsigned round = 0; round < 24; round++) begin
        int unsigned div = round % 3 == 0 ? 1 : round % 3 == 1 ? 3 : 8;
        int unsigned settle = $urandom_range(0, 2);
        wait_quiet();
        make_config(2, 8, div, div * 8 > 64 ? 64 : div * 8, $urandom_range(1, 6), settle,
                    $urandom_range(1, 2), $urandom_range(1, 2));
        send_config();
        queue_idle(2);
        options = default_options(1'b1, 1'b0);
        send_pattern(options);
        repeat (4) begin
          send_capture($urandom_range(0, capture_gap()));
          options = default_options(1'b1, 1'b1);
          options.segments = $urandom_range(1, 2);
          send_pattern(options);
        end
        check_pages();
      end
    endtask

    // a shift held through a window whose next words come at once, with settle counts 0 to 2
    task scenario_return_held();
      pattern_options_t options;
      restart();
      for (int unsigned settle = 0; settle <= 2; settle++) begin
        for (int unsigned hold = 4; hold <= 9; hold++) begin
          make_config(2, 8, 8 + hold % 2, 64, 3, settle, 4, 5);
          send_config();
          queue_idle(2);
          options = default_options(1'b1, 1'b0);
          send_pattern(options);
          send_capture(capture_gap());
          wait_quiet();
          send_capture(0);
          options = default_options(1'b1, 1'b1);
          options.hold_at = 2 + current.div;
          options.hold_gap = 3 * settle + hold;
          send_pattern(options);
          check_pages();
        end
      end
    endtask

    task scenario_random(input int unsigned rounds);
      pattern_options_t options;
      restart();
      for (int unsigned round = 0; round < rounds; round++) begin
        int unsigned mode = $urandom_range(1, 3);
        int unsigned div = $urandom_range(0, 3) == 0 ? $urandom_range(9, 20) : $urandom_range(1, 8);
        // queued captures take the settings in force when they start, so none waits across a change
        wait_quiet();
        configure(mode, $urandom_range(1, 8), div, $urandom_range(1, 16));
        options = default_options(1'b1, $urandom_range(0, 1));
        send_pattern(options);
        if (round % 20 == 19) restart();
        repeat ($urandom_range(
            1, 5
        )) begin
          // a gap below the minimum can hold a shift or overrun
          send_capture($urandom_range(0, 3) == 0 ? $urandom_range(0, 10) : capture_gap());
          options = default_options($urandom_range(0, 7) != 0, $urandom_range(0, 7) != 0);
          options.segments = $urandom_range(1, 3);
          options.flips = $urandom_range(0, 4);
          options.idle_percent = $urandom_range(0, 3) == 0 ? 30 : 0;
          if ($urandom_range(0, 9) == 0) options.bad_segment = $urandom_range(0, 2);
          if ($urandom_range(0, 9) == 0) options.missing_segment = $urandom_range(0, 2);
          if ($urandom_range(0, 19) == 0) options.wrong_start_segment = $urandom_range(0, 2);
          if ($urandom_range(0, 9) == 0) options.extra_words = $urandom_range(1, 3);
          if (mode == 2 && options.pad != 0 && $urandom_range(0, 4) == 0) options.pad = 0;
          send_pattern(options);
        end
        if ($urandom_range(0, 2) == 0) check_pages();
      end
      check_pages();
    endtask

    // trailer cycles of the recorded packets of one opcode
    function void trailer_cycles(input enf_opcode_e opcode, output longint cycles[$]);
      enf_header_t header;
      bit open = 1'b0;
      cycles.delete();
      foreach (trace[index]) begin
        if (!trace[index].hop_word.valid) continue;
        if (trace[index].hop_word.kind == KIND_HEADER) begin
          header = enf_header_t'(trace[index].hop_word.data);
          open   = 1'b1;
        end else if (trace[index].hop_word.kind == KIND_TRAILER && open) begin
          if (header.opcode == opcode) cycles.push_back(trace[index].cycle);
          open = 1'b0;
        end
      end
    endfunction

    // scan_en and cg_en from the capture table, for captures of one configuration that queue
    // behind one another, commits with their legality, and a shift held through the last window
    function logic [1:0] table_enables(input longint cycle, input config_t settings,
                                       input longint captures[$], input longint commits[$],
                                       input bit commit_legal[$], input bit held);
      longint start;
      longint finish;
      bit valid;
      bit window;
      bit pulse;
      valid  = 1'b1;
      window = 1'b0;
      pulse  = 1'b0;
      finish = -1;
      foreach (commits[index]) if (commits[index] < cycle) valid = commit_legal[index];
      foreach (captures[index]) begin
        start = captures[index] + 2 > finish ? captures[index] + 2 : finish;
        if (cycle >= start && cycle <= start + 2 * settings.settle +
            (settings.pulses - 1) * settings.spacing) begin
          window = 1'b1;
        end
        for (int unsigned number = 0; number < settings.pulses; number++) begin
          if (cycle == start + settings.settle + number * settings.spacing) pulse = 1'b1;
        end
        finish = start + 3 * settings.settle + (settings.pulses - 1) * settings.spacing + 1;
      end
      if (held && cycle == finish) return 2'b11;
      if (window) return {1'b0, pulse};
      return {valid, 1'b0};
    endfunction

    // A capture under a legal configuration, then a CFG packet of mode 0 or a refused one whose
    // trailer is offset cycles after the capture trailer, and optionally a legal one again. The
    // sequence completes with its own settings and scan_en is low from the commit on, apart from
    // the pulse of a shift held through the window.
    task reconfigure_case(input int unsigned offset, input int unsigned kind, input bit held,
                          input int unsigned capture_count, input int unsigned legal_offset);
      config_t settings;
      logic [WordWidth-1:0] legal_words[3];
      word_queue_t payload;
      longint captures[$];
      longint commits[$];
      bit commit_legal[$];
      int unsigned queued;
      logic [1:0] expected;
      logic [1:0] seen;

      restart();
      make_config(3, 4, 1, 4, 4, 40, 2, 5);
      send_config();
      settings = current;
      legal_words = config_words;
      queue_idle(2);
      drain();
      trace.delete();
      tracing = 1'b1;

      // words queued after the first capture trailer
      payload.delete();
      queue_packet(OP_CAPTURE, DEST_UNICAST, NodeId, payload);
      queued = 0;
      for (int unsigned number = 1; number < capture_count; number++) begin
        queue_idle(1);
        queue_packet(OP_CAPTURE, DEST_UNICAST, NodeId, payload);
        queued += 3;
      end
      queue_idle(2);
      queued += 2;

      // first segment of one shift, which waits for the end of the window
      if (held) begin
        payload = '{{4'd0, 1'b0, 1'b1, 1'b0, 1'b1, 12'd0, 12'(next_index)}, 32'd0, $urandom()};
        queue_packet(OP_STREAM, DEST_UNICAST, NodeId, payload);
        next_index = (next_index + 1) % 4096;
        queued += 5;
      end

      if (offset < queued + 5) fail($sformatf("commit offset %0d below %0d", offset, queued + 5));
      queue_idle(offset - queued - 5);
      unique case (kind)
        0: make_config(0, 4, 1, 4, 4, 40, 2, 5);
        1: make_config(3, 0, 1, 4, 4, 40, 2, 5);
        default: make_config(3, 4, 1, 4, 4, 40, 0, 5);
      endcase
      send_config();
      commit_legal.push_back(1'b0);
      if (legal_offset != 0) begin
        queue_idle(legal_offset - offset - 5);
        config_words = legal_words;
        current = decode(config_words);
        send_config();
        commit_legal.push_back(1'b1);
      end
      wait_quiet();
      tick(20);
      tracing = 1'b0;

      trailer_cycles(OP_CAPTURE, captures);
      trailer_cycles(OP_CFG, commits);
      expect_equal(captures.size(), capture_count, "capture trailers recorded");
      expect_equal(commits.size(), commit_legal.size(), "configuration trailers recorded");
      if (captures.size() != capture_count || commits.size() != commit_legal.size()) return;
      expect_equal(commits[0] - captures[0], offset, "commit offset from the capture trailer");

      foreach (trace[index]) begin
        if (trace[index].cycle <= captures[0]) continue;
        expected =
            table_enables(trace[index].cycle, settings, captures, commits, commit_legal, held);
        for (int unsigned node = 0; node < Nodes; node++) begin
          seen = {trace[index].scan_en[node], trace[index].cg_en[node]};
          table_checks++;
          if (seen !== expected) begin
            fail($sformatf(
                 "%s cycle T+%0d (commit T+%0d, kind %0d, held %0d): scan_en, cg_en %b, expected %b",
                 models[node].name,
                 trace[index].cycle - captures[0],
                 offset,
                 kind,
                 held,
                 seen,
                 expected
                 ));
          end
          if (held && expected == 2'b11 && seen == 2'b11 && node == 0) held_pulses_seen++;
        end
      end
      reconfigure_cases++;
      check_pages();
    endtask

    task scenario_capture_reconfigure();
      int unsigned offsets[10] = '{7, 44, 47, 60, 87, 88, 100, 127, 128, 135};
      int unsigned held_offsets[5] = '{12, 60, 100, 127, 128};
      int unsigned queued_offsets[3] = '{10, 150, 220};
      for (int unsigned kind = 0; kind < 3; kind++) reconfigure_case(7, kind, 1'b0, 1, 0);
      foreach (offsets[index]) reconfigure_case(offsets[index], index % 3, 1'b0, 1, 0);
      foreach (held_offsets[index]) begin
        reconfigure_case(held_offsets[index], 0, 1'b1, 1, 0);
        reconfigure_case(held_offsets[index], 1, 1'b1, 1, 0);
      end
      foreach (queued_offsets[index])
        reconfigure_case(queued_offsets[index], index % 3, 1'b0, 2, 0);
      reconfigure_case(7, 0, 1'b0, 1, 60);
      reconfigure_case(7, 1, 1'b0, 1, 100);
      reconfigure_case(12, 2, 1'b1, 1, 100);
    endtask

    // power and enable, changed on the falling edge so that the next rising edge samples them
    task power(input bit value);
      @(negedge clk);
      node_power_on = value;
      foreach (models[node]) models[node].power_change(cycle + 1, value);
      if (value) begin
        foreach (chains[node]) chains[node].resize(chains[node].length);
      end
    endtask

    // core reset between scenarios, so every scenario starts with an empty log and lists
    task restart();
      wait_quiet();
      @(negedge clk);
      rst_n   = 1'b0;
      running = 1'b0;
      tick(3);
      @(negedge clk);
      rst_n = 1'b1;
      foreach (models[node]) models[node].core_reset();
      foreach (chains[node]) chains[node].resize(chains[node].length);
      guess_valid = 1'b0;
      running = 1'b1;
      tick(12);
    endtask

    task enable(input bit value);
      @(negedge clk);
      regs_node_enable = value;
      foreach (models[node]) models[node].enable_change(cycle + 1, value);
    endtask
  endclass

  initial begin
    int unsigned rounds;
    scan_bench   bench;
    if (!$value$plusargs("rounds=%d", rounds)) rounds = 12;
    watchdog_limit = 2 * (DirectedCycles + longint'(rounds) * RoundCycles);

    bench = new();
    chains[0] = new(1);
    chains[1] = new(1);
    models[0] = new("full", NodeId, 1'b1);
    models[1] = new("lean", NodeId, 1'b0);
    foreach (guess[chain]) guess[chain] = new[1];
    guess_valid = 1'b0;
    next_index = 0;
    log_overflows = 0;
    held_without_overrun = 0;
    tracing = 1'b0;
    reconfigure_cases = 0;
    held_pulses_seen = 0;
    table_checks = 0;
    running = 1'b0;
    cycle = 0;
    driven_now = '0;
    driven_last = '0;
    ring_in_word = '0;
    scan_so = '0;
    node_power_on = 1'b1;
    regs_node_enable = 1'b1;

    // a real falling edge of the reset, so every flop starts from its reset value
    rst_n = 1'b1;
    #1 rst_n = 1'b0;
    bench.tick(3);
    @(negedge clk);
    rst_n = 1'b1;
    bench.tick(12);
    foreach (models[node]) models[node].core_reset();
    running = 1'b1;

    // capture windows under a configuration committed after their trailer, alone
    if ($test$plusargs("capture_reconfigure")) begin
      bench.scenario_capture_reconfigure();
      bench.wait_quiet();
      foreach (models[node]) models[node].settle_returns(1'b1);
      $display("%0d cases, %0d cycles checked against the capture table, %0d held pulses",
               reconfigure_cases, table_checks, held_pulses_seen);
      $display("%0d checks, %0d capture sequences, %0d shift pulses", checks,
               models[0].capture_sequences, models[0].shift_pulses);
      if (reconfigure_cases != 29 || table_checks < 8000 || held_pulses_seen != 11) begin
        fail("capture reconfiguration cases checked too little");
      end
    end else begin
      $display("%0d: %s", cycle, "widths");
      bench.scenario_widths(1);
      bench.scenario_widths(2);
      bench.scenario_widths(3);
      $display("%0d: %s", cycle, "segments");
      bench.scenario_segments();
      $display("%0d: %s", cycle, "bad_trailers");
      bench.scenario_bad_trailers();
      $display("%0d: %s", cycle, "overrun");
      bench.scenario_overrun();
      $display("%0d: %s", cycle, "return_segments");
      bench.scenario_return_segments();
      $display("%0d: %s", cycle, "reconfigure");
      bench.scenario_reconfigure();
      $display("%0d: %s", cycle, "power");
      bench.scenario_power();
      $display("%0d: %s", cycle, "sequence");
      bench.scenario_sequence();
      $display("%0d: %s", cycle, "return_unobserved");
      bench.scenario_return_unobserved();
      $display("%0d: %s", cycle, "padding");
      bench.scenario_padding();
      $display("%0d: %s", cycle, "held_capture");
      bench.scenario_held_capture();
      $display("%0d: %s", cycle, "bad_first");
      bench.scenario_bad_first();
      $display("%0d: %s", cycle, "waiting");
      bench.scenario_waiting();
      $display("%0d: %s", cycle, "settle_held");
      bench.scenario_settle_held();
      $display("%0d: %s", cycle, "return_short_gap");
      bench.scenario_return_short_gap();
      $display("%0d: %s", cycle, "return_held");
      bench.scenario_return_held();
      $display("%0d: %s", cycle, "random");
      bench.scenario_random(rounds);
      bench.wait_quiet();
      foreach (models[node]) models[node].settle_returns(1'b1);

      foreach (models[node]) begin
        $display(
            "%s: %0d shift pulses, %0d captures, %0d overruns, %0d return fields, %0d page words",
            models[node].name, models[node].shift_pulses, models[node].capture_sequences,
            models[node].overruns, models[node].return_fields, models[node].page_words);
        $display("%s: %0d patterns committed, %0d failed, %0d invalid, %0d unobserved",
                 models[node].name, models[node].commits, models[node].failures,
                 models[node].invalid_count, models[node].unobserved_count);
      end
      $display("%0d checks, %0d log overflows, %0d waits without overrun", checks, log_overflows,
               held_without_overrun);
      foreach (models[node]) begin
        $display("%s: pulse delays %p, held delays %p, %0d unobserved returns, %0d dropped passes",
                 models[node].name, models[node].pulse_delay, models[node].held_delay,
                 models[node].unobserved_returns, models[node].dropped_passes);
        $display("%s: %0d return fields of zeros after a held pulse", models[node].name,
                 models[node].zeroed_fields);
      end

      if (models[0].shift_pulses < 500 || models[0].capture_sequences < 50 ||
        models[0].overruns < 1 || models[0].return_fields < 200 || models[1].return_fields < 200 ||
        models[0].page_words < 500 || models[0].commits < 30 || models[0].failures < 5 ||
        log_overflows < 1 || held_without_overrun < 1 || models[0].held_pulses < 10 ||
        models[0].unobserved_returns < 100 || models[0].dropped_passes < 10 ||
        models[0].zeroed_fields < 1) begin
        fail("scenario counts below their minimum");
      end
    end
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED with %0d errors", errors);
    end
    $finish;
  end

endmodule
