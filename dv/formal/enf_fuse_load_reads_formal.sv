module enf_fuse_load_reads_formal
  import enf_pkg::*;
  import enf_fuse_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                     control_load_start,
    input logic [FuseAddrWidth-1:0] control_load_base,
    input logic                     control_load_single,
    input logic                     parse_load_active,
    input logic                     parse_load_room_idle,
    input logic                     parse_load_room_busy,
    input logic                     parse_load_stopped,
    input logic                     fuse_read_valid,
    input logic [    WordWidth-1:0] fuse_read_data
);

  // outputs that these properties do not read
  /* verilator lint_off UNUSEDSIGNAL */
  logic                     load_control_end_valid;
  logic [ FuseEndWidth-1:0] load_control_end;
  logic                     load_control_header_error;
  logic                     load_parse_block_start;
  logic [FuseAddrWidth-1:0] load_parse_block_length;
  logic                     load_parse_word_valid;
  logic [    WordWidth-1:0] load_parse_word;
  logic                     fuse_program_ready;
  logic                     fuse_program_done;
  logic                     fuse_read_en;
  logic                     fuse_program_en;
  logic [FuseAddrWidth-1:0] fuse_addr;
  logic [ FuseBitWidth-1:0] fuse_bit;
  /* verilator lint_on UNUSEDSIGNAL */

  logic                     reset_seen;
  logic                     checking;
  logic                     load_busy;
  logic                     read_valid;
  logic [FuseAddrWidth-1:0] read_addr;
  logic                     read_ready;
  logic                     data_valid;
  logic [    WordWidth-1:0] data;
  logic                     read_fire;
  logic                     read_needed;
  logic                     record_read;
  logic                     records_end_early;

  // The parser's flow control and end flags are left free, because the loader must need every
  // word it reads whatever the parser reports.
  enf_repair_dist_load u_load (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .control_load_start       (control_load_start),
      .control_load_base        (control_load_base),
      .control_load_single      (control_load_single),
      .load_control_busy        (load_busy),
      .load_control_end_valid   (load_control_end_valid),
      .load_control_end         (load_control_end),
      .load_control_header_error(load_control_header_error),
      .load_fuse_read_valid     (read_valid),
      .load_fuse_read_addr      (read_addr),
      .fuse_load_read_ready     (read_ready),
      .fuse_load_data_valid     (data_valid),
      .fuse_load_data           (data),
      .load_parse_block_start   (load_parse_block_start),
      .load_parse_block_length  (load_parse_block_length),
      .load_parse_word_valid    (load_parse_word_valid),
      .load_parse_word          (load_parse_word),
      .parse_load_active        (parse_load_active),
      .parse_load_room_idle     (parse_load_room_idle),
      .parse_load_room_busy     (parse_load_room_busy),
      .parse_load_stopped       (parse_load_stopped)
  );

  enf_fuse_ctrl u_fuse_ctrl (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .regs_fuse_pulse        ('0),
      .dist_fuse_read_valid   (read_valid),
      .dist_fuse_read_addr    (read_addr),
      .fuse_dist_read_ready   (read_ready),
      .fuse_dist_data_valid   (data_valid),
      .fuse_dist_data         (data),
      .dist_fuse_program_valid(1'b0),
      .dist_fuse_program_addr ('0),
      .dist_fuse_program_bit  ('0),
      .fuse_dist_program_ready(fuse_program_ready),
      .fuse_dist_program_done (fuse_program_done),
      .fuse_read_en           (fuse_read_en),
      .fuse_program_en        (fuse_program_en),
      .fuse_addr              (fuse_addr),
      .fuse_bit               (fuse_bit),
      .fuse_read_valid        (fuse_read_valid),
      .fuse_read_data         (fuse_read_data)
  );

  // the trace starts in reset
  enf_first_reset_monitor u_first_reset_monitor (
      .clk       (clk),
      .rst_n     (rst_n),
      .reset_seen(reset_seen)
  );

  // the distributor starts a walk only while the loader is idle
  always_comb begin
    assume (reset_seen || !rst_n);
    assume (!control_load_start || !load_busy);
  end

  assign checking  = rst_n && reset_seen;
  assign read_fire = read_valid && read_ready;

  enf_fuse_walk_monitor u_walk_monitor (
      .clk              (clk),
      .rst_n            (rst_n),
      .walk_start       (control_load_start),
      .walk_base        (control_load_base),
      .walk_single      (control_load_single),
      .read_fire        (read_fire),
      .read_addr        (read_addr),
      .data_valid       (data_valid),
      .data             (data),
      .read_needed      (read_needed),
      .record_read      (record_read),
      .records_end_early(records_end_early)
  );

  // properties
  always_comb begin
    if (checking) begin
      f_read_needed : assert (!read_fire || read_needed);
    end
  end

  // reachability
  always_comb begin
    if (checking) begin
      c_records_end_early : cover (records_end_early);
      c_record_read_at_answer : cover (read_fire && record_read && data_valid);
    end
  end

endmodule
