typedef enum int {
  SRAM_STUCK0,
  SRAM_STUCK1,
  SRAM_RISE,
  SRAM_FALL
} enf_sram_fault_e;

// A fault sits at a storage cell. Rows from the physical row count up are the spare rows, and
// columns from the physical column count up are the spare columns.
typedef struct {
  enf_sram_fault_e kind;
  int unsigned row;
  int unsigned column;
} enf_sram_fault_t;

function automatic bit mem_desc_valid(input enf_mem_desc_t desc);
  return desc.present && desc.addr_bits <= 12 && desc.data_width_minus_one <= 31 &&
      desc.addr_bits >= desc.column_mux_log2 && desc.addr_bits - desc.column_mux_log2 <= 9;
endfunction

function automatic string fault_name(input enf_sram_fault_e kind);
  case (kind)
    SRAM_STUCK0: return "stuck-at-0";
    SRAM_STUCK1: return "stuck-at-1";
    SRAM_RISE: return "no 0-to-1 transition";
    default: return "no 1-to-0 transition";
  endcase
endfunction

// one memory with its spare rows and columns, as the testbench SRAM presents it
class enf_sram_array;
  localparam int unsigned LineBits = (1 << ColumnWidth) + SpareColumns;

  enf_mem_desc_t desc;
  bit valid;
  int unsigned words;
  int unsigned mux_log2;
  int unsigned width;
  int unsigned rows;
  int unsigned columns;
  bit [LineBits-1:0] lines[];
  enf_sram_fault_t faults[$];

  function void configure(input enf_mem_desc_t desc);
    this.desc = desc;
    valid = mem_desc_valid(desc);
    words = valid ? (1 << desc.addr_bits) : 0;
    mux_log2 = desc.column_mux_log2;
    width = desc.data_width_minus_one + 1;
    rows = valid ? (1 << (desc.addr_bits - desc.column_mux_log2)) : 0;
    columns = valid ? (width << mux_log2) : 0;
    lines = new[valid ? rows + SpareRows : 0];
    foreach (lines[i]) lines[i] = '0;
  endfunction

  function enf_sram_array copy();
    enf_sram_array other = new();
    other.desc = desc;
    other.valid = valid;
    other.words = words;
    other.mux_log2 = mux_log2;
    other.width = width;
    other.rows = rows;
    other.columns = columns;
    other.lines = lines;
    other.faults = faults;
    return other;
  endfunction

  // storage row and column of a physical cell with the repair applied, higher slot first
  function int unsigned row_at(input int unsigned row, input enf_repair_reg_t repair);
    if (repair.row1_enable && repair.row1 == row) return rows + 1;
    if (repair.row0_enable && repair.row0 == row) return rows;
    return row;
  endfunction

  function int unsigned column_at(input int unsigned column, input enf_repair_reg_t repair);
    if (repair.column1_enable && repair.column1 == column) return columns + 1;
    if (repair.column0_enable && repair.column0 == column) return columns;
    return column;
  endfunction

  function int fault_at(input int unsigned row, input int unsigned column);
    foreach (faults[i]) if (faults[i].row == row && faults[i].column == column) return i;
    return -1;
  endfunction

  function bit cell_read(input int unsigned row, input int unsigned column);
    int index;
    index = fault_at(row, column);
    if (index >= 0 && faults[index].kind == SRAM_STUCK0) return 1'b0;
    if (index >= 0 && faults[index].kind == SRAM_STUCK1) return 1'b1;
    return lines[row][column];
  endfunction

  function void cell_write(input int unsigned row, input int unsigned column, input bit value);
    int index;
    bit old;
    index = fault_at(row, column);
    old   = lines[row][column];
    if (index >= 0 && faults[index].kind == SRAM_RISE && !old && value) return;
    if (index >= 0 && faults[index].kind == SRAM_FALL && old && !value) return;
    lines[row][column] = value;
  endfunction

  function logic [MemDataWidth-1:0] read(input int unsigned address, input enf_repair_reg_t repair);
    logic [MemDataWidth-1:0] data;
    int unsigned row;
    int unsigned offset;
    data = '0;
    if (!valid || address >= words) return data;
    row = row_at(address >> mux_log2, repair);
    offset = address & ((1 << mux_log2) - 1);
    for (int unsigned d = 0; d < width; d++) begin
      data[d] = cell_read(row, column_at((d << mux_log2) | offset, repair));
    end
    return data;
  endfunction

  function void write(input int unsigned address, input logic [MemDataWidth-1:0] data,
                      input enf_repair_reg_t repair);
    int unsigned row;
    int unsigned offset;
    if (!valid || address >= words) return;
    row = row_at(address >> mux_log2, repair);
    offset = address & ((1 << mux_log2) - 1);
    for (int unsigned d = 0; d < width; d++) begin
      cell_write(row, column_at((d << mux_log2) | offset, repair), data[d]);
    end
  endfunction
