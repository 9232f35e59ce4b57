module enf_scan_host_checker
  import enf_pkg::*;
  import enf_scan_pkg::*;
(
    input logic                                   clk,
    input logic                                   rst_n,
    /* verilator lint_off UNUSEDSIGNAL */
    input enf_cfg_t                               frame_packet_config,
    input enf_scan_word_t                         frame_word,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                                   frame_pass_prefix0,
    input logic                                   frame_pass_prefix1,
    input logic                                   pattern_segment,
    input logic                                   pattern_poisoned,
    input enf_scan_verdict_t                      pattern_verdict,
    input logic              [     WordWidth-1:0] scan_router_return_mask,
    input logic              [     WordWidth-1:0] scan_router_return_data,
    input logic                                   pattern_in_sequence,
    input logic              [ListCountWidth-1:0] pattern_unobserved_count,
    input logic                                   results_pending
);

  // properties sample the reset synchronously, the design resets asynchronously
  /* verilator lint_off SYNCASYNCNET */

  logic                 reset_seen;
  logic [WordWidth-1:0] return_field;
  logic [ DivWidth-1:0] words_q;
  logic                 word_data;
  logic                 word_prefix1;
  logic                 bad_trailer_q;

  enf_first_reset_monitor u_first_reset_monitor (
      .clk       (clk),
      .rst_n     (rst_n),
      .reset_seen(reset_seen)
  );

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n || !reset_seen);

  // return field of the packet configuration, bit by bit
  always_comb begin
    return_field = '0;
    for (int unsigned bit_index = 0; bit_index < WordWidth; bit_index++) begin
      return_field[bit_index] = bit_index >= 32'(frame_packet_config.slice.ret_offset) &&
          bit_index < 32'(frame_packet_config.slice.ret_offset) +
          32'(frame_packet_config.slice.width);
    end
  end

  // a node writes only its return field, and only in return mode
  a_return_in_field :
  assert property ((scan_router_return_mask & ~return_field) == '0);

  a_return_data_masked :
  assert property ((scan_router_return_data & ~scan_router_return_mask) == '0);

  a_return_mode_only :
  assert property (scan_router_return_mask != '0 |-> frame_packet_config.slice.mode == SCAN_RETURN);

  a_return_prefix_untouched :
  assert property (frame_pass_prefix0 || frame_pass_prefix1 |-> scan_router_return_mask == '0);

  // exactly one shift completes for every div shift-data words of a segment
  assign word_data = frame_word.valid && frame_word.kind == SCAN_WORD_DATA;
  assign word_prefix1 = frame_word.valid && frame_word.kind == SCAN_WORD_PREFIX1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      words_q <= '0;
    end else if (word_prefix1) begin
      words_q <= '0;
    end else if (word_data) begin
      words_q <= frame_word.cursor.last ? '0 : words_q + 1'b1;
    end
  end

  a_one_shift_per_div :
  assert property (word_data |->
      frame_word.cursor.last == (32'(words_q) + 1 == 32'(frame_packet_config.chain.div)));

  a_word_in_shift :
  assert property (word_data |-> frame_word.cursor.word == words_q);

  // a bad trailer or an overrun never commits its pattern
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bad_trailer_q <= 1'b0;
    end else begin
      bad_trailer_q <= frame_word.valid && frame_word.kind == SCAN_WORD_STREAM_TRAILER &&
          pattern_segment && (!frame_word.trailer_ok || pattern_poisoned);
    end
  end

  a_bad_trailer_fails :
  assert property (bad_trailer_q |-> pattern_verdict.valid && !pattern_verdict.good);

  c_bad_trailer :
  cover property (bad_trailer_q);

  c_width8_div8 :
  cover property (word_data && frame_word.cursor.last && frame_packet_config.slice.width == 8 &&
      frame_packet_config.chain.div == 8);

  c_shift_of_several_words :
  cover property (word_data && frame_word.cursor.last && words_q != '0);

  c_segment_out_of_sequence :
  cover property (frame_pass_prefix1 && !pattern_in_sequence);

  c_unobserved :
  cover property (pattern_unobserved_count != '0 && $past(pattern_unobserved_count) == '0);

  c_results_pending :
  cover property (results_pending);

  /* verilator lint_on SYNCASYNCNET */

endmodule

bind enf_scan_host enf_scan_host_checker u_enf_scan_host_checker (
    .clk                     (clk),
    .rst_n                   (rst_n),
    .frame_packet_config     (frame_packet_config),
    .frame_word              (frame_word),
    .frame_pass_prefix0      (frame_pass_prefix0),
    .frame_pass_prefix1      (frame_pass_prefix1),
    .pattern_segment         (pattern_segment),
    .pattern_poisoned        (pattern_poisoned),
    .pattern_verdict         (pattern_verdict),
    .scan_router_return_mask (scan_router_return_mask),
    .scan_router_return_data (scan_router_return_data),
    .pattern_in_sequence     (pattern_in_sequence),
    .pattern_unobserved_count(pattern_unobserved_count),
    .results_pending         (flags_d.results_pending)
);
