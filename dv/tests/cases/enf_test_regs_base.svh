typedef struct {
  logic [ApbAddrWidth-1:0] addr;
  logic [WordWidth-1:0]    expected;
  logic [WordWidth-1:0]    care;
  bit                      slverr;
} enf_reg_expect_t;

// register, fuse and interrupt state of the block, compared as a whole after each case
virtual class enf_test_ctrl extends enf_test;
  enf_reg_model    regs;
  bit              node_powered    [MaxNodeCount];
  bit              node_lost       [MaxNodeCount];
  logic [8:0]      node_irq_seen   [MaxNodeCount];
  longint unsigned error_events_cleared;
  bit              command_done_irq;
  bit              command_error_irq;
  int unsigned     fuse_polls;
  int unsigned     done_events_seen;
  int unsigned     error_events_seen;
  bit              fuse_preloaded;
  int unsigned     sched_reads_exact;

  function new(input string name, input enf_env env);
    super.new(name, env);
    regs = new(env.node_count, env.enable_compare, env.enable_bira, env.enable_axis);
    foreach (node_powered[k]) node_powered[k] = 1'b1;
    foreach (node_irq_seen[k]) node_irq_seen[k] = '0;
  endfunction

  // fuse image and stuck bits before the core leaves reset
  virtual function void setup_fuses();
  endfunction

  task run();
    note($sformatf("test %s starts", name));
    setup_fuses();
    env.start();
    check(env.regs_present, "the register block answers with its ID");
    command_done_irq = 1'b1;
    command_error_irq = env.fuse.load_error || env.fuse.header_error;
    body();
    env.settle();
    finish();
  endtask

  // access helpers
  task write_reg(input logic [ApbAddrWidth-1:0] addr, input enf_word_t data,
                 input bit expect_error = 1'b0);
    enf_apb_result result;
    env.apb.transfer(1'b1, addr, data, result);
    check(result.completed && result.slverr == expect_error, $sformatf(
          "apb write %04h %08h: pslverr %0b, expected %0b", addr, data, result.slverr, expect_error));
    if (!addr[15]) regs.block_write(addr, data);
    if (addr == 16'h074) begin
      efuse.pulse_setting = data & 32'hFFFF;
      env.fuse.pulse_width = data[15:0];
    end
    if (addr == 16'h008) env.model.release_time_at(longint'(result.complete_edge), data[15:0]);
    if (addr == 16'h00C) env.model.ctx.stall_limit = data[15:0];
    if (addr == 16'h004) begin
      env.model.lock_at(longint'(result.complete_edge), data[0], data[2:1]);
    end
    if (addr == 16'h028 && data[0]) env.model.clear_errors_at(longint'(result.complete_edge));
    if (addr == 16'h060 && data[3:0] == CTRL_CLEAR_ERRORS) begin
      env.model.clear_errors_at(longint'(result.complete_edge));
    end
    if (addr == 16'h060 && result.completed && !result.slverr) begin
      command_to_model(longint'(result.complete_edge), data);
    end
    if (addr == 16'h040) queue_events();
    if (addr == 16'h040 && data[0]) error_events_cleared = current_error_events();
    if (addr == 16'h040 && data[2]) command_done_irq = 1'b0;
    if (addr == 16'h040 && data[3]) command_error_irq = 1'b0;
    if (addr == 16'h040 && data[4]) begin
      model_sync();
      env.model.bist_idle_clear();
    end
    if (addr == 16'h050) env.model.ctx.mem.set_cap(longint'(result.complete_edge), data[8:0]);
    if (addr[15] && addr[8:2] == 7'd2 && int'(addr[14:9]) < int'(env.node_count) &&
        !result.slverr) begin
      model_sync();
      env.model.node_irq_clear(int'(addr[14:9]), data[8:0]);
      node_irq_seen[addr[14:9]] &= ~data[8:0];
    end
  endtask

  task read_reg(input logic [ApbAddrWidth-1:0] addr, output enf_word_t data,
                output bit slverr);
    enf_apb_result result;
    env.apb.transfer(1'b0, addr, '0, result);
    data   = result.rdata;
    slverr = result.slverr || !result.completed;
  endtask

  task expect_reg(input logic [ApbAddrWidth-1:0] addr, input enf_word_t expected,
                  input string what, input enf_word_t care = '1, input bit expect_error = 1'b0);
    enf_word_t data;
    bit slverr;
    read_reg(addr, data, slverr);
    check(slverr == expect_error && ((data ^ expected) & care) == '0, $sformatf(
          "%s: read %04h gives %08h err %0b, expected %08h (care %08h) err %0b",
          what,
          addr,
          data,
          slverr,
          expected,
          care,
          expect_error
          ));
  endtask

  task write_node(input int unsigned node, input int unsigned register, input enf_word_t data,
                  input bit expect_error = 1'b0);
    write_reg(enf_apb_driver::node_addr(node, register), data, expect_error);
  endtask

  task read_node(input int unsigned node, input int unsigned register, output enf_word_t data,
                 output bit slverr);
    read_reg(enf_apb_driver::node_addr(node, register), data, slverr);
  endtask

  // ingress errors counted so far, for block interrupt bit 0
  function longint unsigned current_error_events();
    enf_model_world world;
    model_sync();
    world = env.model.worlds[0];
    return longint'(world.error_total);
  endfunction

  // a command through COMMAND, which enters the model's queue as it enters the block's
  task command(input int unsigned code, input bit wait_done = 1'b1);
    write_reg(16'h060, 32'(code));
    if (wait_done) wait_fuse_idle();
  endtask

  // A COMMAND write reaches the queue in the cycle of the edge that completes it, after a CTRL
  // command of the same cycle. The model is first brought up to the trailers sampled before that
  // edge, and its scheduler no further than the cycle after it.
  task command_to_model(input longint arrival, input enf_word_t data);
    while (longint'(cycle_count) < arrival + 3) @(negedge env.vif.clk);
    model_sync();
    env.model.command_write(arrival, data);
    queue_events();
  endtask

  // interrupt events of the commands that the model's queue took or ran since the last call
  function void queue_events();
    if (env.fuse.done_events != done_events_seen) command_done_irq = 1'b1;
    if (env.fuse.error_events != error_events_seen) command_error_irq = 1'b1;
    done_events_seen = env.fuse.done_events;
    error_events_seen = env.fuse.error_events;
    for (int unsigned node = 0; node < env.node_count; node++) begin
      if (env.fuse.refused[node]) node_irq_seen[node][7] = 1'b1;
    end
    env.fuse.refused = '0;
  endfunction

  function bit command_failed();
    return env.fuse.load_error || env.fuse.header_error || env.fuse.burn_error ||
        env.fuse.no_space || env.fuse.bira_absent || env.fuse.node_error;
  endfunction

  // polls FUSE_STATUS until no command runs or waits
  task wait_fuse_idle(input int unsigned limit = 400000);
    enf_word_t data;
    bit slverr;
    longint unsigned start = cycle_count;
    do begin
      read_reg(16'h070, data, slverr);
      fuse_polls++;
      if (cycle_count - start > limit) begin
        check(1'b0, $sformatf("fuse: still busy after %0d cycles, status %08h", limit, data));
        break;
      end
      repeat (8) @(negedge env.vif.clk);
    end while (data[12] || data[20:18] != '0);
    commands_idle();
  endtask

  // the last FUSE_STATUS read showed no command waiting or running
  function void commands_idle();
    env.model.ctx.fuse_open_until = longint'(cycle_count + 2);
    env.fuse.commands_seen_idle(longint'(cycle_count));
    model_sync();
    queue_events();
  endfunction

  // values of the block registers that follow the rest of the block
  function void block_expect(input logic [15:0] offset, output enf_word_t expected,
                             output enf_word_t care);
    enf_model_world world;
    care = '1;
    if (regs.block_static(offset, expected)) return;
    model_sync();
    world = env.model.worlds[0];
    case (offset)
      16'h010: expected = 32'(world.owner);
      16'h014: expected = {world.crc_errors, world.header_errors};
      16'h018: expected = {world.ownership_errors, world.truncations};
      16'h01C: expected = {16'h0, world.framing_errors};
      16'h020: expected = 32'(world.last_code);
      16'h024: expected = world.last_header;
      16'h038: node_lines(0, expected, care);
      16'h03C: node_lines(1, expected, care);
      16'h040: block_irq(expected, care);
      16'h054: env.model.bist_status(expected, care);
      16'h064: begin
        expected = {env.fuse.undefined, env.fuse.overflows};
        care = env.fuse.command_errors_care();
      end
      16'h070: begin
        expected = env.fuse.status_at(longint'(cycle_count));
        care = env.fuse.status_care_at(longint'(cycle_count));
      end
      16'h078: begin
        expected = '0;
        care = '0;
      end
      16'h080: expected = env.fuse.analyze[0];
      16'h084: expected = env.fuse.analyze[1];
      16'h088: expected = env.fuse.analyze[2];
      default: expected = '0;
    endcase
  endfunction

  // node IRQ_STATUS from the model
  function void node_irq_status(input int unsigned node, output logic [8:0] status,
                                output logic [8:0] care);
    model_sync();
    env.model.node_irq(int'(node), status, care);
  endfunction

  // a line is open while an enabled status bit is open and no enabled bit is known set
  function void node_lines(input int unsigned half, output logic [WordWidth-1:0] lines,
                           output logic [WordWidth-1:0] care);
    lines = '0;
    care = '1;
    for (int unsigned i = 0; i < 32; i++) begin
      int unsigned node = half * 32 + i;
      logic [8:0] status;
      logic [8:0] status_care;
      logic [8:0] enables;
      if (node >= env.node_count) continue;
      node_irq_status(node, status, status_care);
      enables = regs.node_irq_enable[node][8:0];
      lines[i] = (status & status_care & enables) != '0;
      care[i] = lines[i] || (~status_care & enables) == '0;
    end
  endfunction

  function void block_irq(output logic [WordWidth-1:0] status, output logic [WordWidth-1:0] care);
    logic [WordWidth-1:0] lines[2];
    logic [WordWidth-1:0] lines_care[2];
    node_lines(0, lines[0], lines_care[0]);
    node_lines(1, lines[1], lines_care[1]);
    status = '0;
    care = '1;
    queue_events();
    status[0] = current_error_events() > error_events_cleared;
    status[1] = (lines[0] | lines[1]) != '0;
    care[1] = status[1] || (lines_care[0] & lines_care[1]) == '1;
    status[2] = command_done_irq;
    status[3] = command_error_irq;
    status[4] = env.model.bist_idle();
  endfunction

  function logic [WordWidth-1:0] block_irq_status();
    logic [WordWidth-1:0] status;
    logic [WordWidth-1:0] care;
    block_irq(status, care);
    return status;
  endfunction

  // the irq pin, or 1'bx while an enabled source is open
  function logic irq_expected();
    logic [WordWidth-1:0] status;
    logic [WordWidth-1:0] care;
    logic [WordWidth-1:0] enables = regs.value[16'h044];
    block_irq(status, care);
    if ((status & care & enables) != '0) return 1'b1;
    if ((~care & enables) != '0) return 1'bx;
    return 1'b0;
  endfunction

  // BIST_STATUS against the model in the cycle in which the read returns it
  task expect_bist_status(input string what);
    enf_apb_result result;
    enf_word_t expected;
    enf_word_t care;
    env.apb.transfer(1'b0, 16'h0054, '0, result);
    model_sync();
    env.model.bist_status_at(longint'(result.complete_edge) - 1, expected, care);
    check(result.completed && !result.slverr && ((result.rdata ^ expected) & care) == '0,
          $sformatf("%s: BIST_STATUS read in cycle %0d gives %08h, expected %08h (care %08h)",
                    what, result.complete_edge - 1, result.rdata, expected, care));
    if (care == '1 && (expected[15:9] != '0 || expected[16])) sched_reads_exact++;
  endtask

  // every block register, and the interrupt pin
  task check_block_regs(input string when);
    enf_word_t expected;
    enf_word_t care;
    foreach (regs.block[i]) begin
      if (regs.block[i].offset == 16'h054) begin
        expect_bist_status({when, " BIST_STATUS"});
        continue;
      end
      block_expect(regs.block[i].offset, expected, care);
      expect_reg(regs.block[i].offset, expected, {when, " ", regs.block[i].name}, care);
    end
    begin
      enf_word_t load_cycles;
      bit slverr;
      read_reg(16'h078, load_cycles, slverr);
      check(!slverr && load_cycles != 0 && load_cycles <= 4096, $sformatf(
            "%s FUSE_LOAD_CYCLES %0d is not within 1 to 4096", when, load_cycles));
    end
    @(negedge env.vif.clk);
    begin
      logic expected_irq = irq_expected();
      check(expected_irq === 1'bx || env.vif.irq === expected_irq, $sformatf(
            "%s irq pin %0b, status %h enable %h", when, env.vif.irq, block_irq_status(),
            regs.value[16'h044]));
    end
  endtask

  function logic [WordWidth-1:0] info_word(input int unsigned node);
    logic [WordWidth-1:0] word = '0;
    word[5:0] = 6'(node);
    word[6] = node_powered[node];
    word[7] = env.driver.enable_state[node];
    word[8] = node_powered[node] && env.driver.enable_state[node];
    word[9] = node_lost[node];
    return word;
  endfunction

  // every node register that holds state, through the window
  task check_node_regs(input int unsigned node, input string when, input bit repairs = 1'b1);
    string what = $sformatf("%s node %0d", when, node);
    bit part_error = !node_powered[node];
    expect_reg(enf_apb_driver::node_addr(node, 0), info_word(node), {what, " INFO"});
    begin
      logic [WordWidth-1:0] page[$];
      bit available = node_powered[node] && env.driver.enable_state[node];
      model_sync();
      env.model.node_page0(node, page);
      expect_reg(enf_apb_driver::node_addr(node, 1),
                 available ? page[0] : unavailable_word(node, node_lost[node]), {what, " STATUS"},
                 32'hFFFF_FEFF);
      if (node_powered[node]) begin
        write_reg(16'h090, 32'h0);
        for (int unsigned w = 0; w < PageWords; w++) begin
          expect_reg(enf_apb_driver::node_addr(node, 16 + w), page[w],
                     $sformatf("%s PAGE 0 word %0d", what, w + 1), (w == 0) ? 32'hFFFF_FEFF : '1);
        end
      end else begin
        expect_reg(enf_apb_driver::node_addr(node, 16), '0, {what, " PAGE while powered off"}, '0,
                   1'b1);
      end
    end

    begin
      logic [8:0] status;
      logic [8:0] care;
      node_irq_status(node, status, care);
      expect_reg(enf_apb_driver::node_addr(node, 2), 32'(status), {what, " IRQ_STATUS"},
                 {23'h7FFFFF, care});
    end
    expect_reg(enf_apb_driver::node_addr(node, 3), regs.node_irq_enable[node], {what, " IRQ_ENABLE"});
    expect_reg(enf_apb_driver::node_addr(node, 4), unrepairable_word(node), {what, " UNREPAIRABLE"});
    expect_reg(enf_apb_driver::node_addr(node, 5), '0, {what, " REPAIR_CLEAR"});
    for (int unsigned w = 0; w < 3; w++) begin
      model_sync();
      expect_reg(enf_apb_driver::node_addr(node, 8 + w), env.model.cfg_stage(int'(node), int'(w)),
                 $sformatf("%s CFG_STAGE%0d", what, w), part_error ? '0 : '1, part_error);
    end
    if (repairs) check_repair_regs(node, when);
  endtask

  function logic [WordWidth-1:0] unrepairable_word(input int unsigned node);
    logic [WordWidth-1:0] word = '0;
    for (int unsigned m = 0; m < MemPerNode; m++) word[m] = env.fuse.unrepairable[node][m];
    return word;
  endfunction

  // the REPAIR window and the mem_repair outputs of one node
  task check_repair_regs(input int unsigned node, input string when);
    int unsigned differences = 0;
    for (int unsigned m = 0; m < MemPerNode; m++) begin
      enf_word_t rows;
      enf_word_t columns;
      bit error_rows;
      bit error_columns;
      if (env.fuse.slot_doubtful(node, m)) continue;
      read_node(node, 64 + 2 * m, rows, error_rows);
      read_node(node, 65 + 2 * m, columns, error_columns);
      if (error_rows || error_columns || rows != env.fuse.rows_word(node, m) ||
          columns != env.fuse.columns_word(node, m)) begin
        differences++;
        check(1'b0, $sformatf(
              "%s node %0d memory %0d repair words %08h %08h err %0b%0b, expected %08h %08h",
              when,
              node,
              m,
              rows,
              columns,
              error_rows,
              error_columns,
              env.fuse.rows_word(
                  node, m
              ),
              env.fuse.columns_word(
                  node, m
              )
              ));
      end
      if (repair_outputs[node][m] != env.fuse.repair_reg(node, m)) begin
        differences++;
        check(1'b0, $sformatf(
              "%s mem_repair[%0d][%0d] is %h, expected %h",
              when,
              node,
              m,
              repair_outputs[node][m],
              env.fuse.repair_reg(
                  node, m
              )
              ));
      end
    end
    check(differences == 0, $sformatf("%s node %0d repair state", when, node));
  endtask

  // the array as the model expects the macro to hold it
  function void check_array(input string when);
    int unsigned differences = 0;
    foreach (efuse.words[i]) begin
      if (efuse.words[i] != env.fuse.array[i]) begin
        differences++;
        if (differences <= 8) begin
          check(1'b0, $sformatf("%s efuse word %0d is %08h, expected %08h", when, i, efuse.words[i],
                                env.fuse.array[i]));
        end
      end
    end
    check(differences == 0, $sformatf("%s efuse array differs in %0d words", when, differences));
    check(efuse.violations == 0, $sformatf("%s efuse interface violations", when));
  endfunction

  // block registers, every node's registers, the array and the frames on the test port
  task whole_state(input string when);
    env.settle();
    check_block_regs(when);
    for (int unsigned node = 0; node < env.node_count; node++) check_node_regs(node, when);
    check_array(when);
    env.begin_case({when, " state dump"});
    env.state_dump();
    env.settle();
  endtask

  // random record set over the nodes of the build, with a few for absent nodes
  function void random_records(input int unsigned count, ref enf_fuse_record_t records[$],
                               input int unsigned node_limit = 64);
    for (int unsigned i = 0; i < count; i++) begin
      enf_fuse_record_t record;
      record.node = random_range(0, node_limit - 1);
      record.memory = random_range(0, MemPerNode - 1);
      record.mask = 4'(random_range(1, 15));
      for (int unsigned s = 0; s < RepairSlots; s++) begin
        record.address[s] = s < SpareRows ? RowWidth'(random_word()) : RowWidth'(random_word() & 32'hFF);
      end
      records.push_back(record);
    end
  endfunction

  // appends a block to the macro image
  function int unsigned preload_block(input int unsigned address, input enf_fuse_record_t records[$],
                                      input bit done = 1'b1, input int bad_parity = -1);
    logic [WordWidth-1:0] block[$];
    enf_words_t image;
    enf_fuse_codec::encode_block(records, done, block, bad_parity);
    foreach (block[i]) image.push_back(block[i]);
    efuse.preload(address, image);
    fuse_preloaded = 1'b1;
    return address + block.size();
  endfunction
endclass
