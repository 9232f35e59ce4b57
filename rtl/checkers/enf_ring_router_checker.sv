module enf_ring_router_checker
  import enf_pkg::*;
(
    input logic                             clk,
    input logic                             rst_n,
    input logic           [NodeIdWidth-1:0] node_id_i,
    input enf_ring_word_t                   ring_in_word,
    input enf_ring_word_t                   ring_out_word,
    input enf_ring_word_t                   router_partition_word,
    input logic           [  WordWidth-1:0] scan_router_return_mask,
    input logic                             power_on_sync,
    input logic                             enable_q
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

  typedef struct packed {
    logic valid;
    enf_kind_e kind;
    logic trailer_ok;
    enf_source_e source;
  } checker_sideband_t;

  logic                             running_q;
  enf_ring_word_t                   previous_in_q;
  logic                             previous_owned_q;
  logic                             previous_stream_q;
  logic           [  WordWidth-1:0] previous_mask_q;

  logic                             in_open_q;
  logic                             out_open_q;
  enf_header_t                      in_header_fields;
  logic                             in_header;
  // only the opcode and destination fields are read
  /* verilator lint_off UNUSEDSIGNAL */
  enf_header_t                      packet_header_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic           [LengthWidth-1:0] payload_index_q;
  logic                             in_payload;
  logic                             in_owned;
  logic                             in_stream;
  logic           [  WordWidth-1:0] allowed_change;

  logic                             bypassed;
  logic                             header_available_q;
  logic           [            2:0] power_on_cycles_q;

  assign in_header_fields = enf_header_t'(ring_in_word.data);
  assign bypassed = !(power_on_sync && enable_q);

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
          packet_header_q <= in_header_fields;
          payload_index_q <= '0;
        end
        KIND_PAYLOAD: payload_index_q <= payload_index_q + 1'b1;
        KIND_TRAILER: in_open_q <= 1'b0;
        default: ;
      endcase
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_open_q <= 1'b0;
    end else if (ring_out_word.valid && ring_out_word.kind == KIND_HEADER) begin
      out_open_q <= 1'b1;
    end else if (ring_out_word.valid && ring_out_word.kind == KIND_TRAILER) begin
      out_open_q <= 1'b0;
    end
  end

  // status words this node owns
  assign in_payload = ring_in_word.valid && ring_in_word.kind == KIND_PAYLOAD && in_open_q;

  always_comb begin
    in_owned = 1'b0;
    if (in_payload && packet_header_q.opcode == OP_STATUS) begin
      unique case (packet_header_q.dest_mode)
        DEST_UNICAST:
        in_owned = packet_header_q.dest == node_id_i && payload_index_q >= LengthWidth'(1) &&
            payload_index_q <= LengthWidth'(PageWords);
        DEST_GROUP, DEST_BROADCAST:
        in_owned = payload_index_q == LengthWidth'(node_id_i) + LengthWidth'(1);
        default: in_owned = 1'b0;
      endcase
    end
  end

  assign in_stream = in_payload && packet_header_q.opcode == OP_STREAM;

  // previous input word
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
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      header_available_q <= 1'b0;
    end else if (ring_in_word.valid && ring_in_word.kind == KIND_HEADER) begin
      header_available_q <= !bypassed;
    end else if (bypassed) begin
      header_available_q <= 1'b0;
    end
  end

  // sampled one edge later, so the hop register has seen the reset even if it was low from time zero
  a_quiet_in_reset :
  assert property (disable iff (1'b0) !rst_n |=> !ring_out_word.valid);

  // hop latency and word count
  a_hop_sideband :
  assert property (running_q |->
      checker_sideband_t'(ring_out_word[RingWordWidth-1:WordWidth]) ==
      checker_sideband_t'(previous_in_q[RingWordWidth-1:WordWidth]));

  a_hop_data :
  assert property (running_q |->
      ((ring_out_word.data ^ previous_in_q.data) & ~allowed_change) == '0);

  // framing on both sides
  a_in_idle_kind :
  assert property (!ring_in_word.valid |-> ring_in_word.kind == KIND_NONE && !ring_in_word.trailer_ok);

  a_in_kind_defined :
  assert property (ring_in_word.valid |-> ring_in_word.kind != KIND_NONE);

  a_in_header_outside :
  assert property (ring_in_word.valid && ring_in_word.kind == KIND_HEADER |-> !in_open_q);

  a_in_body_inside :
  assert property (ring_in_word.valid && (ring_in_word.kind == KIND_PAYLOAD ||
      ring_in_word.kind == KIND_TRAILER) |-> in_open_q);

  a_in_trailer_ok_only :
  assert property (ring_in_word.valid && ring_in_word.kind != KIND_TRAILER |-> !ring_in_word.trailer_ok);

  a_out_idle_kind :
  assert property (!ring_out_word.valid |-> ring_out_word.kind == KIND_NONE && !ring_out_word.trailer_ok);

  a_out_kind_defined :
  assert property (ring_out_word.valid |-> ring_out_word.kind != KIND_NONE);

  a_out_header_outside :
  assert property (ring_out_word.valid && ring_out_word.kind == KIND_HEADER |-> !out_open_q);

  a_out_body_inside :
  assert property (ring_out_word.valid && (ring_out_word.kind == KIND_PAYLOAD ||
      ring_out_word.kind == KIND_TRAILER) |-> out_open_q);

  // delivery only while available and from an accepted header
  a_bypass_no_delivery :
  assert property (router_partition_word.valid |-> !bypassed);

  a_delivery_from_header :
  assert property (router_partition_word.valid && router_partition_word.kind != KIND_HEADER |->
      header_available_q);

  a_delivery_same_word :
  assert property (router_partition_word.valid |->
      router_partition_word[RingWordWidth-2:0] == ring_in_word[RingWordWidth-2:0] &&
      ring_in_word.valid);

  // cycles since the partition power came on, saturating
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      power_on_cycles_q <= '1;
    end else if (!power_on_sync) begin
      power_on_cycles_q <= '0;
    end else if (power_on_cycles_q != '1) begin
      power_on_cycles_q <= power_on_cycles_q + 1'b1;
    end
  end

  assign in_header = ring_in_word.valid && ring_in_word.kind == KIND_HEADER;

  c_unicast_delivered :
  cover property (router_partition_word.valid && router_partition_word.kind == KIND_HEADER &&
      in_header_fields.dest_mode == DEST_UNICAST);

  c_group_delivered :
  cover property (router_partition_word.valid && router_partition_word.kind == KIND_HEADER &&
      in_header_fields.dest_mode == DEST_GROUP);

  c_broadcast_delivered :
  cover property (router_partition_word.valid && router_partition_word.kind == KIND_HEADER &&
      in_header_fields.dest_mode == DEST_BROADCAST);

  c_header_at_last_node :
  cover property (in_header && node_id_i == '1);

  c_power_off_in_packet :
  cover property (in_open_q && ring_in_word.valid && $fell(power_on_sync));

  c_header_powered_off :
  cover property (in_header && !power_on_sync);

  c_header_disabled :
  cover property (in_header && power_on_sync && !enable_q);

  // the partition reset releases within five edges of the synchronized power
  c_header_at_power_on :
  cover property (in_header && power_on_sync && power_on_cycles_q < 3'd5);

  c_return_field :
  cover property (in_stream && scan_router_return_mask != '0);

  c_owned_status_word :
  cover property (in_owned);

  /* verilator lint_on SYNCASYNCNET */

endmodule

bind enf_ring_router enf_ring_router_checker u_enf_ring_router_checker (
    .clk                    (clk),
    .rst_n                  (rst_n),
    .node_id_i              (node_id_i),
    .ring_in_word           (ring_in_word),
    .ring_out_word          (ring_out_word),
    .router_partition_word  (router_partition_word),
    .scan_router_return_mask(scan_router_return_mask),
    .power_on_sync          (power_on_sync),
    .enable_q               (enable_q)
);
