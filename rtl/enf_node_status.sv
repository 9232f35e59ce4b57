module enf_node_status
  import enf_pkg::*;
(
    input logic [NodeIdWidth-1:0] node_id,

    // always-on state
    input logic router_status_results_lost,
    input logic router_status_enabled,
    input logic router_status_powered,

    // page and word of the next status payload word
    input logic [PageWidth-1:0] router_status_page,
    input logic [PageWidth-1:0] router_status_select,

    // partition state
    input enf_node_flags_t                      partition_status_flags,
    input enf_cfg_t                             cfg_status_config,
    input logic            [PatternIdWidth-1:0] scan_status_held_pattern,
    input logic                                 scan_status_held_valid,

    output logic [WordWidth-1:0] status_router_node_word,
    output logic [WordWidth-1:0] status_router_page_word
);

  localparam logic [PageWidth-1:0] NodePage = '0;

  enf_node_status_t                                node_word;
  logic             [PageWords-1:0][WordWidth-1:0] node_page;

  // node status word
  always_comb begin
    node_word                    = '0;
    node_word.marker             = StatusMarker;
    node_word.stream_error       = partition_status_flags.stream_error;
    node_word.repair_pending     = partition_status_flags.repair_pending;
    node_word.unrepairable       = partition_status_flags.unrepairable;
    node_word.mbist_fail         = partition_status_flags.mbist_fail;
    node_word.mbist_done         = partition_status_flags.mbist_done;
    node_word.mbist_busy         = partition_status_flags.mbist_busy;
    node_word.fail_log_overflow  = partition_status_flags.fail_log_overflow;
    node_word.capture_overrun    = partition_status_flags.capture_overrun;
    node_word.unobserved_pattern = partition_status_flags.unobserved_pattern;
    node_word.invalid_pattern    = partition_status_flags.invalid_pattern;
    node_word.scan_fail          = partition_status_flags.scan_fail;
    node_word.config_error       = partition_status_flags.config_error;
    node_word.config_valid       = partition_status_flags.config_valid;
    node_word.results_pending    = partition_status_flags.results_pending;
    node_word.results_lost       = router_status_results_lost;
    node_word.available          = 1'b1;
    node_word.node_id            = node_id;
  end

  // node page, entry n holds word n and entry 0 holds word 16
  always_comb begin
    node_page    = '0;
    node_page[1] = node_word;
    node_page[2] = cfg_status_config.slice;
    node_page[3] = cfg_status_config.chain;
    node_page[4] = cfg_status_config.capture;
    node_page[5] = WordWidth'({scan_status_held_valid, scan_status_held_pattern});
    node_page[6] = WordWidth'({router_status_powered, router_status_enabled});
  end

  assign status_router_node_word = node_word;
  assign status_router_page_word = router_status_page == NodePage ?
      node_page[router_status_select] : '0;

endmodule
