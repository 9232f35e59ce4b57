module enf_ingress_errors
  import enf_pkg::*;
  import enf_ingress_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input enf_err_code_e                     check_errors_code,
    input logic              [WordWidth-1:0] check_errors_word,
    input enf_ingress_drop_t                 owner_check_drop_q,
    input logic                              ctrl_errors_clear,
    input logic                              regs_ingress_clear_errors,

    output enf_ingress_errors_t ingress_regs_errors,
    output logic                ingress_regs_error_event
);

  enf_ingress_errors_t errors_q;
  enf_ingress_errors_t errors_d;
  enf_ingress_errors_t errors_base;
  logic                errors_enable;
  logic                clear;
  logic                header_event;
  logic                crc_event;
  logic                truncation_event;
  logic                framing_event;
  logic                ownership_event;
  logic                check_event;
  logic                event_q;

  function automatic logic [CounterWidth-1:0] saturating_increment(
      input logic [CounterWidth-1:0] count);
    return count == '1 ? count : count + 1'b1;
  endfunction

  assign clear = ctrl_errors_clear || regs_ingress_clear_errors;

  // event classes
  always_comb begin
    header_event     = 1'b0;
    crc_event        = 1'b0;
    truncation_event = 1'b0;
    framing_event    = 1'b0;
    unique case (check_errors_code)
      ERR_OPCODE, ERR_DEST, ERR_RESERVED, ERR_LENGTH, ERR_STATUS_NORET: header_event = 1'b1;
      ERR_CRC: crc_event = 1'b1;
      ERR_STALL, ERR_EARLY_LAST, ERR_TAP_ABORT: truncation_event = 1'b1;
      ERR_NO_LAST: framing_event = 1'b1;
      default: ;
    endcase
  end

  assign ownership_event = owner_check_drop_q.valid;
  assign check_event = header_event || crc_event || truncation_event || framing_event;

  // a clear and an error in one cycle leave the error counted
  assign errors_base = clear ? '0 : errors_q;

  always_comb begin
    errors_d = errors_base;
    if (header_event) begin
      errors_d.header_errors = saturating_increment(errors_base.header_errors);
    end
    if (crc_event) begin
      errors_d.crc_errors = saturating_increment(errors_base.crc_errors);
    end
    if (truncation_event) begin
      errors_d.truncations = saturating_increment(errors_base.truncations);
    end
    if (framing_event) begin
      errors_d.framing_errors = saturating_increment(errors_base.framing_errors);
    end
    if (ownership_event) begin
      errors_d.ownership_errors = saturating_increment(errors_base.ownership_errors);
    end

    // lowest code wins the last error
    if (check_event && (!ownership_event || check_errors_code < ERR_OWNERSHIP)) begin
      errors_d.last_code   = check_errors_code;
      errors_d.last_header = check_errors_word;
    end else if (ownership_event) begin
      errors_d.last_code   = ERR_OWNERSHIP;
      errors_d.last_header = owner_check_drop_q.data;
    end
  end

  assign errors_enable = clear || check_event || ownership_event;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      errors_q <= '0;
    end else if (errors_enable) begin
      errors_q <= errors_d;
    end
  end

  assign ingress_regs_errors = errors_q;

  // interrupt pulse, in the cycle the counters show the error
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      event_q <= 1'b0;
    end else begin
      event_q <= check_event || ownership_event;
    end
  end

  assign ingress_regs_error_event = event_q;

endmodule
