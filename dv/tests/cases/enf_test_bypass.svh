class enf_test_bypass extends enf_test;
  bit powered_off[MaxNodeCount];
  bit disabled   [MaxNodeCount];

  function new(input enf_env env);
    super.new("top_bypass", env);
  endfunction

  function bit bypassed(input int unsigned node);
    return powered_off[node] || disabled[node];
  endfunction

  task body();
    int unsigned off_nodes[$] = '{2, 9, 30, 61, 63};
    int unsigned disabled_nodes[$] = '{5, 40, 0};
    enf_cfg_t cfg = legal_cfg(16'h0011);
    enf_cfg_t other = legal_cfg(16'h0022);
    enf_packet packets[$];
    enf_tp_mark marks[$];
    enf_packet summary;
    enf_packet group_summary;
    enf_tp_mark summary_mark;
    enf_tp_mark group_mark;
    enf_packet unicast[$];
    enf_tp_mark unicast_marks[$];
    int unsigned off_count = 0;
    enf_words_t no_payload;

    foreach (off_nodes[i]) if (off_nodes[i] < env.node_count) powered_off[off_nodes[i]] = 1'b1;
    foreach (disabled_nodes[i]) begin
      if (disabled_nodes[i] < env.node_count && !powered_off[disabled_nodes[i]]) begin
        disabled[disabled_nodes[i]] = 1'b1;
      end
    end

    env.begin_case("configuration before bypass");
    void'(env.send(env.cfg_packet(DEST_BROADCAST, 0, 1'b0, cfg), 0));
    env.driver.push_idle(env.node_count + 8);

    env.begin_case("nodes powered off and disabled");
    for (int unsigned node = 0; node < env.node_count; node++) begin
      if (powered_off[node]) begin
        env.driver.push_power(node, 1'b0);
        off_count++;
      end
      if (disabled[node]) env.driver.push_enable(node, 1'b0);
    end
    env.driver.push_idle(40);

    // forwarding through bypassed nodes
    env.begin_case("forwarding through bypassed nodes");
    packets.push_back(env.cfg_packet(DEST_BROADCAST, 0, 1'b1, other));
    packets.push_back(env.stream_packet(DEST_BROADCAST, 0, 1'b1, 120));
    packets.push_back(env.make_packet(OP_CAPTURE, DEST_BROADCAST, 0, 1'b1, no_payload));
    for (int unsigned node = 0; node < env.node_count; node++) begin
      if (bypassed(node)) packets.push_back(env.cfg_packet(DEST_UNICAST, node, 1'b1, cfg));
    end
    packets.push_back(env.stream_packet(DEST_UNICAST, env.node_count - 1, 1'b1, 40));
    foreach (packets[i]) marks.push_back(env.send_gapped(packets[i], 10, 2));

    summary = env.status_packet(DEST_BROADCAST, 0, 0, 1'b0);
    summary_mark = env.send(summary, 0);
    group_summary = env.status_packet(DEST_GROUP, 5, 0, 1'b0);
    group_mark = env.send(group_summary, 0);
    for (int unsigned node = 0; node < env.node_count; node++) begin
      unicast.push_back(env.status_packet(DEST_UNICAST, node, 0, 1'b0));
      unicast_marks.push_back(env.send(unicast[node], 0));
    end
    env.settle();

    foreach (packets[i]) begin
      check_unchanged(returned(marks[i], packets[i], "bypass forwarding"), packets[i],
                      "bypass forwarding");
    end
    begin
      enf_out_packet out = returned(summary_mark, summary, "summary with bypassed nodes");
      enf_out_packet group_out = returned(group_mark, group_summary, "group summary");
      for (int unsigned node = 0; node < env.node_count; node++) begin
        enf_word_t expected = bypassed(
            node
        ) ? unavailable_word(
            node, powered_off[node]
        ) : status_word(
            node, 1'b0, 1'b1, 1'b0
        );
        if (out != null) begin
          check(status_is(page_word(out, node + 1), expected), $sformatf(
                "summary word of node %0d is %h, expected %h",
                node,
                page_word(
                    out, node + 1
                ),
                expected
                ));
        end
        if (group_out != null && bypassed(node)) begin
          check(page_word(group_out, node + 1) == expected, $sformatf(
                "group summary word of bypassed node %0d is %h, expected %h",
                node,
                page_word(
                    group_out, node + 1
                ),
                expected
                ));
        end
      end
    end
    foreach (unicast[node]) begin
      enf_out_packet out = returned(unicast_marks[node], unicast[node], "unicast status");
      if (out == null || !bypassed(node)) continue;
      for (int unsigned index = 1; index <= PageWords; index++) begin
        check(page_word(out, index) == unavailable_word(node, powered_off[node]), $sformatf(
              "node %0d unavailable page word %0d is %h", node, index, page_word(out, index)));
      end
    end

    // back in service
    env.begin_case("nodes restored");
    for (int unsigned node = 0; node < env.node_count; node++) begin
      if (powered_off[node]) env.driver.push_power(node, 1'b1);
      if (disabled[node]) env.driver.push_enable(node, 1'b1);
    end
    env.driver.push_idle(40);
    unicast.delete();
    unicast_marks.delete();
    for (int unsigned node = 0; node < env.node_count; node++) begin
      unicast.push_back(env.status_packet(DEST_UNICAST, node, 0, 1'b0));
      unicast_marks.push_back(env.send(unicast[node], 0));
    end
    env.settle();
    foreach (unicast[node]) begin
      enf_out_packet out = returned(unicast_marks[node], unicast[node], "restored status");
      enf_cfg_t held = powered_off[node] ? '0 : (disabled[node] ? cfg : other);
      if (out == null) continue;
      check(status_is(
            page_word(out, 1), status_word(node, powered_off[node], !powered_off[node], 1'b0)),
            $sformatf("restored node %0d status word %h", node, page_word(out, 1)));
      check(page_word(out, 2) == held[31:0] && page_word(out, 3) == held[63:32] && page_word(out, 4
            ) == held[95:64], $sformatf(
            "restored node %0d configuration %h %h %h, expected %h",
            node,
            page_word(
                out, 2
            ),
            page_word(
                out, 3
            ),
            page_word(
                out, 4
            ),
            held
            ));
    end
    note($sformatf("bypass run with %0d nodes powered off", off_count));

    env.begin_case("state dump");
    env.state_dump();
  endtask
endclass
