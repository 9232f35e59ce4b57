`timescale 1ps / 1ps

module tb_gates_reset
  import enf_pkg::*;
#(
    parameter int unsigned NODE_COUNT = 1,
    parameter int unsigned RESET_TCK_CYCLES = 4,
    parameter int unsigned CHECK_CYCLES = 200
);

  localparam time ClockPeriod = 2604ps;
  localparam time TckPeriod = 20000ps;
  localparam int unsigned ControlBits = 10 + NODE_COUNT * (2 + MemPerNode * 6);
  localparam int unsigned MemReqWidth = $bits(enf_mem_req_t);
  localparam int unsigned RepairWidth = $bits(enf_repair_reg_t);

  logic clk;
  logic rst_n;
  logic tck;
  logic trst_n;

  logic tdo;
  logic tdo_en;
  logic tp_out_valid;
  logic [WordWidth-1:0] tp_out_data;
  logic axis_in_tready;
  logic axis_out_tvalid;
  logic [WordWidth-1:0] axis_out_tdata;
  logic axis_out_tlast;
  logic [WordWidth-1:0] apb_prdata;
  logic apb_pready;
  logic apb_pslverr;
  logic irq;
  logic [NODE_COUNT-1:0][ChainCount-1:0] scan_si;
  logic [NODE_COUNT-1:0] scan_en;
  logic [NODE_COUNT-1:0] cg_en;
  // flat vectors, because icarus showed these ports unknown as arrays of packed structs
  logic [NODE_COUNT*MemPerNode*MemReqWidth-1:0] mem_req;
  logic [NODE_COUNT*MemPerNode*RepairWidth-1:0] mem_repair;
  logic fuse_read_en;
  logic fuse_program_en;
  logic [FuseAddrWidth-1:0] fuse_addr;
  logic [FuseBitWidth-1:0] fuse_bit;

  int unsigned cycle;
  int unsigned control_index;
  int unsigned control_checked;
  int unsigned control_unknown;
  int unsigned data_unknown;
  int unsigned first_unknown[ControlBits];

  // idle inputs, every partition powered and no memory present
  enf_top u_top (
      .clk            (clk),
      .rst_n          (rst_n),
      .tck            (tck),
      .trst_n         (trst_n),
      .tms            (1'b1),
      .tdi            (1'b0),
      .tdo            (tdo),
      .tdo_en         (tdo_en),
      .tp_in_valid    (1'b0),
      .tp_in_data     ('0),
      .tp_out_valid   (tp_out_valid),
      .tp_out_data    (tp_out_data),
      .axis_in_tvalid (1'b0),
      .axis_in_tready (axis_in_tready),
      .axis_in_tdata  ('0),
      .axis_in_tlast  (1'b0),
      .axis_out_tvalid(axis_out_tvalid),
      .axis_out_tready(1'b1),
      .axis_out_tdata (axis_out_tdata),
      .axis_out_tlast (axis_out_tlast),
      .apb_psel       (1'b0),
      .apb_penable    (1'b0),
      .apb_pwrite     (1'b0),
      .apb_paddr      ('0),
      .apb_pwdata     ('0),
      .apb_pstrb      ('0),
      .apb_pprot      ('0),
      .apb_prdata     (apb_prdata),
      .apb_pready     (apb_pready),
      .apb_pslverr    (apb_pslverr),
      .irq            (irq),
      .node_power_on  ({NODE_COUNT{1'b1}}),
      .scan_si        (scan_si),
      .scan_so        ('0),
      .scan_en        (scan_en),
      .cg_en          (cg_en),
      .mem_req        (mem_req),
      .mem_rdata      ('0),
      .mem_desc       ('0),
      .mem_repair     (mem_repair),
      .fuse_read_en   (fuse_read_en),
      .fuse_program_en(fuse_program_en),
      .fuse_addr      (fuse_addr),
      .fuse_bit       (fuse_bit),
      .fuse_read_valid(1'b0),
      .fuse_read_data ('0)
  );

  // clocks
  initial begin
    clk = 1'b0;
    forever #(ClockPeriod / 2) clk = ~clk;
  end

  initial begin
    tck = 1'b0;
    forever #(TckPeriod / 2) tck = ~tck;
  end

  // control bits fail the check, each listed at its first unknown cycle, and data bits are only
  // counted
  task automatic check_control(input string name, input logic value);
    if (value !== 1'b0 && value !== 1'b1) begin
      control_unknown++;
      if (first_unknown[control_index] == 0) begin
        first_unknown[control_index] = cycle;
        $display("UNKNOWN control output %s is %b in cycle %0d after reset", name, value, cycle);
      end
    end
    control_index++;
  endtask

  task automatic count_data(input logic [WordWidth-1:0] value);
    for (int bit_index = 0; bit_index < WordWidth; bit_index++) begin
      if (value[bit_index] !== 1'b0 && value[bit_index] !== 1'b1) data_unknown++;
    end
  endtask

  task automatic check_outputs();
    logic            [ChainCount-1:0] chains;
    enf_mem_req_t                     request;
    enf_repair_reg_t                  repair;
    control_index = 0;
    check_control("tdo_en", tdo_en);
    check_control("tp_out_valid", tp_out_valid);
    check_control("axis_in_tready", axis_in_tready);
    check_control("axis_out_tvalid", axis_out_tvalid);
    check_control("axis_out_tlast", axis_out_tlast);
    check_control("apb_pready", apb_pready);
    check_control("apb_pslverr", apb_pslverr);
    check_control("irq", irq);
    check_control("fuse_read_en", fuse_read_en);
    check_control("fuse_program_en", fuse_program_en);
    for (int node = 0; node < NODE_COUNT; node++) begin
      check_control($sformatf("scan_en[%0d]", node), scan_en[node]);
      check_control($sformatf("cg_en[%0d]", node), cg_en[node]);
      for (int memory = 0; memory < MemPerNode; memory++) begin
        int unsigned index = node * MemPerNode + memory;
        string prefix = $sformatf("[%0d][%0d]", node, memory);
        request = mem_req[index*MemReqWidth+:MemReqWidth];
        repair  = mem_repair[index*RepairWidth+:RepairWidth];
        check_control({"mem_req", prefix, ".rd_en"}, request.rd_en);
        check_control({"mem_req", prefix, ".wr_en"}, request.wr_en);
        check_control({"mem_repair", prefix, ".row0_enable"}, repair.row0_enable);
        check_control({"mem_repair", prefix, ".row1_enable"}, repair.row1_enable);
        check_control({"mem_repair", prefix, ".column0_enable"}, repair.column0_enable);
        check_control({"mem_repair", prefix, ".column1_enable"}, repair.column1_enable);
        count_data(WordWidth'(request.rd_addr));
        count_data(WordWidth'(request.wr_addr));
        count_data(request.wr_data);
        count_data(WordWidth'({repair.row1, repair.row0}));
        count_data(WordWidth'({repair.column1, repair.column0}));
      end
      chains = scan_si[node];
      count_data(chains[31:0]);
      count_data(chains[63:32]);
    end
    count_data(tp_out_data);
    count_data(axis_out_tdata);
    count_data(apb_prdata);
    count_data(WordWidth'({tdo, fuse_addr, fuse_bit}));
    control_checked = control_index;
  endtask

  // both resets held over a few tck cycles, then released together at a falling clk edge
  initial begin
    rst_n  = 1'b0;
    trst_n = 1'b0;
    cycle  = 0;
    for (int index = 0; index < ControlBits; index++) first_unknown[index] = 0;
    repeat (RESET_TCK_CYCLES) @(posedge tck);
    @(negedge clk);
    rst_n  = 1'b1;
    trst_n = 1'b1;

    repeat (CHECK_CYCLES) begin
      @(negedge clk);
      cycle++;
      check_outputs();
    end

    $display("checked %0d control output bits in each of %0d cycles, %0d unknown samples",
             control_checked, CHECK_CYCLES, control_unknown);
    $display("unknown data output samples %0d", data_unknown);
    if (control_checked != ControlBits || control_unknown != 0) $display("TEST FAILED");
    else $display("TEST PASSED");
    $finish;
  end

endmodule
