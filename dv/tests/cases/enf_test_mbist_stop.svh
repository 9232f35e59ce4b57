// MBIST sessions stopped by a disable or a power-off, with BIST_STATUS read in full around the
// stops, and sessions without memories stopped in their counting cycle
class enf_test_mbist_stop extends enf_test_mbist_base;
  localparam int First = 1;
  localparam int Second = 2;
  localparam int Third = 4;
  localparam int Waiter = 5;
  localparam int Empty = 3;

  bit reading;
  int unsigned reads_exact;
  int unsigned reads_busy;

  function new(input enf_env env, input string name);
    int nodes[4];
    super.new(name, env);
    nodes = '{First, Second, Third, Waiter};
    trace_checks = 1'b1;
    poll_gap = 200;
    foreach (nodes[i]) begin
      int node = nodes[i];
      for (int m = 0; m < 3; m++) begin
        memory(node, m, 5, 1, 8);
        fault(node, m, SRAM_STUCK1, m + 2, 2 * m + 1);
      end
    end
  endfunction

  function logic [WordWidth-1:0] setup(input int lanes);
    return setup_word(lanes, 4'b0001, 1'b0, ALG_MARCH_C_MINUS);
  endfunction

  // BIST_STATUS read with its setup at an edge, or at once, against the model in full
  task read_status(input string what, input longint setup_edge = 0);
    enf_apb_result result;
    enf_word_t expected;
    enf_word_t care;
    env.apb.transfer(1'b0, 16'h0054, '0, result, setup_edge, setup_edge != 0);
    model_sync();
    env.model.bist_status_at(longint'(result.complete_edge) - 1, expected, care);
    check(result.completed && !result.slverr && care == '1 && result.rdata == expected, $sformatf(
          "%s: BIST_STATUS read in cycle %0d gives %08h, the model %08h (care %08h)",
          what,
          result.complete_edge - 1,
          result.rdata,
          expected,
          care
          ));
    check(setup_edge == 0 || longint'(result.complete_edge) == setup_edge + 1, $sformatf(
          "%s: BIST_STATUS read set up at edge %0d completed at edge %0d",
          what,
          setup_edge,
          result.complete_edge
          ));
    if (care == '1) reads_exact++;
    if (care == '1 && (expected[15:9] != '0 || expected[16])) reads_busy++;
  endtask

  task read_throughout(input string what);
    while (reading) begin
      repeat (random_range(0, 6)) @(negedge env.vif.clk);
      read_status(what);
    end
  endtask

  task set_enable(input int node, input bit value);
    logic [MaxNodeCount-1:0] enables = env.driver.enable_written;
    enables[node] = value;
    env.write_node_enable(enables);
  endtask

  task wait_until(input longint edge_number);
    while (longint'(cycle_count) < edge_number) @(negedge env.vif.clk);
  endtask

  // Under a cap of three, the first node tests on two lanes, the second waits for two and the
  // third waits behind it for one. A disable stops the waiting second node, which lets the third
  // in, then a disable stops the first node and a power-off the third in their tests.
  task stops_under_cap();
    string  what = "stops under the cap";
    longint start;
    env.begin_case(what);
    set_cap(3);
    start_mbist(First, 32'h7, setup(2));
    start_mbist(Second, 32'h7, setup(2));
    start_mbist(Third, 32'h3, setup(1));
    register_launches();
    reading = 1'b1;
    fork
      read_throughout(what);
    join_none

    start = schedule.request_cycle[Third];
    wait_until(start + 150);
    set_enable(Second, 1'b0);
    wait_until(start + 350);
    set_enable(First, 1'b0);
    power_at(start + 470, Third, 1'b0);
    env.driver.push_idle(30);
    env.driver.push_power(Third, 1'b1);
    env.driver.wait_idle();
    set_enable(Second, 1'b1);
    set_enable(First, 1'b1);
    repeat (400) @(negedge env.vif.clk);
    reading = 1'b0;
    repeat (20) @(negedge env.vif.clk);
    read_status({what, ", all stopped"});

    register_launches();
    schedule.stop(Second, stop_edge(Second));
    schedule.stop(First, stop_edge(First));
    schedule.stop(Third, stop_edge(Third));
    predict();
    open_sessions = '0;
    dump_state(1 << First | 1 << Second | 1 << Third, what);
    check_trace(what);
    for (int index = 1; index <= 4; index++) begin
      expect_model_word(First, 4, index, what);
      expect_model_word(Second, 4, index, what);
    end
  endtask

  // The first node tests on two lanes and the waiting node needs two more under a cap of three.
  // A stop of the first node in cycle t lets the waiting node hold its grant from cycle t+2, and
  // its own stop in cycle t+1 meets that grant. One of the two stops is a disable through APB and
  // the other a power-off, because two APB writes cannot take effect in consecutive cycles.
  task stop_at_grant(input bit disable_first, input int first_read);
    string what = $sformatf(
        "%s in the cycle before the grant, reads from t+%0d",
        disable_first ? "power-off" : "disable",
        first_read
    );
    longint stop;
    env.begin_case(what);
    set_cap(3);
    start_mbist(First, 32'h3, setup(2));
    start_mbist(Waiter, 32'h3, setup(2));
    register_launches();
    stop = schedule.request_cycle[First] + 3 + 100;
    if (disable_first) begin
      power_at(stop + 1, Waiter, 1'b0);
      enable_at(stop - 2, First, 1'b0);
    end else begin
      power_at(stop, First, 1'b0);
      enable_at(stop - 1, Waiter, 1'b0);
    end
    for (int offset = first_read; offset <= 5; offset += 2) begin
      read_status($sformatf("%s, cycle t+%0d", what, offset), stop + offset);
    end
    check(stop_edge(First) == stop && stop_edge(Waiter) == stop + 1, $sformatf(
          "%s: stops in cycles %0d and %0d, planned for %0d and %0d",
          what,
          stop_edge(
              First
          ),
          stop_edge(
              Waiter
          ),
          stop,
          stop + 1
          ));
    env.driver.push_idle(20);
    env.driver.push_power(disable_first ? Waiter : First, 1'b1);
    env.driver.wait_idle();
    set_enable(disable_first ? First : Waiter, 1'b1);
    repeat (40) @(negedge env.vif.clk);
    read_status({what, ", both stopped"});

    register_launches();
    schedule.stop(First, stop);
    schedule.stop(Waiter, stop + 1);
    predict();
    open_sessions = '0;
    dump_state(1 << First | 1 << Waiter, what);
    check_trace(what);
    for (int index = 1; index <= 4; index++) begin
      expect_model_word(disable_first ? First : Waiter, 4, index, what);
    end
  endtask

  // Without a stop, the first node's grant is 0 two cycles after its request falls, and the
  // waiting node can hold the freed lanes from the cycle after.
  task hand_over(input int first_read);
    string  what = $sformatf("grant handed over, reads from the request fall +%0d", first_read);
    longint fall;
    env.begin_case(what);
    set_cap(3);
    start_mbist(First, 32'h3, setup(2));
    start_mbist(Waiter, 32'h3, setup(2));
    predict();
    fall = schedule.fall_cycle[First];
    for (int offset = first_read; offset <= 4; offset += 2) begin
      read_status($sformatf("%s, cycle +%0d", what, offset), fall + offset);
    end
    check(schedule.grant_cycle[Waiter] == fall + 2, $sformatf(
          "%s: the schedule grants the waiting node in cycle %0d, the request falls in %0d",
          what,
          schedule.grant_cycle[Waiter],
          fall
          ));
    wait_sessions(what);
    dump_state(1 << First | 1 << Waiter, what);
    check_trace(what);
  endtask

  // A session without memories counts them in the cycle after its trailer. A disable that the
  // engine first sees in that cycle stops it, and one a cycle later finds it over.
  task empty_stop(input int offset);
    string what = $sformatf(
        "session without memories, disable in the counting cycle%s", offset == 0 ? "" : " +1"
    );
    enf_packet packet = mbist_packet(DEST_UNICAST, Empty, 32'h8000_0000, setup(1));
    enf_tp_mark mark;
    longint header;
    longint trailer;
    int unsigned errors;
    env.begin_case(what);
    env.driver.wait_idle();
    errors = mem(Empty).error_count;
    @(negedge env.vif.clk);
    #1;
    header  = longint'(cycle_count) + 2 + 24;
    trailer = header + longint'(packet.length) + 1;
    env.driver.push_idle(24);
    mark = env.send(packet, 0);
    env.driver.push_idle(40);
    enable_at(trailer + Empty + offset, Empty, 1'b0);
    check(mark.driven && longint'(mark.sample_edge) == header && stop_edge(Empty
          ) == trailer + Empty + 2 + offset, $sformatf(
          "%s: header at edge %0d and disable seen in cycle %0d, planned for %0d and %0d",
          what,
          mark.sample_edge,
          stop_edge(
              Empty
          ),
          header,
          trailer + Empty + 2 + offset
          ));
    repeat (10) @(negedge env.vif.clk);
    set_enable(Empty, 1'b1);
    dump_state(1 << Empty, what);
    expect_model_word(Empty, 4, 1, what);
    check(mem(Empty).error_count == errors + (offset == 0) && (offset != 0 || mem(Empty
          ).last_error == CMD_ERR_STOPPED), $sformatf(
          "%s: the model counts %0d command errors, last %0d, after %0d",
          what,
          mem(
              Empty
          ).error_count,
          mem(
              Empty
          ).last_error,
          errors
          ));
  endtask

  task body();
    // the fuse load after reset holds grants, so it must be over first
    env.driver.push_idle(400);
    if (name == "top_mbist_stop_empty") begin
      empty_stop(0);
      empty_stop(1);
      empty_stop(0);
      return;
    end
    stops_under_cap();
    stop_at_grant(1'b0, 1);
    stop_at_grant(1'b0, 2);
    stop_at_grant(1'b1, 1);
    stop_at_grant(1'b1, 2);
    hand_over(0);
    hand_over(1);
    check(reads_busy >= 20, $sformatf(
          "only %0d BIST_STATUS reads in full while sessions requested", reads_busy));
    note($sformatf(
         "BIST_STATUS compared in full %0d times, %0d of them with sessions requesting",
         reads_exact,
         reads_busy
         ));
  endtask
endclass
