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

endpackage
