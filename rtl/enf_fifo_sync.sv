module enf_fifo_sync #(
    parameter  int unsigned DEPTH      = 4,
    parameter  int unsigned WIDTH      = 32,
    localparam int unsigned CountWidth = $clog2(DEPTH + 1)
) (
    input logic clk,
    input logic rst_n,

    input  logic             push_valid,
    output logic             push_ready,
    input  logic [WIDTH-1:0] push_data,

    output logic             pop_valid,
    input  logic             pop_ready,
    output logic [WIDTH-1:0] pop_data,

    output logic [CountWidth-1:0] count
);

  localparam int unsigned PointerWidth = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam logic [PointerWidth-1:0] LastEntry = PointerWidth'(DEPTH - 1);
  localparam logic [CountWidth-1:0] FullCount = CountWidth'(DEPTH);

  logic [       WIDTH-1:0] entry_q         [DEPTH];
  logic [PointerWidth-1:0] write_pointer_q;
  logic [PointerWidth-1:0] read_pointer_q;
  logic [  CountWidth-1:0] count_q;
  logic [  CountWidth-1:0] count_d;
  logic                    count_en;
  logic                    push_ready_q;
  logic                    push_fire;
  logic                    pop_fire;

  assign push_fire = push_valid && push_ready_q;
  assign pop_fire  = pop_valid && pop_ready;

  // storage
  always_ff @(posedge clk) begin
    if (push_fire) begin
      entry_q[write_pointer_q] <= push_data;
    end
  end

  // pointers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_pointer_q <= '0;
    end else if (push_fire) begin
      write_pointer_q <= (write_pointer_q == LastEntry) ? '0 : write_pointer_q + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_pointer_q <= '0;
    end else if (pop_fire) begin
      read_pointer_q <= (read_pointer_q == LastEntry) ? '0 : read_pointer_q + 1'b1;
    end
  end

  // occupancy
  always_comb begin
    count_en = push_fire != pop_fire;
    count_d  = push_fire ? count_q + 1'b1 : count_q - 1'b1;
  end

  // ready is a flop so that it stays low through reset and for the first cycle after
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_q      <= '0;
      push_ready_q <= 1'b0;
    end else begin
      if (count_en) begin
        count_q <= count_d;
      end
      push_ready_q <= count_en ? (count_d != FullCount) : (count_q != FullCount);
    end
  end

  assign push_ready = push_ready_q;
  assign pop_valid  = count_q != '0;
  assign pop_data   = entry_q[read_pointer_q];
  assign count      = count_q;

endmodule
