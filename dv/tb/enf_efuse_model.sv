module enf_efuse_model
  import enf_pkg::*;
  import enf_tb_pkg::*;
(
    input  logic                     clk,
    input  logic                     rst_n,
    input  logic                     fuse_read_en,
    input  logic                     fuse_program_en,
    input  logic [FuseAddrWidth-1:0] fuse_addr,
    input  logic [ FuseBitWidth-1:0] fuse_bit,
    output logic                     fuse_read_valid,
    output logic [    WordWidth-1:0] fuse_read_data
);

  timeunit 1ps; timeprecision 1ps;

  bit                           read_pending;
  int unsigned                  read_wait;
  logic     [FuseAddrWidth-1:0] read_addr;

  bit                           pulse_active;
  int unsigned                  pulse_width;
  logic     [FuseAddrWidth-1:0] pulse_addr;
  logic     [ FuseBitWidth-1:0] pulse_bit;

  bit                           verify_pending;
  logic     [FuseAddrWidth-1:0] verify_addr;

  // with +fuse_cut_blow a pulse cut by a reset blows its bit or not, drawn from a generator of
  // its own so that the read latencies stay the same
  bit                           cut_blow;
  logic     [             31:0] cut_state;

  initial begin
    cut_blow  = $test$plusargs("fuse_cut_blow");
    cut_state = 32'h1F2E_3D4C;
  end

  // The macro itself has no reset, but the controller forgets its read when the core resets, so
  // a pending answer is dropped and, unless +fuse_cut_blow is given, a pulse cut short by the
  // reset blows nothing.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fuse_read_valid <= 1'b0;
      fuse_read_data  <= '0;
      read_pending = 1'b0;
      verify_pending = 1'b0;
      if (pulse_active) begin
        efuse.pulses_cut++;
        cut_state = {cut_state[30:0], cut_state[31] ^ cut_state[21] ^ cut_state[1] ^ cut_state[0]};
        if (cut_blow && cut_state[0] && !efuse.stuck[pulse_addr][pulse_bit]) begin
          efuse.words[pulse_addr][pulse_bit] = 1'b1;
          if (efuse.trace) $display("[%0d] efuse: cut pulse blew %0d.%0d", cycle_count, pulse_addr,
                                    pulse_bit);
        end
      end
      pulse_active = 1'b0;
    end else begin
      fuse_read_valid <= 1'b0;
      fuse_read_data  <= '0;

      // program pulse
      if (fuse_program_en) begin
        if (!pulse_active) begin
          pulse_active = 1'b1;
          pulse_width = 1;
          pulse_addr = fuse_addr;
          pulse_bit = fuse_bit;
          if (verify_pending && fuse_addr != verify_addr) begin
            efuse.violation($sformatf(
                            "word %0d programmed before word %0d was read back", fuse_addr, verify_addr));
          end
        end else begin
          pulse_width++;
          if (fuse_addr != pulse_addr || fuse_bit != pulse_bit) begin
            efuse.violation($sformatf(
                            "address or bit moved during a pulse: %0d.%0d to %0d.%0d",
                            pulse_addr,
                            pulse_bit,
                            fuse_addr,
                            fuse_bit
                            ));
          end
        end
        if (fuse_read_en) efuse.violation("read strobe during a program pulse");
        if (read_pending) efuse.violation("program pulse while a read is in flight");
      end else if (pulse_active) begin
        pulse_active = 1'b0;
        check(pulse_width == efuse.pulse_cycles(), $sformatf(
              "efuse: pulse on %0d.%0d lasted %0d cycles, FUSE_PULSE gives %0d",
              pulse_addr,
              pulse_bit,
              pulse_width,
              efuse.pulse_cycles()
              ));
        efuse.pulses++;
        if (efuse.stuck[pulse_addr][pulse_bit]) efuse.stuck_pulses++;
        else efuse.words[pulse_addr][pulse_bit] = 1'b1;
        if (efuse.trace) begin
          $display("[%0d] efuse: blow %0d.%0d%s", cycle_count, pulse_addr, pulse_bit,
                   efuse.stuck[pulse_addr][pulse_bit] ? " (stuck)" : "");
        end
        verify_pending = 1'b1;
        verify_addr = pulse_addr;
      end

      // read strobe
      if (fuse_read_en && !fuse_program_en) begin
        if (read_pending) efuse.violation("second read in flight");
        read_pending = 1'b1;
        read_addr = fuse_addr;
        read_wait = efuse.draw_latency() - 1;
        if (verify_pending && fuse_addr == verify_addr) verify_pending = 1'b0;
        if (efuse.reads == 0) efuse.first_read_edge = cycle_count + 1;
        efuse.last_read_edge = cycle_count + 1;
      end

      // answer, sampled by the controller 1 to 12 edges after its strobe
      if (read_pending) begin
        if (read_wait == 0) begin
          fuse_read_valid <= 1'b1;
          fuse_read_data  <= efuse.words[read_addr];
          read_pending = 1'b0;
          efuse.reads++;
          efuse.read_addresses.push_back(int'(read_addr));
          if (efuse.trace) begin
            $display("[%0d] efuse: read %0d = %08h", cycle_count, read_addr,
                     efuse.words[read_addr]);
          end
        end else begin
          read_wait--;
        end
      end
    end
  end

endmodule
