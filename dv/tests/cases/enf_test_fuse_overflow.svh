// repair commands that meet a full queue in the cycle of a start and behind a running command
class enf_test_fuse_overflow extends enf_test_fuse;
  localparam int unsigned LongNode = 2;
  localparam int unsigned WaitNode = 5;

  int unsigned queued[$] = '{CTRL_REPAIR_ANALYZE, CTRL_LOAD_BIRA, CTRL_REPAIR_ANALYZE,
                             CTRL_LOAD_BIRA};

  function new(input enf_env env, input string name, input enf_fuse_case_e kind);
    super.new(env, name, kind);
  endfunction

  // a full block read at the longest latency keeps a run-time load busy for thousands of cycles
  function void setup_fuses();
    efuse.latency_min = 12;
    efuse.latency_max = 12;
    env.fuse.read_latency_min = 12;
    image_end = full_block(0, 1'b0);
    memory(LongNode, 0, 10, 2, 8);
    fault(LongNode, 0, 21, 6);
    memory(WaitNode, 0, 6, 2, 8);
    fault(WaitNode, 0, 5, 9);
  endfunction

  task send_command(input enf_word_t word);
    void'(env.send(env.make_packet(OP_CTRL, DEST_CONTROLLER, 0, 1'b0, '{word})));
  endtask

  // the model must know the scheduler word in full here
  task expect_bist_status_full(input string what);
    enf_apb_result result;
    enf_word_t expected;
    enf_word_t care;
    env.apb.transfer(1'b0, 16'h0054, '0, result);
    model_sync();
    env.model.bist_status_at(longint'(result.complete_edge) - 1, expected, care);
    check(care == '1, $sformatf("%s: the model leaves BIST_STATUS open (care %08h) in cycle %0d",
                                what, care, result.complete_edge - 1));
    check(result.completed && !result.slverr && result.rdata == expected, $sformatf(
          "%s: BIST_STATUS read in cycle %0d gives %08h, expected %08h", what,
          result.complete_edge - 1, result.rdata, expected));
    if (care == '1) sched_reads_exact++;
  endtask

  task expect_fuse_status(input string what);
    enf_apb_result result;
    enf_word_t expected;
    enf_word_t care;
    env.apb.transfer(1'b0, 16'h0070, '0, result);
    model_sync();
    expected = env.fuse.status_at(longint'(result.complete_edge) - 1);
    care = env.fuse.status_care_at(longint'(result.complete_edge) - 1);
    check(care[20:18] == '1, $sformatf("%s: the model leaves the queue level open", what));
    check(result.completed && ((result.rdata ^ expected) & care) == '0, $sformatf(
          "%s: FUSE_STATUS %08h, expected %08h (care %08h)", what, result.rdata, expected, care));
  endtask

  // A CTRL command reaches the queue in the cycle after the edge that samples its trailer. The
  // packet is queued after a rising edge, so that the driver takes its first cycle at the next
  // falling edge, and the idle words before it place the trailer.
  task ctrl_at(input longint arrival, input int unsigned code, output enf_tp_mark mark);
    longint lead;
    @(posedge env.vif.clk);
    #1;
    lead = arrival - longint'(cycle_count) - 4;
    check(lead >= 0 && !env.driver.busy(), $sformatf(
          "CTRL command for cycle %0d queued too late, in cycle %0d", arrival, cycle_count));
    if (lead < 0) lead = 0;
    mark = env.send(env.make_packet(OP_CTRL, DEST_CONTROLLER, 0, 1'b0, '{32'(code)}), int'(lead));
  endtask

  // A COMMAND write reaches the queue in the cycle of the edge that completes it.
  task write_at(input longint arrival, input int unsigned code, input string what);
    enf_apb_result result;
    env.apb.transfer(1'b1, 16'h060, 32'(code), result, longint'(arrival) - 1, 1'b1);
    check(result.completed && !result.slverr && longint'(result.complete_edge) == arrival,
          $sformatf("%s: COMMAND write completed at edge %0d, aimed at %0d", what,
                    result.complete_edge, arrival));
    command_to_model(longint'(result.complete_edge), 32'(code));
  endtask

  task overflow_at_start();
    enf_word_t bist_status;
    enf_word_t word;
    bit slverr;
    logic [15:0] overflows;
    longint start;
    int span;
    enf_tp_mark mark;
    env.begin_case("commands queued behind a granted session");
    void'(env.send(mbist_packet(DEST_UNICAST, LongNode, 32'h1, 3)));
    env.settle();
    do read_reg(16'h054, bist_status, slverr); while (bist_status[15:9] == '0);
    repeat (8) @(negedge env.vif.clk);
    model_sync();
    env.model.irq_sync();
    begin
      enf_irq_model irq = env.model.worlds[0].irq;
      check(irq.grant[LongNode] != 0 && irq.grant_exact[LongNode], $sformatf(
            "the model does not know the grant cycle of the session (grant %0d, exact %0b, %s %0d)",
            irq.grant[LongNode], irq.grant_exact[LongNode], "scheduler in cycle", irq.sched_cycle));
    end
    expect_bist_status_full("session granted");
    foreach (queued[i]) write_reg(16'h060, 32'(queued[i]));
    check(env.fuse.waiting.size() == 4, $sformatf("the model holds %0d commands",
                                                  env.fuse.waiting.size()));
    expect_bist_status_full("four commands behind the session");
    expect_fuse_status("four commands behind the session");

    // the oldest command starts nine cycles after the last grant
    span = env.fuse.waiting_span[0];
    start = env.fuse.timing.spans[span].start_min;
    check(start == env.fuse.timing.spans[span].start_max && start > longint'(cycle_count) + 4,
          $sformatf("the start of the oldest command is open (%0d to %0d) or past (cycle %0d)",
                    start, env.fuse.timing.spans[span].start_max, cycle_count));
    note($sformatf("oldest command starts in cycle %0d", start));

    // A CTRL command meets the start and must be dropped, and a COMMAND write in the next cycle
    // must find the entry that the start freed, which pins the start to its cycle.
    env.begin_case("a command in the cycle of the start");
    overflows = env.fuse.overflows;
    while (longint'(cycle_count) + 40 < start) @(negedge env.vif.clk);
    ctrl_at(start, CTRL_REPAIR_ANALYZE, mark);
    write_at(start + 1, CTRL_REPAIR_ANALYZE, "write after the start");
    check(mark.driven && mark.sample_edge + 3 == start, $sformatf(
          "CTRL header sampled at edge %0d, for the queue in cycle %0d", mark.sample_edge, start));
    check(env.fuse.overflows == overflows + 1,
          "the model takes the CTRL command in the start cycle, or drops the next write");
    expect_fuse_status("after the start");
    write_at(start + 12, CTRL_REPAIR_ANALYZE, "write at a full queue");
    check(env.fuse.overflows == overflows + 2, "the model takes a command at a full queue");
    expect_reg(16'h064, {env.fuse.undefined, env.fuse.overflows},
               "COMMAND_ERRORS after the command in the start cycle");
    expect_fuse_status("at a full queue");

    env.begin_case("queued commands after the session");
    do read_node(LongNode, 1, word, slverr); while (word[16]);
    model_sync();
    session_ended(LongNode);
    queue_events();
    wait_fuse_idle();
    whole_state("after the commands behind the session");
  endtask

  // a run-time load runs, four CTRL commands wait behind it and a fifth overflows, while a
  // session waits for its grant
  task overflow_behind_load();
    logic [15:0] overflows;
    env.begin_case("CTRL commands behind a running load");
    write_reg(16'h060, 32'(CTRL_LOAD_FUSE));
    void'(env.send(mbist_packet(DEST_UNICAST, WaitNode, 32'h1)));
    foreach (queued[i]) send_command(32'(queued[i]));
    env.settle();
    model_sync();
    overflows = env.fuse.overflows;
    send_command(32'(CTRL_REPAIR_ANALYZE));
    env.settle();
    model_sync();
    check(env.fuse.overflows == overflows + 1,
          "the model takes a fifth CTRL command behind the running load");
    expect_reg(16'h064, {env.fuse.undefined, env.fuse.overflows},
               "COMMAND_ERRORS after a fifth CTRL command");
    expect_fuse_status("four CTRL commands behind the load");
    expect_bist_status_full("session waiting behind the load");

    env.begin_case("waiting session after the commands");
    wait_fuse_idle();
    wait_memory_tests(1 << WaitNode);
    whole_state("after the load, the commands and the session");
  endtask

  task body();
    wait_fuse_idle();
    write_reg(16'h044, 32'h0000_0008);
    overflow_at_start();
    overflow_behind_load();
  endtask
endclass
