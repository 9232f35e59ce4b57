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
