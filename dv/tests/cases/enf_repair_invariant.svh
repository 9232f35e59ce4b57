// The repair invariant, judged from the result store entry that a node shows after a memory
// test and from the records of that test, without the BIRA algorithm: a failed test either sets
// the flag and adds nothing, or adds slots only where no slot was taken, and those slots with the
// earlier pending ones cover every record.
class enf_repair_invariant;
  enf_repair_reg_t applied_before[int];
  enf_repair_reg_t pending_before[int];

  // slots of every memory of a node before its session
  function void note(input enf_mem_node state);
    for (int m = 0; m < MemPerNode; m++) begin
      applied_before[state.node * MemPerNode + m] = state.repair[m];
      pending_before[state.node * MemPerNode + m] = state.store[m].slots;
    end
  endfunction

  function string judge(input enf_mem_node state, input enf_mem_test test, input enf_word_t rows,
                        input enf_word_t columns);
    int key = state.node * MemPerNode + test.memory;
    if (!applied_before.exists(key)) return "no slots noted before the session";
    return judge_entry(test, applied_before[key], pending_before[key], rows, columns);
  endfunction

  static function enf_repair_reg_t shown_slots(input enf_word_t rows, input enf_word_t columns);
    enf_repair_reg_t slots = '0;
    {slots.row0_enable, slots.row0} = {rows[9], rows[8:0]};
    {slots.row1_enable, slots.row1} = {rows[25], rows[24:16]};
    {slots.column0_enable, slots.column0} = {columns[9], columns[7:0]};
    {slots.column1_enable, slots.column1} = {columns[25], columns[23:16]};
    return slots;
  endfunction

  // an empty string when the entry keeps the invariant
  static function string judge_entry(input enf_mem_test test, input enf_repair_reg_t applied,
                                     input enf_repair_reg_t pending, input enf_word_t rows,
                                     input enf_word_t columns);
    enf_repair_reg_t shown = shown_slots(rows, columns);
    enf_repair_reg_t added = '0;
    enf_cell_t cells[$];
    foreach (test.records[i]) begin
      enf_mem_log_entry_t entry = test.records[i];
      if (entry.column0_valid) cells.push_back('{row: entry.row, column: entry.column0});
      if (entry.column1_valid) cells.push_back('{row: entry.row, column: entry.column1});
      // the third failing bit is not recorded, and only a row can cover it
      if (entry.multi) cells.push_back('{row: entry.row, column: 1 << ColumnWidth});
    end

    // earlier pending slots stay as they were
    for (int slot = 0; slot < RepairSlots; slot++) begin
      bit was = enf_spare_budget::slot_enable(pending, slot);
      bit now = enf_spare_budget::slot_enable(shown, slot);
      int unsigned address = enf_spare_budget::slot_address(shown, slot);
      if (was && (!now || address != enf_spare_budget::slot_address(pending, slot))) begin
        return $sformatf("pending slot %0d changed", slot);
      end
      if (!was && now) enf_spare_alloc::set_slot(added, slot, address);
    end

    if (cells.size() == 0) begin
      if (rows[31]) return "repairable bit after a test without fails";
      if (added != '0) return "slots added by a test without fails";
      return "";
    end
    if (test.exhaustive_repairable && !rows[31]) begin
      return "not repairable, although the exhaustive allocator covers it with the free spares";
    end
    if (!rows[31]) begin
      if (!columns[31]) return "a failed test neither repairable nor flagged";
      if (added != '0) return "an unrepairable result added slots";
      return "";
    end
    return enf_spare_alloc::check_result(cells, applied, pending, added);
  endfunction
endclass
