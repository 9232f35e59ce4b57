module enf_scan_host_list_checker
  import enf_pkg::*;
  import enf_scan_pkg::*;
#(
    parameter int unsigned APPENDS = 1
) (
    input logic                      clk,
    input logic                      rst_n,
    input logic                      clear,
    input logic [       APPENDS-1:0] append_valid,
    input logic [ListCountWidth-1:0] list_count
);

  // properties sample the reset synchronously, the design resets asynchronously
  /* verilator lint_off SYNCASYNCNET */

  localparam int unsigned CountLimit = (1 << ListCountWidth) - 1;

  logic reset_seen;

  enf_first_reset_monitor u_first_reset_monitor (
      .clk       (clk),
      .rst_n     (rst_n),
      .reset_seen(reset_seen)
  );

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n || !reset_seen);

  logic                             running_q;
  logic                             previous_clear_q;
  logic        [ListCountWidth-1:0] previous_count_q;
  int unsigned                      previous_appends_q;
  int unsigned                      expected_count;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      running_q          <= 1'b0;
      previous_clear_q   <= 1'b0;
      previous_count_q   <= '0;
      previous_appends_q <= 0;
    end else begin
      running_q          <= 1'b1;
      previous_clear_q   <= clear;
      previous_count_q   <= list_count;
      previous_appends_q <= $countones(append_valid);
    end
  end

  assign expected_count = int'(previous_count_q) + previous_appends_q > CountLimit ? CountLimit :
      int'(previous_count_q) + previous_appends_q;

  // appended indices counted up to the limit
  a_count_step :
  assert property (running_q && !previous_clear_q |-> int'(list_count) == expected_count);

  a_count_held_at_limit :
  assert property (running_q && !previous_clear_q && int'(previous_count_q) == CountLimit
      |-> int'(list_count) == CountLimit);

  a_clear :
  assert property (running_q && previous_clear_q |-> list_count == '0);

  c_count_limit :
  cover property (int'(list_count) == CountLimit);

  /* verilator lint_on SYNCASYNCNET */

endmodule

bind enf_scan_host_list enf_scan_host_list_checker #(
    .APPENDS(APPENDS)
) u_enf_scan_host_list_checker (
    .clk         (clk),
    .rst_n       (rst_n),
    .clear       (clear),
    .append_valid(append_valid),
    .list_count  (list_count)
);
