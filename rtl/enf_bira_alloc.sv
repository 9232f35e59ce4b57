module enf_bira_alloc
  import enf_pkg::*;
  import enf_bira_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // cam and spares of a memory whose test completed
    input logic           step_alloc_valid,
    input enf_bira_test_t step_alloc_test,

    output enf_bira_result_t alloc_store_result,
    output logic             alloc_state_busy
);

  typedef struct packed {
    logic                          failed;
    logic                          unrepairable;
    logic [MemIdWidth-1:0]         memory;
    enf_spare_t [RepairSlots-1:0]  spares;
    logic [CamDepth-1:0]           cam_valid;
    enf_cam_entry_t [CamDepth-1:0] cam;
  } frame_t;

  typedef struct packed {
    logic [CamDepth-1:0][CamDepth-1:0] same_row;
    logic [CamDepth-1:0][CamDepth-1:0] same_column;
    enf_order_t [OrderCount-1:0]       orders;
  } plan_t;

  // snapshot stage
  logic                                              snapshot_valid_q;
  frame_t                                            snapshot_q;

  // pairwise matches and orders
  plan_t                                             plan;

  // walk stages
  logic             [WalkStages-1:0]                 walk_valid_q;
  frame_t           [WalkStages-1:0]                 walk_frame_q;
  plan_t            [WalkStages-1:0]                 walk_plan_q;
  enf_walk_t        [WalkStages-1:0][OrderCount-1:0] walk_q;
  enf_walk_t        [WalkStages-1:0][OrderCount-1:0] walk_d;
  enf_walk_t        [WalkStages-1:0][OrderCount-1:0] walk_in;

  // selection, which reads only the picks of the winner
  /* verilator lint_off UNUSEDSIGNAL */
  frame_t                                            select_frame;
  enf_walk_t                                         winner;
  /* verilator lint_on UNUSEDSIGNAL */
  enf_walk_t        [OrderCount-1:0]                 select_walks;
  logic             [OrderCount-1:0]                 order_success;
  logic                                              winner_found;
  logic                                              repairable;
  enf_repair_reg_t                                   new_slots;
  enf_bira_result_t                                  result;
  enf_bira_result_t                                  result_q;

  /* verilator lint_off UNUSEDSIGNAL */
  function automatic frame_t frame_of(input enf_bira_test_t test);
    frame_t frame;
    frame.failed       = test.failed;
    frame.unrepairable = test.unrepairable;
    frame.memory       = test.memory;
    frame.spares       = test.spares;
    frame.cam_valid    = test.cam_valid;
    frame.cam          = test.cam;
    return frame;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // the order with its missing spares left out
  function automatic enf_order_t order_of(input logic [OrderLength-1:0] pattern,
                                          input logic [SpareCountWidth-1:0] free_rows,
                                          input logic [SpareCountWidth-1:0] free_columns);
    enf_order_t                       order;
    logic       [SpareCountWidth-1:0] rows_seen;
    logic       [SpareCountWidth-1:0] columns_seen;
    order        = '0;
    rows_seen    = '0;
    columns_seen = '0;
    for (int unsigned position = 0; position < OrderLength; position++) begin
      if (pattern[position]) begin
        if (columns_seen < free_columns) begin
          order.columns[order.length[SpareCountWidth-1:0]] = 1'b1;
          order.length = order.length + OrderUsedWidth'(1);
        end
        columns_seen = columns_seen + SpareCountWidth'(1);
      end else begin
        if (rows_seen < free_rows) begin
          order.length = order.length + OrderUsedWidth'(1);
        end
        rows_seen = rows_seen + SpareCountWidth'(1);
      end
    end
    return order;
  endfunction

  // one entry of one order's walk
  function automatic enf_walk_t walk_entry(
      input enf_walk_t walk, input enf_order_t order, input logic entry_valid,
      input logic row_barred, input logic column_barred, input logic [CamDepth-1:0] same_row,
      input logic [CamDepth-1:0] same_column, input logic [CamIndexWidth-1:0] entry);
    enf_walk_t next;
    logic      barred;
    next   = walk;
    barred = order.columns[walk.used[SpareCountWidth-1:0]] ? column_barred : row_barred;
    if (entry_valid && !walk.failed && !walk.row_cover[entry] && !walk.column_cover[entry]) begin
      // a barred spare sets failed without gating the cover update, to keep it off the long path
      next.failed = walk.used == order.length || barred;
      if (walk.used != order.length) begin
        if (order.columns[walk.used[SpareCountWidth-1:0]]) begin
          next.column_cover = walk.column_cover | same_column;
          next.column_pick[walk.columns_used[0]] = entry;
          next.columns_used = walk.columns_used + SpareCountWidth'(1);
        end else begin
          next.row_cover = walk.row_cover | same_row;
          next.row_pick[walk.rows_used[0]] = entry;
          next.rows_used = walk.rows_used + SpareCountWidth'(1);
        end
        next.used = walk.used + OrderUsedWidth'(1);
      end
    end
    return next;
  endfunction

  // snapshot
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      snapshot_valid_q <= 1'b0;
    end else begin
      snapshot_valid_q <= step_alloc_valid;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      snapshot_q <= '0;
    end else if (step_alloc_valid) begin
      snapshot_q <= frame_of(step_alloc_test);
    end
  end

  // pairwise matches and the orders over the free spares
  always_comb begin
    logic [SpareCountWidth-1:0] free_rows;
    logic [SpareCountWidth-1:0] free_columns;

    for (int unsigned first = 0; first < CamDepth; first++) begin
      for (int unsigned second = 0; second < CamDepth; second++) begin
        plan.same_row[first][second] = snapshot_q.cam_valid[second] &&
            snapshot_q.cam[first].row == snapshot_q.cam[second].row;
        plan.same_column[first][second] = snapshot_q.cam_valid[second] &&
            snapshot_q.cam[first].column == snapshot_q.cam[second].column;
      end
    end

    free_rows = SpareCountWidth'(snapshot_q.spares[Row0Slot].free) +
        SpareCountWidth'(snapshot_q.spares[Row1Slot].free);
    free_columns = SpareCountWidth'(snapshot_q.spares[Column0Slot].free) +
        SpareCountWidth'(snapshot_q.spares[Column1Slot].free);
    for (int unsigned order = 0; order < OrderCount; order++) begin
      plan.orders[order] = order_of(OrderPatterns[order], free_rows, free_columns);
    end
  end

  // walks, a share of the cam entries per stage
  always_comb begin
    for (int unsigned stage = 0; stage < WalkStages; stage++) begin
      for (int unsigned order = 0; order < OrderCount; order++) begin
        walk_in[stage][order] = stage == 0 ? '0 : walk_q[stage-1][order];
      end
    end
  end

  always_comb begin
    logic  [CamDepth-1:0] stage_valid;
    logic  [CamDepth-1:0] stage_row_barred;
    logic  [CamDepth-1:0] stage_column_barred;
    plan_t                stage_plan;

    for (int unsigned stage = 0; stage < WalkStages; stage++) begin
      stage_valid = stage == 0 ? snapshot_q.cam_valid : walk_frame_q[stage-1].cam_valid;
      for (int unsigned entry = 0; entry < CamDepth; entry++) begin
        stage_row_barred[entry] = stage == 0 ? snapshot_q.cam[entry].row_barred :
            walk_frame_q[stage-1].cam[entry].row_barred;
        stage_column_barred[entry] = stage == 0 ? snapshot_q.cam[entry].column_barred :
            walk_frame_q[stage-1].cam[entry].column_barred;
      end
      stage_plan = stage == 0 ? plan : walk_plan_q[stage-1];
      for (int unsigned order = 0; order < OrderCount; order++) begin
        walk_d[stage][order] = walk_in[stage][order];
        for (int unsigned step = 0; step < WalkStep; step++) begin
          walk_d[stage][order] = walk_entry(
            walk_d[stage][order],
            stage_plan.orders[order],
            stage_valid[stage*WalkStep+step],
            stage_row_barred[stage*WalkStep+step],
            stage_column_barred[stage*WalkStep+step],
            stage_plan.same_row[stage*WalkStep+step],
            stage_plan.same_column[stage*WalkStep+step],
            CamIndexWidth'(stage * WalkStep + step)
          );
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_valid_q <= '0;
    end else begin
      walk_valid_q <= {walk_valid_q[WalkStages-2:0], snapshot_valid_q};
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_frame_q[0] <= '0;
      walk_plan_q[0]  <= '0;
      walk_q[0]       <= '0;
    end else if (snapshot_valid_q) begin
      walk_frame_q[0] <= snapshot_q;
      walk_plan_q[0]  <= plan;
      walk_q[0]       <= walk_d[0];
    end
  end

  for (genvar stage = 1; stage < WalkStages; stage++) begin : g_walk_stage
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        walk_frame_q[stage] <= '0;
        walk_plan_q[stage]  <= '0;
        walk_q[stage]       <= '0;
      end else if (walk_valid_q[stage-1]) begin
        walk_frame_q[stage] <= walk_frame_q[stage-1];
        walk_plan_q[stage]  <= walk_plan_q[stage-1];
        walk_q[stage]       <= walk_d[stage];
      end
    end
  end

  // first order that covers every entry
  assign select_frame = walk_frame_q[WalkStages-1];
  assign select_walks = walk_q[WalkStages-1];

  always_comb begin
    for (int unsigned order = 0; order < OrderCount; order++) begin
      order_success[order] = !select_walks[order].failed;
    end
  end

  always_comb begin
    winner = '0;
    winner_found = 1'b0;
    for (int unsigned order = OrderCount; order > 0; order--) begin
      if (order_success[order-1]) begin
        winner = select_walks[order-1];
        winner_found = 1'b1;
      end
    end
  end

  assign repairable = select_frame.failed && !select_frame.unrepairable && winner_found;

  // must-repair slots, then the winner's spares on the lowest free slots in order of use
  always_comb begin
    int unsigned first_row_slot;
    int unsigned first_column_slot;

    new_slots = '0;
    for (int unsigned slot = 0; slot < RepairSlots; slot++) begin
      if (select_frame.spares[slot].allocated) begin
        new_slots = slot_write(new_slots, slot, 1'b1, select_frame.spares[slot].address);
      end
    end

    first_row_slot    = select_frame.spares[Row0Slot].free ? Row0Slot : Row1Slot;
    first_column_slot = select_frame.spares[Column0Slot].free ? Column0Slot : Column1Slot;
    if (winner.rows_used != '0) begin
      new_slots =
          slot_write(new_slots, first_row_slot, 1'b1, select_frame.cam[winner.row_pick[0]].row);
    end
    if (winner.rows_used == SpareCountWidth'(2)) begin
      new_slots = slot_write(new_slots, Row1Slot, 1'b1, select_frame.cam[winner.row_pick[1]].row);
    end
    if (winner.columns_used != '0) begin
      new_slots = slot_write(
        new_slots,
        first_column_slot,
        1'b1,
        RowWidth'(select_frame.cam[winner.column_pick[0]].column)
      );
    end
    if (winner.columns_used == SpareCountWidth'(2)) begin
      new_slots = slot_write(new_slots, Column1Slot, 1'b1,
                             RowWidth'(select_frame.cam[winner.column_pick[1]].column));
    end
  end

  always_comb begin
    result            = '0;
    result.valid      = walk_valid_q[WalkStages-1];
    result.memory     = select_frame.memory;
    result.failed     = select_frame.failed;
    result.repairable = repairable;
    result.slots      = repairable ? new_slots : '0;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      result_q.valid <= 1'b0;
    end else begin
      result_q.valid <= result.valid;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      result_q.memory     <= '0;
      result_q.failed     <= 1'b0;
      result_q.repairable <= 1'b0;
      result_q.slots      <= '0;
    end else if (result.valid) begin
      result_q.memory     <= result.memory;
      result_q.failed     <= result.failed;
      result_q.repairable <= result.repairable;
      result_q.slots      <= result.slots;
    end
  end

  assign alloc_store_result = result_q;
  assign alloc_state_busy   = snapshot_valid_q || (|walk_valid_q) || result_q.valid;

endmodule
