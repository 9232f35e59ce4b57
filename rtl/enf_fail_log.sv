module enf_fail_log
  import enf_pkg::*;
  import enf_scan_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic clear_results,

    // failing chains of a compared shift
    input logic                                 compare_fail_valid,
    input logic            [    ChainCount-1:0] compare_fail_chains,
    input logic            [    ShiftWidth-1:0] compare_fail_shift,
    input logic            [PatternIdWidth-1:0] compare_fail_pattern,
    input enf_scan_state_t                      compare_fail_state,

    input enf_scan_verdict_t pattern_verdict,
    input logic              pattern_open,

    // entries as pages 2 and 3 show them
    output enf_scan_log_entry_t [ ScanLogDepth-1:0] log_entries,
    output logic                [LogCountWidth-1:0] log_count,
    output logic                [OverflowWidth-1:0] log_overflow,
    output logic                                    log_busy
);

  localparam int unsigned GroupWidth = 8;
  localparam int unsigned Groups = ChainCount / GroupWidth;
  localparam int unsigned GroupSelectWidth = $clog2(Groups);
  localparam int unsigned BitIdWidth = $clog2(GroupWidth);
  localparam int unsigned Generations = 1 << GenerationWidth;
  localparam int unsigned QueueDepth = 8;
  localparam logic [LogCountWidth-1:0] LogLimit = LogCountWidth'(ScanLogDepth);
  localparam logic [OverflowWidth-1:0] OverflowLimit = '1;

  typedef struct packed {
    logic [ChainCount-1:0]      chains;
    logic [LogCountWidth-1:0]   claims;
    logic [ShiftWidth-1:0]      shift;
    logic [PatternIdWidth-1:0]  pattern;
    enf_scan_state_t            state;
    logic [GenerationWidth-1:0] generation;
  } queue_entry_t;

  localparam int unsigned QueueWidth = $bits(queue_entry_t);

  typedef struct packed {
    logic                      written;
    enf_scan_state_t           state;
    logic [PatternIdWidth-1:0] pattern;
    logic [ChainIdWidth-1:0]   chain;
    logic [ShiftWidth-1:0]     shift;
  } log_slot_t;

  // first stage
  logic                                       count_valid_q;
  logic            [          ChainCount-1:0] count_chains_q;
  logic            [          ShiftWidth-1:0] count_shift_q;
  logic            [      PatternIdWidth-1:0] count_pattern_q;
  enf_scan_state_t                            count_state_q;
  logic            [       PopCountWidth-1:0] count_total_q;

  // claim stage
  enf_scan_state_t                            claim_state;
  logic            [       PopCountWidth-1:0] claim_total;
  logic            [       LogCountWidth-1:0] claim_free;
  logic            [       LogCountWidth-1:0] claim_taken;
  logic            [       PopCountWidth-1:0] claim_dropped;
  logic            [       LogCountWidth-1:0] claimed_q;
  logic            [       OverflowWidth-1:0] overflow_q;
  logic            [       PopCountWidth-1:0] dropped_q;
  logic            [         OverflowWidth:0] overflow_sum;

  // verdicts of queued entries by pattern generation
  logic            [     GenerationWidth-1:0] generation_q;
  enf_scan_state_t [         Generations-1:0] generation_state_q;

  // queue
  logic                                       push_valid;
  /* verilator lint_off UNUSEDSIGNAL */
  logic                                       push_ready;
  /* verilator lint_on UNUSEDSIGNAL */
  queue_entry_t                               push_entry;
  logic                                       pop_valid;
  logic                                       pop_ready;
  queue_entry_t                               pop_entry;
  logic            [$clog2(QueueDepth+1)-1:0] queue_count;
  logic            [$clog2(QueueDepth+1)-1:0] flush_q;
  logic                                       flush;

  // encoder
  logic                                       work_valid_q;
  logic            [          ChainCount-1:0] work_chains_q;
  logic            [       LogCountWidth-1:0] work_claims_q;
  logic            [          ShiftWidth-1:0] work_shift_q;
  logic            [      PatternIdWidth-1:0] work_pattern_q;
  enf_scan_state_t                            work_state_q;
  enf_scan_state_t                            work_state;
  enf_scan_state_t                            pop_state;
  logic            [        ChainIdWidth-1:0] work_chain;
  logic                                       work_last;
  logic                                       work_write;

  // log
  log_slot_t       [        ScanLogDepth-1:0] slot_q;
  log_slot_t       [        ScanLogDepth-1:0] slot_d;
  logic            [       LogCountWidth-1:0] write_index_q;
  logic            [       LogCountWidth-1:0] visible_q;
  logic            [       LogCountWidth-1:0] visible_d;
  logic                                       pending_any_q;
  logic                                       pending_any_d;

  // failing chains counted as a balanced adder tree
  function automatic logic [PopCountWidth-1:0] popcount(input logic [ChainCount-1:0] bits);
    logic [ChainCount-1:0][PopCountWidth-1:0] level;
    for (int unsigned index = 0; index < ChainCount; index++) begin
      level[index] = PopCountWidth'(bits[index]);
    end
    for (int unsigned width = ChainCount / 2; width >= 1; width = width / 2) begin
      for (int unsigned index = 0; index < width; index++) begin
        level[index] = level[2*index] + level[2*index+1];
      end
    end
    return level[0];
  endfunction

  function automatic logic [BitIdWidth-1:0] lowest_in_group(input logic [GroupWidth-1:0] bits);
    logic [BitIdWidth-1:0] index;
    index = '0;
    for (int step = GroupWidth - 1; step >= 0; step--) begin
      if (bits[step]) index = BitIdWidth'(step);
    end
    return index;
  endfunction

  // lowest failing chain, first the group of eight and then the bit in it
  function automatic logic [ChainIdWidth-1:0] lowest_chain(input logic [ChainCount-1:0] chains);
    logic [Groups-1:0] group_any;
    logic [GroupSelectWidth-1:0] group;
    logic [GroupWidth-1:0] group_bits;
    for (int unsigned index = 0; index < Groups; index++) begin
      group_any[index] = chains[index*GroupWidth+:GroupWidth] != '0;
    end
    group = lowest_in_group(group_any);
    group_bits = chains[group*GroupWidth+:GroupWidth];
    return {group, lowest_in_group(group_bits)};
  endfunction

  // popcount, first stage
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_valid_q   <= 1'b0;
      count_chains_q  <= '0;
      count_shift_q   <= '0;
      count_pattern_q <= '0;
      count_state_q   <= '0;
      count_total_q   <= '0;
    end else begin
      count_valid_q <= compare_fail_valid && compare_fail_chains != '0 && !clear_results;
      count_state_q <= resolve(compare_fail_state, pattern_verdict);
      if (compare_fail_valid) begin
        count_chains_q  <= compare_fail_chains;
        count_shift_q   <= compare_fail_shift;
        count_pattern_q <= compare_fail_pattern;
        count_total_q   <= popcount(compare_fail_chains);
      end
    end
  end

  // claims take free log positions whatever the verdict, the rest is counted
  always_comb begin
    claim_total = count_total_q;
    claim_free = LogLimit - claimed_q;
    claim_taken   = claim_total > PopCountWidth'(claim_free) ? claim_free :
        claim_total[LogCountWidth-1:0];
    claim_dropped = claim_total - PopCountWidth'(claim_taken);
    claim_state = resolve(count_state_q, pattern_verdict);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      claimed_q <= '0;
    end else if (clear_results) begin
      claimed_q <= '0;
    end else if (count_valid_q) begin
      claimed_q <= claimed_q + claim_taken;
    end
  end

  // dropped entries are counted a cycle later, off the claim path
  assign overflow_sum = (OverflowWidth + 1)'(overflow_q) + (OverflowWidth + 1)'(dropped_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dropped_q  <= '0;
      overflow_q <= '0;
    end else if (clear_results) begin
      dropped_q  <= '0;
      overflow_q <= '0;
    end else begin
      dropped_q <= count_valid_q ? claim_dropped : '0;
      overflow_q <= overflow_sum > (OverflowWidth + 1)'(OverflowLimit) ? OverflowLimit :
          overflow_sum[OverflowWidth-1:0];
    end
  end

  // verdict table, the verdict closes the current generation before a new one opens
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      generation_q       <= '0;
      generation_state_q <= '0;
    end else begin
      if (pattern_verdict.valid) begin
        generation_state_q[generation_q] <=
            resolve(generation_state_q[generation_q], pattern_verdict);
      end
      if (pattern_open) begin
        generation_q                          <= generation_q + 1'b1;
        generation_state_q[generation_q+1'b1] <= '{pending: 1'b1, good: 1'b0};
      end
    end
  end

  always_comb begin
    push_entry            = '0;
    push_entry.chains     = count_chains_q;
    push_entry.claims     = claim_taken;
    push_entry.shift      = count_shift_q;
    push_entry.pattern    = count_pattern_q;
    push_entry.state      = claim_state;
    push_entry.generation = generation_q;
  end

  assign push_valid = count_valid_q && claim_taken != '0 && !clear_results;

  enf_fifo_sync #(
      .DEPTH(QueueDepth),
      .WIDTH(QueueWidth)
  ) u_queue (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(push_valid),
      .push_ready(push_ready),
      .push_data (push_entry),
      .pop_valid (pop_valid),
      .pop_ready (pop_ready),
      .pop_data  (pop_entry),
      .count     (queue_count)
  );

  // entries queued before a clear are discarded
  assign flush = flush_q != '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flush_q <= '0;
    end else if (clear_results) begin
      flush_q <= queue_count - ($bits(queue_count))'(pop_valid && pop_ready);
    end else if (flush && pop_valid) begin
      flush_q <= flush_q - 1'b1;
    end
  end

  // encoder, one log entry a cycle
  assign work_last = work_claims_q == LogCountWidth'(1);
  assign work_write = work_valid_q && !clear_results;
  assign pop_ready = flush || !work_valid_q || work_last || clear_results;
  assign work_state = resolve(work_state_q, pattern_verdict);
  assign work_chain = lowest_chain(work_chains_q);
  assign pop_state = resolve(
      pop_entry.state.pending ? generation_state_q[pop_entry.generation] : pop_entry.state,
      pattern_verdict
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      work_valid_q   <= 1'b0;
      work_chains_q  <= '0;
      work_claims_q  <= '0;
      work_shift_q   <= '0;
      work_pattern_q <= '0;
      work_state_q   <= '0;
    end else if (pop_valid && pop_ready && !flush && !clear_results) begin
      work_valid_q   <= 1'b1;
      work_chains_q  <= pop_entry.chains;
      work_claims_q  <= pop_entry.claims;
      work_shift_q   <= pop_entry.shift;
      work_pattern_q <= pop_entry.pattern;
      work_state_q   <= pop_state;
    end else if (work_valid_q && (work_last || clear_results)) begin
      work_valid_q <= 1'b0;
      work_state_q <= work_state;
    end else begin
      work_state_q <= work_state;
      if (work_valid_q) begin
        work_chains_q[work_chain] <= 1'b0;
        work_claims_q <= work_claims_q - 1'b1;
      end
    end
  end

  // log positions, pending entries take the verdict of the open pattern
  always_comb begin
    slot_d = slot_q;
    for (int unsigned entry = 0; entry < ScanLogDepth; entry++) begin
      slot_d[entry].state = resolve(slot_q[entry].state, pattern_verdict);
    end
    if (work_write) begin
      slot_d[write_index_q[LogCountWidth-2:0]] = '{
          written: 1'b1,
          state: work_state,
          pattern: work_pattern_q,
          chain: work_chain,
          shift: work_shift_q
      };
    end
  end

  // pending entries are the newest ones and all take the same verdict
  always_comb begin
    if (pattern_verdict.valid) begin
      visible_d     = write_index_q + LogCountWidth'(work_write);
      pending_any_d = 1'b0;
    end else begin
      visible_d     = visible_q + LogCountWidth'(work_write && !work_state.pending);
      pending_any_d = pending_any_q || (work_write && work_state.pending);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_q        <= '0;
      write_index_q <= '0;
      visible_q     <= '0;
      pending_any_q <= 1'b0;
    end else if (clear_results) begin
      slot_q        <= '0;
      write_index_q <= '0;
      visible_q     <= '0;
      pending_any_q <= 1'b0;
    end else begin
      slot_q        <= slot_d;
      write_index_q <= write_index_q + LogCountWidth'(work_write);
      visible_q     <= visible_d;
      pending_any_q <= pending_any_d;
    end
  end

  // page view, an entry shows once its verdict is applied
  always_comb begin
    for (int unsigned entry = 0; entry < ScanLogDepth; entry++) begin
      log_entries[entry] = '0;
      if (slot_q[entry].written && !slot_q[entry].state.pending) begin
        log_entries[entry].valid   = 1'b1;
        log_entries[entry].invalid = !slot_q[entry].state.good;
        log_entries[entry].pattern = slot_q[entry].pattern;
        log_entries[entry].chain   = slot_q[entry].chain;
        log_entries[entry].shift   = slot_q[entry].shift;
      end
    end
  end

  assign log_count    = visible_q;
  assign log_overflow = overflow_q;
  assign log_busy     = count_valid_q || queue_count != '0 || work_valid_q || pending_any_q;

endmodule
