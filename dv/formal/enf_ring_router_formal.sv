module enf_ring_router_formal
  import enf_pkg::*;
(
    input logic                   clk,
    input logic                   rst_n,
    input logic [NodeIdWidth-1:0] node_id_i,
    input logic                   node_power_on,
    input logic                   regs_node_enable,

    input enf_ring_word_t                  ring_in_word,
    input logic           [GroupCount-1:0] cfg_router_groups,
    input logic           [ WordWidth-1:0] status_router_node_word,
    input logic           [ WordWidth-1:0] status_router_page_word,
    input logic           [ WordWidth-1:0] scan_router_return_mask,
    input logic           [ WordWidth-1:0] scan_router_return_data,
    input logic                            regs_router_clear_lost
);

  localparam int unsigned IndexWidth = NodeIdWidth + 1;
  localparam int unsigned ModelIndexWidth = 8;

  enf_ring_word_t                       ring_out_word;
  enf_ring_word_t                       router_partition_word;
  // status and register outputs are not part of these properties
  logic                                 router_partition_rst_n;
  logic           [     IndexWidth-1:0] router_partition_index;
  logic           [      PageWidth-1:0] router_status_page;
  logic           [      PageWidth-1:0] router_status_select;
  logic                                 router_status_results_lost;
  logic                                 router_status_enabled;
  logic                                 router_status_powered;
  logic                                 router_regs_available;
  logic                                 router_regs_partition_on;

  logic                                 reset_seen;
  logic                                 checking;
  logic                                 running_q;
  logic           [    NodeIdWidth-1:0] node_id_q;
  logic                                 in_open_q;
  enf_header_t                          in_header;
  enf_header_t                          packet_header_q;
  logic           [ModelIndexWidth-1:0] payload_index_q;
  logic                                 in_payload;
  logic                                 in_owned;
  logic                                 in_stream;
  enf_ring_word_t                       previous_in_q;
  logic                                 previous_owned_q;
  logic                                 previous_stream_q;
  logic           [      WordWidth-1:0] previous_mask_q;
  logic           [      WordWidth-1:0] allowed_change;
  logic                                 bypassed;
  logic                                 header_available_q;

  enf_ring_router u_router (
      .clk                       (clk),
      .rst_n                     (rst_n),
      .core_rst_n                (rst_n),
      .node_id_i                 (node_id_i),
      .node_power_on             (node_power_on),
      .regs_node_enable          (regs_node_enable),
      .ring_in_word              (ring_in_word),
      .ring_out_word             (ring_out_word),
      .router_partition_rst_n    (router_partition_rst_n),
      .router_partition_word     (router_partition_word),
      .router_partition_index    (router_partition_index),
      .cfg_router_groups         (cfg_router_groups),
      .router_status_page        (router_status_page),
      .router_status_select      (router_status_select),
      .router_status_results_lost(router_status_results_lost),
      .router_status_enabled     (router_status_enabled),
      .router_status_powered     (router_status_powered),
      .status_router_node_word   (status_router_node_word),
      .status_router_page_word   (status_router_page_word),
      .scan_router_return_mask   (scan_router_return_mask),
      .scan_router_return_data   (scan_router_return_data),
      .regs_router_clear_lost    (regs_router_clear_lost),
      .router_regs_available     (router_regs_available),
      .router_regs_partition_on  (router_regs_partition_on)
  );

  // the trace starts in reset
  enf_first_reset_monitor u_first_reset_monitor (
      .clk       (clk),
      .rst_n     (rst_n),
      .reset_seen(reset_seen)
  );

  always_ff @(posedge clk) begin
    node_id_q <= node_id_i;
  end

  assign checking  = rst_n && reset_seen;
  assign in_header = enf_header_t'(ring_in_word.data);

  // the node number is wired, and the ring carries whole packets
  always_comb begin
    assume (reset_seen || !rst_n);
    if (reset_seen) begin
      assume (node_id_i == node_id_q);
    end
    if (checking) begin
      assume (ring_in_word.valid || (ring_in_word.kind == KIND_NONE && !ring_in_word.trailer_ok));
      assume (!ring_in_word.valid || ring_in_word.kind != KIND_NONE);
      assume (!ring_in_word.valid || ring_in_word.kind == KIND_TRAILER || !ring_in_word.trailer_ok);
      assume (!(ring_in_word.valid && ring_in_word.kind == KIND_HEADER) || !in_open_q);
      assume (!(ring_in_word.valid && ring_in_word.kind inside {KIND_PAYLOAD, KIND_TRAILER}) ||
          in_open_q);
    end
  end

  // reference framing of the input
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_open_q       <= 1'b0;
      packet_header_q <= '0;
      payload_index_q <= '0;
    end else if (ring_in_word.valid) begin
      unique case (ring_in_word.kind)
        KIND_HEADER: begin
          in_open_q       <= 1'b1;
          packet_header_q <= in_header;
          payload_index_q <= '0;
        end
        KIND_PAYLOAD: begin
          if (payload_index_q != '1) begin
            payload_index_q <= payload_index_q + 1'b1;
          end
        end
        KIND_TRAILER: in_open_q <= 1'b0;
        default: ;
      endcase
    end
  end

  // status words this node fills, and stream words it may return into
  assign in_payload = ring_in_word.valid && ring_in_word.kind == KIND_PAYLOAD && in_open_q;

  always_comb begin
    in_owned = 1'b0;
    if (in_payload && packet_header_q.opcode == OP_STATUS) begin
      unique case (packet_header_q.dest_mode)
        DEST_UNICAST:
        in_owned = packet_header_q.dest == node_id_i && payload_index_q >= ModelIndexWidth'(1) &&
            payload_index_q <= ModelIndexWidth'(PageWords);
        DEST_GROUP, DEST_BROADCAST:
        in_owned = payload_index_q == ModelIndexWidth'(node_id_i) + ModelIndexWidth'(1);
        default: in_owned = 1'b0;
      endcase
    end
  end

  assign in_stream = in_payload && packet_header_q.opcode == OP_STREAM;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      running_q         <= 1'b0;
      previous_in_q     <= '0;
      previous_owned_q  <= 1'b0;
      previous_stream_q <= 1'b0;
      previous_mask_q   <= '0;
    end else begin
      running_q         <= 1'b1;
      previous_in_q     <= ring_in_word;
      previous_owned_q  <= in_owned;
      previous_stream_q <= in_stream;
      previous_mask_q   <= scan_router_return_mask;
    end
  end

  always_comb begin
    if (previous_owned_q) begin
      allowed_change = '1;
    end else if (previous_stream_q) begin
      allowed_change = previous_mask_q;
    end else begin
      allowed_change = '0;
    end
  end

  // availability at the header of the packet being delivered
  assign bypassed = !(u_router.power_on_sync && u_router.enable_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      header_available_q <= 1'b0;
    end else if (ring_in_word.valid && ring_in_word.kind == KIND_HEADER) begin
      header_available_q <= !bypassed;
    end else if (bypassed) begin
      header_available_q <= 1'b0;
    end
  end

  // properties
  always_comb begin
    if (!rst_n) begin
      f_quiet_in_reset : assert (!ring_out_word.valid);
    end
    if (checking) begin
      f_hop_sideband :
      assert (!running_q ||
          ring_out_word[RingWordWidth-1:WordWidth] == previous_in_q[RingWordWidth-1:WordWidth]);
      f_hop_data :
      assert (!running_q || ((ring_out_word.data ^ previous_in_q.data) & ~allowed_change) == '0);
      f_bypass_no_delivery : assert (!router_partition_word.valid || !bypassed);
      f_delivery_from_header :
      assert (!router_partition_word.valid || router_partition_word.kind == KIND_HEADER ||
          header_available_q);
      f_delivery_same_word :
      assert (!router_partition_word.valid || (ring_in_word.valid &&
          router_partition_word[RingWordWidth-2:0] == ring_in_word[RingWordWidth-2:0]));
    end
  end

  // reachability
  always_comb begin
    if (checking) begin
      c_status_fill : cover (previous_owned_q && ring_out_word.data != previous_in_q.data);
      c_return : cover (previous_stream_q && ring_out_word.data != previous_in_q.data);
      c_delivered_trailer :
      cover (router_partition_word.valid && router_partition_word.kind == KIND_TRAILER);
    end
  end

endmodule
