class enf_test_scan_lost_both extends enf_test_scan_base;
  localparam int FirstIndex = 599;
  localparam int PatternCount = 13;
  localparam int DroppedK = 2;
  localparam int SecondPartK = 6;
  localparam int PowerK = 9;
  localparam int Group = 5;

  int tile_nodes[$];
  int fault_node;
  enf_scan_slice tiles;
  enf_scan_slice all[$];
  enf_packet refused_capture;

  function new(input enf_env env);
    super.new("top_scan_lost_both", env);
  endfunction

  // header errors, so that the ingress keeps both packets off the ring
  function enf_packet stream_with_reserved(input int k);
    enf_packet packet = pattern_packet(
        all, DEST_GROUP, Group, FirstIndex + k, k < PatternCount, k > 0
    );
    packet.reserved = 3'b001;
    packet.finalize();
    return packet;
  endfunction

  function enf_packet capture_with_length();
    enf_words_t payload;
    payload.push_back(random_word());
    return env.make_packet(OP_CAPTURE, DEST_GROUP, Group, 1'b0, payload);
  endfunction

  // compare results that the sent expected data would give against the response left in the
  // chains. the case can show false fails only where they differ.
  function int stale_differences(input int chain_entry, input bit faulty,
                                 input logic [63:0] masks[$]);
    enf_core_patterns table_ = tiles.patterns;
    int differences = 0;
    foreach (masks[shift]) begin
      logic [63:0] response = faulty ? table_.faulty[chain_entry][tiles.pulses-1][shift] :
          table_.good[chain_entry][tiles.pulses-1][shift];
      differences += $countones((response ^ tiles.expect_bits[shift][63:0]) & masks[shift]);
    end
    return differences;
  endfunction

  function int entry_of(input int k);
    return (FirstIndex + k) % tiles.patterns.count;
  endfunction

  // patterns from_k to to_k, the last of the run unloading only
  function void run_patterns(input int from_k, input int to_k);
    logic [63:0] masks[$];
    enf_scan_fail_t fails[$];
    for (int k = from_k; k <= to_k; k++) begin
      enf_packet packet;
      bit refused = k == DroppedK;
      bit fault_observes;
      prepare(all, FirstIndex + k, k < PatternCount, k > 0);
      slice_masks(tiles, masks);

      // the chains still hold the response of the pattern before the lost one
      if (k == DroppedK + 1) begin
        check(stale_differences(entry_of(k - 2), 1'b0, masks) != 0, $sformatf(
              "good response of pattern %0d equals the expected data of pattern %0d",
              FirstIndex + k - 2,
              FirstIndex + k - 1
              ));
      end
      if (k == PowerK + 1) begin
        check(stale_differences(entry_of(k - 2), 1'b1, masks) != 0, $sformatf(
              "faulty response of pattern %0d equals the expected data of pattern %0d",
              FirstIndex + k - 2,
              FirstIndex + k - 1
              ));
      end

      fault_observes = k > 0 && k != DroppedK && k != DroppedK + 1 &&
          (k < SecondPartK || k >= PowerK + 2);
      if (fault_observes) begin
        core_fails(tiles, tiles.unloaded_entry, masks, fails);
        expect_log(fails, FirstIndex + k - 1, 1'b0);
      end

      // at the faulty tile this power-off resets the partition in the cycle in which scan_en of
      // the previous capture would rise
      if (k == PowerK) begin
        env.driver.push_power(fault_node, 1'b0);
        env.driver.push_idle(8);
      end
      packet = refused ? stream_with_reserved(k) :
          pattern_packet(all, DEST_GROUP, Group, FirstIndex + k, k < PatternCount, k > 0);
      void'(env.send(packet, 0));
      env.driver.push_idle(8);
      if (k < PatternCount && refused) begin
        refused_capture = capture_with_length();
        void'(env.send(refused_capture, 0));
        foreach (all[i]) all[i].capture();
        env.driver.push_idle(capture_gap(all) + 4);
      end else if (k < PatternCount) begin
        capture_all(all, DEST_GROUP, Group);
      end
      if (k == PowerK) begin
        env.driver.push_power(fault_node, 1'b1);
        env.driver.push_idle(12);
        void'(env.send(env.cfg_packet(DEST_UNICAST, fault_node, 1'b0, tiles.cfg()), 0));
        env.driver.push_idle(4);
      end
    end
  endfunction

  task check_errors(input string what);
    enf_packet frame = env.status_packet(DEST_CONTROLLER, 0, 0, 1'b0);
    enf_tp_mark mark = env.send(frame, 0);
    enf_out_packet out;
    env.settle();
    out = returned(mark, frame, {what, ": controller frame"});
    check(page_word(out, 1) == 32'd2 && page_word(out, 4) [3:0] == ERR_LENGTH && page_word(out, 5
          ) == refused_capture.header(), $sformatf(
          "%s: error counts %h, last error %h with header %h, expected two header errors and the capture header %h",
          what,
          page_word(
              out, 1
          ),
          page_word(
              out, 4
          ),
          page_word(
              out, 5
          ),
          refused_capture.header()
          ));
  endtask

  function void check_tiles(input int unobserved_fault[$], input int held_index,
                            input bit held_valid, input string what);
    int none[$];
    check_expected_log(fault_node, what);
    foreach (tile_nodes[i]) begin
      int node = tile_nodes[i];
      check_list(node, 1'b0, none, what);
      if (node == fault_node) begin
        check_list(node, 1'b1, unobserved_fault, what);
      end else begin
        check_sticky(node, '0, what);
        check_log_count(node, 0, 0, what);
        check_list(node, 1'b1, '{FirstIndex + DroppedK}, what);
      end
      check_held(node, held_index, held_valid, what);
    end
  endfunction

  task body();
    logic [WordWidth-1:0] status;
    tile_core_nodes(tile_nodes);
    fault_node = faulty_tile();
    tiles = add_slice("tiles", CHAIN_TILE_CORE, SCAN_COMPARE, 2, 2, enf_chain_pkg::TileCoreChains,
                      12, tile_nodes);
    tiles.place(0, 2, 4, 0);
    tiles.capture_setup(2, 1, 2);
    tiles.groups = 16'h0001 << Group;
    all = '{tiles};

    start_scan();
    enable_fault();
    env.begin_case("configuration");
    configure(all);

    // pattern N-1 is unloaded by the refused stream N, so no node can name it
    env.begin_case("stream and capture refused at the ingress");
    run_patterns(0, SecondPartK - 1);
    read_state(tile_nodes, "after the refused stream and capture");
    check_tiles('{FirstIndex + DroppedK}, FirstIndex + SecondPartK - 1, 1'b1,
                "refused stream and capture");
    check_errors("refused stream and capture");
    env.state_dump();

    // the faulty tile starts a new log at its power-up
    log_fails.delete();
    log_patterns.delete();
    log_invalid.delete();
    env.begin_case("stream and capture pass a powered-off tile");
    run_patterns(SecondPartK, PatternCount);
    read_state(tile_nodes, "after the power cycle");
    check_tiles('{FirstIndex + PowerK}, FirstIndex + PatternCount - 1, 1'b0, "power cycle");
    check_errors("power cycle");
    foreach (tile_nodes[i]) begin
      status = page(tile_nodes[i], 0, 1);
      check(status[7] == (tile_nodes[i] == fault_node), $sformatf(
            "power cycle: node %0d status word %h, results_lost expected %0b",
            tile_nodes[i],
            status,
            tile_nodes[i] == fault_node
            ));
    end
    env.state_dump();
    finish_scan();
  endtask
endclass
