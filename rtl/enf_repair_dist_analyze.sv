module enf_repair_dist_analyze
  import enf_pkg::*;
  import enf_fuse_pkg::*;
#(
    parameter int unsigned NODE_COUNT = 64
) (
    input logic clk,
    input logic rst_n,

    input  logic control_analyze_start,
    output logic analyze_control_done,

    // node reads
    output enf_ctrl_req_t  analyze_ring_req,
    input  logic           ring_analyze_ready,
    input  enf_ctrl_resp_t ring_analyze_resp,

    // figures of the last pass
    output logic [   MemCountWidth-1:0] analyze_control_repair_count,
    output logic [   MemCountWidth-1:0] analyze_control_unrepairable_count,
    output logic [  SkipCountWidth-1:0] analyze_control_skipped_count,
    output logic [ RecordBitsWidth-1:0] analyze_control_record_bits,
    output logic [RecordWordsWidth-1:0] analyze_control_record_words,

    // record words for the burn
    input  logic                     burn_analyze_read_en,
    input  logic [FuseAddrWidth-1:0] burn_analyze_read_addr,
    output logic [    WordWidth-1:0] analyze_burn_read_data
);

  // four reads per memory, the repair pair then the store pair
  localparam int unsigned ReadIdWidth = 2;
  localparam int unsigned StepWidth = NodeIdWidth + MemIdWidth + ReadIdWidth;
  localparam int unsigned StoreFirstPage = 12;
  localparam logic [NodeIdWidth-1:0] LastNode = NodeIdWidth'(NODE_COUNT - 1);
  localparam logic [StepWidth-1:0] LastStep = {LastNode, {MemIdWidth{1'b1}}, {ReadIdWidth{1'b1}}};
  localparam logic [PackCountWidth-1:0] PackWord = PackCountWidth'(WordWidth);
  localparam logic [FuseEndWidth-1:0] PackWordsMax = FuseWordsTotal;

  typedef struct packed {
    logic [NodeIdWidth-1:0] node;
    logic [MemIdWidth-1:0]  memory;
    logic [ReadIdWidth-1:0] read;
  } step_t;

  typedef struct packed {
    logic [MemCountWidth-1:0]   repair_count;
    logic [MemCountWidth-1:0]   unrepairable_count;
    logic [RecordBitsWidth-1:0] record_bits;
    logic [FuseEndWidth-1:0]    pack_words;
    logic [PackBufferBits-1:0]  pack_buffer;
    logic [PackCountWidth-1:0]  pack_count;
  } totals_t;

  // issue side
  logic                                       issue_busy_q;
  step_t                                      issue_step_q;
  logic                                       issue_fire;
  logic                                       issue_last;
  logic                  [     WordWidth-1:0] store_page;

  // response side
  logic                                       response_busy_q;
  step_t                                      response_step_q;
  logic                                       response_last;
  logic                                       response_fire;
  logic                  [     WordWidth-1:0] repair_rows_q;
  logic                  [     WordWidth-1:0] repair_columns_q;
  logic                  [     WordWidth-1:0] store_rows_q;
  logic                                       node_bad_q;
  logic                                       node_bad_d;
  logic                                       node_first;
  logic                                       node_last;
  logic                                       memory_last;
  logic                                       node_rollback;
  logic                  [     WordWidth-1:0] store_columns;

  // memory verdict
  logic                  [   RepairSlots-1:0] pending;
  logic                  [   RepairSlots-1:0] unfused;
  logic                  [   RepairSlots-1:0] need_mask;
  logic                                       unrepairable;
  enf_fuse_record_t                           record;
  enf_fuse_record_bits_t                      encoded_q;
  logic                                       encoded_valid_q;
  logic                                       encoded_valid_d;
  logic                                       unrepairable_q;
  logic                                       unrepairable_valid_q;

  // totals and packer
  totals_t                                    totals_q;
  totals_t                                    totals_d;
  logic                                       totals_enable;
  totals_t                                    snapshot_q;
  logic                                       snapshot_enable;
  logic                  [SkipCountWidth-1:0] skipped_q;
  logic                                       skipped_enable;
  logic                                       pack_write;
  logic                                       pack_flush;
  logic                                       finishing_q;
  logic                                       done_q;
  logic                  [     WordWidth-1:0] ram_write_data;
  logic                  [ FuseAddrWidth-1:0] ram_write_addr;
  logic                                       ram_write_en;

  // node reads in order of node, memory and word
  assign issue_last = issue_step_q == step_t'(LastStep);
  assign issue_fire = analyze_ring_req.valid && ring_analyze_ready;
  assign store_page = WordWidth'(StoreFirstPage) + WordWidth'(issue_step_q.memory[MemIdWidth-1-:2]);

  always_comb begin
    analyze_ring_req = '0;
    analyze_ring_req.valid = issue_busy_q;
    analyze_ring_req.op = CTRL_RING_READ;
    analyze_ring_req.node = issue_step_q.node;
    unique case (issue_step_q.read)
      2'd0: analyze_ring_req.addr = NodeRegRepair + CtrlAddrWidth'({issue_step_q.memory, 1'b0});
      2'd1: analyze_ring_req.addr = NodeRegRepair + CtrlAddrWidth'({issue_step_q.memory, 1'b1});
      2'd2: begin
        analyze_ring_req.addr = NodeRegPage + CtrlAddrWidth'({issue_step_q.memory[2:0], 1'b0});
        analyze_ring_req.data = store_page;
      end
      default: begin
        analyze_ring_req.addr = NodeRegPage + CtrlAddrWidth'({issue_step_q.memory[2:0], 1'b1});
        analyze_ring_req.data = store_page;
      end
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issue_busy_q <= 1'b0;
      issue_step_q <= '0;
    end else if (control_analyze_start || issue_fire) begin
      issue_busy_q <= control_analyze_start || !issue_last;
      issue_step_q <= control_analyze_start ? '0 : issue_step_q + 1'b1;
    end
  end

  // answers return in issue order
  assign response_fire = response_busy_q && ring_analyze_resp.valid;
  assign response_last = response_step_q == step_t'(LastStep);
  assign node_first = response_step_q.memory == '0 && response_step_q.read == '0;
  assign memory_last = response_step_q.read == '1;
  assign node_last = response_step_q.memory == '1 && memory_last;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      response_busy_q <= 1'b0;
      response_step_q <= '0;
    end else if (control_analyze_start || response_fire) begin
      response_busy_q <= control_analyze_start || !response_last;
      response_step_q <= control_analyze_start ? '0 : response_step_q + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      repair_rows_q    <= '0;
      repair_columns_q <= '0;
      store_rows_q     <= '0;
    end else if (response_fire) begin
      if (response_step_q.read == 2'd0) repair_rows_q <= ring_analyze_resp.data;
      if (response_step_q.read == 2'd1) repair_columns_q <= ring_analyze_resp.data;
      if (response_step_q.read == 2'd2) store_rows_q <= ring_analyze_resp.data;
    end
  end

  // a node that answers with an error is dropped from every figure
  assign node_rollback = response_fire && ring_analyze_resp.error && !node_bad_q && !node_first;

  always_comb begin
    node_bad_d = node_bad_q;
    if (response_fire) begin
      node_bad_d = node_last ? 1'b0 : (node_bad_q || ring_analyze_resp.error);
    end
    if (control_analyze_start) begin
      node_bad_d = 1'b0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      node_bad_q <= 1'b0;
    end else if (response_fire || control_analyze_start) begin
      node_bad_q <= node_bad_d;
    end
  end

  assign skipped_enable = control_analyze_start ||
      (response_fire && node_last && (node_bad_q || ring_analyze_resp.error));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      skipped_q <= '0;
    end else if (skipped_enable) begin
      skipped_q <= control_analyze_start ? '0 : skipped_q + 1'b1;
    end
  end

  // memory verdict on its last answer
  assign store_columns = ring_analyze_resp.data;
  assign unrepairable = repair_columns_q[PairFlag];
  assign pending = {
    store_columns[PairEnableHigh],
    store_columns[PairEnableLow],
    store_rows_q[PairEnableHigh],
    store_rows_q[PairEnableLow]
  };
  assign unfused = {
    repair_columns_q[PairEnableHigh] && !repair_columns_q[PairFusedHigh],
    repair_columns_q[PairEnableLow] && !repair_columns_q[PairFusedLow],
    repair_rows_q[PairEnableHigh] && !repair_rows_q[PairFusedHigh],
    repair_rows_q[PairEnableLow] && !repair_rows_q[PairFusedLow]
  };
  assign need_mask = unrepairable ? '0 : (pending | unfused);

  always_comb begin
    record = '0;
    record.node = response_step_q.node;
    record.memory = response_step_q.memory;
    record.mask = need_mask;
    record.row0 = pending[0] ? store_rows_q[RowWidth-1:0] : repair_rows_q[RowWidth-1:0];
    record.row1 = pending[1] ? store_rows_q[PairAddressHigh+:RowWidth] :
        repair_rows_q[PairAddressHigh+:RowWidth];
    record.column0 = RowWidth'(pending[2] ? store_columns[ColumnWidth-1:0] :
                                            repair_columns_q[ColumnWidth-1:0]);
    record.column1 = RowWidth'(pending[3] ? store_columns[PairAddressHigh+:ColumnWidth] :
                                            repair_columns_q[PairAddressHigh+:ColumnWidth]);
  end

  assign encoded_valid_d = response_fire && memory_last && !node_bad_q &&
      !ring_analyze_resp.error && need_mask != '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      encoded_valid_q <= 1'b0;
      encoded_q       <= '0;
    end else begin
      encoded_valid_q <= encoded_valid_d;
      if (encoded_valid_d) begin
        encoded_q <= record_encode(record);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      unrepairable_valid_q <= 1'b0;
      unrepairable_q       <= 1'b0;
    end else begin
      unrepairable_valid_q <= response_fire && memory_last && !node_bad_q &&
          !ring_analyze_resp.error;
      unrepairable_q <= unrepairable;
    end
  end

  // the last memory's record is added in the first cycle of finishing, so the flush of the last
  // partial word waits for it.
  assign pack_flush = finishing_q && !encoded_valid_q && totals_q.pack_count != '0 &&
      totals_q.pack_count < PackWord;
  assign pack_write = totals_q.pack_count >= PackWord || pack_flush;

  always_comb begin
    totals_d = totals_q;
    if (pack_write) begin
      totals_d.pack_buffer = totals_q.pack_buffer >> WordWidth;
      totals_d.pack_count  = pack_flush ? '0 : totals_q.pack_count - PackWord;
      if (totals_q.pack_words != PackWordsMax) begin
        totals_d.pack_words = totals_q.pack_words + 1'b1;
      end
    end
    if (encoded_valid_q) begin
      totals_d.pack_buffer = totals_d.pack_buffer |
          (PackBufferBits'(encoded_q.bits) << totals_d.pack_count);
      totals_d.pack_count = totals_d.pack_count + PackCountWidth'(encoded_q.length);
      totals_d.record_bits = totals_q.record_bits + RecordBitsWidth'(encoded_q.length);
      totals_d.repair_count = totals_q.repair_count + 1'b1;
    end
    if (unrepairable_valid_q && unrepairable_q) begin
      totals_d.unrepairable_count = totals_q.unrepairable_count + 1'b1;
    end
    if (node_rollback) begin
      totals_d = snapshot_q;
    end
    if (control_analyze_start) begin
      totals_d = '0;
    end
  end

  assign totals_enable = pack_write || encoded_valid_q || unrepairable_valid_q || node_rollback ||
      control_analyze_start;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      totals_q <= '0;
    end else if (totals_enable) begin
      totals_q <= totals_d;
    end
  end

  // totals before the node's first answer
  assign snapshot_enable = control_analyze_start || (response_fire && node_first);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      snapshot_q <= '0;
    end else if (snapshot_enable) begin
      snapshot_q <= totals_d;
    end
  end

  assign ram_write_en   = pack_write && !totals_q.pack_words[FuseAddrWidth];
  assign ram_write_addr = totals_q.pack_words[FuseAddrWidth-1:0];
  assign ram_write_data = totals_q.pack_buffer[WordWidth-1:0];

  enf_ram_1r1w #(
      .DEPTH(FuseWords),
      .WIDTH(WordWidth)
  ) u_record_ram (
      .clk    (clk),
      .rst_n  (rst_n),
      .rd_en  (burn_analyze_read_en),
      .rd_addr(burn_analyze_read_addr),
      .rd_data(analyze_burn_read_data),
      .wr_en  (ram_write_en),
      .wr_addr(ram_write_addr),
      .wr_data(ram_write_data)
  );

  // finish once every answer is in and the last word is written
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      finishing_q <= 1'b0;
      done_q      <= 1'b0;
    end else begin
      finishing_q <= (finishing_q || (response_fire && response_last)) && !done_q &&
          !control_analyze_start;
      done_q <= finishing_q && !done_q && !encoded_valid_q && !unrepairable_valid_q &&
          totals_q.pack_count == '0 && !pack_write;
    end
  end

  assign analyze_control_done = done_q;
  assign analyze_control_repair_count = totals_q.repair_count;
  assign analyze_control_unrepairable_count = totals_q.unrepairable_count;
  assign analyze_control_skipped_count = skipped_q;
  assign analyze_control_record_bits = totals_q.record_bits;
  assign analyze_control_record_words = RecordWordsWidth'((totals_q.record_bits + RecordBitsWidth'(WordWidth - 1)) >> 5);

endmodule
