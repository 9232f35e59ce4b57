module enf_fifo_sync_formal #(
    parameter  int unsigned DEPTH      = 4,
    parameter  int unsigned WIDTH      = 2,
    localparam int unsigned CountWidth = $clog2(DEPTH + 1)
) (
    input logic clk,
    input logic rst_n,

    input logic             push_valid,
    input logic [WIDTH-1:0] push_data,
    input logic             pop_ready
);

  localparam logic [CountWidth-1:0] FullLevel = CountWidth'(DEPTH);

  logic                             push_ready;
  logic                             pop_valid;
  logic [     WIDTH-1:0]            pop_data;
  logic [CountWidth-1:0]            count;
  logic                             push_fire;
  logic                             pop_fire;

  logic                             reset_seen;
  logic                             settled_q;
  logic                             checking;
  logic [     DEPTH-1:0][WIDTH-1:0] model_q;
  logic [     DEPTH-1:0][WIDTH-1:0] model_d;
  logic [CountWidth-1:0]            model_level_q;
  logic [CountWidth-1:0]            model_level_d;
  logic [  CountWidth:0]            pop_total_q;

  enf_fifo_sync #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_fifo (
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

  assign push_fire = push_valid && push_ready;
  assign pop_fire  = pop_valid && pop_ready;

  // the trace starts in reset
  enf_first_reset_monitor u_first_reset_monitor (
      .clk       (clk),
      .rst_n     (rst_n),
      .reset_seen(reset_seen)
  );

  always_comb begin
    assume (reset_seen || !rst_n);
  end

  assign checking = rst_n && reset_seen;

  // first edge after reset
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      settled_q <= 1'b0;
    end else begin
      settled_q <= 1'b1;
    end
  end

  // reference queue, shifted on every pop
  always_comb begin
    model_d = model_q;
    model_level_d = model_level_q;
    if (pop_fire) begin
      for (int unsigned index = 0; index < DEPTH - 1; index++) begin
        model_d[index] = model_q[index+1];
      end
      model_level_d = model_level_d - 1'b1;
    end
    if (push_fire && model_level_d < FullLevel) begin
      model_d[model_level_d] = push_data;
      model_level_d = model_level_d + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      model_q       <= '0;
      model_level_q <= '0;
      pop_total_q   <= '0;
    end else begin
      model_q       <= model_d;
      model_level_q <= model_level_d;
      if (pop_fire && pop_total_q != '1) begin
        pop_total_q <= pop_total_q + 1'b1;
      end
    end
  end

  // properties
  always_comb begin
    if (!rst_n) begin
      f_closed_in_reset : assert (!push_ready && !pop_valid);
    end
    if (checking) begin
      f_count_range : assert (count <= FullLevel);
      f_level_tracks : assert (count == model_level_q);
      f_pop_valid_when_filled : assert (pop_valid == (count != '0));
      f_pop_order : assert (!pop_valid || pop_data == model_q[0]);
      f_no_push_when_full : assert (count != FullLevel || !push_ready);
      f_push_below_full : assert (!push_fire || count < FullLevel);
      f_ready_below_full : assert (!settled_q || count == FullLevel || push_ready);
    end
  end

  // reachability
  always_comb begin
    if (checking) begin
      c_full_pop : cover (model_level_q == FullLevel && pop_fire);
      c_wrap : cover (pop_fire && pop_total_q == (CountWidth + 1)'(DEPTH + 1));
      c_push_pop : cover (push_fire && pop_fire && model_level_q == CountWidth'(1));
    end
  end

endmodule
