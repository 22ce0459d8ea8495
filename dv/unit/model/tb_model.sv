// Self-test of the reference model
module tb_model;
  import bsq_pkg::*;
  import bsq_model_pkg::*;

  int failures = 0;
  int windows_run = 0;

  function automatic void fail(string msg);
    $display("FAIL %s", msg);
    failures++;
  endfunction

  function automatic string edges_str(model_edge_t list[$]);
    string s = "";
    foreach (list[i]) s = {s, " ", edge_str(list[i])};
    return s;
  endfunction

  // Edge with its session layer, as a comparison key
  function automatic logic [31:0] edge_key(model_edge_t e);
    return {2'(e.kind), 16'(e.layer), 5'(e.row), 5'(e.col), 4'd0};
  endfunction

  // Edge lists as sets modulo two
  function automatic bit same_edges(model_edge_t got[$], model_edge_t want[$]);
    int count[logic [31:0]];
    foreach (got[i]) begin
      logic [31:0] key = edge_key(got[i]);
      count[key] = count.exists(key) ? count[key] + 1 : 1;
    end
    foreach (want[i]) begin
      logic [31:0] key = edge_key(want[i]);
      count[key] = count.exists(key) ? count[key] + 1 : 1;
    end
    foreach (count[key]) if (count[key] % 2 != 0) return 1'b0;
    return 1'b1;
  endfunction

  function automatic model_edge_t mk_edge(edge_kind_e kind, int layer, int row, int col);
    model_edge_t e;
    e.kind  = kind;
    e.layer = layer;
    e.row   = row;
    e.col   = col;
    return e;
  endfunction

  // Frame and logical parity rebuilt from the committed space edges
  function automatic void check_frame(bsq_window w, string tag);
    data_bits_t frame = '0;
    bit parity = 1'b0;
    foreach (w.edges[i]) begin
      if (w.edges[i].kind != EdgeSpace) continue;
      frame[frame_qubit_bit(w.basis, w.edges[i].row, w.edges[i].col)] ^= 1'b1;
      if (w.edges[i].col == 0) parity ^= 1'b1;
    end
    if (frame != w.frame) fail({tag, " frame differs from the committed space edges"});
    if (parity != w.logical_parity) fail({tag, " logical parity differs from the edges"});
  endfunction

  // Load stream, label table and pair list of a decoded window
  function automatic void check_load(bsq_window w, string tag);
    int next = 0;
    int layer = 0;
    foreach (w.load_items[i]) begin
      load_item_t item = w.load_items[i];
      int v = w.vid(int'(item.vtx.t), int'(item.vtx.y), int'(item.vtx.x));
      bit bare = !item.defect && !item.erased;
      if (int'(item.vtx.t) != layer || v < next)
        fail($sformatf("%s load item %0d out of order", tag, i));
      for (int u = next; u < v; u++)
      if (w.defect[u] || w.touches_erased[u]) fail($sformatf("%s vertex %0d not loaded", tag, u));
      if (!bare && (item.defect != w.defect[v] || item.erased != w.touches_erased[v] ||
                    item.erased != |item.erased_slots))
        fail($sformatf("%s load item %0d flags", tag, i));
      if (bare && (!item.layer_end || item.erased_slots != 0 || v != w.vid(
              layer, w.d, stab_cols(w.d) - 1
          )))
        fail($sformatf("%s bare marker %0d", tag, i));
      if (item.last != (i == w.load_items.size() - 1))
        fail($sformatf("%s last flag on item %0d", tag, i));
      next = v + 1;
      if (item.layer_end) begin
        for (int u = next; u < w.vid(layer + 1, 0, 0); u++)
        if (w.defect[u] || w.touches_erased[u]) fail($sformatf("%s vertex %0d not loaded", tag, u));
        layer++;
        next = w.vid(layer, 0, 0);
      end
    end
    if (layer != w.num_layers) fail($sformatf("%s %0d layer ends", tag, layer));
    if (w.lost != LostNone) return;
    foreach (w.label_first[l]) begin
      if (w.label[w.label_first[l]] != l || (l > 0 && w.label_first[l] <= w.label_first[l-1]))
        fail($sformatf("%s label table entry %0d", tag, l));
    end
    foreach (w.pair_list[i]) begin
      int f = w.pair_list[i];
      int p = w.partner[f];
      if (p <= f || w.partner[p] != f || (i > 0 && f <= w.pair_list[i-1]))
        fail($sformatf("%s pair list entry %0d", tag, i));
      else if (is_pair_code(w.label[f]) || is_pair_code(w.label[p])) begin
        if (w.label[f] != pair_code(w.slot_to(f, p)) || w.label[p] != pair_code(w.slot_to(p, f)))
          fail($sformatf("%s unclaimed pair %0d codes", tag, i));
      end else if (w.find(w.label[f]) != w.find(w.label[p]))
        fail($sformatf("%s claimed pair %0d split", tag, i));
    end
  endfunction

  // Properties every decoded window must have
  function automatic void check_window(bsq_window w, string tag);
    string inv;
    windows_run++;
    if (w.num_layers != 0) check_load(w, tag);
    if (w.lost != LostNone) return;
    inv = check_invariant(w, w.edges);
    if (inv != "") fail({tag, " invariant: ", inv});
    if (!w.settled()) fail({tag, " an odd cluster is left without a boundary"});
    check_frame(w, tag);
    foreach (w.edges[i]) begin
      if (w.edges[i].layer < w.first_layer || w.edges[i].layer >= w.first_layer + w.commit_layers)
        fail({tag, " uncommitted edge listed: ", edge_str(w.edges[i])});
    end
  endfunction

  // Events of one error edge
  function automatic void apply_space(bsq_window w, int t, int r, int c);
    for (int k = 0; k < 4; k++) begin
      int x = corner_stab_x(w.d, w.basis, r + k / 2, c + k % 2);
      if (x >= 0) w.events[t][frame_bit(r+k/2, x)] ^= 1'b1;
    end
  endfunction

  function automatic void apply_time(bsq_window w, int t, int y, int x);
    w.events[t][frame_bit(y, x)] ^= 1'b1;
    w.events[t+1][frame_bit(y, x)] ^= 1'b1;
  endfunction


  function automatic int vertex(bsq_window w, int t, int y, int x);
    return w.vid(t, y, x);
  endfunction

  function automatic bit on_list(bsq_window w, int v);
    foreach (w.frontier[i]) if (w.frontier[i] == v) return 1'b1;
    return 1'b0;
  endfunction

  function automatic string ints_str(int list[$]);
    string s = "";
    foreach (list[i]) s = {s, $sformatf(" %0d", list[i])};
    return s;
  endfunction

  // Growth of two windows from one state, compared after a step: same
  // membership, cluster attributes and g, and next lists that differ only by
  // vertices whose edges are all complete
  function automatic string compare_step(bsq_window a, bsq_window b);
    int to_b [int];
    int to_a [int];
    int count[int];
    if (a.lost != b.lost) return $sformatf("lost %0d against %0d", a.lost, b.lost);
    for (int v = 0; v < a.num_vertices(); v++) begin
      int ra, rb;
      if (a.grow[v] != b.grow[v])
        return $sformatf("vertex %0d g %0d against %0d", v, a.grow[v], b.grow[v]);
      if ((a.label[v] < 0) != (b.label[v] < 0))
        return $sformatf("vertex %0d absorbed in one order only", v);
      if (a.label[v] < 0) continue;
      ra = a.find(a.label[v]);
      rb = b.find(b.label[v]);
      if (to_b.exists(ra) && to_b[ra] != rb) return $sformatf("vertex %0d splits a cluster", v);
      if (to_a.exists(rb) && to_a[rb] != ra) return $sformatf("vertex %0d joins two clusters", v);
      to_b[ra] = rb;
      to_a[rb] = ra;
      if (a.cl_size[ra] != b.cl_size[rb] || a.cl_parity[ra] != b.cl_parity[rb] ||
          a.cl_boundary[ra] != b.cl_boundary[rb] || a.cl_commit[ra] != b.cl_commit[rb])
        return $sformatf("cluster of vertex %0d has other attributes", v);
    end
    foreach (a.frontier[i])
    count[a.frontier[i]] = count.exists(a.frontier[i]) ? count[a.frontier[i]] + 1 : 1;
    foreach (b.frontier[i])
    count[b.frontier[i]] = count.exists(b.frontier[i]) ? count[b.frontier[i]] - 1 : -1;
    foreach (count[v]) begin
      if (count[v] == 0) continue;
      for (int s = 0; s < 6; s++) begin
        slot_end_t e = a.vslot(v, s);
        if (e.kind != EndNone && !a.slot_complete(v, s))
          return $sformatf("vertex %0d is on one next list only and has an incomplete edge", v);
      end
    end
    return "";
  endfunction

  // Grow phases on a shuffled frontier list against list order, step by step
  task automatic permuted_steps(int d, int count);
    int compared = 0;
    int differing_lists = 0;
    for (int n = 0; n < count; n++) begin
      int layers = $urandom_range(6, 1);
      bsq_window w = new(
          d, 1'($urandom), layers, $urandom_range(layers, 1), 1'($urandom), 1'($urandom), 0
      );
      int density = $urandom_range(12, 1);
      string tag = $sformatf("permuted d=%0d n=%0d", d, n);
      w.ws = $urandom_range(3, 1);
      w.wt = $urandom_range(3, 1);
      w.predecode = 1'($urandom);
      w.cluster_cap = 4096;
      w.frontier_cap = 8192;
      w.fusion_depth = 8192;
      w.pair_cap = 8192;
      for (int t = 0; t < layers; t++) begin
        for (int y = 0; y <= d; y++)
        for (int x = 0; x < stab_cols(d); x++)
        w.events[t][frame_bit(y, x)] = ($urandom_range(99, 0) < density);
        for (int r = 0; r < d; r++)
        for (int c = 0; c < d; c++)
        if ($urandom_range(199, 0) < density) w.set_erased_frame(t, r, c);
      end
      if (!w.load_window()) begin
        fail({tag, " lost at load"});
        continue;
      end
      while (w.any_active() && w.work.growth_steps < 200) begin
        bsq_window shuffled = w.copy();
        string diff;
        shuffled.frontier.shuffle();
        void'(w.grow_step());
        void'(shuffled.grow_step());
        diff = compare_step(w, shuffled);
        compared++;
        if (w.frontier.size() != shuffled.frontier.size()) differing_lists++;
        if (diff != "") begin
          fail($sformatf("%s step %0d: %s", tag, w.work.growth_steps, diff));
          break;
        end
      end
      if (w.any_active()) fail({tag, " growth does not end"});
    end
    $display(
        "permuted grow phases at d=%0d: %0d steps compared, %0d with next lists of other length",
        d, compared, differing_lists);
    if (compared == 0) fail($sformatf("permuted d=%0d: no step compared", d));
  endtask

  // Two-phase growth worked by hand
  task automatic two_phase_cases();
    bsq_window w;
    bsq_window other;
    string diff;
    int u, v, a, b, p1, p2, f;
    model_edge_t want[$];

    // Adjacent interior defects at d = 7: the edge between them is found by
    // the increment that completes it, and at weight 1 once more by the
    // other end's first growth
    for (int wgt = 1; wgt <= 3; wgt++) begin
      string tag = $sformatf("edge once ws=%0d", wgt);
      int want_steps = (wgt == 3) ? 2 : 1;
      int want_fusions = (wgt == 1) ? 2 : 1;
      w = new(7, 1'b0, 1, 1, 1'b0, 1'b0, 0);
      w.predecode = 1'b0;
      w.ws = wgt;
      w.events[0][frame_bit(3, 1)] = 1'b1;
      w.events[0][frame_bit(4, 1)] = 1'b1;
      w.decode();
      if (w.work.growth_steps != want_steps || w.work.fusion_entries != want_fusions ||
          w.work.merges != 1 || w.step_fusions[want_steps-1] != want_fusions)
        fail($sformatf(
             "%s: %0d steps, fusion entries%s, %0d merges",
             tag,
             w.work.growth_steps,
             ints_str(
                 w.step_fusions
             ),
             w.work.merges
             ));
      if (w.work.absorbs != (wgt == 1 ? 6 : 0))
        fail($sformatf("%s: %0d absorbs", tag, w.work.absorbs));
      want = '{mk_edge(EdgeSpace, 0, 3, 3)};
      if (w.edges.size() != 1 || !same_edges(w.edges, want))
        fail($sformatf("%s:%s", tag, edges_str(w.edges)));
      check_window(w, tag);
    end

    // Two clusters reach the untouched (y1, x1) and (y3, x1) in one step at
    // d = 5, weight 1. The first on the list absorbs them, the second appends
    // them to the fusion list with its two boundary edges. Swapping the list
    // swaps the labels but not the membership.
    w = new(5, 1'b0, 1, 1, 1'b0, 1'b0, 0);
    w.predecode = 1'b0;
    w.ws = 1;
    w.wt = 1;
    w.events[0][frame_bit(2, 0)] = 1'b1;
    w.events[0][frame_bit(2, 1)] = 1'b1;
    if (!w.load_window()) fail("contested vertex lost at load");
    a = vertex(w, 0, 2, 0);
    b = vertex(w, 0, 2, 1);
    if (w.frontier.size() != 2 || w.frontier[0] != a || w.frontier[1] != b)
      fail($sformatf("contested vertex list after load:%s", ints_str(w.frontier)));
    other = w.copy();
    other.frontier = '{b, a};
    void'(w.grow_step());
    void'(other.grow_step());
    if (w.label[vertex(w, 0, 1, 1)] != w.label[a] || w.label[vertex(w, 0, 3, 1)] != w.label[a])
      fail("contested vertex: the first entry did not absorb (y1, x1) and (y3, x1)");
    if (other.label[vertex(
            w, 0, 1, 1
        )] != other.label[b] || other.label[vertex(
            w, 0, 3, 1
        )] != other.label[b])
      fail("contested vertex, swapped list: the first entry did not absorb");
    if (w.step_fusions[0] != 4 || other.step_fusions[0] != 4 || w.work.absorbs != 4 ||
        other.work.absorbs != 4)
      fail($sformatf(
           "contested vertex: fusion entries %0d and %0d, absorbs %0d and %0d",
           w.step_fusions[0],
           other.step_fusions[0],
           w.work.absorbs,
           other.work.absorbs
           ));
    diff = compare_step(w, other);
    if (diff != "") fail({"contested vertex, swapped list: ", diff});
    if (w.any_active() || other.any_active()) fail("contested vertex: a cluster is still active");
    w.decode();
    want = '{mk_edge(EdgeSpace, 0, 1, 3), mk_edge(EdgeSpace, 0, 1, 2)};
    if (w.edges.size() != 2 || edge_key(
            w.edges[0]
        ) != edge_key(
            want[0]
        ) || edge_key(
            w.edges[1]
        ) != edge_key(
            want[1]
        ))
      fail($sformatf("contested vertex edge order:%s", edges_str(w.edges)));
    if (w.work.bfs_vertices != 6 || w.work.peeled != 1)
      fail($sformatf("contested vertex peel: %0d BFS vertices", w.work.bfs_vertices));
    check_window(w, "contested vertex");

    // Isolated pair (y3, x1)-(y4, x1) and a defect at (y6, x1), d = 7,
    // weight 2. The pair keeps its pair codes and stays off the list until
    // the defect's cluster reaches it in step 3. Two claim entries go on the
    // fusion list, the first claims the pair and both pair vertices close the
    // next list.
    w = new(7, 1'b0, 1, 1, 1'b0, 1'b0, 0);
    w.predecode = 1'b1;
    w.events[0][frame_bit(3, 1)] = 1'b1;
    w.events[0][frame_bit(4, 1)] = 1'b1;
    w.events[0][frame_bit(6, 1)] = 1'b1;
    if (!w.load_window()) fail("pair lost at load");
    p1 = vertex(w, 0, 3, 1);
    p2 = vertex(w, 0, 4, 1);
    f  = vertex(w, 0, 6, 1);
    if (w.work.pairs != 1 || w.frontier.size() != 1 || w.frontier[0] != f)
      fail($sformatf("pair: list after load%s", ints_str(w.frontier)));
    for (int step = 1; step <= 3; step++) begin
      void'(w.grow_step());
      if (step < 3 && (on_list(
              w, p1
          ) || on_list(
              w, p2
          ) || !is_pair_code(
              w.label[p1]
          ) || w.label[p2] != pair_code(
              int'(SlotUpLeft)
          )))
        fail($sformatf("pair on the list or claimed after step %0d", step));
    end
    if (w.step_fusions[2] != 2 || w.step_claims[2] != 1 || w.pair_list.size() != 1 || w.frontier.size() < 2 || w.frontier[$] != p2 ||
        w.frontier[$-1] != p1)
      fail($sformatf(
           "pair after its merge: fusion entries%s, list%s",
           ints_str(
               w.step_fusions
           ),
           ints_str(
               w.frontier
           )
           ));
    if (w.find(w.label[p1]) != w.find(w.label[f]) || !w.any_active())
      fail("pair: not merged into the active cluster");
    void'(w.grow_step());
    if (w.grow[p1] != 2 || w.grow[p2] != 2)
      fail($sformatf("pair vertices did not grow in step 4: g %0d %0d", w.grow[p1], w.grow[p2]));

    // The same at weight 1: the pair's edges to (y5, x1) and (y5, x2) are
    // complete from load, and those vertices claim the pair at their first
    // growth in step 2
    w = new(7, 1'b0, 1, 1, 1'b0, 1'b0, 0);
    w.predecode = 1'b1;
    w.ws = 1;
    w.events[0][frame_bit(3, 1)] = 1'b1;
    w.events[0][frame_bit(4, 1)] = 1'b1;
    w.events[0][frame_bit(6, 1)] = 1'b1;
    if (!w.load_window()) fail("pair at weight 1 lost at load");
    void'(w.grow_step());
    if (!is_pair_code(w.label[p1]) || !is_pair_code(w.label[p2]) || w.step_fusions[0] != 0)
      fail("pair at weight 1 claimed in step 1");
    void'(w.grow_step());
    if (is_pair_code(
            w.label[p1]
        ) || w.find(
        w.label[p1]
        ) != w.find(
        w.label[f]
        ) ||
        w.label[p2] != w.label[p1] || w.step_claims[1] != 1 || w.step_fusions[1] < 2 ||
        !on_list(
            w, p1
        ) || !on_list(
            w, p2
        ))
      fail($sformatf(
           "pair at weight 1 not merged at first growth: fusion entries%s, list%s",
           ints_str(
               w.step_fusions
           ),
           ints_str(
               w.frontier
           )
           ));

    // Two defects reach the pair (y3, x1)-(y4, x1) at d = 7. From (y1, x1)
    // and (y6, x1) both claim entries fall in step 3, the first names
    // (y3, x1). From (y7, x1) the second cluster meets (y4, x1) in step 4,
    // after the claim. The lone defect of the case above reaches one vertex
    // only.
    if (w.work.claims_one_phase != 0 || w.work.claims_two_phases != 0)
      fail("pair reached by one cluster counted as reached twice");
    for (int far = 0; far < 2; far++) begin
      w = new(7, 1'b0, 1, 1, 1'b0, 1'b0, 0);
      w.predecode = 1'b1;
      w.events[0][frame_bit(1, 1)] = 1'b1;
      w.events[0][frame_bit(3, 1)] = 1'b1;
      w.events[0][frame_bit(4, 1)] = 1'b1;
      w.events[0][frame_bit(far?7 : 6, 1)] = 1'b1;
      w.decode();
      if (w.work.claims != 1 || w.work.claims_one_phase != 1 - far ||
          w.work.claims_two_phases != far || w.work.growth_steps != 3 + far)
        fail($sformatf(
             "pair reached from (y1, x1) and (y%0d, x1): %0d claims, %0d in one phase, %0d in two, %0d steps",
             far ? 7 : 6,
             w.work.claims,
             w.work.claims_one_phase,
             w.work.claims_two_phases,
             w.work.growth_steps
             ));
      check_window(w, "pair reached twice");
    end

    // A pair nobody reaches stays off the list and leaves by the fast path
    w = new(7, 1'b0, 1, 1, 1'b0, 1'b0, 0);
    w.events[0][frame_bit(3, 1)] = 1'b1;
    w.events[0][frame_bit(4, 1)] = 1'b1;
    w.decode();
    if (w.work.growth_steps != 0 || w.work.frontier_visits != 0 || w.work.pair_fast != 1 ||
        w.work.bfs_vertices != 0 || w.edges.size() != 1)
      fail($sformatf(
           "lone pair: %0d steps, %0d visits, %0d fast, %0d BFS",
           w.work.growth_steps,
           w.work.frontier_visits,
           w.work.pair_fast,
           w.work.bfs_vertices
           ));

    // Boundary cluster (y1, x0) at d = 7, weight 2: it touches the left
    // boundary in step 2, and its two absorbed vertices are dropped in step 3
    // while (y5, x2) still grows. The erased edge (y6, x0)-(y7, x0) forms an
    // even cluster whose entries are pushed back with g = 0.
    w = new(7, 1'b0, 1, 1, 1'b0, 1'b0, 0);
    w.predecode = 1'b0;
    w.events[0][frame_bit(1, 0)] = 1'b1;
    w.events[0][frame_bit(5, 2)] = 1'b1;
    w.set_erased_frame(0, 6, 1);
    if (!w.load_window()) fail("boundary drop lost at load");
    u = vertex(w, 0, 6, 0);
    v = vertex(w, 0, 7, 0);
    if (w.frontier.size() != 4 || w.find(w.label[u]) != w.find(w.label[v]))
      fail($sformatf("boundary drop: list after load%s", ints_str(w.frontier)));
    for (int step = 1; step <= 3; step++) void'(w.grow_step());
    a = vertex(w, 0, 0, 0);
    b = vertex(w, 0, 2, 0);
    if (!w.cl_boundary[w.find(w.label[a])] || w.find(w.label[a]) != w.find(w.label[b]))
      fail("boundary drop: (y0, x0) and (y2, x0) not in the boundary cluster");
    if (on_list(w, a) || on_list(w, b) || w.grow[a] != 0 || w.grow[b] != 0)
      fail($sformatf("boundary drop: entries kept or grown, list%s", ints_str(w.frontier)));
    if (w.step_entries[2] != 8)
      fail($sformatf("boundary drop: entries per step%s", ints_str(w.step_entries)));
    if (!on_list(w, u) || !on_list(w, v) || w.grow[u] != 0 || w.grow[v] != 0)
      fail("boundary drop: the even cluster's entries were not pushed back unchanged");
    if (!w.any_active()) fail("boundary drop: (y5, x2) stopped growing");
  endtask

  // The pair fast path gives the edges a search from the pair's first vertex
  // would give, in the same order
  task automatic pair_path_cases(int d, int count);
    for (int n = 0; n < count; n++) begin
      int layers = $urandom_range(6, 1);
      bsq_window w[2];
      int density = $urandom_range(8, 1);
      for (int k = 0; k < 2; k++) begin
        w[k] = new(d, 1'b0, layers, layers, 1'b0, 1'b0, 0);
        w[k].cluster_cap = 4096;
        w[k].frontier_cap = 8192;
        w[k].fusion_depth = 8192;
        w[k].pair_cap = 8192;
        w[k].search_pairs = k[0];
      end
      w[0].basis = 1'($urandom);
      w[0].ws = $urandom_range(3, 1);
      w[0].wt = $urandom_range(3, 1);
      w[0].commit_layers = $urandom_range(layers, 1);
      for (int t = 0; t < layers; t++)
      for (int y = 0; y <= d; y++)
      for (int x = 0; x < stab_cols(d); x++)
      w[0].events[t][frame_bit(y, x)] = ($urandom_range(99, 0) < density);
      w[1].basis = w[0].basis;
      w[1].ws = w[0].ws;
      w[1].wt = w[0].wt;
      w[1].commit_layers = w[0].commit_layers;
      w[1].events = w[0].events;
      w[0].decode();
      w[1].decode();
      if (w[0].edges.size() != w[1].edges.size())
        fail($sformatf(
             "pair path d=%0d n=%0d: %0d edges, %0d by search",
             d,
             n,
             w[0].edges.size(),
             w[1].edges.size()
             ));
      else
        foreach (w[0].edges[i])
        if (edge_key(w[0].edges[i]) != edge_key(w[1].edges[i])) begin
          fail($sformatf("pair path d=%0d n=%0d: edge %0d differs", d, n, i));
          break;
        end
      check_window(w[0], $sformatf("pair path d=%0d n=%0d", d, n));
    end
  endtask

  // Hand-worked cases at d = 3
  task automatic hand_cases();
    bsq_window   w;
    model_edge_t want[$];

    // Data error on qubit (1,1), X basis: defects (y1, x0) and (y2, x0)
    for (int pd = 0; pd < 2; pd++) begin
      w = new(3, 1'b0, 1, 1, 1'b0, 1'b0, 5);
      w.predecode = pd[0];
      w.events[0][frame_bit(1, 0)] = 1'b1;
      w.events[0][frame_bit(2, 0)] = 1'b1;
      w.decode();
      want = '{mk_edge(EdgeSpace, 5, 1, 1)};
      if (!same_edges(w.edges, want) || w.edges.size() != 1)
        fail($sformatf("hand data error pd=%0d:%s", pd, edges_str(w.edges)));
      if (w.frame != (data_bits_t'(1) << 33) || w.logical_parity)
        fail($sformatf("hand data error pd=%0d frame", pd));
      if (w.work.pairs != pd) fail($sformatf("hand data error pd=%0d pairs %0d", pd, w.work.pairs));
      if (pd == 0 && w.work.growth_steps != 1)
        fail($sformatf("hand data error growth steps %0d, expected 1", w.work.growth_steps));
      check_window(w, "hand data error");
    end

    // Measurement error of (y1, x0) in round 1, closed window of three layers
    w = new(3, 1'b0, 3, 3, 1'b0, 1'b0, 0);
    w.predecode = 1'b0;
    w.events[1][frame_bit(1, 0)] = 1'b1;
    w.events[2][frame_bit(1, 0)] = 1'b1;
    w.decode();
    want = '{mk_edge(EdgeTime, 1, 1, 0)};
    if (!same_edges(w.edges, want) || w.edges.size() != 1)
      fail($sformatf("hand measurement error:%s", edges_str(w.edges)));
    if (w.frame != '0 || w.logical_parity) fail("hand measurement error frame");
    check_window(w, "hand measurement error");

    // The same with an uncommitted upper layer: the time edge from K-1 = 1
    // to K = 2 is committed and goes to the carry
    w = new(3, 1'b0, 3, 2, 1'b0, 1'b1, 0);
    w.predecode = 1'b0;
    w.events[1][frame_bit(1, 0)] = 1'b1;
    w.events[2][frame_bit(1, 0)] = 1'b1;
    w.decode();
    if (!same_edges(w.edges, want) || w.carry_out != (frame_bits_t'(1) << frame_bit(1, 0)))
      fail($sformatf("hand carry:%s carry %h", edges_str(w.edges), w.carry_out));
    check_window(w, "hand carry");

    // Isolated pair, Z basis: frame qubit (0,1), physical (1,0), joins (y0) and (y1)
    w = new(3, 1'b1, 1, 1, 1'b0, 1'b0, 0);
    w.predecode = 1'b1;
    w.events[0][frame_bit(0, 0)] = 1'b1;
    w.events[0][frame_bit(1, 0)] = 1'b1;
    w.decode();
    want = '{mk_edge(EdgeSpace, 0, 0, 1)};
    if (!same_edges(w.edges, want) || w.edges.size() != 1)
      fail($sformatf("hand pair:%s", edges_str(w.edges)));
    if (w.frame != (data_bits_t'(1) << 32)) fail("hand pair frame");
    if (w.work.pairs != 1 || w.work.growth_steps != 0 || w.work.labels != 0 ||
        w.pair_list.size() != 1 || w.pair_list[0] != vertex(
            w, 0, 0, 0
        ))
      fail($sformatf(
           "hand pair work pairs %0d steps %0d labels %0d",
           w.work.pairs,
           w.work.growth_steps,
           w.work.labels
           ));
    if (w.label[vertex(
            w, 0, 0, 0
        )] != pair_code(
            int'(SlotDownRight)
        ) || w.label[vertex(
            w, 0, 1, 0
        )] != pair_code(
            int'(SlotUpLeft)
        ) || w.grow[vertex(
            w, 0, 0, 0
        )] != 1 || w.grow[vertex(
            w, 0, 1, 0
        )] != 1)
      fail($sformatf(
           "hand pair codes %0d %0d", w.label[vertex(w, 0, 0, 0)], w.label[vertex(w, 0, 1, 0)]));
    if (w.load_items.size() != 2 || !w.load_items[0].defect || w.load_items[0].layer_end ||
        w.load_items[0].last || !w.load_items[1].defect || !w.load_items[1].layer_end ||
        !w.load_items[1].last || w.load_items[1].vtx.y != 1)
      fail("hand pair load items");
    check_window(w, "hand pair");

    // Single defect (y1, x0) from qubit (0,0): up-left boundary comes first
    w = new(3, 1'b0, 1, 1, 1'b0, 1'b0, 0);
    w.events[0][frame_bit(1, 0)] = 1'b1;
    w.decode();
    want = '{mk_edge(EdgeSpace, 0, 0, 0)};
    if (!same_edges(w.edges, want) || !w.logical_parity || w.frame != data_bits_t'(1))
      fail($sformatf("hand boundary:%s", edges_str(w.edges)));
    if (w.work.growth_steps != 2 || w.work.absorbs != 2)
      fail($sformatf("hand boundary work steps %0d absorbs %0d", w.work.growth_steps, w.work.absorbs
           ));
    check_window(w, "hand boundary");

    // Open bottom with a defect in layer 0 only: below boundary (weight 1) wins
    w = new(3, 1'b0, 2, 1, 1'b1, 1'b1, 1);
    w.ws = 3;
    w.wt = 1;
    w.events[0][frame_bit(2, 0)] = 1'b1;
    w.decode();
    want = '{mk_edge(EdgeTimeBelow, 1, 2, 0)};
    if (!same_edges(w.edges, want)) fail($sformatf("hand time boundary:%s", edges_str(w.edges)));
    check_window(w, "hand time boundary");

    // Erased qubit (1,1) with defects on both ends: weight 0, no growth
    w = new(3, 1'b0, 1, 1, 1'b0, 1'b0, 0);
    w.events[0][frame_bit(1, 0)] = 1'b1;
    w.events[0][frame_bit(2, 0)] = 1'b1;
    w.set_erased_frame(0, 1, 1);
    w.decode();
    want = '{mk_edge(EdgeSpace, 0, 1, 1)};
    if (!same_edges(
            w.edges, want
        ) || w.work.growth_steps != 0 || w.work.pairs != 0 || w.work.labels != 1 ||
            w.work.merges != 0)
      fail($sformatf(
           "hand erasure:%s steps %0d labels %0d",
           edges_str(
               w.edges
           ),
           w.work.growth_steps,
           w.work.labels
           ));
    if (w.load_items.size() != 2 || w.load_items[0].erased_slots != 4'b1000 ||
        w.load_items[1].erased_slots != 4'b0001 || !w.load_items[1].last)
      fail("hand erasure load items");
    check_window(w, "hand erasure");
  endtask

  // With unequal weights a pair forms only across an edge of the smaller
  // weight: a data error (2, 2) and a measurement error of (y2, x0) at d = 5
  task automatic unequal_weight_cases();
    for (int k = 0; k < 3; k++) begin
      int ws = (k == 1) ? 3 : 2;
      int wt = (k == 2) ? 3 : 2;
      for (int time_pair = 0; time_pair < 2; time_pair++) begin
        string tag = $sformatf(
            "unequal weights ws=%0d wt=%0d %s pair", ws, wt, time_pair ? "time" : "space"
        );
        bsq_window w = new(5, 1'b0, 2, 2, 1'b0, 1'b0, 0);
        int want_pairs = (ws == wt || (time_pair ? wt < ws : ws < wt)) ? 1 : 0;
        w.ws = ws;
        w.wt = wt;
        w.predecode = 1'b1;
        if (time_pair) apply_time(w, 0, 2, 0);
        else apply_space(w, 0, 2, 2);
        w.decode();
        if (w.work.pairs != want_pairs || w.work.labels != 2 * (1 - want_pairs))
          fail($sformatf("%s: %0d pairs, %0d labels", tag, w.work.pairs, w.work.labels));
        if (w.edges.size() != 1 || w.logical_parity)
          fail($sformatf("%s:%s", tag, edges_str(w.edges)));
        check_window(w, tag);
      end
    end
  endtask

  // Record entries: window layers, three to a beat, bit 63 clear
  task automatic entry_cases();
    model_edge_t list[$];
    entry_t entries[$];
    logic [63:0] beats[$];
    for (int n = 0; n < 7; n++) begin
      model_edge_t e;
      e.kind  = edge_kind_e'(n % 4);
      e.layer = 40 + 5 * n;
      e.row   = 17 - n;
      e.col   = n;
      list.push_back(e);
      entries.push_back(edge_entry(e, 40));
      if (edge_key(entry_edge(entries[n], 40)) != edge_key(e))
        fail($sformatf("entry round trip %s", edge_str(e)));
      if (entries[n] != {1'b1, 2'(n % 4), 6'(5 * n), 5'(17 - n), 5'(n), 2'b00})
        fail($sformatf("entry of %s is %h", edge_str(e), entries[n]));
    end
    pack_entries(entries, beats);
    if (beats.size() != entry_beats(7) || beats.size() != 3)
      fail($sformatf("%0d beats for 7 entries", beats.size()));
    else begin
      if (beats[0] != {1'b0, entries[2], entries[1], entries[0]} || beats[2] != {43'h0, entries[6]})
        fail($sformatf("entry beats %h %h", beats[0], beats[2]));
      for (int n = 0; n < 7; n++)
      if (beat_entry(beats[n/3], n % 3) != entries[n]) fail($sformatf("entry %0d misplaced", n));
    end
  endtask

  // One defect in a long closed d = 17 window grows a cluster far past the
  // build's search depth, and the window still decodes whatever bfs_depth says
  task automatic big_cluster_case();
    bsq_window w[2];
    for (int k = 0; k < 2; k++) begin
      w[k] = new(17, 1'b0, 34, 34, 1'b0, 1'b0, 0);
      w[k].ws = 2;
      w[k].wt = 1;
      w[k].frontier_cap = 4096;
      w[k].bfs_depth = (k == 0) ? 512 : 4096;
      w[k].events[17][frame_bit(8, 4)] = 1'b1;
      w[k].decode();
    end
    if (w[1].lost != LostNone || w[1].work.bfs_vertices <= 512 ||
        w[1].work.largest_cluster != w[1].work.bfs_vertices || w[1].work.peak_frontier > 512)
      fail($sformatf(
           "big cluster: lost %0d, %0d BFS vertices, largest cluster %0d, peak frontier %0d",
           w[1].lost,
           w[1].work.bfs_vertices,
           w[1].work.largest_cluster,
           w[1].work.peak_frontier
           ));
    if (w[0].lost != LostNone || edges_str(w[0].edges) != edges_str(w[1].edges))
      fail($sformatf(
           "big cluster with a search depth of 512: lost %0d, edges%s, expected%s",
           w[0].lost,
           edges_str(
               w[0].edges
           ),
           edges_str(
               w[1].edges
           )
           ));
    check_window(w[0], "big cluster");
    check_window(w[1], "big cluster");
  endtask

  // Lone defect at d = 13 from a right-boundary chain of (d-1)/2 errors in
  // the middle of the commit region, decoded at several search ring depths
  function automatic bsq_window ring_window(int depth, ref data_bits_t flips);
    bsq_window w = new(13, 1'b0, 26, 13, 1'b0, 1'b1, 0);
    flips = '0;
    for (int c = 7; c < 13; c++) flips[frame_qubit_bit(1'b0, 6, c)] = 1'b1;
    w.events[6] = stab_parity(13, 1'b0, flips);
    w.bfs_depth = depth;
    w.decode();
    return w;
  endfunction

  // The unlimited search gives the ring fill. Any depth below it loses the
  // window with reason 3, and any depth from it up decodes as without a limit.
  task automatic ring_cases();
    data_bits_t flips;
    bsq_window free = ring_window(1 << 16, flips);
    int fill = free.work.peak_ring;
    int depths[] = '{128, fill - 1, fill, 140};
    check_window(free, "ring unlimited");
    $display("ring case d=13: cluster %0d, ring fill %0d, %0d BFS vertices, %0d edges",
             free.work.largest_cluster, fill, free.work.bfs_vertices, free.edges.size());
    if (free.lost != LostNone || free.work.defects != 1 ||
        logical_of_data(13, 1'b0, flips ^ free.frame))
      fail($sformatf("ring unlimited: lost %0d, %0d defects", free.lost, free.work.defects));
    if (free.work.largest_cluster <= 140 || fill >= free.work.largest_cluster)
      fail($sformatf("ring unlimited: cluster %0d, ring fill %0d", free.work.largest_cluster,
                     fill));
    foreach (depths[i]) begin
      bsq_window w = ring_window(depths[i], flips);
      bit overflow = fill > depths[i];
      string tag = $sformatf("ring depth %0d", depths[i]);
      check_window(w, tag);
      $display("%s: lost %0d, ring fill %0d, %0d edges", tag, w.lost, w.work.peak_ring,
               w.edges.size());
      if (overflow && (w.lost != LostFrontier || w.edges.size() != 0 || w.frame != 0))
        fail($sformatf("%s: lost %0d with %0d edges, expected a loss to the ring", tag, w.lost,
                       w.edges.size()));
      if (overflow && (w.work.peak_ring <= depths[i] || w.work.peak_ring > depths[i] + 6))
        fail($sformatf("%s: ring fill %0d at the loss", tag, w.work.peak_ring));
      if (!overflow && (w.lost != LostNone || !same_edges(w.edges, free.edges) ||
                        w.work.peak_ring != fill))
        fail($sformatf("%s: lost %0d, edges%s, expected%s", tag, w.lost, edges_str(w.edges),
                       edges_str(free.edges)));
    end
  endtask

  // Random windows: invariant, settled clusters, frame
  task automatic random_windows(int d, int count);
    for (int n = 0; n < count; n++) begin
      int layers = $urandom_range(8, 1);
      bsq_window w = new(
          d,
          1'($urandom),
          layers,
          $urandom_range(
              layers, 1
          ),
          1'($urandom),
          1'($urandom),
          $urandom_range(
              100, 0
          )
      );
      int density = $urandom_range(30, 1);
      w.ws = $urandom_range(3, 1);
      w.wt = $urandom_range(3, 1);
      w.predecode = 1'($urandom);
      w.cluster_cap = 4096;
      w.frontier_cap = 8192;
      w.fusion_depth = 8192;
      w.pair_cap = 8192;
      for (int t = 0; t < layers; t++) begin
        w.events[t] = '0;
        for (int y = 0; y <= d; y++)
        for (int x = 0; x < stab_cols(d); x++)
        w.events[t][frame_bit(y, x)] = ($urandom_range(99, 0) < density);
        for (int r = 0; r < d; r++)
        for (int c = 0; c < d; c++)
        if ($urandom_range(99, 0) < density / 4) w.set_erased_frame(t, r, c);
      end
      w.decode();
      if (w.lost != LostNone) fail($sformatf("random d=%0d lost with large capacities", d));
      check_window(w, $sformatf("random d=%0d n=%0d", d, n));
    end
  endtask

  // Errors of weight up to (d-1)/2 in a closed window are corrected
  // (second invariant). It holds for space and time weights of 2 and 3, and
  // ws or wt of 0 picks either at random for each window.
  task automatic low_weight(int d, int count, int ws, int wt);
    int limit = (d - 1) / 2;
    for (int n = 0; n < count; n++) begin
      int layers = $urandom_range(6, 1);
      bit basis = 1'($urandom);
      int weight = $urandom_range(limit, 1);
      int space_weight = (ws == 0) ? $urandom_range(3, 2) : ws;
      int time_weight = (wt == 0) ? $urandom_range(3, 2) : wt;
      bit error_parity = 1'b0;
      bsq_window w[2];
      for (int pd = 0; pd < 2; pd++) begin
        w[pd] = new(d, basis, layers, layers, 1'b0, 1'b0, 0);
        w[pd].ws = space_weight;
        w[pd].wt = time_weight;
        w[pd].predecode = pd[0];
      end
      for (int e = 0; e < weight; e++) begin
        int t = $urandom_range(layers - 1, 0);
        if (layers > 1 && t < layers - 1 && $urandom_range(2, 0) == 0) begin
          int y = $urandom_range(d, 0);
          int x = $urandom_range(stab_cols(d) - 1, 0);
          for (int pd = 0; pd < 2; pd++) apply_time(w[pd], t, y, x);
        end else begin
          int r = $urandom_range(d - 1, 0);
          int c = $urandom_range(d - 1, 0);
          for (int pd = 0; pd < 2; pd++) apply_space(w[pd], t, r, c);
          if (c == 0) error_parity ^= 1'b1;
        end
      end
      for (int pd = 0; pd < 2; pd++) begin
        string tag = $sformatf(
            "low weight d=%0d ws=%0d wt=%0d n=%0d pd=%0d", d, space_weight, time_weight, n, pd
        );
        w[pd].decode();
        if (w[pd].lost != LostNone) fail({tag, " window lost"});
        check_window(w[pd], tag);
        if (w[pd].logical_parity != error_parity)
          fail({tag, " logical failure: ", w[pd].describe()});
      end
    end
  endtask

  // Errors only on erased qubits, fewer than d erasures: always corrected,
  // and no cluster ever grows
  task automatic erasure_only(int d, int count);
    for (int n = 0; n < count; n++) begin
      int layers = $urandom_range(4, 1);
      bit basis = 1'($urandom);
      int erasures = $urandom_range(d - 1, 1);
      int wgt = $urandom_range(3, 1);
      bit error_parity = 1'b0;
      bsq_window w[2];
      for (int pd = 0; pd < 2; pd++) begin
        w[pd] = new(d, basis, layers, layers, 1'b0, 1'b0, 0);
        w[pd].ws = wgt;
        w[pd].wt = wgt;
        w[pd].predecode = pd[0];
      end
      for (int e = 0; e < erasures; e++) begin
        int t = $urandom_range(layers - 1, 0);
        int r = $urandom_range(d - 1, 0);
        int c = $urandom_range(d - 1, 0);
        if (w[0].erased[t][frame_qubit_bit(basis, r, c)]) continue;
        for (int pd = 0; pd < 2; pd++) w[pd].set_erased_frame(t, r, c);
        if ($urandom_range(1, 0) == 0) begin
          for (int pd = 0; pd < 2; pd++) apply_space(w[pd], t, r, c);
          if (c == 0) error_parity ^= 1'b1;
        end
      end
      for (int pd = 0; pd < 2; pd++) begin
        string tag = $sformatf("erasure d=%0d n=%0d pd=%0d", d, n, pd);
        w[pd].decode();
        if (w[pd].lost != LostNone) fail({tag, " window lost"});
        check_window(w[pd], tag);
        if (w[pd].logical_parity != error_parity) fail({tag, " logical failure"});
        if (w[pd].work.growth_steps != 0) fail({tag, " erased clusters grew"});
      end
    end
  endtask

  // d = 9, one data row: errors on zigzag edges 0-1, 2-3, 3-4 and 4-5,
  // which are the frame qubits (r,1), (r,3), (r,4) and (r,5)
  task automatic row_case();
    for (int b = 0; b < 2; b++) begin
      for (int r = 0; r < 9; r++) begin
        for (int pd = 0; pd < 2; pd++) begin
          for (int layers = 1; layers <= 3; layers += 2) begin
            string tag = $sformatf("row case b=%0d r=%0d pd=%0d L=%0d", b, r, pd, layers);
            bsq_window w = new(9, b[0], layers, layers, 1'b0, 1'b0, 0);
            int t = layers / 2;
            w.predecode = pd[0];
            apply_space(w, t, r, 1);
            apply_space(w, t, r, 3);
            apply_space(w, t, r, 4);
            apply_space(w, t, r, 5);
            w.decode();
            check_window(w, tag);
            if (w.logical_parity) fail({tag, " logical failure"});
          end
        end
      end
    end
  endtask

  // Nibble coding round trip
  task automatic unpacker_cases();
    bsq_unpacker u = new();
    for (int n = 0; n < 200; n++) begin
      logic [63:0] words[$];
      logic [63:0] beats[$];
      int num = $urandom_range(15, 1);
      bit ended = 1'b0;
      for (int k = 0; k < num; k++) begin
        int zeros = $urandom_range(16, 0);
        logic [63:0] v = {$urandom, $urandom};
        words.push_back(zeros == 16 ? 64'h0 : v >> (4 * zeros));
      end
      pack_words(words, 32'(n), beats);
      u.start(num);
      foreach (beats[b]) ended = u.beat(beats[b], b == beats.size() - 1);
      if (!ended || u.too_short || u.too_long || u.words != words)
        fail($sformatf("unpacker round trip %0d", n));

      // A missing TLAST on the final beat makes it too long, an early one too short
      if (beats.size() > 1) begin
        u.start(num);
        void'(u.beat(beats[0], 1'b1));
        if (!u.too_short) fail($sformatf("unpacker short %0d", n));
      end
      u.start(num);
      foreach (beats[b]) void'(u.beat(beats[b], 1'b0));
      void'(u.beat('0, 1'b1));
      if (!u.too_long || u.words != words) fail($sformatf("unpacker long %0d", n));
    end
  endtask

  // Windows of a session commit every layer of a basis exactly once
  task automatic schedule_cases();
    for (int n = 0; n < 300; n++) begin
      bsq_model m = new();
      sess_cfg_t regs = reset_regs();
      int rounds = $urandom_range(60, 1);
      logic [63:0] words[$];
      int covered[2][$];
      regs.distance = 5'd3;
      regs.basis = 1'($urandom);
      regs.commit_len = 6'($urandom_range(8, 1));
      regs.buffer_len = 6'($urandom_range(8, 1));
      for (int k = 0; k < 2 * event_words(3); k++) words.push_back(64'h0);
      for (int r = 0; r < rounds; r++) begin
        logic [3:0] kind = '0;
        kind[TuserSessionStart] = (r == 0);
        kind[TuserLastRound] = (r == rounds - 1);
        m.packet(kind, words, 1'b0, regs, longint'(r));
      end
      words = '{64'h0, 64'h0};
      m.packet(4'b0001, words, 1'b0, regs, longint'(rounds));
      for (int b = 0; b < 2; b++) begin
        int next = (b == int'(regs.basis)) ? 0 : 1;
        int last = (b == int'(regs.basis)) ? rounds : rounds - 1;
        int finals = 0;
        foreach (m.queue[b][i]) begin
          window_desc_t w = m.queue[b][i];
          if (w.index != i || w.first_layer != next || w.commit > w.layers)
            fail($sformatf(
                 "schedule n=%0d b=%0d window %0d starts at %0d, expected %0d",
                 n,
                 b,
                 i,
                 w.first_layer,
                 next
                 ));
          if (w.layers > int'(regs.commit_len) + int'(regs.buffer_len) + 1)
            fail($sformatf("schedule n=%0d window of %0d layers", n, w.layers));
          if (w.final_win) finals++;
          if (w.final_win && w.commit != w.layers) fail("final window commits part of its layers");
          next += w.commit;
        end
        if (next != last + 1 || finals != 1 || !m.queue[b][$].final_win)
          fail($sformatf(
               "schedule n=%0d b=%0d R=%0d C=%0d B=%0d ends at %0d, finals %0d",
               n,
               b,
               rounds,
               regs.commit_len,
               regs.buffer_len,
               next,
               finals
               ));
      end
    end
  endtask

  // Closed final layer from the readout, worked by hand at d = 3: X session
  // with readout qubit (1,2) gives stabilizer (y2, x0); Z session with
  // physical qubit (2,1), frame (1,2), gives (y1, x0); qubit (0,0) flips
  // the raw observable of both
  task automatic closed_layer_cases();
    int want_bit[2] = '{frame_bit(2, 0), frame_bit(1, 0)};
    int qubit[2] = '{data_bit(1, 2), data_bit(2, 1)};
    for (int b = 0; b < 2; b++) begin
      for (int flip_obs = 0; flip_obs < 2; flip_obs++) begin
        bsq_model m = new();
        sess_cfg_t regs = reset_regs();
        logic [63:0] words[$];
        data_bits_t readout = '0;
        window_desc_t w;
        regs.distance = 5'd3;
        regs.basis = b[0];
        regs.commit_len = 6'd2;
        regs.buffer_len = 6'd2;
        words = '{64'h0, 64'h0};
        for (int r = 0; r < 5; r++) begin
          logic [3:0] kind = '0;
          kind[TuserSessionStart] = (r == 0);
          kind[TuserLastRound] = (r == 4);
          m.packet(kind, words, 1'b0, regs, longint'(r));
        end
        readout[qubit[b]] = 1'b1;
        if (flip_obs) readout[data_bit(0, 0)] = 1'b1;
        words = '{readout[63:0], readout[127:64]};
        m.packet(4'b0001, words, 1'b0, regs, 64'd5);
        w = m.queue[b][$];
        if (!w.final_win || w.first_layer + w.layers != 6)
          fail($sformatf("closed layer b=%0d: final window %0d+%0d", b, w.first_layer, w.layers));
        else begin
          frame_bits_t want = frame_bits_t'(1) << want_bit[b];
          if (flip_obs)
            want ^= (b == 0) ? (frame_bits_t'(1) << frame_bit(
                1, 0
            )) : (frame_bits_t'(1) << frame_bit(
                0, 0
            ));
          if (w.events[w.layers-1] != want)
            fail($sformatf(
                 "closed layer b=%0d obs=%0d: %h, expected %h",
                 b,
                 flip_obs,
                 w.events[w.layers-1],
                 want
                 ));
          if (w.raw_observable != flip_obs[0])
            fail($sformatf("raw observable b=%0d: %0d", b, w.raw_observable));
        end
      end
    end
  endtask

  // The weight test runs the second invariant at every pair of space and
  // time weights the specification covers. With a weight of 1 a whole edge
  // completes in one step, and the invariant is not claimed there.
  initial begin
    void'($urandom(32'd20261));
`ifdef MODEL_WEIGHT_ONE
    for (int ws = 2; ws <= 3; ws++) begin
      for (int wt = 2; wt <= 3; wt++) begin
        low_weight(3, 500, ws, wt);
        low_weight(5, 500, ws, wt);
        low_weight(9, 250, ws, wt);
        low_weight(17, 50, ws, wt);
      end
    end
`else
    hand_cases();
    unequal_weight_cases();
    entry_cases();
    two_phase_cases();
    pair_path_cases(5, 1000);
    pair_path_cases(9, 300);
    permuted_steps(3, 1000);
    permuted_steps(5, 1000);
    permuted_steps(9, 300);
    permuted_steps(17, 40);
    unpacker_cases();
    schedule_cases();
    closed_layer_cases();
    big_cluster_case();
    ring_cases();
    row_case();
    random_windows(3, 2000);
    random_windows(5, 1000);
    random_windows(9, 300);
    random_windows(17, 60);
    low_weight(3, 2000, 0, 0);
    low_weight(5, 2000, 0, 0);
    low_weight(9, 1000, 0, 0);
    low_weight(17, 200, 0, 0);
    erasure_only(3, 2000);
    erasure_only(5, 2000);
    erasure_only(9, 800);
    erasure_only(17, 200);
`endif
    $display("model self-test: %0d windows checked, %0d failure(s)", windows_run, failures);
    if (failures != 0) $fatal(1, "TEST FAILED");
    $display("TEST PASSED");
    $finish;
  end
endmodule
