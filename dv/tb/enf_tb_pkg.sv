package enf_tb_pkg;
  timeunit 1ps; timeprecision 1ps;

  import enf_pkg::*;

  import "DPI-C" function int unsigned enf_dpi_crc32(
    input int unsigned crc,
    input int unsigned word
  );

  typedef logic [WordWidth-1:0] enf_word_t;
  typedef enf_word_t enf_words_t[$];

  // time base
  longint unsigned cycle_count;

  // check tally
  int unsigned checks_passed;
  int unsigned checks_failed;
  int unsigned failure_print_limit = 40;

  function automatic void check(input bit ok, input string what);
    if (ok) begin
      checks_passed++;
    end else begin
      checks_failed++;
      if (checks_failed <= failure_print_limit) begin
        $display("CHECK FAILED cycle=%0d %s", cycle_count, what);
      end
    end
  endfunction

  function automatic void note(input string text);
    $display("[%0d] %s", cycle_count, text);
  endfunction

  // seeded generator, independent of the simulator's own
  longint unsigned random_state = 64'h9E37_79B9_7F4A_7C15;

  function automatic void random_seed(input int unsigned seed);
    random_state = 64'h9E37_79B9_7F4A_7C15 ^ (longint'(seed) << 17) ^ longint'(seed);
    if (random_state == 0) random_state = 1;
  endfunction

  function automatic enf_word_t random_word();
    random_state ^= random_state << 13;
    random_state ^= random_state >> 7;
    random_state ^= random_state << 17;
    return random_state[47:16];
  endfunction

  function automatic int unsigned random_range(input int unsigned low, input int unsigned high);
    if (high <= low) return low;
    return low + (random_word() % (high - low + 1));
  endfunction

  // crc through zlib
  function automatic enf_word_t packet_crc(input enf_words_t words);
    int unsigned crc = 0;
    foreach (words[i]) crc = enf_dpi_crc32(crc, words[i]);
    return crc;
  endfunction

  // packet building
  function automatic enf_word_t make_header(input enf_opcode_e opcode, input enf_dest_mode_e mode,
                                            input int unsigned dest, input bit ret,
                                            input int unsigned length);
    enf_header_t header;
    header.opcode = opcode;
    header.dest_mode = mode;
    header.dest = 6'(dest);
    header.ret = ret;
    header.reserved = '0;
    header.length = LengthWidth'(length);
    return header;
  endfunction

  function automatic enf_words_t make_packet(input enf_word_t header, input enf_words_t payload);
    enf_words_t words;
    words.push_back(header);
    foreach (payload[i]) words.push_back(payload[i]);
    words.push_back(packet_crc(words));
    return words;
  endfunction


  // efuse array, shared by the macro model and the tests
  class enf_efuse_state;
    enf_word_t       words         [FuseWords];
    enf_word_t       stuck         [FuseWords];
    int unsigned     latency_min;
    int unsigned     latency_max;
    int unsigned     pulse_setting;
    int unsigned     reads;
    int unsigned     read_addresses[$];
    int unsigned     pulses;
    int unsigned     pulses_cut;
    int unsigned     stuck_pulses;
    int unsigned     violations;
    longint unsigned first_read_edge;
    longint unsigned last_read_edge;
    bit              trace;
    longint unsigned latency_state;

    function new();
      latency_state = 64'h2545_F491_4F6C_DD1D;
      latency_min = 1;
      latency_max = 12;
      pulse_setting = 32'h0000_0F00;
      trace = $test$plusargs("trace_fuse");
      erase();
    endfunction

    function void erase();
      foreach (words[i]) words[i] = '0;
      foreach (stuck[i]) stuck[i] = '0;
      reads = 0;
      read_addresses.delete();
      pulses = 0;
      pulses_cut = 0;
      stuck_pulses = 0;
      violations = 0;
    endfunction

    function void preload(input int unsigned address, input enf_words_t image);
      foreach (image[i]) if (address + i < FuseWords) words[address+i] = image[i];
    endfunction

    function void mark_stuck(input int unsigned address, input int unsigned bit_index);
      stuck[address][bit_index] = 1'b1;
    endfunction

    // a setting of 0 acts as 1
    function int unsigned pulse_cycles();
      return (pulse_setting[15:0] == 0) ? 1 : int'(pulse_setting[15:0]);
    endfunction

    // own generator, so that the read latencies leave the stimulus sequence alone
    function int unsigned draw_latency();
      latency_state ^= latency_state << 13;
      latency_state ^= latency_state >> 7;
      latency_state ^= latency_state << 17;
      if (latency_max <= latency_min) return latency_min;
      return latency_min + int'(latency_state[40:20] % (latency_max - latency_min + 1));
    endfunction

    function void violation(input string what);
      violations++;
      check(1'b0, {"efuse: ", what});
    endfunction
  endclass

  enf_efuse_state efuse = new();

  // per-hop records
  typedef struct {
    longint unsigned sample_edge;
    enf_word_t       header;
    enf_source_e     source;
  } enf_hop_record_t;

  enf_hop_record_t hop_records[MaxNodeCount][$];
  bit hop_recording;
  longint unsigned hop_words_checked;
  int unsigned hop_violations;

  function automatic void hop_record(input int unsigned node, input longint unsigned sample_edge,
                                     input enf_word_t header, input enf_source_e source);
    enf_hop_record_t record;
    if (!hop_recording || node >= MaxNodeCount) return;
    record.sample_edge = sample_edge;
    record.header = header;
    record.source = source;
    hop_records[node].push_back(record);
  endfunction

  // kinds leaving the tail, kept for the egress framing
  int unsigned tail_node = MaxNodeCount - 1;
  enf_ring_word_t tail_words[16];
  longint unsigned tail_edges[16];

  function automatic void tail_record(input longint unsigned sample_edge,
                                      input enf_ring_word_t word);
    tail_words[4'(sample_edge)] = word;
    tail_edges[4'(sample_edge)] = sample_edge;
  endfunction

  function automatic bit tail_lookup(input longint unsigned sample_edge,
                                     output enf_ring_word_t word);
    word = tail_words[4'(sample_edge)];
    return tail_edges[4'(sample_edge)] == sample_edge;
  endfunction

  // TAP bridge words leaving node 0, from which the ingress transfer edge is known
  enf_ring_word_t head_tap_words[$];
  longint unsigned head_tap_edges[$];

  function automatic void head_record(input longint unsigned sample_edge,
                                      input enf_ring_word_t word);
    if (word.valid && word.source == SRC_TAP) begin
      head_tap_words.push_back(word);
      head_tap_edges.push_back(sample_edge);
    end
  endfunction

  // last edge that loaded a new value into any repair register output
  longint unsigned repair_change_edge;
  int unsigned repair_changes;
  enf_repair_reg_t repair_outputs[MaxNodeCount][MemPerNode];

  function automatic void hop_violation(input string what);
    hop_violations++;
    if (hop_violations <= 20) $display("HOP VIOLATION cycle=%0d %s", cycle_count, what);
  endfunction

  function automatic void hop_clear();
    foreach (hop_records[node]) hop_records[node].delete();
  endfunction

  // first edge at which the header is seen leaving the node's hop register after an edge
  function automatic longint hop_find(input int unsigned node, input enf_word_t header,
                                      input longint unsigned after_edge);
    foreach (hop_records[node][i]) begin
      if (hop_records[node][i].sample_edge > after_edge && hop_records[node][i].header == header) begin
        return longint'(hop_records[node][i].sample_edge);
      end
    end
    return -1;
  endfunction

endpackage
