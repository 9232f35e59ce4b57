module tb_model_selftest;
  timeunit 1ps; timeprecision 1ps;

  import enf_pkg::*;
  import enf_dv_pkg::*;

  typedef logic [WordWidth-1:0] word_t;
  typedef word_t words_t[$];

  int unsigned failures;
  int unsigned checks;

  function automatic void check(input bit ok, input string what);
    checks++;
    if (!ok) begin
      failures++;
      $display("SELFTEST FAILED: %s", what);
    end
  endfunction

  // bytewise reflected crc-32, written apart from the zlib call it checks
  function automatic word_t byte_crc(input byte unsigned bytes[$]);
    word_t state = 32'hFFFF_FFFF;
    foreach (bytes[i]) begin
      state ^= word_t'(bytes[i]);
      repeat (8) state = (state >> 1) ^ (state[0] ? 32'hEDB8_8320 : 32'h0);
    end
    return ~state;
  endfunction

  function automatic word_t zlib_crc(input words_t words);
    int unsigned crc = 0;
    foreach (words[i]) crc = enf_dpi_crc32(crc, words[i]);
    return crc;
  endfunction

  function automatic words_t with_crc(input words_t words);
    words_t result = words;
    result.push_back(zlib_crc(words));
    return result;
  endfunction

  function automatic word_t make_header(input int opcode, input int mode, input int dest,
                                        input bit ret, input int length);
    return {4'(opcode), 2'(mode), 6'(dest), ret, 3'b000, 16'(length)};
  endfunction

  class selftest_run;
    enf_ref_model model;
    enf_scoreboard scoreboard;
    bit in_valid[longint];
    word_t in_data[longint];
    bit out_valid[longint];
    word_t out_data[longint];
    int power_node[longint];
    bit power_value[longint];
    int enable_node[longint];
    bit enable_value[longint];

    function new(input int node_count, input bit enable_compare = 1'b1);
      model = new(node_count, 1'b1, enable_compare);
      scoreboard = new(model);
      scoreboard.print_limit = 4;
      scoreboard.print_verdict = 1'b0;
      model.reset(0, '1);
    endfunction

    function void send(input longint cycle, input words_t words);
      foreach (words[i]) begin
        in_valid[cycle+longint'(i)] = 1'b1;
        in_data[cycle+longint'(i)]  = words[i];
      end
    endfunction

    function void expect_words(input longint cycle, input words_t words);
      foreach (words[i]) begin
        out_valid[cycle+longint'(i)] = 1'b1;
        out_data[cycle+longint'(i)]  = words[i];
      end
    endfunction

    function void power(input longint latch, input int node, input bit value);
      power_node[latch]  = node;
      power_value[latch] = value;
    endfunction

    function void enable(input longint edge_number, input int node, input bit value);
      enable_node[edge_number]  = node;
      enable_value[edge_number] = value;
    endfunction

    function bit run(input longint cycles);
      for (longint cycle = 1; cycle <= cycles; cycle++) begin
        if (power_node.exists(cycle)) begin
          model.power_event(cycle, power_node[cycle], power_value[cycle]);
        end
        if (enable_node.exists(cycle)) begin
          model.enable_event(cycle, enable_node[cycle], enable_value[cycle]);
        end
        model.input_cycle(cycle, in_valid.exists(cycle), in_data.exists(cycle
                          ) ? in_data[cycle] : '0);
        scoreboard.observe(cycle, out_valid.exists(cycle), out_data.exists(cycle
                           ) ? out_data[cycle] : '0);
      end
      return scoreboard.final_report();
    endfunction
  endclass

  // crc reference values
  task automatic crc_checks();
    byte unsigned text[$];
    words_t words;
    word_t state;
    text = '{8'h31, 8'h32, 8'h33, 8'h34, 8'h35, 8'h36, 8'h37, 8'h38, 8'h39};
    check(byte_crc(text) == 32'hCBF4_3926, "bytewise crc of 123456789");
    check(enf_dpi_crc32(0, 32'h3433_3231) == 32'h9BE3_E0A3, "zlib crc of 1234");
    check(enf_dpi_crc32(enf_dpi_crc32(0, 32'h3433_3231), 32'h3837_3635) == 32'h9AE0_DAAF,
          "zlib crc of 12345678");
    check(enf_dpi_crc32(0, 32'h3800_0000) == 32'h0946_6782, "broadcast capture example");
    for (int trial = 0; trial < 200; trial++) begin
      words.delete();
      text.delete();
      repeat (1 + trial % 9) begin
        word_t value = $urandom();
        words.push_back(value);
        for (int b = 0; b < 4; b++) text.push_back(value[8*b+:8]);
      end
      state = CrcInit;
      foreach (words[i]) state = crc32_word(state, words[i]);
      check(zlib_crc(words) == byte_crc(text), $sformatf("zlib against bytewise, trial %0d", trial
            ));
      check(zlib_crc(words) == (state ^ CrcFinalXor), $sformatf(
            "zlib against package, trial %0d", trial));
    end
  endtask

  // hand-worked packets on eight nodes, latency 12
  // variant 1 has one wrong page bit, variant 2 is a build without compare that refuses the CFG
  function automatic bit main_run(input int variant);
    selftest_run run = new(8, variant != 2);
    words_t sent;
    words_t out;
    word_t cfg_words[3];
    word_t garbage;
    word_t node_status = (variant == 2) ? 32'hA500_0443 : 32'hA500_0243;
    cfg_words[0] = 32'h0104_1100;
    cfg_words[1] = 32'h0440_0064;
    cfg_words[2] = 32'h0005_1A04;

    // cfg to node 3, returned unchanged
    sent = with_crc('{32'h1038_0003, cfg_words[0], cfg_words[1], cfg_words[2]});
    run.send(20, sent);
    run.expect_words(32, sent);

    // page 0 of node 3
    sent = '{32'h4038_0011, 32'h0000_0000};
    for (int i = 1; i <= 16; i++) sent.push_back(32'hDEAD_0000 + i);
    run.send(30, with_crc(sent));
    out = '{
        32'h4038_0011,
        32'h0,
        node_status,
        cfg_words[0],
        cfg_words[1],
        cfg_words[2],
        32'h0,
        32'h3
    };
    repeat (10) out.push_back(32'h0);
    if (variant == 1) out[3] ^= 32'h0000_0100;
    run.expect_words(42, with_crc(out));

    // group 2 summary, only node 3 is a member
    sent = '{32'h4428_0009, 32'h1111_1111};
    for (int i = 1; i <= 8; i++) sent.push_back(32'hBEEF_0000 + i);
    run.send(60, with_crc(sent));
    out = sent;
    out[5] = node_status;
    run.expect_words(72, with_crc(out));

    // reserved bits set: dropped
    run.send(80, with_crc('{32'h1039_0003, 32'h0, 32'h0, 32'h0}));

    // controller page 0
    sent = '{32'h4C08_0011, 32'h0};
    for (int i = 1; i <= 16; i++) sent.push_back(32'hCAFE_0000 + i);
    run.send(90, with_crc(sent));
    out = '{
        32'h4C08_0011,
        32'h0,
        32'h0000_0001,
        32'h0,
        32'h0,
        32'h0000_0013,
        32'h1039_0003,
        32'h0,
        32'h0,
        32'h0000_0108
    };
    repeat (8) out.push_back(32'h0);
    run.expect_words(102, with_crc(out));

    // bad crc cfg: returned with the inverted crc and not committed
    sent = '{32'h1038_0003, 32'h0, 32'h0, 32'h0};
    garbage = zlib_crc(sent);
    run.send(110, '{sent[0], sent[1], sent[2], sent[3], garbage ^ 32'h1});
    run.expect_words(122, '{sent[0], sent[1], sent[2], sent[3], ~garbage});

    sent = '{32'h4C08_0011, 32'h0};
    for (int i = 1; i <= 16; i++) sent.push_back(32'hCAFE_0100 + i);
    run.send(120, with_crc(sent));
    out = '{
        32'h4C08_0011,
        32'h0,
        32'h0001_0001,
        32'h0,
        32'h0,
        32'h0000_0016,
        32'h1038_0003,
        32'h0,
        32'h0,
        32'h0000_0108
    };
    repeat (8) out.push_back(32'h0);
    run.expect_words(132, with_crc(out));

    sent = '{32'h4038_0011, 32'h0000_0000};
    for (int i = 1; i <= 16; i++) sent.push_back(32'hDEAD_0100 + i);
    run.send(140, with_crc(sent));
    out = '{
        32'h4038_0011,
        32'h0,
        node_status,
        cfg_words[0],
        cfg_words[1],
        cfg_words[2],
        32'h0,
        32'h3
    };
    repeat (10) out.push_back(32'h0);
    run.expect_words(152, with_crc(out));

    // node 5 powered off: unavailable word with results_lost
    run.power(170, 5, 1'b0);
    sent = '{32'h4808_0009, 32'h0};
    for (int i = 1; i <= 8; i++) sent.push_back(32'hF00D_0000 + i);
    run.send(180, with_crc(sent));
    out = '{32'h4808_0009, 32'h0};
    for (int k = 0; k < 8; k++) out.push_back(32'hA500_0040 + k);
    out[5] = node_status;
    out[7] = 32'h5A00_0085;
    run.expect_words(192, with_crc(out));

    // powered again: config lost, results_lost until cleared
    run.power(200, 5, 1'b1);
    sent = '{32'h4058_0011, 32'h8000_0000};
    for (int i = 1; i <= 16; i++) sent.push_back(32'h0BAD_0000 + i);
    run.send(210, with_crc(sent));
    out = '{32'h4058_0011, 32'h8000_0000, 32'hA500_00C5, 32'h0, 32'h0, 32'h0, 32'h0, 32'h3};
    repeat (10) out.push_back(32'h0);
    run.expect_words(222, with_crc(out));

    sent = '{32'h4808_0009, 32'h0};
    for (int i = 1; i <= 8; i++) sent.push_back(32'hF00D_0100 + i);
    run.send(240, with_crc(sent));
    out = '{32'h4808_0009, 32'h0};
    for (int k = 0; k < 8; k++) out.push_back(32'hA500_0040 + k);
    out[5] = node_status;
    run.expect_words(252, with_crc(out));

    return run.run(300);
  endfunction

  // stall truncation: the trailer takes the slot of idle cycle 1024 (slot 1), and a packet
  // right after it is taken from its header
  function automatic bit stall_run(input int slot, input bit late_words);
    selftest_run run = new(8);
    words_t sent;
    words_t out;
    sent = '{32'h1018_0003, 32'h0104_1100};
    run.send(20, sent);
    run.expect_words(32, sent);
    run.expect_words(longint'(1056) + longint'(slot), '{~zlib_crc(sent)});
    if (late_words) begin
      run.send(1046, with_crc('{32'h3808_0000}));
      run.expect_words(1058, with_crc('{32'h3808_0000}));
    end
    sent = '{32'h4C08_0011, 32'h0};
    for (int i = 1; i <= 16; i++) sent.push_back(32'h7777_0000 + i);
    run.send(1100, with_crc(sent));
    out = '{
        32'h4C08_0011,
        32'h0,
        32'h0,
        32'h0000_0001,
        32'h0,
        32'h0000_0017,
        32'h1018_0003,
        32'h0,
        32'h0,
        32'h0000_0108
    };
    repeat (8) out.push_back(32'h0);
    run.expect_words(1112, with_crc(out));
    return run.run(1200);
  endfunction

  // power-on window: the header meets node 2 three edges after the new power is sampled
  function automatic bit window_run(input int outcome);
    selftest_run run = new(8);
    words_t sent;
    words_t out;
    run.power(20, 2, 1'b0);
    run.power(40, 2, 1'b1);
    sent = '{32'h4028_0011, 32'h0};
    for (int i = 1; i <= 16; i++) sent.push_back(32'h3333_0000 + i);
    sent = with_crc(sent);
    run.send(39, sent);
    out = sent[0:17];
    case (outcome)
      0: begin
        out[2] = 32'hA500_00C2;
        for (int i = 3; i <= 17; i++) out[i] = 32'h0;
        out[7] = 32'h3;
      end
      1: ;
      2: for (int i = 2; i <= 17; i++) out[i] = 32'h5A00_0082;
      default: begin
        out[2] = 32'hA500_00C3;
        for (int i = 3; i <= 17; i++) out[i] = 32'h0;
        out[7] = 32'h3;
      end
    endcase
    run.expect_words(51, with_crc(out));
    return run.run(120);
  endfunction

  // a disable sampled at edge 40 applies to words latched at edge 41 and later
  function automatic bit enable_run(input longint start, input bit node_available);
    selftest_run run = new(8);
    words_t sent;
    words_t out;
    run.enable(40, 4, 1'b0);
    run.enable(100, 4, 1'b1);
    sent = '{32'h4808_0009, 32'h0};
    for (int i = 1; i <= 8; i++) sent.push_back(32'h4444_0000 + i);
    run.send(start, with_crc(sent));
    out = '{32'h4808_0009, 32'h0};
    for (int k = 0; k < 8; k++) out.push_back(32'hA500_0040 + k);
    if (!node_available) out[6] = 32'h5A00_0004;
    run.expect_words(start + 12, with_crc(out));
    sent = '{32'h4808_0009, 32'h0};
    for (int i = 1; i <= 8; i++) sent.push_back(32'h4444_0100 + i);
    run.send(120, with_crc(sent));
    out = '{32'h4808_0009, 32'h0};
    for (int k = 0; k < 8; k++) out.push_back(32'hA500_0040 + k);
    run.expect_words(132, with_crc(out));
    return run.run(160);
  endfunction

  // a bad header with no idle after it swallows the next packet
  function automatic bit discard_run(input bit idle_between);
    selftest_run run = new(8);
    words_t sent;
    words_t out;
    longint start;
    run.send(20, '{32'hF038_0003, 32'h1, 32'h2, 32'h3, 32'h4});
    start = idle_between ? 26 : 25;
    sent  = with_crc('{32'h3808_0000});
    run.send(start, sent);
    if (idle_between) run.expect_words(start + 12, sent);
    sent = '{32'h4C08_0011, 32'h0};
    for (int i = 1; i <= 16; i++) sent.push_back(32'h5555_0000 + i);
    run.send(40, with_crc(sent));
    out = '{
        32'h4C08_0011,
        32'h0,
        32'h0000_0001,
        32'h0,
        32'h0,
        32'h0000_0011,
        32'hF038_0003,
        32'h0,
        32'h0,
        32'h0000_0108
    };
    repeat (8) out.push_back(32'h0);
    run.expect_words(52, with_crc(out));
    return run.run(100);
  endfunction

  // generator streams through two model instances, for the grammar and the fork handling
  function automatic bit smoke_run(input int node_count, input int unsigned seed,
                                   input bit positive_only);
    enf_packet_gen generator = new(node_count, seed);
    enf_ref_model reference = new(node_count, 1'b1);
    enf_ref_model model = new(node_count, 1'b1);
    enf_scoreboard scoreboard = new(model);
    enf_tp_cycle_t cycles[$];
    int unsigned packets;
    longint cycle;
    scoreboard.print_limit   = 4;
    scoreboard.print_verdict = 1'b0;
    model.reset(0, '1);
    reference.reset(0, '1);
    generator.allow_enable = 1'b1;
    generator.build_stream(positive_only ? 3 : 8, positive_only);
    cycle   = 20;
    packets = 0;
    foreach (generator.items[i]) begin
      enf_stream_item item = generator.items[i];
      cycles.delete();
      case (item.kind)
        ITEM_PACKET: begin
          item.packet.encode(cycles);
          packets++;
        end
        ITEM_IDLE: repeat (item.idle_cycles) cycles.push_back('0);
        ITEM_POWER: begin
          model.power_event(cycle, int'(item.node), item.value);
          reference.power_event(cycle, int'(item.node), item.value);
        end
        ITEM_ENABLE: begin
          model.enable_event(cycle, int'(item.node), item.value);
          reference.enable_event(cycle, int'(item.node), item.value);
        end
        ITEM_CASE: scoreboard.begin_case(item.case_id, item.name);
        default:   ;
      endcase
      foreach (cycles[j]) begin
        enf_expect_t entries[$];
        enf_expect_t missed [$];
        model.input_cycle(cycle, cycles[j].valid, cycles[j].data);
        reference.input_cycle(cycle, cycles[j].valid, cycles[j].data);
        reference.advance_to(cycle);
        reference.take_expected(cycle, entries, missed);
        reference.keep_worlds('{1'b1});
        scoreboard.observe(cycle, entries[0].valid, entries[0].data);
        cycle++;
      end
    end
    repeat (node_count + 8) begin
      enf_expect_t entries[$];
      enf_expect_t missed [$];
      model.input_cycle(cycle, 1'b0, '0);
      reference.input_cycle(cycle, 1'b0, '0);
      reference.advance_to(cycle);
      reference.take_expected(cycle, entries, missed);
      reference.keep_worlds('{1'b1});
      scoreboard.observe(cycle, entries[0].valid, entries[0].data);
      cycle++;
    end
    generator.report();
    $display("smoke: %0d nodes seed %0d, %0d items, %0d packets, %0d cycles", node_count, seed,
             generator.items.size(), packets, cycle);
    return scoreboard.final_report();
  endfunction

  // TAPSTATUS: tck edge k at 500 + 8000k ps, clk edge n at 500n ps, rst_n high at 100 ps, so
  // clk edge 2 is at 1000 ps and tck edge k lies on clk edge 1 + 16k
  function automatic longint tck_edge(input int k);
    return 500 + 8000 * longint'(k);
  endfunction

  function automatic enf_tap_status_model tapstatus_model();
    enf_tap_status_model status = new();
    status.set_clock(0, 0, 500);
    status.add_event(TAP_EVENT_CORE_HIGH, 100);
    return status;
  endfunction

  function automatic bit tapstatus_verdict(input enf_tap_status_model status, input int read_id,
                                           input int level, input bit dropped,
                                           input bit core_reset = 1'b0);
    logic [31:0] bits = {23'd0, 4'(level), 1'b0, dropped, level == 0, level == 8, core_reset};
    status.shifted(read_id, bits, 32);
    return status.verdicts.pop_back() == "";
  endfunction

  task automatic tapstatus_checks();
    enf_tap_status_model status;
    int reads[$];

    // three words pushed at edges 5 to 7 and taken at clk edges 128 to 130, the middle one on
    // tck edge 8
    status = tapstatus_model();
    for (int k = 0; k <= 11; k++) begin
      status.add_event(TAP_EVENT_EDGE, tck_edge(k));
      if (k >= 5 && k <= 7) status.add_event(TAP_EVENT_UPDATE, tck_edge(k));
      if (k >= 10) reads.push_back(status.capture(tck_edge(k)));
    end
    for (int n = 128; n <= 130; n++) status.transfer(n);
    status.evaluate(200000);
    check(tapstatus_verdict(status, reads[0], 1, 0) && tapstatus_verdict(status, reads[0], 2, 0),
          "tapstatus: both levels around a transfer on edge c-2 pass");
    check(!tapstatus_verdict(status, reads[0], 0, 0) && !tapstatus_verdict(status, reads[0], 3, 0),
          "tapstatus: levels off by one around edge c-2 fail");
    check(tapstatus_verdict(status, reads[1], 0, 0) && !tapstatus_verdict(status, reads[1], 1, 0),
          "tapstatus: words taken before edge c-2 are not counted");
    check(!tapstatus_verdict(status, reads[1], 0, 1), "tapstatus: wrong word-dropped bit");
    check(!tapstatus_verdict(status, reads[1], 0, 0, 1), "tapstatus: wrong core-in-reset bit");
    check(status.reads_exact == 4 && status.reads_either == 4, "tapstatus: read counts");

    // Update-DR at edge 2 is in the core reset, at edge 3 either, at edge 4 out of it
    reads.delete();
    status = tapstatus_model();
    for (int k = 0; k <= 6; k++) begin
      status.add_event(TAP_EVENT_EDGE, tck_edge(k));
      if (k == 1 || k == 6) reads.push_back(status.capture(tck_edge(k)));
      if (k == 2 || k == 4) status.add_event(TAP_EVENT_UPDATE, tck_edge(k));
    end
    status.evaluate(200000);
    check(tapstatus_verdict(status, reads[0], 0, 0, 1), "tapstatus: core in reset after rst_n");
    check(!tapstatus_verdict(status, reads[0], 0, 0), "tapstatus: core out of reset too early");
    check(tapstatus_verdict(status, reads[1], 1, 0) && !tapstatus_verdict(status, reads[1], 2, 0) &&
          status.ignored_updates == 1, "tapstatus: Update-DR at edge 2 ignored, at edge 4 taken");
    status = tapstatus_model();
    for (int k = 0; k <= 6; k++) begin
      status.add_event(TAP_EVENT_EDGE, tck_edge(k));
      if (k == 3) status.add_event(TAP_EVENT_UPDATE, tck_edge(k));
      if (k == 6) reads[0] = status.capture(tck_edge(k));
    end
    status.evaluate(200000);
    check(tapstatus_verdict(status, reads[0], 0, 0) && tapstatus_verdict(status, reads[0], 1, 0) &&
          status.reads_unknown == 2, "tapstatus: level not compared after an Update-DR at edge 3");

    // a ninth word is dropped, and Test-Logic-Reset empties the FIFO and clears the bit
    status = tapstatus_model();
    for (int k = 0; k <= 20; k++) begin
      status.add_event(TAP_EVENT_EDGE, tck_edge(k));
      if (k >= 5 && k <= 13) status.add_event(TAP_EVENT_UPDATE, tck_edge(k));
      if (k == 15) reads[0] = status.capture(tck_edge(k));
      if (k == 16) status.add_event(TAP_EVENT_TAP_RESET, tck_edge(k));
      if (k == 20) reads[1] = status.capture(tck_edge(k));
    end
    status.transfer(16 * 17 + 5);
    status.evaluate(400000);
    check(tapstatus_verdict(status, reads[0], 8, 1) && !tapstatus_verdict(status, reads[0], 8, 0) &&
          !tapstatus_verdict(status, reads[0], 7, 1), "tapstatus: full with a dropped word");
    check(tapstatus_verdict(status, reads[1], 0, 0) && !tapstatus_verdict(status, reads[1], 0, 1) &&
          status.orphan_transfers == 1, "tapstatus: empty after Test-Logic-Reset");
  endtask

  initial begin
    failures = 0;
    checks   = 0;
    crc_checks();

    $display("-- main run, correct observation");
    check(main_run(0), "hand-worked packets pass");
    $display("-- main run, one bit wrong in a page word (must fail)");
    check(!main_run(1), "a wrong page word is caught");
    $display("-- main run without compare");
    check(main_run(2), "compare mode refused without compare");
    for (int slot = 1; slot <= 3; slot++) begin
      $display("-- stall trailer in slot %0d", slot);
      check(stall_run(slot, 1'b0) == (slot == 1), $sformatf("stall trailer slot %0d", slot));
      check(stall_run(slot, 1'b1) == (slot == 1), $sformatf(
            "stall trailer slot %0d with a packet after it", slot));
    end

    // a node that misses the header writes the unavailable word even when it is back in time
    for (int outcome = 0; outcome <= 3; outcome++) begin
      $display("-- power-on window outcome %0d", outcome);
      check(window_run(outcome) == (outcome == 0 || outcome == 2), $sformatf(
            "power-on window outcome %0d", outcome));
    end
    $display("-- node disable timing");
    check(enable_run(28, 1'b1), "word latched at the disable edge still sees the node");
    check(enable_run(29, 1'b0), "word latched one edge later sees the unavailable word");
    check(!enable_run(29, 1'b1), "a status word after the disable is caught");
    $display("-- bad header with and without an idle cycle after it");
    check(discard_run(1'b1), "discard ends at the idle cycle");
    check(discard_run(1'b0), "discard swallows the next packet");
    $display("-- TAPSTATUS level rule");
    tapstatus_checks();
    $display("-- generator smoke runs");
    check(smoke_run(8, 1, 1'b1), "positive stream on 8 nodes");
    check(smoke_run(8, 2, 1'b0), "mixed stream on 8 nodes");
    check(smoke_run(64, 3, 1'b0), "mixed stream on 64 nodes");

    if (failures == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d of %0d self-checks", failures, checks);
    $finish;
  end
endmodule
