typedef struct {
  int unsigned row;
  int unsigned column;
} enf_cam_entry_t;

// BIRA of one lane as the specification gives it, record by record
class enf_bira_model;
  localparam int unsigned CamDepth = 8;

  bit active;
  bit failed;
  bit unrepairable;
  bit row_taken[SpareRows];
  bit column_taken[SpareColumns];
  int unsigned covered_rows[$];
  int unsigned covered_columns[$];
  enf_repair_reg_t new_slots;
  enf_repair_reg_t applied_slots;
  enf_cam_entry_t cam[$];
  int unsigned must_rows;
  int unsigned must_columns;

  function void start(input enf_repair_reg_t applied, input enf_repair_reg_t pending);
    active = 1'b1;
    failed = 1'b0;
    unrepairable = 1'b0;
    new_slots = '0;
    cam.delete();
    covered_rows.delete();
    covered_columns.delete();
    must_rows = 0;
    must_columns = 0;
    applied_slots = applied;
    row_taken[0] = applied.row0_enable | pending.row0_enable;
    row_taken[1] = applied.row1_enable | pending.row1_enable;
    column_taken[0] = applied.column0_enable | pending.column0_enable;
    column_taken[1] = applied.column1_enable | pending.column1_enable;
    if (pending.row0_enable) covered_rows.push_back(pending.row0);
    if (pending.row1_enable) covered_rows.push_back(pending.row1);
    if (pending.column0_enable) covered_columns.push_back(pending.column0);
    if (pending.column1_enable) covered_columns.push_back(pending.column1);
  endfunction

  function int unsigned free_rows();
    int unsigned count = 0;
    foreach (row_taken[i]) if (!row_taken[i]) count++;
    return count;
  endfunction

  function int unsigned free_columns();
    int unsigned count = 0;
    foreach (column_taken[i]) if (!column_taken[i]) count++;
    return count;
  endfunction

  // A repair of an address that an enabled register slot holds must go above that slot, because
  // the higher slot wins. The lowest such free slot is taken, or -1 when there is none.
  function int row_slot_for(input int unsigned row, const ref bit taken[SpareRows]);
    int lowest = 0;
    if (applied_slots.row0_enable && applied_slots.row0 == row) lowest = 1;
    if (applied_slots.row1_enable && applied_slots.row1 == row) lowest = 2;
    for (int slot = lowest; slot < SpareRows; slot++) if (!taken[slot]) return slot;
    return -1;
  endfunction

  function int column_slot_for(input int unsigned column, const ref bit taken[SpareColumns]);
    int lowest = 0;
    if (applied_slots.column0_enable && applied_slots.column0 == column) lowest = 1;
    if (applied_slots.column1_enable && applied_slots.column1 == column) lowest = 2;
    for (int slot = lowest; slot < SpareColumns; slot++) if (!taken[slot]) return slot;
    return -1;
  endfunction

  function void place_row(input int unsigned row, input int slot);
    row_taken[slot] = 1'b1;
    if (slot == 0) begin
      new_slots.row0_enable = 1'b1;
      new_slots.row0 = row;
    end else begin
      new_slots.row1_enable = 1'b1;
      new_slots.row1 = row;
    end
    covered_rows.push_back(row);
  endfunction

  function void place_column(input int unsigned column, input int slot);
    column_taken[slot] = 1'b1;
    if (slot == 0) begin
      new_slots.column0_enable = 1'b1;
      new_slots.column0 = column;
    end else begin
      new_slots.column1_enable = 1'b1;
      new_slots.column1 = column;
    end
    covered_columns.push_back(column);
  endfunction

  function void must_repair_row(input int unsigned row);
    enf_cam_entry_t kept[$];
    int slot = row_slot_for(row, row_taken);
    if (slot < 0) begin
      unrepairable = 1'b1;
      return;
    end
    must_rows++;
    place_row(row, slot);
    foreach (cam[i]) if (cam[i].row != row) kept.push_back(cam[i]);
    cam = kept;
  endfunction

  function void must_repair_column(input int unsigned column);
    enf_cam_entry_t kept[$];
    int slot = column_slot_for(column, column_taken);
    if (slot < 0) begin
      unrepairable = 1'b1;
      return;
    end
    must_columns++;
    place_column(column, slot);
    foreach (cam[i]) if (cam[i].column != column) kept.push_back(cam[i]);
    cam = kept;
  endfunction

  function bit in_cam(input int unsigned row, input int unsigned column);
    foreach (cam[i]) if (cam[i].row == row && cam[i].column == column) return 1'b1;
    return 1'b0;
  endfunction

  function void record(input enf_mem_fail_t fail);
    int unsigned cells[$];
    int unsigned row_columns[$];
    int unsigned kept_cells[$];
    if (!active || !fail.valid) return;
    failed = 1'b1;
    if (unrepairable) return;

    // step 1: row already covered
    if (enf_spare_alloc::in_list(fail.row, covered_rows)) return;

    // step 2: three or more bits
    if (fail.multi) begin
      must_repair_row(fail.row);
      return;
    end

    // step 3: cells left, and the row check
    if (fail.column0_valid) cells.push_back(fail.column0);
    if (fail.column1_valid && !(fail.column0_valid && fail.column1 == fail.column0)) begin
      cells.push_back(fail.column1);
    end
    cells.sort();
    foreach (cells[i]) begin
      if (enf_spare_alloc::in_list(cells[i], covered_columns)) continue;
      if (in_cam(fail.row, cells[i])) continue;
      kept_cells.push_back(cells[i]);
    end
    foreach (cam[i]) begin
      if (cam[i].row == fail.row && !enf_spare_alloc::in_list(cam[i].column, row_columns)) begin
        row_columns.push_back(cam[i].column);
      end
    end
    foreach (kept_cells[i]) begin
      if (!enf_spare_alloc::in_list(kept_cells[i], row_columns)) row_columns.push_back(kept_cells[i]);
    end
    if (row_columns.size() > free_columns()) begin
      must_repair_row(fail.row);
      return;
    end

    // step 4: column checks in column order
    cells = kept_cells;
    kept_cells.delete();
    foreach (cells[i]) begin
      int unsigned column_rows[$];
      column_rows.push_back(fail.row);
      foreach (cam[j]) begin
        if (cam[j].column == cells[i] && !enf_spare_alloc::in_list(cam[j].row, column_rows)) begin
          column_rows.push_back(cam[j].row);
        end
      end
      if (column_rows.size() > free_rows()) begin
        must_repair_column(cells[i]);
        if (unrepairable) return;
      end else begin
        kept_cells.push_back(cells[i]);
      end
    end

    // step 5: into the cam
    foreach (kept_cells[i]) begin
      if (cam.size() == CamDepth) begin
        unrepairable = 1'b1;
        return;
      end
      cam.push_back('{row: fail.row, column: kept_cells[i]});
    end
  endfunction

  // final allocation over every order of the free spares, row before column
  function enf_bira_result_t finish(input int unsigned memory);
    enf_bira_result_t result;
    int unsigned spare_count;
    int unsigned row_count;
    bit found;
    result = '0;
    result.valid = 1'b1;
    result.memory = memory;
    result.failed = failed;
    active = 1'b0;
    if (unrepairable) return result;

    row_count = free_rows();
    spare_count = row_count + free_columns();
    found = (cam.size() == 0);
    for (int unsigned order = 0; order < (1 << spare_count) && !found; order++) begin
      bit is_column[$];
      int unsigned use_rows[$];
      int unsigned use_columns[$];
      int row_slots[$];
      int column_slots[$];
      bit rows_left[SpareRows];
      bit columns_left[SpareColumns];
      int unsigned next;
      bit complete;
      // bit set means column; orders ascend, so row-first orders come first
      for (int s = spare_count - 1; s >= 0; s--) is_column.push_back(order[s]);
      if ($countones(order) != spare_count - row_count) continue;
      rows_left = row_taken;
      columns_left = column_taken;
      next = 0;
      complete = 1'b0;
      while (!complete) begin
        int first_open = -1;
        int slot;
        foreach (cam[i]) begin
          if (!enf_spare_alloc::in_list(cam[i].row, use_rows) &&
              !enf_spare_alloc::in_list(cam[i].column, use_columns)) begin
            first_open = i;
            break;
          end
        end
        if (first_open < 0) begin
          complete = 1'b1;
        end else if (next == spare_count) begin
          break;
        end else if (is_column[next]) begin
          // an address that this kind cannot repair ends the order
          slot = column_slot_for(cam[first_open].column, columns_left);
          if (slot < 0) break;
          columns_left[slot] = 1'b1;
          use_columns.push_back(cam[first_open].column);
          column_slots.push_back(slot);
          next++;
        end else begin
          slot = row_slot_for(cam[first_open].row, rows_left);
          if (slot < 0) break;
          rows_left[slot] = 1'b1;
          use_rows.push_back(cam[first_open].row);
          row_slots.push_back(slot);
          next++;
        end
      end
      if (complete) begin
        found = 1'b1;
        foreach (use_rows[i]) place_row(use_rows[i], row_slots[i]);
        foreach (use_columns[i]) place_column(use_columns[i], column_slots[i]);
      end
    end
    if (!found) begin
      unrepairable = 1'b1;
      return result;
    end
    result.repairable = 1'b1;
    result.slots = new_slots;
    return result;
  endfunction
endclass
