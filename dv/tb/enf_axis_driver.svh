typedef struct packed {
  logic                 last;
  logic [WordWidth-1:0] data;
} enf_axis_beat_t;

class enf_axis_transfer;
  longint unsigned edge_number;
  enf_axis_beat_t  beat;
endclass

// AXI4-Stream source on axis_in, with random gaps between words
class enf_axis_driver;
  virtual enf_axis_if vif;
  enf_axis_beat_t     pending       [$];
  int unsigned        gap_percent;
  int unsigned        gap_longest;
  longint unsigned    words_sent;
  int unsigned        gap_left;
  bit                 trace;

  // every transfer and every cycle with tvalid high, for the reference model
  enf_axis_transfer   transfers     [$];
  bit                 offered       [longint unsigned];
  enf_axis_beat_t     offered_beat  [longint unsigned];

  function new(input virtual enf_axis_if vif);
    this.vif = vif;
    gap_percent = 20;
    gap_longest = 3;
    trace = $test$plusargs("trace_axis");
    vif.in_tvalid = 1'b0;
    vif.in_tdata = '0;
    vif.in_tlast = 1'b0;
  endfunction

  function void push(input enf_words_t words, input bit tlast_on_trailer = 1'b1);
    foreach (words[i]) begin
      enf_axis_beat_t beat;
      beat.data = words[i];
      beat.last = tlast_on_trailer && i == words.size() - 1;
      pending.push_back(beat);
    end
  endfunction

  function void push_beat(input enf_word_t data, input bit last);
    enf_axis_beat_t beat;
    beat.data = data;
    beat.last = last;
    pending.push_back(beat);
  endfunction

  function bit busy();
    return pending.size() != 0 || vif.in_tvalid;
  endfunction

  // tvalid stays high with stable data until the word transfers
  task run();
    bit consumed = 1'b0;
    forever begin
      @(negedge vif.clk);
      if (consumed || !vif.rst_n) begin
        vif.in_tvalid = 1'b0;
        vif.in_tdata  = '0;
        vif.in_tlast  = 1'b0;
        consumed = 1'b0;
      end
      if (!vif.in_tvalid) begin
        if (gap_left != 0) begin
          gap_left--;
        end else if (pending.size() != 0) begin
          if (random_range(0, 99) < gap_percent) begin
            gap_left = random_range(0, gap_longest);
          end else begin
            vif.in_tvalid = 1'b1;
            vif.in_tdata  = pending[0].data;
            vif.in_tlast  = pending[0].last;
          end
        end
      end
      #1;
      if (vif.in_tvalid) begin
        offered[cycle_count+1] = 1'b1;
        offered_beat[cycle_count+1] = {vif.in_tlast, vif.in_tdata};
      end
      if (vif.in_tvalid && vif.in_tready && vif.rst_n) begin
        enf_axis_transfer transfer = new();
        transfer.edge_number = cycle_count + 1;
        transfer.beat = pending.pop_front();
        transfers.push_back(transfer);
        words_sent++;
        consumed = 1'b1;
        if (trace) begin
          $display("[%0d] axis in %08h last=%0b", transfer.edge_number, transfer.beat.data,
                   transfer.beat.last);
        end
      end
    end
  endtask

  task wait_idle();
    while (busy()) @(negedge vif.clk);
  endtask
endclass

class enf_axis_packet;
  enf_words_t      words;
  longint unsigned first_edge;
  longint unsigned last_edge;
  bit              crc_good;
endclass

// AXI4-Stream sink on axis_out, with random or long backpressure
class enf_axis_monitor;
  virtual enf_axis_if vif;
  int unsigned        ready_percent;
  int unsigned        stall_from;
  int unsigned        stall_cycles;
  enf_axis_packet     packets        [$];
  enf_axis_packet     current;
  longint unsigned    words_seen;
  longint unsigned    valid_edges    [$];
  longint unsigned    transfer_edges [$];
  bit                 held_valid;
  enf_axis_beat_t     held_beat;
  bit                 trace;
  bit                 ready_forced;
  bit                 ready_value;

  function new(input virtual enf_axis_if vif);
    this.vif = vif;
    ready_percent = 100;
    trace = $test$plusargs("trace_axis");
    vif.out_tready = 1'b1;
  endfunction

  // tready low for a number of cycles from now
  function void stall(input int unsigned cycles);
    stall_cycles = cycles;
  endfunction

  task run();
    forever begin
      bit transfer;
      @(negedge vif.clk);
      if (stall_cycles != 0) begin
        vif.out_tready = 1'b0;
        stall_cycles--;
      end else if (ready_forced) begin
        vif.out_tready = ready_value;
      end else begin
        vif.out_tready = random_range(0, 99) < ready_percent;
      end
      #1;
      if (!vif.rst_n) begin
        check(!vif.out_tvalid && vif.out_tdata == '0 && !vif.out_tlast, $sformatf(
              "axis out: tvalid %0b data %h last %0b during core reset",
              vif.out_tvalid,
              vif.out_tdata,
              vif.out_tlast
              ));
        held_valid = 1'b0;
        current = null;
        continue;
      end

      // a word offered and not taken must stay as it was
      if (held_valid) begin
        check(vif.out_tvalid && vif.out_tdata == held_beat.data && vif.out_tlast == held_beat.last,
              $sformatf(
              "axis out: word %h last %0b withdrawn or changed to %0b %h %0b",
              held_beat.data,
              held_beat.last,
              vif.out_tvalid,
              vif.out_tdata,
              vif.out_tlast
              ));
      end
      if (vif.out_tvalid) valid_edges.push_back(cycle_count + 1);
      transfer = vif.out_tvalid && vif.out_tready;
      held_valid = vif.out_tvalid && !vif.out_tready;
      held_beat.data = vif.out_tdata;
      held_beat.last = vif.out_tlast;
      if (!transfer) continue;

      words_seen++;
      transfer_edges.push_back(cycle_count + 1);
      if (current == null) begin
        current = new();
        current.first_edge = cycle_count + 1;
      end
      current.words.push_back(vif.out_tdata);
      if (trace) $display("[%0d] axis out %08h last=%0b", cycle_count + 1, vif.out_tdata, vif.out_tlast);
      if (vif.out_tlast) begin
        enf_words_t body = current.words[0:current.words.size()-2];
        enf_word_t  expected = packet_crc(body);
        enf_word_t  trailer = current.words[current.words.size()-1];
        current.last_edge = cycle_count + 1;
        current.crc_good  = trailer == expected;
        check(trailer == expected || trailer == ~expected, $sformatf(
              "axis out: packet %h trailer %h is neither %h nor %h",
              current.words[0],
              trailer,
              expected,
              ~expected
              ));
        packets.push_back(current);
        current = null;
      end
    end
  endtask

  function enf_axis_packet find_header(input enf_word_t header, input longint unsigned after_edge);
    foreach (packets[i]) begin
      if (packets[i].first_edge > after_edge && packets[i].words[0] == header) return packets[i];
    end
    return null;
  endfunction
endclass
