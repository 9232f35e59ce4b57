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
    write_reg(16'h060, 32'(CTRL_REPAIR_BURN));
    start = cycle_count;
    while (efuse.pulses - pulses_before < target && cycle_count - start < 400000) begin
      @(negedge env.vif.clk);
    end
    check(efuse.pulses - pulses_before >= target, $sformatf(
          "round %0d: %0d pulses in the burn, waited for %0d", round, efuse.pulses - pulses_before,
          target));
    repeat (delay) @(negedge env.vif.clk);
    env.core_reset(10);
    while (!env.driver.in_reset) @(negedge env.vif.clk);
    check(env.fuse.take_cut_burn(efuse.words, block, why), $sformatf(
          "round %0d: array after a reset in mid-burn: %s", round, why));
    kind = enf_fuse_codec::header_kind(base, efuse.words[base]);
    note($sformatf("round %0d: header word %08h (%s) after %0d pulses", round, efuse.words[base],
                   kind.name(), efuse.pulses - pulses_before));

    while (env.driver.reset_release_edge == old_release) @(negedge env.vif.clk);
    env.driver.wait_idle();
    regs.reset();
    efuse.pulse_setting = 32'hF00;
    foreach (node_irq_seen[k]) node_irq_seen[k] = '0;
    command_done_irq = 1'b1;
    command_error_irq = env.fuse.load_error || env.fuse.header_error;
    wait_fuse_idle();
    check(!env.fuse.header_error, $sformatf("round %0d: the model finds a bad header", round));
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
