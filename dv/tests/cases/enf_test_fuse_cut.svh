typedef enum int {
  CUT_ANALYZE,
  CUT_HEADER,
  CUT_RECORDS,
  CUT_DONE,
  CUT_ANY
} enf_cut_phase_e;

// core resets in the middle of burns, and the loads and burns behind the blocks they leave
class enf_test_fuse_cut extends enf_test_fuse;
  localparam int unsigned PulseCycles = 3;

  enf_cut_phase_e phases[$] = '{CUT_ANALYZE, CUT_HEADER, CUT_RECORDS, CUT_DONE, CUT_ANY};
  bit first_access;

  function new(input enf_env env, input string name, input enf_fuse_case_e kind);
    super.new(env, name, kind);
  endfunction

  function void setup_fuses();
    enf_fuse_record_t records[$];
    random_records(6, records, env.node_count);
    image_end = preload_block(0, records);
    describe_memories();
    random_faults(6, 2);
    note($sformatf("fuse image of %0d words", image_end));
  endfunction

  // the block that the next burn programs, from the model's own analyze
  function void next_block(ref logic [WordWidth-1:0] block[$]);
    enf_fuse_record_t records[$];
    logic [WordWidth-1:0] saved[3] = env.fuse.analyze;
    env.fuse.run_analyze(records);
    env.fuse.analyze = saved;
    block.delete();
    if (records.size() != 0) enf_fuse_codec::encode_block(records, 1'b0, block);
  endfunction

  // pulses to wait for before the reset, counted in the burn's programming order
  function int unsigned draw_target(input enf_cut_phase_e phase,
                                    input logic [WordWidth-1:0] block[$]);
    int unsigned header_bits = $countones(block[0]);
    int unsigned total = 1;
    foreach (block[i]) total += $countones(block[i]);
    case (phase)
      CUT_ANALYZE: return 0;
      CUT_HEADER: return random_range(1, header_bits - 1);
      CUT_RECORDS: return random_range(header_bits, total - 2);
      CUT_DONE: return total - 1;
      default: return random_range(0, total);
    endcase
  endfunction

  // A reset in the cycle after the waited pulses, or a few cycles on, so that some land inside
  // a pulse, a read-back or the merges.
  task cut_burn(input int unsigned round, input enf_cut_phase_e phase);
    logic [WordWidth-1:0] block[$];
    longint unsigned old_release = env.driver.reset_release_edge;
    longint unsigned start;
    int unsigned pulses_before = efuse.pulses;
    int unsigned target;
    int unsigned delay;
    int unsigned base = env.fuse.end_word;
    enf_fuse_header_e kind;
    enf_tp_mark mark;
    string why;
    next_block(block);
    check(block.size() != 0, "the model finds nothing to burn before the reset");
    if (block.size() == 0) return;
    target = draw_target(phase, block);
    case (phase)
      CUT_ANALYZE: delay = random_range(0, 200);
      CUT_HEADER: delay = random_range(0, PulseCycles);
      default: delay = random_range(0, 3 * PulseCycles + 14);
    endcase
    note($sformatf("round %0d: block of %0d words at %0d, reset %0d cycles after pulse %0d",
                   round, block.size(), base, delay, target));
    cut_command(CTRL_REPAIR_BURN);
    start = cycle_count;
    while (efuse.pulses - pulses_before < target && cycle_count - start < 400000) begin
      @(negedge env.vif.clk);
    end
    check(efuse.pulses - pulses_before >= target, $sformatf(
          "round %0d: %0d pulses in the burn, waited for %0d", round, efuse.pulses - pulses_before,
          target));
    repeat (delay) @(negedge env.vif.clk);
    env.core_reset(10);
    if (first_access) begin
      env.driver.push_idle(6);
      mark = send_command(CTRL_REPAIR_BURN);
    end
    while (!env.driver.in_reset) @(negedge env.vif.clk);

    // one edge more, so that a pulse cut by the reset has blown its bit or not
    @(negedge env.vif.clk);
    check(env.fuse.take_cut_burn(efuse.words, block, why), $sformatf(
          "round %0d: array after a reset in mid-burn: %s", round, why));
    kind = enf_fuse_codec::header_kind(base, efuse.words[base]);
    note($sformatf("round %0d: header word %08h (%s) after %0d pulses", round, efuse.words[base],
                   kind.name(), efuse.pulses - pulses_before));

    after_release(old_release, mark, $sformatf("round %0d", round));
    check(!env.fuse.header_error, $sformatf("round %0d: the model finds a bad header", round));
  endtask

  // The burn that the reset cuts stays out of the model's queue, because the model would burn
  // the whole block at once. The array that the reset leaves is taken from the macro instead.
  task cut_command(input int unsigned code);
    enf_apb_result result;
    env.apb.transfer(1'b1, 16'h060, 32'(code), result);
    check(result.completed && !result.slverr, "COMMAND write of the burn to cut");
    command_done_irq = 1'b1;
  endtask

  function enf_tp_mark send_command(input int unsigned code);
    return env.send(env.make_packet(OP_CTRL, DEST_CONTROLLER, 0, 1'b0, '{32'(code)}));
  endfunction

  // with first_access set, an analyze written through COMMAND in the first APB cycle after the
  // reset and a CTRL packet taken at edge 7 queue behind the load after reset.
  task after_release(input longint unsigned old_release, input enf_tp_mark mark,
                     input string when);
    enf_apb_result result;
    while (env.driver.reset_release_edge == old_release) @(negedge env.vif.clk);

    // A transfer set up at the release edge has its access phase while the core is still in
    // reset and completes with a wait state, so none starts before the next edge.
    while (cycle_count < env.driver.reset_release_edge) @(negedge env.vif.clk);
    regs.reset();
    efuse.pulse_setting = 32'hF00;
    foreach (node_irq_seen[k]) node_irq_seen[k] = '0;
    command_done_irq = 1'b1;
    command_error_irq = env.fuse.load_error || env.fuse.header_error;
    if (first_access) begin
      env.apb.transfer(1'b1, 16'h060, 32'(CTRL_REPAIR_ANALYZE), result,
                       env.driver.reset_release_edge + 1, 1'b1);
      check(result.completed && !result.slverr &&
            result.complete_edge == env.driver.reset_release_edge + 2, $sformatf(
            "%s: COMMAND write in the first cycle completed at edge %0d (release %0d)", when,
            result.complete_edge, env.driver.reset_release_edge));
      env.model.ctx.fuse_open_until = 64'h7FFF_FFFF_FFFF_FFFF;
      command_to_model(longint'(result.complete_edge), 32'(CTRL_REPAIR_ANALYZE));
      write_reg(16'h074, 32'(PulseCycles));
    end
    env.driver.wait_idle();
    if (first_access) begin
      check(mark != null && mark.sample_edge == env.driver.reset_release_edge + 6, $sformatf(
            "%s: CTRL header sampled at edge %0d, release at %0d", when,
            mark == null ? 0 : mark.sample_edge, env.driver.reset_release_edge));
      model_sync();
      queue_events();
    end
    wait_fuse_idle();
  endtask

  // a run-time load cut by a core reset after a few reads
  task load_cut();
    longint unsigned old_release = env.driver.reset_release_edge;
    longint unsigned start = cycle_count;
    int unsigned reads_before = efuse.reads;
    enf_tp_mark mark;
    efuse.latency_min = 12;
    efuse.latency_max = 12;
    env.model.ctx.fuse_open_until = 64'h7FFF_FFFF_FFFF_FFFF;
    write_reg(16'h060, 32'(CTRL_LOAD_FUSE));
    while (efuse.reads - reads_before < 2 && cycle_count - start < 20000) @(negedge env.vif.clk);
    check(efuse.reads - reads_before >= 2, "the run-time load read fewer than two words");
    repeat (random_range(0, 12)) @(negedge env.vif.clk);
    env.core_reset(10);
    env.driver.push_idle(6);
    mark = send_command(CTRL_LOAD_FUSE);
    after_release(old_release, mark, "reset in mid-load");
    efuse.latency_min = 1;
    efuse.latency_max = 12;
  endtask

  task body();
    int unsigned pending_slots;
    wait_fuse_idle();
    foreach (phases[round]) begin
      string when = $sformatf("round %0d", round);
      env.begin_case($sformatf("%s: burn cut by a core reset", when));
      write_reg(16'h074, 32'(PulseCycles));
      if (round != 0) random_faults(3, 2);
      memory_test();
      check_results({when, " memory test"}, pending_slots);
      check(pending_slots != 0, {when, ": no pending slot to burn"});
      cut_burn(round, phases[round]);
      whole_state({when, " after the reset"});

      env.begin_case($sformatf("%s: load, analyze and burn behind the cut block", when));
      write_reg(16'h074, 32'(PulseCycles));
      memory_test();
      check_results({when, " memory test after the reset"}, pending_slots);
      repair_command(CTRL_LOAD_FUSE);
      whole_state({when, " after a run-time load"});
      repair_command(CTRL_REPAIR_ANALYZE);
      repair_command(CTRL_REPAIR_BURN);
      check(env.fuse.burn_done && !env.fuse.burn_error, {when, ": the model expects no burn"});
      whole_state({when, " after the burn"});
      check_results({when, " after the burn"}, pending_slots);
      check(pending_slots == 0, {when, ": the model keeps pending slots after a burn"});
    end
  endtask

endclass
