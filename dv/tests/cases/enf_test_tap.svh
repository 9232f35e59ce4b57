typedef enum int {
  PORTS_TAP_ROUTE,
  PORTS_TAP_DROP,
  PORTS_TAP_TRST,
  PORTS_AXIS_ROUTE,
  PORTS_AXIS_BACKPRESSURE,
  PORTS_OWNERSHIP,
  PORTS_RESET,
  PORTS_NOAXIS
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
              "TAP reply to %h missing or of wrong length", header));
        check(env.axis_out.find_header(header, after_edge) == null, $sformatf(
              "TAP packet %h returned on axis_out", header));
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
    while ((env.tap.sent_data.size() != 0 || head_tap_words.size() != 0) &&
           cycle_count - start < limit) begin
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
    env.tap.set_period(20ns);
    write_reg(16'h00C, 32'h400);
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
    env.tap_reset(4);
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
    env.begin_case("AXI4-Stream offered in a build without it");
    env.axis_in.gap_percent = 0;
    env.axis_in.push(packet_words(packet));
    repeat (600) @(negedge env.vif.clk);
    check(env.axis_in.transfers.size() == 0, "a build without AXI4-Stream took an AXI4-Stream word");
    check(env.axis_out.valid_edges.size() == 0, "axis_out_tvalid high in a build without AXI4-Stream");
    env.axis_in.pending.delete();
    void'(env.send(packet));
    env.settle();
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
      default: noaxis();
    endcase
    whole_state("end");
  endtask
endclass
