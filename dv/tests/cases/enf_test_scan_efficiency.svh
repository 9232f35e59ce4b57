class enf_test_scan_efficiency extends enf_test_scan_base;
  function new(input enf_env env);
    super.new("top_efficiency", env);
  endfunction

  // the example configuration on every tile, the other partitions on the last byte
  task body();
    int tile_count = env.node_count > 48 ? 48 : env.node_count;
    int pattern_count = 200;
    int first_index = 1;
    int tile_nodes[$];
    int other_nodes[$];
    int read_nodes[$];
    enf_scan_slice tiles;
    enf_scan_slice others;
    enf_scan_slice all[$];
    enf_tp_mark first_mark;
    enf_tp_mark last_mark;
    enf_packet last_packet;
    longint first_edge;
    longint last_edge;
    longint words;
    real fraction;

    for (int node = 0; node < tile_count; node++) tile_nodes.push_back(node);
    for (int node = tile_count; node < int'(env.node_count); node++) other_nodes.push_back(node);
    tiles = add_slice("tiles", CHAIN_BUFFER, SCAN_COMPARE, 8, 8, 64, 1536, tile_nodes);
    tiles.place(0, 8, 16, 0);
    tiles.capture_setup(4, 2, 2);
    tiles.groups = 16'h0001;
    all.push_back(tiles);
    if (other_nodes.size() != 0) begin
      others =
          add_slice("other partitions", CHAIN_BUFFER, SCAN_COMPARE, 2, 8, 16, 1536, other_nodes);
      others.place(24, 26, 28, 0);
      others.capture_setup(4, 2, 2);
      others.groups = 16'h0002;
      all.push_back(others);
    end
    check_period = 16;

    start_scan();
    env.begin_case("configuration");
    configure(all);
    env.driver.push_idle(40);

    // every gap is the shortest that the capture allows
    env.begin_case("200 patterns with compare on");
    payload_words = 0;
    for (int k = 0; k <= pattern_count; k++) begin
      enf_tp_mark mark;
      while (env.driver.pending.size() > 20000) @(negedge env.vif.clk);
      prepare(all, first_index + k, k < pattern_count, k > 0);
      last_packet =
          pattern_packet(all, DEST_BROADCAST, 0, first_index + k, k < pattern_count, k > 0);
      mark = env.send(last_packet, 0);
      if (k == 0) first_mark = mark;
      last_mark = mark;
      if (k < pattern_count) capture_all(all, DEST_BROADCAST, 0, 0);
    end
    env.driver.push_idle(8);
    env.driver.wait_idle();

    first_edge = longint'(first_mark.sample_edge);
    last_edge = longint'(last_mark.sample_edge) + longint'(last_packet.word_count()) - 1;
    words = last_edge - first_edge + 1;
    fraction = real'(payload_words) / real'(words);
    $display("TARGET2 payload_fraction=%0.4f words=%0d payload_words=%0d", fraction, words,
             payload_words);
    check(first_mark.driven && last_mark.driven, "the run was not driven");
    check(fraction >= 0.95, $sformatf("payload fraction %0.4f is below the target of 0.95", fraction
          ));

    read_nodes = '{0, tile_count - 1};
    if (other_nodes.size() != 0) read_nodes.push_back(other_nodes[other_nodes.size()-1]);
    read_state(read_nodes, "after the run");
    foreach (read_nodes[i]) begin
      int none[$];
      check_sticky(read_nodes[i], '0, "efficiency run");
      check_log_count(read_nodes[i], 0, 0, "efficiency run");
      check_list(read_nodes[i], 1'b0, none, "efficiency run");
      check_list(read_nodes[i], 1'b1, none, "efficiency run");
      check_held(read_nodes[i], first_index + pattern_count - 1, 1'b0, "efficiency run");
    end
    finish_scan();
  endtask
endclass
