module enf_axis_out
  import enf_pkg::*;
#(
    parameter bit ENABLE_AXIS = 1'b1
) (
    input logic clk,
    input logic rst_n,

    input  enf_port_word_t egress_axis_word,
    output logic           axis_egress_ready,

    output logic                 axis_out_tvalid,
    input  logic                 axis_out_tready,
    output logic [WordWidth-1:0] axis_out_tdata,
    output logic                 axis_out_tlast,

    output logic axis_ingress_credit
);

  localparam int unsigned AxisFifoDepth = 96;

  typedef struct packed {
    logic                 last;
    logic [WordWidth-1:0] data;
  } enf_axis_entry_t;

  if (ENABLE_AXIS) begin : g_fifo
    logic                                          fifo_pop_valid;
    logic                                          fifo_pop_ready;
    enf_axis_entry_t                               fifo_pop_entry;
    // the level is read by the bound checker
    /* verilator lint_off UNUSEDSIGNAL */
    logic            [$clog2(AxisFifoDepth+1)-1:0] fifo_count;
    /* verilator lint_on UNUSEDSIGNAL */

    logic                                          out_valid_q;
    enf_axis_entry_t                               out_entry_q;
    enf_axis_entry_t                               out_entry_d;
    logic                                          out_enable;
    logic                                          out_fire;
    logic                                          credit_q;

    // egress fifo, the ingress credits keep it from overflowing
    enf_fifo_sync #(
        .DEPTH(AxisFifoDepth),
        .WIDTH($bits(enf_axis_entry_t))
    ) u_fifo (
        .clk       (clk),
        .rst_n     (rst_n),
        .push_valid(egress_axis_word.valid),
        .push_ready(axis_egress_ready),
        .push_data ({egress_axis_word.last, egress_axis_word.data}),
        .pop_valid (fifo_pop_valid),
        .pop_ready (fifo_pop_ready),
        .pop_data  (fifo_pop_entry),
        .count     (fifo_count)
    );

    // output register
    assign out_fire = out_valid_q && axis_out_tready;
    assign fifo_pop_ready = !out_valid_q || axis_out_tready;
    assign out_enable = fifo_pop_ready && (out_valid_q || fifo_pop_valid);
    assign out_entry_d = fifo_pop_valid ? fifo_pop_entry : '0;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        out_valid_q <= 1'b0;
        out_entry_q <= '0;
      end else if (out_enable) begin
        out_valid_q <= fifo_pop_valid;
        out_entry_q <= out_entry_d;
      end
    end

    // one credit for every word that leaves the port
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        credit_q <= 1'b0;
      end else if (credit_q || out_fire) begin
        credit_q <= out_fire;
      end
    end

    assign axis_out_tvalid     = out_valid_q;
    assign axis_out_tdata      = out_entry_q.data;
    assign axis_out_tlast      = out_entry_q.last;
    assign axis_ingress_credit = credit_q;
  end else begin : g_no_fifo
    // nothing enters or leaves without the port
    /* verilator lint_off UNUSEDSIGNAL */
    logic unused_inputs;
    /* verilator lint_on UNUSEDSIGNAL */

    assign unused_inputs       = ^{clk, rst_n, egress_axis_word, axis_out_tready};
    assign axis_egress_ready   = 1'b1;
    assign axis_out_tvalid     = 1'b0;
    assign axis_out_tdata      = '0;
    assign axis_out_tlast      = 1'b0;
    assign axis_ingress_credit = 1'b0;
  end

endmodule
