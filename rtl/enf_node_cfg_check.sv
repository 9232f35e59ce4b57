module enf_node_cfg_check
  import enf_pkg::*;
#(
    parameter bit ENABLE_COMPARE = 1'b1
) (
    // the group membership is not checked
    /* verilator lint_off UNUSEDSIGNAL */
    input enf_cfg_t check_config,
    /* verilator lint_on UNUSEDSIGNAL */

    output logic check_front_legal,
    output logic check_capture_legal
);

  localparam int unsigned FieldEndWidth = FieldOffsetWidth + 1;
  localparam int unsigned ProductWidth = DivWidth + FieldWidthWidth;
  localparam logic [FieldEndWidth-1:0] FieldEndLimit = FieldEndWidth'(WordWidth);
  localparam logic [ChainIdWidth:0] MaxChainCount = (ChainIdWidth + 1)'(ChainCount);
  localparam logic [DivWidth-1:0] MaxDiv = DivWidth'(ChainCount);
  localparam logic [2:0] MaxPulseCount = 3'd4;

  enf_cfg_slice_t                    slice;
  enf_cfg_chain_t                    chain;
  logic                              stim_fits;
  logic                              exp_fits;
  logic                              mask_fits;
  logic                              ret_fits;
  logic                              stim_exp_apart;
  logic                              stim_mask_apart;
  logic                              exp_mask_apart;
  logic                              stim_ret_apart;
  logic                              width_ok;
  logic           [ProductWidth-1:0] bits_per_shift;
  logic                              chain_ok;
  logic                              fields_ok;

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

  // slice and chain words
  assign slice = check_config.slice;
  assign chain = check_config.chain;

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
  assign check_front_legal = slice.reserved == '0 && chain.reserved == '0 &&
      (ENABLE_COMPARE || slice.mode != SCAN_COMPARE) &&
      (slice.mode == SCAN_OFF || (width_ok && chain_ok && fields_ok));

  assign check_capture_legal = slice.mode == SCAN_OFF ||
      (check_config.capture.pulse_count != '0 && check_config.capture.pulse_count <= MaxPulseCount &&
       check_config.capture.pulse_spacing != '0);

endmodule
