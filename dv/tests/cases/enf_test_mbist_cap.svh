// Nodes that queue for lanes under a cap: requests above the cap run clipped, the scheduler never
// skips the node at its pointer, and a cap lowered in mid-run takes no grant back.
class enf_test_mbist_cap extends enf_test_mbist_base;
  bit lowered;
  int lanes_of[int];
  logic [WordWidth-1:0] select_of[int];

  function new(input enf_env env, input string name = "top_mbist_cap");
    super.new(name, env);
    trace_checks = 1'b1;
    lowered = name == "top_mbist_cap_lowered";
    for (int k = 0; k < int'(env.node_count); k++) begin
      int count = 2 + k % 5;
      lanes_of[k]  = 1 + (k * 3) % 4;
      select_of[k] = (1 << count) - 1;
      for (int m = 0; m < count; m++) begin
        memory(k, m, 4 + (k + m) % 3, (k + 2 * m) % 3, 1 + (5 * k + 3 * m) % 32, (k + m) % 2);
      end
      // faults in two memories of different lanes, so that their records interleave in the log
      if (k % 2 == 0) begin
        fault_at(k, 0, SRAM_STUCK1, 3, 0);
        fault_at(k, 1, SRAM_STUCK0, 1, 0);
        fault_at(k, 1, SRAM_RISE, 9, 0);
      end
    end
  endfunction

  task round(input string what, input int unsigned cap_before, input int unsigned cap_after,
             input logic [WordWidth-1:0] setup_bits);
    longint boundary = 0;
    int unsigned late_peak = 0;
    logic [MaxNodeCount-1:0] nodes = '0;
    int delta[longint];
    int running = 0;

    env.begin_case(what);
    set_cap(cap_before);
    action_all(REPAIR_CLEAR_RESULTS);
    for (int k = 0; k < int'(env.node_count); k++) begin
      start_mbist(k, select_of[k], setup_bits | 32'(lanes_of[k]));
      nodes[k] = 1'b1;
    end
    if (cap_after != cap_before) begin
      // lower the cap once every request is up and the first grants are running
      longint last_trailer;
      trailer_edge(launches[$], last_trailer);
      while (cycle_count < last_trailer + 30) @(negedge env.vif.clk);
      set_cap(cap_after);
    end
    predict();
    if (cap_after != cap_before) begin
      for (int k = 0; k < int'(env.node_count); k++) begin
        if (!schedule.grant_cycle.exists(k)) continue;
        check(schedule.grant_cycle[k] < cap_edge - 3 || schedule.grant_cycle[k] > cap_edge + 3,
              $sformatf(
              "%s: node %0d is granted in cycle %0d, too close to the cap change in %0d",
              what,
              k,
              schedule.grant_cycle[k],
              cap_edge
              ));
        if (schedule.grant_cycle[k] <= cap_edge && schedule.fall_cycle[k] > boundary) begin
          boundary = schedule.fall_cycle[k];
        end
      end
    end
    wait_sessions(what);
    dump_state(nodes, what);
    check_trace(what);

    // after the grants from before the change, the lowered cap holds
    if (cap_after != cap_before) begin
      for (int k = 0; k < int'(env.node_count); k++) begin
        for (int m = 0; m < int'(MemPerNode); m++) begin
          enf_sram_burst bursts[$];
          sram_trace.since(k, m, boundary, bursts);
          foreach (bursts[b]) begin
            delta[bursts[b].first_cycle]++;
            delta[bursts[b].last_cycle+1]--;
          end
        end
      end
      foreach (delta[cycle]) begin
        running += delta[cycle];
        if (running > int'(late_peak)) late_peak = running;
      end
      check(late_peak <= cap_after, $sformatf(
            "%s: %0d memories at once after cycle %0d, the lowered cap is %0d",
            what,
            late_peak,
            boundary,
            cap_after
            ));
    end
    for (int k = 0; k < int'(env.node_count); k++) begin
      check(seen(k, 4, 3) == mem(k).tested && mem(k).tested == select_of[k], $sformatf(
            "%s: node %0d tested %h, expected %h", what, k, seen(k, 4, 3), select_of[k]));
    end
  endtask

  task action_all(input int code);
    for (int k = 0; k < int'(env.node_count); k++) begin
      void'(env.send(repair_packet(DEST_UNICAST, k, 32'(code)), 2));
    end
    env.driver.push_idle(40);
  endtask

  task body();
    // the fuse load after reset holds grants, so it must be over first
    env.driver.push_idle(400);
    env.driver.wait_idle();
    if (lowered) begin
      round("cap lowered from 8 to 2 in mid-run", 8, 2, setup_word(
            0, 4'b0001, 1'b0, ALG_MARCH_C_MINUS));
      round("cap 0 acts as 1", 0, 0, setup_word(0, 4'b0010, 1'b1, ALG_MATS_PLUS));
    end else begin
      round("cap of 3", 3, 3, setup_word(0, 4'b0001, 1'b0, ALG_MARCH_C_MINUS));
      round("default cap of 8", 8, 8, setup_word(0, 4'b0011, 1'b1, ALG_MARCH_C_MINUS));
    end
  endtask
endclass
