module enf_top
  import enf_pkg::*;
#(
    parameter int unsigned NODE_COUNT = 64,
    parameter bit ENABLE_COMPARE = 1'b1,
    parameter bit ENABLE_BIRA = 1'b1,
    parameter bit ENABLE_AXIS = 1'b1
) (
    input logic clk,
    input logic rst_n,

    // tap
    input  logic tck,
    input  logic trst_n,
    input  logic tms,
    input  logic tdi,
    output logic tdo,
    output logic tdo_en,

    // test port
    input  logic                 tp_in_valid,
    input  logic [WordWidth-1:0] tp_in_data,
    output logic                 tp_out_valid,
    output logic [WordWidth-1:0] tp_out_data,

    // axi4-stream in
    input  logic                 axis_in_tvalid,
    output logic                 axis_in_tready,
    input  logic [WordWidth-1:0] axis_in_tdata,
    input  logic                 axis_in_tlast,

    // axi4-stream out
    output logic                 axis_out_tvalid,
    input  logic                 axis_out_tready,
    output logic [WordWidth-1:0] axis_out_tdata,
    output logic                 axis_out_tlast,

    // apb4
    input  logic                    apb_psel,
    input  logic                    apb_penable,
    input  logic                    apb_pwrite,
    input  logic [ApbAddrWidth-1:0] apb_paddr,
    input  logic [   WordWidth-1:0] apb_pwdata,
    input  logic [             3:0] apb_pstrb,
    input  logic [             2:0] apb_pprot,
    output logic [   WordWidth-1:0] apb_prdata,
    output logic                    apb_pready,
    output logic                    apb_pslverr,

    output logic irq,

    // partitions
    input logic [NODE_COUNT-1:0] node_power_on,

    // scan chains and clock gates
    output logic [NODE_COUNT-1:0][ChainCount-1:0] scan_si,
    input  logic [NODE_COUNT-1:0][ChainCount-1:0] scan_so,
    output logic [NODE_COUNT-1:0]                 scan_en,
    output logic [NODE_COUNT-1:0]                 cg_en,

    // memories
    output enf_mem_req_t    [NODE_COUNT-1:0][MemPerNode-1:0]                   mem_req,
    input  logic            [NODE_COUNT-1:0][MemPerNode-1:0][MemDataWidth-1:0] mem_rdata,
    input  enf_mem_desc_t   [NODE_COUNT-1:0][MemPerNode-1:0]                   mem_desc,
    output enf_repair_reg_t [NODE_COUNT-1:0][MemPerNode-1:0]                   mem_repair,

    // efuse macro
    output logic                     fuse_read_en,
    output logic                     fuse_program_en,
    output logic [FuseAddrWidth-1:0] fuse_addr,
    output logic [ FuseBitWidth-1:0] fuse_bit,
    input  logic                     fuse_read_valid,
    input  logic [    WordWidth-1:0] fuse_read_data
);

  logic                                 core_rst_n;
  logic           [NODE_COUNT-1:0]      regs_node_enable;
  enf_ring_word_t                       ring_word          [NODE_COUNT+1];
  enf_ctrl_word_t                       ctrl_word          [NODE_COUNT+1];
  logic           [NODE_COUNT-1:0][2:0] node_sched_request;
  logic           [NODE_COUNT-1:0][2:0] sched_node_grant;
  logic           [NODE_COUNT-1:0]      node_regs_irq;

  // head and tail
  enf_head #(
      .NODE_COUNT    (NODE_COUNT),
      .ENABLE_COMPARE(ENABLE_COMPARE),
      .ENABLE_BIRA   (ENABLE_BIRA),
      .ENABLE_AXIS   (ENABLE_AXIS)
  ) u_head (
      .clk               (clk),
      .rst_n             (rst_n),
      .tck               (tck),
      .trst_n            (trst_n),
      .tms               (tms),
      .tdi               (tdi),
      .tdo               (tdo),
      .tdo_en            (tdo_en),
      .tp_in_valid       (tp_in_valid),
      .tp_in_data        (tp_in_data),
      .tp_out_valid      (tp_out_valid),
      .tp_out_data       (tp_out_data),
      .axis_in_tvalid    (axis_in_tvalid),
      .axis_in_tready    (axis_in_tready),
      .axis_in_tdata     (axis_in_tdata),
      .axis_in_tlast     (axis_in_tlast),
      .axis_out_tvalid   (axis_out_tvalid),
      .axis_out_tready   (axis_out_tready),
      .axis_out_tdata    (axis_out_tdata),
      .axis_out_tlast    (axis_out_tlast),
      .apb_psel          (apb_psel),
      .apb_penable       (apb_penable),
      .apb_pwrite        (apb_pwrite),
      .apb_paddr         (apb_paddr),
      .apb_pwdata        (apb_pwdata),
      .apb_pstrb         (apb_pstrb),
      .apb_pprot         (apb_pprot),
      .apb_prdata        (apb_prdata),
      .apb_pready        (apb_pready),
      .apb_pslverr       (apb_pslverr),
      .irq               (irq),
      .fuse_read_en      (fuse_read_en),
      .fuse_program_en   (fuse_program_en),
      .fuse_addr         (fuse_addr),
      .fuse_bit          (fuse_bit),
      .fuse_read_valid   (fuse_read_valid),
      .fuse_read_data    (fuse_read_data),
      .core_rst_n        (core_rst_n),
      .regs_node_enable  (regs_node_enable),
      .ingress_ring_word (ring_word[0]),
      .ring_egress_word  (ring_word[NODE_COUNT]),
      .master_ring_word  (ctrl_word[0]),
      .ring_master_word  (ctrl_word[NODE_COUNT]),
      .node_sched_request(node_sched_request),
      .sched_node_grant  (sched_node_grant),
      .node_regs_irq     (node_regs_irq)
  );

  // ring
  for (genvar node = 0; node < NODE_COUNT; node++) begin : g_node
    enf_node #(
        .ENABLE_COMPARE(ENABLE_COMPARE),
        .ENABLE_BIRA   (ENABLE_BIRA)
    ) u_node (
        .clk               (clk),
        .rst_n             (core_rst_n),
        .node_id           (NodeIdWidth'(node)),
        .node_power_on     (node_power_on[node]),
        .regs_node_enable  (regs_node_enable[node]),
        .ring_in_word      (ring_word[node]),
        .ring_out_word     (ring_word[node+1]),
        .ctrl_in_word      (ctrl_word[node]),
        .ctrl_out_word     (ctrl_word[node+1]),
        .node_sched_request(node_sched_request[node]),
        .sched_node_grant  (sched_node_grant[node]),
        .node_regs_irq     (node_regs_irq[node]),
        .scan_si           (scan_si[node]),
        .scan_so           (scan_so[node]),
        .scan_en           (scan_en[node]),
        .cg_en             (cg_en[node]),
        .mem_req           (mem_req[node]),
        .mem_rdata         (mem_rdata[node]),
        .mem_desc          (mem_desc[node]),
        .mem_repair        (mem_repair[node])
    );
  end

endmodule
