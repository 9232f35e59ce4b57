virtual class enf_test;
  enf_env env;
  string  name;

  function new(input string name, input enf_env env);
    this.name = name;
    this.env  = env;
  endfunction

  pure virtual task body();

  virtual task run();
    note($sformatf("test %s starts", name));
    env.start();
    body();
    env.settle();
    finish();
  endtask

  // Inputs from the TAP bridge reach the model three edges late, so the model is brought up to
  // a few edges back rather than to the last word the test port drove.
  function void model_sync();
    env.model.advance_to(longint'(cycle_count) - 4 + longint'(env.model.latency()));
  endfunction

  // verdict: own checks, then the scoreboard
  function void finish();
    int unsigned own_checks = checks_passed + checks_failed;
    bit scoreboard_ok;
    foreach (env.monitor.packets[i]) begin
      enf_out_packet   out = env.monitor.packets[i];
      longint unsigned sample_edge = out.header_edge - longint'(env.node_count + 4);
      bit from_tap = 1'b0;
      foreach (hop_records[0][j]) begin
        if (hop_records[0][j].sample_edge == sample_edge + 3 && hop_records[0][j].source == SRC_TAP) begin
          from_tap = 1'b1;
        end
      end
      if (from_tap) continue;
      check(env.driver.sampled.exists(sample_edge
            ) && env.driver.sampled[sample_edge] == out.words[0], $sformatf(
            "returned header %h at edge %0d was not sampled on the test port at edge %0d",
            out.words[0],
            out.header_edge,
            sample_edge
            ));
    end
    if (!env.axis_used) begin
      check(!env.monitor.axis_seen, "AXI4-Stream output valid with test-port traffic only");
    end else begin
      int unsigned left = (env.model.worlds.size() != 0) ? env.model.worlds[0].axis_expected.size() : 0;
      check(left == 0, $sformatf("axis out: %0d expected words never left the port", left));
    end
    check(env.apb.failures == 0, $sformatf("apb: %0d transfers did not complete", env.apb.failures));

    // memories that the exhaustive allocator repairs within the free spares
    foreach (env.model.ctx.mem.miss_cases[i]) begin
      note($sformatf("BIRA leaves unrepairable: %s", env.model.ctx.mem.miss_cases[i]));
    end
    check(env.model.ctx.mem.misses == 0, $sformatf(
          "%0d memories flagged unrepairable that the exhaustive allocator repairs",
          env.model.ctx.mem.misses));
    check(hop_words_checked > 0, "hop monitors checked no words");
    check(hop_violations == 0, $sformatf(
          "%0d forwarding violations at the hop monitors", hop_violations));
    note($sformatf(
         "test checks %0d passed %0d failed, hop words checked %0d, returned packets %0d",
         checks_passed,
         checks_failed,
         hop_words_checked,
         env.monitor.packets.size()
         ));
    if (env.tap_status.reads_compared != 0) $display("%s", env.tap_status.summary());
    env.scoreboard.print_verdict = 1'b0;
    scoreboard_ok = env.scoreboard.final_report();
    if (own_checks == 0) begin
      $display("TEST FAILED %s ran no checks of its own", name);
    end else if (checks_failed != 0) begin
      $display("TEST FAILED %s: %0d testbench checks failed, scoreboard %s", name, checks_failed,
               scoreboard_ok ? "passed" : "failed");
    end else if (!scoreboard_ok) begin
      $display("TEST FAILED %s: the scoreboard found mismatches", name);
    end else begin
      $display("TEST PASSED");
    end
  endfunction

  // returned packet of a sent one, with the status latency checked
  function enf_out_packet returned(input enf_tp_mark mark, input enf_packet packet,
                                   input string what);
    enf_out_packet out;
    enf_word_t header = packet.header();
    if (mark == null || !mark.driven) begin
      check(1'b0, $sformatf("%s: header %h was never driven", what, header));
      return null;
    end
    out = env.monitor.find_at(header, mark.sample_edge + longint'(env.node_count + 4));
    if (out == null) begin
      out = env.monitor.find_header(header, mark.sample_edge);
      if (out == null) begin
        check(1'b0, $sformatf(
              "%s: header %h sampled at edge %0d never returned", what, header, mark.sample_edge));
      end else begin
        check(1'b0, $sformatf(
              "%s: header %h sampled at edge %0d returned after %0d cycles",
              what,
              header,
              mark.sample_edge,
              out.header_edge - mark.sample_edge
              ));
      end
      return null;
    end
    check(1'b1, "status latency");
    check(out.words.size() == int'(packet.length) + 2, $sformatf(
          "%s: returned %0d words, expected %0d", what, out.words.size(), packet.length + 2));
    return out;
  endfunction

  function enf_words_t packet_words(input enf_packet packet);
    enf_tp_cycle_t cycles[$];
    enf_words_t words;
    packet.encode(cycles);
    foreach (cycles[i]) if (cycles[i].valid) words.push_back(cycles[i].data);
    return words;
  endfunction

  // a returned packet that no node may change
  function void check_unchanged(input enf_out_packet out, input enf_packet packet,
                                input string what);
    enf_words_t  sent = packet_words(packet);
    int unsigned differences = 0;
    if (out == null) return;
    if (out.words.size() != sent.size()) begin
      check(1'b0, $sformatf("%s: returned %0d words, sent %0d", what, out.words.size(), sent.size()
            ));
      return;
    end
    foreach (sent[i]) if (out.words[i] != sent[i]) differences++;
    check(differences == 0, $sformatf(
          "%s: %0d returned words differ from the sent ones", what, differences));
  endfunction

  // words 1..16 of a returned status page
  function enf_word_t page_word(input enf_out_packet out, input int unsigned index);
    if (out == null || out.words.size() < index + 2) return 'x;
    return out.words[index+1];
  endfunction

  // status word layout as the specification gives it
  function enf_word_t status_word(input int unsigned node, input bit results_lost,
                                  input bit config_valid, input bit config_error);
    enf_node_status_t word;
    word = '0;
    word.marker = StatusMarker;
    word.node_id = NodeIdWidth'(node);
    word.available = 1'b1;
    word.results_lost = results_lost;
    word.config_valid = config_valid;
    word.config_error = config_error;
    return word;
  endfunction

  // The scan and MBIST flags (bits 8 and 21:11) follow the scan model, which the scoreboard
  // checks, so tests that send scan traffic compare the other bits of a status word.
  function bit status_is(input enf_word_t seen, input enf_word_t expected);
    enf_word_t scan_flags = 32'h003F_F900;
    return (seen & ~scan_flags) == (expected & ~scan_flags);
  endfunction

  function enf_word_t unavailable_word(input int unsigned node, input bit results_lost);
    enf_word_t word;
    word = '0;
    word[31:24] = UnavailableMarker;
    word[5:0] = NodeIdWidth'(node);
    word[7] = results_lost;
    return word;
  endfunction

  // Builds without compare refuse compare mode, so they use load mode, which leaves the ring
  // words unchanged as compare mode does.
  function enf_cfg_t legal_cfg(input logic [GroupCount-1:0] groups);
    enf_cfg_t cfg;
    int unsigned width = random_range(1, 8);
    cfg = '0;
    cfg.slice.mode = env.enable_compare ? SCAN_COMPARE : SCAN_LOAD;
    cfg.slice.width = FieldWidthWidth'(width);
    cfg.slice.stim_offset = 5'(random_range(0, 8 - width));
    cfg.slice.exp_offset = 5'(8 + random_range(0, 8 - width));
    cfg.slice.mask_offset = 5'(16 + random_range(0, 8 - width));
    cfg.slice.ret_offset = 5'(24 + random_range(0, 8 - width));
    cfg.chain.chain_length = ShiftWidth'(random_range(1, 2000));
    cfg.chain.chain_count = 7'(random_range(1, width * 4));
    cfg.chain.div = DivWidth'(4);
    cfg.capture.se_settle = 8'(random_range(0, 20));
    cfg.capture.pulse_count = 3'(random_range(1, 4));
    cfg.capture.pulse_spacing = 5'(random_range(1, 31));
    cfg.capture.groups = groups;
    return cfg;
  endfunction
endclass
