// Latency of one long session, and engine cases of pairs and inactive clusters

function automatic bit engine_test(string name);
  return engine_body(name) || session_test(name);
endfunction

function automatic bit engine_body(string name);
  return name == "latency_session" || name == "pair_windows" || name == "pair_growth" ||
      name == "pair_reset" || name == "pair_ring_guard_growth" || name == "pair_ring_guard_peel";
endfunction

// One session of d = 17, C = B = 17 at the conditions of the latency target,
// one round every 600 cycles. The readout follows the last round by 600 to
// 1,200 cycles. Every record must leave within the bound of its last packet.
task automatic test_latency_session(int unsigned rounds);
  tb_session s;
  int unsigned gap;
  longint last_round;
  longint readout;
  set_traffic(5_000, 100_000);
  s = new_session(17, 1'b0, rounds, 17, 17);
  mark_envelope(s);
  open_tracked(s);
  gap = u_ctrl.rng.range(600, 1_200);
  for (int unsigned r = 0; r < rounds; r++) begin
    if (r == rounds - 1) u_ctrl.period = gap;
    u_ctrl.send_round(r == rounds - 1);
  end
  u_ctrl.period = 600;
  u_ctrl.send_readout();
  drain();

  print_phases();
  print_worst();
  last_round = u_ctrl.packet_done[u_ctrl.layer_key(s.id, 1'b0, rounds-1)];
  readout = u_ctrl.packet_done[u_ctrl.layer_key(s.id, 1'b0, rounds)];
  $display("latency session: %0d rounds, readout %0d cycles after the last round, %0d records",
           rounds, readout - last_round, s.outcome[0].size() + s.outcome[1].size());
  if (s.latency[!s.basis].size() != 0 && s.latency[s.basis].size() != 0)
    $display(
        "latency session: non-session final %0d cycles after the last round, session-basis final %0d after the readout",
        s.latency[!s.basis][$],
        s.latency[s.basis][$]
    );
  $display("latency: worst %0d cycles, %0d windows over %0d", worst_latency, late_seen, lat_bound);
  if (worst_latency > longint'(lat_bound) || late_seen != 0)
    fail($sformatf(
         "latency target missed: worst %0d cycles, %0d late windows", worst_latency, late_seen));
  if (u_ctrl.stall_cycles != 0) fail($sformatf("%0d stall cycles on s_axis", u_ctrl.stall_cycles));
  min_windows = s.windows();
endtask

// Layout errors of round r into the controller's next round
function automatic void inject_layout(pair_layout layout, bit basis, int unsigned r);
  foreach (layout.errors[k]) begin
    layout_error_t e = layout.errors[k];
    if (e.round != r) continue;
    if (e.meas) u_ctrl.noise.inject_meas[basis][e.stab] ^= 1'b1;
    else inject_qubit(basis, e.qubit, e.erase);
  end
endfunction

// Sends a session with the layouts of both bases. An erased qubit is
// erased in both graphs, and erased qubits carry only the injected errors.
// Setting layouts_stop ends the session early, for a reset.
bit layouts_stop = 1'b0;

task automatic send_layouts(tb_session s, pair_layout layouts[2], int unsigned space,
                            int unsigned time_weight);
  open_weighted(s, space, time_weight);
  for (int unsigned r = 0; r < s.rounds && !layouts_stop; r++) begin
    for (int b = 0; b < 2; b++) if (layouts[b] != null) inject_layout(layouts[b], b[0], r);
    u_ctrl.send_round(r == s.rounds - 1);
  end
  if (!layouts_stop) u_ctrl.send_readout();
endtask

// A window of a layout session as the model decodes it on its own, without
// the carry of the window below. The first `skip` errors of the layout are
// left out, and the erased qubits of a shared layout of the other basis are
// erased here too.
function automatic bsq_model_pkg::bsq_window layout_window(
    pair_layout layout, pair_layout shared, tb_session s, bit basis, int index, int unsigned space,
    int unsigned time_weight, int skip = 0);
  win_plan_t plan = s.plan[basis][index];
  bit bottom = basis != s.basis && index == 0;
  bit top = !plan.final_win || basis != s.basis;
  int first = int'(plan.first);
  int layers = int'(plan.layers);
  bsq_model_pkg::bsq_window w = new(
      int'(s.d), basis, layers, int'(plan.commit), bottom, top, first
  );
  w.ws = int'(space);
  w.wt = int'(time_weight);
  foreach (layout.errors[k]) begin
    layout_error_t e = layout.errors[k];
    int t = int'(e.round) - first;
    int unsigned row = unsigned'(e.qubit) / DataStride;
    int unsigned col = unsigned'(e.qubit) % DataStride;
    if (k < skip || t < -1 || t >= layers) continue;
    if (e.meas) begin
      if (t >= 0) w.events[t][e.stab] ^= 1'b1;
      if (t + 1 < layers) w.events[t+1][e.stab] ^= 1'b1;
    end else if (t < 0) continue;
    else if (e.erase) w.erased[t][phys_bit(basis, row, col)] = 1'b1;
    else w.events[t] ^= lattice::qubit_stabs(s.d, basis, row, col);
  end
  if (shared != null) begin
    foreach (shared.errors[k]) begin
      layout_error_t e = shared.errors[k];
      int t = int'(e.round) - first;
      if (!e.erase || t < 0 || t >= layers) continue;
      w.erased[t][phys_bit(shared.graph.basis, unsigned'(e.qubit)/DataStride,
                           unsigned'(e.qubit)%DataStride)] = 1'b1;
    end
  end
  w.decode();
  return w;
endfunction

// Every window of a basis decodes without a capacity loss
function automatic bit layout_fits(pair_layout layout, pair_layout shared, tb_session s, bit basis,
                                   int unsigned space, int unsigned time_weight);
  foreach (s.plan[basis][k]) begin
    bsq_model_pkg::bsq_window w;
    if (s.plan[basis][k].layers == 0) continue;
    w = layout_window(layout, shared, s, basis, k, space, time_weight);
    if (w.lost != LostNone) return 1'b0;
  end
  return 1'b1;
endfunction

function automatic int layout_vertex(bsq_model_pkg::bsq_window w, int layer, int stab);
  return w.vid(layer, stab / int'(RowStride), stab % int'(RowStride));
endfunction

// Session kinds of pair_windows
localparam int unsigned PairsTime = 0;
localparam int unsigned PairsSpace = 1;
localparam int unsigned PairsMixed = 2;

// Layout of one basis for a pair_windows session. Every seam of the basis
// gets time pairs from layer K-1 to K, and pairs just below and above it.
// The filled groups go in every `thin`-th layer only.
function automatic pair_layout pair_windows_layout(tb_session s, bit basis, int unsigned kind,
                                                   longint unsigned salt, int thin);
  pair_layout layout;
  int lones[$];
  layout = new(s.d, basis, basis == s.basis ? 0 : 1, int'(s.rounds) - 3, seed ^ salt);

  foreach (s.plan[basis][k]) begin
    int seam = int'(s.plan[basis][k].first + s.plan[basis][k].commit);
    if (s.plan[basis][k].final_win) continue;
    void'(layout.fill(GroupTimePair, 3, seam - 1, seam - 1));
    void'(layout.fill(GroupTimePair, 1, seam - 2, seam - 2));
    void'(layout.fill(GroupTimePair, 1, seam, seam));
    void'(layout.fill(GroupSpacePair, 1, seam - 1, seam));
  end

  case (kind)
    PairsTime: begin
      void'(layout.fill_sides(GroupTimePair, 12 / thin));
      void'(layout.fill(GroupTimePair, 4, -1, -1, thin));
    end
    PairsSpace: begin
      void'(layout.fill_sides(GroupSpacePair, 16 / thin));
      void'(layout.fill(GroupSpacePair, 4, -1, -1, thin));
    end
    default: begin
      // Lone defects with pairs in their reach
      layout.at_depth(s.d >= 9 ? 3 : 2, lones);
      for (int k = 0; k < 2 && k < lones.size(); k++) begin
        int r = layout.first_layer + 3 + 9 * k;
        if (layout.lone(r, lones[k])) begin
          void'(layout.fill_near(r, lones[k], 2, 1));
          void'(layout.fill_near(r, lones[k], 3, 2));
          void'(layout.fill_near(r + 1, lones[k], 3, 1));
        end
      end
      void'(layout.fill_sides(GroupTouchingBoundary, 4));
      void'(layout.fill_sides(GroupBoundarySingle, 4));

      // One group of each kind every third layer
      void'(layout.fill(GroupErasedPair, 1, layout.first_layer, -1, 3 * thin));
      void'(layout.fill(GroupErasedEdge, 1, layout.first_layer + 1, -1, 3 * thin));
      void'(layout.fill(GroupTouchingErased, 1, layout.first_layer + 2, -1, 3 * thin));
      void'(layout.fill(GroupFarSpace, 1, layout.first_layer, -1, 3 * thin));
      void'(layout.fill(GroupFarTime, 1, layout.first_layer + 1, -1, 3 * thin));
      void'(layout.fill(GroupFarMixed, 1, layout.first_layer + 2, -1, 3 * thin));
      void'(layout.fill(GroupTimePair, 1, -1, -1, thin));
      void'(layout.fill(GroupSpacePair, 1, -1, -1, thin));
    end
  endcase
  return layout;
endfunction

// The densest layout of a kind that fits the capacities of the build in
// every window of its basis, or null
function automatic pair_layout fitted_windows_layout(
    tb_session s, bit basis, int unsigned kind, int unsigned space, int unsigned time_weight,
    longint unsigned salt, pair_layout shared, output int thin);
  for (thin = 1; thin <= 8; thin++) begin
    pair_layout layout = pair_windows_layout(s, basis, kind, salt, thin);
    if (layout_fits(layout, shared, s, basis, space, time_weight)) return layout;
  end
  return null;
endfunction

// Windows full of isolated adjacent pairs (time pairs, space pairs of every
// slot), at the seams, at the side boundaries, next to erased qubits, in the
// reach of lone defects, and two-defect clusters of vertices two edges apart,
// in both bases. A pair across the heavier of two weights is not predecoded
// and its clusters absorb their lighter neighbours, so each layout is thinned
// until the model decodes every window of its basis within the capacities.
// Noise is off, so the records hold exactly these corrections. Rounds come
// every 1,200 cycles and the sink is not ready in 20 % of the cycles. d = 17
// runs every kind at the four weight pairs, d = 9 at weights 2 and 3.
task automatic test_pair_windows();
  int unsigned weights[4][2] = '{'{2, 2}, '{3, 2}, '{2, 3}, '{3, 3}};
  int unsigned planned = 0;
  int unsigned groups[2] = '{0, 0};
  set_traffic(0, 200_000, 1_200);
  u_ctrl.noise.erase_random = 1'b0;
  allowed_lost = 0;
  for (int unsigned k = 0; k < 18; k++) begin
    int unsigned d = k < 12 ? 17 : 9;
    int unsigned kind = k % 3;
    int unsigned w = k < 12 ? (k / 3) % 4 : (k / 3) % 2;
    int unsigned ws = weights[w][0];
    int unsigned wt = weights[w][1];
    int thin[2];
    tb_session s = new_session(d, 1'((k / 3 + k) % 2), 2 * d + 4, d, d);
    pair_layout layouts[2];

    // The erased qubits of each basis are erased in the other one too
    layouts[0] = fitted_windows_layout(s, 1'b0, kind, ws, wt, 64'h7061_6972 + 2 * k, null, thin[0]);
    if (layouts[0] != null)
      layouts[1] = fitted_windows_layout(
          s, 1'b1, kind, ws, wt, 64'h7061_6973 + 2 * k, layouts[0], thin[1]
      );
    while (layouts[0] != null && layouts[1] != null && !layout_fits(
        layouts[0], layouts[1], s, 1'b0, ws, wt
    )) begin
      thin[0]++;
      layouts[0] = thin[0] > 8 ? null :
          pair_windows_layout(s, 1'b0, kind, 64'h7061_6972 + 2 * k, thin[0]);
    end
    if (layouts[0] == null || layouts[1] == null) begin
      fail($sformatf("session %0d: no layout of kind %0d fits the capacities", s.id, kind));
      continue;
    end
    for (int b = 0; b < 2; b++) groups[b==int'(s.basis)] += layouts[b].group_kind.size();
    if (window_log)
      $display(
          "session %0d: d = %0d basis %0d kind %0d weights %0d/%0d, %0d and %0d groups, thinned %0d and %0d",
          s.id,
          d,
          s.basis,
          kind,
          ws,
          wt,
          layouts[0].group_kind.size(),
          layouts[1].group_kind.size(),
          thin[0],
          thin[1]
      );
    send_layouts(s, layouts, ws, wt);
    planned += s.windows();
  end
  drain();
  u_ctrl.noise.erase_random = 1'b1;
  $display("pair windows: %0d groups in the session basis, %0d in the other", groups[1], groups[0]);
  min_windows = planned;
endtask

// One lone defect `depth` edges from the side boundaries in the middle
// layer of the commit region of window 0, and groups in every `thin`-th
// layer kept at least depth + 3 edges from it, so they sit inactive while it
// grows. With reach set, a time pair three edges from it is reached and
// must grow again.
function automatic pair_layout growth_layout(tb_session s, int depth, bit reach,
                                             longint unsigned salt, int thin, output int lone,
                                             output int near);
  pair_layout layout = new(s.d, s.basis, 0, 2 * int'(s.d) - 1, seed ^ salt);
  int middle = int'(s.d) / 2;
  int found[$];
  lone = -1;
  near = -1;
  layout.at_depth(depth, found);
  foreach (found[k]) begin
    if (layout.lone(middle, found[k])) begin
      lone = found[k];
      break;
    end
  end
  if (lone < 0) return layout;
  if (reach) begin
    int path [$];
    int order[$];
    layout.shuffled(order);
    foreach (order[k]) begin
      if (layout.graph.distance(
              lone, order[k], path
          ) == 3 && layout.time_pair(
              middle, order[k]
          )) begin
        near = order[k];
        break;
      end
    end
  end
  layout.keep_away(middle, lone, depth + 3);
  void'(layout.fill_sides(GroupBoundarySingle, 6));
  void'(layout.fill(GroupTimePair, 1, -1, -1, thin));
  void'(layout.fill(GroupSpacePair, 1, -1, -1, thin));
  void'(layout.fill(GroupFarTime, 1, 0, 2 * int'(s.d) - 4, thin));
  return layout;
endfunction

// Shape of window 0 of a growth layout as the model decodes it, or the
// first way in which it falls short
function automatic string growth_shape(pair_layout layout, tb_session s, int depth, bit reach,
                                       int lone, int near, int unsigned space,
                                       int unsigned time_weight, output bsq_model_pkg::work_t work);
  bsq_model_pkg::bsq_window model;
  bsq_model_pkg::bsq_window alone;
  int layers = 2 * int'(s.d);
  int middle = int'(s.d) / 2;
  int groups = layout.group_kind.size() - 1 - int'(reach);
  int root;
  work = '{default: 0};
  if (lone < 0 || (reach && near < 0)) return "no room for the lone defect or its pair";
  model = layout_window(layout, null, s, s.basis, 0, space, time_weight);
  work  = model.work;
  if (model.lost != LostNone) return "the model loses window 0";
  if (work.growth_steps < 3) return $sformatf("%0d growth steps", work.growth_steps);
  if (work.defects != layout.defects_in(0, layers - 1))
    return $sformatf(
        "%0d defects in window 0, the layout places %0d",
        work.defects,
        layout.defects_in(
            0, layers - 1
        )
    );
  if (groups < (s.d == 17 ? 24 : 12)) return $sformatf("only %0d groups wait", groups);
  if (!reach) return "";

  // The lone defect's chain comes first in the layout. The pair must join
  // its cluster and then grow beyond the counts it reaches on its own.
  alone = layout_window(layout, null, s, s.basis, 0, space, time_weight, depth);
  root  = model.find(model.label[layout_vertex(model, middle, lone)]);
  for (int t = middle; t <= middle + 1; t++) begin
    int v = layout_vertex(model, t, near);
    if (model.label[v] < 0 || bsq_model_pkg::is_pair_code(
            model.label[v]
        ) || model.find(
        model.label[v]
        ) != root || model.grow[v] <= alone.grow[v])
      return $sformatf(
          "pair vertex in layer %0d has label %0d and count %0d (%0d on its own)",
          t,
          model.label[v],
          model.grow[v],
          alone.grow[v]
      );
  end
  return "";
endfunction

// A lone defect that grows for many steps while dozens of pairs and
// two-defect clusters wait, at d = 17 and 9 with weights of 2 and 3, without
// and with a pair in its reach that must grow again. Window 0 of each layout
// is decoded by the model beforehand, and a layout that does not give this
// shape or does not fit the capacities of the build is drawn again, up to
// eight times and thinner every other time.
// The sink is not ready in 10 % of the cycles.
task automatic test_pair_growth();
  int unsigned weights     [4] [2] = '{'{2, 2}, '{3, 3}, '{2, 3}, '{3, 2}};
  tb_session   sessions    [$];
  int          steps       [$];
  int unsigned planned = 0;
  set_traffic(0, 100_000, 1_200);
  allowed_lost = 0;
  for (int unsigned k = 0; k < 16; k++) begin
    int unsigned d = k < 8 ? 17 : 9;
    int unsigned w = (k / 2) % 4;
    bit reach = 1'(k % 2);
    int depth = d == 17 ? 5 : 3;
    int lone;
    int near;
    int attempt;
    string problem;
    bsq_model_pkg::work_t work;
    tb_session s = new_session(d, 1'((k / 2) % 2), 2 * d + 4, d, d);
    pair_layout layouts[2];
    string what = $sformatf(
        "pair growth d=%0d weights %0d/%0d%s",
        d,
        weights[w][0],
        weights[w][1],
        reach ? " with a pair in reach" : ""
    );
    layouts[!s.basis] = null;
    for (attempt = 0; attempt < 8; attempt++) begin
      layouts[s.basis] = growth_layout(s, depth, reach, 64'h6772_6f77 + 64'(256 * attempt + k),
                                       1 + attempt / 2, lone, near);
      problem = growth_shape(layouts[s.basis], s, depth, reach, lone, near, weights[w][0],
                             weights[w][1], work);
      if (problem == "" && !layout_fits(
              layouts[s.basis], null, s, s.basis, weights[w][0], weights[w][1]
          ))
        problem = "a later window of the layout does not fit the capacities";
      if (problem == "") break;
    end
    if (problem != "") begin
      fail({what, ": ", problem});
      continue;
    end
    $display(
        "%s: layout %0d, %0d groups wait, the model gives %0d defects, %0d labels, %0d pairs, %0d steps, %0d merges, %0d claims",
        what, attempt, layouts[s.basis].group_kind.size() - 1 - int'(reach), work.defects,
        work.labels, work.pairs, work.growth_steps, work.merges, work.claims);
    send_layouts(s, layouts, weights[w][0], weights[w][1]);
    sessions.push_back(s);
    steps.push_back(work.growth_steps);
    planned += s.windows();
  end
  drain();

  // The run's window 0 is the one decoded beforehand
  foreach (sessions[k]) begin
    bsq_model_pkg::work_t work;
    if (model_work(sessions[k], sessions[k].basis, 0, work) && work.growth_steps != steps[k])
      fail($sformatf(
           "session %0d: the scoreboard's model grows window 0 in %0d steps, the layout's in %0d",
           sessions[k].id,
           work.growth_steps,
           steps[k]
           ));
    if (sessions[k].outcome[sessions[k].basis].size() == 0 ||
        sessions[k].outcome[sessions[k].basis][0] != 0)
      fail($sformatf("session %0d: window 0 was not decoded", sessions[k].id));
  end
  min_windows = planned;
endtask

// Waits, at most limit cycles, for the engine to enter one of two phases
task automatic wait_phase(engine_phase_e first, engine_phase_e second, longint limit,
                          output bit reached);
  longint start = cycle;
  reached = 1'b0;
  while (cycle - start < limit) begin
    @(posedge clk);
    if (phase_now() == first || phase_now() == second) begin
      reached = 1'b1;
      return;
    end
  end
endtask

// Reset while the engine grows, and then while it searches, a window of a
// d = 17 session full of pairs with a lone defect, once session-basis window
// 0 is ready. A third session then runs to its end, and every record must
// match the model. Rounds come every 1,500 cycles, so that the engine is on
// window 0 by then.
task automatic test_pair_reset();
  tb_session     s;
  pair_layout    layouts        [2];
  bit            reached;
  engine_phase_e phase;
  int            lone;
  int            near;
  int unsigned   checked_before;
  int            other_thin;
  if (!phases_sampled) fail("this test needs the engine phase probe (BSQ_ENGINE_PHASE)");
  set_traffic(0, 0, 1_500);
  u_ctrl.noise.erase_random = 1'b0;
  allowed_lost = 0;
  for (int unsigned k = 0; k < 3; k++) begin
    s = new_session(17, k[0], 60, 17, 17);
    // The erased qubits of the other basis's layout are erased in this one too
    for (int thin = 1; thin <= 8; thin++) begin
      layouts[s.basis] = growth_layout(s, 5, 1'b1, 64'h7273_7400 + k, thin, lone, near);
      layouts[!s.basis] = fitted_windows_layout(s, !s.basis, PairsMixed, 2, 2, 64'h7273_7480 + k,
                                                layouts[s.basis], other_thin);
      if (layouts[!s.basis] != null && layout_fits(
              layouts[s.basis], layouts[!s.basis], s, s.basis, 2, 2
          ))
        break;
    end
    if (lone < 0 || near < 0 || layouts[!s.basis] == null)
      fail("the reset layouts have no room for the lone defect and its pair, or do not fit");
    layouts_stop   = 1'b0;
    checked_before = windows_checked;
    if (k == 2) begin
      send_layouts(s, layouts, 2, 2);
      break;
    end
    fork
      begin
        tb_session  sent = s;
        pair_layout sent_layouts[2] = layouts;
        send_layouts(sent, sent_layouts, 2, 2);
      end
    join_none

    // Window 0 of the session basis is ready at round 33
    while (!u_ctrl.packet_done.exists(u_ctrl.layer_key(s.id, 1'b0, 33))) @(posedge clk);
    if (k == 0) wait_phase(PhaseGrow, PhaseFusion, 20_000, reached);
    else wait_phase(PhaseBfs, PhaseReverse, 20_000, reached);
    if (!reached)
      fail($sformatf(
           "session %0d: window 0 never reached the %s phase", s.id, k == 0 ? "growth" : "search"));
    phase = phase_now();
    $display("pair reset: reset in session %0d at engine phase %s, %0d windows checked before it",
             s.id, phase.name(), windows_checked - checked_before);
    layouts_stop = 1'b1;
    apply_reset();
    wait_ready();
  end
  drain();
  if (s.outcome[0].size() != s.plan[0].size() || s.outcome[1].size() != s.plan[1].size())
    fail("the session after the resets did not end");
  foreach (s.outcome[b, i])
    if (s.outcome[b][i] != 0) fail($sformatf("basis %0d window %0d lost after the resets", b, i));
  u_ctrl.noise.erase_random = 1'b1;
  min_windows = s.windows();
endtask

// The ring guard on a window full of pairs with a lone defect, in growth or
// in the search. The victim is session-basis window 1 (layers 17 to 50) of a
// d = 17 session. Rounds 51 to 58 come 20 cycles apart, and round 59, which
// reuses the erasure slot of the victim's first round, begins once the phase
// probe shows the victim in growth or in the search. Every round flags one
// erased qubit. The victim must be lost with reason 5 and every other window
// decoded. The other rounds come every 1,500 cycles, because the build
// without the predecoder takes longer than nine rounds of 600 cycles for
// window 0 of this layout, which the ring guard then takes as well.
task automatic test_pair_ring_guard(bit peel);
  localparam int unsigned ErasureRounds = 42;
  localparam int unsigned FastPeriod = 20;
  tb_session     s;
  pair_layout    layouts                           [2];
  win_plan_t     victim;
  int unsigned   reuse;
  int            lone = -1;
  int            found                             [$];
  bit            reached;
  bit            fits;
  engine_phase_e phase;
  string         what = peel ? "search" : "growth";
  if (!CfgDefault.erasure) fail("this test needs a build with erasure support");
  if (!phases_sampled) fail("this test needs the engine phase probe (BSQ_ENGINE_PHASE)");
  set_traffic(0, 0, 1_500);
  u_ctrl.noise.erase_random = 1'b0;
  allowed_lost = 1 << LostRingGuard;

  s = new_session(17, peel, 80, 17, 17);
  victim = s.plan[s.basis][1];
  reuse = victim.first + ErasureRounds;
  if (victim.first != 17 || victim.ready_layer != 50 || s.plan[!s.basis][2].ready_layer <= reuse)
    fail("the schedule does not give the planned windows");

  // Lone defect in the victim's commit region, an erased qubit in every
  // round, and pairs thinned until every window fits the capacities
  for (int thin = 1; thin <= 8; thin++) begin
    layouts[s.basis] = new(17, s.basis, 0, 76, seed ^ 64'h7269_6e67);
    layouts[s.basis].at_depth(5, found);
    lone = -1;
    foreach (found[k]) begin
      if (layouts[s.basis].lone(25, found[k])) begin
        lone = found[k];
        break;
      end
    end
    layouts[s.basis].keep_away(25, lone, 8);
    for (int r = 0; r < 77; r++) void'(layouts[s.basis].fill(GroupErasedEdge, 1, r, r));
    void'(layouts[s.basis].fill(GroupTimePair, 1, -1, -1, thin));
    void'(layouts[s.basis].fill(GroupSpacePair, 1, -1, -1, 2 * thin));
    void'(layouts[s.basis].fill(GroupFarTime, 1, 0, 73, 3 * thin));
    fits = layout_fits(layouts[s.basis], null, s, s.basis, 2, 2);
    if (fits) break;
  end
  if (lone < 0 || !fits) fail("no room for the lone defect, or no layout fits the capacities");
  layouts[!s.basis] = null;
  open_weighted(s, 2, 2);

  for (int unsigned r = 0; r < s.rounds; r++) begin
    u_ctrl.period = (r >= victim.ready_layer && r < reuse) ? FastPeriod : 1_500;
    inject_layout(layouts[s.basis], s.basis, r);
    if (r == reuse) begin
      if (peel) wait_phase(PhaseBfs, PhaseReverse, 20_000, reached);
      else wait_phase(PhaseGrow, PhaseFusion, 20_000, reached);
    end
    u_ctrl.send_round(r == s.rounds - 1);
    if (r == reuse) begin
      longint begin_cycle = u_ctrl.packet_begin[u_ctrl.layer_key(s.id, 1'b0, r)];
      longint ready_cycle = u_ctrl.packet_done[u_ctrl.layer_key(s.id, 1'b0, victim.ready_layer)];
      phase = engine_phase_e'(phase_log[begin_cycle]);
      $display(
          "pair ring guard %s: round %0d began %0d cycles after the victim was ready, engine phase %s",
          what, r, begin_cycle - ready_cycle, phase.name());
      if (!reached || !(peel ? phase inside {PhaseBfs, PhaseReverse} :
                               phase inside {PhaseGrow, PhaseFusion}))
        fail($sformatf("round %0d did not begin in the victim's %s", r, what));
    end
  end
  u_ctrl.send_readout();
  drain();

  for (int b = 0; b < 2; b++) begin
    if (s.outcome[b].size() != s.plan[b].size()) begin
      fail($sformatf(
           "basis %0d: %0d records for %0d windows", b, s.outcome[b].size(), s.plan[b].size()));
      continue;
    end
    foreach (s.plan[b][k]) begin
      int unsigned expected = (b[0] == s.basis && k == 1) ? LostRingGuard : 0;
      if (s.outcome[b][k] != expected)
        fail($sformatf(
             "basis %0d window %0d (layers %0d to %0d): outcome %0d, expected %0d",
             b,
             k,
             s.plan[b][k].first,
             s.plan[b][k].first + s.plan[b][k].layers - 1,
             s.outcome[b][k],
             expected
             ));
    end
  end
  u_ctrl.noise.erase_random = 1'b1;
  min_windows = s.windows() - 1;
endtask

initial begin
  int unsigned rounds;
  wait (test_started);
  if (engine_body(test_name)) begin
    if (!$value$plusargs("ROUNDS=%d", rounds)) rounds = 1_000;
    case (test_name)
      "latency_session": test_latency_session(rounds);
      "pair_windows": test_pair_windows();
      "pair_growth": test_pair_growth();
      "pair_reset": test_pair_reset();
      "pair_ring_guard_growth": test_pair_ring_guard(1'b0);
      default: test_pair_ring_guard(1'b1);
    endcase
    test_finished = 1'b1;
  end
end

`include "bsq_tests_session.svh"
