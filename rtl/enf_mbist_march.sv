module enf_mbist_march
  import enf_pkg::*;
  import enf_mbist_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input enf_march_program_t                  decode_lane_program,
    input enf_lane_event_t                     session_lane_start,
    input logic                                session_lane_stop,
    input enf_mem_desc_t      [MemPerNode-1:0] mem_desc,

    // memory shape and request of the lane
    output enf_mbist_shape_t                   march_lane_shape,
    output logic              [MemIdWidth-1:0] march_lane_memory,
    output enf_mem_req_t                       march_mem_req,
    output enf_collar_check_t                  march_collar_check
);

  localparam int unsigned BackgroundIdWidth = $clog2(BackgroundCount);

  // shape of the started memory
  // both port kinds run one operation a cycle, so the port kind is not read
  /* verilator lint_off UNUSEDSIGNAL */
  enf_mem_desc_t                                desc;
  /* verilator lint_on UNUSEDSIGNAL */
  enf_mbist_shape_t                             shape;
  enf_mbist_shape_t                             shape_q;
  logic               [         MemIdWidth-1:0] memory_q;
  logic               [      AddrBitsWidth-1:0] row_bits;

  // sequencer
  logic                                         run_q;
  logic               [          OpIdWidth-1:0] op_q;
  logic               [           RowWidth-1:0] row_count_q;
  logic               [        OffsetWidth-1:0] offset_count_q;
  logic               [MarchElementIdWidth-1:0] element_q;
  logic               [  BackgroundIdWidth-1:0] background_q;
  logic               [    BackgroundCount-1:0] background_left_q;
  logic               [  BackgroundIdWidth-1:0] background_first;
  logic               [    BackgroundCount-1:0] background_first_left;
  logic               [  BackgroundIdWidth-1:0] background_next;
  logic               [    BackgroundCount-1:0] background_next_left;
  enf_march_element_t                           element;
  logic                                         op_last;
  logic                                         row_end;
  logic                                         offset_end;
  logic                                         address_last;
  logic                                         element_last;
  logic                                         background_last;
  logic                                         memory_last;

  // address and request stages
  enf_march_step_t                              step_q;
  enf_mem_req_t                                 request_q;
  enf_collar_check_t                            check_q;
  logic               [       MemAddrWidth-1:0] address;
  logic               [       MemDataWidth-1:0] column_parity;
  logic               [       MemDataWidth-1:0] background_word;
  logic               [       MemDataWidth-1:0] data_word;

  function automatic logic [BackgroundIdWidth-1:0] lowest_background(
      input logic [BackgroundCount-1:0] mask);
    logic [BackgroundIdWidth-1:0] index;
    index = '0;
    for (int step = BackgroundCount - 1; step >= 0; step--) begin
      if (mask[step]) index = BackgroundIdWidth'(step);
    end
    return index;
  endfunction

  // descriptor of the started memory
  always_comb begin
    desc = '0;
    for (int unsigned memory = 0; memory < MemPerNode; memory++) begin
      if (session_lane_start.memory == MemIdWidth'(memory)) desc = mem_desc[memory];
    end
  end

  assign row_bits = desc.addr_bits - AddrBitsWidth'(desc.column_mux_log2);

  always_comb begin
    shape = '0;
    shape.column_mux_log2 = desc.column_mux_log2;
    shape.row_max = RowWidth'((1 << row_bits) - 1);
    shape.offset_max = OffsetWidth'((1 << desc.column_mux_log2) - 1);
    shape.width_mask = MemDataWidth'((64'd1 << (desc.data_width_minus_one + 1'b1)) - 1);
    shape.select[session_lane_start.memory] = 1'b1;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shape_q  <= '0;
      memory_q <= '0;
    end else if (session_lane_start.valid) begin
      shape_q  <= shape;
      memory_q <= session_lane_start.memory;
    end
  end

  // sequencer, one operation a cycle
  assign element = decode_lane_program.elements[element_q];
  assign op_last = op_q == element.last_op;
  assign row_end = row_count_q == shape_q.row_max;
  assign offset_end = offset_count_q == shape_q.offset_max;
  assign address_last = row_end && offset_end;
  assign element_last = element_q == decode_lane_program.last_element;
  assign background_last = background_left_q == '0;
  assign memory_last = op_last && address_last && element_last && background_last;

  assign background_first = lowest_background(decode_lane_program.backgrounds);
  assign background_first_left = decode_lane_program.backgrounds &
      ~(BackgroundCount'(1) << background_first);
  assign background_next = lowest_background(background_left_q);
  assign background_next_left = background_left_q & ~(BackgroundCount'(1) << background_next);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_q             <= 1'b0;
      op_q              <= '0;
      row_count_q       <= '0;
      offset_count_q    <= '0;
      element_q         <= '0;
      background_q      <= '0;
      background_left_q <= '0;
    end else if (session_lane_stop) begin
      run_q <= 1'b0;
    end else if (session_lane_start.valid) begin
      run_q             <= 1'b1;
      op_q              <= '0;
      row_count_q       <= '0;
      offset_count_q    <= '0;
      element_q         <= '0;
      background_q      <= background_first;
      background_left_q <= background_first_left;
    end else if (run_q) begin
      if (!op_last) begin
        op_q <= op_q + 1'b1;
      end else begin
        op_q <= '0;
        if (!address_last) begin
          if (decode_lane_program.fast_column) begin
            offset_count_q <= offset_end ? '0 : offset_count_q + 1'b1;
            row_count_q    <= offset_end ? row_count_q + 1'b1 : row_count_q;
          end else begin
            row_count_q    <= row_end ? '0 : row_count_q + 1'b1;
            offset_count_q <= row_end ? offset_count_q + 1'b1 : offset_count_q;
          end
        end else begin
          row_count_q    <= '0;
          offset_count_q <= '0;
          if (!element_last) begin
            element_q <= element_q + 1'b1;
          end else begin
            element_q         <= '0;
            background_q      <= background_next;
            background_left_q <= background_next_left;
            run_q             <= !background_last;
          end
        end
      end
    end
  end

  // address stage, the down direction mirrors both counters
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      step_q <= '0;
    end else if (session_lane_stop) begin
      step_q <= '0;
    end else begin
      step_q.valid <= run_q;
      if (run_q) begin
        step_q.last       <= memory_last;
        step_q.op         <= element.ops[op_q];
        step_q.background <= enf_background_e'(background_q);
        step_q.element    <= element_q;
        step_q.row        <= element.down ? row_count_q ^ shape_q.row_max : row_count_q;
        step_q.offset     <= element.down ? offset_count_q ^ shape_q.offset_max : offset_count_q;
      end
    end
  end

  // background of each data bit from its physical row and column
  assign address = (MemAddrWidth'(step_q.row) << shape_q.column_mux_log2) |
      MemAddrWidth'(step_q.offset);

  always_comb begin
    for (int unsigned bit_index = 0; bit_index < MemDataWidth; bit_index++) begin
      column_parity[bit_index] = shape_q.column_mux_log2 == '0 ? bit_index[0] : step_q.offset[0];
    end
    unique case (step_q.background)
      BG_CHECKERBOARD: background_word = column_parity ^ {MemDataWidth{step_q.row[0]}};
      BG_ROW_STRIPE:   background_word = {MemDataWidth{step_q.row[0]}};
      BG_COLUMN:       background_word = column_parity;
      default:         background_word = '0;
    endcase
    data_word = (background_word ^ {MemDataWidth{step_q.op[0]}}) & shape_q.width_mask;
  end

  // request stage
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      request_q <= '0;
      check_q   <= '0;
    end else if (session_lane_stop) begin
      request_q <= '0;
      check_q   <= '0;
    end else begin
      request_q     <= '0;
      check_q.valid <= step_q.valid;
      check_q.read  <= step_q.valid && !step_q.op[1];
      check_q.last  <= step_q.valid && step_q.last;
      if (step_q.valid) begin
        check_q.background <= step_q.background;
        check_q.element    <= step_q.element;
        check_q.address    <= address;
        check_q.expected   <= data_word;
        if (step_q.op[1]) begin
          request_q.wr_en   <= 1'b1;
          request_q.wr_addr <= address;
          request_q.wr_data <= data_word;
        end else begin
          request_q.rd_en   <= 1'b1;
          request_q.rd_addr <= address;
        end
      end
    end
  end

  assign march_lane_shape   = shape_q;
  assign march_lane_memory  = memory_q;
  assign march_mem_req      = request_q;
  assign march_collar_check = check_q;

endmodule
