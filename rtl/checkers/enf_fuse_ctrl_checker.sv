module enf_fuse_ctrl_checker
  import enf_pkg::*;
  import enf_fuse_pkg::*;
(
    input logic                      clk,
    input logic                      rst_n,
    input logic [FusePulseWidth-1:0] regs_fuse_pulse,
    input logic                      fuse_read_en,
    input logic                      fuse_program_en,
    input logic [ FuseAddrWidth-1:0] fuse_addr,
    input logic [  FuseBitWidth-1:0] fuse_bit,
    input logic                      fuse_read_valid
);

  logic                      reset_seen;
  logic                      read_outstanding_q;
  logic [FusePulseWidth-1:0] pulse_length_q;
  logic [FusePulseWidth-1:0] pulse_expected_q;
  logic                      pulse_start;
  logic                      program_en_q;

  enf_first_reset_monitor u_first_reset_monitor (
      .clk       (clk),
      .rst_n     (rst_n),
      .reset_seen(reset_seen)
  );

  // read in flight
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_outstanding_q <= 1'b0;
    end else if (fuse_read_en || fuse_read_valid) begin
      read_outstanding_q <= fuse_read_en;
    end
  end

  // pulse length against the width at its start
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      program_en_q <= 1'b0;
    end else begin
      program_en_q <= fuse_program_en;
    end
  end

  assign pulse_start = fuse_program_en && !program_en_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pulse_length_q   <= '0;
      pulse_expected_q <= '0;
    end else if (fuse_program_en) begin
      pulse_length_q <= pulse_start ? FusePulseWidth'(1) : pulse_length_q + 1'b1;
      if (pulse_start) begin
        pulse_expected_q <= (regs_fuse_pulse == '0) ? FusePulseWidth'(1) : regs_fuse_pulse;
      end
    end
  end

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n || !reset_seen);

  // one read in flight
  a_one_read :
  assert property (fuse_read_en |-> !read_outstanding_q);

  a_read_alone :
  assert property (fuse_read_en |-> !fuse_program_en);

  a_pulse_after_read :
  assert property (fuse_program_en |-> !read_outstanding_q);

  // pulse shape
  a_pulse_stable :
  assert property (fuse_program_en && $past(
      fuse_program_en
  ) |-> $stable(
      fuse_addr
  ) && $stable(
      fuse_bit
  ));

  a_pulse_length :
  assert property (fuse_program_en ##1 !fuse_program_en |-> pulse_length_q == pulse_expected_q);

  a_pulse_not_longer :
  assert property (fuse_program_en && !pulse_start |-> pulse_length_q < pulse_expected_q);

endmodule

bind enf_fuse_ctrl enf_fuse_ctrl_checker u_enf_fuse_ctrl_checker (
    .clk            (clk),
    .rst_n          (rst_n),
    .regs_fuse_pulse(regs_fuse_pulse),
    .fuse_read_en   (fuse_read_en),
    .fuse_program_en(fuse_program_en),
    .fuse_addr      (fuse_addr),
    .fuse_bit       (fuse_bit),
    .fuse_read_valid(fuse_read_valid)
);
