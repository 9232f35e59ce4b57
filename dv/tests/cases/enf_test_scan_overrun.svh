class enf_test_scan_overrun extends enf_test_scan_base;
  function new(input enf_env env);
    super.new("top_scan_overrun", env);
  endfunction

  task body();
    int first_index = 700;
    int tile_nodes[$];
    enf_scan_slice tiles;
    enf_scan_slice all[$];
    logic [WordWidth-1:0] word;

    tile_core_nodes(tile_nodes);
    tiles = add_slice("tiles", CHAIN_TILE_CORE, SCAN_COMPARE, 2, 2, enf_chain_pkg::TileCoreChains,
                      12, tile_nodes);
    tiles.place(0, 2, 4, 0);
    tiles.capture_setup(20, 2, 5);
    tiles.groups = 16'h0080;
    all = '{tiles};

    start_scan();
    env.begin_case("configuration");
    configure(all);

    env.begin_case("patterns with the minimum capture gap");
    prepare(all, first_index, 1'b1, 1'b0);
    void'(send_pattern(all, DEST_GROUP, 7, first_index, 1'b1, 1'b0));
    prepare(all, first_index + 1, 1'b1, 1'b1);
    void'(env.send(pattern_packet(all, DEST_GROUP, 7, first_index + 1, 1'b1, 1'b1), 0));

    // the next stream follows its capture by 3 cycles instead of 65, so its second shift overruns
    env.begin_case("stream inside the capture window");
    void'(env.send(capture_packet(DEST_GROUP, 7), 0));
    tiles.capture();
    env.driver.push_idle(3);
    prepare(all, first_index + 2, 1'b1, 1'b1);
    tiles.clear_all_masks();
    void'(env.send(pattern_packet(all, DEST_GROUP, 7, first_index + 2, 1'b1, 1'b1), 0));
    env.driver.push_idle(150);
    capture_all(all, DEST_GROUP, 7);

    env.begin_case("patterns after the overrun");
    prepare(all, first_index + 3, 1'b1, 1'b1);
    void'(send_pattern(all, DEST_GROUP, 7, first_index + 3, 1'b1, 1'b1));
    prepare(all, first_index + 4, 1'b1, 1'b1);
    void'(send_pattern(all, DEST_GROUP, 7, first_index + 4, 1'b1, 1'b1));
    prepare(all, first_index + 5, 1'b0, 1'b1);
    void'(send_pattern(all, DEST_GROUP, 7, first_index + 5, 1'b0, 1'b1));
    read_state(tile_nodes, "after the overrun");

    foreach (tile_nodes[i]) begin
      int node = tile_nodes[i];
      check_list(node, 1'b0, '{first_index + 2, first_index + 1}, "overrun");
      check_list(node, 1'b1, '{first_index + 2}, "overrun");
      check_sticky(node, '0, "overrun");
      check_log_count(node, 0, 0, "overrun");
      word = page(node, 0, 1);
      check(word[14] == 1'b1 && word[21] == 1'b0, $sformatf(
            "node %0d status word %h, expected capture_overrun and no stream_error", node, word));
      check_held(node, first_index + 4, 1'b0, "overrun");
    end

    env.begin_case("state dump");
    env.state_dump();
    finish_scan();
  endtask
endclass
