// TAPSTATUS while the FIFO fills under a lock to no port and drains when the lock is cleared,
// with the drain placed around the Capture-DR at several TCK periods and phases
class enf_test_tap_status extends enf_test_ports;
  longint unsigned write_latency;
  int unsigned     rounds;

  function new(input enf_env env);
    super.new(env, "top_tap_status", PORTS_TAP_ROUTE);
    if (!$value$plusargs("rounds=%d", rounds)) rounds = 4;
  endfunction

  // whole packets of the given number of words (at least two), each with a reply
  function void packets_of(input int unsigned words, ref enf_packet packets[$]);
    enf_words_t  nop = '{32'h0};
    enf_words_t  none;
    int unsigned left = words;
    while (left >= 2) begin
      if (left >= 3 && left != 4) begin
        packets.push_back(env.make_packet(OP_CTRL, DEST_CONTROLLER, 0, 1'b1, nop));
        left -= 3;
      end else begin
        int unsigned group = random_range(12, 15);
        packets.push_back(env.make_packet(OP_CAPTURE, DEST_GROUP, group, 1'b1, none));
        left -= 2;
      end
    end
  endfunction

  // an owner of -1 is not compared, because the ownership bit lags by a few TCK periods
  task expect_status(input string when, input int unsigned level, input bit dropped,
                     input int owner = 0);
    enf_tap_status_t status;
    bit fields_ok;
    tap_status(status);
    fields_ok = int'(status.level) == level && status.full == (level == 8) &&
        status.empty == (level == 0) && status.dropped == dropped && !status.core_reset;
    check(fields_ok && (owner < 0 || int'(status.owner) == owner), $sformatf(
          "%s: TAPSTATUS %h, expected level %0d, word-dropped %0b and owner %0d",
          when,
          status,
          level,
          dropped,
          owner
          ));
  endtask

  // words pushed one by one while the lock holds them, with a read after each when asked
  task fill(input enf_packet packets[$], input bit read_each);
    int unsigned count = 0;
    bit room;
    foreach (packets[p]) begin
      enf_words_t words = packet_words(packets[p]);
      foreach (words[i]) begin
        env.tap.push_word(words[i], i == words.size() - 1, room);
        check(room, $sformatf("tap: word %0d found no room", count));
        count++;
        if (read_each) expect_status($sformatf("after word %0d", count), count, 1'b0);
      end
    end
  endtask

  // The lock is cleared so that the early words transfer before edge c-2 of a TAPSTATUS read and
  // the rest after it. Edge c-2 comes phase_ps after the clk edge of the last early word, and at
  // phase 0 it meets that clk edge.
  task drain_round(input int unsigned words, input int unsigned early,
                   input longint unsigned phase_ps, input bit dropped);
    enf_packet packets[$];
    enf_apb_result result;
    enf_tap_status_t status;
    longint unsigned start = cycle_count;
    longint unsigned setup_edge;
    longint unsigned first_edge;
    longint unsigned read_start;
    longint unsigned half_period = longint'(env.tap.half_period);
    int level;
    packets_of(words, packets);
    fill(packets, 1'b0);
    expect_status("filled", words, dropped);

    @(negedge env.vif.clk);
    setup_edge = cycle_count + 40;
    first_edge = setup_edge + write_latency + 1;
    read_start = edge_time(first_edge) + phase_ps - half_period +
        (longint'(early) - 1) * env.clock_period;
    fork
      control_write(32'h0, result, setup_edge);
      begin
        #(read_start - $time);
        tap_status(status);
        level = int'(status.level);
        check(level == words - early || (phase_ps == 0 && early != 0 && level == words - early + 1),
              $sformatf(
              "TAPSTATUS %h with %0d of %0d words taken before edge c-2 at phase %0d ps",
              status,
              early,
              words,
              phase_ps
              ));
      end
    join
    check(result.setup_edge == setup_edge && result.complete_edge + 1 == first_edge, $sformatf(
          "CONTROL write set up at edge %0d and completed at %0d, planned %0d and %0d",
          result.setup_edge,
          result.complete_edge,
          setup_edge,
          first_edge - 1
          ));
    wait_tap_drained();
    expect_status("drained", 0, dropped, -1);
    env.settle();
    expect_replies(packets, SRC_TAP, start);
    control_write(32'h1, result);
  endtask

  task body();
    enf_apb_result result;
    enf_packet packets[$];
    enf_tap_status_t status;
    longint unsigned start;
    bit room;
    time periods[5] = '{20ns, 31_770ps, 73_310ps, 20_832ps, 20_832ps};
    env.tap.set_period(20ns);
    env.tap.reset();

    env.begin_case("TAPSTATUS while the TAP bridge owns the ring");
    write_reg(16'h00C, 32'h0);
    start = cycle_count;
    packets_of(5, packets);
    foreach (packets[p]) begin
      enf_words_t words = packet_words(packets[p]);
      foreach (words[i]) begin
        env.tap.push_word(words[i], i == words.size() - 1, room);
        check(room, "tap: no room with the TAP bridge owning the ring");
        expect_status("word taken at once", 0, 1'b0, i == words.size() - 1 ? -1 : 1);
      end
    end
    wait_tap_drained();
    env.settle();
    expect_replies(packets, SRC_TAP, start);
    write_reg(16'h00C, 32'h400);

    env.begin_case("TAPSTATUS while the FIFO fills to full and past it");
    start = cycle_count;
    control_write(32'h1, result);
    write_latency = result.complete_edge - result.setup_edge;
    packets.delete();
    packets_of(8, packets);
    fill(packets, 1'b1);
    env.tap.push_word(32'h3800_0000, 1'b0, room);
    check(!room, "tap: a ninth word found room");
    expect_status("ninth word dropped", 8, 1'b1);
    control_write(32'h0, result);
    wait_tap_drained();
    expect_status("drained after the drop", 0, 1'b1, -1);
    env.settle();
    expect_replies(packets, SRC_TAP, start);
    control_write(32'h1, result);

    env.begin_case("TAPSTATUS across a drain with the word-dropped bit set");
    drain_round(8, 3, env.clock_period / 2, 1'b1);
    env.tap.reset();
    expect_status("after Test-Logic-Reset", 0, 1'b0);

    // at 20.832 ns the TCK is eight clk periods, with its rising edges on rising and on falling
    // clk edges
    foreach (periods[setting]) begin
      string edges = "";
      if (setting == 3) edges = " on rising clk edges";
      if (setting == 4) edges = " on falling clk edges";
      env.begin_case($sformatf(
                     "TAPSTATUS across drains at a TCK of %0d ps%s", periods[setting], edges));
      env.tap.set_period(periods[setting]);
      for (int unsigned round = 0; round < rounds; round++) begin
        int unsigned words = round == 0 ? 8 : random_range(2, 8);
        int unsigned early = round == 1 ? 0 : round == 2 ? words : random_range(1, words - 1);
        longint unsigned phase = longint'(random_range(1, int'(env.clock_period) - 1));
        if (setting == 3) phase = 0;
        if (setting == 4) phase = env.clock_period / 2;
        drain_round(words, early, phase, 1'b0);
      end
    end
    control_write(32'h0, result);
    env.tap.set_period(20ns);

    // every level, reads inside a drain, and a transfer on edge c-2
    for (int unsigned level = 0; level <= 8; level++) begin
      check(env.tap_status.level_reads[level] != 0, $sformatf(
            "no TAPSTATUS read gave level %0d", level));
    end
    check(env.tap_status.reads_in_drain >= 5, $sformatf(
          "%0d TAPSTATUS reads inside a drain", env.tap_status.reads_in_drain));
    check(env.tap_status.reads_either != 0, "no transfer met edge c-2 of a TAPSTATUS read");
    check(env.tap_status.reads_unknown == 0, $sformatf(
          "%0d TAPSTATUS reads after an Update-DR of unknown outcome", env.tap_status.reads_unknown
          ));
    check(env.tap_status.drops_counted == 1, $sformatf(
          "%0d dropped words in the model", env.tap_status.drops_counted));
    tap_idle_checks("end");
    whole_state("end");
  endtask
endclass
