module tb_egress;
  import enf_pkg::*;

  import "DPI-C" function int unsigned egress_zlib_crc32(
    input int unsigned crc,
    input int unsigned word
  );

  localparam int unsigned HalfPeriod = 5;
  localparam int unsigned ReportLimit = 10;
  // a passing run takes about 22 cycles a packet, the watchdog allows twice that
  localparam longint unsigned PacketCycles = 22;
  localparam longint unsigned SetupCycles = 1000;

  typedef struct packed {
    logic                 tp_valid;
    logic [WordWidth-1:0] tp_data;
    enf_port_word_t       axis;
  } expected_t;

  logic                           clk;
  logic                           rst_n;
  enf_ring_word_t                 ring_egress_word;
  logic                           tp_out_valid;
  logic           [WordWidth-1:0] tp_out_data;
  enf_port_word_t                 egress_axis_word;
  logic                           axis_egress_ready;

  expected_t                      expected_queue         [$];
  bit                             checking;
  int unsigned                    reset_epoch;
  bit                             reset_start;
  int unsigned                    reset_hold;
  bit                             release_cycle;
  bit                             outside_live;
  int unsigned                    outside_epoch;

  int unsigned                    errors;
  longint                         cycles;
  longint                         watchdog_limit;
  int unsigned                    checked_cycles;
  int unsigned                    tp_words;
  int unsigned                    axis_words;
  int unsigned                    packet_count;
  int unsigned                    returned_count         [3] [2];
  int unsigned                    dropped_count          [3];
  int unsigned                    idle_inside_count;
  int unsigned                    junk_idle_count;
  int unsigned                    back_to_back_count;
  int unsigned                    reset_mid_packet_count;
  int unsigned                    release_header_count;
  int unsigned                    release_orphan_count;
  int unsigned                    orphan_word_count;
  int unsigned                    stray_count;

  enf_egress u_egress (
      .clk              (clk),
      .rst_n            (rst_n),
      .ring_egress_word (ring_egress_word),
      .tp_out_valid     (tp_out_valid),
      .tp_out_data      (tp_out_data),
      .egress_axis_word (egress_axis_word),
      .axis_egress_ready(axis_egress_ready)
  );

  initial begin
    clk = 1'b0;
    forever #(HalfPeriod) clk = ~clk;
  end

  // cycle watchdog
  always @(posedge clk) begin
    cycles++;
    if (cycles > watchdog_limit) begin
      $display("TEST FAILED watchdog at cycle %0d", cycles);
      $fatal(1);
    end
  end

  // output check, one expected entry per cycle
  function automatic void check_outputs();
    expected_t expected;
    expected = expected_queue.pop_front();
    if (!checking) begin
      return;
    end
    checked_cycles++;
    if (tp_out_valid !== expected.tp_valid || tp_out_data !== expected.tp_data ||
        egress_axis_word !== expected.axis) begin
      errors++;
      if (errors <= ReportLimit) begin
        $display("%0t mismatch: tp %b %h axis %b %b %h, expected tp %b %h axis %b %b %h", $time,
                 tp_out_valid, tp_out_data, egress_axis_word.valid, egress_axis_word.last,
                 egress_axis_word.data, expected.tp_valid, expected.tp_data, expected.axis.valid,
                 expected.axis.last, expected.axis.data);
      end
    end
    if (expected.tp_valid) begin
      tp_words++;
    end
    if (expected.axis.valid) begin
      axis_words++;
    end
  endfunction

  // one ring word per cycle, driven at the falling edge
  task automatic drive_cycle(input enf_ring_word_t word, input bit packet_returned,
                             input logic [WordWidth-1:0] output_data, ref bit packet_live,
                             ref int unsigned packet_epoch);
    bit          sampled;
    expected_t   expected;
    int unsigned delay;

    @(negedge clk);
    check_outputs();
    ring_egress_word = word;
    release_cycle = 1'b0;

    if (reset_start) begin
      // assert anywhere in the cycle except on the rising edge
      reset_start = 1'b0;
      delay = $urandom_range(1, 2 * HalfPeriod - 2);
      if (delay >= HalfPeriod) begin
        delay++;
      end
      fork
        begin
          repeat (delay) #1;
          rst_n = 1'b0;
        end
      join_none
      reset_epoch++;
      foreach (expected_queue[index]) begin
        expected_queue[index] = '0;
      end
      sampled = 1'b0;
    end else if (!rst_n) begin
      if (reset_hold == 0) begin
        repeat ($urandom_range(1, HalfPeriod - 1)) #1;
        rst_n = 1'b1;
        release_cycle = 1'b1;
        sampled = 1'b1;
      end else begin
        reset_hold--;
        sampled = 1'b0;
      end
    end else begin
      sampled = 1'b1;
    end

    if (word.valid && word.kind == KIND_HEADER) begin
      packet_live  = sampled;
      packet_epoch = reset_epoch;
    end else if (word.valid) begin
      packet_live = packet_live && sampled && (packet_epoch == reset_epoch);
    end

    expected = '0;
    if (word.valid && packet_live && packet_returned) begin
      if (word.source == SRC_AXIS) begin
        expected.axis.valid = 1'b1;
        expected.axis.last  = (word.kind == KIND_TRAILER);
        expected.axis.data  = output_data;
      end else begin
        expected.tp_valid = 1'b1;
        expected.tp_data  = output_data;
      end
    end
    expected_queue.push_back(expected);

    if (release_cycle && word.valid) begin
      if (expected.tp_valid || expected.axis.valid) begin
        release_header_count++;
      end else if (word.kind != KIND_HEADER) begin
        release_orphan_count++;
      end
    end
    if (word.valid && word.kind != KIND_HEADER && !packet_live && packet_returned) begin
      orphan_word_count++;
    end
  endtask

  task automatic drive_idle();
    enf_ring_word_t word;
    word = '0;
    // idle words with stray fields must leave as idle as well
    if ($urandom_range(0, 4) == 0) begin
      word.kind       = enf_kind_e'($urandom_range(0, 3));
      word.trailer_ok = 1'($urandom);
      word.source     = enf_source_e'($urandom_range(0, 3));
      word.data       = $urandom;
      junk_idle_count++;
    end
    drive_cycle(word, 1'b0, '0, outside_live, outside_epoch);
  endtask

  // a body word outside any packet belongs to nobody and must be dropped
  task automatic drive_stray();
    enf_ring_word_t word;
    word            = '0;
    word.valid      = 1'b1;
    word.kind       = ($urandom_range(0, 1) == 0) ? KIND_PAYLOAD : KIND_TRAILER;
    word.trailer_ok = 1'($urandom);
    word.source     = enf_source_e'($urandom_range(0, 2));
    word.data       = $urandom;
    stray_count++;
    drive_cycle(word, 1'b0, '0, outside_live, outside_epoch);
  endtask

  function automatic int unsigned pick_length();
    int unsigned choice;
    choice = $urandom_range(0, 19);
    if (choice == 0) begin
      return 17;
    end else if (choice == 1) begin
      return 65;
    end else if (choice == 2) begin
      return $urandom_range(66, 200);
    end
    return $urandom_range(0, 12);
  endfunction

  // header, payload and trailer with optional idles and a reset inside
  task automatic send_packet(input bit packet_returned, input enf_source_e source,
                             input bit trailer_ok, input int unsigned length,
                             input int unsigned idle_percent, input int reset_index,
                             input bit abandon_after_reset);
    enf_header_t                    header;
    enf_ring_word_t                 word;
    logic           [WordWidth-1:0] data;
    logic           [WordWidth-1:0] output_data;
    int unsigned                    crc;
    bit                             live;
    int unsigned                    epoch;
    bit                             had_idle;
    int unsigned                    hold_cycles;

    header          = enf_header_t'($urandom);
    header.opcode   = enf_opcode_e'($urandom_range(1, 7));
    header.ret      = packet_returned;
    header.reserved = '0;
    header.length   = LengthWidth'(length);
    crc             = 0;
    live            = 1'b0;
    epoch           = 0;
    had_idle        = 1'b0;

    for (int unsigned index = 0; index <= length + 1; index++) begin
      if (index > 0) begin
        while ($urandom_range(
            0, 99
        ) < idle_percent) begin
          drive_idle();
          had_idle = 1'b1;
        end
      end

      if (reset_index >= 0 && index == reset_index) begin
        hold_cycles = $urandom_range(0, 3);
        reset_start = 1'b1;
        reset_hold  = hold_cycles;
        reset_mid_packet_count++;
        // the assert cycle and the held cycles carry this packet or idles
        for (int unsigned hold = 0; hold <= hold_cycles; hold++) begin
          if ($urandom_range(0, 1) == 0) begin
            drive_idle();
          end else begin
            word = '0;
            word.valid = 1'b1;
            word.kind = KIND_PAYLOAD;
            word.source = source;
            word.data = $urandom;
            drive_cycle(word, packet_returned, word.data, live, epoch);
          end
        end
        if (abandon_after_reset) begin
          return;
        end
      end

      word = '0;
      word.valid = 1'b1;
      word.source = source;
      if (index == 0) begin
        word.kind = KIND_HEADER;
        data = WordWidth'(header);
      end else if (index <= length) begin
        word.kind = KIND_PAYLOAD;
        data = $urandom;
      end else begin
        word.kind = KIND_TRAILER;
        word.trailer_ok = trailer_ok;
        // the incoming trailer is never forwarded, so give it any value
        data = ($urandom_range(0, 1) == 0) ? crc : $urandom;
      end
      word.data = data;

      if (word.kind == KIND_TRAILER) begin
        output_data = trailer_ok ? crc : ~crc;
      end else begin
        crc = egress_zlib_crc32(crc, data);
        output_data = data;
      end
      drive_cycle(word, packet_returned, output_data, live, epoch);
    end

    packet_count++;
    if (live && packet_returned) begin
      returned_count[int'(source)][int'(trailer_ok)]++;
    end else if (live) begin
      dropped_count[int'(source)]++;
    end
    if (had_idle) begin
      idle_inside_count++;
    end
  endtask

  initial begin
    int unsigned packets;
    int unsigned length;
    int unsigned gap;
    int          reset_index;
    bit          abandon;
    bit          first;
    int unsigned hold_cycles;

    if (!$value$plusargs("packets=%d", packets)) begin
      packets = 3000;
    end
    watchdog_limit    = 2 * (SetupCycles + longint'(packets) * PacketCycles);

    rst_n             = 1'b0;
    axis_egress_ready = 1'b1;
    ring_egress_word  = '0;
    checking          = 1'b0;
    reset_epoch       = 0;
    reset_start       = 1'b0;
    reset_hold        = 4;
    first             = 1'b1;
    expected_queue.push_back('0);
    expected_queue.push_back('0);

    // outputs are only defined once the first edge has applied the reset
    repeat (3) drive_idle();
    checking = 1'b1;

    for (int unsigned packet = 0; packet < packets; packet++) begin
      gap = ($urandom_range(0, 9) < 4) ? 0 : $urandom_range(1, 5);
      if (!first && gap == 0) begin
        back_to_back_count++;
      end
      first = 1'b0;
      for (int unsigned idle = 0; idle < gap; idle++) begin
        if ($urandom_range(0, 19) == 0) begin
          drive_stray();
        end else begin
          drive_idle();
        end
      end

      // reset between packets, the next header lands in the first cycle after release
      if ($urandom_range(0, 99) < 2) begin
        hold_cycles = $urandom_range(0, 3);
        reset_start = 1'b1;
        reset_hold  = hold_cycles;
        for (int unsigned hold = 0; hold <= hold_cycles; hold++) begin
          drive_idle();
        end
      end

      length = pick_length();
      reset_index = ($urandom_range(0, 99) < 4) ? int'($urandom_range(1, length + 1)) : -1;
      abandon = 1'($urandom);
      send_packet(($urandom_range(0, 9) < 6), enf_source_e'($urandom_range(0, 2)), ($urandom_range(
                  0, 3) != 0), length, ($urandom_range(0, 3) == 0) ? 30 : 0, reset_index, abandon);
    end

    repeat (4) drive_idle();

    $display("packets %0d, tp words %0d, axis words %0d, cycles %0d", packet_count, tp_words,
             axis_words, checked_cycles);
    $display("resets mid-packet %0d, returned words right after release %0d, orphan words %0d",
             reset_mid_packet_count, release_header_count, orphan_word_count);

    for (int source = 0; source < 3; source++) begin
      for (int ok = 0; ok < 2; ok++) begin
        if (returned_count[source][ok] == 0) begin
          errors++;
          $display("no returned packet from source %0d with trailer_ok %0d", source, ok);
        end
      end
      if (dropped_count[source] == 0) begin
        errors++;
        $display("no dropped packet from source %0d", source);
      end
    end
    if (idle_inside_count == 0 || junk_idle_count == 0 || back_to_back_count == 0 ||
        reset_mid_packet_count == 0 || release_header_count == 0 ||
        release_orphan_count == 0 || orphan_word_count == 0 || stray_count == 0) begin
      errors++;
      $display("stimulus gap: idles %0d, junk idles %0d, back-to-back %0d, resets %0d",
               idle_inside_count, junk_idle_count, back_to_back_count, reset_mid_packet_count);
      $display("stimulus gap: release headers %0d, release orphans %0d, orphans %0d, strays %0d",
               release_header_count, release_orphan_count, orphan_word_count, stray_count);
    end

    if (errors == 0) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $display("TEST FAILED (%0d errors)", errors);
      $fatal(1);
    end
  end

endmodule
