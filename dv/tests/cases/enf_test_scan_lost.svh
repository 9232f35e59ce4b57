class enf_test_scan_lost extends enf_test_scan_base;
  function new(input enf_env env);
    super.new("top_scan_lost", env);
  endfunction

  task body();
    int first_index = 400;
    int pattern_count = 9;
    int dropped_k = 3;
    int power_k = 6;
    int power_node = 2;
    int tile_nodes[$];
    int fault_node = faulty_tile();
    enf_scan_slice tiles;
    enf_scan_slice all[$];
    logic [63:0] masks[$];
    enf_scan_fail_t fails[$];
    logic [WordWidth-1:0] expected_word;

    tile_core_nodes(tile_nodes);
    tiles = add_slice("tiles", CHAIN_TILE_CORE, SCAN_COMPARE, 2, 2, enf_chain_pkg::TileCoreChains,
                      12, tile_nodes);
    tiles.place(0, 2, 4, 0);
    tiles.capture_setup(2, 1, 2);
    tiles.groups = 16'h0020;
    all = '{tiles};

    start_scan();
    enable_fault();
    env.begin_case("configuration");
    configure(all);

    // a header error drops one stream, and a tile powers off between a stream and its capture
    env.begin_case("lost stream and tile power cycle in a run");
    for (int k = 0; k <= pattern_count; k++) begin
      enf_packet packet;
      prepare(all, first_index + k, k < pattern_count, k > 0);
      slice_masks(tiles, masks);
      if (k > 0) core_fails(tiles, tiles.unloaded_entry, masks, fails);
      if (k > 0 && k != dropped_k && k != dropped_k + 1)
        expect_log(fails, first_index + k - 1, 1'b0);
      packet = pattern_packet(all, DEST_GROUP, 5, first_index + k, k < pattern_count, k > 0);
      if (k == dropped_k) begin
        packet.reserved = 3'b001;
        packet.finalize();
      end
      void'(env.send(packet, 0));
      env.driver.push_idle(8);
      if (k == power_k) begin
        env.driver.push_power(power_node, 1'b0);
        env.driver.push_idle(24);
        env.driver.push_power(power_node, 1'b1);
        env.driver.push_idle(12);
        void'(env.send(env.cfg_packet(DEST_UNICAST, power_node, 1'b0, tiles.cfg()), 0));
        env.driver.push_idle(4);
      end
      if (k < pattern_count) capture_all(all, DEST_GROUP, 5);
    end
    read_state(tile_nodes, "after the lost stream and the power cycle");

    check_expected_log(fault_node, "lost stream");
    foreach (tile_nodes[i]) begin
      int node = tile_nodes[i];
      int none[$];
      if (node != fault_node) check_sticky(node, '0, "lost stream");
      check_list(node, 1'b0, none, "lost stream");
      if (node == power_node) begin
        check_list(node, 1'b1, '{first_index + power_k}, "power cycle");
      end else begin
        check_list(node, 1'b1, '{first_index + dropped_k}, "lost stream");
      end
      check_held(node, first_index + pattern_count - 1, 1'b0, "lost stream");
    end

    // the power cycle is reported by results_lost until a clear
    expected_word = page(power_node, 0, 1);
    check(expected_word[7] == 1'b1 && expected_word[6] == 1'b1, $sformatf(
          "node %0d status word %h does not show results_lost after its power cycle",
          power_node,
          expected_word
          ));
    check(summary(power_node) [7] == 1'b1, $sformatf(
          "node %0d summary word %h does not show results_lost", power_node, summary(power_node)));
    check(summary(power_node + 1) [7] == 1'b0, "results_lost shown by a tile that kept its power");

    env.begin_case("state dump");
    env.state_dump();
    finish_scan();
  endtask
endclass
