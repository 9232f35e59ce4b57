// all three ports at once, with random gaps, locks, release times and sink stalls
class enf_test_ports_random extends enf_test_ports;
  int unsigned rounds;
  int unsigned tp_packets;
  int unsigned tap_packets;
  int unsigned axis_packets;
  int unsigned locked_rounds;
  int unsigned stalled_packets;
  int unsigned starved_packets;
  bit          sink_held;
  bit          tap_busy;
  bit          stall_wanted;
  bit          discard_gap_wanted;
  int unsigned gapped_discards;
  int unsigned trst_resets;
  int unsigned tms_resets;

  function new(input enf_env env, input string name = "top_ports_random");
    super.new(env, name, PORTS_OWNERSHIP);
    if (!$value$plusargs("rounds=%d", rounds)) rounds = 12;
  endfunction

  function enf_packet any_packet(input bit ret);
    enf_words_t payload;
    int unsigned node = random_range(0, env.node_count - 1);
    case (random_range(0, 5))
      0: return env.make_packet(OP_CAPTURE, DEST_BROADCAST, 0, ret, payload);
      1: return env.status_packet(DEST_UNICAST, node, 0, 1'b0);
      2: return env.status_packet(DEST_CONTROLLER, 0, 0, 1'b0);
      3: return env.stream_packet(DEST_UNICAST, node, ret, random_range(1, 12));
      4: return env.cfg_packet(DEST_UNICAST, node, ret, legal_cfg(16'(random_range(0, 3))));
      default: begin
        payload.push_back(32'h0);
        return env.make_packet(OP_REPAIR, DEST_UNICAST, node, ret, payload);
      end
    endcase
  endfunction

  // two or three words a packet, because every TAP word takes 37 TCK periods
  function enf_packet short_packet();
    enf_words_t payload;
    if (random_range(0, 1) == 0) begin
      return env.make_packet(OP_CAPTURE, DEST_GROUP, random_range(0, 15), 1'b1, payload);
    end
    return repair_packet();
  endfunction

  function enf_packet repair_packet();
    enf_words_t payload = '{32'h0};
    return env.make_packet(OP_REPAIR, DEST_BROADCAST, 0, 1'b1, payload);
  endfunction

  task test_port_traffic(input int unsigned count);
    repeat (count) begin
      void'(env.send(any_packet(1'(random_range(0, 1))), random_range(0, 60)));
      tp_packets++;
    end
  endtask

  // The host keeps two words of room in the FIFO, so that no push can find it full. Packets are
  // cut at random with a TCK reset, after one of their words or after the last, while the TAP
  // bridge owns the ring or waits for it, and the last packet of a call that cut none is cut on
  // the ring after its header. The round that starves the egress credits sends its TAP packets
  // whole, so that no abort moves the ring away from its AXI4-Stream bursts. A reset after the
  // last push waits until the trailer has reached the ring, and a reset in mid-packet leaves at
  // least two words unsent, because the testbench takes a trailer at node 0 that follows every
  // word but the trailer for the host's own.
  task tap_traffic(input int unsigned count, input bit cuts);
    bit cut_done = !cuts;
    tap_busy = 1'b1;
    for (int unsigned packet = 0; packet < count; packet++) begin
      bit forced = !cut_done && packet == count - 1;
      bit cut = forced || cuts && random_range(0, 2) == 0;
      enf_words_t words = packet_words(forced ? repair_packet() : short_packet());
      int unsigned cut_after = words.size() < 3 || random_range(0, 3) == 0 ? words.size() :
          random_range(1, words.size() - 2);
      repeat (random_range(0, 300)) @(negedge env.vif.clk);
      foreach (words[i]) begin
        bit room;
        while (env.tap.sent_data.size() >= 6) @(negedge env.vif.clk);
        env.tap.push_word(words[i], i == words.size() - 1, room);
        check(room, $sformatf("tap: word %h found the FIFO full", words[i]));
        if (cut && i + 1 == cut_after) break;
      end
      if (cut) begin
        tap_cut(cut_after == words.size(), forced);
        cut_done = 1'b1;
      end
      tap_packets++;
    end
    tap_busy = 1'b0;
  endtask

  // A TCK reset soon after a push or after the words have reached the ring, so that it meets
  // the words in the FIFO, the packet on the ring or the release time. trst_n falls at a
  // random phase of clk, at times exactly at a rising edge. When the flag rises between two clk
  // edges and the test port is idle, a test-port packet is sampled from edge e+3, the first that
  // the test port can take after an abort. A forced cut comes once the words are on the ring,
  // between clk edges and with that packet.
  task tap_cut(input bit after_last, input bit forced);
    bit by_trst = random_range(0, 1) == 0;
    longint unsigned period = env.clock_period;
    longint unsigned at;
    longint unsigned since;
    longint unsigned edge_e;
    if (after_last || forced || random_range(0, 1) == 0) begin
      while (env.tap.sent_data.size() != 0) @(negedge env.vif.clk);
    end
    repeat (random_range(0, 12)) @(negedge env.vif.clk);
    @(posedge env.vif.clk);
    if (by_trst) begin
      at = $time + (random_range(0, 3) == 0 && !forced ? 0 : random_range(1, int'(period) - 1));
    end else begin
      at = $time + 6 * longint'(env.tap.half_period) + random_range(1, int'(period) - 1);
    end
    if (forced && (at - env.edge_reference_time) % period == 0) at++;
    since = at - env.edge_reference_time;
    edge_e = env.edge_reference + since / period + 1;
    fork
      if (by_trst) begin
        trst_pulse(random_range(1, 6), at);
        trst_resets++;
      end else begin
        tms_reset(at);
        tms_resets++;
      end
      if (since % period != 0 && !env.driver.busy() && (forced || random_range(0, 1) == 0)) begin
        while (cycle_count < edge_e + 2) begin
          @(posedge env.vif.clk);
          #1;
        end
        if (!env.driver.busy()) begin
          void'(env.send(env.status_packet(DEST_CONTROLLER, 0, 0, 1'b0)));
          tp_packets++;
        end
      end
    join
    tap_reset_done();
  endtask

  task axis_traffic(input int unsigned count, input bit starved);
    if (starved) credit_starved_stall();
    repeat (count) begin
      bit ret = stall_wanted || random_range(0, 3) != 0;
      repeat (random_range(0, 200)) @(negedge env.vif.clk);
      if (ret && stall_wanted) begin
        enf_packet packet = any_packet(1'b1);
        stall_wanted = 1'b0;
        stalled_packet(packet, random_range(1, packet_words(packet).size() - 1), 1'b0,
                       discard_gap_wanted ? random_range(45, 400) : 0);
      end else begin
        env.axis_in.push(packet_words(any_packet(ret)));
      end
      axis_packets++;
    end
  endtask

  // A returning packet stops after its first words for the whole stall limit, so the ingress
  // closes it with a trailer of its own. The rest follows from the cycle after the closure,
  // either with no gap or with one idle run that is longer than any release time and shorter
  // than the stall limit, so the port must keep the ring through it.
  task stalled_packet(input enf_packet packet, input int unsigned split, input bit starved,
                      input int unsigned gap = 0);
    enf_words_t words = packet_words(packet);
    enf_words_t rest;
    enf_words_t before_gap;
    int unsigned saved_gaps = env.axis_in.gap_percent;
    longint unsigned offer_edge;
    for (int unsigned i = split; i < words.size(); i++) rest.push_back(words[i]);
    words = words[0:split-1];
    env.axis_in.push(words, 1'b0);
    env.axis_in.wait_idle();
    offer_edge = env.axis_in.transfers[$].edge_number + env.model.ctx.stall_limit + 1;
    env.axis_in.gap_percent = 0;
    while (cycle_count + 2 < offer_edge) @(negedge env.vif.clk);
    #1;
    if (gap != 0) begin
      repeat (random_range(0, rest.size() - 1)) before_gap.push_back(rest.pop_front());
      env.axis_in.push(before_gap, 1'b0);
      env.axis_in.wait_idle();
      repeat (gap) @(negedge env.vif.clk);
      gapped_discards++;
    end
    env.axis_in.push(rest);
    if (starved) begin
      repeat (random_range(20, 80)) @(negedge env.vif.clk);
      env.axis_out.ready_forced = 1'b0;
      sink_held = 1'b0;
    end
    env.axis_in.wait_idle();
    env.axis_in.gap_percent = saved_gaps;
    stalled_packets++;
  endtask

  // With the sink held off, returning packets spend every credit but the one that the header of
  // a stalled packet takes, so its stall trailer has to wait for the sink.
  task credit_starved_stall();
    int unsigned credits = env.model.worlds[0].credits;
    int unsigned statuses = (credits - 1) / 19;
    int unsigned left = (credits - 1) % 19;
    enf_words_t payload;
    sink_held = 1'b1;
    env.axis_out.ready_value = 1'b0;
    env.axis_out.ready_forced = 1'b1;
    if (left == 1) begin
      statuses--;
      left += 19;
    end
    repeat (statuses) begin
      env.axis_in.push(packet_words(env.status_packet(DEST_UNICAST,
                                                      random_range(0, env.node_count - 1), 0, 1'b0)));
    end
    if (left % 2 == 1) begin
      payload.push_back(32'h0);
      env.axis_in.push(packet_words(env.make_packet(OP_REPAIR, DEST_BROADCAST, 0, 1'b1, payload)));
      left -= 3;
    end
    payload.delete();
    repeat (left / 2) begin
      env.axis_in.push(packet_words(env.make_packet(OP_CAPTURE, DEST_BROADCAST, 0, 1'b1, payload)));
    end
    stalled_packet(any_packet(1'b1), 1, 1'b1);
    starved_packets++;
    credit_starved_burst();
  endtask

  // More returning words than credits wait at a held sink, so that the words after it resumes
  // each wait for the cycle after a credit pulse.
  task credit_starved_burst();
    int unsigned credits = env.model.worlds[0].credits;
    int unsigned start = env.axis_in.transfers.size();
    int unsigned waited = 0;
    sink_held = 1'b1;
    env.axis_out.ready_value = 1'b0;
    env.axis_out.ready_forced = 1'b1;
    repeat (credits / 19 + 2) begin
      env.axis_in.push(packet_words(env.status_packet(DEST_UNICAST,
                                                      random_range(0, env.node_count - 1), 0, 1'b0)));
    end
    while (env.axis_in.transfers.size() - start < credits && waited < 4000) begin
      @(negedge env.vif.clk);
      waited++;
    end
    repeat (random_range(10, 60)) @(negedge env.vif.clk);
    env.axis_out.ready_forced = 1'b0;
    sink_held = 1'b0;
    env.axis_in.wait_idle();
  endtask

  task sink_traffic(input int unsigned cycles);
    repeat (cycles / 50) begin
      if (random_range(0, 9) == 0 && !sink_held) env.axis_out.stall(random_range(50, 400));
      env.axis_out.ready_percent = random_range(30, 100);
      repeat (50) @(negedge env.vif.clk);
    end
    env.axis_out.ready_percent = 100;
  endtask

  // Short test-port packets that the ring does not take: one refused by a lock to AXI4-Stream
  // at a ring with no owner, and one dropped under the first words of a controller frame from
  // AXI4-Stream. Its three words span frame word 2 or 5 wherever the first lands in words 1 to
  // 5, so that a dropped word meets a frame word that it would change.
  task dropped_test_port_words();
    enf_words_t  none;
    enf_words_t  action = '{32'h0};
    int unsigned start = env.axis_in.transfers.size();

    // past the longest release time the round writes
    repeat (50) @(negedge env.vif.clk);
    lock(1'b1, OWNER_AXIS);
    void'(env.send(env.make_packet(OP_CAPTURE, DEST_BROADCAST, 0, 1'b0, none), 2));
    env.driver.wait_idle();

    env.axis_in.gap_percent = 0;
    env.axis_in.push(packet_words(env.status_packet(DEST_CONTROLLER, 0, 0, 1'b0)));
    while (env.axis_in.transfers.size() == start) @(negedge env.vif.clk);
    void'(env.send(env.make_packet(OP_REPAIR, DEST_BROADCAST, 0, 1'b0, action), random_range(0, 3)));
    env.driver.wait_idle();
    env.axis_in.wait_idle();
    lock(1'b0, 0);
    env.settle();
  endtask

  task lock(input bit valid, input int unsigned owner);
    write_reg(16'h004, {29'h0, 2'(owner), valid});
  endtask

  task round(input int unsigned index);
    int unsigned release_choices[8] = '{0, 1, 2, 3, 5, 8, 16, 40};
    int unsigned lock_choice = random_range(0, 7);
    env.begin_case($sformatf("round %0d", index));
    write_reg(16'h008, release_choices[random_range(0, 7)]);
    env.axis_in.gap_percent = random_range(0, 50);
    env.axis_in.gap_longest = random_range(1, 12);
    if (lock_choice < 4) begin
      lock(1'b1, lock_choice);
      locked_rounds++;
    end
    stall_wanted = index % 2 == 0;
    discard_gap_wanted = index % 4 == 0;
    fork
      test_port_traffic(random_range(1, 4));
      tap_traffic(random_range(1, 2), index % 4 != 1);
      axis_traffic(random_range(2, 6), index % 4 == 1);
      sink_traffic(3000);
      begin
        repeat (random_range(200, 2500)) @(negedge env.vif.clk);
        if (random_range(0, 1) == 0) lock(1'b1, random_range(0, 3));
        repeat (random_range(50, 600)) @(negedge env.vif.clk);
        lock(1'b0, 0);
      end
      repeat (random_range(2, 5)) begin
        repeat (random_range(20, 700)) @(negedge env.vif.clk);
        write_reg(16'h008, release_choices[random_range(0, 7)]);
      end
    join
    env.driver.wait_idle();
    env.axis_in.wait_idle();
    wait_tap_drained();
    env.settle();
    dropped_test_port_words();

    // counters and owner of the round through the test port
    void'(env.send(env.status_packet(DEST_CONTROLLER, 0, 0, 1'b0), 2));
    env.settle();
  endtask

  task body();
    longint unsigned both;
    longint unsigned both_free;
    env.tap.set_period(20ns);
    env.tap.reset();
    for (int unsigned index = 0; index < rounds; index++) round(index);
    both = env.model.both_headers;
    both_free = env.model.both_headers_no_owner;
    $display("PORTS_RANDOM rounds=%0d locked=%0d test_port=%0d tap=%0d axis=%0d tap_words_timed=%0d both_headers=%0d both_headers_granted=%0d",
             rounds, locked_rounds, tp_packets, tap_packets, axis_packets,
             env.model.tap_words_timed, both, both_free);
    $display("PORTS_TAP_RESETS trst=%0d tms=%0d seen=%0d at_edge=%0d owned=%0d closed=%0d words_cut=%0d grants=%0d",
             trst_resets, tms_resets, env.model.tap_resets_seen, env.model.tap_resets_at_edge,
             env.model.tap_aborts_owned, env.model.tap_aborts_closed, env.model.tap_words_cut,
             env.model.tap_abort_grants);
    $display("PORTS_TIMING setting_decisions=%0d tap_words_exact=%0d stalled_packets=%0d made_trailer_credits=%0d starved_packets=%0d deferred_trailers=%0d credit_edge_decisions=%0d refused_words=%0d gapped_discards=%0d discard_held_cycles=%0d frame_order_decisions=%0d",
             env.model.setting_decisions, env.model.tap_words_exact, stalled_packets,
             env.model.made_trailer_credits, starved_packets, env.model.deferred_trailers,
             env.model.credit_edge_decisions, env.model.refused_words, gapped_discards,
             env.model.discard_held_cycles, env.model.frame_order_decisions);
    check(both != 0, "the TAP bridge and AXI4-Stream never presented a header in the same cycle");
    check(both_free != 0,
          "the TAP bridge and AXI4-Stream never met with a header each at a free ring");
    check(env.model.setting_decisions != 0,
          "no CONTROL or RELEASE_TIME write met a grant or release at its effect edge");
    check(env.model.tap_words_exact != 0, "no TAP bridge word was taken at its first offer edge");
    check(env.model.made_trailer_credits != 0,
          "no trailer that the ingress made for a returning AXI4-Stream packet spent a credit");
    check(env.model.deferred_trailers != 0, "no stall trailer had to wait for a credit");
    check(env.model.credit_edge_decisions != 0,
          "no AXI4-Stream word met a credit pulse in the cycle of its ready decision");
    check(env.model.refused_words != 0,
          "no test-port word was refused by the lock at a ring with no owner");
    check(env.model.discard_held_cycles != 0,
          "no idle run inside a discarded packet reached the release time");
    check(env.model.frame_order_decisions != 0,
          "no controller frame word met a dropped test-port word that changes it");
    check(env.model.tap_aborts_closed != 0, "no TCK reset closed a TAP packet on the ring");
    check(env.model.tap_abort_grants != 0,
          "no port was granted in the first cycle after the abort of a TCK reset");
    final_state("after the rounds");
  endtask

  // Each node-window read takes NODE_COUNT + 3 cycles, so past eight nodes only the registers of
  // the first, the last and two random nodes are read. The state dump still brings the status of
  // every node through the ring.
  task final_state(input string when);
    int unsigned chosen[$];
    if (env.node_count <= 8) begin
      whole_state(when);
      return;
    end
    chosen = '{0, env.node_count - 1, random_range(1, env.node_count - 2),
               random_range(1, env.node_count - 2)};
    env.settle();
    check_block_regs(when);
    foreach (chosen[i]) check_node_regs(chosen[i], when);
    check_array(when);
    env.begin_case({when, " state dump"});
    env.state_dump();
    env.settle();
  endtask
endclass
