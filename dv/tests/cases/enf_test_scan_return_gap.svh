// return field of shift 1 while the captured response is still on its way to the return path
class enf_test_scan_return_gap extends enf_test_scan_base;
  localparam int Node = 1;
  localparam int Group = 3;
  localparam int Pulses = 2;
  localparam int Spacing = 12;

  enf_scan_slice tile;
  enf_scan_slice all[$];
  int index;

  function new(input enf_env env);
    super.new("top_scan_return_gap", env);
  endfunction

  function int late_words();
    int count = -1;
    foreach (env.model.worlds[w]) begin
      int words = env.model.worlds[w].scan[Node].late_capture_words;
      if (count >= 0 && words != count) return -1;
      count = words;
    end
    return count;
  endfunction

  // A CAPTURE of the pattern in the chains and, after a gap of idle cycles, a returning STREAM
  // with idle cycles ahead of the first word of its shift 1. The header reaches the node gap+1
  // cycles after the CAPTURE trailer, so the first word of shift 1 arrives gap+delay+12 cycles
  // after it, and the expected count of words that return zeros follows from the capture timing.
  task gap_case(input int gap, input int delay, input int expected, input string what);
    enf_packet packet;
    int counted;
    env.begin_case(what);
    counted = late_words();
    void'(env.send(capture_packet(DEST_GROUP, Group), 0));
    tile.capture();
    prepare(all, index, 1'b1, 1'b1);
    packet = pattern_packet(all, DEST_GROUP, Group, index, 1'b1, 1'b1, 1'b1);
    packet.set_idle_before(3 + tile.div, delay);
    void'(env.send(packet, gap));
    index++;
    env.settle();
    check(counted >= 0 && late_words() - counted == expected, $sformatf(
          "%s: the model returned zeros in %0d words of shift 1, the capture timing gives %0d",
          what,
          counted < 0 ? -1 : late_words() - counted,
          expected
          ));
  endtask

  // a pattern that only loads, so that the next capture takes a known response
  task load_only();
    prepare(all, index, 1'b1, 1'b0);
    void'(env.send(pattern_packet(all, DEST_GROUP, Group, index, 1'b1, 1'b0, 1'b1), 0));
    index++;
    env.settle();
  endtask

  task body();
    int none [$];
    int nodes[$] = '{Node};

    tile = add_slice(
        "returning tile",
        CHAIN_TILE_CORE,
        SCAN_RETURN,
        2,
        8,
        enf_chain_pkg::TileCoreChains,
        12,
        nodes
    );
    tile.place(0, 0, 0, 4);
    tile.groups = 16'(1 << Group);
    all = '{tile};
    index = 100;
    check(tile.return_lag() == 1, "the slice does not return with a lag of one shift");

    start_scan();

    // S of 0, the last capture pulse 12 cycles after the trailer and shifting again at 13
    env.begin_case("configuration with a settle time of 0");
    tile.capture_setup(0, Pulses, Spacing);
    configure(all);
    load_only();
    for (int gap = 2; gap <= 6; gap++) begin
      gap_case(gap, 0, 6 - gap, $sformatf("settle 0, shift 0 not held, gap %0d", gap));
    end
    gap_case(0, 3, 3, "settle 0, shift 0 held, shift 1 three cycles late");
    gap_case(0, 5, 1, "settle 0, shift 0 held, shift 1 five cycles late");
    gap_case(1, 2, 3, "settle 0, shift 0 held by one cycle, shift 1 two cycles late");
    read_state(nodes, "settle 0 without overruns");
    check_list(Node, 1'b0, none, "settle 0 without overruns");
    check_list(Node, 1'b1, none, "settle 0 without overruns");

    // the first word of shift 1 overruns and still counts, the rest of the packet passes
    gap_case(0, 0, 1, "settle 0, shift 1 overruns");
    read_state(nodes, "settle 0 with an overrun");

    // the chain model is kept, so the configuration goes out as a packet of its own
    env.begin_case("configuration with a settle time of 1");
    tile.capture_setup(1, Pulses, Spacing);
    void'(env.send(env.cfg_packet(DEST_UNICAST, Node, 1'b0, tile.cfg()), 0));
    load_only();
    for (int gap = 5; gap <= 7; gap++) begin
      gap_case(gap, 0, 7 - gap, $sformatf("settle 1, shift 0 not held, gap %0d", gap));
    end
    gap_case(0, 6, 1, "settle 1, shift 0 held, shift 1 six cycles late");
    gap_case(4, 0, 1, "settle 1, shift 1 overruns");
    read_state(nodes, "settle 1");

    env.begin_case("state dump");
    env.state_dump();
    finish_scan();
  endtask
endclass
