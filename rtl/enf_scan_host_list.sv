module enf_scan_host_list
  import enf_pkg::*;
  import enf_scan_pkg::*;
#(
    parameter int unsigned APPENDS = 1
) (
    input logic clk,
    input logic rst_n,
    input logic clear,

    // appended in index order within a cycle
    input logic [APPENDS-1:0]                     append_valid,
    input logic [APPENDS-1:0][PatternIdWidth-1:0] append_index,

    output logic [PatternListDepth-1:0][PatternIdWidth-1:0] list_entries,
    output logic [  ListCountWidth-1:0]                     list_count
);

  localparam int unsigned SumWidth = ListCountWidth + $clog2(APPENDS + 1);
  localparam logic [ListCountWidth-1:0] CountLimit = '1;

  logic [PatternListDepth-1:0][PatternIdWidth-1:0] entries_q;
  logic [  ListCountWidth-1:0]                     count_q;
  logic [         APPENDS-1:0][      SumWidth-1:0] position;
  logic [        SumWidth-1:0]                     total;

  // position of each append behind the entries already held
  always_comb begin
    total = SumWidth'(count_q);
    for (int unsigned slot = 0; slot < APPENDS; slot++) begin
      position[slot] = total;
      total = total + SumWidth'(append_valid[slot]);
    end
  end

  // only the first entries since the last clear are kept
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      entries_q <= '0;
    end else if (clear) begin
      entries_q <= '0;
    end else begin
      for (int unsigned slot = 0; slot < APPENDS; slot++) begin
        for (int unsigned entry = 0; entry < PatternListDepth; entry++) begin
          if (append_valid[slot] && position[slot] == SumWidth'(entry)) begin
            entries_q[entry] <= append_index[slot];
          end
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_q <= '0;
    end else if (clear) begin
      count_q <= '0;
    end else if (append_valid != '0) begin
      count_q <= total > SumWidth'(CountLimit) ? CountLimit : total[ListCountWidth-1:0];
    end
  end

  assign list_entries = entries_q;
  assign list_count   = count_q;

endmodule
