// scan_en and cg_en of every node in every cycle while configurations commit before, inside and
// after a capture sequence
class enf_test_scan_en_commit extends enf_test_scan_base;
  typedef enum int {
    COMMIT_OFF,
    COMMIT_REFUSED,
    COMMIT_LEGAL
  } enf_commit_e;

  // where the committed configuration first acts on scan_en, against the last capture sequence
  typedef enum int {
    PLACE_BEFORE,
    PLACE_SEQUENCE,
    PLACE_TAIL,
    PLACE_AFTER
  } enf_place_e;

  typedef struct {
    string       name;
    int          node;
    int          settle;
    int          pulses;
    int          spacing;
    enf_commit_e kind;
    bit          second_capture;
    int          capture_gap;
    bit          held;
    int          held_gap;
    int          commit_gap;
  } enf_commit_case_t;

  // positions reached, by kind and place
  int unsigned placed[3][4];
  int unsigned cases_run;
  int unsigned cases_clean;
  int pattern_index;

  function new(input enf_env env);
    super.new("top_scan_en_commit", env);
    check_levels  = 1'b1;
    pattern_index = 1;
  endfunction

  function enf_cfg_t load_cfg(input int settle, input int pulses, input int spacing,
                              input int chain_length);
    enf_cfg_t value = '0;
    value.slice.mode = SCAN_LOAD;
    value.slice.width = FieldWidthWidth'(4);
    value.slice.stim_offset = FieldOffsetWidth'(random_range(0, 28));
    value.chain.chain_length = ShiftWidth'(chain_length);
    value.chain.chain_count = 7'(4);
    value.chain.div = DivWidth'(1);
    value.capture.se_settle = 8'(settle);
    value.capture.pulse_count = 3'(pulses);
    value.capture.pulse_spacing = 5'(spacing);
    return value;
  endfunction

  // mode 0 keeps the other fields, which it stores without checking them
  function enf_cfg_t later_cfg(input enf_commit_e kind, input enf_cfg_t base, output string label);
    enf_cfg_t value = base;
    case (kind)
      COMMIT_OFF: begin
        value.slice.mode = SCAN_OFF;
        label = "mode 0";
      end
      COMMIT_REFUSED: begin
        case (random_range(
            0, 5
        ))
          0: begin
            value.slice.width = '0;
            label = "width 0";
          end
          1: begin
            value.slice.reserved = 6'(random_range(1, 63));
            label = "reserved bit of W0";
          end
          2: begin
            value.capture.pulse_count = 3'(random_range(0, 1) == 0 ? 0 : random_range(5, 7));
            label = $sformatf("pulse_count %0d", value.capture.pulse_count);
          end
          3: begin
            value.chain.chain_count = 7'(random_range(5, 64));
            label = $sformatf("chain_count %0d above div x width", value.chain.chain_count);
          end
          4: begin
            value.capture.pulse_spacing = '0;
            label = "pulse_spacing 0";
          end
          default: begin
            value.slice.stim_offset = FieldOffsetWidth'(random_range(29, 31));
            label = $sformatf("stimulus field at offset %0d", value.slice.stim_offset);
          end
        endcase
      end
      default: begin
        value.capture.se_settle = 8'(random_range(0, 30));
        value.capture.pulse_count = 3'(random_range(1, 4));
        value.capture.pulse_spacing = 5'(random_range(1, 31));
        label = "legal";
      end
    endcase
    return value;
  endfunction

  function enf_packet shift_packet(input int node);
    enf_words_t payload;
    payload.push_back(prefix_word(pattern_index, 0, 1'b1, 1'b1, 1'b1, 1'b0));
    payload.push_back('0);
    payload.push_back(random_word());
    pattern_index++;
    return env.make_packet(OP_STREAM, DEST_UNICAST, node, 1'b0, payload);
  endfunction

  // cycles of the last capture sequence and of the commit, counted from the trailer of the last
  // CAPTURE in the node's hop register
  function int sequence_cycles(input enf_commit_case_t test_case);
    return 3 * test_case.settle + (test_case.pulses - 1) * test_case.spacing + 1;
  endfunction

  function void plan(input enf_commit_case_t test_case, output int start, output int quiet_end,
                     output int resume, output int commit);
    int length = sequence_cycles(test_case);
    start = 2;
    if (test_case.second_capture) begin
      int first_start = -(test_case.capture_gap + 2) + 2;
      if (first_start + length > start) start = first_start + length;
    end
    quiet_end = start + length - test_case.settle - 1;
    resume = start + length;
    commit = 5 + test_case.commit_gap;
    if (test_case.held) commit += test_case.held_gap + 5;
  endfunction

  function enf_place_e place_of(input int effect, input int start, input int quiet_end,
                                input int resume);
    if (effect < start) return PLACE_BEFORE;
    if (effect <= quiet_end) return PLACE_SEQUENCE;
    if (effect < resume) return PLACE_TAIL;
    return PLACE_AFTER;
  endfunction

  function string place_name(input enf_place_e place);
    case (place)
      PLACE_BEFORE: return "before the sequence";
      PLACE_SEQUENCE: return "inside the sequence";
      PLACE_TAIL: return "between L+S and X";
      default: return "after X";
    endcase
  endfunction

  task run_case(input enf_commit_case_t test_case);
    enf_cfg_t base;
    enf_cfg_t later;
    string label;
    enf_tp_mark capture_mark;
    enf_tp_mark cfg_mark;
    enf_scan_node scan;
    int start;
    int quiet_end;
    int resume;
    int commit;
    int spans_before;
    int held_before;
    int unsigned errors_before = interface_errors;
    longint trailer;
    longint commit_cycle;
    enf_place_e place;
    string where;

    plan(test_case, start, quiet_end, resume, commit);
    base  = load_cfg(test_case.settle, test_case.pulses, test_case.spacing, test_case.held ? 1 : 4);
    later = later_cfg(test_case.kind, base, label);
    place = place_of(commit + 1, start, quiet_end, resume);
    where = place_name(place);
    env.begin_case($sformatf(
                   "%s: node %0d, S %0d n %0d P %0d, %s committed %s%s%s",
                   test_case.name,
                   test_case.node,
                   test_case.settle,
                   test_case.pulses,
                   test_case.spacing,
                   label,
                   where,
                   test_case.held ? ", with a held shift" : "",
                   test_case.second_capture ? ", behind a second CAPTURE" : ""
                   ));
    model_sync();
    scan = env.model.worlds[0].scan[test_case.node];
    spans_before = scan.spans.size();
    held_before = scan.held_pulses.size();

    // load configuration, capture, optional held shift and the new configuration
    use_chain(test_case.node, CHAIN_BUFFER, test_case.held ? 1 : 4);
    void'(env.send(env.cfg_packet(DEST_UNICAST, test_case.node, 1'b0, base), 0));
    env.driver.push_idle(2);
    if (test_case.second_capture) begin
      void'(env.send(capture_packet(DEST_UNICAST, test_case.node), 0));
      env.driver.push_idle(test_case.capture_gap);
    end
    capture_mark = env.send(capture_packet(DEST_UNICAST, test_case.node), 0);
    if (test_case.held) begin
      env.driver.push_idle(test_case.held_gap);
      void'(env.send(shift_packet(test_case.node), 0));
    end
    env.driver.push_idle(test_case.commit_gap);
    cfg_mark = env.send(env.cfg_packet(DEST_UNICAST, test_case.node, 1'b0, later), 0);
    env.driver.push_idle(resume - commit + 40);
    env.driver.wait_idle();
    repeat (env.node_count + 8) @(negedge env.vif.clk);
    model_sync();

    // the case as planned, and as the model took it
    trailer = longint'(capture_mark.sample_edge) + 1 + test_case.node + 2;
    commit_cycle = longint'(cfg_mark.sample_edge) + 4 + test_case.node + 2;
    check(commit_cycle - trailer == commit, $sformatf(
          "%s: CFG trailer in cycle %0d, %0d after the CAPTURE trailer, planned %0d",
          test_case.name,
          commit_cycle,
          commit_cycle - trailer,
          commit
          ));
    scan = env.model.worlds[0].scan[test_case.node];
    check(
        scan.spans.size() - spans_before == (test_case.second_capture ? 2 : 1), $sformatf(
        "%s: the model ran %0d capture sequences", test_case.name, scan.spans.size() - spans_before
        ));
    check(scan.held_pulses.size() - held_before == (test_case.held ? 1 : 0), $sformatf(
          "%s: the model held %0d shifts", test_case.name, scan.held_pulses.size() - held_before));
    check(
        env.model.worlds[0].config_valid[test_case.node] == (test_case.kind == COMMIT_LEGAL) &&
            env.model.worlds[0].config_error[test_case.node] == (test_case.kind == COMMIT_REFUSED),
        $sformatf(
        "%s: the model took the %s configuration as valid %0b refused %0b",
        test_case.name,
        label,
        env.model.worlds[0].config_valid[test_case.node],
        env.model.worlds[0].config_error[test_case.node]
        ));
    check_all_levels(1'b0);
    placed[test_case.kind][place]++;
    cases_run++;
    if (interface_errors == errors_before) cases_clean++;
    note($sformatf(
         "%s: T %0d, C T+%0d, L+S T+%0d, X T+%0d, commit T+%0d, %0d interface errors",
         test_case.name,
         trailer,
         start,
         quiet_end,
         resume,
         commit,
         interface_errors - errors_before
         ));
  endtask

  function enf_commit_case_t directed(input string name, input int node, input enf_commit_e kind);
    enf_commit_case_t test_case;
    test_case.name = name;
    test_case.node = node;
    test_case.settle = 40;
    test_case.pulses = 2;
    test_case.spacing = 5;
    test_case.kind = kind;
    test_case.second_capture = 1'b0;
    test_case.capture_gap = 0;
    test_case.held = 1'b0;
    test_case.held_gap = 0;
    test_case.commit_gap = 2;
    return test_case;
  endfunction

  // a case drawn until its commit can reach the place drawn for it
  function enf_commit_case_t random_case(input int index);
    enf_commit_case_t test_case;
    enf_place_e place = enf_place_e'(random_range(0, 3));
    int weight = random_range(0, 9);
    test_case.name = $sformatf("random case %0d", index);
    test_case.node = random_range(0, env.node_count - 1);
    test_case.kind = weight < 4 ? COMMIT_OFF : (weight < 8 ? COMMIT_REFUSED : COMMIT_LEGAL);
    for (int attempt = 0; attempt < 1000; attempt++) begin
      int start;
      int quiet_end;
      int resume;
      int commit;
      int low;
      int high;
      test_case.settle = random_range(0, 48);
      test_case.pulses = random_range(1, 4);
      test_case.spacing = random_range(1, 31);
      test_case.second_capture = place == PLACE_BEFORE || random_range(0, 3) == 0;
      test_case.capture_gap = random_range(0, 3);
      test_case.held = !test_case.second_capture && random_range(0, 2) == 0;
      test_case.held_gap = random_range(0, 20);
      test_case.commit_gap = 0;
      plan(test_case, start, quiet_end, resume, commit);
      if (test_case.held && test_case.held_gap + 6 >= resume) continue;
      case (place)
        PLACE_BEFORE: begin
          low  = commit + 1;
          high = start - 1;
        end
        PLACE_SEQUENCE: begin
          low  = start > commit + 1 ? start : commit + 1;
          high = quiet_end;
        end
        PLACE_TAIL: begin
          low  = quiet_end + 1 > commit + 1 ? quiet_end + 1 : commit + 1;
          high = resume - 1;
        end
        default: begin
          low  = resume > commit + 1 ? resume : commit + 1;
          high = resume + 20;
        end
      endcase
      if (high < low) continue;
      test_case.commit_gap = random_range(low, high) - commit - 1;
      return test_case;
    end
    check(1'b0, $sformatf("%s: no case found for %s", test_case.name, place_name(place)));
    return test_case;
  endfunction

  task body();
    int cases;
    int reference_nodes[$];
    enf_commit_case_t test_case;
    if (!$value$plusargs("cases=%d", cases)) cases = 40;
    start_scan();

    // the reference case at three nodes, then its variants
    reference_nodes = '{0, 4, env.node_count - 1};
    foreach (reference_nodes[i]) begin
      int node = reference_nodes[i];
      run_case(directed($sformatf("mode 0 at T+7, node %0d", node), node, COMMIT_OFF));
      run_case(directed($sformatf("refused at T+7, node %0d", node), node, COMMIT_REFUSED));
    end
    test_case = directed("legal at T+7", 2, COMMIT_LEGAL);
    run_case(test_case);
    test_case = directed("mode 0 behind a held shift", 2, COMMIT_OFF);
    test_case.held = 1'b1;
    test_case.held_gap = 2;
    run_case(test_case);
    test_case = directed("refused before a second sequence", 6, COMMIT_REFUSED);
    test_case.second_capture = 1'b1;
    run_case(test_case);
    test_case = directed("mode 0 after X", 5, COMMIT_OFF);
    test_case.commit_gap = 130;
    run_case(test_case);
    env.begin_case("state after the directed cases");
    env.state_dump();

    for (int i = 0; i < cases; i++) run_case(random_case(i));
    env.begin_case("state dump");
    env.state_dump();

    for (int kind = COMMIT_OFF; kind <= COMMIT_REFUSED; kind++) begin
      for (int place = PLACE_BEFORE; place <= PLACE_AFTER; place++) begin
        check(placed[kind][place] != 0, $sformatf(
              "no %s commit %s",
              kind == COMMIT_OFF ? "mode 0" : "refused",
              place_name(
                  enf_place_e'(place)
              )
              ));
      end
    end
    note($sformatf("%0d cases, %0d without an interface error", cases_run, cases_clean));
    finish_scan();
  endtask
endclass
