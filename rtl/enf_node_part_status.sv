module enf_node_part_status
  import enf_pkg::*;
  import enf_scan_pkg::*;
  import enf_node_pkg::*;
(
    // page and word of the next status payload word
    input logic [PageWidth-1:0] router_status_page,
    input logic [PageWidth-1:0] router_status_select,

    // page and word of a register read, word i is page word i+1
    input logic [PageWidth-1:0] regs_status_page,
    input logic [PageWidth-1:0] regs_status_word,
    input logic                 regs_status_stage,

    // configuration and scan host
    input enf_cfg_t                                                cfg_status_config,
    input logic                                                    cfg_status_valid,
    input logic                                                    cfg_status_error,
    input logic                [ CfgStageWords-1:0][WordWidth-1:0] cfg_regs_stage,
    input logic                [PatternIdWidth-1:0]                scan_status_held_pattern,
    input logic                                                    scan_status_held_valid,
    input enf_scan_flags_t                                         scan_status_flags,
    input enf_scan_results_t                                       scan_status_results,
    input enf_scan_log_entry_t [  ScanLogDepth-1:0]                scan_status_log,

    // memory test and result store
    input enf_mbist_status_t                    mbist_status,
    input enf_mem_log_entry_t [MemLogDepth-1:0] mbist_status_log,
    input logic                                 mbist_irq_error,
    input enf_store_entry_t   [ MemPerNode-1:0] store_status_entries,

    output enf_part_flags_t                 status_node_flags,
    output logic            [WordWidth-1:0] status_router_page_word,
    output logic            [WordWidth-1:0] status_regs_page_word
);

  localparam int unsigned NodePage = 0;
  localparam int unsigned ScanPage = 1;
  localparam int unsigned LogLowPage = 2;
  localparam int unsigned LogHighPage = 3;
  localparam int unsigned MbistPage = 4;
  localparam int unsigned MemLogLowPage = 5;
  localparam int unsigned MemLogHighPage = 6;
  localparam int unsigned MaskPage = 7;
  localparam int unsigned StorePage = 12;
  localparam int unsigned StorePages = 4;
  localparam int unsigned ListWords = PatternListDepth / 2;
  localparam int unsigned PageEntries = PageWords / 2;

  typedef logic [PageWords-1:0][WordWidth-1:0] page_t;

  page_t [PageCount-1:0] pages;
  logic [PageWidth-1:0] regs_select;
  logic [CfgStageIndexWidth-1:0] stage_index;
  logic [WordWidth-1:0] stage_word;
  logic [MemPerNode-1:0] repairable_mask;
  logic [MemPerNode-1:0] pending_mask;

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
  /* verilator lint_on UNUSEDSIGNAL */

  // store masks of page 7
  always_comb begin
    for (int unsigned memory = 0; memory < MemPerNode; memory++) begin
      repairable_mask[memory] = store_status_entries[memory].repairable;
      pending_mask[memory] = repair_slot_enables(store_status_entries[memory].slots) != '0;
    end
  end

  // partition bits of the node status word
  always_comb begin
    status_node_flags = '0;
    status_node_flags.store_pending = pending_mask != '0;
    status_node_flags.command_error = mbist_irq_error;
    status_node_flags.stream_error = scan_status_flags.stream_error;
    status_node_flags.mbist_fail = mbist_status.fail;
    status_node_flags.mbist_done = mbist_status.done;
    status_node_flags.mbist_busy = mbist_status.busy;
    status_node_flags.fail_log_overflow = scan_status_flags.fail_log_overflow ||
        mbist_status.log_overflow != '0;
    status_node_flags.capture_overrun = scan_status_flags.capture_overrun;
    status_node_flags.unobserved_pattern = scan_status_flags.unobserved_pattern;
    status_node_flags.invalid_pattern = scan_status_flags.invalid_pattern;
    status_node_flags.scan_fail = scan_status_flags.scan_fail;
    status_node_flags.config_error = cfg_status_error;
    status_node_flags.config_valid = cfg_status_valid;
    status_node_flags.results_pending = scan_status_flags.results_pending;
  end

  // partition words of the pages, the always-on words are left zero
  always_comb begin
    pages = '0;

    pages[NodePage][2] = cfg_status_config.slice;
    pages[NodePage][3] = cfg_status_config.chain;
    pages[NodePage][4] = cfg_status_config.capture;
    pages[NodePage][5] = WordWidth'({scan_status_held_valid, scan_status_held_pattern});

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
    pages[MaskPage][3] = pending_mask;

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

    // result store, eight memories a page, the unrepairable bit comes from the always-on part
    for (int unsigned page = 0; page < StorePages; page++) begin
      for (int unsigned entry = 0; entry < PageEntries; entry++) begin
        pages[StorePage+page][(2*entry+1)%PageWords] = repair_rows_word(
          store_status_entries[PageEntries*page+entry].slots,
          '0,
          store_status_entries[PageEntries*page+entry].repairable
        );
        pages[StorePage+page][(2*entry+2)%PageWords] =
            repair_columns_word(store_status_entries[PageEntries*page+entry].slots, '0, 1'b0);
      end
    end
  end

  // staged configuration words share the register read port
  assign stage_index = regs_status_word[CfgStageIndexWidth-1:0];
  assign stage_word = stage_index < CfgStageIndexWidth'(CfgStageWords) ?
      cfg_regs_stage[stage_index] : '0;

  // read ports
  assign regs_select = regs_status_word + 1'b1;

  assign status_router_page_word = pages[router_status_page][router_status_select];
  assign status_regs_page_word = regs_status_stage ? stage_word :
      pages[regs_status_page][regs_select];

endmodule
