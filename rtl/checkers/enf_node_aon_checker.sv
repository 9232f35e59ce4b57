module enf_node_aon_checker (
    input logic clk,
    input logic rst_n,
    input logic aon_rst_n,
    input logic ring_in_valid,
    input logic ctrl_in_valid
);

  // properties sample the reset synchronously, the design resets asynchronously
  /* verilator lint_off SYNCASYNCNET */

  logic reset_seen;

  enf_first_reset_monitor u_first_reset_monitor (
      .clk       (clk),
      .rst_n     (rst_n),
      .reset_seen(reset_seen)
  );

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n || !reset_seen);

  // the always-on part leaves reset two edges after the core, and a word that arrives in between
  // would be dropped by its hop register or control-ring stop
  a_no_ring_word_in_reset :
  assert property (!aon_rst_n |-> !ring_in_valid);

  a_no_ctrl_word_in_reset :
  assert property (!aon_rst_n |-> !ctrl_in_valid);

  /* verilator lint_on SYNCASYNCNET */

endmodule

bind enf_node_aon enf_node_aon_checker u_enf_node_aon_checker (
    .clk          (clk),
    .rst_n        (rst_n),
    .aon_rst_n    (aon_rst_n),
    .ring_in_valid(ring_in_word.valid),
    .ctrl_in_valid(ctrl_in_word.valid)
);
