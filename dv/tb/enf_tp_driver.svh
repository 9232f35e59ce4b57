class enf_tp_driver;
  virtual enf_tb_if                    vif;
  enf_ref_model                        model;
  enf_scoreboard                       scoreboard;
  enf_tb_action                        pending                   [$];
  logic             [MaxNodeCount-1:0] power_state;
  logic             [MaxNodeCount-1:0] enable_state;
  longint unsigned                     words_driven;
  bit                                  in_reset;
  bit                                  trace;
  longint unsigned                     reset_release_edge;
  enf_word_t                           sampled[longint unsigned];
  enf_apb_driver                       apb;
  bit                                  use_apb;
  logic             [MaxNodeCount-1:0] enable_written;

  function new(input virtual enf_tb_if vif, input enf_ref_model model,
               input enf_scoreboard scoreboard);
    this.vif = vif;
    this.model = model;
    this.scoreboard = scoreboard;
    power_state = '1;
    enable_state = '1;
    enable_written = '1;
    in_reset = 1'b1;
    trace = $test$plusargs("trace_tp");
  endfunction

  // The ingress leaves reset four edges after the ring, so the first edge that samples the test
  // port is the sixth after the first edge that samples rst_n high.
  function bit ingress_samples(input longint unsigned sample_edge);
    return !in_reset && sample_edge >= reset_release_edge + 6;
  endfunction

  function void feed(input longint unsigned sample_edge, input bit valid, input enf_word_t data);
    if (trace && valid) $display("tp_in edge=%0d data=%h", sample_edge, data);
    if (ingress_samples(sample_edge)) begin
      model.input_cycle(sample_edge, valid, data);
      if (valid) sampled[sample_edge] = data;
    end else begin
      model.input_cycle(sample_edge, 1'b0, '0);
    end
  endfunction

  // queueing
  function enf_tp_mark push_word(input enf_word_t data);
    enf_tb_action action = new(ACTION_CYCLE);
    action.valid = 1'b1;
    action.data  = data;
    action.mark  = new();
    pending.push_back(action);
    return action.mark;
  endfunction

  function void push_idle(input int unsigned count);
    repeat (count) begin
      enf_tb_action action = new(ACTION_CYCLE);
      action.valid = 1'b0;
      action.data  = '0;
      pending.push_back(action);
    end
  endfunction

  function enf_tp_mark push_cycles(input enf_tp_cycle_t cycles[$]);
    enf_tp_mark first;
    foreach (cycles[i]) begin
      enf_tb_action action = new(ACTION_CYCLE);
      action.valid = cycles[i].valid;
      action.data  = cycles[i].valid ? cycles[i].data : '0;
      if (cycles[i].valid) begin
        action.mark = new();
        if (first == null) first = action.mark;
      end
      pending.push_back(action);
    end
    return first;
  endfunction

  function void push_power(input int unsigned node, input bit value);
    enf_tb_action action = new(ACTION_POWER);
    action.node  = node;
    action.value = value;
    pending.push_back(action);
  endfunction

  function void push_enable(input int unsigned node, input bit value);
    enf_tb_action action = new(ACTION_ENABLE);
    action.node  = node;
    action.value = value;
    pending.push_back(action);
  endfunction

  function void push_reset(input bit asserted);
    enf_tb_action action = new(asserted ? ACTION_RESET_ASSERT : ACTION_RESET_RELEASE);
    pending.push_back(action);
  endfunction

  function void push_case(input int case_id, input string name);
    enf_tb_action action = new(ACTION_CASE);
    action.case_id = case_id;
    action.name = name;
    pending.push_back(action);
  endfunction

  function bit busy();
    return pending.size() != 0;
  endfunction

  // A second change of one node's power or enable in the same cycle would be a pulse that the
  // DUT never sees, so an idle cycle is driven first.
  function bit held_for_a_cycle(input enf_tb_action action, input logic [MaxNodeCount-1:0] changed);
    return (action.kind == ACTION_POWER || action.kind == ACTION_ENABLE) && changed[action.node];
  endfunction

  // Every action taken at a falling edge is first sampled by the DUT at the next rising edge,
  // which is the cycle number handed to the reference model.
  task run();
    forever begin
      longint unsigned sample_edge;
      bit driven;
      logic [MaxNodeCount-1:0] changed;
      @(negedge vif.clk);
      sample_edge = cycle_count + 1;
      driven = 1'b0;
      changed = '0;
      while (!driven) begin
        enf_tb_action action;
        if (pending.size() == 0 || held_for_a_cycle(pending[0], changed)) begin
          vif.tp_in_valid = 1'b0;
          vif.tp_in_data  = '0;
          feed(sample_edge, 1'b0, '0);
          driven = 1'b1;
        end else begin
          action = pending.pop_front();
          case (action.kind)
            ACTION_CYCLE: begin
              vif.tp_in_valid = action.valid;
              vif.tp_in_data  = action.data;
              feed(sample_edge, action.valid, action.data);
              if (action.mark != null) begin
                action.mark.driven = 1'b1;
                action.mark.sample_edge = sample_edge;
              end
              if (action.valid) words_driven++;
              driven = 1'b1;
            end
            ACTION_POWER: begin
              changed[action.node] = 1'b1;
              if (model.ctx.fuse != null) model.ctx.fuse.node_error_open = 1'b1;
              power_state[action.node] = action.value;
              vif.node_power_on = power_state;
              model.power_event(sample_edge, int'(action.node), action.value);
              if (trace)
                $display(
                    "power edge=%0d node=%0d value=%0b", sample_edge, action.node, action.value
                );
            end
            ACTION_ENABLE: begin
              changed[action.node] = 1'b1;
              enable_state[action.node] = action.value;
              vif.node_enable = enable_state;
              if (use_apb) begin
                fork
                  write_enables(action.node / 32);
                join_none
              end else begin
                vif.node_enable_forced = 1'b1;
                model.enable_event(sample_edge, int'(action.node), action.value);
              end
              if (trace)
                $display(
                    "enable edge=%0d node=%0d value=%0b", sample_edge, action.node, action.value
                );
            end
            ACTION_RESET_ASSERT: begin
              vif.rst_n = 1'b0;
              in_reset  = 1'b1;
              model.reset_assert(sample_edge);
            end
            ACTION_RESET_RELEASE: begin
              vif.rst_n = 1'b1;
              in_reset = 1'b0;
              reset_release_edge = sample_edge;
              model.reset(sample_edge, power_state);
              fuse_boot(sample_edge);
            end
            ACTION_CASE: begin
              scoreboard.begin_case(action.case_id, action.name);
            end
            default: ;
          endcase
        end
      end
    end
  endtask

  // The load at reset walks the array as the macro holds it. Its status is left open until the
  // load must have finished: one read of at most 13 cycles per word, and the control-ring tail.
  function void fuse_boot(input longint unsigned release_edge);
    enf_fuse_model fuse = model.ctx.fuse;
    if (fuse == null) return;
    if (!fuse.array_known) begin
      fuse.array = efuse.words;
      fuse.stuck = efuse.stuck;
      fuse.array_known = 1'b1;
    end
    fuse.boot();
    fuse.node_error_open = 1'b0;
    for (int unsigned node = 0; node < model.node_count; node++) begin
      if (!power_state[node]) fuse.node_error_open = 1'b1;
    end
    model.ctx.fuse_open_until = longint'(release_edge) + 13 * fuse.last_load_reads + 2 * model.node_count + 64;
    fuse.boot_span(longint'(release_edge) + 2, model.ctx.fuse_open_until);
    if (use_apb) begin
      enable_written = '1;
      enable_state = '1;
      vif.node_enable = '1;
    end
  endfunction

  // NODE_ENABLE through APB: a write that completes at edge w reaches the node after edge w,
  // which the model takes as a change sampled at edge w+1
  task write_enables(input int unsigned half);
    enf_apb_result result;
    logic [WordWidth-1:0] value;
    value = enable_state[half*32+:32];
    apb.transfer(1'b1, ApbAddrWidth'(half == 0 ? 16'h0030 : 16'h0034), value, result, 0, 1'b1);
    check(result.completed && !result.slverr, "apb: NODE_ENABLE write from the driver");
    for (int unsigned i = 0; i < 32; i++) begin
      int unsigned node = half * 32 + i;
      if (enable_written[node] != value[i]) begin
        model.enable_event(longint'(result.complete_edge) + 1, int'(node), value[i]);
        if (trace) $display("enable edge=%0d node=%0d value=%0b (apb)", result.complete_edge + 1, node, value[i]);
      end
    end
    enable_written[half*32+:32] = value;
  endtask

  task wait_idle();
    while (pending.size() != 0) @(negedge vif.clk);
  endtask
endclass
