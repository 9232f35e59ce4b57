module enf_node_regs_checker
  import enf_pkg::*;
  import enf_node_pkg::*;
(
    input logic                                    clk,
    input logic                                    rst_n,
    // only the access kind, address and valid bits are read
    /* verilator lint_off UNUSEDSIGNAL */
    input enf_ctrl_word_t                          stop_regs_access,
    input logic                                    regs_stop_error,
    input logic                                    router_regs_partition_on,
    input logic                                    regs_router_clear_lost,
    input logic                  [NodeIrqBits-1:0] regs_irq_clear,
    input enf_irq_enable_write_t                   regs_irq_enable,
    input enf_slot_merge_t                         regs_repair_merge,
    input logic                                    regs_repair_clear_fused,
    input enf_cfg_stage_write_t                    regs_cfg_stage,
    input logic                                    regs_cfg_commit,
    input enf_action_req_t                         regs_action_req,
    input enf_store_remove_t                       regs_store_remove
    /* verilator lint_on UNUSEDSIGNAL */
);

  // properties sample the reset synchronously, the design resets asynchronously
  /* verilator lint_off SYNCASYNCNET */

  logic reset_seen;

  enf_first_reset_monitor u_first_reset_monitor (
      .clk       (clk),
      .rst_n     (rst_n),
      .reset_seen(reset_seen)
  );

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n || !reset_seen);

  logic                     register_access;
  logic [CtrlAddrWidth-1:0] addr;
  logic                     partition_register;
  logic                     always_on_register;
  logic [              8:0] effects;

  assign register_access = stop_regs_access.valid && stop_regs_access.op != CTRL_RING_MERGE;
  assign addr = stop_regs_access.addr;
  assign partition_register = (addr >= 7'h08 && addr <= 7'h0D) || (addr >= 7'h10 && addr <= 7'h1F);
  assign always_on_register = addr <= 7'h05 || addr >= 7'h40;

  assign effects = {
    regs_router_clear_lost,
    regs_irq_clear != '0,
    regs_irq_enable.valid,
    regs_repair_merge.valid,
    regs_repair_clear_fused,
    regs_cfg_stage.valid,
    regs_cfg_commit,
    regs_action_req.valid,
    regs_store_remove.valid
  };

  // answers
  a_unmapped_error :
  assert property (register_access && !partition_register && !always_on_register |-> regs_stop_error);

  a_always_on_answers :
  assert property (register_access && always_on_register |-> !regs_stop_error);

  a_partition_off_error :
  assert property (register_access && partition_register |-> regs_stop_error == !router_regs_partition_on);

  a_merge_no_error :
  assert property (stop_regs_access.valid && stop_regs_access.op == CTRL_RING_MERGE |-> !regs_stop_error);

  // effects only from a write without error, one at a time
  a_one_effect :
  assert property ($onehot0(effects));

  a_effect_from_access :
  assert property (effects != '0 |-> stop_regs_access.valid && !regs_stop_error &&
      stop_regs_access.op != CTRL_RING_READ);

  a_partition_quiet_off :
  assert property (!router_regs_partition_on |-> !regs_cfg_stage.valid && !regs_cfg_commit &&
      !regs_action_req.valid && !regs_store_remove.valid);

  c_partition_register_off :
  cover property (register_access && partition_register && !router_regs_partition_on);

  c_always_on_write_off :
  cover property (register_access && always_on_register && stop_regs_access.op != CTRL_RING_READ &&
      !router_regs_partition_on);

  c_staged_commit :
  cover property (regs_cfg_commit);

  /* verilator lint_on SYNCASYNCNET */

endmodule

bind enf_node_regs enf_node_regs_checker u_enf_node_regs_checker (
    .clk                     (clk),
    .rst_n                   (rst_n),
    .stop_regs_access        (stop_regs_access),
    .regs_stop_error         (regs_stop_error),
    .router_regs_partition_on(router_regs_partition_on),
    .regs_router_clear_lost  (regs_router_clear_lost),
    .regs_irq_clear          (regs_irq_clear),
    .regs_irq_enable         (regs_irq_enable),
    .regs_repair_merge       (regs_repair_merge),
    .regs_repair_clear_fused (regs_repair_clear_fused),
    .regs_cfg_stage          (regs_cfg_stage),
    .regs_cfg_commit         (regs_cfg_commit),
    .regs_action_req         (regs_action_req),
    .regs_store_remove       (regs_store_remove)
);
