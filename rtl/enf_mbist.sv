module enf_mbist
  import enf_pkg::*;
  import enf_mbist_pkg::*;
#(
    parameter bit ENABLE_BIRA = 1'b1,
    localparam int unsigned IndexWidth = NodeIdWidth + 1
) (
    input logic clk,
    input logic rst_n,

    // delivered packet words
    input enf_ring_word_t                  router_mbist_word,
    input logic           [IndexWidth-1:0] router_mbist_index,
    input logic                            router_mbist_enabled,

    // other commands of the node
    input  logic           scan_mbist_busy,
    input  logic           repair_mbist_busy,
    input  enf_cmd_error_t repair_mbist_error,
    input  logic           repair_mbist_clear,
    output logic           mbist_scan_busy,
    output logic           mbist_repair_busy,

    // scheduler
    output logic [2:0] node_sched_request,
    input  logic [2:0] sched_node_grant,

    // memories
    output enf_mem_req_t  [MemPerNode-1:0]                   mem_req,
    input  logic          [MemPerNode-1:0][MemDataWidth-1:0] mem_rdata,
    input  enf_mem_desc_t [MemPerNode-1:0]                   mem_desc,

    // lanes to the bira
    output enf_lane_event_t [LaneCount-1:0] mbist_bira_start,
    output enf_mem_fail_t   [LaneCount-1:0] mbist_bira_fail,
    output enf_lane_event_t [LaneCount-1:0] mbist_bira_done,
    output logic                            mbist_bira_abort,
    input  logic            [LaneCount-1:0] bira_mbist_idle,

    // pages 4 to 6
    output enf_mbist_status_t                    mbist_status,
    output enf_mem_log_entry_t [MemLogDepth-1:0] mbist_status_log,
    output logic                                 mbist_irq_error
);

  localparam logic [SaturatedWidth-1:0] ErrorCountLimit = '1;
  localparam int unsigned ErrorSources = 3;

  // descriptors
  logic               [    MemPerNode-1:0]                 desc_valid;
  logic               [    MemPerNode-1:0]                 desc_valid_q;

  // decode
  logic                                                    decode_session_accept;
  logic               [    MemPerNode-1:0]                 decode_session_select;
  logic               [LaneCountWidth-1:0]                 decode_session_lanes;
  enf_march_program_t                                      decode_lane_program;
  logic               [     WordWidth-1:0]                 decode_status_select;
  logic               [     WordWidth-1:0]                 decode_status_setup;
  enf_cmd_error_t                                          decode_error;

  // session
  enf_lane_event_t    [     LaneCount-1:0]                 session_lane_start;
  logic                                                    session_lane_stop;
  logic                                                    session_busy;
  logic                                                    session_done;
  logic                                                    session_fail;
  logic               [LaneCountWidth-1:0]                 session_lanes_requested;
  logic               [LaneCountWidth-1:0]                 session_lanes_granted;
  logic               [    MemPerNode-1:0]                 session_tested;
  logic               [    MemPerNode-1:0]                 session_failed;
  logic                                                    session_stopped;
  logic               [     LaneCount-1:0]                 bira_idle;
  logic                                                    session_abort;

  // lanes
  enf_mbist_shape_t   [     LaneCount-1:0]                 march_lane_shape;
  logic               [     LaneCount-1:0][MemIdWidth-1:0] march_lane_memory;
  enf_mem_req_t       [     LaneCount-1:0]                 march_mem_req;
  enf_collar_check_t  [     LaneCount-1:0]                 march_collar_check;
  enf_mem_fail_t      [     LaneCount-1:0]                 collar_bira_fail;
  enf_mem_log_entry_t [     LaneCount-1:0]                 collar_log_entry;
  enf_lane_done_t     [     LaneCount-1:0]                 collar_lane_done;

  // log and errors
  logic               [ LogCountWidth-1:0]                 log_count;
  logic               [SaturatedWidth-1:0]                 log_overflow;
  enf_cmd_error_t     [  ErrorSources-1:0]                 error_source;
  enf_cmd_error_e                                          error_code_q;
  logic               [SaturatedWidth-1:0]                 error_count_q;
  logic                                                    error_irq_q;
  logic               [  SaturatedWidth:0]                 error_sum;
  enf_cmd_error_e                                          error_last;
  logic                                                    error_any;

  // a descriptor outside the legal shapes is treated as absent
  always_comb begin
    for (int unsigned memory = 0; memory < MemPerNode; memory++) begin
      desc_valid[memory] = mem_desc[memory].present &&
          mem_desc[memory].addr_bits <= AddrBitsWidth'(MemAddrWidth) &&
          mem_desc[memory].data_width_minus_one < 6'(MemDataWidth) &&
          mem_desc[memory].addr_bits >= AddrBitsWidth'(mem_desc[memory].column_mux_log2) &&
          mem_desc[memory].addr_bits - AddrBitsWidth'(mem_desc[memory].column_mux_log2) <=
          AddrBitsWidth'(RowWidth);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      desc_valid_q <= '0;
    end else begin
      desc_valid_q <= desc_valid;
    end
  end

  enf_mbist_decode u_decode (
      .clk                  (clk),
      .rst_n                (rst_n),
      .router_mbist_word    (router_mbist_word),
      .router_mbist_index   (router_mbist_index),
      .scan_mbist_busy      (scan_mbist_busy),
      .repair_mbist_busy    (repair_mbist_busy),
      .session_decode_busy  (session_busy),
      .decode_session_accept(decode_session_accept),
      .decode_session_select(decode_session_select),
      .decode_session_lanes (decode_session_lanes),
      .decode_lane_program  (decode_lane_program),
      .decode_status_select (decode_status_select),
      .decode_status_setup  (decode_status_setup),
      .decode_error         (decode_error)
  );

  // a build without the bira never waits for it
  assign bira_idle = ENABLE_BIRA ? bira_mbist_idle : '1;

  enf_mbist_session u_session (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .decode_session_accept  (decode_session_accept),
      .decode_session_select  (decode_session_select),
      .decode_session_lanes   (decode_session_lanes),
      .router_mbist_enabled   (router_mbist_enabled),
      .desc_session_valid     (desc_valid_q),
      .repair_mbist_clear     (repair_mbist_clear),
      .node_sched_request     (node_sched_request),
      .sched_node_grant       (sched_node_grant),
      .session_lane_start     (session_lane_start),
      .session_lane_stop      (session_lane_stop),
      .lane_session_done      (collar_lane_done),
      .mbist_bira_abort       (session_abort),
      .bira_mbist_idle        (bira_idle),
      .session_busy           (session_busy),
      .session_done           (session_done),
      .session_fail           (session_fail),
      .session_lanes_requested(session_lanes_requested),
      .session_lanes_granted  (session_lanes_granted),
      .session_tested         (session_tested),
      .session_failed         (session_failed),
      .session_stopped        (session_stopped)
  );

  // lanes
  for (genvar lane = 0; lane < LaneCount; lane++) begin : g_lane
    enf_mbist_march u_march (
        .clk                (clk),
        .rst_n              (rst_n),
        .decode_lane_program(decode_lane_program),
        .session_lane_start (session_lane_start[lane]),
        .session_lane_stop  (session_lane_stop),
        .mem_desc           (mem_desc),
        .march_lane_shape   (march_lane_shape[lane]),
        .march_lane_memory  (march_lane_memory[lane]),
        .march_mem_req      (march_mem_req[lane]),
        .march_collar_check (march_collar_check[lane])
    );

    enf_mem_collar u_collar (
        .clk               (clk),
        .rst_n             (rst_n),
        .march_collar_check(march_collar_check[lane]),
        .march_lane_shape  (march_lane_shape[lane]),
        .march_lane_memory (march_lane_memory[lane]),
        .session_lane_stop (session_lane_stop),
        .mem_rdata         (mem_rdata),
        .collar_bira_fail  (collar_bira_fail[lane]),
        .collar_log_entry  (collar_log_entry[lane]),
        .collar_lane_done  (collar_lane_done[lane])
    );

    assign mbist_bira_start[lane] = ENABLE_BIRA ? session_lane_start[lane] : '0;
    assign mbist_bira_fail[lane] = ENABLE_BIRA ? collar_bira_fail[lane] : '0;
    assign mbist_bira_done[lane].valid = ENABLE_BIRA && collar_lane_done[lane].valid;
    assign mbist_bira_done[lane].memory = ENABLE_BIRA ? collar_lane_done[lane].memory : '0;
  end

  assign mbist_bira_abort = ENABLE_BIRA && session_abort;

  // lane requests to the memory under test
  always_comb begin
    for (int unsigned memory = 0; memory < MemPerNode; memory++) begin
      mem_req[memory] = '0;
      for (int unsigned lane = 0; lane < LaneCount; lane++) begin
        mem_req[memory] = mem_req[memory] |
            (march_lane_shape[lane].select[memory] ? march_mem_req[lane] : '0);
      end
    end
  end

  enf_mem_fail_log u_fail_log (
      .clk               (clk),
      .rst_n             (rst_n),
      .collar_log_entry  (collar_log_entry),
      .repair_mbist_clear(repair_mbist_clear),
      .log_entries       (mbist_status_log),
      .log_count         (log_count),
      .log_overflow      (log_overflow)
  );

  // command errors, a stop first, then a packet, then an action
  assign error_source[0] = '{valid: session_stopped, code: CMD_ERR_STOPPED};
  assign error_source[1] = decode_error;
  assign error_source[2] = repair_mbist_error;

  always_comb begin
    error_last = error_code_q;
    error_any  = 1'b0;
    error_sum  = (SaturatedWidth + 1)'(error_count_q);
    for (int unsigned source = 0; source < ErrorSources; source++) begin
      if (error_source[source].valid) begin
        error_last = error_source[source].code;
        error_any  = 1'b1;
        error_sum  = error_sum + 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      error_code_q  <= CMD_ERR_NONE;
      error_count_q <= '0;
      error_irq_q   <= 1'b0;
    end else begin
      error_irq_q <= error_any;
      if (error_any) begin
        error_code_q <= error_last;
        error_count_q <= error_sum > (SaturatedWidth + 1)'(ErrorCountLimit) ? ErrorCountLimit :
            error_sum[SaturatedWidth-1:0];
      end
    end
  end

  // node outputs, the accepting trailer already counts as busy, so an action in that cycle is
  // refused; repair_mbist_busy must therefore not depend on mbist_repair_busy in the same cycle
  assign mbist_scan_busy   = session_busy;
  assign mbist_repair_busy = session_busy || decode_session_accept;
  assign mbist_irq_error   = error_irq_q;

  always_comb begin
    mbist_status                 = '0;
    mbist_status.lanes_requested = session_lanes_requested;
    mbist_status.lanes_granted   = session_lanes_granted;
    mbist_status.busy            = session_busy;
    mbist_status.done            = session_done;
    mbist_status.fail            = session_fail;
    mbist_status.last_error      = error_code_q;
    mbist_status.error_count     = error_count_q;
    mbist_status.select          = decode_status_select;
    mbist_status.tested          = session_tested;
    mbist_status.failed          = session_failed;
    mbist_status.log_count       = log_count;
    mbist_status.log_overflow    = log_overflow;
    mbist_status.setup           = decode_status_setup;
  end

endmodule
