class enf_test_scan_compare extends enf_test_scan_base;
  function new(input enf_env env);
    super.new("top_scan_compare", env);
  endfunction

  task body();
    int first_part = first_part_core();
    int tile_nodes[$];
    int part_nodes[$];
    int buffer_nodes[$];
    int read_nodes[$];
    int first_index = 100;
    int pattern_count = 10;
    enf_scan_slice tiles;
    enf_scan_slice parts;
    enf_scan_slice spare;
    enf_scan_slice all[$];
    logic [63:0] masks[$];
    enf_scan_fail_t expected[$];
    enf_scan_fail_t fails[$];
    int fault_node = faulty_tile();

    tile_core_nodes(tile_nodes);
    part_nodes = '{first_part, first_part + 1};
    buffer_nodes = '{first_buffer_node()};

    // tiles share a 2-bit slice, the other partitions use fields of their own
    tiles = add_slice("tiles", CHAIN_TILE_CORE, SCAN_COMPARE, 2, 2, enf_chain_pkg::TileCoreChains,
                      12, tile_nodes);
    tiles.place(0, 2, 4, 0);
    tiles.capture_setup(3, 1, 2);
    tiles.groups = 16'h0002;
    parts = add_slice(
        "partition cores",
        CHAIN_PART_CORE,
        SCAN_COMPARE,
        2,
        2,
        enf_chain_pkg::PartCoreChains,
        10,
        part_nodes
    );
    parts.place(8, 10, 12, 0);
    parts.capture_setup(5, 2, 3);
    parts.groups = 16'h0002;
    spare = add_slice("buffer partition", CHAIN_BUFFER, SCAN_COMPARE, 2, 2, 4, 12, buffer_nodes);
    spare.place(16, 18, 20, 0);
    spare.capture_setup(2, 1, 1);
    spare.groups = 16'h0002;
    all = '{tiles, parts, spare};

    start_scan();
    enable_fault();
    env.begin_case("configuration of tiles and partitions");
    configure(all);

    // pattern k loads pattern k and unloads pattern k-1, the last one only unloads
    env.begin_case("patterns with compare to group 1");
    for (int k = 0; k <= pattern_count; k++) begin
      prepare(all, first_index + k, k < pattern_count, k > 0);
      if (k > 0) begin
        tiles.clear_mask(5, 64'h4);
        if (k == 4) spare.flip_expect(7, 64'h2);
        slice_masks(tiles, masks);
        core_fails(tiles, tiles.unloaded_entry, masks, fails);
        expect_log(fails, first_index + k - 1, 1'b0);
        foreach (fails[i]) expected.push_back(fails[i]);
      end
      void'(send_pattern(all, DEST_GROUP, 1, first_index + k, k < pattern_count, k > 0));
    end

    read_nodes = tile_nodes;
    foreach (part_nodes[i]) read_nodes.push_back(part_nodes[i]);
    foreach (buffer_nodes[i]) read_nodes.push_back(buffer_nodes[i]);
    read_state(read_nodes, "after the patterns");

    // the faulty tile logs its real fails in order, the others none
    check(expected.size() != 0, "the fault of the tile core produced no fail to look for");
    check_expected_log(fault_node, "compare");
    foreach (tile_nodes[i]) begin
      if (tile_nodes[i] == fault_node) continue;
      check_sticky(tile_nodes[i], '0, "compare");
      check_log_count(tile_nodes[i], 0, 0, "compare");
    end
    foreach (part_nodes[i]) begin
      check_sticky(part_nodes[i], '0, "compare");
      check_log_count(part_nodes[i], 0, 0, "compare");
    end

    // one expected bit flipped by the tester
    begin
      enf_scan_fail_t one  [$];
      enf_scan_fail_t fail;
      fail.shift = 7;
      fail.chain = 1;
      one.push_back(fail);
      check_fails(buffer_nodes[0], first_index + 3, one, 0, 1'b0, "compare");
      check_log_count(buffer_nodes[0], 1, 0, "compare");
      check_sticky(buffer_nodes[0], 64'h2, "compare");
    end
    foreach (read_nodes[i]) begin
      int none[$];
      check_held(read_nodes[i], first_index + pattern_count - 1, 1'b0, "compare");
      check_list(read_nodes[i], 1'b0, none, "compare");
      check_list(read_nodes[i], 1'b1, none, "compare");
    end

    env.begin_case("state dump");
    env.state_dump();
    finish_scan();
  endtask
endclass
