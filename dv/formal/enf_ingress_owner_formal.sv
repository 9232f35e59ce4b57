module enf_ingress_owner_formal
  import enf_pkg::*;
  import enf_ingress_pkg::*;
#(
    parameter int unsigned NODE_COUNT = 8
) (
    input logic clk,
    input logic rst_n,
    input logic rst_released,

    input logic                           tp_in_valid,
    input logic           [WordWidth-1:0] tp_in_data,
    input enf_port_word_t                 tap_ingress_word,
    input logic                           tap_ingress_abort,
    input enf_port_word_t                 axis_ingress_word,
    input logic                           axis_ingress_credit,

    input logic       [CounterWidth-1:0] regs_ingress_release_time,
    input logic       [CounterWidth-1:0] regs_ingress_stall_limit,
    input logic                          regs_ingress_lock_valid,
    input enf_owner_e                    regs_ingress_lock_owner
);

  localparam int unsigned FlightWidth = CreditWidth + 1;

  logic                                ingress_tap_ready;
  logic                                ingress_axis_ready;
  enf_owner_e                          owner_current;
  enf_port_word_t                      owner_frame_word;
  enf_err_code_e                       owner_frame_error;
  logic                                owner_frame_idle;
  logic                                owner_frame_abort;
  logic                                owner_frame_credit;
  // the drop register feeds the error counters only
  enf_ingress_drop_t                   owner_check_drop_q;
  enf_ingress_port_t                   frame_check_word_q;
  enf_owner_e                          owner_q;
  logic                                frame_owner_busy;
  logic                                frame_owner_return;
  logic                                frame_owner_hold;
  logic                                frame_owner_spend;

  logic                                reset_seen;
  logic                                checking;
  logic                                test_port_accept;
  enf_owner_e                          grant_expected;
  enf_owner_e                          grant_expected_q;
  logic                                source_idle;
  logic              [ CounterWidth:0] idle_run_q;
  logic              [ CounterWidth:0] release_threshold;
  logic                                release_due;
  logic                                release_due_q;
  logic                                abort_due_q;
  enf_owner_e                          owner_previous_q;
  logic              [FlightWidth-1:0] flight_q;
  logic              [CreditWidth-1:0] credit_effective;

  enf_ingress_owner #(
      .NODE_COUNT (NODE_COUNT),
      .ENABLE_AXIS(1'b1)
  ) u_owner (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .rst_released             (rst_released),
      .tp_in_valid              (tp_in_valid),
      .tp_in_data               (tp_in_data),
      .tap_ingress_word         (tap_ingress_word),
      .ingress_tap_ready        (ingress_tap_ready),
      .tap_ingress_abort        (tap_ingress_abort),
      .axis_ingress_word        (axis_ingress_word),
      .ingress_axis_ready       (ingress_axis_ready),
      .axis_ingress_credit      (axis_ingress_credit),
      .regs_ingress_release_time(regs_ingress_release_time),
      .regs_ingress_lock_valid  (regs_ingress_lock_valid),
      .regs_ingress_lock_owner  (regs_ingress_lock_owner),
      .frame_owner_busy         (frame_owner_busy),
      .frame_owner_return       (frame_owner_return),
      .frame_owner_hold         (frame_owner_hold),
      .frame_owner_spend        (frame_owner_spend),
      .owner_current            (owner_current),
      .owner_frame_word         (owner_frame_word),
      .owner_frame_error        (owner_frame_error),
      .owner_frame_idle         (owner_frame_idle),
      .owner_frame_abort        (owner_frame_abort),
      .owner_frame_credit       (owner_frame_credit),
      .owner_check_drop_q       (owner_check_drop_q),
      .owner_q                  (owner_q)
  );

  enf_ingress_frame u_frame (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .regs_ingress_stall_limit(regs_ingress_stall_limit),
      .owner_current           (owner_current),
      .owner_frame_word        (owner_frame_word),
      .owner_frame_error       (owner_frame_error),
      .owner_frame_idle        (owner_frame_idle),
      .owner_frame_abort       (owner_frame_abort),
      .owner_frame_credit      (owner_frame_credit),
      .frame_owner_busy        (frame_owner_busy),
      .frame_owner_return      (frame_owner_return),
      .frame_owner_hold        (frame_owner_hold),
      .frame_owner_spend       (frame_owner_spend),
      .frame_check_word_q      (frame_check_word_q)
  );

  // the trace starts in reset
  enf_first_reset_monitor u_first_reset_monitor (
      .clk       (clk),
      .rst_n     (rst_n),
      .reset_seen(reset_seen)
  );

  // the released flag of the ingress reset synchronizer follows its reset output
  always_comb begin
    assume (reset_seen || !rst_n);
    assume (rst_released == rst_n);
  end

  assign checking = rst_n && reset_seen;

  assign test_port_accept = tp_in_valid && owner_current == OWNER_TEST_PORT;

  // grant by priority under the lock
  always_comb begin
    grant_expected = OWNER_NONE;
    if (tp_in_valid &&
        (!regs_ingress_lock_valid || regs_ingress_lock_owner == OWNER_TEST_PORT)) begin
      grant_expected = OWNER_TEST_PORT;
    end else if (tap_ingress_word.valid && !tap_ingress_abort &&
        (!regs_ingress_lock_valid || regs_ingress_lock_owner == OWNER_TAP)) begin
      grant_expected = OWNER_TAP;
    end else if (axis_ingress_word.valid &&
        (!regs_ingress_lock_valid || regs_ingress_lock_owner == OWNER_AXIS)) begin
      grant_expected = OWNER_AXIS;
    end
  end

  // idle run of the owner outside a packet, a release time of 0 acts as 1
  always_comb begin
    unique case (owner_q)
      OWNER_TEST_PORT: source_idle = !tp_in_valid;
      OWNER_TAP:       source_idle = !tap_ingress_word.valid;
      OWNER_AXIS:      source_idle = !axis_ingress_word.valid;
      default:         source_idle = 1'b0;
    endcase
  end

  assign release_threshold = (regs_ingress_release_time == '0) ? (CounterWidth + 1)'(1) :
      {1'b0, regs_ingress_release_time};
  assign release_due = source_idle && !frame_owner_busy && idle_run_q + 1'b1 >= release_threshold;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      idle_run_q <= '0;
    end else if (source_idle && !frame_owner_busy && !release_due) begin
      if (idle_run_q != '1) begin
        idle_run_q <= idle_run_q + 1'b1;
      end
    end else begin
      idle_run_q <= '0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      owner_previous_q <= OWNER_NONE;
      grant_expected_q <= OWNER_NONE;
      release_due_q    <= 1'b0;
      abort_due_q      <= 1'b0;
    end else begin
      owner_previous_q <= owner_q;
      grant_expected_q <= grant_expected;
      release_due_q    <= owner_q != OWNER_NONE && release_due;
      abort_due_q      <= owner_q == OWNER_TAP && tap_ingress_abort;
    end
  end

  // words of returning stream packets between admission and the egress port
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flight_q <= '0;
    end else begin
      flight_q <= flight_q + FlightWidth'(frame_owner_spend) - FlightWidth'(axis_ingress_credit);
    end
  end

  // the egress returns a credit only for a word that it was given
  always_comb begin
    if (checking) begin
      assume (!axis_ingress_credit || flight_q != '0);
    end
  end

  assign credit_effective = u_owner.credit_count_q - CreditWidth'(u_owner.credit_spend_q);

  // properties
  always_comb begin
    if (!rst_n) begin
      f_reset_ready : assert (!ingress_tap_ready && !ingress_axis_ready);
    end
    if (checking) begin
      f_one_owner :
      assert (32'(test_port_accept) + 32'(ingress_tap_ready) + 32'(ingress_axis_ready) <= 1);
      f_owner_handover :
      assert (owner_q == owner_previous_q || owner_q == OWNER_NONE ||
          owner_previous_q == OWNER_NONE);
      f_tap_ready_owner :
      assert (!ingress_tap_ready || owner_q == OWNER_TAP ||
          (owner_q == OWNER_NONE && tap_ingress_word.valid));
      f_axis_ready_owner :
      assert (!ingress_axis_ready || owner_q == OWNER_AXIS ||
          (owner_q == OWNER_NONE && axis_ingress_word.valid));
      f_grant_order : assert (owner_previous_q != OWNER_NONE || owner_q == grant_expected_q);
      f_release_after_idle : assert (!release_due_q || owner_q == OWNER_NONE);
      f_tap_abort_release : assert (!abort_due_q || owner_q == OWNER_NONE);
      f_owner_kept :
      assert (owner_previous_q == OWNER_NONE || release_due_q || abort_due_q ||
          owner_q == owner_previous_q);
      f_tap_owner_takes_word :
      assert (!(owner_q == OWNER_TAP && tap_ingress_word.valid && !tap_ingress_abort) ||
          ingress_tap_ready);
      f_credit_count :
      assert (32'(u_owner.credit_count_q) - 32'(u_owner.credit_spend_q) + 32'(flight_q) ==
          32'(CreditCount));
      f_credit_spend : assert (!frame_owner_spend || u_owner.credit_count_q != '0);
      f_credit_effective : assert (!frame_owner_spend || credit_effective != '0);
    end
  end

  // reachability
  always_comb begin
    if (checking) begin
      c_credits_spent : cover (flight_q == FlightWidth'(4) && axis_ingress_credit);
      c_release :
      cover (owner_q == OWNER_AXIS && release_due && idle_run_q == (CounterWidth + 1)'(2));
      c_handover :
      cover (owner_previous_q == OWNER_NONE && owner_q == OWNER_TAP &&
          grant_expected_q == OWNER_TAP && axis_ingress_word.valid);
    end
  end

endmodule
