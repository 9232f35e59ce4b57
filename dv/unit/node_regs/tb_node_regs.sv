module tb_node_regs;
  import enf_pkg::*;
  import enf_dv_cfg_pkg::cfg_legal;

  localparam int unsigned NodeId = 5;
  localparam int unsigned HalfPeriod = 5;
  localparam int unsigned ReportLimit = 30;
  // a passing run takes about these cycles, the watchdog allows twice that
  localparam longint unsigned DirectedCycles = 4000;
  localparam longint unsigned RoundCycles = 1;

  // register map, from the node register table
  localparam logic [6:0] AddrInfo = 7'h00;
  localparam logic [6:0] AddrStatus = 7'h01;
  localparam logic [6:0] AddrIrqStatus = 7'h02;
  localparam logic [6:0] AddrIrqEnable = 7'h03;
  localparam logic [6:0] AddrUnrepairable = 7'h04;
  localparam logic [6:0] AddrRepairClear = 7'h05;
  localparam logic [6:0] AddrStage0 = 7'h08;
  localparam logic [6:0] AddrCommit = 7'h0B;
  localparam logic [6:0] AddrAction = 7'h0C;
  localparam logic [6:0] AddrStoreRemove = 7'h0D;
  localparam logic [6:0] AddrPage = 7'h10;
  localparam logic [6:0] AddrRepair = 7'h40;
  localparam int unsigned IrqConfigError = 4;
  localparam int unsigned IrqResultsLost = 8;
  localparam int unsigned IrqCommandError = 7;
  localparam logic [8:0] IrqMask = 9'h1FF;

  typedef struct packed {
    logic       enable;
    logic       fused;
    logic [8:0] address;
  } slot_t;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic node_power_on = 1'b1;
  logic regs_node_enable = 1'b1;
  enf_ring_word_t ring_in_word = '0;
  enf_ring_word_t ring_out_word;
  enf_ctrl_word_t ctrl_in_word = '0;
  enf_ctrl_word_t ctrl_out_word;
  logic [2:0] node_sched_request;
  logic node_regs_irq;
  logic [ChainCount-1:0] scan_si;
  logic scan_en;
  logic cg_en;
  enf_mem_req_t [MemPerNode-1:0] mem_req;
  enf_repair_reg_t [MemPerNode-1:0] mem_repair;

  int unsigned errors;
  int unsigned accesses;
  int unsigned checked_reads;
  longint unsigned cycle;
  longint unsigned watchdog_limit;

  // reference state
  bit powered;
  bit enabled;
  bit results_lost;
  logic [8:0] irq_status;
  logic [8:0] irq_enable;
  logic [2:0][31:0] stage;
  logic [2:0][31:0] committed;
  bit config_valid;
  bit config_error;
  slot_t [MemPerNode-1:0][RepairSlots-1:0] slots;
  int unsigned command_errors;
  logic [3:0] last_command_error;

  enf_node #(
      .ENABLE_COMPARE(1'b1),
      .ENABLE_BIRA   (1'b1)
  ) u_node (
      .clk               (clk),
      .rst_n             (rst_n),
      .node_id           (6'(NodeId)),
      .node_power_on     (node_power_on),
      .regs_node_enable  (regs_node_enable),
      .ring_in_word      (ring_in_word),
      .ring_out_word     (ring_out_word),
      .ctrl_in_word      (ctrl_in_word),
      .ctrl_out_word     (ctrl_out_word),
      .node_sched_request(node_sched_request),
      .sched_node_grant  (3'd0),
      .node_regs_irq     (node_regs_irq),
      .scan_si           (scan_si),
      .scan_so           ('0),
      .scan_en           (scan_en),
      .cg_en             (cg_en),
      .mem_req           (mem_req),
      .mem_rdata         ('0),
      .mem_desc          ('0),
      .mem_repair        (mem_repair)
  );

  always #(HalfPeriod) clk = ~clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > watchdog_limit) begin
      $display("TEST FAILED watchdog after %0d cycles", cycle);
      $finish;
    end
  end

  function automatic void fail(input string text);
    errors++;
    if (errors <= ReportLimit) begin
      $display("ERROR cycle=%0d %s", cycle, text);
    end
  endfunction

  function automatic logic [2:0][31:0] random_config();
    logic [2:0][31:0] words;
    int unsigned width = $urandom_range(1, 8);
    words[0] = {
      6'd0,
      2'($urandom_range(0, 3)),
      5'($urandom_range(0, 31)),
      5'($urandom_range(0, 31)),
      5'($urandom_range(0, 31)),
      4'(width),
      5'($urandom_range(0, 31))
    };
    words[1] = {
      2'd0, 7'($urandom_range(1, 64)), 7'($urandom_range(1, 64)), 16'($urandom_range(1, 2000))
    };
    words[2] = {16'($urandom), 5'($urandom_range(0, 31)), 3'($urandom_range(0, 5)), 8'($urandom)};
    if ($urandom_range(0, 7) == 0) begin
      words[$urandom_range(0, 1)][31] = 1'b1;
    end
    return words;
  endfunction

  // expected words
  function automatic bit repair_pending();
    foreach (slots[memory, slot]) begin
      if (slots[memory][slot].enable && !slots[memory][slot].fused) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic logic [31:0] status_word();
    return {
      8'hA5,
      2'd0,
      1'b0,
      repair_pending(),
      9'd0,
      config_error,
      config_valid,
      1'b0,
      results_lost,
      1'b1,
      6'(NodeId)
    };
  endfunction

  // repair word pair of a repair register
  function automatic logic [31:0] rows_word(input int unsigned memory);
    slot_t row0 = slots[memory][0];
    slot_t row1 = slots[memory][1];
    return {
      5'd0, row1.fused, row1.enable, row1.address, 5'd0, row0.fused, row0.enable, row0.address
    };
  endfunction

  function automatic logic [31:0] columns_word(input int unsigned memory);
    slot_t column0 = slots[memory][2];
    slot_t column1 = slots[memory][3];
    return {
      5'd0,
      column1.fused,
      column1.enable,
      1'b0,
      column1.address[7:0],
      5'd0,
      column0.fused,
      column0.enable,
      1'b0,
      column0.address[7:0]
    };
  endfunction

  function automatic logic [31:0] repair_word(input int unsigned index);
    return index % 2 == 0 ? rows_word(index / 2) : columns_word(index / 2);
  endfunction

  function automatic logic [31:0] unfused_mask();
    logic [31:0] mask = '0;
    foreach (slots[memory, slot]) begin
      if (slots[memory][slot].enable && !slots[memory][slot].fused) mask[memory] = 1'b1;
    end
    return mask;
  endfunction

  function automatic logic [31:0] unavailable_word();
    return {8'h5A, 16'd0, results_lost, 1'b0, 6'(NodeId)};
  endfunction

  function automatic bit available();
    return powered && enabled;
  endfunction

  function automatic logic [31:0] page_word(input int unsigned page, input int unsigned word);
    if (page >= 8 && page <= 11) return repair_word(16 * (page - 8) + word - 1);
    if (page == 7 && word == 4) return unfused_mask();
    if (page == 4 && word == 1) return {8'(command_errors), 3'd0, last_command_error, 9'd0};
    if (page != 0) return '0;
    unique case (word)
      1: return status_word();
      2, 3, 4: return committed[word-2];
      6: return {30'd0, powered, enabled};
      default: return '0;
    endcase
  endfunction

  // expected answer of one access, with the write applied to the reference state
  task automatic expect_access(input enf_ctrl_word_t word, output bit error,
                               output logic [31:0] data);
    bit is_write = word.op == CTRL_RING_WRITE || word.op == CTRL_RING_BCAST;
    bit in_partition;
    bit mapped = 1'b1;
    logic [6:0] addr = word.addr;
    data  = '0;
    error = 1'b0;
    if (word.op == CTRL_RING_MERGE) begin
      data = word.data;
      merge(word.addr, word.data);
      return;
    end
    in_partition = (addr >= 7'h08 && addr <= 7'h0D) || (addr >= 7'h10 && addr <= 7'h1F);
    if (addr == AddrInfo) data = {22'd0, results_lost, available(), enabled, powered, 6'(NodeId)};
    else if (addr == AddrStatus) data = available() ? status_word() : unavailable_word();
    else if (addr == AddrIrqStatus) data = 32'(irq_status);
    else if (addr == AddrIrqEnable) data = 32'(irq_enable);
    else if (addr == AddrUnrepairable || addr == AddrRepairClear) data = '0;
    else if (addr >= AddrStage0 && addr <= AddrStage0 + 2) data = stage[addr-AddrStage0];
    else if (addr >= AddrCommit && addr <= AddrStoreRemove) data = '0;
    else if (addr >= AddrPage && addr <= AddrPage + 15)
      data = page_word(word.data[3:0], addr - AddrPage + 1);
    else if (addr >= AddrRepair) data = repair_word(addr - AddrRepair);
    else mapped = 1'b0;
    error = !mapped || (in_partition && !powered);
    if (error) data = '0;
    if (word.op != CTRL_RING_READ) data = word.data;
    if (!is_write || error) return;

    // write effects
    if (addr == AddrInfo && word.data[9]) results_lost = 1'b0;
    if (addr == AddrIrqStatus) irq_status &= ~word.data[8:0];
    if (addr == AddrIrqEnable) irq_enable = word.data[8:0];
    if (addr >= AddrStage0 && addr <= AddrStage0 + 2) stage[addr-AddrStage0] = word.data;
    if (addr == AddrCommit && word.data[0]) commit_stage();
    if (addr == AddrRepairClear && word.data[0]) begin
      foreach (slots[memory, slot]) if (slots[memory][slot].fused) slots[memory][slot] = '0;
    end
    if (addr == AddrAction) action(word.data);
  endtask

  // repair actions, started one at a time
  function automatic void action(input logic [31:0] data);
    if (data[31:4] != 0 || data[3:0] >= 4) begin
      command_error(4'd6);
    end else if (data[3:0] == 2) begin
      foreach (slots[memory, slot]) begin
        if (slots[memory][slot].enable && !slots[memory][slot].fused) slots[memory][slot] = '0;
      end
    end
  endfunction

  function automatic void command_error(input logic [3:0] code);
    if (command_errors < 255) command_errors++;
    last_command_error = code;
    irq_status[IrqCommandError] = 1'b1;
  endfunction

  function automatic void merge(input logic [6:0] addr, input logic [31:0] data);
    int unsigned memory = addr[4:0];
    int unsigned slot = addr[6:5];
    slots[memory][slot].enable  = data[9];
    slots[memory][slot].fused   = data[10];
    slots[memory][slot].address = slot < 2 ? data[8:0] : {1'b0, data[7:0]};
  endfunction

  function automatic void commit_words(input logic [2:0][31:0] words);
    bit legal = cfg_legal(words[0], words[1], words[2]);
    if (!legal && !config_error) irq_status[IrqConfigError] = 1'b1;
    committed    = words;
    config_error = !legal;
    config_valid = legal && words[0][25:24] != 0;
  endfunction

  function automatic void commit_stage();
    commit_words(stage);
  endfunction

  // one control-ring word, driven after an edge and checked after the next
  task automatic access (input enf_ctrl_ring_op_e op, input int unsigned node,
                         input logic [6:0] addr, input logic [31:0] data,
                         output logic [31:0] read_data);
    enf_ctrl_word_t word;
    enf_ctrl_word_t expected;
    bit hit;
    bit error;
    logic [31:0] answer;
    word = '0;
    word.valid = 1'b1;
    word.requester = enf_ctrl_requester_e'($urandom_range(0, 1));
    word.op = op;
    word.node = 6'(node);
    word.addr = addr;
    word.data = data;
    word.error = $urandom_range(0, 5) == 0;
    word.response = word.error;
    hit = node == NodeId || op == CTRL_RING_BCAST;
    expected = word;
    if (hit) begin
      expect_access(word, error, answer);
      expected.response = 1'b1;
      expected.error = word.error || error;
      expected.data = answer;
    end
    ctrl_in_word = word;
    @(posedge clk);
    #1;
    ctrl_in_word = '0;
    accesses++;
    if (op == CTRL_RING_READ && hit) checked_reads++;
    if (ctrl_out_word !== expected) begin
      fail($sformatf(
           "op %0d node %0d addr %h data %h: seen %h, expected %h",
           op,
           node,
           addr,
           data,
           ctrl_out_word,
           expected
           ));
    end
    read_data = ctrl_out_word.data;
  endtask

  task automatic read(input logic [6:0] addr, input logic [31:0] data = '0);
    logic [31:0] ignored;
    access (CTRL_RING_READ, NodeId, addr, data, ignored);
  endtask

  task automatic write(input logic [6:0] addr, input logic [31:0] data);
    logic [31:0] ignored;
    access (CTRL_RING_WRITE, NodeId, addr, data, ignored);
  endtask

  task automatic idle(input int unsigned cycles);
    repeat (cycles) @(posedge clk);
    #1;
  endtask

  task automatic check_irq_line();
    if (node_regs_irq !== ((irq_status & irq_enable) != '0)) begin
      fail($sformatf("irq line %b, status %h enable %h", node_regs_irq, irq_status, irq_enable));
    end
  endtask

  task automatic reset_model();
    results_lost = 1'b0;
    irq_status = '0;
    irq_enable = '0;
    stage = '0;
    committed = '0;
    config_valid = 1'b0;
    config_error = 1'b0;
    slots = '0;
    command_errors = 0;
    last_command_error = '0;
  endtask

  task automatic power(input bit on);
    node_power_on = on;
    if (!on) begin
      if (!results_lost) irq_status[IrqResultsLost] = 1'b1;
      results_lost = 1'b1;
      stage = '0;
      committed = '0;
      config_valid = 1'b0;
      config_error = 1'b0;
      command_errors = 0;
      last_command_error = '0;
    end
    idle(12);
    powered = on;
  endtask

  // cfg packet on the data ring, its trailer in the cycle of the last call
  task automatic ring_word(input enf_kind_e kind, input logic [31:0] data, input bit ok);
    ring_in_word = '0;
    ring_in_word.valid = 1'b1;
    ring_in_word.kind = kind;
    ring_in_word.trailer_ok = ok;
    ring_in_word.data = data;
    @(posedge clk);
    #1;
    ring_in_word = '0;
  endtask

  task automatic directed();
    logic [31:0] ignored;
    logic [2:0][31:0] words;
    logic [6:0] unmapped[4] = '{7'h06, 7'h07, 7'h0E, 7'h0F};
    logic [31:0] actions[7] = '{32'h0, 32'h3, 32'h1, 32'h4, 32'h12, 32'hF, 32'h2};

    // always-on registers and the page of a quiet node
    read(AddrInfo);
    read(AddrStatus);
    read(AddrIrqStatus);
    write(AddrIrqEnable, 32'hFFFF_FFFF);
    read(AddrIrqEnable);
    read(AddrUnrepairable);
    read(AddrRepairClear);
    for (int unsigned page = 0; page < 16; page++) begin
      for (int unsigned word = 0; word < 16; word++) begin
        read(AddrPage + 7'(word), 32'(page) | ($urandom & 32'hFFFF_FFF0));
      end
    end
    for (int unsigned word = 0; word < 64; word++) begin
      read(AddrRepair + 7'(word));
    end

    // unmapped addresses and write-only registers
    foreach (unmapped[i]) read(unmapped[i]);
    for (int unsigned addr = 7'h20; addr < 7'h40; addr++) begin
      access (CTRL_RING_WRITE, NodeId, 7'(addr), $urandom, ignored);
      read(7'(addr));
    end
    read(AddrCommit);
    read(AddrAction);
    read(AddrStoreRemove);

    // read-only registers ignore writes
    write(AddrInfo, 32'hFFFF_FDFF);
    write(AddrStatus, 32'hFFFF_FFFF);
    write(AddrUnrepairable, 32'hFFFF_FFFF);
    write(AddrPage + 7'd1, 32'hFFFF_FFFF);
    write(AddrRepair + 7'd3, 32'hFFFF_FFFF);
    read(AddrInfo);
    read(AddrStatus);
    read(AddrRepair + 7'd3);

    // staged configurations, legal and refused
    for (int unsigned round = 0; round < 40; round++) begin
      words = random_config();
      for (int unsigned index = 0; index < 3; index++) write(AddrStage0 + 7'(index), words[index]);
      for (int unsigned index = 0; index < 3; index++) read(AddrStage0 + 7'(index));
      write(AddrCommit, 32'h1 | ($urandom & 32'hFFFF_FFFE));
      read(AddrStatus);
      for (int unsigned word = 0; word < 6; word++) read(AddrPage + 7'(word), 32'd0);
      if ($urandom_range(0, 3) == 0) write(AddrCommit, 32'h0);
      idle(3);
      read(AddrIrqStatus);
      check_irq_line();
      write(AddrIrqStatus, $urandom);
      read(AddrIrqStatus);
    end

    // a packet trailer and a commit write in one cycle, the packet wins
    words = random_config();
    for (int unsigned index = 0; index < 3; index++) write(AddrStage0 + 7'(index), words[index]);
    words = random_config();
    ring_word(KIND_HEADER, {OP_CFG, DEST_UNICAST, 6'(NodeId), 1'b0, 3'd0, 16'd3}, 1'b0);
    for (int unsigned index = 0; index < 3; index++) ring_word(KIND_PAYLOAD, words[index], 1'b0);
    ring_in_word = '{
        valid: 1'b1,
        kind: KIND_TRAILER,
        trailer_ok: 1'b1,
        source: SRC_TEST_PORT,
        data: 32'h1234_5678
    };
    write(AddrCommit, 32'h1);
    ring_in_word = '0;
    commit_words(words);
    idle(3);
    for (int unsigned word = 0; word < 6; word++) read(AddrPage + 7'(word), 32'd0);
    write(AddrCommit, 32'h1);
    for (int unsigned word = 0; word < 6; word++) read(AddrPage + 7'(word), 32'd0);

    // accesses to other nodes pass untouched
    for (int unsigned round = 0; round < 50; round++) begin
      int unsigned node = $urandom_range(0, 63);
      if (node == NodeId) node = 63 - NodeId;
      access (enf_ctrl_ring_op_e'($urandom_range(0, 3) == 2 ? 0 : $urandom_range(0, 3)), node,
              7'($urandom), $urandom, ignored);
    end

    // broadcast writes ignore the node number
    access (CTRL_RING_BCAST, 63, AddrIrqEnable, 32'h0000_0155, ignored);
    read(AddrIrqEnable);
    check_irq_line();

    // merges, fused clears and actions on the repair registers
    for (int unsigned round = 0; round < 300; round++) begin
      access (CTRL_RING_MERGE, NodeId, 7'($urandom), $urandom, ignored);
      if ($urandom_range(0, 3) == 0) read(AddrRepair + 7'($urandom_range(0, 63)));
      if ($urandom_range(0, 7) == 0) read(AddrStatus);
    end
    for (int unsigned word = 0; word < 64; word++) read(AddrRepair + 7'(word));
    for (int unsigned page = 7; page < 12; page++) begin
      for (int unsigned word = 0; word < 16; word++) read(AddrPage + 7'(word), 32'(page));
    end
    foreach (mem_repair[memory]) begin
      if (mem_repair[memory] !== {columns_word(
              memory
          ) [25], columns_word(
              memory
          ) [23:16], columns_word(
              memory
          ) [9], columns_word(
              memory
          ) [7:0], rows_word(
              memory
          ) [25:16], rows_word(
              memory
          ) [9:0]}) begin
        fail($sformatf("memory %0d repair port %h", memory, mem_repair[memory]));
      end
    end
    write(AddrRepairClear, 32'h1);
    for (int unsigned word = 0; word < 64; word++) read(AddrRepair + 7'(word));
    for (int unsigned round = 0; round < 40; round++) begin
      access (CTRL_RING_MERGE, NodeId, 7'($urandom), $urandom | 32'h200, ignored);
    end
    read(AddrStatus);
    foreach (actions[i]) begin
      write(AddrAction, actions[i]);
      idle(40);
      for (int unsigned word = 0; word < 64; word++) read(AddrRepair + 7'(word));
      read(AddrPage, 32'd4);
      read(AddrIrqStatus);
      check_irq_line();
      write(AddrIrqStatus, 32'(1 << IrqCommandError));
      read(AddrStatus);
    end

    // power off, the partition registers answer with the error bit
    power(1'b0);
    read(AddrInfo);
    read(AddrStatus);
    read(AddrIrqStatus);
    check_irq_line();
    for (int unsigned addr = 7'h08; addr < 7'h20; addr++) begin
      read(7'(addr));
      write(7'(addr), $urandom);
    end
    access (CTRL_RING_BCAST, 0, AddrStage0, $urandom, ignored);
    access (CTRL_RING_BCAST, 0, AddrIrqStatus, 32'h0, ignored);
    for (int unsigned word = 0; word < 64; word++) read(AddrRepair + 7'(word));

    // results_lost clears by its write-one
    write(AddrInfo, 32'h0000_0000);
    read(AddrInfo);
    write(AddrInfo, 32'h0000_0200);
    read(AddrInfo);
    write(AddrIrqStatus, 32'(1 << IrqResultsLost));
    read(AddrIrqStatus);
    check_irq_line();

    // power on again, the staged words start from zero
    power(1'b1);
    for (int unsigned index = 0; index < 3; index++) read(AddrStage0 + 7'(index));
    for (int unsigned word = 0; word < 6; word++) read(AddrPage + 7'(word), 32'd0);
    read(AddrInfo);

    // a disabled node answers every register
    regs_node_enable = 1'b0;
    enabled = 1'b0;
    idle(4);
    read(AddrInfo);
    read(AddrStatus);
    write(AddrStage0, 32'h0000_0021);
    read(AddrStage0);
    regs_node_enable = 1'b1;
    enabled = 1'b1;
    idle(4);
  endtask

  // back-to-back random accesses
  task automatic random_accesses(input int unsigned count);
    logic [31:0] ignored;
    logic [6:0] addr;
    logic [31:0] data;
    enf_ctrl_ring_op_e op;
    for (int unsigned index = 0; index < count; index++) begin
      unique case ($urandom_range(
          0, 9
      ))
        0: addr = AddrInfo;
        1: addr = AddrStatus;
        2: addr = AddrIrqEnable;
        3, 4: addr = AddrStage0 + 7'($urandom_range(0, 2));
        5: addr = AddrCommit;
        6: addr = AddrPage + 7'($urandom_range(0, 15));
        7: addr = AddrRepair + 7'($urandom_range(0, 63));
        8: addr = 7'($urandom_range(7'h20, 7'h3F));
        default: addr = AddrUnrepairable;
      endcase
      data = $urandom_range(0, 1) ? random_config() [$urandom_range(0, 2)] : $urandom;
      if (addr == AddrInfo) data[9] = 1'b0;
      if (addr >= AddrPage && addr < AddrPage + 16) data[3:0] = 4'($urandom_range(0, 1));
      op = $urandom_range(0, 1) ?
          CTRL_RING_READ : ($urandom_range(0, 3) == 0 ? CTRL_RING_BCAST : CTRL_RING_WRITE);
      access (op, $urandom_range(0, 5) == 0 ? 63 - NodeId : NodeId, addr, data, ignored);
    end
  endtask

  initial begin
    int unsigned rounds;
    if (!$value$plusargs("rounds=%d", rounds)) rounds = 2000;
    watchdog_limit = 2 * (DirectedCycles + longint'(rounds + 200) * RoundCycles);
    powered = 1'b1;
    enabled = 1'b1;
    reset_model();
    repeat (3) @(posedge clk);
    #1;
    rst_n = 1'b1;
    idle(10);

    directed();
    random_accesses(rounds);

    // a core reset clears the always-on state as well
    power(1'b0);
    rst_n = 1'b0;
    idle(2);
    rst_n = 1'b1;
    reset_model();
    power(1'b1);
    read(AddrInfo);
    read(AddrIrqEnable);
    read(AddrIrqStatus);
    random_accesses(200);

    $display("node registers: %0d accesses, %0d reads checked, %0d errors", accesses,
             checked_reads, errors);
    if (errors == 0 && checked_reads > 500) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED %0d errors", errors);
    end
    $finish;
  end

endmodule
