module enf_repair_dist_load
  import enf_pkg::*;
  import enf_fuse_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // walk control
    input  logic                     control_load_start,
    input  logic [FuseAddrWidth-1:0] control_load_base,
    input  logic                     control_load_single,
    output logic                     load_control_busy,
    output logic                     load_control_end_valid,
    output logic [ FuseEndWidth-1:0] load_control_end,
    output logic                     load_control_header_error,

    // fuse reads
    output logic                     load_fuse_read_valid,
    output logic [FuseAddrWidth-1:0] load_fuse_read_addr,
    input  logic                     fuse_load_read_ready,
    input  logic                     fuse_load_data_valid,
    input  logic [    WordWidth-1:0] fuse_load_data,

    // record parser
    output logic                     load_parse_block_start,
    output logic [FuseAddrWidth-1:0] load_parse_block_length,
    output logic                     load_parse_word_valid,
    output logic [    WordWidth-1:0] load_parse_word,
    input  logic                     parse_load_active,
    input  logic                     parse_load_room_idle,
    input  logic                     parse_load_room_busy,
    input  logic                     parse_load_stopped
);

  localparam int unsigned TailBits = RepairSlots - 1;
  localparam int unsigned WindowBits = WordWidth + TailBits;
  localparam int unsigned PositionWidth = 7;
  localparam logic [PositionWidth-1:0] LastMaskPosition = PositionWidth'(WindowBits - RepairSlots);

  enf_walk_state_e                            state_q;
  enf_walk_state_e                            state_d;
  logic                   [FuseAddrWidth-1:0] addr_q;
  logic                   [FuseAddrWidth-1:0] addr_d;
  logic                                       addr_enable;
  logic                   [ FuseEndWidth-1:0] block_next_q;
  logic                   [ FuseEndWidth-1:0] block_next_d;
  logic                                       block_next_enable;
  logic                   [FuseAddrWidth-1:0] words_left_q;
  logic                   [FuseAddrWidth-1:0] words_left_d;
  logic                                       words_left_enable;
  logic                                       single_q;
  logic                                       end_valid_q;
  logic                   [ FuseEndWidth-1:0] end_q;
  logic                                       header_error_q;
  logic                                       finish;
  logic                   [ FuseEndWidth-1:0] finish_end;
  logic                                       finish_header_error;

  enf_fuse_block_header_t                     header;
  logic                   [ FuseEndWidth-1:0] header_next;
  logic                                       header_zero;
  logic                                       header_partial;
  logic                   [FuseAddrWidth-1:0] header_skip;
  logic                                       header_bad;
  logic                                       header_load;
  logic                                       header_arrived;
  logic                                       record_arrived;
  logic                                       next_in_array;
  logic                                       read_request;
  logic                   [FuseAddrWidth-1:0] read_addr;
  logic                                       more_words;

  logic                   [PositionWidth-1:0] mask_position_q;
  logic                   [PositionWidth-1:0] mask_position_d;
  logic                   [     TailBits-1:0] tail_q;
  logic                   [     TailBits-1:0] tail_d;
  logic                                       records_open_q;
  logic                                       records_open_d;
  logic                                       scan_start;
  logic                                       scan_enable;
  logic                   [   WindowBits-1:0] window;
  logic                                       first_known;
  logic                   [  RepairSlots-1:0] first_mask;
  logic                   [PositionWidth-1:0] second_position;
  logic                                       second_known;
  logic                   [  RepairSlots-1:0] second_mask;
  logic                   [PositionWidth-1:0] position_after;
  logic                                       records_end;

  // header decode
  assign header = enf_fuse_block_header_t'(fuse_load_data);
  assign header_zero = fuse_load_data == '0;

  // a header whose programming was cut short is a strict subset of a good one, and every such
  // subset fails the complement check. Nothing after it was programmed, so it spans one word.
  assign header_partial = header.length_n != ~header.length && header.reserved == '0 &&
      !header.done;
  assign header_skip = header_partial ? '0 : header.length;
  assign header_next = FuseEndWidth'(addr_q) + FuseEndWidth'(header_skip) + 1'b1;
  assign header_bad = header.reserved != '0 || (header.length_n != ~header.length &&
      header.done) || header_next > FuseWordsTotal;
  assign header_load = header.done && header.length != '0 && !parse_load_stopped;
  assign next_in_array = !header_next[FuseAddrWidth];

  assign header_arrived = state_q == WALK_HEADER_WAIT && fuse_load_data_valid;
  assign record_arrived = state_q == WALK_RECORD_WAIT && fuse_load_data_valid;
  assign more_words = words_left_q != FuseAddrWidth'(1);

  // the slot masks are followed through the record words as they arrive, and a word is read only
  // while the words already received leave the next mask unknown. The parser finds the same end
  // a few cycles later, too late to hold back a read issued with the answer. The low window bits
  // are the top of the previous word, for a mask that straddles two words. A word completes at
  // most two masks, because a record takes at least 24 bits.
  assign window = {fuse_load_data, tail_q};
  assign first_known = mask_position_q <= LastMaskPosition;
  assign first_mask = RepairSlots'(window >> mask_position_q[4:0]);
  assign second_position = mask_position_q + PositionWidth'(record_length(first_mask));
  assign second_known = first_known && first_mask != '0 && second_position <= LastMaskPosition;
  assign second_mask = RepairSlots'(window >> second_position[4:0]);
  assign records_end = first_known && (first_mask == '0 || (second_known && second_mask == '0));

  always_comb begin
    position_after = mask_position_q;
    if (second_known) begin
      position_after = second_position + PositionWidth'(record_length(second_mask));
    end else if (first_known) begin
      position_after = second_position;
    end
  end

  always_comb begin
    records_open_d  = records_open_q && !records_end;
    mask_position_d = position_after - PositionWidth'(WordWidth);
    tail_d          = fuse_load_data[WordWidth-1-:TailBits];
    if (scan_start) begin
      records_open_d  = 1'b1;
      mask_position_d = PositionWidth'(TailBits);
      tail_d          = '0;
    end
  end

  // the next read leaves in the cycle of the answer, so a word costs its read latency plus one
  // cycle. This puts the header decode and the mask scan between fuse_read_data and the address
  // register.
  always_comb begin
    state_d = state_q;
    addr_d = addr_q;
    block_next_d = block_next_q;
    words_left_d = words_left_q;
    read_request = 1'b0;
    read_addr = addr_q;
    load_parse_block_start = 1'b0;
    scan_start = 1'b0;
    finish = 1'b0;
    finish_end = end_q;
    finish_header_error = 1'b0;
    unique case (state_q)
      WALK_IDLE: begin
        if (control_load_start) begin
          state_d = WALK_HEADER_READ;
          addr_d  = control_load_base;
        end
      end
      WALK_HEADER_READ: begin
        read_request = 1'b1;
        if (fuse_load_read_ready) begin
          state_d = WALK_HEADER_WAIT;
        end
      end
      WALK_HEADER_WAIT: begin
        if (header_arrived) begin
          block_next_d = header_next;
          if (header_zero) begin
            finish = 1'b1;
            finish_end = FuseEndWidth'(addr_q);
          end else if (header_bad) begin
            finish = 1'b1;
            finish_end = FuseEndWidth'(addr_q);
            finish_header_error = 1'b1;
          end else if (header_load) begin
            words_left_d = header.length;
            addr_d = addr_q + 1'b1;
            scan_start = 1'b1;
            if (parse_load_active) begin
              state_d = WALK_BLOCK_WAIT;
            end else begin
              load_parse_block_start = 1'b1;
              read_request = 1'b1;
              read_addr = addr_d;
              state_d = fuse_load_read_ready ? WALK_RECORD_WAIT : WALK_RECORD_READ;
            end
          end else if (single_q || !next_in_array) begin
            finish = 1'b1;
            finish_end = header_next;
          end else begin
            addr_d = header_next[FuseAddrWidth-1:0];
            read_request = 1'b1;
            read_addr = addr_d;
            state_d = fuse_load_read_ready ? WALK_HEADER_WAIT : WALK_HEADER_READ;
          end
        end
      end
      WALK_BLOCK_WAIT: begin
        if (!parse_load_active) begin
          load_parse_block_start = !parse_load_stopped;
          state_d = WALK_RECORD_READ;
        end
      end
      WALK_RECORD_READ: begin
        if (!parse_load_active || !records_open_q || words_left_q == '0) begin
          if (single_q || block_next_q[FuseAddrWidth]) begin
            finish = 1'b1;
            finish_end = block_next_q;
          end else begin
            addr_d  = block_next_q[FuseAddrWidth-1:0];
            state_d = WALK_HEADER_READ;
          end
        end else if (parse_load_room_idle) begin
          read_request = 1'b1;
          if (fuse_load_read_ready) begin
            state_d = WALK_RECORD_WAIT;
          end
        end
      end
      WALK_RECORD_WAIT: begin
        if (record_arrived) begin
          words_left_d = words_left_q - 1'b1;
          addr_d = addr_q + 1'b1;
          if (parse_load_active && records_open_d && more_words && parse_load_room_busy) begin
            read_request = 1'b1;
            read_addr = addr_d;
            state_d = fuse_load_read_ready ? WALK_RECORD_WAIT : WALK_RECORD_READ;
          end else begin
            state_d = WALK_RECORD_READ;
          end
        end
      end
      default: state_d = WALK_IDLE;
    endcase
    if (finish) begin
      state_d = WALK_IDLE;
    end
  end

  assign addr_enable = state_d != state_q || header_arrived || record_arrived;
  assign block_next_enable = header_arrived;
  assign words_left_enable = header_arrived || record_arrived;
  assign scan_enable = scan_start || record_arrived;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= WALK_IDLE;
    end else begin
      state_q <= state_d;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      addr_q <= '0;
    end else if (addr_enable) begin
      addr_q <= addr_d;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      block_next_q <= '0;
    end else if (block_next_enable) begin
      block_next_q <= block_next_d;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      words_left_q <= '0;
    end else if (words_left_enable) begin
      words_left_q <= words_left_d;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mask_position_q <= '0;
      tail_q          <= '0;
      records_open_q  <= 1'b0;
    end else if (scan_enable) begin
      mask_position_q <= mask_position_d;
      tail_q          <= tail_d;
      records_open_q  <= records_open_d;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      single_q <= 1'b0;
    end else if (control_load_start) begin
      single_q <= control_load_single;
    end
  end

  // walk result
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      end_valid_q    <= 1'b0;
      end_q          <= '0;
      header_error_q <= 1'b0;
    end else if (control_load_start || finish) begin
      end_valid_q    <= finish;
      end_q          <= finish_end;
      header_error_q <= finish_header_error;
    end
  end

  assign load_control_busy = state_q != WALK_IDLE;
  assign load_control_end_valid = end_valid_q;
  assign load_control_end = end_q;
  assign load_control_header_error = header_error_q;

  assign load_fuse_read_valid = read_request;
  assign load_fuse_read_addr = read_addr;
  assign load_parse_block_length = words_left_d;
  assign load_parse_word_valid = record_arrived && parse_load_active;
  assign load_parse_word = fuse_load_data;

endmodule
