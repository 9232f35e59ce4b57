module enf_sync_checker #(
    parameter int unsigned WIDTH  = 1,
    parameter int unsigned STAGES = 2
) (
    input logic             clk,
    input logic             rst_n,
    input logic [WIDTH-1:0] async_in,
    input logic [WIDTH-1:0] sync_out
);

  localparam int unsigned SettleWidth = $clog2(STAGES + 1);

  logic                   reset_seen;
  logic [SettleWidth-1:0] settle_count_q;
  logic                   settled;

  enf_first_reset_monitor u_first_reset_monitor (
      .clk       (clk),
      .rst_n     (rst_n),
      .reset_seen(reset_seen)
  );

  // cycles since reset release
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      settle_count_q <= '0;
    end else if (!settled) begin
      settle_count_q <= settle_count_q + 1'b1;
    end
  end

  assign settled = settle_count_q == SettleWidth'(STAGES);

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n || !reset_seen);

  // in reset
  a_reset_value :
  assert property (disable iff (!reset_seen) !rst_n |-> sync_out == '0);

  // after release
  a_release_value :
  assert property (!settled |-> sync_out == '0);

  a_delay :
  assert property (settled |-> sync_out == $past(async_in, STAGES));

endmodule

bind enf_sync enf_sync_checker #(
    .WIDTH (WIDTH),
    .STAGES(STAGES)
) u_enf_sync_checker (
    .clk     (clk),
    .rst_n   (rst_n),
    .async_in(async_in),
    .sync_out(sync_out)
);
