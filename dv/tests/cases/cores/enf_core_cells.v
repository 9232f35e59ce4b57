module enf_cell_inv (
    input  wire A,
    output wire Y
);
  assign Y = ~A;
endmodule

module enf_cell_buf (
    input  wire A,
    output wire Y
);
  assign Y = A;
endmodule

module enf_cell_and2 (
    input  wire A,
    input  wire B,
    output wire Y
);
  assign Y = A & B;
endmodule

module enf_cell_nand2 (
    input  wire A,
    input  wire B,
    output wire Y
);
  assign Y = ~(A & B);
endmodule

module enf_cell_or2 (
    input  wire A,
    input  wire B,
    output wire Y
);
  assign Y = A | B;
endmodule

module enf_cell_nor2 (
    input  wire A,
    input  wire B,
    output wire Y
);
  assign Y = ~(A | B);
endmodule

module enf_cell_xor2 (
    input  wire A,
    input  wire B,
    output wire Y
);
  assign Y = A ^ B;
endmodule

module enf_cell_xnor2 (
    input  wire A,
    input  wire B,
    output wire Y
);
  assign Y = ~(A ^ B);
endmodule

module enf_cell_mux2 (
    input  wire A,
    input  wire B,
    input  wire S,
    output wire Y
);
  assign Y = S ? B : A;
endmodule

// no reset: a test loads every flop through the chain before it observes one
module enf_cell_sdff (
    input  wire D,
    input  wire SI,
    input  wire SE,
    input  wire CK,
    output reg  Q
);
  always @(posedge CK) Q <= SE ? SI : D;
endmodule
