module enf_sched_checker
  import enf_pkg::*;
#(
    parameter int unsigned NODE_COUNT = 64
) (
    // only some fields of the ports are checked
    /* verilator lint_off UNUSEDSIGNAL */
    input logic                                        clk,
    input logic                                        rst_n,
    input logic [  NODE_COUNT-1:0][LaneCountWidth-1:0] node_sched_request,
    input logic [  NODE_COUNT-1:0][LaneCountWidth-1:0] sched_node_grant,
    input logic [BistCapWidth-1:0]                     regs_sched_cap,
    input logic                                        fuse_sched_hold,
    input logic                                        sched_fuse_active,
    input logic [   WordWidth-1:0]                     sched_regs_status,
    input logic                                        sched_regs_idle,
    input logic [  BistCapWidth:0]                     lanes_q
    /* verilator lint_on UNUSEDSIGNAL */
);

  // properties sample the reset synchronously, the design resets asynchronously
  /* verilator lint_off SYNCASYNCNET */

  localparam int unsigned WaitWidth = $clog2(NODE_COUNT + 1) + 1;

  logic                                       reset_seen;
  logic                                       checks_off;
  logic [           31:0]                     lanes_in_use;
  logic [           31:0]                     cap;
  logic [ NODE_COUNT-1:0]                     pending;
  logic [ NODE_COUNT-1:0]                     appeared;
  logic [ NODE_COUNT-1:0][LaneCountWidth-1:0] request_prev_q;
  logic [ NODE_COUNT-1:0][LaneCountWidth-1:0] grant_prev_q;
  logic [           31:0]                     lanes_prev_q;
  logic [           31:0]                     cap_prev_q;
  logic                                       hold_prev_q;

  logic [NodeIdWidth-1:0]                     pointer;
  logic [           31:0]                     lanes_free;
  logic [ NODE_COUNT-1:0][              31:0] want;
  logic [ NODE_COUNT-1:0][              31:0] want_prefix;
  logic [ NODE_COUNT-1:0][              31:0] lanes_needed;
  logic [ NODE_COUNT-1:0][              31:0] distance;
  logic [ NODE_COUNT-1:0]                     ready;
  logic [ NODE_COUNT-1:0]                     pending_prev_q;
  logic [ NODE_COUNT-1:0]                     passed_other;
  logic [ NODE_COUNT-1:0][     WaitWidth-1:0] passed;
  logic [ NODE_COUNT-1:0][     WaitWidth-1:0] passed_q;
  logic [ NODE_COUNT-1:0][     WaitWidth-1:0] wait_q;

  enf_first_reset_monitor u_first_reset_monitor (
      .clk       (clk),
      .rst_n     (rst_n),
      .reset_seen(reset_seen)
  );

  assign checks_off = !rst_n || !reset_seen;

  assign cap = regs_sched_cap == '0 ? 32'd1 : 32'(regs_sched_cap);

  always_comb begin
    lanes_in_use = '0;
    for (int unsigned node = 0; node < NODE_COUNT; node++) begin
      lanes_in_use += 32'(sched_node_grant[node]);
      pending[node]  = node_sched_request[node] != '0 && sched_node_grant[node] == '0;
      appeared[node] = sched_node_grant[node] != '0 && grant_prev_q[node] == '0;
    end
  end

  // lanes that a waiting node and the waiting nodes ahead of it in round-robin order need
  assign pointer = sched_regs_status[23:18];
  assign lanes_free = lanes_in_use >= cap ? 0 : cap - lanes_in_use;

  always_comb begin
    logic [31:0] before_pointer;
    logic [31:0] total;
    total = 0;
    for (int unsigned node = 0; node < NODE_COUNT; node++) begin
      want[node] = 32'(node_sched_request[node]) < cap ? 32'(node_sched_request[node]) : cap;
      total += pending[node] ? want[node] : 0;
      want_prefix[node] = total;
    end
    before_pointer = pointer == '0 ? 0 : want_prefix[32'(pointer)-1];
    for (int unsigned node = 0; node < NODE_COUNT; node++) begin
      if (node >= 32'(pointer)) begin
        lanes_needed[node] = want_prefix[node] - before_pointer;
        distance[node] = node - 32'(pointer);
      end else begin
        lanes_needed[node] = total - before_pointer + want_prefix[node];
        distance[node] = node + NODE_COUNT - 32'(pointer);
      end
      ready[node] = !fuse_sched_hold && lanes_needed[node] <= lanes_free;
      passed_other[node] = pending_prev_q[node] && appeared != '0 && !appeared[node];
      passed[node] = (pending_prev_q[node] ? passed_q[node] : '0) + WaitWidth'(passed_other[node]);
    end
  end

  // grants to other nodes and cycles with the lanes free, per waiting node
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_prev_q <= '0;
      passed_q       <= '0;
      wait_q         <= '0;
    end else begin
      pending_prev_q <= pending;
      passed_q       <= passed;
      for (int unsigned node = 0; node < NODE_COUNT; node++) begin
        if (!pending[node]) begin
          wait_q[node] <= '0;
        end else if (ready[node] && wait_q[node] != '1) begin
          wait_q[node] <= wait_q[node] + 1'b1;
        end
      end
    end
  end

  // the previous cycle
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      request_prev_q <= '0;
      grant_prev_q   <= '0;
      lanes_prev_q   <= '0;
      cap_prev_q     <= 32'd1;
      hold_prev_q    <= 1'b0;
    end else begin
      request_prev_q <= node_sched_request;
      grant_prev_q   <= sched_node_grant;
      lanes_prev_q   <= lanes_in_use;
      cap_prev_q     <= cap;
      hold_prev_q    <= fuse_sched_hold;
    end
  end

  default clocking @(posedge clk);
  endclocking

  default disable iff (checks_off);

  for (genvar node = 0; node < NODE_COUNT; node++) begin : g_node
    // a grant goes only to a requester, with min(request, cap) lanes
    a_grant_to_requester :
    assert property (appeared[node] |-> request_prev_q[node] != '0 &&
      32'(sched_node_grant[node]) == (32'(request_prev_q[node]) < cap_prev_q ?
      32'(request_prev_q[node]) : cap_prev_q));

    // a grant holds while requested and drops in the next cycle
    a_grant_holds :
    assert property (grant_prev_q[node] != '0 && request_prev_q[node] != '0 |->
      sched_node_grant[node] == grant_prev_q[node]);

    a_grant_drops :
    assert property (grant_prev_q[node] != '0 && request_prev_q[node] == '0 |->
      sched_node_grant[node] == '0);

    // a waiting node is passed over at most NODE_COUNT-1 times, each time the pointer moves
    // closer to it, and it is granted by the NODE_COUNT-th cycle in which its lanes are free
    a_passed_approach :
    assert property (pending[node] |-> 32'(passed[node]) + distance[node] <= NODE_COUNT - 1);

    a_wait_passed :
    assert property (pending[node] |-> wait_q[node] <= passed[node]);

    a_passed_bound :
    assert property (pending[node] |-> 32'(passed[node]) <= NODE_COUNT - 1);

    a_grant_within_bound :
    assert property (pending[node] |-> 32'(wait_q[node]) <= NODE_COUNT - 1);
  end

  a_pointer_range :
  assert property (32'(pointer) < NODE_COUNT);

  a_lanes_register :
  assert property (32'(lanes_q) == lanes_in_use);

  // at most one new grant a cycle, none while held
  a_one_grant_a_cycle :
  assert property ($onehot0(appeared));

  a_hold :
  assert property (hold_prev_q |-> appeared == '0);

  // a new grant keeps the lanes within the cap at grant time, and only grants add lanes
  a_within_cap :
  assert property (appeared != '0 |-> lanes_in_use <= cap_prev_q);

  a_lanes_grow_by_grants :
  assert property (appeared == '0 |-> lanes_in_use <= lanes_prev_q);

  a_lanes_status :
  assert property (32'(sched_regs_status[8:0]) == lanes_in_use);

  a_active :
  assert property (sched_fuse_active == (lanes_in_use != 0));

  a_waiting :
  assert property (sched_regs_status[16] == (pending != '0));

  a_idle_pulse :
  assert property (sched_regs_idle == (lanes_prev_q != 0 && lanes_in_use == 0));

  c_grant_clipped :
  cover property (appeared != '0 && lanes_in_use == cap_prev_q);

  c_wait_for_cap :
  cover property (pending != '0 && !fuse_sched_hold ##1 pending != '0 && !fuse_sched_hold ##1
    pending != '0);

  /* verilator lint_on SYNCASYNCNET */

endmodule

bind enf_sched enf_sched_checker #(
    .NODE_COUNT(NODE_COUNT)
) u_enf_sched_checker (
    .clk               (clk),
    .rst_n             (rst_n),
    .node_sched_request(node_sched_request),
    .sched_node_grant  (sched_node_grant),
    .regs_sched_cap    (regs_sched_cap),
    .fuse_sched_hold   (fuse_sched_hold),
    .sched_fuse_active (sched_fuse_active),
    .sched_regs_status (sched_regs_status),
    .sched_regs_idle   (sched_regs_idle),
    .lanes_q           (lanes_q)
);
