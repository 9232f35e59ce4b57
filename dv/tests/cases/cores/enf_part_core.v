module enf_part_core (
    input  wire        clk,
    output wire [29:0] state
);

  reg  [15:0] signature;
  reg  [ 5:0] phase;
  reg  [ 1:0] mode;
  reg  [ 5:0] window;

  wire        feedback;
  wire [ 5:0] selected;

  assign feedback = signature[15] ^ signature[13] ^ signature[12] ^ signature[10] ^ phase[0];
  assign selected = mode[1] ? (mode[0] ? window : ~window) : (mode[0] ? phase : signature[5:0]);

  always @(posedge clk) begin
    signature <= {signature[14:0], feedback} ^ {10'd0, selected};
    phase <= (phase == 6'd37) ? 6'd0 : phase + 6'd1;
    mode <= (phase[2:0] == 3'b101) ? mode + 2'd1 : mode;
    window <= (selected > window) ? selected - window : window + selected;
  end

  assign state = {window, mode, phase, signature};

endmodule
