module enf_fifo_sync_checker #(
    parameter  int unsigned DEPTH      = 4,
    parameter  int unsigned WIDTH      = 32,
    localparam int unsigned CountWidth = $clog2(DEPTH + 1)
) (
    input logic                  clk,
    input logic                  rst_n,
    input logic                  push_valid,
    input logic                  push_ready,
    input logic [     WIDTH-1:0] push_data,
    input logic                  pop_valid,
    input logic                  pop_ready,
    input logic [     WIDTH-1:0] pop_data,
    input logic [CountWidth-1:0] count
);

  localparam logic [CountWidth-1:0] FullLevel = CountWidth'(DEPTH);

  logic                             reset_seen;
  logic                             push_fire;
  logic                             pop_fire;
  logic                             settled_q;
  logic [     DEPTH-1:0][WIDTH-1:0] shadow_q;
  logic [     DEPTH-1:0][WIDTH-1:0] shadow_d;
  logic [CountWidth-1:0]            shadow_level_q;
  logic [CountWidth-1:0]            shadow_level_d;

  enf_first_reset_monitor u_first_reset_monitor (
      .clk       (clk),
      .rst_n     (rst_n),
      .reset_seen(reset_seen)
  );

  assign push_fire = push_valid && push_ready;
  assign pop_fire  = pop_valid && pop_ready;

  // shadow queue, shifted on every pop
  always_comb begin
    shadow_d = shadow_q;
    shadow_level_d = shadow_level_q;
    if (pop_fire) begin
      for (int unsigned index = 0; index < DEPTH - 1; index++) begin
        shadow_d[index] = shadow_q[index+1];
      end
      shadow_level_d = shadow_level_d - 1'b1;
    end
    if (push_fire && shadow_level_d < FullLevel) begin
      shadow_d[shadow_level_d] = push_data;
      shadow_level_d = shadow_level_d + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      settled_q      <= 1'b0;
      shadow_q       <= '0;
      shadow_level_q <= '0;
    end else begin
      settled_q      <= 1'b1;
      shadow_q       <= shadow_d;
      shadow_level_q <= shadow_level_d;
    end
  end

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n || !reset_seen);

  // no transfer in reset
  a_closed_in_reset :
  assert property (disable iff (!reset_seen) !rst_n |-> !push_ready && !pop_valid);

  // occupancy
  a_count_range :
  assert property (32'(count) <= DEPTH);

  a_no_push_when_full :
  assert property (32'(count) == DEPTH |-> !push_ready);

  a_push_below_full :
  assert property (push_fire |-> 32'(count) < DEPTH);

  a_pop_valid_when_filled :
  assert property (pop_valid == (count != '0));

  a_count_step :
  assert property (32'(count) == 32'($past(count)) + 32'($past(push_fire)) - 32'($past(pop_fire)));

  // nothing lost, duplicated or reordered
  a_level_tracks :
  assert property (count == shadow_level_q);

  a_pop_order :
  assert property (pop_valid |-> pop_data == shadow_q[0]);

  // from the first edge after reset every free entry takes a push
  a_ready_below_full :
  assert property (settled_q && count != FullLevel |-> push_ready);

  // handshake stability
  a_push_hold :
  assert property (push_valid && !push_ready |=> push_valid && $stable(push_data));

  a_pop_hold :
  assert property (pop_valid && !pop_ready |=> pop_valid && $stable(pop_data));

endmodule

bind enf_fifo_sync enf_fifo_sync_checker #(
    .DEPTH(DEPTH),
    .WIDTH(WIDTH)
) u_enf_fifo_sync_checker (
    .clk       (clk),
    .rst_n     (rst_n),
    .push_valid(push_valid),
    .push_ready(push_ready),
    .push_data (push_data),
    .pop_valid (pop_valid),
    .pop_ready (pop_ready),
    .pop_data  (pop_data),
    .count     (count)
);
