// TAP scans that pass Pause-IR, Pause-DR and both Exit2 states, and TAP packets whose every word
// pauses inside its shift or after it
class enf_test_tap_pause extends enf_test_tap_host;

  function new(input enf_env env);
    super.new(env, "top_tap_pause");
  endfunction

  task body();
    enf_packet packets[$];
    enf_words_t words;
    logic [63:0] data;
    logic [63:0] out;
    longint unsigned start;
    bit room;
    env.begin_case("TAPSTATUS and BYPASS through the pause states");
    env.tap.set_period(20ns);
    env.tap.reset();
    host_idle();
    host_ir_scan(TAP_IR_TAPSTATUS, 2, 3);
    host_scan(1'b0, 32, 64'(random_word()), 13, 4, 1'b0, out);
    check(out[31:0] == 32'h0000_0004, $sformatf("paused TAPSTATUS scan gave %h", out[31:0]));
    host_ir_scan(TAP_IR_BYPASS, 4, 1);
    data = {random_word(), random_word()};
    host_scan(1'b0, 9, data, 9, 2, 1'b0, out);
    check(out[8:0] == {data[7:0], 1'b0}, $sformatf(
          "paused BYPASS scan gave %h for %h", out[8:0], data[8:0]));

    env.begin_case("TAP packets with every word paused");
    start = cycle_count;
    host_ir_scan(TAP_IR_PACKET, 1, 0);
    packets.push_back(env.status_packet(DEST_UNICAST, 2, 0, 1'b0));
    packets.push_back(env.stream_packet(DEST_UNICAST, 1, 1'b1, 6));
    packets.push_back(env.status_packet(DEST_CONTROLLER, 0, 0, 1'b0));
    foreach (packets[p]) begin
      words = packet_words(packets[p]);
      foreach (words[i]) begin
        int unsigned pause_at = (i % 3 == 2) ? 33 : random_range(1, 32);
        host_push_word(words[i], i == words.size() - 1, pause_at, random_range(0, 5), room);
        check(room, $sformatf("tap: paused word %0d of %h found no room", i, words[0]));
      end
    end
    wait_tap_drained();
    env.settle();
    expect_replies(packets, SRC_TAP, start);

    check(host_visited(HOST_PAUSE_DR) && host_visited(HOST_EXIT2_DR) && host_visited(HOST_PAUSE_IR
          ) && host_visited(HOST_EXIT2_IR), "a pause or exit2 state was never entered");
    check(host_tdo_en_errors == 0, $sformatf("tap: tdo_en wrong in %0d periods", host_tdo_en_errors
          ));
    tap_idle_checks("after the paused scans");
    whole_state("end");
  endtask
endclass
