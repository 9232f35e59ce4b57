module enf_sync #(
    parameter int unsigned WIDTH  = 1,
    parameter int unsigned STAGES = 2
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic [WIDTH-1:0] async_in,
    output logic [WIDTH-1:0] sync_out
);

  logic [WIDTH-1:0] stage_q[STAGES];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int unsigned stage = 0; stage < STAGES; stage++) begin
        stage_q[stage] <= '0;
      end
    end else begin
      stage_q[0] <= async_in;
      for (int unsigned stage = 1; stage < STAGES; stage++) begin
        stage_q[stage] <= stage_q[stage-1];
      end
    end
  end

  assign sync_out = stage_q[STAGES-1];

endmodule
