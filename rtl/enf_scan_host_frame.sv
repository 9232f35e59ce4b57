module enf_scan_host_frame
  import enf_pkg::*;
  import enf_scan_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // delivered words, the source field is not needed here
    /* verilator lint_off UNUSEDSIGNAL */
    input enf_ring_word_t router_scan_word,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic           router_scan_enabled,

    // configuration in force and mbist session
    input enf_cfg_t cfg_scan_config,
    input logic     cfg_scan_valid,
    input logic     mbist_scan_busy,

    // shifts received so far by the pattern in progress
    input logic [ShiftCountWidth-1:0] pattern_frame_expected,
    input logic [      SlotWidth-1:0] pattern_frame_expected_slot,

    // configuration of the stream packet in progress
    output enf_cfg_t                  frame_packet_config,
    output logic     [ChainCount-1:0] frame_chain_enable,
    output logic     [  LagWidth-1:0] frame_return_lag,

    // capture settings of the last capture packet taken
    output enf_cfg_capture_t frame_capture_settings,

    // words passing the router this cycle
    output logic                 frame_pass_prefix0,
    output logic                 frame_pass_prefix1,
    output logic                 frame_pass_data,
    output logic                 frame_pass_end,
    output logic [WordWidth-1:0] frame_ring_data,

    // position of the next shift-data word and of the one after it
    output enf_scan_cursor_t frame_cursor,
    output enf_scan_cursor_t frame_cursor_after,

    // the same words in the cycle they sit in the hop register
    output enf_scan_word_t frame_word,
    output logic           frame_cut,
    output logic           frame_ignored_header
);

  typedef enum logic [2:0] {
    PACKET_NONE,
    PACKET_STREAM,
    PACKET_CAPTURE,
    PACKET_IGNORED_STREAM,
    PACKET_IGNORED_CAPTURE
  } packet_e;

  // only the opcode is read
  /* verilator lint_off UNUSEDSIGNAL */
  enf_header_t                              in_header;
  enf_stream_prefix_t                       in_prefix;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                     in_header_valid;
  logic                                     in_payload_valid;
  logic                                     in_trailer_valid;

  packet_e                                  packet_d;
  packet_e                                  packet_q;
  logic                                     open_q;
  logic                                     ignored_prefix_q;
  logic                                     ignored_header;
  logic                                     cut;
  logic                                     stream_open;
  enf_scan_phase_e                          phase;

  enf_cfg_t                                 config_q;
  logic               [     ChainCount-1:0] chain_enable_q;
  logic               [       LagWidth-1:0] lag_q;
  logic               [ShiftCountWidth-1:0] limit_q;
  enf_cfg_capture_t                         capture_q;

  enf_scan_cursor_t                         cursor_q;
  enf_scan_cursor_t                         after_q;
  enf_scan_cursor_t                         first_assumed;
  enf_scan_cursor_t                         first_real;
  enf_scan_cursor_t                         cursor_d;
  enf_scan_cursor_t                         after_d;
  logic                                     cursor_update;

  enf_scan_word_t                           word_d;

  function automatic logic returning_at(input logic [ShiftCountWidth-1:0] shift,
                                        input logic [LagWidth-1:0] lag,
                                        input logic [ShiftCountWidth-1:0] limit);
    return shift >= ShiftCountWidth'(lag) && shift < limit;
  endfunction

  function automatic enf_scan_cursor_t first_cursor(
      input logic [ShiftCountWidth-1:0] shift, input logic [SlotWidth-1:0] slot,
      input logic [DivWidth-1:0] div, input logic [LagWidth-1:0] lag,
      input logic [ShiftCountWidth-1:0] limit);
    enf_scan_cursor_t cursor;
    cursor.phase     = PHASE_DATA;
    cursor.shift     = shift;
    cursor.slot      = slot;
    cursor.word      = '0;
    cursor.bit_pos   = '0;
    cursor.last      = div == DivWidth'(1);
    cursor.returning = returning_at(shift, lag, limit);
    return cursor;
  endfunction

  // the shift count saturates so that a runaway packet never wraps back under the chain length
  function automatic enf_scan_cursor_t advance(
      input enf_scan_cursor_t cursor, input logic [DivWidth-1:0] div,
      input logic [FieldWidthWidth-1:0] width, input logic [LagWidth-1:0] lag,
      input logic [ShiftCountWidth-1:0] limit);
    enf_scan_cursor_t next;
    logic [ShiftCountWidth-1:0] shift_next;
    logic [BitPosWidth-1:0] bit_pos_next;
    next = cursor;
    if (cursor.last) begin
      shift_next = cursor.shift + ShiftCountWidth'(cursor.shift != '1);
      next.shift = shift_next;
      next.slot      = (SlotWidth + 1)'(cursor.slot) + 1'b1 == (SlotWidth + 1)'(lag) ? '0 :
          cursor.slot + 1'b1;
      next.word = '0;
      next.bit_pos = '0;
      next.last = div == DivWidth'(1);
      next.returning = returning_at(shift_next, lag, limit);
    end else begin
      bit_pos_next = cursor.bit_pos + BitPosWidth'(width);
      next.word    = cursor.word + 1'b1;
      next.bit_pos = bit_pos_next >= BitPosEnd ? BitPosEnd : bit_pos_next;
      next.last    = cursor.word + DivWidth'(2) == div;
    end
    return next;
  endfunction

  // delivered word
  assign in_header = enf_header_t'(router_scan_word.data);
  assign in_prefix = enf_stream_prefix_t'(router_scan_word.data);
  assign in_header_valid = router_scan_word.valid && router_scan_word.kind == KIND_HEADER;
  assign in_payload_valid = router_scan_word.valid && router_scan_word.kind == KIND_PAYLOAD;
  assign in_trailer_valid = router_scan_word.valid && router_scan_word.kind == KIND_TRAILER;

  // packets the scan path takes
  always_comb begin
    packet_d = PACKET_NONE;
    if (in_header.opcode == OP_STREAM && cfg_scan_valid) begin
      packet_d = mbist_scan_busy ? PACKET_IGNORED_STREAM : PACKET_STREAM;
    end else if (in_header.opcode == OP_CAPTURE && cfg_scan_valid) begin
      packet_d = mbist_scan_busy ? PACKET_IGNORED_CAPTURE : PACKET_CAPTURE;
    end
  end

  // a node that becomes unavailable stops delivering, which cuts the packet
  assign cut = open_q && !router_scan_enabled;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      packet_q <= PACKET_NONE;
      open_q   <= 1'b0;
    end else if (in_header_valid) begin
      packet_q <= packet_d;
      open_q   <= packet_d != PACKET_NONE;
    end else if (in_trailer_valid || cut) begin
      packet_q <= PACKET_NONE;
      open_q   <= 1'b0;
    end
  end

  // the prefix of an ignored stream still names the patterns it would have touched
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ignored_prefix_q <= 1'b0;
    end else if (in_header_valid) begin
      ignored_prefix_q <= packet_d == PACKET_IGNORED_STREAM;
    end else if (in_payload_valid || in_trailer_valid || cut) begin
      ignored_prefix_q <= 1'b0;
    end
  end

  assign ignored_header = in_header_valid &&
      (packet_d == PACKET_IGNORED_STREAM || packet_d == PACKET_IGNORED_CAPTURE);

  assign stream_open = packet_q == PACKET_STREAM;
  assign phase = stream_open ? cursor_q.phase : PHASE_IDLE;

  // configuration of the stream packet, taken with its header
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      config_q       <= '0;
      chain_enable_q <= '0;
      lag_q          <= LagWidth'(1);
      limit_q        <= '0;
    end else if (in_header_valid && packet_d == PACKET_STREAM) begin
      config_q <= cfg_scan_config;
      chain_enable_q <= chain_mask(cfg_scan_config.chain.chain_count);
      lag_q <= return_lag(cfg_scan_config.chain.div);
      limit_q <= ShiftCountWidth'(cfg_scan_config.chain.chain_length) + ShiftCountWidth'(return_lag(
          cfg_scan_config.chain.div
      ));
    end
  end

  // Capture settings are taken with the header, because a commit can reach the node between the
  // header and the trailer. The group mask is not kept.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      capture_q <= '0;
    end else if (in_header_valid && packet_d == PACKET_CAPTURE) begin
      capture_q <= '{
          groups: '0,
          pulse_spacing: cfg_scan_config.capture.pulse_spacing,
          pulse_count: cfg_scan_config.capture.pulse_count,
          se_settle: cfg_scan_config.capture.se_settle
      };
    end
  end

  // payload words of a stream packet
  assign frame_pass_prefix0 = in_payload_valid && phase == PHASE_PREFIX0;
  assign frame_pass_prefix1 = in_payload_valid && phase == PHASE_PREFIX1;
  assign frame_pass_data = in_payload_valid && phase == PHASE_DATA;
  assign frame_pass_end = (in_trailer_valid || cut) && stream_open;
  assign frame_ring_data = router_scan_word.data;

  // the first data word of a segment in sequence starts where the pattern stopped
  always_comb begin
    first_assumed = first_cursor(
      in_prefix.first_segment ? '0 : pattern_frame_expected,
      in_prefix.first_segment ? '0 : pattern_frame_expected_slot,
      config_q.chain.div,
      lag_q,
      limit_q
    );
    first_real = first_cursor(
      ShiftCountWidth'(router_scan_word.data[ShiftWidth-1:0]),
      after_q.slot,
      config_q.chain.div,
      lag_q,
      limit_q
    );
  end

  always_comb begin
    cursor_d = cursor_q;
    after_d = after_q;
    cursor_update = 1'b1;
    if (in_header_valid) begin
      cursor_d.phase = packet_d == PACKET_STREAM ? PHASE_PREFIX0 : PHASE_IDLE;
    end else if (frame_pass_end) begin
      cursor_d.phase = PHASE_IDLE;
    end else if (frame_pass_prefix0) begin
      cursor_d.phase = PHASE_PREFIX1;
      after_d = first_assumed;
    end else if (frame_pass_prefix1) begin
      cursor_d = first_real;
      after_d  = advance(first_real, config_q.chain.div, config_q.slice.width, lag_q, limit_q);
    end else if (frame_pass_data) begin
      cursor_d = after_q;
      after_d  = advance(after_q, config_q.chain.div, config_q.slice.width, lag_q, limit_q);
    end else begin
      cursor_update = 1'b0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cursor_q <= '0;
      after_q  <= '0;
    end else if (cursor_update) begin
      cursor_q <= cursor_d;
      after_q  <= after_d;
    end
  end

  // words in the hop-register cycle
  always_comb begin
    word_d            = '0;
    word_d.data       = router_scan_word.data;
    word_d.trailer_ok = router_scan_word.trailer_ok;
    word_d.cursor     = cursor_q;
    if (in_header_valid && packet_d == PACKET_STREAM) begin
      word_d.kind = SCAN_WORD_STREAM_HEADER;
    end else if (in_payload_valid && ignored_prefix_q) begin
      word_d.kind    = SCAN_WORD_PREFIX0;
      word_d.ignored = 1'b1;
    end else if (frame_pass_prefix0) begin
      word_d.kind = SCAN_WORD_PREFIX0;
    end else if (frame_pass_prefix1) begin
      word_d.kind = SCAN_WORD_PREFIX1;
    end else if (frame_pass_data) begin
      word_d.kind = SCAN_WORD_DATA;
    end else if (in_trailer_valid && stream_open) begin
      word_d.kind = SCAN_WORD_STREAM_TRAILER;
    end else if (in_trailer_valid && packet_q == PACKET_CAPTURE) begin
      word_d.kind = SCAN_WORD_CAPTURE_TRAILER;
    end else if (in_trailer_valid && packet_q == PACKET_IGNORED_CAPTURE) begin
      word_d.kind    = SCAN_WORD_CAPTURE_TRAILER;
      word_d.ignored = 1'b1;
    end
    word_d.valid = word_d.kind != SCAN_WORD_NONE;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frame_word           <= '0;
      frame_cut            <= 1'b0;
      frame_ignored_header <= 1'b0;
    end else begin
      frame_word           <= word_d;
      frame_cut            <= cut && stream_open;
      frame_ignored_header <= ignored_header;
    end
  end

  assign frame_packet_config    = config_q;
  assign frame_chain_enable     = chain_enable_q;
  assign frame_return_lag       = lag_q;
  assign frame_capture_settings = capture_q;
  assign frame_cursor           = cursor_q;
  assign frame_cursor_after     = after_q;

endmodule
