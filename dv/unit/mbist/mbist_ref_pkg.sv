package mbist_ref_pkg;

  localparam int Memories = 32;
  localparam int DataBits = 32;

  // one predicted fail record, index counts the operations of the memory test
  typedef struct {
    longint index;
    int     memory;
    int     row;
    int     address;
    int     column0;
    int     column1;
    bit     column0_valid;
    bit     column1_valid;
    bit     multi;
    int     element;
    int     background;
  } ref_record_t;

  typedef struct {
    int direction;
    int op_count;
    int ops[4];
  } ref_element_t;

  // test setup as the MBIST packet gives it
  class ref_program;
    int algorithm;
    int backgrounds;
    bit fast_column;
    ref_element_t elements[$];

    // elements as the algorithm runs them, March C- and MATS+ from their definitions
    function void expand(output ref_element_t run[$]);
      run.delete();
      if (algorithm == 1) begin
        run.push_back('{direction: 2, op_count: 1, ops: '{2, 0, 0, 0}});
        run.push_back('{direction: 0, op_count: 2, ops: '{0, 3, 0, 0}});
        run.push_back('{direction: 0, op_count: 2, ops: '{1, 2, 0, 0}});
        run.push_back('{direction: 1, op_count: 2, ops: '{0, 3, 0, 0}});
        run.push_back('{direction: 1, op_count: 2, ops: '{1, 2, 0, 0}});
        run.push_back('{direction: 2, op_count: 1, ops: '{0, 0, 0, 0}});
      end else if (algorithm == 2) begin
        run.push_back('{direction: 2, op_count: 1, ops: '{2, 0, 0, 0}});
        run.push_back('{direction: 0, op_count: 2, ops: '{0, 3, 0, 0}});
        run.push_back('{direction: 1, op_count: 2, ops: '{1, 2, 0, 0}});
      end else begin
        foreach (elements[index]) run.push_back(elements[index]);
      end
    endfunction

    function longint operations_per_word();
      ref_element_t run[$];
      longint total = 0;
      expand(run);
      foreach (run[index]) total += run[index].op_count;
      return total;
    endfunction

    function int background_count();
      return $countones(4'(backgrounds));
    endfunction
  endclass

  // memory contents and cell faults, shared layout of the testbench SRAM
  class ref_memory;
    int id;
    bit present;
    bit two_port;
    int addr_bits;
    int mux_log2;
    int width;
    logic [31:0] words[];
    logic [31:0] stuck0[];
    logic [31:0] stuck1[];
    logic [31:0] no_rise[];
    logic [31:0] no_fall[];

    function new(int id);
      this.id = id;
      words   = new[4096];
      stuck0  = new[4096];
      stuck1  = new[4096];
      no_rise = new[4096];
      no_fall = new[4096];
      foreach (words[index]) begin
        words[index]   = '0;
        stuck0[index]  = '0;
        stuck1[index]  = '0;
        no_rise[index] = '0;
        no_fall[index] = '0;
      end
    endfunction

    function bit valid();
      return present && addr_bits <= 12 && width <= 32 && addr_bits >= mux_log2 &&
          addr_bits - mux_log2 <= 9;
    endfunction

    function logic [31:0] width_mask();
      return width >= 32 ? 32'hFFFF_FFFF : (32'd1 << width) - 1;
    endfunction

    function logic [31:0] read(int address);
      return ((words[address] & ~stuck0[address]) | stuck1[address]) & width_mask();
    endfunction

    function void write(int address, logic [31:0] data);
      logic [31:0] old_word;
      logic [31:0] new_word;
      old_word = words[address];
      new_word = data & ~(no_rise[address] & ~old_word);
      new_word = new_word | (no_fall[address] & old_word & ~data);
      words[address] = new_word;
    endfunction

    function void copy_from(ref_memory other);
      present   = other.present;
      two_port  = other.two_port;
      addr_bits = other.addr_bits;
      mux_log2  = other.mux_log2;
      width     = other.width;
      foreach (words[index]) begin
        words[index]   = other.words[index];
        stuck0[index]  = other.stuck0[index];
        stuck1[index]  = other.stuck1[index];
        no_rise[index] = other.no_rise[index];
        no_fall[index] = other.no_fall[index];
      end
    endfunction

    // word addresses of one element in the order of the memory test chapter
    function void addresses(bit fast_column, bit down, output int order[$]);
      int rows;
      int offsets;
      int up[$];
      rows = 1 << (addr_bits - mux_log2);
      offsets = 1 << mux_log2;
      if (fast_column) begin
        for (int address = 0; address < (1 << addr_bits); address++) up.push_back(address);
      end else begin
        for (int offset = 0; offset < offsets; offset++) begin
          for (int row = 0; row < rows; row++) up.push_back(row * offsets + offset);
        end
      end
      order.delete();
      if (down) begin
        for (int index = up.size() - 1; index >= 0; index--) order.push_back(up[index]);
      end else begin
        order = up;
      end
    endfunction

    // background cell value from physical row r and physical column k
    function logic [31:0] background_word(int background, int address);
      logic [31:0] word = '0;
      int row = address >> mux_log2;
      for (int data_bit = 0; data_bit < width; data_bit++) begin
        int column = data_bit * (1 << mux_log2) + (address % (1 << mux_log2));
        case (background)
          1: word[data_bit] = (row + column) % 2;
          2: word[data_bit] = row % 2;
          3: word[data_bit] = column % 2;
          default: word[data_bit] = 1'b0;
        endcase
      end
      return word;
    endfunction

    // runs the whole test on this image and returns the fail records
    function longint run_test(ref_program setup, output ref_record_t records[$]);
      ref_element_t run[$];
      longint index = 0;
      records.delete();
      setup.expand(run);
      for (int background = 0; background < 4; background++) begin
        if (!setup.backgrounds[background]) continue;
        foreach (run[element]) begin
          int order[$];
          addresses(setup.fast_column, run[element].direction == 1, order);
          foreach (order[position]) begin
            int address = order[position];
            for (int op = 0; op < run[element].op_count; op++) begin
              int code = run[element].ops[op];
              logic [31:0] value = background_word(background, address);
              if (code == 1 || code == 3) value = ~value & width_mask();
              if (code >= 2) begin
                write(address, value);
              end else begin
                logic [31:0] failing = (read(address) ^ value) & width_mask();
                if (failing != '0) begin
                  ref_record_t record;
                  int columns[$];
                  for (int data_bit = 0; data_bit < width; data_bit++) begin
                    if (failing[data_bit]) begin
                      columns.push_back(data_bit * (1 << mux_log2) + (address % (1 << mux_log2)));
                    end
                  end
                  columns.sort();
                  record.index         = index;
                  record.memory        = id;
                  record.row           = address >> mux_log2;
                  record.address       = address;
                  record.column0       = columns[0];
                  record.column0_valid = 1'b1;
                  record.column1       = columns.size() > 1 ? columns[1] : 0;
                  record.column1_valid = columns.size() > 1;
                  record.multi         = columns.size() > 2;
                  record.element       = element;
                  record.background    = background;
                  records.push_back(record);
                end
              end
              index++;
            end
          end
        end
      end
      return index;
    endfunction
  endclass

endpackage
