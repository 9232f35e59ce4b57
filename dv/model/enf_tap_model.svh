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
} enf_tap_event_t;

// one TAPSTATUS scan: the ranges that its Capture-DR allows, and the bits that it shifted out
typedef struct {
  longint      capture_time;
  bit          decided;
  bit          unknown;
  int          level_low;
  int          level_high;
  bit          dropped;
  int          reset_low;
  int          reset_high;
  bit          in_drain;
  bit          shifted;
  logic [31:0] bits;
  int unsigned bit_count;
} enf_tap_read_t;

// The tck edges and the transfers are walked together in time order, a few clk periods behind
// the present, because a transfer is seen at node 0 three edges after it happens.
class enf_tap_status_model;
  enf_tap_event_t events               [$];
  longint         transfer_times       [$];

  // clk edge numbers to time
  longint         clock_reference;
  longint         clock_reference_time;
  longint         clock_period;

  // state at the point the walk has reached
  longint         edge_times           [$];
  int unsigned    pushed;
  longint         taken_times          [$];
  bit             dropped;
  bit             unknown;
  bit             core_low;
  longint         release_time;
  longint         leave_time;
  int unsigned    edges_from_release;
  int unsigned    edges_after_leave;

  enf_tap_read_t  reads                [$];
  string          verdicts             [$];

  // counts for the report and the tests' coverage checks
  int unsigned    pushes_counted;
  int unsigned    drops_counted;
  int unsigned    ignored_updates;
  int unsigned    orphan_transfers;
  int unsigned    reads_compared;
  int unsigned    reads_exact;
  int unsigned    reads_either;
  int unsigned    reads_unknown;
  int unsigned    reads_in_drain;
  int unsigned    reads_failed;
  int unsigned    level_reads          [9];
  bit             trace;

  function new();
    clock_period = 0;
    core_low = 1'b1;
    release_time = -1;
    leave_time = -1;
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

  // monitor side
  function void add_event(input enf_tap_event_e kind, input longint time_ps,
                          input int read_id = -1);
    enf_tap_event_t entry;
    entry.kind = kind;
    entry.time_ps = time_ps;
    entry.read_id = read_id;
    events.push_back(entry);
  endfunction

  function int capture(input longint time_ps);
    enf_tap_read_t read;
    read.capture_time = time_ps;
    read.decided = 1'b0;
    read.shifted = 1'b0;
    read.bits = '0;
    read.bit_count = 0;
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
    transfer_times.push_back(edge_time(edge_number));
  endfunction

  // the level that a Capture-DR or an Update-DR at the newest edge sees, from the words taken
  // before edge c-2 (at most) and also those taken at its time (at least)
  function void level_range(output int low, output int high);
    longint before_time = edge_times.size() >= 3 ? edge_times[edge_times.size()-3] : -1;
    int taken_before = 0;
    int taken_at = 0;
    foreach (taken_times[i]) begin
      if (taken_times[i] < before_time) taken_before++;
      else if (taken_times[i] == before_time) taken_at++;
    end
    high = int'(pushed) - taken_before;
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

  function void clear_words();
    pushed = 0;
    taken_times.delete();
    unknown = 1'b0;
  endfunction

  function void apply_transfer(input longint time_ps);
    if (pushed > taken_times.size()) taken_times.push_back(time_ps);
    else orphan_transfers++;
  endfunction

  function void apply_event(input enf_tap_event_t entry);
    int low;
    int high;
    int reset_low;
    int reset_high;
    case (entry.kind)
      TAP_EVENT_EDGE: begin
        edge_times.push_back(entry.time_ps);
        if (edge_times.size() > 8) void'(edge_times.pop_front());
        if (!core_low && entry.time_ps >= release_time) edges_from_release++;
        if (!core_low && entry.time_ps > leave_time) edges_after_leave++;
      end
      TAP_EVENT_UPDATE: begin
        reset_range(reset_low, reset_high);
        level_range(low, high);
        if (reset_low == 1) begin
          ignored_updates++;
        end else if (reset_high == 1 || unknown) begin
          unknown = 1'b1;
        end else if (low >= 8) begin
          dropped = 1'b1;
          drops_counted++;
        end else if (high < 8) begin
          pushed++;
          pushes_counted++;
        end else begin
          unknown = 1'b1;
        end
        if (trace) begin
          $display("tapstatus: Update-DR at %0d ps, level %0d to %0d, reset %0d to %0d, known %0b",
                   entry.time_ps, low, high, reset_low, reset_high, !unknown);
        end
      end
      TAP_EVENT_CAPTURE: decide(entry.read_id);
      TAP_EVENT_TAP_RESET: begin
        clear_words();
        dropped = 1'b0;
      end
      TAP_EVENT_CORE_LOW: begin
        clear_words();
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

  // expectation of a Capture-DR of TAPSTATUS at the newest edge
  function void decide(input int read_id);
    longint drain_from = edge_times.size() >= 4 ? edge_times[edge_times.size()-4] : -1;
    longint drain_to = edge_times.size() >= 2 ? edge_times[edge_times.size()-2] : -1;
    level_range(reads[read_id].level_low, reads[read_id].level_high);
    reset_range(reads[read_id].reset_low, reads[read_id].reset_high);
    reads[read_id].dropped  = dropped;
    reads[read_id].unknown  = unknown;
    reads[read_id].in_drain = 1'b0;
    foreach (taken_times[i]) begin
      if (taken_times[i] > drain_from && taken_times[i] < drain_to) reads[read_id].in_drain = 1'b1;
    end
    reads[read_id].decided = 1'b1;
    if (reads[read_id].shifted) compare(read_id);
  endfunction

  function void compare(input int read_id);
    enf_tap_read_t read = reads[read_id];
    int unsigned count = read.bit_count;
    logic [31:0] bits = read.bits;
    int level = int'(bits[8:5]);
    string problems = "";
    logic [31:0] reserved_mask = 32'hFFFF_FE00;
    if (count < 32) reserved_mask &= (32'h1 << count) - 1;
    if ((bits & reserved_mask) != '0) problems = {problems, " reserved bits"};
    if (count >= 1 && (int'(bits[0]) < read.reset_low || int'(bits[0]) > read.reset_high)) begin
      problems = {problems, " core-in-reset"};
    end
    if (count >= 9 && (bits[1] != (level == 8) || bits[2] != (level == 0))) begin
      problems = {problems, " full-or-empty"};
    end
    if (count >= 9 && !read.unknown && (level < read.level_low || level > read.level_high)) begin
      problems = {problems, " level"};
    end
    if (count >= 4 && !read.unknown && bits[3] != read.dropped) begin
      problems = {problems, " word-dropped"};
    end

    reads_compared++;
    if (read.unknown) reads_unknown++;
    else if (read.level_low == read.level_high) reads_exact++;
    else reads_either++;
    if (count >= 9 && level <= 8) level_reads[level]++;
    if (read.in_drain && count >= 9 && level > 0 && level < 8) reads_in_drain++;
    if (problems == "") begin
      verdicts.push_back("");
    end else begin
      string allowed = $sformatf(
          "level %0d to %0d, word-dropped %0b, core in reset %0d to %0d",
          read.level_low,
          read.level_high,
          read.dropped,
          read.reset_low,
          read.reset_high
      );
      reads_failed++;
      verdicts.push_back($sformatf(
                         "tapstatus: %h from Capture-DR at %0d ps (%0d bits), wrong:%s, allowed %s",
                         bits,
                         read.capture_time,
                         count,
                         problems,
                         allowed
                         ));
    end
    if (trace) begin
      $display("tapstatus: read %0d at %0d ps gives %h, level %0d to %0d, compared %0b", read_id,
               read.capture_time, bits, read.level_low, read.level_high, !read.unknown);
    end
  endfunction

  // walk both lists up to a time, transfers first where the times are equal
  function void evaluate(input longint until_time);
    forever begin
      bit take_transfer;
      bit take_event;
      take_transfer = transfer_times.size() != 0 && transfer_times[0] <= until_time;
      take_event = events.size() != 0 && events[0].time_ps <= until_time;
      if (take_transfer && take_event) take_event = events[0].time_ps < transfer_times[0];
      if (take_event) apply_event(events.pop_front());
      else if (take_transfer) apply_transfer(transfer_times.pop_front());
      else break;
    end
  endfunction

  function string summary();
    string levels = $sformatf("%0d", level_reads[0]);
    for (int i = 1; i < 9; i++) levels = {levels, $sformatf("/%0d", level_reads[i])};
    return $sformatf(
        {
          "TAPSTATUS reads=%0d exact=%0d either=%0d not_compared=%0d in_drain=%0d ",
          "failed=%0d levels_0_to_8=%s pushes=%0d drops=%0d ignored=%0d orphans=%0d"
        },
        reads_compared,
        reads_exact,
        reads_either,
        reads_unknown,
        reads_in_drain,
        reads_failed,
        levels,
        pushes_counted,
        drops_counted,
        ignored_updates,
        orphan_transfers
    );
  endfunction
endclass
