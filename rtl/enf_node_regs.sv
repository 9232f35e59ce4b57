module enf_node_regs
  import enf_pkg::*;
  import enf_node_pkg::*;
(
    // clock and reset are read only by the bound checker
    /* verilator lint_off UNUSEDSIGNAL */
    input logic                   clk,
    input logic                   rst_n,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic [NodeIdWidth-1:0] node_id,

    // access from the control-ring stop, the requester and response fields are not read
    /* verilator lint_off UNUSEDSIGNAL */
    input  enf_ctrl_word_t                 stop_regs_access,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic           [WordWidth-1:0] regs_stop_data,
    output logic                           regs_stop_error,

    // router state
    input  logic router_regs_powered,
    input  logic router_regs_enabled,
    input  logic router_regs_available,
    input  logic router_regs_results_lost,
    input  logic router_regs_partition_on,
    output logic regs_router_clear_lost,

    // node status word and page read port, which also reads the staged configuration
    input  logic [WordWidth-1:0] status_regs_node_word,
    output logic [PageWidth-1:0] regs_status_page,
    output logic [PageWidth-1:0] regs_status_word,
    output logic                 regs_status_stage,
    input  logic [WordWidth-1:0] status_regs_page_word,

    // interrupts
    input  logic                  [NodeIrqBits-1:0] irq_regs_status,
    input  logic                  [NodeIrqBits-1:0] irq_regs_enable,
    output logic                  [NodeIrqBits-1:0] regs_irq_clear,
    output enf_irq_enable_write_t                   regs_irq_enable,

    // repair registers
    input  logic            [MemPerNode-1:0] repair_regs_unrepairable,
    output enf_slot_merge_t                  regs_repair_merge,
    output logic                             regs_repair_clear_fused,

    // partition registers
    output enf_cfg_stage_write_t regs_cfg_stage,
    output logic                 regs_cfg_commit,
    output enf_action_req_t      regs_action_req,
    output enf_store_remove_t    regs_store_remove
);

  localparam int unsigned ActionReservedLsb = 4;
  localparam int unsigned LostClearBit = 9;
  localparam int unsigned RemoveMaskLsb = 8;
  localparam logic [1:0] RepairPageHigh = 2'b10;

  typedef struct packed {
    logic [21:0]            reserved;
    logic                   results_lost;
    logic                   available;
    logic                   enabled;
    logic                   powered;
    logic [NodeIdWidth-1:0] node_id;
  } info_word_t;

  logic             [CtrlAddrWidth-1:0] addr;
  logic             [    WordWidth-1:0] data;
  logic                                 register_op;
  logic                                 write_op;
  logic                                 merge_op;

  logic                                 mapped;
  logic                                 in_partition;
  logic             [    WordWidth-1:0] read_data;
  logic                                 access_error;
  logic                                 write;

  info_word_t                           info_word;
  enf_node_status_t                     unavailable_word;
  logic             [    WordWidth-1:0] status_word;

  assign addr = stop_regs_access.addr;
  assign data = stop_regs_access.data;
  assign register_op = stop_regs_access.valid && stop_regs_access.op != CTRL_RING_MERGE;
  assign write_op = stop_regs_access.op == CTRL_RING_WRITE || stop_regs_access.op == CTRL_RING_BCAST;
  assign merge_op = stop_regs_access.valid && stop_regs_access.op == CTRL_RING_MERGE;

  // always-on words
  always_comb begin
    info_word              = '0;
    info_word.results_lost = router_regs_results_lost;
    info_word.available    = router_regs_available;
    info_word.enabled      = router_regs_enabled;
    info_word.powered      = router_regs_powered;
    info_word.node_id      = node_id;
  end

  always_comb begin
    unavailable_word              = '0;
    unavailable_word.marker       = UnavailableMarker;
    unavailable_word.results_lost = router_regs_results_lost;
    unavailable_word.node_id      = node_id;
  end

  assign status_word = router_regs_available ? status_regs_node_word : unavailable_word;

  // page and repair reads share the status page port, repair word 0x40+j is on page 8+j/16
  assign regs_status_page = addr[CtrlAddrWidth-1] ? {RepairPageHigh, addr[5:4]} : data[PageWidth-1:0];
  assign regs_status_word = addr[PageWidth-1:0];
  assign regs_status_stage = addr[CtrlAddrWidth-1:2] == NodeRegCfgStage0[CtrlAddrWidth-1:2];

  // address decode
  always_comb begin
    mapped       = 1'b1;
    in_partition = 1'b0;
    read_data    = '0;
    unique casez (addr)
      NodeRegInfo:                       read_data = info_word;
      NodeRegStatus:                     read_data = status_word;
      NodeRegIrqStatus:                  read_data = WordWidth'(irq_regs_status);
      NodeRegIrqEnable:                  read_data = WordWidth'(irq_regs_enable);
      NodeRegUnrepairable:               read_data = WordWidth'(repair_regs_unrepairable);
      NodeRegRepairClear:                ;
      7'b000_10??: begin
        in_partition = 1'b1;
        if (addr[1:0] != 2'b11) begin
          read_data = status_regs_page_word;
        end
      end
      NodeRegAction, NodeRegStoreRemove: in_partition = 1'b1;
      7'b001_????: begin
        in_partition = 1'b1;
        read_data    = status_regs_page_word;
      end
      7'b1??_????:                       read_data = status_regs_page_word;
      default:                           mapped = 1'b0;
    endcase
  end

  assign access_error = !mapped || (in_partition && !router_regs_partition_on);
  assign write = register_op && write_op && !access_error;

  assign regs_stop_data = access_error ? '0 : read_data;
  assign regs_stop_error = register_op && access_error;

  // write effects
  assign regs_router_clear_lost = write && addr == NodeRegInfo && data[LostClearBit];
  assign regs_irq_clear = write && addr == NodeRegIrqStatus ? data[NodeIrqBits-1:0] : '0;

  always_comb begin
    regs_irq_enable       = '0;
    regs_irq_enable.valid = write && addr == NodeRegIrqEnable;
    regs_irq_enable.data  = data[NodeIrqBits-1:0];
  end

  assign regs_repair_clear_fused = write && addr == NodeRegRepairClear && data[0];

  always_comb begin
    regs_repair_merge         = '0;
    regs_repair_merge.valid   = merge_op;
    regs_repair_merge.memory  = addr[MemIdWidth-1:0];
    regs_repair_merge.slot    = addr[MemIdWidth+1:MemIdWidth];
    regs_repair_merge.address = data[RowWidth-1:0];
    regs_repair_merge.enable  = data[RowWidth];
    regs_repair_merge.fused   = data[RowWidth+1];
  end

  always_comb begin
    regs_cfg_stage = '0;
    regs_cfg_stage.valid = write && addr[CtrlAddrWidth-1:2] == NodeRegCfgStage0[CtrlAddrWidth-1:2] &&
        addr[1:0] != 2'b11;
    regs_cfg_stage.index = addr[CfgStageIndexWidth-1:0];
    regs_cfg_stage.data = data;
  end

  assign regs_cfg_commit = write && addr == NodeRegCfgCommit && data[0];

  always_comb begin
    regs_action_req              = '0;
    regs_action_req.valid        = write && addr == NodeRegAction;
    regs_action_req.reserved_set = data[WordWidth-1:ActionReservedLsb] != '0;
    regs_action_req.code         = enf_repair_action_e'(data[ActionReservedLsb-1:0]);
  end

  always_comb begin
    regs_store_remove        = '0;
    regs_store_remove.valid  = write && addr == NodeRegStoreRemove;
    regs_store_remove.memory = data[MemIdWidth-1:0];
    regs_store_remove.mask   = data[RemoveMaskLsb+RepairSlots-1:RemoveMaskLsb];
  end

endmodule
