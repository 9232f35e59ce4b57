// Field packing in the testbench converts between int and field widths on purpose.
// verilator lint_off WIDTHEXPAND
// verilator lint_off WIDTHTRUNC
package enf_dv_pkg;
  timeunit 1ps; timeprecision 1ps;

  import enf_pkg::*;
  import enf_dv_cfg_pkg::*;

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
  `include "enf_spare_alloc.svh"
  `include "enf_mem_model_bira.svh"
  `include "enf_mem_model_sram.svh"
  `include "enf_mem_model.svh"
  `include "enf_fuse_model.svh"
  `include "enf_reg_model.svh"
  `include "enf_ref_model.svh"
  `include "enf_tap_model.svh"
  `include "enf_scoreboard.svh"

endpackage
// verilator lint_on WIDTHTRUNC
// verilator lint_on WIDTHEXPAND
