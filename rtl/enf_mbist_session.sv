module enf_mbist_session
  import enf_pkg::*;
  import enf_mbist_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // accepted packet
    input logic                      decode_session_accept,
    input logic [    MemPerNode-1:0] decode_session_select,
    input logic [LaneCountWidth-1:0] decode_session_lanes,

    input logic                  router_mbist_enabled,
    input logic [MemPerNode-1:0] desc_session_valid,
    input logic                  repair_mbist_clear,

    // scheduler
    output logic [LaneCountWidth-1:0] node_sched_request,
    input  logic [LaneCountWidth-1:0] sched_node_grant,

    // lanes
    output enf_lane_event_t [LaneCount-1:0] session_lane_start,
    output logic                            session_lane_stop,
    input  enf_lane_done_t  [LaneCount-1:0] lane_session_done,
    output logic                            mbist_bira_abort,
    input  logic            [LaneCount-1:0] bira_mbist_idle,

    // session state
    output logic                      session_busy,
    output logic                      session_done,
    output logic                      session_fail,
    output logic [LaneCountWidth-1:0] session_lanes_requested,
    output logic [LaneCountWidth-1:0] session_lanes_granted,
    output logic [    MemPerNode-1:0] session_tested,
    output logic [    MemPerNode-1:0] session_failed,
    output logic                      session_stopped
);

  localparam int unsigned RankWidth = LaneCount;
  localparam int unsigned PrefixLevels = $clog2(MemPerNode);
  localparam int unsigned LaneIdWidth = $clog2(LaneCount);

  typedef enum logic [2:0] {
    SESSION_IDLE,
    SESSION_COUNT,
    SESSION_REQUEST,
    SESSION_RUN,
    SESSION_FINISH
  } session_state_e;

  // a rank is a thermometer code, bit j set when more than j memories lie below
  typedef logic [RankWidth-1:0] rank_t;

  session_state_e                                       state_q;
  session_state_e                                       state_d;
  logic            [    MemPerNode-1:0]                 pending_q;
  logic            [    MemPerNode-1:0]                 pending_d;
  logic            [LaneCountWidth-1:0]                 lanes_q;
  logic            [LaneCountWidth-1:0]                 request_q;
  logic            [LaneCountWidth-1:0]                 request_d;
  logic            [LaneCountWidth-1:0]                 requested_q;
  logic            [LaneCountWidth-1:0]                 granted_q;
  logic            [     LaneCount-1:0]                 active_q;
  logic            [     LaneCount-1:0]                 active_d;
  logic                                                 settle_q;
  logic                                                 done_q;
  logic                                                 fail_q;
  logic            [    MemPerNode-1:0]                 tested_q;
  logic            [    MemPerNode-1:0]                 failed_q;
  logic                                                 abort_q;
  enf_lane_event_t [     LaneCount-1:0]                 start_q;
  enf_lane_event_t [     LaneCount-1:0]                 start_d;

  logic            [LaneCountWidth-1:0]                 pending_count;
  logic            [LaneCountWidth-1:0]                 wanted;
  logic                                                 stop;
  logic            [     LaneCount-1:0]                 lane_free;
  rank_t           [    MemPerNode-1:0]                 memory_rank;
  logic            [     LaneCount-1:0][MemPerNode-1:0] candidate;
  logic            [     LaneCount-1:0]                 candidate_valid;
  logic            [     LaneCount-1:0][MemIdWidth-1:0] candidate_id;
  logic            [    MemPerNode-1:0]                 finished_mask;
  logic            [    MemPerNode-1:0]                 failed_mask;

  function automatic rank_t rank_sum(input rank_t first, input rank_t second);
    rank_t total;
    total = first | second;
    for (int unsigned low = 0; low < RankWidth; low++) begin
      for (int unsigned high = 0; high + low + 1 < RankWidth; high++) begin
        if (first[low] && second[high]) total[low+high+1] = 1'b1;
      end
    end
    return total;
  endfunction

  // pending memories below each memory, saturating at four, by parallel prefix
  always_comb begin
    rank_t level[PrefixLevels+1][MemPerNode];
    for (int unsigned memory = 0; memory < MemPerNode; memory++) begin
      level[0][memory] = memory == 0 ? '0 : rank_t'(pending_q[memory-1]);
    end
    for (int unsigned step = 0; step < PrefixLevels; step++) begin
      for (int unsigned memory = 0; memory < MemPerNode; memory++) begin
        if (memory >= (1 << step)) begin
          level[step+1][memory] = rank_sum(level[step][memory], level[step][memory-(1<<step)]);
        end else begin
          level[step+1][memory] = level[step][memory];
        end
      end
    end
    for (int unsigned memory = 0; memory < MemPerNode; memory++) begin
      memory_rank[memory] = level[PrefixLevels][memory];
    end
  end

  // the four lowest pending memories
  always_comb begin
    for (int unsigned place = 0; place < LaneCount; place++) begin
      for (int unsigned memory = 0; memory < MemPerNode; memory++) begin
        candidate[place][memory] = pending_q[memory] &&
            (place == 0 ? !memory_rank[memory][0] :
             memory_rank[memory][place-1] && !memory_rank[memory][place]);
      end
      candidate_valid[place] = candidate[place] != '0;
      candidate_id[place] = '0;
      for (int unsigned memory = 0; memory < MemPerNode; memory++) begin
        candidate_id[place] = candidate_id[place] | (candidate[place][memory] ?
            MemIdWidth'(memory) : '0);
      end
    end
  end

  // a disable stops the session while a memory is in test or waits for a lane
  assign stop = !router_mbist_enabled && (state_q == SESSION_COUNT ||
      state_q == SESSION_REQUEST || (state_q == SESSION_RUN && (pending_q != '0 || active_q != '0)));

  // lanes at or above the grant are never used
  always_comb begin
    for (int unsigned lane = 0; lane < LaneCount; lane++) begin
      lane_free[lane] = state_q == SESSION_RUN && !stop && LaneCountWidth'(lane) < granted_q &&
          (!active_q[lane] || lane_session_done[lane].valid);
    end
  end

  // free lanes take the lowest pending memories in lane order
  always_comb begin
    logic [LaneIdWidth:0] place;
    pending_d = pending_q;
    active_d  = active_q;
    start_d   = '0;
    place     = '0;
    for (int unsigned lane = 0; lane < LaneCount; lane++) begin
      if (lane_session_done[lane].valid) begin
        active_d[lane] = 1'b0;
      end
      if (lane_free[lane]) begin
        if (candidate_valid[place[LaneIdWidth-1:0]]) begin
          start_d[lane].valid  = 1'b1;
          start_d[lane].memory = candidate_id[place[LaneIdWidth-1:0]];
          active_d[lane]       = 1'b1;
          pending_d            = pending_d & ~candidate[place[LaneIdWidth-1:0]];
        end
        place = place + 1'b1;
      end
    end
    if (stop) begin
      pending_d = '0;
      active_d  = '0;
    end
  end

  // memories that completed in this cycle
  always_comb begin
    finished_mask = '0;
    failed_mask   = '0;
    for (int unsigned lane = 0; lane < LaneCount; lane++) begin
      if (lane_session_done[lane].valid) begin
        finished_mask[lane_session_done[lane].memory] = 1'b1;
        failed_mask[lane_session_done[lane].memory]   = lane_session_done[lane].failed;
      end
    end
  end

  // requested lanes, min(lanes, selected valid memories)
  always_comb begin
    pending_count = '0;
    for (int unsigned place = 0; place < LaneCount; place++) begin
      pending_count = pending_count + LaneCountWidth'(candidate_valid[place]);
    end
    wanted = pending_count < lanes_q ? pending_count : lanes_q;
  end

  // session states
  always_comb begin
    state_d   = state_q;
    request_d = request_q;
    unique case (state_q)
      SESSION_IDLE: begin
        if (decode_session_accept) begin
          state_d = SESSION_COUNT;
        end
      end
      SESSION_COUNT: begin
        if (stop) begin
          state_d = SESSION_FINISH;
        end else if (wanted == '0) begin
          state_d = SESSION_IDLE;
        end else if (sched_node_grant == '0) begin
          state_d   = SESSION_REQUEST;
          request_d = wanted;
        end
      end
      SESSION_REQUEST: begin
        if (stop) begin
          state_d   = SESSION_FINISH;
          request_d = '0;
        end else if (sched_node_grant != '0) begin
          state_d = SESSION_RUN;
        end
      end
      SESSION_RUN: begin
        if (stop || (pending_q == '0 && active_q == '0)) begin
          state_d   = SESSION_FINISH;
          request_d = '0;
        end
      end
      // the bira lowers idle in the cycle after a done pulse, so idle is read one cycle later
      SESSION_FINISH: begin
        if (settle_q && bira_mbist_idle == '1) begin
          state_d = SESSION_IDLE;
        end
      end
      default: begin
        state_d = SESSION_IDLE;
      end
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q   <= SESSION_IDLE;
      request_q <= '0;
      settle_q  <= 1'b0;
      abort_q   <= 1'b0;
      pending_q <= '0;
      active_q  <= '0;
      start_q   <= '0;
    end else begin
      state_q   <= state_d;
      request_q <= request_d;
      settle_q  <= state_q == SESSION_FINISH;
      abort_q   <= stop;
      start_q   <= start_d;
      active_q  <= active_d;
      if (state_q == SESSION_IDLE && decode_session_accept) begin
        pending_q <= decode_session_select & desc_session_valid;
      end else begin
        pending_q <= pending_d;
      end
    end
  end

  // command fields of the session
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lanes_q     <= '0;
      requested_q <= '0;
      granted_q   <= '0;
    end else if (state_q == SESSION_IDLE && decode_session_accept) begin
      lanes_q     <= decode_session_lanes;
      requested_q <= '0;
      granted_q   <= '0;
    end else begin
      if (state_q == SESSION_COUNT && state_d == SESSION_REQUEST) begin
        requested_q <= wanted;
      end
      if (state_q == SESSION_REQUEST && state_d == SESSION_RUN) begin
        granted_q <= sched_node_grant;
      end
    end
  end

  // results, kept until the results are cleared
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done_q   <= 1'b0;
      fail_q   <= 1'b0;
      tested_q <= '0;
      failed_q <= '0;
    end else begin
      if (repair_mbist_clear) begin
        done_q   <= 1'b0;
        fail_q   <= 1'b0;
        tested_q <= finished_mask;
        failed_q <= failed_mask;
      end else begin
        tested_q <= tested_q | finished_mask;
        failed_q <= failed_q | failed_mask;
        fail_q   <= fail_q || failed_mask != '0;
        if (state_q == SESSION_IDLE && decode_session_accept) begin
          done_q <= 1'b0;
        end else if (state_q != SESSION_IDLE && state_d == SESSION_IDLE) begin
          done_q <= 1'b1;
        end
      end
    end
  end

  assign node_sched_request      = request_q;
  assign session_lane_start      = start_q;
  assign session_lane_stop       = stop;
  assign mbist_bira_abort        = abort_q;
  assign session_busy            = state_q != SESSION_IDLE;
  assign session_done            = done_q;
  assign session_fail            = fail_q;
  assign session_lanes_requested = requested_q;
  assign session_lanes_granted   = granted_q;
  assign session_tested          = tested_q;
  assign session_failed          = failed_q;
  assign session_stopped         = stop;

endmodule
