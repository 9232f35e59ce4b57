module enf_fifo_async_formal #(
    parameter  int unsigned DEPTH        = 4,
    parameter  int unsigned WIDTH        = 2,
    localparam int unsigned CountWidth   = $clog2(DEPTH + 1),
    localparam int unsigned PointerWidth = $clog2(DEPTH) + 1
) (
    input logic write_clk,
    input logic read_clk,
    input logic rst_n,

    input logic             push_valid,
    input logic [WIDTH-1:0] push_data,
    input logic             pop_ready,

    input logic [PointerWidth-1:0] watch_index
);

  localparam int unsigned IndexWidth = PointerWidth;
  localparam logic [IndexWidth-1:0] FullLevel = IndexWidth'(DEPTH);

  logic                                  write_rst_n;
  logic                                  push_ready;
  logic [CountWidth-1:0]                 write_count;
  logic                                  pop_valid;
  logic [     WIDTH-1:0]                 pop_data;

  logic                                  read_reset_seen;
  logic                                  write_reset_seen;
  logic                                  checking;
  logic [IndexWidth-1:0]                 push_count_q;
  logic [IndexWidth-1:0]                 pop_count_q;
  logic [IndexWidth-1:0]                 level;
  logic [IndexWidth-1:0]                 watch_index_q;
  logic [     WIDTH-1:0]                 watch_data_q;
  logic [           2:0][IndexWidth-1:0] push_seen_q;

  // the write side leaves the core reset on its own clock, as in the tap bridge
  enf_reset_sync u_write_reset_sync (
      .clk         (write_clk),
      .rst_n       (rst_n),
      .rst_sync_n  (write_rst_n),
      .rst_released()
  );

  enf_fifo_async #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_fifo (
      .write_clk  (write_clk),
      .write_rst_n(write_rst_n),
      .push_valid (push_valid),
      .push_ready (push_ready),
      .push_data  (push_data),
      .write_count(write_count),
      .read_clk   (read_clk),
      .read_rst_n (rst_n),
      .pop_valid  (pop_valid),
      .pop_ready  (pop_ready),
      .pop_data   (pop_data)
  );

  // the trace starts in reset, held until both clocks have had an edge
  enf_first_reset_monitor u_read_reset_monitor (
      .clk       (read_clk),
      .rst_n     (rst_n),
      .reset_seen(read_reset_seen)
  );

  enf_first_reset_monitor u_write_reset_monitor (
      .clk       (write_clk),
      .rst_n     (rst_n),
      .reset_seen(write_reset_seen)
  );

  always_comb begin
    assume ((read_reset_seen && write_reset_seen) || !rst_n);
  end

  assign checking = rst_n && read_reset_seen && write_reset_seen;

  // one watched position of the word stream, any position, kept for the whole trace
  always_ff @(posedge write_clk) begin
    watch_index_q <= watch_index;
  end

  always_comb begin
    assume (watch_index == watch_index_q);
  end

  // reference of the written words, by push count
  always_ff @(posedge write_clk or negedge write_rst_n) begin
    if (!write_rst_n) begin
      push_count_q <= '0;
      watch_data_q <= '0;
    end else if (push_valid && push_ready) begin
      push_count_q <= push_count_q + 1'b1;
      if (push_count_q == watch_index) begin
        watch_data_q <= push_data;
      end
    end
  end

  always_ff @(posedge read_clk or negedge rst_n) begin
    if (!rst_n) begin
      pop_count_q <= '0;
    end else if (pop_valid && pop_ready) begin
      pop_count_q <= pop_count_q + 1'b1;
    end
  end

  assign level = push_count_q - pop_count_q;

  // push count as seen at the last three read edges
  always_ff @(posedge read_clk or negedge rst_n) begin
    if (!rst_n) begin
      push_seen_q <= '0;
    end else begin
      push_seen_q <= {push_seen_q[1:0], push_count_q};
    end
  end

  // properties
  always_comb begin
    if (!rst_n) begin
      f_closed_in_reset : assert (!push_ready && !pop_valid);
    end
    if (checking) begin
      f_level_range : assert (level <= FullLevel);
      f_write_not_full : assert (!push_ready || level < FullLevel);
      f_write_count_safe : assert (IndexWidth'(write_count) >= level);
      f_read_not_empty : assert (!pop_valid || level != '0);
      f_pop_order : assert (!(pop_valid && pop_count_q == watch_index) || pop_data == watch_data_q);
      f_shown_in_time : assert (push_seen_q[2] == pop_count_q || pop_valid);
    end
  end

  // reachability
  always_comb begin
    if (checking) begin
      c_full_pop : cover (level == FullLevel && pop_valid && pop_ready);
      c_wrap :
      cover (pop_count_q == IndexWidth'(DEPTH + 2) && pop_valid && watch_index == pop_count_q);
      c_write_stale : cover (write_count == CountWidth'(DEPTH) && level == '0);
    end
  end

endmodule
