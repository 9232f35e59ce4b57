module enf_scan_host_shift
  import enf_pkg::*;
  import enf_scan_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // configuration in force, for the chains that are driven
    input logic [6:0] cfg_shift_chain_count,
    input logic       cfg_shift_valid,

    // words in the hop-register cycle, with the configuration of their packet
    /* verilator lint_off UNUSEDSIGNAL */
    input enf_scan_word_t                  frame_word,
    input enf_cfg_t                        frame_packet_config,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic           [ChainCount-1:0] frame_chain_enable,

    // segment in progress
    input logic                                   pattern_segment,
    input logic                                   pattern_observed,
    input logic                                   pattern_poisoned,
    input logic              [PatternIdWidth-1:0] pattern_unload_index,
    input enf_scan_verdict_t                      pattern_verdict,
    input logic                                   return_generation,

    // shift slot arbitration
    input  logic capture_overrun,
    input  logic capture_shift_issue,
    input  logic capture_shift_hold,
    input  logic capture_shift_held,
    output logic shift_capture_complete,

    // chain inputs, registered
    output logic [ChainCount-1:0] scan_si,

    // the shift whose pulse is in this cycle
    output logic                            shift_issue_valid,
    output logic           [ChainCount-1:0] shift_issue_expected,
    output logic           [ChainCount-1:0] shift_issue_mask,
    output enf_scan_item_t                  shift_issue_item,
    output logic                            shift_compare_busy
);

  typedef struct packed {
    logic                     valid;
    logic                     drop;
    logic [SliceMaxWidth-1:0] stimulus;
    logic [SliceMaxWidth-1:0] expected;
    logic [SliceMaxWidth-1:0] mask;
    logic [BitPosWidth-1:0]   bit_pos;
    logic                     last;
    logic                     pulsed;
    enf_scan_item_t           item;
  } placement_t;

  logic           [SliceMaxWidth-1:0] field_mask;
  logic                               word_data;
  logic                               word_header;
  logic                               pulsed;
  placement_t                         place_d;
  placement_t                         place_q;

  logic           [   ChainCount-1:0] stimulus_placed;
  logic           [   ChainCount-1:0] expected_placed;
  logic           [   ChainCount-1:0] mask_placed;
  logic           [   ChainCount-1:0] stimulus_acc_q;
  logic           [   ChainCount-1:0] expected_acc_q;
  logic           [   ChainCount-1:0] mask_acc_q;
  logic           [   ChainCount-1:0] stimulus_vector;
  logic           [   ChainCount-1:0] expected_vector;
  logic           [   ChainCount-1:0] mask_vector;
  enf_scan_item_t                     held_item_q;
  enf_scan_item_t                     issue_item;
  logic                               complete;
  logic                               acc_clear;
  logic                               acc_load;

  logic           [   ChainCount-1:0] live_chains;
  logic                               issue_valid_q;
  logic           [   ChainCount-1:0] issue_expected_q;
  logic           [   ChainCount-1:0] issue_mask_q;
  enf_scan_item_t                     issue_item_q;
  logic           [   ChainCount-1:0] scan_si_q;

  function automatic logic [SliceMaxWidth-1:0] field(input logic [WordWidth-1:0] data,
                                                     input logic [FieldOffsetWidth-1:0] offset,
                                                     input logic [SliceMaxWidth-1:0] mask);
    return SliceMaxWidth'(data >> offset) & mask;
  endfunction

  function automatic enf_scan_item_t refresh(input enf_scan_item_t item,
                                             input enf_scan_verdict_t verdict);
    enf_scan_item_t result;
    result = item;
    result.state = resolve(item.state, verdict);
    return result;
  endfunction

  // field extraction behind the hop register
  assign field_mask = width_mask(frame_packet_config.slice.width);
  assign word_data = frame_word.valid && frame_word.kind == SCAN_WORD_DATA;
  assign word_header = frame_word.valid && frame_word.kind == SCAN_WORD_STREAM_HEADER;
  assign pulsed = frame_word.cursor.shift < ShiftCountWidth'(frame_packet_config.chain.chain_length);

  always_comb begin
    place_d = '0;
    place_d.valid = word_data;
    place_d.drop = capture_overrun || pattern_poisoned;
    place_d.stimulus = field(frame_word.data, frame_packet_config.slice.stim_offset, field_mask);
    place_d.expected = field(frame_word.data, frame_packet_config.slice.exp_offset, field_mask);
    place_d.mask = field(frame_word.data, frame_packet_config.slice.mask_offset, field_mask);
    place_d.bit_pos = frame_word.cursor.bit_pos;
    place_d.last = frame_word.cursor.last;
    place_d.pulsed = pulsed;
    place_d.item.compare = pattern_segment && pattern_observed && pulsed &&
        frame_packet_config.slice.mode == SCAN_COMPARE;
    place_d.item.return_write = pattern_segment && pulsed &&
        frame_packet_config.slice.mode == SCAN_RETURN;
    place_d.item.generation = return_generation;
    place_d.item.state.pending = 1'b1;
    place_d.item.pattern = pattern_unload_index;
    place_d.item.shift = frame_word.cursor.shift;
    place_d.item.slot = frame_word.cursor.slot;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      place_q <= '0;
    end else begin
      place_q <= place_d;
    end
  end

  // placement into the per-shift vectors
  always_comb begin
    stimulus_placed = '0;
    expected_placed = '0;
    mask_placed     = '0;
    if (place_q.valid && !place_q.drop) begin
      stimulus_placed = (ChainCount'(place_q.stimulus) << place_q.bit_pos) & frame_chain_enable;
      expected_placed = (ChainCount'(place_q.expected) << place_q.bit_pos) & frame_chain_enable;
      mask_placed     = (ChainCount'(place_q.mask) << place_q.bit_pos) & frame_chain_enable;
    end
  end

  assign stimulus_vector = stimulus_acc_q | stimulus_placed;
  assign expected_vector = expected_acc_q | expected_placed;
  assign mask_vector = mask_acc_q | mask_placed;

  assign complete = place_q.valid && !place_q.drop && place_q.last;
  assign shift_capture_complete = complete && place_q.pulsed;

  // a held shift stays in the vectors, and a partial one from an earlier packet is dropped
  assign acc_clear = capture_shift_issue || (complete && !place_q.pulsed) ||
      (word_header && !capture_shift_held);
  assign acc_load = place_q.valid && !place_q.drop;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stimulus_acc_q <= '0;
      expected_acc_q <= '0;
      mask_acc_q     <= '0;
    end else if (acc_clear) begin
      stimulus_acc_q <= '0;
      expected_acc_q <= '0;
      mask_acc_q     <= '0;
    end else if (acc_load) begin
      stimulus_acc_q <= stimulus_vector;
      expected_acc_q <= expected_vector;
      mask_acc_q     <= mask_vector;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_item_q <= '0;
    end else if (capture_shift_hold) begin
      held_item_q <= refresh(place_q.item, pattern_verdict);
    end else begin
      held_item_q <= refresh(held_item_q, pattern_verdict);
    end
  end

  // issue
  assign issue_item  = capture_shift_held ? held_item_q : place_q.item;
  assign live_chains = cfg_shift_valid ? chain_mask(cfg_shift_chain_count) : '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scan_si_q <= '0;
    end else if (capture_shift_issue) begin
      scan_si_q <= stimulus_vector;
    end else begin
      scan_si_q <= scan_si_q & live_chains;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issue_valid_q    <= 1'b0;
      issue_expected_q <= '0;
      issue_mask_q     <= '0;
      issue_item_q     <= '0;
    end else begin
      issue_valid_q <= capture_shift_issue;
      if (capture_shift_issue) begin
        issue_expected_q <= expected_vector;
        issue_mask_q     <= issue_item.compare ? mask_vector : '0;
        issue_item_q     <= refresh(issue_item, pattern_verdict);
      end else begin
        issue_item_q <= refresh(issue_item_q, pattern_verdict);
      end
    end
  end

  assign scan_si = scan_si_q;
  assign shift_issue_valid = issue_valid_q;
  assign shift_issue_expected = issue_expected_q;
  assign shift_issue_mask = issue_mask_q;
  assign shift_issue_item = issue_item_q;
  assign shift_compare_busy   = (capture_shift_held && held_item_q.compare) ||
      (issue_valid_q && issue_item_q.compare);

endmodule
