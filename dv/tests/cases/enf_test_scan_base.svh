// nodes that share one configuration and one set of fields, with the tester's own view of
// their chains (a good machine)
class enf_scan_slice;
  string name;
  int nodes[$];
  enf_chain_kind_e kind;
  int mode;
  int width;
  int stim_offset;
  int expect_offset;
  int mask_offset;
  int return_offset;
  int chain_count;
  int chain_length;
  int div;
  int settle;
  int pulses;
  int spacing;
  logic [GroupCount-1:0] groups;

  enf_scan_context tester_ctx;
  enf_scan_chain tester;
  enf_core_patterns patterns;

  // vectors of the pattern being sent, by shift, bit j for vector bit j
  logic [511:0] stimulus[$];
  logic [511:0] expect_bits[$];
  logic [511:0] mask_bits[$];
  bit unload_known;
  int loaded_entry;
  int unloaded_entry;

  function new(input string name, input enf_chain_kind_e kind, input int mode, input int width,
               input int div, input int chain_count, input int chain_length);
    this.name = name;
    this.kind = kind;
    this.mode = mode;
    this.width = width;
    this.div = div;
    this.chain_count = chain_count;
    this.chain_length = chain_length;
    stim_offset = 0;
    expect_offset = 0;
    mask_offset = 0;
    return_offset = 0;
    settle = 3;
    pulses = 1;
    spacing = 2;
    groups = '0;
    loaded_entry = -1;
    unloaded_entry = -1;
    tester_ctx = new(1);
    tester_ctx.set_chain(0, kind, chain_length, 1'b0);
    tester = new();
    tester.restart(tester_ctx, 0);
    if (kind != CHAIN_BUFFER) patterns = tester_ctx.patterns(kind);
  endfunction

  function void place(input int stim, input int expect_at, input int mask, input int ret);
    stim_offset   = stim;
    expect_offset = expect_at;
    mask_offset   = mask;
    return_offset = ret;
  endfunction

  function void capture_setup(input int settle, input int pulses, input int spacing);
    this.settle  = settle;
    this.pulses  = pulses;
    this.spacing = spacing;
  endfunction

  function enf_cfg_t cfg();
    enf_cfg_t value;
    value = '0;
    value.slice.mode = enf_scan_mode_e'(mode);
    value.slice.width = FieldWidthWidth'(width);
    value.slice.stim_offset = FieldOffsetWidth'(stim_offset);
    value.slice.exp_offset = FieldOffsetWidth'(expect_offset);
    value.slice.mask_offset = FieldOffsetWidth'(mask_offset);
    value.slice.ret_offset = FieldOffsetWidth'(return_offset);
    value.chain.chain_length = ShiftWidth'(chain_length);
    value.chain.chain_count = 7'(chain_count);
    value.chain.div = DivWidth'(div);
    value.capture.se_settle = 8'(settle);
    value.capture.pulse_count = 3'(pulses);
    value.capture.pulse_spacing = 5'(spacing);
    value.capture.groups = groups;
    return value;
  endfunction

  function int return_lag();
    return (8 + div - 1) / div;
  endfunction

  // shortest CAPTURE trailer to STREAM header distance that never overruns
  function int capture_gap();
    return 3 * settle + (pulses - 1) * spacing;
  endfunction

  function logic [511:0] random_vector();
    logic [511:0] value = '0;
    for (int i = 0; i < (div * width + 31) / 32; i++) value[i*32+:32] = random_word();
    return value;
  endfunction

  function logic [63:0] chain_bits();
    return chain_mask_of(chain_count);
  endfunction

  // vectors for one pattern: expected data of the pattern in the chains, stimulus of the next
  function void begin_pattern(input bit load_valid, input bit unload_valid, input int entry);
    stimulus.delete();
    expect_bits.delete();
    mask_bits.delete();
    unloaded_entry = unload_valid ? loaded_entry : -1;
    unload_known   = 1'b1;
    for (int q = 0; q < chain_length; q++) begin
      int here = (tester.head + q) % tester.length;
      logic [511:0] stim = random_vector();
      logic [511:0] expect_value = random_vector();
      logic [511:0] mask_value = random_vector();
      if (unload_valid) begin
        expect_value[63:0] = (expect_value[63:0] & ~chain_bits()) | (tester.value[here] & chain_bits());
        mask_value[63:0] = (mask_value[63:0] & ~chain_bits()) | (tester.known[here] & chain_bits());
        if ((tester.known[here] & chain_bits()) != chain_bits()) unload_known = 1'b0;
      end else begin
        mask_value[63:0] = mask_value[63:0] & ~chain_bits();
      end
      if (kind != CHAIN_BUFFER && load_valid) begin
        stim[63:0] = (stim[63:0] & ~chain_bits()) | (patterns.loads[entry][q] & chain_bits());
      end
      stimulus.push_back(stim);
      expect_bits.push_back(expect_value);
      mask_bits.push_back(mask_value);
    end
    if (load_valid) begin
      foreach (stimulus[q]) tester.shift(stimulus[q][63:0] & chain_bits());
      loaded_entry = entry;
    end
  endfunction

  function void capture();
    tester.capture(tester_ctx, pulses);
  endfunction

  function void flip_expect(input int shift, input logic [63:0] chains);
    expect_bits[shift][63:0] ^= chains & chain_bits();
  endfunction

  function void clear_mask(input int shift, input logic [63:0] chains);
    mask_bits[shift][63:0] &= ~chains;
  endfunction

  function void clear_all_masks();
    foreach (mask_bits[q]) mask_bits[q][63:0] &= ~chain_bits();
  endfunction

  function logic [63:0] mask_at(input int shift);
    return mask_bits[shift][63:0] & chain_bits();
  endfunction

  // word p of shift s, with this slice's fields placed over the filler
  function logic [WordWidth-1:0] place_fields(input logic [WordWidth-1:0] word, input int shift,
                                              input int position);
    logic [WordWidth-1:0] field_mask = (32'd1 << width) - 1;
    logic [511:0] stim = (shift < chain_length) ? stimulus[shift] : random_vector();
    word = (word & ~(field_mask << stim_offset)) |
        ((32'(stim >> (position * width)) & field_mask) << stim_offset);
    if (mode == SCAN_COMPARE) begin
      logic [511:0] expect_value = (shift < chain_length) ? expect_bits[shift] : random_vector();
      logic [511:0] mask_value = (shift < chain_length) ? mask_bits[shift] : '0;
      word = (word & ~(field_mask << expect_offset)) |
          ((32'(expect_value >> (position * width)) & field_mask) << expect_offset);
      word = (word & ~(field_mask << mask_offset)) |
          ((32'(mask_value >> (position * width)) & field_mask) << mask_offset);
    end
    return word;
  endfunction
endclass

typedef struct {
  int shift;
  int chain;
} enf_scan_fail_t;

// cycles in a row in which scan_en or cg_en of a node differed from the model
typedef struct {
  longint first;
  longint last;
  bit     seen;
} enf_scan_level_run_t;

// what one node has seen of the scan checker so far
class enf_scan_watch;
  longint next_number;
endclass

virtual class enf_test_scan_base extends enf_test;
  enf_scan_slice slices[$];
  enf_scan_watch watches[];
  int unsigned interface_errors;
  longint unsigned shifts_matched;
  longint unsigned captures_matched;
  bit check_levels;
  int unsigned level_errors;
  int unsigned level_runs;
  longint unsigned levels_checked;
  enf_scan_level_run_t level_runs_open[MaxNodeCount][2];
  int unsigned check_period;
  bit horizon_free;
  longint payload_words;
  enf_packet last_stream;

  // returned pages, by node and page
  enf_packet page_packets[int][int];
  enf_tp_mark page_marks[int][int];
  enf_packet summary_packet;
  enf_tp_mark summary_mark;

  function new(input string name, input enf_env env);
    super.new(name, env);
    watches = new[env.node_count];
    foreach (watches[k]) watches[k] = new();
    check_period = 1;
    foreach (level_runs_open[k, signal]) level_runs_open[k][signal].first = -1;
  endfunction

  // chain models and scan interface recording
  function void use_chain(input int node, input enf_chain_kind_e kind, input int length,
                          input bit fault = 1'b0);
    enf_chain_pkg::chain_kind[node]   = int'(kind);
    enf_chain_pkg::chain_length[node] = length;
    enf_chain_pkg::chain_generation[node]++;
    env.model.ctx.scan.set_chain(node, kind, length, fault);
  endfunction

  function void enable_fault();
    enf_core_patterns table_ = env.model.ctx.scan.patterns(CHAIN_TILE_CORE);
    check(
        table_ != null && table_.fault_net == enf_chain_pkg::TileFaultNet &&
          table_.fault_value == enf_chain_pkg::TileFaultValue,
        $sformatf(
        "tile core pattern file names fault %s stuck-at-%0d, the chain model forces %s to %0d",
        table_ == null ? "?" : table_.fault_net,
        table_ == null ? -1 : table_.fault_value,
        enf_chain_pkg::TileFaultNet,
        enf_chain_pkg::TileFaultValue
        ));
    enf_chain_pkg::tile_fault_enable = 1'b1;
  endfunction

  function enf_scan_slice add_slice(input string name, input enf_chain_kind_e kind, input int mode,
                                    input int width, input int div, input int chain_count,
                                    input int chain_length, input int nodes[$]);
    enf_scan_slice slice = new(name, kind, mode, width, div, chain_count, chain_length);
    slice.nodes = nodes;
    slices.push_back(slice);
    return slice;
  endfunction

  // placement of the chain models on this ring
  function void tile_core_nodes(ref int nodes[$]);
    nodes.delete();
    for (int node = 0; node < enf_chain_pkg::tile_core_count(env.node_count); node++) begin
      nodes.push_back(node);
    end
  endfunction

  function int first_part_core();
    return enf_chain_pkg::first_part_core(env.node_count);
  endfunction

  function int first_buffer_node();
    return enf_chain_pkg::first_buffer_node(env.node_count);
  endfunction

  function int faulty_tile();
    return enf_chain_pkg::fault_tile_node(env.node_count);
  endfunction

  function bit is_fault_node(input int node);
    return enf_chain_pkg::tile_fault_enable && node == faulty_tile();
  endfunction

  // every node of the slices gets its chain model and its configuration, one packet each
  function void configure(input enf_scan_slice chosen[$]);
    foreach (chosen[i]) begin
      foreach (chosen[i].nodes[j]) begin
        int node = chosen[i].nodes[j];
        use_chain(node, chosen[i].kind, chosen[i].chain_length,
                  chosen[i].kind == CHAIN_TILE_CORE && is_fault_node(node));
        void'(env.send(env.cfg_packet(DEST_UNICAST, node, 1'b0, chosen[i].cfg()), 0));
      end
    end
    env.driver.push_idle(4);
  endfunction

  // packets
  function logic [WordWidth-1:0] prefix_word(input int load_index, input int unload_index,
                                             input bit first, input bit last, input bit load_valid,
                                             input bit unload_valid);
    enf_stream_prefix_t prefix;
    prefix = '0;
    prefix.load_index = PatternIdWidth'(load_index);
    prefix.unload_index = PatternIdWidth'(unload_index);
    prefix.first_segment = first;
    prefix.last_segment = last;
    prefix.load_valid = load_valid;
    prefix.unload_valid = unload_valid;
    return prefix;
  endfunction

  function int pattern_shifts(input enf_scan_slice chosen[$]);
    int shifts = 0;
    foreach (chosen[i]) begin
      int needed = chosen[i].chain_length;
      if (chosen[i].mode == SCAN_RETURN) needed += chosen[i].return_lag();
      if (needed > shifts) shifts = needed;
    end
    return shifts;
  endfunction

  function void begin_pattern(input enf_scan_slice chosen[$], input bit load_valid,
                              input bit unload_valid, input int entry);
    foreach (chosen[i]) begin
      int slice_entry = entry;
      if (chosen[i].kind != CHAIN_BUFFER) slice_entry = entry % chosen[i].patterns.count;
      chosen[i].begin_pattern(load_valid, unload_valid, slice_entry);
    end
  endfunction

  function enf_packet stream_segment(
      input enf_scan_slice chosen[$], input enf_dest_mode_e mode, input int dest, input bit ret,
      input int load_index, input int unload_index, input bit first, input bit last,
      input bit load_valid, input bit unload_valid, input int first_shift, input int shift_count);
    enf_words_t payload;
    enf_stream_segment_t segment;
    int div = chosen[0].div;
    segment = '0;
    segment.start_shift = ShiftWidth'(first_shift);
    payload.push_back(prefix_word(load_index, unload_index, first, last, load_valid, unload_valid));
    payload.push_back(segment);
    for (int shift = first_shift; shift < first_shift + shift_count; shift++) begin
      for (int position = 0; position < div; position++) begin
        logic [WordWidth-1:0] word = random_word();
        foreach (chosen[i]) word = chosen[i].place_fields(word, shift, position);
        payload.push_back(word);
        payload_words++;
      end
    end
    return env.make_packet(OP_STREAM, mode, dest, ret, payload);
  endfunction

  function enf_packet capture_packet(input enf_dest_mode_e mode, input int dest);
    enf_words_t payload;
    return env.make_packet(OP_CAPTURE, mode, dest, 1'b0, payload);
  endfunction

  function int capture_gap(input enf_scan_slice chosen[$]);
    int gap = 0;
    foreach (chosen[i]) if (chosen[i].capture_gap() > gap) gap = chosen[i].capture_gap();
    return gap;
  endfunction

  function void capture_all(input enf_scan_slice chosen[$], input enf_dest_mode_e mode,
                            input int dest, input int extra_gap = 4);
    void'(env.send(capture_packet(mode, dest), 0));
    foreach (chosen[i]) chosen[i].capture();
    env.driver.push_idle(capture_gap(chosen) + extra_gap);
  endfunction

  // one whole pattern: vectors first, so that a test can change them, then the packets
  function void prepare(input enf_scan_slice chosen[$], input int index, input bit load_valid,
                        input bit unload_valid);
    begin_pattern(chosen, load_valid, unload_valid, index);
  endfunction

  function enf_packet pattern_packet(input enf_scan_slice chosen[$], input enf_dest_mode_e mode,
                                     input int dest, input int index, input bit load_valid,
                                     input bit unload_valid, input bit ret = 1'b0);
    return stream_segment(
        chosen,
        mode,
        dest,
        ret,
        index,
        index - 1,
        1'b1,
        1'b1,
        load_valid,
        unload_valid,
        0,
        pattern_shifts(
            chosen)
    );
  endfunction

  function enf_tp_mark send_pattern(input enf_scan_slice chosen[$], input enf_dest_mode_e mode,
                                    input int dest, input int index, input bit load_valid,
                                    input bit unload_valid, input bit ret = 1'b0);
    enf_tp_mark mark;
    last_stream = pattern_packet(chosen, mode, dest, index, load_valid, unload_valid, ret);
    mark = env.send(last_stream, 0);
    if (load_valid) capture_all(chosen, mode, dest);
    else env.driver.push_idle(4);
    return mark;
  endfunction

  // status of the nodes concerned, after the results have settled
  function void request_pages(input int nodes[$], input int pages[$]);
    foreach (nodes[i]) begin
      foreach (pages[j]) begin
        enf_packet packet = env.status_packet(DEST_UNICAST, nodes[i], pages[j], 1'b0);
        page_packets[nodes[i]][pages[j]] = packet;
        page_marks[nodes[i]][pages[j]]   = env.send(packet, 0);
      end
    end
    summary_packet = env.status_packet(DEST_BROADCAST, 0, 0, 1'b0);
    summary_mark   = env.send(summary_packet, 0);
  endfunction

  task read_state(input int nodes[$], input string what);
    int pages[$] = '{0, 1, 2, 3};
    env.driver.push_idle(ResultSettleCycles + 8);
    request_pages(nodes, pages);
    env.settle();
    check_interface(1'b0);
    note($sformatf("%s: pages 0 to 3 of %0d nodes read", what, nodes.size()));
  endtask

  function logic [WordWidth-1:0] page(input int node, input int page_number, input int index);
    enf_out_packet out;
    if (!page_packets.exists(node) || !page_packets[node].exists(page_number)) return 'x;
    out = returned(
        page_marks[node][page_number],
        page_packets[node][page_number],
        $sformatf(
            "node %0d page %0d", node, page_number)
    );
    return page_word(out, index);
  endfunction

  function logic [WordWidth-1:0] summary(input int node);
    return page_word(returned(summary_mark, summary_packet, "summary"), node + 1);
  endfunction

  // checks of the test's own, from what it sent and from the pattern files
  function void check_fails(input int node, input int pattern_index, input enf_scan_fail_t fails[$],
                            input int first_entry, input bit invalid, input string what);
    for (int i = 0; i < fails.size(); i++) begin
      int entry = first_entry + i;
      logic [WordWidth-1:0] first_word;
      logic [WordWidth-1:0] second_word;
      if (entry >= ScanLogDepth) break;
      first_word  = page(node, 2 + entry / 8, 2 * (entry % 8) + 1);
      second_word = page(node, 2 + entry / 8, 2 * (entry % 8) + 2);
      check(
          first_word[15:0] == 16'(fails[i].shift) && first_word[21:16] == 6'(fails[i].chain) &&
            first_word[22] == invalid && first_word[23] == 1'b1 &&
            second_word[11:0] == 12'(pattern_index),
          $sformatf(
          "%s: node %0d log entry %0d is %h %h, expected pattern %0d chain %0d shift %0d%s",
          what,
          node,
          entry,
          first_word,
          second_word,
          pattern_index,
          fails[i].chain,
          fails[i].shift,
          invalid ? " invalid" : ""
          ));
    end
  endfunction

  // the fail log a node should hold, in order, built by the test from what it sent
  enf_scan_fail_t log_fails[$];
  int log_patterns[$];
  bit log_invalid[$];

  function void expect_log(input enf_scan_fail_t fails[$], input int pattern_index,
                           input bit invalid);
    foreach (fails[i]) begin
      log_fails.push_back(fails[i]);
      log_patterns.push_back(pattern_index);
      log_invalid.push_back(invalid);
    end
  endfunction

  function void check_expected_log(input int node, input string what);
    logic [63:0] sticky = '0;
    int total = log_fails.size();
    foreach (log_fails[i]) begin
      enf_scan_fail_t one[$];
      one.push_back(log_fails[i]);
      check_fails(node, log_patterns[i], one, i, log_invalid[i], what);
      if (!log_invalid[i]) sticky[log_fails[i].chain] = 1'b1;
    end
    check_log_count(
        node, total > ScanLogDepth ? ScanLogDepth : total,
        total > ScanLogDepth ? ((total - ScanLogDepth > 255) ? 255 : total - ScanLogDepth) : 0,
        what);
    check_sticky(node, sticky, what);
  endfunction

  function void check_log_count(input int node, input int entries, input int overflow,
                                input string what);
    logic [WordWidth-1:0] word = page(node, 1, 3);
    check(word[4:0] == 5'(entries) && word[15:8] == 8'(overflow), $sformatf(
          "%s: node %0d log count word %h, expected %0d entries and %0d dropped",
          what,
          node,
          word,
          entries,
          overflow
          ));
  endfunction

  function void check_sticky(input int node, input logic [63:0] expected, input string what);
    logic [63:0] seen = {page(node, 1, 2), page(node, 1, 1)};
    check(seen == expected, $sformatf(
          "%s: node %0d sticky fails %h, expected %h", what, node, seen, expected));
  endfunction

  function void check_list(input int node, input bit unobserved, input int indices[$],
                           input string what);
    logic [WordWidth-1:0] counts = page(node, 1, 4);
    int count = unobserved ? counts[7:4] : counts[3:0];
    int expected_count = indices.size() > 15 ? 15 : indices.size();
    check(count == expected_count, $sformatf(
          "%s: node %0d %s count %0d, expected %0d",
          what,
          node,
          unobserved ? "unobserved" : "invalid",
          count,
          expected_count
          ));
    for (int i = 0; i < PatternListDepth; i++) begin
      logic [WordWidth-1:0] word = page(node, 1, (unobserved ? 9 : 5) + i / 2);
      logic [11:0] seen = (i % 2 == 0) ? word[11:0] : word[27:16];
      logic [11:0] expected = (i < indices.size()) ? 12'(indices[i]) : 12'h000;
      check(seen == expected, $sformatf(
            "%s: node %0d %s list entry %0d is %0d, expected %0d",
            what,
            node,
            unobserved ? "unobserved" : "invalid",
            i,
            seen,
            expected
            ));
    end
  endfunction

  function void check_held(input int node, input int index, input bit valid, input string what);
    logic [WordWidth-1:0] word = page(node, 0, 5);
    check(word == {19'd0, valid, 12'(index)}, $sformatf(
          "%s: node %0d held pattern word %h, expected index %0d valid %0b",
          what,
          node,
          word,
          index,
          valid
          ));
  endfunction

  function void check_status_bits(input int node, input logic [WordWidth-1:0] bits,
                                  input logic [WordWidth-1:0] care, input string what);
    logic [WordWidth-1:0] word = page(node, 0, 1);
    check((word & care) == (bits & care), $sformatf(
          "%s: node %0d status word %h, expected %h under %h", what, node, word, bits, care));
  endfunction

  // the returned bits of one node against the test core's responses, as the tester reads them
  function void check_returned(input enf_out_packet out, input enf_scan_slice slice, input int node,
                               input int entry, input bit faulty, input string what);
    enf_core_patterns table_ = slice.patterns;
    int lag = slice.return_lag();
    int differences = 0;
    if (out == null) return;
    for (int shift = 0; shift < slice.chain_length; shift++) begin
      logic [63:0] unload = '0;
      logic [63:0] response = faulty ? table_.faulty[entry][slice.pulses-1][shift] :
          table_.good[entry][slice.pulses-1][shift];
      for (int position = 0; position < slice.div; position++) begin
        logic [WordWidth-1:0] word = out.words[1+2+(shift+lag)*slice.div+position];
        for (int b = 0; b < slice.width; b++) begin
          if (position * slice.width + b < 64) begin
            unload[position*slice.width+b] = word[slice.return_offset+b];
          end
        end
      end
      if ((unload & slice.chain_bits()) != (response & slice.chain_bits())) differences++;
    end
    check(differences == 0, $sformatf(
          "%s: node %0d returned %0d shifts that differ from entry %0d",
          what,
          node,
          differences,
          entry
          ));
  endfunction

  // fails of the faulty tile core against the good response, in log order
  function void core_fails(input enf_scan_slice slice, input int entry, input logic [63:0] masks[$],
                           ref enf_scan_fail_t fails[$]);
    enf_core_patterns table_ = slice.patterns;
    fails.delete();
    for (int shift = 0; shift < table_.length; shift++) begin
      logic [63:0] differ = table_.good[entry][slice.pulses-1][shift] ^
          table_.faulty[entry][slice.pulses-1][shift];
      differ &= masks[shift];
      for (int chain = 0; chain < 64; chain++) begin
        if (differ[chain]) begin
          enf_scan_fail_t fail;
          fail.shift = shift;
          fail.chain = chain;
          fails.push_back(fail);
        end
      end
    end
  endfunction

  function void slice_masks(input enf_scan_slice slice, ref logic [63:0] masks[$]);
    masks.delete();
    for (int shift = 0; shift < slice.chain_length; shift++) masks.push_back(slice.mask_at(shift));
  endfunction

  // scan interface of every node against the model's order of shifts and captures
  function bit next_model_event(input int node, output enf_scan_event_t scan_event,
                                input int ahead = 0);
    enf_scan_node scan = env.model.worlds[0].scan[node];
    int skipped = 0;
    foreach (scan.events[i]) begin
      if (scan.events[i].number < watches[node].next_number) continue;
      // a shift is judged once the model has seen every word that could still cancel its pulse
      if (!horizon_free && scan.events[i].kind == SCAN_EVENT_SHIFT &&
          scan.events[i].latest + 4 >= env.model.next_cycle + node + 2) begin
        return 1'b0;
      end
      if (skipped == ahead) begin
        scan_event = scan.events[i];
        return 1'b1;
      end
      skipped++;
    end
    return 1'b0;
  endfunction

  function void interface_error(input int node, input string text);
    interface_errors++;
    check(1'b0, $sformatf("scan interface of node %0d: %s", node, text));
  endfunction

  function void consume_model_event(input int node);
    watches[node].next_number++;
    foreach (env.model.worlds[w]) begin
      enf_scan_node scan = env.model.worlds[w].scan[node];
      while (scan.events.size() != 0 && scan.events[0].number < watches[node].next_number) begin
        void'(scan.events.pop_front());
      end
    end
  endfunction

  function void drop_enables(input int node, input longint cutoff);
    while (enf_chain_pkg::seen[node].size() != 0 &&
           enf_chain_pkg::seen[node][0].kind == enf_chain_pkg::SEEN_ENABLE &&
           enf_chain_pkg::seen[node][0].cycle < cutoff) begin
      void'(enf_chain_pkg::seen[node].pop_front());
    end
  endfunction

  // first cycle of a partition reset by a power-off inside a capture sequence. A node takes the
  // trailer up to the cycle before its partition reset.
  function longint power_cut(input int node, input longint trailer, input longint rise);
    longint cut = 64'h7fff_ffff_ffff_ffff;
    foreach (env.model.ctx.node_events[node].ids[i]) begin
      enf_node_event_t node_event = env.model.ctx.events[env.model.ctx.node_events[node].ids[i]];
      longint reset_cycle = node_event.sampled + 1;
      if (node_event.is_power && !node_event.value && reset_cycle >= trailer &&
          reset_cycle <= rise && reset_cycle < cut) begin
        cut = reset_cycle;
      end
    end
    return cut;
  endfunction

  function bit check_capture(input int node, input enf_scan_event_t scan_event,
                             input bit final_pass);
    longint start = scan_event.start;
    longint last_pulse = start + scan_event.settle + (scan_event.pulses - 1) * scan_event.spacing;
    longint rise = last_pulse + scan_event.settle + 1;
    longint now = longint'(cycle_count);
    longint cut;
    int pulses_seen = 0;
    int pulses_due = 0;
    bit fell = 1'b0;
    bit rose = 1'b0;
    bit fall_due;
    bit rise_due;
    enf_scan_node scan = env.model.worlds[0].scan[node];
    if (!final_pass && now <= rise + 1) return 1'b0;

    // Wait until the model has taken every word that reaches the node by the rise. The model lags
    // the design, and a commit just before the rise is unknown to it until then.
    if (!final_pass && rise + 4 >= env.model.next_cycle + node + 2) return 1'b0;

    // a configuration that committed since the CAPTURE may hold scan_en low around the sequence
    fall_due = scan.config_on_at(start - 1);
    rise_due = scan.config_on_at(rise);

    // a power-off ends the sequence with the partition outputs low
    cut = power_cut(node, scan_event.trailer, rise);
    for (int i = 0; i < scan_event.pulses; i++) begin
      if (start + scan_event.settle + i * scan_event.spacing < cut) pulses_due++;
    end

    drop_enables(node, start);

    // With S of 0 the rise cycle is cycle X, where a shift may pulse already. Its record comes
    // ahead of the enable record of that cycle, so the two swap and the shift check takes it.
    if (scan_event.settle == 0) begin
      for (int i = 0; i + 1 < enf_chain_pkg::seen[node].size(); i++) begin
        enf_chain_pkg::enf_scan_seen_t first = enf_chain_pkg::seen[node][i];
        enf_chain_pkg::enf_scan_seen_t second = enf_chain_pkg::seen[node][i+1];
        if (first.cycle > rise) break;
        if (first.kind == enf_chain_pkg::SEEN_SHIFT && first.cycle == rise &&
            second.kind == enf_chain_pkg::SEEN_ENABLE && second.cycle == rise) begin
          enf_chain_pkg::seen[node][i]   = second;
          enf_chain_pkg::seen[node][i+1] = first;
          break;
        end
      end
    end

    while (enf_chain_pkg::seen[node].size() != 0 && (enf_chain_pkg::seen[node][0].cycle < rise ||
           (enf_chain_pkg::seen[node][0].cycle == rise && !(scan_event.settle == 0 &&
           enf_chain_pkg::seen[node][0].kind == enf_chain_pkg::SEEN_SHIFT)))) begin
      enf_chain_pkg::enf_scan_seen_t seen = enf_chain_pkg::seen[node].pop_front();
      case (seen.kind)
        enf_chain_pkg::SEEN_ENABLE: begin
          if (!seen.value && seen.cycle == start && !fell && start < cut && fall_due) fell = 1'b1;
          else if (seen.value && seen.cycle == rise && (fell || !fall_due) && rise < cut &&
                   rise_due)
            rose = 1'b1;
          else
            interface_error(node, $sformatf(
                            "scan_en %0b in cycle %0d inside the capture sequence starting in cycle %0d",
                            seen.value,
                            seen.cycle,
                            start
                            ));
        end
        enf_chain_pkg::SEEN_PULSE: begin
          if (seen.cycle != start + scan_event.settle + pulses_seen * scan_event.spacing ||
              pulses_seen >= pulses_due) begin
            interface_error(node, $sformatf(
                            "capture pulse in cycle %0d, expected pulse %0d in cycle %0d",
                            seen.cycle,
                            pulses_seen,
                            start + scan_event.settle + pulses_seen * scan_event.spacing
                            ));
          end
          pulses_seen++;
        end
        default: begin
          interface_error(node, $sformatf(
                          "shift pulse in cycle %0d inside the capture sequence starting in cycle %0d",
                          seen.cycle,
                          start
                          ));
        end
      endcase
    end
    if (fell != (start < cut && fall_due) || rose != (rise < cut && rise_due) ||
        pulses_seen != pulses_due) begin
      interface_error(node, $sformatf(
                      "capture from cycle %0d: scan_en fell %0b rose %0b in cycle %0d, %0d of %0d pulses%s",
                      start,
                      fell,
                      rose,
                      rise,
                      pulses_seen,
                      pulses_due,
                      cut <= rise ? $sformatf(
                          ", partition reset from cycle %0d", cut
                      ) : ""
                      ));
    end else begin
      captures_matched++;
    end
    return 1'b1;
  endfunction

  function bit check_shift(input int node, input enf_scan_event_t scan_event, input bit final_pass);
    enf_chain_pkg::enf_scan_seen_t seen;
    longint now = longint'(cycle_count);
    drop_enables(node, 64'h7fff_ffff_ffff_ffff);
    if (enf_chain_pkg::seen[node].size() == 0) begin
      if (!final_pass && now <= scan_event.latest + 2) return 1'b0;
      interface_error(
          node, $sformatf(
          "no shift pulse by cycle %0d for vector %h", scan_event.latest, scan_event.vector));
      return 1'b1;
    end
    seen = enf_chain_pkg::seen[node].pop_front();
    if (seen.kind != enf_chain_pkg::SEEN_SHIFT) begin
      interface_error(node, $sformatf("capture pulse in cycle %0d where a shift was due", seen.cycle
                      ));
    end else if (seen.vector != scan_event.vector) begin
      interface_error(node, $sformatf(
                      "shift in cycle %0d drove scan_si %h, expected %h",
                      seen.cycle,
                      seen.vector,
                      scan_event.vector
                      ));
    end else if (seen.cycle < scan_event.earliest || seen.cycle > scan_event.latest) begin
      interface_error(node, $sformatf(
                      "shift in cycle %0d, expected in cycles %0d to %0d",
                      seen.cycle,
                      scan_event.earliest,
                      scan_event.latest
                      ));
    end else begin
      shifts_matched++;
    end
    return 1'b1;
  endfunction

  function bit skip_shifts(input int node, input bit final_pass);
    enf_scan_event_t next_event;
    longint limit;
    if (!next_model_event(node, next_event, 1)) begin
      if (!final_pass) return 1'b0;
      limit = 64'h7fff_ffff_ffff_ffff;
    end else begin
      limit = (next_event.kind == SCAN_EVENT_CAPTURE) ? next_event.start : next_event.earliest;
    end
    while (enf_chain_pkg::seen[node].size() != 0 && enf_chain_pkg::seen[node][0].cycle < limit &&
           enf_chain_pkg::seen[node][0].kind != enf_chain_pkg::SEEN_PULSE) begin
      void'(enf_chain_pkg::seen[node].pop_front());
    end
    return 1'b1;
  endfunction

  function void check_interface(input bit final_pass);
    for (int node = 0; node < int'(env.node_count); node++) begin
      enf_scan_event_t scan_event;
      while (next_model_event(
          node, scan_event
      )) begin
        bit done;
        case (scan_event.kind)
          SCAN_EVENT_SHIFT: done = check_shift(node, scan_event, final_pass);
          SCAN_EVENT_CAPTURE: done = check_capture(node, scan_event, final_pass);
          default: done = skip_shifts(node, final_pass);
        endcase
        if (!done) break;
        consume_model_event(node);
      end
      if (final_pass) begin
        drop_enables(node, 64'h7fff_ffff_ffff_ffff);
        while (enf_chain_pkg::seen[node].size() != 0) begin
          enf_chain_pkg::enf_scan_seen_t seen = enf_chain_pkg::seen[node].pop_front();
          interface_error(node, $sformatf(
                          "%s pulse in cycle %0d that the model does not expect",
                          seen.kind == enf_chain_pkg::SEEN_SHIFT ? "shift" : "capture",
                          seen.cycle
                          ));
          drop_enables(node, 64'h7fff_ffff_ffff_ffff);
        end
      end
    end
  endfunction

  // scan_en and cg_en of every node in every cycle that the model has settled, with each run of
  // mismatching cycles reported once
  function void close_level_run(input int node, input int signal);
    enf_scan_level_run_t run = level_runs_open[node][signal];
    if (run.first < 0) return;
    level_runs++;
    interface_error(node, $sformatf(
                    "%s %0b in cycles %0d to %0d, expected %0b",
                    signal == 0 ? "scan_en" : "cg_en",
                    run.seen,
                    run.first,
                    run.last,
                    !run.seen
                    ));
    level_runs_open[node][signal].first = -1;
  endfunction

  function void check_node_levels(input int node, input bit final_pass);
    enf_scan_node scan = env.model.worlds[0].scan[node];
    while (enf_chain_pkg::levels[node].size() != 0) begin
      enf_chain_pkg::enf_scan_level_t level = enf_chain_pkg::levels[node][0];
      bit scan_enable;
      bit clock_enable;
      bit clock_known;
      bit bad[2];
      bit seen[2];
      if (!final_pass && level.cycle + 4 >= env.model.next_cycle + node + 2) break;
      void'(enf_chain_pkg::levels[node].pop_front());
      scan.levels_at(level.cycle, scan_enable, clock_enable, clock_known);
      levels_checked++;
      seen = '{level.scan_enable, level.clock_enable};
      bad  = '{level.scan_enable != scan_enable, clock_known && level.clock_enable != clock_enable};
      for (int signal = 0; signal < 2; signal++) begin
        enf_scan_level_run_t run = level_runs_open[node][signal];
        if (run.first >= 0 && (!bad[signal] || run.last + 1 != level.cycle ||
                               run.seen != seen[signal])) begin
          close_level_run(node, signal);
        end
        if (!bad[signal]) continue;
        level_errors++;
        if (level_runs_open[node][signal].first < 0) begin
          level_runs_open[node][signal].first = level.cycle;
          level_runs_open[node][signal].seen  = seen[signal];
        end
        level_runs_open[node][signal].last = level.cycle;
      end
    end
    if (final_pass) for (int signal = 0; signal < 2; signal++) close_level_run(node, signal);
  endfunction

  function void check_all_levels(input bit final_pass);
    for (int node = 0; node < int'(env.node_count); node++) check_node_levels(node, final_pass);
  endfunction

  task watch_interface();
    forever begin
      repeat (check_period) @(negedge env.vif.clk);
      #3;
      if (env.model.worlds.size() != 0) begin
        check_interface(1'b0);
        if (check_levels) check_all_levels(1'b0);
      end
    end
  endtask

  task start_scan();
    enf_chain_pkg::scan_recording  = 1'b1;
    enf_chain_pkg::level_recording = check_levels;
    fork
      watch_interface();
    join_none
  endtask

  // verdict of the scan part: model consistency and the interface checker
  task finish_scan();
    env.settle();
    horizon_free = 1'b1;
    check_interface(1'b1);
    if (check_levels) check_all_levels(1'b1);
    horizon_free = 1'b0;
    check(env.model.ctx.scan.model_errors == 0, $sformatf(
          "the scan model met %0d cases it cannot predict", env.model.ctx.scan.model_errors));
    check(shifts_matched != 0, "the scan checker matched no shift");
    if (check_levels) begin
      check(levels_checked != 0, "the level check compared no cycle");
      note($sformatf(
           "scan_en and cg_en: %0d node cycles compared, %0d mismatching in %0d runs",
           levels_checked,
           level_errors,
           level_runs
           ));
    end
    note($sformatf(
         "scan interface: %0d shifts and %0d captures matched, %0d errors",
         shifts_matched,
         captures_matched,
         interface_errors
         ));
  endtask
endclass
