class enf_test_scan_nocompare extends enf_test_scan_base;
  function new(input enf_env env);
    super.new("top_scan_return_only", env);
  endfunction

  // every node returns its unload on a field of its own, in a build without compare
  task body();
    int first_index = 800;
    int pattern_count = 5;
    int first_part = first_part_core();
    int read_nodes[$];
    enf_scan_slice slices[$];
    enf_scan_slice refused;
    enf_packet packets[$];
    enf_tp_mark marks[$];
    int entries[$][$];
    int pages[$] = '{0};
    enf_cfg_t bad;

    for (int node = 0; node < int'(env.node_count); node++) begin
      enf_scan_slice slice;
      if (enf_chain_pkg::has_tile_core(node, env.node_count)) begin
        slice = add_slice(
            $sformatf(
                "tile %0d", node
            ),
            CHAIN_TILE_CORE,
            SCAN_RETURN,
            2,
            2,
            enf_chain_pkg::TileCoreChains,
            12,
            '{node}
        );
        slice.place(0, 0, 0, 4 + 2 * node);
      end else if (enf_chain_pkg::has_part_core(node, env.node_count)) begin
        slice = add_slice(
            $sformatf(
                "partition %0d", node
            ),
            CHAIN_PART_CORE,
            SCAN_RETURN,
            2,
            2,
            enf_chain_pkg::PartCoreChains,
            10,
            '{node}
        );
        slice.place(24, 0, 0, 26 + 2 * (node - first_part));
      end else begin
        continue;
      end
      slice.capture_setup(2, 1, 2);
      slice.groups = 16'h0100;
      slices.push_back(slice);
      read_nodes.push_back(node);
    end

    start_scan();
    enable_fault();

    env.begin_case("compare refused without on-chip compare");
    refused =
        new("refused", CHAIN_TILE_CORE, SCAN_COMPARE, 2, 2, enf_chain_pkg::TileCoreChains, 12);
    refused.place(0, 2, 4, 0);
    bad = refused.cfg();
    void'(env.send(env.cfg_packet(DEST_UNICAST, 0, 1'b0, bad), 0));
    env.driver.push_idle(4);
    request_pages('{0}, pages);
    env.settle();
    check(page(0, 0, 1) == status_word(0, 1'b0, 1'b0, 1'b1), $sformatf(
          "node 0 status word %h after a compare configuration", page(0, 0, 1)));

    env.begin_case("configuration");
    configure(slices);

    env.begin_case("return mode on every node");
    for (int k = 0; k <= pattern_count; k++) begin
      int unloaded[$];
      prepare(slices, first_index + k, k < pattern_count, k > 0);
      foreach (slices[i]) unloaded.push_back(slices[i].unloaded_entry);
      entries.push_back(unloaded);
      packets.push_back(pattern_packet(
                        slices, DEST_GROUP, 8, first_index + k, k < pattern_count, k > 0, 1'b1));
      marks.push_back(env.send(packets[k], 0));
      if (k < pattern_count) capture_all(slices, DEST_GROUP, 8);
      else env.driver.push_idle(4);
    end
    read_state(read_nodes, "after the return run");

    // the faulty tile returns the faulty response, every other node the good one
    for (int k = 1; k <= pattern_count; k++) begin
      enf_out_packet out = returned(marks[k], packets[k], $sformatf("stream %0d", k));
      foreach (slices[i]) begin
        int node = slices[i].nodes[0];
        check_returned(out, slices[i], node, entries[k][i], is_fault_node(node), $sformatf(
                       "stream %0d", k));
      end
    end
    foreach (read_nodes[i]) begin
      int none[$];
      check_sticky(read_nodes[i], '0, "return only");
      check_log_count(read_nodes[i], 0, 0, "return only");
      check_list(read_nodes[i], 1'b0, none, "return only");
      check_list(read_nodes[i], 1'b1, none, "return only");
    end

    env.begin_case("state dump");
    env.state_dump();
    finish_scan();
  endtask
endclass
