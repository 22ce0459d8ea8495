// Session stream and counter tests of tb_top

// Legal commit and buffer lengths inside the operating envelope
function automatic void envelope_lengths(int unsigned d, output int unsigned commit,
                                         output int unsigned buffer);
  commit = u_ctrl.rng.range(d, WindowSumMax - d);
  buffer = u_ctrl.rng.range(d, commit < WindowSumMax - commit ? commit : WindowSumMax - commit);
endfunction

// Runs one tracked session and fails on every packet that saw TREADY low.
// The message gives the earlier sessions that still owe records of each
// basis once the packet is in.
task automatic stream_session(tb_session s, ref int unsigned stalled_packets,
                              ref int unsigned planned);
  mark_envelope(s);
  open_tracked(s);
  planned += s.windows();
  for (int unsigned r = 0; r <= s.rounds; r++) begin
    string packet = r < s.rounds ? $sformatf("round %0d", r) : "readout";
    if (r < s.rounds) u_ctrl.send_round(r == s.rounds - 1);
    else u_ctrl.send_readout();
    if (u_ctrl.last_stalls != 0) begin
      int earlier[2] = '{0, 0};
      for (int b = 0; b < 2; b++) foreach (pending[b][k]) if (pending[b][k].id < s.id) earlier[b]++;
      stalled_packets++;
      fail($sformatf(
           "session %0d (d = %0d, %0d rounds) %s: s_axis_tready low for %0d cycles, %0d and %0d earlier sessions owe X and Z records",
           s.id,
           s.d,
           s.rounds,
           packet,
           u_ctrl.last_stalls,
           earlier[0],
           earlier[1]
           ));
    end
  end
endtask

