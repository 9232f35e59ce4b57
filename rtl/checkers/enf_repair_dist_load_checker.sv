module enf_repair_dist_load_checker
  import enf_pkg::*;
  import enf_fuse_pkg::*;
(
    input logic                     clk,
    input logic                     rst_n,
    input logic                     control_load_start,
    input logic [FuseAddrWidth-1:0] control_load_base,
    input logic                     control_load_single,
    input logic                     load_fuse_read_valid,
    input logic [FuseAddrWidth-1:0] load_fuse_read_addr,
    input logic                     fuse_load_read_ready,
    input logic                     fuse_load_data_valid,
    input logic [    WordWidth-1:0] fuse_load_data,
    input logic                     header_arrived,
    input logic                     header_zero,
    input logic                     header_partial,
    input logic                     header_bad,
    input logic                     header_done,
    input logic                     finish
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

  logic read_fire;
  logic in_flight_q;
  logic read_needed;
  logic record_read;
  logic records_end_early;

  assign read_fire = load_fuse_read_valid && fuse_load_read_ready;

  enf_fuse_walk_monitor u_walk_monitor (
      .clk              (clk),
      .rst_n            (rst_n),
      .walk_start       (control_load_start),
      .walk_base        (control_load_base),
      .walk_single      (control_load_single),
      .read_fire        (read_fire),
      .read_addr        (load_fuse_read_addr),
      .data_valid       (fuse_load_data_valid),
      .data             (fuse_load_data),
      .read_needed      (read_needed),
      .record_read      (record_read),
      .records_end_early(records_end_early)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_flight_q <= 1'b0;
    end else if (read_fire || fuse_load_data_valid) begin
      in_flight_q <= read_fire;
    end
  end

  // request held with its address until taken
  a_request_held :
  assert property (load_fuse_read_valid && !fuse_load_read_ready |=>
      load_fuse_read_valid && $stable(
      load_fuse_read_addr
  ));

  // one read in flight, the next may leave with the answer
  a_one_in_flight :
  assert property (read_fire |-> !in_flight_q || fuse_load_data_valid);

  a_answer_for_read :
  assert property (fuse_load_data_valid |-> in_flight_q);

  // outside a burn only the load reads, so the controller is idle or answering when it asks
  a_read_never_waits :
  assert property (load_fuse_read_valid |-> fuse_load_read_ready);

  // no word behind a zero slot mask, a block or the walk's end
  a_read_needed :
  assert property (read_fire |-> read_needed);

  c_back_to_back :
  cover property (read_fire && fuse_load_data_valid);

  c_records_end_early :
  cover property (records_end_early);

  c_record_read_at_answer :
  cover property (read_fire && record_read && fuse_load_data_valid);

  c_block_without_done :
  cover property (header_arrived && !header_zero && !header_bad && !header_partial && !header_done);

  c_cut_header :
  cover property (header_arrived && header_partial);

  c_bad_header :
  cover property (header_arrived && header_bad);

  c_load_finish :
  cover property (finish);

  /* verilator lint_on SYNCASYNCNET */

endmodule

bind enf_repair_dist_load enf_repair_dist_load_checker u_enf_repair_dist_load_checker (
    .clk                 (clk),
    .rst_n               (rst_n),
    .control_load_start  (control_load_start),
    .control_load_base   (control_load_base),
    .control_load_single (control_load_single),
    .load_fuse_read_valid(load_fuse_read_valid),
    .load_fuse_read_addr (load_fuse_read_addr),
    .fuse_load_read_ready(fuse_load_read_ready),
    .fuse_load_data_valid(fuse_load_data_valid),
    .fuse_load_data      (fuse_load_data),
    .header_arrived      (header_arrived),
    .header_zero         (header_zero),
    .header_partial      (header_partial),
    .header_bad          (header_bad),
    .header_done         (header.done),
    .finish              (finish)
);
