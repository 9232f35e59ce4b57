module enf_node_cfg
  import enf_pkg::*;
#(
    parameter bit ENABLE_COMPARE = 1'b1,
    localparam int unsigned IndexWidth = NodeIdWidth + 1
) (
    input logic clk,
    input logic rst_n,

    // delivered packet words, the source field is not needed here
    /* verilator lint_off UNUSEDSIGNAL */
    input enf_ring_word_t                  router_cfg_word,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic           [IndexWidth-1:0] router_cfg_index,

    // committed configuration
    output enf_cfg_t                  cfg_status_config,
    output logic                      cfg_status_valid,
    output logic                      cfg_status_error,
    output logic     [GroupCount-1:0] cfg_router_groups
);

  localparam int unsigned CfgWords = int'(CfgLength);
  localparam int unsigned CfgSlotWidth = $clog2(CfgWords);
  localparam int unsigned FieldEndWidth = FieldOffsetWidth + 1;
  localparam int unsigned ProductWidth = DivWidth + FieldWidthWidth;
  localparam logic [FieldEndWidth-1:0] FieldEndLimit = FieldEndWidth'(WordWidth);
  localparam logic [ChainIdWidth:0] MaxChainCount = (ChainIdWidth + 1)'(ChainCount);
  localparam logic [DivWidth-1:0] MaxDiv = DivWidth'(ChainCount);
  localparam logic [2:0] MaxPulseCount = 3'd4;

  // only the opcode is read
  /* verilator lint_off UNUSEDSIGNAL */
  enf_header_t                                      word_header;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                             word_header_valid;
  logic                                             word_payload_valid;
  logic                                             word_trailer_valid;

  logic                                             cfg_packet_q;
  logic           [    CfgWords-1:0]                shadow_seen_q;
  logic           [    CfgWords-1:0][WordWidth-1:0] shadow_words_q;
  enf_cfg_t                                         shadow;
  logic                                             shadow_capture;
  logic           [CfgSlotWidth-1:0]                shadow_slot;

  enf_cfg_slice_t                                   slice;
  enf_cfg_chain_t                                   chain;
  logic                                             stim_fits;
  logic                                             exp_fits;
  logic                                             mask_fits;
  logic                                             ret_fits;
  logic                                             stim_exp_apart;
  logic                                             stim_mask_apart;
  logic                                             exp_mask_apart;
  logic                                             stim_ret_apart;
  logic                                             width_ok;
  logic           [ProductWidth-1:0]                bits_per_shift;
  logic                                             chain_ok;
  logic                                             fields_ok;
  logic                                             front_legal;
  logic                                             front_legal_q;
  logic                                             capture_legal;
  logic                                             shadow_legal;
  logic                                             commit;

  enf_cfg_t                                         config_q;
  logic                                             config_valid_q;
  logic                                             config_error_q;

  function automatic logic field_fits(input logic [FieldOffsetWidth-1:0] offset,
                                      input logic [FieldWidthWidth-1:0] width);
    return FieldEndWidth'(offset) + FieldEndWidth'(width) <= FieldEndLimit;
  endfunction

  function automatic logic fields_disjoint(input logic [FieldOffsetWidth-1:0] first,
                                           input logic [FieldOffsetWidth-1:0] second,
                                           input logic [FieldWidthWidth-1:0] width);
    return (FieldEndWidth'(first) + FieldEndWidth'(width) <= FieldEndWidth'(second)) ||
        (FieldEndWidth'(second) + FieldEndWidth'(width) <= FieldEndWidth'(first));
  endfunction

  // delivered word
  assign word_header = enf_header_t'(router_cfg_word.data);
  assign word_header_valid = router_cfg_word.valid && router_cfg_word.kind == KIND_HEADER;
  assign word_payload_valid = router_cfg_word.valid && router_cfg_word.kind == KIND_PAYLOAD;
  assign word_trailer_valid = router_cfg_word.valid && router_cfg_word.kind == KIND_TRAILER;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cfg_packet_q <= 1'b0;
    end else if (word_header_valid) begin
      cfg_packet_q <= word_header.opcode == OP_CFG;
    end else if (word_trailer_valid) begin
      cfg_packet_q <= 1'b0;
    end
  end

  // shadow words
  assign shadow_capture = word_payload_valid && cfg_packet_q &&
      router_cfg_index < IndexWidth'(CfgWords);

  assign shadow_slot = router_cfg_index[CfgSlotWidth-1:0];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shadow_seen_q <= '0;
    end else if (word_header_valid) begin
      shadow_seen_q <= '0;
    end else if (shadow_capture) begin
      shadow_seen_q[shadow_slot] <= 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shadow_words_q <= '0;
    end else if (shadow_capture) begin
      shadow_words_q[shadow_slot] <= router_cfg_word.data;
    end
  end

  assign shadow = enf_cfg_t'(shadow_words_q);

  // legality of the slice and chain words
  assign slice = shadow.slice;
  assign chain = shadow.chain;

  assign stim_fits = field_fits(slice.stim_offset, slice.width);
  assign exp_fits = field_fits(slice.exp_offset, slice.width);
  assign mask_fits = field_fits(slice.mask_offset, slice.width);
  assign ret_fits = field_fits(slice.ret_offset, slice.width);
  assign stim_exp_apart = fields_disjoint(slice.stim_offset, slice.exp_offset, slice.width);
  assign stim_mask_apart = fields_disjoint(slice.stim_offset, slice.mask_offset, slice.width);
  assign exp_mask_apart = fields_disjoint(slice.exp_offset, slice.mask_offset, slice.width);
  assign stim_ret_apart = fields_disjoint(slice.stim_offset, slice.ret_offset, slice.width);

  assign width_ok = slice.width != '0 && slice.width <= FieldWidthWidth'(SliceMaxWidth);
  assign bits_per_shift = ProductWidth'(chain.div) * ProductWidth'(slice.width);
  assign chain_ok = chain.chain_count != '0 && chain.chain_count <= MaxChainCount &&
      chain.chain_length != '0 && chain.div != '0 && chain.div <= MaxDiv &&
      bits_per_shift >= ProductWidth'(chain.chain_count);

  always_comb begin
    unique case (slice.mode)
      SCAN_COMPARE:
      fields_ok = stim_fits && exp_fits && mask_fits && stim_exp_apart && stim_mask_apart &&
          exp_mask_apart;
      SCAN_RETURN: fields_ok = stim_fits && ret_fits && stim_ret_apart;
      default: fields_ok = stim_fits;
    endcase
  end

  // a build without the comparator refuses compare mode
  assign front_legal = slice.reserved == '0 && chain.reserved == '0 &&
      (ENABLE_COMPARE || slice.mode != SCAN_COMPARE) &&
      (slice.mode == SCAN_OFF || (width_ok && chain_ok && fields_ok));

  // the second word arrives at least two edges before the trailer, so its check is registered
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      front_legal_q <= 1'b0;
    end else begin
      front_legal_q <= front_legal;
    end
  end

  assign capture_legal = shadow.slice.mode == SCAN_OFF ||
      (shadow.capture.pulse_count != '0 && shadow.capture.pulse_count <= MaxPulseCount &&
       shadow.capture.pulse_spacing != '0);
  assign shadow_legal = front_legal_q && capture_legal;

  // commit on a good trailer
  assign commit = word_trailer_valid && router_cfg_word.trailer_ok && cfg_packet_q &&
      shadow_seen_q == '1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      config_q       <= '0;
      config_valid_q <= 1'b0;
      config_error_q <= 1'b0;
    end else if (commit) begin
      config_q       <= shadow;
      config_valid_q <= shadow_legal && shadow.slice.mode != SCAN_OFF;
      config_error_q <= !shadow_legal;
    end
  end

  assign cfg_status_config = config_q;
  assign cfg_status_valid  = config_valid_q;
  assign cfg_status_error  = config_error_q;
  assign cfg_router_groups = config_q.capture.groups;

endmodule
