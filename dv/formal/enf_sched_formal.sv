module enf_sched_formal
  import enf_pkg::*;
#(
    parameter int unsigned NODE_COUNT = 4
) (
    input logic clk,
    input logic rst_n,

    input logic [  NODE_COUNT-1:0][LaneCountWidth-1:0] node_sched_request,
    input logic [BistCapWidth-1:0]                     regs_sched_cap,
    input logic                                        fuse_sched_hold
);

  localparam int unsigned LanesWidth = BistCapWidth + 1;
  localparam int unsigned WaitWidth = $clog2(NODE_COUNT + 1) + 1;
  localparam logic [WaitWidth-1:0] WaitBound = WaitWidth'(NODE_COUNT - 1);

  logic [ NODE_COUNT-1:0][LaneCountWidth-1:0] sched_node_grant;
  logic [  WordWidth-1:0]                     sched_regs_status;
  // the active and idle outputs are not part of these properties
  logic                                       sched_fuse_active;
  logic                                       sched_regs_idle;

  logic                                       reset_seen;
  logic                                       checking;
  logic [ LanesWidth-1:0]                     cap;
  logic [ LanesWidth-1:0]                     cap_previous_q;
  logic [ LanesWidth-1:0]                     lanes_in_use;
  logic [ LanesWidth-1:0]                     lanes_free;
  logic [NodeIdWidth-1:0]                     pointer;
  logic [ NODE_COUNT-1:0][LaneCountWidth-1:0] grant_previous_q;
  logic [ NODE_COUNT-1:0][LaneCountWidth-1:0] want;
  logic [ NODE_COUNT-1:0]                     waiting;
  logic [ NODE_COUNT-1:0]                     appeared;
  logic [ NODE_COUNT-1:0]                     ready;
  logic [ NODE_COUNT-1:0][    LanesWidth-1:0] lanes_needed;
  logic [ NODE_COUNT-1:0]                     waiting_previous_q;
  logic [ NODE_COUNT-1:0]                     passed_other;
  logic [ NODE_COUNT-1:0][   NodeIdWidth-1:0] distance;
  logic [ NODE_COUNT-1:0][     WaitWidth-1:0] passed;
  logic [ NODE_COUNT-1:0][     WaitWidth-1:0] passed_q;
  logic [ NODE_COUNT-1:0][     WaitWidth-1:0] wait_q;

  enf_sched #(
      .NODE_COUNT(NODE_COUNT)
  ) u_sched (
      .clk               (clk),
      .rst_n             (rst_n),
      .node_sched_request(node_sched_request),
      .sched_node_grant  (sched_node_grant),
      .regs_sched_cap    (regs_sched_cap),
      .fuse_sched_hold   (fuse_sched_hold),
      .sched_fuse_active (sched_fuse_active),
      .sched_regs_status (sched_regs_status),
      .sched_regs_idle   (sched_regs_idle)
  );

  // the trace starts in reset
  enf_first_reset_monitor u_first_reset_monitor (
      .clk       (clk),
      .rst_n     (rst_n),
      .reset_seen(reset_seen)
  );

  always_comb begin
    assume (reset_seen || !rst_n);
  end

  assign checking = rst_n && reset_seen;

  // cap in force, 0 acts as 1
  assign cap = regs_sched_cap == '0 ? LanesWidth'(1) : LanesWidth'(regs_sched_cap);

  always_comb begin
    lanes_in_use = '0;
    for (int unsigned node = 0; node < NODE_COUNT; node++) begin
      lanes_in_use = lanes_in_use + LanesWidth'(sched_node_grant[node]);
      want[node] = LanesWidth'(node_sched_request[node]) < cap ? node_sched_request[node] :
          LaneCountWidth'(cap);
      waiting[node] = node_sched_request[node] != '0 && sched_node_grant[node] == '0;
      appeared[node] = sched_node_grant[node] != '0 && grant_previous_q[node] == '0;
    end
  end

  assign lanes_free = lanes_in_use >= cap ? '0 : cap - lanes_in_use;
  assign pointer = sched_regs_status[23:18];

  // lanes that a waiting node and the waiting nodes ahead of it in round-robin order need
  always_comb begin
    for (int unsigned node = 0; node < NODE_COUNT; node++) begin
      lanes_needed[node] = '0;
      for (int unsigned other = 0; other < NODE_COUNT; other++) begin
        if (waiting[other] && ((32'(pointer) <= node) ?
            (32'(pointer) <= other && other <= node) :
            (other <= node || 32'(pointer) <= other))) begin
          lanes_needed[node] = lanes_needed[node] + LanesWidth'(want[other]);
        end
      end
      ready[node] = !fuse_sched_hold && lanes_needed[node] <= lanes_free;
    end
  end

  // round-robin distance from the pointer, and grants to other nodes decided while waiting
  always_comb begin
    for (int unsigned node = 0; node < NODE_COUNT; node++) begin
      distance[node] = 32'(pointer) <= node ? NodeIdWidth'(node) - pointer :
          NodeIdWidth'(node + NODE_COUNT) - pointer;
      passed_other[node] = waiting_previous_q[node] && appeared != '0 && !appeared[node];
      passed[node] = (waiting_previous_q[node] ? passed_q[node] : '0) +
          WaitWidth'(passed_other[node]);
    end
  end

  // per waiting node, cycles with its lanes free
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cap_previous_q     <= LanesWidth'(1);
      grant_previous_q   <= '0;
      waiting_previous_q <= '0;
      passed_q           <= '0;
      wait_q             <= '0;
    end else begin
      cap_previous_q     <= cap;
      grant_previous_q   <= sched_node_grant;
      waiting_previous_q <= waiting;
      passed_q           <= passed;
      for (int unsigned node = 0; node < NODE_COUNT; node++) begin
        if (!waiting[node]) begin
          wait_q[node] <= '0;
        end else if (ready[node] && wait_q[node] != '1) begin
          wait_q[node] <= wait_q[node] + 1'b1;
        end
      end
    end
  end

  // properties
  always_comb begin
    if (checking) begin
      f_lanes_status :
      assert (sched_regs_status[BistCapWidth-1:0] == lanes_in_use[BistCapWidth-1:0]);
      f_lanes_register : assert (u_sched.lanes_q == lanes_in_use);
      f_pointer_range : assert (32'(pointer) < NODE_COUNT);
      f_within_cap : assert (appeared == '0 || lanes_in_use <= cap_previous_q);
    end
  end

  for (genvar node = 0; node < NODE_COUNT; node++) begin : g_node
    always_comb begin
      if (checking) begin
        f_passed_approach :
        assert (!waiting[node] || 32'(passed[node]) + 32'(distance[node]) <= NODE_COUNT - 1);
        f_wait_passed : assert (!waiting[node] || wait_q[node] <= passed[node]);
        f_passed_bound : assert (!waiting[node] || passed[node] <= WaitBound);
        f_grant_within_bound : assert (!waiting[node] || wait_q[node] <= WaitBound);
      end
    end
  end

  // reachability
  always_comb begin
    if (checking) begin
      c_cap_reached : cover (appeared != '0 && lanes_in_use == cap_previous_q);
      c_longest_wait : cover (waiting[0] && ready[0] && wait_q[0] == WaitBound);
      c_blocked_ahead : cover (waiting[1] && !ready[1] && passed[1] == WaitBound);
    end
  end

endmodule
