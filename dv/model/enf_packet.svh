class enf_packet;
  logic [3:0] opcode;
  logic [1:0] dest_mode;
  logic [NodeIdWidth-1:0] dest;
  logic ret;
  logic [2:0] reserved;
  logic [LengthWidth-1:0] length;
  logic [WordWidth-1:0] payload[$];
  logic [WordWidth-1:0] trailer;
  enf_source_e source;

  // negative mutations
  bit bad_crc;
  bit bad_opcode;
  bit bad_dest;
  bit bad_reserved;
  bit bad_length;
  bit status_noret;
  logic [WordWidth-1:0] crc_flip;
  int truncate_after;
  int unsigned stall_cycles;
  int unsigned idle_before[$];

  string label;

  function new();
    opcode = OP_CAPTURE;
    dest_mode = DEST_BROADCAST;
    dest = '0;
    ret = 1'b0;
    reserved = '0;
    length = '0;
    trailer = '0;
    source = SRC_TEST_PORT;
    crc_flip = 32'h0000_0001;
    truncate_after = -1;
    stall_cycles = 0;
    label = "";
  endfunction

  function logic [WordWidth-1:0] header();
    return {opcode, dest_mode, dest, ret, reserved, length};
  endfunction

  function logic [WordWidth-1:0] good_crc();
    int unsigned crc;
    crc = enf_dpi_crc32(0, header());
    foreach (payload[i]) crc = enf_dpi_crc32(crc, payload[i]);
    return crc;
  endfunction

  // length is left as set, so a bad length keeps its own payload size
  function void finalize();
    trailer = good_crc();
    if (bad_crc) trailer ^= (crc_flip == '0) ? 32'h0000_0001 : crc_flip;
  endfunction

  function int unsigned word_count();
    return payload.size() + 2;
  endfunction

  function logic [WordWidth-1:0] word(input int unsigned index);
    if (index == 0) return header();
    if (index <= payload.size()) return payload[index-1];
    return trailer;
  endfunction

  function void set_idle_before(input int unsigned index, input int unsigned cycles);
    while (idle_before.size() <= index) idle_before.push_back(0);
    idle_before[index] = cycles;
  endfunction

  function int unsigned idle_words();
    int unsigned total = 0;
    foreach (idle_before[i]) total += idle_before[i];
    return total;
  endfunction

  function bit negative();
    return bad_crc || bad_opcode || bad_dest || bad_reserved || bad_length || status_noret ||
        truncate_after >= 0;
  endfunction

  function void encode(ref enf_tp_cycle_t cycles[$]);
    enf_tp_cycle_t cycle;
    for (int unsigned index = 0; index < word_count(); index++) begin
      if (truncate_after >= 0 && index == unsigned'(truncate_after)) begin
        cycle.valid = 1'b0;
        cycle.data  = '0;
        repeat (stall_cycles) cycles.push_back(cycle);
        return;
      end
      if (index < idle_before.size()) begin
        cycle.valid = 1'b0;
        cycle.data  = '0;
        repeat (idle_before[index]) cycles.push_back(cycle);
      end
      cycle.valid = 1'b1;
      cycle.data  = word(index);
      cycles.push_back(cycle);
    end
  endfunction

  function enf_packet copy();
    enf_packet other = new();
    other.opcode = opcode;
    other.dest_mode = dest_mode;
    other.dest = dest;
    other.ret = ret;
    other.reserved = reserved;
    other.length = length;
    other.payload = payload;
    other.trailer = trailer;
    other.source = source;
    other.bad_crc = bad_crc;
    other.bad_opcode = bad_opcode;
    other.bad_dest = bad_dest;
    other.bad_reserved = bad_reserved;
    other.bad_length = bad_length;
    other.status_noret = status_noret;
    other.crc_flip = crc_flip;
    other.truncate_after = truncate_after;
    other.stall_cycles = stall_cycles;
    other.idle_before = idle_before;
    other.label = label;
    return other;
  endfunction

  function string describe();
    string text;
    text = $sformatf(
        "%s %s dest=%0d ret=%0d len=%0d hdr=%08h",
        opcode_name(
            opcode
        ),
        mode_name(
            dest_mode
        ),
        dest,
        ret,
        length,
        header()
    );
    if (reserved != '0) text = {text, $sformatf(" reserved=%0d", reserved)};
    if (bad_crc) text = {text, " bad_crc"};
    if (truncate_after >= 0) begin
      text = {text, $sformatf(" stall_after=%0d stall=%0d", truncate_after, stall_cycles)};
    end
    if (idle_words() != 0) text = {text, $sformatf(" idle_words=%0d", idle_words())};
    if (label != "") text = {text, " [", label, "]"};
    return text;
  endfunction
endclass

class enf_stream_item;
  enf_item_kind_e kind;
  enf_packet packet;
  int unsigned idle_cycles;
  int unsigned node;
  bit value;
  int case_id;
  string name;

  function new(input enf_item_kind_e kind);
    this.kind = kind;
    idle_cycles = 0;
    node = 0;
    value = 1'b0;
    case_id = 0;
    name = "";
  endfunction
endclass