// Back-to-back sessions. Long sessions at d = 13 to 17 alternate with one or
// two sessions of one or two rounds, every packet one period after the one
// before, p = 1 %, and the sink takes a beat every other cycle. The first
// three sessions are fixed, all of the Z basis with C = B = d: d = 17 with 57
// rounds, d = 15 with one round and d = 13 with 45 rounds.
task automatic test_back_to_back(int unsigned rounds);
  int unsigned distances[$] = '{13, 15, 17};
  int unsigned done = 0;
  int unsigned planned = 0;
  int unsigned long_sessions = 0;
  int unsigned short_sessions = 0;
  int unsigned stalled_packets = 0;
  int unsigned capacity_lost;
  int unsigned lost_total = 0;
  tb_session directed[$];
  logic [31:0] value;

  // The envelope check reads the share of held cycles from stall_ppm, and alternate sets the beats
  set_traffic(10_000, 500_000);
  u_sink.alternate = 1'b1;
  allowed_lost = (1 << LostClusters) | (1 << LostFrontier);

  // Directed case
  directed.push_back(new_session(17, 1'b1, 57, 17, 17));
  directed.push_back(new_session(15, 1'b1, 1, 15, 15));
  directed.push_back(new_session(13, 1'b1, 45, 13, 13));
  foreach (directed[k]) begin
    stream_session(directed[k], stalled_packets, planned);
    done += directed[k].rounds;
  end
  long_sessions  = 2;
  short_sessions = 1;

  // Random sessions
  while (done < rounds) begin
    int unsigned d = distances[u_ctrl.rng.below(distances.size())];
    int unsigned commit;
    int unsigned buffer;
    int unsigned shorts = u_ctrl.rng.range(1, 2);
    tb_session   s;
    envelope_lengths(d, commit, buffer);
    s = new_session(d, 1'(u_ctrl.rng.below(2)), u_ctrl.rng.range(30, 70), commit, buffer);
    stream_session(s, stalled_packets, planned);
    done += s.rounds;
    long_sessions++;
    repeat (shorts) begin
      d = distances[u_ctrl.rng.below(distances.size())];
      envelope_lengths(d, commit, buffer);
      s = new_session(d, 1'(u_ctrl.rng.below(2)), u_ctrl.rng.range(1, 2), commit, buffer);
      stream_session(s, stalled_packets, planned);
      done += s.rounds;
      short_sessions++;
    end
  end
  drain();
  u_sink.alternate = 1'b0;

  // Stalls and losses
  capacity_lost = lost_seen[LostClusters] + lost_seen[LostFrontier];
  foreach (lost_seen[k]) lost_total += lost_seen[k];
  $display(
      "back_to_back: %0d long and %0d short sessions, %0d rounds, %0d windows, %0d lost to capacity",
      long_sessions, short_sessions, done, planned, capacity_lost);
  $display("back_to_back: %0d stall cycles on s_axis in %0d packets", u_ctrl.stall_cycles,
           stalled_packets);
  if (u_ctrl.stall_cycles != 0)
    fail($sformatf("%0d stall cycles on s_axis, one packet every period", u_ctrl.stall_cycles));
  if (envelope_sessions == 0 || outside_sessions != 0)
    fail($sformatf("%0d sessions outside the operating envelope", outside_sessions));
  if (CfgDefault.stats) begin
    u_apb.read_stalls(value);
    $display("back_to_back: STALLS %0d", value);
    if (value != 0) fail($sformatf("STALLS %0d after the run", value));
    u_apb.read_lost(value);
    if (value != lost_total)
      fail($sformatf("LOST %0d, lost records at the ports %0d", value, lost_total));
  end
  min_windows = planned - capacity_lost;
endtask

// CLEAR next to counter events
// A CLEAR write whose access phase completes at edge C loses the counter
// events of edge C and keeps the later ones. An edge is named by the value of
// cycle that the BFMs sample at it.
typedef struct {
  string  name;
  longint anchor;
  int     offset;
} clear_trial_t;

task automatic read_counters(output logic [31:0] windows, output logic [31:0] lost,
                             output logic [31:0] late, output logic [31:0] stalls,
                             output longint stalls_edge);
  u_apb.read_windows(windows);
  u_apb.read_lost(lost);
  u_apb.read_late_count(late);
  u_apb.read_stalls(stalls);
  stalls_edge = cycle;
endtask

// Events strictly between two edges
function automatic int count_between(longint edges[$], longint after, longint last_edge);
  int count = 0;
  foreach (edges[k]) if (edges[k] > after && edges[k] < last_edge) count++;
  return count;
endfunction

function automatic bit same_edges(longint a[$], longint b[$]);
  if (a.size() != b.size()) return 1'b0;
  foreach (a[k]) if (a[k] != b[k]) return 1'b0;
  return 1'b1;
endfunction

task automatic test_clear_events();
  localparam int Sweep = 3;
  localparam int unsigned Packets = 6;
  localparam longint StartLead = 8;
  localparam longint ReleaseLead = 6;
  localparam int unsigned MaxSessions = 6;
  localparam logic [31:0] CtrlClear = 32'h3;
  longint              stall_edges          [$];
  longint              record_edges         [$];
  longint              first_beat = -1;
  longint              clear_edge = -1;
  longint              reference            [$];
  clear_trial_t        trials               [$];
  int                  remaining            [2] [$];
  int                  decoded = 0;
  bit                  sessions_done = 1'b0;
  logic         [31:0] windows;
  logic         [31:0] lost;
  logic         [31:0] late;
  logic         [31:0] stalls;
  logic         [31:0] lat_last;
  logic         [31:0] lat_max;
  longint              stalls_edge;
  if (!CfgDefault.stats) fail("this test needs a build with statistics");

  // Port events by edge
  fork
    forever begin
      @(posedge clk);
      if (rst_n) begin
        if (s_axis_tvalid && !s_axis_tready) stall_edges.push_back(cycle);
        if (s_axis_tvalid && s_axis_tready && first_beat < 0) first_beat = cycle;
        if (m_axis_tvalid && m_axis_tready && m_axis_tlast) record_edges.push_back(cycle);
        if (psel && penable && pready && pwrite && paddr[11:2] == RegCtrl[11:2] && pwdata[1])
          clear_edge = cycle;
      end
    end
  join_none

  // Stall sweep
  // Six uncompressed d = 17 rounds go out back to back right after the clear
  // sweep. The first pass finds the stall cycles, and every later pass
  // repeats the same packets after a reset with CLEAR placed near one of
  // them. The controller is reseeded on each pass, so that the padding and
  // the errors repeat too.
  for (int pass = -1; pass < int'(trials.size()); pass++) begin
    longint    start;
    longint    target = -1;
    longint    relative    [$];
    longint    sent;
    tb_session s;
    if (pass >= 0) begin
      apply_reset();
      wait_ready();
      target = trials[pass].anchor + longint'(trials[pass].offset);
    end
    u_ctrl.set_seed(seed);
    set_traffic(10_000, 0, 0);
    u_ctrl.next_start = 0;
    stall_edges.delete();
    first_beat = -1;
    clear_edge = -1;
    sent = u_ctrl.packets_sent;
    s = new_session(17, 1'b0, Packets + 1, 17, 17);
    @(negedge clk);
    start = cycle + StartLead;
    fork
      begin
        while (cycle < start) @(negedge clk);
        u_ctrl.open_session(s.d, s.basis, s.id);
        for (int unsigned r = 0; r < Packets; r++) begin
          repeat (2 * event_words(17)) u_ctrl.noise.count_plan.push_back(0);
          u_ctrl.send_round(1'b0, u_ctrl.MalNone, 1'b1);
        end
      end
      if (target >= 0) u_apb.write_at(RegCtrl, CtrlClear, start + target);
    join
    while (u_ctrl.packets_sent < sent + longint'(Packets)) @(posedge clk);
    wait_cycles(4);
    read_counters(windows, lost, late, stalls, stalls_edge);
    foreach (stall_edges[k]) relative.push_back(stall_edges[k] - start);
    if (first_beat != start)
      fail($sformatf("stall pass %0d: first beat at edge %0d, planned %0d", pass, first_beat, start
           ));

    // Anchors at the first and the last stall cycle
    if (pass < 0) begin
      $display("clear_events: %0d stall cycles in %0d back-to-back rounds, STALLS %0d",
               relative.size(), Packets, stalls);
      if (stalls != relative.size())
        fail($sformatf(
             "STALLS %0d after the sweep, %0d stall cycles at the port", stalls, relative.size()));
      if (relative.size() == 0) begin
        fail("no stall cycle in six back-to-back rounds, so the stall sweep cannot run");
        break;
      end
      $display("clear_events: stall cycles from edge %0d to %0d after the first beat", relative[0],
               relative[$]);
      reference = relative;
      for (int o = -Sweep; o <= Sweep; o++) trials.push_back('{"the first stall", relative[0], o});
      if (relative.size() > 1)
        for (int o = -Sweep; o <= Sweep; o++) trials.push_back('{"the last stall", relative[$], o});
      continue;
    end

    // Expected count from this pass's own stall cycles
    begin
      int    expected = count_between(stall_edges, clear_edge, stalls_edge);
      bit    meets = count_between(stall_edges, clear_edge - 1, clear_edge + 1) != 0;
      string where = $sformatf("CLEAR %0d cycles from %s", trials[pass].offset, trials[pass].name);
      if (clear_edge != start + target)
        fail($sformatf(
             "%s: CLEAR completed at edge %0d, planned %0d", where, clear_edge, start + target));
      if (!same_edges(relative, reference)) begin
        fail($sformatf("%s: the stall cycles moved against the first pass", where));
      end
      $display("clear_events: %s (%s): STALLS %0d, expected %0d", where,
               meets ? string'("a stall cycle") : string'("no stall cycle"), stalls, expected);
      if (stalls != expected)
        fail($sformatf("%s: STALLS %0d, expected %0d", where, stalls, expected));
      if (windows != 0 || lost != 0 || late != 0)
        fail(
            $sformatf(
            "%s: WINDOWS %0d, LOST %0d, LATE_COUNT %0d without a record", where, windows, lost, late
            ));
    end
  end

  // Record sweep
  // Every record is held at its status beat, which is then taken at an edge
  // R a few cycles ahead while CLEAR completes at R + offset. With a latency
  // bound of one cycle every record is also late. Each session has a short
  // round 12, so the windows holding it and the session-basis final are lost.
  apply_reset();
  wait_ready();
  u_ctrl.set_seed(seed);
  set_traffic(10_000);
  lat_bound = 1;
  sb_lat_bound = 1;
  u_apb.write_lat_bound(1);
  u_apb.set_session(5, 1'b0, 5, 5);
  for (int kind = 0; kind < 2; kind++)
    for (int o = -Sweep; o <= Sweep; o++) remaining[kind].push_back(o);
  @(negedge clk);
  u_sink.hold_last = 1'b1;
  fork
    begin
      for (int k = 0; k < MaxSessions && remaining[0].size() + remaining[1].size() != 0; k++) begin
        tb_session s = new_session(5, 1'b0, 30, 5, 5);
        s.tainted = 1'b1;
        s.tainted_round[12] = 1'b1;
        pending[0].push_back(s);
        pending[1].push_back(s);
        u_ctrl.open_session(s.d, s.basis, s.id);
        for (int unsigned r = 0; r < s.rounds; r++)
        u_ctrl.send_round(r == s.rounds - 1, r == 12 ? u_ctrl.MalShort : u_ctrl.MalNone);
        u_ctrl.send_readout();
      end
      sessions_done = 1'b1;
    end
    while (!sessions_done || pending[0].size() != 0 || pending[1].size() != 0) begin
      longint        release_edge;
      longint        clear_at;
      longint        latency;
      int            offset;
      bit            kind;
      bit            counted;
      logic   [31:0] expected_windows;
      logic   [31:0] expected_lost;
      logic   [31:0] expected_late;
      logic   [31:0] expected_stalls;
      string         where;
      @(posedge clk);
      if (!(m_axis_tvalid && m_axis_tlast && !m_axis_tready)) continue;
      kind = m_axis_tdata[0];
      release_edge = cycle + ReleaseLead;
      if (!kind) decoded++;
      if (remaining[kind].size() == 0) begin
        while (cycle < release_edge) @(negedge clk);
        u_sink.hold_last = 1'b0;
        @(negedge clk);
        u_sink.hold_last = 1'b1;
        continue;
      end
      offset = remaining[kind].pop_front();
      clear_at = release_edge + longint'(offset);
      clear_edge = -1;
      stall_edges.delete();
      fork
        u_apb.write_at(RegCtrl, CtrlClear, clear_at);
        begin
          while (cycle < release_edge) @(negedge clk);
          u_sink.hold_last = 1'b0;
          @(negedge clk);
          u_sink.hold_last = 1'b1;
        end
      join
      wait_cycles(2);
      read_counters(windows, lost, late, stalls, stalls_edge);
      u_apb.read_lat_last(lat_last);
      u_apb.read_lat_max(lat_max);

      // The record counts only when CLEAR completed before its edge
      where = $sformatf(
          "CLEAR %0d cycles from the status beat of a %s record",
          offset,
          kind ? string'("lost") : string'("decoded")
      );
      if (clear_edge != clear_at)
        fail($sformatf("%s: CLEAR completed at edge %0d, planned %0d", where, clear_edge, clear_at
             ));
      if (record_edges.size() == 0 || record_edges[$] != release_edge ||
          last_record_done != release_edge)
        fail($sformatf("%s: the status beat was not taken at edge %0d", where, release_edge));
      counted = clear_edge < release_edge;
      latency = counted ? last_latency : 0;
      expected_windows = 32'(counted);
      expected_lost = 32'(counted && kind);
      expected_late = 32'(counted && last_latency > longint'(lat_bound));
      expected_stalls = 32'(count_between(stall_edges, clear_edge, stalls_edge));
      $display(
          "clear_events: %s: WINDOWS %0d LOST %0d LATE_COUNT %0d STALLS %0d, expected %0d %0d %0d %0d, LAT_LAST %0d LAT_MAX %0d, latency %0d",
          where, windows, lost, late, stalls, expected_windows, expected_lost, expected_late,
          expected_stalls, lat_last, lat_max, last_latency);
      if (windows != expected_windows)
        fail($sformatf("%s: WINDOWS %0d, expected %0d", where, windows, expected_windows));
      if (lost != expected_lost)
        fail($sformatf("%s: LOST %0d, expected %0d", where, lost, expected_lost));
      if (late != expected_late)
        fail($sformatf("%s: LATE_COUNT %0d, expected %0d", where, late, expected_late));
      if (stalls != expected_stalls)
        fail($sformatf("%s: STALLS %0d, expected %0d", where, stalls, expected_stalls));
      // No rule covers the latency registers when CLEAR meets the record's
      // acceptance, so they are judged only on the cycles either side
      if (offset != 0 && (lat_last != 32'(latency[15:0]) || lat_max != 32'(latency[15:0])))
        fail($sformatf(
             "%s: LAT_LAST %0d and LAT_MAX %0d, expected %0d", where, lat_last, lat_max, latency));
    end
  join
  @(negedge clk);
  u_sink.hold_last = 1'b0;
  drain();
  for (int kind = 0; kind < 2; kind++)
    if (remaining[kind].size() != 0)
      fail($sformatf(
           "%0d offsets left without a %s record",
           remaining[kind].size(),
           kind != 0 ? string'("lost") : string'("decoded")
           ));
  min_windows = decoded;
endtask

function automatic bit stream_test(string name);
  return name == "back_to_back" || name == "clear_events";
endfunction

initial begin
  bit finished;
  int unsigned rounds;
  wait (test_started);
  finished = 1'b1;
  if (!$value$plusargs("ROUNDS=%d", rounds)) rounds = 2_000;
  case (test_name)
    "back_to_back": test_back_to_back(rounds);
    "clear_events": test_clear_events();
    default: finished = 1'b0;
  endcase
  if (finished) test_finished = 1'b1;
end
