class enf_test_scan_reconfig extends enf_test_scan_base;
  function new(input enf_env env);
    super.new("top_scan_reconfig", env);
  endfunction

  // width, div and offsets of the slice used for each pattern
  function void reshape(input enf_scan_slice slice, input int shape);
    case (shape % 3)
      0: begin
        slice.width = 2;
        slice.div   = 2;
        slice.place(0, 2, 4, 0);
      end
      1: begin
        slice.width = 4;
        slice.div   = 1;
        slice.place(8, 12, 16, 0);
      end
      default: begin
        slice.width = 1;
        slice.div   = 4;
        slice.place(31, 30, 29, 0);
      end
    endcase
  endfunction

  task body();
    int first_index = 200;
    int pattern_count = 6;
    int tile_nodes[$];
    int fault_node = faulty_tile();
    enf_scan_slice tiles;
    enf_scan_slice all[$];
    logic [63:0] masks[$];
    enf_scan_fail_t fails[$];
    enf_scan_fail_t expected[$];

    tile_core_nodes(tile_nodes);
    tiles = add_slice("tiles", CHAIN_TILE_CORE, SCAN_COMPARE, 2, 2, enf_chain_pkg::TileCoreChains,
                      12, tile_nodes);
    tiles.capture_setup(2, 1, 1);
    tiles.groups = 16'h0008;
    reshape(tiles, 0);
    all = '{tiles};

    start_scan();
    enable_fault();
    env.begin_case("configuration");
    configure(all);

    // each CFG trailer is followed in the next cycle by the header of a stream in its slice
    env.begin_case("slice reconfigured between back-to-back packets");
    for (int k = 0; k <= pattern_count; k++) begin
      if (k > 0) begin
        reshape(tiles, k);
        void'(env.send(env.cfg_packet(DEST_GROUP, 3, 1'b0, tiles.cfg()), 0));
      end
      prepare(all, first_index + k, k < pattern_count, k > 0);
      if (k > 0) begin
        slice_masks(tiles, masks);
        core_fails(tiles, tiles.unloaded_entry, masks, fails);
        expect_log(fails, first_index + k - 1, 1'b0);
        foreach (fails[i]) expected.push_back(fails[i]);
      end
      void'(send_pattern(all, DEST_GROUP, 3, first_index + k, k < pattern_count, k > 0));
    end
    read_state(tile_nodes, "after the reconfigured patterns");

    check(expected.size() != 0, "the fault of the tile core produced no fail to look for");
    check_expected_log(fault_node, "reconfiguration");
    foreach (tile_nodes[i]) begin
      int none[$];
      if (tile_nodes[i] != fault_node) check_sticky(tile_nodes[i], '0, "reconfiguration");
      check_list(tile_nodes[i], 1'b0, none, "reconfiguration");
      check_list(tile_nodes[i], 1'b1, none, "reconfiguration");
      check(page(tile_nodes[i], 0, 2) == tiles.cfg() [31:0], $sformatf(
            "node %0d slice word %h, last sent %h",
            tile_nodes[i],
            page(
                tile_nodes[i], 0, 2
            ),
            tiles.cfg() [31:0]
            ));
    end

    env.begin_case("state dump");
    env.state_dump();
    finish_scan();
  endtask
endclass
