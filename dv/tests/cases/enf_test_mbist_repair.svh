// MBIST with faults, BIRA, soft repair and MBIST again, with an unrepairable memory beside
// repairable ones, and a spare that fails after its repair
class enf_test_mbist_repair extends enf_test_mbist_base;
  localparam int NodeA = 1;
  localparam int NodeB = 5;

  function new(input enf_env env, input string name = "top_mbist_repair");
    super.new(name, env);

    // node A: a single cell, a row, a multi-bit word with a column, an unrepairable map, a
    // passing memory and transition faults in one column
    memory(NodeA, 0, 6, 2, 8);
    fault_at(NodeA, 0, SRAM_STUCK1, 5, 3);
    memory(NodeA, 1, 7, 1, 16, 1'b1);
    fault_at(NodeA, 1, SRAM_STUCK0, 20, 2);
    fault_at(NodeA, 1, SRAM_STUCK1, 20, 9);
    fault_at(NodeA, 1, SRAM_STUCK0, 21, 14);
    memory(NodeA, 2, 5, 0, 32);
    fault_at(NodeA, 2, SRAM_STUCK1, 7, 1);
    fault_at(NodeA, 2, SRAM_STUCK1, 7, 5);
    fault_at(NodeA, 2, SRAM_STUCK0, 7, 30);
    fault(NodeA, 2, SRAM_STUCK0, 3, 12);
    fault(NodeA, 2, SRAM_STUCK0, 9, 12);
    fault(NodeA, 2, SRAM_STUCK1, 20, 12);
    memory(NodeA, 3, 4, 0, 8);
    for (int row = 1; row <= 3; row++) begin
      for (int i = 0; i < 3; i++) fault(NodeA, 3, SRAM_STUCK1, row, (row + 3 * i) % 8);
    end
    memory(NodeA, 4, 8, 3, 4);
    memory(NodeA, 5, 6, 1, 12, 1'b1);
    fault(NodeA, 5, SRAM_RISE, 4, 17);
    fault(NodeA, 5, SRAM_FALL, 27, 17);

    // node B: a map that needs the final allocation of two rows and two columns, a memory
    // outside the selection and one with an invalid descriptor
    memory(NodeB, 0, 9, 2, 32);
    fault(NodeB, 0, SRAM_STUCK1, 40, 7);
    fault(NodeB, 0, SRAM_STUCK0, 40, 70);
    fault(NodeB, 0, SRAM_STUCK1, 90, 7);
    fault(NodeB, 0, SRAM_STUCK1, 100, 33);
    fault(NodeB, 0, SRAM_STUCK0, 12, 120);
    fault(NodeB, 0, SRAM_STUCK0, 100, 127);
    memory(NodeB, 6, 5, 0, 16);
    fault(NodeB, 6, SRAM_STUCK1, 2, 2);
    memory(NodeB, 7, 5, 0, 16);
    fault(NodeB, 7, SRAM_STUCK1, 3, 3);
    memory(NodeB, 9, 6, 3, 32);
    fault(NodeB, 9, SRAM_FALL, 1, 200);
    sram_setup.describe(NodeB, 12, '{present: 1'b1, two_port: 1'b0, addr_bits: 4'd13,
                                     column_mux_log2: 2'd0, data_width_minus_one: 6'd7});
  endfunction

  enf_repair_invariant invariant = new();

  // the model takes the queued packets first, so that the slots are those the session will see
  task note_slots(input int node);
    env.settle();
    env.model.advance_to(longint'(cycle_count) - 4 + longint'(env.model.latency()));
    invariant.note(mem(node));
  endtask

  function void check_invariant(input int node, input string what);
    enf_mem_node state = mem(node);
    if (!mem_enable_bira) return;
    foreach (state.last_session[i]) begin
      int m = state.last_session[i].memory;
      string problem = invariant.judge(state, state.last_session[i],
                                       seen(node, 12 + m / 8, 2 * (m % 8) + 1),
                                       seen(node, 12 + m / 8, 2 * (m % 8) + 2));
      check(problem == "", $sformatf("%s: node %0d memory %0d breaks the repair invariant, %s",
                                     what, node, m, problem));
    end
    check(state.last_session.size() != 0, $sformatf("%s: node %0d tested no memory", what, node));
  endfunction

  function void check_session(input int node, input logic [MemPerNode-1:0] select,
                              input string what);
    enf_mem_node state = mem(node);
    check(seen(node, 4, 2) == select, $sformatf("%s: node %0d select %h, sent %h", what, node,
                                               seen(node, 4, 2), select));
    check(seen(node, 4, 3) == state.tested && seen(node, 4, 4) == state.failed,
          $sformatf("%s: node %0d tested %h failed %h, expected %h %h", what, node,
                    seen(node, 4, 3), seen(node, 4, 4), state.tested, state.failed));
    check(seen(node, 7, 2) == state.flags(), $sformatf(
          "%s: node %0d unrepairable flags %h, expected %h", what, node, seen(node, 7, 2),
          state.flags()));
    check(seen(node, 0, 1)[17:16] == 2'b10, $sformatf("%s: node %0d status %h not done", what,
                                                       node, seen(node, 0, 1)));
    if (state.log_unordered) check_unordered_log(node, what);
    check_invariant(node, what);
  endfunction

  task body();
    logic [WordWidth-1:0] setup = setup_word(4, 4'b0011, 1'b0, ALG_MARCH_C_MINUS);
    logic [MemPerNode-1:0] select_a = 32'h0000_003F;
    logic [MemPerNode-1:0] select_b = 32'h0000_1241;
    enf_mem_node state;

    env.begin_case("first test of both nodes");
    note_slots(NodeA);
    note_slots(NodeB);
    start_mbist(NodeA, select_a, setup);
    start_mbist(NodeB, select_b, setup);
    wait_sessions("first test");
    dump_state(1 << NodeA | 1 << NodeB, "first test");
    check_session(NodeA, select_a, "first test");
    check_session(NodeB, select_b, "first test");

    // the scenario holds what it claims, by the model
    state = mem(NodeA);
    check(state.tested == 32'h3F && state.failed == 32'h2F, $sformatf(
          "first test: model tested %h failed %h on node %0d", state.tested, state.failed, NodeA));
    if (mem_enable_bira) begin
      check(state.unrepairable == 32'h08, $sformatf("first test: model flags %h", state.unrepairable));
      check(state.pending_mask() == 32'h27, $sformatf("first test: model pending %h",
                                                     state.pending_mask()));
      check(mem(NodeB).pending_mask() == 32'h0241, $sformatf(
            "first test: model pending %h on node %0d", mem(NodeB).pending_mask(), NodeB));
    end

    env.begin_case("soft repair");
    action(NodeA, REPAIR_SOFT);
    action(NodeB, REPAIR_SOFT);
    dump_state(1 << NodeA | 1 << NodeB, "soft repair");
    if (mem_enable_bira) begin
      check(seen(NodeA, 7, 4) == 32'h27 && seen(NodeA, 7, 3) == '0, $sformatf(
            "soft repair: unfused %h pending %h", seen(NodeA, 7, 4), seen(NodeA, 7, 3)));
    end else begin
      check(seen(NodeA, 4, 1)[12:9] == CMD_ERR_NO_BIRA, $sformatf(
            "soft repair without BIRA: error code %0d", seen(NodeA, 4, 1)[12:9]));
    end

    env.begin_case("second test after the repair");
    action(NodeA, REPAIR_CLEAR_RESULTS);
    action(NodeB, REPAIR_CLEAR_RESULTS);
    note_slots(NodeA);
    note_slots(NodeB);
    start_mbist(NodeA, select_a, setup);
    start_mbist(NodeB, select_b, setup);
    wait_sessions("second test");
    dump_state(1 << NodeA | 1 << NodeB, "second test");
    check_session(NodeA, select_a, "second test");
    check_session(NodeB, select_b, "second test");
    if (mem_enable_bira) begin
      check(seen(NodeA, 4, 4) == 32'h08 && seen(NodeB, 4, 4) == '0, $sformatf(
            "second test: failed masks %h and %h, only the unrepairable memory may fail",
            seen(NodeA, 4, 4), seen(NodeB, 4, 4)));
    end

    // the repaired row of memory 0 now uses spare row 0, which fails later
    if (mem_enable_bira) begin
      enf_repair_reg_t slots = mem(NodeA).repair[0];
      enf_sram_array array = env.model.ctx.mem.array(NodeA, 0);
      env.begin_case("spare row fails after the repair");
      check(slots.row0_enable && !slots.row1_enable, $sformatf(
            "memory 0 repair %s, expected row slot 0 only", enf_mem_slots_text(slots)));
      fault(NodeA, 0, SRAM_STUCK0, array.rows, 9);
      action(NodeA, REPAIR_CLEAR_RESULTS);
      note_slots(NodeA);
      start_mbist(NodeA, 32'h1, setup);
      wait_sessions("bad spare");
      dump_state(1 << NodeA, "bad spare");
      check_invariant(NodeA, "bad spare");
      check(seen(NodeA, 4, 4) == 32'h1, $sformatf("bad spare: failed mask %h", seen(NodeA, 4, 4)));
      check(mem(NodeA).store[0].slots.row1_enable && mem(NodeA).store[0].slots.row1 == slots.row0,
            $sformatf("bad spare: model pending %s, expected row slot 1 at row %0d",
                      enf_mem_slots_text(mem(NodeA).store[0].slots), slots.row0));

      action(NodeA, REPAIR_SOFT);
      action(NodeA, REPAIR_CLEAR_RESULTS);
      note_slots(NodeA);
      start_mbist(NodeA, 32'h1, setup);
      wait_sessions("repaired spare");
      dump_state(1 << NodeA, "repaired spare");
      check_invariant(NodeA, "repaired spare");
      check(seen(NodeA, 4, 4) == '0 && seen(NodeA, 4, 3) == 32'h1, $sformatf(
            "repaired spare: tested %h failed %h", seen(NodeA, 4, 3), seen(NodeA, 4, 4)));
    end

    env.begin_case("clear BIRA state");
    action(NodeA, REPAIR_CLEAR_STORE);
    dump_state(1 << NodeA, "clear BIRA state");
    check(seen(NodeA, 7, 2) == '0 && seen(NodeA, 7, 4) == '0, $sformatf(
          "clear BIRA state: flags %h unfused %h", seen(NodeA, 7, 2), seen(NodeA, 7, 4)));
  endtask
endclass
