class enf_test_scan_example extends enf_test_scan_base;
  function new(input enf_env env);
    super.new("top_scan_example", env);
  endfunction

  // cfg node=0..47 slice=0:8 chains=64 len=1536 div=8, stream group=tiles compare=on,
  // capture pulses=2
  task body();
    int tile_count = env.node_count > 48 ? 48 : env.node_count;
    int tile_nodes[$];
    int read_nodes[$];
    int first_index = 7;
    int pattern_count = 3;
    enf_scan_slice tiles;
    enf_scan_slice all[$];
    enf_scan_fail_t one[$];
    enf_scan_fail_t fail;

    for (int node = 0; node < tile_count; node++) tile_nodes.push_back(node);
    tiles = add_slice("tiles", CHAIN_BUFFER, SCAN_COMPARE, 8, 8, 64, 1536, tile_nodes);
    tiles.place(0, 8, 16, 0);
    tiles.capture_setup(4, 2, 2);
    tiles.groups = 16'h0001;
    all = '{tiles};
    check_period = 8;

    start_scan();
    env.begin_case("cfg node=0..47 slice=0:8 chains=64 len=1536 div=8");
    configure(all);

    env.begin_case("stream group=tiles compare=on, capture pulses=2");
    for (int k = 0; k <= pattern_count; k++) begin
      prepare(all, first_index + k, k < pattern_count, k > 0);
      if (k == 2) tiles.flip_expect(700, 64'h0000_0000_0000_2000);
      void'(send_pattern(all, DEST_GROUP, 0, first_index + k, k < pattern_count, k > 0));
    end

    read_nodes = '{0, tile_count / 2, tile_count - 1};
    if (int'(env.node_count) > tile_count) read_nodes.push_back(tile_count);
    read_state(read_nodes, "after the example run");

    fail.shift = 700;
    fail.chain = 13;
    one.push_back(fail);
    for (int i = 0; i < 3; i++) begin
      int none[$];
      check_fails(read_nodes[i], first_index + 1, one, 0, 1'b0, "example");
      check_log_count(read_nodes[i], 1, 0, "example");
      check_sticky(read_nodes[i], 64'h0000_0000_0000_2000, "example");
      check_held(read_nodes[i], first_index + pattern_count - 1, 1'b0, "example");
      check_list(read_nodes[i], 1'b0, none, "example");
      check_list(read_nodes[i], 1'b1, none, "example");
    end
    if (read_nodes.size() > 3) begin
      check_status_bits(read_nodes[3], status_word(read_nodes[3], 1'b0, 1'b0, 1'b0), '1,
                        "a partition outside the tile group");
    end

    env.begin_case("state dump");
    env.state_dump();
    finish_scan();
  endtask
endclass
