typedef struct {
  int unsigned row;
  int unsigned column;
} enf_cell_t;

// spares that are free and the lines that cover fails for nothing
class enf_spare_budget;
  int unsigned free_rows;
  int unsigned free_columns;
  int unsigned covered_rows[$];
  int unsigned covered_columns[$];
  bit slot_free[RepairSlots];
  int unsigned slot_shadowed[RepairSlots][$];

  static function bit slot_enable(input enf_repair_reg_t slots, input int slot);
    case (slot)
      0: return slots.row0_enable;
      1: return slots.row1_enable;
      2: return slots.column0_enable;
      default: return slots.column1_enable;
    endcase
  endfunction

  static function int unsigned slot_address(input enf_repair_reg_t slots, input int slot);
    case (slot)
      0: return slots.row0;
      1: return slots.row1;
      2: return slots.column0;
      default: return slots.column1;
    endcase
  endfunction

  static function bit slot_is_row(input int slot);
    return slot < SpareRows;
  endfunction

  // taken: enabled register slots and pending slots; only pending slots cover
  function void from_slots(input enf_repair_reg_t applied, input enf_repair_reg_t pending);
    free_rows = 0;
    free_columns = 0;
    covered_rows.delete();
    covered_columns.delete();
    for (int slot = 0; slot < RepairSlots; slot++) begin
      slot_free[slot] = !slot_enable(applied, slot) && !slot_enable(pending, slot);
      if (slot_free[slot] && slot_is_row(slot)) free_rows++;
      if (slot_free[slot] && !slot_is_row(slot)) free_columns++;
      if (slot_enable(pending, slot) && slot_is_row(slot)) begin
        covered_rows.push_back(slot_address(pending, slot));
      end
      if (slot_enable(pending, slot) && !slot_is_row(slot)) begin
        covered_columns.push_back(slot_address(pending, slot));
      end

      // The register lets the higher of two enabled slots with one address win, so a spare
      // placed here is never reached for an address that a higher enabled slot holds.
      slot_shadowed[slot].delete();
      for (int above = slot + 1; above < RepairSlots; above++) begin
        if (slot_is_row(above) != slot_is_row(slot)) continue;
        if (slot_enable(applied, above)) slot_shadowed[slot].push_back(slot_address(applied, above));
      end
    end
  endfunction
endclass

// Exhaustive spare allocator. Every assignment of each free slot to a failing line of its kind
// (or to nothing) is tried, with no reference to the order in which fails were seen.
class enf_spare_alloc;
  int unsigned spare_rows[$];
  int unsigned spare_columns[$];
  enf_repair_reg_t spare_slots;
  longint unsigned assignments;

  static function bit in_list(input int unsigned value, const ref int unsigned list[$]);
    foreach (list[i]) if (list[i] == value) return 1'b1;
    return 1'b0;
  endfunction

  static function bit covers(const ref enf_cell_t cells[$], const ref int unsigned rows[$],
                             const ref int unsigned columns[$]);
    foreach (cells[i]) begin
      if (!in_list(cells[i].row, rows) && !in_list(cells[i].column, columns)) return 1'b0;
    end
    return 1'b1;
  endfunction

  static function void set_slot(ref enf_repair_reg_t slots, input int slot,
                                input int unsigned address);
    case (slot)
      0: {slots.row0_enable, slots.row0} = {1'b1, RowWidth'(address)};
      1: {slots.row1_enable, slots.row1} = {1'b1, RowWidth'(address)};
      2: {slots.column0_enable, slots.column0} = {1'b1, ColumnWidth'(address)};
      default: {slots.column1_enable, slots.column1} = {1'b1, ColumnWidth'(address)};
    endcase
  endfunction

  // true when the free slots can cover every cell that the covered lines leave
  function bit repairable(const ref enf_cell_t cells[$], input enf_spare_budget budget);
    enf_cell_t open_cells[$];
    int unsigned fail_rows[$];
    int unsigned fail_columns[$];
    int slots[$];
    int unsigned choice[$];
    int unsigned radix[$];
    bit done;

    spare_rows.delete();
    spare_columns.delete();
    spare_slots = '0;
    foreach (cells[i]) begin
      if (in_list(cells[i].row, budget.covered_rows)) continue;
      if (in_list(cells[i].column, budget.covered_columns)) continue;
      open_cells.push_back(cells[i]);
      if (!in_list(cells[i].row, fail_rows)) fail_rows.push_back(cells[i].row);
      if (!in_list(cells[i].column, fail_columns)) fail_columns.push_back(cells[i].column);
    end
    if (open_cells.size() == 0) return 1'b1;

    // one digit per free slot; the last value of a digit leaves the slot unused
    for (int slot = 0; slot < RepairSlots; slot++) begin
      if (!budget.slot_free[slot]) continue;
      slots.push_back(slot);
      choice.push_back(0);
      radix.push_back(enf_spare_budget::slot_is_row(slot) ? fail_rows.size() + 1 :
                      fail_columns.size() + 1);
    end

    done = 1'b0;
    while (!done) begin
      int unsigned rows[$];
      int unsigned columns[$];
      enf_repair_reg_t placed;
      assignments++;
      placed = '0;
      foreach (slots[d]) begin
        bit is_row = enf_spare_budget::slot_is_row(slots[d]);
        int unsigned address;
        if (choice[d] + 1 == radix[d]) continue;
        address = is_row ? fail_rows[choice[d]] : fail_columns[choice[d]];
        if (in_list(address, budget.slot_shadowed[slots[d]])) continue;
        set_slot(placed, slots[d], address);
        if (is_row) rows.push_back(address);
        else columns.push_back(address);
      end
      if (covers(open_cells, rows, columns)) begin
        spare_rows = rows;
        spare_columns = columns;
        spare_slots = placed;
        return 1'b1;
      end
      done = 1'b1;
      foreach (choice[d]) begin
        if (choice[d] + 1 < radix[d]) begin
          choice[d]++;
          done = 1'b0;
          break;
        end
        choice[d] = 0;
      end
    end
    return 1'b0;
  endfunction

  // Invariant of a repairable result: new slots only where a slot was free, and new slots with
  // pending slots cover every cell. A new slot covers nothing where a higher enabled slot of its
  // kind holds the same address.
  static function string check_result(const ref enf_cell_t cells[$], input enf_repair_reg_t applied,
                                      input enf_repair_reg_t pending,
                                      input enf_repair_reg_t result);
    enf_spare_budget budget = new();
    int unsigned rows[$];
    int unsigned columns[$];
    budget.from_slots(applied, pending);
    rows = budget.covered_rows;
    columns = budget.covered_columns;
    for (int slot = 0; slot < RepairSlots; slot++) begin
      int unsigned address;
      if (!enf_spare_budget::slot_enable(result, slot)) continue;
      if (!budget.slot_free[slot]) return $sformatf("new slot %0d was not free", slot);
      address = enf_spare_budget::slot_address(result, slot);
      if (in_list(address, budget.slot_shadowed[slot])) continue;
      if (enf_spare_budget::slot_is_row(slot)) rows.push_back(address);
      else columns.push_back(address);
    end
    foreach (cells[i]) begin
      if (!in_list(cells[i].row, rows) && !in_list(cells[i].column, columns)) begin
        return $sformatf("cell row %0d column %0d is not covered", cells[i].row, cells[i].column);
      end
    end
    return "";
  endfunction
endclass
