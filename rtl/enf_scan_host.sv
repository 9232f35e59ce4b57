module enf_scan_host
  import enf_pkg::*;
  import enf_scan_pkg::*;
#(
    parameter bit ENABLE_COMPARE = 1'b1
) (
    input logic clk,
    input logic rst_n,

    // delivered words and availability
    input enf_ring_word_t router_scan_word,
    input logic           router_scan_enabled,

    // configuration in force, of which the slice word is not read, and the one a header in this
    // cycle meets
    /* verilator lint_off UNUSEDSIGNAL */
    input enf_cfg_t cfg_scan_config,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic     cfg_scan_valid,
    input enf_cfg_t cfg_scan_header_config,
    input logic     cfg_scan_header_valid,

    // mbist session and clear of the results
    input  logic mbist_scan_busy,
    input  logic repair_scan_clear,
    output logic scan_mbist_busy,

    // return field of the next payload word
    output logic [WordWidth-1:0] scan_router_return_mask,
    output logic [WordWidth-1:0] scan_router_return_data,

    // chains and clock gate
    output logic [ChainCount-1:0] scan_si,
    input  logic [ChainCount-1:0] scan_so,
    output logic                  scan_en,
    output logic                  cg_en,

    // status
    output logic                [PatternIdWidth-1:0] scan_status_held_pattern,
    output logic                                     scan_status_held_valid,
    output enf_scan_flags_t                          scan_status_flags,
    output enf_scan_results_t                        scan_status_results,
    output enf_scan_log_entry_t [  ScanLogDepth-1:0] scan_status_log
);

  enf_cfg_t                                                       frame_packet_config;
  logic                [      ChainCount-1:0]                     frame_chain_enable;
  logic                [        LagWidth-1:0]                     frame_return_lag;
  enf_cfg_capture_t                                               frame_capture_settings;
  logic                                                           frame_pass_prefix0;
  logic                                                           frame_pass_prefix1;
  logic                                                           frame_pass_data;
  logic                                                           frame_pass_end;
  logic                [       WordWidth-1:0]                     frame_ring_data;
  enf_scan_cursor_t                                               frame_cursor;
  enf_scan_cursor_t                                               frame_cursor_after;
  enf_scan_word_t                                                 frame_word;
  logic                                                           frame_cut;
  logic                                                           frame_ignored_header;

  logic                                                           pattern_in_sequence;
  logic                                                           pattern_restart;
  logic                [ ShiftCountWidth-1:0]                     pattern_expected;
  logic                [       SlotWidth-1:0]                     pattern_expected_slot;
  logic                                                           pattern_segment;
  logic                                                           pattern_observed;
  logic                                                           pattern_poisoned;
  logic                [  PatternIdWidth-1:0]                     pattern_unload_index;
  enf_scan_verdict_t                                              pattern_verdict;
  // read only by the comparator and fail log, which a build without compare leaves out
  /* verilator lint_off UNUSEDSIGNAL */
  logic                                                           pattern_open;
  logic                [      ChainCount-1:0]                     shift_issue_expected;
  logic                [      ChainCount-1:0]                     shift_issue_mask;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                                           pattern_stream_error;
  logic                                                           pattern_capture_overrun;
  logic                [PatternListDepth-1:0][PatternIdWidth-1:0] pattern_invalid_list;
  logic                [  ListCountWidth-1:0]                     pattern_invalid_count;
  logic                [PatternListDepth-1:0][PatternIdWidth-1:0] pattern_unobserved_list;
  logic                [  ListCountWidth-1:0]                     pattern_unobserved_count;

  logic                                                           capture_shift_issue;
  logic                                                           capture_shift_hold;
  logic                                                           capture_shift_held;
  logic                                                           capture_overrun;
  logic                                                           capture_done;
  logic                                                           capture_return_stale;

  logic                                                           shift_capture_complete;
  logic                                                           shift_issue_valid;
  enf_scan_item_t                                                 shift_issue_item;
  logic                                                           shift_compare_busy;
  logic                                                           return_generation;

  logic                [      ChainCount-1:0]                     compare_sticky;
  logic                                                           compare_busy;
  enf_scan_log_entry_t [    ScanLogDepth-1:0]                     log_entries;
  logic                [   LogCountWidth-1:0]                     log_count;
  logic                [   OverflowWidth-1:0]                     log_overflow;
  logic                                                           log_busy;
  enf_scan_flags_t                                                flags_d;
  enf_scan_flags_t                                                flags_q;

  // framing and word positions
  enf_scan_host_frame u_frame (
      .clk                        (clk),
      .rst_n                      (rst_n),
      .router_scan_word           (router_scan_word),
      .router_scan_enabled        (router_scan_enabled),
      .cfg_scan_config            (cfg_scan_header_config),
      .cfg_scan_valid             (cfg_scan_header_valid),
      .mbist_scan_busy            (mbist_scan_busy),
      .pattern_frame_expected     (pattern_expected),
      .pattern_frame_expected_slot(pattern_expected_slot),
      .frame_packet_config        (frame_packet_config),
      .frame_chain_enable         (frame_chain_enable),
      .frame_return_lag           (frame_return_lag),
      .frame_capture_settings     (frame_capture_settings),
      .frame_pass_prefix0         (frame_pass_prefix0),
      .frame_pass_prefix1         (frame_pass_prefix1),
      .frame_pass_data            (frame_pass_data),
      .frame_pass_end             (frame_pass_end),
      .frame_ring_data            (frame_ring_data),
      .frame_cursor               (frame_cursor),
      .frame_cursor_after         (frame_cursor_after),
      .frame_word                 (frame_word),
      .frame_cut                  (frame_cut),
      .frame_ignored_header       (frame_ignored_header)
  );

  // segments, verdicts, held pattern and lists
  enf_scan_host_pattern u_pattern (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .clear_results           (repair_scan_clear),
      .frame_pass_prefix0      (frame_pass_prefix0),
      .frame_pass_prefix1      (frame_pass_prefix1),
      .frame_ring_data         (frame_ring_data),
      .frame_word              (frame_word),
      .frame_cut               (frame_cut),
      .frame_ignored_header    (frame_ignored_header),
      .frame_chain_length      (frame_packet_config.chain.chain_length),
      .frame_return_lag        (frame_return_lag),
      .capture_pattern_done    (capture_done),
      .capture_pattern_overrun (capture_overrun),
      .pattern_in_sequence     (pattern_in_sequence),
      .pattern_restart         (pattern_restart),
      .pattern_expected        (pattern_expected),
      .pattern_expected_slot   (pattern_expected_slot),
      .pattern_segment         (pattern_segment),
      .pattern_observed        (pattern_observed),
      .pattern_poisoned        (pattern_poisoned),
      .pattern_unload_index    (pattern_unload_index),
      .pattern_verdict         (pattern_verdict),
      .pattern_open            (pattern_open),
      .pattern_held_index      (scan_status_held_pattern),
      .pattern_held_valid      (scan_status_held_valid),
      .pattern_stream_error    (pattern_stream_error),
      .pattern_capture_overrun (pattern_capture_overrun),
      .pattern_busy            (scan_mbist_busy),
      .pattern_invalid_list    (pattern_invalid_list),
      .pattern_invalid_count   (pattern_invalid_count),
      .pattern_unobserved_list (pattern_unobserved_list),
      .pattern_unobserved_count(pattern_unobserved_count)
  );

  // capture sequence and the shift slot
  enf_capture_ctrl u_capture (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .frame_capture_settings(frame_capture_settings),
      .cfg_capture_valid     (cfg_scan_valid),
      .frame_word            (frame_word),
      .shift_capture_complete(shift_capture_complete),
      .capture_shift_issue   (capture_shift_issue),
      .capture_shift_hold    (capture_shift_hold),
      .capture_shift_held    (capture_shift_held),
      .capture_overrun       (capture_overrun),
      .capture_done          (capture_done),
      .capture_return_stale  (capture_return_stale),
      .scan_en               (scan_en),
      .cg_en                 (cg_en)
  );

  // per-shift vectors and chain inputs
  enf_scan_host_shift u_shift (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .cfg_shift_chain_count (cfg_scan_config.chain.chain_count),
      .cfg_shift_valid       (cfg_scan_valid),
      .frame_word            (frame_word),
      .frame_packet_config   (frame_packet_config),
      .frame_chain_enable    (frame_chain_enable),
      .pattern_segment       (pattern_segment),
      .pattern_observed      (pattern_observed),
      .pattern_poisoned      (pattern_poisoned),
      .pattern_unload_index  (pattern_unload_index),
      .pattern_verdict       (pattern_verdict),
      .return_generation     (return_generation),
      .capture_overrun       (capture_overrun),
      .capture_shift_issue   (capture_shift_issue),
      .capture_shift_hold    (capture_shift_hold),
      .capture_shift_held    (capture_shift_held),
      .shift_capture_complete(shift_capture_complete),
      .scan_si               (scan_si),
      .shift_issue_valid     (shift_issue_valid),
      .shift_issue_expected  (shift_issue_expected),
      .shift_issue_mask      (shift_issue_mask),
      .shift_issue_item      (shift_issue_item),
      .shift_compare_busy    (shift_compare_busy)
  );

  // return serializer
  enf_scan_host_return u_return (
      .clk                 (clk),
      .rst_n               (rst_n),
      .scan_so             (scan_so),
      .frame_packet_config (frame_packet_config),
      .frame_chain_enable  (frame_chain_enable),
      .frame_return_lag    (frame_return_lag),
      .frame_pass_prefix1  (frame_pass_prefix1),
      .frame_pass_data     (frame_pass_data),
      .frame_pass_end      (frame_pass_end),
      .frame_cursor        (frame_cursor),
      .frame_cursor_after  (frame_cursor_after),
      .pattern_in_sequence (pattern_in_sequence),
      .pattern_restart     (pattern_restart),
      .capture_overrun     (capture_overrun),
      .pattern_poisoned    (pattern_poisoned),
      .capture_return_stale(capture_return_stale),
      .shift_issue_valid   (shift_issue_valid),
      .shift_issue_item    (shift_issue_item),
      .return_mask         (scan_router_return_mask),
      .return_data         (scan_router_return_data),
      .return_generation   (return_generation)
  );

  // comparator and fail log, left out of a build without compare
  if (ENABLE_COMPARE) begin : g_compare

    logic                                 compare_fail_valid;
    logic            [    ChainCount-1:0] compare_fail_chains;
    logic            [    ShiftWidth-1:0] compare_fail_shift;
    logic            [PatternIdWidth-1:0] compare_fail_pattern;
    enf_scan_state_t                      compare_fail_state;

    enf_response_compare u_compare (
        .clk                 (clk),
        .rst_n               (rst_n),
        .clear_results       (repair_scan_clear),
        .scan_so             (scan_so),
        .shift_issue_valid   (shift_issue_valid),
        .shift_issue_expected(shift_issue_expected),
        .shift_issue_mask    (shift_issue_mask),
        .shift_issue_item    (shift_issue_item),
        .pattern_verdict     (pattern_verdict),
        .compare_fail_valid  (compare_fail_valid),
        .compare_fail_chains (compare_fail_chains),
        .compare_fail_shift  (compare_fail_shift),
        .compare_fail_pattern(compare_fail_pattern),
        .compare_fail_state  (compare_fail_state),
        .compare_sticky      (compare_sticky),
        .compare_busy        (compare_busy)
    );

    enf_fail_log u_fail_log (
        .clk                 (clk),
        .rst_n               (rst_n),
        .clear_results       (repair_scan_clear),
        .compare_fail_valid  (compare_fail_valid),
        .compare_fail_chains (compare_fail_chains),
        .compare_fail_shift  (compare_fail_shift),
        .compare_fail_pattern(compare_fail_pattern),
        .compare_fail_state  (compare_fail_state),
        .pattern_verdict     (pattern_verdict),
        .pattern_open        (pattern_open),
        .log_entries         (log_entries),
        .log_count           (log_count),
        .log_overflow        (log_overflow),
        .log_busy            (log_busy)
    );

  end else begin : g_no_compare

    assign compare_sticky = '0;
    assign compare_busy   = 1'b0;
    assign log_entries    = '0;
    assign log_count      = '0;
    assign log_overflow   = '0;
    assign log_busy       = 1'b0;

  end

  // status word bits, registered because they feed the status fill. a clear of the results also
  // drops them in the register, so that they fall in the same cycle as the state behind them and
  // as the memory-test results.
  always_comb begin
    flags_d                 = '0;
    flags_d.results_pending = shift_compare_busy || compare_busy || log_busy;
    if (!repair_scan_clear) begin
      flags_d.scan_fail          = compare_sticky != '0;
      flags_d.invalid_pattern    = pattern_invalid_count != '0;
      flags_d.unobserved_pattern = pattern_unobserved_count != '0;
      flags_d.capture_overrun    = pattern_capture_overrun;
      flags_d.fail_log_overflow  = log_overflow != '0;
      flags_d.stream_error       = pattern_stream_error;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flags_q <= '0;
    end else begin
      flags_q <= flags_d;
    end
  end

  always_comb begin
    scan_status_results                  = '0;
    scan_status_results.sticky           = compare_sticky;
    scan_status_results.log_count        = log_count;
    scan_status_results.log_overflow     = log_overflow;
    scan_status_results.invalid_count    = pattern_invalid_count;
    scan_status_results.unobserved_count = pattern_unobserved_count;
    scan_status_results.invalid_list     = pattern_invalid_list;
    scan_status_results.unobserved_list  = pattern_unobserved_list;
  end

  assign scan_status_flags = flags_q;
  assign scan_status_log   = log_entries;

endmodule
