package scan_host_model_pkg;
  import enf_pkg::*;

  localparam int unsigned Chains = 64;
  localparam int unsigned ReportLimit = 30;

  typedef bit [Chains-1:0] vector_t;

  int unsigned errors;
  longint unsigned checks;

  function automatic void fail(input string text);
    errors++;
    if (errors <= ReportLimit) $display("ERROR %0t %s", $time, text);
  endfunction

  function automatic void expect_equal(input logic [63:0] seen, input logic [63:0] expected,
                                       input string what);
    checks++;
    if (seen !== expected) fail($sformatf("%s: %h, expected %h", what, seen, expected));
  endfunction

  function automatic vector_t count_mask(input int unsigned count);
    vector_t mask = '0;
    for (int unsigned chain = 0; chain < Chains; chain++) mask[chain] = chain < count;
    return mask;
  endfunction

  function automatic int unsigned lag_of(input int unsigned div);
    return (8 + div - 1) / div;
  endfunction

  // captured response of the test core, the same for the chains and the generator's guess
  function automatic void respond(ref bit content[Chains][], input int unsigned length);
    bit result[Chains][];
    foreach (result[chain]) begin
      result[chain] = new[length];
      for (int unsigned position = 0; position < length; position++) begin
        result[chain][position] = content[chain][position] ^ content[(chain+1)%Chains][position] ^
            content[chain][(position+1)%length] ^ ((chain * 5 + position * 3) % 7 == 0);
      end
    end
    foreach (content[chain]) content[chain] = result[chain];
  endfunction

  // scan chains as indexed buffers, position 0 at the scan-out end
  class chain_model;
    int unsigned length;
    int unsigned pointer;
    bit content[Chains][];

    function new(input int unsigned chain_length);
      resize(chain_length);
    endfunction

    function void resize(input int unsigned chain_length);
      length  = chain_length == 0 ? 1 : chain_length;
      pointer = 0;
      foreach (content[chain]) begin
        content[chain] = new[length];
        foreach (content[chain][position]) content[chain][position] = $urandom_range(0, 1);
      end
    endfunction

    function vector_t outputs();
      vector_t bits;
      foreach (content[chain]) bits[chain] = content[chain][pointer];
      return bits;
    endfunction

    function void shift(input vector_t scan_in);
      foreach (content[chain]) content[chain][pointer] = scan_in[chain];
      pointer = (pointer + 1) % length;
    endfunction

    function void capture();
      bit logical[Chains][];
      foreach (logical[chain]) begin
        logical[chain] = new[length];
        for (int unsigned position = 0; position < length; position++) begin
          logical[chain][position] = content[chain][(pointer+position)%length];
        end
      end
      respond(logical, length);
      foreach (content[chain]) content[chain] = logical[chain];
      pointer = 0;
    endfunction
  endclass

  typedef struct {
    int unsigned stim_offset;
    int unsigned width;
    int unsigned exp_offset;
    int unsigned mask_offset;
    int unsigned ret_offset;
    int unsigned mode;
    int unsigned chain_length;
    int unsigned chain_count;
    int unsigned div;
    int unsigned settle;
    int unsigned pulses;
    int unsigned spacing;
  } config_t;

  function automatic config_t decode(input logic [WordWidth-1:0] words[3]);
    config_t result;
    result.stim_offset  = words[0][4:0];
    result.width        = words[0][8:5];
    result.exp_offset   = words[0][13:9];
    result.mask_offset  = words[0][18:14];
    result.ret_offset   = words[0][23:19];
    result.mode         = words[0][25:24];
    result.chain_length = words[1][15:0];
    result.chain_count  = words[1][22:16];
    result.div          = words[1][29:23];
    result.settle       = words[2][7:0];
    result.pulses       = words[2][10:8];
    result.spacing      = words[2][15:11];
    return result;
  endfunction

  function automatic bit apart(input int unsigned first, input int unsigned second,
                               input int unsigned width);
    return first + width <= second || second + width <= first;
  endfunction

  // legality from the node configuration rules
  function automatic bit legal(input logic [WordWidth-1:0] words[3], input bit enable_compare);
    config_t c = decode(words);
    bit ok;
    if (c.mode == 0) return 1'b1;
    ok = words[0][31:26] == 0 && words[1][31:30] == 0;
    ok &= c.width >= 1 && c.width <= 8 && c.chain_count >= 1 && c.chain_count <= 64;
    ok &= c.chain_length >= 1 && c.div >= 1 && c.div <= 64 && c.div * c.width >= c.chain_count;
    ok &= c.pulses >= 1 && c.pulses <= 4 && c.spacing >= 1 && c.stim_offset + c.width <= 32;
    if (c.mode == 1) begin
      ok &= enable_compare;
      ok &= c.exp_offset + c.width <= 32 && c.mask_offset + c.width <= 32;
      ok &= apart(
          c.stim_offset, c.exp_offset, c.width
      ) && apart(
          c.stim_offset, c.mask_offset, c.width
      );
      ok &= apart(c.exp_offset, c.mask_offset, c.width);
    end else if (c.mode == 2) begin
      ok &= c.ret_offset + c.width <= 32 && apart(c.stim_offset, c.ret_offset, c.width);
    end
    return ok;
  endfunction

  typedef struct {
    longint complete;
    longint pulse;
    vector_t stimulus;
    vector_t expected;
    vector_t mask;
    bit compare;
    int serial;
    int unsigned shift;
    int unsigned pattern;
    int unsigned count;
  } pulse_t;

  typedef struct {
    longint trailer;
    longint start;
    longint finish;
    bit started;
    int unsigned settle;
    int unsigned pulses;
    int unsigned spacing;
  } capture_t;

  typedef struct {
    int serial;
    int unsigned pattern;
    int unsigned shift;
    vector_t fails;
  } result_t;

  typedef struct {
    longint hop;
    int serial;
    int unsigned source;
    int unsigned base;
    int unsigned width;
    int unsigned offset;
    int unsigned count;
    bit observed;
    bit zeroed;
    logic [WordWidth-1:0] input_word;
    logic [WordWidth-1:0] output_word;
  } return_check_t;

  typedef enum int {
    VERDICT_PENDING,
    VERDICT_GOOD,
    VERDICT_BAD
  } verdict_e;

  // reference node written from the scan path rules, stepped once per cycle
  class scan_reference;
    string name;
    int unsigned node_id;
    bit enable_compare;

    // always-on state
    bit results_lost;
    bit powered;
    longint reset_from;
    longint bypass_from;
    bit enabled;

    // configuration
    logic [WordWidth-1:0] config_words[3];
    bit config_valid;
    bit config_error;
    config_t live;

    // packet in progress
    bit open;
    bit taken;
    enf_header_t header;
    int unsigned payload_index;
    logic [WordWidth-1:0] shadow[3];
    bit [2:0] shadow_seen;
    int unsigned page;
    bit clear_lost;
    config_t packet;
    bit stream;
    bit capture;
    logic [WordWidth-1:0] prefix;
    int unsigned start_shift;
    bit segment;
    bit orphan;
    logic [25:0] last_failed;
    bit failed_known;
    bit segment_return;
    bit poisoned;
    vector_t stimulus_acc;
    vector_t expected_acc;
    vector_t mask_acc;

    // pattern in progress and held state
    bit active;
    logic [WordWidth-1:0] current;
    int unsigned expected_shifts;
    bit observed;
    int serial;
    int next_serial;
    int unsigned held_index;
    bit held_valid;
    bit loaded;

    // results
    int unsigned invalid_list[$];
    int unsigned invalid_count;
    int unsigned unobserved_list[$];
    int unsigned unobserved_count;
    bit stream_error;
    bit capture_overrun;
    result_t results[$];
    verdict_e verdict[int];
    vector_t unload[longint];

    // timing
    pulse_t pulses[$];
    capture_t captures[$];
    longint last_pulse;
    longint last_stream_trailer;
    return_check_t return_checks[$];

    // scenario tally
    int unsigned shift_pulses;
    int unsigned capture_sequences;
    int unsigned overruns;
    int unsigned held_pulses;
    int unsigned pulse_delay[4];
    int unsigned held_delay[4];
    int unsigned return_fields;
    int unsigned unobserved_returns;
    int unsigned dropped_passes;
    int unsigned zeroed_fields;
    longint held_pulse_cycle;
    longint held_pulse_late;
    int held_pulse_serial;
    int unsigned held_pulse_shift;
    int unsigned overrun_words;
    int unsigned page_words;
    int unsigned commits;
    int unsigned failures;

    function new(input string node_name, input int unsigned id, input bit compare);
      name = node_name;
      node_id = id;
      enable_compare = compare;
      results_lost = 1'b0;
      powered = 1'b1;
      enabled = 1'b1;
      reset_from = -1;
      bypass_from = -1;
      enable_from = -1;
      enable_next = 1'b1;
      next_serial = 0;
      shift_pulses = 0;
      capture_sequences = 0;
      overruns = 0;
      held_pulses = 0;
      pulse_delay = '{default: 0};
      held_delay = '{default: 0};
      return_fields = 0;
      unobserved_returns = 0;
      dropped_passes = 0;
      overrun_words = 0;
      zeroed_fields = 0;
      held_pulse_cycle = -100;
      held_pulse_late = -100;
      held_pulse_serial = -1;
      held_pulse_shift = 0;
      page_words = 0;
      commits = 0;
      failures = 0;
      reset_partition();
    endfunction

    function void reset_partition();
      config_words = '{default: '0};
      config_valid = 1'b0;
      config_error = 1'b0;
      live = decode(config_words);
      open = 1'b0;
      taken = 1'b0;
      stream = 1'b0;
      capture = 1'b0;
      segment = 1'b0;
      orphan = 1'b0;
      last_failed = '0;
      failed_known = 1'b0;
      segment_return = 1'b0;
      poisoned = 1'b0;
      stimulus_acc = '0;
      expected_acc = '0;
      mask_acc = '0;
      active = 1'b0;
      current = '0;
      expected_shifts = 0;
      observed = 1'b0;
      serial = -1;
      held_index = 0;
      held_valid = 1'b0;
      loaded = 1'b0;
      invalid_list.delete();
      invalid_count = 0;
      unobserved_list.delete();
      unobserved_count = 0;
      stream_error = 1'b0;
      capture_overrun = 1'b0;
      results.delete();
      verdict.delete();
      pulses.delete();
      captures.delete();
      last_pulse = -100;
      last_stream_trailer = -1000;
    endfunction

    // core reset
    function void core_reset();
      reset_partition();
      results_lost = 1'b0;
      return_checks.delete();
      unload.delete();
    endfunction

    // power change first sampled at edge e
    function void power_change(input longint edge_number, input bit value);
      if (!value) begin
        reset_from  = edge_number + 1;
        bypass_from = edge_number + 2;
      end else begin
        powered = 1'b1;
        reset_from = -1;
        bypass_from = -1;
      end
    endfunction

    // an enable change seen at edge e applies to the word latched at e+1
    longint enable_from;
    bit enable_next;

    function void enable_change(input longint edge_number, input bit value);
      enable_from = edge_number + 1;
      enable_next = value;
    endfunction

    function void append_invalid(input int unsigned index);
      if (invalid_list.size() < PatternListDepth) invalid_list.push_back(index);
      if (invalid_count < 15) invalid_count++;
    endfunction

    function void append_unobserved(input int unsigned index);
      if (unobserved_list.size() < PatternListDepth) unobserved_list.push_back(index);
      if (unobserved_count < 15) unobserved_count++;
    endfunction

    function void append_indices(input logic [WordWidth-1:0] word);
      if (word[26]) append_invalid(word[11:0]);
      if (word[27]) append_invalid(word[23:12]);
    endfunction

    function void fail_active(input bit sequence_fault);
      if (!active) return;
      verdict[serial] = VERDICT_BAD;
      failures++;
      append_indices(current);
      last_failed = named(current);
      failed_known = 1'b1;
      held_valid = 1'b0;
      loaded = 1'b0;
      active = 1'b0;
      if (sequence_fault) stream_error = 1'b1;
    endfunction

    // a segment out of sequence names its pattern however it ends, except a later segment of the
    // pattern that failed last
    function void orphan_end();
      if (orphan && (prefix[24] || !(failed_known && last_failed == named(prefix)))) begin
        append_indices(prefix);
        last_failed  = named(prefix);
        failed_known = 1'b1;
      end
      orphan = 1'b0;
    endfunction

    // load and unload indices with their valid bits
    function logic [25:0] named(input logic [WordWidth-1:0] word);
      return {word[27:26], word[23:0]};
    endfunction

    function void commit_active();
      verdict[serial] = VERDICT_GOOD;
      commits++;
      active = 1'b0;
      if (current[26]) begin
        held_index = current[11:0];
        loaded = 1'b1;
      end
    endfunction

    // the capture whose window a shift completed at t must wait for
    function bit finish_after(input longint complete, output longint finish);
      finish = -1000;
      foreach (captures[index]) begin
        if (captures[index].trailer < complete) begin
          if (!captures[index].started) return 1'b0;
          if (captures[index].finish > finish) finish = captures[index].finish;
        end
      end
      return 1'b1;
    endfunction

    function bit pulse_window(input pulse_t entry, output longint low, output longint high);
      longint finish;
      if (!finish_after(entry.complete, finish)) return 1'b0;
      if (finish > entry.complete + 2) begin
        low  = finish;
        high = finish;
      end else begin
        low  = entry.complete + 2;
        high = entry.complete + 2;
      end
      return 1'b1;
    endfunction

    // a held shift exists when a completed shift waits past its normal pulse for a window
    function bit shift_held(input longint hop);
      longint finish;
      foreach (pulses[index]) begin
        if (pulses[index].complete < hop) begin
          if (!finish_after(pulses[index].complete, finish)) return 1'b1;
          if (finish > pulses[index].complete + 2 && hop <= finish - 1) return 1'b1;
        end
      end
      return 1'b0;
    endfunction

    function void start_captures(input longint cycle);
      longint begin_cycle;
      while (captures.size() > 1 && captures[0].started && captures[0].finish + 8 < cycle) begin
        void'(captures.pop_front());
      end
      foreach (captures[index]) begin
        if (captures[index].started) continue;
        if (index > 0 && !captures[index-1].started) return;
        foreach (pulses[entry]) begin
          if (pulses[entry].complete < captures[index].trailer) return;
        end
        begin_cycle = captures[index].trailer + 2;
        if (index > 0 && captures[index-1].finish > begin_cycle) begin
          begin_cycle = captures[index-1].finish;
        end
        if (last_pulse + 1 > begin_cycle) begin_cycle = last_pulse + 1;
        captures[index].start = begin_cycle;
        captures[index].finish = begin_cycle + 3 * captures[index].settle +
            (captures[index].pulses - 1) * captures[index].spacing + 1;
        captures[index].started = 1'b1;
        capture_sequences++;
      end
    endfunction

    function bit quiet(input longint cycle);
      if (pulses.size() != 0) return 1'b0;
      foreach (captures[index]) begin
        if (!captures[index].started || captures[index].finish > cycle) return 1'b0;
      end
      // a shift held in a capture window pulses after its trailer, so results settle from its pulse
      return cycle >= last_stream_trailer + 31 && cycle >= last_pulse + 31;
    endfunction

    // outputs of the cycle, and the unload seen before any pulse in it
    function void check_outputs(input longint cycle, input bit scan_en, input bit cg_en,
                                input vector_t scan_si, input vector_t unload_bits);
      int active_capture;
      longint offset;
      longint last;
      bit pulse_expected;
      bit low_expected;
      longint low;
      longint high;
      pulse_t head;
      vector_t fails;

      if (reset_from >= 0 && cycle >= reset_from) begin
        expect_equal({scan_en, cg_en}, '0, $sformatf("%s cycle %0d enables in reset", name, cycle));
        expect_equal(scan_si, '0, $sformatf("%s cycle %0d chain inputs in reset", name, cycle));
        return;
      end

      active_capture = -1;
      foreach (captures[index]) begin
        if (captures[index].started && cycle >= captures[index].start &&
            cycle < captures[index].finish) begin
          active_capture = index;
        end
      end

      if (active_capture >= 0) begin
        capture_t entry = captures[active_capture];
        offset = cycle - entry.start;
        last = entry.settle + (entry.pulses - 1) * entry.spacing;
        pulse_expected = offset >= entry.settle && offset <= last &&
            (offset - entry.settle) % entry.spacing == 0;
        low_expected = offset <= last + entry.settle;
        expect_equal(cg_en, pulse_expected, $sformatf("%s cycle %0d capture clock gate", name, cycle
                     ));
        // the sequence keeps its own settings, but its high cycles before X follow the
        // configuration in force
        expect_equal(scan_en, !low_expected && config_valid, $sformatf(
                     "%s cycle %0d capture scan enable", name, cycle));
        return;
      end

      // a shift accepted under an earlier configuration still pulses with its own chains
      if (!(cg_en && scan_en)) begin
        expect_equal(scan_en, config_valid, $sformatf("%s cycle %0d scan enable", name, cycle));
        expect_equal(scan_si & ~count_mask(config_valid ? live.chain_count : 0), '0, $sformatf(
                     "%s cycle %0d undriven chains", name, cycle));
      end

      if (pulses.size() != 0 && pulse_window(pulses[0], low, high) && high < cycle) begin
        fail($sformatf(
             "%s shift %0d completed at %0d missed its pulse window %0d..%0d",
             name,
             pulses[0].shift,
             pulses[0].complete,
             low,
             high
             ));
        void'(pulses.pop_front());
      end

      if (cg_en && !scan_en) begin
        fail($sformatf("%s cycle %0d capture pulse outside a sequence", name, cycle));
      end else if (cg_en) begin
        if (pulses.size() == 0) begin
          fail($sformatf("%s cycle %0d shift pulse with no shift", name, cycle));
          return;
        end
        head = pulses.pop_front();
        if (!pulse_window(head, low, high) || cycle < low || cycle > high) begin
          fail($sformatf(
               "%s shift %0d completed at %0d pulsed at %0d, window %0d..%0d",
               name,
               head.shift,
               head.complete,
               cycle,
               low,
               high
               ));
        end
        expect_equal(scan_si, head.stimulus, $sformatf(
                     "%s cycle %0d stimulus of shift %0d", name, cycle, head.shift));
        shift_pulses++;
        if (low > head.complete + 2) begin
          held_pulses++;
          held_delay[cycle-low>3?3 : cycle-low]++;
          // the chain outputs reach the return path three cycles after the last capture pulse
          held_pulse_cycle  = cycle;
          held_pulse_late   = cycle - 1;
          held_pulse_serial = head.serial;
          held_pulse_shift  = head.shift;
          foreach (captures[index]) begin
            if (captures[index].started && captures[index].finish == low) begin
              held_pulse_late = captures[index].start + captures[index].settle +
                  (captures[index].pulses - 1) * captures[index].spacing + 3;
            end
          end
        end else begin
          pulse_delay[cycle-head.complete>3?3 : cycle-head.complete]++;
        end
        last_pulse = cycle;
        if (head.serial >= 0) unload[longint'(head.serial)*65536+head.shift] = unload_bits;
        if (head.compare) begin
          fails = head.mask & (unload_bits ^ head.expected) & count_mask(head.count);
          if (fails != '0) results.push_back('{head.serial, head.pattern, head.shift, fails});
        end
      end
    endfunction

    // return fields whose unload is now known
    function void settle_returns(input bit final_pass);
      return_check_t pending[$];
      vector_t bits;
      logic [WordWidth-1:0] expected_word;
      foreach (return_checks[index]) begin
        return_check_t check = return_checks[index];
        longint key = longint'(check.serial) * 65536 + check.source;
        if (!unload.exists(key)) begin
          if (!final_pass) pending.push_back(check);
          continue;
        end
        bits = (unload[key] & count_mask(check.count)) >> check.base;
        if (check.zeroed) begin
          bits = '0;
          zeroed_fields++;
        end
        expected_word = check.input_word;
        for (int unsigned bit_index = 0; bit_index < check.width; bit_index++) begin
          expected_word[check.offset+bit_index] = bits[bit_index];
        end
        return_fields++;
        if (!check.observed) unobserved_returns++;
        expect_equal(check.output_word, expected_word, $sformatf(
                     "%s hop %0d return field of unload shift %0d", name, check.hop, check.source));
      end
      return_checks = pending;
    endfunction

    function logic [WordWidth-1:0] status_bits();
      logic [WordWidth-1:0] word = '0;
      bit pending = 1'b0;
      vector_t sticky = '0;
      int unsigned overflow;
      foreach (results[index]) begin
        if (verdict[results[index].serial] == VERDICT_PENDING) pending = 1'b1;
        if (verdict[results[index].serial] == VERDICT_GOOD) sticky |= results[index].fails;
      end
      overflow = log_overflow();
      word[31:24] = 8'hA5;
      word[21] = stream_error;
      word[15] = overflow != 0;
      word[14] = capture_overrun;
      word[13] = unobserved_count != 0;
      word[12] = invalid_count != 0;
      word[11] = sticky != 0;
      word[10] = config_error;
      word[9] = config_valid;
      word[8] = pending;
      word[7] = results_lost;
      word[6] = 1'b1;
      word[5:0] = node_id;
      return word;
    endfunction

    // fail log built in production order, positions taken whatever the verdict
    function int unsigned log_overflow();
      int unsigned taken_slots = 0;
      int unsigned overflow = 0;
      foreach (results[index]) begin
        for (int unsigned chain = 0; chain < Chains; chain++) begin
          if (!results[index].fails[chain]) continue;
          if (taken_slots < ScanLogDepth) taken_slots++;
          else if (overflow < 255) overflow++;
        end
      end
      return overflow;
    endfunction

    function void log_words(output logic [WordWidth-1:0] words[32], output int unsigned count);
      int unsigned slot = 0;
      words = '{default: '0};
      count = 0;
      foreach (results[index]) begin
        for (int unsigned chain = 0; chain < Chains; chain++) begin
          if (!results[index].fails[chain] || slot >= ScanLogDepth) continue;
          if (verdict[results[index].serial] != VERDICT_PENDING) begin
            words[2*slot] = {
              8'd0,
              1'b1,
              verdict[results[index].serial] == VERDICT_BAD,
              6'(chain),
              16'(results[index].shift)
            };
            words[2*slot+1] = 32'(results[index].pattern);
            count++;
          end
          slot++;
        end
      end
    endfunction

    function logic [WordWidth-1:0] list_word(input int unsigned list[$], input int unsigned pair);
      logic [WordWidth-1:0] word = '0;
      if (2 * pair < list.size()) word[11:0] = list[2*pair];
      if (2 * pair + 1 < list.size()) word[27:16] = list[2*pair+1];
      return word;
    endfunction

    function logic [WordWidth-1:0] page_word(input int unsigned page_number,
                                             input int unsigned word_number);
      logic [WordWidth-1:0] words[32];
      int unsigned count;
      vector_t sticky = '0;
      unique case (page_number)
        0: begin
          unique case (word_number)
            1: return status_bits();
            2, 3, 4: return config_words[word_number-2];
            5: return {19'd0, held_valid, 12'(held_index)};
            6: return {30'd0, powered, enabled};
            default: return '0;
          endcase
        end
        1: begin
          foreach (results[index]) begin
            if (verdict[results[index].serial] == VERDICT_GOOD) sticky |= results[index].fails;
          end
          log_words(words, count);
          unique case (word_number)
            1: return sticky[31:0];
            2: return sticky[63:32];
            3: return {16'd0, 8'(log_overflow()), 3'd0, 5'(count)};
            4: return {24'd0, 4'(unobserved_count), 4'(invalid_count)};
            5, 6, 7, 8: return list_word(invalid_list, word_number - 5);
            9, 10, 11, 12: return list_word(unobserved_list, word_number - 9);
            default: return '0;
          endcase
        end
        2, 3: begin
          log_words(words, count);
          return words[(page_number-2)*16+word_number-1];
        end
        default: return '0;
      endcase
    endfunction

    function bit destination(input enf_header_t word);
      unique case (word.dest_mode)
        DEST_UNICAST: return int'(word.dest) == node_id;
        DEST_GROUP: return live_groups() [word.dest[3:0]];
        DEST_BROADCAST: return 1'b1;
        default: return 1'b0;
      endcase
    endfunction

    function logic [GroupCount-1:0] live_groups();
      return config_words[2][31:16];
    endfunction

    // sequence check and pattern events at the second prefix word
    function void prefix_done();
      bit first = prefix[24];
      segment = 1'b0;
      orphan  = 1'b0;
      if (first) begin
        if (active) fail_active(1'b1);
        if (start_shift == 0) begin
          next_serial++;
          serial = next_serial;
          verdict[serial] = VERDICT_PENDING;
          active = 1'b1;
          current = prefix;
          expected_shifts = 0;
          observed = prefix[27] && held_valid && held_index == prefix[23:12];
          if (prefix[27] && !observed) append_unobserved(prefix[23:12]);
          held_valid = 1'b0;
          segment = 1'b1;
        end else begin
          stream_error = 1'b1;
          orphan = 1'b1;
          held_valid = 1'b0;
          loaded = 1'b0;
        end
      end else if (active && {prefix[27:26], prefix[23:0]} == {current[27:26], current[23:0]} &&
                   start_shift == expected_shifts) begin
        segment = 1'b1;
      end else begin
        stream_error = 1'b1;
        fail_active(1'b1);
        orphan = 1'b1;
        held_valid = 1'b0;
        loaded = 1'b0;
      end
      segment_return = segment && packet.mode == 2;
    endfunction

    function void data_word(input longint hop, input logic [WordWidth-1:0] word,
                            input logic [WordWidth-1:0] output_word);
      int unsigned index = payload_index - 2;
      int unsigned shift = start_shift + index / packet.div;
      int unsigned word_in_shift = index % packet.div;
      int unsigned base = word_in_shift * packet.width;
      int unsigned lag = lag_of(packet.div);
      bit zeroed = 1'b0;
      bit dropped;

      dropped = poisoned;
      if (overrun_words != 0) overrun_words--;
      if (!dropped && shift_held(hop)) begin
        overrun_words = 2;
        overruns++;
        capture_overrun = 1'b1;
        held_valid = 1'b0;
        loaded = 1'b0;
        poisoned = 1'b1;
        dropped = 1'b1;
      end

      // return field
      if (segment_return && !dropped && shift >= lag && shift - lag < packet.chain_length) begin
        // a word right after the window returns zeros until the captured response arrives
        zeroed = held_pulse_serial == serial && held_pulse_shift == shift - lag &&
            hop >= held_pulse_cycle && hop <= held_pulse_late;
        return_checks.push_back('{hop, serial, shift - lag, base, packet.width, packet.ret_offset,
                                packet.chain_count, observed && current[27], zeroed, word,
                                output_word});
      end else if (!(overrun_words != 0 && segment_return)) begin
        // the word that overruns and the one after it carry undefined return fields
        if (dropped && segment_return) dropped_passes++;
        expect_equal(output_word, word, $sformatf("%s hop %0d stream word passes", name, hop));
      end

      if (dropped) return;
      for (int unsigned bit_index = 0; bit_index < packet.width; bit_index++) begin
        if (base + bit_index < packet.chain_count) begin
          stimulus_acc[base+bit_index] = word[packet.stim_offset+bit_index];
          expected_acc[base+bit_index] = word[packet.exp_offset+bit_index];
          mask_acc[base+bit_index] = word[packet.mask_offset+bit_index];
        end
      end
      if (word_in_shift == packet.div - 1) begin
        if (segment) expected_shifts = shift + 1;
        if (shift < packet.chain_length) begin
          pulses.push_back('{hop, -1, stimulus_acc, expected_acc, mask_acc,
                           segment && observed && packet.mode == 1, segment ? serial : -1, shift,
                           current[23:12], packet.chain_count});
        end
        stimulus_acc = '0;
        expected_acc = '0;
        mask_acc = '0;
      end
    endfunction

    // the word the node holds in its hop register in this cycle, and what left it
    function void hop_word(input longint hop, input enf_ring_word_t word,
                           input enf_ring_word_t output_word);
      bit available;
      bit reset_now = reset_from >= 0 && hop >= reset_from;
      enf_header_t word_header = enf_header_t'(word.data);
      bit handled = 1'b0;
      if (enable_from >= 0 && hop >= enable_from) begin
        enabled = enable_next;
        enable_from = -1;
      end
      available = powered && enabled && (bypass_from < 0 || hop < bypass_from);

      if (!word.valid) return;

      // the word in the hop register when the partition drops may still carry a return field
      if (!(reset_from >= 0 && hop == reset_from && word.kind == KIND_PAYLOAD)) begin
        checks++;
        if (output_word[RingWordWidth-1:WordWidth] !== word[RingWordWidth-1:WordWidth]) begin
          fail($sformatf("%s hop %0d sideband changed", name, hop));
        end
      end
      if (word.kind == KIND_HEADER) begin
        expect_equal(output_word.data, word.data, $sformatf("%s hop %0d header", name, hop));
        header = word_header;
        open = 1'b1;
        taken = available && destination(word_header) && !reset_now;
        payload_index = 0;
        shadow_seen = '0;
        stream = taken && word_header.opcode == OP_STREAM && config_valid;
        capture = taken && word_header.opcode == OP_CAPTURE && config_valid;
        if (stream) begin
          packet = live;
          poisoned = 1'b0;
          overrun_words = 0;
          orphan = 1'b0;
          segment = 1'b0;
          segment_return = 1'b0;
        end
        return;
      end

      // a node that becomes unavailable cuts the packet as if its trailer were bad
      if (taken && !available) begin
        if (stream && segment) fail_active(1'b0);
        if (stream) orphan_end();
        taken   = 1'b0;
        stream  = 1'b0;
        capture = 1'b0;
      end

      if (word.kind == KIND_PAYLOAD) begin
        if (taken && header.opcode == OP_STATUS && header.dest_mode == DEST_UNICAST) begin
          if (payload_index == 0) begin
            page = word.data[3:0];
            clear_lost = word.data[31];
          end else if (payload_index <= PageWords) begin
            handled = 1'b1;
            page_words++;
            expect_equal(output_word.data, page_word(page, payload_index), $sformatf(
                         "%s page %0d word %0d", name, page, payload_index));
          end
        end else if (stream) begin
          handled = 1'b1;
          if (payload_index == 0) begin
            prefix = word.data;
            expect_equal(output_word.data, word.data, $sformatf("%s hop %0d prefix 0", name, hop));
          end else if (payload_index == 1) begin
            start_shift = word.data[15:0];
            expect_equal(output_word.data, word.data, $sformatf("%s hop %0d prefix 1", name, hop));
            stimulus_acc = '0;
            expected_acc = '0;
            mask_acc = '0;
            prefix_done();
          end else begin
            data_word(hop, word.data, output_word.data);
          end
        end else if (taken && header.opcode == OP_CFG && payload_index < 3) begin
          shadow[payload_index] = word.data;
          shadow_seen[payload_index] = 1'b1;
        end
        if (!handled && !(reset_from >= 0 && hop == reset_from)) begin
          expect_equal(output_word.data, word.data, $sformatf("%s hop %0d payload passes", name, hop
                       ));
        end
        payload_index++;
        return;
      end

      if (word.kind == KIND_TRAILER) begin
        expect_equal(output_word.data, word.data, $sformatf("%s hop %0d trailer", name, hop));
        if (stream) begin
          last_stream_trailer = hop;
          orphan_end();
          if (segment) begin
            if (!word.trailer_ok || poisoned) fail_active(1'b0);
            else if (prefix[25]) begin
              if (expected_shifts >= packet.chain_length) commit_active();
              else fail_active(1'b1);
            end
          end
          segment = 1'b0;
          segment_return = 1'b0;
        end else if (capture && word.trailer_ok) begin
          fail_active(1'b1);
          held_valid = loaded;
          loaded = 1'b0;
          captures.push_back('{hop, 0, 0, 1'b0, live.settle, live.pulses, live.spacing});
        end else if (taken && header.opcode == OP_CFG && word.trailer_ok && shadow_seen == 3'b111)
        begin
          config_words = shadow;
          config_error = !legal(shadow, enable_compare);
          config_valid = !config_error && shadow[0][25:24] != 0;
          live = decode(config_words);
        end else if (taken && header.opcode == OP_STATUS && header.dest_mode == DEST_UNICAST &&
                     word.trailer_ok && clear_lost) begin
          results_lost = 1'b0;
        end
        open = 1'b0;
        taken = 1'b0;
        stream = 1'b0;
        capture = 1'b0;
      end
    endfunction

    // one cycle: outputs first, then the word that reached the hop register
    function void step(input longint cycle, input bit scan_en, input bit cg_en,
                       input vector_t scan_si, input vector_t unload_bits,
                       input enf_ring_word_t in_word, input enf_ring_word_t out_word);
      if (reset_from >= 0 && cycle == reset_from) begin
        powered = 1'b0;
        results_lost = 1'b1;
        reset_partition();
      end
      check_outputs(cycle, scan_en, cg_en, scan_si, unload_bits);
      start_captures(cycle);
      hop_word(cycle, in_word, out_word);
      start_captures(cycle);
      settle_returns(1'b0);
    endfunction
  endclass

endpackage
