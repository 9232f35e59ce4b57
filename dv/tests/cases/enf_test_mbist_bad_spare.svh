// spares that fail after a soft repair has applied them
class enf_test_mbist_bad_spare extends enf_test_mbist_base;
  localparam int Node = 3;
  localparam int AddrBits = 6;
  localparam int MuxLog2 = 1;
  localparam int Width = 8;
  localparam int Rows = 1 << (AddrBits - MuxLog2);
  localparam int Columns = Width << MuxLog2;
  localparam int RowA = 5;
  localparam int RowB = 20;
  localparam int ColumnA = 3;
  localparam int ColumnB = 12;
  localparam logic [MemPerNode-1:0] Select = 32'h7F;

  int column_rows_a[3] = '{2, 9, 17};
  int column_rows_b[3] = '{4, 11, 25};

  function new(input enf_env env, input string name = "top_mbist_bad_spare");
    super.new(name, env);
    for (int m = 0; m < 7; m++) memory(Node, m, AddrBits, MuxLog2, Width);

    // memory 0: one cell, so row slot 0
    fault_at(Node, 0, SRAM_STUCK1, RowA << MuxLog2, 2);

    // memories 1 to 4: two words of three failing bits, so both row slots
    for (int m = 1; m <= 4; m++) word_fault(m, RowA, 0, '{0, 3, 6});
    for (int m = 1; m <= 4; m++) word_fault(m, RowB, 1, '{1, 2, 7});

    // memory 5: three rows in each of two columns, so both column slots, and memory 6 one such
    // column, so column slot 0
    foreach (column_rows_a[i]) begin
      fault(Node, 5, SRAM_STUCK1, column_rows_a[i], ColumnA);
      fault(Node, 6, SRAM_STUCK1, column_rows_a[i], ColumnA);
    end
    foreach (column_rows_b[i]) fault(Node, 5, SRAM_STUCK1, column_rows_b[i], ColumnB);
  endfunction

  function void word_fault(input int m, input int row, input int offset, input int bits[$]);
    foreach (bits[i]) fault(Node, m, SRAM_STUCK1, row, (bits[i] << MuxLog2) | offset);
  endfunction

  // STORE_REMOVE through the node window, which the model takes from the write
  task store_remove(input int m, input logic [RepairSlots-1:0] mask);
    bit slverr;
    env.apb.write(enf_apb_driver::node_addr(Node, 'h0D), {20'h0, mask, 3'b000, 5'(m)}, slverr);
    check(!slverr, $sformatf("STORE_REMOVE of memory %0d answered with an error", m));
    env.settle();
  endtask

  function void check_state(input string what);
    enf_mem_node state = mem(Node);
    check(seen(Node, 4, 3) == state.tested && seen(Node, 4, 4) == state.failed, $sformatf(
          "%s: tested %h failed %h, expected %h %h", what, seen(Node, 4, 3), seen(Node, 4, 4),
          state.tested, state.failed));
    check(seen(Node, 7, 1) == state.repairable_mask() && seen(Node, 7, 2) == state.flags(),
          $sformatf("%s: repairable %h flags %h, expected %h %h", what, seen(Node, 7, 1),
                    seen(Node, 7, 2), state.repairable_mask(), state.flags()));
    for (int m = 0; m < 7; m++) begin
      check(seen(Node, 8 + m / 8, 2 * (m % 8) + 1) == state.page_word(8 + m / 8, 2 * (m % 8) + 1) &&
            seen(Node, 8 + m / 8, 2 * (m % 8) + 2) == state.page_word(8 + m / 8, 2 * (m % 8) + 2),
            $sformatf("%s: repair register of memory %0d", what, m));
      check(seen(Node, 12 + m / 8, 2 * (m % 8) + 1) == state.page_word(12 + m / 8, 2 * (m % 8) + 1) &&
            seen(Node, 12 + m / 8, 2 * (m % 8) + 2) == state.page_word(12 + m / 8, 2 * (m % 8) + 2),
            $sformatf("%s: result store entry of memory %0d", what, m));
    end
  endfunction

  // model state that the scenario relies on
  function void expect_pending(input int m, input int slot, input int address, input string what);
    enf_repair_reg_t slots = mem(Node).store[m].slots;
    bit found;
    case (slot)
      0: found = slots.row0_enable && slots.row0 == address;
      1: found = slots.row1_enable && slots.row1 == address;
      2: found = slots.column0_enable && slots.column0 == address;
      default: found = slots.column1_enable && slots.column1 == address;
    endcase
    check(found, $sformatf("%s: model memory %0d pending %s, expected slot %0d at %0d", what, m,
                           enf_mem_slots_text(slots), slot, address));
  endfunction

  enf_repair_invariant invariant = new();

  task session(input string what);
    enf_mem_node state;
    action(Node, REPAIR_CLEAR_RESULTS);
    env.settle();
    env.model.advance_to(longint'(cycle_count) - 4 + longint'(env.model.latency()));
    invariant.note(mem(Node));
    start_mbist(Node, Select, setup_word(4, 4'b0001, 1'b1, ALG_MARCH_C_MINUS));
    wait_sessions(what);
    dump_state(1 << Node, what);
    check_state(what);

    // the invariant on what the node shows
    if (!mem_enable_bira) return;
    state = mem(Node);
    foreach (state.last_session[i]) begin
      int m = state.last_session[i].memory;
      string problem = invariant.judge(state, state.last_session[i],
                                       seen(Node, 12 + m / 8, 2 * (m % 8) + 1),
                                       seen(Node, 12 + m / 8, 2 * (m % 8) + 2));
      check(problem == "", $sformatf("%s: memory %0d breaks the repair invariant, %s", what, m,
                                     problem));
    end
    check(state.last_session.size() == 7, $sformatf("%s: %0d memories tested, expected 7", what,
                                                    state.last_session.size()));
  endtask

  task body();
    env.begin_case("first test");
    session("first test");
    if (!mem_enable_bira) return;
    expect_pending(0, 0, RowA, "first test");
    for (int m = 1; m <= 4; m++) begin
      expect_pending(m, 0, RowA, "first test");
      expect_pending(m, 1, RowB, "first test");
    end
    expect_pending(5, 2, ColumnA, "first test");
    expect_pending(5, 3, ColumnB, "first test");
    expect_pending(6, 2, ColumnA, "first test");

    // Memories 3 to 5 keep only their higher slot, which leaves a free slot below an applied one.
    // The faults of the removed repair are taken out, so that only the spare fails later.
    env.begin_case("higher slot alone");
    store_remove(3, 4'b0001);
    store_remove(4, 4'b0001);
    store_remove(5, 4'b0100);
    action(Node, REPAIR_SOFT);
    dump_state(1 << Node, "higher slot alone");
    check_state("higher slot alone");
    check(seen(Node, 7, 3) == '0 && seen(Node, 7, 4) == 32'h7F, $sformatf(
          "higher slot alone: pending %h unfused %h", seen(Node, 7, 3), seen(Node, 7, 4)));

    // spare row r is storage row Rows + r, spare column c is storage column Columns + c
    env.begin_case("applied spares fail");
    for (int m = 3; m <= 5; m++) sram_setup.clear_faults(Node, m);
    fault(Node, 0, SRAM_STUCK0, Rows, 9);
    fault(Node, 1, SRAM_STUCK1, Rows + 1, 9);
    word_fault(2, Rows + 1, 1, '{0, 4, 5});
    word_fault(3, Rows + 1, 1, '{0, 4, 5});
    fault(Node, 4, SRAM_STUCK1, Rows + 1, 9);
    foreach (column_rows_a[i]) fault(Node, 5, SRAM_STUCK1, column_rows_a[i] + 1, Columns + 1);
    foreach (column_rows_b[i]) fault(Node, 6, SRAM_STUCK1, column_rows_b[i] + 1, Columns);
    session("applied spares fail");

    // The new repair of a line must land above the slot that holds it. Memories 3 and 5 need a
    // whole line again with only a lower slot free, so they are unrepairable.
    expect_pending(0, 1, RowA, "applied spares fail");
    expect_pending(1, 2, 9, "applied spares fail");
    expect_pending(4, 2, 9, "applied spares fail");
    expect_pending(6, 3, ColumnA, "applied spares fail");
    check(mem(Node).unrepairable == 32'h2C, $sformatf("applied spares fail: model flags %h",
                                                    mem(Node).unrepairable));

    env.begin_case("second soft repair");
    action(Node, REPAIR_SOFT);
    session("second soft repair");
    check(seen(Node, 4, 4) == 32'h2C, $sformatf(
          "second soft repair: failed %h, only the unrepairable memories may fail",
          seen(Node, 4, 4)));
  endtask
endclass
