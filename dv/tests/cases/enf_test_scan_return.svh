class enf_test_scan_return extends enf_test_scan_base;
  function new(input enf_env env);
    super.new("top_scan_return", env);
  endfunction

  task body();
    int first_index = 40;
    int pattern_count = 6;
    int compare_nodes[$];
    int read_nodes[$];
    enf_scan_slice tiles;
    enf_scan_slice first_return;
    enf_scan_slice second_return;
    enf_scan_slice all[$];
    enf_scan_slice refused;
    enf_packet packets[$];
    enf_tp_mark marks[$];
    int entries[$];
    int pages[$] = '{0};
    int none[$];
    enf_cfg_t bad;

    tile_core_nodes(read_nodes);
    foreach (read_nodes[i]) begin
      if (read_nodes[i] != 1 && read_nodes[i] != 3) compare_nodes.push_back(read_nodes[i]);
    end
    tiles = add_slice(
        "compare tiles",
        CHAIN_TILE_CORE,
        SCAN_COMPARE,
        2,
        2,
        enf_chain_pkg::TileCoreChains,
        12,
        compare_nodes
    );
    tiles.place(0, 2, 4, 0);
    first_return = add_slice(
        "returning tile 1",
        CHAIN_TILE_CORE,
        SCAN_RETURN,
        2,
        2,
        enf_chain_pkg::TileCoreChains,
        12,
        '{1}
    );
    first_return.place(0, 0, 0, 6);
    second_return = add_slice(
        "returning tile 3",
        CHAIN_TILE_CORE,
        SCAN_RETURN,
        2,
        2,
        enf_chain_pkg::TileCoreChains,
        12,
        '{3}
    );
    second_return.place(0, 0, 0, 8);
    all = '{tiles, first_return, second_return};
    foreach (all[i]) begin
      all[i].groups = 16'h0004;
      all[i].capture_setup(2, 1, 3);
    end

    start_scan();

    // a return field over the node's own stimulus field is refused
    env.begin_case("refused return field");
    refused = new("refused", CHAIN_TILE_CORE, SCAN_RETURN, 2, 2, enf_chain_pkg::TileCoreChains, 12);
    refused.place(0, 0, 0, 1);
    bad = refused.cfg();
    void'(env.send(env.cfg_packet(DEST_UNICAST, 6, 1'b0, bad), 0));
    env.driver.push_idle(4);
    request_pages('{6}, pages);
    env.settle();
    check(page(6, 0, 1) == status_word(6, 1'b0, 1'b0, 1'b1), $sformatf(
          "node 6 status word %h after a return field over its stimulus field", page(6, 0, 1)));
    check(page(6, 0, 2) == bad[31:0], $sformatf(
          "node 6 stored %h, sent %h", page(6, 0, 2), bad[31:0]));

    env.begin_case("configuration");
    configure(all);

    // two tiles return on their own fields while the others compare
    env.begin_case("return and compare on one stimulus field");
    for (int k = 0; k <= pattern_count; k++) begin
      prepare(all, first_index + k, k < pattern_count, k > 0);
      entries.push_back(first_return.unloaded_entry);
      packets.push_back(pattern_packet(
                        all, DEST_GROUP, 2, first_index + k, k < pattern_count, k > 0, 1'b1));
      marks.push_back(env.send(packets[k], 0));
      if (k < pattern_count) capture_all(all, DEST_GROUP, 2);
      else env.driver.push_idle(4);
    end
    read_state(read_nodes, "after the return run");

    // the first packet returns the flops' power-up contents, which nobody knows
    for (int k = 1; k <= pattern_count; k++) begin
      enf_out_packet out = returned(marks[k], packets[k], $sformatf("stream %0d", k));
      check_returned(out, first_return, 1, entries[k], 1'b0, $sformatf("stream %0d", k));
      check_returned(out, second_return, 3, entries[k], 1'b0, $sformatf("stream %0d", k));
    end
    foreach (compare_nodes[i]) begin
      check_sticky(compare_nodes[i], '0, "downstream of returning tiles");
      check_log_count(compare_nodes[i], 0, 0, "downstream of returning tiles");
    end
    foreach (read_nodes[i]) begin
      check_held(read_nodes[i], first_index + pattern_count - 1, 1'b0, "return");
      check_list(read_nodes[i], 1'b0, none, "return");
      check_list(read_nodes[i], 1'b1, none, "return");
    end

    env.begin_case("state dump");
    env.state_dump();
    finish_scan();
  endtask
endclass
