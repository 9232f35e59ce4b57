module enf_scan_host_pattern
  import enf_pkg::*;
  import enf_scan_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic clear_results,

    // prefix words passing the router
    input logic                 frame_pass_prefix0,
    input logic                 frame_pass_prefix1,
    input logic [WordWidth-1:0] frame_ring_data,

    // words in the hop-register cycle
    input enf_scan_word_t frame_word,
    input logic           frame_cut,

    // header of a packet that an mbist session makes the node ignore
    input logic frame_ignored_header,

    // configuration of the stream packet in progress
    input logic [ShiftWidth-1:0] frame_chain_length,
    input logic [  LagWidth-1:0] frame_return_lag,

    // capture sequence
    input logic capture_pattern_done,
    input logic capture_pattern_overrun,

    // sequence check of the segment whose second prefix word passes now
    output logic                       pattern_in_sequence,
    output logic                       pattern_restart,
    output logic [ShiftCountWidth-1:0] pattern_expected,
    output logic [      SlotWidth-1:0] pattern_expected_slot,

    // segment in progress
    output logic                      pattern_segment,
    output logic                      pattern_observed,
    output logic                      pattern_poisoned,
    output logic [PatternIdWidth-1:0] pattern_unload_index,

    // verdicts and pattern starts, one cycle after the word that decides them
    output enf_scan_verdict_t pattern_verdict,
    output logic              pattern_open,

    // held pattern and flags
    output logic [PatternIdWidth-1:0] pattern_held_index,
    output logic                      pattern_held_valid,
    output logic                      pattern_stream_error,
    output logic                      pattern_capture_overrun,

    // a pattern awaits further segments or a capture sequence has not ended
    output logic pattern_busy,

    // pattern lists
    output logic [PatternListDepth-1:0][PatternIdWidth-1:0] pattern_invalid_list,
    output logic [  ListCountWidth-1:0]                     pattern_invalid_count,
    output logic [PatternListDepth-1:0][PatternIdWidth-1:0] pattern_unobserved_list,
    output logic [  ListCountWidth-1:0]                     pattern_unobserved_count
);

  localparam int unsigned InvalidAppends = 2;

  enf_stream_prefix_t                                             prefix_q;
  enf_stream_prefix_t                                             current_q;
  enf_stream_prefix_t                                             word_prefix;
  logic               [       ShiftWidth-1:0]                     start_shift;
  logic                                                           same_pattern;
  logic                                                           in_sequence_q;

  logic                                                           active_q;
  logic               [  ShiftCountWidth-1:0]                     expected_q;
  logic               [        SlotWidth-1:0]                     expected_slot_q;
  logic                                                           segment_q;
  logic                                                           orphan_q;
  enf_scan_failure_t                                              failed_q;
  logic                                                           failed_known_q;
  logic                                                           observed_q;
  logic                                                           poisoned_q;

  logic                                                           word_prefix0;
  logic                                                           word_prefix1;
  logic                                                           word_data;
  logic                                                           word_trailer;
  logic                                                           capture_accept;

  logic                                                           fail_active;
  logic                                                           fail_orphan;
  logic                                                           sequence_error;
  logic                                                           commit;
  logic                                                           open;
  logic                                                           segment_start;
  logic                                                           segment_end;
  logic                                                           orphan_start;
  logic                                                           orphan_end;
  enf_scan_failure_t                                              failure_current;
  enf_scan_failure_t                                              failure_prefix;
  enf_scan_failure_t                                              failure;

  logic               [   PatternIdWidth-1:0]                     held_index_q;
  logic                                                           held_valid_q;
  logic                                                           loaded_q;
  logic               [CaptureCountWidth-1:0]                     live_q;
  logic               [CaptureCountWidth-1:0]                     outstanding_q;
  logic               [   PatternIdWidth-1:0]                     held_index_d;
  logic                                                           held_valid_d;
  logic                                                           loaded_d;
  logic               [CaptureCountWidth-1:0]                     live_d;
  logic               [CaptureCountWidth-1:0]                     outstanding_d;
  logic                                                           effective_held_valid;
  logic                                                           effective_loaded;
  logic                                                           observed_d;

  enf_scan_verdict_t                                              verdict_q;
  logic                                                           open_q;
  logic                                                           stream_error_q;
  logic                                                           capture_overrun_q;

  logic               [   InvalidAppends-1:0]                     invalid_valid;
  logic               [   InvalidAppends-1:0][PatternIdWidth-1:0] invalid_index;

  // sequence check, made while the second prefix word passes the router
  assign start_shift = frame_ring_data[ShiftWidth-1:0];
  assign same_pattern = prefix_q.load_index == current_q.load_index &&
      prefix_q.unload_index == current_q.unload_index &&
      prefix_q.load_valid == current_q.load_valid &&
      prefix_q.unload_valid == current_q.unload_valid;

  always_comb begin
    if (prefix_q.first_segment) begin
      pattern_in_sequence = frame_pass_prefix1 && start_shift == '0;
    end else begin
      pattern_in_sequence = frame_pass_prefix1 && active_q && same_pattern &&
          ShiftCountWidth'(start_shift) == expected_q;
    end
  end

  assign pattern_restart = pattern_in_sequence && prefix_q.first_segment;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prefix_q <= '0;
    end else if (frame_pass_prefix0) begin
      prefix_q <= enf_stream_prefix_t'(frame_ring_data);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_sequence_q <= 1'b0;
    end else if (frame_pass_prefix1) begin
      in_sequence_q <= pattern_in_sequence;
    end
  end

  // words in the hop-register cycle
  assign word_prefix = enf_stream_prefix_t'(frame_word.data);
  assign word_prefix0 = frame_word.valid && frame_word.kind == SCAN_WORD_PREFIX0 &&
      frame_word.ignored;
  assign word_prefix1 = frame_word.valid && frame_word.kind == SCAN_WORD_PREFIX1;
  assign word_data = frame_word.valid && frame_word.kind == SCAN_WORD_DATA;
  assign word_trailer = frame_word.valid && frame_word.kind == SCAN_WORD_STREAM_TRAILER;
  assign capture_accept = frame_word.valid && frame_word.kind == SCAN_WORD_CAPTURE_TRAILER &&
      frame_word.trailer_ok && !frame_word.ignored;

  // patterns named by a prefix, without its segment flags
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic enf_scan_failure_t named(input enf_stream_prefix_t prefix);
    enf_scan_failure_t result;
    result.load_valid   = prefix.load_valid;
    result.load_index   = prefix.load_index;
    result.unload_valid = prefix.unload_valid;
    result.unload_index = prefix.unload_index;
    return result;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  assign failure_current = named(current_q);
  assign failure_prefix  = named(prefix_q);

  // pattern events
  always_comb begin
    fail_active    = 1'b0;
    fail_orphan    = 1'b0;
    sequence_error = 1'b0;
    commit         = 1'b0;
    open           = 1'b0;
    segment_start  = 1'b0;
    segment_end    = 1'b0;
    orphan_start   = 1'b0;
    orphan_end     = 1'b0;

    if (word_prefix1) begin
      fail_active = active_q && (prefix_q.first_segment || !in_sequence_q);
      if (in_sequence_q) begin
        open = prefix_q.first_segment;
        segment_start = 1'b1;
      end else begin
        orphan_start = 1'b1;
      end
      sequence_error = !in_sequence_q || (prefix_q.first_segment && active_q);
    end

    // a segment out of sequence lists its own pattern however it ends, unless it continues the
    // pattern that failed last
    if ((word_trailer || frame_cut) && orphan_q) begin
      orphan_end  = 1'b1;
      fail_orphan = prefix_q.first_segment || !(failed_known_q && failed_q == failure_prefix);
    end

    if (word_trailer && segment_q) begin
      segment_end = 1'b1;
      if (!frame_word.trailer_ok || poisoned_q) begin
        fail_active = 1'b1;
      end else if (prefix_q.last_segment) begin
        if (expected_q >= ShiftCountWidth'(frame_chain_length)) begin
          commit = 1'b1;
        end else begin
          fail_active = 1'b1;
          sequence_error = 1'b1;
        end
      end
    end

    if (capture_accept && active_q) begin
      fail_active = 1'b1;
      sequence_error = 1'b1;
    end

    if (frame_cut && segment_q) begin
      segment_end = 1'b1;
      fail_active = 1'b1;
    end
  end

  // the events above never name two patterns in one cycle
  always_comb begin
    if (fail_active) begin
      failure = failure_current;
    end else if (fail_orphan) begin
      failure = failure_prefix;
    end else if (word_prefix0) begin
      failure = named(word_prefix);
    end else begin
      failure = '0;
    end
  end

  // the pattern that failed last
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      failed_q       <= '0;
      failed_known_q <= 1'b0;
    end else if (fail_active || fail_orphan) begin
      failed_q       <= failure;
      failed_known_q <= 1'b1;
    end
  end

  // pattern in progress
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q  <= 1'b0;
      current_q <= '0;
    end else if (open) begin
      active_q  <= 1'b1;
      current_q <= prefix_q;
    end else if (fail_active || commit) begin
      active_q <= 1'b0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      expected_q      <= '0;
      expected_slot_q <= '0;
    end else if (open) begin
      expected_q      <= '0;
      expected_slot_q <= '0;
    end else if (word_data && segment_q && frame_word.cursor.last) begin
      expected_q <= frame_word.cursor.shift + ShiftCountWidth'(frame_word.cursor.shift != '1);
      expected_slot_q <= (SlotWidth + 1)'(frame_word.cursor.slot) + 1'b1 ==
          (SlotWidth + 1)'(frame_return_lag) ? '0 : frame_word.cursor.slot + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      orphan_q <= 1'b0;
    end else if (orphan_start) begin
      orphan_q <= 1'b1;
    end else if (orphan_end || frame_cut ||
                 (frame_word.valid && frame_word.kind == SCAN_WORD_STREAM_HEADER)) begin
      orphan_q <= 1'b0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      segment_q <= 1'b0;
    end else if (segment_start) begin
      segment_q <= 1'b1;
    end else if (segment_end || (frame_word.valid && frame_word.kind == SCAN_WORD_STREAM_HEADER))
    begin
      segment_q <= 1'b0;
    end
  end

  // an overrun spoils the rest of its packet
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      poisoned_q <= 1'b0;
    end else if (frame_word.valid && frame_word.kind == SCAN_WORD_STREAM_HEADER) begin
      poisoned_q <= 1'b0;
    end else if (capture_pattern_overrun) begin
      poisoned_q <= 1'b1;
    end
  end

  // held pattern, with the effects of capture sequences taken in packet order
  always_comb begin
    held_index_d = held_index_q;
    held_valid_d = held_valid_q;
    loaded_d = loaded_q;
    live_d = live_q;
    outstanding_d = outstanding_q;
    observed_d = observed_q;
    effective_held_valid = 1'b0;
    effective_loaded = 1'b0;

    if (capture_pattern_done) begin
      if (live_d == outstanding_d && live_d != '0) begin
        held_valid_d = loaded_d;
        loaded_d = 1'b0;
        live_d = live_d - 1'b1;
      end
      if (outstanding_d != '0) begin
        outstanding_d = outstanding_d - 1'b1;
      end
    end

    if (capture_accept) begin
      live_d = live_d + 1'b1;
      outstanding_d = outstanding_d + 1'b1;
    end

    if (fail_active || fail_orphan || sequence_error) begin
      held_valid_d = 1'b0;
      loaded_d = 1'b0;
    end

    // a sequence that has not finished yet counts as done for the decision
    if (open) begin
      if (live_d == '0) begin
        effective_held_valid = held_valid_d;
        effective_loaded = loaded_d;
      end else if (live_d == CaptureCountWidth'(1)) begin
        effective_held_valid = loaded_d;
      end
      observed_d = prefix_q.unload_valid && effective_held_valid &&
          held_index_d == prefix_q.unload_index;
      held_valid_d = 1'b0;
      loaded_d = effective_loaded;
      live_d = '0;
    end

    if (commit && current_q.load_valid) begin
      held_index_d = current_q.load_index;
      loaded_d = 1'b1;
    end

    if (capture_pattern_overrun) begin
      held_valid_d = 1'b0;
      loaded_d = 1'b0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_index_q  <= '0;
      held_valid_q  <= 1'b0;
      loaded_q      <= 1'b0;
      live_q        <= '0;
      outstanding_q <= '0;
      observed_q    <= 1'b0;
    end else begin
      held_index_q  <= held_index_d;
      held_valid_q  <= held_valid_d;
      loaded_q      <= loaded_d;
      live_q        <= live_d;
      outstanding_q <= outstanding_d;
      observed_q    <= observed_d;
    end
  end

  // verdicts and pattern starts
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      verdict_q <= '0;
      open_q    <= 1'b0;
    end else begin
      verdict_q.valid <= fail_active || commit;
      verdict_q.good  <= commit;
      open_q          <= open;
    end
  end

  // flags that stay until the results are cleared
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stream_error_q    <= 1'b0;
      capture_overrun_q <= 1'b0;
    end else if (clear_results) begin
      stream_error_q    <= 1'b0;
      capture_overrun_q <= 1'b0;
    end else begin
      // an ignored packet is reported at its header, whatever its trailer
      if (sequence_error || frame_ignored_header) begin
        stream_error_q <= 1'b1;
      end
      if (capture_pattern_overrun) begin
        capture_overrun_q <= 1'b1;
      end
    end
  end

  // lists, the load index first
  always_comb begin
    invalid_valid = {
      failure.unload_valid && (fail_active || fail_orphan || word_prefix0),
      failure.load_valid && (fail_active || fail_orphan || word_prefix0)
    };
    invalid_index = {failure.unload_index, failure.load_index};
  end

  enf_scan_host_list #(
      .APPENDS(InvalidAppends)
  ) u_invalid_list (
      .clk         (clk),
      .rst_n       (rst_n),
      .clear       (clear_results),
      .append_valid(invalid_valid),
      .append_index(invalid_index),
      .list_entries(pattern_invalid_list),
      .list_count  (pattern_invalid_count)
  );

  enf_scan_host_list #(
      .APPENDS(1)
  ) u_unobserved_list (
      .clk         (clk),
      .rst_n       (rst_n),
      .clear       (clear_results),
      .append_valid(open && prefix_q.unload_valid && !observed_d),
      .append_index(prefix_q.unload_index),
      .list_entries(pattern_unobserved_list),
      .list_count  (pattern_unobserved_count)
  );

  assign pattern_expected        = expected_q;
  assign pattern_expected_slot   = expected_slot_q;
  assign pattern_segment         = segment_q;
  assign pattern_observed        = observed_q;
  assign pattern_poisoned        = poisoned_q;
  assign pattern_unload_index    = current_q.unload_index;
  assign pattern_verdict         = verdict_q;
  assign pattern_open            = open_q;
  assign pattern_held_index      = held_index_q;
  assign pattern_held_valid      = held_valid_q;
  assign pattern_stream_error    = stream_error_q;
  assign pattern_capture_overrun = capture_overrun_q;
  assign pattern_busy            = active_q || outstanding_q != '0;

endmodule
