typedef enum int {
  FUSE_BOOT,
  FUSE_TARGET4,
  FUSE_PARITY,
  FUSE_HEADER,
  FUSE_RUNTIME,
  FUSE_QUEUE,
  FUSE_RESET,
  FUSE_BURN,
  FUSE_RETEST,
  FUSE_STUCK,
  FUSE_SOFT,
  FUSE_SESSION,
  FUSE_CTRL_QUEUE,
  FUSE_CUT,
  FUSE_FLOW,
  FUSE_POWER,
  FUSE_HEADER_STUCK,
  FUSE_FIRST,
  FUSE_IMAGES,
  FUSE_OVERFLOW
} enf_fuse_case_e;

class enf_test_fuse extends enf_test_ctrl;
  enf_fuse_case_e kind;
  int unsigned    image_end;

  function new(input enf_env env, input string name, input enf_fuse_case_e kind);
    super.new(name, env);
    this.kind = kind;
  endfunction

  // the most merges that fit: records of four slots, 50 bits each, in one block of 255 words
  function int unsigned full_block(input int unsigned address, input bit distinct_memories);
    enf_fuse_record_t records[$];
    int unsigned bits = 0;
    int unsigned index = 0;
    while (bits + 50 <= 255 * WordWidth) begin
      enf_fuse_record_t record;
      record.node = distinct_memories ? (index / MemPerNode) % env.node_count : random_range(
          0, env.node_count - 1);
      record.memory = distinct_memories ? index % MemPerNode : random_range(0, MemPerNode - 1);
      record.mask = 4'hF;
      record.address[0] = RowWidth'(random_word());
      record.address[1] = RowWidth'(random_word());
      record.address[2] = RowWidth'(random_word() & 32'hFF);
      record.address[3] = RowWidth'(random_word() & 32'hFF);
      records.push_back(record);
      bits += 50;
      index++;
    end
    return preload_block(address, records);
  endfunction

  function void setup_fuses();
    enf_fuse_record_t records[$];
    int unsigned address = 0;
    case (kind)
      FUSE_TARGET4, FUSE_QUEUE, FUSE_RESET: begin
        efuse.latency_min = 12;
        efuse.latency_max = 12;
        address = full_block(0, kind == FUSE_TARGET4);
      end
      FUSE_PARITY, FUSE_HEADER, FUSE_BOOT, FUSE_RUNTIME, FUSE_BURN: begin
        // later blocks overwrite slots of earlier ones, and some records name absent nodes
        random_records(12, records, env.node_count);
        address = preload_block(address, records);
        records.delete();
        random_records(6, records, env.node_count + 4);
        records[0].node = records.size() > 1 ? records[1].node : 0;
        records[0].memory = records.size() > 1 ? records[1].memory : 0;
        address = preload_block(address, records, 1'b0);
        records.delete();
        random_records(10, records, env.node_count);
        if (kind == FUSE_PARITY) address = preload_block(address, records, 1'b1, 4);
        else address = preload_block(address, records);
        if (kind == FUSE_HEADER) begin
          efuse.words[address] = enf_fuse_codec::header_word(3, 1'b1) ^ 32'h0000_0100;
          address += 4;
        end
        records.delete();
        random_records(5, records, env.node_count);
        address = preload_block(address, records);
      end
      default: ;
    endcase
    if (kind == FUSE_BURN) begin
      describe_memories();
      random_faults(6, 2);
    end
    env.fuse.read_latency_min = efuse.latency_min;
    image_end = address;
    note($sformatf("fuse image of %0d words", image_end));
  endfunction

  // load time from the first edge that samples rst_n high, at the ports and in the register
  task target4(input int unsigned reads_before = 0);
    enf_word_t status;
    enf_word_t load_cycles;
    bit slverr;
    longint unsigned done_edge;
    longint unsigned merge_cycles;
    env.begin_case("load time");
    do begin
      read_reg(16'h070, status, slverr);
    end while (status[12] && cycle_count < env.driver.reset_release_edge + 20000);
    done_edge = cycle_count;
    read_reg(16'h078, load_cycles, slverr);
    check(repair_changes != 0 && repair_change_edge >= env.driver.reset_release_edge,
          "target 4: no repair register changed after reset");
    merge_cycles = (repair_change_edge >= env.driver.reset_release_edge) ?
        repair_change_edge - env.driver.reset_release_edge + 1 : 0;
    $display("TARGET4 load_cycles=%0d fuse_load_cycles_reg=%0d", merge_cycles, load_cycles[15:0]);
    $display("TARGET4 detail: %0d merges, %0d array reads, load_done seen by cycle %0d",
             env.fuse.last_load_merges, efuse.reads, done_edge - env.driver.reset_release_edge + 1);
    check(merge_cycles <= 4096, $sformatf(
          "target 4: the last repair register changed %0d cycles after reset", merge_cycles));
    check(load_cycles[15:0] <= 4096 && load_cycles[15:0] != 0, $sformatf(
          "target 4: FUSE_LOAD_CYCLES is %0d", load_cycles[15:0]));
    check(efuse.reads - reads_before == env.fuse.last_load_reads, $sformatf(
          "the load read %0d words, the walk needs %0d", efuse.reads - reads_before,
          env.fuse.last_load_reads));
  endtask

  // an appended block and a fused-slot clear, then a load at run time
  task runtime();
    enf_fuse_record_t records[$];
    int unsigned node = random_range(0, env.node_count - 1);
    env.begin_case("run-time load");
    write_node(node, 5, 32'h1);
    env.fuse.clear_fused(node);
    repeat (4) @(negedge env.vif.clk);
    check_repair_regs(node, "after REPAIR_CLEAR");
    random_records(8, records, env.node_count);
    image_end = preload_block(env.fuse.end_word, records);
    env.fuse.array = efuse.words;
    command(CTRL_LOAD_FUSE);
    whole_state("after a run-time load");

    env.begin_case("analyze, burn and soft repair with nothing to repair");
    command(CTRL_REPAIR_ANALYZE);
    command(CTRL_REPAIR_BURN);
    command(CTRL_LOAD_BIRA);
    whole_state("after analyze, burn and load src=bira");
  endtask

  // a queue of four behind a running load, a fifth command dropped, undefined codes counted
  task queue();
    enf_word_t status;
    bit slverr;
    int unsigned order[$] = '{CTRL_REPAIR_ANALYZE, CTRL_LOAD_FUSE, CTRL_REPAIR_BURN, CTRL_LOAD_BIRA};
    logic [15:0] overflows_before;
    env.begin_case("command queue");
    wait_fuse_idle();
    env.model.ctx.fuse_open_until = 64'h7FFF_FFFF_FFFF_FFFF;
    write_reg(16'h060, 32'(CTRL_LOAD_FUSE));
    foreach (order[i]) write_reg(16'h060, 32'(order[i]));
    read_reg(16'h070, status, slverr);
    check(status[12] && status[20:18] == 3'd4 && status[24:21] == CTRL_LOAD_FUSE, $sformatf(
          "FUSE_STATUS %08h with one load running and four waiting", status));
    overflows_before = env.fuse.overflows;
    write_reg(16'h060, 32'(CTRL_REPAIR_ANALYZE));
    check(env.fuse.overflows != overflows_before,
          "the model takes a fifth command behind the running load");
    for (int unsigned code = 6; code < 16; code++) write_reg(16'h060, 32'(code));
    void'(env.send(env.make_packet(OP_CTRL, DEST_CONTROLLER, 0, 1'b0, '{32'h0000_0011})));
    env.settle();
    model_sync();
    expect_reg(16'h064, {env.fuse.undefined, env.fuse.overflows}, "COMMAND_ERRORS while queued");
    wait_fuse_idle();
    whole_state("after the queue");
  endtask

  // a core reset in the middle of the load at reset, and an access in the first cycle after it
  task reset_mid_load();
    enf_apb_result result;
    longint unsigned old_release = env.driver.reset_release_edge;
    int unsigned reads_at_reset;
    env.begin_case("core reset in mid-load");
    env.driver.push_idle(1500);
    env.core_reset(10);
    env.driver.push_idle(30);
    while (env.driver.reset_release_edge == old_release) @(negedge env.vif.clk);
    reads_at_reset = efuse.reads;
    env.apb.transfer(1'b0, 16'h0000, '0, result, env.driver.reset_release_edge + 1, 1'b1);
    env.driver.wait_idle();
    check(result.completed && result.complete_edge == env.driver.reset_release_edge + 2 &&
          result.rdata == regs.id_value(), $sformatf(
          "first APB read after reset completed at edge %0d (release %0d) with %08h",
          result.complete_edge,
          env.driver.reset_release_edge,
          result.rdata
          ));
    regs.reset();
    command_done_irq = 1'b1;
    command_error_irq = 1'b0;
    target4(reads_at_reset);
    whole_state("after a core reset in mid-load");
  endtask

  // memories and faults of the memory tests
  function void describe_memories();
    for (int unsigned node = 0; node < env.node_count; node++) begin
      for (int unsigned m = 0; m < 4; m++) memory(node, m, 6, 2, 8);
    end
  endfunction

  function void memory(input int unsigned node, input int unsigned m, input int addr_bits,
                       input int mux_log2, input int width);
    enf_mem_desc_t desc;
    desc = '0;
    desc.present = 1'b1;
    desc.addr_bits = 4'(addr_bits);
    desc.column_mux_log2 = 2'(mux_log2);
    desc.data_width_minus_one = 6'(width - 1);
    sram_setup.describe(node, m, desc);
  endfunction

  function void fault(input int unsigned node, input int unsigned m, input int unsigned row,
                      input int unsigned column, input bit stuck_one = 1'b1);
    sram_setup.add_fault(node, m, stuck_one ? SRAM_STUCK1 : SRAM_STUCK0, row, column);
  endfunction

  // a few random cells in some of the memories, for the later tests of the burn
  function void random_faults(input int unsigned memories, input int unsigned cells);
    for (int unsigned i = 0; i < memories; i++) begin
      int unsigned node = random_range(0, env.node_count - 1);
      int unsigned m = random_range(0, 3);
      enf_mem_desc_t desc = sram_setup.desc_of(node, m);
      int unsigned rows = 1 << (desc.addr_bits - desc.column_mux_log2);
      int unsigned columns = (desc.data_width_minus_one + 1) << desc.column_mux_log2;
      if (!desc.present) continue;
      repeat (cells) fault(node, m, random_range(0, rows - 1), random_range(0, columns - 1),
                           random_range(0, 1));
    end
  endfunction

  function enf_packet mbist_packet(input enf_dest_mode_e mode, input int unsigned node,
                                   input logic [MemPerNode-1:0] select,
                                   input int unsigned backgrounds = 1);
    enf_words_t payload;
    enf_word_t control = '0;
    control[2:0] = 3'd4;
    control[7:4] = 4'(backgrounds);
    control[11:9] = ALG_MARCH_C_MINUS;
    payload.push_back(select);
    payload.push_back(control);
    repeat (MarchElements) payload.push_back('0);
    return env.make_packet(OP_MBIST, mode, node, 1'b0, payload);
  endfunction

  // REPAIR action 3, so that the tested and failed masks show the next session alone
  function void clear_results(input enf_dest_mode_e mode, input int unsigned node);
    void'(env.send(env.make_packet(OP_REPAIR, mode, node, 1'b0, '{32'(REPAIR_CLEAR_RESULTS)}), 2));
    env.driver.push_idle(40);
  endfunction

  // March C- over the selected memories of every node, so that the result stores hold repairs
  task memory_test(input logic [MemPerNode-1:0] select = '1);
    void'(env.send(mbist_packet(DEST_BROADCAST, 0, select)));
    env.settle();
    wait_memory_tests('1);
  endtask

  // The scheduler idles first, then every node shows its session ended, and only then are the
  // results handed to the model, whose pages stay open while a session runs.
  task wait_memory_tests(input logic [MaxNodeCount-1:0] nodes);
    enf_word_t status;
    bit slverr;
    longint unsigned start = cycle_count;
    do begin
      repeat (200) @(negedge env.vif.clk);
      read_reg(16'h054, status, slverr);
    end while ((status[15:9] != '0 || status[16]) && cycle_count - start < 300000);
    check(status[15:9] == '0 && !status[16], $sformatf("memory tests still run, BIST_STATUS %08h",
                                                       status));
    for (int unsigned node = 0; node < env.node_count; node++) begin
      enf_word_t word;
      int unsigned polls = 0;
      if (!nodes[node]) continue;
      do begin
        read_node(node, 1, word, slverr);
        polls++;
      end while (word[16] && polls < 200);
      check(!slverr && !word[16] && word[17], $sformatf(
            "node %0d status %08h after its memory test", node, word));
    end
    model_sync();
    for (int unsigned node = 0; node < env.node_count; node++) begin
      if (nodes[node]) session_ended(node);
    end

    // the BIST idle event, cleared here because the register checks leave it out
    read_reg(16'h040, status, slverr);
    check(status[4], $sformatf("IRQ_STATUS %08h without the BIST idle event", status));
    write_reg(16'h040, 32'h0000_0010);
  endtask

  // node interrupt events of a session that the model has closed
  function void session_ended(input int unsigned node);
    enf_mem_node state;
    env.model.mem_session_end(node);
    state = env.model.mem_node(node);
    if (state.done) node_irq_seen[node][0] = 1'b1;
    if (state.fail) node_irq_seen[node][1] = 1'b1;
    if (state.flags() != '0) node_irq_seen[node][2] = 1'b1;
  endfunction

  task repair_command(input int unsigned code);
    env.model.ctx.fuse_open_until = 64'h7FFF_FFFF_FFFF_FFFF;
    write_reg(16'h060, 32'(code));
    wait_fuse_idle();
  endtask

  // words of one page through the node window against the model
  task check_page(input int unsigned node, input int unsigned page, input string when);
    enf_mem_node state;
    model_sync();
    state = env.model.mem_node(node);
    write_reg(16'h090, 32'(page));
    for (int unsigned i = 1; i <= 6; i++) begin
      expect_reg(enf_apb_driver::node_addr(node, 15 + i), state.page_word(page, i), $sformatf(
                 "%s node %0d page %0d word %0d", when, node, page, i));
    end
    write_reg(16'h090, 32'h0);
  endtask

  // result stores, unrepairable flags and page 7 of every node against the model
  task check_results(input string when, output int unsigned pending_slots);
    pending_slots = 0;
    model_sync();
    for (int unsigned node = 0; node < env.node_count; node++) begin
      enf_mem_node state = env.model.mem_node(node);
      string what = $sformatf("%s node %0d", when, node);
      expect_reg(enf_apb_driver::node_addr(node, 4), 32'(state.flags()), {what, " UNREPAIRABLE"});
      write_reg(16'h090, 32'd7);
      for (int unsigned i = 1; i <= 4; i++) begin
        expect_reg(enf_apb_driver::node_addr(node, 15 + i), state.page_word(7, i),
                   $sformatf("%s page 7 word %0d", what, i));
      end
      for (int unsigned page = 12; page < 16; page++) begin
        write_reg(16'h090, 32'(page));
        for (int unsigned i = 0; i < 8; i++) begin
          int unsigned m = 8 * (page - 12) + i;
          expect_reg(enf_apb_driver::node_addr(node, 16 + 2 * i), env.fuse.store_word(node, m, 1'b0),
                     $sformatf("%s memory %0d result store rows", what, m));
          expect_reg(enf_apb_driver::node_addr(node, 17 + 2 * i), env.fuse.store_word(node, m, 1'b1),
                     $sformatf("%s memory %0d result store columns", what, m));
          for (int unsigned s = 0; s < RepairSlots; s++) pending_slots += state.store_slot(m, s);
        end
      end
    end
    write_reg(16'h090, 32'h0);
  endtask

  // a bit of a block word that the next burn blows, marked stuck in the macro
  function bit stick_next_burn(input int unsigned word_index, input int unsigned bit_index = 32);
    enf_fuse_record_t records[$];
    logic [WordWidth-1:0] block[$];
    logic [WordWidth-1:0] saved[3] = env.fuse.analyze;
    env.fuse.run_analyze(records);
    env.fuse.analyze = saved;
    if (records.size() == 0) return 1'b0;
    enf_fuse_codec::encode_block(records, 1'b0, block);
    if (word_index == 0) block[0][31] = 1'b1;
    if (word_index >= block.size()) return 1'b0;
    for (int unsigned b = 0; b < WordWidth; b++) begin
      if (bit_index < WordWidth && b != bit_index) continue;
      if (block[word_index][b]) begin
        efuse.mark_stuck(env.fuse.end_word + word_index, b);
        env.fuse.stuck = efuse.stuck;
        note($sformatf("efuse bit %0d.%0d marked stuck", env.fuse.end_word + word_index, b));
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // analyze and burn of the results, a stuck bit in the next burn, and a full array
  task burn();
    int unsigned pending_slots;
    enf_fuse_record_t records[$];
    env.begin_case("burn of the memory test results");
    write_reg(16'h074, 32'd3);
    memory_test();
    check_results("first memory test", pending_slots);
    check(pending_slots != 0, "no result store holds a pending slot to burn");
    repair_command(CTRL_REPAIR_ANALYZE);
    whole_state("after analyze");
    repair_command(CTRL_REPAIR_BURN);
    check(env.fuse.burn_done && env.fuse.last_burned.size() != 0, "the model burned no block");
    whole_state("after the first burn");
    check_results("after the first burn", pending_slots);
    check(pending_slots == 0, "the model keeps pending slots after a burn");

    env.begin_case("second burn with nothing new");
    memory_test();
    check_results("second memory test", pending_slots);
    repair_command(CTRL_REPAIR_BURN);
    whole_state("after the second burn");

    env.begin_case("stuck bit in mid-burn");
    random_faults(4, 2);
    memory_test();
    check_results("third memory test", pending_slots);
    check(pending_slots != 0, "the new faults left no pending slot to burn");
    check(stick_next_burn(1), "no bit of the next block to mark stuck");
    repair_command(CTRL_REPAIR_BURN);
    check(env.fuse.burn_error, "the model expects no burn error");
    repair_command(CTRL_LOAD_FUSE);
    whole_state("after a burn that failed");
    check_results("after a burn that failed", pending_slots);

    env.begin_case("burn into a full array");
    records.delete();
    random_records(2, records, env.node_count);
    void'(preload_block(env.fuse.end_word, records));
    for (int unsigned i = env.fuse.end_word; i < FuseWords; i++) begin
      if (efuse.words[i] == '0) efuse.words[i] = enf_fuse_codec::header_word(0, 1'b0);
    end
    env.fuse.array = efuse.words;
    repair_command(CTRL_LOAD_FUSE);
    memory_test();
    check_results("fourth memory test", pending_slots);
    repair_command(CTRL_REPAIR_BURN);
    whole_state("after a burn refused for space");
  endtask

  task body();
    case (kind)
      FUSE_TARGET4: begin
        target4();
        env.begin_case("repair registers after a full load");
        check_array("full load");
        for (int unsigned node = 0; node < env.node_count; node += 7) check_repair_regs(node, "full load");
        check_block_regs("full load");

        // every node's repair pages through the data ring, checked by the scoreboard
        env.begin_case("state dump after a full load");
        env.state_dump();
        env.settle();
      end
      FUSE_RUNTIME: begin
        wait_fuse_idle();
        whole_state("boot load");
        runtime();
      end
      FUSE_QUEUE: queue();
      FUSE_RESET: reset_mid_load();
      FUSE_BURN: begin
        wait_fuse_idle();
        burn();
      end
      default: begin
        wait_fuse_idle();
        whole_state("boot load");
        if (kind == FUSE_HEADER) begin
          env.begin_case("burn refused behind a damaged header");
          command(CTRL_REPAIR_BURN);
          check_array("burn refused");
        end
      end
    endcase
  endtask
endclass

`include "enf_test_fuse_repair.svh"
`include "enf_test_fuse_ctrl.svh"
`include "enf_test_fuse_cut.svh"
`include "enf_test_fuse_flow.svh"
`include "enf_test_fuse_overflow.svh"
`include "enf_test_fuse_session.svh"
