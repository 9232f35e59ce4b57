module tb_fuse_bench
  import enf_pkg::*;
  import fuse_model_pkg::*;
#(
    parameter int unsigned NODE_COUNT  = 64,
    parameter bit          ENABLE_BIRA = 1'b1,
    parameter string       NAME        = "full"
) (
    output bit          finished,
    output int unsigned errors
);

  localparam int unsigned HalfPeriod = 5;
  localparam int unsigned RingLatency = NODE_COUNT + 2;
  localparam int unsigned ReportLimit = 20;
  localparam int unsigned TargetCycles = 4096;
  localparam int unsigned StatusLoadDone = 9;
  localparam int unsigned StatusLoadError = 10;
  localparam int unsigned StatusHeaderError = 11;
  localparam int unsigned StatusBusy = 12;
  localparam int unsigned StatusBurnDone = 13;
  localparam int unsigned StatusBurnError = 14;
  localparam int unsigned StatusNoSpace = 15;
  localparam int unsigned StatusBiraAbsent = 16;
  localparam int unsigned StatusNodeError = 17;

  typedef struct {
    longint unsigned due;
    bit              error;
    int unsigned     data;
    bit              merge;
  } response_t;

  logic                          clk;
  logic                          rst_n;
  enf_ctrl_cmd_t                 ingress_fuse_command;
  enf_command_req_t              regs_fuse_command;
  logic             [15:0]       regs_fuse_pulse;
  enf_ctrl_req_t                 fuse_ctrl_req;
  enf_ctrl_resp_t                ctrl_fuse_resp;
  bit                            ctrl_fuse_resp_merge;
  logic                          fuse_sched_hold;
  logic                          sched_fuse_active;
  logic                          fuse_read_en;
  logic                          fuse_program_en;
  logic             [ 7:0]       fuse_addr;
  logic             [ 4:0]       fuse_bit;
  logic                          fuse_read_valid;
  logic             [31:0]       fuse_read_data;
  logic             [31:0]       fuse_regs_status;
  logic             [15:0]       fuse_regs_load_cycles;
  logic             [ 2:0][31:0] fuse_regs_analyze;
  logic             [15:0]       fuse_regs_undefined;
  logic             [15:0]       fuse_regs_overflow;
  logic                          fuse_regs_done;
  logic                          fuse_regs_error;

  enf_fuse #(
      .NODE_COUNT (NODE_COUNT),
      .ENABLE_BIRA(ENABLE_BIRA)
  ) u_dut (
      .clk                  (clk),
      .rst_n                (rst_n),
      .ingress_fuse_command (ingress_fuse_command),
      .regs_fuse_command    (regs_fuse_command),
      .regs_fuse_pulse      (regs_fuse_pulse),
      .fuse_ctrl_req        (fuse_ctrl_req),
      .ctrl_fuse_resp       (ctrl_fuse_resp),
      .fuse_sched_hold      (fuse_sched_hold),
      .sched_fuse_active    (sched_fuse_active),
      .fuse_read_en         (fuse_read_en),
      .fuse_program_en      (fuse_program_en),
      .fuse_addr            (fuse_addr),
      .fuse_bit             (fuse_bit),
      .fuse_read_valid      (fuse_read_valid),
      .fuse_read_data       (fuse_read_data),
      .fuse_regs_status     (fuse_regs_status),
      .fuse_regs_load_cycles(fuse_regs_load_cycles),
      .fuse_regs_analyze    (fuse_regs_analyze),
      .fuse_regs_undefined  (fuse_regs_undefined),
      .fuse_regs_overflow   (fuse_regs_overflow),
      .fuse_regs_done       (fuse_regs_done),
      .fuse_regs_error      (fuse_regs_error)
  );

  initial begin
    clk = 1'b0;
    forever #(HalfPeriod) clk = ~clk;
  end

  function automatic void fail(string message);
    errors++;
    if (errors <= ReportLimit) begin
      $display("%0t %s: %s", $time, NAME, message);
    end
  endfunction

  function automatic void expect_equal(longint unsigned actual, longint unsigned expected,
                                       string what);
    if (actual != expected) begin
      fail($sformatf(
           "%s is %0d (0x%0h), expected %0d (0x%0h)", what, actual, actual, expected, expected));
    end
  endfunction

  // loop bounds held in variables so that the simulator does not unroll the node loops
  int unsigned     node_total;
  int unsigned     memory_total;
  int unsigned     slot_total;

  // cycle count
  longint unsigned cycle;
  longint unsigned release_cycle;
  bit              released;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (rst_n && !released) begin
      released <= 1'b1;
      release_cycle <= cycle;
    end else if (!rst_n) begin
      released <= 1'b0;
    end
  end

  // efuse macro model
  int unsigned fuse_array       [ArrayWords];
  int unsigned fuse_stuck       [ArrayWords];
  int unsigned fuse_latency;
  bit          read_pending;
  int unsigned read_wait;
  int unsigned read_addr;
  bit          pulse_active;
  int unsigned pulse_length;
  int unsigned pulse_addr;
  int unsigned pulse_bit;
  int unsigned pulse_expected;
  bit          program_unread;
  int unsigned program_addr;
  int unsigned read_log         [         $];
  int unsigned pulse_count;
  int unsigned read_latency_max;
  int unsigned cut_pulses;
  int unsigned cut_blown;

  function automatic int unsigned pick_latency();
    if (fuse_latency != 0) return fuse_latency;
    return $urandom_range(1, 12);
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      fuse_read_valid <= 1'b0;
      fuse_read_data  <= '0;

      // a pulse cut short by the reset may or may not have blown its bit
      if (pulse_active) begin
        cut_pulses++;
        if (!fuse_stuck[pulse_addr][pulse_bit] && $urandom_range(0, 1) == 1) begin
          fuse_array[pulse_addr] |= 32'(1) << pulse_bit;
          cut_blown++;
        end
      end
      read_pending   = 0;
      pulse_active   = 0;
      program_unread = 0;
    end else begin
      fuse_read_valid <= 1'b0;
      fuse_read_data  <= '0;
      if (fuse_read_en) begin
        if (read_pending) fail("a second read while one is in flight");
        if (fuse_program_en || pulse_active) fail("a read during a program pulse");
        read_pending = 1;
        read_addr = fuse_addr;
        read_wait = pick_latency() - 1;
        read_log.push_back(fuse_addr);
        if (program_unread && fuse_addr == program_addr) program_unread = 0;
      end else if (read_pending) begin
        read_wait--;
      end
      if (read_pending && read_wait == 0) begin
        fuse_read_valid <= 1'b1;
        fuse_read_data  <= fuse_array[read_addr];
        read_pending = 0;
      end
      if (fuse_program_en) begin
        if (!pulse_active) begin
          if (read_pending) fail("a pulse while a read is in flight");
          if (program_unread && fuse_addr != program_addr) begin
            fail($sformatf(
                 "word %0d programmed before word %0d was read back", fuse_addr, program_addr));
          end
          pulse_active = 1;
          pulse_length = 1;
          pulse_addr = fuse_addr;
          pulse_bit = fuse_bit;
          pulse_expected = regs_fuse_pulse == 0 ? 1 : regs_fuse_pulse;
        end else begin
          pulse_length++;
          if (fuse_addr != pulse_addr || fuse_bit != pulse_bit) begin
            fail("address or bit changed during a pulse");
          end
        end
      end else if (pulse_active) begin
        if (pulse_length != pulse_expected) begin
          fail($sformatf("pulse of %0d cycles, expected %0d", pulse_length, pulse_expected));
        end
        if (!fuse_stuck[pulse_addr][pulse_bit]) begin
          fuse_array[pulse_addr] |= 32'(1) << pulse_bit;
        end
        pulse_active = 0;
        pulse_count++;
        program_unread = 1;
        program_addr   = pulse_addr;
      end
    end
  end

  // nodes behind the control ring
  bit              [8:0] reg_address        [NODE_COUNT] [Memories] [Slots];
  bit                    reg_enable         [NODE_COUNT] [Memories] [Slots];
  bit                    reg_fused          [NODE_COUNT] [Memories] [Slots];
  bit              [8:0] store_address      [NODE_COUNT] [Memories] [Slots];
  bit                    store_pending      [NODE_COUNT] [Memories] [Slots];
  bit                    store_repairable   [NODE_COUNT] [Memories];
  bit                    unrepairable       [NODE_COUNT] [Memories];
  bit                    node_off           [NODE_COUNT];

  bit                    off_armed;
  int unsigned           off_node;
  int unsigned           off_memory;
  response_t             response_queue     [         $];
  merge_t                merge_log          [         $];
  longint unsigned       last_request_cycle;
  longint unsigned       last_merge_applied;
  int unsigned           clear_count;
  int unsigned           soft_count;
  int unsigned           remove_count;
  int unsigned           ring_count;

  function automatic void clear_nodes();
    for (int unsigned node = 0; node < node_total; node++) begin
      node_off[node] = 0;
      for (int unsigned memory = 0; memory < memory_total; memory++) begin
        store_repairable[node][memory] = 0;
        unrepairable[node][memory] = 0;
        for (int unsigned slot = 0; slot < slot_total; slot++) begin
          reg_address[node][memory][slot] = 0;
          reg_enable[node][memory][slot] = 0;
          reg_fused[node][memory][slot] = 0;
          store_address[node][memory][slot] = 0;
          store_pending[node][memory][slot] = 0;
        end
      end
    end
  endfunction

  function automatic int unsigned pair_word(input bit [8:0] address[Slots], input bit enable[Slots],
                                            input bit fused[Slots], input int unsigned first,
                                            input bit flag);
    int unsigned word = 0;
    int unsigned width = first == 0 ? 9 : 8;
    word |= (address[first] & ((1 << width) - 1));
    word |= int'(enable[first]) << 9;
    word |= int'(fused[first]) << 10;
    word |= (address[first+1] & ((1 << width) - 1)) << 16;
    word |= int'(enable[first+1]) << 25;
    word |= int'(fused[first+1]) << 26;
    word |= int'(flag) << 31;
    return word;
  endfunction

  function automatic int unsigned repair_word(int unsigned node, int unsigned memory, bit columns);
    bit zero[Slots] = '{default: 0};
    return pair_word(
        reg_address[node][memory],
        reg_enable[node][memory],
        reg_fused[node][memory],
        columns ? 2 : 0,
        columns ? unrepairable[node][memory] : 0
    );
  endfunction

  function automatic int unsigned store_word(int unsigned node, int unsigned memory, bit columns);
    bit zero[Slots] = '{default: 0};
    return pair_word(
        store_address[node][memory],
        store_pending[node][memory],
        zero,
        columns ? 2 : 0,
        columns ? unrepairable[node][memory] : store_repairable[node][memory]
    );
  endfunction

  function automatic void soft_repair(int unsigned node);
    for (int unsigned memory = 0; memory < memory_total; memory++) begin
      if (unrepairable[node][memory]) continue;
      for (int unsigned slot = 0; slot < slot_total; slot++) begin
        if (store_pending[node][memory][slot]) begin
          reg_address[node][memory][slot] = store_address[node][memory][slot];
          reg_enable[node][memory][slot] = 1;
          reg_fused[node][memory][slot] = 0;
          store_pending[node][memory][slot] = 0;
        end
      end
    end
  endfunction

  // one access, acted on as it enters, answered a ring later
  function automatic response_t ring_access(enf_ctrl_req_t request);
    response_t   response;
    int unsigned node = request.node;
    response.error = 0;
    response.data  = 0;
    response.merge = request.op == CTRL_RING_MERGE;
    ring_count++;
    unique case (request.op)
      CTRL_RING_MERGE: begin
        merge_t merge;
        if (node >= NODE_COUNT) begin
          fail($sformatf("merge to node %0d", node));
          response.error = 1;
          return response;
        end
        merge.node = 6'(node);
        merge.memory = request.addr[4:0];
        merge.slot = request.addr[6:5];
        merge.address = request.data[8:0];
        if (!request.data[9] || !request.data[10]) fail("merge without enable and fused");
        reg_address[node][merge.memory][merge.slot] = request.data[8:0];
        reg_enable[node][merge.memory][merge.slot]  = request.data[9];
        reg_fused[node][merge.memory][merge.slot]   = request.data[10];
        merge_log.push_back(merge);
        if (cycle + node + 1 - release_cycle > last_merge_applied) begin
          last_merge_applied = cycle + node + 1 - release_cycle;
        end
      end
      CTRL_RING_READ: begin
        if (node >= NODE_COUNT) begin
          fail($sformatf("read of node %0d", node));
          response.error = 1;
        end else if (request.addr >= 7'h40) begin
          if (off_armed && node == off_node && (request.addr - 7'h40) / 2 == off_memory) begin
            node_off[node] = 1;
            off_armed = 0;
          end
          response.data = repair_word(node, (request.addr - 7'h40) / 2, request.addr[0]);
        end else if (request.addr >= 7'h10 && request.addr < 7'h20) begin
          int unsigned page = request.data[3:0];
          int unsigned index = request.addr - 7'h10;
          if (node_off[node]) begin
            response.error = 1;
          end else if (page < 12) begin
            fail($sformatf("read of page %0d", page));
          end else begin
            response.data = store_word(node, (page - 12) * 8 + index / 2, index[0]);
          end
        end else if (request.addr == NodeRegUnrepairable) begin
          for (int unsigned memory = 0; memory < memory_total; memory++) begin
            response.data |= int'(unrepairable[node][memory]) << memory;
          end
        end else begin
          fail($sformatf("read of register 0x%0h", request.addr));
          response.error = 1;
        end
      end
      CTRL_RING_WRITE: begin
        if (request.addr == NodeRegStoreRemove && node < NODE_COUNT) begin
          remove_count++;
          if (node_off[node]) begin
            response.error = 1;
          end else begin
            for (int unsigned slot = 0; slot < slot_total; slot++) begin
              if (request.data[8+slot]) store_pending[node][request.data[4:0]][slot] = 0;
            end
          end
        end else begin
          fail($sformatf("write of register 0x%0h at node %0d", request.addr, node));
          response.error = 1;
        end
      end
      default: begin
        if (request.addr == NodeRegRepairClear && request.data[0]) begin
          clear_count++;
          for (int unsigned clear_node = 0; clear_node < node_total; clear_node++) begin
            for (int unsigned memory = 0; memory < memory_total; memory++) begin
              for (int unsigned slot = 0; slot < slot_total; slot++) begin
                if (reg_fused[clear_node][memory][slot]) begin
                  reg_address[clear_node][memory][slot] = 0;
                  reg_enable[clear_node][memory][slot]  = 0;
                  reg_fused[clear_node][memory][slot]   = 0;
                end
              end
            end
          end
        end else if (request.addr == NodeRegAction && request.data == 1) begin
          soft_count++;
          for (int unsigned soft_node = 0; soft_node < node_total; soft_node++) begin
            if (node_off[soft_node]) response.error = 1;
            else soft_repair(soft_node);
          end
        end else begin
          fail($sformatf("broadcast to register 0x%0h", request.addr));
          response.error = 1;
        end
      end
    endcase
    return response;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      ctrl_fuse_resp <= '0;
      ctrl_fuse_resp_merge <= 1'b0;
      response_queue.delete();
    end else begin
      ctrl_fuse_resp <= '0;
      ctrl_fuse_resp_merge <= 1'b0;
      if (response_queue.size() != 0 && response_queue[0].due <= cycle) begin
        ctrl_fuse_resp.valid <= 1'b1;
        ctrl_fuse_resp.error <= response_queue[0].error;
        ctrl_fuse_resp.data  <= response_queue[0].data;
        ctrl_fuse_resp_merge <= response_queue[0].merge;
        response_queue.pop_front();
      end
      if (fuse_ctrl_req.valid) begin
        response_t response;
        if (last_request_cycle + 2 > cycle) fail("control-ring accesses in adjacent cycles");
        last_request_cycle = cycle;
        response = ring_access(fuse_ctrl_req);
        response.due = cycle + RingLatency - 1;
        response_queue.push_back(response);
      end
    end
  end

  // last cycle with a grant and the first start after it. a start shows at the status port as
  // the rise of busy in the next cycle, and the run-time loads tie that rise to the start that
  // FUSE_LOAD_CYCLES counts from.
  longint unsigned last_grant_cycle;
  longint unsigned first_start_cycle;
  bit              busy_before;

  always @(posedge clk) begin
    if (rst_n) begin
      busy_before <= fuse_regs_status[StatusBusy];
      if (sched_fuse_active) begin
        last_grant_cycle  <= cycle;
        first_start_cycle <= 0;
      end else if (fuse_regs_status[StatusBusy] && !busy_before && first_start_cycle == 0) begin
        first_start_cycle <= cycle - 1;
      end
    end else begin
      busy_before <= 1'b0;
    end
  end

  // answers of merges and reads, the rise of load_done and the busy bit, by cycle
  longint unsigned        merge_answer_cycle;
  longint unsigned        read_answer_cycle;
  longint unsigned        load_done_cycle;
  bit                     load_done_seen;
  longint unsigned        load_cycles_change;
  logic            [15:0] load_cycles_seen;
  bit                     busy_watch;
  bit                     busy_trace         [$];

  always @(posedge clk) begin
    if (!rst_n) begin
      load_done_seen = 0;
    end else begin
      if (ctrl_fuse_resp.valid && ctrl_fuse_resp_merge) merge_answer_cycle = cycle;
      if (fuse_read_valid) read_answer_cycle = cycle;
      if (fuse_regs_status[StatusLoadDone] && !load_done_seen) load_done_cycle = cycle;
      load_done_seen = fuse_regs_status[StatusLoadDone];
      if (fuse_regs_load_cycles !== load_cycles_seen) load_cycles_change = cycle;
      load_cycles_seen = fuse_regs_load_cycles;
      if (busy_watch) busy_trace.push_back(fuse_regs_status[StatusBusy]);
    end
  end

  // completion events
  int unsigned done_count;
  int unsigned error_count;
  int unsigned done_commands[$];

  always @(posedge clk) begin
    if (rst_n) begin
      if (fuse_regs_done) begin
        done_count++;
        done_commands.push_back(fuse_regs_status[24:21]);
      end
      if (fuse_regs_error) error_count++;
    end
  end

  // steps
  task automatic reset_dut(int unsigned latency);
    rst_n <= 1'b0;
    ingress_fuse_command <= '0;
    regs_fuse_command <= '0;
    sched_fuse_active <= 1'b0;
    repeat (3) @(posedge clk);
    fuse_latency = latency;
    off_armed = 0;
    clear_nodes();
    merge_log.delete();
    read_log.delete();
    last_merge_applied = 0;
    last_request_cycle = 0;
    merge_answer_cycle = 0;
    read_answer_cycle = 0;
    load_done_cycle = 0;
    clear_count = 0;
    soft_count = 0;
    remove_count = 0;
    ring_count = 0;
    pulse_count = 0;
    done_count = 0;
    error_count = 0;
    done_commands.delete();
    rst_n <= 1'b1;
    @(posedge clk);
  endtask

  task automatic wait_quiet(int unsigned limit, string what);
    int unsigned waited = 0;
    do begin
      @(posedge clk);
      waited++;
    end while ((fuse_sched_hold || fuse_regs_status[StatusBusy]) && waited < limit);
    if (waited >= limit) fail($sformatf("%s did not finish in %0d cycles", what, limit));
    repeat (RingLatency + 4) @(posedge clk);
  endtask

  task automatic command_write(int unsigned code);
    regs_fuse_command.valid <= 1'b1;
    regs_fuse_command.code  <= 4'(code);
    @(posedge clk);
    regs_fuse_command <= '0;
  endtask

  task automatic command_packet(int unsigned code, bit undefined);
    ingress_fuse_command.valid <= 1'b1;
    ingress_fuse_command.undefined <= undefined;
    ingress_fuse_command.command <= enf_ctrl_cmd_e'(code);
    @(posedge clk);
    ingress_fuse_command <= '0;
  endtask

  function automatic void clear_array();
    foreach (fuse_array[index]) begin
      fuse_array[index] = 0;
      fuse_stuck[index] = 0;
    end
  endfunction

  function automatic void place(int unsigned addr, word_queue_t words);
    foreach (words[index]) begin
      if (addr + index < ArrayWords) fuse_array[addr+index] = words[index];
    end
  endfunction

  function automatic record_t random_record(int unsigned node_limit);
    record_t record;
    record.node   = $urandom_range(0, node_limit - 1);
    record.memory = $urandom_range(0, Memories - 1);
    record.mask   = 4'($urandom_range(1, 15));
    for (int unsigned slot = 0; slot < slot_total; slot++) begin
      record.address[slot] = $urandom_range(0, slot < 2 ? 511 : 255);
    end
    return record;
  endfunction

  function automatic void check_merges(merge_t expected[$], string what);
    expect_equal(merge_log.size(), expected.size(), {what, " merge count"});
    if (merge_log.size() != expected.size() && errors <= ReportLimit) begin
      foreach (merge_log[index]) begin
        $display("  merge %0d: node %0d memory %0d slot %0d address %0d", index,
                 merge_log[index].node, merge_log[index].memory, merge_log[index].slot,
                 merge_log[index].address);
      end
      foreach (expected[index]) begin
        $display("  expected %0d: node %0d memory %0d slot %0d address %0d", index,
                 expected[index].node, expected[index].memory, expected[index].slot,
                 expected[index].address);
      end
      for (int unsigned index = 0; index < 24; index++) begin
        $display("  word %0d: %08h", index, fuse_array[index]);
      end
    end
    foreach (expected[index]) begin
      if (index >= merge_log.size()) break;
      if (merge_log[index] != expected[index]) begin
        fail($sformatf(
             "%s merge %0d is node %0d memory %0d slot %0d address %0d, expected %0d %0d %0d %0d",
             what,
             index,
             merge_log[index].node,
             merge_log[index].memory,
             merge_log[index].slot,
             merge_log[index].address,
             expected[index].node,
             expected[index].memory,
             expected[index].slot,
             expected[index].address
             ));
        break;
      end
    end
  endfunction

  function automatic void check_load_status(walk_t walk, string what);
    expect_equal(fuse_regs_status[8:0], walk.array_end, {what, " end"});
    expect_equal(fuse_regs_status[StatusLoadDone], 1, {what, " load_done"});
    expect_equal(fuse_regs_status[StatusLoadError], walk.load_error, {what, " load_error"});
    expect_equal(fuse_regs_status[StatusHeaderError], walk.header_error, {what, " header_error"});
  endfunction

  // the words that the last load read, against the words that the specification has it read
  function automatic void check_reads(walk_t walk, string what);
    bit seen[ArrayWords];
    int unsigned missed = 0;
    foreach (seen[index]) seen[index] = 0;
    foreach (read_log[index]) begin
      int unsigned addr = read_log[index];
      if (seen[addr]) fail($sformatf("%s read word %0d twice", what, addr));
      else if (!walk.may_read[addr])
        fail($sformatf("%s read word %0d, which is not read", what, addr));
      seen[addr] = 1;
    end
    foreach (seen[index]) begin
      if (walk.must_read[index] && !seen[index]) missed++;
    end
    if (missed != 0) fail($sformatf("%s left %0d words unread that are read", what, missed));
    if (read_log.size() < walk.reads_min || read_log.size() > walk.reads_max) begin
      fail($sformatf(
           "%s read %0d words, the specification reads %0d to %0d",
           what,
           read_log.size(),
           walk.reads_min,
           walk.reads_max
           ));
    end
  endfunction

  // a load that ends in cycle e shows load_done and its count of e - start + 1 in cycle e + 2.
  // the end is held to the last merge answer only when the walk's last read was answered
  // WalkMargin or more cycles before it, a cycle to decode that header and three to parse the
  // records of the word read before it.
  localparam int unsigned WalkMargin = 4;

  function automatic void check_load_cycles(longint unsigned start, int unsigned merges,
                                            string what);
    longint unsigned finish;
    longint unsigned expected;
    if (load_done_cycle <= start) begin
      fail($sformatf("%s: load_done did not rise after the start in cycle %0d", what, start));
      return;
    end
    finish   = load_done_cycle - 2;
    expected = finish - start + 1;
    if (expected > 16'hFFFF) expected = 16'hFFFF;
    expect_equal(fuse_regs_load_cycles, expected, {what, " FUSE_LOAD_CYCLES"});
    if (load_cycles_change > start) begin
      expect_equal(load_cycles_change - start, load_done_cycle - start, {
                   what, " cycle in which FUSE_LOAD_CYCLES changed"});
    end
    if (merges == 0) return;

    // end against the last merge answer, in cycles from the start
    if (merge_answer_cycle <= start) begin
      fail($sformatf("%s: no merge answer after the start", what));
    end else if (finish < merge_answer_cycle) begin
      fail($sformatf(
           "%s: load ended in cycle %0d, before the last merge answer in cycle %0d",
           what,
           finish - start,
           merge_answer_cycle - start
           ));
    end else if (read_answer_cycle + WalkMargin <= merge_answer_cycle) begin
      expect_equal(finish - start, merge_answer_cycle - start, {
                   what, " end of a load whose walk had finished"});
    end
  endfunction

  // commands that run back to back leave busy low for exactly one cycle between them
  function automatic void check_busy_runs(int unsigned commands, string what);
    int unsigned runs = 0;
    int unsigned low = 0;
    foreach (busy_trace[index]) begin
      if (!busy_trace[index]) begin
        if (runs != 0) low++;
        continue;
      end
      if (runs == 0 || low != 0) begin
        if (runs != 0 && low != 1) begin
          fail($sformatf("%s: busy low for %0d cycles before command %0d", what, low, runs + 1));
        end
        runs++;
      end
      low = 0;
    end
    expect_equal(runs, commands, {what, " busy periods"});
  endfunction

  // random images: done and undone blocks, bad parity, bad headers, junk after the end
  function automatic bit random_image(int unsigned node_limit, ref bit forbidden[ArrayWords]);
    int unsigned addr = 0;
    int unsigned blocks = $urandom_range(0, 6);
    bit          broken = 0;
    bit          partial = 0;
    clear_array();
    foreach (forbidden[index]) forbidden[index] = 0;
    for (int unsigned block = 0; block < blocks && addr < ArrayWords - 20; block++) begin
      record_t     records                                                                 [$];
      word_queue_t words;
      bit          done = $urandom_range(0, 4) != 0;
      int unsigned flip = $urandom_range(0, 9) == 0 ? $urandom_range(0, 7) : 32'hFFFF_FFFF;
      int unsigned count = $urandom_range(0, 8);
      for (int unsigned index = 0; index < count; index++) begin
        records.push_back(random_record(node_limit));
      end
      words = build_block(records, done, flip);
      if (!done) begin
        for (int unsigned index = 1; index < words.size(); index++) begin
          words[index] = $urandom();
          forbidden[addr+index] = 1;
        end
      end
      if ($urandom_range(0, 12) == 0) begin
        words[0] ^= 32'(1) << $urandom_range(0, 15);
        broken = 1;
        if (header_kind(words[0], addr) == HEADER_PARTIAL) partial = 1;
      end
      place(addr, words);
      addr += words.size();
    end
    if (addr < ArrayWords && $urandom_range(0, 1) == 0) begin
      for (int unsigned index = addr + 1; index < ArrayWords && index < addr + 8; index++) begin
        fuse_array[index] = $urandom();
      end
    end

    // the walk goes on into the words behind a cut-short header, whatever they hold
    if (partial) begin
      foreach (forbidden[index]) forbidden[index] = 0;
    end
    return broken;
  endfunction

  int unsigned boot_merges;
  int unsigned mid_load_resets;
  int unsigned boot_load_errors;
  int unsigned boot_header_errors;

  task automatic run_boot_load(int unsigned latency, int unsigned node_limit, string what);
    bit    forbidden[ArrayWords];
    walk_t walk;
    void'(random_image(node_limit, forbidden));
    walk = walk_image(fuse_array, NODE_COUNT);
    reset_dut(latency);

    // a reset in the middle of the load starts it again
    if ($urandom_range(0, 3) == 0) begin
      repeat ($urandom_range(1, 2000)) @(posedge clk);
      reset_dut(latency);
      mid_load_resets++;
    end
    wait_quiet(20000, what);
    check_merges(walk.merges, what);
    check_load_status(walk, what);
    check_load_cycles(release_cycle, walk.merges.size(), what);
    check_reads(walk, what);
    foreach (read_log[index]) begin
      if (forbidden[read_log[index]]) begin
        fail($sformatf("%s read word %0d inside a block without done", what, read_log[index]));
      end
    end
    expect_equal(done_count, 1, {what, " done events"});
    boot_merges += walk.merges.size();
    boot_load_errors += int'(walk.load_error);
    boot_header_errors += int'(walk.header_error);
    expect_equal(error_count, int'(walk.load_error || walk.header_error), {what, " error events"});
    if (fuse_regs_load_cycles < last_merge_applied) begin
      fail($sformatf(
           "%s load cycles %0d, last merge applied at %0d",
           what,
           fuse_regs_load_cycles,
           last_merge_applied
           ));
    end
  endtask

  // the largest number of merges: one block of four-slot records
  task automatic run_target4();
    record_t         records    [$];
    word_queue_t     block;
    walk_t           walk;
    longint unsigned done_cycle;
    int unsigned     bits = 0;
    clear_array();
    while (bits + record_bits(
        4'hF
    ) <= 255 * 32) begin
      record_t record = random_record(NODE_COUNT);
      record.mask = 4'hF;
      records.push_back(record);
      bits += record_bits(4'hF);
    end
    block = build_block(records, 1);
    expect_equal(block.size(), ArrayWords, "target image size");
    place(0, block);
    walk = walk_image(fuse_array, NODE_COUNT);
    reset_dut(12);
    done_cycle = 0;
    for (int unsigned waited = 0; waited < 3 * TargetCycles; waited++) begin
      @(posedge clk);
      if (fuse_regs_status[StatusLoadDone]) begin
        done_cycle = cycle - release_cycle;
        break;
      end
    end
    wait_quiet(1000, "target load");
    check_merges(walk.merges, "target");
    check_load_status(walk, "target");
    check_load_cycles(release_cycle, walk.merges.size(), "target");
    expect_equal(merge_log.size(), records.size() * 4, "target merges");
    $display("TARGET4 load_cycles=%0d applied=%0d register=%0d merges=%0d nodes=%0d limit=%0d",
             done_cycle, last_merge_applied, fuse_regs_load_cycles, merge_log.size(), NODE_COUNT,
             TargetCycles);
    if (done_cycle == 0 || done_cycle > TargetCycles) begin
      fail($sformatf("target 4 missed: load took %0d cycles", done_cycle));
    end
  endtask

  // stream lengths that whole records fill exactly
  bit stream_fits[ArrayWords*32+1];

  function automatic void find_stream_fits();
    stream_fits[0] = 1;
    for (int unsigned bits = 1; bits <= ArrayWords * 32; bits++) begin
      stream_fits[bits] = 0;
      for (int unsigned mask = 1; mask < 16; mask++) begin
        int unsigned length = record_bits(4'(mask));
        if (length <= bits && stream_fits[bits-length]) stream_fits[bits] = 1;
      end
    end
  endfunction

  function automatic void records_of_bits(int unsigned bits, int unsigned node_limit,
                                          ref record_t records[$]);
    records.delete();
    while (bits != 0) begin
      int unsigned choices[$];
      record_t     record;
      for (int unsigned mask = 1; mask < 16; mask++) begin
        int unsigned length = record_bits(4'(mask));
        if (length <= bits && stream_fits[bits-length]) choices.push_back(mask);
      end
      record = random_record(node_limit);
      record.mask = 4'(choices[$urandom_range(0, choices.size()-1)]);
      records.push_back(record);
      bits -= record_bits(record.mask);
    end
  endfunction

  // A done block whose records take exactly the given stream bits. The words wholly behind those
  // that the load reads hold random data, so that a word read too many shows.
  function automatic int unsigned shaped_block(int unsigned addr, int unsigned length,
                                               int unsigned bits, int unsigned node_limit);
    record_t     records[$];
    bit_queue_t  stream;
    word_queue_t words;
    int unsigned needed;
    records_of_bits(bits, node_limit, records);
    foreach (records[index]) encode_record(stream, records[index]);
    words = pack_words(stream);
    needed = 32 * length - bits < 16 ? length : (bits + 4 + 31) / 32;
    fuse_array[addr] = block_header(length, 1);
    for (int unsigned index = 0; index < length; index++) begin
      if (index < words.size()) fuse_array[addr+1+index] = words[index];
      else if (index < needed) fuse_array[addr+1+index] = 0;
      else fuse_array[addr+1+index] = $urandom();
    end
    return addr + 1 + length;
  endfunction

  // Done blocks whose records end at a random bit of a random word, or fill the block up to a
  // tail of at most 16 bits, between undone blocks and cut headers. In a third of the images
  // the last block ends at word 255.
  function automatic void shaped_image(int unsigned node_limit);
    int unsigned addr = 0;
    int unsigned blocks = $urandom_range(1, 6);
    bit          to_end = $urandom_range(0, 2) == 0;
    clear_array();
    for (int unsigned block = 0; block < blocks && addr < ArrayWords; block++) begin
      int unsigned pick = $urandom_range(0, 9);
      int unsigned room = ArrayWords - 1 - addr;
      bit          last = to_end && block == blocks - 1;
      int unsigned length;
      int unsigned bits;
      if (pick == 0 && !last) begin
        fuse_array[addr] = block_header($urandom_range(1, 255), 0) ^ 32'h0000_0100;
        addr++;
        continue;
      end
      if (pick == 1 && !last) begin
        length = $urandom_range(0, room < 12 ? room : 12);
        fuse_array[addr] = block_header(length, 0);
        for (int unsigned index = 1; index <= length; index++) fuse_array[addr+index] = $urandom();
        addr += 1 + length;
        continue;
      end
      if (room == 0) begin
        fuse_array[addr] = block_header(0, 1);
        addr++;
        continue;
      end
      if (last) length = room;
      else if (pick < 8) length = $urandom_range(1, room < 8 ? room : 8);
      else length = $urandom_range(1, room < 60 ? room : 60);
      if (last || pick == 8) bits = 32 * length - $urandom_range(0, 16);
      else bits = 32 * $urandom_range(0, length - 1) + $urandom_range(0, 31);
      while (!stream_fits[bits]) bits--;
      addr = shaped_block(addr, length, bits, node_limit);
    end
  endfunction

  int unsigned shape_loads;
  int unsigned shape_reads;
  int unsigned shape_merges;
  int unsigned shape_to_end;

  // shaped images at every read latency and at a random latency for each read, loaded after a
  // reset and by command 3 in turns
  task automatic run_read_shapes(int unsigned rounds);
    int unsigned node_limit = ENABLE_BIRA ? NODE_COUNT : 64;
    find_stream_fits();
    for (int unsigned round = 0; round < rounds; round++) begin
      for (int unsigned latency = 0; latency <= 12; latency++) begin
        walk_t           walk;
        longint unsigned start;
        string           what = $sformatf("shape %0d at latency %0d", round, latency);
        shaped_image(node_limit);
        walk = walk_image(fuse_array, NODE_COUNT);
        if (round % 2 == 0) begin
          reset_dut(latency);
          wait_quiet(20000, what);
          start = release_cycle;
        end else begin
          fuse_latency = latency;
          merge_log.delete();
          read_log.delete();
          merge_answer_cycle = 0;
          read_answer_cycle = 0;
          load_done_cycle = 0;
          first_start_cycle = 0;
          command_write(CTRL_LOAD_FUSE);
          wait_quiet(20000, what);
          start = first_start_cycle;
        end
        check_merges(walk.merges, what);
        check_load_status(walk, what);
        check_load_cycles(start, walk.merges.size(), what);
        check_reads(walk, what);
        shape_loads++;
        shape_reads += read_log.size();
        shape_merges += walk.merges.size();
        shape_to_end += int'(walk.array_end == ArrayWords);
      end
    end
    fuse_latency = 0;
    $display("%s read shapes: %0d loads, %0d words read, %0d merges, %0d to word 255", NAME,
             shape_loads, shape_reads, shape_merges, shape_to_end);
  endtask

  // node state as tests leave it for analyze
  function automatic void random_nodes(int unsigned off_nodes, int unsigned percent);
    clear_nodes();
    for (int unsigned node = 0; node < node_total; node++) begin
      for (int unsigned memory = 0; memory < memory_total; memory++) begin
        if ($urandom_range(0, 99) >= percent) continue;
        for (int unsigned slot = 0; slot < slot_total; slot++) begin
          int unsigned limit = slot < 2 ? 511 : 255;
          int unsigned pick = $urandom_range(0, 9);
          if (pick < 3) begin
            reg_address[node][memory][slot] = 9'($urandom_range(0, limit));
            reg_enable[node][memory][slot]  = 1;
            reg_fused[node][memory][slot]   = 1;
          end else if (pick < 5) begin
            reg_address[node][memory][slot] = 9'($urandom_range(0, limit));
            reg_enable[node][memory][slot]  = 1;
          end else if (pick < 7) begin
            store_address[node][memory][slot] = 9'($urandom_range(0, limit));
            store_pending[node][memory][slot] = 1;
            store_repairable[node][memory] = 1;
          end
        end
        unrepairable[node][memory] = $urandom_range(0, 9) == 0;
      end
    end
    for (int unsigned index = 0; index < off_nodes; index++) begin
      node_off[$urandom_range(0, NODE_COUNT-1)] = 1;
    end
  endfunction

  typedef struct {
    int unsigned repair_count;
    int unsigned unrepairable_count;
    int unsigned skipped;
    int unsigned bits;
    int unsigned block_words;
    record_t     records[$];
    merge_t      merges[$];
  } figures_t;

  function automatic figures_t analyze_nodes();
    figures_t figures;
    figures.repair_count = 0;
    figures.unrepairable_count = 0;
    figures.skipped = 0;
    figures.bits = 0;
    for (int unsigned node = 0; node < node_total; node++) begin
      if (node_off[node]) begin
        figures.skipped++;
        continue;
      end
      for (int unsigned memory = 0; memory < memory_total; memory++) begin
        record_t record;
        if (unrepairable[node][memory]) begin
          figures.unrepairable_count++;
          continue;
        end
        record.node   = node;
        record.memory = memory;
        record.mask   = 0;
        for (int unsigned slot = 0; slot < slot_total; slot++) begin
          record.address[slot] = 0;
          if (store_pending[node][memory][slot]) begin
            record.mask[slot] = 1;
            record.address[slot] = store_address[node][memory][slot];
          end else if (reg_enable[node][memory][slot] && !reg_fused[node][memory][slot]) begin
            record.mask[slot] = 1;
            record.address[slot] = reg_address[node][memory][slot];
          end
        end
        if (record.mask == 0) continue;
        figures.repair_count++;
        figures.bits += record_bits(record.mask);
        figures.records.push_back(record);
        for (int unsigned slot = 0; slot < slot_total; slot++) begin
          if (record.mask[slot]) begin
            merge_t merge;
            merge.node = 6'(node);
            merge.memory = 5'(memory);
            merge.slot = 2'(slot);
            merge.address = 9'(record.address[slot]);
            figures.merges.push_back(merge);
          end
        end
      end
    end
    figures.block_words = figures.bits == 0 ? 0 : 1 + (figures.bits + 31) / 32;
    if (figures.block_words > 511) figures.block_words = 511;
    return figures;
  endfunction

  function automatic void check_analysis(figures_t figures, int unsigned array_end, string what);
    expect_equal(fuse_regs_analyze[0][11:0], figures.repair_count, {what, " memories to repair"});
    expect_equal(fuse_regs_analyze[0][23:12], figures.unrepairable_count, {
                 what, " unrepairable memories"});
    expect_equal(fuse_regs_analyze[0][30:24], figures.skipped, {what, " skipped nodes"});
    expect_equal(fuse_regs_analyze[1], figures.bits, {what, " record bits"});
    expect_equal(fuse_regs_analyze[2][8:0], figures.block_words, {what, " block words"});
    expect_equal(fuse_regs_analyze[2][24:16], ArrayWords - array_end, {what, " free words"});
    expect_equal(fuse_regs_status[StatusNodeError], figures.skipped != 0, {what, " node_error"});
  endfunction

  // a node state with a given number of memories to repair, none off
  function automatic void some_repairs(int unsigned count, bit last_memory = 0);
    clear_nodes();
    if (last_memory) begin
      store_address[NODE_COUNT-1][Memories-1][3] = 9'($urandom_range(0, 255));
      store_pending[NODE_COUNT-1][Memories-1][3] = 1;
    end
    for (int unsigned index = 0; index < count; index++) begin
      int unsigned node = $urandom_range(0, NODE_COUNT - 1);
      int unsigned memory = $urandom_range(0, Memories - 1);
      for (int unsigned slot = 0; slot < slot_total; slot++) begin
        if ($urandom_range(0, 1) == 0) begin
          store_address[node][memory][slot] = 9'($urandom_range(0, slot < 2 ? 511 : 255));
          store_pending[node][memory][slot] = 1;
        end
      end
      store_pending[node][memory][0] = 1;
    end
  endfunction

  function automatic int unsigned ones(word_queue_t words);
    int unsigned count = 0;
    foreach (words[index]) count += $countones(words[index]);
    return count;
  endfunction

  task automatic run_analyze_burn(int unsigned off_nodes, int unsigned percent, string what);
    figures_t    figures;
    word_queue_t block;
    int unsigned base;
    int unsigned image   [ArrayWords];
    walk_t       walk;
    clear_array();
    reset_dut(0);
    wait_quiet(5000, {what, " boot"});
    random_nodes(off_nodes, percent);
    figures = analyze_nodes();

    command_write(CTRL_REPAIR_ANALYZE);
    wait_quiet(200000, {what, " analyze"});
    check_analysis(figures, 0, {what, " analyze"});
    expect_equal(ring_count, (NODE_COUNT * Memories * 4), {what, " analyze reads"});

    if (off_nodes != 0 || figures.block_words > ArrayWords) return;
    regs_fuse_pulse <= 16'($urandom_range(0, 3));
    merge_log.delete();
    ring_count = 0;
    base = fuse_regs_status[8:0];
    command_write(CTRL_REPAIR_BURN);
    wait_quiet(2000000, {what, " burn"});
    block = build_block(figures.records, 1);
    if (figures.records.size() == 0) block.delete();
    expect_equal(fuse_regs_status[StatusBurnDone], 1, {what, " burn_done"});
    expect_equal(fuse_regs_status[StatusBurnError], 0, {what, " burn_error"});
    expect_equal(fuse_regs_status[8:0], base + block.size(), {what, " end after burn"});
    foreach (block[index]) begin
      expect_equal(fuse_array[base+index], block[index], $sformatf("%s word %0d", what, index));
    end
    expect_equal(pulse_count, ones(block), {what, " pulses"});
    $display("%s %s: %0d records, %0d block words, %0d pulses, %0d skipped nodes", NAME, what,
             figures.records.size(), block.size(), pulse_count, figures.skipped);
    check_merges(figures.merges, {what, " burn"});
    expect_equal(remove_count, figures.records.size(), {what, " store removals"});
    for (int unsigned node = 0; node < node_total; node++) begin
      for (int unsigned memory = 0; memory < memory_total; memory++) begin
        for (int unsigned slot = 0; slot < slot_total; slot++) begin
          if (!unrepairable[node][memory] && store_pending[node][memory][slot]) begin
            fail($sformatf("%s node %0d memory %0d slot %0d still pending", what, node, memory, slot
                 ));
          end
        end
      end
    end

    // a reload finds the same fused slots
    image = fuse_array;
    walk  = walk_image(image, NODE_COUNT);
    merge_log.delete();
    command_write(CTRL_LOAD_FUSE);
    wait_quiet(20000, {what, " reload"});
    expect_equal(clear_count, 1, {what, " fused slot clear"});
    check_merges(walk.merges, {what, " reload"});
    check_load_status(walk, {what, " reload"});
  endtask

  // a burn on the current array, checked word by word against the analysis
  task automatic burn_and_check(int unsigned count, int unsigned base, string what,
                                bit last_memory = 0);
    figures_t    figures;
    word_queue_t block;
    some_repairs(count, last_memory);
    figures = analyze_nodes();
    block   = build_block(figures.records, 1);
    if (base + block.size() > ArrayWords) begin
      fail($sformatf("%s: a block of %0d words does not fit at %0d", what, block.size(), base));
      return;
    end
    merge_log.delete();
    error_count = 0;
    regs_fuse_pulse <= 16'($urandom_range(1, 3));
    command_write(CTRL_REPAIR_BURN);
    wait_quiet(2000000, what);
    expect_equal(fuse_regs_status[StatusBurnDone], 1, {what, " burn_done"});
    expect_equal(fuse_regs_status[StatusBurnError], 0, {what, " burn_error"});
    expect_equal(fuse_regs_status[StatusHeaderError], 0, {what, " header_error"});
    expect_equal(fuse_regs_status[8:0], base + block.size(), {what, " end"});
    expect_equal(error_count, 0, {what, " error events"});
    foreach (block[index]) begin
      expect_equal(fuse_array[base+index], block[index], $sformatf("%s word %0d", what, index));
    end
    check_merges(figures.merges, what);
  endtask

  // a reload of the whole array against the model walk
  task automatic reload_and_check(string what);
    walk_t walk = walk_image(fuse_array, NODE_COUNT);
    merge_log.delete();
    read_log.delete();
    command_write(CTRL_LOAD_FUSE);
    wait_quiet(20000, what);
    check_merges(walk.merges, what);
    check_load_status(walk, what);
    check_reads(walk, what);
  endtask

  typedef enum {
    STUCK_RECORD,
    STUCK_HEADER,
    STUCK_DONE
  } stuck_place_e;

  // a bit that never blows leaves the block without its done bit
  task automatic run_stuck_burn(stuck_place_e stuck_place);
    figures_t    figures;
    word_queue_t block;
    word_queue_t first;
    record_t     records                   [$];
    int unsigned base;
    int unsigned stuck_word;
    int unsigned stuck_bit;
    int unsigned expected_end;
    walk_t       walk;
    string       what = stuck_place.name();
    clear_array();
    records.push_back(random_record(NODE_COUNT));
    first = build_block(records, 1);
    place(0, first);
    reset_dut(0);
    wait_quiet(5000, {what, " boot"});
    some_repairs(6);
    figures = analyze_nodes();
    block = build_block(figures.records, 1);
    base = fuse_regs_status[8:0];
    expect_equal(base, first.size(), {what, " end before burn"});
    stuck_word = stuck_place == STUCK_RECORD ? $urandom_range(1, block.size() - 1) : 0;
    while (block[stuck_word] == 0) stuck_word = $urandom_range(1, block.size() - 1);
    if (stuck_place == STUCK_DONE) stuck_bit = 31;
    else do stuck_bit = $urandom_range(0, 30); while (!block[stuck_word][stuck_bit]);
    fuse_stuck[base+stuck_word] = 32'(1) << stuck_bit;
    regs_fuse_pulse <= 16'd1;
    merge_log.delete();
    error_count = 0;
    command_write(CTRL_REPAIR_BURN);
    wait_quiet(2000000, {what, " burn"});

    // a header with a bit missing spans one word, because no record word was programmed
    expected_end = stuck_place == STUCK_HEADER ? base + 1 : base + block.size();
    expect_equal(fuse_regs_status[StatusBurnError], 1, {what, " burn_error"});
    expect_equal(fuse_regs_status[StatusBurnDone], 0, {what, " burn_done"});
    expect_equal(fuse_regs_status[StatusHeaderError], 0, {what, " header_error"});
    expect_equal(fuse_array[base][31], 0, {what, " done bit"});
    expect_equal(fuse_regs_status[8:0], expected_end, {what, " end"});
    expect_equal(merge_log.size(), 0, {what, " merges"});
    expect_equal(error_count, 1, {what, " error events"});
    for (
        int unsigned index = stuck_place == STUCK_DONE ? base + block.size() : base + stuck_word + 1;
        index < ArrayWords;
        index++
    ) begin
      expect_equal(fuse_array[index], 0, {what, " words after the mismatch"});
    end

    // the loader skips the block without done
    walk = walk_image(fuse_array, NODE_COUNT);
    expect_equal(walk.merges.size(), $countones(records[0].mask), {what, " walk merges"});
    expect_equal(walk.array_end, expected_end, {what, " walk end"});
    reload_and_check({what, " reload"});

    // the next burn starts where the load ended
    burn_and_check(4, expected_end, {what, " next burn"});
    reload_and_check({what, " last reload"});
  endtask

  // the record of the last memory of the last node comes in with the flush of the packer
  task automatic run_last_memory();
    clear_array();
    reset_dut(0);
    wait_quiet(5000, "last memory boot");
    for (int unsigned round = 0; round < 6; round++) begin
      string what = $sformatf("last memory %0d", round);
      burn_and_check($urandom_range(1, 5), fuse_regs_status[8:0], what, 1);
      expect_equal(
          merge_log.size() != 0 &&
                   merge_log[merge_log.size()-1].node == 6'(NODE_COUNT - 1) &&
                   merge_log[merge_log.size()-1].memory == 5'(Memories - 1),
          1, {what, " last merge on the last memory"});
    end
    reload_and_check("last memory reload");
  endtask

  // where in a burn the core reset came
  typedef enum int unsigned {
    CUT_HEADER_CLEAR,
    CUT_HEADER_PARTIAL,
    CUT_RECORDS,
    CUT_DONE_BIT,
    CUT_MERGES,
    CUT_AFTER
  } cut_phase_e;

  int unsigned cut_phases[CUT_AFTER+1];

  // A core reset at a random point of a burn. The load after it must skip what the burn left,
  // and a further burn must start at the first word that the load did not walk over.
  task automatic run_reset_burn(int unsigned round);
    figures_t    figures;
    word_queue_t block;
    walk_t       walk;
    walk_t       start;
    int unsigned base;
    int unsigned header;
    int unsigned header_open;
    int unsigned expected_end;
    int unsigned pulses_before;
    int unsigned waited;
    int unsigned pulse_width;
    int unsigned header_ones;
    int unsigned pick;
    cut_phase_e  phase;
    string       what = $sformatf("reset burn %0d", round);

    // the array fills up over the rounds, blocks and cut headers alike
    start = walk_image(fuse_array, NODE_COUNT);
    if (start.array_end > 200 || start.header_error) clear_array();
    reset_dut($urandom_range(0, 2) == 0 ? 12 : 0);
    wait_quiet(20000, {what, " boot"});
    walk = walk_image(fuse_array, NODE_COUNT);
    check_merges(walk.merges, {what, " boot"});
    check_load_status(walk, {what, " boot"});
    base = walk.array_end;

    some_repairs($urandom_range(1, 10));
    figures = analyze_nodes();
    block = build_block(figures.records, 1);
    header_open = block[0] & 32'h7FFF_FFFF;
    pulse_width = $urandom_range(1, 6);
    regs_fuse_pulse <= 16'(pulse_width);
    pulses_before = pulse_count;
    command_write(CTRL_REPAIR_BURN);

    // cut in the header, the records, around the done bit or in the merges
    waited = 0;
    header_ones = $countones(header_open);
    pick = $urandom_range(0, 4);
    if (pick < 4) begin
      int unsigned stop_at;
      int unsigned delay;
      unique case (pick)
        0: begin
          stop_at = $urandom_range(0, header_ones - 1);
          delay   = $urandom_range(0, pulse_width + 1);
        end
        1, 2: begin
          stop_at = $urandom_range(header_ones, ones(block) - 1);
          delay   = $urandom_range(0, pulse_width + 14);
        end
        default: begin
          stop_at = ones(block) - 1;
          delay   = $urandom_range(0, pulse_width + 40);
        end
      endcase
      while (pulse_count - pulses_before < stop_at && waited < 1000000) begin
        @(posedge clk);
        waited++;
      end
      if (pick == 0) begin
        while (!fuse_program_en && waited < 1000000) begin
          @(posedge clk);
          waited++;
        end
      end
      repeat (delay) @(posedge clk);
    end else begin
      while (!fuse_array[base][31] && waited < 1000000) begin
        @(posedge clk);
        waited++;
      end
      repeat ($urandom_range(0, 6 * RingLatency)) @(posedge clk);
    end
    if (waited >= 1000000) fail({what, " never reached its cut"});
    phase = CUT_AFTER;
    if (fuse_regs_status[StatusBusy]) begin
      if (fuse_array[base][31]) phase = CUT_MERGES;
      else if (fuse_array[base] == header_open) begin
        phase = pulse_count - pulses_before >= ones(block) - 1 ? CUT_DONE_BIT : CUT_RECORDS;
      end else if (fuse_array[base] == 0) phase = CUT_HEADER_CLEAR;
      else phase = CUT_HEADER_PARTIAL;
    end
    reset_dut(0);
    command_write(CTRL_LOAD_BIRA);
    cut_phases[phase]++;

    // what the load must find, whatever the cut left of the header
    header = fuse_array[base];
    if (header == 0) expected_end = base;
    else if (header == block[0] || header == header_open) begin
      expected_end = base + block.size();
    end else begin
      expected_end = base + 1;
      expect_equal(header_kind(header, base), HEADER_PARTIAL, {what, " cut header kind"});
    end
    walk = walk_image(fuse_array, NODE_COUNT);
    expect_equal(walk.header_error, 0, {what, " header error in the model"});
    expect_equal(walk.array_end, expected_end, {what, " model end"});
    wait_quiet(20000, {what, " load"});
    check_merges(walk.merges, {what, " load"});
    check_load_status(walk, {what, " load"});
    expect_equal(done_commands.size(), 2, {what, " commands"});
    if (done_commands.size() == 2) begin
      expect_equal(done_commands[0], CTRL_LOAD_FUSE, {what, " boot load first"});
      expect_equal(done_commands[1], CTRL_LOAD_BIRA, {what, " command after reset"});
    end
    expect_equal(soft_count, 1, {what, " soft repair after reset"});

    // nothing behind the cut was programmed
    for (int unsigned index = base + block.size(); index < ArrayWords; index++) begin
      expect_equal(fuse_array[index], 0, $sformatf("%s word %0d behind the block", what, index));
    end

    // a further burn and a reload
    burn_and_check($urandom_range(1, 6), expected_end, {what, " next burn"});
    reload_and_check({what, " reload"});
  endtask

  // a partition powers off while analyze reads its node
  task automatic run_power_off(bit burn, int unsigned round);
    figures_t    planned;
    figures_t    figures;
    word_queue_t block;
    int unsigned base;
    string       what = $sformatf("power off %0d", round);
    clear_array();
    reset_dut(0);
    wait_quiet(5000, {what, " boot"});
    do begin
      random_nodes(0, burn ? 3 : 20);
      planned = analyze_nodes();
    end while (planned.records.size() < 2 || planned.records[0].memory == Memories - 1);
    off_node = planned.records[0].node;
    off_memory = planned.records[0].memory + 1;
    node_off[off_node] = 1;
    figures = analyze_nodes();
    node_off[off_node] = 0;
    off_armed = 1;
    ring_count = 0;
    merge_log.delete();
    regs_fuse_pulse <= 16'd1;
    base = fuse_regs_status[8:0];
    command_write(burn ? CTRL_REPAIR_BURN : CTRL_REPAIR_ANALYZE);
    wait_quiet(2000000, what);
    expect_equal(off_armed, 0, {what, " node switched off"});
    expect_equal(figures.skipped, 1, {what, " skipped"});
    check_analysis(figures, base, what);
    if (burn) begin
      block = build_block(figures.records, 1);
      expect_equal(fuse_regs_status[8:0], base + block.size(), {what, " end after burn"});
      foreach (block[index]) begin
        expect_equal(fuse_array[base+index], block[index], $sformatf("%s word %0d", what, index));
      end
      check_merges(figures.merges, {what, " burn"});
    end
  endtask

  // a block that does not fit is refused
  task automatic run_no_space();
    word_queue_t filler;
    record_t     none    [$];
    figures_t    figures;
    int unsigned pulses;
    clear_array();
    filler.push_back(block_header(250, 1));
    for (int unsigned index = 0; index < 250; index++) filler.push_back(0);
    place(0, filler);
    reset_dut(0);
    wait_quiet(10000, "no_space boot");
    expect_equal(fuse_regs_status[8:0], 251, "no_space end");
    some_repairs(20);
    figures = analyze_nodes();
    pulses = pulse_count;
    error_count = 0;
    command_write(CTRL_REPAIR_BURN);
    wait_quiet(200000, "no_space burn");
    check_analysis(figures, 251, "no_space");
    expect_equal(fuse_regs_status[StatusNoSpace], 1, "no_space flag");
    expect_equal(fuse_regs_status[StatusBurnDone], 0, "no_space burn_done");
    expect_equal(fuse_regs_status[8:0], 251, "no_space end after");
    expect_equal(pulse_count, pulses, "no_space pulses");
    expect_equal(error_count, 1, "no_space error events");
  endtask

  // a header that cannot be walked past, burns refused until a clean load
  task automatic run_bad_header();
    record_t     records[$];
    word_queue_t first;
    walk_t       walk;
    int unsigned bad;
    clear_array();
    for (int unsigned index = 0; index < 3; index++) records.push_back(random_record(NODE_COUNT));
    first = build_block(records, 1);
    place(0, first);
    bad = first.size();
    fuse_array[bad] = block_header(2, 1) ^ 32'h0000_0100;
    fuse_array[bad+1] = 32'h1234_5678;
    walk = walk_image(fuse_array, NODE_COUNT);
    expect_equal(walk.header_error, 1, "bad header walk");
    reset_dut(0);
    wait_quiet(5000, "bad header boot");
    check_merges(walk.merges, "bad header");
    check_load_status(walk, "bad header");
    expect_equal(fuse_regs_status[8:0], bad, "bad header end");

    some_repairs(3);
    error_count = 0;
    regs_fuse_pulse <= 16'd1;
    command_write(CTRL_REPAIR_BURN);
    wait_quiet(200000, "refused burn");
    expect_equal(pulse_count, 0, "refused burn pulses");
    expect_equal(fuse_regs_status[StatusBurnDone], 0, "refused burn_done");
    expect_equal(error_count, 1, "refused burn error events");

    fuse_array[bad]   = 0;
    fuse_array[bad+1] = 0;
    command_write(CTRL_LOAD_FUSE);
    wait_quiet(20000, "clean reload");
    expect_equal(fuse_regs_status[StatusHeaderError], 0, "header_error after clean load");
    regs_fuse_pulse <= 16'd257;
    command_write(CTRL_REPAIR_BURN);
    wait_quiet(2000000, "burn after clean load");
    expect_equal(fuse_regs_status[StatusBurnDone], 1, "burn_done after clean load");
    expect_equal(fuse_array[bad][31], 1, "done bit after clean load");
  endtask

  // a record with bad parity stops the merges, the walk finds the end
  task automatic run_parity();
    record_t     records[$];
    record_t     later  [$];
    word_queue_t first;
    word_queue_t second;
    walk_t       walk;
    clear_array();
    for (int unsigned index = 0; index < 4; index++) records.push_back(random_record(NODE_COUNT));
    for (int unsigned index = 0; index < 2; index++) later.push_back(random_record(NODE_COUNT));
    first  = build_block(records, 1, 2);
    second = build_block(later, 1);
    place(0, first);
    place(first.size(), second);
    walk = walk_image(fuse_array, NODE_COUNT);
    expect_equal(walk.load_error, 1, "parity walk");
    reset_dut(0);
    wait_quiet(5000, "parity boot");
    check_merges(walk.merges, "parity");
    check_load_status(walk, "parity");
    check_reads(walk, "parity");
    expect_equal(fuse_regs_status[8:0], first.size() + second.size(), "parity end");
  endtask

  // queue order, overflow and undefined commands
  task automatic run_queue();
    int unsigned order  [$];
    int unsigned waited;
    clear_array();
    reset_dut(0);
    expect_equal(fuse_sched_hold, 1, "hold during the boot load");
    wait_quiet(5000, "queue boot");
    expect_equal(fuse_sched_hold, 0, "hold after the boot load");
    sched_fuse_active <= 1'b1;
    @(posedge clk);
    done_count = 0;
    done_commands.delete();
    error_count = 0;

    ingress_fuse_command <= '{valid: 1'b1, undefined: 1'b0, command: CTRL_LOAD_BIRA};
    regs_fuse_command <= '{valid: 1'b1, code: 4'(CTRL_REPAIR_ANALYZE)};
    @(posedge clk);
    ingress_fuse_command <= '0;
    regs_fuse_command <= '0;
    command_write(CTRL_LOAD_FUSE);
    @(posedge clk);
    expect_equal(fuse_regs_status[20:18], 3, "queue level");

    // the packet takes the last place and the write overflows
    ingress_fuse_command <= '{valid: 1'b1, undefined: 1'b0, command: CTRL_LOAD_BIRA};
    regs_fuse_command <= '{valid: 1'b1, code: 4'(CTRL_REPAIR_ANALYZE)};
    @(posedge clk);
    ingress_fuse_command <= '0;
    regs_fuse_command <= '0;
    command_packet(CTRL_REPAIR_BURN, 0);
    repeat (3) @(posedge clk);
    expect_equal(fuse_regs_overflow, 2, "queue overflows");
    expect_equal(fuse_regs_status[20:18], 4, "queue level when full");
    expect_equal(fuse_sched_hold, 1, "hold while queued");
    expect_equal(fuse_regs_status[StatusBusy], 0, "nothing starts while a session runs");
    expect_equal(error_count, 2, "overflow error events");

    // undefined codes, zero and five are not counted
    ingress_fuse_command <= '{valid: 1'b1, undefined: 1'b1, command: enf_ctrl_cmd_e'(4'd9)};
    regs_fuse_command <= '{valid: 1'b1, code: 4'd12};
    @(posedge clk);
    ingress_fuse_command <= '0;
    regs_fuse_command <= '0;
    command_write(0);
    command_write(CTRL_CLEAR_ERRORS);
    command_write(15);
    command_packet(CTRL_REPAIR_ANALYZE, 1);
    repeat (3) @(posedge clk);
    expect_equal(fuse_regs_undefined, 4, "undefined commands");
    expect_equal(fuse_regs_overflow, 2, "overflows after undefined");
    expect_equal(error_count, 5, "undefined error events");

    repeat (20) @(posedge clk);
    expect_equal(fuse_regs_status[StatusBusy], 0, "still held");
    // the first waiting command starts nine cycles after the last cycle with a grant
    sched_fuse_active <= 1'b0;
    first_start_cycle = 0;
    waited = 0;
    while (first_start_cycle == 0 && waited < 100) begin
      @(posedge clk);
      waited++;
    end
    expect_equal(first_start_cycle - last_grant_cycle, 9, "start after the last grant");
    wait_quiet(400000, "queued commands");
    order = '{CTRL_LOAD_BIRA, CTRL_REPAIR_ANALYZE, CTRL_LOAD_FUSE, CTRL_LOAD_BIRA};
    expect_equal(done_commands.size(), 4, "commands run");
    foreach (order[index]) begin
      if (index < done_commands.size()) begin
        expect_equal(done_commands[index], order[index], $sformatf("command %0d", index));
      end
    end
    expect_equal(fuse_regs_status[20:18], 0, "queue level after");
  endtask

  // soft repair of every node
  task automatic run_soft();
    int unsigned left = 0;
    clear_array();
    reset_dut(0);
    wait_quiet(5000, "soft boot");
    some_repairs(10);
    error_count = 0;
    command_packet(CTRL_LOAD_BIRA, 0);
    wait_quiet(2000, "soft");
    for (int unsigned node = 0; node < node_total; node++) begin
      for (int unsigned memory = 0; memory < memory_total; memory++) begin
        for (int unsigned slot = 0; slot < slot_total; slot++) begin
          left += int'(store_pending[node][memory][slot]);
        end
      end
    end
    if (ENABLE_BIRA) begin
      expect_equal(soft_count, 1, "soft broadcasts");
      expect_equal(error_count, 0, "soft error events");
      expect_equal(left, 0, "pending slots after soft repair");
    end else begin
      expect_equal(ring_count, 0, "no soft repair without bira");
      expect_equal(error_count, 1, "bira_absent error event");
      expect_equal(fuse_regs_status[StatusBiraAbsent], 1, "bira_absent");
    end
    node_off[0] = 1;
    command_write(CTRL_LOAD_BIRA);
    wait_quiet(2000, "soft with a node off");
    if (ENABLE_BIRA) begin
      expect_equal(fuse_regs_status[StatusNodeError], 1, "soft node_error");
    end
  endtask

  // analyze and burn finish at once without bira
  task automatic run_no_bira();
    clear_array();
    reset_dut(0);
    wait_quiet(5000, "no bira boot");
    some_repairs(5);
    error_count = 0;
    done_count  = 0;
    command_write(CTRL_REPAIR_ANALYZE);
    command_write(CTRL_REPAIR_BURN);
    wait_quiet(100, "no bira commands");
    expect_equal(done_count, 2, "no bira done events");
    expect_equal(error_count, 2, "no bira error events");
    expect_equal(ring_count, 0, "no bira ring accesses");
    expect_equal(pulse_count, 0, "no bira pulses");
    expect_equal(fuse_regs_status[StatusBiraAbsent], 1, "bira_absent");
    expect_equal(fuse_regs_analyze[0], 0, "no bira analyze");
  endtask

  // commands queued behind the boot load and behind each other, and a run-time load on its own
  task automatic run_back_to_back();
    record_t     records[$];
    walk_t       walk;
    int unsigned order  [$];
    string       what;

    // analyze behind the boot load
    clear_array();
    for (int unsigned index = 0; index < 8; index++) records.push_back(random_record(NODE_COUNT));
    place(0, build_block(records, 1));
    walk = walk_image(fuse_array, NODE_COUNT);
    busy_trace.delete();
    busy_watch = 1;
    reset_dut(12);
    command_write(CTRL_REPAIR_ANALYZE);
    expect_equal(fuse_regs_status[StatusBusy], 1, "boot load still running behind a command");
    wait_quiet(50000, "analyze behind the boot load");
    busy_watch = 0;
    check_busy_runs(2, "analyze behind the boot load");
    check_load_cycles(release_cycle, walk.merges.size(), "boot load with a command queued");
    expect_equal(done_commands.size(), 2, "commands behind the boot load");

    // analyze behind analyze, burn behind analyze and load behind burn
    some_repairs(4);
    regs_fuse_pulse   <= 16'd1;
    sched_fuse_active <= 1'b1;
    @(posedge clk);
    done_commands.delete();
    order = '{CTRL_REPAIR_ANALYZE, CTRL_REPAIR_ANALYZE, CTRL_REPAIR_BURN, CTRL_LOAD_FUSE};
    // register writes are at least two cycles apart
    foreach (order[index]) begin
      command_write(order[index]);
      @(posedge clk);
    end
    expect_equal(fuse_regs_status[20:18], order.size(), "commands waiting back to back");
    busy_trace.delete();
    busy_watch = 1;
    sched_fuse_active <= 1'b0;
    wait_quiet(2000000, "commands back to back");
    busy_watch = 0;
    check_busy_runs(order.size(), "commands back to back");
    expect_equal(done_commands.size(), order.size(), "commands back to back done");
    foreach (order[index]) begin
      if (index < done_commands.size()) begin
        expect_equal(done_commands[index], order[index], $sformatf("back to back command %0d", index
                     ));
      end
    end

    // a run-time load that waits behind no command starts nine cycles after the last grant
    for (int unsigned round = 0; round < 3; round++) begin
      what = $sformatf("run-time load %0d", round);
      fuse_latency = round == 0 ? 12 : 0;
      walk = walk_image(fuse_array, NODE_COUNT);
      sched_fuse_active <= 1'b1;
      @(posedge clk);
      command_write(CTRL_LOAD_FUSE);
      repeat ($urandom_range(1, 20)) @(posedge clk);
      merge_answer_cycle = 0;
      read_answer_cycle = 0;
      load_done_cycle = 0;
      sched_fuse_active <= 1'b0;
      wait_quiet(20000, what);
      check_load_status(walk, what);
      expect_equal(walk.merges.size() != 0, 1, {what, " has merges"});
      check_load_cycles(last_grant_cycle + 9, walk.merges.size(), what);
      expect_equal(first_start_cycle - last_grant_cycle, 9, {what, " busy after the last grant"});
    end
    fuse_latency = 0;
  endtask

  string       test_name;
  int unsigned images;
  int unsigned cut_rounds;
  int unsigned shape_rounds;

  initial begin
    errors = 0;
    boot_merges = 0;
    mid_load_resets = 0;
    boot_load_errors = 0;
    boot_header_errors = 0;
    finished = 0;
    node_total = NODE_COUNT;
    memory_total = Memories;
    slot_total = Slots;
    cycle = 0;
    released = 0;
    rst_n = 1'b0;
    regs_fuse_pulse = 16'd1;
    ingress_fuse_command = '0;
    regs_fuse_command = '0;
    sched_fuse_active = 1'b0;
    clear_array();
    if (!$value$plusargs("test=%s", test_name)) test_name = "all";
    if (!$value$plusargs("images=%d", images)) images = 40;
    if (!$value$plusargs("cuts=%d", cut_rounds)) cut_rounds = images / 2;
    if (!$value$plusargs("rounds=%d", shape_rounds)) shape_rounds = 4;

    if (ENABLE_BIRA && (test_name == "all" || test_name == "target4")) begin
      run_target4();
    end
    if (test_name == "reads") begin
      run_read_shapes(shape_rounds);
    end
    if (test_name == "all") begin
      for (int unsigned image = 0; image < images; image++) begin
        run_boot_load($urandom_range(0, 3) == 0 ? 12 : 0, ENABLE_BIRA ? NODE_COUNT : 64, $sformatf(
                      "image %0d", image));
      end
      $display(
          "%s boot loads: %0d images, %0d merges, %0d with load_error, %0d with header_error, %0d reset mid-load",
          NAME, images, boot_merges, boot_load_errors, boot_header_errors, mid_load_resets);
      run_parity();
      run_queue();
      run_back_to_back();
      run_soft();
      if (ENABLE_BIRA) begin
        run_bad_header();
        run_analyze_burn(0, 50, "analyze");
        run_analyze_burn(0, 2, "burn");
        run_analyze_burn(0, 1, "burn again");
        run_analyze_burn(0, 0, "burn nothing");
        run_analyze_burn(3, 5, "analyze with nodes off");
        run_stuck_burn(STUCK_RECORD);
        run_stuck_burn(STUCK_HEADER);
        run_stuck_burn(STUCK_DONE);
        run_no_space();
        run_last_memory();
        clear_array();
        for (int unsigned round = 0; round < cut_rounds; round++) run_reset_burn(round);
        $display(
            "%s burns cut by a reset: %0d header clear, %0d header partial, %0d records, %0d done bit, %0d merges, %0d after, %0d pulses cut, %0d of them blown",
            NAME, cut_phases[CUT_HEADER_CLEAR], cut_phases[CUT_HEADER_PARTIAL],
            cut_phases[CUT_RECORDS], cut_phases[CUT_DONE_BIT], cut_phases[CUT_MERGES],
            cut_phases[CUT_AFTER], cut_pulses, cut_blown);
        for (int unsigned round = 0; round < 4; round++) run_power_off(round[0], round);
      end else begin
        run_no_bira();
      end
    end
    $display("%s bench: %0d errors", NAME, errors);
    finished = 1;
  end

endmodule
