module enf_ingress_ctrl
  import enf_pkg::*;
  import enf_ingress_pkg::*;
#(
    parameter int unsigned NODE_COUNT  = 64,
    parameter bit          ENABLE_AXIS = 1'b1
) (
    input logic clk,
    input logic rst_n,

    // opcode, mode, page and command fields only
    /* verilator lint_off UNUSEDSIGNAL */
    input enf_ingress_port_t frame_check_word_q,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic              check_ctrl_trailer_ok,

    // block state for the controller frame
    input enf_ingress_errors_t                 errors_ctrl_state,
    input enf_owner_e                          owner_ctrl_owner,
    input logic                                regs_ingress_lock_valid,
    input enf_owner_e                          regs_ingress_lock_owner,
    input logic                [WordWidth-1:0] fuse_ingress_status,
    input logic                [WordWidth-1:0] sched_ingress_status,

    output logic                          ctrl_check_fill_valid,
    output logic          [WordWidth-1:0] ctrl_check_fill_data,
    output logic                          ctrl_errors_clear,
    output enf_ctrl_cmd_t                 ingress_fuse_command
);

  logic          [                 3:0] port_opcode;
  logic          [                 1:0] port_dest_mode;
  logic          [                 3:0] port_select;
  logic                                 header_seen;
  logic                                 payload_seen;
  logic                                 trailer_seen;

  logic                                 status_frame_q;
  logic                                 command_frame_q;
  logic                                 frame_enable;
  logic          [StatusIndexWidth-1:0] index_q;
  logic          [StatusIndexWidth-1:0] index_d;
  logic                                 index_enable;
  logic                                 page_zero_q;
  logic                                 select_enable;
  enf_ctrl_cmd_e                        command_q;
  logic                                 command_reserved_q;
  logic                                 command_enable;

  logic                                 command_fire;
  logic                                 command_defined;
  logic                                 command_undefined;
  enf_ctrl_cmd_t                        fuse_command_d;
  logic          [       WordWidth-1:0] page_word;

  assign port_opcode = frame_check_word_q.data[31:28];
  assign port_dest_mode = frame_check_word_q.data[27:26];
  assign port_select = frame_check_word_q.data[3:0];
  assign header_seen = frame_check_word_q.valid && frame_check_word_q.kind == KIND_HEADER;
  assign payload_seen = frame_check_word_q.valid && frame_check_word_q.kind == KIND_PAYLOAD;
  assign trailer_seen = frame_check_word_q.valid && frame_check_word_q.kind == KIND_TRAILER;

  // controller frames in the check stage
  assign frame_enable = header_seen || trailer_seen;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      status_frame_q  <= 1'b0;
      command_frame_q <= 1'b0;
    end else if (frame_enable) begin
      status_frame_q  <= header_seen && port_opcode == OP_STATUS &&
          port_dest_mode == DEST_CONTROLLER;
      command_frame_q <= header_seen && port_opcode == OP_CTRL;
    end
  end

  // payload word index, the page select word is index 0
  always_comb begin
    if (header_seen) begin
      index_d = '0;
    end else if (index_q != '1) begin
      index_d = index_q + 1'b1;
    end else begin
      index_d = index_q;
    end
  end

  assign index_enable   = header_seen || (payload_seen && (status_frame_q || command_frame_q));
  assign select_enable  = payload_seen && index_q == '0;
  assign command_enable = select_enable && command_frame_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      index_q <= '0;
    end else if (index_enable) begin
      index_q <= index_d;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      page_zero_q <= 1'b0;
    end else if (select_enable) begin
      page_zero_q <= port_select == '0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      command_q          <= CTRL_NOP;
      command_reserved_q <= 1'b0;
    end else if (command_enable) begin
      command_q          <= enf_ctrl_cmd_e'(port_select);
      command_reserved_q <= frame_check_word_q.data[WordWidth-1:4] != '0;
    end
  end

  // controller status page 0
  always_comb begin
    page_word = '0;
    unique case (index_q)
      5'd1: page_word = {errors_ctrl_state.crc_errors, errors_ctrl_state.header_errors};
      5'd2: page_word = {errors_ctrl_state.ownership_errors, errors_ctrl_state.truncations};
      5'd3: page_word = {16'h0000, errors_ctrl_state.framing_errors};
      5'd4: begin
        page_word[3:0] = errors_ctrl_state.last_code;
        page_word[5:4] = owner_ctrl_owner;
        page_word[6]   = regs_ingress_lock_valid;
        page_word[8:7] = regs_ingress_lock_owner;
      end
      5'd5: page_word = errors_ctrl_state.last_header;
      5'd6: page_word = fuse_ingress_status;
      5'd7: page_word = sched_ingress_status;
      5'd8: begin
        page_word[7:0] = 8'(NODE_COUNT);
        page_word[8]   = ENABLE_AXIS;
      end
      default: page_word = '0;
    endcase
  end

  assign ctrl_check_fill_valid = payload_seen && status_frame_q && index_q != '0;
  assign ctrl_check_fill_data = page_zero_q ? page_word : '0;

  // commands on a good trailer, undefined ones go to the queue to be counted
  assign command_fire = trailer_seen && command_frame_q && check_ctrl_trailer_ok;

  always_comb begin
    unique case (command_q)
      CTRL_REPAIR_ANALYZE, CTRL_REPAIR_BURN, CTRL_LOAD_FUSE, CTRL_LOAD_BIRA: command_defined = 1'b1;
      default: command_defined = 1'b0;
    endcase
  end

  assign command_undefined = command_reserved_q || command_q > CTRL_CLEAR_ERRORS;
  assign ctrl_errors_clear = command_fire && command_q == CTRL_CLEAR_ERRORS && !command_reserved_q;

  always_comb begin
    fuse_command_d = '0;
    if (command_fire && (command_defined || command_undefined)) begin
      fuse_command_d.valid = 1'b1;
      fuse_command_d.undefined = command_undefined;
      fuse_command_d.command = command_q;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ingress_fuse_command <= '0;
    end else if (fuse_command_d.valid || ingress_fuse_command.valid) begin
      ingress_fuse_command <= fuse_command_d;
    end
  end

endmodule
