class enf_apb_result;
  bit              completed;
  bit              slverr;
  enf_word_t       rdata;
  longint unsigned setup_edge;
  longint unsigned complete_edge;
  int unsigned     wait_states;
endclass

class enf_apb_driver;
  virtual enf_apb_if vif;
  int unsigned       node_count;
  int unsigned       gap_max;
  int unsigned       timeout;
  bit                window_bounded;
  bit                trace;
  bit                quiet;
  semaphore          lock;
  int unsigned       transfers;
  int unsigned       failures;
  longint unsigned   release_edge;

  function new(input virtual enf_apb_if vif, input int unsigned node_count);
    this.vif = vif;
    this.node_count = node_count;
    gap_max = 3;
    timeout = 20000;
    window_bounded = 1'b0;
    trace = $test$plusargs("trace_apb");
    lock = new(1);
    fork
      watch_reset();
    join_none
  endfunction

  // first edge that samples rst_n high after a core reset
  task watch_reset();
    bit low = 1'b0;
    forever begin
      @(negedge vif.clk);
      #1;
      if (!vif.rst_n) low = 1'b1;
      else if (low) begin
        low = 1'b0;
        release_edge = cycle_count + 1;
      end
    end
  endtask

  function void idle_bus();
    vif.psel = 1'b0;
    vif.penable = 1'b0;
    vif.pwrite = 1'b0;
    vif.paddr = '0;
    vif.pwdata = '0;
    vif.pstrb = '0;
    vif.pprot = '0;
  endfunction

  // Every phase is driven after a falling edge and sampled at the next rising edge, so the
  // completer's outputs are read half a cycle after the drive, once they have settled.
  task transfer(input bit write, input logic [ApbAddrWidth-1:0] addr, input enf_word_t wdata,
                output enf_apb_result result, input longint unsigned start_edge = 0,
                input bit no_gap = 1'b0);
    bit node_window;
    int unsigned node;
    int unsigned cycles;
    result = new();
    lock.get();
    node_window = addr[15];
    node = int'(addr[14:9]);
    if (!no_gap) repeat (random_range(0, gap_max)) @(negedge vif.clk);
    while (cycle_count + 1 < start_edge) @(negedge vif.clk);

    // setup phase
    vif.psel = 1'b1;
    vif.penable = 1'b0;
    vif.pwrite = write;
    vif.paddr = addr;
    vif.pwdata = write ? wdata : random_word();
    vif.pstrb = write ? 4'(random_word()) : 4'h0;
    vif.pprot = 3'(random_word());
    result.setup_edge = cycle_count + 1;
    @(negedge vif.clk);

    // access phase
    vif.penable = 1'b1;
    cycles = 0;
    forever begin
      #1;
      if (!vif.rst_n) begin
        check(!vif.pready, "apb: pready high during core reset");
        break;
      end
      if (vif.pready) begin
        result.completed = 1'b1;
        result.slverr = vif.pslverr;
        result.rdata = vif.prdata;
        result.complete_edge = cycle_count + 1;
        result.wait_states = cycles;
        break;
      end
      cycles++;
      if (cycles > timeout) break;
      @(negedge vif.clk);
    end
    @(negedge vif.clk);
    idle_bus();
    lock.put();

    transfers++;
    if (trace) begin
      $display("[%0d] apb %s %04h %08h -> %s %08h err=%0b waits=%0d", cycle_count,
               write ? "write" : "read", addr, wdata, result.completed ? "done" : "stalled",
               result.rdata, result.slverr, result.wait_states);
    end

    // completion rules
    if (!result.completed) begin
      failures++;
      if (vif.rst_n && !quiet)
        check(1'b0, $sformatf("apb: transfer to %04h never completed", addr));
      return;
    end

    // a transfer near a core reset waits until the core can answer, from the second cycle
    // after the release edge. an absent node answers as a block register does.
    if (!node_window || node >= node_count) begin
      longint unsigned ready_cycle = result.setup_edge;
      longint unsigned open_cycle = release_edge + 1;
      if (ready_cycle < open_cycle) ready_cycle = open_cycle;
      check(result.complete_edge == ready_cycle + 1, $sformatf(
            "apb: %04h set up at edge %0d completed at edge %0d, expected %0d (release at %0d)",
            addr,
            result.setup_edge,
            result.complete_edge,
            ready_cycle + 1,
            release_edge
            ));
    end else if (window_bounded) begin
      longint unsigned open_cycle = result.setup_edge;
      if (open_cycle < release_edge + 5) open_cycle = release_edge + 5;
      check(result.complete_edge < open_cycle + node_count + 9, $sformatf(
            "apb: window access %04h set up at edge %0d completed at edge %0d, bound %0d",
            addr,
            result.setup_edge,
            result.complete_edge,
            open_cycle + node_count + 8
            ));
    end
    if (node_window && node >= node_count) begin
      check(result.slverr, $sformatf("apb: access to absent node %0d without pslverr", node));
    end
  endtask

  task write(input logic [ApbAddrWidth-1:0] addr, input enf_word_t data, output bit slverr);
    enf_apb_result result;
    transfer(1'b1, addr, data, result);
    slverr = result.slverr || !result.completed;
  endtask

  task read(input logic [ApbAddrWidth-1:0] addr, output enf_word_t data, output bit slverr);
    enf_apb_result result;
    transfer(1'b0, addr, '0, result);
    data   = result.rdata;
    slverr = result.slverr || !result.completed;
  endtask

  static function logic [ApbAddrWidth-1:0] node_addr(input int unsigned node,
                                                     input int unsigned register);
    return ApbAddrWidth'(32'h8000 + node * 32'h200 + register * 4);
  endfunction
endclass
