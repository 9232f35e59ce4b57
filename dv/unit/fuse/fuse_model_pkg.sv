package fuse_model_pkg;

  localparam int unsigned ArrayWords = 256;
  localparam int unsigned Memories = 32;
  localparam int unsigned Slots = 4;

  // one memory's record as the specification lays it out
  typedef struct {
    int unsigned node;
    int unsigned memory;
    bit [3:0]    mask;
    int unsigned address[4];
  } record_t;

  typedef struct packed {
    bit [5:0] node;
    bit [4:0] memory;
    bit [1:0] slot;
    bit [8:0] address;
  } merge_t;

  typedef bit bit_queue_t[$];
  typedef int unsigned word_queue_t[$];

  // outcome of a walk over an image. must_read marks the words that the load reads, and may_read
  // adds those accepted read or skipped: the rest of a block behind a failed record, looser than
  // the two words that the specification allows, and the blocks after it.
  typedef struct {
    merge_t      merges[$];
    int unsigned array_end;
    bit          load_error;
    bit          header_error;
    int unsigned partial_headers;
    bit          must_read[ArrayWords];
    bit          may_read[ArrayWords];
    int unsigned reads_min;
    int unsigned reads_max;
  } walk_t;

  function automatic int unsigned slot_width(int unsigned slot);
    return slot < 2 ? 9 : 8;
  endfunction

  function automatic int unsigned record_bits(bit [3:0] mask);
    int unsigned bits = 16;
    for (int unsigned slot = 0; slot < Slots; slot++) begin
      if (mask[slot]) bits += slot_width(slot);
    end
    return bits;
  endfunction

  function automatic void push_field(ref bit_queue_t stream, input int unsigned value,
                                     input int unsigned width);
    for (int unsigned position = 0; position < width; position++) begin
      stream.push_back(bit'((value >> position) & 1));
    end
  endfunction

  // fields lowest bit first, then the even parity bit
  function automatic void encode_record(ref bit_queue_t stream, input record_t record,
                                        input bit flip_parity = 0);
    bit_queue_t bits;
    bit parity = 0;
    push_field(bits, 32'(record.mask), 4);
    push_field(bits, record.memory, 5);
    push_field(bits, record.node, 6);
    for (int unsigned slot = 0; slot < Slots; slot++) begin
      if (record.mask[slot]) push_field(bits, record.address[slot], slot_width(slot));
    end
    foreach (bits[index]) parity ^= bits[index];
    bits.push_back(parity ^ flip_parity);
    foreach (bits[index]) stream.push_back(bits[index]);
  endfunction

  function automatic word_queue_t pack_words(bit_queue_t stream);
    word_queue_t words;
    int unsigned count = (stream.size() + 31) / 32;
    for (int unsigned word = 0; word < count; word++) begin
      int unsigned value = 0;
      for (int unsigned position = 0; position < 32; position++) begin
        int unsigned index = word * 32 + position;
        if (index < stream.size() && stream[index]) value |= 32'(1) << position;
      end
      words.push_back(value);
    end
    return words;
  endfunction

  function automatic int unsigned block_header(int unsigned length, bit done);
    return (int'(done) << 31) | ((~length & 32'hFF) << 8) | (length & 32'hFF);
  endfunction

  // header word then record words
  function automatic word_queue_t build_block(record_t records[$], bit done,
                                              int unsigned flip_record = 32'hFFFF_FFFF);
    bit_queue_t  stream;
    word_queue_t words;
    word_queue_t block;
    foreach (records[index]) encode_record(stream, records[index], index == flip_record);
    words = pack_words(stream);
    block.push_back(block_header(words.size(), done));
    foreach (words[index]) block.push_back(words[index]);
    return block;
  endfunction

  typedef enum {
    HEADER_END,
    HEADER_BLOCK,
    HEADER_PARTIAL,
    HEADER_BAD
  } header_kind_e;

  // a cut-short header has its done bit and reserved bits clear and a wrong complement
  function automatic header_kind_e header_kind(int unsigned header, int unsigned addr);
    int unsigned length = header & 32'hFF;
    bit complement = ((header >> 8) & 32'hFF) == (~length & 32'hFF);
    bit reserved = ((header >> 16) & 32'h7FFF) != 0;
    bit done = header[31];
    if (header == 0) return HEADER_END;
    if (reserved) return HEADER_BAD;
    if (!complement) return done ? HEADER_BAD : HEADER_PARTIAL;
    if (addr + 1 + length > ArrayWords) return HEADER_BAD;
    return HEADER_BLOCK;
  endfunction

  function automatic int unsigned take_bits(int unsigned image[ArrayWords], int unsigned first,
                                            int unsigned position, int unsigned width);
    int unsigned value = 0;
    for (int unsigned offset = 0; offset < width; offset++) begin
      int unsigned index = position + offset;
      int unsigned word = image[first+index/32];
      value |= ((word >> (index % 32)) & 1) << offset;
    end
    return value;
  endfunction

  // the load as the specification describes it
  function automatic walk_t walk_image(int unsigned image[ArrayWords], int unsigned node_count);
    walk_t       walk;
    int unsigned addr = 0;
    bit          stopped = 0;
    walk.load_error = 0;
    walk.header_error = 0;
    walk.partial_headers = 0;
    walk.array_end = ArrayWords;
    foreach (walk.must_read[index]) begin
      walk.must_read[index] = 0;
      walk.may_read[index]  = 0;
    end
    while (addr < ArrayWords) begin
      int unsigned  header = image[addr];
      int unsigned  length = header & 32'hFF;
      int unsigned  next = addr + 1 + length;
      header_kind_e kind = header_kind(header, addr);
      walk.must_read[addr] = 1;
      walk.may_read[addr]  = 1;
      if (kind == HEADER_END) begin
        walk.array_end = addr;
        break;
      end
      if (kind == HEADER_BAD) begin
        walk.header_error = 1;
        walk.array_end = addr;
        break;
      end
      if (kind == HEADER_PARTIAL) begin
        walk.partial_headers++;
        addr++;
        continue;
      end
      if (header[31] && stopped) begin
        for (int unsigned index = 1; index <= length; index++) walk.may_read[addr+index] = 1;
      end
      if (header[31] && !stopped && length > 0) begin
        int unsigned position = 0;
        int unsigned total = 32 * length;
        int unsigned needed = 0;

        // a zero mask is read to its last bit, a short tail ends at the last record
        forever begin
          bit          [3:0] mask;
          int unsigned       bits;
          int unsigned       node;
          int unsigned       memory;
          int unsigned       parity;
          int unsigned       cursor;
          merge_t            found  [$];
          if (total - position < 16) begin
            needed = position;
            break;
          end
          mask = 4'(take_bits(image, addr + 1, position, 4));
          bits = record_bits(mask);
          if (mask == 0) begin
            needed = position + 4;
            break;
          end
          if (bits > total - position) begin
            stopped = 1;
            walk.load_error = 1;
            needed = position + 4;
            break;
          end
          memory = take_bits(image, addr + 1, position + 4, 5);
          node   = take_bits(image, addr + 1, position + 9, 6);
          parity = 0;
          for (int unsigned offset = 0; offset < bits; offset++) begin
            parity ^= take_bits(image, addr + 1, position + offset, 1);
          end
          if (parity != 0) begin
            stopped = 1;
            walk.load_error = 1;
            needed = position + bits;
            break;
          end
          cursor = position + 15;
          for (int unsigned slot = 0; slot < Slots; slot++) begin
            if (mask[slot]) begin
              merge_t merge;
              merge.node = 6'(node);
              merge.memory = 5'(memory);
              merge.slot = 2'(slot);
              merge.address = 9'(take_bits(image, addr + 1, cursor, slot_width(slot)));
              cursor += slot_width(slot);
              found.push_back(merge);
            end
          end
          if (node < node_count) begin
            foreach (found[index]) walk.merges.push_back(found[index]);
          end
          position += bits;
        end
        for (int unsigned index = 1; index <= length; index++) begin
          if (index <= (needed + 31) / 32) walk.must_read[addr+index] = 1;
          if (index <= (needed + 31) / 32 || stopped) walk.may_read[addr+index] = 1;
        end
      end
      addr = next;
    end
    walk.reads_min = 0;
    walk.reads_max = 0;
    foreach (walk.must_read[index]) begin
      walk.reads_min += int'(walk.must_read[index]);
      walk.reads_max += int'(walk.may_read[index]);
    end
    return walk;
  endfunction

endpackage
