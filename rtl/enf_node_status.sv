module enf_node_status
  import enf_pkg::*;
  import enf_scan_pkg::*;
  import enf_node_pkg::*;
(
    input logic [NodeIdWidth-1:0] node_id,

    // always-on state
    input logic router_status_results_lost,
    input logic router_status_enabled,
    input logic router_status_powered,

    // page and word of the next status payload word
    input logic [PageWidth-1:0] router_status_page,
    input logic [PageWidth-1:0] router_status_select,

    // page and word of a register read, word i is page word i+1
    input logic [PageWidth-1:0] regs_status_page,
    input logic [PageWidth-1:0] regs_status_word,

    // partition state
    input enf_node_flags_t                          partition_status_flags,
    input enf_cfg_t                                 cfg_status_config,
    input logic                [PatternIdWidth-1:0] scan_status_held_pattern,
    input logic                                     scan_status_held_valid,
    input enf_scan_results_t                        scan_status_results,
    input enf_scan_log_entry_t [  ScanLogDepth-1:0] scan_status_log,
    input enf_mbist_status_t                        mbist_status,
    input enf_mem_log_entry_t  [   MemLogDepth-1:0] mbist_status_log,
    input enf_store_entry_t    [    MemPerNode-1:0] store_status_entries,

    // repair registers, always on
    input enf_repair_state_t [MemPerNode-1:0] repair_status_state,
    input logic              [MemPerNode-1:0] repair_status_unrepairable,

    // repair bits of the node status word
    output logic status_flags_repair_pending,
    output logic status_flags_unrepairable,

    output logic [WordWidth-1:0] status_router_node_word,
    output logic [WordWidth-1:0] status_router_page_word,
    output logic [WordWidth-1:0] status_regs_page_word
);

  localparam int unsigned NodePage = 0;
  localparam int unsigned ScanPage = 1;
  localparam int unsigned LogLowPage = 2;
  localparam int unsigned LogHighPage = 3;
  localparam int unsigned MbistPage = 4;
  localparam int unsigned MemLogLowPage = 5;
  localparam int unsigned MemLogHighPage = 6;
  localparam int unsigned MaskPage = 7;
  localparam int unsigned RepairPage = 8;
  localparam int unsigned StorePage = 12;
  localparam int unsigned RepairPages = 4;
  localparam int unsigned ListWords = PatternListDepth / 2;
  localparam int unsigned PageEntries = PageWords / 2;

  typedef logic [PageWords-1:0][WordWidth-1:0] page_t;

  enf_node_status_t                  node_word;
  page_t            [ PageCount-1:0] pages;
  logic             [ PageWidth-1:0] regs_select;
  logic             [MemPerNode-1:0] repairable_mask;
  logic             [MemPerNode-1:0] pending_mask;
  logic             [MemPerNode-1:0] unfused_mask;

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

  function automatic logic [WordWidth-1:0] mem_log_word_a(input enf_mem_log_entry_t entry);
    return {
      entry.valid,
      9'd0,
      entry.background,
      entry.element,
      entry.multi,
      entry.column1_valid,
      entry.column0_valid,
      entry.memory,
      entry.row
    };
  endfunction

  function automatic logic [WordWidth-1:0] mem_log_word_b(input enf_mem_log_entry_t entry);
    return {4'd0, entry.address, entry.column1, entry.column0};
  endfunction

  // repair word pair
  function automatic logic [WordWidth-1:0] rows_word(
      input enf_repair_reg_t slots, input logic [RepairSlots-1:0] fused, input logic repairable);
    return {
      repairable,
      4'd0,
      fused[1],
      slots.row1_enable,
      slots.row1,
      5'd0,
      fused[0],
      slots.row0_enable,
      slots.row0
    };
  endfunction

  function automatic logic [WordWidth-1:0] columns_word(
      input enf_repair_reg_t slots, input logic [RepairSlots-1:0] fused, input logic unrepairable);
    return {
      unrepairable,
      4'd0,
      fused[3],
      slots.column1_enable,
      1'b0,
      slots.column1,
      5'd0,
      fused[2],
      slots.column0_enable,
      1'b0,
      slots.column0
    };
  endfunction

  function automatic logic [RepairSlots-1:0] slot_enables(input enf_repair_reg_t slots);
    return {slots.column1_enable, slots.column0_enable, slots.row1_enable, slots.row0_enable};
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

  // masks of page 7
  always_comb begin
    for (int unsigned memory = 0; memory < MemPerNode; memory++) begin
      repairable_mask[memory] = store_status_entries[memory].repairable;
      pending_mask[memory] = slot_enables(store_status_entries[memory].slots) != '0;
      unfused_mask[memory] = (slot_enables(repair_status_state[memory].slots)
                              & ~repair_status_state[memory].fused) != '0;
    end
  end

  // pages, entry n of a page holds word n and entry 0 holds word 16
  always_comb begin
    pages = '0;

    pages[NodePage][1] = node_word;
    pages[NodePage][2] = cfg_status_config.slice;
    pages[NodePage][3] = cfg_status_config.chain;
    pages[NodePage][4] = cfg_status_config.capture;
    pages[NodePage][5] = WordWidth'({scan_status_held_valid, scan_status_held_pattern});
    pages[NodePage][6] = WordWidth'({router_status_powered, router_status_enabled});

    pages[ScanPage][1] = scan_status_results.sticky[31:0];
    pages[ScanPage][2] = scan_status_results.sticky[63:32];
    pages[ScanPage][3] = WordWidth'({
      scan_status_results.log_overflow, 3'd0, scan_status_results.log_count
    });
    pages[ScanPage][4] = WordWidth'({
      scan_status_results.unobserved_count, scan_status_results.invalid_count
    });
    for (int unsigned word = 0; word < ListWords; word++) begin
      pages[ScanPage][5+word] = pair_word(scan_status_results.invalid_list[2*word],
                                          scan_status_results.invalid_list[2*word+1]);
      pages[ScanPage][9+word] = pair_word(scan_status_results.unobserved_list[2*word],
                                          scan_status_results.unobserved_list[2*word+1]);
    end

    pages[MbistPage][1] = WordWidth'({
      mbist_status.error_count,
      3'd0,
      mbist_status.last_error,
      mbist_status.fail,
      mbist_status.done,
      mbist_status.busy,
      mbist_status.lanes_granted,
      mbist_status.lanes_requested
    });
    pages[MbistPage][2] = mbist_status.select;
    pages[MbistPage][3] = mbist_status.tested;
    pages[MbistPage][4] = mbist_status.failed;
    pages[MbistPage][5] = WordWidth'({mbist_status.log_overflow, 3'd0, mbist_status.log_count});
    pages[MbistPage][6] = mbist_status.setup;

    pages[MaskPage][1] = repairable_mask;
    pages[MaskPage][2] = repair_status_unrepairable;
    pages[MaskPage][3] = pending_mask;
    pages[MaskPage][4] = unfused_mask;

    for (int unsigned entry = 0; entry < PageEntries; entry++) begin
      pages[LogLowPage][(2*entry+1)%PageWords] = log_word_a(scan_status_log[entry]);
      pages[LogLowPage][(2*entry+2)%PageWords] = log_word_b(scan_status_log[entry]);
      pages[LogHighPage][(2*entry+1)%PageWords] = log_word_a(scan_status_log[entry+PageEntries]);
      pages[LogHighPage][(2*entry+2)%PageWords] = log_word_b(scan_status_log[entry+PageEntries]);
      pages[MemLogLowPage][(2*entry+1)%PageWords] = mem_log_word_a(mbist_status_log[entry]);
      pages[MemLogLowPage][(2*entry+2)%PageWords] = mem_log_word_b(mbist_status_log[entry]);
      pages[MemLogHighPage][(2*entry+1)%PageWords] =
          mem_log_word_a(mbist_status_log[entry+PageEntries]);
      pages[MemLogHighPage][(2*entry+2)%PageWords] =
          mem_log_word_b(mbist_status_log[entry+PageEntries]);
    end

    // repair registers and result store, eight memories a page
    for (int unsigned page = 0; page < RepairPages; page++) begin
      for (int unsigned entry = 0; entry < PageEntries; entry++) begin
        pages[RepairPage+page][(2*entry+1)%PageWords] = rows_word(
          repair_status_state[PageEntries*page+entry].slots,
          repair_status_state[PageEntries*page+entry].fused,
          1'b0
        );
        pages[RepairPage+page][(2*entry+2)%PageWords] = columns_word(
          repair_status_state[PageEntries*page+entry].slots,
          repair_status_state[PageEntries*page+entry].fused,
          repair_status_unrepairable[PageEntries*page+entry]
        );
        pages[StorePage+page][(2*entry+1)%PageWords] = rows_word(
          store_status_entries[PageEntries*page+entry].slots,
          '0,
          store_status_entries[PageEntries*page+entry].repairable
        );
        pages[StorePage+page][(2*entry+2)%PageWords] = columns_word(
          store_status_entries[PageEntries*page+entry].slots,
          '0,
          repair_status_unrepairable[PageEntries*page+entry]
        );
      end
    end
  end

  assign status_flags_repair_pending = pending_mask != '0 || unfused_mask != '0;
  assign status_flags_unrepairable = repair_status_unrepairable != '0;

  // read ports
  assign regs_select = regs_status_word + 1'b1;

  assign status_router_node_word = node_word;
  assign status_router_page_word = pages[router_status_page][router_status_select];
  assign status_regs_page_word = pages[regs_status_page][regs_select];

endmodule
