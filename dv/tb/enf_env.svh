class enf_env;
  virtual enf_tb_if vif;
  int unsigned      node_count;
  bit               enable_axis;
  bit               enable_compare;
  int unsigned      seed;
  enf_ref_model     model;
  enf_scoreboard    scoreboard;
  enf_packet_gen    generator;
  enf_tp_driver     driver;
  enf_tp_monitor    monitor;
  int               case_count;

  function new(input virtual enf_tb_if vif, input int unsigned node_count, input bit enable_compare,
               input bit enable_axis, input int unsigned seed);
    this.vif = vif;
    this.node_count = node_count;
    this.enable_compare = enable_compare;
    this.enable_axis = enable_axis;
    this.seed = seed;
    model = new(int'(node_count), enable_axis, enable_compare);
    scoreboard = new(model);
    generator = new(int'(node_count), seed);
    generator.allow_enable = 1'b1;
    driver = new(vif, model, scoreboard);
    monitor = new(vif, scoreboard);
  endfunction

  // power-up sequence
  task start();
    // a falling edge at time zero resets every flop from its random initial state
    vif.rst_n = 1'b1;
    vif.trst_n = 1'b1;
    #1;
    vif.rst_n = 1'b0;
    vif.trst_n = 1'b0;
    vif.tp_in_valid = 1'b0;
    vif.tp_in_data = '0;
    vif.node_power_on = '1;
    vif.node_enable = '1;
    vif.node_enable_forced = 1'b0;
    hop_recording = 1'b1;
    fork
      driver.run();
      monitor.run();
    join_none
    repeat (4) @(negedge vif.clk);
    vif.trst_n = 1'b1;
    driver.push_reset(1'b0);
    driver.push_idle(20);
    driver.wait_idle();
  endtask

  // core reset from the driver queue, so that the model sees the same edges
  function void core_reset(input int unsigned low_cycles);
    driver.push_reset(1'b1);
    driver.push_idle(low_cycles);
    driver.push_reset(1'b0);
  endfunction

  task tap_reset(input int unsigned low_cycles);
    @(negedge vif.clk);
    vif.trst_n = 1'b0;
    repeat (low_cycles) @(negedge vif.clk);
    vif.trst_n = 1'b1;
  endtask

  // packets
  function enf_packet make_packet(input enf_opcode_e opcode, input enf_dest_mode_e mode,
                                  input int unsigned dest, input bit ret,
                                  input enf_words_t payload);
    enf_packet packet = new();
    packet.opcode = opcode;
    packet.dest_mode = mode;
    packet.dest = 6'(dest);
    packet.ret = ret;
    packet.reserved = '0;
    packet.length = LengthWidth'(payload.size());
    packet.payload = payload;
    packet.finalize();
    return packet;
  endfunction

  function enf_packet cfg_packet(input enf_dest_mode_e mode, input int unsigned dest, input bit ret,
                                 input enf_cfg_t cfg);
    enf_words_t payload;
    payload.push_back(cfg[31:0]);
    payload.push_back(cfg[63:32]);
    payload.push_back(cfg[95:64]);
    return make_packet(OP_CFG, mode, dest, ret, payload);
  endfunction

  function enf_packet status_packet(input enf_dest_mode_e mode, input int unsigned dest,
                                    input int unsigned page, input bit clear_lost);
    enf_words_t payload;
    int unsigned length;
    enf_status_select_t select;
    select = '0;
    select.page = PageWidth'(page);
    select.clear_lost = clear_lost;
    length = (mode == DEST_GROUP || mode == DEST_BROADCAST) ? node_count + 1 : PageWords + 1;
    payload.push_back(select);
    for (int unsigned i = 1; i < length; i++) payload.push_back('0);
    return make_packet(OP_STATUS, mode, dest, 1'b1, payload);
  endfunction

  function enf_packet stream_packet(input enf_dest_mode_e mode, input int unsigned dest,
                                    input bit ret, input int unsigned data_words);
    enf_words_t payload;
    enf_stream_prefix_t prefix;
    enf_stream_segment_t segment;
    prefix = '0;
    prefix.first_segment = 1'b1;
    prefix.last_segment = 1'b1;
    prefix.load_valid = 1'b1;
    segment = '0;
    payload.push_back(prefix);
    payload.push_back(segment);
    for (int unsigned i = 0; i < data_words; i++) payload.push_back(random_word());
    return make_packet(OP_STREAM, mode, dest, ret, payload);
  endfunction

  // the returned mark is that of the header word
  function enf_tp_mark send(input enf_packet packet, input int unsigned idle_before = 0);
    enf_tp_cycle_t cycles[$];
    driver.push_idle(idle_before);
    packet.encode(cycles);
    return driver.push_cycles(cycles);
  endfunction

  // idle words inside the packet, between any two of its words
  function enf_tp_mark send_gapped(input enf_packet packet, input int unsigned percent,
                                   input int unsigned longest_gap);
    enf_tp_cycle_t cycles[$];
    enf_tp_cycle_t gapped[$];
    enf_tp_cycle_t idle;
    idle.valid = 1'b0;
    idle.data  = '0;
    packet.encode(cycles);
    foreach (cycles[i]) begin
      if (i != 0 && cycles[i].valid && random_range(0, 99) < percent) begin
        repeat (random_range(1, longest_gap)) gapped.push_back(idle);
      end
      gapped.push_back(cycles[i]);
    end
    return driver.push_cycles(gapped);
  endfunction

  // a power change placed before a given word of the packet
  function enf_tp_mark send_with_power(input enf_packet packet, input int unsigned position,
                                       input int unsigned node, input bit value);
    enf_tp_cycle_t cycles[$];
    enf_tp_cycle_t leading[$];
    enf_tp_cycle_t trailing[$];
    enf_tp_mark mark;
    packet.encode(cycles);
    foreach (cycles[i]) begin
      if (i < position) leading.push_back(cycles[i]);
      else trailing.push_back(cycles[i]);
    end
    mark = driver.push_cycles(leading);
    driver.push_power(node, value);
    void'(driver.push_cycles(trailing));
    return mark;
  endfunction

  function void send_items(input enf_stream_item items[$]);
    foreach (items[i]) begin
      enf_stream_item item = items[i];
      case (item.kind)
        ITEM_PACKET: void'(send(item.packet));
        ITEM_IDLE:   driver.push_idle(item.idle_cycles);
        ITEM_POWER:  driver.push_power(item.node, item.value);
        ITEM_ENABLE: driver.push_enable(item.node, item.value);
        ITEM_CASE:   driver.push_case(item.case_id, item.name);
        default:     ;
      endcase
    end
  endfunction

  function void begin_case(input string name);
    driver.push_case(case_count, name);
    case_count++;
  endfunction

  // status page 0 of every node, the summary frame and the controller frame
  function void state_dump();
    enf_stream_item items[$];
    generator.state_dump(items);
    send_items(items);
  endfunction

  // lets every queued word reach the tail and egress
  task settle();
    driver.push_idle(node_count + 16);
    driver.wait_idle();
    repeat (2) @(negedge vif.clk);
  endtask
endclass
