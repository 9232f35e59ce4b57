module enf_node_cfg_checker
  import enf_pkg::*;
  import enf_node_pkg::*;
(
    input logic                                                    clk,
    input logic                                                    rst_n,
    // only the framing fields and the opcode are read
    /* verilator lint_off UNUSEDSIGNAL */
    input enf_ring_word_t                                          router_cfg_word,
    /* verilator lint_on UNUSEDSIGNAL */
    input enf_cfg_stage_write_t                                    regs_cfg_stage,
    input logic                                                    regs_cfg_commit,
    input logic                 [CfgStageWords-1:0][WordWidth-1:0] cfg_regs_stage,
    input enf_cfg_t                                                cfg_status_config,
    input logic                                                    cfg_status_valid,
    input logic                                                    cfg_status_error,
    input enf_cfg_t                                                cfg_header_config,
    input logic                                                    cfg_header_valid
);

  // properties sample the reset synchronously, the design resets asynchronously
  /* verilator lint_off SYNCASYNCNET */

  logic reset_seen;

  enf_first_reset_monitor u_first_reset_monitor (
      .clk       (clk),
      .rst_n     (rst_n),
      .reset_seen(reset_seen)
  );

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n || !reset_seen);

  logic                                                    running_q;
  logic                                                    good_trailer;
  logic                                                    previous_good_trailer_q;
  logic                                                    earlier_good_trailer_q;
  logic                                                    previous_commit_q;
  enf_cfg_stage_write_t                                    previous_stage_write_q;
  logic                 [CfgStageWords-1:0][WordWidth-1:0] previous_stage_q;
  enf_cfg_t                                                previous_config_q;
  logic                                                    previous_valid_q;
  logic                                                    previous_error_q;
  // only the opcode is read
  /* verilator lint_off UNUSEDSIGNAL */
  enf_header_t                                             word_header;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                                    cfg_open_q;
  logic                                                    previous_cfg_trailer_q;

  assign good_trailer = router_cfg_word.valid && router_cfg_word.kind == KIND_TRAILER &&
      router_cfg_word.trailer_ok;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      running_q               <= 1'b0;
      previous_good_trailer_q <= 1'b0;
      earlier_good_trailer_q  <= 1'b0;
      previous_commit_q       <= 1'b0;
      previous_stage_write_q  <= '0;
      previous_stage_q        <= '0;
      previous_config_q       <= '0;
      previous_valid_q        <= 1'b0;
      previous_error_q        <= 1'b0;
    end else begin
      running_q               <= 1'b1;
      previous_good_trailer_q <= good_trailer;
      earlier_good_trailer_q  <= previous_good_trailer_q;
      previous_commit_q       <= regs_cfg_commit;
      previous_stage_write_q  <= regs_cfg_stage;
      previous_stage_q        <= cfg_regs_stage;
      previous_config_q       <= cfg_status_config;
      previous_valid_q        <= cfg_status_valid;
      previous_error_q        <= cfg_status_error;
    end
  end

  // cfg packets at this node
  assign word_header = enf_header_t'(router_cfg_word.data);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cfg_open_q             <= 1'b0;
      previous_cfg_trailer_q <= 1'b0;
    end else begin
      if (router_cfg_word.valid && router_cfg_word.kind == KIND_HEADER) begin
        cfg_open_q <= word_header.opcode == OP_CFG;
      end else if (router_cfg_word.valid && router_cfg_word.kind == KIND_TRAILER) begin
        cfg_open_q <= 1'b0;
      end
      previous_cfg_trailer_q <= good_trailer && cfg_open_q;
    end
  end

  // staged words change only by their own write
  for (genvar word = 0; word < CfgStageWords; word++) begin : g_stage
    a_stage_word :
    assert property (running_q |-> cfg_regs_stage[word] ==
        (previous_stage_write_q.valid && int'(previous_stage_write_q.index) == word ?
        previous_stage_write_q.data : previous_stage_q[word]));
  end

  // a register commit takes the staged words unless a packet commits with it or a cycle before
  a_commit_takes_stage :
  assert property (running_q && previous_commit_q && !previous_good_trailer_q &&
      !earlier_good_trailer_q |-> cfg_status_config == enf_cfg_t'(previous_stage_q));

  // a header meets a register commit of its own cycle
  a_header_meets_stage :
  assert property (regs_cfg_commit && !good_trailer && !previous_good_trailer_q |->
      cfg_header_config == enf_cfg_t'(cfg_regs_stage));

  a_header_meets_config :
  assert property (!regs_cfg_commit |->
      cfg_header_config == cfg_status_config && cfg_header_valid == cfg_status_valid);

  // the configuration in force changes only at a commit
  a_config_kept :
  assert property (running_q && !previous_commit_q && !previous_good_trailer_q |->
      cfg_status_config == previous_config_q && cfg_status_valid == previous_valid_q &&
      cfg_status_error == previous_error_q);

  a_valid_or_error :
  assert property (!(cfg_status_valid && cfg_status_error));

  a_valid_not_off :
  assert property (cfg_status_valid |-> cfg_status_config.slice.mode != SCAN_OFF);

  c_commit :
  cover property (running_q && previous_commit_q && !previous_good_trailer_q);

  c_stream_after_cfg :
  cover property (previous_cfg_trailer_q && router_cfg_word.valid &&
      router_cfg_word.kind == KIND_HEADER && word_header.opcode == OP_STREAM);

  c_config_refused :
  cover property (running_q && cfg_status_error && !previous_error_q);

  /* verilator lint_on SYNCASYNCNET */

endmodule

bind enf_node_cfg enf_node_cfg_checker u_enf_node_cfg_checker (
    .clk              (clk),
    .rst_n            (rst_n),
    .router_cfg_word  (router_cfg_word),
    .regs_cfg_stage   (regs_cfg_stage),
    .regs_cfg_commit  (regs_cfg_commit),
    .cfg_regs_stage   (cfg_regs_stage),
    .cfg_status_config(cfg_status_config),
    .cfg_status_valid (cfg_status_valid),
    .cfg_status_error (cfg_status_error),
    .cfg_header_config(cfg_header_config),
    .cfg_header_valid (cfg_header_valid)
);
