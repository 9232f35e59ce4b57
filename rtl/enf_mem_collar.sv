module enf_mem_collar
  import enf_pkg::*;
  import enf_mbist_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input enf_collar_check_t                                    march_collar_check,
    // the row limit is read by the sequencer only
    /* verilator lint_off UNUSEDSIGNAL */
    input enf_mbist_shape_t                                     march_lane_shape,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic              [MemIdWidth-1:0]                   march_lane_memory,
    input logic                                                 session_lane_stop,
    input logic              [MemPerNode-1:0][MemDataWidth-1:0] mem_rdata,

    output enf_mem_fail_t      collar_bira_fail,
    output enf_mem_log_entry_t collar_log_entry,
    output enf_lane_done_t     collar_lane_done
);

  localparam int unsigned GroupWidth = 8;
  localparam int unsigned Groups = MemDataWidth / GroupWidth;
  localparam int unsigned BitIdWidth = $clog2(GroupWidth);
  localparam int unsigned GroupSelectWidth = $clog2(Groups);
  localparam int unsigned TallyWidth = 2;

  typedef struct packed {
    logic                  any;
    logic                  two;
    logic [TallyWidth-1:0] tally;
    logic [BitIdWidth-1:0] first;
    logic [BitIdWidth-1:0] second;
  } group_scan_t;

  // context of a read between the stages
  typedef struct packed {
    logic                           valid;
    logic                           read;
    logic                           last;
    enf_background_e                background;
    logic [MarchElementIdWidth-1:0] element;
    logic [MemAddrWidth-1:0]        address;
  } read_context_t;

  // memory, capture, compare, scan and record stages
  enf_collar_check_t                     access_q;
  read_context_t                         capture_context_q;
  logic               [MemDataWidth-1:0] capture_data_q;
  logic               [MemDataWidth-1:0] capture_expected_q;
  read_context_t                         compare_context_q;
  logic               [MemDataWidth-1:0] compare_fail_q;
  read_context_t                         scan_context_q;
  group_scan_t        [      Groups-1:0] scan_group_q;
  enf_mem_fail_t                         record_fail_q;
  enf_mem_log_entry_t                    record_entry_q;
  logic                                  record_last_q;
  logic                                  failed_q;
  enf_lane_done_t                        done_q;

  logic               [MemDataWidth-1:0] read_word;
  group_scan_t        [      Groups-1:0] group_scan;
  logic                                  merge_any;
  logic                                  merge_two;
  logic                                  merge_multi;
  logic               [DataBitWidth-1:0] merge_first;
  logic               [DataBitWidth-1:0] merge_second;
  logic               [  TallyWidth+1:0] merge_tally;
  logic               [ OffsetWidth-1:0] record_offset;
  enf_mem_fail_t                         record_fail;
  enf_mem_log_entry_t                    record_entry;

  function automatic group_scan_t scan_group(input logic [GroupWidth-1:0] bits);
    group_scan_t scan;
    logic [GroupWidth-1:0] rest;
    scan = '0;
    rest = bits;
    for (int step = GroupWidth - 1; step >= 0; step--) begin
      if (bits[step]) scan.first = BitIdWidth'(step);
    end
    rest[scan.first] = 1'b0;
    for (int step = GroupWidth - 1; step >= 0; step--) begin
      if (rest[step]) scan.second = BitIdWidth'(step);
    end
    scan.any = bits != '0;
    scan.two = rest != '0;
    rest[scan.second] = 1'b0;
    scan.tally = TallyWidth'(scan.any) + TallyWidth'(scan.two) + TallyWidth'(rest != '0);
    return scan;
  endfunction

  // read word of the memory under test
  always_comb begin
    read_word = '0;
    for (int unsigned memory = 0; memory < MemPerNode; memory++) begin
      read_word = read_word | (march_lane_shape.select[memory] ? mem_rdata[memory] : '0);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      access_q           <= '0;
      capture_context_q  <= '0;
      capture_data_q     <= '0;
      capture_expected_q <= '0;
      compare_context_q  <= '0;
      compare_fail_q     <= '0;
      scan_context_q     <= '0;
      scan_group_q       <= '0;
    end else if (session_lane_stop) begin
      access_q.valid          <= 1'b0;
      capture_context_q.valid <= 1'b0;
      compare_context_q.valid <= 1'b0;
      scan_context_q.valid    <= 1'b0;
    end else begin
      access_q <= march_collar_check;

      capture_context_q <= '{
          valid: access_q.valid,
          read: access_q.read,
          last: access_q.last,
          background: access_q.background,
          element: access_q.element,
          address: access_q.address
      };
      if (access_q.read) begin
        capture_data_q     <= read_word;
        capture_expected_q <= access_q.expected;
      end

      compare_context_q <= capture_context_q;
      compare_fail_q <= capture_context_q.read ?
          (capture_data_q ^ capture_expected_q) & march_lane_shape.width_mask : '0;

      scan_context_q <= compare_context_q;
      scan_group_q <= group_scan;
    end
  end

  // failing bits in groups of eight
  always_comb begin
    for (int unsigned group = 0; group < Groups; group++) begin
      group_scan[group] = scan_group(compare_fail_q[group*GroupWidth+:GroupWidth]);
    end
  end

  // lowest two failing bits of the word
  always_comb begin
    merge_any    = 1'b0;
    merge_two    = 1'b0;
    merge_first  = '0;
    merge_second = '0;
    merge_tally  = '0;
    for (int group = Groups - 1; group >= 0; group--) begin
      if (scan_group_q[group].any) begin
        merge_two = scan_group_q[group].two || merge_any;
        merge_second = scan_group_q[group].two ? {GroupSelectWidth'(group), scan_group_q[group].second} :
            merge_first;
        merge_first = {GroupSelectWidth'(group), scan_group_q[group].first};
        merge_any = 1'b1;
      end
    end
    for (int unsigned group = 0; group < Groups; group++) begin
      merge_tally = merge_tally + (TallyWidth + 2)'(scan_group_q[group].tally);
    end
    merge_multi = merge_tally >= (TallyWidth + 2)'(3);
  end

  // physical row and columns
  assign record_offset = OffsetWidth'(scan_context_q.address) & march_lane_shape.offset_max;

  always_comb begin
    record_fail = '0;
    record_fail.valid = scan_context_q.valid && scan_context_q.read && merge_any;
    record_fail.multi = merge_multi;
    record_fail.column0_valid = merge_any;
    record_fail.column1_valid = merge_two;
    record_fail.column0 = (ColumnWidth'(merge_first) << march_lane_shape.column_mux_log2) |
        ColumnWidth'(record_offset);
    record_fail.column1 = merge_two ?
        (ColumnWidth'(merge_second) << march_lane_shape.column_mux_log2) |
        ColumnWidth'(record_offset) : '0;
    record_fail.row = RowWidth'(scan_context_q.address >> march_lane_shape.column_mux_log2);

    record_entry = '0;
    record_entry.valid = record_fail.valid;
    record_entry.background = scan_context_q.background;
    record_entry.element = scan_context_q.element;
    record_entry.multi = record_fail.multi;
    record_entry.column1_valid = record_fail.column1_valid;
    record_entry.column0_valid = record_fail.column0_valid;
    record_entry.memory = march_lane_memory;
    record_entry.row = record_fail.row;
    record_entry.address = scan_context_q.address;
    record_entry.column1 = record_fail.column1;
    record_entry.column0 = record_fail.column0;
  end

  // records go out only while a memory is under test
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      record_fail_q  <= '0;
      record_entry_q <= '0;
      record_last_q  <= 1'b0;
      failed_q       <= 1'b0;
      done_q         <= '0;
    end else if (session_lane_stop) begin
      record_fail_q  <= '0;
      record_entry_q <= '0;
      record_last_q  <= 1'b0;
      failed_q       <= 1'b0;
      done_q         <= '0;
    end else begin
      record_fail_q  <= record_fail.valid ? record_fail : '0;
      record_entry_q <= record_fail.valid ? record_entry : '0;
      record_last_q  <= scan_context_q.valid && scan_context_q.last;
      done_q.valid   <= record_last_q;
      done_q.failed  <= failed_q;
      done_q.memory  <= march_lane_memory;
      if (record_last_q) begin
        failed_q <= 1'b0;
      end else if (record_fail.valid) begin
        failed_q <= 1'b1;
      end
    end
  end

  assign collar_bira_fail = record_fail_q;
  assign collar_log_entry = record_entry_q;
  assign collar_lane_done = done_q;

endmodule
