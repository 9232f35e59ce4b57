// every block and node interrupt source, enabled and masked, and the scheduler pointer
class enf_test_regs_irq extends enf_test_fuse;
  localparam int unsigned Enabled = 0;
  localparam int unsigned Masked = 1;
  localparam int unsigned FailNode = 2;
  localparam int unsigned BadNode = 4;
  localparam int unsigned BadMasked = 3;
  localparam int unsigned LongNode = 5;
  localparam int unsigned TestedNodes = 6;
  localparam int unsigned LongMemory = 4;

  int unsigned pair[2] = '{Enabled, Masked};
  int unsigned unrepairable_nodes[2] = '{BadNode, BadMasked};
  int unsigned session_nodes[3] = '{FailNode, BadNode, BadMasked};

  function new(input enf_env env);
    super.new(env, "top_regs_irq", FUSE_BOOT);
  endfunction

  // four small memories on the first nodes, a large one on a fifth, faults for every outcome
  function void setup_fuses();
    for (int unsigned node = 0; node < TestedNodes; node++) begin
      for (int unsigned m = 0; m < 4; m++) memory(node, m, 5, 1, 8);
    end
    memory(LongNode, LongMemory, 10, 2, 8);
    fault(FailNode, 0, 3, 5);
    foreach (unrepairable_nodes[i]) begin
      int unsigned node = unrepairable_nodes[i];
      for (int unsigned row = 0; row < 3; row++) begin
        for (int unsigned column = 0; column < 3; column++) begin
          fault(node, 0, row, row + 2 * column, 1'b0);
        end
      end
    end
  endfunction

  // access helpers
  task block_enable(input logic [4:0] enables);
    write_reg(16'h044, 32'(enables));
  endtask

  task node_enable(input int unsigned node, input logic [8:0] enables);
    write_node(node, 3, 32'(enables));
    regs.node_irq_enable[node] = 32'(enables);
  endtask

  task check_pin(input string when);
    logic expected;
    repeat (2) @(negedge env.vif.clk);
    expected = irq_expected();
    check(expected === 1'bx || env.vif.irq === expected, $sformatf(
          "%s: irq pin %0b, expected %0b (status %h enable %h)", when, env.vif.irq, expected,
          block_irq_status(), regs.value[16'h044]));
  endtask

  // the interrupt registers of the block and of every node, and the pin
  task irq_state(input string when);
    logic [15:0] offsets[$] = '{16'h038, 16'h03C, 16'h040, 16'h044, 16'h054};
    env.settle();
    foreach (offsets[i]) begin
      enf_word_t expected;
      enf_word_t care;
      if (offsets[i] == 16'h054) begin
        expect_bist_status($sformatf("%s BIST_STATUS", when));
        continue;
      end
      block_expect(offsets[i], expected, care);
      expect_reg(offsets[i], expected, $sformatf("%s %s", when, regs.field(offsets[i]).name), care);
    end
    for (int unsigned node = 0; node < env.node_count; node++) begin
      logic [8:0] status;
      logic [8:0] care;
      node_irq_status(node, status, care);
      expect_reg(enf_apb_driver::node_addr(node, 2), 32'(status), $sformatf(
                 "%s node %0d IRQ_STATUS", when, node), {23'h7FFFFF, care});
      expect_reg(enf_apb_driver::node_addr(node, 3), regs.node_irq_enable[node], $sformatf(
                 "%s node %0d IRQ_ENABLE", when, node));
    end
    check_pin(when);
  endtask

  // the model must expect the source, or the checks above prove nothing about it
  function void require_node(input int unsigned node, input int unsigned bit_index,
                             input string when, input bit open_allowed = 1'b0);
    logic [8:0] status;
    logic [8:0] care;
    node_irq_status(node, status, care);
    check(status[bit_index] || (open_allowed && !care[bit_index]), $sformatf(
          "%s: the model expects no node %0d interrupt %0d (status %h care %h)", when, node,
          bit_index, status, care));
  endfunction

  function void forbid_node(input int unsigned node, input int unsigned bit_index,
                            input string when);
    logic [8:0] status;
    logic [8:0] care;
    node_irq_status(node, status, care);
    check(!status[bit_index] && care[bit_index], $sformatf(
          "%s: the model expects node %0d interrupt %0d or leaves it open (status %h care %h)",
          when, node, bit_index, status, care));
  endfunction

  function void require_block(input int unsigned bit_index, input string when);
    check(block_irq_status()[bit_index], $sformatf(
          "%s: the model expects no block interrupt %0d (status %h)", when, bit_index,
          block_irq_status()));
  endfunction

  // a node source on the enabled and the masked node, then its clear
  task node_source(input int unsigned bit_index, input string what, input bit open_allowed = 1'b0);
    string when = $sformatf("node interrupt %0d (%s)", bit_index, what);
    irq_state(when);
    require_node(Enabled, bit_index, when, open_allowed);
    require_node(Masked, bit_index, when, open_allowed);
    write_node(Enabled, 2, 32'h1FF);
    write_node(Masked, 2, 32'h1FF);
    irq_state({when, " cleared"});
  endtask

  task send_to_both(input enf_packet packets[$]);
    foreach (packets[i]) void'(env.send(packets[i], 2));
    env.driver.push_idle(40);
  endtask

  function enf_packet capture_packet(input int unsigned node);
    enf_words_t none;
    return env.make_packet(OP_CAPTURE, DEST_UNICAST, node, 1'b0, none);
  endfunction

  function enf_packet mbist_setup_packet(input int unsigned node,
                                         input logic [MemPerNode-1:0] select,
                                         input int unsigned lanes);
    enf_packet packet = mbist_packet(DEST_UNICAST, node, select);
    packet.payload[1][2:0] = 3'(lanes);
    packet.finalize();
    return packet;
  endfunction

  // compare mode on eight chains of four shifts, two words a shift
  function enf_cfg_t scan_cfg();
    enf_cfg_t cfg = legal_cfg(16'h0);
    cfg.slice.mode = SCAN_COMPARE;
    cfg.slice.width = 4'd4;
    cfg.slice.stim_offset = 5'd0;
    cfg.slice.exp_offset = 5'd8;
    cfg.slice.mask_offset = 5'd16;
    cfg.slice.ret_offset = 5'd24;
    cfg.chain.chain_count = 7'd8;
    cfg.chain.div = 7'd2;
    cfg.chain.chain_length = 16'd4;
    cfg.capture.se_settle = 8'd10;
    cfg.capture.pulse_count = 3'd1;
    cfg.capture.pulse_spacing = 5'd1;
    return cfg;
  endfunction

  function enf_packet pattern(input int unsigned node, input int unsigned load,
                              input int unsigned unload, input bit unload_valid);
    enf_words_t payload;
    enf_stream_prefix_t prefix = '0;
    prefix.first_segment = 1'b1;
    prefix.last_segment = 1'b1;
    prefix.load_valid = 1'b1;
    prefix.load_index = PatternIdWidth'(load);
    prefix.unload_valid = unload_valid;
    prefix.unload_index = PatternIdWidth'(unload);
    payload.push_back(prefix);
    payload.push_back('0);
    repeat (8) payload.push_back(random_word());
    return env.make_packet(OP_STREAM, DEST_UNICAST, node, 1'b0, payload);
  endfunction

  // waits for the scheduler and the nodes, then closes the sessions in the model
  task wait_sessions(input logic [MaxNodeCount-1:0] nodes);
    enf_word_t status;
    bit slverr;
    longint unsigned start = cycle_count;
    env.settle();
    do begin
      repeat (100) @(negedge env.vif.clk);
      read_reg(16'h054, status, slverr);
    end while ((status[15:9] != '0 || status[16]) && cycle_count - start < 400000);
    check(status[15:9] == '0 && !status[16], $sformatf("sessions still run, BIST_STATUS %08h",
                                                       status));
    for (int unsigned node = 0; node < env.node_count; node++) begin
      enf_word_t word;
      int unsigned polls = 0;
      if (!nodes[node]) continue;
      do begin
        read_node(node, 1, word, slverr);
        polls++;
      end while (word[16] && polls < 200);
      check(!slverr && !word[16] && word[17], $sformatf("node %0d status %08h after its session",
                                                        node, word));
    end
    model_sync();
    for (int unsigned node = 0; node < env.node_count; node++) if (nodes[node]) session_ended(node);
  endtask

  // Disables both nodes of the pair and enables them again. A frame lets the model see the stop,
  // which it must take as a stop with error 7.
  task stop_by_disable();
    logic [MaxNodeCount-1:0] enables = env.driver.enable_state;
    foreach (pair[i]) enables[pair[i]] = 1'b0;
    env.write_node_enable(enables);
    repeat (40) @(negedge env.vif.clk);
    foreach (pair[i]) enables[pair[i]] = 1'b1;
    env.write_node_enable(enables);
    void'(env.send(env.status_packet(DEST_BROADCAST, 0, 0, 1'b0), 2));
    env.settle();
    model_sync();
    foreach (pair[i]) begin
      enf_mem_node state = env.model.mem_node(pair[i]);
      check(!state.session_open && state.last_error == CMD_ERR_STOPPED, $sformatf(
            "the model did not see the session of node %0d stop", pair[i]));
    end
  endtask

  // BIST_STATUS while sessions run, against the scheduler rules
  task expect_sched(input int unsigned lanes, input int unsigned sessions, input bit waiting,
                    input int unsigned pointer, input string when);
    enf_word_t status;
    bit slverr;
    read_reg(16'h054, status, slverr);
    check(!slverr && status[8:0] == 9'(lanes) && status[15:9] == 7'(sessions) &&
          status[16] == waiting && !status[17] && status[23:18] == 6'(pointer) &&
          status[31:24] == '0, $sformatf(
          "%s: BIST_STATUS %08h, expected lanes %0d sessions %0d waiting %0b pointer %0d", when,
          status, lanes, sessions, waiting, pointer));
  endtask

  task block_sources();
    enf_packet packet;
    env.begin_case("ingress error");
    block_enable(5'b10010);
    packet = env.cfg_packet(DEST_UNICAST, env.node_count - 1, 1'b0, legal_cfg(16'h0));
    packet.bad_crc = 1'b1;
    packet.finalize();
    void'(env.send(packet, 2));
    env.driver.push_idle(40);
    irq_state("ingress error masked");
    require_block(0, "ingress error");
    block_enable(5'b10011);
    irq_state("ingress error enabled");
    write_reg(16'h040, 32'h1);
    irq_state("ingress error cleared");

    env.begin_case("command done and command error");
    write_reg(16'h040, 32'h4);
    block_enable(5'b10010);
    command(CTRL_REPAIR_ANALYZE);
    command(9);
    irq_state("command done and error masked");
    require_block(2, "command done");
    require_block(3, "command error");
    block_enable(5'b11110);
    irq_state("command done and error enabled");
    write_reg(16'h040, 32'h4);
    irq_state("command done cleared");
    write_reg(16'h040, 32'h8);
    irq_state("command error cleared");
  endtask

  task node_sources();
    enf_cfg_t cfg;
    env.begin_case("node interrupt enables");
    for (int unsigned node = 0; node < env.node_count; node++) begin
      node_enable(node, node % 2 != 0 ? 9'h000 : 9'h1FF);
    end
    block_enable(5'b00010);

    env.begin_case("config_error");
    cfg = scan_cfg();
    cfg.chain.chain_count = 7'd9;
    cfg.chain.div = 7'd1;
    send_to_both('{env.cfg_packet(DEST_UNICAST, Enabled, 1'b0, cfg),
                   env.cfg_packet(DEST_UNICAST, Masked, 1'b0, cfg)});
    node_source(4, "config_error");

    // a CAPTURE inside a session is ignored, and reported only under a scan configuration
    env.begin_case("mbist_done, CAPTURE in a session under a refused configuration");
    foreach (pair[i]) void'(env.send(mbist_setup_packet(pair[i], 32'h8000_0000, 1), 2));
    env.driver.push_idle(40);
    node_source(0, "session without memories");
    foreach (pair[i]) begin
      void'(env.send(mbist_setup_packet(pair[i], 32'h1, 1), 2));
      void'(env.send(capture_packet(pair[i]), 2));
    end
    wait_sessions((1 << Enabled) | (1 << Masked));
    irq_state("CAPTURE in a session, refused configuration");
    foreach (pair[i]) begin
      forbid_node(pair[i], 5, "CAPTURE in a session, refused configuration");
      write_node(pair[i], 2, 32'h1FF);
    end
    write_reg(16'h040, 32'h10);

    env.begin_case("stream_error");
    send_to_both('{env.cfg_packet(DEST_UNICAST, Enabled, 1'b0, scan_cfg()),
                   env.cfg_packet(DEST_UNICAST, Masked, 1'b0, scan_cfg())});
    irq_state("scan configuration in force");
    foreach (pair[i]) begin
      void'(env.send(mbist_setup_packet(pair[i], 32'h1, 1), 2));
      void'(env.send(capture_packet(pair[i]), 2));
    end
    wait_sessions((1 << Enabled) | (1 << Masked));
    node_source(5, "CAPTURE in a session, scan configuration in force");
    write_reg(16'h040, 32'h10);

    env.begin_case("command error");
    send_to_both('{mbist_setup_packet(Enabled, 32'h1, 0), mbist_setup_packet(Masked, 32'h1, 0)});
    node_source(7, "refused MBIST packet");

    // a disable about 100 cycles into a test of 320 operations stops the session before its
    // memory completes, so nothing is tested
    env.begin_case("command error of a session stopped by a disable");
    foreach (pair[i]) void'(env.send(mbist_setup_packet(pair[i], 32'h1, 1), 2));
    env.driver.push_idle(100);
    env.driver.wait_idle();
    stop_by_disable();
    node_source(7, "session stopped by a disable");
    write_reg(16'h040, 32'h10);

    env.begin_case("scan_fail");
    foreach (pair[i]) begin
      void'(env.send(env.cfg_packet(DEST_UNICAST, pair[i], 1'b0, scan_cfg()), 2));
      void'(env.send(pattern(pair[i], 1, 0, 1'b0), 2));
      void'(env.send(capture_packet(pair[i]), 2));
      env.driver.push_idle(60);
      void'(env.send(pattern(pair[i], 2, 1, 1'b1), 2));
    end
    env.driver.push_idle(60);
    node_source(3, "scan_fail");

    // the next STREAM follows its CAPTURE at once, so its second shift lands in the window
    env.begin_case("capture_overrun");
    foreach (pair[i]) begin
      void'(env.send(capture_packet(pair[i]), 2));
      void'(env.send(pattern(pair[i], 3, 2, 1'b0), 0));
      env.driver.push_idle(60);
    end
    node_source(6, "capture_overrun", 1'b1);

    env.begin_case("results_lost");
    foreach (pair[i]) begin
      env.driver.push_power(pair[i], 1'b0);
      env.driver.push_idle(20);
      env.driver.push_power(pair[i], 1'b1);
      env.driver.push_idle(20);
    end
    env.driver.wait_idle();
    node_lost[Enabled] = 1'b1;
    node_lost[Masked] = 1'b1;
    irq_state("power cycle");
    require_node(Enabled, 8, "power cycle");
    require_node(Masked, 8, "power cycle");
    foreach (pair[i]) begin
      write_node(pair[i], 0, 32'h0000_0200);
      env.model.clear_lost(int'(pair[i]), longint'(cycle_count));
      node_lost[pair[i]] = 1'b0;
    end
    write_node(Enabled, 2, 32'h1FF);
    write_node(Masked, 2, 32'h1FF);
    irq_state("results_lost cleared");

    // the node bit of the block follows the lines and ignores a write of 1
    env.begin_case("node bit of the block");
    send_to_both('{mbist_setup_packet(Enabled, 32'h1, 0)});
    irq_state("one line high");
    require_block(1, "line of the enabled node");
    write_reg(16'h040, 32'h2);
    irq_state("node bit after a write of 1");
    require_block(1, "line after a write of 1");
    node_enable(Enabled, 9'h000);
    irq_state("line masked");
    node_enable(Enabled, 9'h1FF);
    write_node(Enabled, 2, 32'h80);
    irq_state("line cleared");
  endtask

  task memory_sources();
    env.begin_case("mbist_done, mbist_fail, unrepairable and BIST idle");
    block_enable(5'b00010);
    foreach (session_nodes[i]) begin
      int unsigned node = session_nodes[i];
      void'(env.send(mbist_setup_packet(node, 32'h1, 1), 2));
    end
    wait_sessions((1 << FailNode) | (1 << BadNode) | (1 << BadMasked));
    irq_state("sessions ended, BIST idle masked");
    require_block(4, "BIST idle");
    foreach (session_nodes[i]) begin
      int unsigned node = session_nodes[i];
      require_node(node, 0, "session ended");
      require_node(node, 1, "failing memory");
      if (node != FailNode) require_node(node, 2, "unrepairable memory");
    end
    block_enable(5'b10000);
    irq_state("BIST idle enabled");
    write_reg(16'h040, 32'h10);
    irq_state("BIST idle cleared");
    foreach (session_nodes[i]) begin
      int unsigned node = session_nodes[i];
      write_node(node, 2, 32'h7);
    end
    block_enable(5'b10010);
    irq_state("session interrupts cleared");
  endtask

  // BIST_STATUS read in each cycle around the request and the grant of a session. With the
  // trailer sampled at edge t, node k raises its request in cycle t+k+3 and holds its grant
  // from cycle t+k+4.
  task sched_cycles();
    for (int offset = 2; offset <= 5; offset++) begin
      enf_packet packet = mbist_setup_packet(Enabled, 32'h1, 1);
      enf_apb_result result;
      enf_tp_mark mark;
      enf_word_t expected;
      enf_word_t care;
      longint header_edge;
      longint trailer_edge;
      env.begin_case($sformatf("BIST_STATUS in cycle %0d after an MBIST trailer", offset));
      env.driver.wait_idle();
      @(negedge env.vif.clk);
      #1;
      header_edge = longint'(cycle_count) + 2 + 24;
      trailer_edge = header_edge + longint'(packet.length) + 1;
      env.driver.push_idle(24);
      mark = env.send(packet, 0);
      env.apb.transfer(1'b0, 16'h0054, '0, result, trailer_edge + Enabled + offset, 1'b1);
      check(mark.driven && longint'(mark.sample_edge) == header_edge &&
            longint'(result.complete_edge) - 1 == trailer_edge + Enabled + offset, $sformatf(
            "MBIST header at edge %0d and BIST_STATUS read in cycle %0d, planned for %0d and %0d",
            mark.sample_edge, result.complete_edge - 1, header_edge,
            trailer_edge + Enabled + offset));
      case (offset)
        2: expected = '0;
        3: expected = 32'h0001_0000;
        default: expected = {8'h00, 6'(Enabled + 1), 1'b0, 1'b0, 7'd1, 9'd1};
      endcase
      check(result.rdata[17:0] == expected[17:0] && (offset < 4 || result.rdata == expected),
            $sformatf("BIST_STATUS in cycle %0d after the trailer is %08h, expected %08h", offset,
                      result.rdata, expected));
      model_sync();
      env.model.bist_status_at(longint'(result.complete_edge) - 1, expected, care);
      check(care == '1 && result.rdata == expected, $sformatf(
            "BIST_STATUS in cycle %0d after the trailer is %08h, the model %08h (care %08h)",
            offset, result.rdata, expected, care));
      if (care == '1 && (expected[15:9] != '0 || expected[16])) sched_reads_exact++;
      wait_sessions(1 << Enabled);
      write_reg(16'h040, 32'h10);
    end
  endtask

  // BIST_STATUS in full at every read while the capped sessions hand their lanes on
  task status_throughout(input string what);
    enf_apb_result result;
    enf_word_t expected;
    enf_word_t care;
    int unsigned reads = 0;
    do begin
      repeat (29) @(negedge env.vif.clk);
      env.apb.transfer(1'b0, 16'h0054, '0, result);
      model_sync();
      env.model.bist_status_at(longint'(result.complete_edge) - 1, expected, care);
      check(result.completed && care == '1 && result.rdata == expected, $sformatf(
            "%s: BIST_STATUS read in cycle %0d gives %08h, the model %08h (care %08h)", what,
            result.complete_edge - 1, result.rdata, expected, care));
      if (care == '1 && (expected[15:9] != '0 || expected[16])) sched_reads_exact++;
      reads++;
    end while (result.rdata[16:0] != '0 && reads < 4000);
    note($sformatf("%s: %0d BIST_STATUS reads until the last grant fell", what, reads));
  endtask

  // unicast sessions move the pointer past their node, a capped broadcast past the last node
  task scheduler();
    enf_word_t status;
    bit slverr;
    sched_cycles();
    env.begin_case("scheduler pointer after a long session");
    void'(env.send(mbist_setup_packet(LongNode, 1 << LongMemory, 4), 2));
    env.settle();
    repeat (200) @(negedge env.vif.clk);
    expect_sched(1, 1, 1'b0, (LongNode + 1) % env.node_count, "long session");
    irq_state("long session");
    wait_sessions(1 << LongNode);
    irq_state("long session ended");
    write_reg(16'h040, 32'h10);

    env.begin_case("capped broadcast");
    write_reg(16'h050, 32'd4);
    void'(env.send(mbist_packet(DEST_BROADCAST, 0, 32'hF), 2));
    do read_reg(16'h054, status, slverr); while (status[15:9] == '0);
    repeat (20) @(negedge env.vif.clk);
    expect_sched(4, 1, 1'b1, 1, "capped broadcast, first grant");
    expect_bist_status("capped broadcast, first grant");
    status_throughout("capped broadcast");
    wait_sessions((1 << TestedNodes) - 1);
    irq_state("capped broadcast ended");
    read_reg(16'h054, status, slverr);
    check(status[23:18] == 6'(TestedNodes % env.node_count), $sformatf(
          "BIST_STATUS %08h after the last grant to node %0d", status, TestedNodes - 1));

    env.begin_case("unicast after the broadcast");
    write_reg(16'h050, 32'd8);
    void'(env.send(mbist_setup_packet(1, 32'h3, 2), 2));
    wait_sessions(1 << 1);
    irq_state("unicast ended");
    read_reg(16'h054, status, slverr);
    check(status[23:18] == 6'd2, $sformatf("BIST_STATUS %08h after a grant to node 1", status));
  endtask

  task body();
    wait_fuse_idle();
    env.begin_case("reset state");
    irq_state("reset");
    block_sources();
    node_sources();
    memory_sources();
    scheduler();
    check(sched_reads_exact != 0, "no BIST_STATUS read was compared in full while a session ran");
    note($sformatf("BIST_STATUS compared in full %0d times while sessions ran", sched_reads_exact));
    whole_state("end");
    if ($test$plusargs("empty_session_capture")) empty_session_capture();
  endtask

  // A CAPTURE header delivered in the cycle after the trailer of an accepted MBIST packet that
  // tests no memory must be ignored, and sets stream_error under a scan configuration in force.
  task empty_session_capture();
    enf_node_status_t status;
    enf_word_t word;
    bit slverr;
    env.begin_case("CAPTURE right behind a session without memories");
    void'(env.send(env.cfg_packet(DEST_UNICAST, Enabled, 1'b0, scan_cfg()), 2));
    env.driver.push_idle(40);
    write_node(Enabled, 2, 32'h1FF);
    irq_state("scan configuration before the empty session");
    read_node(Enabled, 1, word, slverr);
    status = enf_node_status_t'(word);
    check(!slverr && status.config_valid && !status.stream_error, $sformatf(
          "node %0d STATUS %08h before the empty session, expected config_valid, no stream_error",
          Enabled, word));

    void'(env.send(mbist_setup_packet(Enabled, 32'h8000_0000, 1), 2));
    void'(env.send(capture_packet(Enabled), 0));
    env.driver.push_idle(40);
    irq_state("CAPTURE behind an empty session");
    require_node(Enabled, 5, "CAPTURE behind an empty session");
    read_node(Enabled, 2, word, slverr);
    check(!slverr && word[5] && word[0], $sformatf(
          "node %0d IRQ_STATUS %08h after CAPTURE behind an empty session, expected bits 5, 0",
          Enabled, word));
    read_node(Enabled, 1, word, slverr);
    status = enf_node_status_t'(word);
    check(!slverr && status.stream_error, $sformatf(
          "node %0d STATUS %08h after CAPTURE behind an empty session, expected stream_error",
          Enabled, word));
  endtask
endclass
