module enf_scan_host_shift_checker
  import enf_pkg::*;
  import enf_scan_pkg::*;
(
    input logic                            clk,
    input logic                            rst_n,
    /* verilator lint_off UNUSEDSIGNAL */
    input enf_scan_word_t                  frame_word,
    input enf_cfg_t                        frame_packet_config,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic           [ChainCount-1:0] frame_chain_enable,
    input logic                            capture_overrun,
    input logic                            pattern_poisoned,
    input logic                            capture_shift_issue,
    input logic                            shift_capture_complete,
    input logic           [ChainCount-1:0] stimulus_placed,
    input logic           [ChainCount-1:0] expected_placed,
    input logic           [ChainCount-1:0] mask_placed
);

  // properties sample the reset synchronously, the design resets asynchronously
  /* verilator lint_off SYNCASYNCNET */

  logic                   reset_seen;
  logic                   word_q;
  logic [  WordWidth-1:0] data_q;
  logic [BitPosWidth-1:0] bit_pos_q;
  logic [ ChainCount-1:0] stimulus_model;
  logic [ ChainCount-1:0] expected_model;
  logic [ ChainCount-1:0] mask_model;
  logic [            1:0] waiting_q;

  enf_first_reset_monitor u_first_reset_monitor (
      .clk       (clk),
      .rst_n     (rst_n),
      .reset_seen(reset_seen)
  );

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n || !reset_seen);

  // the data word one stage back, where its fields are placed
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      word_q    <= 1'b0;
      data_q    <= '0;
      bit_pos_q <= '0;
    end else begin
      word_q    <= frame_word.valid && frame_word.kind == SCAN_WORD_DATA && !capture_overrun &&
          !pattern_poisoned;
      data_q <= frame_word.data;
      bit_pos_q <= frame_word.cursor.bit_pos;
    end
  end

  // chain j of the vector takes bit offset + (j - position) of the word, nothing else
  function automatic logic [ChainCount-1:0] model_field(
      input logic [WordWidth-1:0] data, input int unsigned offset, input int unsigned width,
      input int unsigned position, input logic [ChainCount-1:0] enable);
    logic [ChainCount-1:0] vector;
    vector = '0;
    for (int unsigned chain = 0; chain < ChainCount; chain++) begin
      if (chain >= position && chain < position + width && enable[chain]) begin
        vector[chain] = data[offset+chain-position];
      end
    end
    return vector;
  endfunction

  always_comb begin
    stimulus_model = model_field(
      data_q,
      32'(frame_packet_config.slice.stim_offset),
      32'(frame_packet_config.slice.width),
      32'(bit_pos_q),
      frame_chain_enable
    );
    expected_model = model_field(
      data_q,
      32'(frame_packet_config.slice.exp_offset),
      32'(frame_packet_config.slice.width),
      32'(bit_pos_q),
      frame_chain_enable
    );
    mask_model = model_field(
      data_q,
      32'(frame_packet_config.slice.mask_offset),
      32'(frame_packet_config.slice.width),
      32'(bit_pos_q),
      frame_chain_enable
    );
  end

  // a node reads only its configured fields
  a_stimulus_field :
  assert property (word_q |-> stimulus_placed == stimulus_model);

  a_expected_field :
  assert property (word_q && frame_packet_config.slice.mode == SCAN_COMPARE |->
      expected_placed == expected_model && mask_placed == mask_model);

  a_nothing_placed :
  assert property (!word_q |-> stimulus_placed == '0 && expected_placed == '0 && mask_placed == '0);

  // every completed shift is issued once, and at most one waits
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      waiting_q <= '0;
    end else begin
      waiting_q <= waiting_q + 2'(shift_capture_complete) - 2'(capture_shift_issue);
    end
  end

  a_issue_after_complete :
  assert property (capture_shift_issue |-> waiting_q != '0 || shift_capture_complete);

  a_one_waiting :
  assert property (waiting_q <= 2'd1);

  /* verilator lint_on SYNCASYNCNET */

endmodule

bind enf_scan_host_shift enf_scan_host_shift_checker u_enf_scan_host_shift_checker (
    .clk                   (clk),
    .rst_n                 (rst_n),
    .frame_word            (frame_word),
    .frame_packet_config   (frame_packet_config),
    .frame_chain_enable    (frame_chain_enable),
    .capture_overrun       (capture_overrun),
    .pattern_poisoned      (pattern_poisoned),
    .capture_shift_issue   (capture_shift_issue),
    .shift_capture_complete(shift_capture_complete),
    .stimulus_placed       (stimulus_placed),
    .expected_placed       (expected_placed),
    .mask_placed           (mask_placed)
);
