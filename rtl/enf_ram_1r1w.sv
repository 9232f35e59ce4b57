module enf_ram_1r1w #(
    parameter  int unsigned DEPTH     = 32,
    parameter  int unsigned WIDTH     = 32,
    localparam int unsigned AddrWidth = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input logic clk,
    input logic rst_n,

    input  logic                 rd_en,
    input  logic [AddrWidth-1:0] rd_addr,
    output logic [    WIDTH-1:0] rd_data,

    input logic                 wr_en,
    input logic [AddrWidth-1:0] wr_addr,
    input logic [    WIDTH-1:0] wr_data
);

  localparam int unsigned FlopLimitBits = 4096;

  if (DEPTH * WIDTH <= FlopLimitBits) begin : g_flops

    logic [WIDTH-1:0] memory_q[DEPTH];

    always_ff @(posedge clk) begin
      if (wr_en) begin
        memory_q[wr_addr] <= wr_data;
      end
    end

    // the read samples the array before this edge's write lands
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        rd_data <= '0;
      end else if (rd_en) begin
        rd_data <= memory_q[rd_addr];
      end
    end

  end else begin : g_macro

    // fakeregfile_128x64 tiles, banks by depth and slices by width
    localparam int unsigned MacroDepth = 128;
    localparam int unsigned MacroWidth = 64;
    localparam int unsigned MacroAddrWidth = 7;
    localparam int unsigned BankCount = (DEPTH + MacroDepth - 1) / MacroDepth;
    localparam int unsigned SliceCount = (WIDTH + MacroWidth - 1) / MacroWidth;
    localparam int unsigned PaddedWidth = SliceCount * MacroWidth;
    localparam int unsigned BankWidth = (BankCount > 1) ? $clog2(BankCount) : 1;

    logic [   PaddedWidth-1:0] wr_data_padded;
    logic [     BankWidth-1:0] rd_bank;
    logic [     BankWidth-1:0] wr_bank;
    logic [     BankWidth-1:0] rd_bank_q;
    logic [MacroAddrWidth-1:0] rd_row;
    logic [MacroAddrWidth-1:0] wr_row;
    logic [   PaddedWidth-1:0] bank_rd_data   [BankCount];

    assign wr_data_padded = PaddedWidth'(wr_data);
    assign rd_row = MacroAddrWidth'(rd_addr);
    assign wr_row = MacroAddrWidth'(wr_addr);

    if (BankCount > 1) begin : g_banked
      assign rd_bank = BankWidth'(rd_addr >> MacroAddrWidth);
      assign wr_bank = BankWidth'(wr_addr >> MacroAddrWidth);
    end else begin : g_single
      assign rd_bank = '0;
      assign wr_bank = '0;
    end

    for (genvar bank = 0; bank < BankCount; bank++) begin : g_bank
      for (genvar slice = 0; slice < SliceCount; slice++) begin : g_slice
        fakeregfile_128x64 u_macro (
            .rclk     (clk),
            .ren_in   (rd_en && (rd_bank == BankWidth'(bank))),
            .raddr_in (rd_row),
            .rdata_out(bank_rd_data[bank][slice*MacroWidth+:MacroWidth]),
            .wclk     (clk),
            .wen_in   (wr_en && (wr_bank == BankWidth'(bank))),
            .waddr_in (wr_row),
            .wdata_in (wr_data_padded[slice*MacroWidth+:MacroWidth]),
            .wmask_in ({MacroWidth{1'b1}})
        );
      end
    end

    // output bank select
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        rd_bank_q <= '0;
      end else if (rd_en) begin
        rd_bank_q <= rd_bank;
      end
    end

    // the macro does not hold its output, so rd_data is defined only in the cycle after rd_en
    assign rd_data = bank_rd_data[rd_bank_q][WIDTH-1:0];

  end

endmodule
