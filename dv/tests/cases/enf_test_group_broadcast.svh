class enf_test_group_broadcast extends enf_test;
  enf_cfg_t configs[MaxNodeCount];

  function new(input enf_env env);
    super.new("top_group_broadcast", env);
  endfunction

  // summary frame whose words carry a filler that non-members must leave alone
  function enf_packet summary_packet(input enf_dest_mode_e mode, input int unsigned group);
    enf_words_t payload;
    payload.push_back(32'h0000_0000);
    for (int unsigned node = 0; node < env.node_count; node++) begin
      payload.push_back(32'hF111_0000 | node);
    end
    return env.make_packet(OP_STATUS, mode, group, 1'b1, payload);
  endfunction

  function void check_summary(input enf_out_packet out, input enf_dest_mode_e mode,
                              input int unsigned group, input string what);
    if (out == null) return;
    for (int unsigned node = 0; node < env.node_count; node++) begin
      bit member = mode == DEST_BROADCAST || configs[node].capture.groups[group];
      enf_word_t expected = member ? status_word(node, 1'b0, 1'b1, 1'b0) : 32'hF111_0000 | node;
      check(page_word(out, node + 1) == expected, $sformatf(
            "%s: node %0d summary word %h, expected %h",
            what,
            node,
            page_word(
                out, node + 1
            ),
            expected
            ));
    end
  endfunction

  function void check_pages(input enf_packet packets[$], input enf_tp_mark marks[$],
                            input string what);
    foreach (packets[node]) begin
      enf_out_packet out = returned(marks[node], packets[node], what);
      if (out == null) continue;
      check(page_word(out, 2) == configs[node][31:0] && page_word(out, 3
            ) == configs[node][63:32] && page_word(out, 4) == configs[node][95:64], $sformatf(
            "%s: node %0d stored configuration %h %h %h, expected %h",
            what,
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
            configs[node]
            ));
    end
  endfunction

  task read_pages(input string what);
    enf_packet  packets[$];
    enf_tp_mark marks  [$];
    for (int unsigned node = 0; node < env.node_count; node++) begin
      packets.push_back(env.status_packet(DEST_UNICAST, node, 0, 1'b0));
      marks.push_back(env.send(packets[node], 0));
    end
    env.settle();
    check_pages(packets, marks, what);
  endtask

  task body();
    enf_packet   packets[$];
    enf_tp_mark  marks  [$];
    int unsigned groups [$];

    // membership: every group has members and non-members
    env.begin_case("group membership");
    for (int unsigned node = 0; node < env.node_count; node++) begin
      logic [GroupCount-1:0] membership = 16'(random_word());
      membership[node%GroupCount] = 1'b1;
      membership[(node+1)%GroupCount] = 1'b0;
      configs[node] = legal_cfg(membership);
      void'(env.send(env.cfg_packet(DEST_UNICAST, node, 1'b0, configs[node]), 0));
    end
    env.driver.push_idle(4);

    env.begin_case("group summaries");
    for (int unsigned group = 0; group < GroupCount; group++) begin
      packets.push_back(summary_packet(DEST_GROUP, group));
      marks.push_back(env.send(packets[group], group % 2));
    end
    env.settle();
    for (int unsigned group = 0; group < GroupCount; group++) begin
      check_summary(returned(marks[group], packets[group], "group summary"), DEST_GROUP, group,
                    $sformatf("group %0d summary", group));
    end

    // group configuration reaches members only
    env.begin_case("group configuration");
    groups = '{3, 12, 0};
    foreach (groups[i]) begin
      enf_cfg_t cfg = legal_cfg(16'(random_word()) | (16'h1 << groups[i]));
      bit members[MaxNodeCount];
      for (int unsigned node = 0; node < env.node_count; node++) begin
        members[node] = configs[node].capture.groups[groups[i]];
      end
      void'(env.send(env.cfg_packet(DEST_GROUP, groups[i], 1'b1, cfg), 1));
      for (int unsigned node = 0; node < env.node_count; node++) begin
        if (members[node]) configs[node] = cfg;
      end
    end
    read_pages("after group configuration");

    // broadcast configuration and summary
    env.begin_case("broadcast configuration and summary");
    begin
      enf_cfg_t   cfg = legal_cfg(16'hA5C3);
      enf_packet  summary;
      enf_tp_mark mark;
      void'(env.send(env.cfg_packet(DEST_BROADCAST, 0, 1'b0, cfg), 0));
      for (int unsigned node = 0; node < env.node_count; node++) configs[node] = cfg;
      summary = summary_packet(DEST_BROADCAST, 0);
      mark = env.send(summary, 0);
      env.settle();
      check_summary(returned(mark, summary, "broadcast summary"), DEST_BROADCAST, 0,
                    "broadcast summary");
      summary = summary_packet(DEST_GROUP, 1);
      mark = env.send_gapped(summary, 20, 2);
      env.settle();
      check_summary(returned(mark, summary, "group summary"), DEST_GROUP, 1,
                    "group 1 summary after broadcast");
    end
    read_pages("after broadcast configuration");

    env.begin_case("state dump");
    env.state_dump();
  endtask
endclass
