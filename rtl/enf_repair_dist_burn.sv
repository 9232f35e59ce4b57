module enf_repair_dist_burn
  import enf_pkg::*;
  import enf_fuse_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // block to write, it fits the array
    input  logic                     control_burn_start,
    input  logic [FuseAddrWidth-1:0] control_burn_base,
    input  logic [FuseAddrWidth-1:0] control_burn_length,
    output logic                     burn_control_done,
    output logic                     burn_control_error,

    // record words
    output logic                     burn_analyze_read_en,
    output logic [FuseAddrWidth-1:0] burn_analyze_read_addr,
    input  logic [    WordWidth-1:0] analyze_burn_read_data,

    // fuse reads and pulses
    output logic                     burn_fuse_read_valid,
    output logic [FuseAddrWidth-1:0] burn_fuse_read_addr,
    input  logic                     fuse_burn_read_ready,
    input  logic                     fuse_burn_data_valid,
    input  logic [    WordWidth-1:0] fuse_burn_data,
    output logic                     burn_fuse_program_valid,
    output logic [FuseAddrWidth-1:0] burn_fuse_program_addr,
    output logic [ FuseBitWidth-1:0] burn_fuse_program_bit,
    input  logic                     fuse_burn_program_ready,
    input  logic                     fuse_burn_program_done
);

  localparam int unsigned DoneBit = WordWidth - 1;

  enf_burn_state_e                            state_q;
  enf_burn_state_e                            state_d;
  logic                                       done_phase_q;
  logic                                       done_phase_d;
  logic                   [FuseAddrWidth-1:0] base_q;
  logic                   [FuseAddrWidth-1:0] length_q;
  logic                   [FuseAddrWidth-1:0] index_q;
  logic                   [FuseAddrWidth-1:0] index_d;
  logic                   [    WordWidth-1:0] target_q;
  logic                   [    WordWidth-1:0] target_d;
  logic                   [    WordWidth-1:0] left_q;
  logic                   [    WordWidth-1:0] left_d;
  logic                   [    WordWidth-1:0] left_pick;
  logic                   [ FuseBitWidth-1:0] left_bit;
  logic                                       finish;
  logic                                       step_enable;
  logic                                       mismatch;
  logic                                       done_q;
  logic                                       error_q;
  enf_fuse_block_header_t                     header;
  logic                   [FuseAddrWidth-1:0] word_addr;

  always_comb begin
    header = '0;
    header.length = length_q;
    header.length_n = ~length_q;
  end

  assign word_addr = base_q + index_q;
  assign mismatch  = fuse_burn_data != target_q;

  // lowest bit to blow first
  assign left_pick = left_q & (~left_q + 1'b1);

  always_comb begin
    left_bit = '0;
    for (int unsigned position = 0; position < WordWidth; position++) begin
      if (left_pick[position]) begin
        left_bit = FuseBitWidth'(position);
      end
    end
  end

  // header, record words, then the done bit
  always_comb begin
    state_d = state_q;
    done_phase_d = done_phase_q;
    index_d = index_q;
    target_d = target_q;
    left_d = left_q;
    finish = 1'b0;
    burn_analyze_read_en = 1'b0;
    burn_fuse_read_valid = 1'b0;
    burn_fuse_program_valid = 1'b0;
    unique case (state_q)
      BURN_IDLE: begin
        if (control_burn_start) begin
          state_d = BURN_FETCH;
          done_phase_d = 1'b0;
          index_d = '0;
        end
      end
      BURN_FETCH: begin
        if (index_q == '0) begin
          target_d = header;
          left_d   = header;
          state_d  = BURN_PROGRAM;
        end else begin
          burn_analyze_read_en = 1'b1;
          state_d = BURN_FETCH_WAIT;
        end
      end
      BURN_FETCH_WAIT: begin
        target_d = analyze_burn_read_data;
        left_d   = analyze_burn_read_data;
        state_d  = BURN_PROGRAM;
      end
      BURN_PROGRAM: begin
        if (left_q == '0) begin
          state_d = BURN_READ;
        end else begin
          burn_fuse_program_valid = 1'b1;
          if (fuse_burn_program_ready) begin
            left_d  = left_q & ~left_pick;
            state_d = BURN_PULSE_WAIT;
          end
        end
      end
      BURN_PULSE_WAIT: begin
        if (fuse_burn_program_done) begin
          state_d = BURN_PROGRAM;
        end
      end
      BURN_READ: begin
        burn_fuse_read_valid = 1'b1;
        if (fuse_burn_read_ready) begin
          state_d = BURN_READ_WAIT;
        end
      end
      BURN_READ_WAIT: begin
        if (fuse_burn_data_valid) begin
          if (mismatch || done_phase_q) begin
            finish = 1'b1;
          end else if (index_q == length_q) begin
            done_phase_d = 1'b1;
            index_d = '0;
            target_d = header | (WordWidth'(1) << DoneBit);
            left_d = WordWidth'(1) << DoneBit;
            state_d = BURN_PROGRAM;
          end else begin
            index_d = index_q + 1'b1;
            state_d = BURN_FETCH;
          end
        end
      end
      default: state_d = BURN_IDLE;
    endcase
    if (finish) begin
      state_d = BURN_IDLE;
    end
  end

  assign step_enable = state_q != BURN_IDLE || control_burn_start;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q      <= BURN_IDLE;
      done_phase_q <= 1'b0;
      index_q      <= '0;
      target_q     <= '0;
      left_q       <= '0;
    end else if (step_enable) begin
      state_q      <= state_d;
      done_phase_q <= done_phase_d;
      index_q      <= index_d;
      target_q     <= target_d;
      left_q       <= left_d;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      base_q   <= '0;
      length_q <= '0;
    end else if (control_burn_start) begin
      base_q   <= control_burn_base;
      length_q <= control_burn_length;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done_q  <= 1'b0;
      error_q <= 1'b0;
    end else begin
      done_q <= finish;
      if (finish) begin
        error_q <= mismatch;
      end
    end
  end

  assign burn_analyze_read_addr = index_q - 1'b1;
  assign burn_fuse_read_addr = word_addr;
  assign burn_fuse_program_addr = word_addr;
  assign burn_fuse_program_bit = left_bit;
  assign burn_control_done = done_q;
  assign burn_control_error = error_q;

endmodule
