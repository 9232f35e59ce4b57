package enf_bira_pkg;

  import enf_pkg::*;

  localparam int unsigned CamDepth = 8;
  localparam int unsigned CamIndexWidth = $clog2(CamDepth);
  localparam int unsigned CamCountWidth = $clog2(CamDepth + 1);
  localparam int unsigned SpareCountWidth = 2;
  localparam int unsigned OrderCount = 6;
  localparam int unsigned OrderLength = SpareRows + SpareColumns;
  localparam int unsigned OrderUsedWidth = $clog2(OrderLength + 1);
  localparam int unsigned WalkStages = 2;
  localparam int unsigned WalkStep = CamDepth / WalkStages;

  // cycles from a done pulse on the input to the result on the output
  localparam int unsigned ResultLatency = 5;

  // spare orders, bit p set for a column spare at position p, lexicographic with rows first
  localparam logic [OrderCount-1:0][OrderLength-1:0] OrderPatterns = {
    4'b0011,  // ccrr
    4'b0101,  // crcr
    4'b1001,  // crrc
    4'b0110,  // rccr
    4'b1010,  // rcrc
    4'b1100  // rrcc
  };

  localparam int unsigned Row0Slot = 0;
  localparam int unsigned Row1Slot = 1;
  localparam int unsigned Column0Slot = 2;
  localparam int unsigned Column1Slot = 3;

  // barred bits mark an address that no free spare of that kind can repair
  typedef struct packed {
    logic                   row_barred;
    logic                   column_barred;
    logic [RowWidth-1:0]    row;
    logic [ColumnWidth-1:0] column;
  } enf_cam_entry_t;

  typedef struct packed {
    logic                valid;
    logic [RowWidth-1:0] address;
  } enf_barred_t;

  // a slot covers new fails when it is pending or allocated in this test
  typedef struct packed {
    logic                free;
    logic                covers;
    logic                allocated;
    logic [RowWidth-1:0] address;
  } enf_spare_t;

  typedef struct packed {
    logic                          active;
    logic                          failed;
    logic                          unrepairable;
    logic [MemIdWidth-1:0]         memory;
    enf_spare_t [RepairSlots-1:0]  spares;
    enf_barred_t                   barred_row;
    enf_barred_t                   barred_column;
    logic [CamDepth-1:0]           cam_valid;
    enf_cam_entry_t [CamDepth-1:0] cam;
  } enf_bira_test_t;

  typedef struct packed {
    logic [OrderUsedWidth-1:0] length;
    logic [OrderLength-1:0]    columns;
  } enf_order_t;

  typedef struct packed {
    logic                                       failed;
    logic [OrderUsedWidth-1:0]                  used;
    logic [SpareCountWidth-1:0]                 rows_used;
    logic [SpareCountWidth-1:0]                 columns_used;
    logic [CamDepth-1:0]                        row_cover;
    logic [CamDepth-1:0]                        column_cover;
    logic [SpareRows-1:0][CamIndexWidth-1:0]    row_pick;
    logic [SpareColumns-1:0][CamIndexWidth-1:0] column_pick;
  } enf_walk_t;

  // slot access
  function automatic logic slot_enable(input enf_repair_reg_t register, input int unsigned slot);
    unique case (slot)
      Row0Slot:    return register.row0_enable;
      Row1Slot:    return register.row1_enable;
      Column0Slot: return register.column0_enable;
      default:     return register.column1_enable;
    endcase
  endfunction

  function automatic logic [RowWidth-1:0] slot_address(input enf_repair_reg_t register,
                                                       input int unsigned slot);
    unique case (slot)
      Row0Slot:    return register.row0;
      Row1Slot:    return register.row1;
      Column0Slot: return RowWidth'(register.column0);
      default:     return RowWidth'(register.column1);
    endcase
  endfunction

  function automatic enf_repair_reg_t slot_write(input enf_repair_reg_t register,
                                                 input int unsigned slot, input logic enable,
                                                 input logic [RowWidth-1:0] address);
    enf_repair_reg_t written;
    written = register;
    unique case (slot)
      Row0Slot: begin
        written.row0_enable = enable;
        written.row0        = address;
      end
      Row1Slot: begin
        written.row1_enable = enable;
        written.row1        = address;
      end
      Column0Slot: begin
        written.column0_enable = enable;
        written.column0        = address[ColumnWidth-1:0];
      end
      default: begin
        written.column1_enable = enable;
        written.column1        = address[ColumnWidth-1:0];
      end
    endcase
    return written;
  endfunction

  function automatic logic [RepairSlots-1:0] slot_enables(input enf_repair_reg_t register);
    return {
      register.column1_enable, register.column0_enable, register.row1_enable, register.row0_enable
    };
  endfunction

  // repair word pair as pages and registers show it
  function automatic logic [WordWidth-1:0] repair_rows_word(input enf_repair_state_t state,
                                                            input logic repairable);
    logic [WordWidth-1:0] word;
    word        = '0;
    word[8:0]   = state.slots.row0;
    word[9]     = state.slots.row0_enable;
    word[10]    = state.fused[Row0Slot];
    word[24:16] = state.slots.row1;
    word[25]    = state.slots.row1_enable;
    word[26]    = state.fused[Row1Slot];
    word[31]    = repairable;
    return word;
  endfunction

  function automatic logic [WordWidth-1:0] repair_columns_word(input enf_repair_state_t state,
                                                               input logic unrepairable);
    logic [WordWidth-1:0] word;
    word        = '0;
    word[7:0]   = state.slots.column0;
    word[9]     = state.slots.column0_enable;
    word[10]    = state.fused[Column0Slot];
    word[23:16] = state.slots.column1;
    word[25]    = state.slots.column1_enable;
    word[26]    = state.fused[Column1Slot];
    word[31]    = unrepairable;
    return word;
  endfunction

endpackage
