class enf_test_source_routing extends enf_test;
  function new(input enf_env env);
    super.new("top_source_routing", env);
  endfunction

  task body();
    enf_packet packets[$];
    enf_tp_mark marks[$];
    enf_words_t no_payload;
    enf_words_t clear_errors;
    int unsigned node = env.node_count / 2;

    clear_errors.push_back(32'(CTRL_CLEAR_ERRORS));

    env.begin_case("test-port packets with and without the return flag");
    for (int unsigned ret = 0; ret < 2; ret++) begin
      packets.push_back(env.cfg_packet(DEST_UNICAST, node, ret[0], legal_cfg(16'h0101)));
      packets.push_back(env.cfg_packet(DEST_GROUP, 8, ret[0], legal_cfg(16'h0100)));
      packets.push_back(env.stream_packet(DEST_BROADCAST, 0, ret[0], 30));
      packets.push_back(env.stream_packet(DEST_UNICAST, env.node_count - 1, ret[0], 5));
      packets.push_back(env.make_packet(OP_CAPTURE, DEST_GROUP, 8, ret[0], no_payload));
      packets.push_back(env.make_packet(OP_CTRL, DEST_CONTROLLER, 0, ret[0], clear_errors));
    end
    packets.push_back(env.status_packet(DEST_UNICAST, node, 0, 1'b0));
    packets.push_back(env.status_packet(DEST_BROADCAST, 0, 0, 1'b0));
    packets.push_back(env.status_packet(DEST_GROUP, 8, 0, 1'b0));
    packets.push_back(env.status_packet(DEST_CONTROLLER, 0, 0, 1'b0));
    foreach (packets[i]) marks.push_back(env.send(packets[i], i % 3));
    env.settle();

    foreach (packets[i]) begin
      enf_word_t header = packets[i].header();
      if (packets[i].ret) begin
        enf_out_packet out = returned(marks[i], packets[i], "returned packet");
        if (packets[i].opcode != OP_STATUS) check_unchanged(out, packets[i], "returned packet");
      end else begin
        check(env.monitor.find_header(header, marks[i].sample_edge) == null, $sformatf(
              "packet %h without the return flag came out of the test port", header));
      end
    end

    other_ports(node);
    env.begin_case("state dump");
    env.state_dump();
  endtask

  // packets with and without the return flag from the TAP bridge and AXI4-Stream
  task other_ports(input int unsigned node);
    enf_packet packets[$];
    enf_words_t no_payload;
    enf_words_t clear_errors;
    longint unsigned start = cycle_count;
    bit room;
    clear_errors.push_back(32'(CTRL_CLEAR_ERRORS));
    for (int unsigned ret = 0; ret < 2; ret++) begin
      packets.push_back(env.cfg_packet(DEST_UNICAST, node, ret[0], legal_cfg(16'h0101)));
      packets.push_back(env.make_packet(OP_CAPTURE, DEST_GROUP, 8, ret[0], no_payload));
      packets.push_back(env.stream_packet(DEST_BROADCAST, 0, ret[0], 4));
      packets.push_back(env.make_packet(OP_CTRL, DEST_CONTROLLER, 0, ret[0], clear_errors));
    end
    if (env.enable_axis) begin
      env.begin_case("AXI4-Stream packets with and without the return flag");
      foreach (packets[i]) env.axis_in.push(packet_words(packets[i]));
      while (env.axis_in.busy()) @(negedge env.vif.clk);
      env.settle();
      foreach (packets[i]) begin
        enf_axis_packet out = env.axis_out.find_header(packets[i].header(), start);
        enf_words_t sent = packet_words(packets[i]);
        check(env.monitor.find_header(packets[i].header(), start) == null, $sformatf(
              "AXI4-Stream packet %h came out of the test port", packets[i].header()));
        if (packets[i].ret) begin
          check(out != null && out.words == sent, $sformatf(
                "AXI4-Stream packet %h did not return unchanged on axis_out", packets[i].header()));
        end else begin
          check(out == null, $sformatf(
                "AXI4-Stream packet %h without the return flag returned", packets[i].header()));
        end
      end
    end

    env.begin_case("TAP packets with and without the return flag");
    start = cycle_count;
    env.tap.set_period(20ns);
    env.tap.reset();
    foreach (packets[i]) begin
      enf_words_t words = packet_words(packets[i]);
      foreach (words[w]) begin
        env.tap.push_word(words[w], w == words.size() - 1, room);
        check(room, $sformatf("tap: word %0d of %h found the FIFO full", w, words[0]));
      end
    end
    while (env.tap.sent_data.size() != 0 && cycle_count - start < 400000) @(negedge env.vif.clk);
    env.settle();
    foreach (packets[i]) begin
      enf_out_packet out = env.monitor.find_header(packets[i].header(), start);
      check(env.axis_out.find_header(packets[i].header(), start) == null, $sformatf(
            "TAP packet %h came out of axis_out", packets[i].header()));
      if (packets[i].ret) begin
        check(out != null, $sformatf("TAP packet %h did not return", packets[i].header()));
        check_unchanged(out, packets[i], "TAP packet");
      end else begin
        check(out == null, $sformatf(
              "TAP packet %h without the return flag returned", packets[i].header()));
      end
    end
  endtask
endclass
