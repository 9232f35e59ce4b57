// Field packing in the testbench converts between int and field widths on purpose.
// verilator lint_off WIDTHEXPAND
// verilator lint_off WIDTHTRUNC
package enf_dv_pkg;
  timeunit 1ps; timeprecision 1ps;

  import enf_pkg::*;

  import "DPI-C" function int unsigned enf_dpi_crc32(
    input int unsigned crc,
    input int unsigned word
  );

  typedef struct packed {
    logic                 valid;
    logic [WordWidth-1:0] data;
  } enf_tp_cycle_t;

  typedef enum int {
    ITEM_PACKET,
    ITEM_IDLE,
    ITEM_POWER,
    ITEM_ENABLE,
    ITEM_CASE
  } enf_item_kind_e;

  // where a returned word got its content
  localparam int OwnerNone = -1;
  localparam int OwnerHead = -2;

  function automatic string opcode_name(input logic [3:0] opcode);
    case (opcode)
      4'd1: return "CFG";
      4'd2: return "STREAM";
      4'd3: return "CAPTURE";
      4'd4: return "STATUS";
      4'd5: return "MBIST";
      4'd6: return "REPAIR";
      4'd7: return "CTRL";
      default: return $sformatf("OP%0d", opcode);
    endcase
  endfunction

  function automatic string mode_name(input logic [1:0] mode);
    case (mode)
      2'd0: return "unicast";
      2'd1: return "group";
      2'd2: return "broadcast";
      default: return "controller";
    endcase
  endfunction

  function automatic string error_name(input int code);
    case (code)
      0: return "none";
      1: return "opcode";
      2: return "dest";
      3: return "reserved";
      4: return "length";
      5: return "status_noret";
      6: return "crc";
      7: return "stall";
      8: return "early_last";
      9: return "tap_abort";
      10: return "ownership";
      11: return "no_last";
      default: return $sformatf("code%0d", code);
    endcase
  endfunction

  // ingress header check, lowest code first
  function automatic int header_error(input logic [WordWidth-1:0] header,
                                      input int unsigned node_count);
    logic [3:0] opcode;
    logic [1:0] mode;
    logic [5:0] dest;
    logic [15:0] length;
    bit mode_ok;
    bit length_ok;
    opcode = header[31:28];
    mode   = header[27:26];
    dest   = header[25:20];
    length = header[15:0];

    if (opcode == 4'd0 || opcode > 4'd7) return ERR_OPCODE;

    case (opcode)
      OP_CTRL:   mode_ok = mode == DEST_CONTROLLER;
      OP_STATUS: mode_ok = 1'b1;
      default:   mode_ok = mode != DEST_CONTROLLER;
    endcase
    if (!mode_ok) return ERR_DEST;
    if (mode == DEST_UNICAST && 32'(dest) >= node_count) return ERR_DEST;
    if (mode == DEST_GROUP && dest > 6'd15) return ERR_DEST;
    if ((mode == DEST_BROADCAST || mode == DEST_CONTROLLER) && dest != '0) return ERR_DEST;

    if (header[18:16] != '0) return ERR_RESERVED;

    case (opcode)
      OP_CFG: length_ok = length == CfgLength;
      OP_STREAM: length_ok = length >= StreamPrefixLength;
      OP_CAPTURE: length_ok = length == CaptureLength;
      OP_STATUS: begin
        if (mode == DEST_GROUP || mode == DEST_BROADCAST) length_ok = 32'(length) == node_count + 1;
        else length_ok = length == StatusPageLength;
      end
      OP_MBIST: length_ok = length == MbistLength;
      default: length_ok = length == 16'd1;
    endcase
    if (!length_ok) return ERR_LENGTH;

    if (opcode == OP_STATUS && !header[19]) return ERR_STATUS_NORET;
    return ERR_NONE;
  endfunction

  function automatic bit fields_disjoint(input int unsigned first, input int unsigned second,
                                         input int unsigned width);
    return first + width <= second || second + width <= first;
  endfunction

  // node-side configuration legality
  function automatic bit cfg_legal(
      input logic [WordWidth-1:0] slice_word, input logic [WordWidth-1:0] chain_word,
      input logic [WordWidth-1:0] capture_word, input bit enable_compare = 1'b1);
    int unsigned stim;
    int unsigned width;
    int unsigned expect_offset;
    int unsigned mask;
    int unsigned ret;
    int unsigned mode;
    int unsigned chain_length;
    int unsigned chain_count;
    int unsigned div;
    int unsigned pulse_count;
    int unsigned pulse_spacing;
    stim = slice_word[4:0];
    width = slice_word[8:5];
    expect_offset = slice_word[13:9];
    mask = slice_word[18:14];
    ret = slice_word[23:19];
    mode = slice_word[25:24];
    chain_length = chain_word[15:0];
    chain_count = chain_word[22:16];
    div = chain_word[29:23];
    pulse_count = capture_word[10:8];
    pulse_spacing = capture_word[15:11];

    // reserved bits in every mode, then nothing more for mode 0
    if (slice_word[31:26] != '0 || chain_word[31:30] != '0) return 1'b0;
    if (mode == SCAN_OFF) return 1'b1;
    if (mode == SCAN_COMPARE && !enable_compare) return 1'b0;

    if (width < 1 || width > 8) return 1'b0;
    if (stim + width > 32) return 1'b0;
    if (mode == SCAN_COMPARE && (expect_offset + width > 32 || mask + width > 32)) return 1'b0;
    if (mode == SCAN_RETURN && ret + width > 32) return 1'b0;
    if (chain_count < 1 || chain_count > 64) return 1'b0;
    if (chain_length < 1) return 1'b0;
    if (div < 1 || div > 64) return 1'b0;
    if (div * width < chain_count) return 1'b0;
    if (pulse_count < 1 || pulse_count > 4) return 1'b0;
    if (pulse_spacing < 1) return 1'b0;

    if (mode == SCAN_COMPARE) begin
      if (!fields_disjoint(stim, expect_offset, width)) return 1'b0;
      if (!fields_disjoint(stim, mask, width)) return 1'b0;
      if (!fields_disjoint(expect_offset, mask, width)) return 1'b0;
    end
    if (mode == SCAN_RETURN && !fields_disjoint(ret, stim, width)) return 1'b0;
    return 1'b1;
  endfunction

  function automatic logic [WordWidth-1:0] unavailable_word(input int unsigned node,
                                                            input bit results_lost);
    logic [WordWidth-1:0] word;
    word = '0;
    word[31:24] = UnavailableMarker;
    word[7] = results_lost;
    word[5:0] = node[5:0];
    return word;
  endfunction

  `include "enf_packet.svh"
  `include "enf_packet_gen.svh"
  `include "enf_scan_model.svh"
  `include "enf_ref_model.svh"
  `include "enf_scoreboard.svh"

endpackage
// verilator lint_on WIDTHTRUNC
// verilator lint_on WIDTHEXPAND
