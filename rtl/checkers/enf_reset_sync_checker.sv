module enf_reset_sync_checker #(
    parameter int unsigned STAGES = 2
) (
    input logic clk,
    input logic rst_n,
    input logic rst_sync_n,
    input logic rst_released
);

  localparam int unsigned EdgeWidth = $clog2(STAGES + 1);

  logic                 reset_seen;
  logic [EdgeWidth-1:0] release_edges_q;

  enf_first_reset_monitor u_first_reset_monitor (
      .clk       (clk),
      .rst_n     (rst_n),
      .reset_seen(reset_seen)
  );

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

  // the release flag is a copy of the last stage
  a_released_with_reset :
  assert property (@(posedge clk) reset_seen |-> rst_released == rst_sync_n);

endmodule

bind enf_reset_sync enf_reset_sync_checker #(
    .STAGES(STAGES)
) u_enf_reset_sync_checker (
    .clk         (clk),
    .rst_n       (rst_n),
    .rst_sync_n  (rst_sync_n),
    .rst_released(rst_released)
);
