// Correctable errors and erasure loads against the capacities of the build

function automatic bit capacity_test(string name);
  return name == "lone_defect" || name == "lone_sweep" || name == "erased_load";
endfunction

// Data errors on frame row `row` of a basis, columns first to last
function automatic void inject_row(bit basis, int unsigned row, int unsigned first,
                                   int unsigned last);
  for (int unsigned c = first; c <= last; c++)
  u_ctrl.noise.inject[basis][phys_bit(basis, row, c)] ^= 1'b1;
endfunction

// Round 0 of the other basis and the readout carry no random offset, so the
// stream holds exactly the injected errors
function automatic void quiet_session(tb_session s);
  u_ctrl.noise.gauge = '0;
  u_ctrl.noise.logical_in = 1'b0;
  u_ctrl.sess_logical[s.id] = 1'b0;
endfunction

task automatic open_weighted(tb_session s, int unsigned space, int unsigned time_weight);
  u_apb.set_session(s.d, s.basis, s.commit, s.buffer, space, time_weight, 1'b1);
  pending[0].push_back(s);
  pending[1].push_back(s);
  u_ctrl.open_session(s.d, s.basis, s.id);
endtask

// One strict session of 2d + 1 rounds with C = B = d, so window 0 of the
// session basis covers layers 0 to 2d - 1 with an open top. The chain of data
// errors on frame row `row`, columns first to last, comes in round `round`.
task automatic lone_session(int unsigned d, bit basis, int unsigned space, int unsigned time_weight,
                            int unsigned round, int unsigned row, int unsigned first,
                            int unsigned last, bit quiet, output tb_session s);
  s = new_session(d, basis, 2 * d + 1, d, d);
  s.strict = 1'b1;
  s.check_other = 1'b1;
  open_weighted(s, space, time_weight);
  if (quiet) quiet_session(s);
  for (int unsigned r = 0; r < s.rounds; r++) begin
    if (r == round) inject_row(basis, row, first, last);
    u_ctrl.send_round(r == s.rounds - 1);
  end
  u_ctrl.send_readout();
endtask

// Decoded window 0 of the session basis, and the model's work for it
function automatic void lone_result(tb_session s, string what);
  bsq_model_pkg::work_t work;
  if (s.outcome[s.basis].size() == 0 || s.outcome[s.basis][0] != 0)
    fail($sformatf("%s: window 0 of the session basis was not decoded", what));
  if (model_work(s, s.basis, 0, work)) begin
    $display(
        "%s: the model gives %0d defect(s), a cluster of %0d, frontier %0d, %0d steps, %0d edges",
        what, work.defects, work.largest_cluster, work.peak_frontier, work.growth_steps,
        work.edges);
    if (work.defects != 1) fail($sformatf("%s: %0d defects in window 0", what, work.defects));
  end
endfunction

// The final record of the session basis must carry a valid corrected
// observable equal to the true logical value
function automatic void expect_observable(tb_session s, string what);
  record_t rec;
  bit      valid;
  bit      value;
  if (s.records[s.basis].size() == 0) begin
    fail($sformatf("%s: no record of the session basis", what));
    return;
  end
  rec   = s.records[s.basis][$];
  valid = st_obs_valid(rec.status);
  value = st_obs(rec.status);
  if (!valid || value != u_ctrl.sess_logical[s.id])
    fail($sformatf(
         "%s: final observable valid %0d value %0d, expected valid 1 value %0d",
         what,
         valid,
         value,
         u_ctrl.sess_logical[s.id]
         ));
endfunction

// (d-1)/2 Z errors on frame row (d-1)/2 from the right boundary in round
// (d-1)/2 leave a lone defect in the middle of the commit region of window 0
task automatic test_lone_defect(int unsigned d);
  tb_session   s;
  int unsigned half = (d - 1) / 2;
  string       what = $sformatf("lone defect d=%0d", d);
  set_traffic(0, 0, 600);
  lone_session(d, 1'b0, 2, 2, half, half, d - half, d - 1, 1'b1, s);
  drain();
  lone_result(s, what);
  expect_observable(s, what);
  expect_fault(FaultFrontier, 1'b0, what);
  expect_fault(FaultClusters, 1'b0, what);
  min_windows = 4;
endtask

// Lone defects over rows, corner columns and layers of the commit region.
// Every row meets each of five layers (the first two, the middle and the
// last two) three times: with a chain of exactly (d-1)/2 errors from the
// left boundary, one from the right boundary, and a shorter chain to the
// nearer boundary from a corner column that steps through the patch. The
// four weight pairs and both bases take turns.
task automatic test_lone_sweep(int unsigned d);
  tb_session sessions[$];
  int unsigned half = (d - 1) / 2;
  int unsigned layers[5] = '{0, 1, d / 2, d - 2, d - 1};
  int unsigned weights[4][2] = '{'{2, 2}, '{2, 3}, '{3, 2}, '{3, 3}};
  set_traffic(0, 0, 600);
  for (int unsigned k = 0; k < 15 * d; k++) begin
    tb_session   s;
    int unsigned place = k / 3;
    int unsigned row = place % d;
    int unsigned layer = layers[place/d];
    int unsigned corner;
    bit          basis = 1'((k / 4) % 2);
    case (k % 3)
      0: corner = half;
      1: corner = half + 1;
      default: corner = 1 + place % (d - 1);
    endcase

    // A chain from the left boundary ends at the corner column, one from the
    // right boundary starts there
    if (corner <= half)
      lone_session(d, basis, weights[k%4][0], weights[k%4][1], layer, row, 0, corner - 1, 1'b0, s);
    else
      lone_session(d, basis, weights[k%4][0], weights[k%4][1], layer, row, corner, d - 1, 1'b0, s);
    if (window_log)
      $display(
          "session %0d: basis %0d weights %0d/%0d layer %0d row %0d corner %0d",
          s.id,
          basis,
          weights[k%4][0],
          weights[k%4][1],
          layer,
          row,
          corner
      );
    sessions.push_back(s);
  end
  drain();

  foreach (sessions[k]) begin
    string what = $sformatf("lone sweep d=%0d session %0d", d, sessions[k].id);
    lone_result(sessions[k], what);
    expect_observable(sessions[k], what);
  end
  expect_fault(FaultFrontier, 1'b0, "lone sweep");
  expect_fault(FaultClusters, 1'b0, "lone sweep");
  min_windows = 4 * sessions.size();
endtask

// Erased qubits of one round, physical (r, c), each on its own edge. The
// narrow list holds the rows r = 0, 2, ..., 16 at c = 2, 6, 10, 14 (36 a round,
// row by row). The wide list adds the odd rows at c = 4, 8, 12 (60 a round).
// The side list holds the edge qubits (r, 0) and (r, 16) of the even rows,
// whose single X vertices never share a stabilizer (18 a round).
function automatic void erasure_list(int unsigned kind, ref int unsigned qubits[$]);
  qubits.delete();
  for (int unsigned r = 0; r < 17; r++) begin
    case (kind)
      0:
      if (r % 2 == 0)
        for (int unsigned c = 2; c <= 14; c += 4) qubits.push_back(DataStride * r + c);
      1:
      for (int unsigned c = 2; c <= 14; c += 2)
      if ((r % 2 == 0 && c % 4 == 2) || (r % 2 == 1 && c % 4 == 0))
        qubits.push_back(DataStride * r + c);
      default:
      if (r % 2 == 0) begin
        qubits.push_back(DataStride * r);
        qubits.push_back(DataStride * r + 16);
      end
    endcase
  end
endfunction

typedef struct {
  int unsigned narrow;
  int unsigned wide;
  int unsigned side;
  string       what;
} erased_plan_t;

// Flags of one list over the first rounds, full rounds first
function automatic void flag_rounds(int unsigned kind, int unsigned count, int unsigned round);
  int unsigned qubits[$];
  int unsigned from;
  erasure_list(kind, qubits);
  from = round * qubits.size();
  for (int unsigned k = 0; k < qubits.size() && from + k < count; k++)
  u_ctrl.noise.inject_erase[qubits[k]] = 1'b1;
endfunction

// Sessions of d = 17 with no error and every event word zero, whose X window
// 0 holds isolated erased edges in its first layers. An erased interior
// qubit gives two vertices, one label and two frontier entries, an erased
// side qubit one of each. The counts run from 94 qubits past the frontier
// list and past the label table of the build, where the model loses the
// window.
task automatic test_erased_load();
  int unsigned  frontier = int'(CfgDefault.frontier_depth);
  int unsigned  labels = int'(CfgDefault.cluster_cap);
  erased_plan_t plans[$];
  tb_session    sessions[$];
  int unsigned  over_capacity;
  plans.push_back('{94, 0, 0, "94 narrow"});
  plans.push_back('{95, 0, 0, "95 narrow"});
  plans.push_back('{96, 0, 0, "96 narrow"});
  plans.push_back('{0, 150, 0, "150 wide"});
  plans.push_back('{0, frontier / 2, 0, "frontier list full"});
  plans.push_back('{0, frontier / 2 + 1, 0, "frontier list + 1"});
  plans.push_back('{0, 120, labels - 120, "label table full"});
  plans.push_back('{0, 120, labels - 119, "label table + 1"});
  if (240 + labels - 119 > frontier) fail("label cases do not fit the frontier list");
  set_traffic(0, 0, 600);
  allowed_lost = (1 << LostClusters) | (1 << LostFrontier);
  u_ctrl.noise.erase_random = 1'b0;
  foreach (plans[k]) begin
    tb_session s = new_session(17, 1'b0, 35, 17, 17);
    s.strict = 1'b1;
    s.check_other = 1'b1;
    open_weighted(s, 2, 2);
    quiet_session(s);
    for (int unsigned r = 0; r < s.rounds; r++) begin
      flag_rounds(0, plans[k].narrow, r);
      flag_rounds(1, plans[k].wide, r);
      flag_rounds(2, plans[k].side, r);
      u_ctrl.send_round(r == s.rounds - 1);
    end
    u_ctrl.send_readout();
    sessions.push_back(s);
  end
  drain();
  u_ctrl.noise.erase_random = 1'b1;

  // The model's window 0 must be what the plan builds. A window past a
  // capacity gives a lost record, which the scoreboard compares but does not
  // count as checked.
  over_capacity = 0;
  foreach (sessions[k]) begin
    bsq_model_pkg::work_t work;
    int unsigned interior = plans[k].narrow + plans[k].wide;
    int unsigned want_labels = interior + plans[k].side;
    int unsigned want_frontier = 2 * interior + plans[k].side;
    string block = "sent no record";
    if (!model_work(sessions[k], 1'b0, 0, work)) continue;
    if (sessions[k].outcome[0].size() != 0)
      block = sessions[k].outcome[0][0] == 0 ? "decoded it" : $sformatf(
          "lost it with reason %0d", sessions[k].outcome[0][0]
      );
    $display(
        "erased load %s: %0d erased qubits, the model gives %0d labels, frontier %0d, %0d steps; the block %s",
        plans[k].what, want_labels, work.labels, work.peak_frontier, work.growth_steps, block);
    if (work.defects != 0 || work.growth_steps != 0)
      fail($sformatf(
           "erased load %s: %0d defects, %0d steps", plans[k].what, work.defects, work.growth_steps
           ));
    if (want_labels > labels || want_frontier > frontier) over_capacity++;
    if (want_labels > labels) begin
      if (work.labels != int'(labels))
        fail($sformatf("erased load %s: %0d labels at the loss", plans[k].what, work.labels));
    end else if (want_frontier > frontier) begin
      if (work.peak_frontier != int'(frontier))
        fail($sformatf("erased load %s: frontier %0d at the loss", plans[k].what, work.peak_frontier
             ));
    end else if (work.labels != int'(want_labels) || work.peak_frontier != int'(want_frontier))
      fail($sformatf(
           "erased load %s: %0d labels and frontier %0d, the plan gives %0d and %0d",
           plans[k].what,
           work.labels,
           work.peak_frontier,
           want_labels,
           want_frontier
           ));
  end
  min_windows = 4 * plans.size() - over_capacity;
endtask

initial begin
  int unsigned distance;
  wait (test_started);
  if (!$value$plusargs("DISTANCE=%d", distance)) distance = 13;
  if (capacity_test(test_name)) begin
    case (test_name)
      "lone_defect": test_lone_defect(distance);
      "lone_sweep": test_lone_sweep(distance);
      default: test_erased_load();
    endcase
    test_finished = 1'b1;
  end
end
