module tb_mbist;
  import enf_pkg::*;
  import mbist_ref_pkg::*;

  localparam int HalfPeriod = 5;

  // throughput rule of the engine: a lane's start pulse in cycle s puts operation k of the
  // memory on mem_req in cycle s+3+k and its fail record out in cycle s+8+k; the done pulse
  // is in cycle s+8+T for T operations and the next start of the lane one cycle later
  localparam int RequestDelay = 3;
  localparam int RecordDelay = 8;
  localparam int DoneDelay = 8;

  // a passing run takes about these cycles, the watchdog allows twice that
  localparam longint DirectedCycles = 100_000;
  localparam longint SessionCycles = 1_000;

  typedef struct {
    longint cycle;
    int     memory;
  } lane_event_t;

  typedef struct {
    longint        cycle;
    enf_mem_fail_t fail;
  } lane_fail_t;

  typedef struct {
    longint      cycle;
    int          lane;
    ref_record_t record;
  } timed_record_t;

  // one session as the generator draws it
  typedef struct {
    logic [31:0] select;
    logic [31:0] setup;
    logic [31:0] elements[8];
    int          cap;
    int          grant_delay;
    int          disable_after;
    bit          disable_before_grant;
    bit          second_packet;
  } session_t;

  logic clk;
  logic rst_n;
  enf_ring_word_t router_mbist_word;
  logic [NodeIdWidth:0] router_mbist_index;
  logic router_mbist_enabled;
  logic scan_mbist_busy;
  logic repair_mbist_busy;
  enf_cmd_error_t repair_mbist_error;
  logic repair_mbist_clear;
  logic mbist_scan_busy;
  logic mbist_repair_busy;
  logic [2:0] node_sched_request;
  logic [2:0] sched_node_grant;
  enf_mem_req_t [MemPerNode-1:0] mem_req;
  logic [MemPerNode-1:0][MemDataWidth-1:0] mem_rdata;
  enf_mem_desc_t [MemPerNode-1:0] mem_desc;
  enf_lane_event_t [LaneCount-1:0] mbist_bira_start;
  enf_mem_fail_t [LaneCount-1:0] mbist_bira_fail;
  enf_lane_event_t [LaneCount-1:0] mbist_bira_done;
  logic mbist_bira_abort;
  logic [LaneCount-1:0] bira_mbist_idle;
  enf_mbist_status_t mbist_status;
  enf_mem_log_entry_t [MemLogDepth-1:0] mbist_status_log;
  logic mbist_irq_error;

  enf_mbist #(
      .ENABLE_BIRA(1'b1)
  ) u_dut (
      .clk                 (clk),
      .rst_n               (rst_n),
      .router_mbist_word   (router_mbist_word),
      .router_mbist_index  (router_mbist_index),
      .router_mbist_enabled(router_mbist_enabled),
      .scan_mbist_busy     (scan_mbist_busy),
      .repair_mbist_busy   (repair_mbist_busy),
      .repair_mbist_error  (repair_mbist_error),
      .repair_mbist_clear  (repair_mbist_clear),
      .mbist_scan_busy     (mbist_scan_busy),
      .mbist_repair_busy   (mbist_repair_busy),
      .node_sched_request  (node_sched_request),
      .sched_node_grant    (sched_node_grant),
      .mem_req             (mem_req),
      .mem_rdata           (mem_rdata),
      .mem_desc            (mem_desc),
      .mbist_bira_start    (mbist_bira_start),
      .mbist_bira_fail     (mbist_bira_fail),
      .mbist_bira_done     (mbist_bira_done),
      .mbist_bira_abort    (mbist_bira_abort),
      .bira_mbist_idle     (bira_mbist_idle),
      .mbist_status        (mbist_status),
      .mbist_status_log    (mbist_status_log),
      .mbist_irq_error     (mbist_irq_error)
  );

  // the same node built without the bira, which must test alike and never wait for it
  enf_mem_req_t [MemPerNode-1:0] lean_mem_req;
  enf_lane_event_t [LaneCount-1:0] lean_bira_start;
  enf_mem_fail_t [LaneCount-1:0] lean_bira_fail;
  enf_lane_event_t [LaneCount-1:0] lean_bira_done;
  logic lean_bira_abort;
  enf_mbist_status_t lean_status;
  enf_mem_log_entry_t [MemLogDepth-1:0] lean_status_log;
  /* verilator lint_off UNUSEDSIGNAL */
  logic lean_scan_busy;
  logic lean_repair_busy;
  logic [2:0] lean_request;
  logic lean_irq_error;
  /* verilator lint_on UNUSEDSIGNAL */

  enf_mbist #(
      .ENABLE_BIRA(1'b0)
  ) u_lean (
      .clk                 (clk),
      .rst_n               (rst_n),
      .router_mbist_word   (router_mbist_word),
      .router_mbist_index  (router_mbist_index),
      .router_mbist_enabled(router_mbist_enabled),
      .scan_mbist_busy     (scan_mbist_busy),
      .repair_mbist_busy   (repair_mbist_busy),
      .repair_mbist_error  (repair_mbist_error),
      .repair_mbist_clear  (repair_mbist_clear),
      .mbist_scan_busy     (lean_scan_busy),
      .mbist_repair_busy   (lean_repair_busy),
      .node_sched_request  (lean_request),
      .sched_node_grant    (sched_node_grant),
      .mem_req             (lean_mem_req),
      .mem_rdata           (mem_rdata),
      .mem_desc            (mem_desc),
      .mbist_bira_start    (lean_bira_start),
      .mbist_bira_fail     (lean_bira_fail),
      .mbist_bira_done     (lean_bira_done),
      .mbist_bira_abort    (lean_bira_abort),
      .bira_mbist_idle     ('0),
      .mbist_status        (lean_status),
      .mbist_status_log    (lean_status_log),
      .mbist_irq_error     (lean_irq_error)
  );

  longint cycle;
  longint watchdog_limit;
  int errors;
  int seed;

  // memories as built (sram) and the reference copies
  ref_memory sram[Memories];
  ref_memory image[Memories];
  enf_mem_req_t sampled_req[Memories];

  // scheduler stub
  int cap;
  int grant_delay;
  int grant_wait;
  bit grant_armed;
  logic [2:0] request_seen;

  // bira stub
  int bira_busy[LaneCount];
  logic [LaneCount-1:0] idle_seen;
  logic [LaneCount-1:0] starts_now;
  logic [LaneCount-1:0] dones_now;
  bit busy_before;

  // observations of the running session
  lane_event_t starts[LaneCount][$];
  lane_event_t dones[LaneCount][$];
  lane_fail_t fails[LaneCount][$];
  longint aborts[$];
  longint request_cycles[Memories][$];
  int irq_pulses;
  int request_value;
  int request_changes;
  int granted_value;
  bit busy_seen;
  longint disable_cycle;

  // reference state of the node
  enf_mem_log_entry_t ref_log[$];
  int ref_overflow;
  logic [31:0] ref_tested;
  logic [31:0] ref_failed;
  bit ref_fail;
  bit ref_done;
  int ref_error_code;
  int ref_error_count;
  int ref_irq;
  logic [31:0] ref_select;
  logic [31:0] ref_setup;
  int ref_requested;
  int ref_granted;

  // clock and cycle count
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

  task automatic fail_check(input string message);
    errors++;
    if (errors <= 30) $display("ERROR cycle %0d: %s", cycle, message);
  endtask

  // sram models: requests are sampled before the edge, a read returns the old word
  always @(negedge clk) begin
    for (int memory = 0; memory < Memories; memory++) sampled_req[memory] = mem_req[memory];
  end

  always @(posedge clk) begin
    for (int memory = 0; memory < Memories; memory++) begin
      enf_mem_req_t request;
      request = sampled_req[memory];
      if (request.rd_en) begin
        mem_rdata[memory] <= sram[memory].read(int'(request.rd_addr));
      end else begin
        mem_rdata[memory] <= $urandom;
      end
      if (request.wr_en) begin
        sram[memory].write(int'(request.wr_addr), request.wr_data);
      end
    end
  end

  // scheduler stub, grant min(request, cap) after a delay, dropped the cycle after the request
  always @(negedge clk) request_seen = node_sched_request;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sched_node_grant <= '0;
      grant_armed = 1'b0;
    end else if (request_seen == '0) begin
      sched_node_grant <= '0;
      grant_armed = 1'b0;
    end else if (sched_node_grant == '0) begin
      if (!grant_armed) begin
        grant_armed = 1'b1;
        grant_wait  = grant_delay;
      end
      if (grant_wait == 0) begin
        sched_node_grant <= 3'(int'(request_seen) < cap ? int'(request_seen) : cap);
      end else begin
        grant_wait--;
      end
    end
  end

  // bira stub, busy for a few cycles after each done pulse
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bira_mbist_idle <= '1;
      for (int lane = 0; lane < LaneCount; lane++) bira_busy[lane] = 0;
    end else begin
      for (int lane = 0; lane < LaneCount; lane++) begin
        if (starts_now[lane]) bira_busy[lane] = 0;
        if (dones_now[lane]) bira_busy[lane] = 1 + $urandom_range(0, 15);
        else if (bira_busy[lane] > 0) bira_busy[lane]--;
        bira_mbist_idle[lane] <= bira_busy[lane] == 0;
      end
    end
  end

  // monitors
  always @(negedge clk) begin
    starts_now = '0;
    dones_now  = '0;
    if (rst_n) begin
      for (int lane = 0; lane < LaneCount; lane++) begin
        if (mbist_bira_start[lane].valid) begin
          starts[lane].push_back('{cycle: cycle, memory: int'(mbist_bira_start[lane].memory)});
          starts_now[lane] = 1'b1;
        end
        if (mbist_bira_done[lane].valid) begin
          dones[lane].push_back('{cycle: cycle, memory: int'(mbist_bira_done[lane].memory)});
          dones_now[lane] = 1'b1;
        end
        if (mbist_bira_fail[lane].valid) begin
          fails[lane].push_back('{cycle: cycle, fail: mbist_bira_fail[lane]});
        end
      end
      if (mbist_bira_abort) aborts.push_back(cycle);
      if (mbist_irq_error) irq_pulses++;
      if (int'(node_sched_request) != request_value) begin
        request_changes++;
        if (request_value != 0 && node_sched_request != '0) begin
          fail_check("request changed while held");
        end
        request_value = int'(node_sched_request);
      end
      if (sched_node_grant != '0) granted_value = int'(sched_node_grant);
      if (mbist_status.busy) busy_seen = 1'b1;

      // the session ends only after the bira went idle
      if (mbist_status.busy === 1'b0 && busy_before && idle_seen != '1) begin
        fail_check("session ended while the bira was busy");
      end
      busy_before = mbist_status.busy;
      idle_seen   = bira_mbist_idle;

      if (lean_mem_req != mem_req) fail_check("build without bira drives other requests");
      if (lean_bira_start != '0 || lean_bira_fail != '0 || lean_bira_done != '0 ||
          lean_bira_abort) begin
        fail_check("build without bira drives the bira");
      end

      for (int memory = 0; memory < Memories; memory++) begin
        enf_mem_req_t request;
        request = mem_req[memory];
        if (request != '0) begin
          request_cycles[memory].push_back(cycle);
          if (!sram[memory].two_port && request.rd_en && request.wr_en) begin
            fail_check($sformatf("single-port memory %0d sees read and write", memory));
          end
          if (!sram[memory].valid()) begin
            fail_check($sformatf("request to absent memory %0d", memory));
          end else if ((request.rd_en && int'(request.rd_addr) >= (1 << sram[memory].addr_bits)) ||
                       (request.wr_en && int'(request.wr_addr) >= (1 << sram[memory].addr_bits))) begin
            fail_check($sformatf("address beyond memory %0d", memory));
          end
          if (request.wr_en && (request.wr_data & ~sram[memory].width_mask()) != '0) begin
            fail_check($sformatf("write data above the width of memory %0d", memory));
          end
        end
      end
    end
  end


  // descriptors, contents and faults of one phase: 0 small random, 1 stuck column, 2 largest
  function automatic void build_memories(int kind);
    for (int memory = 0; memory < Memories; memory++) begin
      ref_memory built = sram[memory];
      int roll = $urandom_range(0, 99);
      built.present   = roll >= 8;
      built.two_port  = $urandom_range(0, 1);
      built.addr_bits = $urandom_range(1, 6);
      built.mux_log2  = $urandom_range(0, built.addr_bits < 3 ? built.addr_bits : 3);
      built.width     = $urandom_range(1, 32);
      if (roll >= 8 && roll < 11) built.addr_bits = $urandom_range(13, 15);
      if (roll >= 11 && roll < 13) begin
        built.addr_bits = 11;
        built.mux_log2  = $urandom_range(0, 1);
      end
      if (roll >= 13 && roll < 15) begin
        built.addr_bits = 1;
        built.mux_log2  = $urandom_range(2, 3);
      end
      if (roll >= 15 && roll < 17) built.width = $urandom_range(33, 64);
      if (kind == 1) begin
        built.present   = memory == 5;
        built.addr_bits = 7;
        built.mux_log2  = 2;
        built.width     = 20;
      end
      if (kind == 2) begin
        built.present   = memory == 31 || memory == 3;
        built.addr_bits = memory == 31 ? 12 : 3;
        built.mux_log2  = memory == 31 ? 3 : 1;
        built.width     = 32;
      end
      foreach (built.words[index]) begin
        built.words[index]   = $urandom;
        built.stuck0[index]  = '0;
        built.stuck1[index]  = '0;
        built.no_rise[index] = '0;
        built.no_fall[index] = '0;
      end
      if (built.valid()) begin
        int faults = $urandom_range(0, 4);
        for (int fault = 0; fault < faults; fault++) begin
          int address = $urandom_range(0, (1 << built.addr_bits) - 1);
          int data_bit = $urandom_range(0, built.width - 1);
          case ($urandom_range(
              0, 3
          ))
            0: built.stuck0[address][data_bit] = 1'b1;
            1: built.stuck1[address][data_bit] = 1'b1;
            2: built.no_rise[address][data_bit] = 1'b1;
            default: built.no_fall[address][data_bit] = 1'b1;
          endcase
        end
        if (kind == 1) begin
          for (int address = 0; address < (1 << built.addr_bits); address++) begin
            built.stuck1[address][3] = 1'b1;
          end
        end
      end
      mem_desc[memory].present = built.present;
      mem_desc[memory].two_port = built.two_port;
      mem_desc[memory].addr_bits = 4'(built.addr_bits);
      mem_desc[memory].column_mux_log2 = 2'(built.mux_log2);
      mem_desc[memory].data_width_minus_one = 6'(built.width - 1);
    end
  endfunction

  // reference state after a clear of the results and after a reset
  function automatic void clear_reference_results();
    ref_log.delete();
    ref_overflow = 0;
    ref_tested = '0;
    ref_failed = '0;
    ref_fail = 1'b0;
    ref_done = 1'b0;
  endfunction

  function automatic void reset_reference();
    clear_reference_results();
    ref_error_code = 0;
    ref_error_count = 0;
    ref_select = '0;
    ref_setup = '0;
    ref_requested = 0;
    ref_granted = 0;
  endfunction

  task automatic reset_phase(int kind);
    @(posedge clk);
    rst_n <= 1'b0;
    router_mbist_word <= '0;
    router_mbist_index <= '0;
    router_mbist_enabled <= 1'b1;
    scan_mbist_busy <= 1'b0;
    repair_mbist_busy <= 1'b0;
    repair_mbist_error <= '0;
    repair_mbist_clear <= 1'b0;
    @(posedge clk);
    build_memories(kind);
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    repeat (4) @(posedge clk);
    reset_reference();
  endtask

  task automatic drive_word(input enf_kind_e kind, input bit trailer_ok, input logic [31:0] data,
                            input int index);
    router_mbist_word <= '{
        valid: 1'b1,
        kind: kind,
        trailer_ok: trailer_ok,
        source: SRC_TEST_PORT,
        data: data
    };
    router_mbist_index <= 7'(index);
  endtask

  // packet words as the router delivers them, with idle words between
  task automatic send_packet(input logic [3:0] opcode, input logic [31:0] payload[$],
                             input bit trailer_ok, input int trailer_error = 0);
    logic [31:0] header;
    header = {opcode, 2'd0, 6'd0, 1'b0, 3'd0, 16'(payload.size())};
    @(posedge clk);
    drive_word(KIND_HEADER, 1'b0, header, 0);
    foreach (payload[index]) begin
      repeat ($urandom_range(
          0, 2
      )) begin
        @(posedge clk);
        router_mbist_word <= '0;
      end
      @(posedge clk);
      drive_word(KIND_PAYLOAD, 1'b0, payload[index], index);
    end
    @(posedge clk);
    drive_word(KIND_TRAILER, trailer_ok, $urandom, payload.size());
    if (trailer_error != 0) begin
      repair_mbist_error <= '{valid: 1'b1, code: enf_cmd_error_e'(trailer_error)};
    end
    @(posedge clk);
    router_mbist_word  <= '0;
    router_mbist_index <= '0;
    repair_mbist_error <= '0;
  endtask

  function automatic void packet_words(session_t s, output logic [31:0] payload[$]);
    payload.delete();
    payload.push_back(s.select);
    payload.push_back(s.setup);
    for (int element = 0; element < 8; element++) payload.push_back(s.elements[element]);
  endfunction

  // legality of the MBIST packet fields, from the packet table
  function automatic bit packet_legal(session_t s);
    int lanes = int'(s.setup[2:0]);
    int algorithm = int'(s.setup[11:9]);
    int count = int'(s.setup[15:12]);
    if (lanes == 0 || lanes > 4 || s.setup[3] || s.setup[31:16] != '0) return 1'b0;
    if (s.setup[7:4] == '0 || algorithm > 2) return 1'b0;
    if (algorithm == 0) begin
      if (count == 0 || count > 8) return 1'b0;
      for (int element = 0; element < count; element++) begin
        logic [31:0] word = s.elements[element];
        if (word[31:16] != '0 || word[1:0] == 2'd3) return 1'b0;
        for (int op = 0; op <= int'(word[3:2]); op++) begin
          if (word[4+3*op+2]) return 1'b0;
        end
      end
    end
    return 1'b1;
  endfunction

  function automatic ref_program program_of(session_t s);
    ref_program setup = new();
    setup.algorithm   = int'(s.setup[11:9]);
    setup.backgrounds = int'(s.setup[7:4]);
    setup.fast_column = s.setup[8];
    if (setup.algorithm == 0) begin
      for (int element = 0; element < int'(s.setup[15:12]); element++) begin
        ref_element_t run;
        logic [31:0] word = s.elements[element];
        run.direction = int'(word[1:0]);
        run.op_count  = int'(word[3:2]) + 1;
        for (int op = 0; op < 4; op++) run.ops[op] = int'(word[4+3*op+:2]);
        setup.elements.push_back(run);
      end
    end
    return setup;
  endfunction

  // status expected from the reference state
  function automatic enf_mbist_status_t expected_status();
    enf_mbist_status_t status;
    status                 = '0;
    status.lanes_requested = 3'(ref_requested);
    status.lanes_granted   = 3'(ref_granted);
    status.busy            = 1'b0;
    status.done            = ref_done;
    status.fail            = ref_fail;
    status.last_error      = enf_cmd_error_e'(ref_error_code);
    status.error_count     = 8'(ref_error_count);
    status.select          = ref_select;
    status.tested          = ref_tested;
    status.failed          = ref_failed;
    status.log_count       = 5'(ref_log.size());
    status.log_overflow    = 8'(ref_overflow);
    status.setup           = ref_setup;
    return status;
  endfunction

  function automatic enf_mem_log_entry_t log_entry_of(ref_record_t record);
    enf_mem_log_entry_t entry;
    entry               = '0;
    entry.valid         = 1'b1;
    entry.background    = enf_background_e'(record.background);
    entry.element       = 3'(record.element);
    entry.multi         = record.multi;
    entry.column1_valid = record.column1_valid;
    entry.column0_valid = record.column0_valid;
    entry.memory        = 5'(record.memory);
    entry.row           = 9'(record.row);
    entry.address       = 12'(record.address);
    entry.column1       = record.column1_valid ? 8'(record.column1) : '0;
    entry.column0       = 8'(record.column0);
    return entry;
  endfunction

  function automatic void log_record(ref_record_t record);
    if (ref_log.size() < MemLogDepth) ref_log.push_back(log_entry_of(record));
    else if (ref_overflow < 255) ref_overflow++;
  endfunction

  function automatic void record_error(int code);
    ref_error_code = code;
    if (ref_error_count < 255) ref_error_count++;
    ref_irq++;
  endfunction

  function automatic string status_text(enf_mbist_status_t status);
    return $sformatf(
        {
          "requested %0d granted %0d busy %0d done %0d fail %0d error %0d count %0d ",
          "select %h tested %h failed %h log %0d overflow %0d setup %h"
        },
        status.lanes_requested,
        status.lanes_granted,
        status.busy,
        status.done,
        status.fail,
        status.last_error,
        status.error_count,
        status.select,
        status.tested,
        status.failed,
        status.log_count,
        status.log_overflow,
        status.setup
    );
  endfunction

  // whole observable state against the reference
  task automatic check_state(input string label);
    enf_mbist_status_t expected;
    enf_mbist_status_t actual;
    expected = expected_status();
    actual   = mbist_status;
    if (actual != expected) begin
      fail_check($sformatf(
                 "%s: status %s, expected %s", label, status_text(actual), status_text(expected)));
    end
    for (int entry = 0; entry < MemLogDepth; entry++) begin
      enf_mem_log_entry_t seen = mbist_status_log[entry];
      enf_mem_log_entry_t want = entry < ref_log.size() ? ref_log[entry] : '0;
      if (!seen.column1_valid) seen.column1 = '0;
      if (seen != want) begin
        fail_check($sformatf("%s: log entry %0d %p, expected %p", label, entry, seen, want));
      end
    end
    if (lean_status != actual || lean_status_log != mbist_status_log) begin
      fail_check($sformatf("%s: build without bira shows %s", label, status_text(lean_status)));
    end
    if (irq_pulses != ref_irq) begin
      fail_check($sformatf("%s: %0d error interrupts, expected %0d", label, irq_pulses, ref_irq));
    end
    if (mbist_scan_busy || mbist_repair_busy || node_sched_request != '0) begin
      fail_check($sformatf("%s: busy outputs or request left high", label));
    end
  endtask

  task automatic clear_observations();
    for (int lane = 0; lane < LaneCount; lane++) begin
      starts[lane].delete();
      dones[lane].delete();
      fails[lane].delete();
    end
    for (int memory = 0; memory < Memories; memory++) request_cycles[memory].delete();
    aborts.delete();
    request_changes = 0;
    granted_value = 0;
    busy_seen = 1'b0;
    disable_cycle = -1;
  endtask

  task automatic wait_first_start();
    while (starts[0].size() == 0) @(posedge clk);
  endtask

  task automatic wait_idle(input int extra);
    int guard = 0;
    do begin
      @(negedge clk);
      guard++;
    end while ((mbist_status.busy || !mbist_status.done) && guard < 400000);
    if (guard >= 400000) fail_check("session did not end");
    repeat (extra) @(negedge clk);
  endtask

  // one accepted session, checked record by record
  task automatic run_session(input session_t s, input string label);
    ref_program setup;
    int selected[$];
    longint operations[Memories];
    ref_record_t records[Memories][$];
    logic [31:0] payload[$];
    int requested;
    int lanes;
    longint first_start;
    longint lane_free[LaneCount];
    longint last_done;
    bit stopped;
    timed_record_t timed[$];
    lane_event_t want_starts[LaneCount][$];
    lane_event_t want_dones[LaneCount][$];
    lane_fail_t want_fails[LaneCount][$];
    longint start_of[Memories];
    int lane_of[Memories];

    if (!packet_legal(s)) begin
      fail_check({label, ": generator drew an illegal packet"});
      return;
    end
    setup = program_of(s);
    clear_observations();
    cap = s.cap;
    grant_delay = s.grant_delay;

    // reference run of every selected memory on a copy of its contents
    for (int memory = 0; memory < Memories; memory++) begin
      start_of[memory] = -1;
      lane_of[memory] = -1;
      operations[memory] = 0;
      if (s.select[memory] && sram[memory].valid()) begin
        selected.push_back(memory);
        image[memory].copy_from(sram[memory]);
        operations[memory] = image[memory].run_test(setup, records[memory]);
      end
    end
    lanes = int'(s.setup[2:0]);
    requested = selected.size() < lanes ? selected.size() : lanes;

    packet_words(s, payload);
    fork
      send_packet(4'(OP_MBIST), payload, 1'b1);
      if (s.disable_after >= 0 && requested > 0) begin
        if (s.disable_before_grant) begin
          while (request_value == 0) @(posedge clk);
          repeat (s.disable_after) @(posedge clk);
        end else begin
          wait_first_start();
          repeat (s.disable_after) @(posedge clk);
        end
        router_mbist_enabled <= 1'b0;
        @(negedge clk);
        disable_cycle = cycle;
      end
      if (s.second_packet) begin
        logic [31:0] again[$];
        wait_first_start();
        again = payload;
        send_packet(4'(OP_MBIST), again, 1'b1);
      end
    join
    wait_idle(4);
    router_mbist_enabled <= 1'b1;

    // schedule by the throughput rule: free lanes take memories in order, lower lane first
    first_start = -1;
    for (int lane = 0; lane < LaneCount; lane++) begin
      if (starts[lane].size() > 0 && (first_start < 0 || starts[lane][0].cycle < first_start)) begin
        first_start = starts[lane][0].cycle;
      end
    end
    if (requested > 0 && granted_value != (requested < s.cap ? requested : s.cap) &&
        !(s.disable_before_grant && granted_value == 0)) begin
      fail_check($sformatf(
                 "%s: grant %0d for request %0d cap %0d", label, granted_value, requested, s.cap));
    end
    for (int lane = 0; lane < LaneCount; lane++) begin
      lane_free[lane] = lane < granted_value && first_start >= 0 ? first_start : -1;
    end
    last_done = -1;
    foreach (selected[position]) begin
      int memory = selected[position];
      int lane = -1;
      for (int candidate = 0; candidate < LaneCount; candidate++) begin
        if (lane_free[candidate] >= 0 && (lane < 0 || lane_free[candidate] < lane_free[lane])) begin
          lane = candidate;
        end
      end
      if (lane < 0) break;
      if (disable_cycle >= 0 && lane_free[lane] > disable_cycle) break;
      start_of[memory] = lane_free[lane];
      lane_of[memory]  = lane;
      want_starts[lane].push_back('{cycle: start_of[memory], memory: memory});
      foreach (records[memory][index]) begin
        longint at = start_of[memory] + RecordDelay + records[memory][index].index;
        if (disable_cycle < 0 || at <= disable_cycle) begin
          enf_mem_fail_t fail;
          fail = '0;
          fail.valid = 1'b1;
          fail.multi = records[memory][index].multi;
          fail.column1_valid = records[memory][index].column1_valid;
          fail.column1 = records[memory][index].column1_valid ? 8'(records[memory][index].column1) : '0;
          fail.column0_valid = 1'b1;
          fail.column0 = 8'(records[memory][index].column0);
          fail.row = 9'(records[memory][index].row);
          want_fails[lane].push_back('{cycle: at, fail: fail});
          timed.push_back('{cycle: at, lane: lane, record: records[memory][index]});
        end
      end
      if (disable_cycle < 0 || start_of[memory] + DoneDelay + operations[memory] <= disable_cycle) begin
        longint done_at = start_of[memory] + DoneDelay + operations[memory];
        want_dones[lane].push_back('{cycle: done_at, memory: memory});
        ref_tested[memory] = 1'b1;
        if (records[memory].size() > 0) begin
          ref_failed[memory] = 1'b1;
          ref_fail = 1'b1;
        end
        lane_free[lane] = done_at + 1;
        if (done_at > last_done) last_done = done_at;
      end else begin
        lane_free[lane] = -1;
        last_done = disable_cycle + 1;
      end
    end

    // a disable counts while a memory is in test or waits for a lane
    stopped = disable_cycle >= 0 && (first_start < 0 ? requested > 0 : disable_cycle <= last_done);
    if (s.disable_before_grant && disable_cycle >= 0) stopped = 1'b1;

    // lane events and records, cycle by cycle
    for (int lane = 0; lane < LaneCount; lane++) begin
      if (starts[lane] != want_starts[lane]) begin
        fail_check(
            $sformatf(
            "%s: lane %0d starts %p, expected %p", label, lane, starts[lane], want_starts[lane]));
      end
      if (dones[lane] != want_dones[lane]) begin
        fail_check(
            $sformatf(
            "%s: lane %0d done pulses %p, expected %p", label, lane, dones[lane], want_dones[lane]
            ));
      end
      if (fails[lane].size() != want_fails[lane].size()) begin
        fail_check($sformatf(
                   "%s: lane %0d has %0d fail records, expected %0d",
                   label,
                   lane,
                   fails[lane].size(),
                   want_fails[lane].size()
                   ));
      end
      foreach (want_fails[lane][index]) begin
        lane_fail_t seen;
        if (index >= fails[lane].size()) break;
        seen = fails[lane][index];
        if (!seen.fail.column1_valid) seen.fail.column1 = '0;
        if (seen != want_fails[lane][index]) begin
          fail_check($sformatf(
                     "%s: lane %0d record %0d %p, expected %p",
                     label,
                     lane,
                     index,
                     seen,
                     want_fails[lane][index]
                     ));
          break;
        end
      end
    end

    // one operation a cycle from the third cycle after the start
    for (int memory = 0; memory < Memories; memory++) begin
      longint count = 0;
      if (start_of[memory] >= 0) begin
        count = operations[memory];
        if (disable_cycle >= 0 && start_of[memory] + RequestDelay + count - 1 > disable_cycle) begin
          count = disable_cycle - (start_of[memory] + RequestDelay) + 1;
          if (count < 0) count = 0;
        end
      end
      if (request_cycles[memory].size() != count) begin
        fail_check($sformatf(
                   "%s: memory %0d saw %0d requests, expected %0d",
                   label,
                   memory,
                   request_cycles[memory].size(),
                   count
                   ));
      end else if (count > 0 && (request_cycles[memory][0] != start_of[memory] + RequestDelay ||
                                 request_cycles[memory][count-1] !=
                                 start_of[memory] + RequestDelay + count - 1)) begin
        fail_check($sformatf(
                   "%s: memory %0d requests in cycles %0d to %0d, start %0d",
                   label,
                   memory,
                   request_cycles[memory][0],
                   request_cycles[memory][count-1],
                   start_of[memory]
                   ));
      end
    end

    // memory fail log takes the records of one cycle in lane order
    timed.sort() with (item.cycle * LaneCount + item.lane);
    foreach (timed[index]) log_record(timed[index].record);

    if (stopped) begin
      record_error(7);
      if (aborts.size() != 1 || aborts[0] != disable_cycle + 1) begin
        fail_check($sformatf(
                   "%s: abort pulses %p, disable in cycle %0d", label, aborts, disable_cycle));
      end
    end else if (aborts.size() != 0) begin
      fail_check($sformatf("%s: abort without a disable", label));
    end
    if (request_changes != (requested > 0 ? 2 : 0)) begin
      fail_check($sformatf("%s: request changed %0d times", label, request_changes));
    end
    ref_done = 1'b1;
    ref_select = s.select;
    ref_setup = s.setup;
    ref_requested = requested;
    ref_granted = granted_value;
    if (s.second_packet) record_error(2);
    check_state(label);
  endtask

  // refused packet: only the command error register changes
  task automatic refuse(input session_t s, input bit scan_busy, input bit repair_busy,
                        input int code, input string label);
    logic [31:0] payload[$];
    clear_observations();
    packet_words(s, payload);
    scan_mbist_busy   <= scan_busy;
    repair_mbist_busy <= repair_busy;
    send_packet(4'(OP_MBIST), payload, 1'b1);
    scan_mbist_busy   <= 1'b0;
    repair_mbist_busy <= 1'b0;
    repeat (6) @(negedge clk);
    record_error(code);
    if (busy_seen || request_changes != 0) fail_check({label, ": refused packet started"});
    check_state(label);
  endtask

  // a refused packet and an action error in one cycle: both count, the action's code is last
  task automatic refuse_with_action_error(input session_t s, input int code, input string label);
    logic [31:0] payload[$];
    clear_observations();
    packet_words(s, payload);
    send_packet(4'(OP_MBIST), payload, 1'b1, code);
    repeat (6) @(negedge clk);
    record_error(3);
    record_error(code);
    ref_irq--;
    check_state(label);
  endtask

  // packets that must leave no trace
  task automatic ignored(input session_t s, input logic [3:0] opcode, input bit trailer_ok,
                         input string label);
    logic [31:0] payload[$];
    clear_observations();
    packet_words(s, payload);
    if (opcode != 4'(OP_MBIST)) payload = payload[0:2];
    send_packet(opcode, payload, trailer_ok);
    repeat (6) @(negedge clk);
    if (busy_seen || request_changes != 0) fail_check({label, ": ignored packet started"});
    check_state(label);
  endtask

  task automatic clear_results(input string label);
    @(posedge clk);
    repair_mbist_clear <= 1'b1;
    @(posedge clk);
    repair_mbist_clear <= 1'b0;
    repeat (2) @(negedge clk);
    clear_reference_results();
    check_state(label);
  endtask

  task automatic repair_errors(input int count, input string label);
    for (int index = 0; index < count; index++) begin
      int code = index % 4 == 0 ? 2 : index % 4 == 1 ? 4 : index % 4 == 2 ? 5 : 6;
      @(posedge clk);
      repair_mbist_error <= '{valid: 1'b1, code: enf_cmd_error_e'(code)};
      @(posedge clk);
      repair_mbist_error <= '0;
      record_error(code);
    end
    repeat (3) @(negedge clk);
    check_state(label);
  endtask

  // partition reset in the middle of a session, then a packet right after it
  task automatic reset_mid_session(input session_t s, input string label);
    logic [31:0] payload[$];
    clear_observations();
    packet_words(s, payload);
    cap = 4;
    grant_delay = 0;
    send_packet(4'(OP_MBIST), payload, 1'b1);
    wait_first_start();
    repeat ($urandom_range(5, 200)) @(posedge clk);
    rst_n <= 1'b0;
    repeat (2) @(negedge clk);
    if (mem_req != '0 || node_sched_request != '0 || mbist_status != '0 ||
        mbist_status_log != '0 || mbist_bira_start != '0 || mbist_bira_fail != '0 ||
        mbist_bira_done != '0 || mbist_bira_abort || mbist_irq_error || mbist_scan_busy ||
        mbist_repair_busy) begin
      fail_check({label, ": outputs not zero in reset"});
    end
    reset_reference();
    request_value = 0;
    @(posedge clk);
    rst_n <= 1'b1;
  endtask

  // generators
  function automatic logic [31:0] element_word(bit legal);
    logic [31:0] word;
    int op_count;
    if (!legal) return $urandom;
    op_count = $urandom_range(0, 3);
    word = '0;
    word[1:0] = 2'($urandom_range(0, 2));
    word[3:2] = 2'(op_count);
    for (int op = 0; op < 4; op++) begin
      word[4+3*op+:3] = op <= op_count ? 3'($urandom_range(0, 3)) : 3'($urandom_range(0, 7));
    end
    return word;
  endfunction

  function automatic session_t random_session(int max_memories);
    session_t s;
    int algorithm;
    int count;
    int roll = $urandom_range(0, 99);
    s.select = '0;
    for (int pick = 0; pick < $urandom_range(1, max_memories); pick++) begin
      s.select[$urandom_range(0, 31)] = 1'b1;
    end
    algorithm = roll < 50 ? 0 : roll < 75 ? 1 : 2;
    count = $urandom_range(1, 8);
    s.setup = '0;
    s.setup[2:0] = 3'($urandom_range(1, 4));
    s.setup[7:4] = 4'($urandom_range(1, 15));
    s.setup[8] = 1'($urandom_range(0, 1));
    s.setup[11:9] = 3'(algorithm);
    s.setup[15:12] = algorithm == 0 ? 4'(count) : 4'($urandom_range(0, 15));
    for (int element = 0; element < 8; element++) begin
      s.elements[element] = element_word(algorithm == 0 && element < count);
    end
    s.cap = $urandom_range(1, 4);
    s.grant_delay = $urandom_range(0, 6);
    s.disable_after = -1;
    s.disable_before_grant = 1'b0;
    s.second_packet = 1'b0;
    return s;
  endfunction

  function automatic session_t builtin_session(int algorithm, int backgrounds, bit fast_column,
                                               int lanes, logic [31:0] select);
    session_t s = random_session(1);
    s.select = select;
    s.setup = '0;
    s.setup[2:0] = 3'(lanes);
    s.setup[7:4] = 4'(backgrounds);
    s.setup[8] = fast_column;
    s.setup[11:9] = 3'(algorithm);
    s.cap = 4;
    return s;
  endfunction

  // illegal variants, one field each
  function automatic session_t illegal_session(int variant);
    session_t s = random_session(4);
    s.setup[11:9]  = 3'd0;
    s.setup[15:12] = 4'd8;
    for (int element = 0; element < 8; element++) s.elements[element] = element_word(1'b1);
    case (variant)
      0: s.setup[2:0] = 3'd0;
      1: s.setup[2:0] = 3'($urandom_range(5, 7));
      2: s.setup[7:4] = 4'd0;
      3: s.setup[11:9] = 3'($urandom_range(3, 7));
      4: s.setup[15:12] = 4'd0;
      5: s.setup[15:12] = 4'($urandom_range(9, 15));
      6: s.setup[3] = 1'b1;
      7: s.setup[16+$urandom_range(0, 15)] = 1'b1;
      8: s.elements[$urandom_range(0, 7)][1:0] = 2'd3;
      9: begin
        int element = $urandom_range(0, 7);
        int op = $urandom_range(0, int'(s.elements[element][3:2]));
        s.elements[element][4+3*op+2] = 1'b1;
      end
      default: s.elements[$urandom_range(0, 7)][16+$urandom_range(0, 15)] = 1'b1;
    endcase
    return s;
  endfunction

  initial begin
    int sessions;
    session_t s;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("sessions=%d", sessions)) sessions = 30;
    void'($urandom(seed));
    watchdog_limit = 2 * (DirectedCycles + longint'(sessions) * SessionCycles);
    cycle = 0;
    errors = 0;
    irq_pulses = 0;
    ref_irq = 0;
    request_value = 0;
    busy_before = 1'b0;
    rst_n = 1'b0;
    sched_node_grant = '0;
    cap = 4;
    grant_delay = 0;
    for (int memory = 0; memory < Memories; memory++) begin
      sram[memory] = new(memory);
      image[memory] = new(memory);
      mem_rdata[memory] = '0;
    end
    reset_phase(0);

    // built-in algorithms, every background and both orders
    run_session(builtin_session(1, 15, 1'b0, 4, 32'hFFFF_FFFF), "march_c_minus_fast_row");
    run_session(builtin_session(1, 15, 1'b1, 4, 32'h0F0F_F0F0), "march_c_minus_fast_column");
    run_session(builtin_session(2, 5, 1'b1, 2, 32'h3333_CCCC), "mats_plus_fast_column");
    run_session(builtin_session(2, 10, 1'b0, 3, 32'hFFFF_0000), "mats_plus_fast_row");

    // programmed algorithm and a clipped grant
    s = random_session(8);
    s.setup[11:9] = 3'd0;
    s.setup[15:12] = 4'd8;
    for (int element = 0; element < 8; element++) s.elements[element] = element_word(1'b1);
    s.cap = 2;
    s.setup[2:0] = 3'd4;
    run_session(s, "program_clipped_grant");

    // no valid memory selected
    s = builtin_session(1, 1, 1'b0, 4, '0);
    for (int memory = 0; memory < Memories; memory++) begin
      if (!sram[memory].valid()) s.select[memory] = 1'b1;
    end
    run_session(s, "no_valid_memory");

    // refusals, node state unchanged
    for (int variant = 0; variant < 11; variant++) begin
      refuse(illegal_session(variant), 1'b0, 1'b0, 3, $sformatf("illegal_%0d", variant));
    end
    refuse(random_session(3), 1'b1, 1'b0, 1, "scan_busy");
    refuse(random_session(3), 1'b0, 1'b1, 4, "repair_busy");
    refuse(illegal_session(2), 1'b1, 1'b1, 1, "scan_busy_illegal");
    refuse(illegal_session(0), 1'b0, 1'b1, 3, "illegal_repair_busy");
    s = builtin_session(1, 15, 1'b0, 2, 32'hFFFF_FFFF);
    s.second_packet = 1'b1;
    run_session(s, "session_busy");

    // ignored packets
    ignored(random_session(3), 4'(OP_MBIST), 1'b0, "bad_trailer");
    ignored(random_session(3), 4'(OP_CFG), 1'b1, "other_opcode");

    // disable in the middle of a session and before the grant
    s = builtin_session(1, 15, 1'b0, 3, 32'hFFFF_FFFF);
    s.disable_after = 700;
    run_session(s, "disable_mid_session");
    s = builtin_session(2, 1, 1'b0, 4, 32'h0000_00FF);
    s.grant_delay = 40;
    s.disable_after = 3;
    s.disable_before_grant = 1'b1;
    run_session(s, "disable_before_grant");

    // partition reset under traffic, then a session from the first cycle after it
    reset_mid_session(builtin_session(1, 15, 1'b0, 4, 32'hFFFF_FFFF), "reset_mid_session");
    run_session(builtin_session(1, 3, 1'b1, 4, 32'hFFFF_FFFF), "first_after_reset");

    // clear and command errors
    clear_results("clear_results");
    repair_errors(6, "repair_errors");
    refuse_with_action_error(illegal_session(4), 6, "refusal_and_action_error");
    run_session(builtin_session(2, 1, 1'b1, 1, 32'h0000_0F00), "after_clear");

    // random sessions, new memories every eight
    for (int index = 0; index < sessions; index++) begin
      if (index % 8 == 7) reset_phase(0);
      s = random_session(6);
      if ($urandom_range(0, 9) == 0) s.disable_after = $urandom_range(1, 300);
      if ($urandom_range(0, 19) == 0) clear_results($sformatf("random_clear_%0d", index));
      if ($urandom_range(0, 9) == 0) begin
        refuse(illegal_session($urandom_range(0, 10)), 1'b0, 1'b0, 3, $sformatf(
               "random_illegal_%0d", index));
      end
      run_session(s, $sformatf("random_%0d", index));
    end

    // log overflow and the saturating counts
    reset_phase(1);
    run_session(builtin_session(1, 15, 1'b0, 1, 32'h0000_0020), "overflow");
    repair_errors(260, "error_count_saturates");

    // the largest memory on one lane
    reset_phase(2);
    run_session(builtin_session(1, 1, 1'b0, 1, 32'h8000_0008), "largest_memory");

    if (errors == 0) $display("TEST PASSED (%0d cycles)", cycle);
    else $display("TEST FAILED (%0d errors)", errors);
    $finish;
  end

endmodule
