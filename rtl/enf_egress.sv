module enf_egress
  import enf_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input enf_ring_word_t ring_egress_word,

    output logic                 tp_out_valid,
    output logic [WordWidth-1:0] tp_out_data,

    output enf_port_word_t egress_axis_word,
    // ingress credits keep the fifo from filling, so ready is only checked
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic           axis_egress_ready
    /* verilator lint_on UNUSEDSIGNAL */
);

  // only the return flag of the header is read here
  /* verilator lint_off UNUSEDSIGNAL */
  enf_header_t                    ring_header;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                           ring_word_return;
  logic                           filter_packet_return_q;
  logic                           filter_packet_return_d;
  logic                           filter_packet_return_en;
  enf_ring_word_t                 filter_crc_word_d;
  enf_ring_word_t                 filter_crc_word_c1;

  logic                           crc_word_header;
  logic                           crc_word_trailer;
  logic           [WordWidth-1:0] crc_state_q;
  logic           [WordWidth-1:0] crc_state_d;
  logic                           crc_state_en;
  logic           [WordWidth-1:0] crc_final_data;
  logic           [WordWidth-1:0] crc_trailer_data;
  logic           [WordWidth-1:0] crc_output_data;
  logic                           crc_tp_select;
  logic                           crc_axis_select;

  logic                           egress_tp_valid_c2;
  logic           [WordWidth-1:0] egress_tp_data_c2;
  enf_port_word_t                 egress_axis_word_d;
  enf_port_word_t                 egress_axis_word_c2;

  // return filter
  assign ring_header = enf_header_t'(ring_egress_word.data);

  always_comb begin
    ring_word_return        = 1'b0;
    filter_packet_return_en = 1'b0;
    filter_packet_return_d  = filter_packet_return_q;
    if (ring_egress_word.valid) begin
      unique case (ring_egress_word.kind)
        KIND_HEADER: begin
          ring_word_return        = ring_header.ret;
          filter_packet_return_en = 1'b1;
          filter_packet_return_d  = ring_header.ret;
        end
        KIND_PAYLOAD: begin
          ring_word_return = filter_packet_return_q;
        end
        KIND_TRAILER: begin
          ring_word_return        = filter_packet_return_q;
          filter_packet_return_en = 1'b1;
          filter_packet_return_d  = 1'b0;
        end
        default: begin
          ring_word_return = 1'b0;
        end
      endcase
    end
  end

  assign filter_crc_word_d = ring_word_return ? ring_egress_word : '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      filter_packet_return_q <= 1'b0;
    end else if (filter_packet_return_en) begin
      filter_packet_return_q <= filter_packet_return_d;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      filter_crc_word_c1 <= '0;
    end else begin
      filter_crc_word_c1 <= filter_crc_word_d;
    end
  end

  // crc regeneration
  assign crc_word_header = filter_crc_word_c1.valid && (filter_crc_word_c1.kind == KIND_HEADER);
  assign crc_word_trailer = filter_crc_word_c1.valid && (filter_crc_word_c1.kind == KIND_TRAILER);
  assign crc_state_en = filter_crc_word_c1.valid && !crc_word_trailer;
  assign crc_state_d = crc32_word(crc_word_header ? CrcInit : crc_state_q, filter_crc_word_c1.data);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      crc_state_q <= CrcInit;
    end else if (crc_state_en) begin
      crc_state_q <= crc_state_d;
    end
  end

  // a bad trailer leaves as the inverse of the correct one
  assign crc_final_data = crc_state_q ^ CrcFinalXor;
  assign crc_trailer_data = filter_crc_word_c1.trailer_ok ? crc_final_data : crc_state_q;
  assign crc_output_data = crc_word_trailer ? crc_trailer_data : filter_crc_word_c1.data;

  // route by source
  assign crc_tp_select = filter_crc_word_c1.valid &&
      ((filter_crc_word_c1.source == SRC_TEST_PORT) || (filter_crc_word_c1.source == SRC_TAP));
  assign crc_axis_select = filter_crc_word_c1.valid && (filter_crc_word_c1.source == SRC_AXIS);

  assign egress_axis_word_d.valid = crc_axis_select;
  assign egress_axis_word_d.last = crc_axis_select && crc_word_trailer;
  assign egress_axis_word_d.data = crc_axis_select ? crc_output_data : '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      egress_tp_valid_c2  <= 1'b0;
      egress_tp_data_c2   <= '0;
      egress_axis_word_c2 <= '0;
    end else begin
      egress_tp_valid_c2  <= crc_tp_select;
      egress_tp_data_c2   <= crc_tp_select ? crc_output_data : '0;
      egress_axis_word_c2 <= egress_axis_word_d;
    end
  end

  assign tp_out_valid     = egress_tp_valid_c2;
  assign tp_out_data      = egress_tp_data_c2;
  assign egress_axis_word = egress_axis_word_c2;

endmodule
