module enf_ingress_header
  import enf_pkg::*;
#(
    parameter int unsigned NODE_COUNT = 64
) (
    input  logic          [WordWidth-1:0] header_word,
    output enf_err_code_e                 header_error
);

  localparam logic [LengthWidth-1:0] SummaryLength = LengthWidth'(NODE_COUNT + 1);

  enf_header_t header;
  logic        opcode_bad;
  logic        mode_bad;
  logic        field_bad;
  logic        reserved_bad;
  logic        length_bad;
  logic        return_bad;

  assign header = enf_header_t'(header_word);

  // opcode and destination mode
  always_comb begin
    opcode_bad = 1'b0;
    mode_bad   = 1'b0;
    unique case (header.opcode)
      OP_CFG, OP_STREAM, OP_CAPTURE, OP_MBIST, OP_REPAIR: begin
        mode_bad = header.dest_mode == DEST_CONTROLLER;
      end
      OP_STATUS: mode_bad = 1'b0;
      OP_CTRL:   mode_bad = header.dest_mode != DEST_CONTROLLER;
      default:   opcode_bad = 1'b1;
    endcase
  end

  // node or group field
  always_comb begin
    unique case (header.dest_mode)
      DEST_UNICAST: field_bad = 32'(header.dest) >= NODE_COUNT;
      DEST_GROUP:   field_bad = 32'(header.dest) >= GroupCount;
      default:      field_bad = header.dest != '0;
    endcase
  end

  assign reserved_bad = header.reserved != '0;

  // payload length
  always_comb begin
    unique case (header.opcode)
      OP_CFG:     length_bad = header.length != CfgLength;
      OP_STREAM:  length_bad = header.length < StreamPrefixLength;
      OP_CAPTURE: length_bad = header.length != CaptureLength;
      OP_STATUS: begin
        if (header.dest_mode == DEST_GROUP || header.dest_mode == DEST_BROADCAST) begin
          length_bad = header.length != SummaryLength;
        end else begin
          length_bad = header.length != StatusPageLength;
        end
      end
      OP_MBIST:   length_bad = header.length != MbistLength;
      OP_REPAIR:  length_bad = header.length != RepairLength;
      OP_CTRL:    length_bad = header.length != CtrlLength;
      default:    length_bad = 1'b0;
    endcase
  end

  assign return_bad = header.opcode == OP_STATUS && !header.ret;

  // lowest code wins
  always_comb begin
    if (opcode_bad) begin
      header_error = ERR_OPCODE;
    end else if (mode_bad || field_bad) begin
      header_error = ERR_DEST;
    end else if (reserved_bad) begin
      header_error = ERR_RESERVED;
    end else if (length_bad) begin
      header_error = ERR_LENGTH;
    end else if (return_bad) begin
      header_error = ERR_STATUS_NORET;
    end else begin
      header_error = ERR_NONE;
    end
  end

endmodule
