// every refusal of MBIST packets and REPAIR actions, packets with bad trailers, STREAM and CAPTURE
// packets that a session makes the node ignore, and APB ACTION writes that meet a packet
class enf_test_mbist_refusals extends enf_test_mbist_base;
  localparam int Node = 2;
  int unsigned expected_errors;

  function new(input enf_env env, input string name = "top_mbist_refusals");
    super.new(name, env);
    trace_checks = 1'b1;
    memory(Node, 0, 6, 0, 8);
    memory(Node, 1, 5, 1, 4, 1'b1);
    memory(Node, 3, 2, 1, 6);
    fault(Node, 0, SRAM_STUCK1, 9, 2);
    fault(Node, 1, SRAM_STUCK0, 4, 5);
  endfunction

  // page 4 word 1 of the node through the node window, which the scoreboard does not compare
  task read_errors(output int count, output int code);
    enf_word_t data;
    bit slverr;
    env.settle();
    env.apb.read(enf_apb_driver::node_addr(Node, 'h10), data, slverr);
    check(!slverr, "PAGE read of page 4");
    count = int'(data[23:16]);
    code  = int'(data[12:9]);
  endtask

  // A packet and an APB write of ACTION, the write's setup edge at the packet's trailer edge
  // plus an offset. Both times are fixed ahead, so that the offsets step by exactly one cycle.
  task collide(input enf_packet packet, input int offset, input logic [WordWidth-1:0] apb_word,
               output int added, output int code);
    enf_apb_result result;
    enf_tp_mark mark;
    longint header_edge;
    longint unsigned start_edge;
    int earlier;
    int ignored;
    read_errors(earlier, ignored);
    env.driver.wait_idle();
    @(negedge env.vif.clk);
    #1;
    // the driver took its word of this falling edge already, so the queue starts at the next one
    header_edge = longint'(cycle_count) + 2 + 24;
    env.driver.push_idle(24);
    mark = env.send(packet, 0);
    start_edge = header_edge + longint'(packet.length) + 1 + offset;
    env.apb.transfer(1'b1, enf_apb_driver::node_addr(Node, NodeRegAction), apb_word, result,
                     start_edge, 1'b1);
    check(result.completed && !result.slverr && result.setup_edge == start_edge, $sformatf(
          "ACTION write at offset %0d: setup edge %0d, planned for %0d",
          offset,
          result.setup_edge,
          start_edge
          ));
    check(mark.driven && longint'(mark.sample_edge) == header_edge, $sformatf(
          "packet header at edge %0d, planned for %0d", mark.sample_edge, header_edge));
    if (packet.opcode == OP_MBIST) begin
      open_sessions[Node] = 1'b1;
      poll_gap = 100;
      wait_sessions($sformatf("collision at offset %0d", offset));
      poll_gap = 1000;
    end
    read_errors(added, code);

    // the model takes the write from the bus, so it must agree at every offset
    env.model.advance_to(longint'(cycle_count) - 4 + longint'(env.model.latency()));
    check(mem(Node).error_count == added && int'(mem(Node).last_error) == code, $sformatf(
          "ACTION write at offset %0d: the node shows %0d errors and code %0d, the model %0d and %0d",
          offset, added, code, mem(Node).error_count, mem(Node).last_error));
    added -= earlier;
  endtask

  // Sweeps of a REPAIR or MBIST packet against an APB ACTION write. With the write acting in
  // cycle a and the trailer in cycle p, only a = p-1, p and p+1 differ from the rest, in the
  // pattern that each sweep gives below, and every sweep finds the same a = p-1.
  task collisions();
    localparam int First = -10;
    localparam int Last = 6;
    enf_packet packet;
    int added[4][int];
    int code[4][int];
    int found[4];
    string names[4] = '{
        "REPAIR 9 and ACTION 0",
        "REPAIR 0 and ACTION 0",
        "MBIST and ACTION 0",
        "illegal MBIST and ACTION 0"
    };

    // a session that the sweep of legal MBIST packets repeats exactly
    enf_apb_result result;
    foreach (program_words[e]) program_words[e] = '0;
    env.apb.transfer(1'b1, 16'h0090, 32'd4, result);
    check(result.completed && !result.slverr, "NODE_PAGE write");
    env.begin_case("collisions: first session");
    action(Node, REPAIR_CLEAR_RESULTS);
    start_mbist(Node, 32'h8, setup_word(1, 4'b0001, 1'b0, ALG_MATS_PLUS));
    wait_sessions("collisions: first session");
    check_trace("collisions: first session");

    for (int sweep = 0; sweep < 4; sweep++) begin
      env.begin_case($sformatf("collisions: %s", names[sweep]));
      found[sweep] = First - 1;
      for (int offset = First; offset <= Last; offset++) begin
        case (sweep)
          0: packet = repair_packet(DEST_UNICAST, Node, 32'd9);
          1: packet = repair_packet(DEST_UNICAST, Node, 32'd0);
          2:
          packet =
              mbist_packet(DEST_UNICAST, Node, 32'h8, setup_word(1, 4'b0001, 1'b0, ALG_MATS_PLUS));
          default:
          packet = mbist_packet(DEST_UNICAST, Node, 32'h8, setup_word(1, 4'b0001, 1'b0, 7));
        endcase
        collide(packet, offset, '0, added[sweep][offset], code[sweep][offset]);
        if (found[sweep] < First) begin
          case (sweep)
            0:
            if (added[sweep][offset] != 1 || code[sweep][offset] != CMD_ERR_ACTION_CODE)
              found[sweep] = offset;
            1, 2: if (added[sweep][offset] != 0) found[sweep] = offset;
            default:
            if (added[sweep][offset] != 1 || code[sweep][offset] != CMD_ERR_ILLEGAL)
              found[sweep] = offset - 1;
          endcase
        end
      end
      dump_state(1 << Node, names[sweep]);
      note($sformatf(
           "%s: the write acts one cycle ahead of the trailer at offset %0d",
           names[sweep],
           found[sweep]
           ));

      // every offset against the pattern of the sweep
      check(found[sweep] > First && found[sweep] + 2 < Last, $sformatf(
            "%s: the collision lies outside offsets %0d to %0d", names[sweep], First, Last));
      for (int offset = First; offset <= Last; offset++) begin
        int want_added;
        int want_code;
        int delta = offset - found[sweep];
        case (sweep)
          0: begin
            want_added = delta == 1 ? 2 : 1;
            want_code  = delta == 0 || delta == 1 ? CMD_ERR_ACTION_BUSY : CMD_ERR_ACTION_CODE;
          end
          1: begin
            want_added = delta >= 0 && delta <= 2 ? 1 : 0;
            want_code  = want_added != 0 ? CMD_ERR_ACTION_BUSY : -1;
          end
          2: begin
            want_added = delta >= 0 ? 1 : 0;
            want_code  = delta == 0 ? CMD_ERR_ACTION_BUSY : delta > 0 ? CMD_ERR_SESSION_BUSY : -1;
          end
          default: begin
            want_added = delta == 1 ? 2 : 1;
            want_code  = delta == 1 ? CMD_ERR_SESSION_BUSY : CMD_ERR_ILLEGAL;
          end
        endcase
        check(
            added[sweep][offset] == want_added && (want_code < 0 || code[sweep][offset] == want_code),
            $sformatf(
            "%s at offset %0d: %0d errors, last code %0d, expected %0d and code %0d",
            names[sweep],
            offset,
            added[sweep][offset],
            code[sweep][offset],
            want_added,
            want_code
            ));
      end
    end
    for (int sweep = 1; sweep < 4; sweep++) begin
      check(found[sweep] == found[0], $sformatf(
            "%s collides at offset %0d, %s at %0d", names[sweep], found[sweep], names[0], found[0]
            ));
    end
    expected_errors = mem(Node).error_count;
    trace_from = longint'(cycle_count);
  endtask

  // a refused packet records its code and leaves the rest of the node alone
  task expect_error(input int code, input string what);
    env.driver.push_idle(40);
    dump_state(1 << Node, what);
    if (expected_errors < 255) expected_errors++;
    check(seen(Node, 4, 1) [12:9] == code && seen(Node, 4, 1) [23:16] == expected_errors, $sformatf(
          "%s: command error word %h, expected code %0d count %0d",
          what,
          seen(
              Node, 4, 1
          ),
          code,
          expected_errors
          ));
  endtask

  function enf_packet stream_segment(input bit first, input bit last, input int start_shift,
                                     input int shifts, input int load_index);
    enf_words_t payload;
    enf_stream_prefix_t prefix = '0;
    prefix.first_segment = first;
    prefix.last_segment = last;
    prefix.load_valid = 1'b1;
    prefix.load_index = PatternIdWidth'(load_index);
    payload.push_back(prefix);
    payload.push_back(32'(start_shift));
    repeat (shifts * 4) payload.push_back(random_word());
    return env.make_packet(OP_STREAM, DEST_UNICAST, Node, 1'b0, payload);
  endfunction

  task body();
    logic [WordWidth-1:0] setup = setup_word(1, 4'b0001, 1'b0, ALG_MARCH_C_MINUS);
    logic [WordWidth-1:0] illegal[$];
    enf_cfg_t cfg;
    enf_packet packet;
    enf_words_t none;

    if ($test$plusargs("mbist_probe")) begin
      bit slverr;
      env.settle();
      env.apb.write(enf_apb_driver::node_addr(Node, NodeRegAction), 32'h5, slverr);
      note($sformatf("probe: ACTION write slverr %0b", slverr));
      env.driver.push_idle(40);
      dump_state(1 << Node, "probe apb action");
      note($sformatf("probe: page 4 word 1 after an APB action 5: %h", seen(Node, 4, 1)));
      void'(env.send(repair_packet(DEST_UNICAST, Node, 32'h5), 2));
      env.driver.push_idle(40);
      dump_state(1 << Node, "probe packet action");
      note($sformatf("probe: page 4 word 1 after a REPAIR packet action 5: %h", seen(Node, 4, 1)));
      begin
        enf_word_t data;
        env.settle();
        env.apb.read(enf_apb_driver::node_addr(Node, NodeRegIrqStatus), data, slverr);
        note($sformatf("probe: IRQ_STATUS %h slverr %0b", data, slverr));
        env.apb.read(enf_apb_driver::node_addr(Node, NodeRegStatus), data, slverr);
        note($sformatf("probe: STATUS %h slverr %0b", data, slverr));
        void'(env.send(mbist_packet(DEST_UNICAST, Node, 32'h8000_0000, setup), 2));
        env.settle();
        env.apb.read(enf_apb_driver::node_addr(Node, NodeRegStatus), data, slverr);
        note($sformatf(
             "probe: STATUS after an MBIST of an absent memory %h slverr %0b", data, slverr));
      end
    end

    // illegal fields
    illegal.push_back(setup_word(0, 4'b0001, 1'b0, ALG_MARCH_C_MINUS));
    illegal.push_back(setup_word(5, 4'b0001, 1'b0, ALG_MARCH_C_MINUS));
    illegal.push_back(setup_word(1, 4'b0000, 1'b0, ALG_MARCH_C_MINUS));
    illegal.push_back(setup | 32'h0000_0008);
    illegal.push_back(setup | 32'h0001_0000);
    illegal.push_back(setup_word(1, 4'b0001, 1'b0, 3));
    illegal.push_back(setup_word(1, 4'b0001, 1'b0, 7));
    illegal.push_back(setup_word(1, 4'b0001, 1'b0, ALG_PROGRAM, 0));
    illegal.push_back(setup_word(1, 4'b0001, 1'b0, ALG_PROGRAM, 9));
    foreach (illegal[i]) begin
      env.begin_case($sformatf("illegal setup %h", illegal[i]));
      void'(env.send(mbist_packet(DEST_UNICAST, Node, 32'h3, illegal[i]), 2));
      expect_error(CMD_ERR_ILLEGAL, $sformatf("illegal setup %h", illegal[i]));
    end
    program_words[1] = element_word(3, '{MARCH_W0});
    env.begin_case("illegal direction");
    void'(env.send(
        mbist_packet(DEST_UNICAST, Node, 32'h3, setup_word(1, 1, 0, ALG_PROGRAM, 2)), 2
    ));
    expect_error(CMD_ERR_ILLEGAL, "illegal direction");
    program_words[1] = element_word(DIR_UP, '{MARCH_W0, 5});
    env.begin_case("illegal operation");
    void'(env.send(
        mbist_packet(DEST_UNICAST, Node, 32'h3, setup_word(1, 1, 0, ALG_PROGRAM, 2)), 2
    ));
    expect_error(CMD_ERR_ILLEGAL, "illegal operation");
    program_words[1] = element_word(DIR_UP, '{MARCH_W0}) | 32'h8000_0000;
    env.begin_case("reserved element bit");
    void'(env.send(
        mbist_packet(DEST_UNICAST, Node, 32'h3, setup_word(1, 1, 0, ALG_PROGRAM, 2)), 2
    ));
    expect_error(CMD_ERR_ILLEGAL, "reserved element bit");

    // fields beyond the counts are ignored; only an absent memory is selected
    env.begin_case("ignored fields");
    program_words[0] = element_word(DIR_UP, '{MARCH_W0, 6, 7, 4});
    program_words[0][3:2] = 2'd0;
    program_words[1] = 32'hFFFF_FFFF;
    void'(env.send(
        mbist_packet(DEST_UNICAST, Node, 32'h8000_0000, setup_word(1, 1, 0, ALG_PROGRAM, 1)), 2
    ));
    void'(env.send(
        mbist_packet(DEST_UNICAST, Node, 32'h8000_0000, setup_word(4, 15, 1, ALG_MATS_PLUS, 0)), 2
    ));
    env.driver.push_idle(40);
    dump_state(1 << Node, "ignored fields");
    foreach (program_words[e]) program_words[e] = '0;

    // a scan pattern awaits its last segment
    env.begin_case("scan pattern in progress");
    cfg = legal_cfg(16'h0);
    cfg.slice.mode = SCAN_LOAD;
    cfg.slice.width = 4'd4;
    cfg.chain.chain_count = 7'd16;
    cfg.chain.div = 7'd4;
    cfg.chain.chain_length = 16'd4;
    void'(env.send(env.cfg_packet(DEST_UNICAST, Node, 1'b0, cfg), 2));
    void'(env.send(stream_segment(1'b1, 1'b0, 0, 2, 11), 2));
    void'(env.send(mbist_packet(DEST_UNICAST, Node, 32'h3, setup), 2));
    expect_error(CMD_ERR_SCAN_BUSY, "scan pattern in progress");
    void'(env.send(mbist_packet(DEST_UNICAST, Node, 32'h3, setup_word(0, 0, 0, 5)), 2));
    expect_error(CMD_ERR_SCAN_BUSY, "scan pattern in progress, illegal fields too");
    void'(env.send(stream_segment(1'b0, 1'b1, 2, 2, 11), 2));
    env.driver.push_idle(40);

    // a capture sequence runs
    env.begin_case("capture in progress");
    cfg.capture.se_settle = 8'd20;
    cfg.capture.pulse_count = 3'd4;
    cfg.capture.pulse_spacing = 5'd31;
    void'(env.send(env.cfg_packet(DEST_UNICAST, Node, 1'b0, cfg), 2));
    void'(env.send(env.make_packet(OP_CAPTURE, DEST_UNICAST, Node, 1'b0, none), 2));
    void'(env.send(mbist_packet(DEST_UNICAST, Node, 32'h3, setup), 2));
    expect_error(CMD_ERR_SCAN_BUSY, "capture in progress");
    env.driver.push_idle(300);

    // a bad trailer does nothing
    env.begin_case("bad trailers");
    packet = mbist_packet(DEST_UNICAST, Node, 32'h3, setup);
    packet.bad_crc = 1'b1;
    packet.finalize();
    void'(env.send(packet, 2));
    packet = repair_packet(DEST_UNICAST, Node, 32'h3);
    packet.bad_crc = 1'b1;
    packet.finalize();
    void'(env.send(packet, 2));
    env.driver.push_idle(40);
    dump_state(1 << Node, "bad trailers");
    check(seen(Node, 0, 1) [17:16] == 2'b10 && seen(Node, 4, 2) == 32'h8000_0000, $sformatf(
          "bad trailers: status %h select %h", seen(Node, 0, 1), seen(Node, 4, 2)));

    // a session in progress refuses MBIST and every action, and makes the node ignore scan
    env.begin_case("session in progress");
    start_mbist(Node, 32'h3, setup);
    void'(env.send(mbist_packet(DEST_UNICAST, Node, 32'h1, setup), 2));
    void'(env.send(mbist_packet(DEST_UNICAST, Node, 32'h1, setup_word(5, 1, 0, 3)), 2));
    for (int code = 0; code < 4; code++)
      void'(env.send(repair_packet(DEST_UNICAST, Node, code), 2));
    void'(env.send(repair_packet(DEST_UNICAST, Node, 32'h0000_0019), 2));
    void'(env.send(stream_segment(1'b1, 1'b1, 0, 4, 21), 2));
    void'(env.send(env.make_packet(OP_CAPTURE, DEST_UNICAST, Node, 1'b0, none), 2));
    wait_sessions("session in progress");
    dump_state(1 << Node, "session in progress", 1'b1);
    check_trace("session in progress");
    expected_errors += 7;
    check(seen(Node, 4, 1) [12:9] == CMD_ERR_SESSION_BUSY && seen(Node, 4, 1
          ) [23:16] == expected_errors, $sformatf(
          "session in progress: command error word %h, expected code 2 count %0d",
          seen(
              Node, 4, 1
          ),
          expected_errors
          ));
    check(seen(Node, 0, 1) [21] && seen(Node, 4, 2) == 32'h3, $sformatf(
          "session in progress: status %h select %h", seen(Node, 0, 1), seen(Node, 4, 2)));

    // action codes
    for (int code = 4; code < 16; code += 5) begin
      env.begin_case($sformatf("action code %0d", code));
      void'(env.send(repair_packet(DEST_UNICAST, Node, code), 2));
      expect_error(CMD_ERR_ACTION_CODE, $sformatf("action code %0d", code));
    end
    env.begin_case("reserved action bit");
    void'(env.send(repair_packet(DEST_UNICAST, Node, 32'h0000_0013), 2));
    expect_error(CMD_ERR_ACTION_CODE, "reserved action bit");
    env.begin_case("action 0");
    void'(env.send(repair_packet(DEST_UNICAST, Node, 0), 2));
    env.driver.push_idle(40);
    dump_state(1 << Node, "action 0");
    check(seen(Node, 4, 1) [23:16] == expected_errors, "action 0 records no error");

    // clear results, then a refused soft repair only in a build without BIRA
    env.begin_case("clear results");
    action(Node, REPAIR_CLEAR_RESULTS);
    action(Node, REPAIR_SOFT);
    if (!mem_enable_bira) expected_errors++;
    dump_state(1 << Node, "clear results");
    check(seen(Node, 4, 1) [23:16] == expected_errors && (mem_enable_bira || seen(Node, 4, 1
          ) [12:9] == CMD_ERR_NO_BIRA), $sformatf(
          "clear results: command error word %h after a soft repair", seen(Node, 4, 1)));
    check(seen(Node, 4, 3) == '0 && seen(Node, 4, 4) == '0 && seen(Node, 4, 5) == '0 && seen(
          Node, 0, 1) [21] == 1'b0 && seen(Node, 0, 1) [18:17] == 2'b00, $sformatf(
          "clear results: status %h tested %h log %h",
          seen(
              Node, 0, 1
          ),
          seen(
              Node, 4, 3
          ),
          seen(
              Node, 4, 5
          )
          ));

    collisions();
  endtask
endclass
