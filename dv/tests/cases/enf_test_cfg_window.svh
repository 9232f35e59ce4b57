// node configuration through the staged registers and CFG_COMMIT
class enf_test_cfg_window extends enf_test_scan_base;
  localparam int Group = 2;

  function new(input enf_env env);
    super.new("top_cfg_window", env);
  endfunction

  // node-window accesses, which must answer without the error bit
  task write_node(input int node, input int unsigned register, input enf_word_t data,
                  input longint unsigned start_edge = 0);
    enf_apb_result result;
    env.apb.transfer(1'b1, enf_apb_driver::node_addr(node, register), data, result, start_edge,
                     start_edge != 0);
    check(
        result.completed && !result.slverr && (start_edge == 0 || result.setup_edge == start_edge),
        $sformatf(
        "node %0d register %02h write %08h: completed %0b pslverr %0b setup edge %0d",
        node,
        register,
        data,
        result.completed,
        result.slverr,
        result.setup_edge
        ));
  endtask

  task stage(input int node, input enf_cfg_t cfg);
    for (int w = 0; w < 3; w++) write_node(node, NodeRegCfgStage0 + w, cfg[w*32+:32]);
  endtask

  task commit(input int node, input enf_word_t data = 32'h1);
    write_node(node, NodeRegCfgCommit, data);
  endtask

  // staged words read back, against what was staged and against the model
  task check_staged(input int node, input enf_cfg_t cfg, input string what);
    for (int w = 0; w < 3; w++) begin
      enf_word_t data;
      bit slverr;
      env.apb.read(enf_apb_driver::node_addr(node, NodeRegCfgStage0 + w), data, slverr);
      model_sync();
      check(!slverr && data == cfg[w*32+:32] && data == env.model.cfg_stage(node, w), $sformatf(
            "%s: node %0d CFG_STAGE%0d reads %08h, staged %08h, model %08h",
            what,
            node,
            w,
            data,
            cfg[w*32+:32],
            env.model.cfg_stage(
                node, w
            )
            ));
    end
  endtask

  // page 0 words 2 to 4 and the configuration bits of the status word
  function void check_config(input int node, input enf_cfg_t cfg, input bit valid, input bit error,
                             input string what);
    enf_node_status_t bits = '0;
    check(page(node, 0, 2) == cfg[31:0] && page(node, 0, 3) == cfg[63:32] && page(node, 0, 4
          ) == cfg[95:64], $sformatf(
          "%s: node %0d page 0 holds %08h %08h %08h, expected %08h %08h %08h",
          what,
          node,
          page(
              node, 0, 2
          ),
          page(
              node, 0, 3
          ),
          page(
              node, 0, 4
          ),
          cfg[31:0],
          cfg[63:32],
          cfg[95:64]
          ));
    bits.config_valid = valid;
    bits.config_error = error;
    check_status_bits(node, bits, 32'h0000_0600, what);
  endfunction

  // patterns from first to last, each unloading the one before
  function void patterns(input enf_scan_slice all[$], input int first, input int last,
                         input bit unload_first, input bit load_last,
                         ref enf_scan_fail_t expected[$]);
    logic [63:0] masks[$];
    enf_scan_fail_t fails[$];
    for (int index = first; index <= last; index++) begin
      bit load = index < last || load_last;
      bit unload = index > first || unload_first;
      prepare(all, index, load, unload);
      if (unload) begin
        slice_masks(all[0], masks);
        core_fails(all[0], all[0].unloaded_entry, masks, fails);
        expect_log(fails, index - 1, 1'b0);
        foreach (fails[i]) expected.push_back(fails[i]);
      end
      void'(send_pattern(all, DEST_GROUP, Group, index, load, unload));
    end
  endfunction

  // A CFG packet to the node and a CFG_COMMIT write whose setup edge is the packet's trailer
  // edge plus an offset. Both commits then act at the node in the same cycle at offset 0.
  task collide(input int node, input enf_cfg_t packet_cfg, input int offset);
    enf_tp_mark mark;
    longint header_edge;
    env.driver.wait_idle();
    @(negedge env.vif.clk);
    #1;
    // the driver took its word of this falling edge already, so the queue starts at the next one
    header_edge = longint'(cycle_count) + 2 + 24;
    env.driver.push_idle(24);
    mark = env.send(env.cfg_packet(DEST_UNICAST, node, 1'b0, packet_cfg), 0);
    write_node(node, NodeRegCfgCommit, 32'h1, longint'(header_edge) + 4 + offset);
    check(mark.driven && longint'(mark.sample_edge) == header_edge, $sformatf(
          "CFG header at edge %0d, planned for %0d", mark.sample_edge, header_edge));
  endtask

  // a CAPTURE header sampled at the setup edge of a CFG_COMMIT write plus the offset
  task capture_against_commit(input int node, input int offset);
    enf_tp_mark mark;
    longint header_edge;
    env.driver.wait_idle();
    @(negedge env.vif.clk);
    #1;
    header_edge = longint'(cycle_count) + 2 + 24;
    env.driver.push_idle(24);
    mark = env.send(capture_packet(DEST_UNICAST, node), 0);
    write_node(node, NodeRegCfgCommit, 32'h1, longint'(header_edge) - offset);
    check(mark.driven && longint'(mark.sample_edge) == header_edge, $sformatf(
          "CAPTURE header at edge %0d, planned for %0d", mark.sample_edge, header_edge));
    env.settle();
    repeat (40) @(negedge env.vif.clk);
    check_interface(1'b0);
  endtask

  task body();
    int tile_nodes[$];
    int fault_node = faulty_tile();
    int refused_node;
    int last = env.node_count - 1;
    int first_index = 300;
    int none[$];
    int unobserved[$];
    enf_scan_slice tiles;
    enf_scan_slice all[$];
    enf_cfg_t refused;
    enf_cfg_t packet_cfg;
    enf_cfg_t staged_cfg;
    enf_scan_fail_t expected[$];

    tile_core_nodes(tile_nodes);
    check(tile_nodes.size() >= 2, "the ring has fewer than two tile cores");
    refused_node = tile_nodes[0] == fault_node ? tile_nodes[1] : tile_nodes[0];
    tiles = add_slice("tiles", CHAIN_TILE_CORE, SCAN_COMPARE, 2, 2, enf_chain_pkg::TileCoreChains,
                      12, tile_nodes);
    tiles.place(0, 2, 4, 0);
    tiles.capture_setup(3, 1, 2);
    tiles.groups = 16'(1 << Group);
    all = '{tiles};

    start_scan();
    enable_fault();
    env.begin_case("configuration through the node window");
    foreach (tile_nodes[i]) begin
      use_chain(tile_nodes[i], CHAIN_TILE_CORE, tiles.chain_length, is_fault_node(tile_nodes[i]));
      stage(tile_nodes[i], tiles.cfg());
      commit(tile_nodes[i]);
    end
    foreach (tile_nodes[i]) check_staged(tile_nodes[i], tiles.cfg(), "window configuration");

    // the group membership came through the window too
    env.begin_case("patterns to the group configured through the window");
    patterns(all, first_index, first_index + 4, 1'b0, 1'b0, expected);
    read_state(tile_nodes, "patterns after the window configuration");
    check(expected.size() != 0, "the fault of the tile core produced no fail to look for");
    check_expected_log(fault_node, "window configuration");
    foreach (tile_nodes[i]) begin
      check_config(tile_nodes[i], tiles.cfg(), 1'b1, 1'b0, "window configuration");
      if (tile_nodes[i] != fault_node) check_sticky(tile_nodes[i], '0, "window configuration");
      check_list(tile_nodes[i], 1'b0, none, "window configuration");
      check_list(tile_nodes[i], 1'b1, none, "window configuration");
    end
    env.begin_case("state after the window configuration");
    env.state_dump();

    // the expected field on top of the stimulus field, so the node neither shifts nor captures
    // and reports nothing while the rest of its group goes on
    env.begin_case("refused configuration committed through the window");
    refused = tiles.cfg();
    refused.slice.exp_offset = refused.slice.stim_offset;
    stage(refused_node, refused);
    commit(refused_node);
    check_staged(refused_node, refused, "refused commit");
    patterns(all, first_index + 10, first_index + 11, 1'b0, 1'b1, expected);
    read_state(tile_nodes, "patterns beside the refused configuration");
    check_config(refused_node, refused, 1'b0, 1'b1, "refused commit");
    check_sticky(refused_node, '0, "refused commit");
    check_list(refused_node, 1'b0, none, "refused commit");
    check_list(refused_node, 1'b1, none, "refused commit");
    check_expected_log(fault_node, "refused commit");

    // the node holds no valid pattern, so the first unload after the legal commit is unobserved
    env.begin_case("legal configuration committed again");
    stage(refused_node, tiles.cfg());
    commit(refused_node);
    patterns(all, first_index + 12, first_index + 13, 1'b1, 1'b0, expected);
    read_state(tile_nodes, "patterns after the legal commit");
    check_config(refused_node, tiles.cfg(), 1'b1, 1'b0, "legal commit after a refused one");
    unobserved.push_back(first_index + 11);
    check_list(refused_node, 1'b1, unobserved, "legal commit after a refused one");
    check_list(refused_node, 1'b0, none, "legal commit after a refused one");
    check_sticky(refused_node, '0, "legal commit after a refused one");
    check_expected_log(fault_node, "legal commit after a refused one");

    env.begin_case("CFG_COMMIT with bit 0 clear");
    stage(refused_node, refused);
    commit(refused_node, 32'hFFFF_FFFE);
    check_staged(refused_node, refused, "commit with bit 0 clear");
    read_state(tile_nodes, "commit with bit 0 clear");
    check_config(refused_node, tiles.cfg(), 1'b1, 1'b0, "commit with bit 0 clear");
    stage(refused_node, tiles.cfg());
    env.begin_case("state after the refused commit");
    env.state_dump();

    // Two legal configurations outside the group, one from the packet and one staged. The
    // packet's stays at offsets up to 0, where both act in one cycle, and the write's from 1.
    packet_cfg = tiles.cfg();
    packet_cfg.slice.mode = SCAN_LOAD;
    packet_cfg.slice.stim_offset = 5'd20;
    packet_cfg.capture.groups = '0;
    staged_cfg = packet_cfg;
    staged_cfg.slice.stim_offset = 5'd24;
    staged_cfg.capture.se_settle = 8'd9;
    for (int offset = -3; offset <= 3; offset++) begin
      enf_cfg_t expected_cfg = offset >= 1 ? staged_cfg : packet_cfg;
      int nodes[$] = '{last};
      env.begin_case($sformatf("CFG_COMMIT at offset %0d from a CFG trailer", offset));
      stage(last, staged_cfg);
      collide(last, packet_cfg, offset);
      read_state(nodes, $sformatf("commit at offset %0d", offset));
      check_config(last, expected_cfg, 1'b1, 1'b0, $sformatf("commit at offset %0d", offset));
    end

    // The write enters the control ring in the cycle after its setup edge, and a header sampled
    // in that cycle reaches the node in the cycle after the write does. So a CAPTURE sampled one
    // edge after the setup edge, or later, runs, and one sampled earlier meets mode 0.
    use_chain(last, CHAIN_BUFFER, packet_cfg.chain.chain_length);
    for (int offset = -1; offset <= 2; offset++) begin
      longint unsigned captures = captures_matched;
      int unsigned errors = interface_errors;
      env.begin_case($sformatf("CAPTURE header at offset %0d from a CFG_COMMIT", offset));
      stage(last, '0);
      commit(last);
      stage(last, packet_cfg);
      capture_against_commit(last, offset);
      check(captures_matched - captures == (offset >= 1 ? 1 : 0) && interface_errors == errors,
            $sformatf(
            "CAPTURE at offset %0d from the commit: %0d captures matched, %0d errors",
            offset,
            captures_matched - captures,
            interface_errors - errors
            ));
    end

    // a commit after a power cycle finds nothing staged and puts mode 0 in force
    env.begin_case("staged words lost with the partition power");
    stage(last, staged_cfg);
    env.driver.push_power(last, 1'b0);
    env.driver.push_idle(30);
    env.driver.push_power(last, 1'b1);
    env.driver.push_idle(30);
    env.driver.wait_idle();
    check_staged(last, '0, "after a power cycle");
    commit(last);
    begin
      int nodes[$] = '{last};
      read_state(nodes, "commit after a power cycle");
      check_config(last, '0, 1'b0, 1'b0, "commit after a power cycle");
    end

    env.begin_case("staged words of every node");
    for (int node = 0; node < int'(env.node_count); node++) begin
      enf_cfg_t cfg = '0;
      foreach (tile_nodes[i]) if (tile_nodes[i] == node) cfg = tiles.cfg();
      check_staged(node, cfg, "end");
    end
    env.begin_case("state dump");
    env.state_dump();
    finish_scan();
  endtask
endclass
