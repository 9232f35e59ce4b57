module enf_hop_monitor
  import enf_pkg::*;
(
    input logic                             clk,
    input logic                             rst_n,
    input logic           [NodeIdWidth-1:0] node_id,
    input enf_ring_word_t                   ring_in_word,
    input enf_ring_word_t                   ring_out_word
);

  timeunit 1ps; timeprecision 1ps;

  enf_ring_word_t  previous_in_word;
  logic            previous_rst_n;
  longint unsigned previous_cycle;
  enf_opcode_e     in_opcode;

  // words are stable at the falling edge and are taken by the next stage at the rising edge
  always @(negedge clk) begin
    if (rst_n && ring_out_word.valid && ring_out_word.kind == KIND_HEADER) begin
      enf_tb_pkg::hop_record(int'(node_id), enf_tb_pkg::cycle_count + 1, ring_out_word.data,
                             ring_out_word.source);
    end

    if (rst_n && node_id == '0) enf_tb_pkg::head_record(enf_tb_pkg::cycle_count + 1, ring_out_word);

    if (int'(node_id) == enf_tb_pkg::tail_node) begin
      enf_tb_pkg::tail_record(enf_tb_pkg::cycle_count + 1, rst_n ? ring_out_word : '0);
    end

    // The previous sample must lie exactly one rising edge back. A clock that starts high from
    // its random initial value falls at time zero, before any rising edge, with random flops.
    if (rst_n && previous_rst_n && enf_tb_pkg::cycle_count == previous_cycle + 1) begin
      enf_tb_pkg::hop_words_checked++;
      if (ring_out_word.valid != previous_in_word.valid) begin
        enf_tb_pkg::hop_violation($sformatf(
                                  "node %0d valid %0b after input valid %0b",
                                  node_id,
                                  ring_out_word.valid,
                                  previous_in_word.valid
                                  ));
      end else if (ring_out_word.valid) begin
        if (ring_out_word.kind != previous_in_word.kind ||
            ring_out_word.trailer_ok != previous_in_word.trailer_ok ||
            ring_out_word.source != previous_in_word.source) begin
          enf_tb_pkg::hop_violation(
              $sformatf(
              "node %0d sideband %h after input %h", node_id, ring_out_word, previous_in_word));
        end else if (ring_out_word.data != previous_in_word.data &&
                     !(ring_out_word.kind == KIND_PAYLOAD &&
                       (in_opcode == OP_STATUS || in_opcode == OP_STREAM))) begin
          enf_tb_pkg::hop_violation($sformatf(
                                    "node %0d data %h after input %h (kind %0d, opcode %0d)",
                                    node_id,
                                    ring_out_word.data,
                                    previous_in_word.data,
                                    ring_out_word.kind,
                                    in_opcode
                                    ));
        end
      end
    end

    // opcode of the packet on the input
    if (!rst_n) begin
      in_opcode <= OP_RESERVED;
    end else if (ring_in_word.valid && ring_in_word.kind == KIND_HEADER) begin
      in_opcode <= enf_opcode_e'(ring_in_word.data[31:28]);
    end

    previous_in_word <= ring_in_word;
    previous_rst_n   <= rst_n;
    previous_cycle   <= enf_tb_pkg::cycle_count;
  end

endmodule

// the gate-level build has no node module, and its top wrapper places the monitors itself
`ifndef ENF_GATES
bind enf_node enf_hop_monitor u_hop_monitor (
    .clk          (clk),
    .rst_n        (rst_n),
    .node_id      (node_id),
    .ring_in_word (ring_in_word),
    .ring_out_word(ring_out_word)
);
`endif
