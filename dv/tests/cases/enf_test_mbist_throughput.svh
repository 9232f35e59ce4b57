// one lane over two memories of the largest size, one single-port and one two-port
class enf_test_mbist_throughput extends enf_test_mbist_base;
  localparam int Node = 5;
  localparam int AddrBits = 12;
  localparam int MuxLog2 = 3;
  localparam int Width = 32;
  localparam int Rows = 1 << (AddrBits - MuxLog2);
  localparam int Columns = Width << MuxLog2;

  function new(input enf_env env, input string name = "top_mbist_throughput");
    super.new(name, env);
    trace_checks = 1'b1;
    memory(Node, 0, AddrBits, MuxLog2, Width);
    memory(Node, 1, AddrBits, MuxLog2, Width, 1'b1);

    // the far corners of the array, and a cell read last
    fault(Node, 0, SRAM_STUCK1, Rows - 1, Columns - 1);
    fault(Node, 0, SRAM_STUCK0, 0, 0);
    fault(Node, 1, SRAM_STUCK1, Rows - 1, 0);
    fault(Node, 1, SRAM_FALL, 0, Columns - 1);
  endfunction

  task body();
    logic [WordWidth-1:0] setup = setup_word(1, 4'b0001, 1'b0, ALG_MARCH_C_MINUS);
    enf_sram_burst bursts[2][$];
    enf_apb_result result;
    longint operations = 10 * (1 << AddrBits);
    longint first;
    longint last;

    // the fuse load after reset holds grants, so it must be over first
    env.driver.push_idle(400);
    env.begin_case("one lane, two memories of 4,096 words");
    start_mbist(Node, 32'h3, setup);
    predict();

    // scheduler status in the middle of the first memory
    while (cycle_count < schedule.first_operation(Node, 0) + operations / 2) @(negedge env.vif.clk);
    env.apb.transfer(1'b0, 16'h0054, '0, result);
    check(
        result.completed && result.rdata[8:0] == 9'd1 && result.rdata[15:9] == 7'd1 &&
          result.rdata[17:16] == 2'b00 && result.rdata[23:18] == 6'(schedule.pointer),
        $sformatf(
        "BIST_STATUS %h in the session, expected one lane of one session, pointer %0d",
        result.rdata,
        schedule.pointer
        ));

    wait_sessions("largest memories");
    dump_state(1 << Node, "largest memories");
    check_trace("largest memories");

    // one operation a cycle, and exactly nine cycles between the two memories
    for (int m = 0; m < 2; m++) sram_trace.since(Node, m, 0, bursts[m]);
    if (bursts[0].size() == 1 && bursts[1].size() == 1) begin
      first = bursts[0][0].first_cycle;
      last  = bursts[1][0].last_cycle;
      check(
          bursts[0][0].count == operations && bursts[1][0].count == operations &&
            bursts[0][0].last_cycle - bursts[0][0].first_cycle + 1 == operations &&
            bursts[1][0].first_cycle - bursts[0][0].last_cycle == 10,
          $sformatf(
          "memory 0 cycles %0d to %0d, memory 1 cycles %0d to %0d, %0d operations each",
          bursts[0][0].first_cycle,
          bursts[0][0].last_cycle,
          bursts[1][0].first_cycle,
          bursts[1][0].last_cycle,
          operations
          ));
      $display("THROUGHPUT memories=2 operations=%0d cycles=%0d first_operation_after_trailer=%0d",
               2 * operations, last - first + 1, first - (schedule.request_cycle[Node] - Node - 3));
    end else begin
      check(1'b0, $sformatf(
            "bursts %0d and %0d, expected one each", bursts[0].size(), bursts[1].size()));
    end
    check(seen(Node, 4, 3) == 32'h3 && seen(Node, 4, 4) == 32'h3, $sformatf(
          "tested %h failed %h", seen(Node, 4, 3), seen(Node, 4, 4)));
  endtask
endclass
