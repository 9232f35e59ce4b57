// an access on every port in the first cycle in which it may be taken after each reset, and one
// in the cycle before
class enf_test_reset_first extends enf_test_tap_host;
  int unsigned last;

  // AXI4-Stream port over the edges before its first transfer
  int unsigned axis_offered_early;
  int unsigned axis_ready_early;

  function new(input enf_env env);
    super.new(env, "top_reset_first_access");
    last = env.node_count - 1;
  endfunction

  // With the reset queued, waits for rst_n low and returns edge 1, the first edge that will sample
  // rst_n high. The driver takes one queued cycle per falling edge from the one that lowers it.
  task wait_reset_low(input int unsigned low_cycles, output longint unsigned release_edge);
    do begin
      @(negedge env.vif.clk);
      #1;
    end while (env.vif.rst_n);
    release_edge = cycle_count + 1 + low_cycles;
  endtask

  task after_core_reset(input longint unsigned release_edge);
    while (cycle_count < release_edge) @(negedge env.vif.clk);
    check(
        env.driver.reset_release_edge == release_edge, $sformatf(
        "core reset released at edge %0d, expected %0d", env.driver.reset_release_edge, release_edge
        ));
    regs.reset();
    env.model.ctx.stall_limit = StallLimitReset;
    env.model.ctx.release_time = ReleaseTimeReset;
    env.model.ctx.lock_valid = 1'b0;
    command_done_irq = 1'b1;
    command_error_irq = 1'b0;
    foreach (node_lost[k]) node_lost[k] = 1'b0;
  endtask

  // tvalid and tready as the edges 1 to 6 after a core reset sample them
  task watch_axis_early(input longint unsigned release_edge);
    axis_offered_early = 0;
    axis_ready_early   = 0;
    while (cycle_count + 1 < release_edge) @(negedge env.vif.clk);
    repeat (6) begin
      #2;
      if (env.axis_in.vif.in_tvalid === 1'b1) axis_offered_early++;
      if (env.axis_in.vif.in_tready !== 1'b0) axis_ready_early++;
      @(negedge env.vif.clk);
    end
  endtask

  // edge 6 is still in reset for the ingress, edge 7 samples the first word
  task test_port_first();
    enf_packet stray = env.status_packet(DEST_UNICAST, last, 0, 1'b0);
    enf_packet probe = env.status_packet(DEST_CONTROLLER, 0, 0, 1'b0);
    enf_word_t stall_limit = 32'h0000_0321;
    enf_tp_mark stray_mark;
    enf_tp_mark mark;
    enf_apb_result result;
    longint unsigned release_edge;
    env.begin_case("core reset: test-port words at edges 6 and 7, block write set up at edge 1");
    env.driver.wait_idle();
    env.core_reset(8);
    env.driver.push_idle(5);
    stray_mark = env.driver.push_word(stray.header());
    mark = env.send(probe);
    wait_reset_low(8, release_edge);

    // setup at edge 1, access at edge 2 with pready low, completion at edge 3
    env.apb.transfer(1'b1, 16'h00C, stall_limit, result, release_edge, 1'b1);
    after_core_reset(release_edge);
    check(
        result.completed && !result.slverr && result.setup_edge == release_edge &&
          result.complete_edge == release_edge + 2,
        $sformatf(
        "STALL_LIMIT write set up at edge %0d completed %0b at edge %0d, expected edge %0d",
        result.setup_edge,
        result.completed,
        result.complete_edge,
        release_edge + 2
        ));
    regs.block_write(16'h00C, stall_limit);
    env.model.ctx.stall_limit = stall_limit[15:0];

    env.driver.wait_idle();
    check(stray_mark.driven && stray_mark.sample_edge == release_edge + 5, $sformatf(
          "word before the first sampled edge driven at edge %0d, release at %0d",
          stray_mark.sample_edge,
          release_edge
          ));
    check(mark.driven && mark.sample_edge == release_edge + 6, $sformatf(
          "first packet driven at edge %0d, release at %0d", mark.sample_edge, release_edge));
    env.settle();
    void'(returned(mark, probe, "packet sampled at edge 7"));
    check(env.monitor.find_header(stray.header(), release_edge) == null, $sformatf(
          "header %h driven at edge 6 was taken", stray.header()));
    expect_reg(16'h00C, stall_limit, "STALL_LIMIT written in the first APB cycle");
    write_reg(16'h00C, 32'(StallLimitReset));
  endtask

  // tvalid is high from edge 1, so tready must stay low to edge 6 and the first transfer is at
  // edge 7, while a node-window write set up at edge 1 is handled as if it started in cycle 6
  task axis_first();
    enf_packet axis_packet = env.status_packet(DEST_UNICAST, 1, 0, 1'b0);
    enf_packet single[$];
    enf_word_t staged = random_word();
    enf_apb_result result;
    longint unsigned release_edge;
    longint first_edge;
    int unsigned taken;
    enf_word_t data;
    bit slverr;
    env.begin_case("core reset: AXI4-Stream offered from edge 1, node write set up at edge 1");
    env.driver.wait_idle();
    env.axis_in.wait_idle();
    env.core_reset(8);
    wait_reset_low(8, release_edge);
    env.axis_in.gap_percent = 0;
    taken = env.axis_in.transfers.size();
    env.axis_in.push(packet_words(axis_packet));
    fork
      watch_axis_early(release_edge);
    join_none

    env.apb.transfer(1'b1, enf_apb_driver::node_addr(last, 8), staged, result, release_edge, 1'b1);
    after_core_reset(release_edge);
    check(
        result.completed && !result.slverr &&
          result.complete_edge == release_edge + env.node_count + 9,
        $sformatf(
        "node %0d CFG_STAGE0 write set up at edge %0d completed %0b at edge %0d err %0b, expected edge %0d",
        last,
        result.setup_edge,
        result.completed,
        result.complete_edge,
        result.slverr,
        release_edge + env.node_count + 9
        ));
    axis_drained("AXI4-Stream packet offered in reset");
    env.axis_in.gap_percent = 20;
    first_edge = (env.axis_in.transfers.size() > taken) ?
        longint'(env.axis_in.transfers[taken].edge_number) : -1;
    check(first_edge == longint'(release_edge) + 6, $sformatf(
          "first AXI4-Stream transfer at edge %0d, release at %0d", first_edge, release_edge));
    check(
        axis_offered_early == 6 && axis_ready_early == 0, $sformatf(
        "edges 1 to 6: tvalid high at %0d, tready high at %0d", axis_offered_early, axis_ready_early
        ));
    repeat (env.node_count + 400) @(negedge env.vif.clk);
    single.push_back(axis_packet);
    expect_replies(single, SRC_AXIS, release_edge);

    read_node(last, 8, data, slverr);
    check(!slverr && data == staged, $sformatf(
          "node %0d CFG_STAGE0 reads %h err %0b, written %h in the first window cycle",
          last,
          data,
          slverr,
          staged
          ));
  endtask

  // Capture-DR and the shift fall in the core reset, the TAP waits in Pause-DR with tck stopped,
  // and Update-DR acts at the given rising edge of tck after the core leaves reset
  task tap_after_core_reset(input int unsigned update_edge);
    enf_packet packet = env.status_packet(DEST_UNICAST, 1, 0, 1'b0);
    enf_words_t words = packet_words(packet);
    enf_packet single[$];
    enf_tap_status_t status;
    logic [63:0] out;
    longint unsigned release_edge;
    int unsigned fed;
    bit room;
    bit tdo;
    env.begin_case($sformatf(
                   "core reset alone: PACKET Update-DR at tck edge %0d after it", update_edge));
    env.tap.set_period(20ns);
    env.tap.reset();
    env.tap.select(TAP_IR_PACKET);
    host_idle();
    env.driver.wait_idle();
    fed = env.tap_fed;
    env.core_reset(500);
    wait_reset_low(500, release_edge);
    host_scan(1'b0, 33, {31'b0, 1'b0, words[0]}, 33, 0, 1'b1, out);
    check(out[32:0] == '0, $sformatf("PACKET capture %h in core reset", out[32:0]));
    check(!env.vif.rst_n && host_state == HOST_PAUSE_DR, $sformatf(
          "the scan in core reset ended in %s with rst_n %b", host_state.name(), env.vif.rst_n));

    // the core leaves reset after edge 2, and tck rises first half a period after this
    while (cycle_count < release_edge + 1) @(negedge env.vif.clk);
    after_core_reset(release_edge);
    if (update_edge == 4) host_step(1'b0, 1'b0, tdo);
    host_steps("11");
    if (update_edge > 3) begin
      env.tap.sent_data.push_back(words[0]);
      env.tap.sent_last.push_back(1'b0);
    end
    host_step(1'b0, 1'b0, tdo);
    check(host_state == HOST_RUN_TEST_IDLE, $sformatf("tap: %s after Update-DR", host_state.name()
          ));

    for (int unsigned i = (update_edge > 3) ? 1 : 0; i < words.size(); i++) begin
      env.tap.push_word(words[i], i == words.size() - 1, room);
      check(room, $sformatf("tap: word %0d found no room", i));
    end
    wait_tap_drained();
    env.settle();
    check(env.tap_fed == fed + words.size(), $sformatf(
          "%0d TAP words reached the ring, expected %0d", env.tap_fed - fed, words.size()));
    single.push_back(packet);
    expect_replies(single, SRC_TAP, release_edge);
    tap_status(status);
    check(!status.core_reset && status.empty && !status.dropped && status.level == 0, $sformatf(
          "TAPSTATUS %h after an Update-DR at tck edge %0d", status, update_edge));
  endtask

  // tms at the second edge after trst_n must be ignored and tms at the third acted on
  task tap_after_trst();
    enf_packet reply = env.status_packet(DEST_CONTROLLER, 0, 0, 1'b0);
    enf_packet single[$];
    logic [3:0] code = TAP_IR_PACKET;
    longint unsigned start;
    bit tdo;
    env.begin_case("trst_n: a PACKET IR scan started at edge 2");
    env.tap.set_period(20ns);
    host_trst(4);
    host_steps("101100");
    for (int unsigned i = 0; i < 4; i++) host_step(i == 3, code[i], tdo);
    host_steps("10");
    env.tap.reset();
    host_idle();

    env.begin_case("trst_n: a TAP packet from edge 3");
    start = cycle_count;
    host_trst(4);
    host_steps("110");
    host_ir_scan(TAP_IR_PACKET, 0, 0);
    tap_send(reply);
    wait_tap_drained();
    env.settle();
    env.tap_reset_pending = 1'b0;
    single.push_back(reply);
    expect_replies(single, SRC_TAP, start);
    tap_idle_checks("after trst_n");
  endtask

  // The header reaches the last node at edge e+1, e+4 and e+5 of its power-on. The first must
  // find it unavailable and the last available, and the middle one may find either.
  task power_first();
    enf_packet probe = env.status_packet(DEST_UNICAST, last, 0, 1'b0);
    int unsigned offsets[3] = '{1, 4, 5};
    enf_tp_mark mark;
    enf_out_packet out;
    env.begin_case("partition power-on: headers at edges e+1, e+4 and e+5");
    foreach (offsets[i]) begin
      env.driver.push_power(last, 1'b0);
      env.driver.push_idle(30);
      mark = env.send_with_power(probe, last + 2 - offsets[i], last, 1'b1);
      env.settle();
      out = returned(mark, probe, $sformatf("header at edge e+%0d of the power-on", offsets[i]));
      if (out != null && offsets[i] != 4) begin
        enf_word_t word = page_word(out, 1);
        check(word[31:24] == (offsets[i] == 1 ? UnavailableMarker : StatusMarker), $sformatf(
              "header at edge e+%0d of the power-on found the status word %h", offsets[i], word));
      end
    end
    node_lost[last] = 1'b1;
    void'(env.send(env.status_packet(DEST_UNICAST, last, 0, 1'b1), 2));
    env.settle();
    node_lost[last] = 1'b0;
  endtask

  task body();
    test_port_first();
    whole_state("after the test-port case");
    axis_first();
    whole_state("after the AXI4-Stream case");
    tap_after_core_reset(3);
    tap_after_core_reset(4);
    whole_state("after the TAP cases with a core reset");
    tap_after_trst();
    power_first();
    check(host_tdo_en_errors == 0, $sformatf("tap: tdo_en wrong in %0d periods", host_tdo_en_errors
          ));
    whole_state("end");
  endtask
endclass
