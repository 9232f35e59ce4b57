class enf_test_reset_traffic extends enf_test;
  function new(input enf_env env);
    super.new("top_reset_traffic", env);
  endfunction

  function void traffic(output enf_packet stream);
    for (int unsigned node = 0; node < env.node_count; node += 3) begin
      void'(env.send(
          env.cfg_packet(DEST_UNICAST, node, node % 2 == 0, legal_cfg(16'(random_word()))), 0
      ));
      void'(env.send(env.status_packet(DEST_UNICAST, node, 0, 1'b0), 0));
    end
    void'(env.send(env.status_packet(DEST_BROADCAST, 0, 0, 1'b0), 0));
    stream = env.stream_packet(DEST_BROADCAST, 0, 1'b1, 200);
  endfunction

  task body();
    enf_packet stream;
    enf_packet first;
    enf_packet summary;
    enf_packet control;
    enf_tp_mark first_mark;
    enf_tp_mark summary_mark;
    enf_tp_mark control_mark;
    enf_tp_cycle_t cycles[$];
    enf_tp_cycle_t leading[$];
    enf_tp_cycle_t trailing[$];
    enf_out_packet out;
    int unsigned target = env.node_count > 40 ? 40 : env.node_count - 1;

    // reset while packets are at the ingress, on the ring and at the egress
    env.begin_case("core reset under traffic");
    traffic(stream);
    stream.encode(cycles);
    foreach (cycles[i]) begin
      if (i < 90) leading.push_back(cycles[i]);
      else trailing.push_back(cycles[i]);
    end
    void'(env.driver.push_cycles(leading));
    env.driver.push_reset(1'b1);
    void'(env.driver.push_cycles(trailing));
    env.driver.push_idle(5);

    // The test port samples its first word at edge 7, edge 1 being the first edge that samples
    // rst_n high, and that word reaches every node while it is available. A lone header one edge
    // earlier must be ignored.
    env.begin_case("packet in the first cycle after reset");
    env.driver.push_reset(1'b0);
    env.driver.push_idle(5);
    void'(env.driver.push_word(make_header(OP_CAPTURE, DEST_BROADCAST, 0, 1'b1, 0)));
    summary = env.status_packet(DEST_BROADCAST, 0, 0, 1'b0);
    summary_mark = env.send(summary, 0);
    first = env.status_packet(DEST_UNICAST, target, 0, 1'b0);
    first_mark = env.send(first, 0);
    control = env.status_packet(DEST_CONTROLLER, 0, 0, 1'b0);
    control_mark = env.send(control, 0);
    env.settle();

    check(summary_mark.sample_edge == env.driver.reset_release_edge + 6, $sformatf(
          "first header sampled at edge %0d, rst_n first sampled high at edge %0d",
          summary_mark.sample_edge,
          env.driver.reset_release_edge
          ));
    out = returned(summary_mark, summary, "summary in the first cycle after reset");
    for (int unsigned node = 0; node < env.node_count; node++) begin
      check(page_word(out, node + 1) == status_word(node, 1'b0, 1'b0, 1'b0), $sformatf(
            "node %0d word in the first summary after reset %h", node, page_word(out, node + 1)));
    end
    out = returned(first_mark, first, "unicast status after reset");
    check(page_word(out, 1) == status_word(target, 1'b0, 1'b0, 1'b0), $sformatf(
          "node %0d status word after reset %h", target, page_word(out, 1)));
    check(page_word(out, 2) == '0 && page_word(out, 3) == '0 && page_word(out, 4) == '0, $sformatf(
          "node %0d configuration survived the core reset", target));
    out = returned(control_mark, control, "controller frame after reset");
    for (int unsigned index = 1; index <= 5; index++) begin
      enf_word_t expected = index == 4 ? 32'(OWNER_TEST_PORT) << 4 : '0;
      check(page_word(out, index) == expected, $sformatf(
            "controller word %0d after reset is %h, expected %h",
            index,
            page_word(
                out, index
            ),
            expected
            ));
    end
    check(page_word(out, 8) == (32'(env.node_count) | (32'(env.enable_axis) << 8)), $sformatf(
          "controller word 8 is %h", page_word(out, 8)));

    // a TCK reset alone leaves the core domain running
    env.begin_case("TCK reset under traffic");
    traffic(stream);
    void'(env.send(stream, 0));
    repeat (40) @(negedge env.vif.clk);
    env.tap_reset(6);
    env.settle();

    // traffic again, then reset state everywhere after a second reset
    env.begin_case("second reset and idle recovery");
    traffic(stream);
    void'(env.send(stream, 0));
    env.driver.push_idle(30);
    env.core_reset(3);
    env.driver.push_idle(20);

    env.begin_case("state dump after reset");
    env.state_dump();
  endtask
endclass
