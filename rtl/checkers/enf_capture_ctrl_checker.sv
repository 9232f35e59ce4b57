module enf_capture_ctrl_checker
  import enf_pkg::*;
(
    input logic                   clk,
    input logic                   rst_n,
    /* verilator lint_off UNUSEDSIGNAL */
    input enf_cfg_capture_t       frame_capture_settings,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                   cfg_capture_valid,
    input logic                   start,
    input logic                   accept,
    input logic             [2:0] runs_q,
    input logic                   hold,
    input logic                   held_q,
    input logic                   capture_overrun,
    input logic                   capture_shift_issue,
    input logic                   capture_return_stale,
    input logic                   scan_en,
    input logic                   cg_en
);

  // properties sample the reset synchronously, the design resets asynchronously
  /* verilator lint_off SYNCASYNCNET */

  logic               reset_seen;
  logic               active_q;
  int unsigned        offset_q;
  int unsigned        settle_q;
  int unsigned        pulses_q;
  int unsigned        spacing_q;
  int unsigned        last_pulse;
  int unsigned        end_offset;
  logic               pulse_expected;
  logic               low_expected;
  logic               valid_q;
  logic               issue_q;
  logic        [15:0] accepted       [$];
  logic        [15:0] next_settings;
  int unsigned        accepted_count;

  enf_first_reset_monitor u_first_reset_monitor (
      .clk       (clk),
      .rst_n     (rst_n),
      .reset_seen(reset_seen)
  );

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n || !reset_seen);

  // settings of each accepted capture, in order
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      accepted.delete();
    end else begin
      if (start && accepted.size() != 0) void'(accepted.pop_front());
      if (accept) accepted.push_back(frame_capture_settings[15:0]);
    end
  end

  always_comb begin
    accepted_count = accepted.size();
    next_settings  = accepted_count != 0 ? accepted[0] : '0;
  end

  // offset of the present cycle from the first cycle of the sequence
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q  <= 1'b0;
      offset_q  <= 0;
      settle_q  <= 0;
      pulses_q  <= 0;
      spacing_q <= 0;
    end else if (start) begin
      active_q  <= 1'b1;
      offset_q  <= 0;
      settle_q  <= 32'(next_settings[7:0]);
      pulses_q  <= 32'(next_settings[10:8]);
      spacing_q <= 32'(next_settings[15:11]);
    end else if (active_q) begin
      offset_q <= offset_q + 1;
      if (offset_q + 1 == end_offset) begin
        active_q <= 1'b0;
      end
    end
  end

  // the sequence table, with L the last pulse and X the first cycle that may shift
  assign last_pulse = settle_q + (pulses_q - 1) * spacing_q;
  assign end_offset = last_pulse + 2 * settle_q + 1;
  assign pulse_expected = active_q && offset_q >= settle_q && offset_q <= last_pulse &&
      (offset_q - settle_q) % spacing_q == 0;
  assign low_expected = active_q && offset_q <= last_pulse + settle_q;

  // outputs are registered, so they follow the configuration of the cycle before
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= 1'b0;
      issue_q <= 1'b0;
    end else begin
      valid_q <= cfg_capture_valid;
      issue_q <= capture_shift_issue;
    end
  end

  a_capture_pulses :
  assert property ((cg_en && !scan_en) == pulse_expected);

  // scan_en is low in the window and without a configuration in force, except for a shift pulse
  a_scan_enable :
  assert property (active_q |-> scan_en == (!low_expected && valid_q));

  a_scan_enable_outside :
  assert property (!active_q |-> scan_en == (valid_q || issue_q));

  a_no_shift_in_window :
  assert property (active_q |-> !(cg_en && scan_en));

  a_shift_pulse_issued :
  assert property (cg_en && scan_en |-> issue_q);

  a_quiet_without_config :
  assert property (!valid_q && !active_q && !issue_q |-> !scan_en && !cg_en);

  // a sequence starts only for an accepted capture, whose settings were legal
  a_start_accepted :
  assert property (start |-> accepted_count != 0);

  a_settings_legal :
  assert property (accept |-> frame_capture_settings.pulse_count != '0 &&
      frame_capture_settings.pulse_count <= 3'd4 && frame_capture_settings.pulse_spacing != '0);

  a_runs_bounded :
  assert property (runs_q <= 3'd4);

  // one held shift, and an overrun only behind it
  a_single_hold :
  assert property (hold |-> !held_q);

  a_overrun_held :
  assert property (capture_overrun |-> held_q || hold);

  // the return path takes no chain output from a capture pulse or the cycle after it
  a_stale_at_capture_pulse :
  assert property (cg_en && !scan_en |-> capture_return_stale);

  a_stale_after_capture_pulse :
  assert property (cg_en && !scan_en |=> capture_return_stale);

  c_overrun :
  cover property (capture_overrun);

  c_several_pulses :
  cover property (accept && frame_capture_settings.pulse_count > 3'd1);

  /* verilator lint_on SYNCASYNCNET */

endmodule

bind enf_capture_ctrl enf_capture_ctrl_checker u_enf_capture_ctrl_checker (
    .clk                   (clk),
    .rst_n                 (rst_n),
    .frame_capture_settings(frame_capture_settings),
    .cfg_capture_valid     (cfg_capture_valid),
    .start                 (start),
    .accept                (accept),
    .runs_q                (runs_q),
    .hold                  (hold),
    .held_q                (held_q),
    .capture_overrun       (capture_overrun),
    .capture_shift_issue   (capture_shift_issue),
    .capture_return_stale  (capture_return_stale),
    .scan_en               (scan_en),
    .cg_en                 (cg_en)
);
