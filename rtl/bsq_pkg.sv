// Boneset-QEC shared parameters, widths and inter-unit structs
package bsq_pkg;

  // Build options
`ifdef BSQ_NO_PREDECODE
  localparam bit BuildPredecode = 1'b0;
`else
  localparam bit BuildPredecode = 1'b1;
`endif
`ifdef BSQ_NO_ERASURE
  localparam bit BuildErasure = 1'b0;
`else
  localparam bit BuildErasure = 1'b1;
`endif
`ifdef BSQ_NO_STATS
  localparam bit BuildStats = 1'b0;
`else
  localparam bit BuildStats = 1'b1;
`endif

  // Lattice geometry
  localparam int unsigned DistMax = 17;
  localparam int unsigned RowsMax = DistMax + 1;
  localparam int unsigned ColsMax = (DistMax - 1) / 2;
  localparam int unsigned RowStride = 8;
  localparam int unsigned FrameBits = RowsMax * RowStride;
  localparam int unsigned FrameWords = (FrameBits + 63) / 64;
  localparam int unsigned DataStride = 32;
  localparam int unsigned DataRowsMax = DistMax;
  localparam int unsigned DataWordsMax = (DistMax + 1) / 2;
  localparam int unsigned DataBits = DataWordsMax * 64;
  localparam int unsigned RowPairs = RowsMax / 2;
  localparam int unsigned PairVerts = 2 * RowStride;

  // Windows and ring
  localparam int unsigned WindowLayersMax = 35;
  localparam int unsigned CommitMax = 32;
  localparam int unsigned BufferMax = 32;
  localparam int unsigned WindowSumMax = 34;
  localparam int unsigned RingSlots = 39;

  // Erasure ring: one packed 289-bit data-qubit bitmap per round, deeper than
  // the event ring because growth and peeling read it until the window retires
  localparam int unsigned ErsDepth = 42;
  localparam int unsigned ErsSlotW = 6;
  localparam int unsigned ErsWordW = 4;
  localparam int unsigned LatencyBoundReset = 1200;

  // Widths
  localparam int unsigned DistW = 5;
  localparam int unsigned XW = 3;
  localparam int unsigned YW = 5;
  localparam int unsigned LayerW = 6;
  localparam int unsigned RoundW = 16;
  localparam int unsigned SlotW = 6;
  localparam int unsigned WinLenW = 6;
  localparam int unsigned WinIdxW = 16;
  localparam int unsigned SeqW = 16;
  localparam int unsigned LabelWMax = 9;
  localparam int unsigned WeightW = 2;
  localparam int unsigned GrowW = 2;
  localparam int unsigned TuserW = 4;
  localparam int unsigned ApbAddrW = 8;
  localparam int unsigned TimeW = 20;
  localparam int unsigned EdgeEntryW = 32;

  // Build configuration
  typedef struct packed {
    logic        predecode;
    logic        erasure;
    logic        stats;
    logic [3:0]  label_w;
    logic [9:0]  cluster_cap;
    logic [10:0] frontier_depth;
    logic [7:0]  erasure_entries;
  } cfg_t;

  localparam cfg_t CfgDefault = '{
      predecode: BuildPredecode,
      erasure: BuildErasure,
      stats: BuildStats,
      label_w: BuildPredecode ? 4'd8 : 4'd9,
      cluster_cap: BuildPredecode ? 10'd248 : 10'd496,
      frontier_depth: BuildPredecode ? 11'd512 : 11'd1024,
      erasure_entries: 8'd64
  };

  typedef logic [LabelWMax-1:0] label_t;

  // The helpers below take whole configuration structs and coordinates and
  // use only some of their bits.
  /* verilator lint_off UNUSEDSIGNAL */

  // Reserved label codes sit at the top of the label space: eight of them,
  // BFS parent marks for slots 0 to 5, the BFS root mark, then untouched.
  function automatic label_t label_mark(cfg_t cfg, int unsigned code);
    return label_t'((1 << cfg.label_w) - 8 + code);
  endfunction
  localparam int unsigned MarkRoot = 6;
  localparam int unsigned MarkUntouched = 7;

  // Vertex plane word: label, growth count, pending, erasure flag
  function automatic int unsigned vertex_bits(cfg_t cfg);
    return int'(cfg.label_w) + GrowW + 2;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Ingress packet kind bits (TUSER of the first beat)
  localparam int unsigned TuserReadout = 0;
  localparam int unsigned TuserSessionStart = 1;
  localparam int unsigned TuserLastRound = 2;
  localparam int unsigned TuserErasure = 3;

  // Neighbor slots, in the specification's order
  typedef enum logic [2:0] {
    SlotUpLeft    = 3'd0,
    SlotUpRight   = 3'd1,
    SlotDownLeft  = 3'd2,
    SlotDownRight = 3'd3,
    SlotBelow     = 3'd4,
    SlotAbove     = 3'd5
  } slot_e;

  // Partner direction of the second defect of a predecoded pair
  typedef enum logic [1:0] {
    PairNone    = 2'd0,
    PairUpLeft  = 2'd1,
    PairUpRight = 2'd2,
    PairBelow   = 2'd3
  } pair_e;

  // Window-lost reasons (status word)
  typedef enum logic [3:0] {
    LostNone      = 4'd0,
    LostMalformed = 4'd1,
    LostClusters  = 4'd2,
    LostFrontier  = 4'd3,
    LostErasure   = 4'd4,
    LostRingGuard = 4'd5,
    LostQueue     = 4'd6
  } lost_e;

  // Record types (header)
  typedef enum logic [1:0] {
    RecWindow = 2'd0,
    RecLost   = 2'd1
  } rec_type_e;

  // Committed edge kinds (edge list)
  typedef enum logic [1:0] {
    EdgeSpace     = 2'd0,
    EdgeTime      = 2'd1,
    EdgeTimeBelow = 2'd2,
    EdgeTimeAbove = 2'd3
  } edge_kind_e;

  // Session values latched at session start
  typedef struct packed {
    logic [DistW-1:0]   distance;
    logic               basis;
    logic [WinLenW-1:0] commit_len;
    logic [WinLenW-1:0] buffer_len;
    logic [WeightW-1:0] weight_space;
    logic [WeightW-1:0] weight_time;
    logic               edge_list_en;
  } sess_cfg_t;

  // Ingress to window store: one decoded event word
  typedef struct packed {
    logic             basis;
    logic [1:0]       index;
    logic [SlotW-1:0] slot;
    logic [63:0]      data;
  } ev_word_t;

  // Ingress to window controller: one round (or the closed final layer) is stored
  typedef struct packed {
    logic [RoundW-1:0]   round;
    logic [SlotW-1:0]    slot;
    logic                readout;
    logic                session_start;
    logic                last_round;
    logic                tainted;
    logic                session_tainted;
    logic                erasure_lost;
    logic                raw_observable;
    logic [TimeW-1:0]    arrival;
    logic [ErsSlotW-1:0] ers_slot;
    logic                erasure;
    sess_cfg_t           cfg;
  } round_evt_t;

  // Ingress to window controller and store: a round is about to be written
  // (ring guard check), and erasure says whether erasure words follow
  typedef struct packed {
    logic [RoundW-1:0]   round;
    logic [SlotW-1:0]    slot;
    logic [ErsSlotW-1:0] ers_slot;
    logic                erasure;
  } round_begin_t;

  // Ingress to window store: one erasure word of a round, physical data rows
  // 2*index and 2*index+1 at stride DataStride
  typedef struct packed {
    logic [ErsSlotW-1:0] slot;
    logic [ErsWordW-1:0] index;
    logic [63:0]         data;
  } ers_word_t;

  // Ingress to erasure list: one erased data qubit of one round
  typedef struct packed {
    logic [RoundW-1:0] round;
    logic [YW-1:0]     row;
    logic [YW-1:0]     col;
  } ers_entry_t;

  // Erasure list point query (frame qubit of the given basis) and its answer
  typedef struct packed {
    logic [RoundW-1:0] round;
    logic              basis;
    logic [YW-1:0]     row;
    logic [YW-1:0]     col;
  } ers_query_t;

  typedef struct packed {
    logic hit;
  } ers_answer_t;

  // Window descriptor: travels with a window from the controller to every unit
  typedef struct packed {
    logic                basis;
    logic [WinIdxW-1:0]  index;
    logic [RoundW-1:0]   first_round;
    logic [RoundW-1:0]   first_layer;
    logic [SlotW-1:0]    first_slot;
    logic [ErsSlotW-1:0] first_ers_slot;
    logic [WinLenW-1:0]  num_layers;
    logic [WinLenW-1:0]  commit_layers;
    logic                open_bottom;
    logic                open_top;
    logic                final_win;
    logic                session_final;
    logic                obs_invalid;
    logic                raw_observable;
    lost_e               lost;
    logic [TimeW-1:0]    ready_time;
    sess_cfg_t           cfg;
  } win_desc_t;

  // Window store to predecoder: one window layer
  typedef struct packed {
    logic [LayerW-1:0]    t;
    logic                 last;
    logic [FrameBits-1:0] events;
    logic [FrameBits-1:0] erased;
  } layer_t;

  // Predecoder to defect extractor: the layer with pair marks, the partner
  // direction on the later defect of a pair and pair_first on the earlier
  typedef struct packed {
    logic [LayerW-1:0]      t;
    logic                   last;
    logic [FrameBits-1:0]   events;
    logic [FrameBits-1:0]   erased;
    logic [FrameBits*2-1:0] pair;
    logic [FrameBits-1:0]   pair_first;
  } pd_layer_t;

  // Defect extractor to growth engine: one vertex to load, in (t, y, x) order
  typedef struct packed {
    logic [LayerW-1:0] t;
    logic [YW-1:0]     y;
    logic [XW-1:0]     x;
    logic              defect;
    logic              erased;
    pair_e             pair;
    logic              pair_first;
    logic              last;
  } load_item_t;
  // A load item with neither defect nor erased set is the bare end marker of
  // a window whose last vertex needs no load. pair_first marks the earlier
  // defect of a predecoded pair, whose partner follows with pair set.

  // Vertex plane organization: six banks by (layer mod 3, row-pair parity),
  // one word per row pair holding rows 2p and 2p+1, eight vertices each.
  // Layers are given as quotient and residue by 3, so no divide is needed.
  localparam int unsigned VpBanks = 6;
  localparam int unsigned VpDepth = 64;
  localparam int unsigned VpAddrW = 6;
  localparam int unsigned PairsPerBank = (RowPairs + 1) / 2;

  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [2:0] vp_bank(logic [1:0] t_res, logic [3:0] pair);
    return {t_res, 1'b0} + {2'b00, pair[0]};
  endfunction

  function automatic logic [VpAddrW-1:0] vp_addr(logic [3:0] t_quo, logic [3:0] pair);
    return VpAddrW'(t_quo * PairsPerBank + pair[3:1]);
  endfunction

  function automatic logic [3:0] vp_lane(logic [YW-1:0] y, logic [XW-1:0] x);
    return {y[0], x};
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Frontier list entry: four to a 64-bit word
  localparam int unsigned FrontierEntryW = 16;

  // One neighbor slot of a vertex in the growth engine: the other end lies in
  // one of four plane words (own pair, other pair, layer below, layer above)
  typedef struct packed {
    logic              exists;
    logic              boundary;
    logic              space;
    logic [1:0]        word;
    logic [3:0]        lane;
    logic [LayerW-1:0] t;
    logic [YW-1:0]     row;
    logic [YW-1:0]     col;
  } slot_info_t;

  // Vertex coordinate inside a window
  typedef struct packed {
    logic [LayerW-1:0] t;
    logic [YW-1:0]     y;
    logic [XW-1:0]     x;
  } vtx_t;

  // Cluster root attributes. A cluster can hold every vertex of a window.
  localparam int unsigned ClusterSizeW = 13;

  typedef struct packed {
    logic [ClusterSizeW-1:0] size;
    logic       parity;
    logic       boundary;
    logic       commit;
    vtx_t       seed;
  } uf_attr_t;

  // Cluster table find port
  typedef struct packed {
    label_t     label;
    logic [3:0] tag;
  } uf_find_req_t;

  typedef struct packed {
    label_t     label;
    label_t     root;
    uf_attr_t   attr;
    logic [3:0] tag;
  } uf_find_rsp_t;

  // Growth engine to peeler: decode result of one window
  typedef struct packed {
    win_desc_t  desc;
    logic [9:0] clusters;
    lost_e      lost;
  } grown_t;

  // Peeler to frame accumulator: one committed edge, or (done set) the end of
  // the window, which carries no edge and has every other field but lost zero. Space edges name their frame qubit in
  // row and col; time edges name the vertex (row = y, col = x) of their lower
  // layer, or of the window layer for the two time-boundary kinds.
  typedef struct packed {
    edge_kind_e        kind;
    logic [RoundW-1:0] layer;
    logic [YW-1:0]     row;
    logic [YW-1:0]     col;
    logic              left_boundary;
    logic              carry;
    logic              done;
    lost_e             lost;
  } edge_t;

  // Frame accumulator to window controller and registers: a record has left
  typedef struct packed {
    logic               basis;
    logic [WinIdxW-1:0] index;
    logic               engine;
    logic               lost;
    logic               late;
    logic [15:0]        latency;
  } retire_t;

  // Cluster table ports of the growth engine
  typedef struct packed {
    label_t label_a;
    label_t label_b;
  } uf_merge_req_t;

  typedef struct packed {
    label_t   root;
    label_t   absorbed;
    logic     joined;
    uf_attr_t attr;
  } uf_merge_rsp_t;

  typedef struct packed {
    uf_attr_t attr;
  } uf_alloc_req_t;

  typedef struct packed {
    label_t label;
    logic   full;
  } uf_alloc_rsp_t;

  typedef struct packed {
    label_t label;
    logic   add_size;
    logic   flip_parity;
    logic   set_boundary;
    logic   set_commit;
  } uf_update_t;

  // Statistics and fault events to the register block
  typedef struct packed {
    logic fault_malformed;
    logic fault_refused;
    logic fault_clusters;
    logic fault_frontier;
    logic fault_erasure;
    logic fault_ring_guard;
    logic fault_late;
    logic window_done;
    logic window_lost;
    logic defect;
    logic pair;
    logic growth_step;
    logic engine_busy;
    logic ingress_stall;
  } event_t;

endpackage
