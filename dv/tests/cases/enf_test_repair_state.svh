// result stores, unrepairable flags and REPAIR actions across memory tests, burns and resets
class enf_test_repair_state extends enf_test_fuse_repair;
  localparam int unsigned NodeA = 2;
  localparam int unsigned NodeB = 6;
  localparam int unsigned LongMemory = 4;

  int unsigned expected_errors[MaxNodeCount];

  function new(input enf_env env, input string name);
    super.new(env, name, FUSE_BOOT);
  endfunction

  // memories of 16 rows by 32 columns, and a long one for actions during a session
  function void setup_fuses();
    enf_fuse_record_t records[$];
    for (int unsigned m = 0; m < 4; m++) begin
      memory(NodeA, m, 6, 2, 8);
      memory(NodeB, m, 6, 2, 8);
    end
    memory(NodeB, LongMemory, 10, 2, 8);
    fault(NodeA, 0, 5, 3);
    fault(NodeA, 2, 9, 4, 1'b0);
    fault(NodeB, 1, 3, 7);
    fault(NodeB, 2, 4, 2);
    if (!mem_enable_bira) begin
      enf_fuse_record_t record;
      record.node = NodeA;
      record.memory = 0;
      record.mask = 4'b0001;
      foreach (record.address[s]) record.address[s] = '0;
      record.address[0] = RowWidth'(5);
      records.push_back(record);
      image_end = preload_block(0, records);
    end
  endfunction

  // three words with three failing bits each, in rows that no column spare can save
  function void unrepairable_faults(input int unsigned node, input int unsigned m,
                                    input int unsigned rows[$]);
    foreach (rows[i]) begin
      for (int unsigned bit_index = 0; bit_index < 3; bit_index++) begin
        fault(node, m, rows[i], 4 * bit_index);
      end
    end
  endfunction

  // sessions
  task session(input string what, input logic [MemPerNode-1:0] select_a,
               input logic [MemPerNode-1:0] select_b);
    logic [MaxNodeCount-1:0] nodes = '0;
    note_slots((1 << NodeA) | (1 << NodeB));
    if (select_a != '0) begin
      clear_results(DEST_UNICAST, NodeA);
      void'(env.send(mbist_packet(DEST_UNICAST, NodeA, select_a)));
      nodes[NodeA] = 1'b1;
    end
    if (select_b != '0) begin
      clear_results(DEST_UNICAST, NodeB);
      void'(env.send(mbist_packet(DEST_UNICAST, NodeB, select_b)));
      nodes[NodeB] = 1'b1;
    end
    env.settle();
    wait_memory_tests(nodes);
    for (int unsigned node = 0; node < env.node_count; node++) begin
      if (nodes[node]) check_invariant(node, what);
    end
  endtask

  task shown_register(input int unsigned node, input int unsigned m, output enf_word_t rows,
                      output enf_word_t columns);
    bit slverr;
    read_node(node, 64 + 2 * m, rows, slverr);
    read_node(node, 65 + 2 * m, columns, slverr);
  endtask

  // expected words of one memory, as the specification gives them for the scenario
  task expect_entry(input int unsigned node, input int unsigned m, input enf_word_t rows,
                    input enf_word_t columns, input string what);
    enf_word_t seen_rows;
    enf_word_t seen_columns;
    shown_entry(node, m, seen_rows, seen_columns);
    check(seen_rows == rows && seen_columns == columns, $sformatf(
          "%s: node %0d memory %0d result store %08h %08h, expected %08h %08h", what, node, m,
          seen_rows, seen_columns, rows, columns));
  endtask

  task expect_register(input int unsigned node, input int unsigned m, input enf_word_t rows,
                       input enf_word_t columns, input string what);
    enf_word_t seen_rows;
    enf_word_t seen_columns;
    shown_register(node, m, seen_rows, seen_columns);
    check(seen_rows == rows && seen_columns == columns, $sformatf(
          "%s: node %0d memory %0d repair register %08h %08h, expected %08h %08h", what, node, m,
          seen_rows, seen_columns, rows, columns));
  endtask

  task expect_flags(input int unsigned node, input logic [MemPerNode-1:0] flags,
                    input string what);
    enf_word_t word;
    bit slverr;
    read_node(node, NodeRegUnrepairable, word, slverr);
    check(!slverr && word == flags, $sformatf("%s: node %0d UNREPAIRABLE %08h, expected %08h",
                                              what, node, word, flags));
    model_sync();
    check(env.model.mem_node(node).flags() == flags, $sformatf(
          "%s: the model holds flags %08h on node %0d, the scenario %08h", what,
          env.model.mem_node(node).flags(), node, flags));
  endtask

  // last command error code and count on page 4
  task expect_error(input int unsigned node, input int code, input string what);
    enf_word_t word;
    bit slverr;
    if (expected_errors[node] < 255) expected_errors[node]++;
    write_reg(16'h090, 32'd4);
    read_node(node, 16, word, slverr);
    write_reg(16'h090, 32'h0);
    check(!slverr && word[12:9] == code && word[23:16] == expected_errors[node], $sformatf(
          "%s: node %0d MBIST state %08h, expected error code %0d count %0d", what, node, word,
          code, expected_errors[node]));
  endtask

  task expect_no_error(input int unsigned node, input string what);
    enf_word_t word;
    bit slverr;
    write_reg(16'h090, 32'd4);
    read_node(node, 16, word, slverr);
    write_reg(16'h090, 32'h0);
    check(!slverr && word[23:16] == expected_errors[node], $sformatf(
          "%s: node %0d MBIST state %08h, expected error count %0d", what, node, word,
          expected_errors[node]));
  endtask

  // a slot word of the repair word pair format
  static function enf_word_t slot_word(input int low, input int high, input bit fused,
                                       input bit top);
    enf_word_t word = '0;
    if (low >= 0) word[10:0] = {fused, 1'b1, 9'(low)};
    if (high >= 0) word[26:16] = {fused, 1'b1, 9'(high)};
    word[31] = top;
    return word;
  endfunction

  // REPAIR action through register ACTION, which the model takes from the write
  task apb_action(input int unsigned node, input enf_word_t data);
    write_node(node, NodeRegAction, data);
    env.settle();
    model_sync();
  endtask

  function void packet_action(input int unsigned node, input int unsigned code);
    void'(env.send(env.make_packet(OP_REPAIR, DEST_UNICAST, node, 1'b0, '{32'(code)}), 2));
    env.driver.push_idle(40);
  endfunction

  task store_remove(input int unsigned node, input int unsigned m, input logic [3:0] mask);
    write_node(node, NodeRegStoreRemove, {20'h0, mask, 3'b000, 5'(m)});
    env.settle();
    model_sync();
  endtask

  task power_cycle(input int unsigned node);
    env.driver.push_power(node, 1'b0);
    env.driver.push_idle(60);
    env.driver.push_power(node, 1'b1);
    env.driver.push_idle(30);
    env.driver.wait_idle();
    env.settle();
    node_lost[node] = 1'b1;
    node_irq_seen[node][8] = 1'b1;
  endtask

  task disable_cycle(input int unsigned node);
    logic [MaxNodeCount-1:0] enables = env.driver.enable_state;
    enables[node] = 1'b0;
    env.write_node_enable(enables);
    regs.block_write(16'h030, enables[31:0]);
    env.driver.push_idle(40);
    enables[node] = 1'b1;
    env.write_node_enable(enables);
    regs.block_write(16'h030, enables[31:0]);
    env.settle();
  endtask

  function bit same_array(input enf_word_t saved[FuseWords]);
    foreach (saved[i]) if (efuse.words[i] != saved[i]) return 1'b0;
    return 1'b1;
  endfunction

  // records of the fuse array as the macro holds it, walked independently of the burn
  function bit burned(input int unsigned node, input int unsigned m, input int slot,
                      input int unsigned address);
    enf_fuse_walk walk = new();
    walk.run(efuse.words, env.node_count);
    foreach (walk.merges[i]) begin
      if (walk.merges[i].node != node || walk.merges[i].memory != m) continue;
      if (slot < 0 || (walk.merges[i].slot == slot && walk.merges[i].address == address)) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // second review, case 5 and finding R5, with the flags of the result store
  task gather_and_burn();
    int unsigned pending_slots;
    enf_word_t word;
    bit slverr;
    write_reg(16'h074, 32'd3);

    env.begin_case("first tests");
    session("first tests", 4'b0101, 4'b0110);
    check_results("first tests", pending_slots);
    expect_entry(NodeA, 0, slot_word(5, -1, 1'b0, 1'b1), '0, "first tests");
    expect_entry(NodeA, 2, slot_word(9, -1, 1'b0, 1'b1), '0, "first tests");
    expect_entry(NodeB, 1, slot_word(3, -1, 1'b0, 1'b1), '0, "first tests");
    expect_entry(NodeB, 2, slot_word(4, -1, 1'b0, 1'b1), '0, "first tests");

    // a new row on A0 gathers beside the first, B1 turns unrepairable with its slot pending, and
    // B2 passes once its fault is gone
    env.begin_case("slots gather across tests");
    fault(NodeA, 0, 11, 9);
    unrepairable_faults(NodeB, 1, '{6, 10, 13});
    sram_setup.clear_faults(NodeB, 2);
    session("second tests", 4'b0001, 4'b0110);
    check_results("second tests", pending_slots);
    expect_entry(NodeA, 0, slot_word(5, 11, 1'b0, 1'b1), '0, "second tests");
    expect_entry(NodeB, 1, slot_word(3, -1, 1'b0, 1'b0), 32'h8000_0000, "second tests");
    expect_entry(NodeB, 2, slot_word(4, -1, 1'b0, 1'b0), '0, "second tests");
    expect_flags(NodeB, 32'h2, "second tests");

    // analyze leaves the flagged memory out although its entry holds a slot
    env.begin_case("analyze with a flagged memory");
    repair_command(CTRL_REPAIR_ANALYZE);
    read_reg(16'h080, word, slverr);
    check(word[11:0] == 12'd3 && word[23:12] == 12'd1, $sformatf(
          "ANALYZE0 %08h, expected 3 memories to repair and 1 unrepairable", word));
    expect_reg(16'h084, 32'd84, "ANALYZE1 after the second tests");
    check_block_regs("after analyze");

    // soft repair skips B1 and keeps its pending slot
    env.begin_case("soft repair through ACTION");
    apb_action(NodeA, 32'(REPAIR_SOFT));
    apb_action(NodeB, 32'(REPAIR_SOFT));
    expect_register(NodeA, 0, slot_word(5, 11, 1'b0, 1'b0), '0, "soft repair");
    expect_register(NodeA, 2, slot_word(9, -1, 1'b0, 1'b0), '0, "soft repair");
    expect_register(NodeB, 1, '0, 32'h8000_0000, "soft repair");
    expect_register(NodeB, 2, slot_word(4, -1, 1'b0, 1'b0), '0, "soft repair");
    expect_entry(NodeA, 0, slot_word(-1, -1, 1'b0, 1'b1), '0, "soft repair");
    expect_entry(NodeB, 1, slot_word(3, -1, 1'b0, 1'b0), 32'h8000_0000, "soft repair");
    check_results("soft repair", pending_slots);

    // A0 passes with its repair, A2 turns unrepairable beside its soft-repaired row
    env.begin_case("retest after soft repair");
    unrepairable_faults(NodeA, 2, '{2, 12, 14});
    session("retest", 4'b0101, '0);
    check_page(NodeA, 4, "retest");
    check(env.model.mem_node(NodeA).failed == 32'h4,
          "retest: the model fails other memories than A2");
    expect_entry(NodeA, 2, '0, 32'h8000_0000, "retest");
    expect_flags(NodeA, 32'h4, "retest");

    // the flag of A2 is always on, its register slot stays, its entry goes with the power
    env.begin_case("power cycle keeps the flag");
    power_cycle(NodeA);
    expect_flags(NodeA, 32'h4, "power cycle");
    expect_register(NodeA, 2, slot_word(9, -1, 1'b0, 1'b0), 32'h8000_0000, "power cycle");
    whole_state("after the power cycle");

    // nothing partial is burned for A2 or B1
    env.begin_case("burn beside flagged memories");
    repair_command(CTRL_REPAIR_BURN);
    check(env.fuse.burn_done, "the model did not complete the burn");
    check(burned(NodeA, 0, 0, 5) && burned(NodeA, 0, 1, 11), "A0 rows 5 and 11 not in the array");
    check(burned(NodeB, 2, 0, 4), "B2 row 4 not in the array");
    check(!burned(NodeA, 2, -1, 0), "the array holds a partial repair of flagged A2");
    check(!burned(NodeB, 1, -1, 0), "the array holds a partial repair of flagged B1");
    expect_register(NodeA, 0, slot_word(5, 11, 1'b1, 1'b0), '0, "burn");
    expect_register(NodeA, 2, slot_word(9, -1, 1'b0, 1'b0), 32'h8000_0000, "burn");
    whole_state("after the burn");

    // the next boot loads exactly the burned repairs, and a core reset clears the flags
    env.begin_case("boot after the burn");
    reset_and_load();
    foreach (expected_errors[k]) expected_errors[k] = 0;
    foreach (node_lost[k]) node_lost[k] = 1'b0;
    write_reg(16'h074, 32'd3);
    expect_flags(NodeA, '0, "boot");
    expect_flags(NodeB, '0, "boot");
    expect_register(NodeA, 0, slot_word(5, 11, 1'b1, 1'b0), '0, "boot");
    expect_register(NodeA, 2, '0, '0, "boot");
    expect_register(NodeB, 2, slot_word(4, -1, 1'b1, 1'b0), '0, "boot");
    session("test after the boot", 4'b0001, '0);
    check_page(NodeA, 4, "test after the boot");
    check(env.model.mem_node(NodeA).failed == '0, "test after the boot: the model fails A0");
    whole_state("after the boot");
  endtask

  // what leaves an unrepairable flag alone, and the two REPAIR action 2 paths that clear it
  task flag_lifetime();
    enf_word_t saved[FuseWords];
    int unsigned pending_slots;

    env.begin_case("flag set again");
    session("flag set", '0, 4'b0010);
    expect_flags(NodeB, 32'h2, "flag set");

    env.begin_case("actions and registers that keep the flag");
    apb_action(NodeB, 32'(REPAIR_CLEAR_RESULTS));
    expect_flags(NodeB, 32'h2, "ACTION 3");
    packet_action(NodeB, REPAIR_SOFT);
    env.settle();
    expect_flags(NodeB, 32'h2, "REPAIR packet action 1");
    write_node(NodeB, NodeRegRepairClear, 32'h1);
    env.fuse.clear_fused(NodeB);
    expect_flags(NodeB, 32'h2, "REPAIR_CLEAR");
    store_remove(NodeB, 1, 4'hF);
    expect_flags(NodeB, 32'h2, "STORE_REMOVE");
    repair_command(CTRL_LOAD_FUSE);
    expect_flags(NodeB, 32'h2, "load src=fuse");
    repair_command(CTRL_LOAD_BIRA);
    expect_flags(NodeB, 32'h2, "load src=bira");
    disable_cycle(NodeB);
    expect_flags(NodeB, 32'h2, "disable");
    power_cycle(NodeB);
    expect_flags(NodeB, 32'h2, "power cycle");
    whole_state("after the operations that keep the flag");

    // a passing test, then a repairable one, of the flagged memory
    env.begin_case("flagged memory passes");
    sram_setup.clear_faults(NodeB, 1);
    session("flagged memory passes", '0, 4'b0010);
    expect_flags(NodeB, 32'h2, "flagged memory passes");
    expect_entry(NodeB, 1, '0, 32'h8000_0000, "flagged memory passes");
    env.begin_case("flagged memory repairable");
    fault(NodeB, 1, 9, 1);
    session("flagged memory repairable", '0, 4'b0010);
    expect_flags(NodeB, 32'h2, "flagged memory repairable");
    expect_entry(NodeB, 1, slot_word(9, -1, 1'b0, 1'b1), 32'h8000_0000,
                 "flagged memory repairable");

    // soft repair and a burn leave the flagged memory's new slot alone
    env.begin_case("soft repair and burn skip the flagged memory");
    apb_action(NodeB, 32'(REPAIR_SOFT));
    expect_register(NodeB, 1, '0, 32'h8000_0000, "soft repair of a flagged memory");
    expect_entry(NodeB, 1, slot_word(9, -1, 1'b0, 1'b1), 32'h8000_0000,
                 "soft repair of a flagged memory");
    saved = efuse.words;
    repair_command(CTRL_REPAIR_BURN);
    check(same_array(saved), "a burn with only a flagged memory pending changed the array");
    check(!burned(NodeB, 1, -1, 0), "the array holds a repair of flagged B1");
    whole_state("after soft repair and burn of a flagged memory");

    // action 2 through ACTION clears flags, entries and unfused slots, and keeps fused ones
    env.begin_case("ACTION 2 clears the flag");
    apb_action(NodeB, 32'(REPAIR_CLEAR_STORE));
    expect_flags(NodeB, '0, "ACTION 2");
    expect_entry(NodeB, 1, '0, '0, "ACTION 2");
    expect_register(NodeB, 2, slot_word(4, -1, 1'b1, 1'b0), '0, "ACTION 2");
    check_results("ACTION 2", pending_slots);

    env.begin_case("REPAIR packet action 2 clears the flag");
    unrepairable_faults(NodeB, 1, '{6, 10, 13});
    session("flag set once more", '0, 4'b0010);
    expect_flags(NodeB, 32'h2, "flag set once more");
    packet_action(NodeB, REPAIR_CLEAR_STORE);
    env.settle();
    expect_flags(NodeB, '0, "REPAIR packet action 2");
    whole_state("after the flag cleared by a packet");
  endtask

  // refusals of actions through ACTION, also during a session
  task action_refusals();
    logic [MaxNodeCount-1:0] nodes = '0;
    env.begin_case("ACTION refusals");
    apb_action(NodeB, 32'd7);
    expect_error(NodeB, CMD_ERR_ACTION_CODE, "ACTION code 7");
    apb_action(NodeB, 32'd15);
    expect_error(NodeB, CMD_ERR_ACTION_CODE, "ACTION code 15");
    apb_action(NodeB, 32'h0000_0011);
    expect_error(NodeB, CMD_ERR_ACTION_CODE, "ACTION 1 with a reserved bit");
    apb_action(NodeB, 32'h8000_0000);
    expect_error(NodeB, CMD_ERR_ACTION_CODE, "ACTION 0 with a reserved bit");
    apb_action(NodeB, 32'd0);
    expect_no_error(NodeB, "ACTION 0");

    // B1 is flagged early in a long session, and action 2 during the session is refused
    env.begin_case("ACTION during a session");
    note_slots(1 << NodeB);
    clear_results(DEST_UNICAST, NodeB);
    void'(env.send(mbist_packet(DEST_UNICAST, NodeB, 32'h12, 4'hF)));
    env.settle();
    repeat (4000) @(negedge env.vif.clk);
    apb_action(NodeB, 32'(REPAIR_CLEAR_STORE));
    expect_error(NodeB, CMD_ERR_SESSION_BUSY, "ACTION 2 during a session");
    apb_action(NodeB, 32'(REPAIR_SOFT));
    expect_error(NodeB, CMD_ERR_SESSION_BUSY, "ACTION 1 during a session");
    apb_action(NodeB, 32'd9);
    expect_error(NodeB, CMD_ERR_SESSION_BUSY, "ACTION 9 during a session");
    nodes[NodeB] = 1'b1;
    wait_memory_tests(nodes);
    check_invariant(NodeB, "long session");
    expect_flags(NodeB, 32'h2, "after the refused action 2");
    apb_action(NodeB, 32'(REPAIR_CLEAR_STORE));
    expect_flags(NodeB, '0, "ACTION 2 after the session");
    whole_state("after the refusals");
  endtask

  // memory fails are only logged, and the repair commands and soft repair are refused
  task without_bira();
    enf_word_t word;
    enf_word_t saved[FuseWords];
    bit slverr;
    int unsigned pending_slots;
    logic [MaxNodeCount-1:0] nodes = '0;

    env.begin_case("fuse load without BIRA");
    expect_register(NodeA, 0, slot_word(5, -1, 1'b1, 1'b0), '0, "boot load");
    fault(NodeA, 1, 7, 2);
    fault(NodeA, 1, 12, 2);
    fault(NodeA, 1, 12, 6);

    env.begin_case("fail logging only");
    clear_results(DEST_UNICAST, NodeA);
    void'(env.send(mbist_packet(DEST_UNICAST, NodeA, 32'h3)));
    env.settle();
    nodes[NodeA] = 1'b1;
    wait_memory_tests(nodes);
    check_page(NodeA, 4, "fail logging");
    check_page(NodeA, 5, "fail logging");
    check_page(NodeA, 7, "fail logging");
    write_reg(16'h090, 32'd4);
    read_node(NodeA, 19, word, slverr);
    check(word == 32'h2, $sformatf("fail logging: failed mask %08h, expected 2", word));
    read_node(NodeA, 20, word, slverr);
    check(word[4:0] != '0, "fail logging: the memory fail log is empty");
    write_reg(16'h090, 32'd7);
    for (int unsigned i = 0; i < 4; i++) begin
      read_node(NodeA, 16 + i, word, slverr);
      check(word == '0, $sformatf("fail logging: page 7 word %0d is %08h", i + 1, word));
    end
    write_reg(16'h090, 32'h0);
    expect_entry(NodeA, 1, '0, '0, "fail logging");
    expect_flags(NodeA, '0, "fail logging");
    check_results("fail logging", pending_slots);

    env.begin_case("repair commands without BIRA");
    saved = efuse.words;
    for (int unsigned code = CTRL_REPAIR_ANALYZE; code <= CTRL_LOAD_BIRA; code++) begin
      if (code == CTRL_LOAD_FUSE) continue;
      write_reg(16'h040, 32'h0000_000C);
      repair_command(code);
      read_reg(16'h070, word, slverr);
      check(word[16] && word[24:21] == code, $sformatf(
            "command %0d: FUSE_STATUS %08h without bira_absent", code, word));
      read_reg(16'h040, word, slverr);
      check(word[3:2] == 2'b11, $sformatf("command %0d: IRQ_STATUS %08h, expected done and error",
                                          code, word));
    end
    check(same_array(saved), "a burn without BIRA changed the array");
    expect_register(NodeA, 0, slot_word(5, -1, 1'b1, 1'b0), '0, "repair commands");
    check_block_regs("repair commands without BIRA");

    env.begin_case("REPAIR actions without BIRA");
    apb_action(NodeA, 32'(REPAIR_SOFT));
    expect_error(NodeA, CMD_ERR_NO_BIRA, "ACTION 1");
    packet_action(NodeA, REPAIR_SOFT);
    env.settle();
    expect_error(NodeA, CMD_ERR_NO_BIRA, "REPAIR packet action 1");
    apb_action(NodeA, 32'd6);
    expect_error(NodeA, CMD_ERR_ACTION_CODE, "ACTION 6");
    apb_action(NodeA, 32'(REPAIR_CLEAR_STORE));
    apb_action(NodeA, 32'(REPAIR_CLEAR_RESULTS));
    expect_no_error(NodeA, "ACTION 2 and 3 without BIRA");
    expect_register(NodeA, 0, slot_word(5, -1, 1'b1, 1'b0), '0, "ACTION 2");

    env.begin_case("run-time load without BIRA");
    write_node(NodeA, NodeRegRepairClear, 32'h1);
    env.fuse.clear_fused(NodeA);
    expect_register(NodeA, 0, '0, '0, "REPAIR_CLEAR");
    repair_command(CTRL_LOAD_FUSE);
    expect_register(NodeA, 0, slot_word(5, -1, 1'b1, 1'b0), '0, "run-time load");
    whole_state("without BIRA");
  endtask

  task body();
    wait_fuse_idle();
    if (!mem_enable_bira) begin
      without_bira();
      return;
    end
    gather_and_burn();
    flag_lifetime();
    action_refusals();
  endtask
endclass
