module enf_ingress_owner
  import enf_pkg::*;
  import enf_ingress_pkg::*;
#(
    parameter int unsigned NODE_COUNT  = 64,
    parameter bit          ENABLE_AXIS = 1'b1
) (
    input logic clk,
    input logic rst_n,
    input logic rst_released,

    // ports
    input  logic                           tp_in_valid,
    input  logic           [WordWidth-1:0] tp_in_data,
    input  enf_port_word_t                 tap_ingress_word,
    output logic                           ingress_tap_ready,
    input  logic                           tap_ingress_abort,
    input  enf_port_word_t                 axis_ingress_word,
    output logic                           ingress_axis_ready,
    input  logic                           axis_ingress_credit,

    // registers
    input logic       [CounterWidth-1:0] regs_ingress_release_time,
    input logic                          regs_ingress_lock_valid,
    input enf_owner_e                    regs_ingress_lock_owner,

    // framing state
    input logic frame_owner_busy,
    input logic frame_owner_return,
    input logic frame_owner_hold,
    input logic frame_owner_spend,

    // to framing
    output enf_owner_e        owner_current,
    output enf_port_word_t    owner_frame_word,
    output enf_err_code_e     owner_frame_error,
    output logic              owner_frame_idle,
    output logic              owner_frame_abort,
    output logic              owner_frame_credit,
    output enf_ingress_drop_t owner_check_drop_q,

    output enf_owner_e owner_q
);

  enf_owner_e                           owner_d;
  logic                                 owner_enable;
  enf_owner_e                           grant_owner;
  logic                                 test_port_allowed;
  logic                                 tap_allowed;
  logic                                 axis_allowed;

  logic                                 owner_offer;
  logic                                 release_expire;
  logic              [CounterWidth-1:0] release_count_q;
  logic              [CounterWidth-1:0] release_count_d;
  logic              [  CounterWidth:0] release_count_next;
  logic                                 release_count_enable;

  logic                                 test_port_accept;
  logic                                 tap_accept;
  logic                                 axis_accept;
  logic                                 axis_credit_needed;
  // only the return flag is read here
  /* verilator lint_off UNUSEDSIGNAL */
  enf_header_t                          axis_header;
  /* verilator lint_on UNUSEDSIGNAL */

  enf_err_code_e                        test_port_error;
  enf_err_code_e                        tap_error;
  enf_err_code_e                        axis_error;

  logic              [ CreditWidth-1:0] credit_count_q;
  logic              [ CreditWidth-1:0] credit_count_d;
  logic                                 credit_count_enable;
  logic              [ CreditWidth-1:0] credit_effective;
  logic                                 credit_spend_q;

  enf_ingress_drop_t                    drop_d;

  // arbitration
  assign test_port_allowed = !regs_ingress_lock_valid || regs_ingress_lock_owner == OWNER_TEST_PORT;
  assign tap_allowed = (!regs_ingress_lock_valid || regs_ingress_lock_owner == OWNER_TAP) &&
      !tap_ingress_abort;
  assign axis_allowed = ENABLE_AXIS &&
      (!regs_ingress_lock_valid || regs_ingress_lock_owner == OWNER_AXIS);

  always_comb begin
    if (tp_in_valid && test_port_allowed) begin
      grant_owner = OWNER_TEST_PORT;
    end else if (tap_ingress_word.valid && tap_allowed) begin
      grant_owner = OWNER_TAP;
    end else if (axis_ingress_word.valid && axis_allowed) begin
      grant_owner = OWNER_AXIS;
    end else begin
      grant_owner = OWNER_NONE;
    end
  end

  assign owner_current = owner_q == OWNER_NONE ? grant_owner : owner_q;

  // handshakes
  assign axis_header = enf_header_t'(axis_ingress_word.data);
  assign axis_credit_needed = frame_owner_busy ? frame_owner_return : axis_header.ret;

  assign owner_frame_credit = credit_effective != '0;

  // ready stays low while the unit is held in reset, so no word is taken and lost. A stream
  // header with the return flag waits for a credit even when it fails the header check.
  assign ingress_tap_ready = rst_released && owner_current == OWNER_TAP && !tap_ingress_abort;
  assign ingress_axis_ready = rst_released && ENABLE_AXIS && owner_current == OWNER_AXIS &&
      !frame_owner_hold && (!axis_credit_needed || owner_frame_credit);

  assign test_port_accept = tp_in_valid && owner_current == OWNER_TEST_PORT;
  assign tap_accept = tap_ingress_word.valid && ingress_tap_ready;
  assign axis_accept = axis_ingress_word.valid && ingress_axis_ready;

  // every port word is decoded as a header in parallel with the arbitration
  enf_ingress_header #(
      .NODE_COUNT(NODE_COUNT)
  ) u_test_port_header (
      .header_word (tp_in_data),
      .header_error(test_port_error)
  );

  enf_ingress_header #(
      .NODE_COUNT(NODE_COUNT)
  ) u_tap_header (
      .header_word (tap_ingress_word.data),
      .header_error(tap_error)
  );

  if (ENABLE_AXIS) begin : g_axis_header
    enf_ingress_header #(
        .NODE_COUNT(NODE_COUNT)
    ) u_axis_header (
        .header_word (axis_ingress_word.data),
        .header_error(axis_error)
    );
  end else begin : g_no_axis_header
    assign axis_error = ERR_NONE;
  end

  always_comb begin
    owner_frame_word  = '0;
    owner_frame_error = ERR_NONE;
    unique case (owner_current)
      OWNER_TEST_PORT: begin
        owner_frame_word.valid = test_port_accept;
        owner_frame_word.data  = tp_in_data;
        owner_frame_error      = test_port_error;
      end
      OWNER_TAP: begin
        owner_frame_word.valid = tap_accept;
        owner_frame_word.last  = tap_ingress_word.last;
        owner_frame_word.data  = tap_ingress_word.data;
        owner_frame_error      = tap_error;
      end
      OWNER_AXIS: begin
        owner_frame_word.valid = axis_accept;
        owner_frame_word.last  = axis_ingress_word.last;
        owner_frame_word.data  = axis_ingress_word.data;
        owner_frame_error      = axis_error;
      end
      default: begin
        owner_frame_word  = '0;
        owner_frame_error = ERR_NONE;
      end
    endcase
  end

  // the owner offers a word this cycle
  always_comb begin
    unique case (owner_q)
      OWNER_TEST_PORT: owner_offer = tp_in_valid;
      OWNER_TAP:       owner_offer = tap_ingress_word.valid;
      OWNER_AXIS:      owner_offer = axis_ingress_word.valid;
      default:         owner_offer = 1'b1;
    endcase
  end

  assign owner_frame_idle = !owner_offer;
  assign owner_frame_abort = owner_q == OWNER_TAP && tap_ingress_abort;

  // release timer
  assign release_count_next = {1'b0, release_count_q} + 1'b1;
  assign release_expire = owner_frame_idle && !frame_owner_busy &&
      release_count_next >= {1'b0, regs_ingress_release_time};

  always_comb begin
    if (owner_frame_idle && !frame_owner_busy && !release_expire) begin
      release_count_d = release_count_next[CounterWidth] ? release_count_q :
          release_count_next[CounterWidth-1:0];
    end else begin
      release_count_d = '0;
    end
  end

  assign release_count_enable = release_count_d != release_count_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      release_count_q <= '0;
    end else if (release_count_enable) begin
      release_count_q <= release_count_d;
    end
  end

  // owner register
  always_comb begin
    if (owner_q == OWNER_NONE) begin
      owner_d = grant_owner;
    end else if (owner_frame_abort || release_expire) begin
      owner_d = OWNER_NONE;
    end else begin
      owner_d = owner_q;
    end
  end

  assign owner_enable = owner_d != owner_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      owner_q <= OWNER_NONE;
    end else if (owner_enable) begin
      owner_q <= owner_d;
    end
  end

  // egress credits, a spend is registered first to keep the header decode off the counter
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      credit_spend_q <= 1'b0;
    end else if (credit_spend_q || frame_owner_spend) begin
      credit_spend_q <= frame_owner_spend;
    end
  end

  assign credit_effective = credit_count_q - CreditWidth'(credit_spend_q);

  always_comb begin
    credit_count_d = credit_count_q;
    if (axis_ingress_credit && !credit_spend_q && credit_count_q != CreditCount) begin
      credit_count_d = credit_count_q + 1'b1;
    end else if (!axis_ingress_credit && credit_spend_q) begin
      credit_count_d = credit_count_q - 1'b1;
    end
  end

  assign credit_count_enable = ENABLE_AXIS && credit_count_d != credit_count_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      credit_count_q <= CreditCount;
    end else if (credit_count_enable) begin
      credit_count_q <= credit_count_d;
    end
  end

  // ownership drop, reported with the check stage
  assign drop_d.valid = tp_in_valid && owner_current != OWNER_TEST_PORT;
  assign drop_d.data  = tp_in_data;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      owner_check_drop_q <= '0;
    end else if (drop_d.valid || owner_check_drop_q.valid) begin
      owner_check_drop_q <= drop_d.valid ? drop_d : '0;
    end
  end

endmodule
