// "mbist nodes=all alg=marchc- bg=solid,checker concurrent=4" on all 32 memories of every node,
// small and of varied shape, so that the nodes queue under the default cap of eight lanes
class enf_test_mbist_example extends enf_test_mbist_base;
  logic [MaxNodeCount-1:0] nodes;

  function new(input enf_env env, input string name = "top_mbist_example");
    super.new(name, env);
    trace_checks = 1'b1;
    nodes = '0;
    for (int k = 0; k < int'(env.node_count); k++) begin
      nodes[k] = 1'b1;
      for (int m = 1; m < int'(MemPerNode); m++) begin
        int addr_bits = 2 + (k + m) % 2;
        int mux_log2 = (k + 2 * m) % 4;
        if (mux_log2 > addr_bits) mux_log2 = addr_bits;
        memory(k, m, addr_bits, mux_log2, 1 + (3 * k + 7 * m) % 32, (k + m) % 2);
      end
      memory(k, 0, 4, 1, 8, k % 2);

      // a cell in every fifth node, a transition fault in every seventh, an unrepairable memory
      // in every ninth, and unused spare cells that fail in every eleventh
      if (k % 5 == 0) fault_at(k, 7, SRAM_STUCK1, 1, 0);
      if (k % 7 == 3) fault_at(k, 3, SRAM_FALL, 2, 0);
      if (k % 9 == 0) begin
        for (int row = 0; row < 3; row++) begin
          for (int i = 0; i < 3; i++) fault(k, 0, SRAM_STUCK0, row, row + 2 * i);
        end
      end
      if (k % 11 == 4) begin
        fault(k, 0, SRAM_STUCK1, 8, 3);
        fault(k, 0, SRAM_STUCK1, 2, 16);
      end
    end
  endfunction

  task body();
    logic [WordWidth-1:0] setup = setup_word(4, 4'b0011, 1'b0, ALG_MARCH_C_MINUS);

    // the fuse load after reset holds grants, so it must be over first
    env.driver.push_idle(400);
    env.begin_case("example");
    launch(nodes, DEST_BROADCAST, 0, '1, setup);
    open_sessions = nodes;
    predict();
    wait_sessions("sessions");
    dump_state(nodes, "sessions");
    check_trace("sessions");
    for (int k = 0; k < int'(env.node_count); k++) begin
      check(seen(k, 4, 3) == '1 && mem(k).tested == '1, $sformatf(
            "node %0d tested %h", k, seen(k, 4, 3)));
      check(seen(k, 4, 1) [5:0] == 6'o44, $sformatf(
            "node %0d lanes %h, expected four of four", k, seen(k, 4, 1) [5:0]));
    end
    check(schedule.peak_lanes == 8, $sformatf(
          "the sessions never filled the cap: %0d lanes", schedule.peak_lanes));

    // The repaired cell of memory 7 moves to spare row 0, whose cell at the same column fails
    // too, so the second test needs row slot 1.
    env.begin_case("soft repair everywhere, a failing spare, then a second run");
    void'(env.send(repair_packet(DEST_BROADCAST, 0, REPAIR_SOFT), 2));
    env.driver.push_idle(60);
    void'(env.send(repair_packet(DEST_BROADCAST, 0, REPAIR_CLEAR_RESULTS), 2));
    env.driver.push_idle(60);
    for (int k = 0; k < int'(env.node_count); k += 5) begin
      enf_sram_array array = env.model.ctx.mem.array(k, 7);
      int column = 1 & ((1 << array.mux_log2) - 1);
      fault(k, 7, SRAM_STUCK1, array.rows, column);
    end
    launch(nodes, DEST_BROADCAST, 0, 32'h81, setup);
    open_sessions = nodes;
    wait_sessions("second run");
    dump_state(nodes, "second run");
    check_trace("second run");
    for (int k = 0; k < int'(env.node_count); k++) begin
      logic [WordWidth-1:0] failing = '0;
      if (!mem_enable_bira) continue;
      if (k % 9 == 0) failing[0] = 1'b1;
      if (k % 5 == 0) failing[7] = 1'b1;
      check(seen(k, 4, 4) == failing && mem(k).failed == failing, $sformatf(
            "second run: node %0d failed %h, expected %h", k, seen(k, 4, 4), failing));
      if (k % 5 == 0) begin
        enf_mem_node state = mem(k);
        enf_repair_reg_t slots = state.store[7].slots;
        check(slots.row1_enable && !slots.row0_enable, $sformatf(
              "second run: node %0d memory 7 pending %s, expected row slot 1",
              k,
              enf_mem_slots_text(
                  slots
              )
              ));
      end
    end
  endtask
endclass
