// case 2 of the second review: repair commands against an MBIST session that holds its grant
class enf_test_fuse_session extends enf_test_fuse;
  localparam int unsigned LongNode = 1;
  localparam int unsigned WaitNode = 7;

  int unsigned queued[$] = '{CTRL_REPAIR_BURN, CTRL_LOAD_FUSE, CTRL_LOAD_BIRA, CTRL_REPAIR_ANALYZE};

  function new(input enf_env env, input string name, input enf_fuse_case_e kind);
    super.new(env, name, kind);
  endfunction

  // A long March on one node, and on another node a memory whose repairs only a burn makes
  // real, so that a test of it before the commands would fail.
  function void setup_fuses();
    enf_fuse_record_t records[$];
    random_records(6, records, env.node_count);
    image_end = preload_block(0, records);
    memory(LongNode, 0, 10, 2, 8);
    fault(LongNode, 0, 100, 3);
    fault(LongNode, 0, 40, 20, 1'b0);
    memory(WaitNode, 0, 6, 2, 8);
    fault(WaitNode, 0, 4, 2);
    fault(WaitNode, 0, 9, 13, 1'b0);
  endfunction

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

    env.begin_case("commands queued behind a granted session");
    void'(env.send(mbist_packet(DEST_UNICAST, LongNode, 32'h1, 3)));
    env.settle();
    do read_status(fuse_status, bist_status); while (bist_status[15:9] == '0);
    check(bist_status[15:9] == 7'd1 && !bist_status[17], $sformatf(
          "BIST_STATUS %08h with one session granted", bist_status));
    changes = repair_changes;
    foreach (queued[i]) write_reg(16'h060, 32'(queued[i]));
    @(negedge env.vif.clk);
    check(!env.vif.irq, "irq high before the queue overflows");
    write_reg(16'h060, 32'(CTRL_REPAIR_ANALYZE));
    check(env.fuse.waiting.size() == 4 && env.fuse.overflows != '0,
          "the model takes a fifth command behind the session");
    expect_reg(16'h064, {env.fuse.undefined, env.fuse.overflows}, "COMMAND_ERRORS after a fifth command");
    expect_reg(16'h040, 32'h0000_0008, "IRQ_STATUS after the overflow", 32'h0000_0008);
    @(negedge env.vif.clk);
    check(env.vif.irq, "irq low after a queue overflow with its enable set");

    // a session requested now must wait for every queued command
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

    // the queued commands run in order once the grant is gone
    env.begin_case("queued commands after the session");
    env.model.ctx.fuse_open_until = 64'h7FFF_FFFF_FFFF_FFFF;
    do read_node(LongNode, 1, word, slverr); while (word[16]);
    model_sync();
    session_ended(LongNode);
    check(env.fuse.waiting.size() == 0, "the model still holds commands after the session");
    queue_events();
    write_reg(16'h090, 32'd4);
    do begin
      enf_word_t lanes;
      read_node(WaitNode, 16, lanes, slverr);
      read_reg(16'h054, bist_status, slverr);
      read_reg(16'h070, fuse_status, slverr);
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
    whole_state("after the queue and both sessions");
  endtask

endclass

function automatic enf_test_fuse enf_fuse_test_create(input enf_env env, input string name,
                                                      input enf_fuse_case_e kind);
  enf_test_fuse_repair repair;
  enf_test_fuse_session session;
  enf_test_fuse_ctrl ctrl;
  enf_test_fuse_cut cut;
  enf_test_fuse_flow flow;
  enf_test_fuse_first first;
  enf_test_fuse_images images;
  enf_test_fuse_overflow overflow;
  enf_test_fuse plain;
  case (kind)
    FUSE_RETEST, FUSE_STUCK, FUSE_SOFT: begin
      repair = new(env, name, kind);
      return repair;
    end
    FUSE_SESSION: begin
      session = new(env, name, kind);
      return session;
    end
    FUSE_CTRL_QUEUE: begin
      ctrl = new(env, name, kind);
      return ctrl;
    end
    FUSE_CUT: begin
      cut = new(env, name, kind);
      return cut;
    end
    FUSE_FLOW, FUSE_POWER, FUSE_HEADER_STUCK: begin
      flow = new(env, name, kind);
      return flow;
    end
    FUSE_FIRST: begin
      first = new(env, name, kind);
      return first;
    end
    FUSE_IMAGES: begin
      images = new(env, name, kind);
      return images;
    end
    FUSE_OVERFLOW: begin
      overflow = new(env, name, kind);
      return overflow;
    end
    default: begin
      plain = new(env, name, kind);
      return plain;
    end
  endcase
endfunction
