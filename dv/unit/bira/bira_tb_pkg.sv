// verilator lint_off WIDTHEXPAND
// verilator lint_off WIDTHTRUNC
package bira_tb_pkg;
  import enf_pkg::*;

  `include "dv/model/enf_spare_alloc.svh"
  `include "dv/model/enf_mem_model_bira.svh"

  // fault kinds of one cell
  typedef enum int {
    FAULT_ALWAYS,
    FAULT_STUCK0,
    FAULT_STUCK1
  } fault_kind_e;

  typedef struct {
    int unsigned row;
    int unsigned column;
    fault_kind_e kind;
  } fault_cell_t;

  // map attributes, for grouping misses
  typedef enum int {
    ATTR_MULTI,
    ATTR_ROW_SHARED,
    ATTR_COLUMN_SHARED,
    ATTR_PENDING_ROW,
    ATTR_PENDING_COLUMN,
    ATTR_APPLIED,
    ATTR_BAD_SPARE,
    ATTR_SHADOWED,
    ATTR_STUCK,
    ATTR_FAST_ROW,
    ATTR_MATS,
    ATTR_COUNT
  } map_attr_e;

  function automatic string attr_name(input int attr);
    case (attr)
      ATTR_MULTI: return "multi";
      ATTR_ROW_SHARED: return "row_shared";
      ATTR_COLUMN_SHARED: return "column_shared";
      ATTR_PENDING_ROW: return "pending_row";
      ATTR_PENDING_COLUMN: return "pending_column";
      ATTR_APPLIED: return "applied";
      ATTR_BAD_SPARE: return "bad_spare";
      ATTR_SHADOWED: return "free_slot_below_bad_spare";
      ATTR_STUCK: return "stuck_at";
      ATTR_FAST_ROW: return "fast_row";
      ATTR_MATS: return "mats_plus";
      default: return "?";
    endcase
  endfunction

  // seeded generator of its own
  class bira_random;
    longint unsigned state;

    function new(input int unsigned seed);
      state = 64'h9E37_79B9_7F4A_7C15 ^ (longint'(seed) << 21) ^ longint'(seed);
      if (state == 0) state = 1;
    endfunction

    function int unsigned word();
      state ^= state << 13;
      state ^= state >> 7;
      state ^= state << 17;
      return state[47:16];
    endfunction

    function int unsigned range(input int unsigned low, input int unsigned high);
      if (high <= low) return low;
      return low + (word() % (high - low + 1));
    endfunction

    function bit chance(input int unsigned percent);
      return (word() % 100) < percent;
    endfunction
  endclass

  class bira_map;
    int unsigned addr_bits;
    int unsigned mux_log2;
    int unsigned width;
    int unsigned rows;
    int unsigned columns;
    enf_repair_reg_t applied;
    enf_repair_reg_t pending;
    fault_cell_t faults[$];
    bit fast_row;
    bit mats;
    int unsigned backgrounds;
    string recipe;
    bit attrs[ATTR_COUNT];

    function void cells(ref enf_cell_t list[$]);
      list.delete();
      foreach (faults[i]) list.push_back('{row: faults[i].row, column: faults[i].column});
    endfunction

    function bit has_cell(input int unsigned row, input int unsigned column);
      foreach (faults[i]) if (faults[i].row == row && faults[i].column == column) return 1'b1;
      return 1'b0;
    endfunction

    function string describe();
      string text;
      text = $sformatf("recipe %s geometry %0d words mux %0d width %0d (%0d rows, %0d columns)",
                       recipe, 1 << addr_bits, 1 << mux_log2, width, rows, columns);
      text = {text, $sformatf(" %s %s backgrounds %b", mats ? "mats+" : "march_c-",
                              fast_row ? "fast_row" : "fast_column", backgrounds)};
      text = {text, "\n    applied ", slots_text(applied), "\n    pending ", slots_text(pending)};
      text = {text, "\n    cells"};
      foreach (faults[i]) begin
        text = {text, $sformatf(" (%0d,%0d%s)", faults[i].row, faults[i].column,
                                faults[i].kind == FAULT_STUCK0 ? " sa0" :
                                faults[i].kind == FAULT_STUCK1 ? " sa1" : "")};
      end
      return text;
    endfunction
  endclass

  function automatic string slots_text(input enf_repair_reg_t slots);
    string text = "";
    if (slots.row0_enable) text = {text, $sformatf(" r0=%0d", slots.row0)};
    if (slots.row1_enable) text = {text, $sformatf(" r1=%0d", slots.row1)};
    if (slots.column0_enable) text = {text, $sformatf(" c0=%0d", slots.column0)};
    if (slots.column1_enable) text = {text, $sformatf(" c1=%0d", slots.column1)};
    return text == "" ? " none" : text;
  endfunction

  function automatic string record_text(input enf_mem_fail_t fail);
    return $sformatf("row %0d c0 %0s c1 %0s%s", fail.row,
                     fail.column0_valid ? $sformatf("%0d", fail.column0) : "-",
                     fail.column1_valid ? $sformatf("%0d", fail.column1) : "-",
                     fail.multi ? " multi" : "");
  endfunction

  typedef class bira_slot_search;

  // random fault maps on geometries from the descriptor rules
  class bira_map_gen;
    bira_random random;
    enf_spare_alloc alloc;
    bira_slot_search search;
    int unsigned rejected;
    int unsigned disagreements;
    string disagreement_text[$];

    function new(input bira_random random);
      this.random = random;
      alloc = new();
      search = new();
    endfunction

    function void pick_geometry(bira_map map);
      int unsigned row_bits;
      map.mux_log2 = random.range(0, 3);
      row_bits = random.chance(10) ? random.range(0, 3) : random.range(4, 9);
      map.addr_bits = row_bits + map.mux_log2;
      case (random.range(0, 4))
        0: map.width = random.range(1, 32);
        1: map.width = 8;
        2: map.width = 16;
        default: map.width = 32;
      endcase
      map.rows = 1 << row_bits;
      map.columns = map.width << map.mux_log2;
    endfunction

    function void pick_slots(bira_map map);
      map.applied = '0;
      map.pending = '0;
      if (!random.chance(40)) return;
      for (int slot = 0; slot < RepairSlots; slot++) begin
        int unsigned state = random.range(0, 9);
        bit is_row = slot < SpareRows;
        int unsigned address = is_row ? random.range(0, map.rows - 1) :
            random.range(0, map.columns - 1);
        if (state >= 6) continue;
        if (state < 3) set_slot(map.applied, slot, address);
        else set_slot(map.pending, slot, address);
      end
    endfunction

    static function void set_slot(ref enf_repair_reg_t slots, input int slot,
                                  input int unsigned address);
      case (slot)
        0: begin
          slots.row0_enable = 1'b1;
          slots.row0 = address;
        end
        1: begin
          slots.row1_enable = 1'b1;
          slots.row1 = address;
        end
        2: begin
          slots.column0_enable = 1'b1;
          slots.column0 = address;
        end
        default: begin
          slots.column1_enable = 1'b1;
          slots.column1 = address;
        end
      endcase
    endfunction

    function fault_kind_e pick_kind();
      int unsigned draw = random.range(0, 99);
      if (draw < 70) return FAULT_ALWAYS;
      if (draw < 85) return FAULT_STUCK0;
      return FAULT_STUCK1;
    endfunction

    function bit add_cell(bira_map map, input int unsigned row, input int unsigned column);
      if (row >= map.rows || column >= map.columns) return 1'b0;
      if (map.has_cell(row, column)) return 1'b0;
      map.faults.push_back('{row: row, column: column, kind: pick_kind()});
      return 1'b1;
    endfunction

    // a line that already holds a fault, a pending or applied line, or a fresh one
    function int unsigned pick_row(bira_map map, input int unsigned mode);
      case (mode)
        1: if (map.faults.size() > 0) return map.faults[random.range(0, map.faults.size() - 1)].row;
        2: begin
          if (map.pending.row0_enable) return map.pending.row0;
          if (map.pending.row1_enable) return map.pending.row1;
        end
        3: begin
          if (map.applied.row0_enable) return map.applied.row0;
          if (map.applied.row1_enable) return map.applied.row1;
        end
        default: ;
      endcase
      return random.range(0, map.rows - 1);
    endfunction

    function int unsigned pick_column(bira_map map, input int unsigned mode);
      case (mode)
        1: begin
          if (map.faults.size() > 0) begin
            return map.faults[random.range(0, map.faults.size() - 1)].column;
          end
        end
        2: begin
          if (map.pending.column0_enable) return map.pending.column0;
          if (map.pending.column1_enable) return map.pending.column1;
        end
        3: begin
          if (map.applied.column0_enable) return map.applied.column0;
          if (map.applied.column1_enable) return map.applied.column1;
        end
        default: ;
      endcase
      return random.range(0, map.columns - 1);
    endfunction

    // several failing bits of one word
    function void add_word(bira_map map, input int unsigned bits);
      int unsigned row = pick_row(map, random.range(0, 3));
      int unsigned offset = random.range(0, (1 << map.mux_log2) - 1);
      for (int unsigned tries = 0; tries < 4 * bits && bits > 0; tries++) begin
        int unsigned bit_index = random.range(0, map.width - 1);
        if (add_cell(map, row, (bit_index << map.mux_log2) | offset)) bits--;
      end
    endfunction

    function void fill(bira_map map, input int unsigned target);
      for (int unsigned tries = 0; tries < 40 && map.faults.size() < target; tries++) begin
        int unsigned mode_row = random.range(0, 5);
        int unsigned mode_column = random.range(0, 5);
        void'(add_cell(map, pick_row(map, mode_row), pick_column(map, mode_column)));
      end
    endfunction

    // cells on a few crossing rows and columns, where row and column spares compete
    function void lines(bira_map map, input int unsigned target);
      int unsigned line_rows[$];
      int unsigned line_columns[$];
      int unsigned count = random.range(2, 3);
      for (int unsigned i = 0; i < count; i++) begin
        line_rows.push_back(pick_row(map, random.chance(30) ? random.range(2, 3) : 0));
        line_columns.push_back(pick_column(map, random.chance(30) ? random.range(2, 3) : 0));
      end
      for (int unsigned tries = 0; tries < 40 && map.faults.size() < target; tries++) begin
        int unsigned row = line_rows[random.range(0, count - 1)];
        int unsigned column = line_columns[random.range(0, count - 1)];
        if (random.chance(25)) row = pick_row(map, 0);
        else if (random.chance(25)) column = pick_column(map, 0);
        void'(add_cell(map, row, column));
      end
    endfunction

    function void draw(bira_map map, input int unsigned max_cells);
      int unsigned recipe;
      int unsigned target;
      map.faults.delete();
      pick_geometry(map);
      pick_slots(map);
      map.fast_row = random.chance(40);
      map.mats = random.chance(20);
      map.backgrounds = random.chance(60) ? (1 << random.range(0, 3)) : random.range(1, 15);
      target = random.range(1, max_cells);
      recipe = random.range(0, 9);
      case (recipe)
        0: begin
          map.recipe = "single";
          target = 1;
          void'(add_cell(map, pick_row(map, random.range(0, 3)),
                         pick_column(map, random.range(0, 3))));
        end
        1: begin
          int unsigned row = pick_row(map, random.range(0, 3));
          map.recipe = "row";
          for (int unsigned tries = 0; tries < 20 && map.faults.size() < target; tries++) begin
            void'(add_cell(map, row, pick_column(map, random.range(0, 3))));
          end
        end
        2: begin
          int unsigned column = pick_column(map, random.range(0, 3));
          map.recipe = "column";
          for (int unsigned tries = 0; tries < 20 && map.faults.size() < target; tries++) begin
            void'(add_cell(map, pick_row(map, random.range(0, 3)), column));
          end
        end
        3: begin
          map.recipe = "word";
          add_word(map, random.range(3, target < 3 ? 3 : target));
        end
        4, 7, 8: begin
          map.recipe = "cross";
          fill(map, random.range(3, max_cells));
        end
        5: begin
          map.recipe = "words";
          while (map.faults.size() + 2 <= target) begin
            int unsigned previous_count = map.faults.size();
            add_word(map, random.range(2, 3));
            if (map.faults.size() == previous_count) break;
          end
          fill(map, target);
        end
        6: begin
          map.recipe = "scatter";
          for (int unsigned tries = 0; tries < 40 && map.faults.size() < target; tries++) begin
            void'(add_cell(map, random.range(0, map.rows - 1), random.range(0, map.columns - 1)));
          end
        end
        default: begin
          map.recipe = "lines";
          lines(map, random.range(2, max_cells));
        end
      endcase
      while (map.faults.size() > max_cells) void'(map.faults.pop_back());
      if (map.faults.size() == 0) fill(map, 1);
    endfunction

    // both exhaustive searches judge every map, and they must agree
    function bit map_repairable(bira_map map);
      enf_cell_t list[$];
      enf_spare_budget budget = new();
      bit verdict;
      bit second;
      budget.from_slots(map.applied, map.pending);
      map.cells(list);
      verdict = alloc.repairable(list, budget);
      second = search.repairable(map);
      if (verdict != second) begin
        disagreements++;
        if (disagreement_text.size() < 5) begin
          disagreement_text.push_back($sformatf("allocator %0b, slot search %0b: %s", verdict,
                                                second, map.describe()));
        end
      end
      return verdict;
    endfunction

    function void repairable_map(bira_map map, input bit bad_spare = 1'b0);
      do begin
        if (bad_spare) draw_bad_spare(map);
        else draw(map, 6);
        if (map.faults.size() == 0 || !map_repairable(map)) begin
          rejected++;
          continue;
        end
        break;
      end while (1);
      set_attrs(map);
    endfunction

    function void unrepairable_map(bira_map map, input bit bad_spare = 1'b0);
      do begin
        if (bad_spare) draw_bad_spare(map);
        else draw(map, 10);
        if (map.faults.size() == 0 || map_repairable(map)) continue;
        break;
      end while (1);
      set_attrs(map);
    endfunction

    // An applied slot whose spare fails, often with the only free slot of its kind below it,
    // where a new repair of that line cannot take effect.
    function void draw_bad_spare(bira_map map);
      bit is_row = random.chance(50);
      int holder = random.chance(60) ? 1 : 0;
      int other = 1 - holder;
      int base = is_row ? 0 : SpareRows;
      int unsigned line;
      int unsigned target;
      map.faults.delete();
      pick_geometry(map);
      map.applied = '0;
      map.pending = '0;
      map.fast_row = random.chance(40);
      map.mats = random.chance(20);
      map.backgrounds = random.chance(60) ? (1 << random.range(0, 3)) : random.range(1, 15);
      map.recipe = is_row ? "bad_spare_row" : "bad_spare_column";
      line = is_row ? random.range(0, map.rows - 1) : random.range(0, map.columns - 1);
      set_slot(map.applied, base + holder, line);
      case (random.range(0, 9))
        0, 1: set_slot(map.pending, base + other, is_row ? random.range(0, map.rows - 1) :
                       random.range(0, map.columns - 1));
        2: set_slot(map.applied, base + other, is_row ? random.range(0, map.rows - 1) :
                    random.range(0, map.columns - 1));
        default: ;
      endcase
      for (int slot = 0; slot < RepairSlots; slot++) begin
        bit same_kind = (slot < SpareRows) == is_row;
        if (same_kind || !random.chance(30)) continue;
        if (random.chance(50)) set_slot(map.applied, slot, slot < SpareRows ?
                                        random.range(0, map.rows - 1) :
                                        random.range(0, map.columns - 1));
        else set_slot(map.pending, slot, slot < SpareRows ? random.range(0, map.rows - 1) :
                      random.range(0, map.columns - 1));
      end

      // cells of the bad spare first, then others
      target = random.range(1, 6);
      if (is_row && random.chance(30)) begin
        int unsigned offset = random.range(0, (1 << map.mux_log2) - 1);
        int unsigned bits = random.range(1, 4);
        for (int unsigned tries = 0; tries < 4 * bits && bits > 0; tries++) begin
          if (add_cell(map, line, (random.range(0, map.width - 1) << map.mux_log2) | offset)) bits--;
        end
      end else begin
        int unsigned count = random.range(1, 3);
        for (int unsigned tries = 0; tries < 12 && map.faults.size() < count; tries++) begin
          if (is_row) void'(add_cell(map, line, pick_column(map, random.range(0, 1))));
          else void'(add_cell(map, pick_row(map, random.range(0, 1)), line));
        end
      end
      if (random.chance(60)) fill(map, target);
      while (map.faults.size() > 6) void'(map.faults.pop_back());
    endfunction

    function void set_attrs(bira_map map);
      foreach (map.attrs[i]) map.attrs[i] = 1'b0;
      map.attrs[ATTR_FAST_ROW] = map.fast_row;
      map.attrs[ATTR_MATS] = map.mats;
      map.attrs[ATTR_APPLIED] = (map.applied != '0);
      foreach (map.faults[i]) begin
        if (map.faults[i].kind != FAULT_ALWAYS) map.attrs[ATTR_STUCK] = 1'b1;
        foreach (map.faults[j]) begin
          if (i == j) continue;
          if (map.faults[i].row == map.faults[j].row) begin
            map.attrs[ATTR_ROW_SHARED] = 1'b1;
            if ((map.faults[i].column & ((1 << map.mux_log2) - 1)) ==
                (map.faults[j].column & ((1 << map.mux_log2) - 1))) begin
              foreach (map.faults[k]) begin
                if (k != i && k != j && map.faults[k].row == map.faults[i].row &&
                    (map.faults[k].column & ((1 << map.mux_log2) - 1)) ==
                    (map.faults[i].column & ((1 << map.mux_log2) - 1))) begin
                  map.attrs[ATTR_MULTI] = 1'b1;
                end
              end
            end
          end
          if (map.faults[i].column == map.faults[j].column) map.attrs[ATTR_COLUMN_SHARED] = 1'b1;
        end
        if ((map.pending.row0_enable && map.pending.row0 == map.faults[i].row) ||
            (map.pending.row1_enable && map.pending.row1 == map.faults[i].row)) begin
          map.attrs[ATTR_PENDING_ROW] = 1'b1;
        end
        if ((map.pending.column0_enable && map.pending.column0 == map.faults[i].column) ||
            (map.pending.column1_enable && map.pending.column1 == map.faults[i].column)) begin
          map.attrs[ATTR_PENDING_COLUMN] = 1'b1;
        end
        if ((map.applied.row1_enable && map.applied.row1 == map.faults[i].row &&
             !map.applied.row0_enable && !map.pending.row0_enable) ||
            (map.applied.column1_enable && map.applied.column1 == map.faults[i].column &&
             !map.applied.column0_enable && !map.pending.column0_enable)) begin
          map.attrs[ATTR_SHADOWED] = 1'b1;
        end
        if ((map.applied.row0_enable && map.applied.row0 == map.faults[i].row) ||
            (map.applied.row1_enable && map.applied.row1 == map.faults[i].row) ||
            (map.applied.column0_enable && map.applied.column0 == map.faults[i].column) ||
            (map.applied.column1_enable && map.applied.column1 == map.faults[i].column)) begin
          map.attrs[ATTR_BAD_SPARE] = 1'b1;
        end
      end
    endfunction
  endclass

  // A second exhaustive search, by another method: branch on the first cell that nothing serves,
  // and judge each cell on the repair register that the new slots would give.
  class bira_slot_search;
    longint unsigned branches;

    static function bit pending_serves(bira_map map, input int unsigned row,
                                       input int unsigned column);
      return (map.pending.row0_enable && map.pending.row0 == row) ||
          (map.pending.row1_enable && map.pending.row1 == row) ||
          (map.pending.column0_enable && map.pending.column0 == column) ||
          (map.pending.column1_enable && map.pending.column1 == column);
    endfunction

    // the highest enabled slot of a line decides which spare the memory reads
    static function bit new_spare_serves(bira_map map, input enf_repair_reg_t placed,
                                         input int unsigned row, input int unsigned column);
      enf_repair_reg_t merged = map.applied | placed;
      if (merged.row1_enable && merged.row1 == row) begin
        if (placed.row1_enable) return 1'b1;
      end else if (merged.row0_enable && merged.row0 == row) begin
        if (placed.row0_enable) return 1'b1;
      end
      if (merged.column1_enable && merged.column1 == column) begin
        if (placed.column1_enable) return 1'b1;
      end else if (merged.column0_enable && merged.column0 == column) begin
        if (placed.column0_enable) return 1'b1;
      end
      return 1'b0;
    endfunction

    function bit search(bira_map map, input enf_repair_reg_t placed);
      int open_cell = -1;
      enf_repair_reg_t taken = map.applied | map.pending | placed;
      branches++;
      foreach (map.faults[i]) begin
        if (pending_serves(map, map.faults[i].row, map.faults[i].column)) continue;
        if (new_spare_serves(map, placed, map.faults[i].row, map.faults[i].column)) continue;
        open_cell = i;
        break;
      end
      if (open_cell < 0) return 1'b1;
      for (int slot = 0; slot < RepairSlots; slot++) begin
        enf_repair_reg_t next = placed;
        bit is_row = slot < SpareRows;
        case (slot)
          0: if (taken.row0_enable) continue;
          1: if (taken.row1_enable) continue;
          2: if (taken.column0_enable) continue;
          default: if (taken.column1_enable) continue;
        endcase
        bira_map_gen::set_slot(next, slot, is_row ? map.faults[open_cell].row :
                               map.faults[open_cell].column);
        if (search(map, next)) return 1'b1;
      end
      return 1'b0;
    endfunction

    function bit repairable(bira_map map);
      return search(map, '0);
    endfunction
  endclass

  // fail records of a map in March order
  class bira_march;
    typedef struct {
      int unsigned direction;
      int unsigned reads[$];
    } element_t;

    static function void elements(input bit mats, ref element_t list[$]);
      element_t element;
      list.delete();
      // only reads matter here: 0 is r0, 1 is r1; direction 1 is down
      if (mats) begin
        element.direction = 0;
        element.reads = '{0};
        list.push_back(element);
        element.direction = 1;
        element.reads = '{1};
        list.push_back(element);
      end else begin
        element.direction = 0;
        element.reads = '{0};
        list.push_back(element);
        element.reads = '{1};
        list.push_back(element);
        element.direction = 1;
        element.reads = '{0};
        list.push_back(element);
        element.reads = '{1};
        list.push_back(element);
        element.direction = 0;
        element.reads = '{0};
        list.push_back(element);
      end
    endfunction

    static function int unsigned background_bit(input int unsigned background,
                                                input int unsigned row,
                                                input int unsigned column);
      case (background)
        0: return 0;
        1: return (row + column) % 2;
        2: return row % 2;
        default: return column % 2;
      endcase
    endfunction

    // position of an address in the up direction
    static function longint unsigned visit_rank(bira_map map, input int unsigned address);
      int unsigned mask = (1 << map.mux_log2) - 1;
      if (!map.fast_row) return address;
      return (longint'(address & mask) << 16) | (address >> map.mux_log2);
    endfunction

    static function void records(bira_map map, ref enf_mem_fail_t list[$]);
      element_t march[$];
      int unsigned words[$];
      int unsigned mask = (1 << map.mux_log2) - 1;
      list.delete();
      foreach (map.faults[i]) begin
        int unsigned address = (map.faults[i].row << map.mux_log2) | (map.faults[i].column & mask);
        if (!enf_spare_alloc::in_list(address, words)) words.push_back(address);
      end
      words.sort() with (visit_rank(map, item));
      elements(map.mats, march);
      for (int unsigned background = 0; background < BackgroundCount; background++) begin
        if (!map.backgrounds[background]) continue;
        foreach (march[e]) begin
          int unsigned order[$];
          order = words;
          if (march[e].direction == 1) order.reverse();
          foreach (order[w]) begin
            foreach (march[e].reads[r]) begin
              enf_mem_fail_t fail;
              int unsigned fail_columns[$];
              foreach (map.faults[i]) begin
                int unsigned address;
                int unsigned expected;
                address = (map.faults[i].row << map.mux_log2) | (map.faults[i].column & mask);
                if (address != order[w]) continue;
                expected = background_bit(background, map.faults[i].row, map.faults[i].column) ^
                    march[e].reads[r];
                if (map.faults[i].kind == FAULT_STUCK0 && expected == 0) continue;
                if (map.faults[i].kind == FAULT_STUCK1 && expected == 1) continue;
                fail_columns.push_back(map.faults[i].column);
              end
              if (fail_columns.size() == 0) continue;
              fail_columns.sort();
              fail = '0;
              fail.valid = 1'b1;
              fail.row = order[w] >> map.mux_log2;
              fail.column0_valid = 1'b1;
              fail.column0 = fail_columns[0];
              if (fail_columns.size() > 1) begin
                fail.column1_valid = 1'b1;
                fail.column1 = fail_columns[1];
              end
              fail.multi = fail_columns.size() > 2;
              list.push_back(fail);
            end
          end
        end
      end
    endfunction
  endclass

endpackage
