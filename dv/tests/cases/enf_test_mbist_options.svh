// backgrounds and address orders across sessions, programmed algorithms, MATS+, and single- and
// two-port memories, with every operation at the memory ports checked
class enf_test_mbist_options extends enf_test_mbist_base;
  localparam int Node = 3;

  function new(input enf_env env, input string name = "top_mbist_options");
    super.new(name, env);
    trace_checks = 1'b1;
    memory(Node, 0, 6, 1, 8);
    memory(Node, 1, 6, 1, 8, 1'b1);
    memory(Node, 2, 5, 2, 4);
    memory(Node, 3, 7, 0, 2, 1'b1);

    // descriptors that are not valid, so the memories are absent: too many rows, a column mux
    // above the address width, a data width above 32, and present low
    memory(Node, 4, 12, 2, 8);
    memory(Node, 5, 1, 2, 8);
    memory(Node, 6, 6, 1, 40);
    sram_setup.describe(Node, 7,
                        '{
                            present: 1'b0,
                            two_port: 1'b0,
                            addr_bits: 4'd6,
                            column_mux_log2: 2'd1,
                            data_width_minus_one: 6'd7
                        });

    // stuck cells that fail under some backgrounds only, the first one in memory 1 too, where its
    // records come in the same cycles as those of memory 0 when both start together
    fault(Node, 0, SRAM_STUCK0, 3, 4);
    fault(Node, 1, SRAM_STUCK0, 3, 4);
    fault(Node, 0, SRAM_STUCK1, 6, 9);
    fault(Node, 1, SRAM_STUCK1, 17, 0);
    fault(Node, 1, SRAM_RISE, 30, 15);
    fault(Node, 2, SRAM_FALL, 5, 13);
    fault(Node, 3, SRAM_STUCK0, 100, 1);
  endfunction

  task session(input logic [WordWidth-1:0] setup, input string what);
    enf_mem_node state;
    env.begin_case(what);
    action(Node, REPAIR_CLEAR_RESULTS);
    start_mbist(Node, 32'hFF, setup);
    wait_sessions(what);
    dump_state(1 << Node, what);
    check(seen(Node, 4, 6) == setup, $sformatf("%s: W1 %h, sent %h", what, seen(Node, 4, 6), setup
          ));
    state = mem(Node);
    check(seen(Node, 4, 5) == {8'(state.log_overflow), 3'b000, 5'(state.log_entries.size())},
          $sformatf("%s: log count word %h", what, seen(Node, 4, 5)));
    check(mem(Node).failed != '0, $sformatf("%s: the faults fail no test", what));
    check_trace(what);
  endtask

  task body();
    // sessions with different backgrounds and orders
    env.driver.push_idle(400);
    session(setup_word(1, 4'b0001, 1'b1, ALG_MARCH_C_MINUS), "solid, fast column");
    session(setup_word(1, 4'b1100, 1'b0, ALG_MARCH_C_MINUS), "row and column stripes, fast row");
    session(setup_word(1, 4'b0010, 1'b1, ALG_MATS_PLUS), "MATS+ checkerboard, fast column");
    session(setup_word(2, 4'b1111, 1'b0, ALG_MATS_PLUS), "MATS+ every background, two lanes");
    session(setup_word(4, 4'b1010, 1'b1, ALG_MARCH_C_MINUS),
            "checkerboard and column stripes, fast column, four lanes");

    // a programmed algorithm: up w1, up r1 w0 r0 w1, down r1 w0, either r0
    program_words[0] = element_word(DIR_UP, '{MARCH_W1});
    program_words[1] = element_word(DIR_UP, '{MARCH_R1, MARCH_W0, MARCH_R0, MARCH_W1});
    program_words[2] = element_word(DIR_DOWN, '{MARCH_R1, MARCH_W0});
    program_words[3] = element_word(DIR_ANY, '{MARCH_R0});
    // ignored: beyond the element count
    program_words[4] = 32'hFFFF_FFFF;
    session(setup_word(1, 4'b0101, 1'b0, ALG_PROGRAM, 4), "programmed algorithm");

    // a programmed algorithm that reads before it writes sees the content of the last session
    program_words[0] = element_word(DIR_DOWN, '{MARCH_R1, MARCH_R1});
    program_words[1] = element_word(DIR_UP, '{MARCH_W0, MARCH_R0});
    session(setup_word(1, 4'b0001, 1'b1, ALG_PROGRAM, 2), "programmed reads first");

    // all eight elements, every direction code and every operation count
    program_words[0] = element_word(DIR_UP, '{MARCH_W0});
    program_words[1] = element_word(DIR_DOWN, '{MARCH_R0, MARCH_W1, MARCH_R1, MARCH_W0});
    program_words[2] = element_word(DIR_ANY, '{MARCH_R0, MARCH_W1});
    program_words[3] = element_word(DIR_UP, '{MARCH_R1, MARCH_R1, MARCH_W0});
    program_words[4] = element_word(DIR_DOWN, '{MARCH_R0});
    program_words[5] = element_word(DIR_UP, '{MARCH_W1, MARCH_R1});
    program_words[6] = element_word(DIR_DOWN, '{MARCH_R1, MARCH_W0, MARCH_R0});
    program_words[7] = element_word(DIR_ANY, '{MARCH_R0, MARCH_W1, MARCH_W0, MARCH_R0});
    session(setup_word(3, 4'b0110, 1'b0, ALG_PROGRAM, 8), "eight programmed elements, three lanes");
  endtask
endclass
