module enf_axis_in_checker
  import enf_pkg::*;
#(
    parameter bit ENABLE_AXIS = 1'b1
) (
    input logic                           clk,
    input logic                           rst_n,
    input logic                           axis_in_tready,
    input enf_port_word_t                 axis_ingress_word,
    // read only where the port is built
    /* verilator lint_off UNUSEDSIGNAL */
    input logic                           axis_in_tvalid,
    input logic           [WordWidth-1:0] axis_in_tdata,
    input logic                           axis_in_tlast,
    input logic                           ingress_axis_ready
    /* verilator lint_on UNUSEDSIGNAL */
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

  // reset
  a_not_ready_in_reset :
  assert property (disable iff (!reset_seen) !rst_n |-> !axis_in_tready);

  if (ENABLE_AXIS) begin : g_port_on
    // the requester must hold a word until it transfers
    a_requester_holds :
    assert property (axis_in_tvalid && !axis_in_tready |=> axis_in_tvalid && $stable(
        {axis_in_tdata, axis_in_tlast}
    ));

    a_ready_from_ingress :
    assert property (axis_in_tready |-> ingress_axis_ready);

    a_same_transfer :
    assert property ((axis_in_tvalid && axis_in_tready) ==
      (axis_ingress_word.valid && ingress_axis_ready));

    a_same_word :
    assert property (axis_in_tvalid |->
      axis_ingress_word.last == axis_in_tlast && axis_ingress_word.data == axis_in_tdata);

    c_transfer :
    cover property (axis_in_tvalid && axis_in_tready);

    c_wait :
    cover property (axis_in_tvalid && !axis_in_tready);
  end

  if (!ENABLE_AXIS) begin : g_port_off
    a_port_off :
    assert property (disable iff (!reset_seen) !axis_in_tready && axis_ingress_word == '0);
  end

  /* verilator lint_on SYNCASYNCNET */

endmodule

bind enf_axis_in enf_axis_in_checker #(
    .ENABLE_AXIS(ENABLE_AXIS)
) u_enf_axis_in_checker (
    .clk               (clk),
    .rst_n             (rst_n),
    .axis_in_tvalid    (axis_in_tvalid),
    .axis_in_tready    (axis_in_tready),
    .axis_in_tdata     (axis_in_tdata),
    .axis_in_tlast     (axis_in_tlast),
    .axis_ingress_word (axis_ingress_word),
    .ingress_axis_ready(ingress_axis_ready)
);
