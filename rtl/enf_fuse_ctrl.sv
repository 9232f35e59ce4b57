module enf_fuse_ctrl
  import enf_pkg::*;
  import enf_fuse_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic [FusePulseWidth-1:0] regs_fuse_pulse,

    // word reads
    input  logic                     dist_fuse_read_valid,
    input  logic [FuseAddrWidth-1:0] dist_fuse_read_addr,
    output logic                     fuse_dist_read_ready,
    output logic                     fuse_dist_data_valid,
    output logic [    WordWidth-1:0] fuse_dist_data,

    // bit programming
    input  logic                     dist_fuse_program_valid,
    input  logic [FuseAddrWidth-1:0] dist_fuse_program_addr,
    input  logic [ FuseBitWidth-1:0] dist_fuse_program_bit,
    output logic                     fuse_dist_program_ready,
    output logic                     fuse_dist_program_done,

    // efuse macro
    output logic                     fuse_read_en,
    output logic                     fuse_program_en,
    output logic [FuseAddrWidth-1:0] fuse_addr,
    output logic [ FuseBitWidth-1:0] fuse_bit,
    input  logic                     fuse_read_valid,
    input  logic [    WordWidth-1:0] fuse_read_data
);

  enf_fuse_state_e                      state_q;
  enf_fuse_state_e                      state_d;
  logic                                 read_en_q;
  logic                                 program_en_q;
  logic            [ FuseAddrWidth-1:0] addr_q;
  logic            [  FuseBitWidth-1:0] bit_q;
  logic            [FusePulseWidth-1:0] pulse_count_q;
  logic            [FusePulseWidth-1:0] pulse_count_d;
  logic                                 pulse_count_enable;
  logic                                 read_return;
  logic                                 read_fire;
  logic                                 program_fire;
  logic                                 pulse_last;
  logic                                 addr_enable;

  assign read_return = state_q == FUSE_READ_WAIT && fuse_read_valid;
  assign pulse_last = state_q == FUSE_PULSE && pulse_count_q == '0;

  // a read may follow the answer of the last one, a pulse needs a quiet array
  assign fuse_dist_read_ready = state_q == FUSE_IDLE || state_q == FUSE_RECOVER || read_return;
  assign fuse_dist_program_ready = state_q == FUSE_IDLE || state_q == FUSE_RECOVER;
  assign read_fire = dist_fuse_read_valid && fuse_dist_read_ready;
  assign program_fire = dist_fuse_program_valid && fuse_dist_program_ready && !read_fire;

  // sequencer
  always_comb begin
    state_d = state_q;
    unique case (state_q)
      FUSE_IDLE, FUSE_RECOVER: begin
        if (read_fire) begin
          state_d = FUSE_READ_WAIT;
        end else if (program_fire) begin
          state_d = FUSE_PULSE;
        end else begin
          state_d = FUSE_IDLE;
        end
      end
      FUSE_READ_WAIT: begin
        if (read_fire) begin
          state_d = FUSE_READ_WAIT;
        end else if (read_return) begin
          state_d = FUSE_IDLE;
        end
      end
      FUSE_PULSE: begin
        if (pulse_last) begin
          state_d = FUSE_RECOVER;
        end
      end
      default: state_d = FUSE_IDLE;
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= FUSE_IDLE;
    end else begin
      state_q <= state_d;
    end
  end

  // pulse width, zero acts as one
  always_comb begin
    pulse_count_enable = program_fire || state_q == FUSE_PULSE;
    if (program_fire) begin
      pulse_count_d = (regs_fuse_pulse == '0) ? '0 : regs_fuse_pulse - 1'b1;
    end else begin
      pulse_count_d = pulse_count_q - 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pulse_count_q <= '0;
    end else if (pulse_count_enable) begin
      pulse_count_q <= pulse_count_d;
    end
  end

  // macro strobes
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_en_q    <= 1'b0;
      program_en_q <= 1'b0;
    end else begin
      read_en_q    <= read_fire;
      program_en_q <= program_fire || (state_q == FUSE_PULSE && !pulse_last);
    end
  end

  assign addr_enable = read_fire || program_fire;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      addr_q <= '0;
    end else if (addr_enable) begin
      addr_q <= read_fire ? dist_fuse_read_addr : dist_fuse_program_addr;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bit_q <= '0;
    end else if (program_fire) begin
      bit_q <= dist_fuse_program_bit;
    end
  end

  assign fuse_read_en = read_en_q;
  assign fuse_program_en = program_en_q;
  assign fuse_addr = addr_q;
  assign fuse_bit = bit_q;

  assign fuse_dist_data_valid = read_return;
  assign fuse_dist_data = fuse_read_data;
  assign fuse_dist_program_done = state_q == FUSE_RECOVER;

endmodule
