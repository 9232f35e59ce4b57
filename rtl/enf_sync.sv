module enf_sync #(
    parameter int unsigned WIDTH  = 1,
    parameter int unsigned STAGES = 2
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic [WIDTH-1:0] async_in,
    output logic [WIDTH-1:0] sync_out
);

  // the first stage has a name of its own, so that a crossing's timing exception can select it
  // in the netlist and leave the paths between the stages timed
  logic [WIDTH-1:0] capture_q;
  logic [WIDTH-1:0] stage_q   [STAGES-1];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      capture_q <= '0;
      for (int unsigned stage = 0; stage < STAGES - 1; stage++) begin
        stage_q[stage] <= '0;
      end
    end else begin
      capture_q  <= async_in;
      stage_q[0] <= capture_q;
      for (int unsigned stage = 1; stage < STAGES - 1; stage++) begin
        stage_q[stage] <= stage_q[stage-1];
      end
    end
  end

  assign sync_out = stage_q[STAGES-2];

endmodule
