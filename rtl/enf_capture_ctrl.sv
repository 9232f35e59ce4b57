module enf_capture_ctrl
  import enf_pkg::*;
  import enf_scan_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // settings taken with the capture header, the group membership is not needed
    /* verilator lint_off UNUSEDSIGNAL */
    input enf_cfg_capture_t frame_capture_settings,
    /* verilator lint_on UNUSEDSIGNAL */

    // configuration in force
    input logic cfg_capture_valid,

    // words in the hop-register cycle, only the kind is read
    /* verilator lint_off UNUSEDSIGNAL */
    input enf_scan_word_t frame_word,
    /* verilator lint_on UNUSEDSIGNAL */

    // a shift that pulses completes in this cycle
    input logic shift_capture_complete,

    // shift slot arbitration
    output logic capture_shift_issue,
    output logic capture_shift_hold,
    output logic capture_shift_held,

    // events for pattern tracking
    output logic capture_overrun,
    output logic capture_done,

    // the chain outputs seen by the return path predate a capture pulse
    output logic capture_return_stale,

    // clock gate and scan enable, registered
    output logic scan_en,
    output logic cg_en
);

  typedef enum logic [2:0] {
    SEQ_IDLE,
    SEQ_SETTLE,
    SEQ_PULSE,
    SEQ_SPACE,
    SEQ_LOW,
    SEQ_HIGH
  } sequence_e;

  localparam int unsigned CycleWidth = 8;
  localparam int unsigned PulseWidth = 3;
  localparam int unsigned SpacingWidth = 5;
  localparam int unsigned Runs = 4;
  localparam int unsigned RunIndexWidth = $clog2(Runs);

  typedef struct packed {
    logic [CycleWidth-1:0]   settle;
    logic [PulseWidth-1:0]   pulses;
    logic [SpacingWidth-1:0] spacing;
  } settings_t;

  sequence_e                                                phase_q;
  sequence_e                                                phase_d;
  sequence_e                                                phase_run;
  logic      [       CycleWidth-1:0]                        count_q;
  logic      [       CycleWidth-1:0]                        count_d;
  logic      [       CycleWidth-1:0]                        count_run;
  logic      [       PulseWidth-1:0]                        pulses_q;
  logic      [       PulseWidth-1:0]                        pulses_d;
  logic      [       PulseWidth-1:0]                        pulses_run;
  logic      [       CycleWidth-1:0]                        settle_q;
  logic      [     SpacingWidth-1:0]                        spacing_q;
  logic      [       CycleWidth-1:0]                        settle_d;
  logic      [     SpacingWidth-1:0]                        spacing_d;

  logic                                                     running;
  logic                                                     last_q;
  logic                                                     idle_next;
  logic                                                     done;
  logic                                                     start;
  logic                                                     accept;
  logic      [CaptureCountWidth-1:0]                        pending_q;
  logic      [CaptureCountWidth-1:0]                        pending_d;

  settings_t                                                accept_settings;
  settings_t                                                start_settings;
  settings_t [             Runs-1:0]                        run_settings_q;
  settings_t [             Runs-1:0]                        run_settings_d;
  logic      [             Runs-1:0][CaptureCountWidth-1:0] run_count_q;
  logic      [             Runs-1:0][CaptureCountWidth-1:0] run_count_d;
  logic      [    RunIndexWidth-1:0]                        run_head_q;
  logic      [    RunIndexWidth-1:0]                        run_head_d;
  logic      [      RunIndexWidth:0]                        runs_q;
  logic      [      RunIndexWidth:0]                        runs_d;
  logic      [    RunIndexWidth-1:0]                        run_tail;
  logic      [    RunIndexWidth-1:0]                        run_free;
  logic                                                     head_last;
  logic                                                     pop;
  logic                                                     merge;
  logic                                                     push;
  logic                                                     run_up;
  logic                                                     run_down;

  logic                                                     held_q;
  logic      [CaptureCountWidth-1:0]                        barrier_q;
  logic      [CaptureCountWidth-1:0]                        barrier_now;
  logic                                                     held_ready;
  logic                                                     issue;
  logic                                                     hold;

  logic                                                     low_next;
  logic                                                     pulse_next;
  logic                                                     pulses_ahead;
  logic                                                     pulse_seen_q;

  assign accept = frame_word.valid && frame_word.kind == SCAN_WORD_CAPTURE_TRAILER &&
      frame_word.trailer_ok && !frame_word.ignored;

  // running sequence, one step
  always_comb begin
    phase_run  = phase_q;
    count_run  = count_q;
    pulses_run = pulses_q;
    unique case (phase_q)
      SEQ_SETTLE: begin
        if (count_q > CycleWidth'(1)) begin
          count_run = count_q - 1'b1;
        end else begin
          phase_run = SEQ_PULSE;
        end
      end
      SEQ_PULSE: begin
        if (pulses_q != '0) begin
          pulses_run = pulses_q - 1'b1;
          if (spacing_q > SpacingWidth'(1)) begin
            phase_run = SEQ_SPACE;
            count_run = CycleWidth'(spacing_q) - 1'b1;
          end
        end else if (settle_q != '0) begin
          phase_run = SEQ_LOW;
          count_run = settle_q;
        end else begin
          phase_run = SEQ_IDLE;
        end
      end
      SEQ_SPACE: begin
        if (count_q > CycleWidth'(1)) begin
          count_run = count_q - 1'b1;
        end else begin
          phase_run = SEQ_PULSE;
        end
      end
      SEQ_LOW: begin
        if (count_q > CycleWidth'(1)) begin
          count_run = count_q - 1'b1;
        end else begin
          phase_run = SEQ_HIGH;
          count_run = settle_q;
        end
      end
      SEQ_HIGH: begin
        if (count_q > CycleWidth'(1)) begin
          count_run = count_q - 1'b1;
        end else begin
          phase_run = SEQ_IDLE;
        end
      end
      default: ;
    endcase
  end

  // the last cycle of a sequence is known a cycle ahead, which keeps the start decision short
  function automatic logic last_cycle(input sequence_e phase, input logic [CycleWidth-1:0] count,
                                      input logic [PulseWidth-1:0] pulses,
                                      input logic [CycleWidth-1:0] settle);
    unique case (phase)
      SEQ_PULSE: return pulses == '0 && settle == '0;
      SEQ_HIGH:  return count <= CycleWidth'(1);
      default:   return 1'b0;
    endcase
  endfunction

  assign running = phase_q != SEQ_IDLE;
  assign done = last_q;
  assign idle_next = !running || last_q;

  // a held shift goes before the captures that arrived after it
  assign barrier_now = barrier_q - CaptureCountWidth'(held_q && done && barrier_q != '0);
  assign held_ready = held_q && (barrier_q == '0 || (barrier_q == CaptureCountWidth'(1) && done));
  assign issue = idle_next && (held_ready || (shift_capture_complete && !held_q &&
      pending_q == '0));
  assign start = idle_next && pending_q != '0 && !held_ready;
  assign hold = shift_capture_complete && !held_q && !issue;

  // next cycle of the sequence
  always_comb begin
    phase_d   = phase_run;
    count_d   = count_run;
    pulses_d  = pulses_run;
    settle_d  = settle_q;
    spacing_d = spacing_q;
    if (start) begin
      settle_d  = start_settings.settle;
      spacing_d = start_settings.spacing;
      pulses_d  = start_settings.pulses - 1'b1;
      if (start_settings.settle != '0) begin
        phase_d = SEQ_SETTLE;
        count_d = start_settings.settle;
      end else begin
        phase_d = SEQ_PULSE;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phase_q   <= SEQ_IDLE;
      last_q    <= 1'b0;
      count_q   <= '0;
      pulses_q  <= '0;
      settle_q  <= '0;
      spacing_q <= '0;
    end else begin
      phase_q   <= phase_d;
      last_q    <= last_cycle(phase_d, count_d, pulses_d, settle_d);
      count_q   <= count_d;
      pulses_q  <= pulses_d;
      settle_q  <= settle_d;
      spacing_q <= spacing_d;
    end
  end

  // capture requests waiting for their sequence
  assign pending_d = pending_q + CaptureCountWidth'(accept) - CaptureCountWidth'(start);

  // each capture runs with the settings in force at its header, kept as runs of equal settings
  assign accept_settings = '{
          settle: frame_capture_settings.se_settle,
          pulses: frame_capture_settings.pulse_count,
          spacing: frame_capture_settings.pulse_spacing
      };
  assign start_settings = run_settings_q[run_head_q];

  // a push lands at head plus runs whether or not the head run leaves in the same cycle
  assign run_tail = run_head_q + RunIndexWidth'(runs_q) - 1'b1;
  assign run_free = run_head_q + RunIndexWidth'(runs_q);
  assign head_last = run_count_q[run_head_q] == CaptureCountWidth'(1);
  assign pop = start && head_last;
  assign merge = accept && runs_q != '0 && run_settings_q[run_tail] == accept_settings &&
      !(pop && runs_q == (RunIndexWidth + 1)'(1));
  assign push = accept && !merge;

  always_comb begin
    run_settings_d = run_settings_q;
    for (int unsigned run = 0; run < Runs; run++) begin
      run_up = merge && run_tail == RunIndexWidth'(run);
      run_down = start && !head_last && run_head_q == RunIndexWidth'(run);
      run_count_d[run] = run_count_q[run];
      if (run_up && !run_down) begin
        run_count_d[run] = run_count_q[run] + 1'b1;
      end else if (run_down && !run_up) begin
        run_count_d[run] = run_count_q[run] - 1'b1;
      end
      if (push && run_free == RunIndexWidth'(run)) begin
        run_settings_d[run] = accept_settings;
        run_count_d[run]    = CaptureCountWidth'(1);
      end
    end
    run_head_d = run_head_q + RunIndexWidth'(pop);
    runs_d     = runs_q + (RunIndexWidth + 1)'(push) - (RunIndexWidth + 1)'(pop);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_settings_q <= '0;
      run_count_q    <= '0;
      run_head_q     <= '0;
      runs_q         <= '0;
    end else begin
      run_settings_q <= run_settings_d;
      run_count_q    <= run_count_d;
      run_head_q     <= run_head_d;
      runs_q         <= runs_d;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_q <= '0;
    end else begin
      pending_q <= pending_d;
    end
  end

  // the one shift that can wait for shifting to resume
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_q    <= 1'b0;
      barrier_q <= '0;
    end else if (hold) begin
      held_q    <= 1'b1;
      barrier_q <= pending_q + CaptureCountWidth'(running && !done);
    end else begin
      if (issue) begin
        held_q <= 1'b0;
      end
      barrier_q <= barrier_now;
    end
  end

  // Registered chain controls. A sequence or shift accepted before a commit still completes, but
  // without a configuration in force only the pulse of a shift raises scan_en.
  assign low_next   = phase_d inside {SEQ_SETTLE, SEQ_PULSE, SEQ_SPACE, SEQ_LOW};
  assign pulse_next = phase_d == SEQ_PULSE;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scan_en <= 1'b0;
      cg_en   <= 1'b0;
    end else begin
      scan_en <= issue || (cfg_capture_valid && !low_next);
      cg_en   <= pulse_next || issue;
    end
  end

  // A capture pulse shows on the chain outputs in the next cycle and in the return path one cycle
  // later, so their unload is stale while pulses are to come and in the cycle after the last.
  assign pulses_ahead = phase_q inside {SEQ_SETTLE, SEQ_PULSE, SEQ_SPACE} || pending_q != '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pulse_seen_q <= 1'b0;
    end else begin
      pulse_seen_q <= phase_q == SEQ_PULSE;
    end
  end

  assign capture_return_stale = pulses_ahead || pulse_seen_q;

  assign capture_shift_issue = issue;
  assign capture_shift_hold = hold;
  assign capture_shift_held = held_q;
  assign capture_overrun     = frame_word.valid && frame_word.kind == SCAN_WORD_DATA &&
      (held_q || hold);
  assign capture_done = done;

endmodule
