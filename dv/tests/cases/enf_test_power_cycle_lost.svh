class enf_test_power_cycle_lost extends enf_test;
  function new(input enf_env env);
    super.new("top_power_cycle_lost", env);
  endfunction

  task body();
    int unsigned node = env.node_count > 24 ? 20 : env.node_count - 2;
    int unsigned position;
    enf_cfg_t cfg = legal_cfg(16'h0003);
    enf_packet stream;
    enf_packet summary;
    enf_packet late_summary;
    enf_packet page;
    enf_packet clear;
    enf_packet bad_clear;
    enf_tp_mark stream_mark;
    enf_tp_mark summary_mark;
    enf_tp_mark late_mark;
    enf_tp_mark page_mark;
    enf_tp_mark clear_mark;
    enf_tp_mark bad_mark;
    enf_out_packet out;

    env.begin_case("configuration");
    void'(env.send(env.cfg_packet(DEST_BROADCAST, 0, 1'b0, cfg), 0));
    env.driver.push_idle(8);

    // The power-off is first sampled while the summary header is past the node and the node's
    // own word has not reached it yet, so that word must carry the unavailable marker.
    env.begin_case("power off while a summary frame passes the node");
    summary = env.status_packet(DEST_BROADCAST, 0, 0, 1'b0);
    position = node + 1 + (node + 1) / 2;
    summary_mark = env.send_with_power(summary, position, node, 1'b0);
    env.driver.push_idle(30);
    env.driver.push_power(node, 1'b1);
    env.driver.push_idle(40);

    // The power-on is sampled after the header has passed the node, and the node is available
    // well before its own word arrives, so it writes the unavailable word as a bypassed node.
    env.begin_case("power on while a summary frame passes the node");
    env.driver.push_power(node, 1'b0);
    env.driver.push_idle(30);
    late_summary = env.status_packet(DEST_BROADCAST, 0, 0, 1'b0);
    late_mark = env.send_with_power(late_summary, position, node, 1'b1);
    env.driver.push_idle(40);

    env.begin_case("power off while a stream packet passes the node");
    stream = env.stream_packet(DEST_BROADCAST, 0, 1'b1, 150);
    stream_mark = env.send_with_power(stream, node + 60, node, 1'b0);
    env.driver.push_idle(30);
    env.driver.push_power(node, 1'b1);
    env.driver.push_idle(40);
    env.settle();

    out = returned(summary_mark, summary, "summary during power-off");
    if (out != null) begin
      check(page_word(out, node + 1) == unavailable_word(node, 1'b1), $sformatf(
            "word of node %0d in the summary during its power-off is %h",
            node,
            page_word(
                out, node + 1
            )
            ));
      check(status_is(page_word(out, node), status_word(node - 1, 1'b0, 1'b1, 1'b0)), $sformatf(
            "word of node %0d next to the powered-off node is %h", node - 1, page_word(out, node)));
    end
    out = returned(late_mark, late_summary, "summary during power-on");
    check(
        page_word(out, node + 1) == unavailable_word(node, 1'b1), $sformatf(
        "word of node %0d in the summary during its power-on is %h", node, page_word(out, node + 1)
        ));
    check_unchanged(returned(stream_mark, stream, "stream during power-off"), stream,
                    "stream during power-off");

    // lost results reported until a good clear
    env.begin_case("results lost reported");
    page = env.status_packet(DEST_UNICAST, node, 0, 1'b0);
    page_mark = env.send(page, 0);
    summary = env.status_packet(DEST_BROADCAST, 0, 0, 1'b0);
    summary_mark = env.send(summary, 0);
    bad_clear = env.status_packet(DEST_UNICAST, node, 0, 1'b1);
    bad_clear.bad_crc = 1'b1;
    bad_clear.finalize();
    bad_mark = env.send(bad_clear, 2);
    clear = env.status_packet(DEST_UNICAST, node, 0, 1'b1);
    clear_mark = env.send(clear, 2);
    env.settle();

    out = returned(page_mark, page, "status after power cycle");
    check(status_is(page_word(out, 1), status_word(node, 1'b1, 1'b0, 1'b0)), $sformatf(
          "node %0d status word after its power cycle %h", node, page_word(out, 1)));
    check(page_word(out, 2) == '0 && page_word(out, 3) == '0 && page_word(out, 4) == '0, $sformatf(
          "node %0d kept its configuration over a power cycle", node));
    out = returned(summary_mark, summary, "summary after power cycle");
    check(status_is(page_word(out, node + 1), status_word(node, 1'b1, 1'b0, 1'b0)), $sformatf(
          "node %0d summary word after its power cycle %h", node, page_word(out, node + 1)));
    out = returned(bad_mark, bad_clear, "clear with a bad crc");
    check(out != null && !out.crc_good, "clear with a bad crc did not return an inverted crc");
    check(status_is(page_word(out, 1), status_word(node, 1'b1, 1'b0, 1'b0)), $sformatf(
          "node %0d status word in the rejected clear %h", node, page_word(out, 1)));
    out = returned(clear_mark, clear, "clear");
    check(status_is(page_word(out, 1), status_word(node, 1'b1, 1'b0, 1'b0)), $sformatf(
          "node %0d status word in the clear frame %h", node, page_word(out, 1)));

    env.begin_case("results lost cleared");
    page = env.status_packet(DEST_UNICAST, node, 0, 1'b0);
    page_mark = env.send(page, 0);
    summary = env.status_packet(DEST_BROADCAST, 0, 0, 1'b0);
    summary_mark = env.send(summary, 0);
    env.settle();
    out = returned(page_mark, page, "status after clear");
    check(status_is(page_word(out, 1), status_word(node, 1'b0, 1'b0, 1'b0)), $sformatf(
          "node %0d status word after the clear %h", node, page_word(out, 1)));
    out = returned(summary_mark, summary, "summary after clear");
    for (int unsigned other = 0; other < env.node_count; other++) begin
      check(status_is(page_word(out, other + 1), status_word(other, 1'b0, other != node, 1'b0)),
            $sformatf("node %0d summary word after the clear %h", other, page_word(out, other + 1)
            ));
    end

    env.begin_case("state dump");
    env.state_dump();
  endtask
endclass
