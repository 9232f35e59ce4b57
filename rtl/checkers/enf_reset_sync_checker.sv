module enf_reset_sync_checker #(
    parameter int unsigned STAGES = 2
) (
    input logic clk,
    input logic rst_n,
    input logic rst_sync_n
);

  localparam int unsigned EdgeWidth = $clog2(STAGES + 1);

  logic                 reset_seen;
  logic [EdgeWidth-1:0] release_edges_q;

  // nothing is checked before the first reset, because the state is random until then
  initial reset_seen = 1'b0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reset_seen <= 1'b1;
    end
  end

  // edges since the input was released
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      release_edges_q <= '0;
    end else if (release_edges_q != EdgeWidth'(STAGES)) begin
      release_edges_q <= release_edges_q + 1'b1;
    end
  end

  // low while the input is low, high from the last stage's edge after its release
  a_release_after_stages :
  assert property (@(posedge clk) reset_seen |-> rst_sync_n == (release_edges_q == EdgeWidth'(STAGES)));

endmodule

bind enf_reset_sync enf_reset_sync_checker #(
    .STAGES(STAGES)
) u_enf_reset_sync_checker (
    .clk       (clk),
    .rst_n     (rst_n),
    .rst_sync_n(rst_sync_n)
);
