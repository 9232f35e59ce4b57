`include "enf_repair_invariant.svh"

// burns and loads against the memory tests that produced them
class enf_test_fuse_repair extends enf_test_fuse;
  localparam int unsigned RetestNode = 7;

  enf_repair_invariant invariant = new();

  function new(input enf_env env, input string name, input enf_fuse_case_e kind);
    super.new(env, name, kind);
  endfunction

  // slots of the nodes before their memory tests, once the model has taken every queued packet
  task note_slots(input logic [MaxNodeCount-1:0] nodes);
    env.settle();
    model_sync();
    for (int unsigned node = 0; node < env.node_count; node++) begin
      if (nodes[node]) invariant.note(env.model.mem_node(node));
    end
  endtask

  task shown_entry(input int unsigned node, input int unsigned m, output enf_word_t rows,
                   output enf_word_t columns);
    bit slverr;
    write_reg(16'h090, 32'(12 + m / 8));
    read_node(node, 16 + 2 * (m % 8), rows, slverr);
    read_node(node, 17 + 2 * (m % 8), columns, slverr);
    write_reg(16'h090, 32'h0);
  endtask

  // result store entries of the memories just tested, judged without the BIRA algorithm
  task check_invariant(input int unsigned node, input string what);
    enf_mem_node state;
    model_sync();
    state = env.model.mem_node(node);
    if (!mem_enable_bira) return;
    foreach (state.last_session[i]) begin
      enf_word_t rows;
      enf_word_t columns;
      string problem;
      int unsigned m = state.last_session[i].memory;
      shown_entry(node, m, rows, columns);
      problem = invariant.judge(state, state.last_session[i], rows, columns);
      check(problem == "", $sformatf("%s: node %0d memory %0d breaks the repair invariant, %s",
                                     what, node, m, problem));
    end
    check(state.last_session.size() != 0, $sformatf("%s: node %0d tested no memory", what, node));
  endtask

  // a memory test of every node with the invariant after it
  task judged_memory_test(input string what);
    note_slots('1);
    memory_test();
    for (int unsigned node = 0; node < env.node_count; node++) check_invariant(node, what);
  endtask

  function void setup_fuses();
    enf_fuse_record_t records[$];
    int unsigned address = 0;
    case (kind)
      FUSE_RETEST: begin
        memory(RetestNode, 0, 7, 2, 8);

        // a row with three failing bits in one word, and a column that fails on three rows
        fault(RetestNode, 0, 5, 1);
        fault(RetestNode, 0, 5, 5, 1'b0);
        fault(RetestNode, 0, 5, 9);
        fault(RetestNode, 0, 10, 10);
        fault(RetestNode, 0, 20, 10, 1'b0);
        fault(RetestNode, 0, 30, 10);
      end
      FUSE_STUCK, FUSE_SOFT: begin
        random_records(kind == FUSE_SOFT ? 12 : 8, records, env.node_count);
        address = preload_block(address, records);
        describe_memories();
        random_faults(6, 2);
        if (kind == FUSE_SOFT) begin
          // three rows with three failing bits each are more than the spare rows cover
          for (int unsigned row = 2; row < 12; row += 4) begin
            for (int unsigned column = 0; column < 12; column += 4) fault(3, 1, row, column);
          end
        end
      end
      default: ;
    endcase
    image_end = address;
    note($sformatf("fuse image of %0d words", image_end));
  endfunction

  // A burn whose merges and removals are watched through APB: once a memory's pending mask bit
  // reads clear, its repair register must already drive the merged slots.
  task watched_burn(input int unsigned node, input int unsigned memory, input string when);
    enf_word_t status;
    enf_word_t pending;
    bit slverr;
    int unsigned seen_pending = 0;
    int unsigned seen_removed = 0;
    enf_repair_reg_t expected;
    write_reg(16'h090, 32'd7);
    env.model.ctx.fuse_open_until = 64'h7FFF_FFFF_FFFF_FFFF;
    write_reg(16'h060, 32'(CTRL_REPAIR_BURN));
    command_done_irq = 1'b1;
    if (command_failed()) command_error_irq = 1'b1;
    expected = env.fuse.repair_reg(node, memory);
    do begin
      read_node(node, 18, pending, slverr);
      if (!slverr && pending[memory]) seen_pending++;
      if (!slverr && !pending[memory] && seen_pending != 0) begin
        seen_removed++;
        check(repair_outputs[node][memory] == expected, $sformatf(
              "%s: memory %0d left the result store at edge %0d while mem_repair is %h, %s %h",
              when, memory, cycle_count, repair_outputs[node][memory], "the merged register is",
              expected));
      end
      read_reg(16'h070, status, slverr);
    end while (status[12] || status[20:18] != '0);
    commands_idle();
    write_reg(16'h090, 32'h0);
    check(seen_pending != 0 && seen_removed != 0, $sformatf(
          "%s: pending slots of memory %0d seen %0d times before and %0d times after the burn",
          when, memory, seen_pending, seen_removed));
  endtask

  // case 4 of the second review: burned slots are fused and taken in the next test
  task retest();
    int unsigned pending_slots;
    enf_mem_node state;
    enf_repair_reg_t burned;
    write_reg(16'h074, 32'd3);

    env.begin_case("first test and burn");
    note_slots(1 << RetestNode);
    void'(env.send(mbist_packet(DEST_UNICAST, RetestNode, 32'h1)));
    env.settle();
    wait_memory_tests(1 << RetestNode);
    check_invariant(RetestNode, "first test");
    check_results("first test", pending_slots);
    state = env.model.mem_node(RetestNode);
    check(state.store[0].slots.row0_enable && state.store[0].slots.column0_enable &&
          !state.store[0].slots.row1_enable && !state.store[0].slots.column1_enable, $sformatf(
          "first test: the model holds%s, expected row slot 0 and column slot 2",
          enf_mem_slots_text(state.store[0].slots)));
    watched_burn(RetestNode, 0, "first burn");
    burned = env.fuse.repair_reg(RetestNode, 0);
    check(env.fuse.rows_word(RetestNode, 0)[10] && env.fuse.columns_word(RetestNode, 0)[10],
          "first burn: the model did not fuse the burned slots");
    whole_state("after the first burn");
    check_results("after the first burn", pending_slots);
    check(pending_slots == 0, "first burn: the model keeps pending slots");

    // the spare row of slot 0 fails, and a new column fails on three rows
    env.begin_case("second test over fused slots");
    fault(RetestNode, 0, 32, 3);
    fault(RetestNode, 0, 1, 17);
    fault(RetestNode, 0, 2, 17, 1'b0);
    fault(RetestNode, 0, 3, 17);
    note_slots(1 << RetestNode);
    void'(env.send(mbist_packet(DEST_UNICAST, RetestNode, 32'h1)));
    env.settle();
    wait_memory_tests(1 << RetestNode);
    check_invariant(RetestNode, "second test");
    check_results("second test", pending_slots);
    state = env.model.mem_node(RetestNode);
    check(!state.store[0].slots.row0_enable && !state.store[0].slots.column0_enable &&
          state.store[0].slots.row1_enable && state.store[0].slots.row1 == burned.row0 &&
          state.store[0].slots.column1_enable, $sformatf(
          "second test: the model holds%s, expected row slot 1 at row %0d and column slot 3",
          enf_mem_slots_text(state.store[0].slots), burned.row0));
    check(env.fuse.repair_reg(RetestNode, 0) == burned, "second test changed the repair register");
    whole_state("after the second test");

    env.begin_case("second burn");
    watched_burn(RetestNode, 0, "second burn");
    whole_state("after the second burn");

    env.begin_case("third test after both burns");
    clear_results(DEST_UNICAST, RetestNode);
    void'(env.send(mbist_packet(DEST_UNICAST, RetestNode, 32'h1)));
    env.settle();
    wait_memory_tests(1 << RetestNode);
    check_results("third test", pending_slots);
    check(env.model.mem_node(RetestNode).failed == '0, "third test: the model expects a fail");
    check_page(RetestNode, 4, "third test");

    env.begin_case("run-time load and a fourth test");
    repair_command(CTRL_LOAD_FUSE);
    whole_state("after a run-time load");
    clear_results(DEST_UNICAST, RetestNode);
    void'(env.send(mbist_packet(DEST_UNICAST, RetestNode, 32'h1)));
    env.settle();
    wait_memory_tests(1 << RetestNode);
    check(env.model.mem_node(RetestNode).failed == '0, "fourth test: the model expects a fail");
    check_page(RetestNode, 4, "fourth test");
    whole_state("after the fourth test");
  endtask

  // R7 of the first review: a burn stopped by a bit that will not blow is skipped by the loader
  task stuck_bit();
    int unsigned pending_slots;
    write_reg(16'h074, 32'd3);
    for (int unsigned round = 0; round < 2; round++) begin
      string when = round == 0 ? "record word" : "done bit";
      env.begin_case($sformatf("stuck %s", when));
      if (round != 0) random_faults(4, 2);
      judged_memory_test($sformatf("memory test before the stuck %s", when));
      check_results($sformatf("memory test before the stuck %s", when), pending_slots);
      check(pending_slots != 0, "no pending slot to burn");
      check(stick_next_burn(round == 0 ? 1 : 0, round == 0 ? 32 : 31), "no bit to mark stuck");
      repair_command(CTRL_REPAIR_BURN);
      check(env.fuse.burn_error && !env.fuse.burn_done, "the model expects the burn to verify");
      whole_state($sformatf("after a burn with a stuck %s", when));
      check_results($sformatf("after a burn with a stuck %s", when), pending_slots);
      check(pending_slots != 0, "a failed burn emptied the model's result stores");

      env.begin_case($sformatf("load past the block with the stuck %s", when));
      repair_command(CTRL_LOAD_FUSE);
      check(env.fuse.load_done && !env.fuse.load_error && !env.fuse.header_error,
            "the model cannot walk past the failed block");
      whole_state($sformatf("after a load past the stuck %s", when));

      env.begin_case($sformatf("good burn after the stuck %s", when));
      repair_command(CTRL_REPAIR_BURN);
      check(env.fuse.burn_done, "the model expects the second burn to fail");
      whole_state($sformatf("after a good burn behind the stuck %s", when));
      repair_command(CTRL_LOAD_FUSE);
      whole_state($sformatf("after a load of both blocks behind the stuck %s", when));
    end

    env.begin_case("load at reset past both failed blocks");
    reset_and_load();
    whole_state("after a core reset");
  endtask

  // command 4 against the model's soft repair of every memory
  task soft_load();
    int unsigned pending_slots;
    env.begin_case("memory test");
    judged_memory_test("first memory test");
    check_results("first memory test", pending_slots);
    check(pending_slots != 0, "no pending slot to soft-repair");
    check(env.model.mem_node(3).flags()[1], "the model finds memory 1 of node 3 repairable");
    whole_state("after the first memory test");

    env.begin_case("repair load src=bira");
    repair_command(CTRL_LOAD_BIRA);
    whole_state("after load src=bira");
    check_results("after load src=bira", pending_slots);
    check(pending_slots == 0, "the model keeps pending slots after soft repair");

    env.begin_case("memory test after soft repair");
    clear_results(DEST_BROADCAST, 0);
    judged_memory_test("second memory test");
    check_results("second memory test", pending_slots);
    for (int unsigned node = 0; node < env.node_count; node++) check_page(node, 4, "second test");
    whole_state("after the second memory test");

    env.begin_case("run-time load keeps soft repairs");
    repair_command(CTRL_LOAD_FUSE);
    whole_state("after a run-time load");

    env.begin_case("burn of the soft repairs");
    write_reg(16'h074, 32'd3);
    repair_command(CTRL_REPAIR_BURN);
    whole_state("after burning the soft repairs");
  endtask

  // a core reset and the load after it, with the block state that the reset returns to
  task reset_and_load();
    longint unsigned old_release = env.driver.reset_release_edge;
    env.core_reset(10);
    env.driver.push_idle(30);
    while (env.driver.reset_release_edge == old_release) @(negedge env.vif.clk);
    env.driver.wait_idle();
    while (cycle_count < env.driver.reset_release_edge) @(negedge env.vif.clk);
    regs.reset();
    efuse.pulse_setting = 32'hF00;
    foreach (node_irq_seen[k]) node_irq_seen[k] = '0;
    command_done_irq = 1'b1;
    command_error_irq = env.fuse.load_error || env.fuse.header_error;
    wait_fuse_idle();
  endtask

  task body();
    wait_fuse_idle();
    case (kind)
      FUSE_RETEST: retest();
      FUSE_STUCK: stuck_bit();
      FUSE_SOFT: soft_load();
      default: ;
    endcase
  endtask
endclass
