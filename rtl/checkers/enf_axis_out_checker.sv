module enf_axis_out_checker
  import enf_pkg::*;
#(
    parameter bit ENABLE_AXIS = 1'b1
) (
    input logic                           clk,
    input logic                           rst_n,
    // only the valid bit is read here
    /* verilator lint_off UNUSEDSIGNAL */
    input enf_port_word_t                 egress_axis_word,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                           axis_egress_ready,
    input logic                           axis_out_tvalid,
    input logic                           axis_out_tready,
    input logic           [WordWidth-1:0] axis_out_tdata,
    input logic                           axis_out_tlast,
    input logic                           axis_ingress_credit
);

  // properties sample the reset synchronously, the design resets asynchronously
  /* verilator lint_off SYNCASYNCNET */

  localparam int unsigned StoreDepth = 96;
  localparam int unsigned OccupancyWidth = 8;

  logic                      reset_seen;
  logic                      push_fire;
  logic                      out_fire;
  logic [OccupancyWidth-1:0] occupancy_q;

  enf_first_reset_monitor u_first_reset_monitor (
      .clk       (clk),
      .rst_n     (rst_n),
      .reset_seen(reset_seen)
  );

  assign push_fire = egress_axis_word.valid && axis_egress_ready;
  assign out_fire  = axis_out_tvalid && axis_out_tready;

  // words held between the egress and the port
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      occupancy_q <= '0;
    end else if (push_fire != out_fire) begin
      occupancy_q <= push_fire ? occupancy_q + 1'b1 : occupancy_q - 1'b1;
    end
  end

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n || !reset_seen);

  // reset
  a_quiet_in_reset :
  assert property (disable iff (!reset_seen) !rst_n |-> !axis_out_tvalid && !axis_ingress_credit);

  if (ENABLE_AXIS) begin : g_port_on
    // credits at the ingress keep the fifo from overflowing
    a_never_full :
    assert property (egress_axis_word.valid |-> axis_egress_ready);

    a_occupancy_bound :
    assert property (32'(occupancy_q) <= StoreDepth);

    a_no_word_from_nothing :
    assert property (axis_out_tvalid |-> occupancy_q != '0);

    // handshake
    a_tvalid_holds :
    assert property (axis_out_tvalid && !axis_out_tready |=> axis_out_tvalid && $stable(
        {axis_out_tdata, axis_out_tlast}
    ));

    a_idle_zero :
    assert property (!axis_out_tvalid |-> axis_out_tdata == '0 && !axis_out_tlast);

    // a word that finds nothing ahead of it is offered two cycles after it is pushed
    a_empty_latency :
    assert property (push_fire && occupancy_q == '0 |-> ##2 axis_out_tvalid);

    // one credit per word that leaves
    a_credit_per_word :
    assert property (axis_ingress_credit == $past(out_fire));

    // the output register is refilled whenever the sink is ready and the fifo holds a word
    a_port_refilled :
    assert property (axis_out_tready && 32'(occupancy_q) > 32'(axis_out_tvalid) |=>
      axis_out_tvalid);
  end

  if (!ENABLE_AXIS) begin : g_port_off
    a_port_off :
    assert property (disable iff (!reset_seen)
      !axis_out_tvalid && axis_out_tdata == '0 && !axis_out_tlast && !axis_ingress_credit);
  end

  c_full_store :
  cover property (32'(occupancy_q) == StoreDepth);

  c_backpressure :
  cover property (axis_out_tvalid && !axis_out_tready);

  /* verilator lint_on SYNCASYNCNET */

endmodule

bind enf_axis_out enf_axis_out_checker #(
    .ENABLE_AXIS(ENABLE_AXIS)
) u_enf_axis_out_checker (
    .clk                (clk),
    .rst_n              (rst_n),
    .egress_axis_word   (egress_axis_word),
    .axis_egress_ready  (axis_egress_ready),
    .axis_out_tvalid    (axis_out_tvalid),
    .axis_out_tready    (axis_out_tready),
    .axis_out_tdata     (axis_out_tdata),
    .axis_out_tlast     (axis_out_tlast),
    .axis_ingress_credit(axis_ingress_credit)
);
