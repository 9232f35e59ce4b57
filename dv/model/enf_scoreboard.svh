class enf_scoreboard;
  enf_ref_model model;
  int unsigned node_count;

  longint unsigned cycles_compared;
  longint unsigned words_matched;
  int unsigned packets_checked;
  int unsigned packets_dropped;
  int unsigned mismatch_words;
  int unsigned mismatch_packets;
  int unsigned missed_words;
  int unsigned print_limit;
  bit print_verdict;
  longint last_cycle;

  bit packet_failed[longint];
  int group_count[string];
  int attribute_count[string];
  string attribute_order[$];

  function new(input enf_ref_model model);
    this.model = model;
    node_count = model.node_count;
    cycles_compared = 0;
    words_matched = 0;
    packets_checked = 0;
    packets_dropped = 0;
    mismatch_words = 0;
    mismatch_packets = 0;
    missed_words = 0;
    print_limit = 20;
    print_verdict = 1'b1;
    last_cycle = -1;
  endfunction

  function void begin_case(input int case_id, input string name);
    model.ctx.mark_case(model.input_end(), case_id, name);
  endfunction

  function string word_text(input bit valid, input logic [WordWidth-1:0] data);
    return valid ? $sformatf("%08h", data) : "idle";
  endfunction

  function string owner_text(input int owner);
    if (owner >= 0) return $sformatf("node %0d", owner);
    if (owner == OwnerHead) return "head";
    return "-";
  endfunction

  function string index_text(input enf_expect_t entry);
    case (entry.kind)
      KIND_HEADER: return "header";
      KIND_PAYLOAD: return $sformatf("payload %0d", entry.index);
      KIND_TRAILER: return "trailer";
      default: return "idle slot";
    endcase
  endfunction

  // the node whose state the word reads, else the destination
  function int focus_node(input enf_expect_t entry, input enf_packet_record record);
    if (entry.owner >= 0 || entry.owner == OwnerHead) return entry.owner;
    if (record != null && record.header[27:26] == DEST_CONTROLLER) return OwnerHead;
    if (record == null || record.header[27:26] != DEST_UNICAST) return OwnerNone;
    if (record.error == ERR_OPCODE || record.error == ERR_DEST) return OwnerNone;
    return int'(record.header[25:20]);
  endfunction

  function void count_attribute(input string key);
    if (!attribute_count.exists(key)) begin
      attribute_count[key] = 0;
      attribute_order.push_back(key);
    end
    attribute_count[key]++;
  endfunction

  // state changes before the packet, and power or enable events until it has left the ring
  function void print_setup(input longint cutoff, input longint event_cutoff, input int focus);
    int shown;
    int first;
    bit relevant[$];
    longint last_reset;
    shown = 0;
    last_reset = -1;
    foreach (model.ctx.setup[i]) begin
      if (model.ctx.setup[i].text == "core reset" && model.ctx.setup[i].cycle < cutoff) begin
        last_reset = model.ctx.setup[i].cycle;
      end
    end
    foreach (model.ctx.setup[i]) begin
      enf_setup_entry entry = model.ctx.setup[i];
      bit use_it;
      if (entry.cycle < last_reset || entry.cycle >= (entry.node_event ? event_cutoff : cutoff)) begin
        relevant.push_back(1'b0);
        continue;
      end
      if (focus >= 0) use_it = entry.nodes[focus] || entry.text == "core reset";
      else if (focus == OwnerHead) use_it = entry.head;
      else use_it = 1'b1;
      relevant.push_back(use_it);
      if (use_it) shown++;
    end
    first = 0;
    if (shown > 16) begin
      int skip = shown - 16;
      $display("    (%0d earlier setup steps left out)", skip);
      foreach (relevant[i]) begin
        if (relevant[i] && skip > 0) begin
          relevant[i] = 1'b0;
          skip--;
        end
      end
    end
    foreach (relevant[i]) begin
      if (relevant[i]) begin
        $display("    cycle %0d: %s", model.ctx.setup[i].cycle, model.ctx.setup[i].text);
      end
    end
    if (shown == 0) $display("    (none after reset)");
  endfunction

  function void report(input longint cycle, input bit valid, input logic [WordWidth-1:0] data,
                       input enf_expect_t entries[$]);
    enf_expect_t entry;
    enf_packet_record record;
    logic [WordWidth-1:0] words[$];
    string key;
    string opcode;
    string mode;
    string error;
    string node;
    string alternatives;
    int focus;
    entry  = entries[0];
    record = (entry.packet >= 0) ? model.record(entry.packet) : null;
    mismatch_words++;

    if (record != null) begin
      opcode = opcode_name(record.header[31:28]);
      mode   = mode_name(record.header[27:26]);
      error  = error_name(record.error);
    end else begin
      opcode = "-";
      mode   = "-";
      error  = "-";
    end
    focus = focus_node(entry, record);
    node = owner_text(focus);

    alternatives = "";
    for (int i = 1; i < entries.size(); i++) begin
      bit repeated = 1'b0;
      for (int j = 0; j < i; j++) begin
        if (entries[j].valid == entries[i].valid &&
            (!entries[i].valid || entries[j].data == entries[i].data)) begin
          repeated = 1'b1;
        end
      end
      if (!repeated) begin
        alternatives = {alternatives, " or ", word_text(entries[i].valid, entries[i].data)};
      end
    end

    if (packet_failed.exists(entry.packet) && entry.packet >= 0) begin
      if (mismatch_words <= 4 * print_limit) begin
        $display("  mismatch cycle=%0d packet@%0d %s (%s): expected %s%s seen %s", cycle,
                 entry.packet, index_text(entry), owner_text(entry.owner), word_text(
                 entry.valid, entry.data), alternatives, word_text(valid, data));
      end
      return;
    end
    packet_failed[entry.packet] = 1'b1;
    mismatch_packets++;

    key = $sformatf("%-8s %-10s %-12s %s", opcode, mode, error, node);
    if (!group_count.exists(key)) group_count[key] = 0;
    group_count[key]++;
    count_attribute({"opcode ", opcode});
    count_attribute({"mode ", mode});
    count_attribute({"error ", error});
    count_attribute({"node ", node});

    // the first failure of every attribute group is shown in full
    if (mismatch_packets > print_limit && group_count[key] > 1) return;
    $display("MISMATCH %0d at output cycle %0d", mismatch_packets, cycle);
    if (record == null) begin
      $display("  no packet was in this slot (input cycle %0d)", cycle - model.latency());
    end else begin
      $display("  case %0d %s", record.case_id, record.case_name);
      $display("  packet sent at cycle %0d: %s %s dest=%0d ret=%0d len=%0d hdr=%08h error=%s",
               record.header_cycle, opcode, mode, record.header[25:20], record.header[19],
               record.header[15:0], record.header, error);
      model.sent_words(record.header_cycle, words);
      for (int i = 0; i < words.size() && i < 24; i += 8) begin
        string line = "   ";
        for (int j = i; j < i + 8 && j < words.size(); j++)
        line = {line, $sformatf(" %08h", words[j])};
        $display("  %s", line);
      end
      if (words.size() > 24) $display("    ... %0d words in all", words.size());
    end
    $display("  %s (%s): expected %s%s seen %s", index_text(entry), owner_text(entry.owner),
             word_text(entry.valid, entry.data), alternatives, word_text(valid, data));
    if (entry.valid && valid) $display("  differing bits %08h", entry.data ^ data);
    $display("  setup before it (%s):", (focus == OwnerNone) ? "all" : owner_text(focus));
    if (record != null) begin
      print_setup(record.header_cycle, record.last_cycle + model.latency(), focus);
    end else begin
      print_setup(cycle - model.latency(), cycle, focus);
    end
  endfunction

  function void observe(input longint cycle, input bit valid, input logic [WordWidth-1:0] data);
    enf_expect_t entries[$];
    enf_expect_t missed[$];
    bit keep[$];
    bit any;
    int first;
    model.advance_to(cycle);
    model.take_expected(cycle, entries, missed);
    foreach (missed[i]) begin
      missed_words++;
      if (missed_words <= print_limit) begin
        $display("NOT OBSERVED output cycle %0d packet@%0d %s expected %08h", missed[i].cycle,
                 missed[i].packet, index_text(missed[i]), missed[i].data);
      end
    end
    cycles_compared++;
    last_cycle = cycle;

    any = 1'b0;
    first = -1;
    foreach (entries[i]) begin
      bit match = entries[i].valid == valid &&
          (!valid || ((entries[i].data ^ data) & entries[i].care) == '0);
      keep.push_back(match);
      if (match && !any) first = i;
      any |= match;
    end
    if (!any) begin
      report(cycle, valid, data, entries);
      return;
    end
    model.keep_worlds(keep);
    if (valid) words_matched++;
    if (entries[first].kind == KIND_TRAILER && entries[first].packet >= 0 && !packet_failed.exists(
            entries[first].packet
        )) begin
      if (entries[first].valid) packets_checked++;
      else packets_dropped++;
    end
  endfunction

  function bit final_report();
    enf_expect_t left[$];
    int unsigned never_seen;
    bit passed;
    model.drain();
    never_seen = model.pending_valid(left);
    foreach (left[i]) begin
      if (i < int'(print_limit)) begin
        $display("NOT OBSERVED cutoff the end: output cycle %0d packet@%0d %s expected %08h",
                 left[i].cycle, left[i].packet, index_text(left[i]), left[i].data);
      end
    end

    $display(
        "scoreboard: %0d cycles compared, %0d words matched, %0d returned packets checked, %0d dropped packets checked",
        cycles_compared, words_matched, packets_checked, packets_dropped);
    $display("scoreboard: %0d mismatching words in %0d packets, %0d words never observed",
             mismatch_words, mismatch_packets, missed_words + never_seen);
    if (mismatch_packets != 0) begin
      $display("failures by opcode, mode, error and node:");
      $display("  %-8s %-10s %-12s %-8s %s", "opcode", "mode", "error", "node", "packets");
      foreach (group_count[key]) $display("  %s  %0d", key, group_count[key]);
      $display("failures by attribute:");
      foreach (attribute_order[i]) begin
        $display("  %-24s %0d", attribute_order[i], attribute_count[attribute_order[i]]);
      end
    end

    if (model.late_writes != 0) begin
      $display("scoreboard: %0d node-window writes reached the model after their cycle",
               model.late_writes);
    end
    if (model.port_mismatches != 0) begin
      $display("scoreboard: %0d port decisions differ from the model", model.port_mismatches);
    end
    passed = mismatch_words == 0 && missed_words == 0 && never_seen == 0 &&
        packets_checked != 0 && model.world_overflows == 0 && model.late_writes == 0 &&
        model.port_mismatches == 0;
    if (!print_verdict) begin
      $display("scoreboard verdict: %s", passed ? "pass" : "fail");
    end else if (passed) begin
      $display("TEST PASSED");
    end else if (packets_checked == 0 && mismatch_words == 0) begin
      $display("TEST FAILED: no returned packet was checked");
    end else begin
      $display("TEST FAILED: %0d mismatching words, %0d not observed, %0d model overflows",
               mismatch_words, missed_words + never_seen, model.world_overflows);
    end
    return passed;
  endfunction
endclass
