package enf_node_pkg;
  import enf_pkg::*;

  localparam int unsigned PageCount = 16;
  localparam int unsigned CfgStageWords = 3;
  localparam int unsigned CfgStageIndexWidth = 2;

  // node interrupt bits, bit 0 first
  typedef struct packed {
    logic results_lost;
    logic command_error;
    logic capture_overrun;
    logic stream_error;
    logic config_error;
    logic scan_fail;
    logic unrepairable;
    logic mbist_fail;
    logic mbist_done;
  } enf_node_irq_t;

  localparam int unsigned NodeIrqBits = $bits(enf_node_irq_t);

  typedef struct packed {
    logic                          valid;
    logic [CfgStageIndexWidth-1:0] index;
    logic [WordWidth-1:0]          data;
  } enf_cfg_stage_write_t;

  typedef struct packed {
    logic                   valid;
    logic [NodeIrqBits-1:0] data;
  } enf_irq_enable_write_t;

  // partition bits of the node status word and the interrupts
  typedef struct packed {
    logic store_pending;
    logic command_error;
    logic stream_error;
    logic mbist_fail;
    logic mbist_done;
    logic mbist_busy;
    logic fail_log_overflow;
    logic capture_overrun;
    logic unobserved_pattern;
    logic invalid_pattern;
    logic scan_fail;
    logic config_error;
    logic config_valid;
    logic results_pending;
  } enf_part_flags_t;

  // the fields of a bira result that the always-on repair registers read
  typedef struct packed {
    logic                  valid;
    logic [MemIdWidth-1:0] memory;
    logic                  failed;
    logic                  repairable;
  } enf_bira_verdict_t;

  // repair word pair of the status pages, rows word first
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [WordWidth-1:0] repair_rows_word(
      input enf_repair_reg_t slots, input logic [RepairSlots-1:0] fused, input logic repairable);
    return {
      repairable,
      4'd0,
      fused[1],
      slots.row1_enable,
      slots.row1,
      5'd0,
      fused[0],
      slots.row0_enable,
      slots.row0
    };
  endfunction

  function automatic logic [WordWidth-1:0] repair_columns_word(
      input enf_repair_reg_t slots, input logic [RepairSlots-1:0] fused, input logic unrepairable);
    return {
      unrepairable,
      4'd0,
      fused[3],
      slots.column1_enable,
      1'b0,
      slots.column1,
      5'd0,
      fused[2],
      slots.column0_enable,
      1'b0,
      slots.column0
    };
  endfunction

  function automatic logic [RepairSlots-1:0] repair_slot_enables(input enf_repair_reg_t slots);
    return {slots.column1_enable, slots.column0_enable, slots.row1_enable, slots.row0_enable};
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

endpackage
