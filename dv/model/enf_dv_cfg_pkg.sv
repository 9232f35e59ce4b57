package enf_dv_cfg_pkg;
  import enf_pkg::*;

  function automatic bit fields_disjoint(input int unsigned first, input int unsigned second,
                                         input int unsigned width);
    return first + width <= second || second + width <= first;
  endfunction

  // node configuration legality, from the CFG payload definition
  function automatic bit cfg_legal(
      input logic [WordWidth-1:0] slice_word, input logic [WordWidth-1:0] chain_word,
      input logic [WordWidth-1:0] capture_word, input bit enable_compare = 1'b1);
    int unsigned stim_offset = 32'(slice_word[4:0]);
    int unsigned width = 32'(slice_word[8:5]);
    int unsigned expect_offset = 32'(slice_word[13:9]);
    int unsigned mask_offset = 32'(slice_word[18:14]);
    int unsigned return_offset = 32'(slice_word[23:19]);
    logic [1:0] mode = slice_word[25:24];
    int unsigned chain_length = 32'(chain_word[15:0]);
    int unsigned chain_count = 32'(chain_word[22:16]);
    int unsigned div = 32'(chain_word[29:23]);
    int unsigned pulse_count = 32'(capture_word[10:8]);
    int unsigned pulse_spacing = 32'(capture_word[15:11]);

    // reserved bits in every mode, nothing more for mode 0
    if (slice_word[31:26] != '0 || chain_word[31:30] != '0) return 1'b0;
    if (mode == SCAN_OFF) return 1'b1;
    if (mode == SCAN_COMPARE && !enable_compare) return 1'b0;

    if (width < 1 || width > 8) return 1'b0;
    if (chain_count < 1 || chain_count > 64 || chain_length < 1) return 1'b0;
    if (div < 1 || div > 64 || div * width < chain_count) return 1'b0;
    if (pulse_count < 1 || pulse_count > 4 || pulse_spacing < 1) return 1'b0;

    // fields that the mode uses
    if (stim_offset + width > 32) return 1'b0;
    if (mode == SCAN_COMPARE) begin
      if (expect_offset + width > 32 || mask_offset + width > 32) return 1'b0;
      if (!fields_disjoint(stim_offset, expect_offset, width)) return 1'b0;
      if (!fields_disjoint(stim_offset, mask_offset, width)) return 1'b0;
      if (!fields_disjoint(expect_offset, mask_offset, width)) return 1'b0;
    end
    if (mode == SCAN_RETURN) begin
      if (return_offset + width > 32) return 1'b0;
      if (!fields_disjoint(stim_offset, return_offset, width)) return 1'b0;
    end
    return 1'b1;
  endfunction

endpackage
