// memory test, analyze, burn and boot load end to end, with partitions off and damaged headers
class enf_test_fuse_flow extends enf_test_fuse_repair;
  localparam int unsigned OffNode = 2;
  localparam int unsigned FlagNode = 5;
  localparam int unsigned FlagMemory = 1;
  localparam int unsigned Rows = 16;
  localparam int unsigned Columns = 32;

  int unsigned first_row[MaxNodeCount];
  int unsigned first_column[MaxNodeCount];

  function new(input enf_env env, input string name, input enf_fuse_case_e kind);
    super.new(env, name, kind);
  endfunction

  function void two_cells(input int unsigned node, input int unsigned m);
    repeat (2) begin
      fault(node, m, random_range(0, Rows - 1), random_range(0, Columns - 1), random_range(0, 1));
    end
  endfunction

  function void setup_fuses();
    for (int unsigned node = 0; node < env.node_count; node++) begin
      for (int unsigned m = 0; m < 4; m++) memory(node, m, 6, 2, 8);
    end
    case (kind)
      FUSE_FLOW: begin
        // one cell of memory 0 now and one on another row and column later, so that the second
        // insertion needs row slot 1 beside the fused slot 0
        for (int unsigned node = 0; node < env.node_count; node++) begin
          first_row[node] = random_range(0, Rows - 1);
          first_column[node] = random_range(0, Columns - 1);
          fault(node, 0, first_row[node], first_column[node], random_range(0, 1));
          two_cells(node, 1);
        end
      end
      FUSE_POWER: begin
        for (int unsigned node = 0; node < env.node_count; node++) two_cells(node, 0);
        two_cells(OffNode, 1);
        two_cells(FlagNode, 2);
        for (int unsigned row = 1; row < 12; row += 5) begin
          for (int unsigned column = 0; column < 12; column += 4) begin
            fault(FlagNode, FlagMemory, row, column);
          end
        end
      end
      default: begin
        for (int unsigned node = 0; node < env.node_count; node++) two_cells(node, node % 4);
      end
    endcase
    image_end = 0;
  endfunction

  function logic [MaxNodeCount-1:0] powered_nodes();
    logic [MaxNodeCount-1:0] nodes = '0;
    for (int unsigned node = 0; node < env.node_count; node++) nodes[node] = node_powered[node];
    return nodes;
  endfunction

  // a broadcast March C- that the nodes which are off let pass
  task tested_nodes(input string what);
    logic [MaxNodeCount-1:0] nodes = powered_nodes();
    note_slots(nodes);
    void'(env.send(mbist_packet(DEST_BROADCAST, 0, 32'hF)));
    env.settle();
    wait_memory_tests(nodes);
    for (int unsigned node = 0; node < env.node_count; node++) begin
      if (nodes[node]) check_invariant(node, what);
    end
  endtask

  // tested and failed masks of page 4 as the block shows them
  task expect_masks(input int unsigned node, input logic [MemPerNode-1:0] failed,
                    input string what);
    enf_word_t tested_mask;
    enf_word_t failed_mask;
    bit slverr;
    write_reg(16'h090, 32'd4);
    read_node(node, 18, tested_mask, slverr);
    read_node(node, 19, failed_mask, slverr);
    write_reg(16'h090, 32'h0);
    check(tested_mask == 32'hF && failed_mask == 32'(failed), $sformatf(
          "%s: node %0d tested mask %08h failed mask %08h, expected 0000000f and %08h",
          what,
          node,
          tested_mask,
          failed_mask,
          32'(failed)
          ));
    check(
        env.model.mem_node(node).failed == failed, $sformatf(
        "%s: the model fails memories %08h of node %0d", what, env.model.mem_node(node).failed, node
        ));
  endtask

  // merges of the block at base, decoded from the macro's words alone
  function void block_merges(input int unsigned base, ref enf_fuse_merge_t merges[$]);
    logic [WordWidth-1:0] shifted[FuseWords];
    enf_fuse_walk walk = new();
    enf_fuse_block_header_t header = efuse.words[base];
    foreach (shifted[i]) shifted[i] = '0;
    for (int unsigned i = 0; i <= header.length && base + i < FuseWords; i++) begin
      shifted[i] = efuse.words[base+i];
    end
    walk.run(shifted, env.node_count);
    merges = walk.merges;
  endfunction

  // every slot of the array's blocks with their done bit drives mem_repair, the latest one winning
  task check_burned_loaded(input string when);
    enf_fuse_walk walk = new();
    enf_repair_reg_t expected[MaxNodeCount][MemPerNode];
    logic [RepairSlots-1:0] touched[MaxNodeCount][MemPerNode];
    int unsigned differences = 0;
    walk.run(efuse.words, env.node_count);
    check(!walk.load_error && !walk.header_error, {when, ": the array does not walk cleanly"});
    foreach (touched[k, m]) touched[k][m] = '0;
    foreach (walk.merges[i]) begin
      enf_fuse_merge_t merge = walk.merges[i];
      touched[merge.node][merge.memory][merge.slot] = 1'b1;
      case (merge.slot)
        0: expected[merge.node][merge.memory].row0 = merge.address;
        1: expected[merge.node][merge.memory].row1 = merge.address;
        2: expected[merge.node][merge.memory].column0 = ColumnWidth'(merge.address);
        default: expected[merge.node][merge.memory].column1 = ColumnWidth'(merge.address);
      endcase
    end
    for (int unsigned node = 0; node < env.node_count; node++) begin
      for (int unsigned m = 0; m < MemPerNode; m++) begin
        enf_repair_reg_t seen = repair_outputs[node][m];
        bit same = 1'b1;
        if (touched[node][m][0]) same &= seen.row0_enable && seen.row0 == expected[node][m].row0;
        if (touched[node][m][1]) same &= seen.row1_enable && seen.row1 == expected[node][m].row1;
        if (touched[node][m][2]) begin
          same &= seen.column0_enable && seen.column0 == expected[node][m].column0;
        end
        if (touched[node][m][3]) begin
          same &= seen.column1_enable && seen.column1 == expected[node][m].column1;
        end
        if (!same) begin
          differences++;
          check(1'b0, $sformatf(
                "%s: mem_repair[%0d][%0d] is %h, the array gives slots %b",
                when,
                node,
                m,
                seen,
                touched[node][m]
                ));
        end
      end
    end
    check(walk.merges.size() != 0 && differences == 0, $sformatf(
          "%s: %0d of %0d burned memories differ", when, differences, walk.merges.size()));
  endtask

  // two insertions, each with a core reset and a clean memory test behind the boot load
  task flow ();
    int unsigned pending_slots;
    write_reg(16'h074, 32'd3);
    for (int unsigned insertion = 1; insertion <= 2; insertion++) begin
      string when = $sformatf("insertion %0d", insertion);
      logic [RepairSlots-1:0] fused_before[MaxNodeCount][MemPerNode];
      enf_fuse_merge_t merges[$];
      int unsigned base;

      env.begin_case({when, ": memory test"});
      if (insertion == 2) begin
        for (int unsigned node = 0; node < env.node_count; node++) begin
          int unsigned row = (first_row[node] + random_range(1, Rows - 1)) % Rows;
          int unsigned column = (first_column[node] + random_range(1, Columns - 1)) % Columns;
          fault(node, 0, row, column, random_range(0, 1));
          two_cells(node, 2);
        end
      end
      tested_nodes({when, " memory test"});
      check_results({when, " memory test"}, pending_slots);
      check(pending_slots != 0, {when, ": no pending slot to burn"});
      whole_state({when, " after the memory test"});

      env.begin_case({when, ": analyze and burn"});
      repair_command(CTRL_REPAIR_ANALYZE);
      whole_state({when, " after analyze"});
      model_sync();
      for (int unsigned node = 0; node < env.node_count; node++) begin
        enf_mem_node state = env.model.mem_node(node);
        for (int unsigned m = 0; m < MemPerNode; m++) fused_before[node][m] = state.fused[m];
      end
      base = env.fuse.end_word;
      repair_command(CTRL_REPAIR_BURN);
      check(env.fuse.burn_done && !env.fuse.burn_error, {when, ": the model expects no burn"});
      block_merges(base, merges);
      check(merges.size() != 0, $sformatf("%s: no record in the block at word %0d", when, base));
      foreach (merges[i]) begin
        check(!fused_before[merges[i].node][merges[i].memory][merges[i].slot], $sformatf(
              "%s: the block at word %0d burns fused slot %0d of node %0d memory %0d again",
              when,
              base,
              merges[i].slot,
              merges[i].node,
              merges[i].memory
              ));
        if (insertion == 2 && merges[i].memory == 0) begin
          check(merges[i].slot == 1, $sformatf(
                "%s: node %0d memory 0 burns slot %0d, expected row slot 1",
                when,
                merges[i].node,
                merges[i].slot
                ));
        end
      end
      whole_state({when, " after the burn"});
      check_results({when, " after the burn"}, pending_slots);
      check(pending_slots == 0, {when, ": the model keeps pending slots after the burn"});

      env.begin_case({when, ": core reset and boot load"});
      reset_and_load();
      write_reg(16'h074, 32'd3);
      check(
          env.fuse.load_done && !env.fuse.load_error &&
            env.fuse.end_word == base + 1 + efuse.words[base][7:0],
          $sformatf("%s: the model's boot ends at word %0d", when, env.fuse.end_word));
      check_burned_loaded({when, " boot load"});
      whole_state({when, " after the boot load"});

      env.begin_case({when, ": memory test after the boot"});
      tested_nodes({when, " memory test after the boot"});
      for (int unsigned node = 0; node < env.node_count; node++) begin
        expect_masks(node, '0, {when, " memory test after the boot"});
      end
      check_results({when, " memory test after the boot"}, pending_slots);
      check(pending_slots == 0, {when, ": the test after the boot left pending slots"});
      whole_state({when, " after the memory test after the boot"});
    end
  endtask

  // partition power for the analyze, command 4 and the burn
  task power_off(input int unsigned node);
    env.driver.push_power(node, 1'b0);
    env.driver.push_idle(40);
    env.driver.wait_idle();

    // the model resets a partition when the next ring word passes the node
    void'(env.send(env.status_packet(DEST_UNICAST, node, 0, 1'b0), 2));
    env.settle();
    env.fuse.power(node, 1'b0);
    node_powered[node] = 1'b0;
    node_lost[node] = 1'b1;
    node_irq_seen[node][8] = 1'b1;
  endtask

  task power_on(input int unsigned node);
    env.driver.push_power(node, 1'b1);
    env.driver.push_idle(30);
    env.driver.wait_idle();
    void'(env.send(env.status_packet(DEST_UNICAST, node, 0, 1'b0), 2));
    env.settle();
    env.fuse.power(node, 1'b1);
    node_powered[node] = 1'b1;
  endtask

  function bit in_array(input int unsigned node, input int m);
    enf_fuse_walk walk = new();
    walk.run(efuse.words, env.node_count);
    foreach (walk.merges[i]) begin
      if (walk.merges[i].node == node && (m < 0 || walk.merges[i].memory == m)) return 1'b1;
    end
    return 1'b0;
  endfunction

  task expect_node_error(input string what);
    enf_word_t status;
    bit slverr;
    read_reg(16'h070, status, slverr);
    check(status[17] && env.fuse.node_error, $sformatf(
          "%s: FUSE_STATUS %08h without node_error, model %0b", what, status, env.fuse.node_error));
    expect_reg(16'h040, 32'h0000_0008, {what, ": IRQ_STATUS command error"}, 32'h0000_0008);
  endtask

  // second review case 5 with a partition power cycle, and nodes off during the commands
  task power();
    int unsigned pending_slots;
    enf_word_t word;
    bit slverr;
    logic [MemPerNode-1:0] flags;
    write_reg(16'h074, 32'd3);

    env.begin_case("memory test of every node");
    tested_nodes("first memory test");
    check_results("first memory test", pending_slots);
    flags = env.model.mem_node(FlagNode).flags();
    check(flags[FlagMemory], "the model finds the flagged memory repairable");
    whole_state("after the first memory test");

    env.begin_case("flagged node power-cycled, another node off");
    power_off(FlagNode);
    power_on(FlagNode);
    power_off(OffNode);
    whole_state("after the power changes");

    env.begin_case("analyze with a node off");
    repair_command(CTRL_REPAIR_ANALYZE);
    read_reg(16'h080, word, slverr);
    check(word[30:24] == 7'd1 && word[23:12] == 12'd1, $sformatf(
          "ANALYZE0 %08h, expected one skipped node and one unrepairable memory", word));
    expect_node_error("analyze with a node off");
    write_reg(16'h040, 32'h0000_000C);
    whole_state("after analyze with a node off");

    env.begin_case("repair load src=bira with a node off");
    repair_command(CTRL_LOAD_BIRA);
    expect_node_error("load src=bira with a node off");
    write_reg(16'h040, 32'h0000_000C);
    whole_state("after load src=bira with a node off");

    env.begin_case("burn with a node off");
    repair_command(CTRL_REPAIR_BURN);
    check(env.fuse.burn_done, "the model did not complete the burn");
    expect_node_error("burn with a node off");
    write_reg(16'h040, 32'h0000_000C);
    check(!in_array(OffNode, -1), "the array holds a record of the node that is off");
    check(!in_array(FlagNode, FlagMemory), "the array holds a repair of the flagged memory");
    whole_state("after a burn with a node off");

    env.begin_case("run-time load with a node off");
    repair_command(CTRL_LOAD_FUSE);
    check(!env.fuse.node_error, "the model sets node_error for a load");
    whole_state("after a run-time load with a node off");

    env.begin_case("power on, memory test and burn");
    power_on(OffNode);
    tested_nodes("memory test after power-on");
    check_results("memory test after power-on", pending_slots);
    check(pending_slots != 0, "the node that was off left no pending slot");
    repair_command(CTRL_REPAIR_BURN);
    check(env.fuse.burn_done && !env.fuse.node_error, "the model did not burn every node");
    check(in_array(OffNode, 1), "the array holds no repair of the node that was off");
    check(in_array(FlagNode, 2), "the array holds no repair of the flagged node's memory 2");
    check(!in_array(FlagNode, FlagMemory), "the array holds a repair of the flagged memory");
    whole_state("after the burn of every node");

    env.begin_case("boot and memory test");
    reset_and_load();
    foreach (node_lost[k]) node_lost[k] = 1'b0;
    write_reg(16'h074, 32'd3);
    check_burned_loaded("boot after the burns");
    tested_nodes("memory test after the boot");
    for (int unsigned node = 0; node < env.node_count; node++) begin
      expect_masks(node, node == FlagNode ? 32'(1 << FlagMemory) : '0,
                   "memory test after the boot");
    end
    whole_state("after the memory test after the boot");
  endtask

  // R7 in the header word: a header bit that will not blow leaves a cut header of one word
  task header_stuck();
    int unsigned pending_slots;
    int unsigned base;
    write_reg(16'h074, 32'd3);
    env.begin_case("stuck header bit");
    tested_nodes("memory test");
    check_results("memory test", pending_slots);
    check(pending_slots != 0, "no pending slot to burn");
    base = env.fuse.end_word;
    check(stick_next_burn(0, 32), "no header bit to mark stuck");
    repair_command(CTRL_REPAIR_BURN);
    check(env.fuse.burn_error && env.fuse.end_word == base + 1 && !env.fuse.header_error, $sformatf(
          "the model ends the array at %0d after a stuck header bit at %0d", env.fuse.end_word, base
          ));
    check(enf_fuse_codec::header_kind(base, efuse.words[base]) == FUSE_HEADER_CUT, $sformatf(
          "header word %08h after a stuck bit is not a cut header", efuse.words[base]));
    check(efuse.words[base+1] == '0, "the burn programmed a record word behind a failed header");
    whole_state("after a burn with a stuck header bit");
    check_results("after a burn with a stuck header bit", pending_slots);
    check(pending_slots != 0, "a failed burn emptied the model's result stores");

    env.begin_case("load and burn behind the cut header");
    repair_command(CTRL_LOAD_FUSE);
    check(env.fuse.end_word == base + 1 && env.fuse.load_done,
          "the model's load stops at the cut header");
    whole_state("after a load over the cut header");
    repair_command(CTRL_REPAIR_BURN);
    check(env.fuse.burn_done, "the model expects the burn behind the cut header to fail");
    whole_state("after a burn behind the cut header");

    env.begin_case("boot over the cut header");
    reset_and_load();
    write_reg(16'h074, 32'd3);
    check_burned_loaded("boot over the cut header");
    tested_nodes("memory test after the boot");
    for (int unsigned node = 0; node < env.node_count; node++) begin
      expect_masks(node, '0, "memory test after the boot");
    end
    whole_state("after the boot over the cut header");
  endtask

  task body();
    wait_fuse_idle();
    case (kind)
      FUSE_FLOW: flow ();
      FUSE_POWER: power();
      FUSE_HEADER_STUCK: header_stuck();
      default: ;
    endcase
  endtask
endclass

// core resets in mid-burn and mid-load, each followed by accesses in the first cycles after it
class enf_test_fuse_first extends enf_test_fuse_cut;
  function new(input enf_env env, input string name, input enf_fuse_case_e kind);
    super.new(env, name, kind);
    first_access = 1'b1;
  endfunction

  task body();
    int unsigned pending_slots;
    enf_cut_phase_e first_phases[$] = '{CUT_HEADER, CUT_RECORDS, CUT_ANY};
    wait_fuse_idle();
    foreach (first_phases[round]) begin
      string when = $sformatf("round %0d", round);
      env.begin_case($sformatf("%s: burn cut by a core reset, commands in the first cycles", when));
      write_reg(16'h074, 32'(PulseCycles));
      if (round != 0) random_faults(3, 2);
      memory_test();
      check_results({when, " memory test"}, pending_slots);
      check(pending_slots != 0, {when, ": no pending slot to burn"});
      cut_burn(round, first_phases[round]);
      whole_state({when, " after the reset and the queued commands"});
    end

    env.begin_case("core reset in mid-load, command in the first cycle");
    load_cut();
    whole_state("after a reset in mid-load and a queued load");
  endtask
endclass

// loads of images with cut headers, undone blocks, a record past its block and bad headers
class enf_test_fuse_images extends enf_test_fuse;
  int unsigned overrun_address;
  int unsigned last_address;

  function new(input enf_env env, input string name, input enf_fuse_case_e kind);
    super.new(env, name, kind);
  endfunction

  // a block whose length ends inside its last record, after that record's first 16 bits
  function int unsigned overrun_block(input int unsigned address);
    enf_fuse_record_t records[$];
    bit stream[$];
    logic [WordWidth-1:0] words[$];
    enf_words_t image;
    int unsigned length;
    random_records(4, records, env.node_count);
    for (int unsigned i = 0; i < 3; i++) enf_fuse_codec::put_record(stream, records[i]);
    length = (stream.size() + 16 + WordWidth - 1) / WordWidth;
    records[3].mask = 4'hF;
    enf_fuse_codec::put_record(stream, records[3]);
    enf_fuse_codec::pack(stream, words);
    image.push_back(enf_fuse_codec::header_word(length, 1'b1));
    for (int unsigned i = 0; i < length; i++) image.push_back(words[i]);
    efuse.preload(address, image);
    fuse_preloaded = 1'b1;
    return address + 1 + length;
  endfunction

  // a block of a few records padded with zero words up to the given length
  function int unsigned padded_block(input int unsigned address, input int unsigned length);
    enf_fuse_record_t records[$];
    logic [WordWidth-1:0] block[$];
    enf_words_t image;
    random_records(3, records, env.node_count);
    enf_fuse_codec::encode_block(records, 1'b1, block);
    block[0] = enf_fuse_codec::header_word(length, 1'b1);
    foreach (block[i]) image.push_back(block[i]);
    while (image.size() < length + 1) image.push_back('0);
    efuse.preload(address, image);
    return address + 1 + length;
  endfunction

  function void setup_fuses();
    enf_fuse_record_t records[$];
    int unsigned address;
    random_records(6, records, env.node_count);
    address = preload_block(0, records);
    efuse.words[address] = enf_fuse_codec::header_word(5, 1'b0) ^ 32'h0000_0400;
    address++;
    records.delete();
    random_records(3, records, env.node_count);
    address = preload_block(address, records, 1'b0);
    overrun_address = address;
    address = overrun_block(address);
    records.delete();
    random_records(3, records, env.node_count);
    address   = preload_block(address, records);
    image_end = address;
    note($sformatf(
         "fuse image of %0d words, record past its block at %0d", image_end, overrun_address));
  endfunction

  task load(input string when);
    env.fuse.array = efuse.words;
    command(CTRL_LOAD_FUSE);
    whole_state(when);
  endtask

  task body();
    logic [WordWidth-1:0] saved;
    wait_fuse_idle();
    env.begin_case("boot over a cut header, an undone block and a record past its block");
    check(env.fuse.load_error && !env.fuse.header_error && env.fuse.end_word == image_end,
          $sformatf(
          "the model's boot ends at %0d with load_error %0b", env.fuse.end_word, env.fuse.load_error
          ));
    whole_state("boot load");

    // the record past its block goes, and the array is filled to its last word
    env.begin_case("empty block and a block that ends at word 255");
    efuse.words[overrun_address][31] = 1'b0;
    efuse.words[image_end] = enf_fuse_codec::header_word(0, 1'b1);
    last_address = image_end + 1;
    void'(padded_block(last_address, FuseWords - 1 - last_address));
    load("after a load of a full array");
    check(!env.fuse.load_error && !env.fuse.header_error && env.fuse.end_word == FuseWords,
          $sformatf("the model's load ends at %0d", env.fuse.end_word));

    env.begin_case("block header that runs past the array");
    saved = efuse.words[last_address];
    efuse.words[last_address] = enf_fuse_codec::header_word(FuseWords - last_address, 1'b1);
    load("after a load that meets a header past the array");
    check(env.fuse.header_error && env.fuse.end_word == last_address, $sformatf(
          "the model's load ends at %0d with header_error %0b",
          env.fuse.end_word,
          env.fuse.header_error
          ));
    command(CTRL_REPAIR_BURN);
    whole_state("after a burn behind a bad header");

    env.begin_case("block header with a reserved bit");
    efuse.words[last_address] = saved | 32'h0001_0000;
    load("after a load that meets a reserved header bit");
    check(env.fuse.header_error, "the model takes a header with a reserved bit");

    env.begin_case("good header again");
    efuse.words[last_address] = saved;
    load("after a load with every header good");
    check(!env.fuse.header_error, "the model keeps header_error");
  endtask
endclass
