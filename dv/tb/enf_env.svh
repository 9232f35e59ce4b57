typedef class enf_tap_pairing;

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

  // control ports and the fuse side
  bit               enable_bira;
  enf_apb_driver    apb;
  enf_tap_driver    tap;
  enf_tap_monitor   tap_monitor;
  enf_tap_status_model tap_status;
  enf_axis_driver   axis_in;
  enf_axis_monitor  axis_out;
  enf_fuse_model    fuse;
  bit               regs_present;
  bit               axis_used;
  bit               tap_reset_pending;
  int unsigned      axis_checked;
  int unsigned      tap_fed;
  int               tap_remaining;

  // TAP bridge words seen at node 0, kept until the model takes their cycle, and the sent words
  // that the model took as discarded or lost to a TCK reset
  enf_tap_pairing   tap_link;
  enf_ring_word_t   tap_arrivals      [$];
  longint           tap_arrival_edges [$];
  int unsigned      tap_discarded;
  int unsigned      tap_lost;

  // time of one clk edge and the period, to place Update-DR edges among the clk edges
  longint unsigned  edge_reference;
  longint unsigned  edge_reference_time;
  longint unsigned  clock_period;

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

  function void attach(input virtual enf_apb_if apb_vif, input virtual enf_tap_if tap_vif,
                      input virtual enf_axis_if axis_vif, input bit enable_bira);
    this.enable_bira = enable_bira;
    apb = new(apb_vif, node_count);
    tap = new(tap_vif);
    tap_status = new();
    tap_status.ports = model;
    tap_link = new(this);
    model.tap_link = tap_link;
    tap_monitor = new(tap_vif, vif, tap_status);
    axis_in = new(axis_vif);
    axis_out = new(axis_vif);
    fuse = new(node_count, enable_bira);
    model.ctx.fuse = fuse;
    driver.apb = apb;
    apb.idle_bus();
  endfunction

  // AXI4-Stream words into the model at their transfer edges, and out of it in order
  task axis_feed();
    int unsigned taken = 0;
    longint unsigned offered_upto = 0;
    forever begin
      @(negedge vif.clk);
      #2;
      while (taken < axis_in.transfers.size()) begin
        enf_axis_transfer transfer = axis_in.transfers[taken];
        model.foreign_input(longint'(transfer.edge_number), transfer.beat.data, transfer.beat.last,
                            SRC_AXIS);
        axis_used = 1'b1;
        taken++;
      end
      foreach (axis_in.offered[edge_number]) begin
        if (edge_number > offered_upto) begin
          model.axis_offer(longint'(edge_number), axis_in.offered_beat[edge_number].data,
                           axis_in.offered_beat[edge_number].last);
        end
      end
      axis_in.offered.delete();
      axis_in.offered_beat.delete();
      while (axis_out.transfer_edges.size() != 0) begin
        model.axis_return(longint'(axis_out.transfer_edges.pop_front()));
      end
      offered_upto = cycle_count + 1;
      while (axis_compare_next());
    end
  endtask

  int unsigned axis_words_compared;
  int unsigned axis_packet_index;

  // compares the next AXI4-Stream output word with the model
  function bit axis_compare_next();
    enf_axis_packet packet;
    enf_axis_expect_t entry;
    enf_word_t seen;
    if (axis_checked < axis_out.packets.size()) packet = axis_out.packets[axis_checked];
    else packet = axis_out.current;
    if (packet == null || axis_words_compared >= packet.words.size()) begin
      if (packet != null && axis_checked < axis_out.packets.size()) begin
        axis_checked++;
        axis_words_compared = 0;
        return 1'b1;
      end
      return 1'b0;
    end
    model.advance_to(longint'(cycle_count + 1));
    seen = packet.words[axis_words_compared];
    if (model.worlds.size() == 0 || model.worlds[0].axis_expected.size() == 0) begin
      check(1'b0, $sformatf("axis out: word %h of packet %h was not expected", seen, packet.words[0]));
    end else begin
      entry = model.worlds[0].axis_expected[0];
      check(((entry.data ^ seen) & entry.care) == '0, $sformatf(
            "axis out: packet %h word %0d is %h, expected %h (care %h)",
            packet.words[0],
            axis_words_compared,
            seen,
            entry.data,
            entry.care
            ));
      foreach (model.worlds[i]) begin
        if (model.worlds[i].axis_expected.size() != 0) void'(model.worlds[i].axis_expected.pop_front());
      end
    end
    axis_words_compared++;
    return 1'b1;
  endfunction

  task clock_watch();
    @(posedge vif.clk);
    #1;
    edge_reference = cycle_count;
    edge_reference_time = $time - 1;
    @(posedge vif.clk);
    clock_period = $time - edge_reference_time;
    tap_status.set_clock(longint'(edge_reference), longint'(edge_reference_time),
                         longint'(clock_period));
  endtask

  // the Update-DR edge placed among the clk edges
  function void tap_push_window(input longint unsigned update_time, input enf_word_t data,
                                input bit last);
    model.tap_pushed(longint'(edge_reference), longint'(update_time - edge_reference_time),
                     longint'(clock_period), data, last, longint'(update_time));
  endfunction

  // Update-DR edges and TCK resets into the model, the words of node 0 into the arrival queue,
  // and the verdicts of the TAPSTATUS reads
  task tap_feed();
    forever begin
      @(negedge vif.clk);
      #2;
      while (tap.update_times.size() != 0 && clock_period != 0) begin
        tap_push_window(tap.update_times.pop_front(), tap.update_data.pop_front(),
                        tap.update_last.pop_front());
      end
      while (tap.reset_times.size() != 0 && clock_period != 0) begin
        longint unsigned reset_time = tap.reset_times.pop_front();
        model.tap_reset_seen(longint'(edge_reference), longint'(reset_time - edge_reference_time),
                             longint'(clock_period));
      end
      while (head_tap_words.size() != 0) begin
        tap_arrivals.push_back(head_tap_words.pop_front());
        tap_arrival_edges.push_back(longint'(head_tap_edges.pop_front()) - 3);
      end
      while (tap_status.verdicts.size() != 0) begin
        string problems = tap_status.verdicts.pop_front();
        check(problems == "", problems);
      end
    end
  endtask

  // The words that node 0 showed for a cycle are paired with the host's sent words and handed
  // to the model before it takes that cycle. By then the model has taken every discarded word
  // ahead of them off the sent list. A trailer that the ingress made, at a TCK reset or the stall
  // limit, must be one that the model makes as well.
  function void tap_pair(input longint cycle);
    while (tap_arrivals.size() != 0 && tap_arrival_edges[0] <= cycle) begin
      enf_ring_word_t word = tap_arrivals.pop_front();
      longint transfer_edge = tap_arrival_edges.pop_front();

      // words of the cycles that a core reset took from the model
      if (transfer_edge < model.base_cycle) begin
        tap_remaining = 0;
        continue;
      end
      check(
          transfer_edge == cycle, $sformatf(
          "tap: ring word %h of edge %0d reached the model at edge %0d", word, transfer_edge, cycle
          ));
      if (word.kind == KIND_HEADER) tap_remaining = int'(word.data[15:0]) + 2;

      // a trailer in the place of the host's own is the host's only when it carries that word
      if (word.kind == KIND_TRAILER && (tap_remaining > 1 || tap.sent_data.size() == 0 ||
                                        tap.sent_data[0] != word.data)) begin
        model.tap_close(transfer_edge);
        tap_remaining = 0;
        continue;
      end
      if (tap.sent_data.size() == 0) begin
        check(1'b0, $sformatf("tap: ring word %h at node 0 that the host never sent", word));
        continue;
      end
      model.foreign_input(transfer_edge, tap.sent_data.pop_front(), tap.sent_last.pop_front(),
                          SRC_TAP);
      tap_status.transfer(transfer_edge);
      tap_remaining--;
      tap_fed++;
    end
    tap_status.walk_to(cycle);
  endfunction

  // a sent word that the model took off the FIFO without node 0 showing it
  function void tap_unsent(input enf_tap_window_t window, input string why);
    if (tap.sent_data.size() == 0 || tap.sent_data[0] != window.data ||
        tap.sent_last[0] != window.last) begin
      check(1'b0, $sformatf(
            "tap: the model %s word %h (last %0b), the host's next sent word is %s",
            why,
            window.data,
            window.last,
            tap.sent_data.size() == 0 ? "none" : $sformatf(
                "%h", tap.sent_data[0]
            )
            ));
      return;
    end
    void'(tap.sent_data.pop_front());
    void'(tap.sent_last.pop_front());
  endfunction

  // Node-window writes as the bus shows them, handed to the model with the cycle in which each
  // entered the control ring. That cycle is counted back from apb_pready, which is high
  // NODE_COUNT + 2 cycles after it, also when a distributor access delayed the entry.
  task apb_watch();
    virtual enf_apb_if bus = apb.vif;
    bit in_access = 1'b0;
    forever begin
      @(negedge vif.clk);
      #1;
      if (!bus.rst_n) begin
        if (in_access) model.write_ended();
        in_access = 1'b0;
        continue;
      end
      if (!(bus.psel && bus.penable)) begin
        in_access = 1'b0;
        continue;
      end
      if (!in_access && bus.pwrite && bus.paddr[15] && int'(bus.paddr[14:9]) < int'(node_count)) begin
        model.write_started(longint'(cycle_count));
      end
      in_access = 1'b1;
      if (!bus.pready) continue;
      in_access = 1'b0;
      if (!bus.pwrite || !bus.paddr[15] || int'(bus.paddr[14:9]) >= int'(node_count)) continue;
      if (bus.pslverr) model.write_ended();
      else begin
        model.node_write(longint'(cycle_count) - longint'(node_count) - 2, int'(bus.paddr[14:9]),
                         int'(bus.paddr[8:2]), bus.pwdata);
      end
    end
  endtask

  // NODE_ENABLE writes, with the edge from which each node applies its new enable
  task write_node_enable(input logic [MaxNodeCount-1:0] enables);
    logic [MaxNodeCount-1:0] old_value = driver.enable_written;
    driver.enable_state = enables;
    driver.enable_written = enables;
    for (int unsigned half = 0; half < 2 && half * 32 < node_count; half++) begin
      enf_apb_result result;
      apb.transfer(1'b1, ApbAddrWidth'(half == 0 ? 16'h0030 : 16'h0034), enables[half*32+:32],
                   result);
      check(result.completed && !result.slverr, "apb: NODE_ENABLE write");
      for (int unsigned node = half * 32; node < half * 32 + 32 && node < node_count; node++) begin
        if (old_value[node] != enables[node]) begin
          model.enable_event(longint'(result.complete_edge) + 1, int'(node), enables[node]);
        end
      end
    end
    vif.node_enable = enables;
  endtask

  // the register block answers when ID carries its marker
  task probe_regs();
    enf_apb_result result;
    int unsigned saved = apb.timeout;
    apb.timeout = 40;
    apb.quiet = 1'b1;
    apb.transfer(1'b0, 16'h0000, '0, result);
    apb.timeout = saved;
    apb.quiet = 1'b0;
    regs_present = result.completed && result.rdata[31:16] == 16'h454E;
    driver.use_apb = regs_present;
    if (!regs_present) begin
      note("register block absent: node enables are forced on the top's enable vector");
      apb.idle_bus();
    end
  endtask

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
      axis_in.run();
      axis_out.run();
      axis_feed();
      tap_feed();
      tap_monitor.run();
      apb_watch();
      clock_watch();
    join_none
    // three tck periods with both resets low, because in simulation a reset net that starts low
    // resets its flops only at a clock edge, and only the TAP driver moves tck
    tap.idle(3);
    vif.trst_n = 1'b1;
    repeat (4) @(negedge vif.clk);
    driver.push_reset(1'b0);
    driver.push_idle(20);
    driver.wait_idle();
    probe_regs();
  endtask

  // core reset from the driver queue, so that the model sees the same edges
  function void core_reset(input int unsigned low_cycles);
    driver.push_reset(1'b1);
    driver.push_idle(low_cycles);
    driver.push_reset(1'b0);
  endfunction

  task tap_reset(input int unsigned low_cycles);
    @(negedge vif.clk);
    tap_reset_pending = 1'b1;
    vif.trst_n = 1'b0;
    model.tap_reset_seen(longint'(cycle_count), 0, 1);
    tap.forget_state();
    tap.update_times.delete();
    tap.update_data.delete();
    tap.update_last.delete();
    model.tap_forget();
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

// hands the model the TAP bridge words of each cycle and takes back the ones it took itself
class enf_tap_pairing extends enf_tap_host_link;
  enf_env env;

  function new(input enf_env env);
    this.env = env;
  endfunction

  virtual function void before_cycle(input longint cycle);
    env.tap_pair(cycle);
  endfunction

  virtual function void tap_discarded(input longint cycle, input longint early,
                                      input enf_tap_window_t window);
    env.tap_unsent(window, "discarded");
    env.tap_discarded++;
    env.tap_status.discarded(cycle, early, window.update_time);
  endfunction

  virtual function void tap_lost(input enf_tap_window_t window);
    env.tap_unsent(window, "lost to a TCK reset");
    env.tap_lost++;
  endfunction
endclass
