module enf_node_status
  import enf_pkg::*;
  import enf_scan_pkg::*;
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
    input enf_node_flags_t                          partition_status_flags,
    input enf_cfg_t                                 cfg_status_config,
    input logic                [PatternIdWidth-1:0] scan_status_held_pattern,
    input logic                                     scan_status_held_valid,
    input enf_scan_results_t                        scan_status_results,
    input enf_scan_log_entry_t [  ScanLogDepth-1:0] scan_status_log,

    output logic [WordWidth-1:0] status_router_node_word,
    output logic [WordWidth-1:0] status_router_page_word
);

  localparam logic [PageWidth-1:0] NodePage = 4'd0;
  localparam logic [PageWidth-1:0] ScanPage = 4'd1;
  localparam logic [PageWidth-1:0] LogLowPage = 4'd2;
  localparam logic [PageWidth-1:0] LogHighPage = 4'd3;
  localparam int unsigned ListWords = PatternListDepth / 2;
  localparam int unsigned LogPageEntries = PageWords / 2;

  enf_node_status_t                                node_word;
  logic             [PageWords-1:0][WordWidth-1:0] node_page;
  logic             [PageWords-1:0][WordWidth-1:0] scan_page;
  logic             [PageWords-1:0][WordWidth-1:0] log_low_page;
  logic             [PageWords-1:0][WordWidth-1:0] log_high_page;

  function automatic logic [WordWidth-1:0] pair_word(input logic [PatternIdWidth-1:0] first,
                                                     input logic [PatternIdWidth-1:0] second);
    return {4'd0, second, 4'd0, first};
  endfunction

  // an entry is shown as two words, so each word reads only part of it
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [WordWidth-1:0] log_word_a(input enf_scan_log_entry_t entry);
    return {8'd0, entry.valid, entry.invalid, entry.chain, entry.shift};
  endfunction

  function automatic logic [WordWidth-1:0] log_word_b(input enf_scan_log_entry_t entry);
    return WordWidth'(entry.pattern);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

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

  // scan results page
  always_comb begin
    scan_page = '0;
    scan_page[1] = scan_status_results.sticky[31:0];
    scan_page[2] = scan_status_results.sticky[63:32];
    scan_page[3] = WordWidth'({
      scan_status_results.log_overflow, 3'd0, scan_status_results.log_count
    });
    scan_page[4] = WordWidth'({
      scan_status_results.unobserved_count, scan_status_results.invalid_count
    });
    for (int unsigned word = 0; word < ListWords; word++) begin
      scan_page[5+word] = pair_word(scan_status_results.invalid_list[2*word],
                                    scan_status_results.invalid_list[2*word+1]);
      scan_page[9+word] = pair_word(scan_status_results.unobserved_list[2*word],
                                    scan_status_results.unobserved_list[2*word+1]);
    end
  end

  // fail log pages, word 16 wraps to entry 0 like the select
  always_comb begin
    for (int unsigned entry = 0; entry < LogPageEntries; entry++) begin
      log_low_page[(2*entry+1)%PageWords]  = log_word_a(scan_status_log[entry]);
      log_low_page[(2*entry+2)%PageWords]  = log_word_b(scan_status_log[entry]);
      log_high_page[(2*entry+1)%PageWords] = log_word_a(scan_status_log[entry+LogPageEntries]);
      log_high_page[(2*entry+2)%PageWords] = log_word_b(scan_status_log[entry+LogPageEntries]);
    end
  end

  assign status_router_node_word = node_word;

  always_comb begin
    unique case (router_status_page)
      NodePage:    status_router_page_word = node_page[router_status_select];
      ScanPage:    status_router_page_word = scan_page[router_status_select];
      LogLowPage:  status_router_page_word = log_low_page[router_status_select];
      LogHighPage: status_router_page_word = log_high_page[router_status_select];
      default:     status_router_page_word = '0;
    endcase
  end

endmodule
