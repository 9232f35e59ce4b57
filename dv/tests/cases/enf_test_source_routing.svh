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

    note(
        "AXI4-Stream and TAP sources: not testable yet, the AXI4-Stream port and the TAP bridge are not built and are tied inactive in the top");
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

    env.begin_case("state dump");
    env.state_dump();
  endtask
endclass
