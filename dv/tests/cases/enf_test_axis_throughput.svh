// AXI4-Stream return traffic at full rate into a ready sink, and a sink held off for far longer
// than the stall limit
class enf_test_axis_throughput extends enf_test;
  localparam int unsigned Credits = 96;
  localparam int unsigned BurstPackets = 36;
  localparam int unsigned HeldPackets = 12;

  // per edge, from the axis_in and axis_out handshakes
  longint unsigned in_edges[$];
  longint unsigned out_edges[$];
  int unsigned first_transfer;
  int unsigned refused_edges;
  int unsigned longest_refusal;
  bit watching;

  function new(input enf_env env, input string name = "top_axis_throughput");
    super.new(name, env);
  endfunction

  task watch();
    int unsigned run_length = 0;
    forever begin
      @(negedge env.vif.clk);
      #2;
      if (!watching) begin
        run_length = 0;
        continue;
      end
      if (env.axis_in.vif.in_tvalid && !env.axis_in.vif.in_tready) begin
        refused_edges++;
        run_length++;
        if (run_length > longest_refusal) longest_refusal = run_length;
      end else begin
        run_length = 0;
      end
      if (env.axis_out.vif.out_tvalid && env.axis_out.vif.out_tready) begin
        out_edges.push_back(cycle_count + 1);
      end
    end
  endtask

  function void start_watch();
    in_edges.delete();
    out_edges.delete();
    refused_edges = 0;
    longest_refusal = 0;
    first_transfer = env.axis_in.transfers.size();
    watching = 1'b1;
  endfunction

  // transfer edges as the driver saw them
  function void take_transfers();
    in_edges.delete();
    for (int i = first_transfer; i < env.axis_in.transfers.size(); i++) begin
      in_edges.push_back(env.axis_in.transfers[i].edge_number);
    end
  endfunction

  task read_block(input logic [ApbAddrWidth-1:0] addr, output enf_word_t data);
    bit slverr;
    env.apb.read(addr, data, slverr);
    check(!slverr, $sformatf("apb: read of %h failed", addr));
  endtask

  task check_no_ingress_error(input string what);
    enf_word_t errors[3];
    enf_word_t last_error;
    read_block(16'h0014, errors[0]);
    read_block(16'h0018, errors[1]);
    read_block(16'h001C, errors[2]);
    read_block(16'h0020, last_error);
    check(errors[0] == '0 && errors[1] == '0 && errors[2] == '0 && last_error == '0, $sformatf(
          "%s: ingress errors %h %h %h, last error %h", what, errors[0], errors[1], errors[2],
          last_error));
  endtask

  function void expect_returned(input enf_packet packets[$], input longint unsigned after_edge,
                                input string what);
    foreach (packets[i]) begin
      enf_axis_packet out = env.axis_out.find_header(packets[i].header(), after_edge);
      check(out != null && out.words.size() == packets[i].payload.size() + 2 && out.crc_good,
            $sformatf("%s: reply to %h missing, short or with a bad CRC", what,
                      packets[i].header()));
    end
  endfunction

  function void status_burst(ref enf_packet packets[$], input int unsigned count);
    for (int unsigned i = 0; i < count; i++) begin
      case (i % 6)
        4: packets.push_back(env.status_packet(DEST_BROADCAST, 0, 0, 1'b0));
        5: packets.push_back(env.status_packet(DEST_CONTROLLER, 0, 0, 1'b0));
        default: packets.push_back(env.status_packet(DEST_UNICAST, i % env.node_count, i % 16, 1'b0));
      endcase
    end
  endfunction

  // Every word of an unbroken source must transfer in the edge after the one before, and leave
  // axis_out N+6 edges after it entered, so a ready sink takes one word a cycle.
  task ready_sink();
    enf_packet packets[$];
    int unsigned words = 0;
    int unsigned late = 0;
    longint unsigned start = cycle_count;
    longint unsigned span;
    int unsigned in_flight = 0;
    real ratio;
    env.begin_case("return burst into a ready sink");
    env.axis_out.ready_percent = 100;
    env.axis_in.gap_percent = 0;
    status_burst(packets, BurstPackets);
    foreach (packets[i]) words += packets[i].payload.size() + 2;
    start_watch();
    foreach (packets[i]) env.axis_in.push(packet_words(packets[i]));
    env.axis_in.wait_idle();
    repeat (env.node_count + 40) @(negedge env.vif.clk);
    watching = 1'b0;
    take_transfers();

    check(in_edges.size() == words && out_edges.size() == words, $sformatf(
          "ready sink: %0d words in and %0d out, sent %0d", in_edges.size(), out_edges.size(),
          words));
    if (in_edges.size() != words || out_edges.size() != words) return;
    check(in_edges[words-1] - in_edges[0] == words - 1, $sformatf(
          "ready sink: %0d words entered over %0d edges", words,
          in_edges[words-1] - in_edges[0] + 1));
    foreach (out_edges[i]) begin
      if (out_edges[i] != in_edges[i] + env.node_count + 6) late++;
      for (int j = i; j < words && in_edges[j] <= out_edges[i]; j++) begin
        if (j - i + 1 > in_flight) in_flight = j - i + 1;
      end
    end
    check(late == 0, $sformatf("ready sink: %0d words left axis_out later than N+6 edges", late));
    check(refused_edges <= 1, $sformatf(
          "ready sink: axis_in_tready low in %0d edges with axis_in_tvalid high", refused_edges));
    span = out_edges[words-1] - out_edges[0] + 1;
    ratio = real'(words) / real'(span);
    $display("AXIS_THROUGHPUT nodes=%0d words=%0d cycles=%0d words_per_cycle=%0.4f in_flight_max=%0d credits=%0d credit_stalls=%0d",
             env.node_count, words, span, ratio, in_flight, Credits, refused_edges);
    check(span == words, $sformatf("ready sink: %0d words out over %0d cycles", words, span));
    check(in_flight + 1 <= Credits, $sformatf(
          "ready sink: %0d words in flight, more than the credits allow", in_flight));
    expect_returned(packets, start, "ready sink");
  endtask

  // The sink holds axis_out_tready low. The ingress takes exactly the credits' worth of returning
  // words and then holds axis_in_tready low inside a packet far past the stall limit, which must
  // neither close the packet nor lose a word.
  task held_sink();
    enf_packet packets[$];
    enf_word_t limit;
    int unsigned hold;
    int unsigned admitted;
    longint unsigned start = cycle_count;
    env.begin_case("sink held off past the stall limit");
    read_block(16'h000C, limit);
    hold = 3 * int'(limit[15:0]) + 2000;
    env.axis_in.gap_percent = 0;
    status_burst(packets, HeldPackets);
    start_watch();
    env.axis_out.stall(hold);
    foreach (packets[i]) env.axis_in.push(packet_words(packets[i]));
    repeat (hold - 100) @(negedge env.vif.clk);
    take_transfers();
    admitted = in_edges.size();
    check(admitted == Credits, $sformatf(
          "held sink: %0d returning words admitted, the credits are %0d", admitted, Credits));
    check(out_edges.size() == 0, $sformatf("held sink: %0d words left a stalled sink",
                                           out_edges.size()));
    check(longest_refusal > 2 * limit[15:0], $sformatf(
          "held sink: axis_in_tready was low for only %0d cycles, stall limit %0d",
          longest_refusal, limit[15:0]));
    $display("AXIS_HELD admitted=%0d refused_cycles=%0d stall_limit=%0d", admitted,
             longest_refusal, limit[15:0]);
    env.axis_in.wait_idle();
    repeat (env.node_count + 200) @(negedge env.vif.clk);
    watching = 1'b0;
    expect_returned(packets, start, "held sink");
    check_no_ingress_error("held sink");
  endtask

  task body();
    watching = 1'b0;
    fork
      watch();
    join_none
    if (!env.enable_axis) begin
      check(1'b0, "the build has no AXI4-Stream port");
      return;
    end
    ready_sink();
    held_sink();
    ready_sink();
    env.axis_in.gap_percent = 20;

    // counters, owner and node state through the test port, against the model
    env.begin_case("state through the test port");
    repeat (100) @(negedge env.vif.clk);
    begin
      enf_packet frames[$];
      enf_tp_mark marks[$];
      frames.push_back(env.status_packet(DEST_CONTROLLER, 0, 0, 1'b0));
      frames.push_back(env.status_packet(DEST_BROADCAST, 0, 0, 1'b0));
      foreach (frames[i]) marks.push_back(env.send(frames[i], 2));
      env.settle();
      foreach (frames[i]) void'(returned(marks[i], frames[i], "state through the test port"));
    end
  endtask
endclass
