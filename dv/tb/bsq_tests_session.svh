// Latency over noise draws, and session ends around the kept early load

function automatic bit session_test(string name);
  return name == "latency_session_draws" || name == "session_end_sweep" ||
      name == "session_end_basis_early" || name.substr(0, 10) == "final_kept_";
endfunction

// Sink pattern
// The sink drops TREADY in one cycle of every `period` and in no other. The
// hold is set on the falling edge, so each rising edge sees its own cycle.
bit tready_pattern_on = 1'b0;

task automatic tready_low_every(int unsigned period);
  u_sink.stall_ppm = 0;
  if (tready_pattern_on) return;
  tready_pattern_on = 1'b1;
  fork
    forever begin
      @(negedge clk);
      u_sink.hold_all = (cycle % longint'(period)) == longint'(period) - 1;
    end
  join_none
endtask

// Session summary
function automatic longint session_worst(tb_session s, output int late);
  longint worst = 0;
  late = 0;
  foreach (s.latency[b, k]) begin
    if (s.latency[b][k] > worst) worst = s.latency[b][k];
    if (s.latency[b][k] > longint'(lat_bound)) late++;
  end
  return worst;
endfunction

function automatic longint readout_gap(tb_session s);
  longint last_round = u_ctrl.packet_done[u_ctrl.layer_key(s.id, 1'b0, s.rounds-1)];
  longint readout = u_ctrl.packet_done[u_ctrl.layer_key(s.id, 1'b0, s.rounds)];
  return readout - last_round;
endfunction

// Every record of a session that left after the bound
function automatic void print_late(tb_session s);
  foreach (s.latency[b, k]) begin
    string kind = "regular";
    if (s.plan[b][k].final_win) kind = "final";
    if (s.latency[b][k] > longint'(lat_bound))
      $display(
          "late: session %0d basis %0d window %0d (%s, layers %0d to %0d) latency %0d",
          s.id,
          b,
          k,
          kind,
          s.plan[b][k].first,
          s.plan[b][k].first + s.plan[b][k].layers - 1,
          s.latency[b][k]
      );
  end
endfunction

task automatic print_latency_verdict();
  print_phases();
  print_worst();
  $display("latency: worst %0d cycles, %0d windows over %0d", worst_latency, late_seen, lat_bound);
endtask

// Sessions of d = 17, C = B = 17 at the conditions of the latency target,
// one per noise draw, each with its own readout gap of 600 to 1,200 cycles
// and a drain before the next. The basis alternates. Every record must leave
// within the bound.
task automatic test_latency_session_draws(int unsigned draws, int unsigned rounds);
  int unsigned planned = 0;
  set_traffic(5_000, 100_000);
  allowed_lost = 0;
  for (int unsigned draw = 0; draw < draws; draw++) begin
    tb_session s = new_session(17, draw[0], rounds, 17, 17);
    int unsigned gap = u_ctrl.rng.range(600, 1_200);
    int late;
    longint worst;
    u_ctrl.noise.rng = new(seed ^ 64'h6472_6177_0000_0000 ^ (longint'(draw) << 16));
    mark_envelope(s);
    open_tracked(s);
    for (int unsigned r = 0; r < rounds; r++) begin
      if (r == rounds - 1) u_ctrl.period = gap;
      u_ctrl.send_round(r == rounds - 1);
    end
    u_ctrl.period = 600;
    u_ctrl.send_readout();
    drain();

    worst = session_worst(s, late);
    $display(
        "draw %0d: session %0d basis %0d, readout %0d cycles after the last round, %0d records, %0d late, worst %0d, non-session final %0d, session-basis final %0d after the readout",
        draw, s.id, s.basis, readout_gap(s), s.latency[0].size() + s.latency[1].size(), late,
        worst, s.latency[!s.basis][$], s.latency[s.basis][$]);
    print_late(s);
    planned += s.windows();
  end

  print_latency_verdict();
  if (worst_latency > longint'(lat_bound) || late_seen != 0)
    fail($sformatf(
         "latency target missed: worst %0d cycles, %0d late windows", worst_latency, late_seen));
  if (u_ctrl.stall_cycles != 0) fail($sformatf("%0d stall cycles on s_axis", u_ctrl.stall_cycles));
  min_windows = planned;
endtask

// Session ends at d = 17, C = B = 17, p = 0.5 %, one round every 600 cycles
// and the readout 600 cycles after the last round, with TREADY low in every
// tenth cycle. Sessions of `first` to `last` rounds run in the Z basis and
// then in the X basis, each drained before the next, so every session ends
// on its own.
task automatic test_session_end_sweep(int unsigned first, int unsigned last);
  tb_session sessions[$];
  int unsigned planned = 0;
  set_traffic(5_000);
  tready_low_every(10);
  allowed_lost = 0;
  for (int b = 1; b >= 0; b--) begin
    for (int unsigned rounds = first; rounds <= last; rounds++) begin
      tb_session s = new_session(17, b[0], rounds, 17, 17);
      mark_envelope(s);
      run_session(s);
      drain();
      sessions.push_back(s);
      planned += s.windows();
    end
  end

  print_latency_verdict();
  foreach (sessions[i]) begin
    check_session_end(sessions[i]);
    print_late(sessions[i]);
  end
  if (late_seen != 0 || worst_latency > longint'(lat_bound))
    fail($sformatf("%0d records over %0d cycles, worst %0d", late_seen, lat_bound, worst_latency));
  if (u_ctrl.stall_cycles != 0) fail($sformatf("%0d stall cycles on s_axis", u_ctrl.stall_cycles));
  min_windows = planned;
endtask

// Session basis early at the end
// The engine loads ahead the window that will be ready first, which after
// the last regular windows is the next window of the basis whose countdown
// is smaller (X on a tie). When that is the session basis, the last
// syndrome round drops the load, the other final runs, and the
// session-basis final comes only with the readout. At C = B = 17 these are
// the sessions of 28 to 34 rounds and of every 17 more.
function automatic bit basis_early_at_end(bit basis, int unsigned rounds, int unsigned commit,
                                          int unsigned buffer);
  int unsigned next_ready[2];
  for (int b = 0; b < 2; b++) begin
    win_plan_t plan[$];
    int unsigned len = commit;
    lattice::plan_windows(b == int'(basis), rounds, commit, buffer, plan);
    if (b != int'(basis) && plan.size() == 1) len = (commit + 1) / 2;
    next_ready[b] = plan[$].first + len + buffer - 1;
  end
  if (next_ready[0] == next_ready[1]) return basis == 1'b0;
  return next_ready[basis] < next_ready[!basis];
endfunction

// Noise seed of one draw of one session length and basis. The draw is kept
// clear of the low bits, so that seeds next to each other do not share
// draws.
function automatic longint unsigned basis_early_noise(int unsigned basis, int unsigned rounds,
                                                      int unsigned draw);
  return seed ^ 64'h6261_7365_0000_0000 ^ (longint'(basis) << 40) ^ (longint'(rounds) << 24) ^
      (longint'(draw) << 44);
endfunction

// Noise of the first Z session of 49 rounds. Its X window of layers 10 to
// 43 and its X final grow in six steps each, so the X final holds the
// engine well after the readout.
localparam longint unsigned BasisEarlyCaseNoise = 64'h6261_7265_3100_001e;

// One session from its own noise, with the latency registers cleared first.
// LATE_COUNT, LAT_MAX and the late fault must then agree with the records
// at the ports.
task automatic run_basis_early(tb_session s, longint unsigned noise, string draw);
  logic [31:0] value;
  longint worst;
  int late;
  u_apb.write_ctrl(1'b1, 1'b1);
  u_apb.clear_fault(7'h7f);
  u_ctrl.noise.rng = new(noise);
  mark_envelope(s);
  run_session(s);
  drain();

  worst = session_worst(s, late);
  $display(
      "session %0d %s noise 0x%016x: %s, readout %0d cycles after the last round, %s, worst %0d, %0d late",
      s.id, draw, noise, end_shape(s), readout_gap(s), final_loads(s), worst, late);
  u_apb.read_late_count(value);
  if (value != late)
    fail($sformatf("session %0d: LATE_COUNT %0d, %0d late at the ports", s.id, value, late));
  u_apb.read_lat_max(value);
  if (longint'(value) != worst)
    fail($sformatf("session %0d: LAT_MAX %0d, worst latency at the ports %0d", s.id, value, worst));
  u_apb.read_fault(value);
  if (value[FaultLate] != (late != 0))
    fail($sformatf("session %0d: FAULT 0x%02x with %0d late records", s.id, value, late));
endtask

// Session ends at the session_end_sweep conditions whose session basis holds
// its early load at the last syndrome round, `draws` noise draws of every
// such length from `first` to `last` rounds in the Z basis and then in the X
// basis, each drained before the next. They follow the Z session of 49
// rounds on BasisEarlyCaseNoise. It runs first, so its records meet the sink
// pattern at the same cycles whatever the seed.
task automatic test_session_end_basis_early(int unsigned draws, int unsigned first,
                                            int unsigned last);
  tb_session sessions[$];
  tb_session s;
  int unsigned lengths[2][$];
  int unsigned planned = 0;
  set_traffic(5_000);
  tready_low_every(10);
  allowed_lost = 0;
  for (int b = 0; b < 2; b++) begin
    string text = "";
    for (int unsigned rounds = first; rounds <= last; rounds++)
    if (basis_early_at_end(b[0], rounds, 17, 17)) begin
      lengths[b].push_back(rounds);
      text = {text, $sformatf(" %0d", rounds)};
    end
    $display("basis %0d holds its early load at the end of sessions of these rounds:%s", b, text);
    if (lengths[b].size() == 0)
      fail($sformatf("no session of %0d to %0d rounds in basis %0d", first, last, b));
  end

  s = new_session(17, 1'b1, 49, 17, 17);
  run_basis_early(s, BasisEarlyCaseNoise, "case");
  sessions.push_back(s);
  planned += s.windows();

  for (int b = 1; b >= 0; b--)
    foreach (lengths[b][i])
      for (int unsigned draw = 0; draw < draws; draw++) begin
        longint unsigned noise = basis_early_noise(b, lengths[b][i], draw);
        s = new_session(17, b[0], lengths[b][i], 17, 17);
        run_basis_early(s, noise, $sformatf("draw %0d", draw));
        sessions.push_back(s);
        planned += s.windows();
      end

  print_latency_verdict();
  foreach (sessions[i]) begin
    check_session_end(sessions[i]);
    print_late(sessions[i]);
  end
  if (late_seen != 0 || worst_latency > longint'(lat_bound))
    fail($sformatf("%0d records over %0d cycles, worst %0d", late_seen, lat_bound, worst_latency));
  if (u_ctrl.stall_cycles != 0) fail($sformatf("%0d stall cycles on s_axis", u_ctrl.stall_cycles));
  min_windows = planned;
endtask

// Kept early load
// At d = 17, C = B = 17 the other basis' window 0 (layers 1 to 26) is loaded
// early from round 1, so sessions of 2 to 27 rounds end with 1 to 26 of its
// layers stored, and a one-round session gives it an empty final. Sessions
// of 44 to 62 rounds span one commit period later on. There the other
// basis' final holds 18 to 34 layers and is the early load when the session
// has 44 or 52 to 61 rounds, of which 44 and 61 fold a whole regular window.
// With 45 to 51 rounds the early load is the session-basis window of layers
// 17 to 50, which 51 rounds fold into the session-basis final.
function automatic void final_kept_lengths(bit all, ref int unsigned lengths[$]);
  lengths.delete();
  if (all) begin
    for (int unsigned rounds = 1; rounds <= 27; rounds++) lengths.push_back(rounds);
    for (int unsigned rounds = 44; rounds <= 62; rounds++) lengths.push_back(rounds);
  end else lengths = '{1, 2, 14, 27, 44, 48, 51, 55, 61};
endfunction

typedef enum int {
  EndClean,
  EndErased,
  EndMalformed
} session_end_e;

// Rounds of a tracked session at the current period. With EndErased the
// last three rounds flag two random data qubits each, and with EndMalformed
// the last round is short, so every window holding it is lost.
task automatic send_end_rounds(tb_session s, session_end_e kind);
  for (int unsigned r = 0; r < s.rounds && !u_ctrl.aborting; r++) begin
    bit last = r == s.rounds - 1;
    if (kind == EndErased && r + 3 >= s.rounds)
      repeat (2)
      inject_qubit(s.basis, int'(DataStride * u_ctrl.rng.below(s.d) + u_ctrl.rng.below(s.d)), 1'b1);
    u_ctrl.send_round(last, (last && kind == EndMalformed) ? u_ctrl.MalShort : u_ctrl.MalNone);
  end
endtask

// Layers of both finals
function automatic string end_shape(tb_session s);
  win_plan_t other = s.plan[!s.basis][$];
  win_plan_t own = s.plan[s.basis][$];
  if (other.layers == 0)
    return $sformatf(
        "%0d rounds basis %0d: other final empty, session-basis final %0d layers",
        s.rounds,
        s.basis,
        own.layers
    );
  return $sformatf(
      "%0d rounds basis %0d: other final layers %0d to %0d (%0d), session-basis final %0d layers",
      s.rounds,
      s.basis,
      other.first,
      other.first + other.layers - 1,
      other.layers,
      own.layers
  );
endfunction

// Load cycles of a final after its last packet, from the phase rows, or -1.
// A final kept from an early load has only its last layers left to load,
// while one started cold loads every layer.
function automatic longint final_load(tb_session s, bit basis);
  foreach (phase_rows[k])
  if (phase_rows[k].session == s.id && phase_rows[k].basis == basis &&
        phase_rows[k].index == s.plan[basis].size() - 1)
    return phase_rows[k].cycles[SlotLoad];
  return -1;
endfunction

function automatic string final_loads(tb_session s);
  return $sformatf(
      "load cycles of the finals: other %0d, session basis %0d",
      final_load(
          s, !s.basis
      ),
      final_load(
          s, s.basis
      )
  );
endfunction

// Windows of a session that must be decoded
function automatic int unsigned decoded_windows(tb_session s);
  int unsigned count = 0;
  foreach (s.plan[b, k]) if (!window_tainted(s, b[0], s.plan[b][k])) count++;
  return count;
endfunction

// Every window of a session came out, decoded unless it holds a tainted round
function automatic void check_outcomes(tb_session s);
  for (int b = 0; b < 2; b++) begin
    if (s.outcome[b].size() != s.plan[b].size()) begin
      fail($sformatf(
           "session %0d basis %0d: %0d records for %0d windows",
           s.id,
           b,
           s.outcome[b].size(),
           s.plan[b].size()
           ));
      continue;
    end
    foreach (s.plan[b][k]) begin
      bit tainted = window_tainted(s, b[0], s.plan[b][k]);
      int unsigned expected = tainted ? int'(LostMalformed) : 0;
      if (s.outcome[b][k] != expected)
        fail($sformatf(
             "session %0d basis %0d window %0d: outcome %0d, expected %0d",
             s.id,
             b,
             k,
             s.outcome[b][k],
             expected
             ));
    end
  end
endfunction

// Session ends of one kind, each session drained before the next. Clean
// sessions run at the conditions of the latency target and must meet the
// session-end bounds. Erased and malformed ends report their latencies only.
task automatic test_final_kept_ends(session_end_e kind, bit all);
  int unsigned lengths[$];
  tb_session sessions[$];
  int unsigned planned = 0;
  set_traffic(5_000);
  tready_low_every(10);
  allowed_lost = 0;
  final_kept_lengths(all, lengths);
  for (int b = 1; b >= 0; b--) begin
    foreach (lengths[i]) begin
      tb_session s = new_session(17, b[0], lengths[i], 17, 17);
      if (kind == EndMalformed) begin
        s.tainted = 1'b1;
        s.tainted_round[int'(lengths[i])-1] = 1'b1;
      end
      mark_envelope(s);
      open_tracked(s);
      send_end_rounds(s, kind);
      u_ctrl.send_readout();
      drain();
      $display("session %0d: %s, %s", s.id, end_shape(s), final_loads(s));
      if (kind == EndMalformed) begin
        expect_fault(FaultMalformed, 1'b1, $sformatf("session %0d with a short last round", s.id));
        u_apb.clear_fault(7'h7f);
      end
      sessions.push_back(s);
      planned += decoded_windows(s);
    end
  end

  print_latency_verdict();
  foreach (sessions[i]) begin
    check_outcomes(sessions[i]);
    if (kind == EndClean) check_session_end(sessions[i]);
    print_late(sessions[i]);
  end
  if (kind == EndClean && (late_seen != 0 || worst_latency > longint'(lat_bound)))
    fail($sformatf("%0d records over %0d cycles, worst %0d", late_seen, lat_bound, worst_latency));
  if (u_ctrl.stall_cycles != 0) fail($sformatf("%0d stall cycles on s_axis", u_ctrl.stall_cycles));
  min_windows = planned;
endtask

// Each session of the short list starts right after the readout of the one
// before, whose session-basis final is then still in the engine. The
// registers of the next session are written during the last round period,
// so they apply to it alone.
task automatic test_final_kept_next();
  int unsigned lengths[$];
  tb_session sessions[$];
  int unsigned planned = 0;
  set_traffic(5_000);
  tready_low_every(10);
  allowed_lost = 0;
  final_kept_lengths(1'b0, lengths);
  for (int b = 1; b >= 0; b--)
    foreach (lengths[i]) sessions.push_back(new_session(17, b[0], lengths[i], 17, 17));

  u_apb.set_session(17, sessions[0].basis, 17, 17);
  foreach (sessions[i]) begin
    tb_session s = sessions[i];
    mark_envelope(s);
    pending[0].push_back(s);
    pending[1].push_back(s);
    u_ctrl.open_session(s.d, s.basis, s.id);
    for (int unsigned r = 0; r < s.rounds; r++) begin
      u_ctrl.send_round(r == s.rounds - 1);
      if (r == s.rounds - 1 && i + 1 < sessions.size())
        u_apb.set_session(17, sessions[i+1].basis, 17, 17);
    end
    // The readout still leaves a round period after the last round, and the
    // next session start follows it at once
    u_ctrl.period = 1;
    u_ctrl.send_readout();
    u_ctrl.period = 600;
    planned += s.windows();
  end
  drain();

  print_latency_verdict();
  foreach (sessions[i]) begin
    tb_session s = sessions[i];
    if (i + 1 < sessions.size()) begin
      longint readout = u_ctrl.packet_done[u_ctrl.layer_key(s.id, 1'b0, s.rounds)];
      longint next_start = u_ctrl.packet_begin[u_ctrl.layer_key(sessions[i+1].id, 1'b0, 0)];
      $display("session %0d: %s, %s, next session starts %0d cycles after the readout", s.id,
               end_shape(s), final_loads(s), next_start - readout);
    end else $display("session %0d: %s, %s", s.id, end_shape(s), final_loads(s));
    check_outcomes(s);
    check_session_end(s);
    print_late(s);
  end
  if (late_seen != 0 || worst_latency > longint'(lat_bound))
    fail($sformatf("%0d records over %0d cycles, worst %0d", late_seen, lat_bound, worst_latency));
  min_windows = planned;
endtask

// Reset in the decode of a final window, with a read of DISTANCE and the
// next session start waiting when rst_n rises. The read must wait for the
// internal reset and return the reset value, and the session after reset
// must run to its end with every record matching the model.
task automatic reset_into_session(tb_session next);
  apb_request first;
  @(negedge clk);
  rst_n = 1'b0;
  u_ctrl.abort();
  pending[0].delete();
  pending[1].delete();
  expected_seq = 0;
  backlog = 1'b0;
  wait_cycles(3);
  u_ctrl.aborting = 1'b0;

  mark_envelope(next);
  pending[0].push_back(next);
  pending[1].push_back(next);
  u_ctrl.next_start = 0;
  first = u_apb.request(1'b0, RegDistance, 0, 0, ExpectValue, 32'd17,
                        "DISTANCE in the first cycle after reset");
  @(negedge clk);
  rst_n = 1'b1;
  u_apb.post(first);
  fork
    u_ctrl.run_session(next.d, next.basis, next.id, next.rounds);
  join_none
  while (!first.done) @(posedge clk);
  if (first.waits == 0) fail("APB access in the first cycle after reset did not wait");
  $display("reset: first APB access waited %0d cycles", first.waits);
  check_reset_registers();
  u_apb.read_expect(RegBasis, 32'd0, "BASIS after reset");
  u_apb.read_expect(RegWeight, 32'h202, "WEIGHT after reset");
endtask

// The other basis' final is decoded between the last round and the readout,
// the session-basis final after the readout. Each case resets in growth or
// in the search of one of them, once the regular windows have left. The
// sessions after the resets are ordinary session ends, so their latencies
// are printed and left to the session-end tests.
task automatic test_final_kept_reset();
  int unsigned lengths[4] = '{61, 51, 55, 27};
  tb_session after[$];
  int unsigned planned = 0;
  if (!phases_sampled) fail("this test needs the engine phase probe (BSQ_ENGINE_PHASE)");
  set_traffic(5_000);
  tready_low_every(10);
  allowed_lost = 0;
  for (int k = 0; k < 4; k++) begin
    bit session_final = k >= 2;
    bit search = k[0];
    tb_session s = new_session(17, !k[0], lengths[k], 17, 17);
    tb_session next = new_session(17, 1'b0, 40, 17, 17);
    bit target = session_final ? s.basis : !s.basis;
    int unsigned regular[2];
    longint key = u_ctrl.layer_key(s.id, 1'b0, session_final ? s.rounds : s.rounds - 1);
    bit reached;
    engine_phase_e phase;
    string which = "other";
    string step = "growth";
    if (session_final) which = "session-basis";
    if (search) step = "search";
    for (int b = 0; b < 2; b++) regular[b] = s.plan[b].size() - 1;
    if (session_final) regular[!s.basis]++;
    fork
      begin
        tb_session sent = s;
        run_session(sent);
      end
    join_none

    // Every window before the target has left
    while (!u_ctrl.packet_done.exists(
        key
    ) || s.outcome[0].size() < regular[0] || s.outcome[1].size() < regular[1])
    @(posedge clk);
    if (search) wait_phase(PhaseBfs, PhaseReverse, 5_000, reached);
    else wait_phase(PhaseGrow, PhaseFusion, 5_000, reached);
    phase = phase_now();
    if (!reached || s.outcome[target].size() != s.plan[target].size() - 1 ||
        (!session_final && u_ctrl.packet_done.exists(
            u_ctrl.layer_key(s.id, 1'b0, s.rounds)
        )))
      fail($sformatf(
           "session %0d: the %s final was not in its %s when the reset came", s.id, which, step));
    $display("session %0d: %s, reset at engine phase %s of the %s final", s.id, end_shape(s),
             phase.name(), which);
    reset_into_session(next);
    drain();
    after.push_back(next);
    planned += next.windows();
  end

  print_latency_verdict();
  foreach (after[i]) begin
    int late;
    longint worst = session_worst(after[i], late);
    check_outcomes(after[i]);
    $display("session %0d after reset: %0d records, worst latency %0d, %0d late", after[i].id,
             after[i].latency[0].size() + after[i].latency[1].size(), worst, late);
  end
  min_windows = planned;
endtask

initial begin
  int unsigned draws;
  int unsigned rounds;
  int unsigned first;
  int unsigned last;
  bit basis_early;
  wait (test_started);
  if (session_test(test_name)) begin
    basis_early = test_name == "session_end_basis_early";
    if (!$value$plusargs("DRAWS=%d", draws)) draws = basis_early ? 4 : 14;
    if (!$value$plusargs("ROUNDS=%d", rounds)) rounds = 1_000;
    if (!$value$plusargs("FIRST=%d", first)) first = basis_early ? 28 : 17;
    if (!$value$plusargs("LAST=%d", last)) last = basis_early ? 51 : 50;
    case (test_name)
      "latency_session_draws": test_latency_session_draws(draws, rounds);
      "session_end_sweep": test_session_end_sweep(first, last);
      "session_end_basis_early": test_session_end_basis_early(draws, first, last);
      "final_kept_layers": test_final_kept_ends(EndClean, 1'b1);
      "final_kept_erased": test_final_kept_ends(EndErased, 1'b0);
      "final_kept_malformed": test_final_kept_ends(EndMalformed, 1'b0);
      "final_kept_next": test_final_kept_next();
      "final_kept_reset": test_final_kept_reset();
      default: fail({"no body for test ", test_name});
    endcase
    test_finished = 1'b1;
  end
end
