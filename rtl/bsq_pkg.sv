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
    logic [8:0]  fusion_depth;
  } cfg_t;

  localparam cfg_t CfgDefault = '{
      predecode: BuildPredecode,
      erasure: BuildErasure,
      stats: BuildStats,
      label_w: BuildPredecode ? 4'd8 : 4'd9,
      cluster_cap: BuildPredecode ? 10'd248 : 10'd496,
      frontier_depth: BuildPredecode ? 11'd512 : 11'd1024,
      erasure_entries: 8'd64,
      fusion_depth: BuildPredecode ? 9'd192 : 9'd320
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

  // Vertex plane word, grouped by 64-bit macro column. The labels of the 16
  // lanes fill the low columns (lane l at l*label_w, padded to whole columns)
  // and the last column holds {erased, pending, g} in 4 bits a lane, so a g
  // update rewrites one column and an absorb at most three.
  localparam int unsigned VpColW = 64;
  localparam int unsigned VpLabelColsMax = (PairVerts * LabelWMax + VpColW - 1) / VpColW;
  localparam int unsigned VpColsMax = VpLabelColsMax + 1;
  localparam int unsigned VpWordWMax = VpColsMax * VpColW;
  localparam int unsigned VpStateW = 4;

  typedef logic [VpWordWMax-1:0] vp_word_t;
  typedef logic [VpColsMax-1:0] vp_cols_t;

  typedef struct packed {
    logic             erased;
    logic             pending;
    logic [GrowW-1:0] grow;
    label_t           label;
  } vp_vertex_t;

  typedef vp_vertex_t [PairVerts-1:0] vp_lanes_t;

  /* verilator lint_off UNUSEDSIGNAL */
  function automatic int unsigned vp_label_cols(cfg_t cfg);
    return (PairVerts * int'(cfg.label_w) + VpColW - 1) / VpColW;
  endfunction

  function automatic int unsigned vp_cols(cfg_t cfg);
    return vp_label_cols(cfg) + 1;
  endfunction

  function automatic int unsigned vp_word_bits(cfg_t cfg);
    return vp_cols(cfg) * VpColW;
  endfunction

  // Lanes are picked with one-hot selects, because a shift by a variable
  // multiple of the label width costs a barrel shifter per use
  function automatic vp_vertex_t vp_get(cfg_t cfg, vp_word_t word, logic [3:0] lane);
    vp_vertex_t  vertex;
    int unsigned width;
    int unsigned state_at;
    width = int'(cfg.label_w);
    state_at = vp_label_cols(cfg) * VpColW;
    vertex = '0;
    for (int index = 0; index < PairVerts; index++) begin
      if (lane == 4'(index)) begin
        for (int bit_index = 0; bit_index < LabelWMax; bit_index++) begin
          if (bit_index < width) vertex.label[bit_index] = word[index*width+bit_index];
        end
        {vertex.erased, vertex.pending, vertex.grow} = word[state_at+index*VpStateW+:VpStateW];
      end
    end
    return vertex;
  endfunction

  function automatic vp_word_t vp_set_label(cfg_t cfg, vp_word_t word, logic [3:0] lane,
                                            label_t label);
    vp_word_t result;
    int unsigned width;
    width  = int'(cfg.label_w);
    result = word;
    for (int index = 0; index < PairVerts; index++) begin
      if (lane == 4'(index)) begin
        for (int bit_index = 0; bit_index < LabelWMax; bit_index++) begin
          if (bit_index < width) result[index*width+bit_index] = label[bit_index];
        end
      end
    end
    return result;
  endfunction

  function automatic vp_word_t vp_set_state(cfg_t cfg, vp_word_t word, logic [3:0] lane,
                                            logic [GrowW-1:0] grow, logic pending, logic erased);
    vp_word_t result;
    int unsigned state_at;
    state_at = vp_label_cols(cfg) * VpColW;
    result   = word;
    for (int index = 0; index < PairVerts; index++) begin
      if (lane == 4'(index)) result[state_at+index*VpStateW+:VpStateW] = {erased, pending, grow};
    end
    return result;
  endfunction

  function automatic vp_word_t vp_set(cfg_t cfg, vp_word_t word, logic [3:0] lane,
                                      vp_vertex_t vertex);
    return vp_set_state(
        cfg,
        vp_set_label(
            cfg, word, lane, vertex.label
        ),
        lane,
        vertex.grow,
        vertex.pending,
        vertex.erased
    );
  endfunction

  function automatic vp_lanes_t vp_unpack(cfg_t cfg, vp_word_t word);
    vp_lanes_t lanes;
    for (int index = 0; index < PairVerts; index++) begin
      lanes[index] = vp_get(cfg, word, 4'(index));
    end
    return lanes;
  endfunction

  function automatic vp_word_t vp_pack(cfg_t cfg, vp_lanes_t lanes);
    vp_word_t word;
    word = '0;
    for (int index = 0; index < PairVerts; index++) begin
      word = vp_set(cfg, word, 4'(index), lanes[index]);
    end
    return word;
  endfunction

  // Column write enables: the columns holding a lane's label, the state column
  function automatic vp_cols_t vp_label_col_en(cfg_t cfg, logic [3:0] lane);
    vp_cols_t cols;
    int unsigned width;
    width = int'(cfg.label_w);
    cols  = '0;
    for (int index = 0; index < PairVerts; index++) begin
      if (lane == 4'(index)) begin
        cols[(index*width)/VpColW] = 1'b1;
        cols[(index*width+width-1)/VpColW] = 1'b1;
      end
    end
    return cols;
  endfunction

  function automatic vp_cols_t vp_state_col_en(cfg_t cfg);
    vp_cols_t cols;
    cols = '0;
    cols[vp_label_cols(cfg)] = 1'b1;
    return cols;
  endfunction

  // Bit mask of the enabled columns
  function automatic vp_word_t vp_col_mask(vp_cols_t cols);
    vp_word_t mask;
    for (int col = 0; col < VpColsMax; col++) mask[col*VpColW+:VpColW] = {VpColW{cols[col]}};
    return mask;
  endfunction

  // Word of 16 untouched vertices (label all ones, state zero)
  function automatic vp_word_t vp_clear_word(cfg_t cfg);
    vp_word_t word;
    word = '0;
    for (int index = 0; index < PairVerts; index++) begin
      word = vp_set_label(cfg, word, 4'(index), label_mark(cfg, MarkUntouched));
    end
    return word;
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

  // Fusion list entry of the growth engine: two labels, or a label and a
  // boundary, with the vertex whose edge was completed
  typedef struct packed {
    label_t a;
    label_t b;
    logic   boundary;
    vtx_t   vertex;
  } fusion_entry_t;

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

  typedef struct packed {uf_attr_t attr;} uf_alloc_req_t;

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
