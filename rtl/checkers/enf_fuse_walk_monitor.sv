module enf_fuse_walk_monitor
  import enf_pkg::*;
  import enf_fuse_pkg::*;
(
    input  logic                     clk,
    input  logic                     rst_n,
    input  logic                     walk_start,
    input  logic [FuseAddrWidth-1:0] walk_base,
    input  logic                     walk_single,
    input  logic                     read_fire,
    input  logic [FuseAddrWidth-1:0] read_addr,
    input  logic                     data_valid,
    input  logic [    WordWidth-1:0] data,
    output logic                     read_needed,
    output logic                     record_read,
    output logic                     records_end_early
);

  localparam int unsigned StreamWidth = FuseAddrWidth + 5;
  localparam int unsigned HistoryBits = 2 * WordWidth;
  localparam logic [FuseEndWidth-1:0] ArrayEnd = FuseEndWidth'(FuseWords);

  // stream bits of a record from its slot mask
  function automatic logic [StreamWidth-1:0] record_size(input logic [RepairSlots-1:0] mask);
    logic [StreamWidth-1:0] size;
    size = StreamWidth'(16);
    for (int unsigned slot = 0; slot < RepairSlots; slot++) begin
      if (mask[slot]) size = size + StreamWidth'(slot < SpareRows ? RowWidth : ColumnWidth);
    end
    return size;
  endfunction

  logic                                       header_open_q;
  logic                                       header_open_d;
  logic                   [ FuseEndWidth-1:0] header_next_q;
  logic                   [ FuseEndWidth-1:0] header_next_d;
  logic                                       single_q;
  logic                                       pending_q;
  logic                                       pending_d;
  logic                                       pending_header_q;
  logic                                       pending_header_d;
  logic                   [FuseAddrWidth-1:0] pending_addr_q;
  logic                   [FuseAddrWidth-1:0] pending_addr_d;
  logic                                       records_q;
  logic                                       records_d;
  logic                   [FuseAddrWidth-1:0] block_addr_q;
  logic                   [FuseAddrWidth-1:0] block_addr_d;
  logic                   [FuseAddrWidth-1:0] block_length_q;
  logic                   [FuseAddrWidth-1:0] block_length_d;
  logic                   [FuseAddrWidth-1:0] issued_q;
  logic                   [FuseAddrWidth-1:0] issued_d;
  logic                   [FuseAddrWidth-1:0] received_q;
  logic                   [FuseAddrWidth-1:0] received_d;
  logic                   [  StreamWidth-1:0] mask_at_q;
  logic                   [  StreamWidth-1:0] mask_at_d;
  logic                                       ended_q;
  logic                                       ended_d;
  logic                   [  HistoryBits-1:0] history_q;
  logic                   [  HistoryBits-1:0] history_d;

  enf_fuse_block_header_t                     header;
  logic                   [ FuseEndWidth-1:0] header_after;
  logic                                       header_block;
  logic                                       header_cut;
  logic                                       header_read;
  logic                   [  StreamWidth-1:0] received_bits;
  logic                   [  StreamWidth-1:0] block_bits;
  logic                   [              5:0] history_index;
  logic                   [  RepairSlots-1:0] mask;

  // header kinds
  assign header = enf_fuse_block_header_t'(data);
  assign header_after = FuseEndWidth'(pending_addr_q) + FuseEndWidth'(header.length) + 1'b1;
  assign header_block = header.length_n == ~header.length && header.reserved == '0 &&
      header_after <= ArrayEnd;
  assign header_cut = data != '0 && header.length_n != ~header.length && data[WordWidth-1:16] == '0;

  always_comb begin
    header_open_d = header_open_q;
    header_next_d = header_next_q;
    pending_d = pending_q;
    pending_header_d = pending_header_q;
    pending_addr_d = pending_addr_q;
    records_d = records_q;
    block_addr_d = block_addr_q;
    block_length_d = block_length_q;
    issued_d = issued_q;
    received_d = received_q;
    mask_at_d = mask_at_q;
    ended_d = ended_q;
    history_d = history_q;
    records_end_early = 1'b0;
    received_bits = '0;
    block_bits = '0;
    history_index = '0;
    mask = '0;

    // answer of the read in flight
    if (data_valid && pending_q) begin
      pending_d = 1'b0;
      if (pending_header_q) begin
        header_open_d = 1'b0;
        if (header_cut) begin
          header_next_d = FuseEndWidth'(pending_addr_q) + 1'b1;
          header_open_d = !single_q && header_next_d < ArrayEnd;
        end else if (header_block) begin
          header_next_d = header_after;
          header_open_d = !single_q && header_after < ArrayEnd;
          records_d = header.done && header.length != '0;
          block_addr_d = pending_addr_q;
          block_length_d = header.length;
          issued_d = '0;
          received_d = '0;
          mask_at_d = '0;
          ended_d = 1'b0;
        end
      end else begin
        history_d = {data, history_q[HistoryBits-1:WordWidth]};
        received_d = received_q + 1'b1;
        received_bits = {received_d, 5'd0};
        block_bits = {block_length_q, 5'd0};

        // a word completes at most two masks, because a record takes at least 24 bits
        for (int unsigned step = 0; step < 2; step++) begin
          if (!ended_d && mask_at_d + StreamWidth'(RepairSlots) <= received_bits) begin
            history_index = 6'(mask_at_d + StreamWidth'(HistoryBits) - received_bits);
            mask = RepairSlots'(history_d >> history_index);
            if (block_bits - mask_at_d < StreamWidth'(16) || mask == '0) begin
              ended_d = 1'b1;
              records_end_early = received_d != block_length_q;
            end else begin
              mask_at_d = mask_at_d + record_size(mask);
            end
          end
        end
      end
    end

    // a read is the next header while the walk goes on, or the next record word of a done block
    // whose received words leave its next slot mask unknown
    header_read = header_open_d && read_addr == header_next_d[FuseAddrWidth-1:0];
    record_read = records_d && !ended_d && issued_d != block_length_d &&
        read_addr == block_addr_d + issued_d + 1'b1;
    read_needed = header_read || record_read;

    if (read_fire) begin
      pending_d = 1'b1;
      pending_header_d = header_read;
      pending_addr_d = read_addr;
      if (header_read) begin
        header_open_d = 1'b0;
        records_d = 1'b0;
      end else begin
        issued_d = issued_d + 1'b1;
      end
    end

    if (walk_start) begin
      header_open_d = 1'b1;
      header_next_d = FuseEndWidth'(walk_base);
      pending_d = 1'b0;
      records_d = 1'b0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      header_open_q <= 1'b0;
      header_next_q <= '0;
      single_q <= 1'b0;
      pending_q <= 1'b0;
      pending_header_q <= 1'b0;
      pending_addr_q <= '0;
      records_q <= 1'b0;
      block_addr_q <= '0;
      block_length_q <= '0;
      issued_q <= '0;
      received_q <= '0;
      mask_at_q <= '0;
      ended_q <= 1'b0;
      history_q <= '0;
    end else begin
      header_open_q <= header_open_d;
      header_next_q <= header_next_d;
      if (walk_start) single_q <= walk_single;
      pending_q <= pending_d;
      pending_header_q <= pending_header_d;
      pending_addr_q <= pending_addr_d;
      records_q <= records_d;
      block_addr_q <= block_addr_d;
      block_length_q <= block_length_d;
      issued_q <= issued_d;
      received_q <= received_d;
      mask_at_q <= mask_at_d;
      ended_q <= ended_d;
      history_q <= history_d;
    end
  end

endmodule
