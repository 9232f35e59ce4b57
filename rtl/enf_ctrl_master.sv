module enf_ctrl_master
  import enf_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // distributor
    input  enf_ctrl_req_t  fuse_ctrl_req,
    output enf_ctrl_resp_t ctrl_fuse_resp,

    // apb bridge
    input  enf_ctrl_req_t  regs_ctrl_req,
    output logic           ctrl_regs_accept,
    output enf_ctrl_resp_t ctrl_regs_resp,

    // ring
    output enf_ctrl_word_t master_ring_word,
    input  enf_ctrl_word_t ring_master_word
);

  enf_ctrl_word_t master_word_d;
  enf_ctrl_word_t master_word_q;
  enf_ctrl_resp_t return_resp;
  logic           return_fuse;
  logic           return_regs;
  enf_ctrl_resp_t fuse_resp_q;
  enf_ctrl_resp_t regs_resp_q;

  // the returning access fields are read by the checker only
  /* verilator lint_off UNUSEDSIGNAL */
  enf_ctrl_word_t return_word;
  assign return_word = ring_master_word;
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic enf_ctrl_word_t ring_word_of(input enf_ctrl_req_t request,
                                                  input enf_ctrl_requester_e requester);
    enf_ctrl_word_t word;
    word           = '0;
    word.valid     = request.valid;
    word.requester = requester;
    word.op        = request.op;
    word.node      = request.node;
    word.addr      = request.addr;
    word.data      = request.data;
    return word;
  endfunction

  // entry, distributor first
  assign ctrl_regs_accept = regs_ctrl_req.valid && !fuse_ctrl_req.valid;

  always_comb begin
    master_word_d = '0;
    if (fuse_ctrl_req.valid) begin
      master_word_d = ring_word_of(fuse_ctrl_req, CTRL_REQUESTER_FUSE);
    end else if (regs_ctrl_req.valid) begin
      master_word_d = ring_word_of(regs_ctrl_req, CTRL_REQUESTER_APB);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      master_word_q <= '0;
    end else begin
      master_word_q <= master_word_d;
    end
  end

  assign master_ring_word = master_word_q;

  // returning words
  // a word that comes back without the response bit was answered by no node, so it is an error
  assign return_resp.valid = 1'b1;
  assign return_resp.error = return_word.error || !return_word.response;
  assign return_resp.data = return_resp.error ? '0 : return_word.data;
  assign return_fuse = return_word.valid && return_word.requester == CTRL_REQUESTER_FUSE;
  assign return_regs = return_word.valid && return_word.requester == CTRL_REQUESTER_APB;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fuse_resp_q <= '0;
      regs_resp_q <= '0;
    end else begin
      fuse_resp_q <= return_fuse ? return_resp : '0;
      regs_resp_q <= return_regs ? return_resp : '0;
    end
  end

  assign ctrl_fuse_resp = fuse_resp_q;
  assign ctrl_regs_resp = regs_resp_q;

endmodule
