module enf_mem_fail_log
  import enf_pkg::*;
  import enf_mbist_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input enf_mem_log_entry_t [LaneCount-1:0] collar_log_entry,
    input logic                               repair_mbist_clear,

    // pages 4 to 6
    output enf_mem_log_entry_t [   MemLogDepth-1:0] log_entries,
    output logic               [ LogCountWidth-1:0] log_count,
    output logic               [SaturatedWidth-1:0] log_overflow
);

  localparam logic [LogCountWidth-1:0] Depth = LogCountWidth'(MemLogDepth);
  localparam logic [SaturatedWidth-1:0] OverflowLimit = '1;
  localparam int unsigned PlaceWidth = LogCountWidth + 1;

  enf_mem_log_entry_t [   MemLogDepth-1:0]                 entry_q;
  logic               [ LogCountWidth-1:0]                 count_q;
  logic               [SaturatedWidth-1:0]                 overflow_q;

  logic               [     LaneCount-1:0][PlaceWidth-1:0] place;
  logic               [     LaneCount-1:0]                 fits;
  logic               [ LogCountWidth-1:0]                 taken;
  logic               [     LaneCount-1:0]                 dropped_lane;
  logic               [ LogCountWidth-1:0]                 dropped;
  logic               [  SaturatedWidth:0]                 overflow_sum;

  // records of one cycle take places in lane order
  always_comb begin
    logic [PlaceWidth-1:0] next;
    next    = PlaceWidth'(count_q);
    taken   = '0;
    dropped = '0;
    for (int unsigned lane = 0; lane < LaneCount; lane++) begin
      place[lane]        = next;
      fits[lane]         = collar_log_entry[lane].valid && next < PlaceWidth'(Depth);
      dropped_lane[lane] = collar_log_entry[lane].valid && !fits[lane];
      taken              = taken + LogCountWidth'(fits[lane]);
      dropped            = dropped + LogCountWidth'(dropped_lane[lane]);
      next               = next + PlaceWidth'(collar_log_entry[lane].valid);
    end
    overflow_sum = (SaturatedWidth + 1)'(overflow_q) + (SaturatedWidth + 1)'(dropped);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      entry_q    <= '0;
      count_q    <= '0;
      overflow_q <= '0;
    end else if (repair_mbist_clear) begin
      entry_q    <= '0;
      count_q    <= '0;
      overflow_q <= '0;
    end else begin
      count_q <= count_q + taken;
      overflow_q <= overflow_sum > (SaturatedWidth + 1)'(OverflowLimit) ? OverflowLimit :
          overflow_sum[SaturatedWidth-1:0];
      for (int unsigned lane = 0; lane < LaneCount; lane++) begin
        if (fits[lane]) begin
          entry_q[place[lane][LogCountWidth-2:0]] <= collar_log_entry[lane];
        end
      end
    end
  end

  assign log_entries  = entry_q;
  assign log_count    = count_q;
  assign log_overflow = overflow_q;

endmodule
