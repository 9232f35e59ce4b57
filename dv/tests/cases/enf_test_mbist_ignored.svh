// STREAM and CAPTURE packets that an MBIST session makes the node ignore, with good and bad
// trailers or cut by a disable, and a later segment of an ignored pattern after the session
class enf_test_mbist_ignored extends enf_test_mbist_base;
  localparam int Node = 2;
  localparam int Gap = 40;
  localparam logic [WordWidth-1:0] Select = 32'h1;

  function new(input enf_env env, input string name = "top_mbist_ignored");
    super.new(name, env);
    trace_checks = 1'b1;
    poll_gap = 100;
    memory(Node, 0, 7, 1, 8);
  endfunction

  function logic [WordWidth-1:0] setup();
    return setup_word(1, 4'b0001, 1'b0, ALG_MARCH_C_MINUS);
  endfunction

  function enf_packet stream_segment(input bit first, input bit last, input int start_shift,
                                     input int shifts, input int load_index, input int unload_index,
                                     input bit bad = 1'b0);
    enf_words_t payload;
    enf_packet packet;
    enf_stream_prefix_t prefix = '0;
    prefix.first_segment = first;
    prefix.last_segment = last;
    prefix.load_valid = 1'b1;
    prefix.unload_valid = 1'b1;
    prefix.load_index = PatternIdWidth'(load_index);
    prefix.unload_index = PatternIdWidth'(unload_index);
    payload.push_back(prefix);
    payload.push_back(32'(start_shift));
    repeat (shifts * 4) payload.push_back(random_word());
    packet = env.make_packet(OP_STREAM, DEST_UNICAST, Node, 1'b0, payload);
    packet.bad_crc = bad;
    packet.finalize();
    return packet;
  endfunction

  function enf_packet capture_packet(input bit bad);
    enf_words_t none;
    enf_packet  packet = env.make_packet(OP_CAPTURE, DEST_UNICAST, Node, 1'b0, none);
    packet.bad_crc = bad;
    packet.finalize();
    return packet;
  endfunction

  // sample edge of word index of a sent packet, idle cycles inside the packet included
  task word_edge(input enf_tp_mark mark, input enf_packet packet, input int index,
                 output longint edge_number);
    while (!mark.driven) @(negedge env.vif.clk);
    edge_number = longint'(mark.sample_edge) + index;
    for (int i = 1; i <= index && i < packet.idle_before.size(); i++)
      edge_number += packet.idle_before[i];
  endtask

  // node STATUS through APB once word index has passed the node, within the gap after it. The
  // model has taken the same words by then, and every candidate world must agree.
  task status_after(input enf_tp_mark mark, input enf_packet packet, input int index,
                    input bit stream_error, input bit invalid, input string what);
    longint edge_number;
    enf_word_t data;
    bit slverr;
    word_edge(mark, packet, index, edge_number);
    while (longint'(cycle_count) < edge_number + Node + 6) @(negedge env.vif.clk);
    env.apb.read(enf_apb_driver::node_addr(Node, NodeRegStatus), data, slverr);
    check(longint'(cycle_count) < edge_number + Gap, $sformatf(
          "%s: STATUS read ended in cycle %0d, after the gap that follows edge %0d",
          what,
          cycle_count,
          edge_number
          ));
    check(!slverr && data[31:24] == StatusMarker, $sformatf(
          "%s: STATUS %h, error %0b", what, data, slverr));
    foreach (env.model.worlds[w]) begin
      enf_scan_node scan = env.model.worlds[w].scan[Node];
      check(data[21] == scan.stream_error && data[12] == (scan.invalid_count != 0), $sformatf(
            "%s: STATUS %h, the model has stream_error %0b and %0d invalid indices",
            what,
            data,
            scan.stream_error,
            scan.invalid_count
            ));
    end
    check(data[21] == stream_error && data[12] == invalid, $sformatf(
          "%s: STATUS %h, expected stream_error %0b and invalid_pattern %0b",
          what,
          data,
          stream_error,
          invalid
          ));
  endtask

  // results cleared, then a session that the packet meets
  task open_session(input string what);
    env.begin_case(what);
    action(Node, REPAIR_CLEAR_RESULTS);
    start_mbist(Node, Select, setup());
  endtask

  task close_session(input string what, input int invalid_count);
    wait_sessions(what);
    dump_state(1 << Node, what, 1'b1);
    check_trace(what);
    check(seen(Node, 0, 1) [21] && seen(Node, 1, 4) [3:0] == 4'(invalid_count), $sformatf(
          "%s: status %h, invalid count word %h, expected stream_error and %0d indices",
          what,
          seen(
              Node, 0, 1
          ),
          seen(
              Node, 1, 4
          ),
          invalid_count
          ));
  endtask

  // an ignored packet with a gap before word gap and a STATUS read in it, and optionally a second
  task ignored(input enf_packet packet, input int gap, input bit invalid, input string what,
               input int second_gap = -1, input bit second_invalid = 1'b0);
    enf_tp_mark mark;
    packet.set_idle_before(gap, Gap);
    if (second_gap > 0) packet.set_idle_before(second_gap, Gap);
    mark = env.send(packet, 2);
    status_after(mark, packet, gap - 1, 1'b1, invalid, $sformatf("%s, word %0d", what, gap - 1));
    if (second_gap > 0) begin
      status_after(mark, packet, second_gap - 1, 1'b1, second_invalid, $sformatf(
                   "%s, word %0d", what, second_gap - 1));
    end
  endtask

  // last operation of the node's memories, where its lanes stopped
  function longint last_operation();
    longint last = -1;
    for (int m = 0; m < int'(MemPerNode); m++) begin
      enf_sram_burst bursts[$];
      sram_trace.since(Node, m, trace_from, bursts);
      foreach (bursts[b]) if (bursts[b].last_cycle > last) last = bursts[b].last_cycle;
    end
    return last;
  endfunction

  // A CAPTURE header, a disable before its trailer, and the node enabled again. The disable
  // also stops the session.
  task capture_cut();
    string what = "capture cut by a disable";
    enf_packet packet = capture_packet(1'b0);
    enf_tp_cycle_t cycles[$];
    enf_tp_cycle_t header[$];
    enf_tp_cycle_t trailer[$];
    enf_tp_mark mark;
    longint stop;
    open_session(what);
    packet.encode(cycles);
    foreach (cycles[i]) begin
      if (i == 0) header.push_back(cycles[i]);
      else trailer.push_back(cycles[i]);
    end
    mark = env.driver.push_cycles(header);
    env.driver.push_idle(Gap);
    env.driver.push_enable(Node, 1'b0);
    env.driver.push_idle(Gap);
    void'(env.driver.push_cycles(trailer));
    env.driver.push_idle(20);
    env.driver.push_enable(Node, 1'b1);
    env.driver.push_idle(20);
    status_after(mark, packet, 0, 1'b1, 1'b0, {what, ", header"});
    open_sessions[Node] = 1'b0;
    env.settle();

    stop = stop_edge(Node);
    register_launches();
    schedule.stop(Node, stop);
    predict();
    dump_state(1 << Node, what, 1'b1);
    check_trace(what);
    check(last_operation() <= stop, $sformatf(
          "%s: the lanes operated in cycle %0d after the stop in cycle %0d",
          what,
          last_operation(),
          stop
          ));
    check(seen(Node, 0, 1) [21] && !seen(Node, 0, 1) [12] && seen(Node, 4, 1
          ) [12:9] == CMD_ERR_STOPPED, $sformatf(
          "%s: status %h, command error word %h, expected stream_error, no invalid index and a stop",
          what,
          seen(
              Node, 0, 1
          ),
          seen(
              Node, 4, 1
          )
          ));
  endtask

  // a scan configuration in force, so that the node reports what it ignores
  function void configure_node();
    enf_cfg_t cfg;
    cfg = legal_cfg(16'h0);
    cfg.slice.mode = SCAN_LOAD;
    cfg.slice.width = 4'd4;
    cfg.chain.chain_count = 7'd16;
    cfg.chain.div = 7'd4;
    cfg.chain.chain_length = 16'd4;
    void'(env.send(env.cfg_packet(DEST_UNICAST, Node, 1'b0, cfg), 2));
    env.driver.push_idle(40);
  endfunction

  task body();
    configure_node();

    // good and bad trailers
    open_session("stream with a good trailer");
    ignored(stream_segment(1'b1, 1'b1, 0, 4, 21, 20), 1, 1'b0, "stream with a good trailer", 2,
            1'b1);
    close_session("stream with a good trailer", 2);

    open_session("stream with a bad trailer");
    ignored(stream_segment(1'b1, 1'b1, 0, 4, 23, 22, 1'b1), 19, 1'b1, "stream with a bad trailer");
    close_session("stream with a bad trailer", 2);

    open_session("capture with a good trailer");
    ignored(capture_packet(1'b0), 1, 1'b0, "capture with a good trailer");
    close_session("capture with a good trailer", 0);

    open_session("capture with a bad trailer");
    ignored(capture_packet(1'b1), 1, 1'b0, "capture with a bad trailer");
    close_session("capture with a bad trailer", 0);

    // an ignored first segment does not become the pattern that failed last
    open_session("first segment in a session");
    ignored(stream_segment(1'b1, 1'b0, 0, 2, 31, 30), 2, 1'b1, "first segment in a session");
    close_session("first segment in a session", 2);
    env.begin_case("later segment after the session");
    void'(env.send(stream_segment(1'b0, 1'b1, 2, 2, 31, 30), 2));
    env.driver.push_idle(40);
    dump_state(1 << Node, "later segment after the session", 1'b1);
    check(seen(Node, 1, 4) [3:0] == 4'd4 && seen(Node, 1, 6) [11:0] == 12'd31 && seen(Node, 1, 6
          ) [27:16] == 12'd30, $sformatf(
          "later segment after the session: invalid count word %h, list %h %h, expected 31 and 30 twice",
          seen(
              Node, 1, 4
          ),
          seen(
              Node, 1, 5
          ),
          seen(
              Node, 1, 6
          )
          ));

    capture_cut();
  endtask
endclass
