module enf_repair_dist_parse
  import enf_pkg::*;
  import enf_fuse_pkg::*;
#(
    parameter int unsigned NODE_COUNT = 64
) (
    input logic clk,
    input logic rst_n,

    // mode and result
    input  logic control_parse_clear,
    input  logic control_parse_remove,
    output logic parse_control_idle,

    // record words from the walk
    input  logic                     load_parse_block_start,
    input  logic [FuseAddrWidth-1:0] load_parse_block_length,
    input  logic                     load_parse_word_valid,
    input  logic [    WordWidth-1:0] load_parse_word,
    output logic                     parse_load_active,
    output logic                     parse_load_room_idle,
    output logic                     parse_load_room_busy,
    output logic                     parse_load_stopped,

    // slot merges and result store removals
    output enf_ctrl_req_t parse_ring_req,
    input  logic          ring_parse_ready
);

  localparam logic [ParseCountWidth-1:0] RoomIdle = ParseCountWidth'(ParseRoomIdle);
  localparam logic [ParseCountWidth-1:0] RoomBusy = ParseCountWidth'(ParseRoomBusy);
  localparam logic [BlockBitsWidth-1:0] MinRecordBits = BlockBitsWidth'(RecordHeadBits + 1);

  logic                  [  ParseBufferBits-1:0] buffer_q;
  logic                  [  ParseBufferBits-1:0] buffer_d;
  logic                  [  ParseCountWidth-1:0] count_q;
  logic                  [  ParseCountWidth-1:0] count_d;
  logic                  [   BlockBitsWidth-1:0] bits_left_q;
  logic                  [   BlockBitsWidth-1:0] bits_left_d;
  logic                                          active_q;
  logic                                          active_d;
  logic                                          stopped_q;
  logic                                          stopped_d;
  logic                                          window_enable;
  logic                                          flag_enable;

  logic                  [      RepairSlots-1:0] mask;
  logic                  [RecordLengthWidth-1:0] length;
  logic                                          mask_known;
  logic                                          block_over;
  logic                                          truncated;
  logic                                          record_whole;
  logic                                          record_take;
  logic                                          parity_bad;
  logic                  [  ParseCountWidth-1:0] consume;
  logic                  [  ParseBufferBits-1:0] shifted;
  logic                  [  ParseCountWidth-1:0] count_kept;

  enf_fuse_record_head_t                         head;
  logic                  [         RowWidth-1:0] row0;
  logic                  [         RowWidth-1:0] row1;
  logic                  [      ColumnWidth-1:0] column0;
  logic                  [      ColumnWidth-1:0] column1;
  logic                                          parity_bit;
  logic                  [RecordLengthWidth-1:0] column0_at;
  logic                  [RecordLengthWidth-1:0] column1_at;

  enf_fuse_record_t                              record_q;
  enf_fuse_record_t                              record_d;
  logic                                          record_valid_q;
  logic                                          record_valid_d;
  logic                                          record_enable;
  logic                  [      RepairSlots-1:0] merge_left_q;
  logic                  [      RepairSlots-1:0] merge_left_d;
  logic                                          remove_left_q;
  logic                                          remove_left_d;
  logic                  [      RepairSlots-1:0] merge_pick;
  logic                  [                  1:0] merge_slot;
  logic                  [         RowWidth-1:0] merge_address;
  logic                                          record_busy;
  logic                                          request_fire;
  logic                                          record_in_range;

  // record fields at the window start
  assign head = enf_fuse_record_head_t'(buffer_q[RecordHeadBits-1:0]);
  assign mask = head.slot_mask;
  assign length = record_length(mask);
  assign mask_known = count_q >= ParseCountWidth'(RepairSlots);
  assign block_over = bits_left_q < MinRecordBits;
  assign truncated = BlockBitsWidth'(length) > bits_left_q;
  assign record_whole = count_q >= ParseCountWidth'(length);

  always_comb begin
    column0_at = RecordLengthWidth'(RecordHeadBits);
    if (mask[0]) column0_at = column0_at + RecordLengthWidth'(RowWidth);
    if (mask[1]) column0_at = column0_at + RecordLengthWidth'(RowWidth);
    column1_at = column0_at;
    if (mask[2]) column1_at = column1_at + RecordLengthWidth'(ColumnWidth);
  end

  assign row0 = buffer_q[RecordHeadBits+:RowWidth];
  assign row1 = mask[0] ? buffer_q[RecordHeadBits+RowWidth+:RowWidth] :
      buffer_q[RecordHeadBits+:RowWidth];
  assign column0 = ColumnWidth'(buffer_q >> column0_at);
  assign column1 = ColumnWidth'(buffer_q >> column1_at);
  assign parity_bit = buffer_q[ParseCountWidth'(length)-1'b1];

  assign parity_bad = ^{head, row0 & {RowWidth{mask[0]}}, row1 & {RowWidth{mask[1]}},
      column0 & {ColumnWidth{mask[2]}}, column1 & {ColumnWidth{mask[3]}}, parity_bit};

  // window step, a record that runs past its block stops the merges like bad parity
  assign record_busy = record_valid_q;
  assign record_take = active_q && !block_over && mask_known && mask != '0 && !truncated &&
      record_whole && !record_busy;

  always_comb begin
    active_d = active_q;
    stopped_d = stopped_q;
    record_enable = 1'b0;
    if (active_q && !block_over && mask_known && mask != '0 && truncated) begin
      active_d  = 1'b0;
      stopped_d = 1'b1;
    end else if (record_take && parity_bad) begin
      active_d  = 1'b0;
      stopped_d = 1'b1;
    end else if (record_take) begin
      record_enable = 1'b1;
    end else if (active_q && (block_over || (mask_known && mask == '0))) begin
      active_d = 1'b0;
    end
    if (load_parse_block_start) begin
      active_d = 1'b1;
    end
    if (control_parse_clear) begin
      active_d  = 1'b0;
      stopped_d = 1'b0;
    end
  end

  assign consume = record_take ? ParseCountWidth'(length) : '0;
  assign shifted = buffer_q >> consume;
  assign count_kept = count_q - consume;

  always_comb begin
    buffer_d = shifted;
    count_d = count_kept;
    bits_left_d = bits_left_q - BlockBitsWidth'(consume);
    if (load_parse_word_valid) begin
      buffer_d = shifted | (ParseBufferBits'(load_parse_word) << count_kept);
      count_d  = count_kept + ParseCountWidth'(WordWidth);
    end
    if (!active_d || load_parse_block_start) begin
      buffer_d = '0;
      count_d  = '0;
    end
    if (load_parse_block_start) begin
      bits_left_d = {load_parse_block_length, 5'd0};
    end
  end

  assign window_enable = active_q || load_parse_block_start || control_parse_clear;
  assign flag_enable   = window_enable;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      buffer_q    <= '0;
      count_q     <= '0;
      bits_left_q <= '0;
    end else if (window_enable) begin
      buffer_q    <= buffer_d;
      count_q     <= count_d;
      bits_left_q <= bits_left_d;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q  <= 1'b0;
      stopped_q <= 1'b0;
    end else if (flag_enable) begin
      active_q  <= active_d;
      stopped_q <= stopped_d;
    end
  end

  // parsed record, nodes outside the ring are dropped
  assign record_in_range = {1'b0, head.memory[FuseMemNumWidth-1-:NodeIdWidth]} <
      (NodeIdWidth + 1)'(NODE_COUNT);

  always_comb begin
    record_d = record_q;
    record_valid_d = record_valid_q;
    merge_left_d = merge_left_q;
    remove_left_d = remove_left_q;
    if (record_enable) begin
      record_valid_d = record_in_range;
      record_d.node = head.memory[FuseMemNumWidth-1-:NodeIdWidth];
      record_d.memory = head.memory[MemIdWidth-1:0];
      record_d.mask = mask;
      record_d.row0 = row0;
      record_d.row1 = row1;
      record_d.column0 = RowWidth'(column0);
      record_d.column1 = RowWidth'(column1);
      merge_left_d = mask;
      remove_left_d = control_parse_remove;
    end else if (request_fire) begin
      merge_left_d = merge_left_q & ~merge_pick;
      if (merge_left_q == '0) begin
        remove_left_d = 1'b0;
      end
      if (merge_left_d == '0 && (merge_left_q == '0 || !remove_left_q)) begin
        record_valid_d = 1'b0;
      end
    end
    if (control_parse_clear) begin
      record_valid_d = 1'b0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      record_q       <= '0;
      record_valid_q <= 1'b0;
      merge_left_q   <= '0;
      remove_left_q  <= 1'b0;
    end else if (record_enable || request_fire || control_parse_clear) begin
      record_q       <= record_d;
      record_valid_q <= record_valid_d;
      merge_left_q   <= merge_left_d;
      remove_left_q  <= remove_left_d;
    end
  end

  // lowest slot first
  assign merge_pick = merge_left_q & (~merge_left_q + 1'b1);

  always_comb begin
    merge_slot = 2'd0;
    merge_address = record_q.row0;
    unique case (merge_pick)
      4'b0010: begin
        merge_slot = 2'd1;
        merge_address = record_q.row1;
      end
      4'b0100: begin
        merge_slot = 2'd2;
        merge_address = record_q.column0;
      end
      4'b1000: begin
        merge_slot = 2'd3;
        merge_address = record_q.column1;
      end
      default: begin
        merge_slot = 2'd0;
        merge_address = record_q.row0;
      end
    endcase
  end

  always_comb begin
    parse_ring_req = '0;
    parse_ring_req.valid = record_valid_q;
    parse_ring_req.node = record_q.node;
    if (merge_left_q != '0) begin
      parse_ring_req.op = CTRL_RING_MERGE;
      parse_ring_req.addr = {merge_slot, record_q.memory};
      parse_ring_req.data[RowWidth-1:0] = merge_address;
      parse_ring_req.data[MergeEnableBit] = 1'b1;
      parse_ring_req.data[MergeFusedBit] = 1'b1;
    end else begin
      parse_ring_req.op = CTRL_RING_WRITE;
      parse_ring_req.addr = NodeRegStoreRemove;
      parse_ring_req.data[RemoveMaskLsb+:RepairSlots] = record_q.mask;
      parse_ring_req.data[MemIdWidth-1:0] = record_q.memory;
    end
  end

  assign request_fire = parse_ring_req.valid && ring_parse_ready;

  assign parse_load_active = active_q;
  assign parse_load_room_idle = count_q <= RoomIdle;
  assign parse_load_room_busy = count_q <= RoomBusy;
  assign parse_load_stopped = stopped_q;
  assign parse_control_idle = !active_q && !record_valid_q;

endmodule
