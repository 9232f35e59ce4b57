class enf_test_random extends enf_test;
  bit positive_only;

  function new(input enf_env env, input string name = "top_random", input bit positive_only = 1);
    super.new(name, env);
    this.positive_only = positive_only;
  endfunction

  task run_stream();
    int unsigned cases;
    if (!$value$plusargs("cases=%d", cases)) cases = env.node_count > 16 ? 30 : 60;
    note($sformatf(
         "%s stream of %0d cases from the grammar, seed %0d",
         positive_only ? "positive" : "negative",
         cases,
         env.seed
         ));
    env.generator.build_stream(cases, positive_only);
    env.send_items(env.generator.items);
    env.begin_case("state dump");
    env.state_dump();
    env.settle();
    check(env.monitor.packets.size() > 0, "the stream returned no packet");
  endtask

  task body();
    run_stream();
  endtask
endclass
