module enf_node_cfg
  import enf_pkg::*;
  import enf_node_pkg::*;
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

    // staged configuration from the node registers
    input  enf_cfg_stage_write_t                                    regs_cfg_stage,
    input  logic                                                    regs_cfg_commit,
    output logic                 [CfgStageWords-1:0][WordWidth-1:0] cfg_regs_stage,

    // committed configuration
    output enf_cfg_t cfg_status_config,
    output logic     cfg_status_valid,
    output logic     cfg_status_error,

    // configuration that a header delivered in this cycle meets
    output enf_cfg_t                  cfg_header_config,
    output logic                      cfg_header_valid,
    output logic     [GroupCount-1:0] cfg_router_groups
);

  localparam int unsigned CfgWords = int'(CfgLength);
  localparam int unsigned CfgSlotWidth = $clog2(CfgWords);

  // only the opcode is read
  /* verilator lint_off UNUSEDSIGNAL */
  enf_header_t                                   word_header;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                          word_header_valid;
  logic                                          word_payload_valid;
  logic                                          word_trailer_valid;

  logic                                          cfg_packet_q;
  logic        [    CfgWords-1:0]                shadow_seen_q;
  logic        [    CfgWords-1:0][WordWidth-1:0] shadow_words_q;
  enf_cfg_t                                      shadow;
  logic                                          shadow_capture;
  logic        [CfgSlotWidth-1:0]                shadow_slot;
  logic                                          shadow_front_legal;
  logic                                          shadow_front_legal_q;
  logic                                          shadow_capture_legal;
  logic                                          shadow_legal;

  logic        [    CfgWords-1:0][WordWidth-1:0] stage_words_q;
  enf_cfg_t                                      stage;
  logic                                          stage_front_legal;
  logic                                          stage_capture_legal;
  logic                                          stage_legal;

  logic                                          commit_packet;
  logic                                          commit_packet_q;
  logic                                          commit_stage;
  logic                                          header_stage;
  enf_cfg_t                                      commit_config;
  logic                                          commit_legal;

  enf_cfg_t                                      config_q;
  logic                                          config_valid_q;
  logic                                          config_error_q;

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

  enf_node_cfg_check #(
      .ENABLE_COMPARE(ENABLE_COMPARE)
  ) u_shadow_check (
      .check_config       (shadow),
      .check_front_legal  (shadow_front_legal),
      .check_capture_legal(shadow_capture_legal)
  );

  // the second word arrives at least two edges before the trailer, so its check is registered
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shadow_front_legal_q <= 1'b0;
    end else begin
      shadow_front_legal_q <= shadow_front_legal;
    end
  end

  assign shadow_legal = shadow_front_legal_q && shadow_capture_legal;

  // staged words
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_words_q <= '0;
    end else if (regs_cfg_stage.valid) begin
      stage_words_q[regs_cfg_stage.index] <= regs_cfg_stage.data;
    end
  end

  assign stage = enf_cfg_t'(stage_words_q);

  enf_node_cfg_check #(
      .ENABLE_COMPARE(ENABLE_COMPARE)
  ) u_stage_check (
      .check_config       (stage),
      .check_front_legal  (stage_front_legal),
      .check_capture_legal(stage_capture_legal)
  );

  // the staged words are checked from their registers, so no write path enters the check
  assign stage_legal = stage_front_legal && stage_capture_legal;

  // commit
  assign commit_packet = word_trailer_valid && router_cfg_word.trailer_ok && cfg_packet_q &&
      shadow_seen_q == '1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      commit_packet_q <= 1'b0;
    end else begin
      commit_packet_q <= commit_packet;
    end
  end

  // Words reach this block a cycle before the hop register, register writes do not. A trailer
  // committed in the previous cycle therefore sits in the hop register with the write, and wins.
  assign commit_stage  = regs_cfg_commit && !commit_packet && !commit_packet_q;
  assign commit_config = commit_packet ? shadow : stage;
  assign commit_legal  = commit_packet ? shadow_legal : stage_legal;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      config_q       <= '0;
      config_valid_q <= 1'b0;
      config_error_q <= 1'b0;
    end else if (commit_packet || commit_stage) begin
      config_q       <= commit_config;
      config_valid_q <= commit_legal && commit_config.slice.mode != SCAN_OFF;
      config_error_q <= !commit_legal;
    end
  end

  assign cfg_regs_stage = stage_words_q;
  assign cfg_status_config = config_q;
  assign cfg_status_valid = config_valid_q;
  assign cfg_status_error = config_error_q;

  // A header in this cycle already meets a register commit of this cycle. The select leaves out
  // the packet commit, which comes with a trailer and never with a header, to keep the delivered
  // word out of the path into the destination match.
  assign header_stage = regs_cfg_commit && !commit_packet_q;
  assign cfg_header_config = header_stage ? stage : config_q;
  assign cfg_header_valid = header_stage ? stage_legal && stage.slice.mode != SCAN_OFF :
      config_valid_q;
  assign cfg_router_groups = cfg_header_config.capture.groups;

endmodule
