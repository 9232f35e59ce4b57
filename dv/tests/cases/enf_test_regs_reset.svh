class enf_test_regs_reset extends enf_test_ctrl;
  longint unsigned release_edge;

  function new(input enf_env env);
    super.new("top_regs_reset", env);
  endfunction

  // the driver queue takes the assertion and the first low cycle at one falling edge, so the
  // release edge is known once rst_n falls and a transfer can be set up ahead of it.
  task reset_core();
    int unsigned low_cycles = random_range(2, 8);
    longint unsigned old_release = env.driver.reset_release_edge;
    env.core_reset(low_cycles);
    @(negedge env.vif.rst_n);
    release_edge = cycle_count + low_cycles + 1;

    regs.reset();
    efuse.pulse_setting = 32'hF00;
    foreach (node_irq_seen[k]) node_irq_seen[k] = '0;
    foreach (node_lost[k]) node_lost[k] = 1'b0;
    command_done_irq = 1'b1;
    command_error_irq = 1'b0;
    error_events_cleared = 0;
    fork
      begin
        while (env.driver.reset_release_edge == old_release) @(negedge env.vif.clk);
        check(env.driver.reset_release_edge == release_edge, $sformatf(
              "core reset released at edge %0d, expected %0d",
              env.driver.reset_release_edge,
              release_edge
              ));
      end
    join_none
  endtask

  // one transfer whose setup cycle is the given cycle after the release, numbered as the
  // specification numbers them from the release edge (edge 1)
  task transfer_at(input int unsigned setup_cycle, input bit write,
                   input logic [ApbAddrWidth-1:0] addr, input enf_word_t data,
                   output enf_apb_result result);
    env.apb.transfer(write, addr, data, result, release_edge + setup_cycle, 1'b1);
    check(result.setup_edge == release_edge + setup_cycle, $sformatf(
          "apb %04h set up at edge %0d, meant for %0d",
          addr,
          result.setup_edge,
          release_edge + setup_cycle
          ));
  endtask

  // CFG_STAGE0 of a node read or written with its setup in the given cycle
  task window_access(input int unsigned setup_cycle, input bit write, input int unsigned node);
    logic [ApbAddrWidth-1:0] addr = enf_apb_driver::node_addr(node, 8);
    string what = $sformatf(
        "%s of node %0d CFG_STAGE0 set up in cycle %0d", write ? "write" : "read", node, setup_cycle
    );
    enf_word_t staged = random_word() & 32'h03FF_FFFF;
    enf_word_t previous = random_word() & 32'h03FF_FFFF | 32'h1;
    int unsigned open_cycle = setup_cycle + 1 < 6 ? 6 : setup_cycle + 1;
    enf_apb_result result;
    env.begin_case(what);

    // a value that the reset must clear
    write_node(node, 8, previous);
    env.settle();

    reset_core();
    transfer_at(setup_cycle, write, addr, staged, result);
    check(result.completed && !result.slverr, $sformatf(
          "%s: completed %0b pslverr %0b", what, result.completed, result.slverr));
    check(result.complete_edge == release_edge + open_cycle + env.node_count + 3, $sformatf(
          "%s: apb_pready high in cycle %0d, expected %0d",
          what,
          result.complete_edge - release_edge,
          open_cycle + env.node_count + 3
          ));
    model_sync();
    if (write) begin
      check(env.model.cfg_stage(int'(node), 0) == staged, $sformatf(
            "%s: the model holds %08h", what, env.model.cfg_stage(int'(node), 0)));
    end else begin
      check(result.rdata == '0, $sformatf("%s: data %08h, expected 0", what, result.rdata));
    end
    expect_reg(addr, env.model.cfg_stage(int'(node), 0), {what, ", read back"});
    wait_fuse_idle();
  endtask

  // NODE_PAGE read with its setup in cycle 0 or 1, which completes at edge 3 either way
  task block_read(input int unsigned setup_cycle);
    string what = $sformatf("NODE_PAGE read set up in cycle %0d", setup_cycle);
    enf_word_t expected;
    enf_word_t care;
    enf_apb_result result;
    env.begin_case(what);
    write_reg(16'h090, 32'h0000_000A);
    env.settle();

    reset_core();
    block_expect(16'h090, expected, care);
    transfer_at(setup_cycle, 1'b0, 16'h0090, '0, result);
    check(
        result.completed && !result.slverr && result.complete_edge == release_edge + 2 &&
          ((result.rdata ^ expected) & care) == '0,
        $sformatf(
        "%s: completed %0b at edge %0d of the reset, pslverr %0b, data %08h, expected %08h",
        what,
        result.completed,
        result.complete_edge - release_edge + 1,
        result.slverr,
        result.rdata,
        expected
        ));
    wait_fuse_idle();
  endtask

  // INFO of the first absent node, which answers as a block register does
  task absent_read(input int unsigned setup_cycle);
    string what = $sformatf(
        "absent node %0d INFO read set up in cycle %0d", env.node_count, setup_cycle
    );
    int unsigned open_cycle = setup_cycle + 1 < 2 ? 2 : setup_cycle + 1;
    enf_apb_result result;
    env.begin_case(what);
    reset_core();
    transfer_at(setup_cycle, 1'b0, enf_apb_driver::node_addr(env.node_count, 0), '0, result);
    check(
        result.completed && result.slverr && result.rdata == '0 &&
          result.complete_edge == release_edge + open_cycle,
        $sformatf(
        "%s: completed %0b, apb_pready in cycle %0d, pslverr %0b, data %08h, expected cycle %0d",
        what,
        result.completed,
        result.complete_edge - release_edge,
        result.slverr,
        result.rdata,
        open_cycle
        ));
    wait_fuse_idle();
  endtask

  task body();
    int unsigned last = env.node_count - 1;
    wait_fuse_idle();
    if ($test$plusargs("absent_nodes")) begin
      for (int unsigned setup_cycle = 0; setup_cycle <= 7; setup_cycle++) absent_read(setup_cycle);
      whole_state("end");
      return;
    end
    block_read(0);
    block_read(1);
    for (int unsigned setup_cycle = 0; setup_cycle <= 7; setup_cycle++) begin
      window_access(setup_cycle, 1'b0, 0);
      window_access(setup_cycle, 1'b1, 0);
      window_access(setup_cycle, 1'b0, last);
      window_access(setup_cycle, 1'b1, last);
      whole_state($sformatf("setup cycle %0d", setup_cycle));
    end
  endtask
endclass
