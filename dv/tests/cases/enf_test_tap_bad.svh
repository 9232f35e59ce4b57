// TAP packets with bad headers among good ones, with TAPSTATUS read after them while the ingress
// discards them at once and while a lock holds them in the FIFO, and Update-DR edges of open
// outcome at the end of a core reset and at a full FIFO
class enf_test_tap_bad extends enf_test_tap_host;
  int unsigned     discarded_sent;
  longint unsigned write_latency;

  function new(input enf_env env);
    super.new(env, "top_tap_bad");
  endfunction

  // a packet that the header check refuses, of the given number of words with last on the final
  function enf_words_t bad_packet(input int unsigned words);
    enf_packet good = env.status_packet(DEST_UNICAST, random_range(0, env.node_count - 1), 0, 1'b0);
    enf_words_t result;
    enf_word_t header = good.header();
    int unsigned kind = random_range(0, 4);
    if (kind == 1 && env.node_count >= MaxNodeCount) kind = 0;
    case (kind)
      0: header[31:28] = 4'(random_range(8, 15));
      1: header[25:20] = 6'(random_range(env.node_count, 63));
      2: header[18:16] = 3'(random_range(1, 7));
      3: header[15:0] = header[15:0] + 16'(random_range(1, 3));
      default: header[19] = 1'b0;
    endcase
    check(header_error(header, env.node_count) != ERR_NONE, $sformatf(
          "header %h passes the header check", header));
    result.push_back(header);
    for (int unsigned i = 1; i < words; i++) result.push_back(random_word());
    return result;
  endfunction

  // a CTRL of three words or a CAPTURE of two, each with a reply
  function enf_packet good_packet(input int unsigned words);
    enf_words_t nop = '{32'h0};
    enf_words_t none;
    if (words == 3) return env.make_packet(OP_CTRL, DEST_CONTROLLER, 0, 1'b1, nop);
    return env.make_packet(OP_CAPTURE, DEST_GROUP, random_range(12, 15), 1'b1, none);
  endfunction

  task push_good(input enf_word_t data, input bit last);
    bit room;
    env.tap.push_word(data, last, room);
    check(room, $sformatf("tap: word %h found no room", data));
  endtask

  // the ingress discards these words, which the model takes off the sent list
  task push_discarded(input enf_word_t data, input bit last);
    push_good(data, last);
    discarded_sent++;
  endtask

  task expect_status(input string when, input int unsigned level);
    enf_tap_status_t status;
    tap_status(status);
    check(
        int'(status.level) == level && status.full == (level == 8) && status.empty == (level == 0)
          && !status.dropped && !status.core_reset,
        $sformatf("%s: TAPSTATUS %h, expected level %0d", when, status, level));
  endtask

  task control_write(input enf_word_t data, output enf_apb_result result,
                     input longint unsigned setup_edge = 0);
    if (setup_edge == 0) @(negedge env.vif.clk);
    super.control_write(data, result, setup_edge);
  endtask

  // good and bad packets back to back while the ingress takes every word at once, with a read
  // in the middle of a discard or after it, a given number of TCK periods after the last word
  task free_round(input int unsigned idle_periods);
    enf_packet packets[$];
    enf_words_t bad = bad_packet(random_range(1, 3));
    int unsigned read_after = random_range(1, bad.size());
    longint unsigned start = cycle_count;
    packets.push_back(good_packet(random_range(2, 3)));
    packets.push_back(good_packet(random_range(2, 3)));
    tap_send(packets[0]);
    foreach (bad[i]) begin
      push_discarded(bad[i], i == bad.size() - 1);
      if (i + 1 == read_after) begin
        env.tap.idle(idle_periods);
        expect_status(
            $sformatf(
            "%0d of %0d discarded words after %0d idle periods", i + 1, bad.size(), idle_periods),
            0);
      end
    end
    tap_send(packets[1]);
    wait_tap_drained();
    env.settle();
    expect_replies(packets, SRC_TAP, start);
  endtask

  // The lock holds a bad packet and good ones in the FIFO, with a read after every word, and is
  // cleared so that the early words transfer before edge c-2 of a read and the rest after it.
  // Edge c-2 comes phase_ps after the clk edge of the last early word.
  task held_round(input int unsigned order, input int unsigned early_choice,
                  input longint unsigned phase_ps);
    enf_packet packets[$];
    enf_words_t bad = bad_packet(random_range(1, 3));
    enf_apb_result result;
    enf_tap_status_t status;
    longint unsigned start = cycle_count;
    longint unsigned setup_edge;
    longint unsigned first_edge;
    longint unsigned read_start;
    longint unsigned half_period = longint'(env.tap.half_period);
    int unsigned count = 0;
    int unsigned words;
    int unsigned early;
    int level;

    // bad first, between two good packets, or last
    if (order != 0) packets.push_back(good_packet(random_range(2, 3)));
    if (order != 2) packets.push_back(good_packet(2));
    words = bad.size();
    foreach (packets[p]) words += packets[p].payload.size() + 2;
    for (int unsigned step = 0; step < 3; step++) begin
      bit is_bad = step == order;
      int unsigned good_index = step < order ? step : step - 1;
      enf_words_t list;
      if (is_bad) list = bad;
      else if (good_index < packets.size()) list = packet_words(packets[good_index]);
      else continue;
      foreach (list[i]) begin
        if (is_bad) push_discarded(list[i], i == list.size() - 1);
        else push_good(list[i], i == list.size() - 1);
        count++;
        expect_status($sformatf("held word %0d of %0d", count, words), count);
      end
    end
    check(count == words, $sformatf("%0d words pushed, %0d planned", count, words));

    early = early_choice > words ? words : early_choice;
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
              "TAPSTATUS %h with %0d of %0d words (%0d discarded, order %0d) taken before edge c-2 at phase %0d ps",
              status,
              early,
              words,
              bad.size(),
              order,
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
    env.settle();
    expect_status("drained", 0);
    expect_replies(packets, SRC_TAP, start);
    control_write(32'h1, result);
  endtask

  // One tck edge falls between the rise of rst_n and clk edge 2, and Update-DR comes at the
  // fourth edge from the rise, so the specification lets the word be ignored or pushed. The
  // lock holds the word, the next read decides, and Test-Logic-Reset empties the FIFO.
  task open_update(input longint unsigned edge_delay_ps, input bit bad_word);
    enf_words_t words = bad_word ? bad_packet(1) : packet_words(good_packet(2));
    enf_tap_status_t status;
    enf_apb_result result;
    logic [63:0] out;
    longint unsigned release_edge;
    int unsigned decided = env.tap_status.open_decided;
    int unsigned opened = env.tap_status.open_updates;
    bit tdo;
    env.begin_case($sformatf(
                   "Update-DR of %s word at tck edge 4 after rst_n, edge 1 %0d ps after clk edge 1",
                   bad_word ? "a bad" : "a good",
                   edge_delay_ps
                   ));
    env.tap.set_period(20ns);
    env.tap.reset();
    env.tap.select(TAP_IR_PACKET);
    host_idle();
    env.driver.wait_idle();
    env.core_reset(500);
    do begin
      @(negedge env.vif.clk);
      #1;
    end while (env.vif.rst_n);
    release_edge = cycle_count + 501;
    host_scan(1'b0, 33, {31'b0, 1'b1, words[0]}, 33, 0, 1'b1, out);
    check(out[32:0] == '0, $sformatf("PACKET capture %h in core reset", out[32:0]));
    check(!env.vif.rst_n && host_state == HOST_PAUSE_DR, $sformatf(
          "the scan in core reset ended in %s with rst_n %b", host_state.name(), env.vif.rst_n));

    fork
      begin
        // edge 1 of tck between clk edges 1 and 2, then Exit2-DR, Update-DR and its edge
        @(posedge env.vif.rst_n);
        @(posedge env.vif.clk);
        env.tap.vif.tms = 1'b0;
        #(edge_delay_ps);
        env.tap.vif.tck = 1'b1;
        #(env.tap.half_period);
        env.tap.vif.tck = 1'b0;
        host_steps("11");
        host_step(1'b0, 1'b0, tdo);
      end
      begin
        while (cycle_count < release_edge) @(negedge env.vif.clk);
        check(env.driver.reset_release_edge == release_edge, $sformatf(
              "core reset released at edge %0d, expected %0d",
              env.driver.reset_release_edge,
              release_edge
              ));
        regs.reset();
        env.model.ctx.stall_limit = StallLimitReset;
        env.model.ctx.release_time = ReleaseTimeReset;
        env.model.ctx.lock_valid = 1'b0;
        command_done_irq = 1'b1;
        command_error_irq = 1'b0;
        foreach (node_lost[k]) node_lost[k] = 1'b0;
        control_write(32'h1, result);
      end
    join
    check(host_state == HOST_RUN_TEST_IDLE, $sformatf("tap: %s after Update-DR", host_state.name()
          ));

    tap_status(status);
    check(
        status.level <= 1 && status.empty == (status.level == 0) && !status.full &&
          !status.dropped && !status.core_reset,
        $sformatf("TAPSTATUS %h after an Update-DR of open outcome", status));
    env.tap.idle(4);
    check(env.tap_status.open_updates == opened + 1, "the Update-DR outcome was not left open");
    check(env.tap_status.open_decided == decided + 1, "the read did not decide the open outcome");
    note($sformatf("open Update-DR %0d ps after clk edge 1: level %0d", edge_delay_ps, status.level
         ));
    expect_status("the decided outcome", status.level);

    env.tap.reset();
    expect_status("after Test-Logic-Reset", 0);
    @(negedge env.vif.clk);
    write_reg(16'h00C, 32'h0);
    control_write(32'h0, result);
    env.settle();
  endtask

  // Eight words of one discarded packet fill the FIFO under the lock, and the lock is cleared so
  // that the first of them transfers on edge u-2 of a ninth word's Update-DR, at a TCK of eight
  // clk periods with its edges on clk edges. The ninth word is pushed or dropped, and either way
  // the ingress discards it. A read after the packet ends decides by the word-dropped bit.
  task open_full();
    enf_words_t bad = bad_packet(10);
    enf_apb_result result;
    enf_tap_status_t status;
    logic [63:0] out;
    longint unsigned setup_edge;
    longint unsigned first_edge;
    longint unsigned scan_start;
    longint unsigned period = 8 * env.clock_period;
    int unsigned decided = env.tap_status.open_decided;
    int unsigned opened = env.tap_status.open_updates;
    env.begin_case("Update-DR of a ninth word with a transfer on its edge u-2");
    env.tap.set_period(period);
    control_write(32'h1, result);
    for (int unsigned i = 0; i < 8; i++) begin
      push_discarded(bad[i], 1'b0);
      expect_status($sformatf("held discarded word %0d", i + 1), i + 1);
    end
    env.tap.select(TAP_IR_PACKET);

    // the Update-DR edge is edge 37 of the scan, half a period after its start
    @(negedge env.vif.clk);
    setup_edge = cycle_count + 320;
    first_edge = setup_edge + write_latency + 1;
    scan_start = edge_time(first_edge) - period / 2 - 35 * period;
    fork
      control_write(32'h0, result, setup_edge);
      begin
        #(scan_start - $time);
        env.tap.dr_scan({31'b0, 1'b0, bad[8]}, 33, out);
        check(out[32:0] == '0, $sformatf("tap: PACKET captured %h with the FIFO full", out[32:0]));
      end
    join
    check(result.complete_edge + 1 == first_edge, $sformatf(
          "CONTROL write completed at %0d, planned %0d", result.complete_edge, first_edge - 1));
    push_discarded(bad[9], 1'b1);
    tap_status(status);
    env.tap.idle(4);
    check(env.tap_status.open_updates == opened + 1, "the ninth Update-DR was not left open");
    check(env.tap_status.open_decided == decided + 1, "the read did not decide the ninth word");
    check(status.level == 0 && status.empty && !status.core_reset, $sformatf(
          "TAPSTATUS %h after the discarded packet", status));
    note($sformatf("ninth word at a transfer on edge u-2: word-dropped %0b", status.dropped));
    env.tap.reset();
    expect_status("after Test-Logic-Reset", 0);
    env.tap.set_period(20ns);
  endtask

  task body();
    enf_apb_result result;
    time periods[3] = '{20ns, 31_770ps, 73_310ps};
    env.tap.set_period(20ns);
    env.tap.reset();
    write_reg(16'h00C, 32'h0);

    foreach (periods[setting]) begin
      env.begin_case($sformatf("bad TAP headers taken at once, TCK of %0d ps", periods[setting]));
      env.tap.set_period(periods[setting]);
      for (int unsigned round = 0; round < 4; round++) begin
        free_round(round == 0 ? 0 : random_range(1, 40));
      end
    end
    env.tap.set_period(20ns);

    env.begin_case("bad TAP headers held by the lock and drained");
    control_write(32'h1, result);
    write_latency = result.complete_edge - result.setup_edge;
    for (int unsigned round = 0; round < 12; round++) begin
      int unsigned order = round % 3;
      int unsigned early = round < 3 ? 0 : round < 6 ? 8 : random_range(1, 7);
      longint unsigned phase = longint'(random_range(1, int'(env.clock_period) - 1));
      held_round(order, early, phase);
    end

    // at 20.832 ns the TCK is eight clk periods, with its rising edges on rising clk edges
    env.begin_case("bad TAP headers drained with edge c-2 on a transfer");
    env.tap.set_period(20_832ps);
    for (int unsigned round = 0; round < 3; round++) held_round(round, random_range(1, 4), 0);
    open_full();
    control_write(32'h0, result);
    env.tap.set_period(20ns);

    open_update(longint'(env.clock_period) / 4, 1'b0);
    open_update(longint'(env.clock_period) * 3 / 4, 1'b1);

    check(env.tap_status.discards_counted == discarded_sent, $sformatf(
          "the model placed %0d discarded words, the test sent %0d",
          env.tap_status.discards_counted,
          discarded_sent
          ));
    check(env.tap_discarded == discarded_sent, $sformatf(
          "%0d sent words taken off as discarded, the test sent %0d",
          env.tap_discarded,
          discarded_sent
          ));
    check(env.tap_status.reads_after_discard >= 12, $sformatf(
          "%0d TAPSTATUS reads after a discarded word left", env.tap_status.reads_after_discard));
    check(env.tap_status.reads_discard_held >= 12, $sformatf(
          "%0d TAPSTATUS reads with a discarded word held", env.tap_status.reads_discard_held));
    check(env.tap_status.reads_in_drain >= 3, $sformatf(
          "%0d TAPSTATUS reads inside a drain", env.tap_status.reads_in_drain));
    check(env.tap_status.reads_either != 0, "no transfer met edge c-2 of a TAPSTATUS read");
    tap_idle_checks("end");
    whole_state("end");
  endtask
endclass
