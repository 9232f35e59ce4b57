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

  // the netlist was synthesized with the parameters of the gate-level build only
  initial begin
    if (NODE_COUNT != `ENF_GATES_NODE_COUNT || !ENABLE_COMPARE || !ENABLE_BIRA || !ENABLE_AXIS) begin
      $fatal(1, "enf_top netlist synthesized with other parameters");
    end
  end

  enf_top_netlist u_netlist (
      .clk            (clk),
      .rst_n          (rst_n),
      .tck            (tck),
      .trst_n         (trst_n),
      .tms            (tms),
      .tdi            (tdi),
      .tdo            (tdo),
      .tdo_en         (tdo_en),
      .tp_in_valid    (tp_in_valid),
      .tp_in_data     (tp_in_data),
      .tp_out_valid   (tp_out_valid),
      .tp_out_data    (tp_out_data),
      .axis_in_tvalid (axis_in_tvalid),
      .axis_in_tready (axis_in_tready),
      .axis_in_tdata  (axis_in_tdata),
      .axis_in_tlast  (axis_in_tlast),
      .axis_out_tvalid(axis_out_tvalid),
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
      .irq            (irq),
      .node_power_on  (node_power_on),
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

  // hop monitors on the ring words and the core reset, rebuilt from flops of the netlist
  logic [RingWordWidth-1:0] ring_word_probe  [NODE_COUNT+1];
  logic                     core_rst_n_probe;

  `include "enf_gates_ring.svh"

  for (genvar node = 0; node < NODE_COUNT; node++) begin : g_hop
    enf_hop_monitor u_hop_monitor (
        .clk          (clk),
        .rst_n        (core_rst_n_probe),
        .node_id      (NodeIdWidth'(node)),
        .ring_in_word (enf_ring_word_t'(ring_word_probe[node])),
        .ring_out_word(enf_ring_word_t'(ring_word_probe[node+1]))
    );
  end

endmodule