endclass

// Descriptors and faults that a test sets, read by the SRAM models and by the reference model.
// A change bumps the generation, and each reader takes it over before its next access.
class enf_sram_setup;
  enf_mem_desc_t desc[int];
  enf_sram_fault_t faults[int][$];
  int unsigned generation;
  int unsigned desc_generation;

  static function int key(input int unsigned node, input int unsigned memory);
    return int'(node * MemPerNode + memory);
  endfunction

  function void describe(input int unsigned node, input int unsigned memory,
                         input enf_mem_desc_t value);
    desc[key(node, memory)] = value;
    generation++;
    desc_generation++;
  endfunction

  function enf_mem_desc_t desc_of(input int unsigned node, input int unsigned memory);
    if (!desc.exists(key(node, memory))) return '0;
    return desc[key(node, memory)];
  endfunction

  function void add_fault(input int unsigned node, input int unsigned memory,
                          input enf_sram_fault_e kind, input int unsigned row,
                          input int unsigned column);
    faults[key(node, memory)].push_back('{kind: kind, row: row, column: column});
    generation++;
  endfunction

  function void clear_faults(input int unsigned node, input int unsigned memory);
    faults.delete(key(node, memory));
    generation++;
  endfunction

  function void faults_of(input int unsigned node, input int unsigned memory,
                          ref enf_sram_fault_t list[$]);
    list.delete();
    if (faults.exists(key(node, memory))) list = faults[key(node, memory)];
  endfunction
endclass

enf_sram_setup sram_setup = new();

// One run of operations on consecutive cycles of one memory, with the operations folded into a
// hash. A read folds its address, a write its address and data, because the engine leaves the
// fields of the idle port undefined.
class enf_sram_burst;
  longint first_cycle;
  longint last_cycle;
  longint count;
  longint unsigned hash;

  localparam longint unsigned HashStart = 64'hCBF2_9CE4_8422_2325;

  static function longint unsigned fold(input longint unsigned hash, input bit write,
                                        input int unsigned address,
                                        input logic [MemDataWidth-1:0] data);
    longint unsigned value = {31'h0, write, 32'(address)};
    if (write) value = (value << 32) ^ 64'(data);
    return (hash ^ value) * 64'h0000_0100_0000_01B3;
  endfunction
endclass

// operation bursts of every memory, in the order the memory saw them
class enf_sram_trace;
  enf_sram_burst bursts[int][$];

  function void operation(input int unsigned node, input int unsigned memory, input longint cycle,
                          input bit write, input int unsigned address,
                          input logic [MemDataWidth-1:0] data);
    int key = enf_sram_setup::key(node, memory);
    enf_sram_burst burst;
    if (bursts.exists(key) && bursts[key].size() != 0) burst = bursts[key][$];
    if (burst == null || burst.last_cycle + 1 != cycle) begin
      burst = new();
      burst.first_cycle = cycle;
      burst.count = 0;
      burst.hash = enf_sram_burst::HashStart;
      bursts[key].push_back(burst);
    end
    burst.last_cycle = cycle;
    burst.count++;
    burst.hash = enf_sram_burst::fold(burst.hash, write, address, data);
  endfunction

  // bursts that began at or after a cycle
  function void since(input int unsigned node, input int unsigned memory, input longint cycle,
                      ref enf_sram_burst list[$]);
    int key = enf_sram_setup::key(node, memory);
    list.delete();
    if (!bursts.exists(key)) return;
    foreach (bursts[key][i])
    if (bursts[key][i].first_cycle >= cycle) list.push_back(bursts[key][i]);
  endfunction
endclass

enf_sram_trace sram_trace = new();
