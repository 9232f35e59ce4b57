module enf_tile_core (
    input  wire        clk,
    output wire [47:0] state
);

  reg  [ 7:0] operand_a;
  reg  [ 7:0] operand_b;
  reg  [11:0] accumulator;
  reg  [ 7:0] maximum;
  reg  [ 3:0] counter;
  reg  [ 7:0] flags;

  // kept by name, so that a fault can be placed on it
  (* keep *)wire [ 8:0] sum_ab;
  wire [ 7:0] difference;
  wire        a_greater;
  wire [ 7:0] larger;

  assign sum_ab = operand_a + operand_b;
  assign difference = operand_a - operand_b;
  assign a_greater = operand_a > operand_b;
  assign larger = a_greater ? operand_a : operand_b;

  always @(posedge clk) begin
    operand_a <= sum_ab[7:0] ^ {counter, counter};
    operand_b <= {operand_b[6:0], operand_b[7] ^ operand_b[5]} ^ difference;
    accumulator <= accumulator + {3'b000, sum_ab} + {4'b0000, larger};
    maximum <= (larger > maximum) ? larger : maximum;
    counter <= counter + {3'b000, a_greater};
    flags <= {
      operand_a == operand_b,
      a_greater,
      sum_ab[8],
      ^accumulator,
      accumulator[11:10] == 2'b11,
      maximum[7],
      ^difference,
      counter == 4'hf
    };
  end

  assign state = {flags, counter, maximum, accumulator, operand_b, operand_a};

endmodule
