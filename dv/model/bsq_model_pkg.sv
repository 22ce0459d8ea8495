// Boneset-QEC reference model
//
// Window decode (class bsq_window), usable on its own by unit testbenches:
//
//   bsq_window w = new(d, basis, num_layers, commit_layers, open_bottom,
//                      open_top, first_layer);
//   w.ws = 2; w.wt = 2;                 // WEIGHT fields, 2 or 3 (1 also runs)
//   w.predecode = 1;                    // and cluster_cap, frontier_cap,
//                                       // fusion_depth, bfs_depth, pair_cap
//   w.events[t] = ...;                  // 144-bit frame per window layer t,
//                                       // carry-in already XORed into t = 0
//   w.erased[t] = ...;                  // data-qubit map of the round of
//                                       // layer t, PHYSICAL coordinates,
//                                       // stride 32 (as in the packets)
//   w.set_erased_frame(t, r, c);        // same, from frame coordinates
//   w.decode();
//
// Results after decode(): lost (LostNone, LostClusters or LostFrontier),
// edges (committed edges in peel order; layer is the session layer
// first_layer + t), frame (physical, stride 32), logical_parity, carry_out
// (144-bit frame) and work. w.build_load() gives load_items alone, and
// w.load_window() stops after load with the first step's frontier list;
// grow_step() then runs one growth step.
//
// load_items is the defect extractor's stream: one item per vertex that is a
// defect or touches an erased edge, in (t, y, x) order, with erased_slots
// (slots 0 to 3 whose data qubit is erased). The last item of each layer has
// layer_end set. A layer without items gives a bare marker at (t, d,
// (d-3)/2) with layer_end and no flags, and last is set on the final item of
// the window, which ends the last layer.
//
// Plane state stays readable after decode(): label[v] is a label, -1 for
// untouched or pair_code(slot) for an unclaimed pair whose partner is in
// that slot, label_field() gives the plane's label code, grow[v] is g and
// partner[v] the other vertex of an isolated pair (-1 otherwise). The label
// table is label_first (first vertex of each label), the pair list is
// pair_list (first vertex of each pair), and the cluster table is cl_*.
//
// work (work_t) counts what the engine does for one window:
//   load_items       items of the extractor's stream, bare markers included
//   defects, pairs   defects loaded, isolated pairs (pair list entries)
//   labels           labels given at load (clusters is the same number)
//   growth_steps     growth steps; step_grow[s] and step_fusion[s] hold the
//                    grow-phase entries and fusion-list entries of step s for
//                    the first WorkSteps steps, step_entries and
//                    step_fusions (on the window) for every step
//   frontier_visits  grow-phase entries over all steps
//   fusion_entries   fusion-list entries over all steps, claims among them
//   claims_one_phase, claims_two_phases
//                    claimed pairs whose other vertex (not the one the claim
//                    named) a second cluster reaches, in the fusion phase of
//                    the claim or in a later step
//   absorbs, merges  untouched vertices absorbed, unions that joined roots
//   peak_frontier    largest frontier list (entries not yet taken plus pushes)
//   peak_step_entries, peak_fusion  largest grow phase and fusion list
//   largest_cluster  largest cluster at the end of growth
//   peak_ring        largest search list after a vertex's children are added,
//                    vertices found and not yet expanded, the vertex itself
//                    not counted
//   peeled           clusters whose search ran
//   bfs_vertices     vertices visited by those searches
//   reverse_entries  search-list entries taken by the reverse passes
//   boundary_path    vertices on the paths from boundary vertex to start
//   pair_fast        unclaimed pairs emitted from the pair list
//   edges            edges emitted (committed)
// Defaults of predecode and the capacities follow bsq_pkg::CfgDefault.
// describe() prints the window input and the model's edges on one line.
//
// Class bsq_model holds the session, window schedule and carry of the whole
// block and checks records (check_record); bsq_scoreboard drives it from the
// top-level ports.
package bsq_model_pkg;
  import bsq_pkg::*;

  // Slot ends
  typedef enum int {
    EndNone,
    EndVertex,
    EndLeft,
    EndRight,
    EndBelow,
    EndAbove
  } end_e;

  typedef struct {
    end_e kind;
    int   t;
    int   y;
    int   x;
    int   row;
    int   col;
  } slot_end_t;

  typedef struct {
    edge_kind_e kind;
    int         layer;
    int         row;
    int         col;
  } model_edge_t;


  // Steps whose counts work_t keeps one by one
  localparam int WorkSteps = 32;

  typedef struct {
    int basis;
    int index;
    int session;
    int latency;
    int layers;
    int defects;
    int pairs;
    int clusters;
    int labels;
    int load_items;
    int frontier_visits;
    int peak_step_entries;
    int absorbs;
    int merges;
    int claims;
    int claims_one_phase;
    int claims_two_phases;
    int growth_steps;
    int peak_frontier;
    int fusion_entries;
    int peak_fusion;
    int largest_cluster;
    int peak_ring;
    int peeled;
    int pair_fast;
    int bfs_vertices;
    int reverse_entries;
    int boundary_path;
    int edges;
    int step_grow[WorkSteps];
    int step_fusion[WorkSteps];
  } work_t;

  // Fusion list entry: a label (other), a boundary, or a claim of the pair
  // vertex other. vertex is the claimed pair vertex at either end of the
  // edge of a label entry, or -1.
  typedef enum int {
    FuseLabel,
    FuseBoundary,
    FuseClaim
  } fuse_e;

  typedef struct {
    fuse_e kind;
    int    root;
    int    other;
    int    vertex;
  } fusion_t;

  // Label of an unclaimed pair vertex whose partner is in the slot
  function automatic int pair_code(int slot);
    return -2 - slot;
  endfunction

  function automatic bit is_pair_code(int label);
    return label <= -2;
  endfunction

  function automatic int code_slot(int label);
    return -2 - label;
  endfunction


  typedef logic [FrameBits-1:0] frame_bits_t;
  typedef logic [DataBits-1:0] data_bits_t;

  // Geometry of one basis frame
  function automatic int stab_cols(int d);
    return (d - 1) / 2;
  endfunction

  function automatic int data_words(int d);
    return (d + 1) / 2;
  endfunction

  function automatic int rho(int y, bit basis);
    return (y + int'(basis)) % 2;
  endfunction

  function automatic int corner_col(int y, int x, bit basis);
    return 2 * x + 2 - rho(y, basis);
  endfunction

  function automatic int frame_bit(int y, int x);
    return RowStride * y + x;
  endfunction

  function automatic bit stab_exists(int d, int y, int x);
    return y >= 0 && y <= d && x >= 0 && x < stab_cols(d);
  endfunction

  // Stabilizer of the basis at frame corner (i, j), or x = -1 when the corner has none
  function automatic int corner_stab_x(int d, bit basis, int i, int j);
    if (i < 0 || i > d || j < 1 || j > d - 1) return -1;
    if ((i + j + int'(basis)) % 2 != 0) return -1;
    return (j - 2 + rho(i, basis)) / 2;
  endfunction

  function automatic void frame_to_phys(bit basis, int r, int c, output int pr, output int pc);
    if (basis) begin
      pr = c;
      pc = r;
    end else begin
      pr = r;
      pc = c;
    end
  endfunction

  function automatic int data_bit(int pr, int pc);
    return DataStride * pr + pc;
  endfunction

  function automatic int frame_qubit_bit(bit basis, int r, int c);
    int pr, pc;
    frame_to_phys(basis, r, c, pr, pc);
    return data_bit(pr, pc);
  endfunction

  function automatic data_bits_t data_mask(int d);
    data_bits_t m = '0;
    for (int r = 0; r < d; r++) for (int c = 0; c < d; c++) m[data_bit(r, c)] = 1'b1;
    return m;
  endfunction

  function automatic frame_bits_t frame_mask(int d);
    frame_bits_t m = '0;
    for (int y = 0; y <= d; y++) for (int x = 0; x < stab_cols(d); x++) m[frame_bit(y, x)] = 1'b1;
    return m;
  endfunction

  // Logical observable of the basis: parity of frame column 0
  function automatic bit logical_of_data(int d, bit basis, data_bits_t data);
    bit p = 1'b0;
    for (int r = 0; r < d; r++) p ^= data[frame_qubit_bit(basis, r, 0)];
    return p;
  endfunction

  // Stabilizer values of the basis from a physical data-qubit map
  function automatic frame_bits_t stab_parity(int d, bit basis, data_bits_t data);
    frame_bits_t s = '0;
    for (int y = 0; y <= d; y++) begin
      for (int x = 0; x < stab_cols(d); x++) begin
        int j = corner_col(y, x, basis);
        bit p = 1'b0;
        for (int dr = -1; dr <= 0; dr++) begin
          for (int dc = -1; dc <= 0; dc++) begin
            int r = y + dr;
            int c = j + dc;
            if (r >= 0 && r < d && c >= 0 && c < d) p ^= data[frame_qubit_bit(basis, r, c)];
          end
        end
        s[frame_bit(y, x)] = p;
      end
    end
    return s;
  endfunction

  // Other end of slot 0..5 of vertex (t, y, x) in a window of num_layers layers
  function automatic slot_end_t slot_end(int d, bit basis, int num_layers, bit open_bottom,
                                         bit open_top, int t, int y, int x, int slot);
    slot_end_t e;
    int rh = rho(y, basis);
    int j = corner_col(y, x, basis);
    int last_col = stab_cols(d) - 1;
    e.kind = EndNone;
    e.t = t;
    e.y = y;
    e.x = x;
    e.row = -1;
    e.col = -1;
    if (slot < 4) begin
      bit up = (slot < 2);
      bit right = (slot % 2) == 1;
      e.y = up ? y - 1 : y + 1;
      if (e.y < 0 || e.y > d) return e;
      e.row = up ? y - 1 : y;
      e.col = right ? j : j - 1;
      if (!right && rh == 1 && x == 0) e.kind = EndLeft;
      else if (right && rh == 0 && x == last_col) e.kind = EndRight;
      else begin
        e.kind = EndVertex;
        if (rh == 0) e.x = right ? x + 1 : x;
        else e.x = right ? x : x - 1;
      end
    end else if (slot == 4) begin
      if (t > 0) begin
        e.kind = EndVertex;
        e.t = t - 1;
      end else if (open_bottom) e.kind = EndBelow;
    end else begin
      if (t < num_layers - 1) begin
        e.kind = EndVertex;
        e.t = t + 1;
      end else if (open_top) e.kind = EndAbove;
    end
    return e;
  endfunction

  // Edge named by slot of vertex (t, y, x), layer in window layers
  function automatic model_edge_t slot_edge(slot_end_t e, int t, int y, int x, int slot);
    model_edge_t m;
    m.layer = t;
    m.row   = y;
    m.col   = x;
    if (slot < 4) begin
      m.kind = EdgeSpace;
      m.row  = e.row;
      m.col  = e.col;
    end else if (e.kind == EndBelow) m.kind = EdgeTimeBelow;
    else if (e.kind == EndAbove) m.kind = EdgeTimeAbove;
    else begin
      m.kind = EdgeTime;
      if (slot == 4) m.layer = t - 1;
    end
    return m;
  endfunction

  // Record edge entries, three to a beat, layer counted from the window's first layer
  localparam int EntryBits = 21;
  localparam int EntriesPerBeat = 3;
  typedef logic [EntryBits-1:0] entry_t;

  function automatic entry_t edge_entry(model_edge_t e, int first_layer);
    entry_t w = '0;
    w[20] = 1'b1;
    w[19:18] = e.kind;
    w[17:12] = 6'(e.layer - first_layer);
    w[11:7] = 5'(e.row);
    w[6:2] = 5'(e.col);
    return w;
  endfunction

  function automatic model_edge_t entry_edge(entry_t w, int first_layer);
    model_edge_t e;
    e.kind  = edge_kind_e'(w[19:18]);
    e.layer = first_layer + int'(w[17:12]);
    e.row   = int'(w[11:7]);
    e.col   = int'(w[6:2]);
    return e;
  endfunction

  function automatic entry_t beat_entry(logic [63:0] beat, int position);
    return beat[EntryBits*position+:EntryBits];
  endfunction

  // Edge beats of a list of entries, empty entries filling the last beat
  function automatic void pack_entries(entry_t entries[$], ref logic [63:0] beats[$]);
    for (int i = 0; i < entries.size(); i += EntriesPerBeat) begin
      logic [63:0] beat = '0;
      for (int k = 0; k < EntriesPerBeat && i + k < entries.size(); k++)
      beat[EntryBits*k+:EntryBits] = entries[i+k];
      beats.push_back(beat);
    end
  endfunction

  function automatic int entry_beats(int edges);
    return (edges + EntriesPerBeat - 1) / EntriesPerBeat;
  endfunction

  function automatic string edge_str(model_edge_t e);
    string k;
    case (e.kind)
      EdgeSpace: k = "space";
      EdgeTime: k = "time";
      EdgeTimeBelow: k = "below";
      default: k = "above";
    endcase
    return $sformatf("%s@%0d(%0d,%0d)", k, e.layer, e.row, e.col);
  endfunction

  // Window decode
  // Window decode
  class bsq_window;
    int d;
    bit basis;
    int num_layers;
    int commit_layers;
    bit open_bottom;
    bit open_top;
    int first_layer;
    int ws;
    int wt;
    bit predecode;
    int cluster_cap;
    int frontier_cap;
    int fusion_depth;
    int pair_cap;
    bit search_pairs;

    // A cluster larger than bfs_depth is searched through a ring of
    // bfs_depth entries, which loses the window when it overflows. Smaller
    // clusters never reach the limit.
    int bfs_depth;

    frame_bits_t events[];
    data_bits_t erased[];

    model_edge_t edges[$];
    data_bits_t frame;
    bit logical_parity;
    frame_bits_t carry_out;
    lost_e lost;
    load_item_t load_items[$];
    work_t work;
    int step_entries[$];
    int step_fusions[$];
    int step_claims[$];

    // Vertex plane
    local int cols;
    local int rows;
    local int verts;
    int label[];
    int grow[];
    bit pending[];
    bit defect[];
    bit touches_erased[];
    int partner[];
    int claim_step[];
    bit claim_named[];
    bit reached_twice[];

    // Label table, pair list and cluster table
    int label_first[$];
    int pair_list[$];
    int cl_parent[$];
    int cl_size[$];
    bit cl_parity[$];
    bit cl_boundary[$];
    bit cl_commit[$];

    // Frontier and fusion lists
    int frontier[$];
    fusion_t fusion[$];

    function new(int distance, bit win_basis, int layers, int commit, bit bottom, bit top,
                 int first);
      d = distance;
      basis = win_basis;
      num_layers = layers;
      commit_layers = commit;
      open_bottom = bottom;
      open_top = top;
      first_layer = first;
      ws = 2;
      wt = 2;
      predecode = CfgDefault.predecode;
      cluster_cap = int'(CfgDefault.cluster_cap);
      frontier_cap = int'(CfgDefault.frontier_depth);
      fusion_depth = int'(CfgDefault.fusion_depth);
      bfs_depth = int'(CfgDefault.bfs_depth);
      pair_cap = int'(CfgDefault.pair_cap);
      search_pairs = 1'b0;
      lost = LostNone;
      events = new[num_layers];
      erased = new[num_layers];
      foreach (events[t]) begin
        events[t] = '0;
        erased[t] = '0;
      end
    endfunction

    // Independent copy of the window and its whole decode state
    function bsq_window copy();
      bsq_window c;
      c = new(d, basis, num_layers, commit_layers, open_bottom, open_top, first_layer);
      c.ws = ws;
      c.wt = wt;
      c.predecode = predecode;
      c.cluster_cap = cluster_cap;
      c.frontier_cap = frontier_cap;
      c.fusion_depth = fusion_depth;
      c.bfs_depth = bfs_depth;
      c.pair_cap = pair_cap;
      c.search_pairs = search_pairs;
      c.events = events;
      c.erased = erased;
      c.edges = edges;
      c.frame = frame;
      c.logical_parity = logical_parity;
      c.carry_out = carry_out;
      c.lost = lost;
      c.load_items = load_items;
      c.work = work;
      c.step_entries = step_entries;
      c.step_fusions = step_fusions;
      c.step_claims = step_claims;
      c.cols = cols;
      c.rows = rows;
      c.verts = verts;
      c.label = label;
      c.grow = grow;
      c.pending = pending;
      c.defect = defect;
      c.touches_erased = touches_erased;
      c.partner = partner;
      c.claim_step = claim_step;
      c.claim_named = claim_named;
      c.reached_twice = reached_twice;
      c.label_first = label_first;
      c.pair_list = pair_list;
      c.cl_parent = cl_parent;
      c.cl_size = cl_size;
      c.cl_parity = cl_parity;
      c.cl_boundary = cl_boundary;
      c.cl_commit = cl_commit;
      c.frontier = frontier;
      c.fusion = fusion;
      return c;
    endfunction

    function int num_vertices();
      return verts;
    endfunction

    // Frees the window input and decode state and keeps the results. The
    // simulator does not reclaim dropped window objects, so a long run
    // releases every window once its record is checked.
    function void free_state();
      events.delete();
      erased.delete();
      label.delete();
      grow.delete();
      pending.delete();
      defect.delete();
      touches_erased.delete();
      partner.delete();
      claim_step.delete();
      claim_named.delete();
      reached_twice.delete();
      load_items.delete();
      label_first.delete();
      pair_list.delete();
      cl_parent.delete();
      cl_size.delete();
      cl_parity.delete();
      cl_boundary.delete();
      cl_commit.delete();
      frontier.delete();
      fusion.delete();
      step_entries.delete();
      step_fusions.delete();
      step_claims.delete();
    endfunction

    function void set_erased_frame(int t, int r, int c);
      erased[t][frame_qubit_bit(basis, r, c)] = 1'b1;
    endfunction

    function int vid(int t, int y, int x);
      return (t * rows + y) * cols + x;
    endfunction

    function void vcoord(int v, output int t, output int y, output int x);
      x = v % cols;
      y = (v / cols) % rows;
      t = v / (cols * rows);
    endfunction

    function vtx_t vtx(int v);
      int t, y, x;
      vtx_t c;
      vcoord(v, t, y, x);
      c.t = LayerW'(t);
      c.y = YW'(y);
      c.x = XW'(x);
      return c;
    endfunction

    function slot_end_t vslot(int v, int slot);
      int t, y, x;
      vcoord(v, t, y, x);
      return slot_end(d, basis, num_layers, open_bottom, open_top, t, y, x, slot);
    endfunction

    function int vlayer(int v);
      return v / (cols * rows);
    endfunction

    // Other vertex of a slot, or -1
    function int slot_vertex(int v, int slot);
      slot_end_t e = vslot(v, slot);
      if (e.kind != EndVertex) return -1;
      return vid(e.t, e.y, e.x);
    endfunction

    function bit slot_erased(int v, slot_end_t e, int slot);
      if (slot >= 4 || e.kind == EndNone) return 1'b0;
      return erased[vlayer(v)][frame_qubit_bit(basis, e.row, e.col)];
    endfunction

    function int slot_weight(int v, slot_end_t e, int slot);
      if (slot < 4) return slot_erased(v, e, slot) ? 0 : ws;
      return wt;
    endfunction

    function bit slot_complete(int v, int slot);
      slot_end_t e = vslot(v, slot);
      int support;
      if (e.kind == EndNone) return 1'b0;
      support = grow[v];
      if (e.kind == EndVertex) support += grow[vid(e.t, e.y, e.x)];
      return support >= slot_weight(v, e, slot);
    endfunction

    // Label field of the plane
    function label_t label_field(cfg_t cfg, int v);
      if (label[v] >= 0) return label_t'(label[v]);
      if (is_pair_code(label[v])) return label_mark(cfg, code_slot(label[v]));
      return label_mark(cfg, MarkUntouched);
    endfunction

    function int find(int l);
      while (cl_parent[l] != l) l = cl_parent[l];
      return l;
    endfunction

    function bit active(int root);
      return cl_parity[root] && !cl_boundary[root];
    endfunction

    function bit any_active();
      foreach (cl_parent[l]) if (cl_parent[l] == l && active(l)) return 1'b1;
      return 1'b0;
    endfunction

    function int alloc(int v, bit parity);
      int l;
      if (cl_parent.size() >= cluster_cap) begin
        lost = LostClusters;
        return -1;
      end
      l = cl_parent.size();
      cl_parent.push_back(l);
      cl_size.push_back(1);
      cl_parity.push_back(parity);
      cl_boundary.push_back(1'b0);
      cl_commit.push_back(vlayer(v) < commit_layers);
      label_first.push_back(v);
      label[v] = l;
      return l;
    endfunction

    // Returns the root that lost, or -1 when a and b share a root
    function int unite(int a, int b);
      int ra = find(a);
      int rb = find(b);
      int keep, gone;
      if (ra == rb) return -1;
      if (cl_size[ra] > cl_size[rb] || (cl_size[ra] == cl_size[rb] && ra < rb)) begin
        keep = ra;
        gone = rb;
      end else begin
        keep = rb;
        gone = ra;
      end
      cl_parent[gone] = keep;
      cl_size[keep] += cl_size[gone];
      cl_parity[keep] ^= cl_parity[gone];
      cl_boundary[keep] |= cl_boundary[gone];
      cl_commit[keep] |= cl_commit[gone];
      work.merges++;
      return gone;
    endfunction

    function bit push(int v);
      if (frontier.size() >= frontier_cap) begin
        lost = LostFrontier;
        return 1'b0;
      end
      frontier.push_back(v);
      if (frontier.size() > work.peak_frontier) work.peak_frontier = frontier.size();
      return 1'b1;
    endfunction

    function bit append_fusion(fuse_e kind, int root, int other, int vertex = -1);
      fusion_t f;
      if (fusion.size() >= fusion_depth) begin
        lost = LostFrontier;
        return 1'b0;
      end
      f.kind   = kind;
      f.root   = root;
      f.other  = other;
      f.vertex = vertex;
      fusion.push_back(f);
      return 1'b1;
    endfunction

    // Defects, erasure contacts and isolated pairs
    local function void prepare();
      cols = stab_cols(d);
      rows = d + 1;
      verts = num_layers * rows * cols;
      label = new[verts];
      grow = new[verts];
      pending = new[verts];
      defect = new[verts];
      touches_erased = new[verts];
      partner = new[verts];
      claim_step = new[verts];
      claim_named = new[verts];
      reached_twice = new[verts];
      label_first.delete();
      pair_list.delete();
      cl_parent.delete();
      cl_size.delete();
      cl_parity.delete();
      cl_boundary.delete();
      cl_commit.delete();
      frontier.delete();
      fusion.delete();
      step_entries.delete();
      step_fusions.delete();
      step_claims.delete();
      edges.delete();
      load_items.delete();
      frame = '0;
      logical_parity = 1'b0;
      carry_out = '0;
      lost = LostNone;
      work = '{default: 0};
      work.layers = num_layers;
      for (int v = 0; v < verts; v++) begin
        int t, y, x;
        vcoord(v, t, y, x);
        label[v] = -1;
        grow[v] = 0;
        defect[v] = events[t][frame_bit(y, x)];
        pending[v] = defect[v];
        partner[v] = -1;
        claim_step[v] = -1;
        claim_named[v] = 1'b0;
        reached_twice[v] = 1'b0;
        touches_erased[v] = 1'b0;
        for (int s = 0; s < 4; s++) begin
          slot_end_t e = vslot(v, s);
          if (slot_erased(v, e, s)) touches_erased[v] = 1'b1;
        end
      end
      if (!predecode) return;
      for (int v = 0; v < verts; v++) begin
        int only;
        if (!defect[v] || touches_erased[v]) continue;
        only = sole_defect_neighbor(v);
        if (only < 0 || touches_erased[only]) continue;
        if (sole_defect_neighbor(only) != v) continue;

        // With unequal weights only the lighter kind of edge joins a pair
        if (ws != wt && (slot_to(v, only) >= 4) != (wt < ws)) continue;
        partner[v] = only;
      end
    endfunction

    local function int sole_defect_neighbor(int v);
      int found = -1;
      for (int s = 0; s < 6; s++) begin
        int n = slot_vertex(v, s);
        if (n < 0 || !defect[n]) continue;
        if (found >= 0) return -1;
        found = n;
      end
      return found;
    endfunction

    // Extractor view of the window
    function void build_load();
      load_item_t item;
      prepare();
      for (int t = 0; t < num_layers; t++) begin
        int first = vid(t, 0, 0);
        int last_v = vid(t, d, cols - 1);
        int count = 0;
        for (int v = first; v <= last_v; v++) begin
          if (!defect[v] && !touches_erased[v]) continue;
          item = '0;
          item.vtx = vtx(v);
          item.defect = defect[v];
          item.erased = touches_erased[v];
          for (int s = 0; s < 4; s++) item.erased_slots[s] = slot_erased(v, vslot(v, s), s);
          load_items.push_back(item);
          count++;
        end
        if (count == 0) begin
          item = '0;
          item.vtx = vtx(last_v);
          load_items.push_back(item);
        end
        load_items[$].layer_end = 1'b1;
      end
      if (load_items.size() != 0) load_items[$].last = 1'b1;
    endfunction

    // Load alone, leaving the frontier list of the first step
    function bit load_window();
      build_load();
      work.load_items = load_items.size();
      return load();
    endfunction

    function int slot_to(int v, int n);
      for (int s = 0; s < 6; s++) if (slot_vertex(v, s) == n) return s;
      return -1;
    endfunction

    // Labels and pairs in load order
    local function bit load();
      for (int v = 0; v < verts; v++) begin
        int up[2];
        int l;
        if (!defect[v] && !touches_erased[v]) continue;
        if (defect[v]) work.defects++;

        // Unclaimed pair
        if (partner[v] >= 0) begin
          int p = partner[v];
          int s = slot_to(v, p);
          label[v] = pair_code(s);
          grow[v]  = (s >= 4 ? wt + 1 : ws + 1) / 2;
          if (p > v) begin
            pair_list.push_back(v);
            work.pairs++;
            if (pair_list.size() > pair_cap) begin
              lost = LostFrontier;
              return 1'b0;
            end
          end
          continue;
        end

        // Erased up-neighbors were loaded earlier: join the slot 0 one first
        for (int s = 0; s < 2; s++) begin
          slot_end_t e = vslot(v, s);
          up[s] = (e.kind == EndVertex && slot_erased(v, e, s)) ? vid(e.t, e.y, e.x) : -1;
        end
        if (up[0] >= 0 || up[1] >= 0) begin
          int r;
          label[v] = (up[0] >= 0) ? label[up[0]] : label[up[1]];
          r = find(label[v]);
          cl_size[r] += 1;
          cl_parity[r] ^= defect[v];
          cl_commit[r] |= (vlayer(v) < commit_layers);
          if (up[0] >= 0 && up[1] >= 0) void'(unite(label[up[0]], label[up[1]]));
        end else if (alloc(v, defect[v]) < 0) return 1'b0;
        l = find(label[v]);
        for (int s = 0; s < 4; s++) begin
          slot_end_t e = vslot(v, s);
          if ((e.kind == EndLeft || e.kind == EndRight) && slot_erased(v, e, s))
            cl_boundary[l] = 1'b1;
        end
        if (!push(v)) return 1'b0;
      end
      work.labels   = cl_parent.size();
      work.clusters = cl_parent.size();
      return 1'b1;
    endfunction

    // Grow phase of one entry
    local function bit grow_entry(int v);
      int r = find(label[v]);
      int g_before;
      bit all_complete = 1'b1;
      if (cl_boundary[r]) return 1'b1;
      if (!cl_parity[r]) return push(v);
      g_before = grow[v];
      if (grow[v] < 3) grow[v]++;
      for (int s = 0; s < 6; s++) begin
        slot_end_t e = vslot(v, s);
        int weight;
        int other = 0;
        int nb = -1;
        if (e.kind == EndNone) continue;
        weight = slot_weight(v, e, s);
        if (e.kind == EndVertex) begin
          nb = vid(e.t, e.y, e.x);
          other = grow[nb];
        end
        if (grow[v] + other < weight) begin
          all_complete = 1'b0;
          continue;
        end
        if (g_before + other >= weight && g_before != 0) continue;
        if (nb < 0) begin
          if (!append_fusion(FuseBoundary, r, -1)) return 1'b0;
        end else if (label[nb] == -1) begin
          label[nb] = r;
          grow[nb]  = 0;
          cl_size[r] += 1;
          cl_commit[r] |= (e.t < commit_layers);
          work.absorbs++;
          if (!push(nb)) return 1'b0;
        end else if (is_pair_code(label[nb])) begin
          if (!append_fusion(FuseClaim, r, nb)) return 1'b0;
        end else if (label[nb] != r) begin
          int pair_vertex = partner[nb] >= 0 ? nb : (partner[v] >= 0 ? v : -1);
          if (!append_fusion(FuseLabel, r, label[nb], pair_vertex)) return 1'b0;
        end
      end
      if (!all_complete) return push(v);
      return 1'b1;
    endfunction

    // A second cluster reaches vertex p of a claimed pair in step
    local function void note_reach(int p, int root, int other, int step);
      int q = partner[p];
      if (reached_twice[p] || claim_step[p] < 0 || claim_named[p] || find(root) == find(other))
        return;
      reached_twice[p] = 1'b1;
      reached_twice[q] = 1'b1;
      if (claim_step[p] == step) work.claims_one_phase++;
      else work.claims_two_phases++;
    endfunction

    // Fusion phase of one entry
    local function bit fuse(fusion_t f, int step);
      int r = find(f.root);
      case (f.kind)
        FuseBoundary: cl_boundary[r] = 1'b1;
        FuseLabel: begin
          if (f.vertex >= 0) note_reach(f.vertex, r, f.other, step);
          void'(unite(r, f.other));
        end
        default: begin
          int p = f.other;
          int q = partner[p];
          if (!is_pair_code(label[p])) begin
            note_reach(p, r, label[p], step);
            void'(unite(r, label[p]));
            return 1'b1;
          end
          claim_step[p] = step;
          claim_step[q] = step;
          claim_named[p] = 1'b1;
          label[p] = r;
          label[q] = r;
          cl_size[r] += 2;
          cl_commit[r] |= (vlayer(p) < commit_layers) || (vlayer(q) < commit_layers);
          work.claims++;
          if (!push(p < q ? p : q) || !push(p < q ? q : p)) return 1'b0;
        end
      endcase
      return 1'b1;
    endfunction

    // One growth step: the grow phase over the list as it stood at the start
    // of the step, then the fusion phase
    function bit grow_step();
      int taken = frontier.size();
      int claims_before = work.claims;
      int step = work.growth_steps;
      fusion.delete();
      work.growth_steps++;
      step_entries.push_back(taken);
      if (step < WorkSteps) work.step_grow[step] = taken;
      work.frontier_visits += taken;
      if (taken > work.peak_step_entries) work.peak_step_entries = taken;
      for (int i = 0; i < taken; i++) if (!grow_entry(frontier.pop_front())) return 1'b0;
      step_fusions.push_back(fusion.size());
      if (step < WorkSteps) work.step_fusion[step] = fusion.size();
      work.fusion_entries += fusion.size();
      if (fusion.size() > work.peak_fusion) work.peak_fusion = fusion.size();
      foreach (fusion[k]) if (!fuse(fusion[k], step)) return 1'b0;
      step_claims.push_back(work.claims - claims_before);
      return 1'b1;
    endfunction

    local function bit grow_clusters();
      while (any_active()) begin
        if (work.growth_steps > 64 * verts + 64) $fatal(1, "bsq_window: growth does not end");
        if (!grow_step()) return 1'b0;
      end
      return 1'b1;
    endfunction

    local function void emit(int v, int slot);
      int t, y, x;
      slot_end_t   e = vslot(v, slot);
      model_edge_t m;
      vcoord(v, t, y, x);
      m = slot_edge(e, t, y, x, slot);
      if (m.layer >= commit_layers) return;
      if (m.kind == EdgeSpace) begin
        frame[frame_qubit_bit(basis, m.row, m.col)] ^= 1'b1;
        if (m.col == 0) logical_parity ^= 1'b1;
      end
      if (m.kind == EdgeTime && m.layer == commit_layers - 1) carry_out[frame_bit(y, x)] ^= 1'b1;
      m.layer += first_layer;
      edges.push_back(m);
    endfunction

    // Search list member: a vertex of the root's cluster, or for root -1 one
    // of the unclaimed pair of start
    local function bit member(int n, int root, int start);
      if (root < 0) return n == start || n == partner[start];
      return label[n] >= 0 && find(label[n]) == root;
    endfunction

    // Breadth-first search from start, boundary edge and reverse pass
    local function bit peel_cluster(int start, int root, bit parity, ref int stamp[],
                                    ref int parent_v[], ref int parent_slot[]);
      int order[$];
      int bnd_v = -1;
      int bnd_slot = -1;
      int mark = (root < 0) ? -2 - start : root;
      bit ring = root >= 0 && cl_size[root] > bfs_depth;
      order.push_back(start);
      stamp[start] = mark;
      parent_v[start] = -1;
      for (int head = 0; head < order.size(); head++) begin
        int u = order[head];
        for (int s = 0; s < 6; s++) begin
          slot_end_t e = vslot(u, s);
          int nb;
          if (e.kind == EndNone || !slot_complete(u, s)) continue;
          if (e.kind != EndVertex) begin
            if (bnd_v < 0) begin
              bnd_v = u;
              bnd_slot = s;
            end
            continue;
          end
          nb = vid(e.t, e.y, e.x);
          if (!member(nb, root, start) || stamp[nb] == mark) continue;
          stamp[nb] = mark;
          parent_v[nb] = u;
          parent_slot[nb] = s;
          order.push_back(nb);
        end

        // Ring fill once the children are in
        if (order.size() - head - 1 > work.peak_ring) work.peak_ring = order.size() - head - 1;
        if (ring && order.size() - head - 1 > bfs_depth) begin
          lost = LostFrontier;
          return 1'b0;
        end
      end
      work.bfs_vertices += order.size();
      work.reverse_entries += order.size();
      if (parity) begin
        if (bnd_v < 0) $fatal(1, "bsq_window: odd cluster %0d without a boundary edge", root);
        for (int u = bnd_v; u >= 0; u = parent_v[u]) work.boundary_path++;
        pending[bnd_v] ^= 1'b1;
        emit(bnd_v, bnd_slot);
      end
      for (int i = order.size() - 1; i > 0; i--) begin
        int u = order[i];
        if (!pending[u]) continue;
        pending[u] = 1'b0;
        pending[parent_v[u]] ^= 1'b1;
        emit(parent_v[u], parent_slot[u]);
      end
      if (pending[start]) $fatal(1, "bsq_window: start vertex %0d still pending", start);
      return 1'b1;
    endfunction

    local function bit peel();
      int stamp[];
      int parent_v[];
      int parent_slot[];
      bit started[];
      bit holds_defect[];
      stamp = new[verts];
      parent_v = new[verts];
      parent_slot = new[verts];
      started = new[cl_parent.size()];
      holds_defect = new[cl_parent.size()];
      foreach (stamp[v]) begin
        stamp[v] = -1;
        if (label[v] >= 0 && defect[v]) holds_defect[find(label[v])] = 1'b1;
      end

      // Clusters in label order, each from its first label's first vertex
      foreach (label_first[l]) begin
        int r = find(l);
        if (started[r] || !cl_commit[r] || !holds_defect[r]) continue;
        started[r] = 1'b1;
        work.peeled++;
        if (!peel_cluster(label_first[l], r, cl_parity[r], stamp, parent_v, parent_slot))
          return 1'b0;
      end

      // Unclaimed pairs after every cluster
      foreach (pair_list[i]) begin
        int f = pair_list[i];
        int p = partner[f];
        if (!is_pair_code(label[f])) continue;
        if (vlayer(f) >= commit_layers) continue;
        work.pair_fast++;
        if (search_pairs) void'(peel_cluster(f, -1, 1'b0, stamp, parent_v, parent_slot));
        else begin
          pending[f] = 1'b0;
          pending[p] = 1'b0;
          emit(f, slot_to(f, p));
        end
      end
      return 1'b1;
    endfunction

    function void decode();
      bit decoded;
      if (num_layers == 0) begin
        prepare();
        return;
      end
      decoded = load_window() && grow_clusters();
      if (decoded) begin
        measure_clusters();
        decoded = peel();
      end
      if (!decoded) begin
        edges.delete();
        frame = '0;
        logical_parity = 1'b0;
        carry_out = '0;
      end
      work.labels = cl_parent.size();
      work.clusters = cl_parent.size();
      work.edges = edges.size();
    endfunction

    // Largest cluster at the end of growth, a figure only
    local function void measure_clusters();
      foreach (cl_parent[l]) begin
        if (cl_parent[l] != l) continue;
        if (cl_size[l] > work.largest_cluster) work.largest_cluster = cl_size[l];
      end
    endfunction

    // One-line account of the window input and the model's answer
    function string describe();
      string s;
      s = $sformatf(
          "d=%0d basis=%0d L=%0d K=%0d bottom=%0d top=%0d first=%0d ws=%0d wt=%0d pd=%0d events:",
          d,
          basis,
          num_layers,
          commit_layers,
          open_bottom,
          open_top,
          first_layer,
          ws,
          wt,
          predecode
      );
      for (int t = 0; t < num_layers; t++)
      for (int y = 0; y <= d; y++)
      for (int x = 0; x < stab_cols(d); x++)
      if (events[t][frame_bit(y, x)]) s = {s, $sformatf(" (t%0d,y%0d,x%0d)", t, y, x)};
      s = {s, " erased:"};
      for (int t = 0; t < num_layers; t++)
      for (int r = 0; r < d; r++)
      for (int c = 0; c < d; c++)
      if (erased[t][frame_qubit_bit(basis, r, c)]) s = {s, $sformatf(" (t%0d,r%0d,c%0d)", t, r, c)};
      s = {s, " model edges:"};
      foreach (edges[i]) s = {s, " ", edge_str(edges[i])};
      if (lost != LostNone) s = {s, $sformatf(" lost %0d", lost)};
      return s;
    endfunction

    // Every cluster even or touching a boundary
    function bit settled();
      foreach (cl_parent[l]) if (cl_parent[l] == l && active(l)) return 1'b0;
      return 1'b1;
    endfunction
  endclass

  // First invariant of a window's listed edges; empty string when it holds
  function automatic string check_invariant(bsq_window w, model_edge_t list[$]);
    frame_bits_t ends[];
    ends = new[w.commit_layers + 1];
    foreach (ends[t]) ends[t] = '0;
    foreach (list[i]) begin
      model_edge_t e = list[i];
      int t = e.layer - w.first_layer;
      if (t < 0 || t >= w.commit_layers)
        return $sformatf("edge %s outside committed layers", edge_str(e));
      if (e.kind == EdgeSpace) begin
        if (e.row < 0 || e.row >= w.d || e.col < 0 || e.col >= w.d)
          return $sformatf("edge %s off the lattice", edge_str(e));
        for (int k = 0; k < 4; k++) begin
          int ci = e.row + k / 2;
          int cj = e.col + k % 2;
          int x = corner_stab_x(w.d, w.basis, ci, cj);
          if (x >= 0) ends[t][frame_bit(ci, x)] ^= 1'b1;
        end
      end else begin
        if (!stab_exists(w.d, e.row, e.col))
          return $sformatf("edge %s off the lattice", edge_str(e));
        if (e.kind == EdgeTimeBelow && !(t == 0 && w.open_bottom))
          return $sformatf("edge %s is no time boundary of the window", edge_str(e));
        if (e.kind == EdgeTimeAbove && !(t == w.num_layers - 1 && w.open_top))
          return $sformatf("edge %s is no time boundary of the window", edge_str(e));
        if (e.kind == EdgeTime && t + 1 >= w.num_layers)
          return $sformatf("edge %s leaves the window", edge_str(e));
        ends[t][frame_bit(e.row, e.col)] ^= 1'b1;
        if (e.kind == EdgeTime) ends[t+1][frame_bit(e.row, e.col)] ^= 1'b1;
      end
    end
    for (int t = 0; t < w.commit_layers; t++) begin
      if (ends[t] != (w.events[t] & frame_mask(w.d)))
        return $sformatf(
            "endpoints of layer %0d differ from its events: %h",
            w.first_layer + t,
            ends[t] ^ w.events[t]
        );
    end
    if (w.commit_layers < w.num_layers && ends[w.commit_layers] != w.carry_out)
      return $sformatf(
          "layer-K endpoints differ from the carry: %h", ends[w.commit_layers] ^ w.carry_out
      );
    return "";
  endfunction

  // Nibble stream decoder of one packet
  class bsq_unpacker;
    int expected;
    logic [63:0] words[$];
    bit too_short;
    bit too_long;
    local int count;
    local int nibbles_left;
    local logic [63:0] word;
    local bit done_on_beat;

    function void start(int num_words);
      expected = num_words;
      words.delete();
      too_short = 1'b0;
      too_long = 1'b0;
      count = -1;
      nibbles_left = 0;
      word = '0;
    endfunction

    // Returns 1 when the packet ends on this beat
    function bit beat(logic [63:0] data, bit last);
      done_on_beat = 1'b0;
      for (int n = 15; n >= 0; n--) begin
        logic [3:0] nib = data[4*n+:4];
        if (words.size() >= expected) break;
        if (count < 0) begin
          count = int'(nib);
          nibbles_left = 16 - count;
          word = '0;
        end else begin
          word = {word[59:0], nib};
          nibbles_left--;
          if (nibbles_left == 0) begin
            words.push_back(word);
            count = -1;
            if (words.size() == expected) done_on_beat = 1'b1;
          end
        end
      end
      if (last) begin
        if (words.size() < expected) too_short = 1'b1;
        return 1'b1;
      end
      if (done_on_beat) too_long = 1'b1;
      return 1'b0;
    endfunction
  endclass

  // Nibble stream encoder, for tests: each word with a random count nibble
  // no larger than its leading zero nibbles allow
  function automatic void pack_words(logic [63:0] words[$], int unsigned seed_salt,
                                     ref logic [63:0] beats[$]);
    logic [3:0] nibbles[$];
    foreach (words[i]) begin
      int lead = 0;
      int c;
      while (lead < 15 && words[i][63-4*lead-:4] == 4'h0) lead++;
      c = (seed_salt == 0) ? lead : int'($urandom_range(lead, 0));
      nibbles.push_back(4'(c));
      for (int n = 15 - c; n >= 0; n--) nibbles.push_back(words[i][4*n+:4]);
    end
    while (nibbles.size() % 16 != 0) nibbles.push_back(4'(seed_salt == 0 ? 0 : $urandom));
    for (int b = 0; b < nibbles.size() / 16; b++) begin
      logic [63:0] beat = '0;
      for (int n = 0; n < 16; n++) beat[63-4*n-:4] = nibbles[16*b+n];
      beats.push_back(beat);
    end
  endfunction

  // One window as scheduled by the block
  typedef struct {
    int          session;
    bit          basis;
    int          index;
    int          first_layer;
    int          layers;
    int          commit;
    bit          first_open;
    bit          open_top;
    bit          final_win;
    bit          session_basis;
    bit          malformed;
    bit          raw_observable;
    longint      ready_cycle;
    sess_cfg_t   cfg;
    frame_bits_t events[];
    data_bits_t  erased[];
  } window_desc_t;

  // One record as seen at the source port
  typedef struct {
    rec_type_e   rtype;
    bit          basis;
    bit          final_win;
    bit          session_basis;
    int          layers;
    int          commit;
    int          index;
    int          first_layer;
    int          seq;
    entry_t      entries[$];
    logic [63:0] frame_words[$];
    int          length;
    int          edges;
    bit          late;
    bit          obs_valid;
    bit          obs;
    bit          parity;
    int          reason;
    bit          lost;
    logic [63:0] status;
    int          beats;
  } record_t;

  // Result of checking one record
  typedef struct {
    string       errors[$];
    work_t       work;
    longint      ready_cycle;
    bit          known;
    bit          timing_lost;
    string       window;
    int          reason;
    bit          basis;
    int          index;
    // The record the model expects, late bit clear, unless the ports alone
    // decide part of it (predicted clear)
    logic [63:0] expected[$];
    int          frame_beats;
    bit          predicted;
  } check_t;

  typedef enum int {
    SessIdle,
    SessRounds,
    SessWaitReadout
  } sess_state_e;

  function automatic int event_words(int d);
    return (d + 1 + 7) / 8;
  endfunction

  function automatic sess_cfg_t reset_regs();
    sess_cfg_t c;
    c.distance = 5'd17;
    c.basis = 1'b0;
    c.commit_len = 6'd17;
    c.buffer_len = 6'd17;
    c.weight_space = 2'd2;
    c.weight_time = 2'd2;
    c.edge_list_en = 1'b1;
    return c;
  endfunction

  // Block-level model: sessions, window schedule, carry and expected records
  class bsq_model;
    bit           predecode;
    bit           erasure;
    int           cluster_cap;
    int           frontier_cap;
    int           fusion_depth;
    int           pair_cap;
    bit           allow_erasure_loss;
    bit           debug;

    // Search ring depth, as in bsq_window
    int           bfs_depth;

    // Session in progress
    sess_state_e  state;
    bit           refused;
    bit           tainted;
    int           session;
    sess_cfg_t    cfg;
    int           rounds;
    frame_bits_t  layer_events       [2] [$];
    data_bits_t   layer_erased       [$];
    bit           layer_tainted      [$];
    frame_bits_t  raw;
    int           next_start         [2];
    int           next_index         [2];
    int           sessions_opened;
    int           sessions_refused;
    int           malformed_packets;

    // Decode state per basis
    window_desc_t queue              [2] [$];
    frame_bits_t  carry              [2];
    bit           after_lost         [2];
    int           carry_session      [2];
    bit           obs_parity[int];
    bit           obs_invalid[int];

    function new();
      predecode = CfgDefault.predecode;
      erasure = CfgDefault.erasure;
      cluster_cap = int'(CfgDefault.cluster_cap);
      frontier_cap = int'(CfgDefault.frontier_depth);
      fusion_depth = int'(CfgDefault.fusion_depth);
      bfs_depth = int'(CfgDefault.bfs_depth);
      pair_cap = int'(CfgDefault.pair_cap);
      allow_erasure_loss = 1'b0;
      session = 0;
      reset();
    endfunction

    function void reset();
      state   = SessIdle;
      refused = 1'b0;
      tainted = 1'b0;
      for (int b = 0; b < 2; b++) begin
        queue[b].delete();
        carry[b] = '0;
        after_lost[b] = 1'b0;
        carry_session[b] = -1;
      end
      obs_parity.delete();
      obs_invalid.delete();
    endfunction

    function int pending();
      return queue[0].size() + queue[1].size();
    endfunction

    // Words the packet must hold, from its kind and the distance in force
    function int packet_words(logic [3:0] kind, sess_cfg_t regs);
      int d = (state == SessIdle) ? int'(regs.distance) : int'(cfg.distance);
      if (kind[TuserReadout]) return data_words(d);
      return 2 * event_words(d) + (kind[TuserErasure] ? data_words(d) : 0);
    endfunction

    function void open_session(sess_cfg_t regs);
      session++;
      cfg = regs;
      state = SessRounds;
      tainted = 1'b0;
      rounds = 0;
      raw = '0;
      refused = int'(regs.commit_len) + int'(regs.buffer_len) > int'(WindowSumMax);
      for (int b = 0; b < 2; b++) begin
        layer_events[b].delete();
        next_index[b] = 0;
      end
      layer_erased.delete();
      layer_tainted.delete();
      next_start[cfg.basis]  = 0;
      next_start[!cfg.basis] = 1;
      if (refused) sessions_refused++;
      else sessions_opened++;
    endfunction

    function void store_round(logic [63:0] words[$], bit erasure_words, bit bad, bit last_round,
                              longint cycle);
      int d = int'(cfg.distance);
      int ew = event_words(d);
      frame_bits_t ev[2];
      data_bits_t er = '0;
      for (int b = 0; b < 2; b++) begin
        logic [191:0] wide = '0;
        if (!bad) for (int k = 0; k < ew; k++) wide[64*k+:64] = words[b*ew+k];
        ev[b] = wide[FrameBits-1:0] & frame_mask(d);
      end
      if (!bad && erasure_words && erasure)
        for (int k = 0; k < data_words(d); k++) er[64*k+:64] = words[2*ew+k];
      er &= data_mask(d);
      if (rounds == 0) ev[!cfg.basis] = '0;
      raw ^= ev[cfg.basis];
      for (int b = 0; b < 2; b++) layer_events[b].push_back(ev[b]);
      layer_erased.push_back(er);
      layer_tainted.push_back(bad);
      rounds++;
      if (refused) return;

      // Regular windows end on this round unless it is the last one
      if (!last_round) begin
        for (int b = 0; b < 2; b++) begin
          int len = regular_len(b);
          if (next_start[b] + len - 1 == rounds - 1)
            schedule(b, next_start[b], len, regular_commit(b), 1'b0, cycle, 1'b0);
        end
      end else begin
        int ob = cfg.basis ? 0 : 1;
        schedule(ob, next_start[ob], rounds - next_start[ob], rounds - next_start[ob], 1'b1, cycle,
                 1'b0);
      end
    endfunction

    function int regular_commit(int b);
      int c = int'(cfg.commit_len);
      if (b != int'(cfg.basis) && next_index[b] == 0) return (c + 1) / 2;
      return c;
    endfunction

    function int regular_len(int b);
      return regular_commit(b) + int'(cfg.buffer_len);
    endfunction

    function void schedule(int b, int start, int len, int commit, bit final_win, longint cycle,
                           bit raw_obs);
      window_desc_t w;
      if (len < 0) len = 0;
      if (commit < 0) commit = 0;
      w.session = session;
      w.basis = b[0];
      w.index = next_index[b];
      w.first_layer = start;
      w.layers = len;
      w.commit = commit;
      w.session_basis = (b == int'(cfg.basis));
      w.first_open = !w.session_basis && w.index == 0;
      w.open_top = !final_win || !w.session_basis;
      w.final_win = final_win;
      w.raw_observable = raw_obs;
      w.ready_cycle = cycle;
      w.cfg = cfg;
      w.malformed = final_win && w.session_basis && tainted;
      w.events = new[len];
      w.erased = new[len];
      for (int t = 0; t < len; t++) begin
        int l = start + t;
        if (l < layer_events[b].size()) begin
          w.events[t] = layer_events[b][l];
          w.erased[t] = layer_erased[l];
          if (layer_tainted[l]) w.malformed = 1'b1;
        end else begin
          w.events[t] = '0;
          w.erased[t] = '0;
        end
      end
      queue[b].push_back(w);
      next_index[b]++;
      next_start[b] = start + commit;
    endfunction

    function void readout(logic [63:0] words[$], bit bad, longint cycle);
      int d = int'(cfg.distance);
      data_bits_t data = '0;
      int sb = int'(cfg.basis);
      if (!bad) for (int k = 0; k < data_words(d); k++) data[64*k+:64] = words[k];
      data &= data_mask(d);
      if (bad) tainted = 1'b1;
      if (debug)
        $display(
            "model readout session %0d: data %h raw %h closed layer %h",
            session,
            data[127:0],
            raw,
            raw ^ stab_parity(
                d, cfg.basis, data
            )
        );
      state = SessIdle;
      if (refused) return;
      layer_events[sb].push_back(raw ^ stab_parity(d, cfg.basis, data));
      layer_erased.push_back('0);
      layer_tainted.push_back(1'b0);
      schedule(sb, next_start[sb], rounds + 1 - next_start[sb], rounds + 1 - next_start[sb], 1'b1,
               cycle, logical_of_data(d, cfg.basis, data));
    endfunction

    // A whole packet has been accepted. regs are the session registers in
    // force when its first beat was accepted.
    function void packet(logic [3:0] kind, logic [63:0] words[$], bit bad_length, sess_cfg_t regs,
                         longint cycle);
      bit is_readout = kind[TuserReadout];
      bit start = kind[TuserSessionStart];
      bit last = kind[TuserLastRound];
      case (state)
        SessIdle: begin
          if (is_readout || !start) begin
            malformed_packets++;
            return;
          end
          // A session start of the wrong length still opens its session, with
          // a tainted all-zero round 0
          open_session(regs);
          if (bad_length && !refused) begin
            malformed_packets++;
            tainted = 1'b1;
          end
          store_round(words, kind[TuserErasure], bad_length, last, cycle);
          if (last) state = SessWaitReadout;
        end
        SessRounds: begin
          if (is_readout || start) begin
            malformed_packets++;
            tainted = 1'b1;
            return;
          end
          if (bad_length) begin
            malformed_packets++;
            tainted = 1'b1;
          end
          store_round(words, kind[TuserErasure], bad_length, last, cycle);
          if (last) state = SessWaitReadout;
        end
        default: begin
          if (!is_readout) begin
            malformed_packets++;
            tainted = 1'b1;
            return;
          end
          if (bad_length || kind[TuserErasure]) malformed_packets++;
          readout(words, bad_length || kind[TuserErasure], cycle);
        end
      endcase
    endfunction

    // Decode of the head window of a basis, with the carry state in force
    function bsq_window build(window_desc_t w);
      bsq_window win;
      bit bottom = w.first_open || after_lost[w.basis];
      win =
          new(int'(w.cfg.distance), w.basis, w.layers, w.commit, bottom, w.open_top, w.first_layer);
      win.ws = int'(w.cfg.weight_space);
      win.wt = int'(w.cfg.weight_time);
      win.predecode = predecode;
      win.cluster_cap = cluster_cap;
      win.frontier_cap = frontier_cap;
      win.fusion_depth = fusion_depth;
      win.bfs_depth = bfs_depth;
      win.pair_cap = pair_cap;
      for (int t = 0; t < w.layers; t++) begin
        win.events[t] = w.events[t];
        win.erased[t] = w.erased[t];
      end
      if (w.layers > 0 && !bottom) win.events[0] ^= carry[w.basis];
      return win;
    endfunction

    // Head window of a basis, decoded with the carry state in force
    function bsq_window resolve(bit basis, output window_desc_t w);
      bsq_window win;
      w = queue[basis].pop_front();
      if (carry_session[basis] != w.session) begin
        carry_session[basis] = w.session;
        carry[basis] = '0;
        after_lost[basis] = 1'b0;
      end
      win = build(w);
      if (w.malformed) win.lost = LostMalformed;
      else win.decode();
      win.work.basis   = int'(w.basis);
      win.work.index   = w.index;
      win.work.session = w.session;
      return win;
    endfunction

    // Outcome of a window: carry, bottom of the next window, observable
    function void settle(window_desc_t w, bsq_window win, bit lost, output bit obs_valid,
                         output bit obs);
      obs_valid = 1'b0;
      obs = 1'b0;
      if (lost) begin
        after_lost[w.basis] = 1'b1;
        carry[w.basis] = '0;
      end else begin
        after_lost[w.basis] = 1'b0;
        carry[w.basis] = win.carry_out;
      end
      if (!w.session_basis) return;
      if (!obs_parity.exists(w.session)) begin
        obs_parity[w.session]  = 1'b0;
        obs_invalid[w.session] = 1'b0;
      end
      if (lost) obs_invalid[w.session] = 1'b1;
      else obs_parity[w.session] ^= win.logical_parity;
      if (w.final_win) begin
        obs_valid = !obs_invalid[w.session];
        obs = w.raw_observable ^ obs_parity[w.session];
      end
    endfunction

    // Check one record against the head window of its basis
    function check_t check_record(logic [63:0] beats[$], int seq_expected, bit late_expected,
                                  bit late_known);
      check_t ck;
      record_t rec;
      window_desc_t w;
      bsq_window win;
      int dw;
      int edge_beats;
      bit exp_lost;
      lost_e exp_reason;
      bit obs_valid;
      bit obs;
      ck.known = 1'b0;
      ck.timing_lost = 1'b0;
      ck.ready_cycle = 0;
      ck.work = '{default: 0};
      ck.reason = 0;
      ck.basis = 1'b0;
      ck.index = -1;
      ck.frame_beats = 0;
      ck.predicted = 1'b0;
      if (beats.size() < 2) begin
        ck.errors.push_back($sformatf("record of %0d beat(s)", beats.size()));
        return ck;
      end

      // Header and status
      rec.rtype = rec_type_e'(beats[0][63:62]);
      rec.basis = beats[0][61];
      rec.final_win = beats[0][60];
      rec.session_basis = beats[0][59];
      rec.layers = int'(beats[0][58:53]);
      rec.commit = int'(beats[0][52:47]);
      rec.index = int'(beats[0][46:32]);
      rec.first_layer = int'(beats[0][31:16]);
      rec.seq = int'(beats[0][15:0]);
      rec.status = beats[$];
      rec.length = int'(rec.status[63:48]);
      rec.edges = int'(rec.status[47:32]);
      rec.late = rec.status[11];
      rec.obs_valid = rec.status[10];
      rec.obs = rec.status[9];
      rec.parity = rec.status[8];
      rec.reason = int'(rec.status[7:4]);
      rec.lost = rec.status[0];
      rec.beats = beats.size();
      ck.basis = rec.basis;
      ck.index = rec.index;
      ck.reason = rec.reason;

      if (rec.seq != (seq_expected & 32'hffff))
        ck.errors.push_back($sformatf("sequence %0d, expected %0d", rec.seq, seq_expected & 32'hffff
                            ));
      if (rec.length != rec.beats)
        ck.errors.push_back($sformatf(
                            "length field %0d, record has %0d beats", rec.length, rec.beats));
      if (rec.status[31:12] != '0 || rec.status[3:1] != '0)
        ck.errors.push_back($sformatf("status zero bits set: %h", rec.status));
      if (rec.rtype > RecLost) ck.errors.push_back($sformatf("header type %0d", rec.rtype));
      if (late_known && rec.late != late_expected)
        ck.errors.push_back($sformatf("late bit %0d, expected %0d", rec.late, late_expected));
      if (queue[rec.basis].size() == 0) begin
        ck.errors.push_back(
            $sformatf("record of basis %0d index %0d with no window pending", rec.basis, rec.index
            ));
        return ck;
      end

      win = resolve(rec.basis, w);
      ck.window = win.describe();
      ck.known = 1'b1;
      ck.ready_cycle = w.ready_cycle;
      ck.work = win.work;
      dw = data_words(int'(w.cfg.distance));
      exp_lost = win.lost != LostNone;
      exp_reason = win.lost;

      // Header fields common to both record types
      if (rec.basis != w.basis || rec.final_win != w.final_win ||
          rec.session_basis != w.session_basis || rec.layers != w.layers ||
          rec.commit != w.commit || rec.index != (w.index & 32'h7fff) ||
          rec.first_layer != (w.first_layer & 32'hffff))
        ck.errors.push_back($sformatf(
                            "header basis %0d final %0d sb %0d layers %0d commit %0d index %0d first %0d, expected %0d %0d %0d %0d %0d %0d %0d",
                            rec.basis,
                            rec.final_win,
                            rec.session_basis,
                            rec.layers,
                            rec.commit,
                            rec.index,
                            rec.first_layer,
                            w.basis,
                            w.final_win,
                            w.session_basis,
                            w.layers,
                            w.commit,
                            w.index,
                            w.first_layer
                            ));

      // Lost windows the model cannot foresee. The ring guard can also cut a
      // record short after its header, which then keeps type 0.
      if (rec.lost && (rec.rtype == RecLost || rec.reason == int'(LostRingGuard)) &&
          (rec.reason == int'(LostRingGuard) || rec.reason == int'(LostQueue) ||
           (rec.reason == int'(LostErasure) && allow_erasure_loss))) begin
        ck.timing_lost = 1'b1;
        exp_lost = 1'b1;
        exp_reason = lost_e'(rec.reason);
      end
      settle(w, win, exp_lost, obs_valid, obs);

      // Expected record. A timing loss comes from the ports, and the
      // observable bit of a session-basis final without a valid observable
      // is left open.
      ck.frame_beats = exp_lost ? 0 : dw;
      ck.predicted   = !ck.timing_lost && !(w.session_basis && w.final_win && !obs_valid);
      make_record(w, win, exp_lost ? exp_reason : LostNone, obs_valid, obs, seq_expected, 1'b0,
                  ck.expected);

      if (exp_lost) begin
        if (!rec.lost || rec.reason != int'(exp_reason) ||
            (rec.rtype != RecLost && exp_reason != LostRingGuard))
          ck.errors.push_back($sformatf(
                              "type %0d lost %0d reason %0d, expected a lost record of reason %0d",
                              rec.rtype,
                              rec.lost,
                              rec.reason,
                              exp_reason
                              ));
        if (rec.rtype == RecLost && rec.beats != 2)
          ck.errors.push_back($sformatf("lost record of %0d beats", rec.beats));
        if (rec.rtype == RecWindow && rec.beats > 2) cut_short(w, win, beats, ck.errors);
        if (rec.edges != 0 || rec.parity || rec.obs_valid || (!w.final_win && rec.obs))
          ck.errors.push_back($sformatf("lost record status %h", rec.status));
        win.free_state();
        return ck;
      end

      // Decoded window
      if (rec.rtype != RecWindow || rec.lost || rec.reason != 0) begin
        ck.errors.push_back($sformatf(
                            "type %0d lost %0d reason %0d, expected a window record",
                            rec.rtype,
                            rec.lost,
                            rec.reason
                            ));
        win.free_state();
        return ck;
      end
      if (rec.parity != win.logical_parity)
        ck.errors.push_back($sformatf(
                            "logical parity %0d, expected %0d", rec.parity, win.logical_parity));
      if (rec.obs_valid != obs_valid || (obs_valid && rec.obs != obs) || (!w.final_win && rec.obs))
        ck.errors.push_back($sformatf(
                            "observable valid %0d value %0d, expected %0d %0d",
                            rec.obs_valid,
                            rec.obs,
                            obs_valid,
                            obs
                            ));

      edge_beats = rec.beats - 2 - dw;
      if (edge_beats < 0) begin
        ck.errors.push_back($sformatf("record of %0d beats is too short for the frame", rec.beats));
        win.free_state();
        return ck;
      end
      if (!w.cfg.edge_list_en) begin
        if (edge_beats != 0 || rec.edges != 0)
          ck.errors.push_back(
              $sformatf(
              "%0d edge beats and edge count %0d with the edge list off", edge_beats, rec.edges));
      end else begin
        int valid = 0;
        for (int b = 0; b < edge_beats; b++) begin
          if (beats[1+b][63]) ck.errors.push_back($sformatf("edge beat %0d has bit 63 set", b));
          for (int k = 0; k < EntriesPerBeat; k++) begin
            entry_t e = beat_entry(beats[1+b], k);
            if (e[20]) begin
              if (e[1:0] != 0)
                ck.errors.push_back($sformatf("edge entry %h has its zero bits set", e));
              rec.entries.push_back(e);
              valid++;
            end else begin
              if (b != edge_beats - 1)
                ck.errors.push_back($sformatf("empty edge entry in edge beat %0d", b));
              if (e != '0) ck.errors.push_back($sformatf("empty edge entry %h is not zero", e));
            end
          end
          // Empty entries only close the last beat
          if (b == edge_beats - 1 && beat_entry(beats[1+b], 0) == '0)
            ck.errors.push_back("last edge beat holds no edge");
          for (int k = 1; k < EntriesPerBeat; k++)
          if (beat_entry(beats[1+b], k) [20] && !beat_entry(beats[1+b], k - 1) [20])
            ck.errors.push_back($sformatf("edge entry after an empty one in edge beat %0d", b));
        end
        if (rec.edges != valid)
          ck.errors.push_back($sformatf("edge count %0d, %0d entries listed", rec.edges, valid));
        if (valid != win.edges.size())
          ck.errors.push_back($sformatf("%0d edges listed, expected %0d", valid, win.edges.size()));
        if (edge_beats != entry_beats(win.edges.size()))
          ck.errors.push_back($sformatf(
                              "%0d edge beats for %0d model edges", edge_beats, win.edges.size()));
        compare_edges(win, rec.entries, ck.errors);
      end
      for (int k = 0; k < dw; k++) begin
        logic [63:0] got = beats[1+edge_beats+k];
        logic [63:0] want = win.frame[64*k+:64];
        if (got != want)
          ck.errors.push_back($sformatf("frame word %0d %h, expected %h", k, got, want));
      end
      win.free_state();
      return ck;
    endfunction

    // Record beats of a resolved window, as the block must send them
    function void make_record(window_desc_t w, bsq_window win, lost_e reason, bit obs_valid,
                              bit obs, int seq, bit late, ref logic [63:0] beats[$]);
      logic [63:0] header = '0;
      logic [63:0] status = '0;
      bit lost = reason != LostNone;
      beats.delete();
      header[63:62] = lost ? RecLost : RecWindow;
      header[61] = w.basis;
      header[60] = w.final_win;
      header[59] = w.session_basis;
      header[58:53] = 6'(w.layers);
      header[52:47] = 6'(w.commit);
      header[46:32] = 15'(w.index);
      header[31:16] = 16'(w.first_layer);
      header[15:0] = 16'(seq);
      beats.push_back(header);
      status[11] = late;
      if (lost) begin
        status[7:4] = reason;
        status[0]   = 1'b1;
      end else begin
        if (w.cfg.edge_list_en) begin
          entry_t entries[$];
          foreach (win.edges[i]) entries.push_back(edge_entry(win.edges[i], w.first_layer));
          pack_entries(entries, beats);
          status[47:32] = 16'(win.edges.size());
        end
        for (int k = 0; k < data_words(int'(w.cfg.distance)); k++)
        beats.push_back(win.frame[64*k+:64]);
        status[10] = obs_valid;
        status[9]  = obs_valid & obs;
        status[8]  = win.logical_parity;
      end
      status[63:48] = 16'(beats.size() + 1);
      beats.push_back(status);
    endfunction

    // Listed edges against the model as multisets, no edge twice, and the
    // first invariant
    function void compare_edges(bsq_window win, entry_t entries[$], ref string errors[$]);
      int listed_count[entry_t];
      int model_count[entry_t];
      model_edge_t listed[$];
      string inv;
      foreach (entries[i]) begin
        entry_t key = {entries[i][20:2], 2'b00};
        listed_count[key] = listed_count.exists(key) ? listed_count[key] + 1 : 1;
        listed.push_back(entry_edge(entries[i], win.first_layer));
      end
      foreach (win.edges[i]) begin
        entry_t key = edge_entry(win.edges[i], win.first_layer);
        model_count[key] = model_count.exists(key) ? model_count[key] + 1 : 1;
      end
      foreach (listed_count[key]) begin
        if (listed_count[key] > 1)
          errors.push_back($sformatf(
                           "edge %s listed %0d times",
                           edge_str(
                               entry_edge(key, win.first_layer)
                           ),
                           listed_count[key]
                           ));
        if (!model_count.exists(key))
          errors.push_back(
              $sformatf(
              "edge %s is not in the model's set", edge_str(entry_edge(key, win.first_layer))));
        else if (model_count[key] != listed_count[key] && listed_count[key] == 1)
          errors.push_back($sformatf(
                           "edge %s listed once, the model has it %0d times",
                           edge_str(
                               entry_edge(key, win.first_layer)
                           ),
                           model_count[key]
                           ));
      end
      foreach (model_count[key])
      if (!listed_count.exists(key))
        errors.push_back($sformatf(
                         "model edge %s is missing", edge_str(entry_edge(key, win.first_layer))));
      inv = check_invariant(win, listed);
      if (inv != "") errors.push_back({"first invariant: ", inv});
    endfunction

    // A record the ring guard cut short after its header: edge beats only,
    // each entry an edge of the model's set, no frame word
    function void cut_short(window_desc_t w, bsq_window win, logic [63:0] beats[$],
                            ref string errors[$]);
      int seen[entry_t];
      int model_count[entry_t];
      int body = beats.size() - 2;
      if (!w.cfg.edge_list_en) begin
        errors.push_back($sformatf(
                         "cut-short record of %0d beats with the edge list off", beats.size()));
        return;
      end
      if (win.lost != LostNone) begin
        errors.push_back($sformatf(
                         "cut-short record of %0d beats for a window the model loses (reason %0d)",
                         beats.size(),
                         win.lost
                         ));
        return;
      end
      if (body > entry_beats(win.edges.size()))
        errors.push_back($sformatf(
                         "cut-short record of %0d beats, more than the %0d edge beats of the window",
                         beats.size(),
                         entry_beats(
                             win.edges.size()
                         )
                         ));
      foreach (win.edges[i]) model_count[edge_entry(win.edges[i], w.first_layer)] = 1;
      for (int b = 1; b <= body; b++) begin
        if (beats[b][63])
          errors.push_back($sformatf("cut-short record beat %0d has bit 63 set", b));
        for (int k = 0; k < EntriesPerBeat; k++) begin
          entry_t e = beat_entry(beats[b], k);
          if (!e[20]) begin
            if (e != '0)
              errors.push_back($sformatf("cut-short record: empty entry %h is not zero", e));
            continue;
          end
          if (!model_count.exists(e))
            errors.push_back($sformatf("cut-short record: entry %h is no edge of the model's set", e
                             ));
          if (seen.exists(e)) errors.push_back($sformatf("cut-short record: edge %h twice", e));
          seen[e] = 1;
        end
      end
    endfunction
  endclass

endpackage
