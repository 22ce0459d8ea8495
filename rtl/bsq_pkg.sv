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
  localparam int unsigned EdgeEntryW = 21;

  // Build configuration
  typedef struct packed {
    logic        predecode;
    logic        erasure;
    logic        stats;
    logic [3:0]  label_w;
    logic [9:0]  cluster_cap;
    logic [10:0] frontier_depth;
    logic [7:0]  erasure_entries;
    logic [8:0]  fusion_depth;
    logic [9:0]  bfs_depth;
    logic [9:0]  pair_cap;
  } cfg_t;

  localparam cfg_t CfgDefault = '{
      predecode: BuildPredecode,
      erasure: BuildErasure,
      stats: BuildStats,
      label_w: BuildPredecode ? 4'd8 : 4'd9,
      cluster_cap: BuildPredecode ? 10'd248 : 10'd496,
      frontier_depth: BuildPredecode ? 11'd384 : 11'd1024,
      erasure_entries: 8'd64,
      fusion_depth: BuildPredecode ? 9'd192 : 9'd320,
      bfs_depth: BuildPredecode ? 10'd256 : 10'd512,
      pair_cap: BuildPredecode ? 10'd256 : 10'd0
  };

  typedef logic [LabelWMax-1:0] label_t;

  // The helpers below take whole configuration structs and coordinates and
  // use only some of their bits.
  /* verilator lint_off UNUSEDSIGNAL */

  // Reserved label codes sit at the top of the label space: eight of them,
  // an unclaimed pair whose partner lies in slot 0 to 5, the BFS visit mark,
  // then untouched.
  function automatic label_t label_mark(cfg_t cfg, int unsigned code);
    return label_t'((1 << cfg.label_w) - 8 + code);
  endfunction
  localparam int unsigned MarkVisited = 6;
  localparam int unsigned MarkUntouched = 7;

  // Bits of one vertex in the plane word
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

  typedef struct packed {logic hit;} ers_answer_t;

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

  // Vertex coordinate inside a window
  typedef struct packed {
    logic [LayerW-1:0] t;
    logic [YW-1:0]     y;
    logic [XW-1:0]     x;
  } vtx_t;

  // Vertex reached through a neighbor slot
  function automatic vtx_t slot_vtx(vtx_t v, logic [2:0] s, logic basis);
    vtx_t n;
    logic rho;
    n   = v;
    rho = v.y[0] ^ basis;
    unique case (s)
      3'd0, 3'd1: n.y = v.y - YW'(1);
      3'd2, 3'd3: n.y = v.y + YW'(1);
      default: ;
    endcase
    if (s < 3'd4) begin
      if (rho) n.x = s[0] ? v.x : v.x - XW'(1);
      else n.x = s[0] ? v.x + XW'(1) : v.x;
    end
    if (s == 3'd4) n.t = v.t - LayerW'(1);
    if (s == 3'd5) n.t = v.t + LayerW'(1);
    return n;
  endfunction

  // Extractor to growth engine: one vertex of the window in (t, y, x) order
  // that is a defect or touches an erased edge. An item with neither defect
  // nor erased set is a bare marker that only ends its layer or the window.
  typedef struct packed {
    vtx_t       vtx;
    logic       defect;
    logic       erased;
    logic [3:0] erased_slots;
    logic       layer_end;
    logic       last;
  } load_item_t;

  // Window store to defect extractor: one word of a window layer. The store
  // applies the seam carry itself, so carry is never set. A row word holds
  // data rows y and y-1 of the layer's round in the frame of the window's
  // basis (bits 0 to 16 and 32 to 48), and erasure says the layer's round
  // has such rows.
  typedef struct packed {
    logic        carry;
    logic        row;
    logic        erasure;
    logic [63:0] data;
  } store_word_t;

  // Predecoder decision on one candidate, in candidate order
  typedef enum logic [1:0] {
    PairNone   = 2'd0,
    PairFirst  = 2'd1,
    PairSecond = 2'd2
  } pair_e;

  typedef struct packed {
    load_item_t item;
    pair_e      pair;
    slot_e      partner;
  } pd_item_t;

  // Vertex plane organization: six banks by (layer mod 3, row-pair parity),
  // one word per row pair holding rows 2p and 2p+1, eight vertices each.
  // Layers are given as quotient and residue by 3, so no divide is needed.
  localparam int unsigned VpBanks = 6;
  localparam int unsigned VpDepth = 64;
  localparam int unsigned VpAddrW = 6;

  // Fields of one vertex
  typedef struct packed {
    label_t           label;
    logic [GrowW-1:0] grow;
    logic             defect;
    logic             erased;
  } vp_field_t;

  typedef struct packed {
    logic label;
    logic grow;
    logic defect;
    logic erased;
  } vp_field_en_t;

  // Neighborhood read port: one center a cycle, answered VpNbrLatency cycles
  // later with the center's fields and its six slots in slot order
  localparam int unsigned VpNbrLatency = 3;
  localparam int unsigned VpTagW = 4;

  typedef struct packed {
    vtx_t              vtx;
    logic [VpTagW-1:0] tag;
  } vp_nbr_req_t;

  typedef enum logic [1:0] {
    SlotAbsent   = 2'd0,
    SlotVertex   = 2'd1,
    SlotBoundary = 2'd2
  } slot_kind_e;

  typedef struct packed {
    slot_kind_e kind;
    logic       left;
    vp_field_t  field;
  } vp_slot_t;

  typedef struct packed {
    vtx_t              vtx;
    logic [VpTagW-1:0] tag;
    vp_field_t         center;
    vp_slot_t [5:0]    slot;
  } vp_nbr_rsp_t;

  // Field write: the enabled fields of the center, and the label field of
  // each enabled neighbor slot, all from one value
  typedef struct packed {
    vtx_t         vtx;
    vp_field_en_t center_en;
    logic [5:0]   slot_label_en;
    vp_field_t    value;
  } vp_wr_t;

  // Window geometry the plane needs for slot kinds, and the weights the
  // predecoder needs to pick the lighter edge
  typedef struct packed {
    logic [DistW-1:0]   distance;
    logic               basis;
    logic [WinLenW-1:0] num_layers;
    logic               open_bottom;
    logic               open_top;
    logic [WeightW-1:0] weight_space;
    logic [WeightW-1:0] weight_time;
  } vp_geom_t;

  // Label table and pair list in the spare words of the plane
  localparam int unsigned AuxIndexW = 9;
  localparam int unsigned AuxDataW = 16;
  localparam int unsigned VpAuxLatency = 2;

  typedef struct packed {
    logic                 write;
    logic                 pair_list;
    logic [AuxIndexW-1:0] index;
    logic [AuxDataW-1:0]  data;
  } vp_aux_req_t;

  // Frontier and BFS list: two 1R1W banks of 64-bit words with a bit mask
  localparam int unsigned ListBanks = 2;
  localparam int unsigned ListWordW = 64;

  function automatic int unsigned list_bank_depth(cfg_t cfg);
    return cfg.predecode ? 64 : 256;
  endfunction

  // Engine phase, for the testbench's per-window cycle counts
  typedef enum logic [2:0] {
    PhaseIdle    = 3'd0,
    PhaseLoad    = 3'd1,
    PhaseLabel   = 3'd2,
    PhaseGrow    = 3'd3,
    PhaseFusion  = 3'd4,
    PhaseBfs     = 3'd5,
    PhaseReverse = 3'd6,
    PhaseTail    = 3'd7
  } engine_phase_e;

  // Frame accumulator to window store: seam carry, one frame word at a time
  typedef struct packed {
    logic        basis;
    logic [1:0]  index;
    logic [63:0] data;
  } carry_word_t;

  // Cluster root attributes. A cluster can hold every vertex of a window.
  localparam int unsigned ClusterSizeW = 13;

  typedef struct packed {
    logic [ClusterSizeW-1:0] size;
    logic                    parity;
    logic                    boundary;
    logic                    commit;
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
    logic [9:0] labels;
    logic [9:0] pairs;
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

  typedef struct packed {uf_attr_t attr;} uf_alloc_req_t;

  typedef struct packed {
    label_t label;
    logic   full;
  } uf_alloc_rsp_t;

  typedef struct packed {
    label_t     label;
    logic [1:0] add_size;
    logic       flip_parity;
    logic       set_boundary;
    logic       set_commit;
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
