// Capacity needs of the reference model at d = 17 against the build's capacities
module tb_model_capacity;
  import bsq_pkg::*;
  import bsq_model_pkg::*;

  localparam int Distance = 17;
  localparam int Capacity = 1 << 16;

  // Largest and mean figure of one run, and windows past each capacity
  typedef struct {
    int  windows;
    int  max_items;
    int  max_defects;
    int  max_pairs;
    int  max_labels;
    int  max_frontier;
    int  max_fusion;
    int  max_cluster;
    int  max_steps;
    int  max_claims;
    int  max_bfs;
    int  max_ring;
    real sum_pairs;
    real sum_labels;
    real sum_frontier;
    real sum_fusion;
    real sum_cluster;
    real sum_steps;
    int  over_labels;
    int  over_pairs;
    int  over_frontier;
    int  over_fusion;
    int  over_ring;
    int  lost_windows;
  } run_t;

  int failures = 0;

  function automatic void fail(string msg);
    $display("FAIL %s", msg);
    failures++;
  endfunction

  function automatic bit chance(int ppm);
    return $urandom_range(999_999, 0) < ppm;
  endfunction

  function automatic data_bits_t random_qubits(int ppm);
    data_bits_t flips = '0;
    for (int r = 0; r < Distance; r++)
    for (int c = 0; c < Distance; c++) flips[data_bit(r, c)] = chance(ppm);
    return flips;
  endfunction

  function automatic void count(ref run_t run, bsq_window w);
    work_t k = w.work;
    int fusion = 0;
    foreach (w.step_fusions[s]) if (w.step_fusions[s] > fusion) fusion = w.step_fusions[s];
    run.windows++;
    if (w.lost != LostNone) run.lost_windows++;
    run.max_items = k.load_items > run.max_items ? k.load_items : run.max_items;
    run.max_defects = k.defects > run.max_defects ? k.defects : run.max_defects;
    run.max_pairs = k.pairs > run.max_pairs ? k.pairs : run.max_pairs;
    run.max_labels = k.labels > run.max_labels ? k.labels : run.max_labels;
    run.max_frontier = k.peak_frontier > run.max_frontier ? k.peak_frontier : run.max_frontier;
    run.max_fusion = fusion > run.max_fusion ? fusion : run.max_fusion;
    run.max_cluster = k.largest_cluster > run.max_cluster ? k.largest_cluster : run.max_cluster;
    run.max_steps = k.growth_steps > run.max_steps ? k.growth_steps : run.max_steps;
    run.max_claims = k.claims > run.max_claims ? k.claims : run.max_claims;
    run.max_bfs = k.bfs_vertices > run.max_bfs ? k.bfs_vertices : run.max_bfs;
    run.max_ring = k.peak_ring > run.max_ring ? k.peak_ring : run.max_ring;
    run.sum_pairs += k.pairs;
    run.sum_labels += k.labels;
    run.sum_frontier += k.peak_frontier;
    run.sum_fusion += fusion;
    run.sum_cluster += k.largest_cluster;
    run.sum_steps += k.growth_steps;
    if (k.labels > int'(CfgDefault.cluster_cap)) run.over_labels++;
    if (k.pairs > int'(CfgDefault.pair_cap)) run.over_pairs++;
    if (k.peak_frontier > int'(CfgDefault.frontier_depth)) run.over_frontier++;
    if (fusion > int'(CfgDefault.fusion_depth)) run.over_fusion++;

    // Only a cluster larger than the depth can fill the ring past it
    if (k.peak_ring > int'(CfgDefault.bfs_depth)) run.over_ring++;
  endfunction

  // One session of phenomenological noise at p (data and measurement errors
  // per round, ppm) with a fraction of the data qubits flagged each round.
  // An erased qubit takes a random error of each type. Every regular window
  // is decoded with capacities large enough that nothing is lost, so the
  // figures are what a window needs.
  task automatic session(int p_ppm, int erase_ppm, int rounds, ref run_t run);
    bsq_model m = new();
    sess_cfg_t regs = reset_regs();
    data_bits_t errors[2];
    frame_bits_t measured[2];
    m.cluster_cap = Capacity;
    m.frontier_cap = Capacity;
    m.fusion_depth = Capacity;
    m.bfs_depth = Capacity;
    m.pair_cap = Capacity;
    regs.distance = 5'(Distance);
    regs.basis = 1'($urandom);
    regs.commit_len = 6'(Distance);
    regs.buffer_len = 6'(Distance);
    for (int b = 0; b < 2; b++) begin
      errors[b]   = '0;
      measured[b] = '0;
    end
    for (int r = 0; r < rounds; r++) begin
      logic [63:0] words[$];
      logic [3:0] kind = '0;
      data_bits_t erased = random_qubits(erase_ppm);
      frame_bits_t events[2];
      logic [191:0] wide;
      for (int b = 0; b < 2; b++) begin
        frame_bits_t value;
        errors[b] ^= random_qubits(p_ppm) ^ (erased & random_qubits(500_000));
        value = stab_parity(Distance, b[0], errors[b]);
        for (int y = 0; y <= Distance; y++)
        for (int x = 0; x < stab_cols(Distance); x++) value[frame_bit(y, x)] ^= chance(p_ppm);
        events[b]   = value ^ measured[b];
        measured[b] = value;
      end
      for (int b = 0; b < 2; b++) begin
        wide = '0;
        wide[FrameBits-1:0] = events[b];
        for (int k = 0; k < event_words(Distance); k++) words.push_back(wide[64*k+:64]);
      end
      for (int k = 0; k < data_words(Distance); k++) words.push_back(erased[64*k+:64]);
      kind[TuserSessionStart] = (r == 0);
      kind[TuserErasure] = 1'b1;
      m.packet(kind, words, 1'b0, regs, longint'(r));
      for (int b = 0; b < 2; b++) begin
        while (m.queue[b].size() != 0) begin
          window_desc_t w;
          bsq_window win = m.resolve(b[0], w);
          bit obs_valid, obs;
          m.settle(w, win, win.lost != LostNone, obs_valid, obs);
          count(run, win);
          win.free_state();
        end
      end
    end
  endtask

  function automatic string ppm_str(int ppm);
    return $sformatf("%0d.%02d%%", ppm / 10_000, (ppm / 100) % 100);
  endfunction

  function automatic void report(string tag, int p_ppm, int erase_ppm, run_t run);
    real n = (run.windows == 0) ? 1.0 : real'(run.windows);
    $display(
        "%-8s p=%s erased=%s windows %0d: pairs %0d (mean %0.1f), labels %0d (%0.1f), frontier %0d (%0.1f), fusion per step %0d (%0.1f), largest cluster %0d (%0.1f), steps %0d (%0.1f), items %0d, defects %0d, claims %0d, BFS %0d; over cluster_cap %0d, pair_cap %0d, frontier_depth %0d, fusion_depth %0d, bfs_depth %0d",
        tag, ppm_str(p_ppm), ppm_str(erase_ppm), run.windows, run.max_pairs, run.sum_pairs / n,
        run.max_labels, run.sum_labels / n, run.max_frontier, run.sum_frontier / n, run.max_fusion,
        run.sum_fusion / n, run.max_cluster, run.sum_cluster / n, run.max_steps, run.sum_steps / n,
        run.max_items, run.max_defects, run.max_claims, run.max_bfs, run.over_labels,
        run.over_pairs, run.over_frontier, run.over_fusion, run.over_ring);
    $display("%-8s p=%s erased=%s search ring %0d, bfs_depth %0d", tag, ppm_str(p_ppm),
             ppm_str(erase_ppm), run.max_ring, CfgDefault.bfs_depth);
  endfunction

  // A run inside the operating envelope must fit every capacity of the build
  function automatic void require_fit(string tag, run_t run, int windows);
    if (run.windows < windows) fail($sformatf("%s: %0d windows decoded", tag, run.windows));
    if (run.lost_windows != 0) fail($sformatf("%s: %0d windows lost", tag, run.lost_windows));
    if (run.max_labels > int'(CfgDefault.cluster_cap))
      fail($sformatf("%s: %0d labels, cluster_cap %0d", tag, run.max_labels, CfgDefault.cluster_cap
           ));
    if (run.max_pairs > int'(CfgDefault.pair_cap))
      fail($sformatf("%s: %0d pairs, pair_cap %0d", tag, run.max_pairs, CfgDefault.pair_cap));
    if (run.max_frontier > int'(CfgDefault.frontier_depth))
      fail($sformatf(
           "%s: frontier %0d, frontier_depth %0d", tag, run.max_frontier, CfgDefault.frontier_depth
           ));
    if (run.max_fusion > int'(CfgDefault.fusion_depth))
      fail($sformatf(
           "%s: fusion list %0d, fusion_depth %0d", tag, run.max_fusion, CfgDefault.fusion_depth));
    if (run.max_ring > int'(CfgDefault.bfs_depth))
      fail($sformatf(
           "%s: search ring %0d, bfs_depth %0d", tag, run.max_ring, CfgDefault.bfs_depth));
  endfunction

  // Erasure flags of the operating envelope, the rate the capacities cover,
  // and fractions above the envelope that are only printed (ppm of the data
  // qubits a round)
  localparam int EnvelopeErased = 5_000;
  localparam int CoveredErased = 1_000;
  int sweep[] = '{7_500, 10_000, 15_000, 20_000};

  initial begin
    run_t run;
    void'($urandom(32'd17001));
`ifdef CAPACITY_ERASURE_RATE
    // The erasure rate the capacities cover over a 20,000-round run. The
    // plusargs repeat the run at other rates and seeds.
    begin
      int erase_ppm = CoveredErased;
      int rounds = 20_000;
      int seed = 17001;
      void'($value$plusargs("ERASE_PPM=%d", erase_ppm));
      void'($value$plusargs("ROUNDS=%d", rounds));
      void'($value$plusargs("SEED=%d", seed));
      void'($urandom(seed));
      run = '{default: 0};
      session(10_000, erase_ppm, rounds, run);
      report("covered", 10_000, erase_ppm, run);
      require_fit($sformatf("p=1%% erased=%s seed %0d", ppm_str(erase_ppm), seed), run, rounds / 9);
    end
`elsif CAPACITY_ERASURE
    run = '{default: 0};
    session(10_000, EnvelopeErased, 3_400, run);
    report("envelope", 10_000, EnvelopeErased, run);
    require_fit($sformatf("p=1%% erased=%s", ppm_str(EnvelopeErased)), run, 350);

    // Above the envelope, up to the first fraction that loses windows to the
    // cluster table and beyond
    foreach (sweep[i]) begin
      run = '{default: 0};
      session(10_000, sweep[i], 1_700, run);
      report("above", 10_000, sweep[i], run);
    end
`else
    run = '{default: 0};
    session(10_000, 0, 3_400, run);
    report("envelope", 10_000, 0, run);
    require_fit("p=1%", run, 350);
    run = '{default: 0};
    session(5_000, 0, 3_400, run);
    report("envelope", 5_000, 0, run);
    require_fit("p=0.5%", run, 350);
`endif
    $display("capacity test: %0d failure(s)", failures);
    if (failures != 0) $fatal(1, "TEST FAILED");
    $display("TEST PASSED");
    $finish;
  end
endmodule
