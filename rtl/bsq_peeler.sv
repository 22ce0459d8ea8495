// Peeler of the decode engine. A scan finds every label and queues the
// committed roots in label order. For each of them we search breadth first
// from the seed, one vertex a cycle, marking visits and parent slots in the
// label field and keeping the visit order in the frontier RAM, then walk that
// order backwards and peel pending vertices onto their parents. Only committed
// edges leave on the edge port.
module bsq_peeler
  import bsq_pkg::*;
#(
    parameter cfg_t Cfg = CfgDefault,
    parameter type grown_item_t = grown_t,
    parameter type find_req_t = uf_find_req_t,
    parameter type find_rsp_t = uf_find_rsp_t,
    parameter type query_t = ers_query_t,
    parameter type answer_t = ers_answer_t,
    parameter type edge_item_t = edge_t,
    localparam int unsigned VpWordW = PairVerts * vertex_bits(Cfg),
    localparam int unsigned FrDepth = int'(Cfg.frontier_depth) / 4,
    localparam int unsigned FrAddrW = $clog2(FrDepth)
) (
    input  logic                                   clk_i,
    input  logic                                   rst_ni,
    input  logic                                   grown_valid_i,
    output logic                                   grown_ready_o,
    input  grown_item_t                            grown_i,
    output logic        [VpBanks-1:0]              vp_rd_en_o,
    output logic        [VpBanks-1:0][VpAddrW-1:0] vp_rd_addr_o,
    input  logic        [VpBanks-1:0][VpWordW-1:0] vp_rd_data_i,
    output logic        [VpBanks-1:0]              vp_wr_en_o,
    output logic        [VpBanks-1:0][VpAddrW-1:0] vp_wr_addr_o,
    output logic        [VpBanks-1:0][VpWordW-1:0] vp_wr_data_o,
    output logic                                   fr_rd_en_o,
    output logic        [FrAddrW-1:0]              fr_rd_addr_o,
    input  logic        [       63:0]              fr_rd_data_i,
    output logic                                   fr_wr_en_o,
    output logic        [FrAddrW-1:0]              fr_wr_addr_o,
    output logic        [       63:0]              fr_wr_data_o,
    output logic                                   uf_find_valid_o,
    input  logic                                   uf_find_ready_i,
    output find_req_t                              uf_find_o,
    input  logic                                   uf_find_rsp_valid_i,
    input  find_rsp_t                              uf_find_rsp_i,
    output logic                                   ers_q_valid_o,
    output query_t                                 ers_q_o,
    input  answer_t                                ers_a_i,
    output logic                                   edge_valid_o,
    input  logic                                   edge_ready_i,
    output edge_item_t                             edge_o,
    output logic                                   active_o,
    output logic                                   done_o,
    output logic                                   idle_o
);

  localparam int unsigned VertexW = vertex_bits(Cfg);
  localparam int unsigned LabelW = int'(Cfg.label_w);
  localparam int unsigned ListW = $clog2(int'(Cfg.frontier_depth)) + 1;
  localparam int unsigned ListDepth = int'(Cfg.frontier_depth);
  localparam logic [LabelW-1:0] MarkBase = LabelW'((1 << LabelW) - 8);
  localparam int unsigned QueueDepth = 8;
  localparam int unsigned QueuePtrW = 3;
  localparam int unsigned CacheSize = 16;
  localparam int unsigned RootDepth = 8;
  localparam int unsigned EdgeDepth = 4;
  localparam logic [3:0] TagScan = 4'd0;
  localparam logic [3:0] TagSearch = 4'd1;

  // Slot ends and per-vertex context
  typedef enum logic [2:0] {
    EndNone,
    EndVertex,
    EndLeft,
    EndRight,
    EndBelow,
    EndAbove
  } end_e;

  typedef struct packed {
    end_e          kind;
    vtx_t          other;
    logic [2:0]    bank;
    logic [3:0]    lane;
    logic [YW-1:0] row;
    logic [YW-1:0] col;
  } slot_ctx_t;

  typedef struct packed {
    vtx_t                            v;
    logic [2:0]                      bank;
    logic [3:0]                      lane;
    logic [VpBanks-1:0]              rd_en;
    logic [VpBanks-1:0][VpAddrW-1:0] rd_addr;
    slot_ctx_t [5:0]                 slot;
  } vctx_t;

  // Vertex field, label in the low bits
  typedef struct packed {
    logic              erased;
    logic              pending;
    logic [GrowW-1:0]  grow;
    logic [LabelW-1:0] label;
  } lane_t;

  typedef struct packed {
    logic       committed;
    edge_item_t item;
  } edge_pick_t;

  // Window geometry, held while the window is in the peeler
  typedef struct packed {
    logic [DistW-1:0]   distance;
    logic               basis;
    logic [WinLenW-1:0] num_layers;
    logic [WinLenW-1:0] commit_layers;
    logic               open_bottom;
    logic               open_top;
  } geom_t;

  // Layer quotient and residue by three, by comparison
  function automatic void div3(input logic [LayerW-1:0] t, output logic [3:0] quo,
                               output logic [1:0] res);
    quo = '0;
    for (int q = 1; q < 12; q++) begin
      if (t >= LayerW'(3 * q)) quo = 4'(q);
    end
    res = 2'(t - LayerW'(quo) * LayerW'(3));
  endfunction

  function automatic lane_t lane_of(logic [VpWordW-1:0] word, logic [3:0] lane);
    return lane_t'(word[lane*VertexW+:VertexW]);
  endfunction

  function automatic logic is_mark(logic [LabelW-1:0] label);
    return label >= MarkBase;
  endfunction

  function automatic logic [LabelW-1:0] mark(logic [2:0] code);
    return MarkBase + LabelW'(code);
  endfunction

  // Slot that points back at the vertex reached through slot s
  function automatic int unsigned back_slot(int unsigned s);
    return (s < 4) ? 3 - s : 9 - s;
  endfunction

  // The helpers below take whole structs and read only some of their fields
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic vctx_t build_ctx(vtx_t v, geom_t geom);
    vctx_t ctx;
    logic [3:0] quo;
    logic [1:0] res;
    logic [3:0] quo_below;
    logic [1:0] res_below;
    logic [3:0] quo_above;
    logic [1:0] res_above;
    logic rho;
    logic [YW-1:0] corner;
    logic [XW-1:0] last_col;
    logic [YW-1:0] row_other;
    logic [3:0] pair_other;

    div3(v.t, quo, res);
    quo_below = (res == 2'd0) ? quo - 4'd1 : quo;
    res_below = (res == 2'd0) ? 2'd2 : res - 2'd1;
    quo_above = (res == 2'd2) ? quo + 4'd1 : quo;
    res_above = (res == 2'd2) ? 2'd0 : res + 2'd1;
    rho = v.y[0] ^ geom.basis;
    corner = YW'({v.x, 1'b0}) + YW'(2) - YW'(rho);
    last_col = XW'(geom.distance[DistW-1:1] - 1'b1);

    ctx = '0;
    ctx.v = v;
    ctx.bank = vp_bank(res, 4'(v.y >> 1));
    ctx.lane = vp_lane(v.y, v.x);
    ctx.rd_en[ctx.bank] = 1'b1;
    ctx.rd_addr[ctx.bank] = vp_addr(quo, 4'(v.y >> 1));

    // Space slots
    for (int s = 0; s < 4; s++) begin
      logic up;
      logic right;
      up = (s < 2);
      right = (s % 2) == 1;
      row_other = up ? v.y - YW'(1) : v.y + YW'(1);
      pair_other = 4'(row_other >> 1);
      ctx.slot[s].row = up ? v.y - YW'(1) : v.y;
      ctx.slot[s].col = right ? corner : corner - YW'(1);
      ctx.slot[s].other.t = v.t;
      ctx.slot[s].other.y = row_other;
      ctx.slot[s].other.x = (rho == right) ? v.x : (right ? v.x + XW'(1) : v.x - XW'(1));
      ctx.slot[s].bank = vp_bank(res, pair_other);
      ctx.slot[s].lane = vp_lane(row_other, ctx.slot[s].other.x);
      if (up ? (v.y == '0) : (v.y == YW'(geom.distance))) ctx.slot[s].kind = EndNone;
      else if (!right && rho && v.x == '0) ctx.slot[s].kind = EndLeft;
      else if (right && !rho && v.x == last_col) ctx.slot[s].kind = EndRight;
      else begin
        ctx.slot[s].kind = EndVertex;
        ctx.rd_en[ctx.slot[s].bank] = 1'b1;
        ctx.rd_addr[ctx.slot[s].bank] = vp_addr(quo, pair_other);
      end
    end

    // Time slots
    ctx.slot[4].other = '{t: v.t - LayerW'(1), y: v.y, x: v.x};
    ctx.slot[4].bank  = vp_bank(res_below, 4'(v.y >> 1));
    ctx.slot[4].lane  = ctx.lane;
    ctx.slot[4].row   = v.y;
    ctx.slot[4].col   = YW'(v.x);
    if (v.t != '0) begin
      ctx.slot[4].kind = EndVertex;
      ctx.rd_en[ctx.slot[4].bank] = 1'b1;
      ctx.rd_addr[ctx.slot[4].bank] = vp_addr(quo_below, 4'(v.y >> 1));
    end else if (geom.open_bottom) begin
      ctx.slot[4].kind = EndBelow;
    end

    ctx.slot[5].other = '{t: v.t + LayerW'(1), y: v.y, x: v.x};
    ctx.slot[5].bank  = vp_bank(res_above, 4'(v.y >> 1));
    ctx.slot[5].lane  = ctx.lane;
    ctx.slot[5].row   = v.y;
    ctx.slot[5].col   = YW'(v.x);
    if (v.t != LayerW'(geom.num_layers - 1)) begin
      ctx.slot[5].kind = EndVertex;
      ctx.rd_en[ctx.slot[5].bank] = 1'b1;
      ctx.rd_addr[ctx.slot[5].bank] = vp_addr(quo_above, 4'(v.y >> 1));
    end else if (geom.open_top) begin
      ctx.slot[5].kind = EndAbove;
    end
    return ctx;
  endfunction

  // Edge through slot s of the vertex, with the window layer that owns it
  function automatic edge_pick_t pick_edge(vctx_t ctx, int unsigned s, geom_t geom,
                                           logic [RoundW-1:0] first_layer);
    edge_pick_t pick;
    slot_ctx_t slot;
    logic [LayerW-1:0] t;
    slot = ctx.slot[s];
    pick = '0;
    t = ctx.v.t;
    pick.item.row = ctx.v.y;
    pick.item.col = YW'(ctx.v.x);
    if (s < 4) begin
      pick.item.kind = EdgeSpace;
      pick.item.row = slot.row;
      pick.item.col = slot.col;
      pick.item.left_boundary = slot.kind == EndLeft;
    end else if (slot.kind == EndBelow) begin
      pick.item.kind = EdgeTimeBelow;
    end else if (slot.kind == EndAbove) begin
      pick.item.kind = EdgeTimeAbove;
    end else begin
      pick.item.kind = EdgeTime;
      if (s == 4) t = ctx.v.t - LayerW'(1);
      pick.item.carry = t == LayerW'(geom.commit_layers - 1);
    end
    pick.committed  = t < LayerW'(geom.commit_layers);
    pick.item.layer = first_layer + RoundW'(t);
    pick.item.lost  = LostNone;
    return pick;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  typedef enum logic [2:0] {
    StIdle,
    StLost,
    StNext,
    StSearch,
    StReverse,
    StDone
  } state_e;

  typedef enum logic [2:0] {
    EvIdle,
    EvEval,
    EvFindReq,
    EvFindWait,
    EvQuery,
    EvAnswer,
    EvReread
  } eval_e;

  // Window
  state_e state_q;
  geom_t geom_q;
  logic [RoundW-1:0] first_round_q;
  logic [RoundW-1:0] first_layer_q;
  logic [WeightW-1:0] weight_space_q;
  logic [WeightW-1:0] weight_time_q;
  logic [9:0] clusters_q;
  lost_e lost_q;

  // Roots from the scan
  logic root_valid;
  label_t root_label;
  // The boundary and commit flags of a queued root are not needed any more
  /* verilator lint_off UNUSEDSIGNAL */
  uf_attr_t root_attr;
  /* verilator lint_on UNUSEDSIGNAL */
  logic root_pop;
  logic scan_done;
  logic scan_busy;
  logic search_taken;
  logic search_rsp;

  // Current cluster
  label_t root_q;
  logic parity_q;
  logic short_q;
  logic boundary_found_q;
  logic cluster_start;
  logic seed_bypass;
  logic search_end;

  // Search list: a short queue of upcoming vertices in flops, and the whole
  // list in the frontier RAM behind a partial tail word
  vtx_t [QueueDepth-1:0] queue_q;
  logic [QueuePtrW-1:0] queue_rd_q;
  logic [QueuePtrW-1:0] queue_wr_q;
  logic [QueuePtrW:0] queue_count_q;
  logic [ListW-1:0] head_q;
  logic [ListW-1:0] tail_q;
  logic [63:0] tail_word_q;
  logic [ListW-1:0] spill;
  logic [QueuePtrW:0] queue_room;
  logic [3:0] queue_add;
  logic [2:0] tail_fill;
  logic [7:0][15:0] tail_merged;
  logic tail_flush;
  logic refill_busy_q;
  logic [1:0] refill_lane_q;
  logic [FrAddrW-1:0] refill_addr_q;
  logic refill_start;
  logic refill_direct;
  logic refill_push;
  vtx_t refill_vtx;
  logic [ListW-1:0] refill_idx;
  logic [63:0] refill_word;
  logic fr_fwd_valid_q;
  logic [FrAddrW-1:0] fr_fwd_addr_q;
  logic [63:0] fr_fwd_data_q;

  // Reverse fetch: entries of the tail word go straight to the issue stage,
  // older entries come from the frontier RAM a cycle after their read
  logic [ListW-1:0] rev_idx_q;
  logic rev_fetch_valid_q;
  logic [1:0] rev_fetch_lane_q;
  logic [1:0] rev_tail_lane;
  logic rev_in_tail;
  logic rev_room;
  logic rev_direct;
  logic rev_read;
  logic rev_last;

  // Issue stage
  logic issue_valid;
  logic issue_rev;
  logic issue_take;
  vtx_t issue_vtx;
  vctx_t issue_ctx;

  // Vertex plane words with the last write forwarded, one per bank
  logic [VpBanks-1:0][VpAddrW-1:0] rd_addr_q;
  logic [VpBanks-1:0] vp_fwd_valid_q;
  logic [VpBanks-1:0][VpAddrW-1:0] vp_fwd_addr_q;
  logic [VpBanks-1:0][VpWordW-1:0] vp_fwd_data_q;
  logic [VpBanks-1:0][VpWordW-1:0] word;
  logic [VpBanks-1:0] wr_en;
  logic [VpBanks-1:0][VpWordW-1:0] wr_data;

  // Evaluation stage
  eval_e eval_q;
  vctx_t eval_ctx_q;
  logic eval_rev_q;
  logic eval_seed_q;
  logic [5:0] ers_known_q;
  logic [5:0] ers_hit_q;
  logic [2:0] need_slot_q;
  label_t need_label_q;
  query_t query_q;
  logic search_eval;
  logic rev_eval;
  logic eval_free;
  lane_t own;
  lane_t [5:0] nb;
  logic [5:0] cand;
  logic [5:0] need_find;
  logic [5:0] need_query;
  logic [5:0] bnd_complete;
  logic [5:0] bnd_unknown;
  logic [5:0] add;
  logic [3:0] add_count;
  vtx_t [3:0] appended;
  logic more_left;
  logic boundary_hit;
  logic [2:0] boundary_slot;
  logic any_need;
  logic need_is_find;
  logic [2:0] need_slot;
  logic [2:0] pair_slot;
  logic [2:0] search_slot;
  logic search_emit;
  logic eval_commit;
  logic eval_retry;
  logic short_done;
  logic list_full;
  logic list_abort;
  edge_pick_t pick_search;
  edge_pick_t pick_parent;
  logic [2:0] parent_slot;
  logic rev_emit;

  // Label cache
  logic [CacheSize-1:0] cache_valid_q;
  label_t [CacheSize-1:0] cache_label_q;
  label_t [CacheSize-1:0] cache_root_q;
  logic [CacheSize-1:0] cache_member_q;
  logic [$clog2(CacheSize)-1:0] cache_ptr_q;
  logic cache_fill;

  // Edge queue
  edge_item_t [EdgeDepth-1:0] edge_mem_q;
  logic [1:0] edge_rd_q;
  logic [1:0] edge_wr_q;
  logic [2:0] edge_count_q;
  logic edge_push;
  logic edge_pop;
  edge_item_t edge_in;
  logic finds_out;

  // Window sequencing. The next cluster may start in the cycle that issues the
  // last reverse vertex, because the reverse pass uses none of the search
  // registers.
  assign search_end = state_q == StSearch && !short_q && !refill_busy_q && spill == '0 && (
      (queue_count_q == '0 && eval_q == EvIdle) ||
      (queue_count_q == '0 && eval_commit && add_count == '0 && !more_left));
  assign root_pop = root_valid && (state_q == StNext || rev_last || short_done);
  assign cluster_start = root_pop;

  // Outside the reverse pass the issue stage is free when a cluster starts, so
  // the seed goes straight from the root queue to the vertex plane
  assign seed_bypass = cluster_start && state_q != StReverse;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= StIdle;
      lost_q <= LostNone;
      clusters_q <= '0;
      boundary_found_q <= 1'b0;
    end else begin
      if (cluster_start) boundary_found_q <= 1'b0;
      else if (eval_commit && boundary_hit) boundary_found_q <= 1'b1;
      unique case (state_q)
        StIdle: begin
          if (grown_valid_i) begin
            lost_q <= grown_i.lost;
            clusters_q <= grown_i.clusters;
            state_q <= (grown_i.lost != LostNone) ? StLost : StNext;
          end
        end
        StNext: begin
          if (root_pop) state_q <= StSearch;
          else if (scan_done && eval_q == EvIdle) state_q <= StDone;
        end
        StSearch: begin
          if (list_abort) begin
            lost_q  <= LostFrontier;
            state_q <= StLost;
          end else if (short_done) state_q <= root_pop ? StSearch : StNext;
          else if (search_end) state_q <= StReverse;
        end
        StReverse: begin
          if (rev_last) state_q <= root_pop ? StSearch : StNext;
        end
        StLost, StDone: if (edge_push) state_q <= StIdle;
        default: state_q <= StIdle;
      endcase
    end
  end

  always_ff @(posedge clk_i) begin
    if (state_q == StIdle && grown_valid_i) begin
      geom_q <= '{
          distance: grown_i.desc.cfg.distance,
          basis: grown_i.desc.basis,
          num_layers: grown_i.desc.num_layers,
          commit_layers: grown_i.desc.commit_layers,
          open_bottom: grown_i.desc.open_bottom,
          open_top: grown_i.desc.open_top
      };
      first_round_q <= grown_i.desc.first_round;
      first_layer_q <= grown_i.desc.first_layer;
      weight_space_q <= grown_i.desc.cfg.weight_space;
      weight_time_q <= grown_i.desc.cfg.weight_time;
    end
    if (cluster_start) begin
      root_q <= root_label;
      parity_q <= root_attr.parity;
      short_q  <= root_attr.size == ClusterSizeW'(1) ||
          (root_attr.size == ClusterSizeW'(2) && !root_attr.parity);
    end
  end

  // Label scan and the find port
  assign search_rsp = uf_find_rsp_valid_i && uf_find_rsp_i.tag == TagSearch;

  bsq_peeler_scan #(
      .find_req_t(find_req_t),
      .find_rsp_t(find_rsp_t),
      .attr_t    (uf_attr_t),
      .RootDepth (RootDepth),
      .TagScan   (TagScan),
      .TagSearch (TagSearch)
  ) u_scan (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .clear_i         (state_q == StIdle),
      .enable_i        (state_q inside {StNext, StSearch, StReverse}),
      .clusters_i      (clusters_q),
      .search_valid_i  (eval_q == EvFindReq),
      .search_label_i  (need_label_q),
      .search_taken_o  (search_taken),
      .root_valid_o    (root_valid),
      .root_label_o    (root_label),
      .root_attr_o     (root_attr),
      .root_pop_i      (root_pop),
      .done_o          (scan_done),
      .busy_o          (scan_busy),
      .find_valid_o    (uf_find_valid_o),
      .find_ready_i    (uf_find_ready_i),
      .find_o          (uf_find_o),
      .find_rsp_valid_i(uf_find_rsp_valid_i),
      .find_rsp_i      (uf_find_rsp_i)
  );

  // Issue stage: the reverse pass, a re-read of the vertex under evaluation,
  // or the head of the search queue
  assign issue_rev = state_q == StReverse;
  assign rev_tail_lane = 2'(rev_idx_q - ListW'(1));

  always_comb begin
    issue_vtx = queue_q[queue_rd_q];
    if (seed_bypass) issue_vtx = root_attr.seed;
    else if (rev_fetch_valid_q) issue_vtx = vtx_t'(fr_rd_data_i[16*rev_fetch_lane_q+:14]);
    else if (issue_rev) issue_vtx = vtx_t'(tail_word_q[16*rev_tail_lane+:14]);
    issue_ctx = build_ctx(issue_vtx, geom_q);
  end

  assign issue_valid = issue_rev ? rev_fetch_valid_q || rev_direct :
      seed_bypass || (state_q == StSearch && queue_count_q != '0);
  assign eval_free = eval_q == EvIdle || (search_eval && eval_commit && !more_left) || rev_eval;
  assign issue_take = issue_valid && eval_free;

  always_comb begin
    vp_rd_en_o   = '0;
    vp_rd_addr_o = issue_ctx.rd_addr;
    if (eval_q == EvReread) begin
      vp_rd_en_o   = eval_ctx_q.rd_en;
      vp_rd_addr_o = eval_ctx_q.rd_addr;
    end else if (issue_valid) begin
      vp_rd_en_o = issue_ctx.rd_en;
    end
  end

  always_ff @(posedge clk_i) begin
    rd_addr_q <= vp_rd_addr_o;
  end

  // Every read is used in the cycle after it, so only the writes of the cycle
  // in between have to be forwarded.
  for (genvar bank = 0; bank < VpBanks; bank++) begin : g_forward
    assign word[bank] = (vp_fwd_valid_q[bank] && vp_fwd_addr_q[bank] == rd_addr_q[bank]) ?
        vp_fwd_data_q[bank] : vp_rd_data_i[bank];
  end

  // Evaluation. A search pass that meets a label missing from the cache, or an
  // erased edge not looked up yet, resolves the first of them in slot order
  // and reads the words again, so nothing is committed on a partial view.
  assign search_eval = eval_q == EvEval && !eval_rev_q;
  assign rev_eval = eval_q == EvEval && eval_rev_q;

  always_comb begin
    logic [2:0] weight;
    logic [2:0] support;
    logic member;
    logic known;
    logic plain;
    logic maybe;
    logic [LabelW-1:0] root_low;

    own = lane_of(word[eval_ctx_q.bank], eval_ctx_q.lane);
    root_low = LabelW'(root_q);
    cand = '0;
    need_find = '0;
    need_query = '0;
    bnd_complete = '0;
    bnd_unknown = '0;
    for (int s = 0; s < 6; s++) begin
      nb[s]   = lane_of(word[eval_ctx_q.slot[s].bank], eval_ctx_q.slot[s].lane);
      weight  = 3'((s < 4) ? weight_space_q : weight_time_q);

      // Neighbor vertex
      support = 3'(own.grow) + 3'(nb[s].grow);
      plain   = support >= weight;
      maybe   = s < 4 && own.erased && nb[s].erased && !plain;
      member  = nb[s].label == root_low;
      known   = member;
      for (int c = 0; c < CacheSize; c++) begin
        if (cache_valid_q[c] && cache_label_q[c] == label_t'(nb[s].label)) begin
          known  = 1'b1;
          member = member || cache_member_q[c];
        end
      end
      if (eval_ctx_q.slot[s].kind == EndVertex && !is_mark(nb[s].label)) begin
        if (!known && (plain || maybe)) need_find[s] = 1'b1;
        else if (member && maybe && !ers_known_q[s]) need_query[s] = 1'b1;
        else if (member && (plain || (maybe && ers_hit_q[s]))) cand[s] = 1'b1;
      end

      // Boundary
      support = 3'(own.grow);
      plain   = support >= weight;
      maybe   = s < 4 && own.erased && !plain;
      if (eval_ctx_q.slot[s].kind inside {EndLeft, EndRight, EndBelow, EndAbove}) begin
        if (plain || (maybe && ers_known_q[s] && ers_hit_q[s])) bnd_complete[s] = 1'b1;
        else if (maybe && !ers_known_q[s]) bnd_unknown[s] = 1'b1;
      end
    end

    // First boundary slot in order, resolved or not
    boundary_hit  = 1'b0;
    boundary_slot = '0;
    if (parity_q && !boundary_found_q) begin
      for (int s = 5; s >= 0; s--) begin
        if (bnd_complete[s] || bnd_unknown[s]) begin
          boundary_hit  = bnd_complete[s];
          boundary_slot = 3'(s);
        end
      end
    end

    any_need = 1'b0;
    need_is_find = 1'b0;
    need_slot = '0;
    for (int s = 5; s >= 0; s--) begin
      if (need_find[s] || need_query[s] ||
          (parity_q && !boundary_found_q && boundary_slot == 3'(s) && bnd_unknown[s])) begin
        any_need = 1'b1;
        need_is_find = need_find[s];
        need_slot = 3'(s);
      end
    end

    // Up to four additions a pass, in slot order
    add = '0;
    add_count = '0;
    appended = '0;
    more_left = 1'b0;
    pair_slot = '0;
    for (int s = 5; s >= 0; s--) begin
      if (cand[s]) pair_slot = 3'(s);
    end
    for (int s = 0; s < 6; s++) begin
      if (cand[s] && !short_q) begin
        if (add_count < 4'd4) begin
          add[s] = 1'b1;
          appended[add_count[1:0]] = eval_ctx_q.slot[s].other;
          add_count = add_count + 4'd1;
        end else begin
          more_left = 1'b1;
        end
      end
    end
  end

  // A cluster of one vertex, or of two with even parity, is settled by its
  // seed alone: the pair edge goes out when the seed is pending.
  assign search_slot = boundary_hit ? boundary_slot : pair_slot;
  assign pick_search = pick_edge(eval_ctx_q, 32'(search_slot), geom_q, first_layer_q);
  assign search_emit = boundary_hit || (short_q && cand != '0 && own.pending);
  assign short_done = eval_commit && short_q;
  assign parent_slot = 3'(own.label - MarkBase);
  assign pick_parent = pick_edge(eval_ctx_q, 32'(parent_slot), geom_q, first_layer_q);
  assign rev_emit = rev_eval && own.pending && parent_slot < 3'(MarkRoot) && pick_parent.committed;

  // A search pass commits only when nothing is left to resolve and the edge
  // queue has room for its edge.
  assign eval_commit = search_eval && !any_need && !list_full && (!search_emit ||
      !pick_search.committed || edge_count_q < 3'(EdgeDepth));

  // A cluster larger than the frontier RAM ends the window as lost, because
  // its list cannot be kept for the reverse pass.
  assign list_full = 32'(tail_q) + 32'(add_count) > ListDepth;
  assign list_abort = search_eval && !any_need && list_full;
  assign eval_retry = search_eval && !any_need && !list_full && !eval_commit;

  // Word updates
  always_comb begin
    wr_en   = '0;
    wr_data = word;
    if (eval_commit) begin
      for (int s = 0; s < 6; s++) begin
        if (add[s]) begin
          wr_en[eval_ctx_q.slot[s].bank] = 1'b1;
          wr_data[eval_ctx_q.slot[s].bank][eval_ctx_q.slot[s].lane*VertexW+:LabelW] =
              mark(3'(back_slot(s)));
        end
      end
      if (eval_seed_q) begin
        wr_en[eval_ctx_q.bank] = 1'b1;
        wr_data[eval_ctx_q.bank][eval_ctx_q.lane*VertexW+:LabelW] = mark(3'(MarkRoot));
      end
      if (boundary_hit) begin
        wr_en[eval_ctx_q.bank] = 1'b1;
        wr_data[eval_ctx_q.bank][eval_ctx_q.lane*VertexW+LabelW+GrowW] = !own.pending;
      end
    end
    if (rev_eval && own.pending && parent_slot < 3'(MarkRoot)) begin
      wr_en[eval_ctx_q.slot[parent_slot].bank] = 1'b1;
      wr_data[eval_ctx_q.slot[parent_slot].bank][eval_ctx_q.slot[parent_slot].lane*VertexW+
          LabelW+GrowW] = !nb[parent_slot].pending;
    end
  end

  assign vp_wr_en_o   = wr_en;
  assign vp_wr_addr_o = rd_addr_q;
  assign vp_wr_data_o = wr_data;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      vp_fwd_valid_q <= '0;
    end else begin
      vp_fwd_valid_q <= wr_en;
    end
  end

  always_ff @(posedge clk_i) begin
    vp_fwd_addr_q <= rd_addr_q;
    vp_fwd_data_q <= wr_data;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      eval_q <= EvIdle;
    end else begin
      unique case (eval_q)
        EvIdle, EvEval: begin
          if (list_abort) eval_q <= EvIdle;
          else if (search_eval && any_need) eval_q <= need_is_find ? EvFindReq : EvQuery;
          else if (eval_retry || (eval_commit && more_left)) eval_q <= EvReread;
          else if (issue_take) eval_q <= EvEval;
          else eval_q <= EvIdle;
        end
        EvFindReq: if (search_taken) eval_q <= EvFindWait;
        EvFindWait: if (search_rsp) eval_q <= EvReread;
        EvQuery: eval_q <= EvAnswer;
        EvAnswer: eval_q <= EvReread;
        EvReread: eval_q <= EvEval;
        default: eval_q <= EvIdle;
      endcase
    end
  end

  always_ff @(posedge clk_i) begin
    if (issue_take) begin
      eval_ctx_q  <= issue_ctx;
      eval_rev_q  <= issue_rev;
      eval_seed_q <= seed_bypass || (!issue_rev && head_q == '0);
    end
    if (search_eval && any_need) begin
      need_slot_q <= need_slot;
      need_label_q <= label_t'(nb[need_slot].label);
      query_q <= '{
          round: first_round_q + RoundW'(eval_ctx_q.v.t),
          basis: geom_q.basis,
          row: eval_ctx_q.slot[need_slot].row,
          col: eval_ctx_q.slot[need_slot].col
      };
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ers_known_q <= '0;
      ers_hit_q   <= '0;
    end else if (issue_take) begin
      ers_known_q <= '0;
      ers_hit_q   <= '0;
    end else if (eval_q == EvAnswer) begin
      ers_known_q[need_slot_q] <= 1'b1;
      ers_hit_q[need_slot_q]   <= ers_a_i.hit;
    end
  end

  assign ers_q_valid_o = eval_q == EvQuery;
  assign ers_q_o = query_q;

  // Label cache. A root does not change while the peeler runs, so the cache
  // lives for the whole window. Besides the search's own finds it keeps what
  // the scan learns about labels of committed clusters that are not roots,
  // because such a label usually belongs to a cluster peeled soon after.
  assign cache_fill = search_rsp || (uf_find_rsp_valid_i && uf_find_rsp_i.attr.commit &&
      uf_find_rsp_i.root != uf_find_rsp_i.label);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cache_valid_q <= '0;
      cache_ptr_q   <= '0;
    end else if (state_q == StIdle) begin
      cache_valid_q <= '0;
      cache_ptr_q   <= '0;
    end else if (cache_fill) begin
      cache_valid_q[cache_ptr_q] <= 1'b1;
      cache_ptr_q <= cache_ptr_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int c = 0; c < CacheSize; c++) begin
      if (cache_fill && cache_ptr_q == $clog2(CacheSize)'(c)) begin
        cache_label_q[c]  <= uf_find_rsp_i.label;
        cache_root_q[c]   <= uf_find_rsp_i.root;
        cache_member_q[c] <= uf_find_rsp_i.root == (cluster_start ? root_label : root_q);
      end else if (cluster_start) begin
        cache_member_q[c] <= cache_root_q[c] == root_label;
      end
    end
  end

  // Search list
  assign spill = tail_q - head_q - ListW'(queue_count_q);
  assign queue_room = (QueuePtrW + 1)'(QueueDepth) - queue_count_q + (QueuePtrW + 1)'(issue_take);
  assign queue_add = !eval_commit ? 4'd0 : (spill != '0) ? 4'd0 :
      (32'(add_count) <= 32'(queue_room)) ? add_count : 4'(queue_room);

  always_comb begin
    tail_merged = '0;
    tail_merged[3:0] = tail_word_q;
    tail_fill = 3'(tail_q[1:0]);
    for (int k = 0; k < 4; k++) begin
      if (eval_commit && 4'(k) < add_count) begin
        tail_merged[tail_fill+3'(k)] = 16'(appended[k]);
      end
    end
  end

  assign tail_flush = eval_commit && 32'(tail_q[1:0]) + 32'(add_count) >= 4;

  // Refill the queue from the list when the queue had no room
  assign refill_idx = head_q + ListW'(queue_count_q);
  assign refill_start = state_q == StSearch && !refill_busy_q && spill != '0 &&
      queue_count_q < (QueuePtrW + 1)'(QueueDepth);
  assign refill_direct = refill_start && (refill_idx >> 2) == (tail_q >> 2);
  assign refill_word = (fr_fwd_valid_q && fr_fwd_addr_q == refill_addr_q) ? fr_fwd_data_q :
      fr_rd_data_i;
  assign refill_push = refill_busy_q || refill_direct;
  assign refill_vtx = refill_busy_q ? vtx_t'(refill_word[16*refill_lane_q+:14]) :
      vtx_t'(tail_word_q[16*refill_idx[1:0]+:14]);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      refill_busy_q <= 1'b0;
    end else begin
      refill_busy_q <= refill_start && !refill_direct;
    end
  end

  always_ff @(posedge clk_i) begin
    refill_lane_q <= refill_idx[1:0];
    refill_addr_q <= FrAddrW'(refill_idx >> 2);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      queue_rd_q    <= '0;
      queue_wr_q    <= '0;
      queue_count_q <= '0;
      head_q        <= '0;
      tail_q        <= '0;
    end else if (cluster_start) begin
      queue_rd_q    <= '0;
      queue_wr_q    <= QueuePtrW'(!seed_bypass);
      queue_count_q <= (QueuePtrW + 1)'(!seed_bypass);
      head_q        <= ListW'(seed_bypass);
      tail_q        <= ListW'(1);
    end else if (state_q == StSearch) begin
      queue_rd_q <= queue_rd_q + QueuePtrW'(issue_take);
      queue_wr_q <= queue_wr_q + QueuePtrW'(queue_add) + QueuePtrW'(refill_push);
      queue_count_q <= queue_count_q - (QueuePtrW + 1)'(issue_take) +
          (QueuePtrW + 1)'(queue_add) + (QueuePtrW + 1)'(refill_push);
      head_q <= head_q + ListW'(issue_take);
      if (eval_commit) tail_q <= tail_q + ListW'(add_count);
    end
  end

  always_ff @(posedge clk_i) begin
    if (cluster_start) begin
      queue_q[0]  <= root_attr.seed;
      tail_word_q <= 64'(root_attr.seed);
    end else begin
      for (int k = 0; k < 4; k++) begin
        if (4'(k) < queue_add) queue_q[queue_wr_q+QueuePtrW'(k)] <= appended[k];
      end
      if (refill_push) queue_q[queue_wr_q+QueuePtrW'(queue_add)] <= refill_vtx;
      if (eval_commit) begin
        tail_word_q <= tail_flush ? tail_merged[7:4] : tail_merged[3:0];
      end
    end
  end

  // Frontier RAM
  assign fr_wr_en_o   = tail_flush;
  assign fr_wr_addr_o = FrAddrW'(tail_q >> 2);
  assign fr_wr_data_o = tail_merged[3:0];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fr_fwd_valid_q <= 1'b0;
    end else begin
      fr_fwd_valid_q <= fr_wr_en_o;
    end
  end

  always_ff @(posedge clk_i) begin
    fr_fwd_addr_q <= fr_wr_addr_o;
    fr_fwd_data_q <= fr_wr_data_o;
  end

  // Reverse fetch, with room kept in the edge queue for every vertex in flight
  assign rev_in_tail = ((rev_idx_q - ListW'(1)) >> 2) == (tail_q >> 2);
  assign rev_room = 32'(edge_count_q) + 32'(rev_fetch_valid_q) + 32'(rev_eval) < EdgeDepth;
  assign rev_direct = issue_rev && rev_idx_q != '0 && rev_in_tail && !rev_fetch_valid_q && rev_room;
  assign rev_read = issue_rev && rev_idx_q != '0 && !rev_in_tail && rev_room;
  assign rev_last = issue_rev && ((rev_direct && rev_idx_q == ListW'(1)) ||
      (rev_fetch_valid_q && rev_idx_q == '0));

  always_comb begin
    fr_rd_en_o   = 1'b0;
    fr_rd_addr_o = FrAddrW'((refill_idx) >> 2);
    if (issue_rev) begin
      fr_rd_en_o   = rev_read;
      fr_rd_addr_o = FrAddrW'((rev_idx_q - ListW'(1)) >> 2);
    end else if (refill_start && !refill_direct) begin
      fr_rd_en_o = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rev_idx_q <= '0;
      rev_fetch_valid_q <= 1'b0;
    end else begin
      rev_fetch_valid_q <= rev_read;
      if (search_end) rev_idx_q <= tail_q;
      else if (rev_direct || rev_read) rev_idx_q <= rev_idx_q - ListW'(1);
    end
  end

  always_ff @(posedge clk_i) begin
    rev_fetch_lane_q <= 2'(rev_idx_q - ListW'(1));
  end

  // Edge sources
  // Finds still in flight must come back before the window ends
  assign finds_out = scan_busy || eval_q == EvFindWait;

  always_comb begin
    edge_push = 1'b0;
    edge_in   = pick_parent.item;
    if (state_q inside {StLost, StDone}) begin
      edge_push = edge_count_q < 3'(EdgeDepth) && !finds_out;
      edge_in = '0;
      edge_in.done = 1'b1;
      edge_in.lost = lost_q;
    end else if (eval_commit && search_emit && pick_search.committed) begin
      edge_push = 1'b1;
      edge_in   = pick_search.item;
    end else if (rev_emit) begin
      edge_push = 1'b1;
    end
  end

  // Edge queue
  assign edge_pop = edge_valid_o && edge_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      edge_rd_q <= '0;
      edge_wr_q <= '0;
      edge_count_q <= '0;
    end else begin
      if (edge_push) edge_wr_q <= edge_wr_q + 2'd1;
      if (edge_pop) edge_rd_q <= edge_rd_q + 2'd1;
      edge_count_q <= edge_count_q + 3'(edge_push) - 3'(edge_pop);
    end
  end

  always_ff @(posedge clk_i) begin
    if (edge_push) edge_mem_q[edge_wr_q] <= edge_in;
  end

  assign edge_valid_o = edge_count_q != '0;
  assign edge_o = edge_mem_q[edge_rd_q];
  assign grown_ready_o = state_q == StIdle;
  assign active_o = state_q != StIdle;
  assign done_o = state_q inside {StLost, StDone} && edge_push;
  assign idle_o = state_q == StIdle && edge_count_q == '0;

  // Assertions
`ifndef SYNTHESIS
  logic [ClusterSizeW-1:0] size_q;

  always_ff @(posedge clk_i) begin
    if (cluster_start) size_q <= root_attr.size;
  end

  a_edge_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      edge_valid_o && !edge_ready_i |=> edge_valid_o && $stable(
      edge_o
  ));
  a_list_fits :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(tail_q) <= ListDepth);
  a_seed_fresh :
  assert property (@(posedge clk_i) disable iff (!rst_ni) search_eval && eval_seed_q |-> !is_mark(
      own.label
  ) || own.label == mark(
      3'(MarkRoot)
  ));
  a_visited :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rev_eval |-> is_mark(
      own.label
  ) && own.label != mark(
      3'(MarkUntouched)
  ));
  a_size :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      search_end |-> 32'(tail_q) == 32'(size_q));
  a_boundary :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      search_end && parity_q |-> boundary_found_q || (eval_commit && boundary_hit));
  a_short_pair :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      short_done |-> (size_q == ClusterSizeW'(1) ? cand == '0 : $onehot(
      cand
  )));
  a_seed_taken :
  assert property (@(posedge clk_i) disable iff (!rst_ni) seed_bypass |-> eval_free);
  a_rev_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rev_fetch_valid_q |-> !rev_direct);
  a_no_write_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !active_o |-> vp_wr_en_o == '0 && !fr_wr_en_o);
  a_edge_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      edge_push |-> edge_count_q < 3'(EdgeDepth) || edge_pop);
  a_queue_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(queue_count_q) <= QueueDepth);
`endif

endmodule
