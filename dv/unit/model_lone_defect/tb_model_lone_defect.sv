// Lone defects of weight-(d-1)/2 chains in the reference model, every distance and weight
module tb_model_lone_defect;
  import bsq_pkg::*;
  import bsq_model_pkg::*;

  localparam int Unlimited = 1 << 16;

  typedef struct {
    int windows;
    int lost;
    int max_cluster;
    int max_ring;
    int max_frontier;
    int max_fusion;
    int max_labels;
    int max_steps;
    string worst;
  } sweep_t;

  int failures = 0;
  int lost_windows = 0;
  bit full_sweep;

  function automatic void fail(string msg);
    $display("FAIL %s", msg);
    failures++;
  endfunction

  // Chain of (d-1)/2 errors on frame row r from the left or right boundary
  function automatic data_bits_t chain(int d, bit basis, int r, bit right);
    data_bits_t flips = '0;
    int w = (d - 1) / 2;
    for (int c = 0; c < w; c++) flips[frame_qubit_bit(basis, r, right?d-1-c : c)] = 1'b1;
    return flips;
  endfunction

  function automatic bsq_window window(int d, bit basis, int ws, int wt, int t, data_bits_t flips,
                                       bit limited);
    bsq_window w = new(d, basis, 2 * d, d, 1'b0, 1'b1, 0);
    w.ws = ws;
    w.wt = wt;
    if (!limited) begin
      w.cluster_cap = Unlimited;
      w.frontier_cap = Unlimited;
      w.fusion_depth = Unlimited;
      w.bfs_depth = Unlimited;
      w.pair_cap = Unlimited;
    end
    w.events[t] = stab_parity(d, basis, flips);
    return w;
  endfunction

  // Layers of the commit region to sweep. The quick sweep keeps the first
  // layer, where the closed bottom cuts the ball, and the last committed one,
  // which is past the ball's time radius and so gives the full ball.
  function automatic bit layer_swept(int d, int t);
    return full_sweep || t == 0 || t == d - 1;
  endfunction

  task automatic sweep(int d, int ws, int wt, ref sweep_t s);
    s = '{
        windows: 0,
        lost: 0,
        max_cluster: 0,
        max_ring: 0,
        max_frontier: 0,
        max_fusion: 0,
        max_labels: 0,
        max_steps: 0,
        worst: ""
    };
    for (int b = 0; b < 2; b++)
      for (int t = 0; t < d; t++) begin
        if (!layer_swept(d, t)) continue;
        for (int r = 0; r < d; r++) begin
          for (int side = 0; side < 2; side++) begin
            data_bits_t flips = chain(d, b[0], r, side[0]);
            bsq_window free = window(d, b[0], ws, wt, t, flips, 1'b0);
            bsq_window build = window(d, b[0], ws, wt, t, flips, 1'b1);
            string side_name = side ? "right" : "left";
            string tag = $sformatf(
                "d=%0d basis %0d ws=%0d wt=%0d layer %0d row %0d %s", d, b, ws, wt, t, r, side_name
            );
            string defect = "";
            int events = 0;
            for (int y = 0; y <= d; y++)
            for (int x = 0; x < stab_cols(d); x++) begin
              if (!free.events[t][frame_bit(y, x)]) continue;
              events++;
              defect = $sformatf("basis %0d (t%0d, y%0d, x%0d) %s", b, t, y, x, side_name);
            end
            if (events != 1) fail($sformatf("%s: chain gives %0d events", tag, events));
            free.decode();
            build.decode();
            s.windows++;

            // Figures with nothing lost
            if (free.lost != LostNone) fail($sformatf("%s: lost with unlimited capacities", tag));
            if (free.work.largest_cluster > s.max_cluster) begin
              s.max_cluster = free.work.largest_cluster;
              s.worst = defect;
            end
            if (free.work.peak_ring > s.max_ring) s.max_ring = free.work.peak_ring;
            if (free.work.peak_frontier > s.max_frontier) s.max_frontier = free.work.peak_frontier;
            if (free.work.peak_fusion > s.max_fusion) s.max_fusion = free.work.peak_fusion;
            if (free.work.labels > s.max_labels) s.max_labels = free.work.labels;
            if (free.work.growth_steps > s.max_steps) s.max_steps = free.work.growth_steps;

            // Second invariant with the capacities of the build
            if (build.lost != LostNone) begin
              s.lost++;
              fail($sformatf(
                   "%s: window lost with reason %0d (peak frontier %0d, fusion %0d, ring %0d)",
                   tag,
                   build.lost,
                   build.work.peak_frontier,
                   build.work.peak_fusion,
                   build.work.peak_ring
                   ));
            end else begin
              string inv = check_invariant(build, build.edges);
              if (inv != "") fail($sformatf("%s: %s", tag, inv));
              if (logical_of_data(d, b[0], flips ^ build.frame))
                fail($sformatf("%s: logical failure, edges %0d", tag, build.edges.size()));
            end
            free.free_state();
            build.free_state();
          end
        end
      end
  endtask

  initial begin
    full_sweep = $test$plusargs("FULL");
    $display(
        "build predecode=%0d cluster_cap %0d frontier_depth %0d fusion_depth %0d bfs_depth %0d, %s sweep",
        CfgDefault.predecode, CfgDefault.cluster_cap, CfgDefault.frontier_depth,
        CfgDefault.fusion_depth, CfgDefault.bfs_depth, full_sweep ? "full" : "quick");
    for (int d = 3; d <= 17; d += 2) begin
      for (int ws = 2; ws <= 3; ws++) begin
        for (int wt = 2; wt <= 3; wt++) begin
          sweep_t s;
          sweep(d, ws, wt, s);
          $display(
              "d=%0d ws=%0d wt=%0d windows %0d: largest cluster %0d at %s, ring %0d, frontier %0d, fusion per step %0d, labels %0d, growth steps %0d, lost %0d",
              d, ws, wt, s.windows, s.max_cluster, s.worst, s.max_ring, s.max_frontier,
              s.max_fusion, s.max_labels, s.max_steps, s.lost);
          lost_windows += s.lost;
        end
      end
    end
    $display("windows lost with the capacities of the build: %0d", lost_windows);
    if (lost_windows != 0) fail("the build loses lone-defect windows");
    if (failures == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d failures", failures);
    $finish;
  end
endmodule
