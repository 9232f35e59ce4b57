// repair commands by CTRL packet against a granted session and a session that waits behind them
class enf_test_fuse_ctrl extends enf_test_fuse;
  // The last node granted is the highest one, so that the scheduler pointer returns to 0. The
  // register checks expect BIST_STATUS without the pointer.
  localparam int unsigned LongNode = 2;
  localparam int unsigned WaitNode = 7;

  int unsigned queued[$] = '{CTRL_REPAIR_ANALYZE, CTRL_REPAIR_BURN, CTRL_LOAD_FUSE, CTRL_LOAD_BIRA};

  function new(input enf_env env, input string name, input enf_fuse_case_e kind);
    super.new(env, name, kind);
  endfunction

  // A long March on one node, and on another a memory whose repairs only the queued burn makes
  // real, so that its second test fails unless it runs after the commands.
  function void setup_fuses();
    enf_fuse_record_t records[$];
    random_records(6, records, env.node_count);
    image_end = preload_block(0, records);
    memory(LongNode, 0, 10, 2, 8);
    fault(LongNode, 0, 77, 5);
    fault(LongNode, 0, 12, 30, 1'b0);
    memory(WaitNode, 0, 6, 2, 8);
    fault(WaitNode, 0, 3, 6);
    fault(WaitNode, 0, 11, 17, 1'b0);
  endfunction

  task send_command(input enf_word_t word);
    void'(env.send(env.make_packet(OP_CTRL, DEST_CONTROLLER, 0, 1'b0, '{word})));
  endtask

  task read_status(output enf_word_t fuse_status, output enf_word_t bist_status);
    bit slverr;
    read_reg(16'h070, fuse_status, slverr);
    read_reg(16'h054, bist_status, slverr);
  endtask

  task body();
    enf_word_t fuse_status;
    enf_word_t bist_status;
    enf_word_t word;
    bit slverr;
    int unsigned pending_slots;
    int unsigned changes;
    int unsigned held_samples = 0;
    int unsigned waiting_samples = 0;
    wait_fuse_idle();
    write_reg(16'h074, 32'd3);
    write_reg(16'h044, 32'h0000_0008);

    env.begin_case("results that only a burn applies");
    void'(env.send(mbist_packet(DEST_UNICAST, WaitNode, 32'h1)));
    env.settle();
    wait_memory_tests(1 << WaitNode);
    check_results("first test", pending_slots);
    check(pending_slots != 0, "the first test left no pending slot");

    // four commands wait, a fifth overflows, and two undefined words are counted
    env.begin_case("CTRL commands behind a granted session");
    void'(env.send(mbist_packet(DEST_UNICAST, LongNode, 32'h1, 3)));
    env.settle();
    do read_status(fuse_status, bist_status); while (bist_status[15:9] == '0);
    check(bist_status[15:9] == 7'd1 && !bist_status[17], $sformatf(
          "BIST_STATUS %08h with one session granted", bist_status));
    changes = repair_changes;
    env.model.ctx.fuse_open_until = 64'h7FFF_FFFF_FFFF_FFFF;
    foreach (queued[i]) send_command(32'(queued[i]));
    send_command(32'(CTRL_REPAIR_ANALYZE));
    send_command(32'h0000_0009);
    send_command(32'h0000_0023);
    env.settle();
    model_sync();
    queue_events();
    check(env.fuse.waiting.size() == 4, $sformatf(
          "the model holds %0d commands behind the session", env.fuse.waiting.size()));
    read_node(LongNode, 1, word, slverr);
    check(!slverr && word[16], $sformatf("node %0d status %08h: the session ended too early",
                                         LongNode, word));
    expect_reg(16'h070, env.fuse.status(env.fuse.waiting.size(), 1'b0),
               "FUSE_STATUS with four commands waiting", env.fuse.status_care());
    expect_reg(16'h064, {env.fuse.undefined, env.fuse.overflows},
               "COMMAND_ERRORS after an overflow and two undefined commands");
    expect_reg(16'h040, 32'h0000_0008, "IRQ_STATUS command error", 32'h0000_0008);

    // a session requested now waits for every queued command
    clear_results(DEST_UNICAST, WaitNode);
    void'(env.send(mbist_packet(DEST_UNICAST, WaitNode, 32'h1)));
    env.settle();
    for (int unsigned sample = 0; sample < 4; sample++) begin
      read_status(fuse_status, bist_status);
      read_node(LongNode, 1, word, slverr);
      if (word[16]) begin
        held_samples++;
        check(!fuse_status[12] && fuse_status[20:18] == 3'd4, $sformatf(
              "FUSE_STATUS %08h while the session holds its grant", fuse_status));
        check(bist_status[15:9] == 7'd1 && bist_status[16] && bist_status[17], $sformatf(
              "BIST_STATUS %08h with a session granted, one waiting and commands queued",
              bist_status));
        check(repair_changes == changes, "a repair register changed while the session ran");
      end
      repeat (2000) @(negedge env.vif.clk);
    end
    check(held_samples != 0, "the session ended before the queue was sampled");

    // the model runs the queue when it learns that the granted session has ended
    env.begin_case("queued commands after the session");
    do read_node(LongNode, 1, word, slverr); while (word[16]);
    model_sync();
    session_ended(LongNode);
    check(env.fuse.waiting.size() == 0, "the model still holds commands after the session");
    queue_events();
    write_reg(16'h090, 32'd4);
    do begin
      enf_word_t lanes;
      read_node(WaitNode, 16, lanes, slverr);
      read_status(fuse_status, bist_status);
      if (fuse_status[12] || fuse_status[20:18] != '0) begin
        waiting_samples++;
        check(lanes[5:3] == '0 && bist_status[17] && bist_status[15:9] == '0, $sformatf(
              "node %0d took %0d lanes, BIST_STATUS %08h, while FUSE_STATUS %08h shows commands",
              WaitNode, lanes[5:3], bist_status, fuse_status));
      end
    end while (fuse_status[12] || fuse_status[20:18] != '0);
    write_reg(16'h090, 32'h0);
    commands_idle();
    check(waiting_samples != 0, "no sample while the queued commands ran");

    env.begin_case("waiting session after the commands");
    wait_memory_tests(1 << WaitNode);
    check(env.model.mem_node(WaitNode).failed == '0, "the model expects the waiting session to fail");
    check(env.model.mem_node(WaitNode).last_error == CMD_ERR_SESSION_BUSY,
          "the model lets soft repair act on a node with a session in progress");
    check_page(LongNode, 4, "after the commands");
    check_page(WaitNode, 4, "after the commands");
    check_results("after the commands", pending_slots);
    whole_state("after the CTRL queue and both sessions");

    // without a session the commands start at once
    env.begin_case("CTRL commands with no session");
    env.model.ctx.fuse_open_until = 64'h7FFF_FFFF_FFFF_FFFF;
    send_command(32'(CTRL_LOAD_BIRA));
    send_command(32'(CTRL_REPAIR_ANALYZE));
    env.settle();
    model_sync();
    queue_events();
    wait_fuse_idle();
    whole_state("after CTRL commands with no session");
  endtask

endclass
