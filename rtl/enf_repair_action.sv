module enf_repair_action
  import enf_pkg::*;
#(
    parameter bit ENABLE_BIRA = 1'b1,
    localparam int unsigned IndexWidth = NodeIdWidth + 1
) (
    input logic clk,
    input logic rst_n,

    // delivered packet words, the source field is not needed here
    /* verilator lint_off UNUSEDSIGNAL */
    input enf_ring_word_t                  router_action_word,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic           [IndexWidth-1:0] router_action_index,

    input enf_action_req_t regs_action_req,
    input logic            mbist_repair_busy,

    output logic           repair_mbist_busy,
    output enf_cmd_error_t repair_mbist_error,

    // action strobes
    output logic action_repair_soft,
    output logic action_repair_clear,
    output logic action_results_clear
);

  localparam int unsigned CodeWidth = 4;
  localparam int unsigned ErrorDepth = 2;

  typedef struct packed {
    logic                 valid;
    logic                 reserved_set;
    logic [CodeWidth-1:0] code;
  } request_t;

  // only the opcode is read
  /* verilator lint_off UNUSEDSIGNAL */
  enf_header_t                     word_header;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                            word_header_valid;
  logic                            word_payload_valid;
  logic                            word_trailer_good;

  logic                            repair_packet_q;
  logic                            mbist_packet_q;
  logic                            payload_seen_q;
  logic           [ WordWidth-1:0] payload_q;

  request_t                        packet_request;
  request_t                        apb_request;
  logic                            mbist_trailer;
  enf_cmd_error_e                  packet_refusal;
  enf_cmd_error_e                  apb_refusal;
  logic                            start;
  logic           [ CodeWidth-1:0] start_code;

  logic                            action_valid_q;
  logic           [ CodeWidth-1:0] action_code_q;

  enf_cmd_error_t [ErrorDepth-1:0] error_q;
  // the entry past the depth is read by the checker only
  /* verilator lint_off UNUSEDSIGNAL */
  enf_cmd_error_t [  ErrorDepth:0] error_list;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                            error_update;

  function automatic enf_cmd_error_e refusal(input logic reserved_set,
                                             input logic [CodeWidth-1:0] code, input logic session,
                                             input logic action_busy);
    if (session) begin
      return CMD_ERR_SESSION_BUSY;
    end else if (action_busy) begin
      return CMD_ERR_ACTION_BUSY;
    end else if (reserved_set || code > CodeWidth'(REPAIR_CLEAR_RESULTS)) begin
      return CMD_ERR_ACTION_CODE;
    end else if (!ENABLE_BIRA && code == CodeWidth'(REPAIR_SOFT)) begin
      return CMD_ERR_NO_BIRA;
    end
    return CMD_ERR_NONE;
  endfunction

  // delivered word
  assign word_header = enf_header_t'(router_action_word.data);
  assign word_header_valid = router_action_word.valid && router_action_word.kind == KIND_HEADER;
  assign word_payload_valid = router_action_word.valid && router_action_word.kind == KIND_PAYLOAD;
  assign word_trailer_good = router_action_word.valid &&
      router_action_word.kind == KIND_TRAILER && router_action_word.trailer_ok;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      repair_packet_q <= 1'b0;
      mbist_packet_q  <= 1'b0;
    end else if (word_header_valid) begin
      repair_packet_q <= word_header.opcode == OP_REPAIR;
      mbist_packet_q  <= word_header.opcode == OP_MBIST;
    end else if (router_action_word.valid && router_action_word.kind == KIND_TRAILER) begin
      repair_packet_q <= 1'b0;
      mbist_packet_q  <= 1'b0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      payload_seen_q <= 1'b0;
    end else if (word_header_valid) begin
      payload_seen_q <= 1'b0;
    end else if (word_payload_valid && router_action_index == '0) begin
      payload_seen_q <= 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      payload_q <= '0;
    end else if (word_payload_valid && repair_packet_q && router_action_index == '0) begin
      payload_q <= router_action_word.data;
    end
  end

  // requests of this cycle
  always_comb begin
    packet_request.valid        = word_trailer_good && repair_packet_q && payload_seen_q;
    packet_request.reserved_set = payload_q[WordWidth-1:CodeWidth] != '0;
    packet_request.code         = payload_q[CodeWidth-1:0];
  end

  always_comb begin
    apb_request.valid        = regs_action_req.valid;
    apb_request.reserved_set = regs_action_req.reserved_set;
    apb_request.code         = CodeWidth'(regs_action_req.code);
  end

  assign mbist_trailer = word_trailer_good && mbist_packet_q;

  // a packet takes the cycle from an apb write, and an mbist packet counts as a session
  assign packet_refusal = refusal(
      packet_request.reserved_set, packet_request.code, mbist_repair_busy, action_valid_q
  );
  assign apb_refusal = refusal(
      apb_request.reserved_set,
      apb_request.code,
      mbist_repair_busy || mbist_trailer,
      action_valid_q || packet_request.valid
  );

  always_comb begin
    start = 1'b0;
    start_code = '0;
    if (packet_request.valid && packet_refusal == CMD_ERR_NONE) begin
      start = 1'b1;
      start_code = packet_request.code;
    end else if (apb_request.valid && apb_refusal == CMD_ERR_NONE) begin
      start = 1'b1;
      start_code = apb_request.code;
    end
  end

  // the action runs in the cycle after its request
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      action_valid_q <= 1'b0;
    end else begin
      action_valid_q <= start;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      action_code_q <= '0;
    end else if (start) begin
      action_code_q <= start_code;
    end
  end

  assign action_repair_soft = action_valid_q && action_code_q == CodeWidth'(REPAIR_SOFT);
  assign action_repair_clear = action_valid_q && action_code_q == CodeWidth'(REPAIR_CLEAR_STORE);
  assign action_results_clear = action_valid_q && action_code_q == CodeWidth'(REPAIR_CLEAR_RESULTS);
  assign repair_mbist_busy = action_valid_q;

  // refusals, two can meet in one cycle, so they leave one a cycle in order
  always_comb begin
    enf_cmd_error_t packet_error;
    enf_cmd_error_t apb_error;
    int unsigned    count;

    packet_error.valid = packet_request.valid && packet_refusal != CMD_ERR_NONE;
    packet_error.code  = packet_refusal;
    apb_error.valid    = apb_request.valid && apb_refusal != CMD_ERR_NONE;
    apb_error.code     = apb_refusal;

    error_list         = '0;
    count              = 0;
    if (error_q[1].valid) begin
      error_list[count] = error_q[1];
      count++;
    end
    if (packet_error.valid) begin
      error_list[count] = packet_error;
      count++;
    end
    if (apb_error.valid) begin
      error_list[count] = apb_error;
    end
  end

  assign error_update = error_q[0].valid || error_list[0].valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      error_q <= '0;
    end else if (error_update) begin
      error_q <= error_list[ErrorDepth-1:0];
    end
  end

  assign repair_mbist_error = error_q[0];

endmodule
