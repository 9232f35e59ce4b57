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
  localparam time TckPeriod = 20000ps;
  localparam longint unsigned DefaultCycleLimit = 400000;

  logic                                                                  clk;
  logic                                                                  tck;
  logic                                                                  tms;
  logic                                                                  tdi;
  logic                                                                  tdo;
  logic                                                                  tdo_en;

  logic                                                                  axis_in_tvalid;
  logic                                                                  axis_in_tready;
  logic            [    WordWidth-1:0]                                   axis_in_tdata;
  logic                                                                  axis_in_tlast;
  logic                                                                  axis_out_tready;
  logic            [    WordWidth-1:0]                                   axis_out_tdata;
  logic                                                                  axis_out_tlast;

  logic                                                                  apb_psel;
  logic                                                                  apb_penable;
  logic                                                                  apb_pwrite;
  logic            [ ApbAddrWidth-1:0]                                   apb_paddr;
  logic            [    WordWidth-1:0]                                   apb_pwdata;
  logic            [              3:0]                                   apb_pstrb;
  logic            [              2:0]                                   apb_pprot;
  logic            [    WordWidth-1:0]                                   apb_prdata;
  logic                                                                  apb_pready;
  logic                                                                  apb_pslverr;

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

  // clocks
  initial begin
    clk = 1'b0;
    forever #(ClockPeriod / 2) clk = ~clk;
  end

  initial begin
    tck = 1'b0;
    forever #(TckPeriod / 2) tck = ~tck;
  end

  always @(posedge clk) cycle_count <= cycle_count + 1;

  // idle inputs
  assign tms = 1'b1;
  assign tdi = 1'b0;
  assign axis_in_tvalid = 1'b0;
  assign axis_in_tdata = '0;
  assign axis_in_tlast = 1'b0;
  assign axis_out_tready = 1'b1;
  assign apb_psel = 1'b0;
  assign apb_penable = 1'b0;
  assign apb_pwrite = 1'b0;
  assign apb_paddr = '0;
  assign apb_pwdata = '0;
  assign apb_pstrb = '0;
  assign apb_pprot = '0;
  assign mem_rdata = '0;
  assign mem_desc = '0;
  assign fuse_read_valid = 1'b0;
  assign fuse_read_data = '0;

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
      .tck            (tck),
      .trst_n         (tb_if.trst_n),
      .tms            (tms),
      .tdi            (tdi),
      .tdo            (tdo),
      .tdo_en         (tdo_en),
      .tp_in_valid    (tb_if.tp_in_valid),
      .tp_in_data     (tb_if.tp_in_data),
      .tp_out_valid   (tb_if.tp_out_valid),
      .tp_out_data    (tb_if.tp_out_data),
      .axis_in_tvalid (axis_in_tvalid),
      .axis_in_tready (axis_in_tready),
      .axis_in_tdata  (axis_in_tdata),
      .axis_in_tlast  (axis_in_tlast),
      .axis_out_tvalid(tb_if.axis_out_tvalid),
      .axis_out_tready(axis_out_tready),
      .axis_out_tdata (axis_out_tdata),
      .axis_out_tlast (axis_out_tlast),
      .apb_psel       (apb_psel),
      .apb_penable    (apb_penable),
      .apb_pwrite     (apb_pwrite),
      .apb_paddr      (apb_paddr),
      .apb_pwdata     (apb_pwdata),
      .apb_pstrb      (apb_pstrb),
      .apb_pprot      (apb_pprot),
      .apb_prdata     (apb_prdata),
      .apb_pready     (apb_pready),
      .apb_pslverr    (apb_pslverr),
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

  // Node enables come from the register block, which is not built yet, so a test that disables
  // a node overrides the top's enable vector.
  initial begin
    wait (tb_if.node_enable_forced);
    force u_top.regs_node_enable = tb_if.node_enable[NODE_COUNT-1:0];
  end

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
    random_seed(seed);
    $display("test %s seed %0d nodes %0d compare %0b bira %0b axis %0b", test_name, seed,
             NODE_COUNT, ENABLE_COMPARE, ENABLE_BIRA, ENABLE_AXIS);
    env  = new(tb_if, NODE_COUNT, ENABLE_COMPARE, ENABLE_AXIS, seed);
    test = enf_test_factory(test_name, env);
    if (test == null) begin
      $display("TEST FAILED unknown test %s", test_name);
      $finish;
    end
    test.run();
    $finish;
  end

endmodule
