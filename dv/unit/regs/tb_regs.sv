module tb_regs;
  import enf_pkg::*;

  localparam int unsigned NodeCount = 8;
  localparam int unsigned HalfPeriod = 5;
  localparam int unsigned ReportLimit = 20;
  localparam int unsigned WindowBound = NodeCount + 8;
  // a passing run takes about these cycles, the watchdog allows twice that
  localparam longint unsigned DirectedCycles = 9000;
  localparam longint unsigned WindowCycles = 14;
  localparam int unsigned ModelRegCount = 128;
  localparam bit EnableCompare = 1'b1;
  localparam bit EnableBira = 1'b0;
  localparam bit EnableAxis = 1'b1;
  localparam int unsigned IdValue = 'h454E_0000 | (EnableAxis << 10) | (EnableBira << 9) |
      (EnableCompare << 8) | NodeCount;

  // block map as the specification gives it
  typedef enum int {
    ACCESS_RO,
    ACCESS_RW,
    ACCESS_WO,
    ACCESS_W1C
  } access_e;

  typedef struct {
    string           name;
    int unsigned     offset;
    access_e access;
    int unsigned     mask;
    int unsigned     reset;
  } reg_entry_t;

  logic clk;
  logic rst_n;
  logic ingress_released;
  logic apb_psel;
  logic apb_penable;
  logic apb_pwrite;
  logic [ApbAddrWidth-1:0] apb_paddr;
  logic [WordWidth-1:0] apb_pwdata;
  logic [3:0] apb_pstrb;
  logic [2:0] apb_pprot;
  logic [WordWidth-1:0] apb_prdata;
  logic apb_pready;
  logic apb_pslverr;
  logic irq;

  logic [CounterWidth-1:0] regs_ingress_release_time;
  logic [CounterWidth-1:0] regs_ingress_stall_limit;
  logic regs_ingress_lock_valid;
  enf_owner_e regs_ingress_lock_owner;
  logic regs_ingress_clear_errors;
  enf_owner_e ingress_regs_owner;
  enf_ingress_errors_t ingress_regs_errors;
  logic ingress_regs_error_event;
  logic [NodeCount-1:0] regs_node_enable;
  logic [NodeCount-1:0] node_regs_irq;
  enf_ctrl_req_t regs_ctrl_req;
  logic ctrl_regs_accept;
  enf_ctrl_resp_t ctrl_regs_resp;
  enf_ctrl_req_t fuse_ctrl_req;
  enf_ctrl_resp_t ctrl_fuse_resp;
  logic [BistCapWidth-1:0] regs_sched_cap;
  logic [WordWidth-1:0] sched_regs_status;
  logic sched_regs_idle;
  logic [CounterWidth-1:0] regs_fuse_pulse;
  enf_command_req_t regs_fuse_command;
  logic [WordWidth-1:0] fuse_regs_status;
  logic [CounterWidth-1:0] fuse_regs_load_cycles;
  logic [2:0][WordWidth-1:0] fuse_regs_analyze;
  logic [CounterWidth-1:0] fuse_regs_undefined;
  logic [CounterWidth-1:0] fuse_regs_overflow;
  logic fuse_regs_done;
  logic fuse_regs_error;
  enf_ctrl_word_t ring_word[NodeCount+1];

  reg_entry_t reg_map[$];
  logic [WordWidth-1:0] node_file[NodeCount][ModelRegCount];
  logic [WordWidth-1:0] fuse_expected[$];
  bit fuse_error_expected[$];
  bit fuse_traffic;
  bit fuse_last_cycle;
  int unsigned fuse_accesses;

  int unsigned errors;
  int unsigned transfers;
  int unsigned window_transfers;
  int unsigned longest_window;
  int unsigned clear_pulses;
  int unsigned command_pulses;
  int unsigned window_count;

  // the window opens with the ingress, as in the top
  enf_reset_sync #(
      .STAGES(IngressResetStages)
  ) u_ingress_reset_sync (
      .clk         (clk),
      .rst_n       (rst_n),
      .rst_sync_n  (),
      .rst_released(ingress_released)
  );

  enf_regs #(
      .NODE_COUNT    (NodeCount),
      .ENABLE_COMPARE(EnableCompare),
      .ENABLE_BIRA   (EnableBira),
      .ENABLE_AXIS   (EnableAxis)
  ) u_regs (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .rst_released             (rst_n),
      .ingress_released         (ingress_released),
      .apb_psel                 (apb_psel),
      .apb_penable              (apb_penable),
      .apb_pwrite               (apb_pwrite),
      .apb_paddr                (apb_paddr),
      .apb_pwdata               (apb_pwdata),
      .apb_pstrb                (apb_pstrb),
      .apb_pprot                (apb_pprot),
      .apb_prdata               (apb_prdata),
      .apb_pready               (apb_pready),
      .apb_pslverr              (apb_pslverr),
      .irq                      (irq),
      .regs_ingress_release_time(regs_ingress_release_time),
      .regs_ingress_stall_limit (regs_ingress_stall_limit),
      .regs_ingress_lock_valid  (regs_ingress_lock_valid),
      .regs_ingress_lock_owner  (regs_ingress_lock_owner),
      .regs_ingress_clear_errors(regs_ingress_clear_errors),
      .ingress_regs_owner       (ingress_regs_owner),
      .ingress_regs_errors      (ingress_regs_errors),
      .ingress_regs_error_event (ingress_regs_error_event),
      .regs_node_enable         (regs_node_enable),
      .node_regs_irq            (node_regs_irq),
      .regs_ctrl_req            (regs_ctrl_req),
      .ctrl_regs_accept         (ctrl_regs_accept),
      .ctrl_regs_resp           (ctrl_regs_resp),
      .regs_sched_cap           (regs_sched_cap),
      .sched_regs_status        (sched_regs_status),
      .sched_regs_idle          (sched_regs_idle),
      .regs_fuse_pulse          (regs_fuse_pulse),
      .regs_fuse_command        (regs_fuse_command),
      .fuse_regs_status         (fuse_regs_status),
      .fuse_regs_load_cycles    (fuse_regs_load_cycles),
      .fuse_regs_analyze        (fuse_regs_analyze),
      .fuse_regs_undefined      (fuse_regs_undefined),
      .fuse_regs_overflow       (fuse_regs_overflow),
      .fuse_regs_done           (fuse_regs_done),
      .fuse_regs_error          (fuse_regs_error)
  );

  enf_ctrl_master u_master (
      .clk             (clk),
      .rst_n           (rst_n),
      .fuse_ctrl_req   (fuse_ctrl_req),
      .ctrl_fuse_resp  (ctrl_fuse_resp),
      .regs_ctrl_req   (regs_ctrl_req),
      .ctrl_regs_accept(ctrl_regs_accept),
      .ctrl_regs_resp  (ctrl_regs_resp),
      .master_ring_word(ring_word[0]),
      .ring_master_word(ring_word[NodeCount])
  );

  initial begin
    clk = 1'b0;
    forever #(HalfPeriod) clk = ~clk;
  end

  function automatic void fail(string message);
    errors++;
    if (errors <= ReportLimit) begin
      $display("%0t: %s", $time, message);
    end
  endfunction

  // node register model: addresses from 0x60 up answer with an error, a read of 0x10 to 0x1f
  // returns the page that the access carries
  function automatic bit node_error(int unsigned address);
    return address >= 'h60;
  endfunction

  function automatic logic [WordWidth-1:0] node_read(int unsigned node, int unsigned address,
                                                     logic [WordWidth-1:0] access_data);
    if (address >= 'h10 && address < 'h20) begin
      return {8'hC0, 2'(0), 6'(node), 1'b0, 7'(address), 4'(0), access_data[3:0]};
    end
    return node_file[node][address];
  endfunction

  function automatic void node_reset();
    for (int unsigned node = 0; node < NodeCount; node++) begin
      for (int unsigned address = 0; address < ModelRegCount; address++) begin
        node_file[node][address] = {8'(node), 8'(address), 16'h5A00};
      end
    end
  endfunction

  // ring of stop models, one register each
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int unsigned node = 1; node <= NodeCount; node++) begin
        ring_word[node] <= '0;
      end
    end else begin
      for (int unsigned node = 0; node < NodeCount; node++) begin
        enf_ctrl_word_t word;
        word = ring_word[node];
        if (word.valid && (word.node == 6'(node) || word.op == CTRL_RING_BCAST)) begin
          word.response = 1'b1;
          word.error = word.error || node_error(word.addr);
          if (word.op == CTRL_RING_READ) begin
            word.data = node_error(word.addr) ? '0 : node_read(node, word.addr, word.data);
          end else if (!node_error(word.addr)) begin
            node_file[node][word.addr] = word.data;
          end
        end
        ring_word[node+1] <= word;
      end
    end
  end

  // distributor model, an access at most every other cycle, reads of registers 0x20 to 0x2f
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fuse_ctrl_req <= '0;
      fuse_last_cycle = 1'b0;
      fuse_expected.delete();
      fuse_error_expected.delete();
    end else begin
      enf_ctrl_req_t request;
      if (ctrl_fuse_resp.valid) begin
        if (fuse_expected.size() == 0) begin
          fail("distributor response without an access");
        end else begin
          logic [WordWidth-1:0] expected;
          bit expected_error;
          expected = fuse_expected.pop_front();
          expected_error = fuse_error_expected.pop_front();
          if (ctrl_fuse_resp.error !== expected_error ||
              (!expected_error && ctrl_fuse_resp.data !== expected)) begin
            fail($sformatf(
                 "distributor response %h error %b, expected %h error %b",
                 ctrl_fuse_resp.data,
                 ctrl_fuse_resp.error,
                 expected,
                 expected_error
                 ));
          end
        end
      end
      request = '0;
      if (fuse_traffic && !fuse_last_cycle && $urandom_range(0, 2) != 0) begin
        request.valid = 1'b1;
        request.op = CTRL_RING_READ;
        request.node = 6'($urandom_range(0, NodeCount - 1));
        request.addr = 7'($urandom_range('h20, 'h2F));
        fuse_expected.push_back(node_file[request.node][request.addr]);
        fuse_error_expected.push_back(1'b0);
        fuse_accesses++;
      end
      fuse_ctrl_req <= request;
      fuse_last_cycle = request.valid;
    end
  end

  // apb requester
  task automatic apb_transfer(input bit write, input logic [ApbAddrWidth-1:0] address,
                              input logic [WordWidth-1:0] write_data,
                              output logic [WordWidth-1:0] read_data, output bit error,
                              output int unsigned wait_cycles);
    @(posedge clk);
    #1;
    apb_psel    = 1'b1;
    apb_penable = 1'b0;
    apb_pwrite  = write;
    apb_paddr   = address;
    apb_pwdata  = write_data;
    apb_pstrb   = 4'($urandom);
    apb_pprot   = 3'($urandom);
    @(posedge clk);
    #1;
    apb_penable = 1'b1;
    wait_cycles = 0;
    forever begin
      @(posedge clk);
      if (apb_pready) begin
        break;
      end
      wait_cycles++;
      if (wait_cycles > 1000) begin
        fail($sformatf("transfer to %h never completes", address));
        break;
      end
    end
    read_data = apb_prdata;
    error = apb_pslverr;
    #1;
    apb_psel    = 1'b0;
    apb_penable = 1'b0;
    apb_pwrite  = 1'b0;
    apb_paddr   = '0;
    apb_pwdata  = '0;
    transfers++;
  endtask

  task automatic read_expect(input logic [ApbAddrWidth-1:0] address,
                             input logic [WordWidth-1:0] expected, input bit expected_error,
                             input string what);
    logic [WordWidth-1:0] data;
    bit error;
    int unsigned wait_cycles;
    apb_transfer(1'b0, address, '0, data, error, wait_cycles);
    if (data !== expected || error !== expected_error) begin
      fail($sformatf(
           "%s: read %h data %h error %b, expected %h error %b",
           what,
           address,
           data,
           error,
           expected,
           expected_error
           ));
    end
    if (!address[15] && wait_cycles != 0) begin
      fail($sformatf("%s: block read %h took %0d wait states", what, address, wait_cycles));
    end
  endtask

  task automatic write_expect(input logic [ApbAddrWidth-1:0] address,
                              input logic [WordWidth-1:0] data, input bit expected_error,
                              input string what);
    logic [WordWidth-1:0] read_data;
    bit error;
    int unsigned wait_cycles;
    apb_transfer(1'b1, address, data, read_data, error, wait_cycles);
    if (error !== expected_error) begin
      fail($sformatf("%s: write %h error %b, expected %b", what, address, error, expected_error));
    end
    if (!address[15] && wait_cycles != 0) begin
      fail($sformatf("%s: block write %h took %0d wait states", what, address, wait_cycles));
    end
  endtask

  function automatic void build_map();
    int unsigned enables = (1 << NodeCount) - 1;
    reg_map.delete();
    reg_map.push_back('{"ID", 'h000, ACCESS_RO, 'hFFFF_FFFF, IdValue});
    reg_map.push_back('{"CONTROL", 'h004, ACCESS_RW, 'h7, 0});
    reg_map.push_back('{"RELEASE_TIME", 'h008, ACCESS_RW, 'hFFFF, 'h10});
    reg_map.push_back('{"STALL_LIMIT", 'h00C, ACCESS_RW, 'hFFFF, 'h400});
    reg_map.push_back('{"OWNER", 'h010, ACCESS_RO, 'h3, 0});
    reg_map.push_back('{"ERRORS0", 'h014, ACCESS_RO, 'hFFFF_FFFF, 0});
    reg_map.push_back('{"ERRORS1", 'h018, ACCESS_RO, 'hFFFF_FFFF, 0});
    reg_map.push_back('{"ERRORS2", 'h01C, ACCESS_RO, 'hFFFF, 0});
    reg_map.push_back('{"LAST_ERROR", 'h020, ACCESS_RO, 'hF, 0});
    reg_map.push_back('{"LAST_ERROR_HEADER", 'h024, ACCESS_RO, 'hFFFF_FFFF, 0});
    reg_map.push_back('{"ERROR_CLEAR", 'h028, ACCESS_WO, 0, 0});
    reg_map.push_back('{"NODE_ENABLE0", 'h030, ACCESS_RW, enables, enables});
    reg_map.push_back('{"NODE_ENABLE1", 'h034, ACCESS_RW, 0, 0});
    reg_map.push_back('{"NODE_IRQ0", 'h038, ACCESS_RO, enables, 0});
    reg_map.push_back('{"NODE_IRQ1", 'h03C, ACCESS_RO, 0, 0});
    reg_map.push_back('{"IRQ_STATUS", 'h040, ACCESS_W1C, 'h1F, 0});
    reg_map.push_back('{"IRQ_ENABLE", 'h044, ACCESS_RW, 'h1F, 0});
    reg_map.push_back('{"BIST_CAP", 'h050, ACCESS_RW, 'h1FF, 8});
    reg_map.push_back('{"BIST_STATUS", 'h054, ACCESS_RO, 'hFFFF_FFFF, 0});
    reg_map.push_back('{"COMMAND", 'h060, ACCESS_WO, 0, 0});
    reg_map.push_back('{"COMMAND_ERRORS", 'h064, ACCESS_RO, 'hFFFF_FFFF, 0});
    reg_map.push_back('{"FUSE_STATUS", 'h070, ACCESS_RO, 'hFFFF_FFFF, 0});
    reg_map.push_back('{"FUSE_PULSE", 'h074, ACCESS_RW, 'hFFFF, 'hF00});
    reg_map.push_back('{"FUSE_LOAD_CYCLES", 'h078, ACCESS_RO, 'hFFFF, 0});
    reg_map.push_back('{"ANALYZE0", 'h080, ACCESS_RO, 'hFFFF_FFFF, 0});
    reg_map.push_back('{"ANALYZE1", 'h084, ACCESS_RO, 'hFFFF_FFFF, 0});
    reg_map.push_back('{"ANALYZE2", 'h088, ACCESS_RO, 'hFFFF_FFFF, 0});
    reg_map.push_back('{"NODE_PAGE", 'h090, ACCESS_RW, 'hF, 0});
  endfunction

  function automatic bit listed(int unsigned offset);
    foreach (reg_map[index]) begin
      if (reg_map[index].offset == offset) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  task automatic reset_inputs();
    ingress_regs_owner = OWNER_NONE;
    ingress_regs_errors = '0;
    ingress_regs_error_event = 1'b0;
    node_regs_irq = '0;
    sched_regs_status = '0;
    sched_regs_idle = 1'b0;
    fuse_regs_status = '0;
    fuse_regs_load_cycles = '0;
    fuse_regs_analyze = '0;
    fuse_regs_undefined = '0;
    fuse_regs_overflow = '0;
    fuse_regs_done = 1'b0;
    fuse_regs_error = 1'b0;
  endtask

  task automatic apply_reset();
    rst_n = 1'b0;
    apb_psel = 1'b0;
    apb_penable = 1'b0;
    apb_pwrite = 1'b0;
    apb_paddr = '0;
    apb_pwdata = '0;
    apb_pstrb = '0;
    apb_pprot = '0;
    fuse_traffic = 1'b0;
    reset_inputs();
    node_reset();
    repeat (3) @(posedge clk);
    #1;
    rst_n = 1'b1;
  endtask

  // reset values and access types
  task automatic test_reset_values();
    foreach (reg_map[index]) begin
      read_expect(16'(reg_map[index].offset), reg_map[index].reset, 1'b0, {
                  "reset ", reg_map[index].name});
    end
    if (regs_ingress_release_time !== 16'h10 || regs_ingress_stall_limit !== 16'h400 ||
        regs_ingress_lock_valid !== 1'b0 || regs_node_enable !== '1 || regs_sched_cap !== 9'd8 ||
        regs_fuse_pulse !== 16'hF00 || irq !== 1'b0) begin
      fail("outputs differ from the reset values");
    end
  endtask

  task automatic test_read_write();
    logic [WordWidth-1:0] value;
    for (int unsigned round = 0; round < 20; round++) begin
      foreach (reg_map[index]) begin
        if (reg_map[index].access == ACCESS_RW) begin
          value = $urandom;
          write_expect(16'(reg_map[index].offset), value, 1'b0, reg_map[index].name);
          read_expect(16'(reg_map[index].offset), value & reg_map[index].mask, 1'b0,
                      reg_map[index].name);
        end else if (reg_map[index].access == ACCESS_RO) begin
          logic [WordWidth-1:0] previous_value;
          bit error;
          int unsigned wait_cycles;
          apb_transfer(1'b0, 16'(reg_map[index].offset), '0, previous_value, error, wait_cycles);
          write_expect(16'(reg_map[index].offset), $urandom, 1'b0, reg_map[index].name);
          read_expect(16'(reg_map[index].offset), previous_value, 1'b0, {
                      "read-only ", reg_map[index].name});
        end
      end
    end

    // outputs follow the registers
    write_expect(16'h004, 32'h5, 1'b0, "CONTROL");
    if (regs_ingress_lock_valid !== 1'b1 || regs_ingress_lock_owner !== OWNER_TAP) begin
      fail("lock outputs do not follow CONTROL");
    end
    write_expect(16'h008, 32'h1234, 1'b0, "RELEASE_TIME");
    write_expect(16'h00C, 32'h4321, 1'b0, "STALL_LIMIT");
    write_expect(16'h050, 32'h0, 1'b0, "BIST_CAP");
    write_expect(16'h074, 32'h77, 1'b0, "FUSE_PULSE");
    write_expect(16'h030, 32'hFFFF_FF5A, 1'b0, "NODE_ENABLE0");
    if (regs_ingress_release_time !== 16'h1234 || regs_ingress_stall_limit !== 16'h4321 ||
        regs_sched_cap !== 9'd0 || regs_fuse_pulse !== 16'h77 || regs_node_enable !== 8'h5A) begin
      fail("outputs do not follow their registers");
    end
  endtask

  // unlisted block addresses
  task automatic test_unlisted();
    int unsigned checked = 0;
    while (checked < 300) begin
      int unsigned offset;
      offset = $urandom_range(0, 'h7FFF);
      if (checked < 64) begin
        offset = checked * 4;
      end
      if (!listed(offset & ~3)) begin
        read_expect(16'(offset), '0, 1'b1, "unlisted read");
        write_expect(16'(offset), $urandom, 1'b1, "unlisted write");
      end
      checked++;
    end
  endtask

  // read-only inputs in their fields
  task automatic test_inputs();
    for (int unsigned round = 0; round < 50; round++) begin
      ingress_regs_owner = enf_owner_e'($urandom_range(0, 3));
      ingress_regs_errors = {$urandom, $urandom, $urandom, $urandom};
      node_regs_irq = NodeCount'($urandom);
      sched_regs_status = $urandom;
      fuse_regs_status = $urandom;
      fuse_regs_load_cycles = 16'($urandom);
      fuse_regs_analyze = {$urandom, $urandom, $urandom};
      fuse_regs_undefined = 16'($urandom);
      fuse_regs_overflow = 16'($urandom);
      read_expect(16'h010, 32'(ingress_regs_owner), 1'b0, "OWNER");
      read_expect(16'h014, {ingress_regs_errors.crc_errors, ingress_regs_errors.header_errors},
                  1'b0, "ERRORS0");
      read_expect(16'h018, {ingress_regs_errors.ownership_errors, ingress_regs_errors.truncations},
                  1'b0, "ERRORS1");
      read_expect(16'h01C, 32'(ingress_regs_errors.framing_errors), 1'b0, "ERRORS2");
      read_expect(16'h020, 32'(ingress_regs_errors.last_code), 1'b0, "LAST_ERROR");
      read_expect(16'h024, ingress_regs_errors.last_header, 1'b0, "LAST_ERROR_HEADER");
      read_expect(16'h038, 32'(node_regs_irq), 1'b0, "NODE_IRQ0");
      read_expect(16'h03C, 32'h0, 1'b0, "NODE_IRQ1");
      read_expect(16'h054, sched_regs_status, 1'b0, "BIST_STATUS");
      read_expect(16'h064, {fuse_regs_undefined, fuse_regs_overflow}, 1'b0, "COMMAND_ERRORS");
      read_expect(16'h070, fuse_regs_status, 1'b0, "FUSE_STATUS");
      read_expect(16'h078, 32'(fuse_regs_load_cycles), 1'b0, "FUSE_LOAD_CYCLES");
      read_expect(16'h080, fuse_regs_analyze[0], 1'b0, "ANALYZE0");
      read_expect(16'h084, fuse_regs_analyze[1], 1'b0, "ANALYZE1");
      read_expect(16'h088, fuse_regs_analyze[2], 1'b0, "ANALYZE2");
    end
    reset_inputs();
  endtask

  // error clear and commands are one-cycle pulses after the write
  always @(posedge clk) begin
    if (rst_n && regs_ingress_clear_errors) begin
      clear_pulses++;
    end
    if (rst_n && regs_fuse_command.valid) begin
      command_pulses++;
    end
  end

  task automatic test_pulses();
    int unsigned clears;
    int unsigned commands;
    clears   = clear_pulses;
    commands = command_pulses;
    write_expect(16'h028, 32'h0, 1'b0, "ERROR_CLEAR 0");
    write_expect(16'h028, 32'hFFFF_FFFE, 1'b0, "ERROR_CLEAR even");
    repeat (2) @(posedge clk);
    if (clear_pulses != clears) begin
      fail("ERROR_CLEAR without bit 0 cleared the errors");
    end
    write_expect(16'h028, 32'h1, 1'b0, "ERROR_CLEAR 1");
    #1;
    if (regs_ingress_clear_errors !== 1'b1) begin
      fail("no error clear in the cycle after the write");
    end
    repeat (2) @(posedge clk);
    if (clear_pulses != clears + 1) begin
      fail($sformatf("%0d error clears, expected one", clear_pulses - clears));
    end
    for (int unsigned code = 0; code < 16; code++) begin
      write_expect(16'h060, 32'hABCD_EF00 | code, 1'b0, "COMMAND");
      #1;
      if (regs_fuse_command.valid !== 1'b1 || regs_fuse_command.code !== 4'(code)) begin
        fail($sformatf("command %0d not passed on", code));
      end
      if (regs_ingress_clear_errors !== (code == 5)) begin
        fail($sformatf("command %0d: error clear %b", code, regs_ingress_clear_errors));
      end
    end
    repeat (2) @(posedge clk);
    if (command_pulses != commands + 16) begin
      fail($sformatf("%0d command pulses, expected 16", command_pulses - commands));
    end
  endtask

  // block interrupts
  task automatic pulse_event(input int unsigned bit_index);
    @(posedge clk);
    #1;
    unique case (bit_index)
      0: ingress_regs_error_event = 1'b1;
      2: fuse_regs_done = 1'b1;
      3: fuse_regs_error = 1'b1;
      default: sched_regs_idle = 1'b1;
    endcase
    @(posedge clk);
    #1;
    reset_inputs();
  endtask

  task automatic test_interrupts();
    int unsigned event_bits[4] = '{0, 2, 3, 4};
    write_expect(16'h044, 32'h1F, 1'b0, "IRQ_ENABLE");
    foreach (event_bits[index]) begin
      int unsigned bit_index = event_bits[index];
      pulse_event(bit_index);
      // status set at the edge that ends the event cycle, irq one cycle later
      if (irq !== 1'b0) begin
        fail($sformatf("irq bit %0d rose with the status", bit_index));
      end
      @(posedge clk);
      #1;
      if (irq !== 1'b1) begin
        fail($sformatf("irq bit %0d not raised one cycle after the status", bit_index));
      end
      read_expect(16'h040, 32'(1 << bit_index), 1'b0, "IRQ_STATUS event");
      write_expect(16'h040, 32'hFFFF_FFFF & ~(1 << bit_index), 1'b0, "IRQ_STATUS other bits");
      read_expect(16'h040, 32'(1 << bit_index), 1'b0, "IRQ_STATUS kept");
      write_expect(16'h040, 32'(1 << bit_index), 1'b0, "IRQ_STATUS clear");
      read_expect(16'h040, 32'h0, 1'b0, "IRQ_STATUS cleared");
      @(posedge clk);
      #1;
      if (irq !== 1'b0) begin
        fail($sformatf("irq bit %0d stays after the clear", bit_index));
      end
    end

    // a clear and an event in one cycle leave the bit set
    fork
      write_expect(16'h040, 32'h1F, 1'b0, "IRQ_STATUS clear with event");
      begin
        @(posedge clk);
        @(posedge clk);
        #1;
        fuse_regs_done = 1'b1;
        @(posedge clk);
        #1;
        fuse_regs_done = 1'b0;
      end
    join
    read_expect(16'h040, 32'h4, 1'b0, "IRQ_STATUS event beside a clear");
    write_expect(16'h040, 32'h4, 1'b0, "IRQ_STATUS clear");

    // the node bit follows the lines and ignores writes
    node_regs_irq = 8'h10;
    repeat (2) @(posedge clk);
    read_expect(16'h040, 32'h2, 1'b0, "IRQ_STATUS node");
    write_expect(16'h040, 32'h2, 1'b0, "IRQ_STATUS node clear");
    read_expect(16'h040, 32'h2, 1'b0, "IRQ_STATUS node read-only");
    if (irq !== 1'b1) begin
      fail("irq low while a node line is high");
    end
    node_regs_irq = '0;
    repeat (2) @(posedge clk);
    read_expect(16'h040, 32'h0, 1'b0, "IRQ_STATUS node low");

    // masked events set the status without irq
    write_expect(16'h044, 32'h0, 1'b0, "IRQ_ENABLE off");
    pulse_event(4);
    repeat (2) @(posedge clk);
    #1;
    if (irq !== 1'b0) begin
      fail("masked status raised irq");
    end
    read_expect(16'h040, 32'h10, 1'b0, "IRQ_STATUS masked");
    write_expect(16'h044, 32'h10, 1'b0, "IRQ_ENABLE late");
    @(posedge clk);
    #1;
    if (irq !== 1'b1) begin
      fail("irq not raised one cycle after the enable");
    end
    write_expect(16'h040, 32'h10, 1'b0, "IRQ_STATUS clear");
  endtask

  // node window through the master and the ring
  task automatic window_access(input bit write, input int unsigned node, input int unsigned address,
                               input logic [WordWidth-1:0] data, input logic [3:0] page);
    logic [WordWidth-1:0] read_data;
    logic [WordWidth-1:0] expected;
    bit error;
    bit expected_error;
    int unsigned wait_cycles;
    logic [ApbAddrWidth-1:0] paddr;
    paddr = 16'h8000 | 16'(node << 9) | 16'(address << 2) | 16'($urandom_range(0, 3));
    expected_error = node >= NodeCount || node_error(address);
    expected = '0;
    if (!write && node < NodeCount && !expected_error) begin
      expected = node_read(node, address, 32'(page));
    end
    apb_transfer(write, paddr, data, read_data, error, wait_cycles);
    window_transfers++;
    if (wait_cycles + 1 > longest_window) begin
      longest_window = wait_cycles + 1;
    end
    if (error !== expected_error || (!write && !expected_error && read_data !== expected)) begin
      fail($sformatf(
           "window %s node %0d register %h: data %h error %b, expected %h error %b",
           write ? "write" : "read",
           node,
           address,
           read_data,
           error,
           expected,
           expected_error
           ));
    end
    if (node >= NodeCount && wait_cycles != 0) begin
      fail($sformatf("absent node %0d took %0d wait states", node, wait_cycles));
    end
    if (wait_cycles + 1 > WindowBound) begin
      fail($sformatf("window access took %0d cycles", wait_cycles + 1));
    end
  endtask

  task automatic test_window(input int unsigned count);
    logic [3:0] page;
    page = 4'($urandom);
    write_expect(16'h090, 32'(page), 1'b0, "NODE_PAGE");
    for (int unsigned index = 0; index < count; index++) begin
      int unsigned node;
      int unsigned address;
      node = $urandom_range(0, 9) == 0 ? $urandom_range(NodeCount, 63) :
          $urandom_range(0, NodeCount - 1);
      address = $urandom_range(0, 9) == 0 ? $urandom_range('h60, 'h7F) :
          ($urandom_range(0, 3) == 0 ? $urandom_range('h10, 'h1F) : $urandom_range(0, 'h5F));
      // the distributor only reads its own registers, so apb writes stay out of them
      if (address >= 'h20 && address < 'h30) begin
        address = address - 'h20;
      end
      if ($urandom_range(0, 1) == 0) begin
        window_access(1'b1, node, address, $urandom, page);
      end else begin
        window_access(1'b0, node, address, '0, page);
      end
      if ($urandom_range(0, 15) == 0) begin
        page = 4'($urandom);
        write_expect(16'h090, 32'(page), 1'b0, "NODE_PAGE");
      end
    end
  endtask

  // no completion in reset, and a transfer in the first cycle after it
  task automatic test_reset_closed();
    rst_n = 1'b0;
    @(posedge clk);
    #1;
    apb_psel = 1'b1;
    apb_penable = 1'b1;
    apb_paddr = 16'h000;
    repeat (3) begin
      #1;
      if (apb_pready !== 1'b0 || apb_pslverr !== 1'b0 || apb_prdata !== '0) begin
        fail("apb completes while in reset");
      end
      @(posedge clk);
    end
    // the held access completes in the first cycle out of reset
    node_reset();
    #1;
    rst_n = 1'b1;
    #1;
    if (apb_pready !== 1'b1 || apb_pslverr !== 1'b0 || apb_prdata !== IdValue) begin
      fail("no transfer in the first cycle after reset");
    end
    @(posedge clk);
    #1;
    apb_psel = 1'b0;
    apb_penable = 1'b0;
    read_expect(16'h000, IdValue, 1'b0, "ID after reset");
    read_expect(16'h030, (1 << NodeCount) - 1, 1'b0, "NODE_ENABLE0 after reset");
  endtask

  initial begin
    if (!$value$plusargs("window=%d", window_count)) begin
      window_count = 400;
    end
    errors = 0;
    transfers = 0;
    window_transfers = 0;
    longest_window = 0;
    clear_pulses = 0;
    command_pulses = 0;
    fuse_accesses = 0;
    build_map();
    apply_reset();

    test_reset_values();
    test_read_write();
    test_unlisted();
    test_inputs();
    test_pulses();
    test_interrupts();
    test_window(window_count);
    fuse_traffic = 1'b1;
    test_window(window_count);
    fuse_traffic = 1'b0;
    repeat (NodeCount + 4) @(posedge clk);
    if (fuse_expected.size() != 0) begin
      fail($sformatf("%0d distributor accesses never returned", fuse_expected.size()));
    end
    test_reset_closed();

    $display("regs: %0d transfers, %0d through the node window, longest %0d cycles (bound %0d)",
             transfers, window_transfers, longest_window, WindowBound);
    $display("regs: %0d distributor accesses beside them", fuse_accesses);
    if (fuse_accesses == 0 || window_transfers == 0) begin
      fail("stimulus did not reach every case");
    end
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED %0d errors", errors);
    end
    $finish;
  end

  // watchdog
  initial begin
    longint unsigned windows = 400;
    void'($value$plusargs("window=%d", windows));
    #(64'(HalfPeriod) * 2 * 2 * (DirectedCycles + 2 * windows * WindowCycles));
    $display("TEST FAILED watchdog");
    $finish;
  end

endmodule
