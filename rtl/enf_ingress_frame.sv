module enf_ingress_frame
  import enf_pkg::*;
  import enf_ingress_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic [CounterWidth-1:0] regs_ingress_stall_limit,

    // from arbitration
    input enf_owner_e     owner_current,
    input enf_port_word_t owner_frame_word,
    input enf_err_code_e  owner_frame_error,
    input logic           owner_frame_idle,
    input logic           owner_frame_abort,
    input logic           owner_frame_credit,

    // to arbitration
    output logic frame_owner_busy,
    output logic frame_owner_return,
    output logic frame_owner_hold,
    output logic frame_owner_spend,

    // port register
    output enf_ingress_port_t frame_check_word_q
);

  enf_ingress_frame_e                    state_q;
  enf_ingress_frame_e                    state_d;
  logic               [ LengthWidth-1:0] remaining_q;
  logic               [ LengthWidth-1:0] remaining_d;
  logic                                  packet_return_q;
  logic                                  packet_return_d;
  enf_source_e                           packet_source_q;
  enf_source_e                           packet_source_d;
  logic                                  packet_enable;
  logic                                  hold_q;
  logic                                  hold_d;

  logic               [CounterWidth-1:0] stall_count_q;
  logic               [CounterWidth-1:0] stall_count_d;
  logic               [  CounterWidth:0] stall_count_next;
  logic                                  stall_count_enable;
  logic                                  stall_idle;
  logic                                  stall_expire;

  // length and return flag only, the decoder checks the rest
  /* verilator lint_off UNUSEDSIGNAL */
  enf_header_t                           header;
  /* verilator lint_on UNUSEDSIGNAL */
  enf_source_e                           word_source;
  logic                                  word_end;
  logic                                  word_early_last;
  logic                                  close_credit;
  enf_ingress_port_t                     port_d;

  assign header = enf_header_t'(owner_frame_word.data);
  assign word_source = source_of_owner(owner_current);

  // bridge and stream ports mark their own packet ends
  assign word_end = word_source != SRC_TEST_PORT && owner_frame_word.last;
  assign word_early_last = word_source == SRC_AXIS && owner_frame_word.last;

  // stall counter, source-idle cycles inside a packet
  assign stall_idle = state_q != FRAME_IDLE && owner_frame_idle;
  assign stall_count_next = {1'b0, stall_count_q} + 1'b1;
  // a limit of 0 disables it
  assign stall_expire = stall_idle && regs_ingress_stall_limit != '0 &&
      stall_count_next >= {1'b0, regs_ingress_stall_limit};

  always_comb begin
    if (stall_idle && !stall_expire) begin
      stall_count_d = stall_count_next[CounterWidth] ? stall_count_q :
          stall_count_next[CounterWidth-1:0];
    end else begin
      stall_count_d = '0;
    end
  end

  assign stall_count_enable = stall_count_d != stall_count_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stall_count_q <= '0;
    end else if (stall_count_enable) begin
      stall_count_q <= stall_count_d;
    end
  end

  // a closing trailer of a returned stream packet needs a credit of its own
  assign close_credit = packet_source_q != SRC_AXIS || !packet_return_q || owner_frame_credit;

  // framing
  always_comb begin
    state_d           = state_q;
    remaining_d       = remaining_q;
    packet_return_d   = packet_return_q;
    packet_source_d   = packet_source_q;
    hold_d            = hold_q;
    port_d            = '0;
    frame_owner_spend = 1'b0;

    unique case (state_q)
      FRAME_IDLE: begin
        if (owner_frame_word.valid) begin
          port_d.data = owner_frame_word.data;
          packet_source_d = word_source;
          if (owner_frame_error != ERR_NONE) begin
            port_d.error = owner_frame_error;
            if (!word_end) begin
              state_d = FRAME_DISCARD;
            end
          end else if (word_early_last) begin
            port_d.error = ERR_EARLY_LAST;
          end else begin
            port_d.valid = 1'b1;
            port_d.kind = KIND_HEADER;
            port_d.source = word_source;
            state_d = FRAME_BODY;
            remaining_d = header.length;
            packet_return_d = header.ret;
            frame_owner_spend = word_source == SRC_AXIS && header.ret;
          end
        end
      end

      FRAME_BODY: begin
        if (owner_frame_abort) begin
          port_d.valid = 1'b1;
          port_d.kind = KIND_TRAILER;
          port_d.source = packet_source_q;
          port_d.truncated = 1'b1;
          port_d.error = ERR_TAP_ABORT;
          state_d = FRAME_IDLE;
        end else if (owner_frame_word.valid) begin
          port_d.valid = 1'b1;
          port_d.source = packet_source_q;
          port_d.data = owner_frame_word.data;
          frame_owner_spend = packet_source_q == SRC_AXIS && packet_return_q;
          if (remaining_q == '0) begin
            port_d.kind = KIND_TRAILER;
            if (packet_source_q == SRC_AXIS && !owner_frame_word.last) begin
              port_d.error = ERR_NO_LAST;
              state_d = FRAME_DISCARD;
            end else begin
              state_d = FRAME_IDLE;
            end
          end else if (word_early_last) begin
            port_d.kind = KIND_TRAILER;
            port_d.truncated = 1'b1;
            port_d.error = ERR_EARLY_LAST;
            port_d.data = '0;
            state_d = FRAME_IDLE;
          end else begin
            port_d.kind = KIND_PAYLOAD;
            remaining_d = remaining_q - 1'b1;
          end
        end else if (stall_expire || hold_q) begin
          if (close_credit) begin
            port_d.valid = 1'b1;
            port_d.kind = KIND_TRAILER;
            port_d.source = packet_source_q;
            port_d.truncated = 1'b1;
            port_d.error = ERR_STALL;
            frame_owner_spend = packet_source_q == SRC_AXIS && packet_return_q;
            hold_d = 1'b0;
            state_d = packet_source_q == SRC_TEST_PORT ? FRAME_IDLE : FRAME_DISCARD;
          end else begin
            hold_d = 1'b1;
          end
        end
      end

      FRAME_DISCARD: begin
        if (owner_frame_abort) begin
          state_d = FRAME_IDLE;
        end else if (owner_frame_word.valid) begin
          if (word_end) begin
            state_d = FRAME_IDLE;
          end
        end else if (owner_frame_idle) begin
          if (packet_source_q == SRC_TEST_PORT || stall_expire) begin
            state_d = FRAME_IDLE;
          end
        end
      end

      default: state_d = FRAME_IDLE;
    endcase
  end

  assign packet_enable = owner_frame_word.valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= FRAME_IDLE;
      hold_q  <= 1'b0;
    end else begin
      state_q <= state_d;
      hold_q  <= hold_d;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      remaining_q     <= '0;
      packet_return_q <= 1'b0;
      packet_source_q <= SRC_TEST_PORT;
    end else if (packet_enable) begin
      remaining_q     <= remaining_d;
      packet_return_q <= packet_return_d;
      packet_source_q <= packet_source_d;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frame_check_word_q <= '0;
    end else begin
      frame_check_word_q <= port_d;
    end
  end

  assign frame_owner_busy   = state_q != FRAME_IDLE;
  assign frame_owner_return = state_q == FRAME_BODY && packet_return_q;
  assign frame_owner_hold   = hold_q;

endmodule
