module tb_sched;
  import enf_pkg::*;

  localparam int unsigned NodeCount = 64;
  localparam int unsigned HalfPeriod = 5;
  localparam int unsigned ReportLimit = 10;
  localparam int unsigned MaxSession = 60;
  localparam int unsigned MaxHold = 40;

  typedef logic [LaneCountWidth-1:0] lanes_t;

  logic                                               clk;
  logic                                               rst_n;
  logic        [   NodeCount-1:0][LaneCountWidth-1:0] node_sched_request;
  logic        [   NodeCount-1:0][LaneCountWidth-1:0] sched_node_grant;
  logic        [BistCapWidth-1:0]                     regs_sched_cap;
  logic                                               fuse_sched_hold;
  logic                                               sched_fuse_active;
  logic        [   WordWidth-1:0]                     sched_regs_status;
  logic                                               sched_regs_idle;

  // reference state
  lanes_t                                             model_grant        [NodeCount];
  int unsigned                                        model_pointer;
  bit                                                 model_idle;

  // node behaviour
  lanes_t                                             request            [NodeCount];
  int unsigned                                        session_left       [NodeCount];
  int unsigned                                        wait_cycles        [NodeCount];
  int unsigned                                        hold_left;
  int unsigned                                        cap;

  int unsigned                                        errors;
  int unsigned                                        cycles;
  int unsigned                                        cycle_limit;
  int unsigned                                        grants;
  int unsigned                                        clipped_grants;
  int unsigned                                        blocked_by_cap;
  int unsigned                                        blocked_by_hold;
  int unsigned                                        aborted_waits;
  int unsigned                                        resets;
  int unsigned                                        max_wait;
  int unsigned                                        wait_bound;

  enf_sched #(
      .NODE_COUNT(NodeCount)
  ) u_sched (
      .clk               (clk),
      .rst_n             (rst_n),
      .node_sched_request(node_sched_request),
      .sched_node_grant  (sched_node_grant),
      .regs_sched_cap    (regs_sched_cap),
      .fuse_sched_hold   (fuse_sched_hold),
      .sched_fuse_active (sched_fuse_active),
      .sched_regs_status (sched_regs_status),
      .sched_regs_idle   (sched_regs_idle)
  );

  initial begin
    clk = 1'b0;
    forever #(HalfPeriod) clk = ~clk;
  end

  function automatic void fail(string message);
    errors++;
    if (errors <= ReportLimit) begin
      $display("%0t cycle %0d: %s", $time, cycles, message);
    end
  endfunction

  function automatic int unsigned effective_cap();
    return regs_sched_cap == '0 ? 1 : int'(regs_sched_cap);
  endfunction

  function automatic int unsigned lanes_in_use();
    int unsigned total = 0;
    for (int unsigned node = 0; node < NodeCount; node++) begin
      total += model_grant[node];
    end
    return total;
  endfunction

  function automatic int unsigned sessions();
    int unsigned total = 0;
    for (int unsigned node = 0; node < NodeCount; node++) begin
      total += model_grant[node] != 0 ? 1 : 0;
    end
    return total;
  endfunction

  function automatic bit waiting();
    for (int unsigned node = 0; node < NodeCount; node++) begin
      if (request[node] != 0 && model_grant[node] == 0) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  function automatic void model_reset();
    for (int unsigned node = 0; node < NodeCount; node++) begin
      model_grant[node]  = '0;
      request[node]      = '0;
      session_left[node] = 0;
      wait_cycles[node]  = 0;
    end
    model_pointer = 0;
    model_idle    = 1'b0;
    hold_left     = 0;
  endfunction

  // one cycle of the rules, on the inputs of this cycle
  function automatic void model_step();
    lanes_t      next_grant    [NodeCount];
    int unsigned candidate;
    bit          found;
    int unsigned want;
    int unsigned sessions_now;
    int unsigned sessions_next;

    sessions_now = sessions();
    for (int unsigned node = 0; node < NodeCount; node++) begin
      next_grant[node] = request[node] == 0 ? '0 : model_grant[node];
    end

    found = 1'b0;
    candidate = 0;
    for (int unsigned step = 0; step < NodeCount && !found; step++) begin
      candidate = (model_pointer + step) % NodeCount;
      found = request[candidate] != 0 && model_grant[candidate] == 0;
    end

    if (found) begin
      want = request[candidate] < effective_cap() ? request[candidate] : effective_cap();
      if (fuse_sched_hold) begin
        blocked_by_hold++;
      end else if (lanes_in_use() + want > effective_cap()) begin
        blocked_by_cap++;
      end else begin
        next_grant[candidate] = lanes_t'(want);
        model_pointer = (candidate + 1) % NodeCount;
        grants++;
        if (want < request[candidate]) begin
          clipped_grants++;
        end
      end
    end

    sessions_next = 0;
    for (int unsigned node = 0; node < NodeCount; node++) begin
      model_grant[node] = next_grant[node];
      sessions_next += next_grant[node] != 0 ? 1 : 0;
    end
    model_idle = sessions_now != 0 && sessions_next == 0;
  endfunction

  // outputs of the registers after the edge
  task automatic check_state();
    for (int unsigned node = 0; node < NodeCount; node++) begin
      if (sched_node_grant[node] !== model_grant[node]) begin
        fail($sformatf(
             "node %0d grant %0d, expected %0d", node, sched_node_grant[node], model_grant[node]));
      end
    end
    if (sched_fuse_active !== (sessions() != 0)) begin
      fail($sformatf("active %b, expected %b", sched_fuse_active, sessions() != 0));
    end
    if (sched_regs_idle !== model_idle) begin
      fail($sformatf("idle %b, expected %b", sched_regs_idle, model_idle));
    end
  endtask

  // status word on the inputs of this cycle
  task automatic check_status();
    logic [WordWidth-1:0] expected;
    expected        = '0;
    expected[8:0]   = 9'(lanes_in_use());
    expected[15:9]  = 7'(sessions());
    expected[16]    = waiting();
    expected[17]    = fuse_sched_hold;
    expected[23:18] = 6'(model_pointer);
    if (sched_regs_status !== expected) begin
      fail($sformatf("status %h, expected %h", sched_regs_status, expected));
    end
  endtask

  // node behaviour: a request rises only while the grant is 0
  task automatic drive_inputs();
    for (int unsigned node = 0; node < NodeCount; node++) begin
      if (request[node] == 0) begin
        if (model_grant[node] == 0 && $urandom_range(0, 29) == 0) begin
          request[node] = $urandom_range(0, 9) == 0 ? lanes_t'($urandom_range(5, 7)) :
              lanes_t'($urandom_range(1, 4));
          session_left[node] = $urandom_range(1, MaxSession);
          wait_cycles[node] = 0;
        end
      end else if (model_grant[node] != 0) begin
        if (session_left[node] <= 1) begin
          request[node] = '0;
        end else begin
          session_left[node]--;
        end
      end else if ($urandom_range(0, 999) == 0) begin
        request[node] = '0;
        aborted_waits++;
      end
      node_sched_request[node] = request[node];
    end

    // cap changes, lowering included
    if ($urandom_range(0, 399) == 0) begin
      unique case ($urandom_range(
          0, 4
      ))
        0: cap = 0;
        1: cap = 1;
        2: cap = $urandom_range(2, 8);
        3: cap = $urandom_range(9, 40);
        default: cap = $urandom_range(300, 511);
      endcase
    end
    regs_sched_cap = 9'(cap);

    // repair command holds
    if (hold_left > 0) begin
      hold_left--;
    end else if ($urandom_range(0, 499) == 0) begin
      hold_left = $urandom_range(1, MaxHold);
    end
    fuse_sched_hold = hold_left > 0;
  endtask

  // no node waits longer than every other node holding one full session and a hold
  task automatic track_waits();
    for (int unsigned node = 0; node < NodeCount; node++) begin
      if (request[node] != 0 && model_grant[node] == 0) begin
        wait_cycles[node]++;
        if (wait_cycles[node] > max_wait) begin
          max_wait = wait_cycles[node];
        end
        if (wait_cycles[node] == wait_bound) begin
          fail($sformatf("node %0d starves for %0d cycles", node, wait_bound));
        end
      end
    end
  endtask

  initial begin
    if (!$value$plusargs("cycles=%d", cycle_limit)) begin
      cycle_limit = 200000;
    end
    wait_bound = NodeCount * (MaxSession + MaxHold + 4);
    errors = 0;
    cycles = 0;
    grants = 0;
    clipped_grants = 0;
    blocked_by_cap = 0;
    blocked_by_hold = 0;
    aborted_waits = 0;
    resets = 0;
    max_wait = 0;
    cap = 8;

    rst_n = 1'b0;
    node_sched_request = '0;
    regs_sched_cap = 9'd8;
    fuse_sched_hold = 1'b0;
    model_reset();
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    while (cycles < cycle_limit) begin
      @(negedge clk);
      cycles++;
      check_state();
      drive_inputs();
      #1;
      check_status();
      track_waits();
      model_step();

      // reset in mid-traffic
      if ($urandom_range(0, 29999) == 0) begin
        @(negedge clk);
        rst_n = 1'b0;
        resets++;
        model_reset();
        node_sched_request = '0;
        fuse_sched_hold = 1'b0;
        repeat ($urandom_range(1, 4)) @(negedge clk);
        #1;
        if (sched_node_grant !== '0 || sched_fuse_active !== 1'b0 || sched_regs_idle !== 1'b0) begin
          fail("outputs not cleared in reset");
        end
        rst_n = 1'b1;
      end
    end

    $display("sched: %0d cycles, %0d grants, %0d clipped, %0d waits on the cap, %0d on a hold",
             cycles, grants, clipped_grants, blocked_by_cap, blocked_by_hold);
    $display("sched: %0d aborted waits, %0d resets, longest wait %0d cycles (bound %0d)",
             aborted_waits, resets, max_wait, wait_bound);
    if (grants == 0 || clipped_grants == 0 || blocked_by_cap == 0 || blocked_by_hold == 0) begin
      fail("stimulus did not reach every case");
    end
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED %0d errors", errors);
    end
    $finish;
  end

  // watchdog at twice the cycles of the run, with room for its resets
  initial begin
    longint unsigned run_cycles = 200000;
    void'($value$plusargs("cycles=%d", run_cycles));
    #(64'(HalfPeriod) * 2 * 2 * (run_cycles + 1000));
    $display("TEST FAILED watchdog");
    $finish;
  end

endmodule
