module enf_bira_step
  import enf_pkg::*;
  import enf_bira_pkg::*;
(
    input  enf_bira_test_t state_step_test,
    input  enf_mem_fail_t  fail_step_record,
    output enf_bira_test_t step_state_test
);

  localparam int unsigned Cells = 2;
  localparam int unsigned TallyWidth = CamCountWidth + 1;

  enf_bira_test_t                                          test;
  enf_mem_fail_t                                           record;

  logic           [          Cells-1:0]                    cell_valid;
  logic           [          Cells-1:0][  ColumnWidth-1:0] cell_column;
  logic           [SpareCountWidth-1:0]                    free_rows;
  logic           [SpareCountWidth-1:0]                    free_columns;

  logic                                                    row_covered;
  logic                                                    row_barred;
  logic           [          Cells-1:0]                    column_barred;
  logic           [       CamDepth-1:0]                    cam_row_hit;
  logic           [          Cells-1:0][     CamDepth-1:0] cam_column_hit;
  logic           [          Cells-1:0]                    column_covered;
  logic           [          Cells-1:0]                    cam_cell_hit;
  logic           [          Cells-1:0]                    cell_left;

  logic                                                    take;
  logic           [     TallyWidth-1:0]                    row_columns;
  logic           [          Cells-1:0][   TallyWidth-1:0] column_rows;
  logic                                                    row_must;
  logic           [          Cells-1:0]                    column_must;
  logic           [          Cells-1:0]                    cell_insert;

  logic           [       CamDepth-1:0]                    cam_keep;
  logic           [       CamDepth-1:0][CamCountWidth-1:0] keep_rank;
  logic           [  CamCountWidth-1:0]                    kept_count;
  logic           [     TallyWidth-1:0]                    cam_total;
  logic                                                    cam_overflow;
  logic                                                    spare_short;

  enf_spare_t     [    RepairSlots-1:0]                    spares;
  logic           [       CamDepth-1:0]                    cam_valid;
  enf_cam_entry_t [       CamDepth-1:0]                    cam;

  function automatic logic [CamCountWidth-1:0] count_ones(input logic [CamDepth-1:0] bits);
    logic [CamCountWidth-1:0] total;
    total = '0;
    for (int unsigned index = 0; index < CamDepth; index++) begin
      total = total + CamCountWidth'(bits[index]);
    end
    return total;
  endfunction

  function automatic enf_spare_t spare_taken(input logic [RowWidth-1:0] address);
    enf_spare_t spare;
    spare.free      = 1'b0;
    spare.covers    = 1'b1;
    spare.allocated = 1'b1;
    spare.address   = address;
    return spare;
  endfunction

  assign test = state_step_test;
  assign record = fail_step_record;

  // cells of the record, a repeated column counts once
  assign cell_valid[0] = record.column0_valid;
  assign cell_column[0] = record.column0;
  assign cell_valid[1]  = record.column1_valid &&
      !(record.column0_valid && record.column1 == record.column0);
  assign cell_column[1] = record.column1;

  assign free_rows = SpareCountWidth'(test.spares[Row0Slot].free) +
      SpareCountWidth'(test.spares[Row1Slot].free);
  assign free_columns = SpareCountWidth'(test.spares[Column0Slot].free) +
      SpareCountWidth'(test.spares[Column1Slot].free);

  // coverage by spares and cam matches
  assign row_covered =
      (test.spares[Row0Slot].covers && test.spares[Row0Slot].address == record.row) ||
      (test.spares[Row1Slot].covers && test.spares[Row1Slot].address == record.row);

  // addresses that no free spare of their kind can repair
  assign row_barred = test.barred_row.valid && test.barred_row.address == record.row;

  always_comb begin
    for (int unsigned c = 0; c < Cells; c++) begin
      column_barred[c] = test.barred_column.valid &&
          test.barred_column.address[ColumnWidth-1:0] == cell_column[c];
    end
  end

  always_comb begin
    for (int unsigned entry = 0; entry < CamDepth; entry++) begin
      cam_row_hit[entry] = test.cam_valid[entry] && test.cam[entry].row == record.row;
    end
  end

  always_comb begin
    for (int unsigned c = 0; c < Cells; c++) begin
      column_covered[c] = (test.spares[Column0Slot].covers &&
          test.spares[Column0Slot].address[ColumnWidth-1:0] == cell_column[c]) ||
          (test.spares[Column1Slot].covers &&
          test.spares[Column1Slot].address[ColumnWidth-1:0] == cell_column[c]);
      for (int unsigned entry = 0; entry < CamDepth; entry++) begin
        cam_column_hit[c][entry] = test.cam_valid[entry] &&
            test.cam[entry].column == cell_column[c];
      end
      cam_cell_hit[c] = |(cam_row_hit & cam_column_hit[c]);
      cell_left[c] = cell_valid[c] && !column_covered[c] && !cam_cell_hit[c];
    end
  end

  // must-repair decisions
  assign take = record.valid && test.active && !test.unrepairable && !row_covered;

  assign row_columns = TallyWidth'(count_ones(
      cam_row_hit
  )) + TallyWidth'(cell_left[0]) + TallyWidth'(cell_left[1]);
  assign row_must = take && (record.multi || row_columns > TallyWidth'(free_columns));

  always_comb begin
    for (int unsigned c = 0; c < Cells; c++) begin
      column_rows[c] = TallyWidth'(count_ones(cam_column_hit[c])) + TallyWidth'(1);
      column_must[c] = take && !row_must && cell_left[c] && column_rows[c] > TallyWidth'(free_rows);
      cell_insert[c] = take && !row_must && cell_left[c] && !column_must[c];
    end
  end

  // spares taken at once, lowest free slot first
  always_comb begin
    spares = test.spares;
    spare_short = 1'b0;

    if (row_must) begin
      if (row_barred) begin
        spare_short = 1'b1;
      end else if (spares[Row0Slot].free) begin
        spares[Row0Slot] = spare_taken(record.row);
      end else if (spares[Row1Slot].free) begin
        spares[Row1Slot] = spare_taken(record.row);
      end else begin
        spare_short = 1'b1;
      end
    end

    for (int unsigned c = 0; c < Cells; c++) begin
      if (column_must[c]) begin
        if (column_barred[c]) begin
          spare_short = 1'b1;
        end else if (spares[Column0Slot].free) begin
          spares[Column0Slot] = spare_taken(RowWidth'(cell_column[c]));
        end else if (spares[Column1Slot].free) begin
          spares[Column1Slot] = spare_taken(RowWidth'(cell_column[c]));
        end else begin
          spare_short = 1'b1;
        end
      end
    end
  end

  // covered entries leave the cam, the rest close up in arrival order
  always_comb begin
    for (int unsigned entry = 0; entry < CamDepth; entry++) begin
      cam_keep[entry] = test.cam_valid[entry] && !(row_must && cam_row_hit[entry]) &&
          !(column_must[0] && cam_column_hit[0][entry]) &&
          !(column_must[1] && cam_column_hit[1][entry]);
    end
  end

  always_comb begin
    for (int unsigned entry = 0; entry < CamDepth; entry++) begin
      keep_rank[entry] = count_ones(cam_keep & ((CamDepth'(1) << entry) - CamDepth'(1)));
    end
  end

  assign kept_count = count_ones(cam_keep);
  assign cam_total = TallyWidth'(kept_count) + TallyWidth'(cell_insert[0]) +
      TallyWidth'(cell_insert[1]);
  assign cam_overflow = cam_total > TallyWidth'(CamDepth);

  always_comb begin
    cam = '0;
    for (int unsigned position = 0; position < CamDepth; position++) begin
      for (int unsigned entry = position; entry < CamDepth; entry++) begin
        if (cam_keep[entry] && keep_rank[entry] == CamCountWidth'(position)) begin
          cam[position] = test.cam[entry];
        end
      end
      if (cell_insert[0] && kept_count == CamCountWidth'(position)) begin
        cam[position] = '{
            row_barred: row_barred,
            column_barred: column_barred[0],
            row: record.row,
            column: cell_column[0]
        };
      end
      if (cell_insert[1] &&
          TallyWidth'(kept_count) + TallyWidth'(cell_insert[0]) == TallyWidth'(position)) begin
        cam[position] = '{
            row_barred: row_barred,
            column_barred: column_barred[1],
            row: record.row,
            column: cell_column[1]
        };
      end
    end
  end

  always_comb begin
    for (int unsigned position = 0; position < CamDepth; position++) begin
      cam_valid[position] = TallyWidth'(position) < cam_total;
    end
  end

  // next state
  always_comb begin
    step_state_test = test;
    if (record.valid && test.active) begin
      step_state_test.failed = 1'b1;
    end
    if (take) begin
      step_state_test.spares       = spares;
      step_state_test.cam_valid    = cam_valid;
      step_state_test.cam          = cam;
      step_state_test.unrepairable = spare_short || cam_overflow;
    end
  end

endmodule
