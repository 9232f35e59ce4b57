typedef enum int {
  PORTS_TAP_ROUTE,
  PORTS_TAP_DROP,
  PORTS_TAP_TRST,
  PORTS_AXIS_ROUTE,
  PORTS_AXIS_BACKPRESSURE,
  PORTS_OWNERSHIP,
  PORTS_RESET,
  PORTS_NOAXIS,
  PORTS_HANDOVER,
  PORTS_LOCK,
  PORTS_TRST,
  PORTS_CORE_RESET_TAP,
  PORTS_POWER,
  PORTS_TAP_ABORT
} enf_ports_case_e;

// packets from the TAP bridge and the AXI4-Stream port, routed back by source
class enf_test_ports extends enf_test_ctrl;
  enf_ports_case_e kind;

  function new(input enf_env env, input string name, input enf_ports_case_e kind);
    super.new(name, env);
    this.kind = kind;
  endfunction

  // one packet of every destination kind, each with the return flag
  function void every_destination(ref enf_packet packets[$]);
    int unsigned node = random_range(0, env.node_count - 1);
    enf_words_t payload;
    packets.push_back(env.cfg_packet(DEST_UNICAST, node, 1'b1, legal_cfg(16'h0003)));
    packets.push_back(env.status_packet(DEST_UNICAST, node, 0, 1'b0));
    packets.push_back(env.status_packet(DEST_GROUP, 1, 0, 1'b0));
    packets.push_back(env.status_packet(DEST_BROADCAST, 0, 0, 1'b0));
    packets.push_back(env.status_packet(DEST_CONTROLLER, 0, 0, 1'b0));
    packets.push_back(env.make_packet(OP_CAPTURE, DEST_GROUP, 0, 1'b1, payload));
    payload.push_back(32'h0);
    packets.push_back(env.make_packet(OP_REPAIR, DEST_BROADCAST, 0, 1'b1, payload));
    packets.push_back(env.make_packet(OP_CTRL, DEST_CONTROLLER, 0, 1'b1, payload));
    packets.push_back(env.stream_packet(DEST_UNICAST, (node + 1) % env.node_count, 1'b1, 6));
  endfunction

  // replies of packets from one port
  task expect_replies(input enf_packet packets[$], input enf_source_e source,
                      input longint unsigned after_edge);
    foreach (packets[i]) begin
      enf_word_t header = packets[i].header();
      if (source == SRC_AXIS) begin
        enf_axis_packet out = env.axis_out.find_header(header, after_edge);
        check(out != null && out.words.size() == packets[i].payload.size() + 2, $sformatf(
              "AXI4-Stream reply to %h missing or of wrong length", header));
        check(env.monitor.find_header(header, after_edge) == null, $sformatf(
              "AXI4-Stream packet %h returned on tp_out", header));
      end else begin
        enf_out_packet out = env.monitor.find_header(header, after_edge);
        check(out != null && out.words.size() == packets[i].payload.size() + 2, $sformatf(
              "%s reply to %h missing or of wrong length", source.name(), header));
        check(env.axis_out.find_header(header, after_edge) == null, $sformatf(
              "%s packet %h returned on axis_out", source.name(), header));
      end
    end
  endtask

  task tap_send(input enf_packet packet);
    int unsigned refused;
    env.tap.send(packet_words(packet), refused);
    check(refused == 0, $sformatf("tap: %0d words of %h found the FIFO full", refused, packet.header()));
  endtask

  task tap_status(output enf_tap_status_t status);
    env.tap.read_status(status);
  endtask

  task tap_idle_checks(input string when);
    enf_tap_status_t status;
    bit ok;
    logic [3:0] captured;
    env.tap.ir_scan(TAP_IR_BYPASS, captured);
    check(captured == 4'b0001, $sformatf("%s: IR captured %b", when, captured));
    env.tap.bypass_check(ok);
    check(ok, $sformatf("%s: BYPASS is not one bit long", when));
    tap_status(status);
    check(!status.core_reset && !status.full && status.empty && !status.dropped &&
          status.level == 0, $sformatf("%s: TAPSTATUS %h", when, status));
  endtask

  task wait_tap_drained(input int unsigned limit = 20000);
    longint unsigned start = cycle_count;
    while ((env.tap.sent_data.size() != 0 || head_tap_words.size() != 0 ||
            env.tap_arrivals.size() != 0) && cycle_count - start < limit) begin
      @(negedge env.vif.clk);
    end
    check(env.tap.sent_data.size() == 0, $sformatf(
          "tap: %0d words never reached the ring", env.tap.sent_data.size()));
  endtask

  task tap_route();
    enf_packet packets[$];
    longint unsigned start;
    env.begin_case("TAP at 50 MHz to every destination");
    env.tap.set_period(20ns);
    env.tap.reset();
    tap_idle_checks("after Test-Logic-Reset");
    void'(env.send(env.cfg_packet(DEST_BROADCAST, 0, 1'b0, legal_cfg(16'h0002))));
    env.settle();
    start = cycle_count;
    every_destination(packets);
    foreach (packets[i]) tap_send(packets[i]);
    wait_tap_drained();
    env.settle();
    expect_replies(packets, SRC_TAP, start);

    // a TCK unrelated to the core clock, slower than the default stall limit allows
    env.begin_case("TAP at a slow unrelated TCK");
    write_reg(16'h00C, 32'h0);
    env.tap.set_period(73_310ps);
    packets.delete();
    start = cycle_count;
    packets.push_back(env.status_packet(DEST_UNICAST, env.node_count - 1, 0, 1'b0));
    packets.push_back(env.status_packet(DEST_CONTROLLER, 0, 0, 1'b0));
    foreach (packets[i]) tap_send(packets[i]);
    wait_tap_drained(200000);
    env.settle();
    expect_replies(packets, SRC_TAP, start);
    write_reg(16'h00C, 32'h400);

    // a second unrelated period, fast enough for the default stall limit, to the other modes
    env.begin_case("TAP at a second unrelated TCK");
    env.tap.set_period(31_770ps);
    packets.delete();
    start = cycle_count;
    packets.push_back(env.status_packet(DEST_GROUP, 2, 0, 1'b0));
    begin
      enf_words_t payload = '{32'h0};
      packets.push_back(env.make_packet(OP_REPAIR, DEST_BROADCAST, 0, 1'b1, payload));
      packets.push_back(env.make_packet(OP_CTRL, DEST_CONTROLLER, 0, 1'b1, payload));
    end
    foreach (packets[i]) tap_send(packets[i]);
    wait_tap_drained(100000);
    env.settle();
    expect_replies(packets, SRC_TAP, start);
    env.tap.set_period(20ns);
    tap_idle_checks("after the slow packets");
  endtask

  // the test port holds the ring while the TAP host fills the FIFO
  task tap_drop();
    enf_packet hold = env.stream_packet(DEST_BROADCAST, 0, 1'b0, 9000);
    enf_packet partial = env.stream_packet(DEST_UNICAST, 0, 1'b0, 12);
    enf_words_t words = packet_words(partial);
    enf_tap_status_t status;
    int unsigned refused;
    env.begin_case("TAP FIFO full while the test port owns the ring");
    env.tap.set_period(20ns);
    env.tap.reset();
    void'(env.send(hold));
    repeat (20) @(negedge env.vif.clk);
    env.tap.send(words, refused);
    check(refused != 0, "tap: no word found the FIFO full");
    tap_status(status);
    check(status.full && status.dropped && status.level == 8 && !status.owner, $sformatf(
          "TAPSTATUS %h with the FIFO full", status));
    env.driver.wait_idle();
    wait_tap_drained(40000);

    // the cut TAP packet stalls out, and Test-Logic-Reset clears the dropped bit
    env.driver.push_idle(StallLimitReset + 64);
    env.driver.wait_idle();
    env.tap.reset();
    tap_idle_checks("after Test-Logic-Reset");
  endtask

  // trst_n alone in mid-packet, then a TAP access at once
  task tap_trst();
    enf_packet long_packet = env.stream_packet(DEST_UNICAST, 1, 1'b0, 40);
    enf_words_t words = packet_words(long_packet);
    enf_packet reply = env.status_packet(DEST_UNICAST, 1, 0, 1'b0);
    longint unsigned start;
    enf_packet single[$];
    bit room;
    env.begin_case("trst_n in mid-packet");
    env.tap.set_period(20ns);
    env.tap.reset();
    for (int unsigned i = 0; i < 10; i++) env.tap.push_word(words[i], 1'b0, room);
    wait_tap_drained();
    trst_pulse(4);
    env.driver.push_idle(env.node_count + 20);
    env.driver.wait_idle();
    env.tap_reset_pending = 1'b0;

    env.begin_case("TAP packet right after trst_n");
    start = cycle_count;
    env.tap.reset();
    tap_send(reply);
    wait_tap_drained();
    env.settle();
    single.push_back(reply);
    expect_replies(single, SRC_TAP, start);
    tap_idle_checks("after trst_n");
  endtask

  function longint unsigned edge_time(input longint unsigned edge_number);
    return env.edge_reference_time + (edge_number - env.edge_reference) * env.clock_period;
  endfunction

  // CONTROL write, set up at a given edge when one is given
  task control_write(input enf_word_t data, output enf_apb_result result,
                     input longint unsigned setup_edge = 0);
    env.apb.transfer(1'b1, 16'h004, data, result, setup_edge, setup_edge != 0);
    check(result.completed && !result.slverr, $sformatf("apb: CONTROL write %h", data));
    regs.block_write(16'h004, data);
    env.model.lock_at(longint'(result.complete_edge), data[0], data[2:1]);
  endtask

  // trst_n falls at the given time, or at once, and no tck edge comes while it is low. The
  // Test-Logic-Reset flag rises with it unless the TAP is there already.
  task trst_pulse(input int unsigned low_cycles, input longint unsigned fall_time = 0);
    env.tap.lock.get();
    if (fall_time > $time) #(fall_time - $time);
    check(fall_time == 0 || $time == fall_time, $sformatf(
          "trst_n falls at %0d ps, planned for %0d ps", $time, fall_time));
    env.tap_reset_pending = 1'b1;
    env.vif.trst_n = 1'b0;
    if (!env.tap.in_logic_reset()) env.tap.reset_times.push_back($time);
    env.tap.forget_state();
    repeat (low_cycles) @(negedge env.vif.clk);
    env.vif.trst_n = 1'b1;
    env.tap.lock.put();
  endtask

  // Test-Logic-Reset through tms, entered at the given time or at once. From Run-Test/Idle the
  // third rising edge of tck enters it.
  task tms_reset(input longint unsigned entry_time = 0);
    if (entry_time != 0) begin
      longint unsigned start = entry_time - 5 * longint'(env.tap.half_period);
      check(env.tap.state == TAP_STATE_RUN_TEST_IDLE && start >= $time, $sformatf(
            "tms reset planned for %0d ps from %s at %0d ps", entry_time, env.tap.state.name(),
            $time));
      if (start > $time) #(start - $time);
    end
    env.tap_reset_pending = 1'b1;
    env.tap.reset();
  endtask

  // The words that a TCK reset left in the FIFO never reach the ring, and the model takes them
  // off the sent list once its abort has passed. A TAP held by trst_n is then brought to
  // Run-Test/Idle.
  task tap_reset_done();
    longint unsigned start = cycle_count;
    while ((env.tap.sent_data.size() != 0 || env.tap_arrivals.size() != 0) &&
           cycle_count - start < 200) begin
      @(negedge env.vif.clk);
    end
    check(env.tap.sent_data.size() == 0, $sformatf(
          "tap: %0d sent words neither reached the ring nor were lost to the TCK reset",
          env.tap.sent_data.size()
          ));
    env.tap_reset_pending = 1'b0;
    if (env.tap.in_logic_reset()) env.tap.reset();
  endtask

  // A TCK reset at six phases of clk, by trst_n and by tms, with the TAP bridge granted six
  // words from a FIFO that a lock held. Edge e, the first clk edge after the rise of the
  // Test-Logic-Reset flag, is placed from two edges before the grant to three after it, and
  // AXI4-Stream or the test port waits for the ring.
  task tap_abort_phases();
    longint unsigned period = env.clock_period;
    longint unsigned phases[6] = '{1, period / 4, period / 2, 3 * period / 4, period - 1, period};
    int unsigned index = 0;
    env.tap.set_period(20ns);
    env.tap.reset();
    write_reg(16'h008, 32'd4);
    env.axis_in.gap_percent = 0;
    for (int unsigned pass = 0; pass < 2; pass++) begin
      foreach (phases[p]) begin
        for (int unsigned by_trst = 0; by_trst < 2; by_trst++) begin
          bit test_port = pass == 1 && phases[p] != period;
          tap_abort_case(phases[p], by_trst != 0, test_port ? int'(index % 4) : int'(index % 6) - 2,
                         test_port);
          index++;
        end
      end
    end
    env.axis_in.gap_percent = 20;
    write_reg(16'h008, 32'h10);
    $display("TAP_ABORT resets=%0d at_edge=%0d owned=%0d closed=%0d words_cut=%0d grants=%0d",
             env.model.tap_resets_seen, env.model.tap_resets_at_edge, env.model.tap_aborts_owned,
             env.model.tap_aborts_closed, env.model.tap_words_cut, env.model.tap_abort_grants);
    check(env.model.tap_resets_at_edge != 0, "no Test-Logic-Reset flag rose at a clk edge");
    check(env.model.tap_aborts_closed != 0, "no abort closed a TAP packet");
    check(env.model.tap_words_cut != 0, "no TAP word was due at edge e+2 of an abort");
    check(env.model.tap_abort_grants != 0, "no port was granted in cycle e+2 of an abort");
    tap_idle_checks("after the aborts");
  endtask

  task tap_abort_case(input longint unsigned phase, input bit by_trst, input int delay,
                      input bit test_port);
    enf_words_t words = packet_words(env.stream_packet(DEST_UNICAST, 1, 1'b0, 12));
    enf_packet reply = env.status_packet(DEST_CONTROLLER, 0, 0, 1'b0);
    enf_words_t none;
    enf_word_t dropped = env.make_packet(OP_CAPTURE, DEST_GROUP, 15, 1'b0, none).header();
    enf_apb_result result;
    enf_out_packet out;
    enf_axis_packet axis_reply;
    longint unsigned start = cycle_count;
    longint unsigned setup;
    longint unsigned granted;
    longint unsigned nominal;
    longint unsigned fall;
    longint e_low;
    longint e_high;
    longint tap_edges[$];
    longint trailer_edge = -1;
    longint axis_edge = -1;
    int unsigned from = env.axis_in.transfers.size();
    bit watching = 1'b1;
    bit room;
    string when;
    env.begin_case($sformatf(
                   "TCK reset %0d ps after a clk edge, edge e at grant %s %0d, %s waiting", phase,
                   delay < 0 ? "-" : "+", delay < 0 ? -delay : delay,
                   test_port ? "test port" : "AXI4-Stream"));

    // six words wait under a lock to no port
    control_write(32'h1, result);
    for (int unsigned i = 0; i < 6; i++) begin
      env.tap.push_word(words[i], 1'b0, room);
      check(room, $sformatf("%s: word %0d found the FIFO full", when, i));
    end
    if (!test_port) env.axis_in.push(packet_words(reply));
    env.driver.wait_idle();

    // the grant edge and edge e, planned far enough ahead for a reset through tms
    setup = cycle_count + 40;
    granted = setup + 2;
    nominal = longint'(granted) + delay;
    fall = edge_time(nominal - 1) + phase;
    e_low = longint'(nominal);
    e_high = longint'(nominal) + (phase == env.clock_period ? 1 : 0);
    when = $sformatf("%s at %0d ps after edge %0d, grant at edge %0d", by_trst ? "trst_n" : "tms",
                     phase, nominal - 1, granted);

    // TAP bridge words by the edge at which they transferred into the ingress
    fork
      while (watching) begin
        @(negedge env.vif.clk);
        #1;
        foreach (head_tap_words[i]) begin
          longint edge_number = longint'(head_tap_edges[i]) - 3;
          if (head_tap_words[i].kind == KIND_TRAILER) trailer_edge = edge_number;
          else tap_edges.push_back(edge_number);
        end
      end
    join_none

    // The lock is cleared so that the TAP bridge's first word transfers at the grant edge. The
    // test port drops one word sampled at edge e+2 and sends a packet from edge e+3.
    fork
      control_write(32'h0, result, setup);
      if (by_trst) trst_pulse(3, fall);
      else tms_reset(fall);
      if (test_port) begin
        while (cycle_count < nominal + 1) begin
          @(posedge env.vif.clk);
          #1;
        end
        void'(env.driver.push_word(dropped));
        void'(env.send(reply));
      end
    join
    check(result.complete_edge == setup + 1, $sformatf(
          "%s: CONTROL write set up at edge %0d completed at %0d", when, setup,
          result.complete_edge));
    tap_reset_done();
    env.settle();
    repeat (40) @(negedge env.vif.clk);
    watching = 1'b0;

    // every TAP word from the grant edge up to edge e, perhaps one at e+1, and none later
    foreach (tap_edges[i]) begin
      check(tap_edges[i] == longint'(granted) + i && tap_edges[i] <= e_high + 1, $sformatf(
            "%s: TAP word %0d transferred at edge %0d, e is %0d to %0d", when, i, tap_edges[i],
            e_low, e_high));
    end
    if (e_low >= longint'(granted)) begin
      check(tap_edges.size() >= e_low - longint'(granted) + 1, $sformatf(
            "%s: %0d TAP words transferred before edge e %0d", when, tap_edges.size(), e_low));
    end

    // the abort closes the packet at edge e+2, and the waiting port is granted in cycle e+2
    if (tap_edges.size() != 0) begin
      check(trailer_edge >= e_low + 2 && trailer_edge <= e_high + 2 &&
            trailer_edge > tap_edges[$], $sformatf(
            "%s: abort trailer at edge %0d, e is %0d to %0d", when, trailer_edge, e_low, e_high));
    end else begin
      check(trailer_edge < 0, $sformatf("%s: trailer at edge %0d with no TAP word", when,
                                        trailer_edge));
    end
    if (!test_port) begin
      if (env.axis_in.transfers.size() > from) begin
        axis_edge = longint'(env.axis_in.transfers[from].edge_number);
      end
      if (tap_edges.size() != 0) begin
        check(axis_edge == trailer_edge + 1 || axis_edge == trailer_edge + 2, $sformatf(
              "%s: first AXI4-Stream transfer at edge %0d after the abort trailer at %0d", when,
              axis_edge, trailer_edge));
      end else begin
        check(axis_edge == longint'(granted) || axis_edge == longint'(granted) + 1, $sformatf(
              "%s: first AXI4-Stream transfer at edge %0d with the lock cleared for edge %0d",
              when, axis_edge, granted));
      end
      axis_reply = env.axis_out.find_header(reply.header(), start);
      check(axis_reply != null && axis_reply.crc_good, $sformatf("%s: no good AXI4-Stream reply",
                                                                  when));
    end else begin
      check(hop_find(0, dropped, start) < 0, $sformatf(
            "%s: the test-port word sampled at edge e+2 entered the ring", when));
      check(hop_find(0, reply.header(), start) == e_low + 6, $sformatf(
            "%s: test-port header sampled at edge %0d reached node 0 at %0d", when, e_low + 3,
            hop_find(0, reply.header(), start)));
      out = env.monitor.find_header(reply.header(), start);
      check(out != null && out.crc_good, $sformatf("%s: no good test-port reply", when));
    end
  endtask

  task axis_route();
    enf_packet packets[$];
    longint unsigned start = cycle_count;
    env.begin_case("AXI4-Stream to every destination");
    env.axis_out.ready_percent = 70;
    void'(env.send(env.cfg_packet(DEST_BROADCAST, 0, 1'b0, legal_cfg(16'h0002))));
    env.settle();
    every_destination(packets);
    foreach (packets[i]) env.axis_in.push(packet_words(packets[i]));
    env.axis_in.wait_idle();
    repeat (env.node_count + 400) @(negedge env.vif.clk);
    expect_replies(packets, SRC_AXIS, start);

    env.begin_case("AXI4-Stream framing errors");
    begin
      enf_packet status = env.status_packet(DEST_UNICAST, 0, 0, 1'b0);
      enf_words_t words = packet_words(status);
      enf_words_t header_only;
      enf_words_t bad_header = packet_words(status);
      bad_header[0][31:28] = 4'h0;
      header_only.push_back(words[0]);
      env.axis_in.push(header_only);
      words = packet_words(status);
      for (int unsigned i = 0; i < 6; i++) env.axis_in.push_beat(words[i], i == 5);
      env.axis_in.push(packet_words(status), 1'b0);
      env.axis_in.push_beat(32'h1234_5678, 1'b1);
      env.axis_in.push(bad_header);
      words = packet_words(status);
      words[words.size()-1] ^= 32'h1;
      env.axis_in.push(words);
      env.axis_in.wait_idle();
    end

    env.begin_case("test-port words while AXI4-Stream owns the ring");
    begin
      enf_packet stream = env.stream_packet(DEST_UNICAST, 0, 1'b1, 60);
      env.axis_in.gap_percent = 0;
      env.axis_in.push(packet_words(stream));
      repeat (20) @(negedge env.vif.clk);
      void'(env.driver.push_word(32'h4008_0011));
      void'(env.driver.push_word(32'hDEAD_BEEF));
      env.axis_in.wait_idle();
      env.axis_in.gap_percent = 20;
    end
    env.axis_out.ready_percent = 100;
    env.settle();
  endtask

  // the sink stalls far longer than the egress FIFO can cover
  task axis_backpressure();
    enf_packet packets[$];
    longint unsigned start = cycle_count;
    int unsigned admitted;
    env.begin_case("long TREADY backpressure");
    env.axis_out.stall(6000);
    for (int unsigned i = 0; i < 12; i++) begin
      packets.push_back(env.status_packet(DEST_UNICAST, i % env.node_count, 0, 1'b0));
    end
    foreach (packets[i]) env.axis_in.push(packet_words(packets[i]));
    repeat (5000) @(negedge env.vif.clk);
    admitted = env.axis_in.words_sent;
    check(admitted <= 96 + 19, $sformatf(
          "%0d returning words admitted while the sink was stalled, credits are 96", admitted));
    check(admitted >= 80, $sformatf("only %0d words admitted before the credits ran out", admitted));
    env.axis_in.wait_idle();
    repeat (env.node_count + 400) @(negedge env.vif.clk);
    expect_replies(packets, SRC_AXIS, start);
  endtask

  // the TAP bridge and the AXI4-Stream port wait for the same release of the ring
  task ownership();
    enf_packet hold = env.stream_packet(DEST_BROADCAST, 0, 1'b0, 3000);
    enf_words_t nop = '{32'h0};
    enf_packet tap_packet = env.make_packet(OP_CTRL, DEST_CONTROLLER, 0, 1'b1, nop);
    enf_packet axis_packet = env.status_packet(DEST_UNICAST, 0, 0, 1'b0);
    longint tap_edge;
    longint axis_edge;
    longint unsigned start = cycle_count;
    enf_packet single[$];
    env.begin_case("TAP and AXI4-Stream request in one cycle");
    env.tap.set_period(20ns);
    env.tap.reset();
    void'(env.send(hold));
    repeat (20) @(negedge env.vif.clk);
    tap_send(tap_packet);
    env.axis_in.gap_percent = 0;
    env.axis_in.push(packet_words(axis_packet));
    env.driver.wait_idle();
    env.axis_in.wait_idle();
    wait_tap_drained();
    env.settle();
    tap_edge = hop_find(0, tap_packet.header(), start);
    axis_edge = hop_find(0, axis_packet.header(), start);
    check(tap_edge > 0 && axis_edge > tap_edge + 2 + int'(regs.value[16'h008]), $sformatf(
          "TAP header at node 0 at edge %0d, AXI4-Stream header at %0d", tap_edge, axis_edge));
    single.push_back(tap_packet);
    expect_replies(single, SRC_TAP, start);
    single[0] = axis_packet;
    expect_replies(single, SRC_AXIS, start);

    env.begin_case("test port takes over from the TAP bridge");
    start = cycle_count;
    tap_send(tap_packet);
    wait_tap_drained();
    void'(env.driver.push_word(32'h4008_0011));
    env.driver.push_idle(40);
    void'(env.send(env.status_packet(DEST_CONTROLLER, 0, 0, 1'b0)));
    env.settle();

    env.begin_case("test port takes over from AXI4-Stream");
    env.axis_in.push(packet_words(axis_packet));
    env.axis_in.wait_idle();
    void'(env.driver.push_word(32'h4008_0011));
    env.driver.push_idle(40);
    void'(env.send(env.status_packet(DEST_CONTROLLER, 0, 0, 1'b0)));
    env.settle();
    env.axis_in.gap_percent = 20;
  endtask

  // a core reset alone under traffic on every port, then an access on each at once
  task reset_ports();
    enf_packet stream = env.stream_packet(DEST_BROADCAST, 0, 1'b1, 300);
    enf_packet axis_packet = env.status_packet(DEST_UNICAST, 1, 0, 1'b0);
    enf_packet tap_packet = env.status_packet(DEST_CONTROLLER, 0, 0, 1'b0);
    enf_apb_result result;
    longint unsigned old_release = env.driver.reset_release_edge;
    int unsigned taken;
    bit room;
    enf_words_t words = packet_words(env.stream_packet(DEST_UNICAST, 0, 1'b0, 30));
    env.begin_case("core reset under traffic on every port");
    env.tap.set_period(20ns);
    env.tap.reset();
    for (int unsigned i = 0; i < 4; i++) env.tap.push_word(words[i], 1'b0, room);
    env.axis_in.push(packet_words(env.stream_packet(DEST_UNICAST, 0, 1'b1, 200)));
    void'(env.send(stream));
    env.driver.push_idle(60);
    env.core_reset(8);
    env.driver.push_idle(40);
    while (env.driver.reset_release_edge == old_release) begin
      @(negedge env.vif.clk);
      if (!env.vif.rst_n) begin
        env.axis_in.pending.delete();
        env.tap.sent_data.delete();
        env.tap.sent_last.delete();
      end
    end
    regs.reset();
    command_done_irq = 1'b1;
    command_error_irq = 1'b0;

    // every port in its first cycle
    env.axis_in.gap_percent = 0;
    taken = env.axis_in.transfers.size();
    env.axis_in.push(packet_words(axis_packet));
    env.apb.transfer(1'b0, 16'h0000, '0, result, env.driver.reset_release_edge + 1, 1'b1);
    check(result.completed && result.complete_edge == env.driver.reset_release_edge + 2,
          $sformatf("first APB read after reset completed at edge %0d, release at %0d",
                    result.complete_edge, env.driver.reset_release_edge));
    env.axis_in.wait_idle();
    check(env.axis_in.transfers.size() > taken &&
          env.axis_in.transfers[taken].edge_number == env.driver.reset_release_edge + 6, $sformatf(
          "first AXI4-Stream transfer after reset at edge %0d, release at %0d",
          (env.axis_in.transfers.size() > taken) ? env.axis_in.transfers[taken].edge_number : 0,
          env.driver.reset_release_edge));
    env.tap.reset();
    tap_send(tap_packet);
    wait_tap_drained();
    env.axis_in.gap_percent = 20;
    env.settle();
  endtask

  task noaxis();
    enf_packet packet = env.status_packet(DEST_UNICAST, 0, 0, 1'b0);
    enf_packet packets[$];
    longint unsigned start;
    bit watching = 1'b1;
    int unsigned driven = 0;
    env.begin_case("AXI4-Stream offered in a build without it");
    fork
      while (watching) begin
        @(negedge env.vif.clk);
        #2;
        if (env.axis_in.vif.in_tready !== 1'b0 || env.axis_out.vif.out_tvalid !== 1'b0 ||
            env.axis_out.vif.out_tdata !== '0 || env.axis_out.vif.out_tlast !== 1'b0) begin
          driven++;
        end
      end
    join_none
    env.axis_in.gap_percent = 0;
    env.axis_in.push(packet_words(packet));
    repeat (600) @(negedge env.vif.clk);
    check(env.axis_in.transfers.size() == 0, "a build without AXI4-Stream took an AXI4-Stream word");
    check(env.axis_out.valid_edges.size() == 0, "axis_out_tvalid high in a build without AXI4-Stream");
    env.axis_in.pending.delete();
    void'(env.send(packet));
    env.settle();

    env.begin_case("TAP to every destination in a build without AXI4-Stream");
    env.tap.set_period(20ns);
    env.tap.reset();
    start = cycle_count;
    every_destination(packets);
    foreach (packets[i]) tap_send(packets[i]);
    wait_tap_drained();
    env.settle();
    expect_replies(packets, SRC_TAP, start);
    watching = 1'b0;
    check(driven == 0, $sformatf(
          "%0d cycles with axis_in_tready, axis_out_tvalid, axis_out_tdata or axis_out_tlast not zero",
          driven));
  endtask

  // bounded waits for the AXI4-Stream source
  task axis_drained(input string when, input int unsigned limit = 20000);
    longint unsigned start = cycle_count;
    while (env.axis_in.busy() && cycle_count - start < limit) @(negedge env.vif.clk);
    check(!env.axis_in.busy(), $sformatf("%s: %0d AXI4-Stream words never transferred", when,
                                         env.axis_in.pending.size()));
  endtask

  task axis_transfers_reach(input int unsigned count, input string when,
                            input int unsigned limit = 20000);
    longint unsigned start = cycle_count;
    while (env.axis_in.transfers.size() < count && cycle_count - start < limit) begin
      @(negedge env.vif.clk);
    end
    check(env.axis_in.transfers.size() >= count, $sformatf(
          "%s: %0d AXI4-Stream transfers, expected %0d", when, env.axis_in.transfers.size(), count));
  endtask

  // edge of the first AXI4-Stream transfer of a word from a transfer index on
  function longint axis_transfer_edge(input enf_word_t data, input int unsigned from);
    for (int unsigned i = from; i < env.axis_in.transfers.size(); i++) begin
      if (env.axis_in.transfers[i].beat.data == data) return longint'(env.axis_in.transfers[i].edge_number);
    end
    return -1;
  endfunction

  // ports held off the ring for a number of cycles
  task expect_held(input int unsigned cycles, input bit axis_held, input bit tap_held,
                   input string when);
    int unsigned axis_before = env.axis_in.transfers.size();
    int unsigned tap_before = env.tap_fed;
    repeat (cycles) @(negedge env.vif.clk);
    if (axis_held) begin
      check(env.axis_in.transfers.size() == axis_before, $sformatf(
            "%s: %0d AXI4-Stream words transferred", when,
            env.axis_in.transfers.size() - axis_before));
    end
    if (tap_held) begin
      check(env.tap_fed == tap_before, $sformatf("%s: %0d TAP words reached the ring", when,
                                                 env.tap_fed - tap_before));
    end
  endtask

  // with a release time of 1 the next owner takes the ring while replies of the last one are
  // still on it, and every reply must leave on the port of its own source.
  task handover();
    enf_packet axis_packets[$];
    enf_packet tp_packets[$];
    longint unsigned start = cycle_count;
    env.begin_case("owners alternate with replies of the last owner on the ring");
    write_reg(16'h008, 32'h1);
    env.axis_in.gap_percent = 0;
    env.axis_out.ready_percent = 100;
    for (int unsigned i = 0; i < 4; i++) begin
      enf_packet axis_first = env.status_packet(DEST_UNICAST, i % env.node_count, 0, 1'b0);
      enf_packet tp_packet = env.status_packet(DEST_UNICAST, (i + 4) % env.node_count, 0, 1'b0);
      enf_packet tp_second = env.status_packet(DEST_GROUP, i, 0, 1'b0);
      enf_packet axis_second = env.status_packet(DEST_GROUP, i + 8, 0, 1'b0);
      enf_tp_mark mark;
      enf_tp_mark second_mark;
      enf_axis_packet axis_out;
      enf_out_packet tp_out;
      int unsigned from = env.axis_in.transfers.size();
      longint granted;
      longint unsigned round = cycle_count;

      // a release time of 0 acts as 1
      if (i == 2) write_reg(16'h008, 32'h0);

      // AXI4-Stream, then the test port as soon as the ring is free
      env.axis_in.push(packet_words(axis_first));
      axis_drained("AXI4-Stream before the test port");
      mark = env.send(tp_packet, 3);

      // the test port, then AXI4-Stream waiting from the test port's header on
      second_mark = env.send(tp_second, 0);
      while (!second_mark.driven) @(negedge env.vif.clk);
      env.axis_in.push(packet_words(axis_second));
      axis_drained("AXI4-Stream after the test port");
      env.settle();

      axis_out = env.axis_out.find_header(axis_first.header(), round);
      check(axis_out != null && mark.driven && mark.sample_edge < axis_out.last_edge, $sformatf(
            "round %0d: test-port header at edge %0d did not meet the AXI4-Stream reply on the ring",
            i, mark.sample_edge));
      tp_out = env.monitor.find_header(tp_second.header(), round);
      granted = axis_transfer_edge(axis_second.header(), from);
      check(tp_out != null && granted > 0 && granted < longint'(tp_out.trailer_edge), $sformatf(
            "round %0d: AXI4-Stream granted at edge %0d did not meet the test-port reply", i,
            granted));
      axis_packets.push_back(axis_first);
      axis_packets.push_back(axis_second);
      tp_packets.push_back(tp_packet);
      tp_packets.push_back(tp_second);
    end
    expect_replies(axis_packets, SRC_AXIS, start);
    expect_replies(tp_packets, SRC_TEST_PORT, start);

    // test-port replies pass the egress while the AXI4-Stream FIFO holds 95 words
    env.begin_case("test-port replies beside a full AXI4-Stream FIFO");
    begin
      int unsigned hold = 3000;
      longint unsigned stall_end;
      axis_packets.delete();
      tp_packets.delete();
      start = cycle_count;
      env.axis_out.stall(hold);
      stall_end = cycle_count + hold;
      for (int unsigned i = 0; i < 5; i++) begin
        axis_packets.push_back(env.status_packet(DEST_UNICAST, i % env.node_count, 0, 1'b0));
        env.axis_in.push(packet_words(axis_packets[i]));
      end
      axis_drained("95 returning words with 96 credits");
      for (int unsigned i = 0; i < 10; i++) begin
        tp_packets.push_back(env.status_packet(i % 2 == 0 ? DEST_BROADCAST : DEST_CONTROLLER, 0,
                                               0, 1'b0));
        void'(env.send(tp_packets[i], i == 0 ? 3 : 0));
      end
      env.settle();
      check(env.monitor.packets.size() != 0 &&
            env.monitor.packets[env.monitor.packets.size()-1].trailer_edge < stall_end, $sformatf(
            "test-port replies waited for the AXI4-Stream sink, stall ends at edge %0d", stall_end));
      foreach (axis_packets[i]) begin
        check(env.axis_out.find_header(axis_packets[i].header(), start) == null, $sformatf(
              "AXI4-Stream reply %h left while the sink was stalled", axis_packets[i].header()));
      end
      while (cycle_count < stall_end + env.node_count + 200) @(negedge env.vif.clk);
      expect_replies(axis_packets, SRC_AXIS, start);

      // every credit came back
      env.begin_case("AXI4-Stream at full credit after the stall");
      axis_packets.delete();
      start = cycle_count;
      for (int unsigned i = 0; i < 6; i++) begin
        axis_packets.push_back(env.status_packet(DEST_UNICAST, (i + 3) % env.node_count, 0, 1'b0));
        env.axis_in.push(packet_words(axis_packets[i]));
      end
      axis_drained("AXI4-Stream after the stall");
      repeat (env.node_count + 200) @(negedge env.vif.clk);
      expect_replies(axis_packets, SRC_AXIS, start);
    end

    // the stall limit closes an AXI4-Stream packet, and its rest is discarded through TLAST
    env.begin_case("AXI4-Stream packet closed by the stall limit");
    begin
      enf_packet cut = env.status_packet(DEST_UNICAST, 3, 0, 1'b0);
      enf_packet after = env.status_packet(DEST_CONTROLLER, 0, 0, 1'b0);
      enf_words_t words = packet_words(cut);
      enf_packet single[$];
      write_reg(16'h00C, 32'd40);
      start = cycle_count;
      for (int unsigned w = 0; w < 5; w++) env.axis_in.push_beat(words[w], 1'b0);
      axis_drained("first words of the cut packet");
      repeat (100) @(negedge env.vif.clk);
      for (int unsigned w = 5; w < words.size(); w++) begin
        env.axis_in.push_beat(words[w], w == words.size() - 1);
      end
      env.axis_in.push(packet_words(after));
      axis_drained("rest of the cut packet and the next packet");
      repeat (env.node_count + 100) @(negedge env.vif.clk);
      single.push_back(after);
      expect_replies(single, SRC_AXIS, start);
      write_reg(16'h00C, 32'h400);
    end
    write_reg(16'h008, 32'h10);
    env.axis_in.gap_percent = 20;
  endtask

  // the ownership lock against the TAP bridge and AXI4-Stream
  task lock();
    enf_packet axis_packet = env.status_packet(DEST_UNICAST, 1, 0, 1'b0);
    enf_words_t nop = '{32'h0};
    enf_packet tap_packet = env.make_packet(OP_CTRL, DEST_CONTROLLER, 0, 1'b1, nop);
    enf_packet long_packet = env.stream_packet(DEST_BROADCAST, 0, 1'b1, 150);
    enf_packet tp_packet = env.status_packet(DEST_CONTROLLER, 0, 0, 1'b0);
    enf_packet single[$];
    enf_tap_status_t status;
    longint unsigned start;
    longint tap_edge;
    longint axis_edge;
    int unsigned from;
    int unsigned fed;
    env.tap.set_period(20ns);
    env.tap.reset();
    env.axis_in.gap_percent = 0;

    env.begin_case("lock to the TAP bridge");
    start = cycle_count;
    write_reg(16'h004, 32'h5);
    env.axis_in.push(packet_words(axis_packet));
    expect_held(300, 1'b1, 1'b0, "lock to the TAP bridge");
    expect_reg(16'h010, 32'h0, "OWNER with AXI4-Stream held off by the lock");
    tap_send(tap_packet);
    wait_tap_drained();
    expect_held(200, 1'b1, 1'b0, "lock to the TAP bridge after its packet");
    single.push_back(tap_packet);
    expect_replies(single, SRC_TAP, start);

    env.begin_case("lock moved to AXI4-Stream");
    write_reg(16'h004, 32'h7);
    axis_drained("lock to AXI4-Stream");
    repeat (env.node_count + 40) @(negedge env.vif.clk);
    single[0] = axis_packet;
    expect_replies(single, SRC_AXIS, start);

    env.begin_case("lock to no port");
    start = cycle_count;
    write_reg(16'h004, 32'h1);
    from = env.axis_in.transfers.size();
    fed = env.tap_fed;
    env.axis_in.push(packet_words(axis_packet));
    tap_send(tap_packet);
    expect_held(300, 1'b1, 1'b1, "lock to no port");
    check(env.tap_fed == fed && env.axis_in.transfers.size() == from, $sformatf(
          "%0d TAP and %0d AXI4-Stream words passed a lock to no port", env.tap_fed - fed,
          env.axis_in.transfers.size() - from));
    tap_status(status);
    check(!status.empty && status.level == 3 && !status.owner && !status.dropped, $sformatf(
          "TAPSTATUS %h with three words held by the lock", status));

    // both wait, so both request in the cycle that the lock is cleared
    env.begin_case("lock cleared with the TAP bridge and AXI4-Stream waiting");
    write_reg(16'h004, 32'h0);
    wait_tap_drained();
    axis_drained("lock cleared");
    env.settle();
    tap_edge = hop_find(0, tap_packet.header(), start);
    axis_edge = hop_find(0, axis_packet.header(), start);
    check(tap_edge > 0 && axis_edge > tap_edge, $sformatf(
          "TAP header at node 0 at edge %0d, AXI4-Stream header at %0d", tap_edge, axis_edge));
    single[0] = tap_packet;
    expect_replies(single, SRC_TAP, start);
    single[0] = axis_packet;
    expect_replies(single, SRC_AXIS, start);

    // the owner keeps the ring when the lock moves away from it
    env.begin_case("lock moved while AXI4-Stream owns the ring");
    start = cycle_count;
    from = env.axis_in.transfers.size();
    env.axis_in.gap_percent = 20;
    env.axis_in.push(packet_words(long_packet));
    axis_transfers_reach(from + 30, "long packet");
    write_reg(16'h004, 32'h3);
    axis_drained("long packet under a lock to the test port");
    check(env.axis_in.transfers.size() - from == long_packet.payload.size() + 2, $sformatf(
          "%0d words of the long packet transferred", env.axis_in.transfers.size() - from));

    // the port keeps the ring for the release time after its packet, and only then is the lock
    // applied to it
    repeat (int'(regs.value[16'h008]) + 8) @(negedge env.vif.clk);
    expect_reg(16'h010, 32'h0, "OWNER after AXI4-Stream released the ring");
    env.axis_in.push(packet_words(axis_packet));
    expect_held(200, 1'b1, 1'b0, "lock to the test port");
    void'(env.send(tp_packet, 2));
    env.settle();
    expect_held(100, 1'b1, 1'b0, "lock to the test port after its packet");
    write_reg(16'h004, 32'h0);
    axis_drained("lock cleared after the test port");
    repeat (env.node_count + 200) @(negedge env.vif.clk);
    single[0] = long_packet;
    single.push_back(axis_packet);
    expect_replies(single, SRC_AXIS, start);
    env.axis_in.gap_percent = 20;
  endtask

  // trst_n alone while AXI4-Stream owns the ring, with TAP words waiting, and the first TCK edges
  // after it
  task trst_cases();
    enf_packet stream = env.stream_packet(DEST_BROADCAST, 0, 1'b1, 120);
    enf_packet hold = env.stream_packet(DEST_BROADCAST, 0, 1'b0, 4000);
    enf_packet reply = env.status_packet(DEST_CONTROLLER, 0, 0, 1'b0);
    enf_words_t words = packet_words(env.stream_packet(DEST_UNICAST, 2, 1'b0, 12));
    enf_packet single[$];
    enf_axis_packet out;
    enf_tap_status_t status;
    enf_word_t expected;
    enf_word_t care;
    longint unsigned start = cycle_count;
    int unsigned from = env.axis_in.transfers.size();
    int unsigned fed;
    logic [3:0] captured;
    bit room;
    bit tdo;
    env.tap.set_period(20ns);
    env.tap.reset();

    env.begin_case("trst_n while AXI4-Stream owns the ring");
    env.axis_in.push(packet_words(stream));
    axis_transfers_reach(from + 30, "AXI4-Stream packet before trst_n");
    fork
      trst_pulse(40);
      begin
        repeat (10) @(negedge env.vif.clk);
        block_expect(16'h010, expected, care);
        expect_reg(16'h010, expected, "OWNER during trst_n", care);
      end
    join
    axis_drained("AXI4-Stream packet after trst_n");
    env.settle();
    env.tap_reset_pending = 1'b0;
    repeat (env.node_count + 40) @(negedge env.vif.clk);
    out = env.axis_out.find_header(stream.header(), start);
    check(out != null && out.crc_good && out.words.size() == stream.payload.size() + 2, $sformatf(
          "AXI4-Stream packet across trst_n returned %0s",
          out == null ? "nothing" : out.crc_good ? "whole" : "with a bad CRC"));

    env.begin_case("trst_n with TAP words waiting behind the test port");
    fed = env.tap_fed;
    env.tap.reset();
    void'(env.send(hold));
    repeat (20) @(negedge env.vif.clk);
    for (int unsigned i = 0; i < 5; i++) begin
      env.tap.push_word(words[i], 1'b0, room);
      check(room, $sformatf("tap: word %0d found the FIFO full", i));
    end
    tap_status(status);
    check(!status.empty && !status.owner && status.level == 5, $sformatf(
          "TAPSTATUS %h with five words waiting", status));
    trst_pulse(4);
    env.driver.wait_idle();
    env.settle();
    env.tap_reset_pending = 1'b0;
    check(env.tap_fed == fed, $sformatf("%0d TAP words reached the ring after trst_n",
                                        env.tap_fed - fed));

    // tms is first acted on at the third rising edge of tck after trst_n. The first sequence
    // leaves a TAP that acts earlier outside Run-Test/Idle, the second one that acts later.
    env.begin_case("TAP access in the first TCK edges after trst_n");
    start = cycle_count;
    trst_pulse(4);
    env.tap.tick(1'b0, 1'b0, tdo);
    env.tap.tick(1'b0, 1'b0, tdo);
    env.tap.tick(1'b1, 1'b0, tdo);
    env.tap.tick(1'b0, 1'b0, tdo);
    env.tap.ir_scan(TAP_IR_TAPSTATUS, captured);
    check(captured == 4'b0001, $sformatf("IR captured %b after tms 0, 0, 1, 0 from trst_n",
                                         captured));
    trst_pulse(4);
    env.tap.tick(1'b1, 1'b0, tdo);
    env.tap.tick(1'b1, 1'b0, tdo);
    env.tap.tick(1'b0, 1'b0, tdo);
    env.tap.ir_scan(TAP_IR_PACKET, captured);
    check(captured == 4'b0001, $sformatf("IR captured %b after tms 1, 1, 0 from trst_n", captured));
    tap_send(reply);
    wait_tap_drained();
    env.settle();
    env.tap_reset_pending = 1'b0;
    single.push_back(reply);
    expect_replies(single, SRC_TAP, start);
    tap_idle_checks("after trst_n");
  endtask

  // the TAP side stays up through a core reset and must neither take nor lose words
  task core_reset_tap();
    enf_packet reply = env.status_packet(DEST_CONTROLLER, 0, 0, 1'b0);
    enf_packet single[$];
    enf_tap_status_t status;
    longint unsigned old_release = env.driver.reset_release_edge;
    longint unsigned start;
    int unsigned fed = env.tap_fed;
    int unsigned active = 0;
    bit room;
    env.begin_case("TAP bridge while the core is in reset");
    env.tap.set_period(20ns);
    env.tap.reset();
    env.core_reset(3000);
    while (env.vif.rst_n) @(negedge env.vif.clk);
    fork
      while (!env.vif.rst_n) begin
        @(negedge env.vif.clk);
        #2;
        if (!env.vif.rst_n && (env.axis_in.vif.in_tready !== 1'b0 || env.vif.tp_out_valid !== 1'b0 ||
                               env.vif.tp_out_data !== '0 || env.vif.irq !== 1'b0)) begin
          active++;
        end
      end
    join_none
    tap_status(status);
    check(status.core_reset && status.empty && !status.full && !status.dropped && status.level == 0,
          $sformatf("TAPSTATUS %h during a core reset", status));
    env.tap.push_word(32'h3800_0000, 1'b0, room);
    check(!room, "PACKET Capture-DR offered room while the core is in reset");
    tap_status(status);
    check(status.core_reset && status.empty && !status.dropped, $sformatf(
          "TAPSTATUS %h after Update-DR during a core reset", status));
    check(env.vif.rst_n == 1'b0, "the core reset ended before the TAP checks");
    while (env.driver.reset_release_edge == old_release) @(negedge env.vif.clk);
    regs.reset();
    command_done_irq = 1'b1;
    command_error_irq = 1'b0;
    foreach (node_lost[k]) node_lost[k] = 1'b0;
    check(active == 0, $sformatf("%0d reset cycles with a core output not zero", active));

    env.begin_case("TAP packet after the core reset");
    start = cycle_count;
    repeat (100) @(negedge env.vif.clk);
    tap_send(reply);
    wait_tap_drained();
    env.settle();
    check(env.tap_fed == fed + reply.payload.size() + 2, $sformatf(
          "%0d TAP words reached the ring, expected only the reply's %0d", env.tap_fed - fed,
          reply.payload.size() + 2));
    single.push_back(reply);
    expect_replies(single, SRC_TAP, start);
    tap_idle_checks("after the core reset");
  endtask

  // partition power changes inside packets from the other ports, and the first header after
  // power-on
  task power_ports();
    int unsigned node = 2;
    int unsigned last = env.node_count - 1;
    enf_packet stream = env.stream_packet(DEST_BROADCAST, 0, 1'b1, 80);
    enf_packet summary = env.status_packet(DEST_BROADCAST, 0, 0, 1'b0);
    enf_packet tap_summary = env.status_packet(DEST_BROADCAST, 0, 0, 1'b0);
    enf_packet probe = env.status_packet(DEST_UNICAST, last, 0, 1'b0);
    enf_packet packets[$];
    enf_tp_mark mark;
    enf_out_packet out;
    longint unsigned start = cycle_count;
    int unsigned from = env.axis_in.transfers.size();
    env.tap.set_period(20ns);
    env.tap.reset();

    env.begin_case("power-off inside an AXI4-Stream packet");
    env.axis_out.ready_percent = 70;
    env.axis_in.push(packet_words(stream));
    env.axis_in.push(packet_words(summary));
    axis_transfers_reach(from + 40, "AXI4-Stream packet before the power-off");
    env.driver.push_power(node, 1'b0);
    env.driver.push_idle(4);
    env.driver.wait_idle();
    node_powered[node] = 1'b0;
    node_lost[node] = 1'b1;
    axis_drained("AXI4-Stream packets across the power-off");
    repeat (env.node_count + 400) @(negedge env.vif.clk);
    packets.push_back(stream);
    packets.push_back(summary);
    expect_replies(packets, SRC_AXIS, start);
    env.axis_out.ready_percent = 100;

    env.begin_case("power-on inside a TAP packet");
    start = cycle_count;
    tap_send(tap_summary);
    repeat (1200) @(negedge env.vif.clk);
    env.driver.push_power(node, 1'b1);
    env.driver.push_idle(4);
    env.driver.wait_idle();
    node_powered[node] = 1'b1;
    wait_tap_drained();
    env.settle();
    packets.delete();
    packets.push_back(tap_summary);
    expect_replies(packets, SRC_TAP, start);

    // the header reaches the last node at edge e+1 and at edge e+5 of its power-on
    env.begin_case("first header after power-on");
    for (int unsigned round = 0; round < 2; round++) begin
      int unsigned position = round == 0 ? last + 1 : last - 3;
      env.driver.push_power(last, 1'b0);
      env.driver.push_idle(30);
      mark = env.send_with_power(probe, position, last, 1'b1);
      env.settle();
      out = returned(mark, probe, "probe after power-on");
      if (out != null) begin
        enf_word_t word = page_word(out, 1);
        check(word[31:24] == (round == 0 ? UnavailableMarker : StatusMarker), $sformatf(
              "header at edge e+%0d of the power-on found the status word %h", round == 0 ? 1 : 5,
              word));
      end
    end
    node_lost[last] = 1'b1;
    void'(env.send(env.status_packet(DEST_UNICAST, node, 0, 1'b1), 2));
    void'(env.send(env.status_packet(DEST_UNICAST, last, 0, 1'b1), 2));
    env.settle();
    node_lost[node] = 1'b0;
    node_lost[last] = 1'b0;
  endtask

  task body();
    case (kind)
      PORTS_TAP_ROUTE: tap_route();
      PORTS_TAP_DROP: tap_drop();
      PORTS_TAP_TRST: tap_trst();
      PORTS_AXIS_ROUTE: axis_route();
      PORTS_AXIS_BACKPRESSURE: axis_backpressure();
      PORTS_OWNERSHIP: ownership();
      PORTS_RESET: reset_ports();
      PORTS_HANDOVER: handover();
      PORTS_LOCK: lock();
      PORTS_TRST: trst_cases();
      PORTS_CORE_RESET_TAP: core_reset_tap();
      PORTS_POWER: power_ports();
      PORTS_TAP_ABORT: tap_abort_phases();
      default: noaxis();
    endcase
    whole_state("end");
  endtask
endclass
