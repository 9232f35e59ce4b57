module enf_scan_host_return
  import enf_pkg::*;
  import enf_scan_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // chain outputs
    input logic [ChainCount-1:0] scan_so,

    // stream packet in progress, only the slice word is read
    /* verilator lint_off UNUSEDSIGNAL */
    input enf_cfg_t                          frame_packet_config,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic             [ChainCount-1:0] frame_chain_enable,
    input logic             [  LagWidth-1:0] frame_return_lag,
    input logic                              frame_pass_prefix1,
    input logic                              frame_pass_data,
    input logic                              frame_pass_end,
    input enf_scan_cursor_t                  frame_cursor,
    input enf_scan_cursor_t                  frame_cursor_after,

    // sequence check of the segment whose second prefix word passes now
    input logic pattern_in_sequence,
    input logic pattern_restart,

    // the rest of a packet after an overrun passes unchanged
    input logic capture_overrun,
    input logic pattern_poisoned,

    // the registered chain outputs do not show every capture pulse yet
    input logic capture_return_stale,

    // the shift whose pulse is in this cycle, only its return fields are read
    input logic           shift_issue_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    input enf_scan_item_t shift_issue_item,
    /* verilator lint_on UNUSEDSIGNAL */

    // return field of the next payload word
    output logic [WordWidth-1:0] return_mask,
    output logic [WordWidth-1:0] return_data,
    output logic                 return_generation
);

  localparam int unsigned WideEntries = 2;
  localparam int unsigned NarrowEntries = 6;
  localparam int unsigned NarrowWidth = 24;
  localparam int unsigned Entries = WideEntries + NarrowEntries;

  typedef struct packed {
    logic [WordWidth-1:0] mask;
    logic [WordWidth-1:0] data;
  } field_t;

  logic   [     ChainCount-1:0]                  unload_q;
  logic   [    WideEntries-1:0][ ChainCount-1:0] wide_q;
  logic   [  NarrowEntries-1:0][NarrowWidth-1:0] narrow_q;
  logic   [        Entries-1:0][ ChainCount-1:0] entry;

  logic                                          write_valid_q;
  logic   [ShiftCountWidth-1:0]                  write_shift_q;
  logic   [      SlotWidth-1:0]                  write_slot_q;
  logic                                          write_generation_q;
  logic                                          write;
  logic   [ShiftCountWidth-1:0]                  written_lag_q;
  logic   [ShiftCountWidth-1:0]                  written_d;
  logic                                          generation_q;

  logic                                          segment_q;
  logic                                          segment_d;
  field_t                                        field_now;
  field_t                                        field_after;
  field_t                                        field_d;
  field_t                                        field_q;

  // the unload of a shift is on the chain outputs from the previous pulse to its own
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      unload_q <= '0;
    end else begin
      unload_q <= scan_so;
    end
  end

  // a shift writes its unload in the cycle after its pulse
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_valid_q      <= 1'b0;
      write_shift_q      <= '0;
      write_slot_q       <= '0;
      write_generation_q <= 1'b0;
    end else begin
      write_valid_q <= shift_issue_valid && shift_issue_item.return_write;
      if (shift_issue_valid) begin
        write_shift_q      <= shift_issue_item.shift;
        write_slot_q       <= shift_issue_item.slot;
        write_generation_q <= shift_issue_item.generation;
      end
    end
  end

  // a late shift of the previous pattern must not touch the buffer
  assign write = write_valid_q && write_generation_q == generation_q && !pattern_restart;

  for (genvar slot = 0; slot < WideEntries; slot++) begin : g_wide
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        wide_q[slot] <= '0;
      end else if (write && write_slot_q == SlotWidth'(slot)) begin
        wide_q[slot] <= unload_q;
      end
    end
    assign entry[slot] = wide_q[slot];
  end

  // three or more shifts are in flight only when a shift has at most 24 bits
  for (genvar slot = 0; slot < NarrowEntries; slot++) begin : g_narrow
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        narrow_q[slot] <= '0;
      end else if (write && write_slot_q == SlotWidth'(slot + WideEntries)) begin
        narrow_q[slot] <= unload_q[NarrowWidth-1:0];
      end
    end
    assign entry[slot+WideEntries] = ChainCount'(narrow_q[slot]);
  end

  // shifts of the pattern whose unload is in the buffer, plus the lag
  assign written_d = write_shift_q + ShiftCountWidth'(write_shift_q != '1);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      generation_q  <= 1'b0;
      written_lag_q <= '0;
    end else if (pattern_restart) begin
      generation_q  <= !generation_q;
      written_lag_q <= ShiftCountWidth'(frame_return_lag);
    end else if (write) begin
      written_lag_q <= written_d + ShiftCountWidth'(frame_return_lag);
    end
  end

  // return field of a word, from the buffer or from a shift not yet pulsed
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic field_t field_at(input enf_scan_cursor_t cursor, input logic segment);
    /* verilator lint_on UNUSEDSIGNAL */
    field_t result;
    logic [ChainCount-1:0] vector;
    logic [SliceMaxWidth-1:0] mask;
    logic [SliceMaxWidth-1:0] bits;
    mask = width_mask(frame_packet_config.slice.width);
    if (cursor.shift < written_lag_q) begin
      vector = entry[cursor.slot];
    end else if (capture_return_stale) begin
      vector = '0;
    end else begin
      vector = unload_q;
    end
    bits   = SliceMaxWidth'((vector & frame_chain_enable) >> cursor.bit_pos) & mask;
    result = '0;
    if (segment && cursor.phase == PHASE_DATA && cursor.returning) begin
      result.mask = WordWidth'(mask) << frame_packet_config.slice.ret_offset;
      result.data = WordWidth'(bits) << frame_packet_config.slice.ret_offset;
    end
    return result;
  endfunction

  assign segment_d = pattern_in_sequence && frame_packet_config.slice.mode == SCAN_RETURN;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      segment_q <= 1'b0;
    end else if (frame_pass_prefix1) begin
      segment_q <= segment_d;
    end else if (frame_pass_end) begin
      segment_q <= 1'b0;
    end
  end

  // both candidates are ready before the word that picks one arrives
  assign field_now   = field_at(frame_cursor, segment_q);
  assign field_after = field_at(frame_cursor_after, frame_pass_prefix1 ? segment_d : segment_q);

  always_comb begin
    if (capture_overrun || pattern_poisoned) begin
      field_d = '0;
    end else if (frame_pass_prefix1 || frame_pass_data) begin
      field_d = field_after;
    end else begin
      field_d = field_now;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      field_q <= '0;
    end else begin
      field_q <= field_d;
    end
  end

  assign return_mask       = field_q.mask;
  assign return_data       = field_q.data;
  assign return_generation = generation_q;

endmodule
