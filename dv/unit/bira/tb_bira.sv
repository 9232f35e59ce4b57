// verilator lint_off WIDTHEXPAND
// verilator lint_off WIDTHTRUNC
module tb_bira;
  import enf_pkg::*;
  import bira_tb_pkg::*;

  localparam int unsigned HalfPeriod = 5;
  localparam int unsigned ResultLatency = 5;
  localparam int unsigned LatencyLimit = 16;
  localparam int unsigned IdleGrace = 3;
  localparam int unsigned ReportLimit = 5;
  localparam int unsigned AbortEvery = 97;
  localparam longint unsigned CycleLimit = 20_000_000;

  class bira_case;
    int unsigned index;
    bit bad_spare;
    bira_map map;
    enf_mem_fail_t records[$];
    int unsigned memory;
    bit repairable;
    longint start_cycle;
    longint done_cycle;
    enf_bira_result_t predicted;
  endclass

  logic                                     clk;
  logic                                     rst_n;
  enf_repair_reg_t  [MemPerNode-1:0]        repair_bira_applied;
  enf_repair_reg_t  [MemPerNode-1:0]        store_bira_pending;
  enf_lane_event_t                          mbist_bira_start;
  enf_mem_fail_t                            mbist_bira_fail;
  enf_lane_event_t                          mbist_bira_done;
  logic                                     mbist_bira_abort;
  enf_bira_result_t                         bira_store_result;
  logic                                     bira_mbist_idle;

  longint                                   cycle;
  bira_case                                 outstanding        [$];
  bit                                       test_active;
  longint                                   test_start;
  longint                                   busy_until;
  longint                                   quiet_since;
  bit                                       exact;

  class bira_tally;
    int unsigned repairable_maps;
    int unsigned repaired;
    int unsigned misses;
    int unsigned unrepairable_maps;
    int unsigned unrepairable_seen;
    int unsigned model_repaired;
    int unsigned miss_by_attr[ATTR_COUNT];
    int unsigned maps_by_attr[ATTR_COUNT];
    int unsigned maps_by_recipe[string];

    function real percent();
      return repairable_maps == 0 ? 0.0 : 100.0 * repaired / repairable_maps;
    endfunction

    function void report(input string title);
      $display("%s: repaired %0d of %0d (%0.2f%%), specification algorithm model %0d", title,
               repaired, repairable_maps, percent(), model_repaired);
      $display("%s: unrepairable maps reported unrepairable %0d of %0d", title, unrepairable_seen,
               unrepairable_maps);
      foreach (maps_by_recipe[name]) $display("  repairable maps of recipe %s: %0d", name,
                                              maps_by_recipe[name]);
      foreach (maps_by_attr[a]) begin
        $display("  repairable maps with %s: %0d, missed %0d", attr_name(a), maps_by_attr[a],
                 miss_by_attr[a]);
      end
    endfunction
  endclass

  // tallies
  int unsigned                              errors;
  bira_tally                                main_tally;
  bira_tally                                spare_tally;
  int unsigned                              violations;
  int unsigned                              exact_mismatches;
  int unsigned                              aborts;
  int unsigned                              aborts_in_flight;
  int unsigned                              aborts_with_done;
  int unsigned                              done_with_last;
  int unsigned                              scrambled;
  int unsigned                              latency_min;
  int unsigned                              latency_max;
  int unsigned                              record_count;
  int unsigned                              miss_shown;
  int unsigned                              violation_shown;
  int unsigned                              mismatch_shown;

  enf_bira u_bira (
      .clk                (clk),
      .rst_n              (rst_n),
      .repair_bira_applied(repair_bira_applied),
      .store_bira_pending (store_bira_pending),
      .mbist_bira_start   (mbist_bira_start),
      .mbist_bira_fail    (mbist_bira_fail),
      .mbist_bira_done    (mbist_bira_done),
      .mbist_bira_abort   (mbist_bira_abort),
      .bira_store_result  (bira_store_result),
      .bira_mbist_idle    (bira_mbist_idle)
  );

  initial begin
    clk = 1'b0;
    forever #(HalfPeriod) clk = ~clk;
  end

  function automatic void error(input string text);
    errors++;
    if (errors <= 20) $display("ERROR cycle %0d: %s", cycle, text);
  endfunction

  function automatic void show_case(input string title, bira_case item,
                                    input enf_bira_result_t seen);
    $display("%s: map %0d memory %0d\n    %s", title, item.index, item.memory, item.map.describe());
    $display("    records (%0d, March order):", item.records.size());
    foreach (item.records[i]) $display("      %s", record_text(item.records[i]));
    $display("    seen: repairable %0b failed %0b new%s", seen.repairable, seen.failed,
             slots_text(seen.slots));
    $display("    specification algorithm: repairable %0b failed %0b new%s",
             item.predicted.repairable, item.predicted.failed, slots_text(item.predicted.slots));
  endfunction

  // result of one memory against the allocator, the invariant and the algorithm
  function automatic void judge(bira_case item, input enf_bira_result_t seen);
    enf_cell_t cells[$];
    string problem;
    bit same;
    bira_tally tally = item.bad_spare ? spare_tally : main_tally;
    item.map.cells(cells);
    if (!seen.failed) error($sformatf("map %0d: result without the failed bit", item.index));

    if (item.repairable) begin
      tally.repairable_maps++;
      foreach (item.map.attrs[a]) if (item.map.attrs[a]) tally.maps_by_attr[a]++;
      if (tally.maps_by_recipe.exists(item.map.recipe)) tally.maps_by_recipe[item.map.recipe]++;
      else tally.maps_by_recipe[item.map.recipe] = 1;
      if (item.predicted.repairable) tally.model_repaired++;
      if (seen.repairable) begin
        problem = enf_spare_alloc::check_result(cells, item.map.applied, item.map.pending,
                                                seen.slots);
        if (problem == "") begin
          tally.repaired++;
        end else begin
          violations++;
          if (violation_shown++ < ReportLimit) show_case({"INVARIANT ", problem}, item, seen);
        end
      end else begin
        tally.misses++;
        foreach (item.map.attrs[a]) if (item.map.attrs[a]) tally.miss_by_attr[a]++;
        if (miss_shown++ < ReportLimit) show_case("MISS repairable map reported unrepairable",
                                                 item, seen);
      end
    end else begin
      tally.unrepairable_maps++;
      if (!seen.repairable) begin
        tally.unrepairable_seen++;
      end else begin
        violations++;
        if (violation_shown++ < ReportLimit) begin
          show_case("INVARIANT unrepairable map reported repairable", item, seen);
        end
      end
    end

    same = seen.repairable == item.predicted.repairable && seen.failed == item.predicted.failed;
    if (same && seen.repairable) begin
      same = seen.slots.row0_enable == item.predicted.slots.row0_enable &&
          seen.slots.row1_enable == item.predicted.slots.row1_enable &&
          seen.slots.column0_enable == item.predicted.slots.column0_enable &&
          seen.slots.column1_enable == item.predicted.slots.column1_enable &&
          (!seen.slots.row0_enable || seen.slots.row0 == item.predicted.slots.row0) &&
          (!seen.slots.row1_enable || seen.slots.row1 == item.predicted.slots.row1) &&
          (!seen.slots.column0_enable || seen.slots.column0 == item.predicted.slots.column0) &&
          (!seen.slots.column1_enable || seen.slots.column1 == item.predicted.slots.column1);
    end
    if (!same) begin
      exact_mismatches++;
      if (exact && mismatch_shown++ < ReportLimit) begin
        show_case("ALGORITHM result differs from the specification algorithm", item, seen);
      end
    end
  endfunction

  // output monitor
  always @(posedge clk) begin
    if (rst_n === 1'b1) begin
      if (bira_store_result.valid === 1'b1) begin
        if (outstanding.size() == 0) begin
          error($sformatf("result for memory %0d with no test done", bira_store_result.memory));
        end else begin
          bira_case item;
          int unsigned latency;
          item = outstanding.pop_front();
          latency = cycle - item.done_cycle;
          if (latency < latency_min) latency_min = latency;
          if (latency > latency_max) latency_max = latency;
          if (latency != ResultLatency) begin
            error($sformatf("result for memory %0d %0d cycles after done, expected %0d",
                            item.memory, latency, ResultLatency));
          end
          if (bira_store_result.memory != item.memory) begin
            error($sformatf("result for memory %0d, expected memory %0d",
                            bira_store_result.memory, item.memory));
          end
          judge(item, bira_store_result);
        end
        quiet_since = cycle;
      end else if (outstanding.size() > 0) begin
        if (cycle - outstanding[0].done_cycle > LatencyLimit) begin
          error($sformatf("no result for memory %0d within %0d cycles of done",
                          outstanding[0].memory, LatencyLimit));
          void'(outstanding.pop_front());
        end
        quiet_since = cycle;
      end

      // busy from the cycle after a start until the result has left
      if ((test_active && cycle > test_start) || cycle <= busy_until) begin
        if (bira_mbist_idle !== 1'b0) begin
          error($sformatf("idle %b in a busy cycle (test %0b from cycle %0d, busy until %0d)",
                          bira_mbist_idle, test_active, test_start, busy_until));
        end
        quiet_since = cycle;
      end else if (cycle > quiet_since && bira_mbist_idle !== 1'b1) begin
        error($sformatf("idle %b with no test and no result in flight", bira_mbist_idle));
        quiet_since = cycle + IdleGrace;
      end
    end
    cycle <= cycle + 1;
  end

  initial begin
    wait (cycle >= CycleLimit);
    $display("TEST FAILED watchdog: %0d cycles", CycleLimit);
    $finish;
  end

  task automatic idle_inputs();
    mbist_bira_start  = '0;
    mbist_bira_fail   = '0;
    mbist_bira_done   = '0;
    mbist_bira_abort  = 1'b0;
  endtask

  task automatic next_cycle();
    @(negedge clk);
    idle_inputs();
  endtask

  task automatic wait_cycles(input int unsigned count);
    repeat (count) next_cycle();
  endtask

  task automatic scramble_slots(bira_random random);
    foreach (repair_bira_applied[m]) begin
      repair_bira_applied[m] = {random.word(), random.word()};
      store_bira_pending[m]  = {random.word(), random.word()};
    end
  endtask

  // one memory test; stop_after below the record count aborts it there
  task automatic run_case(bira_case item, bira_random random, input bit back_to_back,
                          input int stop_after);
    enf_bira_model model = new();
    bit scramble = random.chance(25);
    bit with_last = random.chance(20);
    bit abort_with_done = random.chance(3);
    repair_bira_applied[item.memory] = item.map.applied;
    store_bira_pending[item.memory] = item.map.pending;
    if (!back_to_back) wait_cycles(random.chance(70) ? 1 : random.range(2, 12));
    mbist_bira_start = '{valid: 1'b1, memory: item.memory};
    test_active = 1'b1;
    test_start = cycle;
    item.start_cycle = cycle;
    model.start(item.map.applied, item.map.pending);
    next_cycle();

    // The slots count as they were in the cycle of the start, so every entry, that of the memory
    // under test included, may change from the next cycle on.
    if (scramble) begin
      scrambled++;
      scramble_slots(random);
    end
    wait_cycles(random.range(0, 2));

    foreach (item.records[i]) begin
      if (i == stop_after) begin
        mbist_bira_abort = 1'b1;
        test_active = 1'b0;
        quiet_since = cycle + IdleGrace;
        aborts++;
        if (outstanding.size() != 0) aborts_in_flight++;
        next_cycle();
        return;
      end
      mbist_bira_fail = item.records[i];
      model.record(item.records[i]);
      record_count++;
      if (with_last && i == item.records.size() - 1) break;
      next_cycle();
      if (random.chance(20)) wait_cycles(random.chance(75) ? random.range(1, 2) : random.range(3, 10));
    end

    // done after the last record, or in the same cycle
    if (with_last && item.records.size() != 0) done_with_last++;
    else wait_cycles(random.range(0, 2));
    item.predicted = model.finish(item.memory);
    mbist_bira_done = '{valid: 1'b1, memory: item.memory};
    if (abort_with_done) begin
      mbist_bira_abort = 1'b1;
      aborts_with_done++;
    end
    item.done_cycle = cycle;
    busy_until = cycle + ResultLatency;
    outstanding.push_back(item);
    test_active = 1'b0;
    next_cycle();
  endtask

  task automatic core_reset(input int unsigned length);
    rst_n = 1'b0;
    outstanding.delete();
    test_active = 1'b0;
    busy_until = -1;
    wait_cycles(length);
    rst_n = 1'b1;
    quiet_since = cycle + IdleGrace;
  endtask

  initial begin
    int unsigned seed;
    int unsigned map_total;
    int unsigned bad_total;
    int unsigned spare_total;
    int unsigned spare_bad_total;
    int unsigned made;
    int unsigned bad_made;
    int unsigned reset_at;
    bira_random random;
    bira_random timing;
    bira_map_gen generator;
    real percent;

    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("maps=%d", map_total)) map_total = 10000;
    if (!$value$plusargs("unrepairable=%d", bad_total)) bad_total = map_total / 10;
    if (!$value$plusargs("bad_spare_maps=%d", spare_total)) spare_total = map_total / 5;
    spare_bad_total = spare_total / 10;
    exact = $test$plusargs("exact");
    random = new(seed);
    timing = new(seed ^ 32'h0BAD_5EED);
    generator = new(random);
    main_tally = new();
    spare_tally = new();
    latency_min = '1;
    $display("bira target-3 bench: seed %0d, %0d repairable and %0d unrepairable maps%s", seed,
             map_total, bad_total, exact ? ", exact algorithm check" : "");
    $display("then %0d repairable and %0d unrepairable maps with a failing applied spare",
             spare_total, spare_bad_total);

    // random state before reset
    rst_n = 1'b0;
    cycle = 0;
    foreach (repair_bira_applied[m]) begin
      repair_bira_applied[m] = {random.word(), random.word()};
      store_bira_pending[m]  = {random.word(), random.word()};
    end
    mbist_bira_start = '{valid: 1'b1, memory: 5'd3};
    mbist_bira_fail  = {1'b1, random.word()};
    mbist_bira_done  = '{valid: 1'b1, memory: 5'd7};
    mbist_bira_abort = 1'b0;
    repeat (4) @(negedge clk);
    idle_inputs();
    repeat (2) @(negedge clk);
    rst_n = 1'b1;
    busy_until = -1;
    test_start = 0;
    quiet_since = cycle + IdleGrace;

    made = 0;
    bad_made = 0;
    reset_at = map_total / 2;
    while (made < map_total + spare_total || bad_made < bad_total + spare_bad_total) begin
      automatic bira_case item = new();
      bit bad;
      bit back_to_back;
      bit spare_phase;
      item.index = made + bad_made;
      item.memory = item.index % MemPerNode;
      item.map = new();

      // the requirements' distribution first, then the failing applied spares
      spare_phase = made >= map_total && bad_made >= bad_total;
      if (!spare_phase) begin
        bad = (made >= map_total) ||
            (bad_made < bad_total && random.range(0, map_total + bad_total - 1) < bad_total);
      end else begin
        bad = (made >= map_total + spare_total) ||
            (bad_made < bad_total + spare_bad_total &&
             random.range(0, spare_total + spare_bad_total - 1) < spare_bad_total);
      end
      item.bad_spare = spare_phase;
      if (bad) generator.unrepairable_map(item.map, spare_phase);
      else generator.repairable_map(item.map, spare_phase);
      item.repairable = !bad;
      bira_march::records(item.map, item.records);
      back_to_back = timing.chance(50);

      // An aborted test of the same memory first, often right behind the memory before it, so
      // that the abort meets that memory's result in flight, which must still arrive.
      if (item.index % AbortEvery == AbortEvery - 1) begin
        automatic bira_case dropped = new();
        dropped.index = item.index;
        dropped.memory = item.memory;
        dropped.map = item.map;
        dropped.records = item.records;
        run_case(dropped, timing, timing.chance(50) || back_to_back,
                 timing.chance(50) ? 0 : timing.range(0, dropped.records.size() - 1));
        back_to_back = 1'b1;
      end

      // a core reset in the middle of a test, then a start in the first cycle after it
      if (!bad && made == reset_at) begin
        automatic bira_case dropped = new();
        while (outstanding.size() != 0) next_cycle();
        reset_at = '1;
        dropped.index = item.index;
        dropped.memory = item.memory;
        dropped.map = item.map;
        dropped.records = item.records;
        run_case(dropped, timing, back_to_back, dropped.records.size() / 2);
        core_reset(3);
        back_to_back = 1'b1;
      end

      run_case(item, timing, back_to_back, -1);
      if (bad) bad_made++;
      else made++;
    end
    wait_cycles(LatencyLimit + IdleGrace + 4);
    if (outstanding.size() != 0) error($sformatf("%0d results never came", outstanding.size()));

    percent = main_tally.percent();
    main_tally.report("requirements' maps");
    spare_tally.report("maps with a failing applied spare");
    $display("TARGET3 repaired=%0d of %0d (%0.2f%%)", main_tally.repaired,
             main_tally.repairable_maps, percent);
    $display("TARGET3 failing applied spares: repaired=%0d of %0d (%0.2f%%)", spare_tally.repaired,
             spare_tally.repairable_maps, spare_tally.percent());
    $display("invariant violations %0d, misses %0d and %0d, results unlike the specification %s %0d",
             violations, main_tally.misses, spare_tally.misses, "algorithm", exact_mismatches);
    $display("records %0d, aborted tests %0d, rejected draws %0d, allocator assignments %0d, %s %0d",
             record_count, aborts, generator.rejected, generator.alloc.assignments,
             "slot search branches", generator.search.branches);
    $display("result latency after done: %0d to %0d cycles", latency_min, latency_max);
    $display("%0d aborts with a result in flight, %0d with the done pulse, %0d dones %s, %0d %s",
             aborts_in_flight, aborts_with_done, done_with_last, "with the last record",
             scrambled, "tests with their slot inputs changed after the start");
    foreach (generator.disagreement_text[i]) begin
      $display("ALLOCATORS DISAGREE %s", generator.disagreement_text[i]);
    end

    if (main_tally.repairable_maps != map_total || spare_tally.repairable_maps != spare_total) begin
      error("not every repairable map produced a result");
    end
    if (percent < 99.0) error("target 3 missed: fewer than 99% of repairable maps repaired");
    if (violations != 0) error("invariant violated");
    if (main_tally.unrepairable_seen != main_tally.unrepairable_maps ||
        spare_tally.unrepairable_seen != spare_tally.unrepairable_maps) begin
      error("an unrepairable map was not reported");
    end
    if (generator.disagreements != 0) begin
      error($sformatf("the two exhaustive searches disagree on %0d maps",
                      generator.disagreements));
    end
    if (exact && exact_mismatches != 0) error("results differ from the specification algorithm");
    if (map_total >= 1000 && (aborts_in_flight == 0 || aborts_with_done == 0 ||
                              done_with_last == 0 || scrambled == 0)) begin
      error("a timing case of the bench never occurred");
    end
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED %0d errors", errors);
    $finish;
  end

endmodule
