module enf_sched
  import enf_pkg::*;
#(
    parameter int unsigned NODE_COUNT = 64
) (
    input logic clk,
    input logic rst_n,

    input  logic [NODE_COUNT-1:0][LaneCountWidth-1:0] node_sched_request,
    output logic [NODE_COUNT-1:0][LaneCountWidth-1:0] sched_node_grant,

    input  logic [BistCapWidth-1:0] regs_sched_cap,
    input  logic                    fuse_sched_hold,
    output logic                    sched_fuse_active,
    output logic [   WordWidth-1:0] sched_regs_status,
    output logic                    sched_regs_idle
);

  localparam int unsigned PointerWidth = NodeIdWidth;
  localparam int unsigned LanesWidth = BistCapWidth + 1;
  localparam int unsigned SessionWidth = 7;
  localparam int unsigned LaneChoices = 2 ** LaneCountWidth;
  localparam int unsigned TreeLeaves = NODE_COUNT > 1 ? 2 ** $clog2(NODE_COUNT) : 2;

  typedef struct packed {
    logic [7:0]              reserved;
    logic [PointerWidth-1:0] pointer;
    logic                    hold;
    logic                    waiting;
    logic [SessionWidth-1:0] sessions;
    logic [BistCapWidth-1:0] lanes;
  } enf_sched_status_t;

  logic              [    NODE_COUNT-1:0][LaneCountWidth-1:0] grant_q;
  logic              [    NODE_COUNT-1:0][LaneCountWidth-1:0] grant_d;
  logic              [    NODE_COUNT-1:0]                     grant_enable;
  logic              [    NODE_COUNT-1:0][LaneCountWidth-1:0] want;
  logic              [    NODE_COUNT-1:0]                     requesting;
  logic              [    NODE_COUNT-1:0]                     holding;
  logic              [    NODE_COUNT-1:0]                     pending;
  logic              [    NODE_COUNT-1:0]                     releasing;
  logic              [    NODE_COUNT-1:0]                     fits;
  logic              [    NODE_COUNT-1:0]                     at_or_after;
  logic              [    NODE_COUNT-1:0]                     pending_upper;
  logic              [    NODE_COUNT-1:0]                     selected;
  logic              [    NODE_COUNT-1:0]                     award;
  logic                                                       granted;
  logic              [LaneCountWidth-1:0]                     award_lanes;
  logic              [  PointerWidth-1:0]                     selected_index;
  logic              [  PointerWidth-1:0]                     pointer_q;
  logic              [  PointerWidth-1:0]                     pointer_d;
  logic              [    LanesWidth-1:0]                     lanes_q;
  logic              [    LanesWidth-1:0]                     lanes_d;
  logic              [    LanesWidth-1:0]                     lanes_released;
  logic              [    LanesWidth-1:0]                     lanes_kept;
  logic              [   LaneChoices-1:0][    LanesWidth-1:0] lanes_choice;
  logic              [  SessionWidth-1:0]                     sessions;
  logic              [  BistCapWidth-1:0]                     cap;
  logic              [LaneCountWidth-1:0]                     cap_lanes;
  logic              [LaneCountWidth-1:0]                     room;
  logic              [    LanesWidth-1:0]                     room_wide;
  logic                                                       active_q;
  logic                                                       active_d;
  logic                                                       idle_q;
  enf_sched_status_t                                          status;

  // lowest set bit, with a log-depth prefix or
  function automatic logic [NODE_COUNT-1:0] first_set(input logic [NODE_COUNT-1:0] bits);
    logic [NODE_COUNT-1:0] below;
    below = bits << 1;
    for (int unsigned step = 1; step < NODE_COUNT; step = step * 2) begin
      below = below | (below << step);
    end
    return bits & ~below;
  endfunction

  // one-hot to index
  function automatic logic [PointerWidth-1:0] index_of(input logic [NODE_COUNT-1:0] one_hot);
    logic [PointerWidth-1:0] index;
    index = '0;
    for (int unsigned node = 0; node < NODE_COUNT; node++) begin
      index = index | (one_hot[node] ? PointerWidth'(node) : '0);
    end
    return index;
  endfunction

  // a cap of 0 acts as 1
  assign cap = regs_sched_cap == '0 ? BistCapWidth'(1) : regs_sched_cap;
  assign cap_lanes = cap > BistCapWidth'(7) ? LaneCountWidth'(7) : LaneCountWidth'(cap);

  // lanes left under the cap, clipped to the largest request
  assign room_wide = lanes_q >= LanesWidth'(cap) ? '0 : LanesWidth'(cap) - lanes_q;
  assign room = room_wide > LanesWidth'(7) ? LaneCountWidth'(7) : LaneCountWidth'(room_wide);

  // per-node terms
  always_comb begin
    for (int unsigned node = 0; node < NODE_COUNT; node++) begin
      requesting[node] = node_sched_request[node] != '0;
      holding[node] = grant_q[node] != '0;
      pending[node] = requesting[node] && !holding[node];
      releasing[node] = holding[node] && !requesting[node];
      want[node] = node_sched_request[node] < cap_lanes ? node_sched_request[node] : cap_lanes;
      fits[node] = want[node] <= room;
      at_or_after[node] = PointerWidth'(node) >= pointer_q;
    end
  end

  // look at the first pending node at or after the pointer, with wrap-around
  assign pending_upper = pending & at_or_after;
  assign selected = pending_upper != '0 ? first_set(pending_upper) : first_set(pending);
  assign award = fuse_sched_hold ? '0 : selected & fits;
  assign granted = award != '0;
  assign selected_index = index_of(selected);

  always_comb begin
    award_lanes = '0;
    for (int unsigned node = 0; node < NODE_COUNT; node++) begin
      award_lanes = award_lanes | (award[node] ? want[node] : '0);
    end
  end

  always_comb begin
    pointer_d = pointer_q;
    if (granted) begin
      pointer_d = 32'(selected_index) == NODE_COUNT - 1 ? '0 : selected_index + 1'b1;
    end
  end

  // grants hold until the request falls
  always_comb begin
    for (int unsigned node = 0; node < NODE_COUNT; node++) begin
      grant_enable[node] = award[node] || releasing[node];
      grant_d[node] = award[node] ? want[node] : '0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      grant_q <= '0;
    end else begin
      for (int unsigned node = 0; node < NODE_COUNT; node++) begin
        if (grant_enable[node]) begin
          grant_q[node] <= grant_d[node];
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pointer_q <= '0;
    end else if (granted) begin
      pointer_q <= pointer_d;
    end
  end

  // lanes in use, kept as a running sum of the grants
  always_comb begin
    logic [LanesWidth-1:0] tree[2*TreeLeaves-1];
    for (int unsigned leaf = 0; leaf < TreeLeaves; leaf++) begin
      tree[TreeLeaves-1+leaf] = '0;
      if (leaf < NODE_COUNT) begin
        tree[TreeLeaves-1+leaf] = releasing[leaf] ? LanesWidth'(grant_q[leaf]) : '0;
      end
    end
    for (int branch = int'(TreeLeaves) - 2; branch >= 0; branch--) begin
      tree[branch] = tree[2*branch+1] + tree[2*branch+2];
    end
    lanes_released = tree[0];
  end

  // the award arrives late, so every possible sum is formed ahead of it
  assign lanes_kept = lanes_q - lanes_released;

  always_comb begin
    for (int unsigned lanes = 0; lanes < LaneChoices; lanes++) begin
      lanes_choice[lanes] = lanes_kept + LanesWidth'(lanes);
    end
  end

  assign lanes_d = lanes_choice[award_lanes];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lanes_q <= '0;
    end else if (granted || releasing != '0) begin
      lanes_q <= lanes_d;
    end
  end

  // sessions, for the status word only
  always_comb begin
    logic [SessionWidth-1:0] tree[2*TreeLeaves-1];
    for (int unsigned leaf = 0; leaf < TreeLeaves; leaf++) begin
      tree[TreeLeaves-1+leaf] = '0;
      if (leaf < NODE_COUNT) begin
        tree[TreeLeaves-1+leaf] = SessionWidth'(holding[leaf]);
      end
    end
    for (int branch = int'(TreeLeaves) - 2; branch >= 0; branch--) begin
      tree[branch] = tree[2*branch+1] + tree[2*branch+2];
    end
    sessions = tree[0];
  end

  // idle pulse when the last grant drops
  assign active_d = granted || (holding & ~releasing) != '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q <= 1'b0;
      idle_q   <= 1'b0;
    end else begin
      active_q <= active_d;
      idle_q   <= active_q && !active_d;
    end
  end

  assign sched_node_grant  = grant_q;
  assign sched_fuse_active = active_q;
  assign sched_regs_idle   = idle_q;

  // status word
  always_comb begin
    status          = '0;
    status.lanes    = lanes_q[BistCapWidth-1:0];
    status.sessions = sessions;
    status.waiting  = pending != '0;
    status.hold     = fuse_sched_hold;
    status.pointer  = pointer_q;
  end

  assign sched_regs_status = status;

endmodule
