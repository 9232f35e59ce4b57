module tb_bira_smoke;
  import enf_pkg::*;
  import enf_node_pkg::enf_bira_verdict_t;

  localparam int unsigned HalfPeriod = 5;
  // a passing run takes about these cycles, the watchdog allows twice that
  localparam int unsigned DirectedCycles = 600;
  localparam int unsigned RandomTestCycles = 13;
  localparam int unsigned ResultCycles = 5;

  logic                               clk;
  logic                               rst_n;
  logic                               partition_rst_n;
  int unsigned                        cycle;
  int unsigned                        errors;
  int unsigned                        checks;
  int unsigned                        watchdog_limit;

  // lane 0 and the node-side units
  enf_lane_event_t                    start;
  enf_mem_fail_t                      fail;
  enf_lane_event_t                    done;
  logic                               abort;
  enf_bira_result_t                   result;
  enf_bira_result_t  [ LaneCount-1:1] injected;
  logic                               idle;
  enf_bira_result_t  [ LaneCount-1:0] results;
  enf_bira_verdict_t [ LaneCount-1:0] result_verdicts;

  enf_slot_merge_t                    merge;
  logic                               clear_fused;
  enf_store_remove_t                  store_remove;
  enf_store_entry_t  [MemPerNode-1:0] store_entries;
  enf_repair_reg_t   [MemPerNode-1:0] store_pending;
  enf_repair_reg_t   [MemPerNode-1:0] mem_repair;
  enf_repair_state_t [MemPerNode-1:0] repair_state;
  logic              [MemPerNode-1:0] unrepairable;

  enf_ring_word_t                     ring_word;
  logic              [ NodeIdWidth:0] ring_index;
  enf_action_req_t                    action_req;
  logic                               session_busy;
  logic                               action_busy;
  enf_cmd_error_t                     action_error;
  logic                               action_soft;
  logic                               action_clear;
  logic                               action_results;

  // a second action unit without analysis
  enf_action_req_t                    lean_req;
  logic                               lean_busy;
  enf_cmd_error_t                     lean_error;
  logic                               lean_soft;
  logic                               lean_clear;
  logic                               lean_results;

  // observed events
  typedef struct {
    bit              repairable;
    bit              six_or_fewer;
    bit              barred;
    enf_mem_fail_t   records[$];
    enf_repair_reg_t applied;
    enf_repair_reg_t pending;
  } verdict_t;

  verdict_t         verdicts                [$];
  int unsigned      exhaustive_count;
  int unsigned      bira_count;
  int unsigned      small_exhaustive_count;
  int unsigned      small_bira_count;
  int unsigned      barred_count;
  int unsigned      barred_exhaustive_count;
  int unsigned      barred_bira_count;
  enf_bira_result_t seen_result;
  int unsigned      seen_result_cycle;
  int unsigned      result_count;
  int unsigned      repaired_count;
  int unsigned      unrepairable_count;
  enf_cmd_error_t   error_log               [$];
  int unsigned      soft_count;
  int unsigned      clear_count;
  int unsigned      results_count;
  int unsigned      soft_cycle;
  int unsigned      lean_clear_count;

  enf_bira u_bira (
      .clk                (clk),
      .rst_n              (partition_rst_n),
      .repair_bira_applied(mem_repair),
      .store_bira_pending (store_pending),
      .mbist_bira_start   (start),
      .mbist_bira_fail    (fail),
      .mbist_bira_done    (done),
      .mbist_bira_abort   (abort),
      .bira_store_result  (result),
      .bira_mbist_idle    (idle)
  );

  assign results = {injected, result};

  always_comb begin
    for (int unsigned memory = 0; memory < MemPerNode; memory++) begin
      store_pending[memory] = store_entries[memory].slots;
    end
  end

  // the repair registers take the verdict fields of a result
  always_comb begin
    for (int unsigned lane = 0; lane < LaneCount; lane++) begin
      result_verdicts[lane].valid      = results[lane].valid;
      result_verdicts[lane].memory     = results[lane].memory;
      result_verdicts[lane].failed     = results[lane].failed;
      result_verdicts[lane].repairable = results[lane].repairable;
    end
  end

  enf_result_store #(
      .ENABLE_BIRA(1'b1)
  ) u_store (
      .clk                      (clk),
      .rst_n                    (partition_rst_n),
      .bira_store_result        (results),
      .action_store_soft        (action_soft),
      .action_store_clear       (action_clear),
      .regs_store_remove        (store_remove),
      .repair_store_unrepairable(unrepairable),
      .store_entries            (store_entries)
  );

  enf_repair_regs #(
      .ENABLE_BIRA(1'b1)
  ) u_regs (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .regs_repair_merge      (merge),
      .regs_repair_clear_fused(clear_fused),
      .action_repair_soft     (action_soft),
      .store_repair_slots     (store_pending),
      .action_repair_clear    (action_clear),
      .bira_repair_verdict    (result_verdicts),
      .mem_repair             (mem_repair),
      .repair_state           (repair_state),
      .repair_unrepairable    (unrepairable)
  );

  enf_repair_action #(
      .ENABLE_BIRA(1'b1)
  ) u_action (
      .clk                 (clk),
      .rst_n               (partition_rst_n),
      .router_action_word  (ring_word),
      .router_action_index (ring_index),
      .regs_action_req     (action_req),
      .mbist_repair_busy   (session_busy),
      .repair_mbist_busy   (action_busy),
      .repair_mbist_error  (action_error),
      .action_repair_soft  (action_soft),
      .action_repair_clear (action_clear),
      .action_results_clear(action_results)
  );

  enf_repair_action #(
      .ENABLE_BIRA(1'b0)
  ) u_lean_action (
      .clk                 (clk),
      .rst_n               (partition_rst_n),
      .router_action_word  (ring_word),
      .router_action_index (ring_index),
      .regs_action_req     (lean_req),
      .mbist_repair_busy   (1'b0),
      .repair_mbist_busy   (lean_busy),
      .repair_mbist_error  (lean_error),
      .action_repair_soft  (lean_soft),
      .action_repair_clear (lean_clear),
      .action_results_clear(lean_results)
  );

  // repair registers and result store without analysis
  enf_repair_reg_t   [MemPerNode-1:0] lean_mem_repair;
  enf_repair_state_t [MemPerNode-1:0] lean_state;
  logic              [MemPerNode-1:0] lean_unrepairable;

  enf_repair_regs #(
      .ENABLE_BIRA(1'b0)
  ) u_lean_regs (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .regs_repair_merge      (merge),
      .regs_repair_clear_fused(clear_fused),
      .action_repair_soft     (1'b0),
      .store_repair_slots     ('0),
      .action_repair_clear    (action_clear),
      .bira_repair_verdict    (result_verdicts),
      .mem_repair             (lean_mem_repair),
      .repair_state           (lean_state),
      .repair_unrepairable    (lean_unrepairable)
  );

  enf_store_entry_t  [MemPerNode-1:0] lean_store_entries;

  enf_result_store #(
      .ENABLE_BIRA(1'b0)
  ) u_lean_store (
      .clk                      (clk),
      .rst_n                    (partition_rst_n),
      .bira_store_result        (results),
      .action_store_soft        (action_soft),
      .action_store_clear       (action_clear),
      .regs_store_remove        (store_remove),
      .repair_store_unrepairable(lean_unrepairable),
      .store_entries            (lean_store_entries)
  );

  // clock, cycle count and watchdog
  initial begin
    clk = 1'b0;
    forever #(HalfPeriod) clk = !clk;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > watchdog_limit) begin
      $display("TEST FAILED watchdog at cycle %0d", cycle);
      $finish;
    end
  end

  // monitors
  always @(posedge clk) begin
    if (partition_rst_n && result.valid) begin
      seen_result        <= result;
      seen_result_cycle  <= cycle;
      result_count       <= result_count + 1;
      repaired_count     <= repaired_count + int'(result.failed && result.repairable);
      unrepairable_count <= unrepairable_count + int'(result.failed && !result.repairable);
    end
    if (partition_rst_n && result.valid && verdicts.size() != 0) begin
      verdict_t verdict;
      verdict = verdicts.pop_front();
      if (result.repairable) begin
        check(model_covers(verdict.records, verdict.applied, verdict.pending, result.slots),
              $sformatf(
              "memory %0d: new slots %h leave a fail without a winning spare",
              result.memory,
              result.slots
              ));
      end
      if (verdict.barred) begin
        barred_count++;
        barred_exhaustive_count += int'(verdict.repairable);
        barred_bira_count += int'(result.repairable);
      end
      if (verdict.repairable) begin
        exhaustive_count++;
        bira_count += int'(result.repairable || !result.failed);
        if (verdict.six_or_fewer) begin
          small_exhaustive_count++;
          small_bira_count += int'(result.repairable || !result.failed);
        end
      end else begin
        check(!result.repairable, "repairable where the exhaustive search finds no repair");
      end
    end
    if (partition_rst_n && action_error.valid) begin
      error_log.push_back(action_error);
    end
    if (partition_rst_n && action_soft) begin
      soft_count <= soft_count + 1;
      soft_cycle <= cycle;
    end
    if (partition_rst_n && action_clear) begin
      clear_count <= clear_count + 1;
    end
    if (partition_rst_n && action_results) begin
      results_count <= results_count + 1;
    end
    if (partition_rst_n && lean_clear) begin
      lean_clear_count <= lean_clear_count + 1;
    end
  end

  // checks
  task automatic check(input bit condition, input string what);
    checks++;
    if (!condition) begin
      errors++;
      $display("ERROR cycle %0d: %s", cycle, what);
    end
  endtask

  function automatic enf_repair_reg_t slots(input int row0, input int row1, input int column0,
                                            input int column1);
    enf_repair_reg_t value;
    value                = '0;
    value.row0_enable    = row0 >= 0;
    value.row0           = row0 >= 0 ? RowWidth'(row0) : '0;
    value.row1_enable    = row1 >= 0;
    value.row1           = row1 >= 0 ? RowWidth'(row1) : '0;
    value.column0_enable = column0 >= 0;
    value.column0        = column0 >= 0 ? ColumnWidth'(column0) : '0;
    value.column1_enable = column1 >= 0;
    value.column1        = column1 >= 0 ? ColumnWidth'(column1) : '0;
    return value;
  endfunction

  function automatic enf_mem_fail_t single(input int row, input int column);
    enf_mem_fail_t record;
    record               = '0;
    record.valid         = 1'b1;
    record.row           = RowWidth'(row);
    record.column0_valid = 1'b1;
    record.column0       = ColumnWidth'(column);
    return record;
  endfunction

  function automatic enf_mem_fail_t pair(input int row, input int column0, input int column1);
    enf_mem_fail_t record;
    record               = single(row, column0);
    record.column1_valid = 1'b1;
    record.column1       = ColumnWidth'(column1);
    return record;
  endfunction

  function automatic enf_mem_fail_t multi(input int row, input int column0, input int column1);
    enf_mem_fail_t record;
    record       = pair(row, column0, column1);
    record.multi = 1'b1;
    return record;
  endfunction

  task automatic idle_inputs();
    start        = '0;
    fail         = '0;
    done         = '0;
    abort        = 1'b0;
    merge        = '0;
    clear_fused  = 1'b0;
    store_remove = '0;
    ring_word    = '0;
    ring_index   = '0;
    action_req   = '0;
    lean_req     = '0;
    session_busy = 1'b0;
    injected     = '0;
  endtask

  task automatic next_cycle();
    @(negedge clk);
  endtask

  // a directed case that the model must also judge as given
  task automatic judged_test(input string name, input int memory, input enf_mem_fail_t records[$],
                             input bit repairable, input enf_repair_reg_t expected);
    enf_repair_reg_t applied;
    enf_repair_reg_t pending;
    applied = mem_repair[memory];
    pending = store_entries[memory].slots;
    check(exhaustive_repairable(records, applied, pending) == repairable, $sformatf(
          "%s: model verdict", name));
    check(!repairable || model_covers(records, applied, pending, expected), $sformatf(
          "%s: model rejects the expected slots", name));
    test_and_check(name, memory, records, 1'b1, repairable, expected);
  endtask

  // one memory test: start, records back to back, done after the last record or with it
  task automatic run_test(input int memory, input enf_mem_fail_t records[$],
                          input bit done_with_last, output int unsigned done_cycle);
    start.valid  = 1'b1;
    start.memory = MemIdWidth'(memory);
    next_cycle();
    start = '0;
    foreach (records[index]) begin
      fail = records[index];
      if (done_with_last && index == records.size() - 1) begin
        done.valid  = 1'b1;
        done.memory = MemIdWidth'(memory);
      end
      next_cycle();
    end
    fail = '0;
    if (!(done_with_last && records.size() > 0)) begin
      done.valid  = 1'b1;
      done.memory = MemIdWidth'(memory);
      next_cycle();
    end
    done_cycle = cycle - 1;
    done = '0;
  endtask

  task automatic expect_result(input string name, input int memory, input int unsigned done_cycle,
                               input bit failed, input bit repairable,
                               input enf_repair_reg_t expected);
    int unsigned count_before;
    count_before = result_count;
    repeat (ResultCycles + 2) next_cycle();
    check(result_count == count_before + 1, $sformatf("%s: one result", name));
    check(seen_result_cycle == done_cycle + ResultCycles, $sformatf(
          "%s: result %0d cycles after done, expected %0d",
          name,
          seen_result_cycle - done_cycle,
          ResultCycles
          ));
    check(seen_result.memory == MemIdWidth'(memory), $sformatf("%s: memory", name));
    check(seen_result.failed == failed, $sformatf("%s: failed %0b", name, seen_result.failed));
    check(seen_result.repairable == repairable, $sformatf(
          "%s: repairable %0b", name, seen_result.repairable));
    check(seen_result.slots == expected, $sformatf(
          "%s: slots %h, expected %h", name, seen_result.slots, expected));
    check(idle, $sformatf("%s: idle after the result", name));
  endtask

  task automatic test_and_check(input string name, input int memory,
                                input enf_mem_fail_t records[$], input bit failed,
                                input bit repairable, input enf_repair_reg_t expected);
    int unsigned done_cycle;
    run_test(memory, records, 1'b0, done_cycle);
    expect_result(name, memory, done_cycle, failed, repairable, expected);
  endtask

  // packet words as the router delivers them
  task automatic send_packet(input enf_opcode_e opcode, input logic [WordWidth-1:0] payload,
                             input bit trailer_ok, input bit with_apb, input enf_action_req_t apb);
    enf_header_t header;
    header = '0;
    header.opcode = opcode;
    header.length = RepairLength;
    ring_word = '{
        valid: 1'b1,
        kind: KIND_HEADER,
        trailer_ok: 1'b0,
        source: SRC_TEST_PORT,
        data: header
    };
    ring_index = '0;
    next_cycle();
    ring_word = '{
        valid: 1'b1,
        kind: KIND_PAYLOAD,
        trailer_ok: 1'b0,
        source: SRC_TEST_PORT,
        data: payload
    };
    ring_index = '0;
    next_cycle();
    ring_word = '{
        valid: 1'b1,
        kind: KIND_TRAILER,
        trailer_ok: trailer_ok,
        source: SRC_TEST_PORT,
        data: 32'h0
    };
    ring_index = 1;
    if (with_apb) begin
      action_req = apb;
    end
    next_cycle();
    ring_word  = '0;
    ring_index = '0;
    action_req = '0;
  endtask

  // a REPAIR packet whose trailer follows an APB request by one cycle
  task automatic send_packet_after_apb(input logic [WordWidth-1:0] payload,
                                       input enf_action_req_t apb);
    enf_header_t header;
    header = '0;
    header.opcode = OP_REPAIR;
    header.length = RepairLength;
    ring_word = '{
        valid: 1'b1,
        kind: KIND_HEADER,
        trailer_ok: 1'b0,
        source: SRC_TEST_PORT,
        data: header
    };
    ring_index = '0;
    next_cycle();
    ring_word = '{
        valid: 1'b1,
        kind: KIND_PAYLOAD,
        trailer_ok: 1'b0,
        source: SRC_TEST_PORT,
        data: payload
    };
    ring_index = '0;
    action_req = apb;
    next_cycle();
    action_req = '0;
    ring_word = '{
        valid: 1'b1,
        kind: KIND_TRAILER,
        trailer_ok: 1'b1,
        source: SRC_TEST_PORT,
        data: 32'h0
    };
    ring_index = 1;
    next_cycle();
    ring_word  = '0;
    ring_index = '0;
  endtask

  function automatic enf_action_req_t apb_action(input int code, input bit reserved_set);
    enf_action_req_t request;
    request.valid        = 1'b1;
    request.reserved_set = reserved_set;
    request.code         = enf_repair_action_e'(code);
    return request;
  endfunction

  task automatic apb_write(input enf_action_req_t request);
    action_req = request;
    next_cycle();
    action_req = '0;
  endtask

  task automatic expect_errors(input string name, input enf_cmd_error_e codes[$]);
    repeat (4) next_cycle();
    check(error_log.size() == codes.size(), $sformatf(
          "%s: %0d errors, expected %0d", name, error_log.size(), codes.size()));
    foreach (codes[index]) begin
      if (index < error_log.size()) begin
        check(
            error_log[index].code == codes[index], $sformatf(
            "%s: error %0d code %0d, expected %0d", name, index, error_log[index].code, codes[index]
            ));
      end
    end
    error_log.delete();
  endtask

  task automatic soft_repair();
    int unsigned count_before;
    count_before = soft_count;
    apb_write(apb_action(1, 1'b0));
    repeat (2) next_cycle();
    check(soft_count == count_before + 1, "soft repair ran");
  endtask

  task automatic clear_store();
    apb_write(apb_action(2, 1'b0));
    repeat (2) next_cycle();
  endtask

  task automatic do_merge(input int memory, input int slot, input bit enable, input bit fused,
                          input int address);
    merge.valid   = 1'b1;
    merge.memory  = MemIdWidth'(memory);
    merge.slot    = 2'(slot);
    merge.enable  = enable;
    merge.fused   = fused;
    merge.address = RowWidth'(address);
    next_cycle();
    merge = '0;
  endtask

  // slots as arrays, -1 for a disabled slot
  function automatic void slot_list(input enf_repair_reg_t register, output int address[4]);
    address[0] = register.row0_enable ? int'(register.row0) : -1;
    address[1] = register.row1_enable ? int'(register.row1) : -1;
    address[2] = register.column0_enable ? int'(register.column0) : -1;
    address[3] = register.column1_enable ? int'(register.column1) : -1;
  endfunction

  // a pending slot covers its address, a new one only when no enabled slot above it holds the same
  function automatic bit line_repaired(input int applied[4], input int pending[4],
                                       input int fresh[4], input int first, input int address);
    for (int slot = first; slot < first + 2; slot++) begin
      if (pending[slot] == address) return 1'b1;
      if (fresh[slot] == address) begin
        bit overridden;
        overridden = 1'b0;
        for (int upper = slot + 1; upper < first + 2; upper++) begin
          if (applied[upper] == address) overridden = 1'b1;
        end
        if (!overridden) return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  function automatic bit model_covers(input enf_mem_fail_t records[$],
                                      input enf_repair_reg_t applied,
                                      input enf_repair_reg_t pending, input enf_repair_reg_t fresh);
    int applied_list[4];
    int pending_list[4];
    int fresh_list  [4];
    slot_list(applied, applied_list);
    slot_list(pending, pending_list);
    slot_list(fresh, fresh_list);
    foreach (records[index]) begin
      if (!line_repaired(applied_list, pending_list, fresh_list, 0, int'(records[index].row))) begin
        if (records[index].multi) return 1'b0;
        if (records[index].column0_valid && !line_repaired(
                applied_list, pending_list, fresh_list, 2, int'(records[index].column0)
            ))
          return 1'b0;
        if (records[index].column1_valid && !line_repaired(
                applied_list, pending_list, fresh_list, 2, int'(records[index].column1)
            ))
          return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  // exhaustive search, every free slot on every failing line of its kind or on none
  function automatic bit exhaustive_repairable(input enf_mem_fail_t records[$],
                                               input enf_repair_reg_t applied,
                                               input enf_repair_reg_t pending);
    int applied_list[4];
    int pending_list[4];
    int choices     [4] [$];
    slot_list(applied, applied_list);
    slot_list(pending, pending_list);
    for (int slot = 0; slot < 4; slot++) begin
      choices[slot].push_back(-1);
      if (applied_list[slot] < 0 && pending_list[slot] < 0) begin
        foreach (records[index]) begin
          int lines[$];
          if (slot < 2) begin
            lines.push_back(int'(records[index].row));
          end else begin
            if (records[index].column0_valid) lines.push_back(int'(records[index].column0));
            if (records[index].column1_valid) lines.push_back(int'(records[index].column1));
          end
          foreach (lines[line]) begin
            if (!(lines[line] inside {choices[slot]})) choices[slot].push_back(lines[line]);
          end
        end
      end
    end

    foreach (choices[0][row0])
    foreach (choices[1][row1])
    foreach (choices[2][column0])
    foreach (choices[3][column1]) begin
      if (model_covers(
              records,
              applied,
              pending,
              slots(
                  choices[0][row0], choices[1][row1], choices[2][column0], choices[3][column1])
          ))
        return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic int distinct_cells(input enf_mem_fail_t records[$]);
    int cells[$];
    foreach (records[index]) begin
      if (!((int'(records[index].row) * 256 + int'(records[index].column0)) inside {cells}))
        cells.push_back(int'(records[index].row) * 256 + int'(records[index].column0));
      if (records[index].column1_valid &&
          !((int'(records[index].row) * 256 + int'(records[index].column1)) inside {cells}))
        cells.push_back(int'(records[index].row) * 256 + int'(records[index].column1));
    end
    return cells.size();
  endfunction

  // random fault maps, the bound checker judges every result
  task automatic random_tests(input int unsigned count);
    int unsigned   done_cycle;
    int unsigned   expected_results;
    int unsigned   first_count;
    int unsigned   first_repaired;
    int unsigned   first_unrepairable;
    enf_mem_fail_t records            [         $];
    int            rows               [         $];
    int            columns            [         $];
    int            row_span;
    int            column_span;
    int            fault_count;
    int            memory;
    int unsigned   last_done          [MemPerNode];
    int            applied_list       [         4];
    int            pending_list       [         4];
    verdict_t      verdict;

    expected_results = 0;
    foreach (last_done[index]) last_done[index] = 0;
    first_count        = result_count;
    first_repaired     = repaired_count;
    first_unrepairable = unrepairable_count;
    for (int unsigned test = 0; test < count; test++) begin
      // a memory is tested again only after its result is stored, as in a session
      memory = $urandom_range(31);
      while (cycle <= last_done[memory] + ResultCycles + 1) next_cycle();

      // register slots from the fuses, so that fails meet enabled slots of either index
      if ($urandom_range(3) == 0) begin
        do_merge(memory, $urandom_range(3), 1'($urandom_range(7) != 0), 1'($urandom_range(1)),
                 $urandom_range(23));
      end
      slot_list(mem_repair[memory], applied_list);

      row_span    = $urandom_range(24, 2);
      column_span = $urandom_range(24, 2);
      fault_count = $urandom_range(8, 0);
      rows.delete();
      columns.delete();
      for (int fault = 0; fault < fault_count; fault++) begin
        int slot;
        rows.push_back($urandom_range(row_span - 1));
        columns.push_back($urandom_range(column_span - 1));
        slot = $urandom_range(1);
        if ($urandom_range(3) == 0 && applied_list[slot] >= 0) rows[fault] = applied_list[slot];
        slot = 2 + $urandom_range(1);
        if ($urandom_range(3) == 0 && applied_list[slot] >= 0) columns[fault] = applied_list[slot];
      end

      // one record per failing word read, repeated as a march would
      records.delete();
      repeat ($urandom_range(
          3 * fault_count, fault_count
      )) begin
        int            row;
        int            found  [$];
        enf_mem_fail_t record;
        row = rows[$urandom_range(fault_count-1)];
        found.delete();
        foreach (rows[fault]) begin
          if (rows[fault] == row && !(columns[fault] inside {found})) begin
            found.push_back(columns[fault]);
          end
        end
        found.sort();
        record = single(row, found[0]);
        if (found.size() > 1) begin
          record.column1_valid = 1'b1;
          record.column1       = ColumnWidth'(found[1]);
        end
        record.multi = found.size() > 2;
        records.push_back(record);
      end

      if ($urandom_range(40) == 0 && records.size() > 1) begin
        start.valid  = 1'b1;
        start.memory = MemIdWidth'(memory);
        next_cycle();
        start = '0;
        fail  = records[0];
        next_cycle();
        fail  = '0;
        abort = 1'b1;
        next_cycle();
        abort = 1'b0;
      end else begin
        verdict.repairable =
            exhaustive_repairable(records, mem_repair[memory], store_entries[memory].slots);
        verdict.six_or_fewer = distinct_cells(records) <= 6;
        verdict.records = records;
        verdict.applied = mem_repair[memory];
        verdict.pending = store_entries[memory].slots;
        slot_list(store_entries[memory].slots, pending_list);
        verdict.barred = 1'b0;
        foreach (records[index]) begin
          if (applied_list[1] >= 0 && applied_list[0] < 0 && pending_list[0] < 0 &&
              int'(records[index].row) == applied_list[1])
            verdict.barred = 1'b1;
          if (applied_list[3] >= 0 && applied_list[2] < 0 && pending_list[2] < 0 &&
              ((records[index].column0_valid && int'(records[index].column0) == applied_list[3]) ||
               (records[index].column1_valid && int'(records[index].column1) == applied_list[3])))
            verdict.barred = 1'b1;
        end
        verdicts.push_back(verdict);
        run_test(memory, records, 1'(($urandom_range(1))), done_cycle);
        last_done[memory] = done_cycle;
        expected_results++;
      end

      // gaps, soft repairs and clears vary the free spares
      unique case ($urandom_range(
          9
      ))
        0: begin
          repeat (ResultCycles + 2) next_cycle();
          soft_repair();
        end
        1: begin
          repeat (ResultCycles + 2) next_cycle();
          clear_store();
        end
        2: begin
          clear_fused = 1'b1;
          next_cycle();
          clear_fused = 1'b0;
        end
        3, 4: repeat ($urandom_range(8)) next_cycle();
        default: ;
      endcase
    end
    repeat (ResultCycles + 2) next_cycle();
    check(result_count == first_count + expected_results, $sformatf(
          "random: %0d results, expected %0d", result_count - first_count, expected_results));
    $display("random: %0d tests, %0d results, %0d repairable with fails, %0d unrepairable", count,
             expected_results, repaired_count - first_repaired,
             unrepairable_count - first_unrepairable);
    $display(
        "random: the exhaustive search repairs %0d maps, the bira %0d; %0d and %0d with six cells or fewer",
        exhaustive_count, bira_count, small_exhaustive_count, small_bira_count);
    $display(
        "random: %0d maps fail on a line that an enabled upper slot bars, %0d %s, the bira %0d",
        barred_count, barred_exhaustive_count, "of them repairable by exhaustive search",
        barred_bira_count);
  endtask

  // directed cases
  initial begin
    enf_mem_fail_t   records      [$];
    int unsigned     done_cycle;
    int unsigned     second_done;
    enf_repair_reg_t expected;
    int unsigned     count_before;
    int unsigned     random_count;

    cycle              = 0;
    watchdog_limit     = 2 * DirectedCycles;
    errors             = 0;
    checks             = 0;
    result_count       = 0;
    repaired_count     = 0;
    unrepairable_count = 0;
    soft_count         = 0;
    clear_count        = 0;
    results_count      = 0;
    lean_clear_count   = 0;
    idle_inputs();
    rst_n           = 1'b0;
    partition_rst_n = 1'b0;
    repeat (3) @(posedge clk);
    @(negedge clk);
    rst_n           = 1'b1;
    partition_rst_n = 1'b1;
    next_cycle();
    check(idle, "idle after reset");

    // single cell takes row spare 0
    test_and_check("single cell", 0, '{single(5, 3)}, 1'b1, 1'b1, slots(5, -1, -1, -1));

    // a row with three bits is must-repair, a later cell takes the remaining row
    test_and_check("multi row", 1, '{multi(7, 1, 2), single(9, 4)}, 1'b1, 1'b1, slots(7, 9, -1, -1
                   ));

    // a third row in one column makes the column must-repair and empties the cam
    test_and_check("column must", 2, '{single(0, 10), single(1, 10), single(2, 10), single(3, 10)},
                   1'b1, 1'b1, slots(-1, -1, 10, -1));

    // a third column in one row makes the row must-repair, the rest go rcc
    test_and_check("row must then final", 3,
                   '{single(1, 1), single(2, 2), single(3, 3), single(3, 4), single(3, 5)}, 1'b1,
                   1'b1, slots(3, 1, 2, -1));

    // rrcc leaves an entry uncovered and rcrc covers all
    test_and_check("second order", 4,
                   '{single(1, 1), single(2, 2), single(3, 3), single(4, 1), single(5, 2)}, 1'b1,
                   1'b1, slots(1, 3, 2, 1));

    // two cells of one record, the second column repeated
    test_and_check("pair record", 5, '{pair(6, 8, 9), single(6, 8), single(7, 9)}, 1'b1, 1'b1,
                   slots(6, 7, -1, -1));

    // three must-repair rows
    test_and_check("rows exhausted", 6, '{multi(1, 0, 1), multi(2, 0, 1), multi(3, 0, 1)}, 1'b1,
                   1'b0, '0);
    check(unrepairable[6], "rows exhausted: flag set");
    check(store_entries[6] == '0, "rows exhausted: nothing stored");

    // nine isolated cells overflow the cam
    records = '{};
    for (int index = 0; index < 9; index++) begin
      records.push_back(single(10 + index, 20 + index));
    end
    test_and_check("cam overflow", 7, records, 1'b1, 1'b0, '0);
    check(unrepairable[7], "cam overflow: flag set");

    // five isolated cells fit the cam but no order covers them
    records = '{};
    for (int index = 0; index < 5; index++) begin
      records.push_back(single(30 + index, 40 + index));
    end
    test_and_check("final fails", 8, records, 1'b1, 1'b0, '0);
    check(unrepairable[8], "final fails: flag set");

    // a test without fails
    test_and_check("no fail", 9, '{}, 1'b0, 1'b0, '0);
    check(!unrepairable[9], "no fail: no flag");

    // result store after the repairable tests
    check(store_entries[0] == '{repairable: 1'b1, slots: slots(5, -1, -1, -1)}, "store 0");
    check(store_entries[4] == '{repairable: 1'b1, slots: slots(1, 3, 2, 1)}, "store 4");
    check(mem_repair[0] == '0, "nothing applied count_before soft repair");

    // a pending row covers a new fail, the new row takes slot 1
    test_and_check("pending covers", 0, '{single(5, 7), single(8, 9)}, 1'b1, 1'b1, slots(
                   -1, 8, -1, -1));
    check(store_entries[0] == '{repairable: 1'b1, slots: slots(5, 8, -1, -1)}, "store 0 gathers");

    // soft repair moves pending slots of repairable memories, flagged memories keep none
    soft_repair();
    check(mem_repair[0] == slots(5, 8, -1, -1), "soft repair memory 0");
    check(repair_state[0].fused == '0, "soft repair not fused");
    check(mem_repair[4] == slots(1, 3, 2, 1), "soft repair memory 4");
    check(store_entries[0].slots == '0 && store_entries[0].repairable, "store 0 emptied");
    check(mem_repair[6] == '0, "flagged memory gets nothing");

    // applied rows never cover, so a fail on one needs a column
    test_and_check("applied does not cover", 0, '{single(5, 7)}, 1'b1, 1'b1, slots(-1, -1, 7, -1));

    // a test with no fail clears the repairable bit and keeps the pending slots
    test_and_check("repairable cleared", 0, '{}, 1'b0, 1'b0, '0);
    check(store_entries[0] == '{repairable: 1'b0, slots: slots(-1, -1, 7, -1)}, "store 0 bit");

    // back to back, the next start in the cycle after done, done with the last record
    run_test(10, '{single(4, 4)}, 1'b1, done_cycle);
    run_test(11, '{multi(2, 0, 1), single(3, 3)}, 1'b0, second_done);
    check(second_done == done_cycle + 4, "back to back timing");
    repeat (2) next_cycle();
    check(store_entries[10] == '{repairable: 1'b1, slots: slots(4, -1, -1, -1)},
          "back to back 10");
    repeat (8) next_cycle();
    check(store_entries[11] == '{repairable: 1'b1, slots: slots(2, 3, -1, -1)},
          "back to back 11");
    check(result_count == 15, $sformatf("result count %0d", result_count));

    // idle falls at start and rises only after the result
    start.valid  = 1'b1;
    start.memory = 12;
    next_cycle();
    start = '0;
    check(!idle, "busy during a test");
    fail = single(1, 1);
    next_cycle();
    fail = '0;
    done.valid = 1'b1;
    done.memory = 12;
    next_cycle();
    done = '0;
    for (int step = 1; step <= int'(ResultCycles); step++) begin
      check(!idle, $sformatf("busy %0d cycles after done", step));
      next_cycle();
    end
    check(idle, "idle after the result left");

    // abort discards the test in progress
    count_before = result_count;
    start.valid  = 1'b1;
    start.memory = 13;
    next_cycle();
    start = '0;
    fail  = multi(1, 0, 1);
    next_cycle();
    fail  = '0;
    abort = 1'b1;
    next_cycle();
    abort = 1'b0;
    repeat (10) next_cycle();
    check(result_count == count_before, "abort: no result");
    check(idle, "abort: idle");
    check(store_entries[13] == '0, "abort: nothing stored");

    // an abort with the done pulse keeps the completed memory's result
    start.valid  = 1'b1;
    start.memory = 14;
    next_cycle();
    start = '0;
    fail  = single(6, 6);
    next_cycle();
    fail        = '0;
    done.valid  = 1'b1;
    done.memory = 14;
    abort       = 1'b1;
    next_cycle();
    done_cycle = cycle - 1;
    done       = '0;
    abort      = 1'b0;
    expect_result("abort with done", 14, done_cycle, 1'b1, 1'b1, slots(6, -1, -1, -1));

    // an abort after the done pulse keeps the result in flight
    run_test(15, '{single(7, 7)}, 1'b0, done_cycle);
    abort = 1'b1;
    next_cycle();
    abort = 1'b0;
    expect_result("abort after done", 15, done_cycle, 1'b1, 1'b1, slots(7, -1, -1, -1));

    // merges, fused bits, soft repair against a merge in one cycle
    do_merge(20, 0, 1'b1, 1'b1, 100);
    do_merge(20, 3, 1'b1, 1'b1, 50);
    check(mem_repair[20] == slots(100, -1, -1, 50), "merge writes slots");
    check(repair_state[20].fused == 4'b1001, "merge fused bits");
    do_merge(20, 0, 1'b1, 1'b1, 101);
    check(mem_repair[20] == slots(101, -1, -1, 50), "later merge stands");

    test_and_check("count_before clash", 21, '{single(60, 6)}, 1'b1, 1'b1, slots(60, -1, -1, -1));
    apb_write(apb_action(1, 1'b0));
    merge = '{valid: 1'b1, memory: 21, slot: 0, enable: 1'b1, fused: 1'b1, address: 9'd200};
    next_cycle();
    merge = '0;
    next_cycle();
    check(mem_repair[21] == slots(60, -1, -1, -1), "soft repair wins over a merge");
    check(repair_state[21].fused == '0, "soft repair clears fused");

    // word pair format of a register with fused and unfused slots
    check(enf_bira_pkg::repair_rows_word(repair_state[20], 1'b0) == 32'h0000_0665, "rows word");
    check(enf_bira_pkg::repair_columns_word(repair_state[20], 1'b1) == 32'h8632_0000,
          "columns word");

    // clear of fused slots
    clear_fused = 1'b1;
    next_cycle();
    clear_fused = 1'b0;
    check(mem_repair[20] == '0 && repair_state[20].fused == '0, "fused slots cleared");
    check(mem_repair[21] == slots(60, -1, -1, -1), "unfused slots stay");

    // store remove
    test_and_check("for removal", 22, '{multi(70, 0, 1), single(71, 5)}, 1'b1, 1'b1, slots(
                   70, 71, -1, -1));
    store_remove = '{valid: 1'b1, memory: 22, mask: 4'b0001};
    next_cycle();
    store_remove = '0;
    check(store_entries[22] == '{repairable: 1'b1, slots: slots(-1, 71, -1, -1)}, "store remove");

    // action 2 keeps fused slots and clears unfused ones, flags and the store
    do_merge(23, 2, 1'b1, 1'b1, 33);
    count_before = clear_count;
    clear_store();
    check(clear_count == count_before + 1, "action 2 ran");
    check(mem_repair[23] == slots(-1, -1, 33, -1), "fused slot stays");
    check(mem_repair[0] == '0 && mem_repair[21] == '0, "unfused slots cleared");
    check(unrepairable == '0, "flags cleared");
    check(store_entries == '0, "store cleared");

    // refusals
    error_log.delete();
    send_packet(OP_REPAIR, 32'd3, 1'b1, 1'b0, '0);
    next_cycle();
    check(results_count == 1, "packet action 3");
    send_packet(OP_REPAIR, 32'd3, 1'b0, 1'b0, '0);
    next_cycle();
    check(results_count == 1, "bad trailer does nothing");
    send_packet(OP_REPAIR, 32'd5, 1'b1, 1'b0, '0);
    send_packet(OP_REPAIR, 32'h10, 1'b1, 1'b0, '0);
    expect_errors("codes", '{CMD_ERR_ACTION_CODE, CMD_ERR_ACTION_CODE});

    apb_write(apb_action(0, 1'b1));
    expect_errors("apb reserved", '{CMD_ERR_ACTION_CODE});

    session_busy = 1'b1;
    apb_write(apb_action(1, 1'b0));
    send_packet(OP_REPAIR, 32'd2, 1'b1, 1'b0, '0);
    session_busy = 1'b0;
    expect_errors("session", '{CMD_ERR_SESSION_BUSY, CMD_ERR_SESSION_BUSY});

    count_before = clear_count;
    send_packet(OP_REPAIR, 32'd2, 1'b1, 1'b1, apb_action(3, 1'b0));
    expect_errors("packet and apb", '{CMD_ERR_ACTION_BUSY});
    check(clear_count == count_before + 1, "packet action runs");

    action_req = apb_action(3, 1'b0);
    next_cycle();
    action_req = apb_action(3, 1'b0);
    next_cycle();
    action_req = '0;
    expect_errors("action in progress", '{CMD_ERR_ACTION_BUSY});

    send_packet(OP_MBIST, 32'd0, 1'b1, 1'b1, apb_action(3, 1'b0));
    expect_errors("mbist packet", '{CMD_ERR_SESSION_BUSY});

    // an MBIST trailer with a bad CRC does not refuse the APB request
    count_before = results_count;
    send_packet(OP_MBIST, 32'd0, 1'b0, 1'b1, apb_action(3, 1'b0));
    expect_errors("bad mbist trailer", '{});
    check(results_count == count_before + 1, "APB action 3 beside a bad MBIST trailer");

    // both refused in one cycle: both recorded, the packet's first, the APB one with code 4
    send_packet(OP_REPAIR, 32'd7, 1'b1, 1'b1, apb_action(9, 1'b0));
    expect_errors("both refused", '{CMD_ERR_ACTION_CODE, CMD_ERR_ACTION_BUSY});
    session_busy = 1'b1;
    send_packet(OP_REPAIR, 32'd3, 1'b1, 1'b1, apb_action(3, 1'b0));
    session_busy = 1'b0;
    expect_errors("both in a session", '{CMD_ERR_SESSION_BUSY, CMD_ERR_SESSION_BUSY});

    // an accepted request refuses one in the next cycle, from either source
    count_before = clear_count;
    send_packet(OP_REPAIR, 32'd2, 1'b1, 1'b0, '0);
    apb_write(apb_action(3, 1'b0));
    expect_errors("APB after a packet", '{CMD_ERR_ACTION_BUSY});
    check(clear_count == count_before + 1, "APB after a packet: the packet's action ran");
    count_before = results_count;
    send_packet_after_apb(32'd2, apb_action(3, 1'b0));
    expect_errors("packet after APB", '{CMD_ERR_ACTION_BUSY});
    check(results_count == count_before + 1, "packet after APB: the APB action ran");

    // code 0 does nothing, and is refused under the same rules as the others
    count_before = soft_count + clear_count + results_count;
    apb_write(apb_action(0, 1'b0));
    send_packet(OP_REPAIR, 32'd0, 1'b1, 1'b0, '0);
    expect_errors("code 0", '{});
    check(soft_count + clear_count + results_count == count_before, "code 0 acted");
    session_busy = 1'b1;
    apb_write(apb_action(0, 1'b0));
    send_packet(OP_REPAIR, 32'd9, 1'b1, 1'b0, '0);
    session_busy = 1'b0;
    expect_errors("code 0 and 9 in a session", '{CMD_ERR_SESSION_BUSY, CMD_ERR_SESSION_BUSY});

    lean_req = apb_action(1, 1'b0);
    next_cycle();
    lean_req = '0;
    check(lean_error.valid && lean_error.code == CMD_ERR_NO_BIRA && !lean_soft,
          "soft repair refused without analysis");
    next_cycle();
    lean_req = apb_action(1, 1'b1);
    next_cycle();
    lean_req = '0;
    check(lean_error.valid && lean_error.code == CMD_ERR_ACTION_CODE && !lean_soft,
          "soft repair with a reserved bit without analysis: code 6 before 5");
    next_cycle();
    count_before = lean_clear_count;
    lean_req = apb_action(2, 1'b0);
    next_cycle();
    lean_req = '0;
    check(!lean_error.valid, "action 2 refused without analysis");
    next_cycle();
    check(lean_clear_count == count_before + 1, "action 2 without analysis did not run");

    // results of three lanes in one cycle
    injected[1] = '{
        valid: 1'b1,
        memory: 25,
        failed: 1'b1,
        repairable: 1'b1,
        slots: slots(11, -1, -1, -1)
    };
    injected[2] = '{valid: 1'b1, memory: 26, failed: 1'b1, repairable: 1'b0, slots: '0};
    injected[3] = '{
        valid: 1'b1,
        memory: 27,
        failed: 1'b1,
        repairable: 1'b1,
        slots: slots(-1, -1, 12, 13)
    };
    next_cycle();
    injected = '0;
    check(store_entries[25] == '{repairable: 1'b1, slots: slots(11, -1, -1, -1)},
          "lane 1 stored");
    check(store_entries[26] == '0 && unrepairable[26], "lane 2 flagged");
    check(store_entries[27] == '{repairable: 1'b1, slots: slots(-1, -1, 12, 13)},
          "lane 3 stored");

    check(lean_unrepairable == '0, "no flags without analysis");
    check(lean_store_entries == '0, "no result store entries without analysis");
    check(lean_mem_repair[23] == slots(-1, -1, 33, -1) && lean_state[23].fused == 4'b0100,
          "merges without analysis");

    // partition reset in the middle of a test and of a result
    count_before = result_count;
    run_test(28, '{single(1, 1)}, 1'b1, done_cycle);
    start.valid  = 1'b1;
    start.memory = 29;
    next_cycle();
    start = '0;
    fail  = multi(3, 0, 1);
    next_cycle();
    fail            = '0;
    partition_rst_n = 1'b0;
    repeat (2) next_cycle();
    check(store_entries == '0, "partition reset empties the store");
    check(mem_repair[23] == slots(-1, -1, 33, -1), "partition reset keeps the registers");
    check(unrepairable[26], "partition reset keeps the flags");
    partition_rst_n = 1'b1;
    run_test(30, '{single(2, 2)}, 1'b0, done_cycle);
    expect_result("first after partition reset", 30, done_cycle, 1'b1, 1'b1, slots(2, -1, -1, -1));
    check(result_count == count_before + 1, "partition reset drops results in flight");

    // core reset in the middle of a test
    start.valid  = 1'b1;
    start.memory = 31;
    next_cycle();
    start           = '0;
    rst_n           = 1'b0;
    partition_rst_n = 1'b0;
    repeat (2) next_cycle();
    check(mem_repair == '0 && unrepairable == '0 && store_entries == '0,
          "core reset clears registers, flags and store");
    rst_n           = 1'b1;
    partition_rst_n = 1'b1;
    test_and_check("first after core reset", 31, '{multi(4, 0, 1)}, 1'b1, 1'b1, slots(4, -1, -1, -1
                   ));

    // a repaired row fails again, the new repair lands above the enabled slot
    do_merge(0, 0, 1'b1, 1'b0, 12);
    judged_test("fail on row slot 0", 0, '{single(12, 3)}, 1'b1, slots(-1, 12, -1, -1));
    do_merge(1, 0, 1'b1, 1'b0, 20);
    judged_test("must-repair on row slot 0", 1, '{multi(20, 0, 1)}, 1'b1, slots(-1, 20, -1, -1));

    // slot 1 holds the row, so only columns can repair it
    do_merge(2, 1, 1'b1, 1'b0, 12);
    judged_test("fail on row slot 1", 2, '{single(12, 3)}, 1'b1, slots(-1, -1, 3, -1));
    do_merge(3, 1, 1'b1, 1'b0, 12);
    judged_test("two columns for row slot 1", 3, '{single(12, 3), single(12, 5)}, 1'b1, slots(
                -1, -1, 3, 5));
    do_merge(4, 1, 1'b1, 1'b0, 12);
    judged_test("must-repair on row slot 1", 4, '{multi(12, 0, 1)}, 1'b0, '0);
    check(unrepairable[4], "must-repair on row slot 1: flag set");
    do_merge(5, 1, 1'b1, 1'b0, 12);
    judged_test("three columns on row slot 1", 5, '{single(12, 3), single(12, 5), single(12, 7)},
                1'b0, '0);

    // the same for columns
    do_merge(6, 2, 1'b1, 1'b0, 9);
    judged_test("must-repair on column slot 2", 6, '{single(1, 9), single(2, 9), single(3, 9)},
                1'b1, slots(-1, -1, -1, 9));
    do_merge(7, 3, 1'b1, 1'b0, 9);
    judged_test("must-repair on column slot 3", 7, '{single(1, 9), single(2, 9), single(3, 9)},
                1'b0, '0);
    do_merge(8, 3, 1'b1, 1'b0, 9);
    judged_test("later order around column slot 3", 8,
                '{single(3, 4), single(1, 9), single(2, 9), single(5, 4)}, 1'b1, slots(1, 2, 4, -1
                ));
    do_merge(9, 3, 1'b1, 1'b0, 9);
    judged_test("no order around column slot 3", 9,
                '{single(1, 9), single(2, 9), single(3, 4), single(4, 5)}, 1'b0, '0);

    // both kinds barred for one cell, and both repaired again above slots 0 and 2
    do_merge(10, 1, 1'b1, 1'b0, 12);
    do_merge(10, 3, 1'b1, 1'b0, 9);
    judged_test("cell on row slot 1 and column slot 3", 10, '{single(12, 9)}, 1'b0, '0);
    do_merge(11, 0, 1'b1, 1'b0, 12);
    do_merge(11, 2, 1'b1, 1'b0, 9);
    judged_test("row slot 0 and column slot 2", 11, '{multi(12, 0, 1), single(1, 9), single(2, 9)},
                1'b1, slots(-1, 12, -1, 9));

    // a pending slot still covers, whatever the register holds
    do_merge(12, 1, 1'b1, 1'b0, 12);
    injected[1] = '{
        valid: 1'b1,
        memory: 12,
        failed: 1'b1,
        repairable: 1'b1,
        slots: slots(12, -1, -1, -1)
    };
    next_cycle();
    injected = '0;
    judged_test("pending row below row slot 1", 12, '{single(12, 3)}, 1'b1, '0);

    // soft repair puts each new slot above the one it replaces
    soft_repair();
    check(mem_repair[0] == slots(12, 12, -1, -1), "row slot 1 repairs row slot 0");
    check(mem_repair[6] == slots(-1, -1, 9, 9), "column slot 3 repairs column slot 2");
    check(mem_repair[11] == slots(12, 12, 9, 9), "both kinds repaired again");
    check(mem_repair[2] == slots(-1, 12, 3, -1), "column beside row slot 1");
    check(mem_repair[4] == slots(-1, 12, -1, -1), "unrepairable memory keeps its register");

    if (!$value$plusargs("random_tests=%d", random_count)) begin
      random_count = 400;
    end
    watchdog_limit = cycle + 2 * (DirectedCycles + RandomTestCycles * random_count);
    clear_store();
    random_tests(random_count);

    repeat (4) next_cycle();
    if (errors == 0) begin
      $display("TEST PASSED %0d checks", checks);
    end else begin
      $display("TEST FAILED %0d of %0d checks", errors, checks);
    end
    $finish;
  end

endmodule
