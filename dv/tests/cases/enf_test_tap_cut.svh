// TAP packets that the stall limit cuts, with the rest of the packet discarded through its last
// word, and TAP packets with a bad header that wait in the FIFO while another port holds the ring
class enf_test_tap_cut extends enf_test_ports;
  localparam int unsigned StallCycles = 1500;

  int unsigned discarded_sent;

  function new(input enf_env env, input string name);
    super.new(env, name, PORTS_TAP_ROUTE);
  endfunction

  task push_words(input enf_words_t words, input int unsigned first, input int unsigned count);
    bit room;
    for (int unsigned i = first; i < first + count && i < words.size(); i++) begin
      env.tap.push_word(words[i], i == words.size() - 1, room);
      check(room, $sformatf("tap: word %0d of %h found no room", i, words[0]));
    end
  endtask

  task expect_level(input string when, input int unsigned level);
    enf_tap_status_t status;
    tap_status(status);
    check(
        int'(status.level) == level && status.empty == (level == 0) && !status.full &&
          !status.dropped && !status.core_reset,
        $sformatf("%s: TAPSTATUS %h, expected level %0d", when, status, level));
  endtask

  task idle_cycles(input int unsigned cycles);
    repeat (cycles) @(negedge env.vif.clk);
  endtask

  // the reply of a controller STATUS packet from the TAP bridge
  task tap_reply(input string when);
    enf_packet single[$];
    longint unsigned start = cycle_count;
    single.push_back(env.status_packet(DEST_CONTROLLER, 0, 0, 1'b0));
    tap_send(single[0]);
    wait_tap_drained();
    env.settle();
    expect_replies(single, SRC_TAP, start);
  endtask

  // A packet stops after some words for longer than the stall limit. The ingress closes it, and
  // the words that follow are discarded through the one with last set. A rest that waits for a
  // second stall limit is no longer discarded, and its first word is taken as a header.
  task stall_cut(input int unsigned sent, input bit late_rest, input bit read_inside);
    enf_packet   cut = env.stream_packet(DEST_UNICAST, 1, 1'b1, 8);
    enf_words_t  words = packet_words(cut);
    int unsigned rest = words.size() - sent;
    env.begin_case($sformatf(
                   "TAP packet cut after %0d of %0d words, rest %s",
                   sent,
                   words.size(),
                   late_rest ? "after a second stall" : "at once"
                   ));
    push_words(words, 0, sent);
    wait_tap_drained();
    idle_cycles(StallCycles + 100);
    expect_level("after the stall trailer", 0);
    if (late_rest) idle_cycles(StallCycles + 100);
    if (!late_rest) discarded_sent += rest;
    else if (header_error(words[sent], env.node_count) != ERR_NONE) discarded_sent += rest;
    if (read_inside && rest > 2) begin
      push_words(words, sent, 2);
      expect_level("inside the discarded rest", 0);
      push_words(words, sent + 2, rest - 2);
    end else begin
      push_words(words, sent, rest);
    end
    wait_tap_drained();
    expect_level("after the rest", 0);
    tap_reply("after the cut packet");
  endtask

  // The ring is held by the test port or AXI4-Stream, or the lock refuses the TAP bridge, when
  // a packet with a bad header comes after the TAP bridge has released the ring. Its words wait
  // in the FIFO, and the header is taken once the TAP bridge can be granted.
  task bad_header_waits(input int unsigned holder, input int unsigned bad_words);
    enf_words_t nop = '{32'h0};
    enf_packet after = env.make_packet(OP_CTRL, DEST_CONTROLLER, 0, 1'b1, nop);
    enf_words_t bad = packet_words(env.status_packet(DEST_UNICAST, 1, 0, 1'b0));
    enf_words_t words;
    enf_packet single[$];
    enf_apb_result result;
    longint unsigned start = cycle_count;
    string when = holder == 0 ? "the test port" : holder == 1 ? "AXI4-Stream" : "a lock";
    env.begin_case($sformatf("TAP header of %0d discarded words waits for %s", bad_words, when));
    bad[0][31:28] = 4'hB;
    for (int unsigned i = 0; i < bad_words; i++) words.push_back(bad[i]);
    case (holder)
      0: void'(env.send(env.stream_packet(DEST_BROADCAST, 0, 1'b0, 6000)));
      1: begin
        env.axis_in.gap_percent = 0;
        env.axis_in.push(packet_words(env.stream_packet(DEST_BROADCAST, 0, 1'b0, 6000)));
      end
      default: control_write(32'h7, result);
    endcase
    idle_cycles(40);
    push_words(words, 0, words.size());
    discarded_sent += words.size();
    expect_level("bad packet waiting", words.size());
    tap_send(after);
    expect_level("bad and good packets waiting", words.size() + 3);
    if (holder == 2) begin
      idle_cycles(100);
      control_write(32'h0, result);
    end
    env.driver.wait_idle();
    if (holder == 1) env.axis_in.wait_idle();
    wait_tap_drained(40000);
    env.settle();
    single.push_back(after);
    expect_replies(single, SRC_TAP, start);
    expect_level("drained", 0);
    env.axis_in.gap_percent = 20;
  endtask

  task body();
    env.tap.set_period(20ns);
    env.tap.reset();
    write_reg(16'h00C, 32'(StallCycles));
    if (name == "top_tap_stall") begin
      stall_cut(5, 1'b0, 1'b1);
      stall_cut(3, 1'b0, 1'b0);
      stall_cut(1, 1'b1, 1'b0);
      stall_cut(11, 1'b0, 1'b0);
      check(env.model.tap_stall_discards != 0, "no TAP word was discarded after a stall closure");
    end else begin
      for (int unsigned holder = 0; holder < 3; holder++) begin
        bad_header_waits(holder, 1);
        bad_header_waits(holder, 3);
      end
      check(env.model.tap_discard_grants_waited != 0, "no discarded TAP header waited for a grant");
    end
    $display("TAP_CUT discarded=%0d discard_grants=%0d waited=%0d stall_discards=%0d",
             env.model.tap_discards_taken, env.model.tap_discard_grants,
             env.model.tap_discard_grants_waited, env.model.tap_stall_discards);
    check(env.tap_discarded == discarded_sent, $sformatf(
          "%0d sent words taken off as discarded, the test counts %0d",
          env.tap_discarded,
          discarded_sent
          ));
    write_reg(16'h00C, 32'(StallLimitReset));
    tap_idle_checks("end");
    whole_state("end");
  endtask
endclass
