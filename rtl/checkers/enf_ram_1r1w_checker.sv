module enf_ram_1r1w_checker #(
    parameter  int unsigned DEPTH     = 32,
    localparam int unsigned AddrWidth = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input logic                 clk,
    input logic                 rst_n,
    input logic                 rd_en,
    input logic [AddrWidth-1:0] rd_addr,
    input logic                 wr_en,
    input logic [AddrWidth-1:0] wr_addr
);

  logic reset_seen;

  enf_first_reset_monitor u_first_reset_monitor (
      .clk       (clk),
      .rst_n     (rst_n),
      .reset_seen(reset_seen)
  );

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n || !reset_seen);

  // in reset
  a_idle_in_reset :
  assert property (disable iff (!reset_seen) !rst_n |-> !rd_en && !wr_en);

  // addresses
  a_read_in_range :
  assert property (rd_en |-> 32'(rd_addr) < DEPTH);

  a_write_in_range :
  assert property (wr_en |-> 32'(wr_addr) < DEPTH);

endmodule

bind enf_ram_1r1w enf_ram_1r1w_checker #(
    .DEPTH(DEPTH)
) u_enf_ram_1r1w_checker (
    .clk    (clk),
    .rst_n  (rst_n),
    .rd_en  (rd_en),
    .rd_addr(rd_addr),
    .wr_en  (wr_en),
    .wr_addr(wr_addr)
);
