module enf_tap_bridge
  import enf_pkg::*;
  import enf_tap_pkg::*;
(
    // tap, tck domain
    input  logic tck,
    input  logic trst_n,
    input  logic tms,
    input  logic tdi,
    output logic tdo,
    output logic tdo_en,

    // core
    input  logic           clk,
    input  logic           rst_n,
    output enf_port_word_t tap_ingress_word,
    input  logic           ingress_tap_ready,
    output logic           tap_ingress_abort,
    input  logic           ingress_tap_owner
);

  logic                                       tck_rst_n;
  logic                                       write_rst_n;

  logic                                       tdo_data_serial;
  logic               [          IrWidth-1:0] ctrl_data_instruction;
  enf_tap_dr_strobe_t                         ctrl_data_strobe;
  logic                                       ctrl_data_update_next;
  logic                                       ctrl_logic_reset_q;

  logic                                       fifo_data_ready;
  logic               [TapFifoCountWidth-1:0] fifo_data_count;
  logic                                       data_fifo_push_next;
  logic                                       data_fifo_push_q;
  enf_tap_word_t                              data_fifo_word;
  logic                                       sync_data_core_reset;
  logic                                       sync_data_owner;

  logic                                       core_running_q;
  logic                                       owner_q;
  logic                                       core_tck_reset;
  logic                                       core_tck_reset_q;
  logic                                       drain_q;
  logic                                       drain_d;
  logic                                       drain;
  logic                                       fifo_pop_valid;
  logic                                       fifo_pop_ready;
  enf_tap_word_t                              fifo_pop_word;

  // resets, each released on its own clock
  enf_reset_sync u_tck_reset_sync (
      .clk         (tck),
      .rst_n       (trst_n),
      .rst_sync_n  (tck_rst_n),
      .rst_released()
  );

  // the write side follows the core reset, and a tck reset leaves it alone so that the core
  // side can drain the words already written without the pointers jumping
  enf_reset_sync u_write_reset_sync (
      .clk         (tck),
      .rst_n       (rst_n),
      .rst_sync_n  (write_rst_n),
      .rst_released()
  );

  // tap controller and data registers
  enf_tap_ctrl u_ctrl (
      .tck                  (tck),
      .tck_rst_n            (tck_rst_n),
      .tms                  (tms),
      .tdi                  (tdi),
      .tdo_data_serial      (tdo_data_serial),
      .tdo                  (tdo),
      .tdo_en               (tdo_en),
      .ctrl_data_instruction(ctrl_data_instruction),
      .ctrl_data_strobe     (ctrl_data_strobe),
      .ctrl_data_update_next(ctrl_data_update_next),
      .ctrl_logic_reset_q   (ctrl_logic_reset_q)
  );

  enf_tap_data u_data (
      .tck                  (tck),
      .tck_rst_n            (tck_rst_n),
      .tdi                  (tdi),
      .ctrl_data_instruction(ctrl_data_instruction),
      .ctrl_data_strobe     (ctrl_data_strobe),
      .ctrl_data_update_next(ctrl_data_update_next),
      .ctrl_logic_reset_q   (ctrl_logic_reset_q),
      .tdo_data_serial      (tdo_data_serial),
      .fifo_data_ready      (fifo_data_ready),
      .fifo_data_count      (fifo_data_count),
      .data_fifo_push_next  (data_fifo_push_next),
      .data_fifo_word       (data_fifo_word),
      .sync_data_core_reset (sync_data_core_reset),
      .sync_data_owner      (sync_data_owner)
  );

  // status from the core domain
  enf_sync #(
      .WIDTH(2)
  ) u_status_sync (
      .clk     (tck),
      .rst_n   (tck_rst_n),
      .async_in({owner_q, !core_running_q}),
      .sync_out({sync_data_owner, sync_data_core_reset})
  );

  // The push is decoded at the edge into Update-DR and held in a flop of the write side's reset,
  // because trst_n clears the controller asynchronously and a push decoded from its state could
  // fall while the pointers capture it. A push whose state meets trst_n still writes its word at
  // the next edge, in Test-Logic-Reset, and the core side drains it with the rest.
  always_ff @(posedge tck or negedge write_rst_n) begin
    if (!write_rst_n) begin
      data_fifo_push_q <= 1'b0;
    end else if (data_fifo_push_q != data_fifo_push_next) begin
      data_fifo_push_q <= data_fifo_push_next;
    end
  end

  // word fifo
  enf_fifo_async #(
      .DEPTH(TapFifoDepth),
      .WIDTH($bits(enf_tap_word_t))
  ) u_fifo (
      .write_clk  (tck),
      .write_rst_n(write_rst_n),
      .push_valid (data_fifo_push_q),
      .push_ready (fifo_data_ready),
      .push_data  (data_fifo_word),
      .write_count(fifo_data_count),
      .read_clk   (clk),
      .read_rst_n (rst_n),
      .pop_valid  (fifo_pop_valid),
      .pop_ready  (fifo_pop_ready),
      .pop_data   (fifo_pop_word)
  );

  // core reset as a level for the status register
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      core_running_q <= 1'b0;
    end else if (!core_running_q) begin
      core_running_q <= 1'b1;
    end
  end

  // owner flag registered before it crosses, the decode of the owner code can glitch
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      owner_q <= 1'b0;
    end else if (owner_q != ingress_tap_owner) begin
      owner_q <= ingress_tap_owner;
    end
  end

  // tck reset seen in the core domain
  enf_sync #(
      .WIDTH(1)
  ) u_tck_reset_core_sync (
      .clk     (clk),
      .rst_n   (rst_n),
      .async_in(ctrl_logic_reset_q),
      .sync_out(core_tck_reset)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      core_tck_reset_q <= 1'b0;
    end else if (core_tck_reset_q != core_tck_reset) begin
      core_tck_reset_q <= core_tck_reset;
    end
  end

  assign tap_ingress_abort = core_tck_reset && !core_tck_reset_q;

  // drain, one word a cycle, through the tck reset and until the fifo runs dry
  assign drain = core_tck_reset || drain_q;
  assign drain_d = core_tck_reset || (drain_q && fifo_pop_valid);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drain_q <= 1'b0;
    end else if (drain_q != drain_d) begin
      drain_q <= drain_d;
    end
  end

  // words to the ingress
  assign fifo_pop_ready = drain || ingress_tap_ready;

  always_comb begin
    tap_ingress_word = '0;
    if (fifo_pop_valid && !drain) begin
      tap_ingress_word.valid = 1'b1;
      tap_ingress_word.last  = fifo_pop_word.last;
      tap_ingress_word.data  = fifo_pop_word.data;
    end
  end

endmodule
