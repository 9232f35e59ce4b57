package enf_regs_pkg;

  import enf_pkg::*;

  // block register offsets
  localparam logic [ApbAddrWidth-1:0] RegId = 16'h000;
  localparam logic [ApbAddrWidth-1:0] RegControl = 16'h004;
  localparam logic [ApbAddrWidth-1:0] RegReleaseTime = 16'h008;
  localparam logic [ApbAddrWidth-1:0] RegStallLimit = 16'h00C;
  localparam logic [ApbAddrWidth-1:0] RegOwner = 16'h010;
  localparam logic [ApbAddrWidth-1:0] RegErrors0 = 16'h014;
  localparam logic [ApbAddrWidth-1:0] RegErrors1 = 16'h018;
  localparam logic [ApbAddrWidth-1:0] RegErrors2 = 16'h01C;
  localparam logic [ApbAddrWidth-1:0] RegLastError = 16'h020;
  localparam logic [ApbAddrWidth-1:0] RegLastErrorHeader = 16'h024;
  localparam logic [ApbAddrWidth-1:0] RegErrorClear = 16'h028;
  localparam logic [ApbAddrWidth-1:0] RegNodeEnable0 = 16'h030;
  localparam logic [ApbAddrWidth-1:0] RegNodeEnable1 = 16'h034;
  localparam logic [ApbAddrWidth-1:0] RegNodeIrq0 = 16'h038;
  localparam logic [ApbAddrWidth-1:0] RegNodeIrq1 = 16'h03C;
  localparam logic [ApbAddrWidth-1:0] RegIrqStatus = 16'h040;
  localparam logic [ApbAddrWidth-1:0] RegIrqEnable = 16'h044;
  localparam logic [ApbAddrWidth-1:0] RegBistCap = 16'h050;
  localparam logic [ApbAddrWidth-1:0] RegBistStatus = 16'h054;
  localparam logic [ApbAddrWidth-1:0] RegCommand = 16'h060;
  localparam logic [ApbAddrWidth-1:0] RegCommandErrors = 16'h064;
  localparam logic [ApbAddrWidth-1:0] RegFuseStatus = 16'h070;
  localparam logic [ApbAddrWidth-1:0] RegFusePulse = 16'h074;
  localparam logic [ApbAddrWidth-1:0] RegFuseLoadCycles = 16'h078;
  localparam logic [ApbAddrWidth-1:0] RegAnalyze0 = 16'h080;
  localparam logic [ApbAddrWidth-1:0] RegAnalyze1 = 16'h084;
  localparam logic [ApbAddrWidth-1:0] RegAnalyze2 = 16'h088;
  localparam logic [ApbAddrWidth-1:0] RegNodePage = 16'h090;

  // block offset in words, paddr[14:2]
  localparam int unsigned BlockOffsetWidth = ApbAddrWidth - 3;

  localparam logic [15:0] IdMarker = 16'h454E;
  localparam logic [BistCapWidth-1:0] BistCapReset = 9'd8;
  localparam logic [CounterWidth-1:0] FusePulseReset = 16'h0F00;

  typedef struct packed {
    logic bist_idle;
    logic command_error;
    logic command_done;
    logic node;
    logic ingress_error;
  } enf_block_irq_t;

  localparam int unsigned IrqWidth = $bits(enf_block_irq_t);

  typedef struct packed {
    logic                     window;
    logic [NodeIdWidth-1:0]   node;
    logic [CtrlAddrWidth-1:0] word;
    logic [1:0]               byte_offset;
  } enf_apb_addr_t;

endpackage
