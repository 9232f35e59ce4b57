class enf_test_scan_segments extends enf_test_scan_base;
  function new(input enf_env env);
    super.new("top_scan_segments", env);
  endfunction

  // a pattern in two segments, split after six shifts
  function void send_segments(input enf_scan_slice chosen[$], input int index, input bit bad_first,
                              input bit drop_first);
    enf_packet first;
    enf_packet second;
    first =
        stream_segment(chosen, DEST_GROUP, 6, 1'b0, index, index - 1, 1'b1, 1'b0, 1'b1, 1'b1, 0, 6);
    second = stream_segment(
        chosen,
        DEST_GROUP,
        6,
        1'b0,
        index,
        index - 1,
        1'b0,
        1'b1,
        1'b1,
        1'b1,
        6,
        pattern_shifts(
            chosen) - 6
    );
    if (bad_first) begin
      first.bad_crc = 1'b1;
      first.finalize();
    end
    if (drop_first) begin
      first.reserved = 3'b010;
      first.finalize();
    end
    void'(env.send(first, 0));
    env.driver.push_idle(drop_first ? 2 : 0);
    void'(env.send(second, 0));
    capture_all(chosen, DEST_GROUP, 6);
  endfunction

  task body();
    int first_index = 513;
    int tile_nodes[$];
    int fault_node = faulty_tile();
    enf_scan_slice tiles;
    enf_scan_slice all[$];
    logic [63:0] masks[$];
    enf_scan_fail_t fails[$];
    enf_scan_fail_t early[$];
    int invalid[$];
    int unobserved[$];
    logic [WordWidth-1:0] word;

    tile_core_nodes(tile_nodes);
    tiles = add_slice("tiles", CHAIN_TILE_CORE, SCAN_COMPARE, 2, 2, enf_chain_pkg::TileCoreChains,
                      12, tile_nodes);
    tiles.place(0, 2, 4, 0);
    tiles.capture_setup(2, 1, 2);
    tiles.groups = 16'h0040;
    all = '{tiles};

    start_scan();
    enable_fault();
    env.begin_case("configuration");
    configure(all);

    env.begin_case("pattern in two good segments");
    prepare(all, first_index, 1'b1, 1'b0);
    void'(send_pattern(all, DEST_GROUP, 6, first_index, 1'b1, 1'b0));
    prepare(all, first_index + 1, 1'b1, 1'b1);
    slice_masks(tiles, masks);
    core_fails(tiles, tiles.unloaded_entry, masks, fails);
    expect_log(fails, first_index, 1'b0);
    send_segments(all, first_index + 1, 1'b0, 1'b0);
    prepare(all, first_index + 2, 1'b1, 1'b1);
    slice_masks(tiles, masks);
    core_fails(tiles, tiles.unloaded_entry, masks, fails);
    expect_log(fails, first_index + 1, 1'b0);
    void'(send_pattern(all, DEST_GROUP, 6, first_index + 2, 1'b1, 1'b1));
    read_state(tile_nodes, "two good segments");
    check_expected_log(fault_node, "two good segments");
    foreach (tile_nodes[i]) begin
      int none[$];
      check_list(tile_nodes[i], 1'b0, none, "two good segments");
      check_list(tile_nodes[i], 1'b1, none, "two good segments");
      check_status_bits(tile_nodes[i], '0, 32'h0020_0000, "two good segments");
    end

    // the first segment has a bad trailer, so the second is out of sequence
    env.begin_case("bad first segment");
    prepare(all, first_index + 3, 1'b1, 1'b1);
    slice_masks(tiles, masks);
    core_fails(tiles, tiles.unloaded_entry, masks, fails);
    early.delete();
    foreach (fails[i]) if (fails[i].shift < 6) early.push_back(fails[i]);
    expect_log(early, first_index + 2, 1'b1);
    send_segments(all, first_index + 3, 1'b1, 1'b0);
    prepare(all, first_index + 4, 1'b1, 1'b1);
    void'(send_pattern(all, DEST_GROUP, 6, first_index + 4, 1'b1, 1'b1));
    // the second segment belongs to a pattern that has already failed
    invalid = '{first_index + 3, first_index + 2};
    unobserved = '{first_index + 3};
    read_state(tile_nodes, "bad first segment");
    check_expected_log(fault_node, "bad first segment");
    foreach (tile_nodes[i]) begin
      check_list(tile_nodes[i], 1'b0, invalid, "bad first segment");
      check_list(tile_nodes[i], 1'b1, unobserved, "bad first segment");
      check_status_bits(tile_nodes[i], 32'h0020_3000, 32'h0020_3000, "bad first segment");
    end

    // a header error drops the first segment, and the second arrives alone
    env.begin_case("missing first segment");
    prepare(all, first_index + 5, 1'b1, 1'b1);
    send_segments(all, first_index + 5, 1'b0, 1'b1);
    prepare(all, first_index + 6, 1'b1, 1'b1);
    void'(send_pattern(all, DEST_GROUP, 6, first_index + 6, 1'b1, 1'b1));
    prepare(all, first_index + 7, 1'b0, 1'b1);
    slice_masks(tiles, masks);
    core_fails(tiles, tiles.unloaded_entry, masks, fails);
    expect_log(fails, first_index + 6, 1'b0);
    void'(send_pattern(all, DEST_GROUP, 6, first_index + 7, 1'b0, 1'b1));
    // no earlier segment of this pattern arrived, so the lone one fails it
    invalid.push_back(first_index + 5);
    invalid.push_back(first_index + 4);
    unobserved.push_back(first_index + 5);
    read_state(tile_nodes, "missing first segment");
    check_expected_log(fault_node, "missing first segment");
    foreach (tile_nodes[i]) begin
      check_list(tile_nodes[i], 1'b0, invalid, "missing first segment");
      check_list(tile_nodes[i], 1'b1, unobserved, "missing first segment");
      check_held(tile_nodes[i], first_index + 6, 1'b0, "missing first segment");
    end
    word = page(fault_node, 0, 1);
    check(word[21] == 1'b1, $sformatf(
          "node %0d status word %h without stream_error", fault_node, word));

    env.begin_case("state dump");
    env.state_dump();
    finish_scan();
  endtask
endclass
