module tb_top
  import enf_pkg::*;
  import enf_tb_pkg::*;
  import enf_tb_env_pkg::*;
#(
    parameter int unsigned NODE_COUNT = 64,
    parameter bit ENABLE_COMPARE = 1'b1,
    parameter bit ENABLE_BIRA = 1'b1,
    parameter bit ENABLE_AXIS = 1'b1
);

  timeunit 1ps; timeprecision 1ps;

  localparam time ClockPeriod = 2604ps;
  localparam longint unsigned DefaultCycleLimit = 400000;

  logic                                                                  clk;

  logic            [   NODE_COUNT-1:0][ChainCount-1:0]                   scan_si;
  logic            [   NODE_COUNT-1:0][ChainCount-1:0]                   scan_so;
  logic            [   NODE_COUNT-1:0]                                   scan_en;
  logic            [   NODE_COUNT-1:0]                                   cg_en;
  enf_mem_req_t    [   NODE_COUNT-1:0][MemPerNode-1:0]                   mem_req;
  logic            [   NODE_COUNT-1:0][MemPerNode-1:0][MemDataWidth-1:0] mem_rdata;
  enf_mem_desc_t   [   NODE_COUNT-1:0][MemPerNode-1:0]                   mem_desc;
  enf_repair_reg_t [   NODE_COUNT-1:0][MemPerNode-1:0]                   mem_repair;

  logic                                                                  fuse_read_en;
  logic                                                                  fuse_program_en;
  logic            [FuseAddrWidth-1:0]                                   fuse_addr;
  logic            [ FuseBitWidth-1:0]                                   fuse_bit;
  logic                                                                  fuse_read_valid;
  logic            [    WordWidth-1:0]                                   fuse_read_data;

  enf_tb_if tb_if (.clk(clk));
  enf_apb_if apb_if (.clk(clk));
  enf_tap_if tap_if ();
  enf_axis_if axis_if (.clk(clk));

  assign apb_if.rst_n = tb_if.rst_n;
  assign axis_if.rst_n = tb_if.rst_n;
  assign tb_if.axis_out_tvalid = axis_if.out_tvalid;

  // clocks
  initial begin
    clk = 1'b0;
    forever #(ClockPeriod / 2) clk = ~clk;
  end

  always @(posedge clk) cycle_count <= cycle_count + 1;

  enf_efuse_model u_efuse (
      .clk            (clk),
      .rst_n          (tb_if.rst_n),
      .fuse_read_en   (fuse_read_en),
      .fuse_program_en(fuse_program_en),
      .fuse_addr      (fuse_addr),
      .fuse_bit       (fuse_bit),
      .fuse_read_valid(fuse_read_valid),
      .fuse_read_data (fuse_read_data)
  );

  // repair outputs, for the load time measured at the ports
  enf_repair_reg_t [NODE_COUNT-1:0][MemPerNode-1:0] previous_repair;

  always @(negedge clk) begin
    if (tb_if.rst_n && mem_repair != previous_repair) begin
      repair_change_edge = cycle_count;
      repair_changes++;
    end
    if (mem_repair != previous_repair) begin
      for (int node = 0; node < NODE_COUNT; node++) begin
        for (int memory = 0; memory < MemPerNode; memory++) begin
          repair_outputs[node][memory] = mem_repair[node][memory];
        end
      end
    end
    previous_repair <= mem_repair;
  end

  // memories
  enf_sram_bank #(
      .NODE_COUNT(NODE_COUNT)
  ) u_memories (
      .clk       (clk),
      .mem_req   (mem_req),
      .mem_repair(mem_repair),
      .mem_rdata (mem_rdata),
      .mem_desc  (mem_desc)
  );

  initial enf_dv_pkg::mem_enable_bira = ENABLE_BIRA;

  enf_chain_bank #(
      .NODE_COUNT(NODE_COUNT)
  ) u_chains (
      .clk    (clk),
      .scan_si(scan_si),
      .scan_en(scan_en),
      .cg_en  (cg_en),
      .scan_so(scan_so)
  );

  enf_top #(
      .NODE_COUNT    (NODE_COUNT),
      .ENABLE_COMPARE(ENABLE_COMPARE),
      .ENABLE_BIRA   (ENABLE_BIRA),
      .ENABLE_AXIS   (ENABLE_AXIS)
  ) u_top (
      .clk            (clk),
      .rst_n          (tb_if.rst_n),
      .tck            (tap_if.tck),
      .trst_n         (tb_if.trst_n),
      .tms            (tap_if.tms),
      .tdi            (tap_if.tdi),
      .tdo            (tap_if.tdo),
      .tdo_en         (tap_if.tdo_en),
      .tp_in_valid    (tb_if.tp_in_valid),
      .tp_in_data     (tb_if.tp_in_data),
      .tp_out_valid   (tb_if.tp_out_valid),
      .tp_out_data    (tb_if.tp_out_data),
      .axis_in_tvalid (axis_if.in_tvalid),
      .axis_in_tready (axis_if.in_tready),
      .axis_in_tdata  (axis_if.in_tdata),
      .axis_in_tlast  (axis_if.in_tlast),
      .axis_out_tvalid(axis_if.out_tvalid),
      .axis_out_tready(axis_if.out_tready),
      .axis_out_tdata (axis_if.out_tdata),
      .axis_out_tlast (axis_if.out_tlast),
      .apb_psel       (apb_if.psel),
      .apb_penable    (apb_if.penable),
      .apb_pwrite     (apb_if.pwrite),
      .apb_paddr      (apb_if.paddr),
      .apb_pwdata     (apb_if.pwdata),
      .apb_pstrb      (apb_if.pstrb),
      .apb_pprot      (apb_if.pprot),
      .apb_prdata     (apb_if.prdata),
      .apb_pready     (apb_if.pready),
      .apb_pslverr    (apb_if.pslverr),
      .irq            (tb_if.irq),
      .node_power_on  (tb_if.node_power_on[NODE_COUNT-1:0]),
      .scan_si        (scan_si),
      .scan_so        (scan_so),
      .scan_en        (scan_en),
      .cg_en          (cg_en),
      .mem_req        (mem_req),
      .mem_rdata      (mem_rdata),
      .mem_desc       (mem_desc),
      .mem_repair     (mem_repair),
      .fuse_read_en   (fuse_read_en),
      .fuse_program_en(fuse_program_en),
      .fuse_addr      (fuse_addr),
      .fuse_bit       (fuse_bit),
      .fuse_read_valid(fuse_read_valid),
      .fuse_read_data (fuse_read_data)
  );

  // Without a register block a test that disables a node overrides the top's enable vector. The
  // netlist of the gate-level build has no such vector, so a test that needs it fails there.
