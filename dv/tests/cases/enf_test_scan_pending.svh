class enf_test_scan_pending extends enf_test_scan_base;
  function new(input enf_env env);
    super.new("top_scan_pending", env);
  endfunction

  task body();
    int first_index = 600;
    int node = first_buffer_node();
    enf_scan_slice wide;
    enf_scan_slice all[$];
    enf_packet early;
    enf_tp_mark early_mark;
    enf_out_packet out;
    enf_scan_fail_t ten[$];
    logic [63:0] ten_chains;
    logic [WordWidth-1:0] word;
    int none[$];

    wide = add_slice("sixteen chains", CHAIN_BUFFER, SCAN_COMPARE, 4, 4, 16, 20, '{node});
    wide.place(8, 12, 16, 0);
    wide.capture_setup(2, 1, 2);
    all = '{wide};
    ten_chains = 64'h0000_0000_0000_C5F3 & wide.chain_bits();

    start_scan();
    env.begin_case("configuration");
    configure(all);

    // the frame right behind the last stream passes the node while its last entries queue
    env.begin_case("status right behind the last stream");
    prepare(all, first_index, 1'b1, 1'b0);
    void'(send_pattern(all, DEST_UNICAST, node, first_index, 1'b1, 1'b0));
    prepare(all, first_index + 1, 1'b1, 1'b1);
    wide.flip_expect(19, ten_chains);
    void'(env.send(pattern_packet(all, DEST_UNICAST, node, first_index + 1, 1'b1, 1'b1), 0));
    early = env.status_packet(DEST_UNICAST, node, 0, 1'b0);
    early_mark = env.send(early, 0);
    env.settle();
    out  = returned(early_mark, early, "status right behind the stream");
    word = page_word(out, 1);
    check(
        word[8] == 1'b1, $sformatf(
        "node %0d status word %h right behind the stream does not show results_pending", node, word
        ));

    env.begin_case("status after the settle time");
    read_state('{node}, "after the settle time");
    for (int chain = 0; chain < 64; chain++) begin
      if (ten_chains[chain]) begin
        enf_scan_fail_t fail;
        fail.shift = 19;
        fail.chain = chain;
        ten.push_back(fail);
      end
    end
    check(ten.size() == 10, "the chosen chains are not ten");
    check_fails(node, first_index, ten, 0, 1'b0, "after the settle time");
    check_log_count(node, 10, 0, "after the settle time");
    check_sticky(node, ten_chains, "after the settle time");
    check_list(node, 1'b0, none, "after the settle time");
    check_list(node, 1'b1, none, "after the settle time");
    check_held(node, first_index + 1, 1'b0, "after the settle time");
    word = page(node, 0, 1);
    check(word[8] == 1'b0 && word[11] == 1'b1, $sformatf(
          "node %0d status word %h after the settle time", node, word));

    env.begin_case("state dump");
    env.state_dump();
    finish_scan();
  endtask
endclass
