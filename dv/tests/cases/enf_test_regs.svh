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
          regs.cfg_stage[node][w] = staged;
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
    regs.cfg_stage[node] = '{default: '0};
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
