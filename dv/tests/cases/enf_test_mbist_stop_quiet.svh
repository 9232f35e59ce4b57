// MBIST sessions stopped far down the ring and then left without a ring word while the status
// registers are read. At these nodes the stop comes before the model has decided the grant, so
// the session must settle from the scheduler alone.
class enf_test_mbist_stop_quiet extends enf_test_mbist_base;
  localparam int Tested = 40;
  localparam int Flagged = 50;
  localparam int Ended = 55;
  localparam int Ungranted = 60;
  localparam int Quiet = 1200;
  localparam int Restore = 400;

  int unsigned reads_full;

  function new(input enf_env env, input string name);
    super.new(name, env);
    trace_checks = 1'b1;

    // two memories of 20 operations each on one lane, a fault in each
    memory(Tested, 0, 2, 0, 8);
    fault(Tested, 0, SRAM_STUCK1, 1, 5);
    memory(Tested, 1, 2, 0, 8);
    fault(Tested, 1, SRAM_STUCK1, 2, 3);

    // three rows of three failing bits, more rows than the spares, and a second memory that
    // keeps the session going
    memory(Flagged, 0, 2, 0, 8);
    for (int row = 0; row < 3; row++) begin
      for (int i = 0; i < 3; i++) fault(Flagged, 0, SRAM_STUCK1, row, row + 2 * i);
    end
    memory(Flagged, 1, 2, 0, 8);

    memory(Ended, 0, 2, 0, 8);
    fault(Ended, 0, SRAM_STUCK1, 3, 7);

    memory(Ungranted, 0, 2, 0, 8);
    memory(Ungranted, 1, 2, 0, 8);
    fault(Ungranted, 1, SRAM_STUCK1, 0, 0);
  endfunction

  function logic [WordWidth-1:0] setup();
    return setup_word(1, 4'b0001, 1'b0, ALG_MATS_PLUS);
  endfunction

  // BIST_STATUS in the cycle that the read returns it, in full
  task read_bist_status(input string what);
    enf_apb_result result;
    enf_word_t expected;
    enf_word_t care;
    env.apb.transfer(1'b0, 16'h0054, '0, result);
    model_sync();
    env.model.bist_status_at(longint'(result.complete_edge) - 1, expected, care);
    check(result.completed && !result.slverr && care == '1 && result.rdata == expected, $sformatf(
          "%s: BIST_STATUS read in cycle %0d gives %08h, the model %08h (care %08h)",
          what,
          result.complete_edge - 1,
          result.rdata,
          expected,
          care
          ));
  endtask

  // A node register through the window, with the cycle in which the read samples the node. The
  // access enters the control ring NODE_COUNT + 3 cycles before it completes.
  task read_window(input int node, input int unsigned register, output enf_word_t data,
                   output bit slverr, output longint sample);
    enf_apb_result result;
    env.apb.transfer(1'b0, enf_apb_driver::node_addr(node, register), '0, result);
    data   = result.rdata;
    slverr = !result.completed || result.slverr;
    sample = longint'(result.complete_edge) - longint'(env.node_count) - 2 + longint'(node);
    model_sync();
  endtask

  task select_page(input int page);
    enf_apb_result result;
    env.apb.transfer(1'b1, 16'h0090, 32'(page), result);
    check(result.completed && !result.slverr, "NODE_PAGE write");
  endtask

  // One status register of the node against the model. A read after the settling window of the
  // stop must be compared in full.
  task read_node_state(input int node, input int choice, input longint stop, input bit powered,
                       input string what);
    enf_model_world world = env.model.worlds[0];
    enf_mem_node state;
    enf_word_t data;
    enf_word_t expected;
    enf_word_t care;
    bit slverr;
    longint sample;
    string name;
    int page = choice < 3 ? 0 : choice < 8 ? 4 : 7;
    int index = choice < 8 ? choice - 2 : 2;
    if (page != 0) select_page(page);
    case (choice)
      0: name = "STATUS";
      1: name = "IRQ_STATUS";
      2: name = "UNREPAIRABLE";
      default: name = $sformatf("PAGE %0d word %0d", page, index);
    endcase
    read_window(node, choice == 0 ? 1 : choice == 1 ? 2 : choice == 2 ? 4 : 15 + index, data,
                slverr, sample);
    world = env.model.worlds[0];
    state = mem(node);
    case (choice)
      0: begin
        if (env.driver.enable_state[node] && powered) begin
          logic [WordWidth-1:0] words[$];
          env.model.node_page0(node, words);
          expected = words[0];
          care = state.status_care(sample) & world.scan[node].status_care(sample);
        end else begin
          expected = unavailable_word(node, world.lost_at(node, sample));
          care = '1;
        end
      end
      1: begin
        logic [8:0] status;
        logic [8:0] status_care;
        env.model.node_irq(node, status, status_care);
        expected = 32'(status);
        care = {23'h7F_FFFF, status_care};
      end
      2: begin
        enf_node_status_t known = state.status_care(sample);
        expected = 32'(state.flags());
        care = known.unrepairable ? '1 : '0;
      end
      default: begin
        expected = state.page_word(page, index);
        care = state.page_care(page, index, sample);
      end
    endcase
    check(slverr == (page != 0 && !powered) && ((data ^ expected) & care) == '0, $sformatf(
          "%s: node %0d %s sampled in cycle %0d gives %08h err %0b, the model %08h (care %08h)",
          what,
          node,
          name,
          sample,
          data,
          slverr,
          expected,
          care
          ));
    if (page != 0 && !powered) return;
    if (sample >= stop + 1 + MemSettleCycles) begin
      check(care == '1, $sformatf(
            "%s: node %0d %s sampled in cycle %0d, %0d cycles after the stop, is not known in full (care %08h)",
            what,
            node,
            name,
            sample,
            sample - stop,
            care
            ));
      if (care == '1) reads_full++;
    end
  endtask

  // Status registers read one after another from the stop on, with no ring word. The node is
  // enabled or powered again halfway, which sends no word either.
  task read_quietly(input int node, input longint stop, input bit power_off, input string what);
    bit restored = 1'b0;
    bit powered = !power_off;
    int choice = 0;
    while (longint'(cycle_count) < stop) @(negedge env.vif.clk);
    while (longint'(cycle_count) < stop + Quiet) begin
      if (!restored && longint'(cycle_count) >= stop + Restore) begin
        if (power_off) begin
          env.driver.push_power(node, 1'b1);
          env.driver.push_idle(20);
          env.driver.wait_idle();
          powered = 1'b1;
        end else begin
          logic [MaxNodeCount-1:0] enables = env.driver.enable_written;
          enables[node] = 1'b1;
          env.write_node_enable(enables);
        end
        restored = 1'b1;
      end
      read_bist_status(what);
      read_node_state(node, choice, stop, powered, what);
      choice = (choice + 1) % 9;
    end
  endtask

  // A session started alone at the scheduler and stopped a number of cycles after its grant
  task quiet_stop(input int node, input logic [WordWidth-1:0] select, input int offset,
                  input bit power_off, input string what);
    longint stop;
    env.begin_case(what);
    env.driver.wait_idle();
    start_mbist(node, select, setup());
    predict();
    stop = schedule.grant_cycle[node] + offset;
    if (power_off) begin
      power_at(stop, node, 1'b0);
      env.driver.wait_idle();
    end else begin
      enable_at(stop - 2, node, 1'b0);
    end
    check(stop_edge(node) == stop, $sformatf(
          "%s: node %0d stopped in cycle %0d, planned for %0d", what, node, stop_edge(node), stop));
    read_quietly(node, stop, power_off, what);

    schedule.stop(node, stop);
    open_sessions = '0;
    dump_state(1 << node, what);
    check_trace(what);
    for (int index = 1; index <= 5; index++) expect_model_word(node, 4, index, what);
    note($sformatf(
         "%s: node %0d page 4 words 1 to 5 %h %h %h %h %h, unrepairable %h",
         what,
         node,
         seen(
             node, 4, 1
         ),
         seen(
             node, 4, 2
         ),
         seen(
             node, 4, 3
         ),
         seen(
             node, 4, 4
         ),
         seen(
             node, 4, 5
         ),
         seen(
             node, 7, 2
         )
         ));
  endtask

  task body();
    if (env.node_count <= Ungranted) begin
      check(1'b0, $sformatf(
            "%s needs more than %0d nodes, the build has %0d", name, Ungranted, env.node_count));
      return;
    end

    // the fuse load after reset holds grants, so it must be over first
    env.driver.push_idle(400);

    // the first memory has completed and the second has started, with no record yet
    quiet_stop(Tested, 32'h3, 35, 1'b0, "disable after the first memory");

    // the unrepairable result reached the always-on flag before the power-off
    quiet_stop(Flagged, 32'h3, 44, 1'b1, "power-off after an unrepairable memory");

    // the session ended in the design, unseen by the test, seven cycles before the power-off
    quiet_stop(Ended, 32'h1, 44, 1'b1, "power-off after the session ended");

    // the grant given in the stop cycle appears in the next and is never used
    quiet_stop(Ungranted, 32'h3, -1, 1'b0, "disable in the cycle before the grant");

    check(reads_full >= 30, $sformatf(
          "only %0d node registers compared in full after the stops", reads_full));
    note($sformatf("%0d node registers compared in full after the stops", reads_full));
  endtask
endclass
