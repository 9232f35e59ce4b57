typedef enum int {
  TAP_EVENT_EDGE,
  TAP_EVENT_UPDATE,
  TAP_EVENT_CAPTURE,
  TAP_EVENT_TAP_RESET,
  TAP_EVENT_CORE_LOW,
  TAP_EVENT_CORE_HIGH
} enf_tap_event_e;

typedef struct {
  enf_tap_event_e kind;
  longint         time_ps;
  int             read_id;
  bit             has_word;
  logic [31:0]    data;
  bit             last;
} enf_tap_event_t;

typedef enum int {
  TAP_FRAME_HEADER,
  TAP_FRAME_PACKET,
  TAP_FRAME_DISCARD,
  TAP_FRAME_UNKNOWN
} enf_tap_frame_e;

// outcomes of an Update-DR of PACKET
typedef enum int {
  TAP_UPDATE_IGNORED,
  TAP_UPDATE_PUSHED,
  TAP_UPDATE_DROPPED
} enf_tap_update_e;

// A pushed word, and the clk edge times between which it left the FIFO. Words that reach node 0
// are placed by their transfer there, and words that the ingress discards by the reference model,
// which takes them. A word that the reference model does not hold (known low) is placed here.
typedef struct {
  int          update_id;
  longint      update_time;
  bit          known;
  bit          has_word;
  logic [31:0] data;
  bit          last;
  bit          discarded;
  bit          header;
  longint      offer_early;
  longint      offer_late;
  bit          taken;
  longint      taken_early;
  longint      taken_late;
} enf_tap_word_t;

// the FIFO as one outcome of the open Update-DR edges sees it
class enf_tap_fifo_state;
  enf_tap_word_t   words            [$];
  bit              dropped;
  enf_tap_frame_e  frame;
  int unsigned     remaining;
  longint          last_taken_early;
  longint          last_taken_late;
  enf_tap_update_e path             [$];

  function new();
    clear();
  endfunction

  function void clear();
    words.delete();
    frame = TAP_FRAME_HEADER;
    remaining = 0;
    last_taken_early = -1;
    last_taken_late = -1;
  endfunction

  function enf_tap_fifo_state copy();
    enf_tap_fifo_state other = new();
    other.words = words;
    other.dropped = dropped;
    other.frame = frame;
    other.remaining = remaining;
    other.last_taken_early = last_taken_early;
    other.last_taken_late = last_taken_late;
    other.path = path;
    return other;
  endfunction

  // packet framing as the ingress sees the words in order
  function void frame_word(ref enf_tap_word_t word, input int unsigned node_count);
    word.discarded = 1'b0;
    word.header = 1'b0;
    if (!word.has_word || node_count == 0) frame = TAP_FRAME_UNKNOWN;
    case (frame)
      TAP_FRAME_HEADER: begin
        word.header = 1'b1;
        if (header_error(word.data, node_count) != ERR_NONE) begin
          word.discarded = 1'b1;
          frame = word.last ? TAP_FRAME_HEADER : TAP_FRAME_DISCARD;
        end else begin
          remaining = int'(word.data[15:0]) + 1;
          frame = TAP_FRAME_PACKET;
        end
      end
      TAP_FRAME_PACKET: begin
        remaining--;
        if (remaining == 0) frame = TAP_FRAME_HEADER;
      end
      TAP_FRAME_DISCARD: begin
        word.discarded = 1'b1;
        if (word.last) frame = TAP_FRAME_HEADER;
      end
      default: ;
    endcase
  endfunction

  // the path of a state that a read saw leads to this one
  function bit descends_from(input enf_tap_update_e older[$]);
    if (older.size() > path.size()) return 1'b0;
    foreach (older[i]) if (older[i] != path[i]) return 1'b0;
    return 1'b1;
  endfunction
endclass

// one TAPSTATUS scan: the ranges that its Capture-DR allows in every open outcome, and the bits
// that it shifted out
class enf_tap_read;
  longint                 capture_time;
  bit                     decided;
  bit                     unknown;
  int                     epoch;
  int                     level_low    [$];
  int                     level_high   [$];
  bit                     dropped      [$];
  enf_tap_update_e        paths        [$] [$];
  int                     reset_low;
  int                     reset_high;
  bit                     in_drain;
  bit                     shifted;
  logic            [31:0] bits;
  int unsigned            bit_count;
