class enf_out_packet;
  longint unsigned header_edge;
  longint unsigned trailer_edge;
  enf_words_t      words;
  bit              crc_good;
endclass

class enf_tp_monitor;
  virtual enf_tb_if vif;
  enf_scoreboard    scoreboard;
  enf_out_packet    packets      [$];
  enf_out_packet    current;
  bit               tail_return;
  longint unsigned  words_seen;
  longint unsigned  words_framed;
  int unsigned      crc_inverted;
  bit               axis_seen;

  function new(input virtual enf_tb_if vif, input enf_scoreboard scoreboard);
    this.vif = vif;
    this.scoreboard = scoreboard;
  endfunction

  function void close_packet();
    enf_words_t body = current.words[0:current.words.size()-2];
    enf_word_t  expected = packet_crc(body);
    enf_word_t  trailer = current.words[current.words.size()-1];
    current.crc_good = trailer == expected;
    if (!current.crc_good) crc_inverted++;
    check(trailer == expected || trailer == ~expected, $sformatf(
          "returned packet %h at edge %0d: trailer %h is neither %h nor %h",
          current.words[0],
          current.header_edge,
          trailer,
          expected,
          ~expected
          ));
    packets.push_back(current);
    current = null;
  endfunction

  // Output words are framed by the kinds that left the tail two edges earlier, because a packet
  // closed early by the ingress is shorter than its header's length.
  function void take(input longint unsigned sample_edge, input bit valid, input enf_word_t data);
    enf_ring_word_t tail;
    bit expected_valid;
    if (!tail_lookup(sample_edge - 2, tail)) begin
      check(!valid, $sformatf("test port output word %h with no tail word two edges before", data));
      return;
    end
    if (tail.valid && tail.kind == KIND_HEADER) tail_return = tail.data[19];
    expected_valid = tail.valid && tail.source != SRC_AXIS &&
        (tail.kind == KIND_HEADER ? tail.data[19] : tail_return);
    if (valid != expected_valid) begin
      check(1'b0, $sformatf("test port output valid %0b, tail word two edges before %h", valid, tail
            ));
      return;
    end
    if (!valid) return;
    words_framed++;
    if (tail.kind != KIND_TRAILER) begin
      check(data == tail.data, $sformatf("test port output %h, tail word %h", data, tail.data));
    end
    case (tail.kind)
      KIND_HEADER: begin
        check(current == null, "returned header inside a packet");
        current = new();
        current.header_edge = sample_edge;
        current.words.push_back(data);
      end
      KIND_PAYLOAD: begin
        if (current == null) check(1'b0, "returned payload word outside a packet");
        else current.words.push_back(data);
      end
      KIND_TRAILER: begin
        if (current == null) begin
          check(1'b0, "returned trailer outside a packet");
        end else begin
          current.words.push_back(data);
          current.trailer_edge = sample_edge;
          close_packet();
        end
      end
      default: check(1'b0, $sformatf("returned word %h of kind none", data));
    endcase
  endfunction

  // sampled after the drivers have settled at the falling edge
  task run();
    forever begin
      longint unsigned sample_edge;
      @(negedge vif.clk);
      #2;
      sample_edge = cycle_count + 1;
      scoreboard.observe(sample_edge, vif.tp_out_valid, vif.tp_out_data);
      if (vif.axis_out_tvalid) axis_seen = 1'b1;
      if (vif.tp_out_valid) words_seen++;
      if (!vif.rst_n) begin
        check(!vif.tp_out_valid && vif.tp_out_data == '0, $sformatf(
              "test port output %0b %h during core reset", vif.tp_out_valid, vif.tp_out_data));
        current = null;
        tail_return = 1'b0;
      end else begin
        take(sample_edge, vif.tp_out_valid, vif.tp_out_data);
      end
    end
  endtask

  function enf_out_packet find_header(input enf_word_t header, input longint unsigned after_edge);
    foreach (packets[i]) begin
      if (packets[i].header_edge > after_edge && packets[i].words[0] == header) return packets[i];
    end
    return null;
  endfunction

  function enf_out_packet find_at(input enf_word_t header, input longint unsigned header_edge);
    foreach (packets[i]) begin
      if (packets[i].header_edge == header_edge && packets[i].words[0] == header) return packets[i];
    end
    return null;
  endfunction
endclass
