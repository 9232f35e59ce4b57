// loads whose blocks end early, at a zero slot mask or with fewer than 16 bits left, timed
// through FUSE_STATUS polled back to back around the end of each load
class enf_test_fuse_end extends enf_test_fuse;
  // The end is held to the last merge answer only when the last fuse answer came this many
  // cycles before it, one cycle to decode the end header and three to parse the word before it.
  localparam int unsigned WalkMargin = 4;

  // bits of a filled block left to the search over record sizes
  localparam int unsigned FillTail = 240;
  localparam int unsigned FullStarts[3] = '{0, 64, 160};

  typedef struct {
    longint    cycle;
    enf_word_t word;
  } enf_status_poll_t;

  int unsigned next_memory;
  bit          watching;
  longint      merge_answer;
  int unsigned exact_ends;
  int unsigned loads_checked;
  bit          reads_exact;

  function new(input enf_env env, input string name);
    super.new(env, name, FUSE_BOOT);
    reads_exact = $test$plusargs("fuse_end_reads");
  endfunction

  // records to memories not yet named by this image, or to nodes the build does not have
  function void distinct_records(input int unsigned count, ref enf_fuse_record_t records[$],
                                 input bit absent);
    records.delete();
    for (int unsigned i = 0; i < count; i++) begin
      enf_fuse_record_t record;
      if (absent) begin
        record.node   = random_range(env.node_count, MaxNodeCount - 1);
        record.memory = random_range(0, MemPerNode - 1);
      end else begin
        record.node   = (next_memory / MemPerNode) % env.node_count;
        record.memory = next_memory % MemPerNode;
        next_memory++;
      end
      record.mask = 4'(random_range(1, 15));
      for (int unsigned s = 0; s < RepairSlots; s++) begin
        record.address[s] = s < SpareRows ? RowWidth'(random_word()) :
            RowWidth'(random_word() & 32'hFF);
      end
      records.push_back(record);
    end
  endfunction

  // A done block whose records end at the given bit of their last word, followed by spare words,
  // or by as many as reach word 255. Spare words that lie wholly behind the words the loader must
  // read hold random data.
  function int unsigned shaped_block(input int unsigned address, input int unsigned count,
                                     input int unsigned residue, input int unsigned spare,
                                     input bit absent = 1'b0, input bit to_end = 1'b0);
    enf_fuse_record_t records[$];
    bit stream[$];
    logic [WordWidth-1:0] words[$];
    enf_words_t image;
    int unsigned record_words;
    int unsigned length;
    int unsigned needed;
    int unsigned saved_memory = next_memory;
    bit found = 1'b0;

    // the last record's mask is picked so that the stream ends at the residue
    for (int unsigned attempt = 0; attempt < 200 && !found; attempt++) begin
      int unsigned bits = 0;
      next_memory = saved_memory;
      distinct_records(count, records, absent);
      for (int unsigned i = 0; i + 1 < count; i++) begin
        bits += enf_fuse_codec::record_bits(records[i].mask);
      end
      for (int unsigned mask = 1; mask < 16 && !found; mask++) begin
        if ((bits + enf_fuse_codec::record_bits(4'(mask))) % WordWidth == residue) begin
          records[count-1].mask = 4'(mask);
          found = 1'b1;
        end
      end
    end
    check(found, $sformatf("no record set ends at bit %0d of a word", residue));

    foreach (records[i]) enf_fuse_codec::put_record(stream, records[i]);
    enf_fuse_codec::pack(stream, words);
    record_words = words.size();
    length = to_end ? FuseWords - 1 - address : record_words + spare;
    needed = length * WordWidth - stream.size() < 16 ? stream.size() : stream.size() + RepairSlots;
    needed = (needed + WordWidth - 1) / WordWidth;
    image.push_back(enf_fuse_codec::header_word(length, 1'b1));
    for (int unsigned i = 0; i < length; i++) begin
      if (i < record_words) image.push_back(words[i]);
      else if (i < needed) image.push_back('0);
      else image.push_back(random_word() | 32'h1);
    end
    efuse.preload(address, image);
    note($sformatf(
         "block at %0d: %0d records, %0d bits, %0d words, %0d to read",
         address,
         count,
         stream.size(),
         length,
         needed
         ));
    return address + 1 + length;
  endfunction

  function void fresh_image();
    foreach (efuse.words[i]) efuse.words[i] = '0;
    next_memory = random_range(0, env.node_count * MemPerNode - 1);
    fuse_preloaded = 1'b1;
  endfunction

  function void set_latency(input int unsigned latency);
    efuse.latency_min = latency;
    efuse.latency_max = latency;
    env.fuse.read_latency_min = latency;
    env.fuse.read_latency_max = latency;
  endfunction

  // latest control-ring answer implied by a change of a repair output, which a merge accepted in
  // cycle c makes at node k at edge c+k+2 and whose answer returns in cycle c+NODE_COUNT+2
  task watch_repairs();
    enf_repair_reg_t seen[MaxNodeCount][MemPerNode];
    forever begin
      @(posedge env.vif.clk);
      for (int unsigned node = 0; node < env.node_count; node++) begin
        for (int unsigned m = 0; m < MemPerNode; m++) begin
          if (watching && repair_outputs[node][m] != seen[node][m]) begin
            longint answer = longint'(cycle_count) - longint'(node) + longint'(env.node_count);
            if (answer > merge_answer) merge_answer = answer;
          end
          seen[node][m] = repair_outputs[node][m];
        end
      end
    end
  endtask

  task poll_status(input longint unsigned first_edge, ref enf_status_poll_t polls[$]);
    enf_apb_result result;
    bit cleared = 1'b0;
    int unsigned settled = 0;
    longint unsigned limit = cycle_count + 8000;
    polls.delete();
    env.apb.transfer(1'b0, 16'h070, '0, result, first_edge, 1'b1);
    forever begin
      enf_status_poll_t poll;
      check(result.completed && !result.slverr, "FUSE_STATUS poll did not complete");
      poll.cycle = longint'(result.complete_edge) - 1;
      poll.word  = result.rdata;
      polls.push_back(poll);
      if (!poll.word[9]) cleared = 1'b1;
      if (cleared && poll.word[9] && !poll.word[12]) settled++;
      if (settled >= 4 || cycle_count > limit) break;
      env.apb.transfer(1'b0, 16'h070, '0, result, 0, 1'b1);
    end
  endtask

  // One load against the model's window. The end e is seen in the cycle in which load_done
  // rises (e+2) and in FUSE_LOAD_CYCLES (e-start+1), and both must agree with each other, with
  // the window and with the last merge answer.
  task check_load(input string what, input int span_index, input int unsigned reads_before,
                  input longint last_read_answer, ref enf_status_poll_t polls[$]);
    enf_command_span_t span = env.fuse.timing.spans[span_index];
    int unsigned reads = efuse.reads - reads_before;
    longint low_seen = -1;
    longint high_seen = -1;
    longint end_low;
    longint end_high;
    enf_word_t load_cycles;
    bit slverr;
    model_sync();
    loads_checked++;
    note($sformatf(
         "%s: start %0d..%0d, end %0d..%0d, %0d to %0d reads, %0d merges",
         what,
         span.start_min,
         span.start_max,
         span.end_min,
         span.end_max,
         env.fuse.last_load_reads_min,
         env.fuse.last_load_reads,
         env.fuse.last_load_merges
         ));
    check(reads >= env.fuse.last_load_reads_min && reads <= env.fuse.last_load_words_walked,
          $sformatf(
          "%s: the load read %0d words of the %0d walked, it must read %0d",
          what,
          reads,
          env.fuse.last_load_words_walked,
          env.fuse.last_load_reads_min
          ));

    // With +fuse_end_reads no word behind a zero slot mask or a short tail may be read.
    if (reads_exact) begin
      check(reads >= env.fuse.last_load_reads_min && reads <= env.fuse.last_load_reads, $sformatf(
            "%s: the load read %0d words, the specification allows %0d to %0d",
            what,
            reads,
            env.fuse.last_load_reads_min,
            env.fuse.last_load_reads
            ));
      check_addresses(what, reads_before);
    end

    // every poll against the model, and load_done against the window of the end
    foreach (polls[i]) begin
      logic [WordWidth-1:0] expected = env.fuse.status_at(polls[i].cycle);
      logic [WordWidth-1:0] care = env.fuse.status_care_at(polls[i].cycle);
      check(((polls[i].word ^ expected) & care) == '0, $sformatf(
            "%s: FUSE_STATUS in cycle %0d is %08h, expected %08h (care %08h)",
            what,
            polls[i].cycle,
            polls[i].word,
            expected,
            care
            ));
      if (polls[i].cycle < span.start_max + 3) continue;
      if (polls[i].cycle < span.end_min + 2) begin
        check(!polls[i].word[9], $sformatf(
              "%s: load_done set in cycle %0d, before the earliest end in cycle %0d",
              what,
              polls[i].cycle,
              span.end_min
              ));
      end
      if (polls[i].cycle >= span.end_max + 2) begin
        check(polls[i].word[9], $sformatf(
              "%s: load_done clear in cycle %0d, after the latest end in cycle %0d",
              what,
              polls[i].cycle,
              span.end_max
              ));
      end
      if (!polls[i].word[9]) begin
        low_seen  = polls[i].cycle;
        high_seen = -1;
      end else if (high_seen < 0 && low_seen >= 0) begin
        high_seen = polls[i].cycle;
      end
    end
    check(low_seen >= 0 && high_seen >= 0, $sformatf("%s: load_done was not seen to rise", what));
    if (low_seen < 0 || high_seen < 0) return;

    // the register counts from the start, which the model knows to a window
    read_reg(16'h078, load_cycles, slverr);
    end_low  = span.start_min + longint'(load_cycles[15:0]) - 1;
    end_high = span.start_max + longint'(load_cycles[15:0]) - 1;
    check(!slverr && end_high >= low_seen - 1 && end_low <= high_seen - 2, $sformatf(
          "%s: FUSE_LOAD_CYCLES %0d puts the end in cycles %0d..%0d, %s %0d and %0d",
          what,
          load_cycles[15:0],
          end_low,
          end_high,
          "load_done rose between",
          low_seen,
          high_seen
          ));
    if (low_seen - 1 > end_low) end_low = low_seen - 1;
    if (high_seen - 2 < end_high) end_high = high_seen - 2;
    check(end_high >= span.end_min && end_low <= span.end_max, $sformatf(
          "%s: the load ended in cycles %0d..%0d, outside the window %0d..%0d",
          what,
          end_low,
          end_high,
          span.end_min,
          span.end_max
          ));

    note($sformatf(
         "%s: ended in cycles %0d..%0d, last merge answer %0d, last fuse answer %0d",
         what,
         end_low,
         end_high,
         merge_answer,
         last_read_answer
         ));

    // the last merge answer, and the end itself once the walk had finished before it
    check(merge_answer > 0 && end_high >= merge_answer, $sformatf(
          "%s: the load ended by cycle %0d, before the last merge answer in cycle %0d",
          what,
          end_high,
          merge_answer
          ));
    if (last_read_answer + WalkMargin <= merge_answer) begin
      exact_ends++;
      check(end_low <= merge_answer && end_high >= merge_answer, $sformatf(
            "%s: the walk finished in cycle %0d, the last merge answered in cycle %0d, %s %0d..%0d",
            what,
            last_read_answer,
            merge_answer,
            "and the load ended in cycles",
            end_low,
            end_high
            ));
    end
  endtask

  // the addresses that one load read, against the words that the walk must and may read
  function void check_addresses(input string what, input int unsigned first);
    bit seen[FuseWords];
    string behind = "";
    string missing = "";
    string repeated = "";
    int previous = -1;
    int last_required = -1;
    foreach (seen[i]) seen[i] = 1'b0;
    for (int unsigned i = first; i < efuse.read_addresses.size(); i++) begin
      int address = efuse.read_addresses[i];
      if (address <= previous)
        repeated = {repeated, $sformatf(" %0d after %0d", address, previous)};
      if (!env.fuse.last_load_allowed[address]) begin
        last_required = -1;
        for (int a = 0; a < address; a++) if (env.fuse.last_load_required[a]) last_required = a;
        behind = {behind, $sformatf(" %0d (last word due before it %0d)", address, last_required)};
      end
      seen[address] = 1'b1;
      previous = address;
    end
    foreach (seen[a]) begin
      if (env.fuse.last_load_required[a] && !seen[a]) missing = {missing, $sformatf(" %0d", a)};
    end
    check(behind == "", $sformatf("%s: words read that the walk must not read:%s", what, behind));
    check(missing == "", $sformatf("%s: words due but not read:%s", what, missing));
    check(repeated == "", $sformatf("%s: reads out of address order:%s", what, repeated));
  endfunction

  // the load after a core reset, polled from the first cycle in which APB can read
  task boot_load(input string what, input int unsigned latency);
    enf_status_poll_t polls[$];
    longint unsigned old_release = env.driver.reset_release_edge;
    int unsigned reads_before = efuse.reads;
    env.begin_case(what);
    set_latency(latency);
    env.fuse.array = efuse.words;
    watching = 1'b0;
    merge_answer = 0;
    env.core_reset(10);
    while (env.driver.reset_release_edge == old_release) @(negedge env.vif.clk);
    while (cycle_count < env.driver.reset_release_edge) @(negedge env.vif.clk);
    watching = 1'b1;
    regs.reset();
    efuse.pulse_setting = 32'hF00;
    foreach (node_irq_seen[k]) node_irq_seen[k] = '0;
    command_done_irq  = 1'b1;
    command_error_irq = env.fuse.load_error || env.fuse.header_error;
    poll_status(env.driver.reset_release_edge + 1, polls);
    watching = 1'b0;
    check_load(what, 0, reads_before, longint'(efuse.last_read_edge) + latency - 1, polls);
    wait_fuse_idle();
    whole_state(what);
  endtask

  // a run-time load, polled from the cycles after the COMMAND write
  task runtime_load(input string what, input int unsigned latency);
    enf_status_poll_t polls[$];
    int unsigned reads_before = efuse.reads;
    env.begin_case(what);
    set_latency(latency);
    env.fuse.array = efuse.words;
    merge_answer = 0;
    watching = 1'b1;
    write_reg(16'h060, 32'(CTRL_LOAD_FUSE));
    poll_status(0, polls);
    watching = 1'b0;
    check_load(what, env.fuse.timing.spans.size() - 1, reads_before,
               longint'(efuse.last_read_edge) + latency - 1, polls);
    wait_fuse_idle();
    whole_state(what);
  endtask

  // A done block from the address to word 255 whose records fill it to its last bit. The last
  // records are chosen from the sizes that reach the remaining bits exactly.
  function int unsigned filled_block(input int unsigned address);
    int unsigned length = FuseWords - 1 - address;
    int unsigned remaining = length * WordWidth;
    int last_mask[FillTail+1];
    enf_fuse_record_t records[$];
    bit stream[$];
    logic [WordWidth-1:0] words[$];
    enf_words_t image;

    while (remaining > FillTail) begin
      enf_fuse_record_t record[$];
      distinct_records(1, record, 1'b0);
      records.push_back(record[0]);
      remaining -= enf_fuse_codec::record_bits(record[0].mask);
    end

    // a last record for every bit count that records can fill exactly
    foreach (last_mask[r]) last_mask[r] = -1;
    last_mask[0] = 0;
    for (int unsigned r = 1; r <= FillTail; r++) begin
      for (int unsigned mask = 1; mask < 16 && last_mask[r] < 0; mask++) begin
        int unsigned bits = enf_fuse_codec::record_bits(4'(mask));
        if (bits <= r && last_mask[r-bits] >= 0) last_mask[r] = mask;
      end
    end
    check(last_mask[remaining] >= 0, $sformatf("no records fill the last %0d bits", remaining));
    while (remaining > 0 && last_mask[remaining] > 0) begin
      enf_fuse_record_t record[$];
      distinct_records(1, record, 1'b0);
      record[0].mask = 4'(last_mask[remaining]);
      records.push_back(record[0]);
      remaining -= enf_fuse_codec::record_bits(record[0].mask);
    end

    foreach (records[i]) enf_fuse_codec::put_record(stream, records[i]);
    enf_fuse_codec::pack(stream, words);
    check(words.size() == length && stream.size() == length * WordWidth, $sformatf(
          "filled block at %0d: %0d bits in %0d words, %0d words wanted",
          address,
          stream.size(),
          words.size(),
          length
          ));
    image.push_back(enf_fuse_codec::header_word(length, 1'b1));
    foreach (words[i]) image.push_back(words[i]);
    efuse.preload(address, image);
    note($sformatf("block at %0d: %0d records fill its %0d words", address, records.size(), length
         ));
    return FuseWords;
  endfunction

  // Random images, each loaded at boot or at run time. Across the loads the records end at every
  // bit of a word and the read latency takes every value from 1 to 12.
  task random_loads(input int unsigned count);
    for (int unsigned i = 0; i < count; i++) begin
      int unsigned address = 0;
      int unsigned latency = 1 + i % 12;
      int unsigned blocks = random_range(1, 3);
      int unsigned ending = random_range(0, 2);
      int unsigned leading = random_range(0, 3);
      string shape = "";
      enf_fuse_record_t records[$];
      fresh_image();

      // a cut header or a block without its done bit first
      case (leading)
        0: begin
          efuse.words[0] = enf_fuse_codec::header_word(random_range(1, 9), 1'b0) ^ 32'h0000_0400;
          address = 1;
          shape = " behind a cut header";
        end
        1: begin
          distinct_records(random_range(1, 4), records, 1'b0);
          address = preload_block(0, records, 1'b0);
          shape   = " behind a block without its done bit";
        end
        default: ;
      endcase

      // a zero slot mask after one to six words, or after many, or fewer than 16 bits left
      for (int unsigned b = 0; b < blocks; b++) begin
        int unsigned residue = b == 0 ? (i * 7) % WordWidth : random_range(0, WordWidth - 1);
        int unsigned spare;
        int unsigned spare_kind = random_range(0, 3);
        case (spare_kind)
          0: spare = 0;
          1: spare = random_range(20, 60);
          default: spare = random_range(1, 6);
        endcase
        if (address + 12 + spare > 200) spare = 0;
        address = shaped_block(address, random_range(4, 6), residue, spare,
                               b != 0 && random_range(0, 3) == 0);
      end

      // the array ends at a zero header, or at word 255 behind a zero mask or a full block
      if (ending == 1) begin
        address = shaped_block(address, random_range(4, 6), random_range(0, WordWidth - 1), 0, 1'b0,
                               1'b1);
        shape = {shape, ", the last block to word 255"};
      end else if (ending == 2) begin
        address = filled_block(address);
        shape   = {shape, ", records to the last bit of word 255"};
      end
      check(address <= FuseWords, $sformatf("random image %0d ends at word %0d", i, address));

      // the first load is at boot, so that later run-time loads start from a known end
      if (i == 0 || random_range(0, 1) == 0) begin
        boot_load($sformatf("random load %0d at boot, latency %0d%s", i, latency, shape), latency);
      end else begin
        runtime_load($sformatf("random load %0d at run time, latency %0d%s", i, latency, shape),
                     latency);
      end
    end
  endtask

  task body();
    int unsigned address;
    int unsigned random_count;
    enf_fuse_record_t records[$];
    fork
      watch_repairs();
    join_none
    wait_fuse_idle();

    // records that fill the array from word 0, or from further on, to the last bit of word 255
    if ($test$plusargs("fuse_end_full")) begin
      foreach (FullStarts[i]) begin
        fresh_image();
        if (FullStarts[i] != 0) begin
          efuse.words[0] = enf_fuse_codec::header_word(FullStarts[i] - 1, 1'b0);
          for (int unsigned a = 1; a < FullStarts[i]; a++) efuse.words[a] = random_word() | 32'h1;
        end
        void'(filled_block(FullStarts[i]));
        boot_load($sformatf("boot over records that fill words %0d to 255", FullStarts[i] + 1), 12);
      end
      check(loads_checked == $size(FullStarts), $sformatf(
            "%0d of %0d loads checked", loads_checked, $size(FullStarts)));
      return;
    end

    if ($value$plusargs("fuse_end_random=%d", random_count)) begin
      random_loads(random_count);
      check(loads_checked == random_count, $sformatf(
            "%0d of %0d loads checked", loads_checked, random_count));
      note($sformatf(
           "%0d loads, %0d held to the cycle of their last merge answer", loads_checked, exact_ends
           ));
      return;
    end

    // zero masks at the start of a word, across two words and inside a word, behind a cut
    // header and an undone block, with records of absent nodes before the last block
    fresh_image();
    efuse.words[0] = enf_fuse_codec::header_word(5, 1'b0) ^ 32'h0000_0400;
    address = shaped_block(1, 3, 0, 3);
    distinct_records(2, records, 1'b0);
    address = preload_block(address, records, 1'b0);
    address = shaped_block(address, 3, 30, 2);
    address = shaped_block(address, 3, 8, 4, 1'b1);
    address = shaped_block(address, 3, 12, 5);
    boot_load("boot over blocks that end at a zero slot mask", 1);

    // fewer than 16 bits left, none left, exactly 16 left and a mask at the last word's end
    fresh_image();
    address = shaped_block(0, 3, 20, 0);
    address = shaped_block(address, 2, 0, 0);
    address = shaped_block(address, 2, 16, 0);
    address = shaped_block(address, 3, 17, 0);
    address = shaped_block(address, 2, 28, 1);
    boot_load("boot over blocks that end with fewer than 16 bits left", 5);

    fresh_image();
    address = shaped_block(0, 3, 29, 6);
    address = shaped_block(address, 4, 31, 1);
    address = shaped_block(address, 2, 0, 1);
    address = shaped_block(address, 3, 24, 0);
    runtime_load("run-time load of masks across words and full words", 2);

    // the old bound counted the 120 unread words of the first block
    fresh_image();
    address = shaped_block(0, 3, 4, 120);
    address = shaped_block(address, 2, 20, 0);
    runtime_load("run-time load past 120 words that are not read", 12);

    // a block that ends at word 255 after a few records, so that the walk reads no end header
    fresh_image();
    address = shaped_block(0, 2, 9, 2);
    address = shaped_block(address, 3, 14, 0, 1'b0, 1'b1);
    check(address == FuseWords, $sformatf("last block ends at %0d, not at word 255", address));
    runtime_load("run-time load of a block that ends at word 255", 1);
    boot_load("boot over a block that ends at word 255", 12);

    check(loads_checked == 6, $sformatf("%0d of 6 loads checked", loads_checked));
    check(exact_ends != 0, "no load ended with the walk finished before its last merge answer");
    note($sformatf(
         "%0d loads, %0d held to the cycle of their last merge answer", loads_checked, exact_ends));
  endtask
endclass
