module enf_regs_checker
  import enf_pkg::*;
#(
    parameter int unsigned NODE_COUNT = 64
) (
    input logic                             clk,
    input logic                             rst_n,
    input logic                             apb_psel,
    input logic                             apb_penable,
    input logic                             apb_pwrite,
    input logic          [ApbAddrWidth-1:0] apb_paddr,
    input logic          [   WordWidth-1:0] apb_prdata,
    input logic                             apb_pready,
    input logic                             apb_pslverr,
    // the request is checked by the master's checker, only its valid bit is read here
    /* verilator lint_off UNUSEDSIGNAL */
    input enf_ctrl_req_t                    regs_ctrl_req,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                             ctrl_regs_accept,
    input logic                             ctrl_regs_resp_valid
);

  // properties sample the reset synchronously, the design resets asynchronously
  /* verilator lint_off SYNCASYNCNET */

  localparam int unsigned WindowBound = NODE_COUNT + 8;

  logic        reset_seen;
  logic        checks_off;
  logic        access;
  logic        window;
  logic        window_present;
  int unsigned wait_q;
  int unsigned outstanding_q;

  enf_first_reset_monitor u_first_reset_monitor (
      .clk       (clk),
      .rst_n     (rst_n),
      .reset_seen(reset_seen)
  );

  assign checks_off = !rst_n || !reset_seen;
  assign access = apb_psel && apb_penable;
  assign window = apb_paddr[ApbAddrWidth-1];
  assign window_present = window && 32'(apb_paddr[14:9]) < NODE_COUNT;

  // cycles of the present access, and ring accesses in flight
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wait_q        <= 0;
      outstanding_q <= 0;
    end else begin
      wait_q <= access && !apb_pready ? wait_q + 1 : 0;
      outstanding_q <= outstanding_q + 32'(regs_ctrl_req.valid && ctrl_regs_accept)
          - 32'(ctrl_regs_resp_valid);
    end
  end

  default clocking @(posedge clk);
  endclocking

  a_closed_in_reset :
  assert property (disable iff (!reset_seen) !rst_n |-> !apb_pready && !apb_pslverr &&
    apb_prdata == '0);

  default disable iff (checks_off);

  // completion
  a_ready_only_in_access :
  assert property (apb_pready |-> access);

  a_error_only_with_ready :
  assert property (apb_pslverr |-> apb_pready);

  a_data_only_with_ready :
  assert property (!apb_pready |-> apb_prdata == '0);

  a_block_no_wait :
  assert property (access && !window |-> apb_pready);

  a_absent_node_at_once :
  assert property (access && window && !window_present |-> apb_pready && apb_pslverr);

  a_window_bound :
  assert property (access && window_present |-> wait_q < WindowBound);

  // one ring access at a time, never for a block or absent-node access
  a_one_outstanding :
  assert property (outstanding_q + 32'(regs_ctrl_req.valid) <= 1);

  a_request_from_window :
  assert property ($rose(regs_ctrl_req.valid) |-> $past(access && window_present));

  c_window_read :
  cover property (access && window_present && !apb_pwrite && apb_pready);

  c_window_error :
  cover property (access && window_present && apb_pready && apb_pslverr);

  /* verilator lint_on SYNCASYNCNET */

endmodule

bind enf_regs enf_regs_checker #(
    .NODE_COUNT(NODE_COUNT)
) u_enf_regs_checker (
    .clk                 (clk),
    .rst_n               (rst_n),
    .apb_psel            (apb_psel),
    .apb_penable         (apb_penable),
    .apb_pwrite          (apb_pwrite),
    .apb_paddr           (apb_paddr),
    .apb_prdata          (apb_prdata),
    .apb_pready          (apb_pready),
    .apb_pslverr         (apb_pslverr),
    .regs_ctrl_req       (regs_ctrl_req),
    .ctrl_regs_accept    (ctrl_regs_accept),
    .ctrl_regs_resp_valid(ctrl_regs_resp.valid)
);
