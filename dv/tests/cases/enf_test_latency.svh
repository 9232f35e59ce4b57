class enf_test_latency extends enf_test;
  function new(input enf_env env);
    super.new("top_latency", env);
  endfunction

  task body();
    logic [MaxNodeCount-1:0] bypassed;
    int unsigned candidates[$] = '{0, 1, 7, 20, 33, 47, 62, 63};

    env.begin_case("latency, every node powered");
    measure('0);

    bypassed = '0;
    foreach (candidates[i]) if (candidates[i] < env.node_count) bypassed[candidates[i]] = 1'b1;
    env.begin_case("latency, nodes powered off");
    for (int unsigned node = 0; node < env.node_count; node++) begin
      if (bypassed[node]) env.driver.push_power(node, 1'b0);
    end
    env.driver.push_idle(40);
    measure(bypassed);

    env.begin_case("latency, power restored");
    for (int unsigned node = 0; node < env.node_count; node++) begin
      if (bypassed[node]) env.driver.push_power(node, 1'b1);
    end
    env.driver.push_idle(40);
    measure('0);

    env.state_dump();
  endtask

  task measure(input logic [MaxNodeCount-1:0] bypassed);
    enf_packet packets[$];
    enf_tp_mark marks[$];
    int unsigned count = $countones(bypassed);
    int unsigned target = env.node_count - 1;
    enf_cfg_t cfg = legal_cfg(16'h0001);

    foreach (bypassed[node]) if (bypassed[node]) target = node;

    hop_clear();
    packets.push_back(env.status_packet(DEST_UNICAST, env.node_count - 1, 0, 1'b0));
    packets.push_back(env.status_packet(DEST_BROADCAST, 0, 0, 1'b0));
    packets.push_back(env.status_packet(DEST_UNICAST, target, 0, 1'b0));
    packets.push_back(env.cfg_packet(DEST_BROADCAST, 0, 1'b1, cfg));
    packets.push_back(env.status_packet(DEST_CONTROLLER, 0, 0, 1'b0));
    packets.push_back(env.cfg_packet(DEST_UNICAST, 3 % env.node_count, 1'b0, cfg));
    foreach (packets[i]) marks.push_back(env.send(packets[i], 3));
    env.settle();

    foreach (packets[i]) begin
      enf_word_t header = packets[i].header();
      int minimum = 1 << 30;
      int maximum = -1;
      int offset_minimum = 1 << 30;
      int offset_maximum = -(1 << 30);
      bit exact = 1'b1;
      if (!marks[i].driven) begin
        check(1'b0, $sformatf("header %h was never driven", header));
        continue;
      end
      for (int unsigned node = 0; node < env.node_count; node++) begin
        longint sample_edge = hop_find(node, header, marks[i].sample_edge);
        int latency = sample_edge < 0 ? -1 : int'(sample_edge - longint'(marks[i].sample_edge));
        check(latency == int'(node + 3), $sformatf(
              "header %h to node %0d took %0d cycles, expected %0d", header, node, latency, node + 3
              ));
        if (latency != int'(node + 3)) exact = 1'b0;
        if (latency < minimum) minimum = latency;
        if (latency > maximum) maximum = latency;
        if (latency - int'(node) < offset_minimum) offset_minimum = latency - int'(node);
        if (latency - int'(node) > offset_maximum) offset_maximum = latency - int'(node);
        if (i == 0) begin
          $display("TARGET1 node_latency k=%0d cycles=%0d bypassed=%0d", node, latency, count);
        end
      end
      $display("TARGET1 node_latency_summary header=%h bypassed=%0d min=%0d max=%0d %s", header,
               count, minimum, maximum, $sformatf(
                                            "minus_k_min=%0d minus_k_max=%0d all_k_plus_3=%s",
                                            offset_minimum, offset_maximum, exact ? "yes" : "no"));
      if (packets[i].ret) begin
        enf_out_packet out = env.monitor.find_header(header, marks[i].sample_edge);
        if (out == null) begin
          check(1'b0, $sformatf("status header %h never returned", header));
        end else begin
          longint latency = longint'(out.header_edge) - longint'(marks[i].sample_edge);
          $display("TARGET1 status_latency cycles=%0d bypassed=%0d header=%h", latency, count,
                   header);
          check(latency <= 70, $sformatf("status latency %0d above 70", latency));
          check(latency == longint'(env.node_count + 4), $sformatf(
                "status latency %0d, expected %0d", latency, env.node_count + 4));
        end
      end else begin
        check(env.monitor.find_header(header, marks[i].sample_edge) == null, $sformatf(
              "header %h without the return flag came out of the test port", header));
      end
    end
  endtask
endclass
