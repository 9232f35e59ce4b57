module enf_mbist_decode_checker
  import enf_pkg::*;
  import enf_mbist_pkg::*;
(
    input logic                            clk,
    input logic                            rst_n,
    // the source field is not read
    /* verilator lint_off UNUSEDSIGNAL */
    input enf_ring_word_t                  router_mbist_word,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                            scan_mbist_busy,
    input logic                            repair_mbist_busy,
    input logic                            session_decode_busy,
    input logic                            decode_session_accept,
    input logic           [MemPerNode-1:0] decode_session_select,
    input logic           [ WordWidth-1:0] decode_status_select,
    input enf_cmd_error_t                  decode_error
);

  // properties sample the reset synchronously, the design resets asynchronously
  /* verilator lint_off SYNCASYNCNET */

  logic reset_seen;

  enf_first_reset_monitor u_first_reset_monitor (
      .clk       (clk),
      .rst_n     (rst_n),
      .reset_seen(reset_seen)
  );

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n || !reset_seen);

  // only the opcode is read
  /* verilator lint_off UNUSEDSIGNAL */
  enf_header_t header;
  /* verilator lint_on UNUSEDSIGNAL */
  logic        mbist_packet_q;
  logic        good_trailer;
  logic        node_busy;

  assign header = enf_header_t'(router_mbist_word.data);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mbist_packet_q <= 1'b0;
    end else if (router_mbist_word.valid && router_mbist_word.kind == KIND_HEADER) begin
      mbist_packet_q <= header.opcode == OP_MBIST;
    end else if (router_mbist_word.valid && router_mbist_word.kind == KIND_TRAILER) begin
      mbist_packet_q <= 1'b0;
    end
  end

  assign good_trailer = router_mbist_word.valid && router_mbist_word.kind == KIND_TRAILER &&
      router_mbist_word.trailer_ok && mbist_packet_q;

  // scan pattern or capture, session, or repair action in progress
  assign node_busy = scan_mbist_busy || session_decode_busy || repair_mbist_busy;

  // acceptance
  a_accept_not_busy :
  assert property (decode_session_accept |-> !node_busy);

  a_busy_refused :
  assert property (good_trailer && node_busy |-> !decode_session_accept);

  a_accept_at_good_trailer :
  assert property (decode_session_accept |-> good_trailer);

  a_error_at_good_trailer :
  assert property (decode_error.valid |-> good_trailer && decode_error.code != CMD_ERR_NONE);

  a_one_answer :
  assert property (!(decode_session_accept && decode_error.valid));

  a_busy_answered :
  assert property (good_trailer && node_busy |-> decode_error.valid);

  // the accepted selection is kept for the status page
  a_select_kept :
  assert property (decode_session_accept |=> decode_status_select == WordWidth'($past(
      decode_session_select
  )));

  c_accept :
  cover property (decode_session_accept);

  c_busy_refusal :
  cover property (good_trailer && node_busy);

  /* verilator lint_on SYNCASYNCNET */

endmodule

bind enf_mbist_decode enf_mbist_decode_checker u_enf_mbist_decode_checker (
    .clk                  (clk),
    .rst_n                (rst_n),
    .router_mbist_word    (router_mbist_word),
    .scan_mbist_busy      (scan_mbist_busy),
    .repair_mbist_busy    (repair_mbist_busy),
    .session_decode_busy  (session_decode_busy),
    .decode_session_accept(decode_session_accept),
    .decode_session_select(decode_session_select),
    .decode_status_select (decode_status_select),
    .decode_error         (decode_error)
);
