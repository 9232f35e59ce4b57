module enf_mbist_decode
  import enf_pkg::*;
  import enf_mbist_pkg::*;
#(
    localparam int unsigned IndexWidth = NodeIdWidth + 1
) (
    input logic clk,
    input logic rst_n,

    // delivered packet words, the source field is not needed here
    /* verilator lint_off UNUSEDSIGNAL */
    input enf_ring_word_t                  router_mbist_word,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic           [IndexWidth-1:0] router_mbist_index,

    input logic scan_mbist_busy,
    input logic repair_mbist_busy,
    input logic session_decode_busy,

    // accepted packet
    output logic                                    decode_session_accept,
    output logic               [    MemPerNode-1:0] decode_session_select,
    output logic               [LaneCountWidth-1:0] decode_session_lanes,
    output enf_march_program_t                      decode_lane_program,
    output logic               [     WordWidth-1:0] decode_status_select,
    output logic               [     WordWidth-1:0] decode_status_setup,
    output enf_cmd_error_t                          decode_error
);

  localparam logic [LaneCountWidth-1:0] MaxLanes = LaneCountWidth'(LaneCount);
  localparam logic [ElementCountWidth-1:0] MaxElements = ElementCountWidth'(MarchElements);

  // only the opcode is read
  /* verilator lint_off UNUSEDSIGNAL */
  enf_header_t                                       word_header;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                              word_header_valid;
  logic                                              word_payload_valid;
  logic                                              word_trailer_valid;
  logic                                              trailer_good;

  logic                                              mbist_packet_q;
  logic                    [         MbistWords-1:0] seen_q;
  logic                    [          WordWidth-1:0] select_shadow_q;
  enf_mbist_setup_t                                  setup_shadow_q;
  enf_mbist_element_word_t [      MarchElements-1:0] element_shadow_q;
  logic                                              setup_legal_q;
  logic                    [      MarchElements-1:0] element_legal_q;

  logic                                              capture;
  logic                    [     MbistSlotWidth-1:0] slot;
  enf_mbist_setup_t                                  setup_word;
  enf_mbist_element_word_t                           element_word;
  logic                                              setup_legal;
  logic                                              element_legal;
  logic                    [MarchElementIdWidth-1:0] element_slot;

  enf_march_program_t                                program_shadow;
  logic                                              fields_legal;
  enf_cmd_error_e                                    refusal;
  logic                                              accept;

  enf_march_program_t                                program_q;
  logic                    [          WordWidth-1:0] select_q;
  logic                    [          WordWidth-1:0] setup_q;

  // delivered word
  assign word_header = enf_header_t'(router_mbist_word.data);
  assign word_header_valid = router_mbist_word.valid && router_mbist_word.kind == KIND_HEADER;
  assign word_payload_valid = router_mbist_word.valid && router_mbist_word.kind == KIND_PAYLOAD;
  assign word_trailer_valid = router_mbist_word.valid && router_mbist_word.kind == KIND_TRAILER;
  assign trailer_good = word_trailer_valid && router_mbist_word.trailer_ok && mbist_packet_q &&
      seen_q == '1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mbist_packet_q <= 1'b0;
    end else if (word_header_valid) begin
      mbist_packet_q <= word_header.opcode == OP_MBIST;
    end else if (word_trailer_valid) begin
      mbist_packet_q <= 1'b0;
    end
  end

  // shadow words
  assign capture = word_payload_valid && mbist_packet_q &&
      router_mbist_index < IndexWidth'(MbistWords);
  assign slot = router_mbist_index[MbistSlotWidth-1:0];
  assign setup_word = enf_mbist_setup_t'(router_mbist_word.data);
  assign element_word = enf_mbist_element_word_t'(router_mbist_word.data);
  assign element_slot = MarchElementIdWidth'(slot - MbistSlotWidth'(2));

  // the setup word always arrives before the element words
  assign setup_legal = setup_word.reserved_high == '0 && !setup_word.reserved_low &&
      setup_word.lanes != '0 && setup_word.lanes <= MaxLanes && setup_word.backgrounds != '0 &&
      setup_word.algorithm <= 3'(ALG_MATS_PLUS) &&
      (setup_word.algorithm != 3'(ALG_PROGRAM) ||
       (setup_word.element_count != '0 && setup_word.element_count <= MaxElements));

  always_comb begin
    element_legal = element_word.reserved == '0 && element_word.direction != 2'd3;
    for (int unsigned op = 0; op < MarchOpsPerElement; op++) begin
      if (OpIdWidth'(op) <= element_word.op_count && element_word.ops[op][2]) begin
        element_legal = 1'b0;
      end
    end
    if (setup_shadow_q.algorithm != 3'(ALG_PROGRAM) ||
        ElementCountWidth'(element_slot) >= setup_shadow_q.element_count) begin
      element_legal = 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seen_q           <= '0;
      select_shadow_q  <= '0;
      setup_shadow_q   <= '0;
      element_shadow_q <= '0;
      setup_legal_q    <= 1'b0;
      element_legal_q  <= '0;
    end else if (word_header_valid) begin
      seen_q <= '0;
    end else if (capture) begin
      seen_q[slot] <= 1'b1;
      if (slot == MbistSlotWidth'(0)) begin
        select_shadow_q <= router_mbist_word.data;
      end
      if (slot == MbistSlotWidth'(1)) begin
        setup_shadow_q <= setup_word;
        setup_legal_q  <= setup_legal;
      end
      if (slot >= MbistSlotWidth'(2)) begin
        element_shadow_q[element_slot] <= element_word;
        element_legal_q[element_slot]  <= element_legal;
      end
    end
  end

  // program of the shadow words
  always_comb begin
    program_shadow             = '0;
    program_shadow.backgrounds = setup_shadow_q.backgrounds;
    program_shadow.fast_column = setup_shadow_q.fast_column;
    unique case (setup_shadow_q.algorithm)
      3'(ALG_MARCH_C_MINUS): begin
        program_shadow.last_element = MarchElementIdWidth'(5);
        program_shadow.elements[0]  = march_element(1'b0, 1, MARCH_W0, MARCH_R0);
        program_shadow.elements[1]  = march_element(1'b0, 2, MARCH_R0, MARCH_W1);
        program_shadow.elements[2]  = march_element(1'b0, 2, MARCH_R1, MARCH_W0);
        program_shadow.elements[3]  = march_element(1'b1, 2, MARCH_R0, MARCH_W1);
        program_shadow.elements[4]  = march_element(1'b1, 2, MARCH_R1, MARCH_W0);
        program_shadow.elements[5]  = march_element(1'b0, 1, MARCH_R0, MARCH_R0);
      end
      3'(ALG_MATS_PLUS): begin
        program_shadow.last_element = MarchElementIdWidth'(2);
        program_shadow.elements[0]  = march_element(1'b0, 1, MARCH_W0, MARCH_R0);
        program_shadow.elements[1]  = march_element(1'b0, 2, MARCH_R0, MARCH_W1);
        program_shadow.elements[2]  = march_element(1'b1, 2, MARCH_R1, MARCH_W0);
      end
      default: begin
        program_shadow.last_element = MarchElementIdWidth'(setup_shadow_q.element_count - 1'b1);
        for (int unsigned element = 0; element < MarchElements; element++) begin
          program_shadow.elements[element].down = element_shadow_q[element].direction == 2'(DIR_DOWN);
          program_shadow.elements[element].last_op = element_shadow_q[element].op_count;
          for (int unsigned op = 0; op < MarchOpsPerElement; op++) begin
            program_shadow.elements[element].ops[op] =
                enf_march_op_e'(element_shadow_q[element].ops[op][1:0]);
          end
        end
      end
    endcase
  end

  // refusal, the lowest code of the conditions that hold
  assign fields_legal = setup_legal_q && element_legal_q == '1;

  always_comb begin
    if (scan_mbist_busy) begin
      refusal = CMD_ERR_SCAN_BUSY;
    end else if (session_decode_busy) begin
      refusal = CMD_ERR_SESSION_BUSY;
    end else if (!fields_legal) begin
      refusal = CMD_ERR_ILLEGAL;
    end else if (repair_mbist_busy) begin
      refusal = CMD_ERR_ACTION_BUSY;
    end else begin
      refusal = CMD_ERR_NONE;
    end
  end

  assign accept = trailer_good && refusal == CMD_ERR_NONE;

  // accepted command
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      program_q <= '0;
      select_q  <= '0;
      setup_q   <= '0;
    end else if (accept) begin
      program_q <= program_shadow;
      select_q  <= select_shadow_q;
      setup_q   <= setup_shadow_q;
    end
  end

  assign decode_session_accept = accept;
  assign decode_session_select = select_shadow_q;
  assign decode_session_lanes  = setup_shadow_q.lanes;
  assign decode_lane_program   = program_q;
  assign decode_status_select  = select_q;
  assign decode_status_setup   = setup_q;
  assign decode_error.valid    = trailer_good && refusal != CMD_ERR_NONE;
  assign decode_error.code     = refusal;

endmodule
