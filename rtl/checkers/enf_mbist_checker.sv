module enf_mbist_checker
  import enf_pkg::*;
  import enf_mbist_pkg::*;
(
    input logic                             clk,
    input logic                             rst_n,
    input logic                             router_mbist_enabled,
    input logic            [           2:0] node_sched_request,
    input logic            [           2:0] sched_node_grant,
    input enf_mem_req_t    [MemPerNode-1:0] mem_req,
    input enf_mem_desc_t   [MemPerNode-1:0] mem_desc,
    input enf_lane_event_t [ LaneCount-1:0] mbist_bira_start,
    input enf_lane_done_t  [ LaneCount-1:0] mbist_bira_done,
    input logic                             session_busy
);

  // properties sample the reset synchronously, the design resets asynchronously
  /* verilator lint_off SYNCASYNCNET */

  logic reset_seen;
  logic [LaneCount-1:0] lane_active;

  enf_first_reset_monitor u_first_reset_monitor (
      .clk       (clk),
      .rst_n     (rst_n),
      .reset_seen(reset_seen)
  );

  // memory in test on each lane
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lane_active <= '0;
    end else begin
      for (int unsigned lane = 0; lane < LaneCount; lane++) begin
        if (!router_mbist_enabled || mbist_bira_done[lane].valid) lane_active[lane] <= 1'b0;
        else if (mbist_bira_start[lane].valid) lane_active[lane] <= 1'b1;
      end
    end
  end

  logic two_port_access;

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n || !reset_seen);

  // a single-port memory takes one request a cycle
  for (genvar memory = 0; memory < MemPerNode; memory++) begin : g_memory
    a_single_port_one_request :
    assert property (!mem_desc[memory].two_port |->
        !(mem_req[memory].rd_en && mem_req[memory].wr_en));

    a_one_operation :
    assert property (!(mem_req[memory].rd_en && mem_req[memory].wr_en));
  end

  // the request is held until the engine stops, then falls to zero
  a_request_held :
  assert property (node_sched_request != '0 |=> node_sched_request == $past(
      node_sched_request
  ) || node_sched_request == '0);

  a_request_within_lanes :
  assert property (node_sched_request <= 3'(LaneCount));

  // a new request only while the grant is zero
  a_request_after_grant_fell :
  assert property ($past(
      node_sched_request
  ) == '0 && node_sched_request != '0 |-> $past(
      sched_node_grant
  ) == '0);

  a_request_only_in_session :
  assert property (node_sched_request != '0 |-> session_busy);

  // lanes start below the grant, one memory at a time
  for (genvar lane = 0; lane < LaneCount; lane++) begin : g_lane
    a_start_within_grant :
    assert property (mbist_bira_start[lane].valid |->
        sched_node_grant > 3'(lane) && node_sched_request != '0);

    a_start_on_free_lane :
    assert property (mbist_bira_start[lane].valid |-> !lane_active[lane] || $past(
        mbist_bira_done[lane].valid
    ));

    a_done_on_busy_lane :
    assert property (mbist_bira_done[lane].valid |-> lane_active[lane]);
  end

  always_comb begin
    two_port_access = 1'b0;
    for (int unsigned memory = 0; memory < MemPerNode; memory++) begin
      two_port_access = two_port_access ||
          (mem_desc[memory].two_port && (mem_req[memory].rd_en || mem_req[memory].wr_en));
    end
  end

  c_four_lanes :
  cover property (sched_node_grant == 3'(LaneCount));

  c_two_port_access :
  cover property (two_port_access);

  c_stop_in_session :
  cover property (session_busy && !router_mbist_enabled);

  /* verilator lint_on SYNCASYNCNET */

endmodule

bind enf_mbist enf_mbist_checker u_enf_mbist_checker (
    .clk                 (clk),
    .rst_n               (rst_n),
    .router_mbist_enabled(router_mbist_enabled),
    .node_sched_request  (node_sched_request),
    .sched_node_grant    (sched_node_grant),
    .mem_req             (mem_req),
    .mem_desc            (mem_desc),
    .mbist_bira_start    (session_lane_start),
    .mbist_bira_done     (collar_lane_done),
    .session_busy        (session_busy)
);
