class enf_packet_gen;
  int unsigned node_count;
  int unsigned stall_limit;
  longint unsigned seed_state;
  enf_stream_item items[$];
  int case_count;

  // production weights
  int unsigned weight_positive;
  int unsigned weight_negative;
  int unsigned weight_power;
  int unsigned weight_gap;
  int unsigned weight_cfg;
  int unsigned weight_status_unicast;
  int unsigned weight_status_summary;
  int unsigned weight_status_controller;
  int unsigned weight_stream;
  int unsigned weight_capture;
  int unsigned weight_mbist;
  int unsigned weight_repair;
  int unsigned weight_ctrl;
  int unsigned weight_header_error;
  int unsigned weight_bad_crc;
  int unsigned weight_stall;
  int unsigned weight_idle_words;

  // stream options
  bit allow_other_pages;
  bit allow_ctrl_clear;
  bit allow_enable;
  int unsigned items_min;
  int unsigned items_max;
  bit return_mode_used;

  int production_count[string];

  function new(input int node_count, input int unsigned seed);
    this.node_count = node_count;
    stall_limit = StallLimitReset;
    seed_state = 64'h9E37_79B9_7F4A_7C15 ^ longint'(seed);
    case_count = 0;
    weight_positive = 70;
    weight_negative = 20;
    weight_power = 5;
    weight_gap = 5;
    weight_cfg = 20;
    weight_status_unicast = 15;
    weight_status_summary = 10;
    weight_status_controller = 6;
    weight_stream = 20;
    weight_capture = 6;
    weight_mbist = 6;
    weight_repair = 5;
    weight_ctrl = 4;
    weight_header_error = 40;
    weight_bad_crc = 25;
    weight_stall = 8;
    weight_idle_words = 27;
    allow_other_pages = 1'b1;
    allow_ctrl_clear = 1'b1;
    allow_enable = 1'b0;
    items_min = 4;
    items_max = 16;
    return_mode_used = 1'b0;
  endfunction

  // splitmix64
  function int unsigned next();
    longint unsigned mixed;
    seed_state += 64'h9E37_79B9_7F4A_7C15;
    mixed = seed_state;
    mixed = (mixed ^ (mixed >> 30)) * 64'hBF58_476D_1CE4_E5B9;
    mixed = (mixed ^ (mixed >> 27)) * 64'h94D0_49BB_1331_11EB;
    mixed = mixed ^ (mixed >> 31);
    return mixed[31:0];
  endfunction

  function int unsigned below(input int unsigned bound);
    if (bound == 0) return 0;
    return next() % bound;
  endfunction

  function int unsigned between(input int unsigned low, input int unsigned high);
    if (high <= low) return low;
    return low + below(high - low + 1);
  endfunction

  function bit chance(input int unsigned percent);
    return below(100) < percent;
  endfunction

  function int pick(input int unsigned weights[$]);
    int unsigned total = 0;
    int unsigned draw;
    foreach (weights[i]) total += weights[i];
    draw = below(total);
    foreach (weights[i]) begin
      if (draw < weights[i]) return i;
      draw -= weights[i];
    end
    return 0;
  endfunction

  function void count(input string production);
    if (!production_count.exists(production)) production_count[production] = 0;
    production_count[production]++;
  endfunction

  function void report();
    $display("generator productions, seed state %016h:", seed_state);
    foreach (production_count[name]) $display("  %-28s %0d", name, production_count[name]);
  endfunction

  // items
  function void push_packet(input enf_packet packet);
    enf_stream_item item = new(ITEM_PACKET);
    item.packet = packet;
    items.push_back(item);
    count({"packet ", opcode_name(packet.opcode), " ", mode_name(packet.dest_mode)});
  endfunction

  function void push_idle(input int unsigned cycles);
    enf_stream_item item;
    if (cycles == 0) return;
    item = new(ITEM_IDLE);
    item.idle_cycles = cycles;
    items.push_back(item);
  endfunction

  function void push_power(input int unsigned node, input bit value);
    enf_stream_item item = new(ITEM_POWER);
    item.node  = node;
    item.value = value;
    items.push_back(item);
  endfunction

  function void push_enable(input int unsigned node, input bit value);
    enf_stream_item item = new(ITEM_ENABLE);
    item.node  = node;
    item.value = value;
    items.push_back(item);
  endfunction

  function void push_case(input string name);
    enf_stream_item item = new(ITEM_CASE);
    item.case_id = case_count;
    item.name = name;
    items.push_back(item);
    case_count++;
  endfunction

  function int unsigned gap_cycles();
    case (pick(
        '{40, 30, 20, 10}
    ))
      0: return 0;
      1: return 1;
      2: return between(2, 5);
      default: return between(6, 40);
    endcase
  endfunction

  // packet terminals
  function enf_packet make(input logic [3:0] opcode, input logic [1:0] mode,
                           input int unsigned dest, input bit ret);
    enf_packet packet = new();
    packet.opcode = opcode;
    packet.dest_mode = mode;
    packet.dest = dest[5:0];
    packet.ret = ret;
    return packet;
  endfunction

  function void close(input enf_packet packet);
    packet.length = packet.payload.size();
    packet.finalize();
  endfunction

  function logic [1:0] node_mode();
    return 2'(pick('{50, 25, 25}));
  endfunction

  function int unsigned node_dest(input logic [1:0] mode);
    if (mode == DEST_UNICAST) return below(node_count);
    if (mode == DEST_GROUP) return below(GroupCount);
    return 0;
  endfunction

  function bit return_flag();
    return chance(60);
  endfunction

  // places a field of width bits away from the fields already taken
  function int unsigned free_offset(input int unsigned width, input int unsigned taken[$]);
    for (int attempt = 0; attempt < 64; attempt++) begin
      int unsigned offset = below(32 - width + 1);
      bit clear = 1'b1;
      foreach (taken[i]) if (!fields_disjoint(offset, taken[i], width)) clear = 1'b0;
      if (clear) return offset;
    end
    for (int unsigned offset = 0; offset + width <= 32; offset += width) begin
      bit clear = 1'b1;
      foreach (taken[i]) if (!fields_disjoint(offset, taken[i], width)) clear = 1'b0;
      if (clear) return offset;
    end
    return 0;
  endfunction

  function void legal_cfg(output logic [WordWidth-1:0] words[3], input int mode_choice = -1);
    int unsigned mode;
    int unsigned width;
    int unsigned taken[$];
    int unsigned stim;
    int unsigned expect_offset;
    int unsigned mask;
    int unsigned ret;
    int unsigned chain_count;
    int unsigned div_min;
    mode  = (mode_choice >= 0) ? mode_choice : pick('{10, 45, 20, 25});
    width = between(1, 8);
    stim  = below(32 - width + 1);
    taken.push_back(stim);
    expect_offset = below(32);
    mask = below(32);
    ret = below(32);
    if (mode == SCAN_COMPARE) begin
      expect_offset = free_offset(width, taken);
      taken.push_back(expect_offset);
      mask = free_offset(width, taken);
    end
    if (mode == SCAN_RETURN) ret = free_offset(width, taken);
    chain_count = between(1, 64);
    div_min = (chain_count + width - 1) / width;

    words[0] = '0;
    words[0][4:0] = stim;
    words[0][8:5] = (mode == SCAN_OFF) ? below(16) : width;
    words[0][13:9] = expect_offset;
    words[0][18:14] = mask;
    words[0][23:19] = ret;
    words[0][25:24] = mode;
    words[1] = '0;
    words[1][15:0] = chance(80) ? between(1, 4096) : between(1, 65535);
    words[1][22:16] = chain_count;
    words[1][29:23] = between(div_min, 64);
    words[2] = '0;
    words[2][7:0] = below(256);
    words[2][10:8] = between(1, 4);
    words[2][15:11] = between(1, 31);
    words[2][31:16] = next();
    if (mode == SCAN_RETURN) return_mode_used = 1'b1;
  endfunction

  // one rule broken, the rest legal
  function void refused_cfg(output logic [WordWidth-1:0] words[3]);
    int unsigned rule;
    int unsigned width;
    int unsigned div;
    legal_cfg(words, pick('{0, 50, 25, 25}));
    rule = below(12);
    count($sformatf("cfg refused rule %0d", rule));
    case (rule)
      0: words[0][31:26] = between(1, 63);
      1: words[1][31:30] = between(1, 3);
      2: words[0][8:5] = chance(50) ? 0 : between(9, 15);
      3: begin
        width = between(2, 8);
        words[0][8:5] = width;
        words[0][4:0] = between(32 - width + 1, 31);
      end
      4: words[1][22:16] = chance(50) ? 0 : between(65, 127);
      5: words[1][15:0] = 0;
      6: words[1][29:23] = chance(50) ? 0 : between(65, 127);
      7: begin
        width = between(1, 7);
        div = between(1, 63 / width);
        words[0][8:5] = width;
        words[0][4:0] = below(32 - width + 1);
        words[0][25:24] = SCAN_LOAD;
        words[1][29:23] = div;
        words[1][22:16] = between(div * width + 1, 64);
      end
      8: words[2][10:8] = chance(50) ? 0 : between(5, 7);
      9: words[2][15:11] = 0;
      10: begin
        width = between(1, 8);
        words[0][25:24] = SCAN_COMPARE;
        words[0][8:5] = width;
        words[0][4:0] = below(32 - width + 1);
        words[0][13:9] = below(32 - width + 1);
        words[0][18:14] = below(32 - width + 1);
        case (below(
            3
        ))
          0: words[0][13:9] = words[0][4:0] + below(width);
          1: words[0][18:14] = words[0][4:0] + below(width);
          default: words[0][18:14] = words[0][13:9];
        endcase
        if (32'(words[0][13:9]) + width > 32) words[0][13:9] = 32 - width;
        if (32'(words[0][18:14]) + width > 32) words[0][18:14] = 32 - width;
        if (fields_disjoint(
                words[0][4:0], words[0][13:9], width
            ) && fields_disjoint(
                words[0][4:0], words[0][18:14], width
            ) && fields_disjoint(
                words[0][13:9], words[0][18:14], width
            )) begin
          words[0][18:14] = words[0][4:0];
        end
      end
      default: begin
        width = between(1, 8);
        words[0][25:24] = SCAN_RETURN;
        words[0][8:5] = width;
        words[0][4:0] = below(32 - width + 1);
        words[0][23:19] = words[0][4:0] + below(width);
        if (32'(words[0][23:19]) + width > 32) words[0][23:19] = words[0][4:0];
      end
    endcase
  endfunction

  function enf_packet cfg_packet(input logic [1:0] mode, input int unsigned dest, input bit ret,
                                 input bit legal);
    enf_packet packet = make(OP_CFG, mode, dest, ret);
    logic [WordWidth-1:0] words[3];
    if (legal) legal_cfg(words);
    else refused_cfg(words);
    count(legal ? "cfg legal" : "cfg refused");
    foreach (words[i]) packet.payload.push_back(words[i]);
    packet.label = legal ? "cfg" : "cfg refused";
    close(packet);
    return packet;
  endfunction

  function logic [WordWidth-1:0] page_select(input int unsigned page, input bit clear_lost);
    logic [WordWidth-1:0] word;
    word = '0;
    word[3:0] = page;
    word[30:4] = chance(25) ? next() : '0;
    word[31] = clear_lost;
    return word;
  endfunction

  function enf_packet status_unicast(input int unsigned node, input int unsigned page,
                                     input bit clear_lost);
    enf_packet packet = make(OP_STATUS, DEST_UNICAST, node, 1'b1);
    packet.payload.push_back(page_select(page, clear_lost));
    repeat (PageWords) packet.payload.push_back(next());
    packet.label = $sformatf("status page %0d%s", page, clear_lost ? " clear_lost" : "");
    close(packet);
    return packet;
  endfunction

  function enf_packet status_summary(input logic [1:0] mode, input int unsigned group);
    enf_packet packet = make(OP_STATUS, mode, (mode == DEST_GROUP) ? group : 0, 1'b1);
    packet.payload.push_back(next());
    repeat (node_count) packet.payload.push_back(next());
    packet.label = "summary";
    close(packet);
    return packet;
  endfunction

  function enf_packet status_controller(input int unsigned page);
    enf_packet packet = make(OP_STATUS, DEST_CONTROLLER, 0, 1'b1);
    packet.payload.push_back(page_select(page, chance(10)));
    repeat (PageWords) packet.payload.push_back(next());
    packet.label = "controller status";
    close(packet);
    return packet;
  endfunction

  function enf_packet stream_packet(input logic [1:0] mode, input int unsigned dest, input bit ret,
                                    input int unsigned data_words);
    enf_packet packet = make(OP_STREAM, mode, dest, ret && !return_mode_used);
    logic [WordWidth-1:0] prefix;
    prefix = next();
    prefix[31:28] = '0;
    packet.payload.push_back(prefix);
    packet.payload.push_back({16'h0000, 16'(next())});
    repeat (data_words) packet.payload.push_back(next());
    packet.label = "stream";
    close(packet);
    return packet;
  endfunction

  function enf_packet capture_packet(input logic [1:0] mode, input int unsigned dest,
                                     input bit ret);
    enf_packet packet = make(OP_CAPTURE, mode, dest, ret);
    packet.label = "capture";
    close(packet);
    return packet;
  endfunction

  function enf_packet mbist_packet(input logic [1:0] mode, input int unsigned dest, input bit ret);
    enf_packet packet = make(OP_MBIST, mode, dest, ret);
    logic [WordWidth-1:0] control;
    packet.payload.push_back(next());
    control = '0;
    control[2:0] = between(1, 4);
    control[7:4] = between(1, 15);
    control[8] = chance(50);
    control[11:9] = below(3);
    control[15:12] = between(1, 8);
    packet.payload.push_back(control);
    repeat (MarchElements) begin
      logic [WordWidth-1:0] element;
      element = '0;
      element[1:0] = below(3);
      element[3:2] = below(4);
      element[6:4] = below(4);
      element[9:7] = below(4);
      element[12:10] = below(4);
      element[15:13] = below(4);
      packet.payload.push_back(element);
    end
    packet.label = "mbist";
    close(packet);
    return packet;
  endfunction

  function enf_packet repair_packet(input logic [1:0] mode, input int unsigned dest, input bit ret);
    enf_packet packet = make(OP_REPAIR, mode, dest, ret);
    packet.payload.push_back(32'(between(1, 2)));
    packet.label = "repair";
    close(packet);
    return packet;
  endfunction

  function enf_packet ctrl_packet(input int unsigned command, input bit ret);
    enf_packet packet = make(OP_CTRL, DEST_CONTROLLER, 0, ret);
    packet.payload.push_back(32'(command));
    packet.label = $sformatf("ctrl %0d", command);
    close(packet);
    return packet;
  endfunction

  // positive productions
  function enf_packet positive();
    logic [1:0] mode;
    mode = node_mode();
    case (pick(
        '{
            weight_cfg,
            weight_status_unicast,
            weight_status_summary,
            weight_status_controller,
            weight_stream,
            weight_capture,
            weight_mbist,
            weight_repair,
            weight_ctrl
        }
    ))
      0: return cfg_packet(mode, node_dest(mode), return_flag(), chance(75));
      1: begin
        int unsigned page = (allow_other_pages && chance(15)) ? between(1, 15) : 0;
        return status_unicast(below(node_count), page, chance(30));
      end
      2: begin
        if (chance(50)) return status_summary(DEST_BROADCAST, 0);
        return status_summary(DEST_GROUP, below(GroupCount));
      end
      3: return status_controller((allow_other_pages && chance(15)) ? between(1, 15) : 0);
      4: begin
        int unsigned words = chance(85) ? below(24) : between(24, 200);
        return stream_packet(mode, node_dest(mode), return_flag(), words);
      end
      5: return capture_packet(mode, node_dest(mode), return_flag());
      6: return mbist_packet(mode, node_dest(mode), return_flag());
      7: return repair_packet(mode, node_dest(mode), return_flag());
      default: begin
        int unsigned command = between(1, 4);
        if (allow_ctrl_clear && chance(40)) command = CTRL_CLEAR_ERRORS;
        return ctrl_packet(command, return_flag());
      end
    endcase
  endfunction

  // header errors, one kind or several at once to exercise the priority
  function enf_packet header_error_packet(input int kind);
    enf_packet   packet = positive();
    int unsigned payload_words;
    case (kind)
      ERR_OPCODE: begin
        packet.opcode = chance(30) ? 4'd0 : 4'(between(8, 15));
        packet.bad_opcode = 1'b1;
      end
      ERR_DEST: begin
        packet.bad_dest = 1'b1;
        case (below(
            5
        ))
          0: begin
            if (packet.opcode == OP_CTRL) packet.dest_mode = node_mode();
            else if (packet.opcode == OP_STATUS) packet.dest_mode = DEST_BROADCAST;
            else packet.dest_mode = DEST_CONTROLLER;
            if (packet.opcode == OP_STATUS) packet.dest = between(1, 63);
            else packet.dest = '0;
          end
          1: begin
            if (packet.opcode == OP_CTRL) packet.opcode = OP_CFG;
            packet.dest_mode = DEST_UNICAST;
            if (node_count >= MaxNodeCount) begin
              packet.dest_mode = DEST_GROUP;
              packet.dest = between(16, 63);
            end else begin
              packet.dest = between(node_count, 63);
            end
          end
          2: begin
            if (packet.opcode == OP_CTRL) packet.opcode = OP_STREAM;
            packet.dest_mode = DEST_GROUP;
            packet.dest = between(16, 63);
          end
          3: begin
            if (packet.opcode == OP_CTRL) packet.opcode = OP_CAPTURE;
            packet.dest_mode = DEST_BROADCAST;
            packet.dest = between(1, 63);
          end
          default: begin
            packet.opcode = chance(50) ? OP_CTRL : OP_STATUS;
            packet.dest_mode = DEST_CONTROLLER;
            packet.dest = between(1, 63);
          end
        endcase
      end
      ERR_RESERVED: begin
        packet.reserved = between(1, 7);
        packet.bad_reserved = 1'b1;
      end
      ERR_LENGTH: begin
        payload_words = packet.payload.size();
        packet.bad_length = 1'b1;
        if (packet.opcode == OP_STREAM) begin
          payload_words = below(2);
        end else if (chance(50)) begin
          payload_words = payload_words + between(1, 3);
        end else if (payload_words > 0) begin
          payload_words = below(payload_words);
        end else begin
          payload_words = between(1, 3);
        end
        while (packet.payload.size() > payload_words) void'(packet.payload.pop_back());
        while (packet.payload.size() < payload_words) packet.payload.push_back(next());
        packet.length = payload_words;
        if (packet.opcode != OP_STREAM && chance(10)) packet.length = 16'hFFFF;
        packet.finalize();
        packet.label = {packet.label, " bad length"};
        return packet;
      end
      default: begin
        packet = status_unicast(below(node_count), 0, chance(30));
        packet.ret = 1'b0;
        packet.status_noret = 1'b1;
      end
    endcase
    packet.length = packet.payload.size();
    packet.finalize();
    packet.label = {packet.label, " ", error_name(kind)};
    return packet;
  endfunction

  function enf_packet combined_error_packet();
    enf_packet packet = header_error_packet(pick('{0, 30, 30, 0, 20, 20}));
    packet.reserved = chance(60) ? 3'(between(1, 7)) : packet.reserved;
    packet.bad_reserved = packet.reserved != '0;
    if (chance(40)) packet.ret = 1'b0;
    if (packet.opcode != OP_STREAM || chance(50)) packet.length = packet.length + 16'd1;
    packet.finalize();
    packet.label = {packet.label, " combined"};
    return packet;
  endfunction

  // negative productions
  function void negative();
    enf_packet packet;
    case (pick(
        '{weight_header_error, weight_bad_crc, weight_stall, weight_idle_words}
    ))
      0: begin
        if (chance(20)) begin
          packet = combined_error_packet();
          count("header error combined");
        end else begin
          int kind = between(ERR_OPCODE, ERR_STATUS_NORET);
          packet = header_error_packet(kind);
          count({"header error ", error_name(kind)});
        end
        push_packet(packet);
        // the port must idle for one cycle before the next header is seen
        if (chance(85)) push_idle(between(1, 4));
      end
      1: begin
        packet = positive();
        packet.bad_crc = 1'b1;
        packet.crc_flip = (next() == 0) ? 32'h8000_0000 : next();
        if (packet.crc_flip == '0) packet.crc_flip = 32'h1;
        packet.finalize();
        packet.label = {packet.label, " bad crc"};
        count("bad crc");
        push_packet(packet);
      end
      2: begin
        packet = positive();
        packet.truncate_after = between(1, packet.word_count() - 1);
        packet.stall_cycles = stall_limit + between(2, 6);
        packet.label = {packet.label, " stall"};
        count("stall truncation");
        push_packet(packet);
      end
      default: begin
        packet = positive();
        repeat (between(
            1, 4
        )) begin
          int unsigned index = between(1, packet.word_count() - 1);
          case (pick(
              '{80, 12, 8}
          ))
            0: begin
              packet.set_idle_before(index, between(1, 8));
              count("idle words short");
            end
            1: begin
              packet.set_idle_before(index, stall_limit - 1);
              count("idle words limit-1");
            end
            default: begin
              packet.set_idle_before(index, stall_limit);
              count("idle words limit");
            end
          endcase
        end
        packet.label = {packet.label, " idle words"};
        push_packet(packet);
      end
    endcase
  endfunction

  // power cycles, some of them while a long frame is still on the ring
  function void power_production();
    int unsigned node = below(node_count);
    int choice = pick('{35, 35, 15, allow_enable ? 15 : 0});
    count($sformatf("power production %0d", choice));
    case (choice)
      0: begin
        push_power(node, 1'b0);
        push_idle(between(0, 30));
        if (chance(50)) push_packet(status_summary(DEST_BROADCAST, 0));
        push_power(node, 1'b1);
      end
      1: begin
        push_packet(status_summary(DEST_BROADCAST, 0));
        push_power(node, 1'b0);
        push_idle(between(0, 12));
        push_power(node, 1'b1);
      end
      2: begin
        push_power(node, 1'b0);
        push_packet(status_unicast(node, 0, 1'b0));
        push_power(node, 1'b1);
      end
      default: begin
        push_enable(node, 1'b0);
        push_idle(between(0, 20));
        if (chance(50)) push_packet(status_unicast(node, 0, 1'b0));
        else push_packet(status_summary(DEST_BROADCAST, 0));
        push_enable(node, 1'b1);
      end
    endcase
  endfunction

  function void body(input bit positive_only);
    int unsigned length = between(items_min, items_max);
    repeat (length) begin
      int choice;
      if (positive_only) choice = pick('{weight_positive, 0, 0, weight_gap});
      else choice = pick('{weight_positive, weight_negative, weight_power, weight_gap});
      case (choice)
        0: push_packet(positive());
        1: negative();
        2: power_production();
        default: push_idle(between(1, 80));
      endcase
      push_idle(gap_cycles());
    end
  endfunction

  function void setup();
    repeat (between(
        0, 4
    )) begin
      logic [1:0] mode = node_mode();
      push_packet(cfg_packet(mode, node_dest(mode), return_flag(), 1'b1));
      push_idle(gap_cycles());
    end
  endfunction

  // whole observable state: page 0 of every node, the summary and the controller frame
  function void state_dump(ref enf_stream_item out[$]);
    enf_stream_item saved[$];
    enf_stream_item dump [$];
    saved = items;
    items.delete();
    push_state_dump();
    dump  = items;
    items = saved;
    foreach (dump[i]) out.push_back(dump[i]);
  endfunction

  function void push_state_dump();
    push_idle(2);
    for (int unsigned node = 0; node < node_count; node++) begin
      enf_packet packet = status_unicast(node, 0, 1'b0);
      packet.label = "state page 0";
      push_packet(packet);
    end
    push_packet(status_summary(DEST_BROADCAST, 0));
    push_packet(status_controller(0));
    push_idle(2);
  endfunction

  function void build_case(input bit positive_only);
    push_case(positive_only ? "positive" : "mixed");
    setup();
    body(positive_only);
    push_state_dump();
  endfunction

  function void build_stream(input int unsigned cases, input bit positive_only);
    repeat (cases) build_case(positive_only);
  endfunction
endclass
