module enf_reset_sync #(
    parameter int unsigned STAGES = 2
) (
    input  logic clk,
    input  logic rst_n,
    output logic rst_sync_n,
    output logic rst_released
);

  logic [STAGES-1:0] release_q;
  logic              released_q;

  // assert at once, release on the last stage's edge
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      release_q <= '0;
    end else begin
      release_q <= {release_q[STAGES-2:0], 1'b1};
    end
  end

  assign rst_sync_n = release_q[STAGES-1];

  // logic that must see the reset as data reads this copy of the last stage, because the reset
  // net is unbuffered before layout. The enable keeps synthesis from merging it with that stage.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      released_q <= 1'b0;
    end else if (release_q[STAGES-2]) begin
      released_q <= 1'b1;
    end
  end

  assign rst_released = released_q;

endmodule
