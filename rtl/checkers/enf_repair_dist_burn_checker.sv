module enf_repair_dist_burn_checker
  import enf_pkg::*;
  import enf_fuse_pkg::*;
(
    input logic                                clk,
    input logic                                rst_n,
    input logic                                control_burn_start,
    input enf_burn_state_e                     state_q,
    input logic                                done_phase_q,
    input logic                                done_q,
    input logic            [FuseAddrWidth-1:0] index_q,
    input logic            [FuseAddrWidth-1:0] length_q,
    input logic                                mismatch,
    input logic                                fuse_burn_data_valid,
    input logic                                burn_fuse_program_valid,
    input logic            [ FuseBitWidth-1:0] burn_fuse_program_bit
);

  localparam logic [FuseBitWidth-1:0] DoneBit = FuseBitWidth'(WordWidth - 1);

  logic                   reset_seen;
  logic [FuseAddrWidth:0] verified_q;
  logic                   word_verified;

  enf_first_reset_monitor u_first_reset_monitor (
      .clk       (clk),
      .rst_n     (rst_n),
      .reset_seen(reset_seen)
  );

  // words of the block read back intact
  assign word_verified = state_q == BURN_READ_WAIT && fuse_burn_data_valid && !mismatch &&
      !done_phase_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      verified_q <= '0;
    end else if (control_burn_start) begin
      verified_q <= '0;
    end else if (word_verified) begin
      verified_q <= verified_q + 1'b1;
    end
  end

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n || !reset_seen);

  // every pulse lands inside the block
  a_pulse_in_block :
  assert property (burn_fuse_program_valid |-> index_q <= length_q);

  // a word is programmed only once every word before it, header first, read back intact, so a
  // reset can never leave record bits behind a header that is not complete.
  a_words_in_order :
  assert property (burn_fuse_program_valid && !done_phase_q |-> {1'b0, index_q} == verified_q);

  a_header_without_done :
  assert property (burn_fuse_program_valid && !done_phase_q && index_q == '0 |->
      burn_fuse_program_bit != DoneBit);

  // the done bit last, after the whole block
  a_done_bit_last :
  assert property (burn_fuse_program_valid && done_phase_q |->
      index_q == '0 && burn_fuse_program_bit == DoneBit &&
      verified_q == {1'b0, length_q} + 1'b1);

  // done only while idle
  a_done_idle :
  assert property (done_q |-> state_q == BURN_IDLE);

  c_done_bit_pulse :
  cover property (burn_fuse_program_valid && done_phase_q);

  c_mismatch :
  cover property (state_q == BURN_READ_WAIT && fuse_burn_data_valid && mismatch);

endmodule

bind enf_repair_dist_burn enf_repair_dist_burn_checker u_enf_repair_dist_burn_checker (
    .clk                    (clk),
    .rst_n                  (rst_n),
    .control_burn_start     (control_burn_start),
    .state_q                (state_q),
    .done_phase_q           (done_phase_q),
    .done_q                 (done_q),
    .index_q                (index_q),
    .length_q               (length_q),
    .mismatch               (mismatch),
    .fuse_burn_data_valid   (fuse_burn_data_valid),
    .burn_fuse_program_valid(burn_fuse_program_valid),
    .burn_fuse_program_bit  (burn_fuse_program_bit)
);
