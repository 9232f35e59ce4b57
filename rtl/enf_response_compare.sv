module enf_response_compare
  import enf_pkg::*;
  import enf_scan_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic clear_results,

    // chain outputs, the unload of the shift whose pulse is in this cycle
    input logic [ChainCount-1:0] scan_so,

    // the shift whose pulse is in this cycle, its mask already limited to compared chains
    input logic                            shift_issue_valid,
    input logic           [ChainCount-1:0] shift_issue_expected,
    input logic           [ChainCount-1:0] shift_issue_mask,
    /* verilator lint_off UNUSEDSIGNAL */
    input enf_scan_item_t                  shift_issue_item,
    /* verilator lint_on UNUSEDSIGNAL */

    input enf_scan_verdict_t pattern_verdict,

    // failing chains of a compared shift, to the fail log
    output logic                                 compare_fail_valid,
    output logic            [    ChainCount-1:0] compare_fail_chains,
    output logic            [    ShiftWidth-1:0] compare_fail_shift,
    output logic            [PatternIdWidth-1:0] compare_fail_pattern,
    output enf_scan_state_t                      compare_fail_state,

    output logic [ChainCount-1:0] compare_sticky,
    output logic                  compare_busy
);

  logic                                 fail_valid_q;
  logic            [    ChainCount-1:0] fail_chains_q;
  logic            [    ShiftWidth-1:0] fail_shift_q;
  logic            [PatternIdWidth-1:0] fail_pattern_q;
  enf_scan_state_t                      fail_state_q;
  enf_scan_state_t                      fail_state;
  logic            [    ChainCount-1:0] sticky_q;
  logic            [    ChainCount-1:0] pending_q;
  logic            [    ChainCount-1:0] incoming;

  // compare under mask
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fail_valid_q   <= 1'b0;
      fail_chains_q  <= '0;
      fail_shift_q   <= '0;
      fail_pattern_q <= '0;
      fail_state_q   <= '0;
    end else begin
      fail_valid_q <= shift_issue_valid && shift_issue_item.compare;
      if (shift_issue_valid && shift_issue_item.compare) begin
        fail_chains_q  <= (scan_so ^ shift_issue_expected) & shift_issue_mask;
        fail_shift_q   <= shift_issue_item.shift[ShiftWidth-1:0];
        fail_pattern_q <= shift_issue_item.pattern;
        fail_state_q   <= resolve(shift_issue_item.state, pattern_verdict);
      end else begin
        fail_state_q <= resolve(fail_state_q, pattern_verdict);
      end
    end
  end

  assign fail_state = resolve(fail_state_q, pattern_verdict);
  assign incoming   = fail_valid_q ? fail_chains_q : '0;

  // sticky bits commit with their pattern, the bits of a failed pattern are dropped
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sticky_q <= '0;
    end else if (clear_results) begin
      sticky_q <= '0;
    end else begin
      sticky_q <= sticky_q | (pattern_verdict.valid && pattern_verdict.good ? pending_q : '0) |
          (!fail_state.pending && fail_state.good ? incoming : '0);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_q <= '0;
    end else begin
      pending_q <= (pattern_verdict.valid ? '0 : pending_q) | (fail_state.pending ? incoming : '0);
    end
  end

  assign compare_fail_valid   = fail_valid_q;
  assign compare_fail_chains  = fail_chains_q;
  assign compare_fail_shift   = fail_shift_q;
  assign compare_fail_pattern = fail_pattern_q;
  assign compare_fail_state   = fail_state;
  assign compare_sticky       = sticky_q;
  assign compare_busy         = fail_valid_q || pending_q != '0;

endmodule
