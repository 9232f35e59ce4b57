module enf_node_status
  import enf_pkg::*;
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
    input logic                 regs_status_stage,

    // partition flags and words, zero while the partition is off. the command error bit goes to
    // the interrupts only.
    /* verilator lint_off UNUSEDSIGNAL */
    input enf_part_flags_t                 part_status_flags,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic            [WordWidth-1:0] part_status_router_word,
    input logic            [WordWidth-1:0] part_status_regs_word,

    // repair registers
    input enf_repair_state_t [MemPerNode-1:0] repair_status_state,
    input logic              [MemPerNode-1:0] repair_status_unrepairable,

    output logic [WordWidth-1:0] status_router_node_word,
    output logic [WordWidth-1:0] status_router_page_word,
    output logic [WordWidth-1:0] status_regs_page_word
);

  localparam int unsigned NodePage = 0;
  localparam int unsigned MaskPage = 7;
  localparam int unsigned RepairPage = 8;
  localparam int unsigned StorePage = 12;
  localparam int unsigned RepairPages = 4;
  localparam int unsigned PageEntries = PageWords / 2;

  typedef logic [PageWords-1:0][WordWidth-1:0] page_t;

  enf_node_status_t                  node_word;
  page_t            [ PageCount-1:0] pages;
  logic             [ PageWidth-1:0] regs_select;
  logic             [MemPerNode-1:0] unfused_mask;
  logic                              repair_pending;
  logic                              unrepairable;

  // repair bits of the node status word
  always_comb begin
    for (int unsigned memory = 0; memory < MemPerNode; memory++) begin
      unfused_mask[memory] = (repair_slot_enables(repair_status_state[memory].slots)
                              & ~repair_status_state[memory].fused) != '0;
    end
  end

  assign repair_pending = part_status_flags.store_pending || unfused_mask != '0;
  assign unrepairable   = repair_status_unrepairable != '0;

  // node status word
  always_comb begin
    node_word                    = '0;
    node_word.marker             = StatusMarker;
    node_word.stream_error       = part_status_flags.stream_error;
    node_word.repair_pending     = repair_pending;
    node_word.unrepairable       = unrepairable;
    node_word.mbist_fail         = part_status_flags.mbist_fail;
    node_word.mbist_done         = part_status_flags.mbist_done;
    node_word.mbist_busy         = part_status_flags.mbist_busy;
    node_word.fail_log_overflow  = part_status_flags.fail_log_overflow;
    node_word.capture_overrun    = part_status_flags.capture_overrun;
    node_word.unobserved_pattern = part_status_flags.unobserved_pattern;
    node_word.invalid_pattern    = part_status_flags.invalid_pattern;
    node_word.scan_fail          = part_status_flags.scan_fail;
    node_word.config_error       = part_status_flags.config_error;
    node_word.config_valid       = part_status_flags.config_valid;
    node_word.results_pending    = part_status_flags.results_pending;
    node_word.results_lost       = router_status_results_lost;
    node_word.available          = 1'b1;
    node_word.node_id            = node_id;
  end

  // always-on words of the pages, the partition words are left zero
  always_comb begin
    pages = '0;

    pages[NodePage][1] = node_word;
    pages[NodePage][6] = WordWidth'({router_status_powered, router_status_enabled});

    pages[MaskPage][2] = repair_status_unrepairable;
    pages[MaskPage][4] = unfused_mask;

    // repair registers, eight memories a page, and the unrepairable bit of the store pages
    for (int unsigned page = 0; page < RepairPages; page++) begin
      for (int unsigned entry = 0; entry < PageEntries; entry++) begin
        pages[RepairPage+page][(2*entry+1)%PageWords] = repair_rows_word(
          repair_status_state[PageEntries*page+entry].slots,
          repair_status_state[PageEntries*page+entry].fused,
          1'b0
        );
        pages[RepairPage+page][(2*entry+2)%PageWords] = repair_columns_word(
          repair_status_state[PageEntries*page+entry].slots,
          repair_status_state[PageEntries*page+entry].fused,
          repair_status_unrepairable[PageEntries*page+entry]
        );
        pages[StorePage+page][(2*entry+2)%PageWords] =
            repair_columns_word('0, '0, repair_status_unrepairable[PageEntries*page+entry]);
      end
    end
  end

  // read ports, each merged with the partition word of the same page and word
  assign regs_select = regs_status_word + 1'b1;

  assign status_router_node_word = node_word;
  assign status_router_page_word = pages[router_status_page][router_status_select] |
      part_status_router_word;
  assign status_regs_page_word = (regs_status_stage ? '0 : pages[regs_status_page][regs_select]) |
      part_status_regs_word;

endmodule
