class enf_test_negative extends enf_test_random;
  function new(input enf_env env);
    super.new(env, "top_negative", 1'b0);
  endfunction

  task body();
    enf_packet bad_header;
    enf_packet glued;
    enf_packet resynced;
    enf_packet corrupted;
    enf_packet stalled;
    enf_packet control;
    enf_packet page;
    enf_tp_mark glued_mark;
    enf_tp_mark resynced_mark;
    enf_tp_mark bad_mark;
    enf_tp_mark stalled_mark;
    enf_tp_mark control_mark;
    enf_tp_mark page_mark;
    enf_packet follower;
    enf_tp_mark follower_mark;
    longint unsigned close_edge;
    enf_tp_cycle_t cycles[$];
    enf_tp_cycle_t head[$];
    enf_out_packet out;
    enf_word_t last_error;
    enf_word_t truncations;
    enf_cfg_t cfg = legal_cfg(16'h0);
    int unsigned node = env.node_count / 2 + 1;

    note(
        "ownership errors: not testable yet, they need a second owner and neither the TAP bridge nor the AXI4-Stream port is built");

    // header error, then a packet with no idle word between, then one after an idle word
    env.begin_case("header error and resynchronization");
    bad_header = env.status_packet(DEST_UNICAST, 1, 0, 1'b0);
    bad_header.reserved = 3'b010;
    bad_header.finalize();
    void'(env.send(bad_header, 0));
    glued = env.status_packet(DEST_UNICAST, 2, 0, 1'b0);
    glued_mark = env.send(glued, 0);
    resynced = env.status_packet(DEST_UNICAST, 3, 0, 1'b0);
    resynced_mark = env.send(resynced, 1);

    env.begin_case("bad crc");
    corrupted = env.cfg_packet(DEST_UNICAST, node, 1'b1, cfg);
    corrupted.bad_crc = 1'b1;
    corrupted.finalize();
    bad_mark = env.send(corrupted, 0);
    page = env.status_packet(DEST_UNICAST, node, 0, 1'b0);
    page_mark = env.send(page, 0);

    // the source stops after a few payload words and the stall limit closes the packet
    env.begin_case("stall truncation");
    stalled = env.stream_packet(DEST_BROADCAST, 0, 1'b1, 30);
    stalled.encode(cycles);
    foreach (cycles[i]) if (i < 12) head.push_back(cycles[i]);
    stalled_mark = env.driver.push_cycles(head);
    env.driver.push_idle(int'(StallLimitReset) + 40);
    control = env.status_packet(DEST_CONTROLLER, 0, 0, 1'b0);
    control_mark = env.send(control, 0);
    env.settle();

    check(env.monitor.find_header(glued.header(), 0) == null,
          "packet glued to a bad header was not discarded");
    void'(returned(resynced_mark, resynced, "packet after the idle word"));
    out = returned(bad_mark, corrupted, "bad crc packet");
    check(out != null && !out.crc_good, "bad crc packet returned without an inverted crc");
    out = returned(page_mark, page, "status after a bad crc configuration");
    check(page_word(out, 1) == status_word(node, 1'b0, 1'b0, 1'b0) && page_word(out, 2) == '0,
          $sformatf("configuration with a bad crc was applied at node %0d", node));
    // the bad trailer takes the slot of the idle cycle that completes the limit
    out = env.monitor.find_header(stalled.header(), stalled_mark.sample_edge);
    check(out != null, "stalled packet never returned");
    if (out != null) begin
      close_edge = stalled_mark.sample_edge + 11 + StallLimitReset;
      check(out.words.size() == 13 && !out.crc_good, $sformatf(
            "stalled packet returned %0d words, crc good %0b", out.words.size(), out.crc_good));
      check(out.trailer_edge == close_edge + env.node_count + 4, $sformatf(
            "stall trailer left at edge %0d, the limit was reached at input edge %0d",
            out.trailer_edge,
            close_edge
            ));
    end
    out = returned(control_mark, control, "controller frame");
    check(page_word(out, 1) == {16'd1, 16'd1}, $sformatf(
          "controller crc and header error counts %h", page_word(out, 1)));
    truncations = page_word(out, 2);
    check(truncations[15:0] == 16'd1, $sformatf("controller truncation count %h", truncations));
    last_error = page_word(out, 4);
    check(last_error[3:0] == 4'(ERR_STALL) && page_word(out, 5) == stalled.header(), $sformatf(
          "controller last error %h header %h", last_error, page_word(out, 5)));

    // The port has been idle for the whole limit when the packet is closed, so the word right
    // after it is checked as a header.
    env.begin_case("word at the stall limit boundary");
    cycles.delete();
    head.delete();
    stalled = env.stream_packet(DEST_BROADCAST, 0, 1'b0, 3);
    stalled.encode(cycles);
    foreach (cycles[i]) if (i < 5) head.push_back(cycles[i]);
    void'(env.driver.push_cycles(head));
    env.driver.push_idle(int'(StallLimitReset));
    void'(env.driver.push_word(32'hE000_0000));
    control = env.status_packet(DEST_CONTROLLER, 0, 0, 1'b0);
    control_mark = env.send(control, 3);
    env.settle();
    out = returned(control_mark, control, "controller frame after the boundary word");
    check(page_word(out, 1) == {16'd1, 16'd2}, $sformatf(
          "controller crc and header error counts after the boundary word %h", page_word(out, 1)));
    truncations = page_word(out, 2);
    check(truncations[15:0] == 16'd2, $sformatf(
          "controller truncation count after the boundary word %h", truncations));
    last_error = page_word(out, 4);
    check(last_error[3:0] == 4'(ERR_OPCODE) && page_word(out, 5) == 32'hE000_0000, $sformatf(
          "boundary word not checked as a header, last error %h header %h",
          last_error,
          page_word(
              out, 5
          )
          ));

    // a good packet right after the closing idle cycle
    env.begin_case("packet right after a stall close");
    cycles.delete();
    head.delete();
    stalled = env.stream_packet(DEST_UNICAST, 1, 1'b1, 6);
    stalled.encode(cycles);
    foreach (cycles[i]) if (i < 4) head.push_back(cycles[i]);
    stalled_mark = env.driver.push_cycles(head);
    env.driver.push_idle(int'(StallLimitReset));
    follower = env.cfg_packet(DEST_UNICAST, node, 1'b1, cfg);
    follower_mark = env.send(follower, 0);
    page = env.status_packet(DEST_UNICAST, node, 0, 1'b0);
    page_mark = env.send(page, 0);
    env.settle();
    out = env.monitor.find_header(stalled.header(), stalled_mark.sample_edge);
    check(
        out != null && out.words.size() == 5 && !out.crc_good &&
              out.trailer_edge == stalled_mark.sample_edge + 3 + StallLimitReset + env.node_count + 4,
        "stalled packet before the follower not closed in the limit slot");
    check_unchanged(returned(follower_mark, follower, "packet after a stall close"), follower,
                    "packet after a stall close");
    out = returned(page_mark, page, "status after the follower");
    check(page_word(out, 2) == cfg[31:0] && page_word(out, 3) == cfg[63:32] && page_word(out, 4
          ) == cfg[95:64], $sformatf(
          "configuration sent right after a stall close not in force at node %0d", node));

    run_stream();
  endtask
endclass
