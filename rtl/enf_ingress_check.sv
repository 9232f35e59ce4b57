module enf_ingress_check
  import enf_pkg::*;
  import enf_ingress_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input enf_ingress_port_t                 frame_check_word_q,
    input logic                              ctrl_check_fill_valid,
    input logic              [WordWidth-1:0] ctrl_check_fill_data,

    output logic                          check_ctrl_trailer_ok,
    output enf_err_code_e                 check_errors_code,
    output logic          [WordWidth-1:0] check_errors_word,

    output enf_ring_word_t ingress_ring_word
);

  enf_ingress_port_t                 port_word;
  logic              [WordWidth-1:0] crc_q;
  logic              [WordWidth-1:0] crc_d;
  logic                              crc_enable;
  logic                              crc_match;
  logic              [WordWidth-1:0] header_q;
  logic                              header_enable;
  logic                              trailer;
  enf_ring_word_t                    ring_word_d;

  assign port_word = frame_check_word_q;
  assign trailer = port_word.valid && port_word.kind == KIND_TRAILER;

  // running crc, reloaded after every trailer
  assign crc_match = port_word.data == ~crc_q;
  assign crc_d = trailer ? CrcInit : crc32_word(crc_q, port_word.data);
  assign crc_enable = port_word.valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      crc_q <= CrcInit;
    end else if (crc_enable) begin
      crc_q <= crc_d;
    end
  end

  assign check_ctrl_trailer_ok = trailer && !port_word.truncated && crc_match;

  // header of the packet in the check stage
  assign header_enable = port_word.valid && port_word.kind == KIND_HEADER;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      header_q <= '0;
    end else if (header_enable) begin
      header_q <= port_word.data;
    end
  end

  // error of this word position
  always_comb begin
    if (trailer && !port_word.truncated && !crc_match) begin
      check_errors_code = ERR_CRC;
    end else begin
      check_errors_code = port_word.error;
    end
    check_errors_word = port_word.valid ? header_q : port_word.data;
  end

  // check register
  always_comb begin
    ring_word_d = '0;
    if (port_word.valid) begin
      ring_word_d.valid      = 1'b1;
      ring_word_d.kind       = port_word.kind;
      ring_word_d.trailer_ok = check_ctrl_trailer_ok;
      ring_word_d.source     = port_word.source;
      ring_word_d.data       = ctrl_check_fill_valid ? ctrl_check_fill_data : port_word.data;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ingress_ring_word <= '0;
    end else begin
      ingress_ring_word <= ring_word_d;
    end
  end

endmodule
