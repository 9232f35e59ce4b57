module enf_fifo_async_checker #(
    parameter  int unsigned DEPTH        = 8,
    parameter  int unsigned WIDTH        = 32,
    localparam int unsigned CountWidth   = $clog2(DEPTH + 1),
    localparam int unsigned PointerWidth = $clog2(DEPTH) + 1
) (
    input logic                    write_clk,
    input logic                    write_rst_n,
    input logic                    push_valid,
    input logic                    push_ready,
    input logic [       WIDTH-1:0] push_data,
    input logic [  CountWidth-1:0] write_count,
    input logic [PointerWidth-1:0] write_pointer_q,
    input logic [PointerWidth-1:0] write_gray_q,
    input logic                    read_clk,
    input logic                    read_rst_n,
    input logic                    pop_valid,
    input logic                    pop_ready,
    input logic [       WIDTH-1:0] pop_data,
    input logic [PointerWidth-1:0] read_pointer_q,
    input logic [PointerWidth-1:0] read_gray_q
);

  logic                    write_reset_seen;
  logic                    read_reset_seen;
  logic                    push_fire;
  logic                    pop_fire;
  logic        [WIDTH-1:0] model_queue      [$];
  int unsigned             push_total_q;
  int unsigned             pop_total_q;
  int unsigned             push_seen_q      [3];
  int unsigned             level;
  logic                    write_checks_off;
  logic                    read_checks_off;

  // properties sample the reset synchronously, the design resets asynchronously
  /* verilator lint_off SYNCASYNCNET */

  enf_first_reset_monitor u_write_reset_monitor (
      .clk       (write_clk),
      .rst_n     (write_rst_n),
      .reset_seen(write_reset_seen)
  );

  enf_first_reset_monitor u_read_reset_monitor (
      .clk       (read_clk),
      .rst_n     (read_rst_n),
      .reset_seen(read_reset_seen)
  );

  assign push_fire = push_valid && push_ready;
  assign pop_fire  = pop_valid && pop_ready;

  // write side
  a_write_closed_in_reset :
  assert property (@(posedge write_clk) disable iff (!write_reset_seen)
    !write_rst_n |-> !push_ready);

  a_write_count_range :
  assert property (@(posedge write_clk) disable iff (!write_rst_n || !write_reset_seen)
    32'(write_count) <= DEPTH);

  a_no_overflow :
  assert property (@(posedge write_clk) disable iff (!write_rst_n || !write_reset_seen)
    push_fire |-> 32'(write_count) < DEPTH);

  a_write_gray_code :
  assert property (@(posedge write_clk) disable iff (!write_rst_n || !write_reset_seen)
    write_gray_q == (write_pointer_q ^ (write_pointer_q >> 1)));

  a_write_gray_one_bit :
  assert property (@(posedge write_clk) disable iff (!write_rst_n || !write_reset_seen) $countones(
      write_gray_q ^ $past(write_gray_q)
  ) <= 1);

  // read side
  a_read_closed_in_reset :
  assert property (@(posedge read_clk) disable iff (!read_reset_seen) !read_rst_n |-> !pop_valid);

  a_read_gray_code :
  assert property (@(posedge read_clk) disable iff (!read_rst_n || !read_reset_seen)
    read_gray_q == (read_pointer_q ^ (read_pointer_q >> 1)));

  a_read_gray_one_bit :
  assert property (@(posedge read_clk) disable iff (!read_rst_n || !read_reset_seen) $countones(
      read_gray_q ^ $past(read_gray_q)
  ) <= 1);

  a_pop_hold :
  assert property (@(posedge read_clk) disable iff (!read_rst_n || !read_reset_seen)
    pop_valid && !pop_ready |=> pop_valid && $stable(
      pop_data
  ));

  a_idle_data_zero :
  assert property (@(posedge read_clk) disable iff (!read_rst_n || !read_reset_seen)
    !pop_valid |-> pop_data == '0);

  // order, against a queue of the written words
  always @(posedge write_clk or negedge write_rst_n or negedge read_rst_n) begin
    if (!write_rst_n || !read_rst_n) begin
      model_queue.delete();
    end else if (push_fire) begin
      model_queue.push_back(push_data);
      a_model_bound : assert (model_queue.size() <= DEPTH);
    end
  end

  always @(posedge read_clk) begin
    if (read_rst_n && write_rst_n && read_reset_seen && pop_fire) begin
      a_no_underflow : assert (model_queue.size() != 0);
      if (model_queue.size() != 0) begin
        a_word_order : assert (pop_data == model_queue[0]);
        void'(model_queue.pop_front());
      end
    end
  end

  // words counted on each side, the write count as seen at the last three read edges
  always_ff @(posedge write_clk or negedge write_rst_n) begin
    if (!write_rst_n) begin
      push_total_q <= 0;
    end else if (push_fire) begin
      push_total_q <= push_total_q + 1;
    end
  end

  always_ff @(posedge read_clk or negedge read_rst_n) begin
    if (!read_rst_n) begin
      pop_total_q <= 0;
      push_seen_q <= '{default: 0};
    end else begin
      if (pop_fire) begin
        pop_total_q <= pop_total_q + 1;
      end
      push_seen_q <= '{push_total_q, push_seen_q[0], push_seen_q[1]};
    end
  end

  assign level = push_total_q - pop_total_q;
  assign write_checks_off = !write_rst_n || !read_rst_n || !write_reset_seen;
  assign read_checks_off = !write_rst_n || !read_rst_n || !read_reset_seen;

  a_level_range :
  assert property (@(posedge write_clk) disable iff (write_checks_off) level <= DEPTH);

  a_write_not_full :
  assert property (@(posedge write_clk) disable iff (write_checks_off)
    push_ready |-> level < DEPTH);

  a_write_count_safe :
  assert property (@(posedge write_clk) disable iff (write_checks_off) 32'(write_count) >= level);

  a_read_not_empty :
  assert property (@(posedge read_clk) disable iff (read_checks_off) pop_valid |-> level != 0);

  // a word is offered by the third read edge after its write
  a_shown_in_time :
  assert property (@(posedge read_clk) disable iff (read_checks_off)
    push_seen_q[2] != pop_total_q |-> pop_valid);

  /* verilator lint_on SYNCASYNCNET */

endmodule

bind enf_fifo_async enf_fifo_async_checker #(
    .DEPTH(DEPTH),
    .WIDTH(WIDTH)
) u_enf_fifo_async_checker (
    .write_clk      (write_clk),
    .write_rst_n    (write_rst_n),
    .push_valid     (push_valid),
    .push_ready     (push_ready),
    .push_data      (push_data),
    .write_count    (write_count),
    .write_pointer_q(write_pointer_q),
    .write_gray_q   (write_gray_q),
    .read_clk       (read_clk),
    .read_rst_n     (read_rst_n),
    .pop_valid      (pop_valid),
    .pop_ready      (pop_ready),
    .pop_data       (pop_data),
    .read_pointer_q (read_pointer_q),
    .read_gray_q    (read_gray_q)
);
