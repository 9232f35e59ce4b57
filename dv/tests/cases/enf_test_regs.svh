class enf_test_regs extends enf_test_ctrl;
  function new(input enf_env env);
    super.new("top_regs", env);
  endfunction

  // offsets in the block space that the map leaves out
  function void unlisted(ref logic [15:0] offsets[$]);
    logic [15:0] holes[$] = '{16'h02C, 16'h048, 16'h04C, 16'h058, 16'h05C, 16'h068, 16'h06C,
                             16'h07C, 16'h08C, 16'h094, 16'h100, 16'h7FFC};
    offsets = holes;
    repeat (6) offsets.push_back(16'(random_range(16'h098 >> 2, 16'h7FFC >> 2) << 2));
  endfunction

  task block_space();
    logic [15:0] holes[$];
    env.begin_case("block register write and read-back");
    foreach (regs.block[i]) begin
      enf_reg_field field = regs.block[i];
      enf_word_t previous;
      enf_word_t care;
      enf_word_t data = random_word();
      case (field.access)
        REG_RW: begin
          if (field.offset == 16'h030 || field.offset == 16'h034) begin
            logic [MaxNodeCount-1:0] enables = env.driver.enable_state;
            if (field.offset == 16'h030) enables[31:0] = data;
            else enables[63:32] = data;
            env.write_node_enable(enables);
            regs.block_write(field.offset, data);
            expect_reg(field.offset, data & field.mask, {field.name, " read-back"});
            env.write_node_enable('1);
            regs.block_write(field.offset, '1);
          end else begin
            // the lock would keep the test port from the ring, and a tiny stall limit or
            // release time would change later traffic, so each is restored
            write_reg(field.offset, data);
            expect_reg(field.offset, data & field.mask, {field.name, " read-back"});
            write_reg(field.offset, field.reset);
          end
          expect_reg(field.offset, field.reset & field.mask, {field.name, " restored"});
        end
        REG_RO: begin
          block_expect(field.offset, previous, care);
          write_reg(field.offset, data);
          block_expect(field.offset, previous, care);
          expect_reg(field.offset, previous, {field.name, " after a write"}, care);
        end
        REG_WO: begin
          expect_reg(field.offset, '0, {field.name, " reads as zero"});
        end
        default: ;
      endcase
    end

    // address bits 1:0, pstrb and pprot are ignored
    expect_reg(16'h001, regs.id_value(), "ID at byte offset 1");
    expect_reg(16'h00B, regs.value[16'h008], "RELEASE_TIME at byte offset 3");

    env.begin_case("unlisted block addresses");
    unlisted(holes);
    foreach (holes[i]) begin
      expect_reg(holes[i], '0, $sformatf("unlisted %04h", holes[i]), '1, 1'b1);
      write_reg(holes[i], random_word(), 1'b1);
    end
  endtask

  task interrupt_pin();
    env.begin_case("interrupt enable and W1C");
    for (int unsigned b = 0; b < 5; b++) begin
      write_reg(16'h044, 32'(1 << b));
      repeat (2) @(negedge env.vif.clk);
      check(env.vif.irq == block_irq_status()[b], $sformatf(
            "irq %0b with only enable bit %0d, status %h", env.vif.irq, b, block_irq_status()));
    end
    write_reg(16'h040, 32'h0000_0004);
    expect_reg(16'h040, block_irq_status(), "IRQ_STATUS after clearing bit 2");
    write_reg(16'h044, 32'h0000_001F);
    repeat (2) @(negedge env.vif.clk);
    check(env.vif.irq == (block_irq_status() != '0), "irq with every enable");
    write_reg(16'h044, '0);
  endtask

  task node_space();
    int unsigned unmapped[$] = '{6, 7, 14, 15, 32, 47, 63};
    int unsigned absent[$];
    absent.push_back(env.node_count);
    absent.push_back(63);
    for (int unsigned node = 0; node < env.node_count; node++) begin
      env.begin_case($sformatf("node %0d registers", node));
      check_node_regs(node, "reset", node == 0 || node == env.node_count - 1);

      // read/write registers
      begin
        enf_word_t enables = random_word() & 32'h1FF;
        write_node(node, 3, enables);
        regs.node_irq_enable[node] = enables;
        for (int unsigned w = 0; w < 3; w++) begin
          enf_word_t staged = random_word();
          if (w == 0) staged[31:26] = '0;
          if (w == 1) staged[31:30] = '0;
          write_node(node, 8 + w, staged);
        end
      end

      // read-only registers ignore writes, and unmapped ones answer with the error bit
      write_node(node, 1, random_word());
      write_node(node, 4, random_word());
      write_node(node, 64 + random_range(0, 63), random_word());
      foreach (unmapped[i]) begin
        int unsigned register = unmapped[i];
        enf_word_t data;
        bit slverr;
        read_node(node, register, data, slverr);
        check(slverr, $sformatf("node %0d unmapped register %02h read without error", node, register));
        write_node(node, register, random_word(), 1'b1);
      end
      check_node_regs(node, "written", 1'b0);
      write_node(node, 3, '0);
      regs.node_irq_enable[node] = '0;
    end

    // nodes beyond the build
    env.begin_case("absent nodes");
    foreach (absent[i]) begin
      int unsigned node = absent[i];
      if (node >= env.node_count) begin
        expect_reg(enf_apb_driver::node_addr(node, 0), '0, $sformatf("absent node %0d INFO", node),
                   '0, 1'b1);
        write_reg(enf_apb_driver::node_addr(node, 3), random_word(), 1'b1);
      end
    end
  endtask

  task powered_off();
    int unsigned node = env.node_count / 2;
    enf_word_t data;
    bit slverr;
    env.begin_case("powered-off node");
    env.driver.push_power(node, 1'b0);
    env.driver.push_idle(20);
    env.driver.wait_idle();
    node_powered[node] = 1'b0;
    node_lost[node] = 1'b1;
    node_irq_seen[node][8] = 1'b1;
    check_node_regs(node, "powered off");
    write_node(node, 8, 32'h0000_0123, 1'b1);
    write_node(node, 11, 32'h1, 1'b1);

    env.begin_case("power restored and results_lost cleared");
    env.driver.push_power(node, 1'b1);
    env.driver.push_idle(20);
    env.driver.wait_idle();
    node_powered[node] = 1'b1;
    check_node_regs(node, "powered again", 1'b0);
    write_node(node, 0, 32'h0000_0200);
    env.model.clear_lost(int'(node), longint'(cycle_count));
    node_lost[node] = 1'b0;
    write_node(node, 2, 32'h0000_0100);
    node_irq_seen[node][8] = 1'b0;
    read_node(node, 0, data, slverr);
    check(!slverr && data == info_word(node), $sformatf("INFO after clearing results_lost: %08h", data));
  endtask

  task body();
    env.begin_case("reset values");
    check_block_regs("reset");
    block_space();
    interrupt_pin();
    node_space();
    powered_off();
    whole_state("end");
  endtask
endclass

// node window timing, write-only and read-only node registers, every page through NODE_PAGE and
// a powered-off node's always-on and partition registers
class enf_test_regs_window extends enf_test_ctrl;
  function new(input enf_env env);
    super.new("top_regs_window", env);
  endfunction

  // fused slots on every node, so that pages 8 to 11 and the REPAIR words carry data
  function void setup_fuses();
    enf_fuse_record_t records[$];
    random_records(24, records, env.node_count);
    void'(preload_block(0, records));
  endfunction

  // word i+1 of a page of a node that has run no test since the load
  function enf_word_t page_expected(input int unsigned node, input int unsigned page,
                                    input int unsigned word);
    int unsigned memory = 8 * (page % 4) + word / 2;
    if (page >= 8 && page <= 11) begin
      return word % 2 == 0 ? env.fuse.rows_word(node, memory) : env.fuse.columns_word(node, memory);
    end
    if (page == 7 && word == 1) return unrepairable_word(node);
    return '0;
  endfunction

  task window_latency();
    env.begin_case("node window transfer time");
    for (int unsigned node = 0; node < env.node_count; node++) begin
      enf_apb_result result;
      env.apb.transfer(1'b0, enf_apb_driver::node_addr(node, 0), '0, result);
      check(result.completed && !result.slverr && result.wait_states == env.node_count + 3,
            $sformatf("node %0d INFO read took %0d wait states, expected %0d", node,
                      result.wait_states, env.node_count + 3));
      env.apb.transfer(1'b1, enf_apb_driver::node_addr(node, 3), '0, result);
      check(result.completed && !result.slverr && result.wait_states == env.node_count + 3,
            $sformatf("node %0d IRQ_ENABLE write took %0d wait states, expected %0d", node,
                      result.wait_states, env.node_count + 3));
      env.apb.transfer(1'b0, enf_apb_driver::node_addr(node, 7), '0, result);
      check(result.completed && result.slverr && result.wait_states == env.node_count + 3,
            $sformatf("node %0d unmapped read took %0d wait states with pslverr %0b", node,
                      result.wait_states, result.slverr));
    end
  endtask

  task pages();
    env.begin_case("every page through NODE_PAGE");
    for (int unsigned node = 0; node < env.node_count; node++) begin
      for (int unsigned page = 1; page < 16; page++) begin
        if (page >= 8 && page <= 11) begin
          bit doubtful = 1'b0;
          for (int unsigned m = 8 * (page % 4); m < 8 * (page % 4) + 8; m++) begin
            doubtful |= env.fuse.slot_doubtful(node, m);
          end
          if (doubtful) continue;
        end
        write_reg(16'h090, 32'(page) | (random_word() & 32'hFFFF_FFF0));
        for (int unsigned w = 0; w < PageWords; w++) begin
          expect_reg(enf_apb_driver::node_addr(node, 16 + w), page_expected(node, page, w),
                     $sformatf("node %0d page %0d word %0d", node, page, w + 1));
        end
      end
    end
    write_reg(16'h090, 32'h0);
  endtask

  task write_only_and_read_only();
    env.begin_case("write-only registers read as zero, read-only ones ignore writes");
    for (int unsigned node = 0; node < env.node_count; node++) begin
      string what = $sformatf("node %0d", node);
      expect_reg(enf_apb_driver::node_addr(node, 11), '0, {what, " CFG_COMMIT"});
      expect_reg(enf_apb_driver::node_addr(node, 12), '0, {what, " ACTION"});
      expect_reg(enf_apb_driver::node_addr(node, 13), '0, {what, " STORE_REMOVE"});
      expect_reg(enf_apb_driver::node_addr(node, 5), '0, {what, " REPAIR_CLEAR"});

      // zero in bit 9 of INFO leaves results_lost, a write of 0 to CFG_COMMIT commits nothing
      write_node(node, 0, 32'hFFFF_FDFF);
      write_node(node, 11, 32'hFFFF_FFFE);
      write_node(node, 16 + random_range(0, 15), random_word());
      write_node(node, 5, 32'hFFFF_FFFE);
    end
    for (int unsigned node = 0; node < env.node_count; node++) begin
      check_node_regs(node, "after writes to read-only registers");
    end
  endtask

  task powered_off();
    int unsigned node = env.node_count - 2;
    enf_word_t data;
    bit slverr;
    env.begin_case("powered-off node, always-on and partition registers");
    env.driver.push_power(node, 1'b0);
    env.driver.push_idle(20);
    env.driver.wait_idle();
    node_powered[node] = 1'b0;
    node_lost[node] = 1'b1;
    write_node(node, 3, 32'h0000_0155);
    regs.node_irq_enable[node] = 32'h0000_0155;
    expect_reg(enf_apb_driver::node_addr(node, 3), 32'h0000_0155, "IRQ_ENABLE written while off");
    for (int unsigned address = 8; address <= 13; address++) begin
      write_node(node, address, 32'h0, 1'b1);
      read_node(node, address, data, slverr);
      check(slverr && data == '0, $sformatf(
            "partition register %02h of a powered-off node read %08h err %0b", address, data,
            slverr));
    end
    read_node(node, 16 + random_range(0, 15), data, slverr);
    check(slverr && data == '0, $sformatf("PAGE of a powered-off node read %08h err %0b", data, slverr));
    write_node(node, 5, 32'h0);
    check_node_regs(node, "powered off");

    env.begin_case("power restored");
    env.driver.push_power(node, 1'b1);
    env.driver.push_idle(20);
    env.driver.wait_idle();
    node_powered[node] = 1'b1;
    void'(env.send(env.status_packet(DEST_UNICAST, node, 0, 1'b1), 2));
    env.settle();
    node_lost[node] = 1'b0;
    check_node_regs(node, "powered again");
    write_node(node, 3, 32'h0);
    regs.node_irq_enable[node] = '0;
  endtask

  task body();
    wait_fuse_idle();
    window_latency();
    pages();
    write_only_and_read_only();
    powered_off();
    whole_state("end");
  endtask
endclass
