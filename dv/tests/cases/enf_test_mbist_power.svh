// Partition power cycles and a disable, between sessions and in the middle of one. A node that
// stops returns its lanes to a node waiting under the cap while a third node tests on.
class enf_test_mbist_power extends enf_test_mbist_base;
  localparam int Node = 4;
  localparam int Other = 6;
  localparam int Waiter = 1;

  function new(input enf_env env, input string name = "top_mbist_power");
    super.new(name, env);
    memory(Node, 0, 6, 1, 8);
    fault(Node, 0, SRAM_STUCK1, 7, 3);
    memory(Node, 1, 4, 0, 8);
    for (int row = 4; row <= 6; row++) begin
      for (int i = 0; i < 3; i++) fault(Node, 1, SRAM_STUCK0, row, (row + 2 * i) % 8);
    end
    memory(Node, 2, 11, 2, 16, 1'b1);
    fault(Node, 2, SRAM_STUCK1, 300, 40);
    for (int m = 0; m < 6; m++) begin
      memory(Other, m, 8, 1, 8);
      fault(Other, m, SRAM_STUCK0, m, m);
    end
    memory(Waiter, 0, 7, 1, 8, 1'b1);
    memory(Waiter, 1, 6, 0, 16);
    fault(Waiter, 1, SRAM_STUCK1, 9, 11);
    trace_checks = 1'b1;
  endfunction

  // last operation of a node's memories, where its lanes stopped
  function longint last_operation(input int node);
    longint last = -1;
    for (int m = 0; m < int'(MemPerNode); m++) begin
      enf_sram_burst bursts[$];
      sram_trace.since(node, m, trace_from, bursts);
      foreach (bursts[b]) if (bursts[b].last_cycle > last) last = bursts[b].last_cycle;
    end
    return last;
  endfunction

  // Node stops with 2 lanes while Other tests on one lane and Waiter waits for two under a cap
  // of three.
  task stop_in_session(input bit power_off, input string what);
    longint stop;
    enf_apb_result result;
    env.begin_case(what);
    set_cap(3);
    start_mbist(Other, 32'h3F, setup_word(1, 4'b0011, 1'b0, ALG_MARCH_C_MINUS));
    start_mbist(Node, 32'h5, setup_word(2, 4'b0001, 1'b0, ALG_MARCH_C_MINUS));
    start_mbist(Waiter, 32'h3, setup_word(2, 4'b0101, 1'b1, ALG_MARCH_C_MINUS));
    env.driver.push_idle(3000);
    if (power_off) begin
      power_cycle(Node, 100);
    end else begin
      env.driver.push_enable(Node, 1'b0);
      env.driver.push_idle(100);
      env.driver.push_enable(Node, 1'b1);
      env.driver.push_idle(20);
    end
    open_sessions[Node] = 1'b0;
    wait_sessions(what);

    stop = stop_edge(Node);
    register_launches();
    schedule.stop(Node, stop);
    predict();
    dump_state(1 << Node | 1 << Other | 1 << Waiter, what);
    check_trace(what);
    check(last_operation(Node) <= stop, $sformatf(
          "%s: node %0d operated in cycle %0d after its stop in cycle %0d",
          what,
          Node,
          last_operation(
              Node
          ),
          stop
          ));
    check(schedule.first_operation(Waiter, 0) > stop, $sformatf(
          "%s: the waiting node was expected to start after the stop in cycle %0d", what, stop));
    env.apb.transfer(1'b0, 16'h0054, '0, result);
    check(result.completed && result.rdata[16:0] == '0, $sformatf(
          "%s: BIST_STATUS %h, expected no lanes, sessions or waiting nodes", what, result.rdata));
    check(seen(Other, 4, 3) == 32'h3F && seen(Waiter, 4, 3) == 32'h3, $sformatf(
          "%s: tested %h on the other node and %h on the waiting one",
          what,
          seen(
              Other, 4, 3
          ),
          seen(
              Waiter, 4, 3
          )
          ));
  endtask

  task power_cycle(input int node, input int off_cycles);
    env.driver.push_power(node, 1'b0);
    env.driver.push_idle(off_cycles);
    env.driver.push_power(node, 1'b1);
    env.driver.push_idle(20);
  endtask

  task body();
    logic [WordWidth-1:0] setup = setup_word(1, 4'b0001, 1'b0, ALG_MARCH_C_MINUS);
    enf_repair_reg_t repaired;
    enf_word_t tested_before;
    enf_mem_node state;

    env.begin_case("repair before the power cycle");
    env.driver.push_idle(400);
    start_mbist(Node, 32'h3, setup_word(2, 4'b0011, 1'b1, ALG_MARCH_C_MINUS));
    wait_sessions("repair before the power cycle");
    check_trace("repair before the power cycle");
    action(Node, REPAIR_SOFT);
    dump_state(1 << Node, "repair before the power cycle");
    state = mem(Node);
    repaired = state.repair[0];
    if (mem_enable_bira) begin
      check(repaired != '0 && mem(Node).unrepairable == 32'h2, $sformatf(
            "model repair %s flags %h", enf_mem_slots_text(repaired), mem(Node).unrepairable));
    end

    env.begin_case("power cycle");
    power_cycle(Node, 50);
    dump_state(1 << Node, "power cycle");
    check(seen(Node, 0, 1) [7] == 1'b1, $sformatf(
          "power cycle: results_lost not set in %h", seen(Node, 0, 1)));
    check(seen(Node, 8, 1) == mem(Node).page_word(8, 1) && seen(Node, 7, 2) == mem(Node).flags(),
          $sformatf("power cycle: repair word %h flags %h", seen(Node, 8, 1), seen(Node, 7, 2)));
    check(seen(Node, 4, 1) == '0 && seen(Node, 12, 1) == '0 && seen(Node, 7, 3) == '0, $sformatf(
          "power cycle: partition state %h %h %h",
          seen(
              Node, 4, 1
          ),
          seen(
              Node, 12, 1
          ),
          seen(
              Node, 7, 3
          )
          ));

    // power-off and disable in the middle of a session
    stop_in_session(1'b1, "power-off in a session");
    check(seen(Node, 4, 1) == '0 && seen(Node, 4, 3) == '0, $sformatf(
          "power-off in a session: MBIST state %h tested %h", seen(Node, 4, 1), seen(Node, 4, 3)));
    check(seen(Node, 8, 1) == mem(Node).page_word(8, 1), $sformatf(
          "power-off in a session: repair word %h", seen(Node, 8, 1)));

    stop_in_session(1'b0, "disable in a session");
    check(seen(Node, 4, 1) [12:9] == CMD_ERR_STOPPED && seen(Node, 4, 1) [23:16] == 8'd1 && seen(
          Node, 4, 1) [7:6] == 2'b10, $sformatf(
          "disable in a session: MBIST state %h", seen(Node, 4, 1)));
    check(seen(Node, 4, 3) == 32'h1 && mem(Node).tested == 32'h1, $sformatf(
          "disable in a session: tested %h, only memory 0 can have completed", seen(Node, 4, 3)));
    check(seen(Node, 0, 1) [17:16] == 2'b10, $sformatf(
          "disable in a session: status %h", seen(Node, 0, 1)));

    // a node disabled while it waits for its grant never tests, and the queue goes on
    tested_before = seen(Node, 4, 3);
    env.begin_case("disable while waiting for a grant");
    set_cap(2);
    start_mbist(Other, 32'h3, setup_word(2, 4'b0001, 1'b0, ALG_MARCH_C_MINUS));
    start_mbist(Node, 32'h1, setup);
    env.driver.push_idle(500);
    env.driver.push_enable(Node, 1'b0);
    env.driver.push_idle(100);
    env.driver.push_enable(Node, 1'b1);
    env.driver.push_idle(20);
    open_sessions[Node] = 1'b0;
    wait_sessions("disable while waiting for a grant");
    register_launches();
    schedule.stop(Node, stop_edge(Node));
    predict();
    check(!schedule.grant_cycle.exists(Node), $sformatf(
          "disable while waiting for a grant: the schedule grants node %0d before its stop", Node));
    dump_state(1 << Node | 1 << Other, "disable while waiting for a grant");
    check_trace("disable while waiting for a grant");
    check(seen(Node, 4, 1) [12:9] == CMD_ERR_STOPPED && seen(Node, 4, 1) [23:16] == 8'd2 && seen(
          Node, 4, 1) [7:6] == 2'b10 && seen(Node, 4, 1) [5:3] == '0 && seen(Node, 4, 3
          ) == tested_before, $sformatf(
          "disable while waiting for a grant: MBIST state %h tested %h",
          seen(
              Node, 4, 1
          ),
          seen(
              Node, 4, 3
          )
          ));
    begin
      enf_apb_result result;
      env.apb.transfer(1'b0, 16'h0054, '0, result);
      check(result.completed && result.rdata[16:0] == '0, $sformatf(
            "disable while waiting for a grant: BIST_STATUS %h", result.rdata));
    end

    // a disable after the last done pulse stops nothing and records no error
    env.begin_case("disable after the last done pulse");
    start_mbist(Node, 32'h1, setup);
    predict();
    begin
      longint last_done = schedule.fall_cycle[Node] - 2;
      while (cycle_count < last_done + 4) @(negedge env.vif.clk);
    end
    env.driver.push_enable(Node, 1'b0);
    env.driver.push_idle(20);
    env.driver.push_enable(Node, 1'b1);
    env.driver.push_idle(20);
    wait_sessions("disable after the last done pulse");
    dump_state(1 << Node, "disable after the last done pulse");
    check_trace("disable after the last done pulse");
    check(stop_edge(Node) > schedule.fall_cycle[Node] - 2, $sformatf(
          "disable after the last done pulse: disable seen in cycle %0d, last done pulse in %0d",
          stop_edge(
              Node
          ),
          schedule.fall_cycle[Node] - 2
          ));
    for (int index = 1; index <= 4; index++) begin
      expect_model_word(Node, 4, index, "disable after the last done pulse");
    end

    // a final power cycle leaves a state that the model knows exactly
    env.begin_case("final power cycle");
    power_cycle(Node, 20);
    start_mbist(Node, 32'h1, setup);
    wait_sessions("final power cycle");
    dump_state(1 << Node, "final power cycle");
    check_trace("final power cycle");
    check(seen(Node, 4, 3) == 32'h1, $sformatf("final power cycle: tested %h", seen(Node, 4, 3)));
  endtask
endclass