`ifndef ENF_GATES
  initial begin
    wait (tb_if.node_enable_forced);
    force u_top.regs_node_enable = tb_if.node_enable[NODE_COUNT-1:0];
  end
`else
  initial begin
    wait (tb_if.node_enable_forced);
    $display("TEST FAILED the netlist has no node enable vector to force");
    $finish;
  end
`endif

  // watchdog
  initial begin
    longint unsigned cycle_limit;
    if (!$value$plusargs("max_cycles=%d", cycle_limit)) cycle_limit = DefaultCycleLimit;
    wait (cycle_count >= cycle_limit);
    $display("TEST FAILED watchdog: %0d cycles without an end of test", cycle_limit);
    $finish;
  end

  // test selection
  initial begin
    string       test_name;
    int unsigned seed;
    enf_env      env;
    enf_test     test;
    tb_if.node_count = NODE_COUNT;
    tail_node = NODE_COUNT - 1;
    if (!$value$plusargs("test=%s", test_name)) test_name = "top_unicast";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($value$plusargs("check_print_limit=%d", failure_print_limit));
    random_seed(seed);
    $display("test %s seed %0d nodes %0d compare %0b bira %0b axis %0b", test_name, seed,
             NODE_COUNT, ENABLE_COMPARE, ENABLE_BIRA, ENABLE_AXIS);
    env  = new(tb_if, NODE_COUNT, ENABLE_COMPARE, ENABLE_AXIS, seed);
    env.attach(apb_if, tap_if, axis_if, ENABLE_BIRA);
    test = enf_test_factory(test_name, env);
    if (test == null) begin
      $display("TEST FAILED unknown test %s", test_name);
      $finish;
    end
    test.run();
    $finish;
  end

endmodule
