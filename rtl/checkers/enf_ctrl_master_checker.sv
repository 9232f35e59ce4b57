module enf_ctrl_master_checker
  import enf_pkg::*;
#(
    parameter int unsigned NODE_COUNT = 64
) (
    // only some fields of the ports are checked
    /* verilator lint_off UNUSEDSIGNAL */
    input logic           clk,
    input logic           rst_n,
    input enf_ctrl_req_t  fuse_ctrl_req,
    input enf_ctrl_resp_t ctrl_fuse_resp,
    input enf_ctrl_req_t  regs_ctrl_req,
    input logic           ctrl_regs_accept,
    input enf_ctrl_resp_t ctrl_regs_resp,
    input enf_ctrl_word_t master_ring_word,
    input enf_ctrl_word_t ring_master_word
    /* verilator lint_on UNUSEDSIGNAL */
);

  // properties sample the reset synchronously, the design resets asynchronously
  /* verilator lint_off SYNCASYNCNET */

  // entry register, one register per node, response register
  localparam int unsigned ReturnLatency = NODE_COUNT + 2;

  typedef struct packed {
    logic                     valid;
    enf_ctrl_requester_e      requester;
    enf_ctrl_ring_op_e        op;
    logic [NodeIdWidth-1:0]   node;
    logic [CtrlAddrWidth-1:0] addr;
  } access_record_t;

  logic           reset_seen;
  logic           checks_off;
  access_record_t entry_record;
  access_record_t history_q     [ReturnLatency];
  access_record_t ring_expected;
  /* verilator lint_off UNUSEDSIGNAL */
  access_record_t resp_expected;
  /* verilator lint_on UNUSEDSIGNAL */

  enf_first_reset_monitor u_first_reset_monitor (
      .clk       (clk),
      .rst_n     (rst_n),
      .reset_seen(reset_seen)
  );

  assign checks_off = !rst_n || !reset_seen;

  // accesses that enter in this cycle
  always_comb begin
    entry_record = '0;
    if (fuse_ctrl_req.valid) begin
      entry_record = '{
          1'b1,
          CTRL_REQUESTER_FUSE,
          fuse_ctrl_req.op,
          fuse_ctrl_req.node,
          fuse_ctrl_req.addr
      };
    end else if (regs_ctrl_req.valid && ctrl_regs_accept) begin
      entry_record = '{
          1'b1,
          CTRL_REQUESTER_APB,
          regs_ctrl_req.op,
          regs_ctrl_req.node,
          regs_ctrl_req.addr
      };
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int unsigned stage = 0; stage < ReturnLatency; stage++) begin
        history_q[stage] <= '0;
      end
    end else begin
      history_q[0] <= entry_record;
      for (int unsigned stage = 1; stage < ReturnLatency; stage++) begin
        history_q[stage] <= history_q[stage-1];
      end
    end
  end

  assign ring_expected = history_q[ReturnLatency-2];
  assign resp_expected = history_q[ReturnLatency-1];

  default clocking @(posedge clk);
  endclocking

  default disable iff (checks_off);

  // requesters
  a_fuse_every_other_cycle :
  assert property (fuse_ctrl_req.valid |=> !fuse_ctrl_req.valid);

  a_regs_held_until_accept :
  assert property (regs_ctrl_req.valid && !ctrl_regs_accept |=> regs_ctrl_req.valid && $stable(
      regs_ctrl_req
  ));

  a_regs_accept_when_free :
  assert property (ctrl_regs_accept == (regs_ctrl_req.valid && !fuse_ctrl_req.valid));

  // entry in the next cycle
  a_entry :
  assert property (master_ring_word.valid == history_q[0].valid);

  a_entry_fields :
  assert property (master_ring_word.valid |->
    master_ring_word.requester == history_q[0].requester && master_ring_word.op == history_q[0].op
    && master_ring_word.node == history_q[0].node && master_ring_word.addr == history_q[0].addr
    && !master_ring_word.response && !master_ring_word.error);

  // every access returns once, in order, after exactly NODE_COUNT hops
  a_ring_return :
  assert property (ring_master_word.valid == ring_expected.valid);

  a_ring_return_fields :
  assert property (ring_master_word.valid |->
    ring_master_word.requester == ring_expected.requester && ring_master_word.op == ring_expected.op
    && ring_master_word.node == ring_expected.node && ring_master_word.addr == ring_expected.addr);

  a_ring_answered :
  assert property (ring_master_word.valid |-> ring_master_word.response);

  a_fuse_resp :
  assert property (ctrl_fuse_resp.valid ==
    (resp_expected.valid && resp_expected.requester == CTRL_REQUESTER_FUSE));

  a_regs_resp :
  assert property (ctrl_regs_resp.valid ==
    (resp_expected.valid && resp_expected.requester == CTRL_REQUESTER_APB));

  // an access answered with an error returns no data
  a_fuse_error_data :
  assert property (ctrl_fuse_resp.valid && ctrl_fuse_resp.error |-> ctrl_fuse_resp.data == '0);

  a_regs_error_data :
  assert property (ctrl_regs_resp.valid && ctrl_regs_resp.error |-> ctrl_regs_resp.data == '0);

  c_meet :
  cover property (fuse_ctrl_req.valid && regs_ctrl_req.valid);

  c_back_to_back :
  cover property (master_ring_word.valid && $past(master_ring_word.valid));

  /* verilator lint_on SYNCASYNCNET */

endmodule

// bound at the head, where the ring length is known
bind enf_head enf_ctrl_master_checker #(
    .NODE_COUNT(NODE_COUNT)
) u_ctrl_master_checker (
    .clk             (clk),
    .rst_n           (core_rst_n),
    .fuse_ctrl_req   (fuse_ctrl_req),
    .ctrl_fuse_resp  (ctrl_fuse_resp),
    .regs_ctrl_req   (regs_ctrl_req),
    .ctrl_regs_accept(ctrl_regs_accept),
    .ctrl_regs_resp  (ctrl_regs_resp),
    .master_ring_word(master_ring_word),
    .ring_master_word(ring_master_word)
);
