module enf_ring_router
  import enf_pkg::*;
#(
    localparam int unsigned IndexWidth = NodeIdWidth + 1
) (
    input logic                   clk,
    input logic                   rst_n,
    input logic                   core_rst_n,
    input logic [NodeIdWidth-1:0] node_id_i,
    input logic                   node_power_on,
    input logic                   regs_node_enable,

    // data ring
    input  enf_ring_word_t ring_in_word,
    output enf_ring_word_t ring_out_word,

    // partition reset and delivery
    output logic                            router_partition_rst_n,
    output enf_ring_word_t                  router_partition_word,
    output logic           [IndexWidth-1:0] router_partition_index,
    input  logic           [GroupCount-1:0] cfg_router_groups,

    // status fill
    output logic [PageWidth-1:0] router_status_page,
    output logic [PageWidth-1:0] router_status_select,
    output logic                 router_status_results_lost,
    output logic                 router_status_enabled,
    output logic                 router_status_powered,
    input  logic [WordWidth-1:0] status_router_node_word,
    input  logic [WordWidth-1:0] status_router_page_word,

    // return field
    input logic [WordWidth-1:0] scan_router_return_mask,
    input logic [WordWidth-1:0] scan_router_return_data,

    // node registers
    input  logic regs_router_clear_lost,
    output logic router_regs_available,
    output logic router_regs_partition_on
);

  typedef struct packed {
    logic match;
    logic stream;
    logic summary;
    logic addressed;
  } router_packet_t;

  // only the opcode and destination fields are read
  /* verilator lint_off UNUSEDSIGNAL */
  enf_header_t                       in_header;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                              in_header_valid;
  logic                              in_payload_valid;
  logic                              in_trailer_valid;

  logic                              power_on_sync;
  logic                              power_on_q;
  logic                              power_fell;
  logic                              partition_power_rst_n;
  logic                              partition_ready_q;
  logic                              enable_q;
  logic                              node_available;

  logic                              dest_match;
  router_packet_t                    packet_d;
  router_packet_t                    packet_q;
  logic                              packet_update;
  logic                              packet_accept_d;
  logic                              packet_accept_q;
  logic                              word_available;

  logic             [IndexWidth-1:0] payload_index_d;
  logic             [IndexWidth-1:0] payload_index_q;
  logic                              status_slot_d;
  logic                              status_slot_q;
  logic                              index_update;
  logic                              select_update;
  logic             [ PageWidth-1:0] status_page_q;
  logic                              status_clear_lost_q;

  logic                              results_lost_q;
  logic                              results_lost_shown;
  logic                              lost_clear;
  enf_node_status_t                  unavailable_word;

  logic                              status_fill;
  logic             [ WordWidth-1:0] fill_data;
  logic                              return_apply;
  logic             [ WordWidth-1:0] return_mask;
  logic                              deliver;
  enf_ring_word_t                    hop_d;

  // incoming word
  assign in_header = enf_header_t'(ring_in_word.data);
  assign in_header_valid = ring_in_word.valid && ring_in_word.kind == KIND_HEADER;
  assign in_payload_valid = ring_in_word.valid && ring_in_word.kind == KIND_PAYLOAD;
  assign in_trailer_valid = ring_in_word.valid && ring_in_word.kind == KIND_TRAILER;

  // partition power and reset
  enf_sync #(
      .WIDTH (1),
      .STAGES(2)
  ) u_power_sync (
      .clk     (clk),
      .rst_n   (core_rst_n),
      .async_in(node_power_on),
      .sync_out(power_on_sync)
  );

  assign partition_power_rst_n = core_rst_n & power_on_sync;

  enf_reset_sync u_partition_reset_sync (
      .clk         (clk),
      .rst_n       (partition_power_rst_n),
      .rst_sync_n  (router_partition_rst_n),
      .rst_released()
  );

  // high from the first edge after the partition leaves reset, so no header is delivered into reset
  always_ff @(posedge clk or negedge router_partition_rst_n) begin
    if (!router_partition_rst_n) begin
      partition_ready_q <= 1'b0;
    end else begin
      partition_ready_q <= 1'b1;
    end
  end

  // the enable comes across the chip from the register block, so it is registered here first
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      power_on_q <= 1'b0;
      enable_q   <= 1'b0;
    end else begin
      power_on_q <= power_on_sync;
      enable_q   <= regs_node_enable;
    end
  end

  assign power_fell = power_on_q && !power_on_sync;
  assign node_available = power_on_sync && enable_q && partition_ready_q;

  // destination match
  always_comb begin
    unique case (in_header.dest_mode)
      DEST_UNICAST:   dest_match = in_header.dest == node_id_i;
      DEST_GROUP:     dest_match = cfg_router_groups[in_header.dest[GroupIdWidth-1:0]];
      DEST_BROADCAST: dest_match = 1'b1;
      default:        dest_match = 1'b0;
    endcase
  end

  // packet state
  always_comb begin
    packet_d = '0;
    if (in_header_valid) begin
      packet_d.match = dest_match;
      packet_d.stream = in_header.opcode == OP_STREAM;
      packet_d.summary = in_header.opcode == OP_STATUS &&
          (in_header.dest_mode == DEST_GROUP || in_header.dest_mode == DEST_BROADCAST);
      packet_d.addressed = in_header.opcode == OP_STATUS && in_header.dest_mode == DEST_UNICAST &&
          dest_match;
    end
  end

  assign packet_update = in_header_valid || in_trailer_valid;

  // a packet is accepted only if the node stays available from its header on
  always_comb begin
    if (in_header_valid) begin
      packet_accept_d = node_available;
    end else if (in_trailer_valid) begin
      packet_accept_d = 1'b0;
    end else begin
      packet_accept_d = packet_accept_q && node_available;
    end
  end

  assign word_available = packet_accept_q && node_available;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      packet_q <= '0;
    end else if (packet_update) begin
      packet_q <= packet_d;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      packet_accept_q <= 1'b0;
    end else begin
      packet_accept_q <= packet_accept_d;
    end
  end

  // payload index and own status slot of the next payload word
  always_comb begin
    payload_index_d = '0;
    status_slot_d   = 1'b0;
    if (in_payload_valid) begin
      payload_index_d = payload_index_q + IndexWidth'(payload_index_q != '1);
      if (packet_q.summary) begin
        status_slot_d = payload_index_q == IndexWidth'(node_id_i);
      end else if (packet_q.addressed) begin
        status_slot_d = payload_index_q < IndexWidth'(PageWords);
      end
    end
  end

  assign index_update = in_header_valid || in_payload_valid || in_trailer_valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      payload_index_q <= '0;
      status_slot_q   <= 1'b0;
    end else if (index_update) begin
      payload_index_q <= payload_index_d;
      status_slot_q   <= status_slot_d;
    end
  end

  // page select of an addressed status frame
  assign select_update = in_payload_valid && packet_q.addressed && payload_index_q == '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      status_page_q       <= '0;
      status_clear_lost_q <= 1'b0;
    end else if (select_update) begin
      status_page_q       <= ring_in_word.data[PageWidth-1:0];
      status_clear_lost_q <= ring_in_word.data[WordWidth-1];
    end
  end

  // results lost, a power drop wins over a clear in the same cycle
  assign lost_clear = regs_router_clear_lost || (in_trailer_valid && ring_in_word.trailer_ok &&
      packet_q.addressed && status_clear_lost_q && word_available);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      results_lost_q <= 1'b0;
    end else if (power_fell) begin
      results_lost_q <= 1'b1;
    end else if (lost_clear) begin
      results_lost_q <= 1'b0;
    end
  end

  // the word that latches with the power drop must already show the loss
  assign results_lost_shown = results_lost_q || power_fell;

  always_comb begin
    unavailable_word              = '0;
    unavailable_word.marker       = UnavailableMarker;
    unavailable_word.results_lost = results_lost_shown;
    unavailable_word.node_id      = node_id_i;
  end

  // replacement
  assign status_fill = in_payload_valid && status_slot_q && (packet_q.match || !word_available);

  always_comb begin
    if (!word_available) begin
      fill_data = unavailable_word;
    end else if (packet_q.summary) begin
      fill_data = status_router_node_word;
    end else begin
      fill_data = status_router_page_word;
    end
  end

  assign return_apply = in_payload_valid && packet_q.stream && packet_q.match && word_available;
  assign return_mask  = return_apply ? scan_router_return_mask : '0;

  always_comb begin
    hop_d = ring_in_word;
    if (status_fill) begin
      hop_d.data = fill_data;
    end else begin
      hop_d.data = (ring_in_word.data & ~return_mask) | (scan_router_return_data & return_mask);
    end
  end

  // hop register
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ring_out_word <= '0;
    end else begin
      ring_out_word <= hop_d;
    end
  end

  // delivery to the partition
  always_comb begin
    if (in_header_valid) begin
      deliver = node_available && dest_match;
    end else begin
      deliver = ring_in_word.valid && packet_q.match && word_available;
    end
  end

  always_comb begin
    router_partition_word       = ring_in_word;
    router_partition_word.valid = deliver;
  end

  assign router_partition_index     = payload_index_q;
  assign router_status_page         = status_page_q;
  assign router_status_select       = payload_index_q[PageWidth-1:0];
  assign router_status_results_lost = results_lost_q;
  assign router_status_enabled      = enable_q;
  assign router_status_powered      = power_on_sync;
  assign router_regs_available      = node_available;
  assign router_regs_partition_on   = partition_ready_q;

endmodule
