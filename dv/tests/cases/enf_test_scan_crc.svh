class enf_test_scan_crc extends enf_test_scan_base;
  function new(input enf_env env);
    super.new("top_scan_crc", env);
  endfunction

  function enf_packet corrupt(input enf_packet packet);
    packet.bad_crc  = 1'b1;
    packet.crc_flip = 32'h0000_0100;
    packet.finalize();
    return packet;
  endfunction

  task body();
    int first_index = 320;
    int tile_nodes[$];
    int buffer_node = first_buffer_node();
    int fault_node = faulty_tile();
    enf_scan_slice tiles;
    enf_scan_slice wide;
    enf_scan_slice all[$];
    enf_scan_slice wide_only[$];
    logic [63:0] masks[$];
    enf_scan_fail_t fails[$];
    enf_scan_fail_t dropped[$];
    enf_scan_fail_t kept[$];
    enf_scan_fail_t ten[$];
    logic [63:0] ten_chains;
    int bad_index;

    tile_core_nodes(tile_nodes);
    tiles = add_slice("tiles", CHAIN_TILE_CORE, SCAN_COMPARE, 2, 2, enf_chain_pkg::TileCoreChains,
                      12, tile_nodes);
    tiles.place(0, 2, 4, 0);
    tiles.capture_setup(2, 1, 2);
    tiles.groups = 16'h0010;
    wide = add_slice("sixteen chains", CHAIN_BUFFER, SCAN_COMPARE, 4, 4, 16, 20, '{buffer_node});
    wide.place(8, 12, 16, 0);
    wide.capture_setup(2, 1, 2);
    all = '{tiles};
    wide_only = '{wide};

    start_scan();
    enable_fault();
    env.begin_case("configuration");
    configure('{tiles, wide});

    // pattern 2 unloads pattern 1, which fails in the faulty tile, and its crc is bad
    env.begin_case("crc error on a packet whose unloaded pattern fails");
    bad_index = first_index + 2;
    for (int k = 0; k <= 5; k++) begin
      enf_packet packet;
      prepare(all, first_index + k, k < 5, k > 0);
      slice_masks(tiles, masks);
      if (k > 0) core_fails(tiles, tiles.unloaded_entry, masks, fails);
      if (k == 2) dropped = fails;
      if (k == 4) kept = fails;
      // the packet after the bad one unloads a pattern that the node no longer holds
      if (k > 0 && k != 3) expect_log(fails, first_index + k - 1, k == 2);
      packet = pattern_packet(all, DEST_GROUP, 4, first_index + k, k < 5, k > 0);
      if (first_index + k == bad_index) void'(corrupt(packet));
      void'(env.send(packet, 0));
      if (k < 5) capture_all(all, DEST_GROUP, 4);
      else env.driver.push_idle(4);
    end
    read_state(tile_nodes, "after the bad packet");

    check(dropped.size() != 0 && kept.size() != 0,
          "the chosen patterns give the faulty tile no fail to look for");
    check_expected_log(fault_node, "bad crc");
    foreach (tile_nodes[i]) begin
      check_list(tile_nodes[i], 1'b0, '{bad_index, bad_index - 1}, "bad crc");
      check_list(tile_nodes[i], 1'b1, '{bad_index}, "bad crc");
      if (tile_nodes[i] != fault_node) check_sticky(tile_nodes[i], '0, "bad crc");
    end

    // ten failing chains on the last shift, then a bad packet right behind it
    env.begin_case("crc error right after a last shift that fails on ten chains");
    ten_chains = 64'h0000_0000_0000_3AF3 & wide.chain_bits();
    prepare(wide_only, first_index + 10, 1'b1, 1'b0);
    void'(send_pattern(wide_only, DEST_UNICAST, buffer_node, first_index + 10, 1'b1, 1'b0));
    prepare(wide_only, first_index + 11, 1'b1, 1'b1);
    wide.flip_expect(19, ten_chains);
    void'(env.send(
        pattern_packet(wide_only, DEST_UNICAST, buffer_node, first_index + 11, 1'b1, 1'b1), 0
    ));
    prepare(wide_only, first_index + 12, 1'b1, 1'b1);
    void'(env.send(
        corrupt(
            pattern_packet(wide_only, DEST_UNICAST, buffer_node, first_index + 12, 1'b1, 1'b1)
        ),
        0
    ));
    env.driver.push_idle(4);
    read_state('{buffer_node}, "after the bad packet behind ten fails");

    for (int chain = 0; chain < 64; chain++) begin
      if (ten_chains[chain]) begin
        enf_scan_fail_t fail;
        fail.shift = 19;
        fail.chain = chain;
        ten.push_back(fail);
      end
    end
    check(ten.size() == 10, "the chosen chains are not ten");
    check_fails(buffer_node, first_index + 10, ten, 0, 1'b0, "ten fails then bad crc");
    check_log_count(buffer_node, 10, 0, "ten fails then bad crc");
    check_sticky(buffer_node, ten_chains, "ten fails then bad crc");
    check_list(buffer_node, 1'b0, '{first_index + 12, first_index + 11}, "ten fails then bad crc");
    check_list(buffer_node, 1'b1, '{first_index + 11}, "ten fails then bad crc");

    env.begin_case("state dump");
    env.state_dump();
    finish_scan();
  endtask
endclass
