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
    input logic          [   WordWidth-1:0] apb_pwdata,
    input logic          [             3:0] apb_pstrb,
    input logic          [             2:0] apb_pprot,
    input logic          [   WordWidth-1:0] apb_prdata,
    input logic                             apb_pready,
    input logic                             apb_pslverr,
    // the request is checked by the master's checker, only its valid bit is read here
    /* verilator lint_off UNUSEDSIGNAL */
    input enf_ctrl_req_t                    regs_ctrl_req,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                             ctrl_regs_accept,
    input logic                             window_open,
    input logic                             ctrl_regs_resp_valid
);

  // properties sample the reset synchronously, the design resets asynchronously
  /* verilator lint_off SYNCASYNCNET */

  // a window access is ready in its cycle NODE_COUNT + 3, later by the cycles it waits for the
  // window to open after a reset and by one when the distributor takes the control ring first.
  localparam int unsigned WindowWait = NODE_COUNT + 3;

  logic        reset_seen;
  logic        checks_off;
  logic        access;
  logic        window;
  logic        window_present;
  int unsigned wait_q;
  int unsigned outstanding_q;
  int unsigned request_wait_q;
  int unsigned closed_wait_q;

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
      wait_q         <= 0;
      outstanding_q  <= 0;
      request_wait_q <= 0;
      closed_wait_q  <= 0;
    end else begin
      wait_q <= access && !apb_pready ? wait_q + 1 : 0;
      outstanding_q <= outstanding_q + 32'(regs_ctrl_req.valid && ctrl_regs_accept)
          - 32'(ctrl_regs_resp_valid);
      if (!access) begin
        request_wait_q <= 0;
        closed_wait_q  <= 0;
      end else if (regs_ctrl_req.valid && !ctrl_regs_accept) begin
        request_wait_q <= request_wait_q + 1;
      end else if (window_present && !window_open) begin
        closed_wait_q <= closed_wait_q + 1;
      end
    end
  end

  default clocking @(posedge clk);
  endclocking

  a_closed_in_reset :
  assert property (disable iff (!reset_seen) !rst_n |-> !apb_pready && !apb_pslverr &&
    apb_prdata == '0);

  default disable iff (checks_off);

  // requester protocol
  a_enable_with_select :
  assert property (apb_penable |-> apb_psel);

  a_setup_then_access :
  assert property (apb_psel && !apb_penable |=> apb_psel && apb_penable);

  a_access_held :
  assert property (access && !apb_pready |=> access && $stable(
      {apb_pwrite, apb_paddr, apb_pprot}
  ) && (!apb_pwrite || $stable(
      {apb_pwdata, apb_pstrb}
  )));

  a_access_ends :
  assert property (access && apb_pready |=> !apb_penable);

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
  assert property (access && window_present |->
    wait_q <= WindowWait + request_wait_q + closed_wait_q);

  a_window_exact :
  assert property (access && window_present && apb_pready |->
    wait_q == WindowWait + request_wait_q + closed_wait_q);

  a_request_waits_once :
  assert property (request_wait_q <= 1);

  // one ring access at a time, never for a block or absent-node access
  a_one_outstanding :
  assert property (outstanding_q + 32'(regs_ctrl_req.valid) <= 1);

  a_request_from_window :
  assert property ($rose(regs_ctrl_req.valid) |-> $past(access && window_present && window_open));

  a_window_opens_late :
  assert property ($rose(window_open) |-> $past(rst_n, 4) && !$past(rst_n, 5));

  c_window_read :
  cover property (access && window_present && !apb_pwrite && apb_pready);

  c_window_closed :
  cover property (access && window_present && !window_open);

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
    .apb_pwdata          (apb_pwdata),
    .apb_pstrb           (apb_pstrb),
    .apb_pprot           (apb_pprot),
    .apb_prdata          (apb_prdata),
    .apb_pready          (apb_pready),
    .apb_pslverr         (apb_pslverr),
    .regs_ctrl_req       (regs_ctrl_req),
    .ctrl_regs_accept    (ctrl_regs_accept),
    .window_open         (window_open),
    .ctrl_regs_resp_valid(ctrl_regs_resp.valid)
);
