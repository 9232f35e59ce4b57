module enf_repair_dist_parse_checker
  import enf_pkg::*;
  import enf_fuse_pkg::*;
(
    input logic                                clk,
    input logic                                rst_n,
    input logic          [ParseCountWidth-1:0] count_q,
    input logic          [ParseCountWidth-1:0] count_kept,
    input logic                                load_parse_word_valid,
    input logic                                load_parse_block_start,
    input logic                                active_q,
    input enf_ctrl_req_t                       parse_ring_req,
    input logic                                ring_parse_ready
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

  // window bounds
  a_count_range :
  assert property (32'(count_q) <= ParseBufferBits);

  a_word_fits :
  assert property (load_parse_word_valid |-> 32'(count_kept) <= ParseRoomIdle);

  a_word_in_block :
  assert property (load_parse_word_valid |-> active_q);

  a_start_when_idle :
  assert property (load_parse_block_start |-> !active_q);

  // a merge waits for the ring
  a_request_hold :
  assert property (parse_ring_req.valid && !ring_parse_ready |=> parse_ring_req.valid && $stable(
      parse_ring_req
  ));

endmodule

bind enf_repair_dist_parse enf_repair_dist_parse_checker u_enf_repair_dist_parse_checker (
    .clk                   (clk),
    .rst_n                 (rst_n),
    .count_q               (count_q),
    .count_kept            (count_kept),
    .load_parse_word_valid (load_parse_word_valid),
    .load_parse_block_start(load_parse_block_start),
    .active_q              (active_q),
    .parse_ring_req        (parse_ring_req),
    .ring_parse_ready      (ring_parse_ready)
);