endclass

// a word leaving the FIFO: a transfer seen at node 0, or a word that the ingress discarded
typedef struct {
  longint time_ps;
  longint early_ps;
  longint update_time;
} enf_tap_departure_t;

// The tck edges and the departures are walked together in time order, up to the cycle that the
// reference model takes next, because a transfer is seen at node 0 three edges after it happens
// and a discarded word is known once the reference model has taken its cycle.
class enf_tap_status_model;
  enf_tap_event_t     events               [$];
  enf_tap_departure_t departures           [$];

  // clk edge numbers to time
  longint             clock_reference;
  longint             clock_reference_time;
  longint             clock_period;

  // the reference model that takes the discarded words, when one is attached
  enf_ref_model       ports;
  int unsigned        node_count;

  // state at the point the walk has reached, one per open outcome
  longint             edge_times           [$];
  enf_tap_fifo_state  states               [$];
  int unsigned        state_limit;
  int                 epoch;
  int                 update_count;
  bit                 unknown;
  bit                 core_low;
  longint             release_time;
  longint             leave_time;
  int unsigned        edges_from_release;
  int unsigned        edges_after_leave;

  enf_tap_read        reads                [$];
  string              verdicts             [$];

  // counts for the report and the tests' coverage checks
  int unsigned        pushes_counted;
  int unsigned        drops_counted;
  int unsigned        ignored_updates;
  int unsigned        open_updates;
  int unsigned        open_decided;
  int unsigned        discards_counted;
  int unsigned        discards_since_read;
  int unsigned        discards_placed;
  int unsigned        orphan_transfers;
  int unsigned        reads_compared;
  int unsigned        reads_exact;
  int unsigned        reads_either;
  int unsigned        reads_unknown;
  int unsigned        reads_in_drain;
  int unsigned        reads_failed;
  int unsigned        reads_after_discard;
  int unsigned        reads_discard_held;
  int unsigned        level_reads          [9];
  bit                 trace;

  function new();
    enf_tap_fifo_state first = new();
    states.push_back(first);
    clock_period = 0;
    core_low = 1'b1;
    release_time = -1;
    leave_time = -1;
    state_limit = 8;
    trace = $test$plusargs("trace_tapstatus");
  endfunction

  function void set_clock(input longint reference_edge, input longint reference_time,
                          input longint period);
    clock_reference = reference_edge;
    clock_reference_time = reference_time;
    clock_period = period;
  endfunction

  function longint edge_time(input longint edge_number);
    return clock_reference_time + (edge_number - clock_reference) * clock_period;
  endfunction

  function longint edge_number(input longint time_ps);
    return clock_reference + (time_ps - clock_reference_time) / clock_period;
  endfunction

  // monitor side
  function void add_event(input enf_tap_event_e kind, input longint time_ps,
                          input int read_id = -1);
    enf_tap_event_t entry;
    entry.kind = kind;
    entry.time_ps = time_ps;
    entry.read_id = read_id;
    entry.has_word = 1'b0;
    entry.data = '0;
    entry.last = 1'b0;
    events.push_back(entry);
  endfunction

  // an Update-DR of PACKET with the word that the scan left in the register
  function void update(input longint time_ps, input bit has_word, input logic [31:0] data,
                       input bit last);
    add_event(TAP_EVENT_UPDATE, time_ps);
    events[events.size()-1].has_word = has_word;
    events[events.size()-1].data = data;
    events[events.size()-1].last = last;
  endfunction

  function int capture(input longint time_ps);
    enf_tap_read read = new();
    read.capture_time = time_ps;
    reads.push_back(read);
    add_event(TAP_EVENT_CAPTURE, time_ps, reads.size() - 1);
    return reads.size() - 1;
  endfunction

  function void shifted(input int read_id, input logic [31:0] bits, input int unsigned bit_count);
    reads[read_id].bits = bits;
    reads[read_id].bit_count = bit_count > 32 ? 32 : bit_count;
    reads[read_id].shifted = 1'b1;
    if (reads[read_id].decided) compare(read_id);
  endfunction

  // a word that the TAP bridge transferred into the ingress at a clk edge
  function void transfer(input longint edge_number);
    enf_tap_departure_t departure;
    departure.time_ps = edge_time(edge_number);
    departure.early_ps = departure.time_ps;
    departure.update_time = -1;
    departures.push_back(departure);
  endfunction

  // a word of an Update-DR at a given time that the reference model took as discarded
  function void discarded(input longint edge_number, input longint early_edge,
                          input longint update_time);
    enf_tap_departure_t departure;
    departure.time_ps = edge_time(edge_number);
    departure.early_ps = edge_time(early_edge);
    departure.update_time = update_time;
    departures.push_back(departure);
  endfunction

  // The level that a Capture-DR or an Update-DR at the newest edge sees in one state, from the
  // words taken before edge c-2 (at most) and also those that can be taken at its time (at
  // least). Words trimmed away were taken before every kept edge.
  function void level_range(input enf_tap_fifo_state state, output int low, output int high);
    longint before_time = edge_times.size() >= 3 ? edge_times[edge_times.size()-3] : -1;
    int taken_before = 0;
    int taken_at = 0;
    foreach (state.words[i]) begin
      if (!state.words[i].taken) continue;
      if (state.words[i].taken_late < before_time) taken_before++;
      else if (state.words[i].taken_early <= before_time) taken_at++;
    end
    high = int'(state.words.size()) - taken_before;
    low  = high - taken_at;
  endfunction

  // 1 in reset, 0 out of it, and low below high where either is allowed. The first three edges
  // from the rise of rst_n are surely in reset, and the fourth edge after the core leaves reset
  // surely out of it, whichever of the two the synchronizer counts from.
  function void reset_range(output int low, output int high);
    if (core_low || edges_from_release <= 3) begin
      low  = 1;
      high = 1;
    end else if (edges_after_leave >= 4) begin
      low  = 0;
      high = 0;
    end else begin
      low  = 0;
      high = 1;
    end
  endfunction

  // States that a reset made equal are merged, and reads from before it no longer prune. A core
  // reset keeps the word-dropped bit, so outcomes that differ in it stay apart.
  function void clear_words(input bit clear_dropped);
    enf_tap_fifo_state kept[$];
    foreach (states[i]) begin
      bit same = 1'b0;
      states[i].clear();
      if (clear_dropped) states[i].dropped = 1'b0;
      foreach (kept[k]) if (kept[k].dropped == states[i].dropped) same = 1'b1;
      if (!same) kept.push_back(states[i]);
    end
    states = kept;
    if (states.size() == 1) states[0].path.delete();
    epoch++;
    unknown = 1'b0;
  endfunction

  // A word seen at node 0 leaves the FIFO as the oldest word that the ingress forwards, and a
  // discarded word is found by its Update-DR. A word placed here must have left before a later
  // one reaches node 0.
  function void apply_departure(input enf_tap_departure_t departure);
    foreach (states[s]) begin
      enf_tap_fifo_state state = states[s];
      int index = -1;
      foreach (state.words[i]) begin
        enf_tap_word_t word = state.words[i];
        if (departure.update_time >= 0) begin
          if (index < 0 && !word.taken && word.update_time == departure.update_time) index = i;
          continue;
        end
        if (index < 0 && word.discarded && !word.known && s == 0 && !unknown &&
            (!word.taken || word.taken_early >= departure.time_ps)) begin
          verdicts.push_back($sformatf(
                             "tapstatus: a word at node 0 transferred at %0d ps before discarded word %08h left the FIFO",
                             departure.time_ps,
                             word.data
                             ));
        end
        if (index < 0 && !word.taken && !(word.discarded && !word.known)) index = i;
      end
      if (index < 0) begin
        if (s == 0) orphan_transfers++;
        continue;
      end
      if (departure.update_time >= 0) state.words[index].discarded = 1'b1;
      state.words[index].taken = 1'b1;
      state.words[index].taken_early = departure.early_ps;
      state.words[index].taken_late = departure.time_ps;
      state.last_taken_early = departure.early_ps;
      state.last_taken_late = departure.time_ps;
    end
    if (departure.update_time >= 0) begin
      discards_counted++;
      discards_since_read++;
      if (trace) begin
        $display("tapstatus: discarded word of the Update-DR at %0d ps taken at %0d ps",
                 departure.update_time, departure.time_ps);
      end
    end
  endfunction

  // A discarded word that the reference model does not hold leaves at its first offer, because
  // the TAP bridge keeps the ring through the discard, and a discarded header at the first cycle
  // in which the reference model's owner and lock let the TAP bridge be granted. With a limit, a
  // word is placed only at an edge up to it, so that a header can wait for the grant.
  function void place_discarded(input enf_tap_fifo_state state, input longint limit);
    foreach (state.words[i]) begin
      longint early;
      longint late;
      if (state.words[i].taken) continue;
      if (state.words[i].known || !state.words[i].discarded) break;
      early = state.words[i].offer_early;
      late  = state.words[i].offer_late;
      if (state.last_taken_late >= 0 && state.last_taken_late + clock_period > late) begin
        late = state.last_taken_late + clock_period;
      end
      if (state.last_taken_early >= 0 && state.last_taken_early + clock_period > early) begin
        early = state.last_taken_early + clock_period;
      end
      if (early > late) early = late;
      if (limit >= 0) begin
        if (edge_number(late) > limit) break;
        if (edge_number(late) < limit) early = edge_time(limit);
        late = edge_time(limit);
        if (state.words[i].header && ports != null && !ports.tap_grant_possible(limit)) break;
      end
      state.words[i].taken = 1'b1;
      state.words[i].taken_early = early;
      state.words[i].taken_late = late;
      state.last_taken_early = early;
      state.last_taken_late = late;
      discards_placed++;
      discards_since_read++;
    end
  endfunction

  // words taken before every kept tck edge are no longer needed
  function void trim(input enf_tap_fifo_state state);
    if (edge_times.size() < 3) return;
    while (state.words.size() != 0 && state.words[0].taken &&
           state.words[0].taken_late < edge_times[0]) begin
      void'(state.words.pop_front());
    end
  endfunction

  // the outcomes that an Update-DR at the newest edge allows in one state
  function void update_outcomes(input enf_tap_fifo_state state,
                                output enf_tap_update_e outcomes[$]);
    int low;
    int high;
    int reset_low;
    int reset_high;
    reset_range(reset_low, reset_high);
    level_range(state, low, high);
    outcomes.delete();
    if (reset_high == 1) outcomes.push_back(TAP_UPDATE_IGNORED);
    if (reset_low == 1) return;
    if (low < 8) outcomes.push_back(TAP_UPDATE_PUSHED);
    if (high >= 8) outcomes.push_back(TAP_UPDATE_DROPPED);
  endfunction

  function void apply_update(input enf_tap_event_t entry);
    enf_tap_fifo_state next[$];
    enf_tap_word_t word;
    int pushes = 0;
    int drops = 0;
    int ignores = 0;
    word.update_id = update_count++;
    word.update_time = entry.time_ps;
    word.known = ports != null && ports.tap_update_known(entry.time_ps);
    word.has_word = entry.has_word;
    word.data = entry.data;
    word.last = entry.last;
    word.taken = 1'b0;
    word.taken_early = -1;
    word.taken_late = -1;

    // edge E is the first clk edge after the Update-DR, or the edge at its time
    word.offer_late = -1;
    word.offer_early = -1;
    if (clock_period != 0) begin
      longint offset = entry.time_ps - clock_reference_time;
      word.offer_late = edge_time(clock_reference + offset / clock_period + 4);
      word.offer_early = offset % clock_period == 0 ? word.offer_late - clock_period : word.offer_late;
    end

    foreach (states[s]) begin
      enf_tap_update_e outcomes[$];
      update_outcomes(states[s], outcomes);
      foreach (outcomes[o]) begin
        enf_tap_fifo_state state = outcomes.size() == 1 ? states[s] : states[s].copy();
        if (outcomes.size() > 1) state.path.push_back(outcomes[o]);
        case (outcomes[o])
          TAP_UPDATE_IGNORED: ignores++;
          TAP_UPDATE_DROPPED: begin
            state.dropped = 1'b1;
            drops++;
          end
          default: begin
            enf_tap_word_t pushed_word = word;
            state.frame_word(pushed_word, node_count);
            state.words.push_back(pushed_word);
            pushes++;
          end
        endcase
        next.push_back(state);
      end
    end
    // past the limit only the first outcome is followed, and reads are not compared until a reset
    if (next.size() > state_limit) begin
      enf_tap_fifo_state first = next[0];
      next.delete();
      next.push_back(first);
      unknown = 1'b1;
    end
    states = next;

    if (pushes != 0 && drops == 0 && ignores == 0) pushes_counted++;
    else if (drops != 0 && pushes == 0 && ignores == 0) drops_counted++;
    else if (ignores != 0 && pushes == 0 && drops == 0) ignored_updates++;
    else open_updates++;
    if (trace) begin
      $display("tapstatus: Update-DR at %0d ps, %0d outcomes, word %08h", entry.time_ps,
               states.size(), entry.data);
    end
  endfunction

  function void apply_event(input enf_tap_event_t entry);
    case (entry.kind)
      TAP_EVENT_EDGE: begin
        edge_times.push_back(entry.time_ps);
        if (edge_times.size() > 8) void'(edge_times.pop_front());
        if (!core_low && entry.time_ps >= release_time) edges_from_release++;
        if (!core_low && entry.time_ps > leave_time) edges_after_leave++;
      end
      TAP_EVENT_UPDATE: apply_update(entry);
      TAP_EVENT_CAPTURE: decide(entry.read_id);
      TAP_EVENT_TAP_RESET: clear_words(1'b1);
      TAP_EVENT_CORE_LOW: begin
        clear_words(1'b0);
        core_low = 1'b1;
      end
      TAP_EVENT_CORE_HIGH: begin
        core_low = 1'b0;
        release_time = entry.time_ps;
        leave_time = entry.time_ps;
        if (clock_period != 0) begin
          longint after = entry.time_ps - clock_reference_time;
          longint first = after >= 0 ? after / clock_period + 1 : 0;
          leave_time = clock_reference_time + (first + 1) * clock_period;
        end
        edges_from_release = 0;
        edges_after_leave  = 0;
      end
      default: ;
    endcase
  endfunction

  // expectation of a Capture-DR of TAPSTATUS at the newest edge, in every open outcome
  function void decide(input int read_id);
    enf_tap_read read = reads[read_id];
    longint drain_from = edge_times.size() >= 4 ? edge_times[edge_times.size()-4] : -1;
    longint drain_to = edge_times.size() >= 2 ? edge_times[edge_times.size()-2] : -1;
    longint before_time = edge_times.size() >= 3 ? edge_times[edge_times.size()-3] : -1;
    bit held_discard = 1'b0;
    reset_range(read.reset_low, read.reset_high);
    read.unknown = unknown;
    read.epoch = epoch;
    read.in_drain = 1'b0;
    foreach (states[s]) begin
      int low;
      int high;
      level_range(states[s], low, high);
      read.level_low.push_back(low);
      read.level_high.push_back(high);
      read.dropped.push_back(states[s].dropped);
      read.paths.push_back(states[s].path);
    end

    // reads inside a drain, and reads that count discarded words as held or as gone
    foreach (states[0].words[i]) begin
      enf_tap_word_t word = states[0].words[i];
      if (word.taken && word.taken_late > drain_from && word.taken_late < drain_to) begin
        read.in_drain = 1'b1;
      end
      if (word.discarded && (!word.taken || word.taken_late >= before_time)) held_discard = 1'b1;
    end
    if (held_discard) reads_discard_held++;
    if (discards_since_read != 0) reads_after_discard++;
    discards_since_read = 0;
    read.decided = 1'b1;
    if (read.shifted) compare(read_id);
  endfunction

  // live states that descend from none of the outcomes that a read accepted are dropped
  function void prune(input enf_tap_read read, input bit accepted[$]);
    enf_tap_fifo_state kept[$];
    if (read.epoch != epoch || states.size() < 2) return;
    foreach (states[s]) begin
      bit keep = 1'b0;
      foreach (accepted[c]) if (accepted[c] && states[s].descends_from(read.paths[c])) keep = 1'b1;
      if (keep) kept.push_back(states[s]);
    end
    if (kept.size() == 0 || kept.size() == states.size()) return;
    states = kept;
    if (states.size() == 1) open_decided++;
  endfunction

  function void compare(input int read_id);
    enf_tap_read read = reads[read_id];
    int unsigned count = read.bit_count;
    logic [31:0] bits = read.bits;
    int level = int'(bits[8:5]);
    string problems = "";
    string allowed = "";
    logic [31:0] reserved_mask = 32'hFFFF_FE00;
    bit accepted[$];
    bit any = 1'b0;
    if (count < 32) reserved_mask &= (32'h1 << count) - 1;
    if ((bits & reserved_mask) != '0) problems = {problems, " reserved bits"};
    if (count >= 1 && (int'(bits[0]) < read.reset_low || int'(bits[0]) > read.reset_high)) begin
      problems = {problems, " core-in-reset"};
    end
    if (count >= 9 && (bits[1] != (level == 8) || bits[2] != (level == 0))) begin
      problems = {problems, " full-or-empty"};
    end

    // the level and the word-dropped bit must fit one open outcome
    foreach (read.level_low[c]) begin
      bit level_ok = count < 9 || (level >= read.level_low[c] && level <= read.level_high[c]);
      bit dropped_ok = count < 4 || bits[3] == read.dropped[c];
      accepted.push_back(level_ok && dropped_ok);
      if (level_ok && dropped_ok) any = 1'b1;
      if (c != 0) allowed = {allowed, " or "};
      allowed = {
        allowed,
        $sformatf(
            "level %0d to %0d with word-dropped %0b",
            read.level_low[c],
            read.level_high[c],
            read.dropped[c]
        )
      };
    end
    if (!read.unknown && !any) problems = {problems, " level or word-dropped"};
    if (!read.unknown && any) prune(read, accepted);

    reads_compared++;
    if (read.unknown || read.level_low.size() > 1) reads_unknown++;
    else if (read.level_low[0] == read.level_high[0]) reads_exact++;
    else reads_either++;
    if (count >= 9 && level <= 8) level_reads[level]++;
    if (read.in_drain && count >= 9 && level > 0 && level < 8) reads_in_drain++;
    if (problems == "") begin
      verdicts.push_back("");
    end else begin
      reads_failed++;
      verdicts.push_back($sformatf(
                         "tapstatus: %h from Capture-DR at %0d ps (%0d bits), wrong:%s, allowed %s, core in reset %0d to %0d",
                         bits,
                         read.capture_time,
                         count,
                         problems,
                         allowed,
                         read.reset_low,
                         read.reset_high
                         ));
    end
    if (trace) begin
      $display("tapstatus: read %0d at %0d ps gives %h, allowed %s, compared %0b", read_id,
               read.capture_time, bits, allowed, !read.unknown);
    end
  endfunction

  function void place_all(input longint limit);
    if (clock_period == 0) return;
    foreach (states[s]) place_discarded(states[s], limit);
  endfunction

  // Walks both lists up to a time, departures first where the times are equal, and places the
  // discarded words that the walk has made known. The limit is the clk edge up to which words
  // are placed, or -1 for no limit.
  function void evaluate(input longint until_time, input longint limit = -1);
    forever begin
      bit take_departure;
      bit take_event;
      take_departure = departures.size() != 0 && departures[0].time_ps <= until_time;
      take_event = events.size() != 0 && events[0].time_ps <= until_time;
      if (take_departure && take_event) take_event = events[0].time_ps < departures[0].time_ps;
      if (take_event) apply_event(events.pop_front());
      else if (take_departure) apply_departure(departures.pop_front());
      else break;
      place_all(limit);
    end
    place_all(limit);
    foreach (states[s]) trim(states[s]);
  endfunction

  // everything before a clk edge, ahead of the reference model's step of that cycle
  function void walk_to(input longint edge_number);
    if (clock_period == 0) return;
    evaluate(edge_time(edge_number) - 1, edge_number);
  endfunction

  function string summary();
    string levels = $sformatf("%0d", level_reads[0]);
    for (int i = 1; i < 9; i++) levels = {levels, $sformatf("/%0d", level_reads[i])};
    return $sformatf(
        {
          "TAPSTATUS reads=%0d exact=%0d either=%0d open=%0d in_drain=%0d after_discard=%0d ",
          "discard_held=%0d ",
          "failed=%0d levels_0_to_8=%s pushes=%0d drops=%0d ignored=%0d open_updates=%0d ",
          "open_decided=%0d discarded=%0d placed_here=%0d orphans=%0d"
        },
        reads_compared,
        reads_exact,
        reads_either,
        reads_unknown,
        reads_in_drain,
        reads_after_discard,
        reads_discard_held,
        reads_failed,
        levels,
        pushes_counted,
        drops_counted,
        ignored_updates,
        open_updates,
        open_decided,
        discards_counted,
        discards_placed,
        orphan_transfers
    );
  endfunction
endclass
