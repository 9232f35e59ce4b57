module enf_reset_sync #(
    parameter int unsigned STAGES = 2
) (
    input  logic clk,
    input  logic rst_n,
    output logic rst_sync_n
);

  logic [STAGES-1:0] release_q;

  // assert at once, release on the last stage's edge
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      release_q <= '0;
    end else begin
      release_q <= {release_q[STAGES-2:0], 1'b1};
    end
  end

  assign rst_sync_n = release_q[STAGES-1];

endmodule
