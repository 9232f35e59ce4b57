class enf_test_unicast extends enf_test;
  enf_cfg_t    configs      [MaxNodeCount];
  bit          legal        [MaxNodeCount];
  int unsigned refusals;
  bit          off_reserved;

  function new(input enf_env env, input string name = "top_unicast", input bit off_reserved = 1'b0);
    super.new(name, env);
    this.off_reserved = off_reserved;
  endfunction

  // refused because div * width stays below the chain count, or for compare mode in a build
  // without compare
  function enf_cfg_t illegal_cfg();
    enf_cfg_t cfg = legal_cfg(16'h0);
    refusals++;
    if (!env.enable_compare && refusals % 2 == 0) begin
      cfg.slice.mode = SCAN_COMPARE;
      return cfg;
    end
    cfg.slice.width = 4'd2;
    cfg.chain.div = 7'd1;
    cfg.chain.chain_count = 7'd9;
    return cfg;
  endfunction

  // mode 0 is legal with out-of-range fields, and refused with a reserved bit set
  function enf_cfg_t off_cfg();
    enf_cfg_t cfg = legal_cfg(16'(random_word()));
    cfg.slice.mode  = SCAN_OFF;
    cfg.slice.width = '0;
    cfg.chain.div   = '0;
    if (off_reserved) begin
      cfg.slice.reserved = 6'(random_range(1, 63));
      cfg.chain.reserved = 2'(random_range(1, 3));
    end
    return cfg;
  endfunction

  function enf_cfg_t round_cfg(input int unsigned node, input int unsigned phase);
    legal[node] = phase != 3 && !(phase == 5 && off_reserved);
    if (phase == 3) return illegal_cfg();
    if (phase == 5) return off_cfg();
    return legal_cfg(16'(random_word()));
  endfunction

  function void configure_all(input int unsigned round);
    for (int unsigned node = 0; node < env.node_count; node++) begin
      enf_packet  packet;
      enf_tp_mark mark;
      configs[node] = round_cfg(node, (node + round) % 7);
      packet = env.cfg_packet(DEST_UNICAST, node, node % 3 == 0, configs[node]);
      if (node % 2 == 0) mark = env.send(packet, 0);
      else mark = env.send_gapped(packet, 50, 3);
      if (packet.ret) begin
        cfg_packets.push_back(packet);
        cfg_marks.push_back(mark);
      end
    end
  endfunction

  enf_packet  cfg_packets   [$];
  enf_tp_mark cfg_marks     [$];
  enf_packet  status_packets[$];
  enf_tp_mark status_marks  [$];

  function void read_all(input bit gapped);
    status_packets.delete();
    status_marks.delete();
    for (int unsigned node = 0; node < env.node_count; node++) begin
      enf_packet packet = env.status_packet(DEST_UNICAST, node, 0, 1'b0);
      status_packets.push_back(packet);
      status_marks.push_back(gapped ? env.send_gapped(packet, 30, 2) : env.send(packet, 0));
    end
  endfunction

  function void check_pages(input string what);
    foreach (status_packets[node]) begin
      enf_out_packet out = returned(status_marks[node], status_packets[node], what);
      enf_word_t expected = status_word(
          node, 1'b0, legal[node] && configs[node].slice.mode != SCAN_OFF, !legal[node]
      );
      if (out == null) continue;
      check(page_word(out, 1) == expected, $sformatf(
            "%s: node %0d status word %h, expected %h", what, node, page_word(out, 1), expected));
      check(page_word(out, 2) == configs[node][31:0] && page_word(out, 3
            ) == configs[node][63:32] && page_word(out, 4) == configs[node][95:64], $sformatf(
            "%s: node %0d stored configuration %h %h %h, sent %h",
            what,
            node,
            page_word(
                out, 2
            ),
            page_word(
                out, 3
            ),
            page_word(
                out, 4
            ),
            configs[node]
            ));
      check(page_word(out, 6) == 32'h3, $sformatf(
            "%s: node %0d enable and power word %h", what, node, page_word(out, 6)));
      for (int unsigned index = 7; index <= PageWords; index++) begin
        check(page_word(out, index) == '0, $sformatf(
              "%s: node %0d page 0 word %0d is %h", what, node, index, page_word(out, index)));
      end
    end
  endfunction

  task body();
    // configuration then status, back to back and with idle words inside
    env.begin_case("unicast configuration of every node");
    configure_all(0);
    env.driver.push_idle(2);
    read_all(1'b0);
    env.settle();
    check_pages("first configuration");
    foreach (cfg_packets[i]) begin
      check_unchanged(returned(cfg_marks[i], cfg_packets[i], "returned configuration"),
                      cfg_packets[i], "returned configuration");
    end

    // reconfiguration between back-to-back packets, each read by the next header
    env.begin_case("reconfiguration read back at once");
    status_packets.delete();
    status_marks.delete();
    for (int unsigned node = 0; node < env.node_count; node++) begin
      enf_packet packet;
      configs[node] = round_cfg(node, (node + 1) % 7);
      void'(env.send(env.cfg_packet(DEST_UNICAST, node, 1'b0, configs[node]), 0));
      packet = env.status_packet(DEST_UNICAST, node, 0, 1'b0);
      status_packets.push_back(packet);
      status_marks.push_back(env.send(packet, 0));
    end
    env.settle();
    check_pages("back-to-back reconfiguration");

    env.begin_case("status pages with idle words inside");
    read_all(1'b1);
    env.settle();
    check_pages("status with idle words");

    env.begin_case("state dump");
    env.state_dump();
  endtask
endclass
