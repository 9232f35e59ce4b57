// an accepted MBIST packet whose operations the SRAM trace must show
class enf_mbist_launch;
  logic [MaxNodeCount-1:0] nodes;
  logic [WordWidth-1:0] select;
  logic [WordWidth-1:0] setup;
  logic [WordWidth-1:0] elements[MarchElements];
  enf_tp_mark mark;
  enf_packet packet;
  bit predicted;
endclass

// memory test and repair through MBIST, REPAIR and STATUS packets
virtual class enf_test_mbist_base extends enf_test;
  logic [MaxNodeCount-1:0] open_sessions;
  enf_out_packet pages[int][int];
  int unsigned poll_gap;
  int unsigned poll_limit;
  logic [WordWidth-1:0] program_words[MarchElements];

  // operations at the memory ports against the scheduler and lanes of the specification
  bit trace_checks;
  enf_mem_schedule schedule;
  enf_mbist_launch launches[$];
  longint trace_from;
  longint cap_edge;
  longint start_tolerance;

  function new(input string name, input enf_env env);
    super.new(name, env);
    foreach (program_words[e]) program_words[e] = '0;
    open_sessions = '0;
    poll_gap = 1000;
    poll_limit = 400;
    schedule = new(env.node_count);
    trace_from = 0;
  endfunction

  // memories and faults
  function void memory(input int node, input int m, input int addr_bits, input int mux_log2,
                       input int width, input bit two_port = 1'b0);
    enf_mem_desc_t desc;
    desc.present = 1'b1;
    desc.two_port = two_port;
    desc.addr_bits = 4'(addr_bits);
    desc.column_mux_log2 = 2'(mux_log2);
    desc.data_width_minus_one = 6'(width - 1);
    sram_setup.describe(node, m, desc);
  endfunction

  function void fault(input int node, input int m, input enf_sram_fault_e kind, input int row,
                      input int column);
    sram_setup.add_fault(node, m, kind, row, column);
  endfunction

  // cell of data bit d at an address, as the specification maps it
  function void fault_at(input int node, input int m, input enf_sram_fault_e kind,
                         input int address, input int bit_index);
    enf_mem_desc_t desc = sram_setup.desc_of(node, m);
    int mux = desc.column_mux_log2;
    fault(node, m, kind, address >> mux, (bit_index << mux) | (address & ((1 << mux) - 1)));
  endfunction

  // packets
  function logic [WordWidth-1:0] setup_word(input int lanes, input int backgrounds,
                                            input bit fast_column, input int algorithm,
                                            input int elements = 0);
    logic [WordWidth-1:0] word = '0;
    word[2:0] = 3'(lanes);
    word[7:4] = 4'(backgrounds);
    word[8] = fast_column;
    word[11:9] = 3'(algorithm);
    word[15:12] = 4'(elements);
    return word;
  endfunction

  function logic [WordWidth-1:0] element_word(input int direction, input int ops[$]);
    logic [WordWidth-1:0] word = '0;
    word[1:0] = 2'(direction);
    word[3:2] = 2'(ops.size() - 1);
    foreach (ops[o]) word[4+3*o+:3] = 3'(ops[o]);
    return word;
  endfunction

  function enf_packet mbist_packet(input enf_dest_mode_e mode, input int dest,
                                   input logic [WordWidth-1:0] select,
                                   input logic [WordWidth-1:0] setup);
    enf_words_t payload;
    payload.push_back(select);
    payload.push_back(setup);
    foreach (program_words[e]) payload.push_back(program_words[e]);
    return env.make_packet(OP_MBIST, mode, dest, 1'b0, payload);
  endfunction

  function enf_packet repair_packet(input enf_dest_mode_e mode, input int dest,
                                    input logic [WordWidth-1:0] word);
    enf_words_t payload;
    payload.push_back(word);
    return env.make_packet(OP_REPAIR, mode, dest, 1'b0, payload);
  endfunction

  function void start_mbist(input int node, input logic [WordWidth-1:0] select,
                            input logic [WordWidth-1:0] setup);
    launch(1 << node, DEST_UNICAST, node, select, setup);
    open_sessions[node] = 1'b1;
  endfunction

  // an MBIST packet that the test expects the nodes to accept
  function void launch(input logic [MaxNodeCount-1:0] nodes, input enf_dest_mode_e mode,
                       input int dest, input logic [WordWidth-1:0] select,
                       input logic [WordWidth-1:0] setup);
    enf_mbist_launch item = new();
    item.nodes = nodes;
    item.select = select;
    item.setup = setup;
    item.elements = program_words;
    item.packet = mbist_packet(mode, dest, select, setup);
    item.mark = env.send(item.packet, 2);
    launches.push_back(item);
  endfunction

  // trailer edge of a launch, once the driver has sent it
  task automatic trailer_edge(input enf_mbist_launch item, output longint edge_number);
    enf_words_t words = packet_words(item.packet);
    while (!item.mark.driven) @(negedge env.vif.clk);
    edge_number = longint'(item.mark.sample_edge) + longint'(words.size()) - 1;
    while (cycle_count < edge_number) @(negedge env.vif.clk);
    check(env.driver.sampled.exists(edge_number) && env.driver.sampled[edge_number] == words[$],
          $sformatf("MBIST trailer %h was not sampled at edge %0d", words[$], edge_number));
  endtask

  // selected memories with a valid descriptor and the operations of each test
  function void session_memories(input int node, input enf_mbist_launch item,
                                 ref int unsigned memories[$], ref longint lengths[$]);
    enf_march_element_t march[$];
    longint per_word = 0;
    march_elements(item.setup, item.elements, march);
    foreach (march[e]) per_word += march[e].ops.size();
    per_word *= $countones(item.setup[7:4]);
    memories.delete();
    lengths.delete();
    for (int m = 0; m < int'(MemPerNode); m++) begin
      enf_sram_array array = env.model.ctx.mem.array(node, m);
      if (!item.select[m] || !array.valid) continue;
      memories.push_back(m);
      lengths.push_back(per_word * array.words);
    end
  endfunction

  // The request rises two cycles after the trailer that node k takes in the cycle before its
  // hop register, which is edge t+k+2 for a trailer sampled at edge t.
  task predict();
    register_launches();
    schedule.run();
  endtask

  // The cycle in which the engine of a node first sees its last disable or power-off, taken from
  // the stimulus. The engine sees a disable in the cycle in which the node first samples it, and
  // a power-off one cycle before the partition is held in reset.
  function longint stop_edge(input int node);
    longint edge_number = -1;
    foreach (env.model.ctx.node_events[node].ids[i]) begin
      int id = env.model.ctx.node_events[node].ids[i];
      if (!env.model.ctx.events[id].value) edge_number = env.model.ctx.events[id].sampled;
    end
    return edge_number;
  endfunction

  // a page word that the model knows in full, seen in the last dump
  function void expect_model_word(input int node, input int page, input int index,
                                  input string what);
    enf_mem_node state = mem(node);
    enf_word_t   care = state.page_care(page, index, longint'(cycle_count) + node + 2);
    check(care == '1 && seen(node, page, index) == state.page_word(page, index), $sformatf(
          "%s: node %0d page %0d word %0d is %h, the model %h (care %h)",
          what,
          node,
          page,
          index,
          seen(
              node, page, index
          ),
          state.page_word(
              page, index
          ),
          care
          ));
  endfunction

  task register_launches();
    foreach (launches[i]) begin
      longint edge_number;
      if (launches[i].predicted) continue;
      trailer_edge(launches[i], edge_number);
      for (int k = 0; k < int'(env.node_count); k++) begin
        int unsigned memories[$];
        longint lengths[$];
        if (!launches[i].nodes[k]) continue;
        session_memories(k, launches[i], memories, lengths);
        if (memories.size() == 0) continue;
        schedule.request(k, edge_number + k + 3, launches[i].setup[2:0], memories, lengths);
      end
      launches[i].predicted = 1'b1;
    end
  endtask

  // Every memory of a launch shows one burst of its whole test from the predicted cycle, and no
  // other memory of those nodes is touched. The memories under test never exceed the cap.
  task check_trace(input string what);
    int mismatches = 0;
    int delta[longint];
    int running = 0;
    int unsigned peak = 0;
    int unsigned cap_high = 0;
    longint first_burst;
    logic [MaxNodeCount-1:0] nodes = '0;
    bit expected[int];
    if (!trace_checks) return;
    predict();
    foreach (launches[i]) nodes |= launches[i].nodes;
    foreach (launches[i]) begin
      enf_march_element_t march[$];
      march_elements(launches[i].setup, launches[i].elements, march);
      for (int k = 0; k < int'(env.node_count); k++) begin
        int unsigned memories[$];
        longint lengths[$];
        if (!launches[i].nodes[k]) continue;
        session_memories(k, launches[i], memories, lengths);
        foreach (memories[j]) begin
          int unsigned m = memories[j];
          enf_sram_burst bursts[$];
          longint expected_first = 0;
          longint expected_count = 0;
          longint unsigned expected_hash;
          longint offset = 0;
          bit good;
          expected[enf_sram_setup::key(k, m)] = 1'b1;

          // a node stopped before its grant tests nothing
          if (schedule.grant_cycle.exists(k)) begin
            expected_first = schedule.first_operation(k, m);
            expected_count = lengths[j];
          end

          // a stopped lane issues the operations up to the cycle in which its engine saw the stop
          if (schedule.stop_cycle.exists(k)) begin
            longint left = schedule.stop_cycle[k] - expected_first + 1;
            if (left < 0) left = 0;
            if (left < expected_count) expected_count = left;
          end
          expected_hash =
              env.model.ctx.mem.prefix_hash(k, m, launches[i].setup, march, expected_count);
          sram_trace.since(k, m, trace_from, bursts);
          if (bursts.size() == 1) offset = bursts[0].first_cycle - expected_first;
          if (expected_count == 0) good = bursts.size() == 0;
          else
            good = bursts.size() == 1 && offset <= start_tolerance && -offset <= start_tolerance &&
              bursts[0].count == expected_count && bursts[0].hash == expected_hash;
          if (!good) begin
            mismatches++;
            if (mismatches <= 12) begin
              check(1'b0, $sformatf(
                    "%s: node %0d memory %0d: %0d bursts, first from cycle %0d with %0d operations%s, expected one from cycle %0d with %0d",
                    what,
                    k,
                    m,
                    bursts.size(),
                    bursts.size() != 0 ? bursts[0].first_cycle : -1,
                    bursts.size() != 0 ? bursts[0].count : 0,
                    bursts.size() != 0 && bursts[0].hash != expected_hash ? " of other content" : "",
                    expected_first,
                    expected_count
                    ));
            end
          end
        end
      end
    end
    check(mismatches == 0, $sformatf("%s: %0d memories off the predicted schedule", what, mismatches
          ));
    if (mismatches != 0 || $test$plusargs("mbist_show_schedule")) show_schedule(what);

    // the cap, from the bursts alone
    for (int k = 0; k < int'(env.node_count); k++) begin
      for (int m = 0; m < int'(MemPerNode); m++) begin
        enf_sram_burst bursts[$];
        sram_trace.since(k, m, trace_from, bursts);
        if (bursts.size() != 0 && !expected.exists(enf_sram_setup::key(k, m))) begin
          check(1'b0, $sformatf("%s: node %0d memory %0d tested outside the sessions", what, k, m));
        end
        foreach (bursts[b]) begin
          delta[bursts[b].first_cycle]++;
          delta[bursts[b].last_cycle+1]--;
        end
      end
    end
    foreach (delta[cycle]) begin
      running += delta[cycle];
      if (running > int'(peak)) peak = running;
    end
    // the highest cap in force while the bursts ran, since a lowered cap takes no grant back
    if (delta.first(first_burst)) begin
      cap_high = schedule.cap_at(first_burst);
      foreach (schedule.cap_from[cycle]) begin
        if (cycle > first_burst && schedule.cap_from[cycle] > cap_high)
          cap_high = schedule.cap_from[cycle];
      end
    end
    check(peak <= cap_high, $sformatf(
          "%s: %0d memories under test at once, above the cap of %0d", what, peak, cap_high));
    note($sformatf("%s: %0d memories at once at most, cap %0d", what, peak, cap_high));
    launches.delete();
    trace_from = longint'(cycle_count);
  endtask

  function void show_schedule(input string what);
    foreach (schedule.request_cycle[k]) begin
      if (!schedule.grant_cycle.exists(k)) continue;
      note($sformatf(
           "%s: node %0d requests %0d lanes in cycle %0d, granted %0d in cycle %0d, lanes from %0d, request falls in %0d",
           what,
           k,
           schedule.requested[k],
           schedule.request_cycle[k],
           schedule.granted[k],
           schedule.grant_cycle[k],
           schedule.lane_start[k],
           schedule.fall_cycle[k]
           ));
    end
  endfunction

  // BIST_CAP through APB, in force for the scheduler from the cycle in which the write completes
  task set_cap(input int unsigned cap);
    enf_apb_result result;
    env.apb.transfer(1'b1, 16'h0050, 32'(cap), result);
    check(result.completed && !result.slverr, "BIST_CAP write");
    cap_edge = longint'(result.complete_edge);
    schedule.set_cap(cap_edge, cap);
    env.model.ctx.mem.set_cap(cap_edge, cap);
  endtask

  function void action(input int node, input int code);
    void'(env.send(repair_packet(DEST_UNICAST, node, 32'(code)), 2));
    env.driver.push_idle(40);
  endfunction

  // Polls the summary frame until every started session shows its end, and then tells the
  // model, whose pages are free while a session runs.
  task wait_sessions(input string what);
    if ($test$plusargs("mbist_peek")) begin
      logic [MaxNodeCount-1:0] peek = open_sessions;
      env.driver.push_idle(200);
      dump_state(peek, {what, ": peek"});
      foreach (pages[k, page]) begin
        if (page == 4 || page == 0) begin
          string text = "";
          for (int i = 1; i <= 6; i++) text = {text, $sformatf(" %h", seen(k, page, i))};
          note($sformatf("peek node %0d page %0d:%s", k, page, text));
        end
      end
    end
    for (int poll = 0; poll < int'(poll_limit) && open_sessions != '0; poll++) begin
      logic [MaxNodeCount-1:0] ended;
      enf_packet frame = env.status_packet(DEST_BROADCAST, 0, 0, 1'b0);
      enf_tp_mark mark = env.send(frame, 2);
      enf_out_packet out;
      env.settle();
      out = returned(mark, frame, {what, ": session poll"});
      if (out == null) break;
      ended = '0;
      for (int k = 0; k < int'(env.node_count); k++) begin
        enf_word_t word = page_word(out, k + 1);
        if (!open_sessions[k]) continue;
        if (word[31:24] == StatusMarker && !word[16] && word[17]) ended[k] = 1'b1;
      end
      env.model.mem_sessions_end(ended);
      open_sessions &= ~ended;
      if (open_sessions != '0 && poll % 20 == 19) begin
        string text = "";
        for (int k = 0; k < int'(env.node_count); k++) begin
          if (open_sessions[k]) text = {text, $sformatf(" node %0d %h", k, page_word(out, k + 1))};
        end
        note($sformatf("%s: still waiting for%s", what, text));
      end
      if (open_sessions != '0) env.driver.push_idle(poll_gap);
    end
    check(open_sessions == '0, $sformatf("%s: sessions of nodes %h never ended", what, open_sessions
          ));
    open_sessions = '0;
  endtask

  // Pages 0 and 4 to 15 of the nodes and the summary frame, each word compared with the model by
  // the scoreboard. The controller frame carries no memory state, so it is left out.
  task dump_state(input logic [MaxNodeCount-1:0] nodes, input string what,
                  input bit scan_pages = 1'b0);
    enf_packet  packets[int][int];
    enf_tp_mark marks  [int][int];
    env.begin_case({what, ": state"});
    pages.delete();
    for (int k = 0; k < int'(env.node_count); k++) begin
      if (!nodes[k]) continue;
      for (int page = 0; page < 16; page++) begin
        if (page >= 1 && page <= 3 && !scan_pages) continue;
        packets[k][page] = env.status_packet(DEST_UNICAST, k, page, 1'b0);
        marks[k][page]   = env.send(packets[k][page], 1);
      end
    end
    void'(env.send(env.status_packet(DEST_BROADCAST, 0, 0, 1'b0), 1));
    env.settle();
    foreach (packets[k, page]) begin
      pages[k][page] = returned(marks[k][page], packets[k][page],
                                $sformatf("%s: node %0d page %0d", what, k, page));
    end
    if ($test$plusargs("mbist_show_log")) begin
      foreach (packets[k]) begin
        show_log(k);
        for (int i = 1; i <= 16; i++)
        note($sformatf("seen log node %0d word %0d: %h %h", k, i, seen(k, 5, i), seen(k, 6, i)));
      end
    end
  endtask

  function void show_log(input int node);
    enf_mem_node state = mem(node);
    foreach (state.log_entries[i]) begin
      note($sformatf(
           "model log node %0d entry %0d: %h %h",
           node,
           i,
           state.log_word_of(
               state.log_entries[i], 1'b0
           ),
           state.log_word_of(
               state.log_entries[i], 1'b1
           )
           ));
    end
  endfunction

  function enf_word_t seen(input int node, input int page, input int index);
    if (!pages.exists(node) || !pages[node].exists(page)) return 'x;
    return page_word(pages[node][page], index);
  endfunction

  function enf_mem_node mem(input int node);
    return env.model.mem_node(node);
  endfunction

  // the log of a session whose lanes interleave: each memory's entries in its own order,
  // and later records of a memory dropped before earlier ones
  function void check_unordered_log(input int node, input string what);
    enf_mem_node state = mem(node);
    int next[int];
    int count = int'(seen(node, 4, 5) & 32'h1F);
    check(count == state.log_entries.size(), $sformatf(
          "%s: node %0d log count %0d, expected %0d", what, node, count, state.log_entries.size()));
    foreach (state.last_session[i]) next[state.last_session[i].memory] = 0;
    for (int entry = int'(state.log_fixed); entry < count && entry < MemLogDepth; entry++) begin
      enf_word_t first = seen(node, 5 + entry / 8, 2 * (entry % 8) + 1);
      enf_word_t second = seen(node, 5 + entry / 8, 2 * (entry % 8) + 2);
      int m = int'(first[13:9]);
      bit found = 1'b0;
      foreach (state.last_session[i]) begin
        enf_mem_test test = state.last_session[i];
        if (test.memory != m || next[m] >= test.records.size()) continue;
        found = first == state.log_word_of(test.records[next[m]], 1'b0) &&
            (second & (test.records[next[m]].column1_valid ? '1 : 32'hFFFF_00FF)) ==
            (state.log_word_of(test.records[next[m]], 1'b1) &
             (test.records[next[m]].column1_valid ? '1 : 32'hFFFF_00FF));
        next[m]++;
      end
      check(found, $sformatf(
            "%s: node %0d log entry %0d (%h %h) is not the next record of memory %0d",
            what,
            node,
            entry,
            first,
            second,
            m
            ));
    end
  endfunction

  // NODE_ENABLE written with its setup at an edge, so that the engine first sees it two edges
  // later
  task enable_at(input longint setup_edge, input int node, input bit value);
    enf_apb_result result;
    logic [MaxNodeCount-1:0] enables = env.driver.enable_written;
    enables[node] = value;
    env.apb.transfer(1'b1, 16'h0030 + 16'(4 * (node / 32)), enables[32*(node/32)+:32], result,
                     setup_edge, 1'b1);
    check(result.completed && !result.slverr && longint'(result.complete_edge) == setup_edge + 1,
          $sformatf(
          "NODE_ENABLE write set up at edge %0d completed at edge %0d",
          setup_edge,
          result.complete_edge
          ));
    env.model.enable_event(longint'(result.complete_edge) + 1, node, value);
    env.driver.enable_written = enables;
    env.driver.enable_state = enables;
    env.vif.node_enable = enables;
  endtask

  // node_power_on changed by the driver so that the node first samples it at an edge
  task power_at(input longint edge_number, input int node, input bit value);
    env.driver.wait_idle();
    @(negedge env.vif.clk);
    #1;
    check(longint'(cycle_count) + 2 <= edge_number, $sformatf(
          "power change of node %0d planned for edge %0d, already at %0d",
          node,
          edge_number,
          cycle_count
          ));
    env.driver.push_idle(int'(edge_number - longint'(cycle_count) - 2));
    env.driver.push_power(node, value);
    env.driver.push_idle(1);
  endtask
endclass
