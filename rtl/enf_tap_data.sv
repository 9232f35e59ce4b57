module enf_tap_data
  import enf_pkg::*;
  import enf_tap_pkg::*;
(
    input logic tck,
    input logic tck_rst_n,
    input logic tdi,

    // from the controller
    input  logic               [IrWidth-1:0] ctrl_data_instruction,
    input  enf_tap_dr_strobe_t               ctrl_data_strobe,
    input  logic                             ctrl_data_update_next,
    input  logic                             ctrl_logic_reset_q,
    output logic                             tdo_data_serial,

    // fifo write side
    input  logic                                  fifo_data_ready,
    input  logic          [TapFifoCountWidth-1:0] fifo_data_count,
    output logic                                  data_fifo_push_next,
    output enf_tap_word_t                         data_fifo_word,

    // core-domain status, synchronized
    input logic sync_data_core_reset,
    input logic sync_data_owner
);

  localparam logic [TapFifoCountWidth-1:0] FullCount = TapFifoCountWidth'(TapFifoDepth);

  logic                                 select_packet;
  logic                                 select_status;
  logic                                 update_packet;

  logic            [   PacketWidth-1:0] packet_shift_q;
  logic            [   PacketWidth-1:0] packet_shift_d;
  logic                                 packet_shift_enable;
  logic            [TapStatusWidth-1:0] status_shift_q;
  logic            [TapStatusWidth-1:0] status_shift_d;
  logic                                 status_shift_enable;
  logic                                 bypass_q;
  logic                                 bypass_d;
  logic                                 bypass_enable;

  enf_tap_status_t                      status_capture;
  logic                                 fifo_full;
  logic                                 dropped_q;
  logic                                 dropped_d;
  logic                                 dropped_enable;

  assign select_packet = ctrl_data_instruction == InstrPacket;
  assign select_status = ctrl_data_instruction == InstrTapStatus;
  assign fifo_full = fifo_data_count == FullCount;

  // packet register
  always_comb begin
    packet_shift_d      = packet_shift_q;
    packet_shift_enable = 1'b0;
    if (select_packet && ctrl_data_strobe.capture) begin
      packet_shift_d      = PacketWidth'(fifo_data_ready);
      packet_shift_enable = 1'b1;
    end else if (select_packet && ctrl_data_strobe.shift) begin
      packet_shift_d      = {tdi, packet_shift_q[PacketWidth-1:1]};
      packet_shift_enable = 1'b1;
    end
  end

  always_ff @(posedge tck or negedge tck_rst_n) begin
    if (!tck_rst_n) begin
      packet_shift_q <= '0;
    end else if (packet_shift_enable) begin
      packet_shift_q <= packet_shift_d;
    end
  end

  // update pushes, and a push that finds the fifo full is dropped
  assign update_packet = select_packet && ctrl_data_strobe.update;
  assign data_fifo_push_next = select_packet && ctrl_data_update_next;
  assign data_fifo_word = enf_tap_word_t'(packet_shift_q);

  always_comb begin
    dropped_d      = dropped_q;
    dropped_enable = 1'b0;
    if (ctrl_logic_reset_q) begin
      dropped_d      = 1'b0;
      dropped_enable = dropped_q;
    end else if (update_packet && fifo_full) begin
      dropped_d      = 1'b1;
      dropped_enable = 1'b1;
    end
  end

  always_ff @(posedge tck or negedge tck_rst_n) begin
    if (!tck_rst_n) begin
      dropped_q <= 1'b0;
    end else if (dropped_enable) begin
      dropped_q <= dropped_d;
    end
  end

  // status register
  always_comb begin
    status_capture            = '0;
    status_capture.core_reset = sync_data_core_reset;
    status_capture.fifo_full  = fifo_full;
    status_capture.fifo_empty = fifo_data_count == '0;
    status_capture.dropped    = dropped_q;
    status_capture.owner      = sync_data_owner;
    status_capture.fifo_level = fifo_data_count;
  end

  always_comb begin
    status_shift_d      = status_shift_q;
    status_shift_enable = 1'b0;
    if (select_status && ctrl_data_strobe.capture) begin
      status_shift_d      = status_capture;
      status_shift_enable = 1'b1;
    end else if (select_status && ctrl_data_strobe.shift) begin
      status_shift_d      = {tdi, status_shift_q[TapStatusWidth-1:1]};
      status_shift_enable = 1'b1;
    end
  end

  always_ff @(posedge tck or negedge tck_rst_n) begin
    if (!tck_rst_n) begin
      status_shift_q <= '0;
    end else if (status_shift_enable) begin
      status_shift_q <= status_shift_d;
    end
  end

  // bypass register
  always_comb begin
    bypass_d      = bypass_q;
    bypass_enable = 1'b0;
    if (!select_packet && !select_status && ctrl_data_strobe.capture) begin
      bypass_d      = 1'b0;
      bypass_enable = 1'b1;
    end else if (!select_packet && !select_status && ctrl_data_strobe.shift) begin
      bypass_d      = tdi;
      bypass_enable = 1'b1;
    end
  end

  always_ff @(posedge tck or negedge tck_rst_n) begin
    if (!tck_rst_n) begin
      bypass_q <= 1'b0;
    end else if (bypass_enable) begin
      bypass_q <= bypass_d;
    end
  end

  always_comb begin
    if (select_packet) begin
      tdo_data_serial = packet_shift_q[0];
    end else if (select_status) begin
      tdo_data_serial = status_shift_q[0];
    end else begin
      tdo_data_serial = bypass_q;
    end
  end

endmodule
