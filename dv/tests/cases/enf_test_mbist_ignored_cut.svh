class enf_test_mbist_ignored_cut extends enf_test_mbist_ignored;
  function new(input enf_env env);
    super.new(env, "top_mbist_ignored_cut");
  endfunction

  // the first kept_words words reach the node in the session, then the node goes away and the
  // rest of the packet passes it. Both the disable and the power-off stop the session.
  task cut(input enf_packet packet, input int kept_words, input bit power_off,
           input logic [PatternIdWidth-1:0] appended[$], input string what);
    enf_tp_cycle_t cycles[$];
    enf_tp_cycle_t kept[$];
    enf_tp_cycle_t rest[$];
    enf_tp_mark mark;
    longint stop;
    enf_word_t status;
    enf_word_t lists;
    enf_word_t command;
    enf_word_t first_pair;

    open_session(what);
    packet.encode(cycles);
    foreach (cycles[i]) begin
      if (i < kept_words) kept.push_back(cycles[i]);
      else rest.push_back(cycles[i]);
    end
    mark = env.driver.push_cycles(kept);
    env.driver.push_idle(Gap);
    if (power_off) env.driver.push_power(Node, 1'b0);
    else env.driver.push_enable(Node, 1'b0);
    env.driver.push_idle(Gap);
    void'(env.driver.push_cycles(rest));
    env.driver.push_idle(20);
    if (power_off) env.driver.push_power(Node, 1'b1);
    else env.driver.push_enable(Node, 1'b1);
    env.driver.push_idle(20);
    status_after(mark, packet, kept_words - 1, 1'b1, appended.size() != 0, {what, ", before the cut"
                 });
    open_sessions[Node] = 1'b0;
    env.settle();

    stop = stop_edge(Node);
    register_launches();
    schedule.stop(Node, stop);
    predict();
    if (power_off) configure_node();
    dump_state(1 << Node, what, 1'b1);
    check_trace(what);
    check(last_operation() <= stop, $sformatf(
          "%s: the lanes operated in cycle %0d after the stop in cycle %0d",
          what,
          last_operation(),
          stop
          ));

    // a power-off clears what the ignored packet reported, a disable keeps it
    status = seen(Node, 0, 1);
    lists = seen(Node, 1, 4);
    command = seen(Node, 4, 1);
    first_pair = seen(Node, 1, 5);
    if (power_off) begin
      check(
          status[21] == 1'b0 && status[12] == 1'b0 && status[7] == 1'b1 && lists == '0 &&
              command == '0,
          $sformatf(
          "%s: status %h, list counts %h, MBIST state %h, expected results_lost and nothing else",
          what,
          status,
          lists,
          command
          ));
    end else begin
      check(
          status[21] && status[12] == (appended.size() != 0) &&
              lists[3:0] == 4'(appended.size()) && command[12:9] == CMD_ERR_STOPPED,
          $sformatf(
          "%s: status %h, list counts %h, MBIST state %h, expected stream_error, %0d invalid indices and a stop",
          what,
          status,
          lists,
          command,
          appended.size()
          ));
      if (appended.size() == 2) begin
        check(
            first_pair[11:0] == appended[0] && first_pair[27:16] == appended[1], $sformatf(
            "%s: invalid list %h, expected %0d and %0d", what, first_pair, appended[0], appended[1]
            ));
      end
    end
  endtask

  task body();
    logic [PatternIdWidth-1:0] none[$];
    configure_node();
    cut(stream_segment(1'b1, 1'b1, 0, 4, 41, 40), 1, 1'b0, none,
        "stream cut by a disable before its first prefix word");
    cut(stream_segment(1'b1, 1'b1, 0, 4, 43, 42), 2, 1'b0, '{43, 42},
        "stream cut by a disable after its first prefix word");
    cut(stream_segment(1'b1, 1'b1, 0, 4, 45, 44), 1, 1'b1, none,
        "stream cut by a power-off before its first prefix word");
    cut(stream_segment(1'b1, 1'b1, 0, 4, 47, 46), 2, 1'b1, '{47, 46},
        "stream cut by a power-off after its first prefix word");
    cut(capture_packet(1'b0), 1, 1'b1, none, "capture cut by a power-off");
  endtask
endclass
