// Search and reverse pass of the peeler. Every vertex step goes through five
// stages: select (pick the step and build its neighborhood), issue (read the
// plane), capture (take the words and pick the lanes), evaluate (mark, append,
// decide the edge) and write (merge the changes and write back, send the
// edge). Steps of the breadth-first search of one cluster and of the reverse
// pass of the cluster before share the stages, one step a cycle. A step that
// cannot finish (lookups outstanding, more than four children, a full list)
// is selected again together with every younger step.
module bsq_peeler_walk
  import bsq_pkg::*;
#(
    parameter cfg_t Cfg = CfgDefault,
    parameter type find_req_t = uf_find_req_t,
    parameter type find_rsp_t = uf_find_rsp_t,
    parameter type query_t = ers_query_t,
    parameter type answer_t = ers_answer_t,
    parameter type edge_item_t = edge_t,
    parameter int unsigned StartDepth = 4,
    parameter int unsigned EdgeDepth = 4,
    parameter int unsigned CacheSize = 16,
    parameter logic [3:0] FindTag = 4'h8,
    localparam int unsigned VpWordW = vp_word_bits(Cfg),
    localparam int unsigned VpCols = vp_cols(Cfg),
    localparam int unsigned FrDepth = int'(Cfg.frontier_depth) / 4,
    localparam int unsigned FrAddrW = $clog2(FrDepth),
    localparam int unsigned RoomW = $clog2(StartDepth + 1),
    localparam int unsigned EdgeCountW = $clog2(EdgeDepth + 1)
) (
    input  logic                                     clk_i,
    input  logic                                     rst_ni,
    input  logic                                     clear_i,
    // Window
    input  logic       [     DistW-1:0]              distance_i,
    input  logic                                     basis_i,
    input  logic       [   WinLenW-1:0]              num_layers_i,
    input  logic       [   WinLenW-1:0]              commit_layers_i,
    input  logic                                     open_bottom_i,
    input  logic                                     open_top_i,
    input  logic       [    RoundW-1:0]              first_layer_i,
    input  logic       [    RoundW-1:0]              first_round_i,
    input  logic       [   WeightW-1:0]              weight_space_i,
    input  logic       [   WeightW-1:0]              weight_time_i,
    // Cluster starts from the scan
    input  logic                                     push_i,
    input  vtx_t                                     push_vtx_i,
    input  label_t                                   push_root_i,
    input  logic                                     push_parity_i,
    input  logic                                     push_single_i,
    input  logic                                     push_pair_i,
    output logic       [     RoomW-1:0]              room_o,
    // Cluster table, and what the scan learns from it
    output logic                                     find_valid_o,
    input  logic                                     find_ready_i,
    output find_req_t                                find_o,
    input  logic                                     find_rsp_valid_i,
    input  find_rsp_t                                find_rsp_i,
    // Vertex plane
    output logic       [   VpBanks-1:0]              vp_rd_en_o,
    output logic       [   VpBanks-1:0][VpAddrW-1:0] vp_rd_addr_o,
    input  logic       [   VpBanks-1:0][VpWordW-1:0] vp_rd_data_i,
    output logic       [   VpBanks-1:0]              vp_wr_en_o,
    output logic       [   VpBanks-1:0][ VpCols-1:0] vp_wr_col_o,
    output logic       [   VpBanks-1:0][VpAddrW-1:0] vp_wr_addr_o,
    output logic       [   VpBanks-1:0][VpWordW-1:0] vp_wr_data_o,
    input  logic       [   VpBanks-1:0]              bank_taken_i,
    output logic       [   VpBanks-1:0]              write_may_o,
    output logic       [   VpBanks-1:0][VpAddrW-1:0] write_addr_o,
    // Frontier RAM
    output logic                                     fr_rd_en_o,
    output logic       [   FrAddrW-1:0]              fr_rd_addr_o,
    input  logic       [          63:0]              fr_rd_data_i,
    output logic                                     fr_wr_en_o,
    output logic       [   FrAddrW-1:0]              fr_wr_addr_o,
    output logic       [          63:0]              fr_wr_data_o,
    // Erasure ring
    output logic                                     ers_q_valid_o,
    output query_t                                   ers_q_o,
    input  answer_t                                  ers_a_i,
    // Edges
    output logic                                     edge_valid_o,
    output edge_item_t                               edge_o,
    input  logic       [EdgeCountW-1:0]              edge_free_i,
    input  logic                                     abandoned_i,
    output logic                                     idle_o
);

  localparam int unsigned LabelW = int'(Cfg.label_w);
  localparam int unsigned ListW = $clog2(int'(Cfg.frontier_depth)) + 1;
  localparam int unsigned ListDepth = int'(Cfg.frontier_depth);
  localparam logic [LabelW-1:0] MarkBase = LabelW'((1 << LabelW) - 8);
  localparam int unsigned StartPtrW = $clog2(StartDepth);
  typedef logic [ListW-1:0] index_t;

  // Slot ends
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

  typedef enum logic [2:0] {
    OpBfs,
    OpStart,
    OpReverse,
    OpShort,
    OpBound
  } op_e;

  typedef struct packed {
    op_e        kind;
    index_t     index;
    label_t     root;
    logic       parity;
    logic       single;
    logic       bound_here;
    logic [2:0] bound_slot;
    vctx_t      ctx;
  } op_t;

  typedef struct packed {
    vtx_t   v;
    label_t root;
    logic   parity;
    logic   single;
    logic   pair;
  } start_t;

  typedef struct packed {
    logic       committed;
    edge_item_t item;
  } edge_pick_t;

  // Where the neighbors of a step meet the one of the step ahead
  typedef struct packed {
    logic [5:0][5:0] slot_at_slot;
    logic [5:0]      slot_at_own;
    logic [5:0]      own_at_slot;
  } meet_t;

  // Layer quotient and residue by three, by comparison
  function automatic void div3(input logic [LayerW-1:0] t, output logic [3:0] quo,
                               output logic [1:0] res);
    quo = '0;
    for (int q = 1; q < 12; q++) begin
      if (t >= LayerW'(3 * q)) quo = 4'(q);
    end
    res = 2'(t - LayerW'(quo) * LayerW'(3));
  endfunction

  // Slot that points back at the vertex reached through slot s
  function automatic logic [2:0] back_slot(int unsigned s);
    return 3'((s < 4) ? 3 - s : 9 - s);
  endfunction

  // Geometry registers are read whole, a few fields at a time
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic vctx_t build_ctx(vtx_t v, logic [DistW-1:0] distance, logic basis,
                                      logic [WinLenW-1:0] num_layers, logic open_bottom,
                                      logic open_top);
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
    rho = v.y[0] ^ basis;
    corner = YW'({v.x, 1'b0}) + YW'(2) - YW'(rho);
    last_col = XW'(distance[DistW-1:1] - 1'b1);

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
      if (up ? (v.y == '0) : (v.y == YW'(distance))) ctx.slot[s].kind = EndNone;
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
    end else if (open_bottom) begin
      ctx.slot[4].kind = EndBelow;
    end

    ctx.slot[5].other = '{t: v.t + LayerW'(1), y: v.y, x: v.x};
    ctx.slot[5].bank  = vp_bank(res_above, 4'(v.y >> 1));
    ctx.slot[5].lane  = ctx.lane;
    ctx.slot[5].row   = v.y;
    ctx.slot[5].col   = YW'(v.x);
    if (v.t != LayerW'(num_layers - 1)) begin
      ctx.slot[5].kind = EndVertex;
      ctx.rd_en[ctx.slot[5].bank] = 1'b1;
      ctx.rd_addr[ctx.slot[5].bank] = vp_addr(quo_above, 4'(v.y >> 1));
    end else if (open_top) begin
      ctx.slot[5].kind = EndAbove;
    end
    return ctx;
  endfunction

  // Edge through slot s of the vertex, with the window layer that owns it
  function automatic edge_pick_t pick_edge(
      vctx_t ctx, logic [2:0] s, logic [WinLenW-1:0] commit_layers, logic [RoundW-1:0] first_layer);
    edge_pick_t pick;
    slot_ctx_t slot;
    logic [LayerW-1:0] t;
    slot = ctx.slot[s];
    pick = '0;
    t = ctx.v.t;
    pick.item.row = ctx.v.y;
    pick.item.col = YW'(ctx.v.x);
    if (s < 3'd4) begin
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
      if (s == 3'd4) t = ctx.v.t - LayerW'(1);
      pick.item.carry = t == LayerW'(commit_layers - 1);
    end
    pick.committed  = t < LayerW'(commit_layers);
    pick.item.layer = first_layer + RoundW'(t);
    pick.item.lost  = LostNone;
    return pick;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Cluster starts, popped when their step finishes
  start_t [StartDepth-1:0] starts_q;
  logic [StartPtrW:0] start_wr_q;
  logic [StartPtrW:0] start_spec_q;
  logic [StartPtrW:0] start_done_q;
  start_t start_head;

  // Search of one cluster
  logic bfs_active_q;
  logic bfs_wait_q;
  index_t bfs_start_q;
  logic bfs_parity_q;
  label_t bfs_root_q;
  logic bound_found_q;
  index_t bound_index_q;
  vtx_t bound_vtx_q;
  logic [2:0] bound_slot_q;
  index_t head_spec_q;
  index_t head_done_q;
  logic start_flight_q;

  // Reverse pass of the cluster before
  logic rev_active_q;
  index_t rev_start_q;
  index_t rev_spec_q;
  index_t rev_done_q;
  logic rev_bound_q;
  index_t rev_bound_index_q;
  vtx_t rev_bound_vtx_q;
  logic [2:0] rev_bound_slot_q;
  logic bound_spec_q;
  logic bound_done_q;
  logic rev_end;
  logic hand_over;
  logic [StartPtrW:0] start_done;
  index_t head_done;
  index_t rev_done;
  logic bound_done;

  // Visit order
  index_t tail;
  logic [2:0] append_want;
  vtx_t [3:0] append_vtx;
  logic head_hit;
  vtx_t head_vtx;
  logic rev_hit;
  vtx_t rev_vtx;
  index_t floor_index;

  // Select stage
  logic can_bfs;
  logic can_bound;
  logic can_rev;
  logic can_start;
  logic can_short;
  op_t next_op;
  logic next_valid;
  logic [VpBanks-1:0] next_may_write;
  logic select;

  // Issue stage
  logic f_valid_q;
  op_t f_op_q;
  logic [VpBanks-1:0] f_may_write_q;
  op_t issue_op;
  logic issue_valid;
  logic issue_emits;
  logic emit_room;
  logic collide;
  logic issue_ready;
  logic issue;

  // Capture stage
  logic c_valid_q;
  op_t c_op_q;
  logic [VpBanks-1:0] c_may_write_q;
  logic [3:0][2:0] c_nb_bank;
  logic [5:0][3:0] c_slot_lane;
  meet_t c_meet;

  // Evaluate stage
  logic e_valid_q;
  op_t e_op_q;
  logic [VpBanks-1:0] e_may_write_q;
  meet_t e_meet_q;
  label_t e_root_q;
  vp_vertex_t own;
  vp_vertex_t [5:0] nb;
  logic [5:0] marked;
  logic own_flipped;
  logic [5:0] complete;
  logic [5:0] unknown;
  logic [5:0] live;
  logic [5:0] cand;
  logic [5:0] take;
  logic [5:0] need;
  logic more;
  logic bound_relevant;
  logic bound_hit;
  logic [2:0] bound_slot;
  logic [2:0] pair_slot;
  logic [2:0] parent_slot;
  logic parent_valid;
  logic pending_now;
  logic guard_ok;
  logic searching;
  logic commit;
  logic squash;
  logic emit;
  logic [2:0] emit_slot;

  // Write stage
  logic w_valid_q;
  vctx_t w_ctx_q;
  logic [VpBanks-1:0] w_may_write_q;
  logic [5:0] w_take_q;
  logic w_root_q;
  logic w_flip_q;
  logic [2:0] w_parent_q;
  logic w_emit_q;
  logic [2:0] w_slot_q;
  logic [VpBanks-1:0][PairVerts-1:0] w_mark;
  logic [VpBanks-1:0][PairVerts-1:0][2:0] w_code;
  logic [VpBanks-1:0][PairVerts-1:0] w_flip;
  logic [VpBanks-1:0] wr_en;
  edge_pick_t pick;

  // Lookups. A complete edge can join two clusters next to an isolated
  // pair, whose growth counts are set at load, so a neighbor is added only
  // when its label is known to be in the cluster.
  label_t [5:0] nb_label;
  logic [5:0] known;
  logic [5:0] member;
  logic [5:0] ask;
  logic [2:0] ask_slot;
  logic find_start;
  logic find_busy;
  logic ers_busy;
  logic [5:0] ers_known;
  logic [5:0] ers_hit;
  logic [5:0][2*YW-1:0] ers_where;
  logic ers_start;

  // Start queue
  assign start_head = starts_q[start_spec_q[StartPtrW-1:0]];
  assign room_o = RoomW'(StartDepth) - RoomW'(start_wr_q - start_done_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      start_wr_q <= '0;
    end else if (clear_i) begin
      start_wr_q <= '0;
    end else if (push_i) begin
      start_wr_q <= start_wr_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (push_i) begin
      starts_q[start_wr_q[StartPtrW-1:0]] <= '{
          v: push_vtx_i,
          root: push_root_i,
          parity: push_parity_i,
          single: push_single_i,
          pair: push_pair_i
      };
    end
  end

  // Visit order list
  assign floor_index = rev_active_q ? rev_start_q : (bfs_active_q ? bfs_start_q : tail);

  bsq_peeler_order #(
      .Cfg(Cfg)
  ) u_order (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .clear_i        (clear_i),
      .append_count_i (append_want),
      .append_commit_i(commit),
      .append_vtx_i   (append_vtx),
      .tail_o         (tail),
      .head_want_i    (bfs_active_q && head_spec_q != tail),
      .head_index_i   (head_spec_q),
      .head_hit_o     (head_hit),
      .head_vtx_o     (head_vtx),
      .reverse_want_i (rev_active_q && rev_spec_q != rev_start_q),
      .reverse_index_i(rev_spec_q - 1'b1),
      .reverse_hit_o  (rev_hit),
      .reverse_vtx_o  (rev_vtx),
      .fr_rd_en_o     (fr_rd_en_o),
      .fr_rd_addr_o   (fr_rd_addr_o),
      .fr_rd_data_i   (fr_rd_data_i),
      .fr_wr_en_o     (fr_wr_en_o),
      .fr_wr_addr_o   (fr_wr_addr_o),
      .fr_wr_data_o   (fr_wr_data_o)
  );

  // Select: search steps first, then the boundary edge and the reverse pass
  // of the cluster before, then the next start. A short cluster waits until
  // every edge ahead of it has been selected, because its edge goes out at
  // once. The step is built here and registered, so the plane read of the
  // issue stage comes from flops.
  assign can_bfs = bfs_active_q && !bfs_wait_q && head_spec_q != tail && head_hit;
  assign can_bound = rev_active_q && bound_spec_q;
  assign can_rev = rev_active_q && !bound_spec_q && rev_spec_q != rev_start_q && rev_hit;
  // A start may follow in the cycle the search hands over, because a search
  // sends no edges. A short cluster has to wait for the reverse pass.
  assign can_start = start_spec_q != start_wr_q && !start_head.single && !start_head.pair &&
      (!bfs_active_q || hand_over) && !bfs_wait_q && !start_flight_q;
  assign can_short = start_spec_q != start_wr_q && (start_head.single || start_head.pair) &&
      !bfs_active_q && !start_flight_q &&
      !(rev_active_q && (bound_spec_q || rev_spec_q != rev_start_q));

  always_comb begin
    vtx_t v;
    next_op = '0;
    next_valid = 1'b1;
    v = head_vtx;
    if (can_bfs) begin
      next_op.kind  = OpBfs;
      next_op.index = head_spec_q;
    end else if (can_bound) begin
      next_op.kind = OpBound;
      next_op.bound_slot = rev_bound_slot_q;
      v = rev_bound_vtx_q;
    end else if (can_rev) begin
      next_op.kind = OpReverse;
      next_op.index = rev_spec_q - 1'b1;
      next_op.bound_here = rev_bound_q && rev_spec_q - 1'b1 == rev_bound_index_q;
      v = rev_vtx;
    end else if (can_start || can_short) begin
      next_op.kind = can_start ? OpStart : OpShort;
      next_op.index = tail;
      next_op.parity = start_head.parity;
      next_op.root = start_head.root;
      next_op.single = start_head.single;
      v = start_head.v;
    end else begin
      next_valid = 1'b0;
    end
    next_op.ctx = build_ctx(v, distance_i, basis_i, num_layers_i, open_bottom_i, open_top_i);
    if (next_op.kind == OpBound) next_op.ctx.rd_en = '0;

    // Banks the step may write: the neighbor words of a search or reverse
    // step and the own word of a start
    next_may_write = '0;
    if (next_op.kind inside {OpBfs, OpStart, OpReverse}) begin
      for (int s = 0; s < 6; s++) begin
        if (next_op.ctx.slot[s].kind == EndVertex) next_may_write[next_op.ctx.slot[s].bank] = 1'b1;
      end
    end
    if (next_op.kind == OpStart) next_may_write[next_op.ctx.bank] = 1'b1;
  end

  assign select = next_valid && !squash && (!f_valid_q || issue);

  // Issue. A read of a word in the cycle it is written returns nothing
  // usable, so a step that would read a word the write stage writes waits a
  // cycle. A bank the scan reads in this cycle is not ours either. The write
  // enables are decoded from flops, so we wait only for real writes.
  assign issue_valid = f_valid_q;
  assign issue_op = f_op_q;
  assign issue_emits = issue_op.kind inside {OpBound, OpReverse, OpShort};
  assign emit_room = 32'(edge_free_i) > 32'(c_valid_q && c_op_q.kind inside {OpBound, OpReverse,
      OpShort}) + 32'(e_valid_q && e_op_q.kind inside {OpBound, OpReverse, OpShort}) +
      32'(w_valid_q && w_emit_q);

  always_comb begin
    collide = 1'b0;
    for (int b = 0; b < VpBanks; b++) begin
      if (issue_op.ctx.rd_en[b] && wr_en[b] && w_ctx_q.rd_addr[b] == issue_op.ctx.rd_addr[b]) begin
        collide = 1'b1;
      end
    end
  end

  assign issue_ready = issue_valid && !collide && (issue_op.ctx.rd_en & bank_taken_i) == '0;
  assign issue = issue_ready && !ers_busy && !find_busy && !squash && (!issue_emits || emit_room);

  // The read goes out whether or not the step moves on, so its enable comes
  // from flops. A read that is not used, or that loses its bank to the scan,
  // does no harm. The scan waits on every word the write stage may write,
  // which keeps its read enable short too.
  assign vp_rd_en_o = issue_valid ? issue_op.ctx.rd_en : '0;
  assign vp_rd_addr_o = issue_op.ctx.rd_addr;
  assign write_may_o = w_valid_q ? w_may_write_q : '0;
  for (genvar b = 0; b < VpBanks; b++) begin : g_write_addr
    assign write_addr_o[b] = w_ctx_q.rd_addr[b];
  end

  // Capture: where the neighbors of this step meet the changes of the step
  // ahead, which is in the write stage when this one evaluates
  always_comb begin
    c_meet = '0;
    c_nb_bank = {
      c_op_q.ctx.slot[5].bank,
      c_op_q.ctx.slot[4].bank,
      c_op_q.ctx.slot[2].bank,
      c_op_q.ctx.slot[0].bank
    };
    for (int s = 0; s < 6; s++) c_slot_lane[s] = c_op_q.ctx.slot[s].lane;
    for (int s = 0; s < 6; s++) begin
      for (int a = 0; a < 6; a++) begin
        c_meet.slot_at_slot[s][a] = c_op_q.ctx.slot[s].kind == EndVertex &&
            e_op_q.ctx.slot[a].kind == EndVertex && c_op_q.ctx.slot[s].other == e_op_q.ctx.slot[a].other;
      end
      c_meet.slot_at_own[s] = c_op_q.ctx.slot[s].kind == EndVertex &&
          c_op_q.ctx.slot[s].other == e_op_q.ctx.v;
      c_meet.own_at_slot[s] = e_op_q.ctx.slot[s].kind == EndVertex &&
          e_op_q.ctx.slot[s].other == c_op_q.ctx.v;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      f_valid_q <= 1'b0;
      c_valid_q <= 1'b0;
      e_valid_q <= 1'b0;
      w_valid_q <= 1'b0;
    end else if (clear_i) begin
      f_valid_q <= 1'b0;
      c_valid_q <= 1'b0;
      e_valid_q <= 1'b0;
      w_valid_q <= 1'b0;
    end else begin
      if (squash) f_valid_q <= 1'b0;
      else if (select) f_valid_q <= 1'b1;
      else if (issue) f_valid_q <= 1'b0;
      c_valid_q <= issue;
      e_valid_q <= c_valid_q && !squash;
      w_valid_q <= commit;
    end
  end

  always_ff @(posedge clk_i) begin
    if (select) begin
      f_op_q <= next_op;
      f_may_write_q <= next_may_write;
    end
    if (issue) begin
      c_op_q <= issue_op;
      c_may_write_q <= f_may_write_q;
    end
    if (c_valid_q) begin
      e_op_q <= c_op_q;
      e_may_write_q <= c_may_write_q;
      e_meet_q <= c_meet;
      e_root_q <= (c_op_q.kind == OpBfs) ? bfs_root_q : c_op_q.root;
    end
    if (e_valid_q) begin
      w_ctx_q <= e_op_q.ctx;
      w_may_write_q <= e_may_write_q;
      w_take_q <= searching ? take : '0;
      w_root_q <= e_op_q.kind == OpStart;
      w_flip_q <= e_op_q.kind == OpReverse && pending_now && parent_valid;
      w_parent_q <= parent_slot;
      w_emit_q <= emit;
      w_slot_q <= emit_slot;
    end
  end

  // Plane words from capture to write
  bsq_peeler_hold #(
      .Cfg(Cfg)
  ) u_hold (
      .clk_i        (clk_i),
      .c_addr_i     (c_op_q.ctx.rd_addr),
      .c_bank_i     (c_op_q.ctx.bank),
      .c_lane_i     (c_op_q.ctx.lane),
      .c_nb_bank_i  (c_nb_bank),
      .c_slot_lane_i(c_slot_lane),
      .rd_data_i    (vp_rd_data_i),
      .e_own_o      (own),
      .e_nb_o       (nb),
      .e_addr_i     (e_op_q.ctx.rd_addr),
      .w_valid_i    (w_valid_q),
      .w_may_write_i(w_may_write_q),
      .w_addr_i     (w_ctx_q.rd_addr),
      .w_mark_i     (w_mark),
      .w_code_i     (w_code),
      .w_flip_i     (w_flip),
      .wr_en_o      (wr_en),
      .wr_col_o     (vp_wr_col_o),
      .wr_data_o    (vp_wr_data_o)
  );

  // Evaluate
  assign searching = e_op_q.kind inside {OpBfs, OpStart};

  // Changes of the step ahead that the held lanes do not show yet: marks on
  // our neighbors and a pending flip of our own vertex
  always_comb begin
    for (int s = 0; s < 6; s++) begin
      marked[s] = w_valid_q && ((e_meet_q.slot_at_slot[s] & w_take_q) != '0 ||
                                (e_meet_q.slot_at_own[s] && w_root_q));
    end
    own_flipped = w_valid_q && w_flip_q && e_meet_q.own_at_slot[w_parent_q];
  end

  /* verilator lint_off UNUSEDSIGNAL */
  always_comb begin
    logic [2:0] weight;
    logic plain;
    logic maybe;
    logic first_open;
    complete = '0;
    unknown = '0;
    live = '0;
    for (int s = 0; s < 6; s++) begin
      slot_ctx_t slot;
      slot   = e_op_q.ctx.slot[s];
      weight = 3'((s < 4) ? weight_space_i : weight_time_i);
      if (slot.kind == EndVertex) begin
        plain   = 3'(own.grow) + 3'(nb[s].grow) >= weight;
        maybe   = s < 4 && own.erased && nb[s].erased && !plain;
        live[s] = LabelW'(nb[s].label) < MarkBase && !marked[s];
      end else begin
        plain = slot.kind != EndNone && 3'(own.grow) >= weight;
        maybe = s < 4 && slot.kind != EndNone && own.erased && !plain;
      end
      complete[s] = plain || (maybe && ers_known[s] && ers_hit[s]);
      unknown[s]  = maybe && !ers_known[s];
    end

    // First boundary slot in order, resolved or not
    unique case (e_op_q.kind)
      OpStart: bound_relevant = e_op_q.parity;
      OpBfs:   bound_relevant = bfs_parity_q && !bound_found_q;
      OpShort: bound_relevant = e_op_q.single && e_op_q.parity;
      default: bound_relevant = 1'b0;
    endcase
    bound_hit = 1'b0;
    bound_slot = '0;
    first_open = 1'b1;
    need = '0;
    for (int s = 0; s < 6; s++) begin
      if (e_op_q.ctx.slot[s].kind inside {EndLeft, EndRight, EndBelow, EndAbove} &&
          bound_relevant && first_open) begin
        if (unknown[s]) begin
          need[s] = 1'b1;
        end else if (complete[s]) begin
          bound_hit  = 1'b1;
          bound_slot = 3'(s);
          first_open = 1'b0;
        end
      end
    end
    if (need != '0) bound_hit = 1'b0;

    // Live neighbors whose cluster is not known yet
    ask = (searching || (e_op_q.kind == OpShort && !e_op_q.single)) ? live & complete & ~known : '0;
    ask_slot = '0;
    for (int s = 5; s >= 0; s--) begin
      if (ask[s]) ask_slot = 3'(s);
    end

    // Children in slot order, four a pass with the start vertex counted
    cand = live & complete & member;
    if (searching || (e_op_q.kind == OpShort && !e_op_q.single)) need |= live & unknown;
    take = '0;
    more = 1'b0;
    append_want = '0;
    append_vtx = '0;
    pair_slot = '0;
    if (e_op_q.kind == OpStart) begin
      append_vtx[0] = e_op_q.ctx.v;
      append_want   = 3'd1;
    end
    for (int s = 5; s >= 0; s--) begin
      if (cand[s]) pair_slot = 3'(s);
    end
    for (int s = 0; s < 6; s++) begin
      if (cand[s] && searching) begin
        if (append_want < 3'd4) begin
          take[s] = 1'b1;
          append_vtx[append_want[1:0]] = e_op_q.ctx.slot[s].other;
          append_want = append_want + 3'd1;
        end else begin
          more = 1'b1;
        end
      end
    end

    // Reverse step
    parent_slot  = 3'(LabelW'(own.label) - MarkBase);
    parent_valid = LabelW'(own.label) >= MarkBase && parent_slot < 3'd6;
    pending_now  = own.pending ^ own_flipped ^ e_op_q.bound_here;
  end
  /* verilator lint_on UNUSEDSIGNAL */

  // A full list waits for the reverse pass to free entries
  assign guard_ok = 32'(index_t'(tail - floor_index)) + 32'(append_want) <= ListDepth;

  always_comb begin
    commit = 1'b0;
    if (e_valid_q) begin
      unique case (e_op_q.kind)
        OpBfs, OpStart: commit = need == '0 && ask == '0 && guard_ok;
        OpShort: commit = need == '0 && ask == '0;
        default: commit = 1'b1;
      endcase
    end
  end

  assign squash = e_valid_q && (!commit || (searching && more));

  // Edge of the step, sent from the write stage
  always_comb begin
    emit = 1'b0;
    emit_slot = parent_slot;
    unique case (e_op_q.kind)
      OpBound: begin
        emit_slot = e_op_q.bound_slot;
        emit = 1'b1;
      end
      OpReverse: emit = pending_now && parent_valid;
      OpShort: begin
        if (e_op_q.single) begin
          emit_slot = bound_slot;
          emit = bound_hit;
        end else begin
          emit_slot = pair_slot;
          emit = (own.pending ^ own_flipped) && cand != '0;
        end
      end
      default:   emit = 1'b0;
    endcase
  end

  assign pick = pick_edge(w_ctx_q, w_slot_q, commit_layers_i, first_layer_i);
  assign edge_valid_o = w_valid_q && w_emit_q && pick.committed;
  assign edge_o = pick.item;

  // Changes of the write stage per bank and lane: marks for the children and
  // the start vertex, the pending bit of the parent in the reverse pass
  always_comb begin
    w_mark = '0;
    w_code = '0;
    w_flip = '0;
    for (int b = 0; b < VpBanks; b++) begin
      for (int l = 0; l < PairVerts; l++) begin
        for (int s = 0; s < 6; s++) begin
          if (w_take_q[s] && w_ctx_q.slot[s].bank == 3'(b) && w_ctx_q.slot[s].lane == 4'(l)) begin
            w_mark[b][l] = 1'b1;
            w_code[b][l] = back_slot(s);
          end
        end
        if (w_root_q && w_ctx_q.bank == 3'(b) && w_ctx_q.lane == 4'(l)) begin
          w_mark[b][l] = 1'b1;
          w_code[b][l] = 3'(MarkRoot);
        end
        w_flip[b][l] = w_flip_q && w_ctx_q.slot[w_parent_q].bank == 3'(b) &&
            w_ctx_q.slot[w_parent_q].lane == 4'(l);
      end
    end
  end

  assign vp_wr_en_o = wr_en;
  for (genvar b = 0; b < VpBanks; b++) begin : g_wr_addr
    assign vp_wr_addr_o[b] = w_ctx_q.rd_addr[b];
  end

  // Search and reverse bookkeeping
  assign rev_end   = rev_active_q && rev_done_q == rev_start_q && !bound_done_q;
  assign hand_over = bfs_active_q && head_done_q == tail && !rev_active_q;

  // Finished steps
  always_comb begin
    start_done = start_done_q;
    head_done  = head_done_q;
    rev_done   = rev_done_q;
    bound_done = bound_done_q;
    if (commit) begin
      unique case (e_op_q.kind)
        OpStart: begin
          start_done = start_done_q + 1'b1;
          head_done  = more ? tail : tail + 1'b1;
        end
        OpBfs: if (!more) head_done = head_done_q + 1'b1;
        OpShort: start_done = start_done_q + 1'b1;
        OpReverse: rev_done = rev_done_q - 1'b1;
        OpBound: bound_done = 1'b0;
        default: ;
      endcase
    end
    if (hand_over) begin
      rev_done   = tail;
      bound_done = bfs_parity_q;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      start_spec_q <= '0;
      start_done_q <= '0;
      bfs_active_q <= 1'b0;
      bfs_wait_q <= 1'b0;
      bfs_start_q <= '0;
      bfs_parity_q <= 1'b0;
      bfs_root_q <= '0;
      bound_found_q <= 1'b0;
      bound_index_q <= '0;
      bound_vtx_q <= '0;
      bound_slot_q <= '0;
      head_spec_q <= '0;
      head_done_q <= '0;
      start_flight_q <= 1'b0;
      rev_active_q <= 1'b0;
      rev_start_q <= '0;
      rev_bound_q <= 1'b0;
      rev_bound_index_q <= '0;
      rev_bound_vtx_q <= '0;
      rev_bound_slot_q <= '0;
      rev_spec_q <= '0;
      rev_done_q <= '0;
      bound_spec_q <= 1'b0;
      bound_done_q <= 1'b0;
    end else if (clear_i) begin
      start_spec_q <= '0;
      start_done_q <= '0;
      bfs_active_q <= 1'b0;
      bfs_wait_q <= 1'b0;
      bound_found_q <= 1'b0;
      head_spec_q <= '0;
      head_done_q <= '0;
      start_flight_q <= 1'b0;
      rev_active_q <= 1'b0;
      rev_spec_q <= '0;
      rev_done_q <= '0;
      bound_spec_q <= 1'b0;
      bound_done_q <= 1'b0;
    end else begin
      if (commit && e_op_q.kind == OpStart) begin
        bfs_active_q <= 1'b1;
        bfs_start_q <= tail;
        bfs_parity_q <= e_op_q.parity;
        bfs_root_q <= e_op_q.root;
        bound_found_q <= bound_hit;
        bound_index_q <= tail;
        bound_vtx_q <= e_op_q.ctx.v;
        bound_slot_q <= bound_slot;
      end else if (commit && e_op_q.kind == OpBfs && bound_hit && bound_relevant) begin
        bound_found_q <= 1'b1;
        bound_index_q <= e_op_q.index;
        bound_vtx_q   <= e_op_q.ctx.v;
        bound_slot_q  <= bound_slot;
      end
      if (e_valid_q && searching && !guard_ok) bfs_wait_q <= 1'b1;
      else if (rev_end) bfs_wait_q <= 1'b0;

      // The finished search becomes the reverse pass
      if (hand_over) begin
        bfs_active_q <= 1'b0;
        rev_active_q <= 1'b1;
        rev_start_q <= bfs_start_q;
        rev_bound_q <= bfs_parity_q;
        rev_bound_index_q <= bound_index_q;
        rev_bound_vtx_q <= bound_vtx_q;
        rev_bound_slot_q <= bound_slot_q;
      end else if (rev_end) begin
        rev_active_q <= 1'b0;
      end

      start_done_q <= start_done;
      head_done_q  <= head_done;
      rev_done_q   <= rev_done;
      bound_done_q <= bound_done;

      // Select, or go back to the oldest unfinished step
      if (squash) begin
        start_spec_q <= start_done;
        head_spec_q <= head_done;
        rev_spec_q <= rev_done;
        bound_spec_q <= bound_done;
        start_flight_q <= 1'b0;
      end else begin
        if (hand_over) begin
          rev_spec_q   <= tail;
          bound_spec_q <= bfs_parity_q;
        end
        if (commit && e_op_q.kind == OpStart) begin
          head_spec_q <= head_done;
          start_flight_q <= 1'b0;
        end
        if (select) begin
          unique case (next_op.kind)
            OpBfs: head_spec_q <= head_spec_q + 1'b1;
            OpBound: bound_spec_q <= 1'b0;
            OpReverse: rev_spec_q <= rev_spec_q - 1'b1;
            OpStart: begin
              start_spec_q   <= start_spec_q + 1'b1;
              start_flight_q <= 1'b1;
            end
            OpShort: start_spec_q <= start_spec_q + 1'b1;
            default: ;
          endcase
        end
      end
    end
  end

  // Lookups: the evaluated step goes back and is selected again once the
  // erasure answers, or the root of its first unknown label, are in
  assign ers_start = e_valid_q && !ers_busy && need != '0 &&
      e_op_q.kind inside {OpBfs, OpStart, OpShort};
  assign find_start = e_valid_q && !ers_busy && !find_busy && need == '0 && ask != '0;

  always_comb begin
    for (int s = 0; s < 6; s++) begin
      nb_label[s]  = nb[s].label;
      ers_where[s] = {e_op_q.ctx.slot[s].row, e_op_q.ctx.slot[s].col};
    end
  end

  bsq_peeler_lookup #(
      .find_req_t(find_req_t),
      .find_rsp_t(find_rsp_t),
      .query_t   (query_t),
      .answer_t  (answer_t),
      .CacheSize (CacheSize),
      .FindTag   (FindTag),
      .LabelW    (LabelW)
  ) u_lookup (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .clear_i         (clear_i),
      .basis_i         (basis_i),
      .first_round_i   (first_round_i),
      .step_vtx_i      (e_op_q.ctx.v),
      .ers_start_i     (ers_start),
      .ers_need_i      (need),
      .ers_where_i     (ers_where),
      .ers_busy_o      (ers_busy),
      .ers_known_o     (ers_known),
      .ers_hit_o       (ers_hit),
      .ers_q_valid_o   (ers_q_valid_o),
      .ers_q_o         (ers_q_o),
      .ers_a_i         (ers_a_i),
      .labels_i        (nb_label),
      .root_i          (e_root_q),
      .known_o         (known),
      .member_o        (member),
      .find_start_i    (find_start),
      .find_label_i    (nb[ask_slot].label),
      .find_busy_o     (find_busy),
      .find_valid_o    (find_valid_o),
      .find_ready_i    (find_ready_i),
      .find_o          (find_o),
      .find_rsp_valid_i(find_rsp_valid_i),
      .find_rsp_i      (find_rsp_i)
  );

  assign idle_o = start_wr_q == start_done_q && !bfs_active_q && !rev_active_q && !f_valid_q &&
      !c_valid_q && !e_valid_q && !w_valid_q && !ers_busy && !find_busy;

  // Assertions
`ifndef SYNTHESIS
  a_start_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      push_i |-> 32'((StartPtrW + 1)'(start_wr_q - start_done_q)) < StartDepth);
  // These hold only for a window decoded from intact erasure rows. A window
  // abandoned by the ring guard may read a later round's flags, and its
  // result is dropped by the record source.
  a_one_child_of_pair :
  assert property (@(posedge clk_i) disable iff (!rst_ni || abandoned_i)
      commit && e_op_q.kind == OpShort && !e_op_q.single |-> $onehot(
      cand
  ));
  a_single_has_boundary :
  assert property (@(posedge clk_i) disable iff (!rst_ni || abandoned_i)
      commit && e_op_q.kind == OpShort && e_op_q.single |-> bound_hit);
  a_start_settled :
  assert property (@(posedge clk_i) disable iff (!rst_ni || abandoned_i)
      commit && e_op_q.kind == OpReverse && !parent_valid |-> !pending_now);
  a_reverse_marked :
  assert property (@(posedge clk_i) disable iff (!rst_ni || abandoned_i)
      commit && e_op_q.kind == OpReverse |-> LabelW'(own.label) >= MarkBase &&
      LabelW'(own.label) != MarkBase + LabelW'(MarkUntouched));
  a_odd_has_boundary :
  assert property (@(posedge clk_i) disable iff (!rst_ni || abandoned_i)
      hand_over && bfs_parity_q |-> bound_found_q);
  a_write_was_announced :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (wr_en & ~w_may_write_q) == '0);
  a_edge_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) edge_valid_o |-> edge_free_i != '0);
  a_list_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      32'(index_t'(tail - floor_index)) <= ListDepth);
  a_step_waits_in_issue :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      f_valid_q && !issue && !squash |=> f_valid_q && $stable(
      f_op_q
  ));
`else
  logic unused_abandoned;
  assign unused_abandoned = abandoned_i;
`endif

endmodule
