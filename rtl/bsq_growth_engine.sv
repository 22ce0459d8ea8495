// Growth engine: loads a window's defects and erased vertices into the vertex
// plane and the cluster table, then grows the clusters in steps over the
// frontier list until no cluster is active, and hands the result to the peeler.
// We work on one vertex at a time from the four plane words around it, one per
// bank, while the next frontier entry is fetched. A vertex with nothing to act
// on takes three cycles, or two when its label was the last one found.
module bsq_growth_engine
  import bsq_pkg::*;
#(
    parameter cfg_t Cfg = CfgDefault,
    parameter type desc_t = win_desc_t,
    parameter type item_t = load_item_t,
    parameter type alloc_req_t = uf_alloc_req_t,
    parameter type alloc_rsp_t = uf_alloc_rsp_t,
    parameter type find_req_t = uf_find_req_t,
    parameter type find_rsp_t = uf_find_rsp_t,
    parameter type merge_req_t = uf_merge_req_t,
    parameter type merge_rsp_t = uf_merge_rsp_t,
    parameter type update_t = uf_update_t,
    parameter type ers_query_t = bsq_pkg::ers_query_t,
    parameter type ers_answer_t = bsq_pkg::ers_answer_t,
    parameter type grown_t = bsq_pkg::grown_t,
    parameter type event_t = bsq_pkg::event_t,
    localparam int unsigned VpWordW = vp_word_bits(Cfg),
    localparam int unsigned VpCols = vp_cols(Cfg),
    localparam int unsigned FrDepth = int'(Cfg.frontier_depth) / 4,
    localparam int unsigned FrAddrW = $clog2(FrDepth)
) (
    input  logic                                        clk_i,
    input  logic                                        rst_ni,
    // Window start
    input  logic                                        start_i,
    input  desc_t                                       start_desc_i,
    // Load items from the defect extractor
    input  logic                                        item_valid_i,
    output logic                                        item_ready_o,
    input  item_t                                       item_i,
    // Vertex plane, client a
    output logic        [     VpBanks-1:0]              vp_rd_en_o,
    output logic        [     VpBanks-1:0][VpAddrW-1:0] vp_rd_addr_o,
    input  logic        [     VpBanks-1:0][VpWordW-1:0] vp_rd_data_i,
    output logic        [     VpBanks-1:0]              vp_wr_en_o,
    output logic        [     VpBanks-1:0][ VpCols-1:0] vp_wr_col_o,
    output logic        [     VpBanks-1:0][VpAddrW-1:0] vp_wr_addr_o,
    output logic        [     VpBanks-1:0][VpWordW-1:0] vp_wr_data_o,
    // Frontier RAM, client a
    output logic                                        fr_rd_en_o,
    output logic        [     FrAddrW-1:0]              fr_rd_addr_o,
    input  logic        [            63:0]              fr_rd_data_i,
    output logic                                        fr_wr_en_o,
    output logic        [     FrAddrW-1:0]              fr_wr_addr_o,
    output logic        [            63:0]              fr_wr_data_o,
    // Cluster table
    output logic                                        uf_clear_o,
    output logic                                        uf_alloc_valid_o,
    input  logic                                        uf_alloc_ready_i,
    output alloc_req_t                                  uf_alloc_o,
    input  logic                                        uf_alloc_rsp_valid_i,
    input  alloc_rsp_t                                  uf_alloc_rsp_i,
    output logic        [             1:0]              uf_find_valid_o,
    input  logic        [             1:0]              uf_find_ready_i,
    output find_req_t   [             1:0]              uf_find_o,
    input  logic        [             1:0]              uf_find_rsp_valid_i,
    input  find_rsp_t   [             1:0]              uf_find_rsp_i,
    output logic                                        uf_merge_valid_o,
    input  logic                                        uf_merge_ready_i,
    output merge_req_t                                  uf_merge_o,
    input  logic                                        uf_merge_rsp_valid_i,
    input  merge_rsp_t                                  uf_merge_rsp_i,
    output logic                                        uf_update_valid_o,
    input  logic                                        uf_update_ready_i,
    output update_t                                     uf_update_o,
    input  logic        [ClusterSizeW-1:0]              uf_active_count_i,
    input  logic                                        uf_oversize_i,
    // Erasure list
    output logic                                        ers_q_valid_o,
    output ers_query_t                                  ers_q_o,
    input  ers_answer_t                                 ers_a_i,
    // Result to the peeler
    output logic                                        grown_valid_o,
    input  logic                                        grown_ready_i,
    output grown_t                                      grown_o,
    output logic                                        idle_o,
    output event_t                                      event_o
);

  localparam int unsigned LabelW = int'(Cfg.label_w);
  localparam int unsigned VertexW = vertex_bits(Cfg);
  localparam int unsigned GrowAt = LabelW;
  localparam int unsigned ErasureAt = LabelW + GrowW + 1;
  localparam int unsigned ListW = $clog2(int'(Cfg.frontier_depth));
  localparam label_t Untouched = label_mark(Cfg, MarkUntouched);
  localparam int unsigned AheadDepth = 6;

  typedef enum logic [4:0] {
    StIdle,
    StLoadItem,
    StLoadWords,
    StLoadPair,
    StLoadAlloc,
    StLoadWrite,
    StDrain,
    StFence,
    StFenceWait,
    StStep,
    StFetch,
    StFetchData,
    StRead,
    StWords,
    StFind,
    StFindWait,
    StHit,
    StNext,
    StSlots,
    StErasureWait,
    StMergeWait,
    StDone
  } state_e;

  state_e                        state_q;
  state_e                        state_d;

  // Window state
  desc_t                         desc_q;
  logic                          load_mode_q;
  item_t                         item_q;
  vtx_t                          vertex_q;
  label_t                        root_q;
  logic   [    9:0]              clusters_q;
  lost_e                         lost_q;
  logic                          oversize_lost;
  logic   [ListW:0]              step_left_q;
  logic   [    5:0]              done_q;
  logic   [    5:0]              queried_q;
  logic   [    5:0]              erased_q;
  logic   [    2:0]              query_slot_q;
  logic   [    3:0]              dirty_q;
  logic   [    3:0][VpWordW-1:0] word_q;
  logic   [    3:0][        2:0] word_bank_q;
  logic   [    3:0][VpAddrW-1:0] word_addr_q;

  // Vertex fields. The label argument is wider than a field in small builds.
  /* verilator lint_off UNUSEDSIGNAL */
  // Lanes are picked with one-hot selects, because a shift by a variable
  // multiple of the field width costs a barrel shifter per use
  function automatic logic [VertexW-1:0] field(logic [VpWordW-1:0] word, logic [3:0] lane);
    vp_vertex_t vertex;
    vertex = vp_get(Cfg, vp_word_t'(word), lane);
    return {vertex.erased, vertex.pending, vertex.grow, vertex.label[LabelW-1:0]};
  endfunction

  function automatic label_t field_label(logic [VpWordW-1:0] word, logic [3:0] lane);
    logic [VertexW-1:0] picked;
    picked = field(word, lane);
    return label_t'(picked[LabelW-1:0]);
  endfunction

  function automatic logic [GrowW-1:0] field_grow(logic [VpWordW-1:0] word, logic [3:0] lane);
    logic [VertexW-1:0] picked;
    picked = field(word, lane);
    return picked[GrowAt+:GrowW];
  endfunction

  function automatic logic field_erasure(logic [VpWordW-1:0] word, logic [3:0] lane);
    logic [VertexW-1:0] picked;
    picked = field(word, lane);
    return picked[ErasureAt];
  endfunction

  function automatic logic [VpWordW-1:0] set_vertex(logic [VpWordW-1:0] word, logic [3:0] lane,
                                                    label_t label, logic [GrowW-1:0] grow,
                                                    logic pending, logic erasure);
    return VpWordW'(vp_set(
        Cfg,
        vp_word_t'(word),
        lane,
        '{erased: erasure, pending: pending, grow: grow, label: label}
    ));
  endfunction

  function automatic logic [VpWordW-1:0] set_grow(logic [VpWordW-1:0] word, logic [3:0] lane,
                                                  logic [GrowW-1:0] grow);
    vp_vertex_t vertex;
    vertex = vp_get(Cfg, vp_word_t'(word), lane);
    return VpWordW'(vp_set_state(Cfg, vp_word_t'(word), lane, grow, vertex.pending, vertex.erased));
  endfunction

  /* verilator lint_on UNUSEDSIGNAL */

  function automatic logic [GrowW-1:0] half_weight(logic [WeightW-1:0] weight);
    return GrowW'((3'(weight) + 3'd1) >> 1);
  endfunction

  // Neighbor slots of the current vertex
  slot_info_t [5:0]              slots;
  logic       [3:0]              nbr_word_en;
  logic       [3:0][        2:0] nbr_word_bank;
  logic       [3:0][VpAddrW-1:0] nbr_word_addr;

  bsq_growth_neighbors u_neighbors (
      .vertex_i     (vertex_q),
      .basis_i      (desc_q.basis),
      .distance_i   (desc_q.cfg.distance),
      .num_layers_i (desc_q.num_layers),
      .open_bottom_i(desc_q.open_bottom),
      .open_top_i   (desc_q.open_top),
      .slots_o      (slots),
      .word_en_o    (nbr_word_en),
      .word_bank_o  (nbr_word_bank),
      .word_addr_o  (nbr_word_addr)
  );

  // Entries fetched ahead while the current one is worked on
  logic                                  next_valid;
  vtx_t                                  next_vertex;
  logic                                  take_next;
  logic                                  ahead_found;
  label_t                                ahead_label;
  label_t                                ahead_root;
  logic                                  ahead_active;
  logic                                  ahead_rd_req;
  logic       [        2:0]              ahead_rd_bank;
  logic       [VpAddrW-1:0]              ahead_rd_addr;
  logic                                  ahead_rd_grant;
  logic                                  ahead_stale;
  logic                                  plane_busy;
  logic       [        3:0]              ahead_count;
  logic       [        3:0]              next_word_en;
  logic       [        3:0][        2:0] next_word_bank;
  logic       [        3:0][VpAddrW-1:0] next_word_addr;

  // At load the same lookup gives the words of the item being accepted
  vtx_t                                  item_vertex;
  logic                                  load_take;
  slot_info_t [        5:0]              unused_next_slots;

  assign item_vertex = '{t: item_i.t, y: item_i.y, x: item_i.x};

  bsq_growth_neighbors u_next_neighbors (
      .vertex_i     (load_mode_q ? item_vertex : next_vertex),
      .basis_i      (desc_q.basis),
      .distance_i   (desc_q.cfg.distance),
      .num_layers_i (desc_q.num_layers),
      .open_bottom_i(desc_q.open_bottom),
      .open_top_i   (desc_q.open_top),
      .slots_o      (unused_next_slots),
      .word_en_o    (next_word_en),
      .word_bank_o  (next_word_bank),
      .word_addr_o  (next_word_addr)
  );

  // Frontier list
  logic           list_clear;
  logic           list_push;
  vtx_t           list_push_entry;
  logic           list_full;
  logic           list_full_held;
  logic           list_pop;
  logic           list_pop_valid;
  vtx_t           list_pop_entry;
  logic [ListW:0] list_count;

  bsq_growth_frontier #(
      .Cfg(Cfg)
  ) u_frontier (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clear_i     (list_clear),
      .push_i      (list_push && !list_full_held),
      .push_entry_i(list_push_entry),
      .full_o      (list_full),
      .pop_i       (list_pop),
      .pop_valid_o (list_pop_valid),
      .pop_entry_o (list_pop_entry),
      .count_o     (list_count),
      .fr_rd_en_o  (fr_rd_en_o),
      .fr_rd_addr_o(fr_rd_addr_o),
      .fr_rd_data_i(fr_rd_data_i),
      .fr_wr_en_o  (fr_wr_en_o),
      .fr_wr_addr_o(fr_wr_addr_o),
      .fr_wr_data_o(fr_wr_data_o)
  );

  // Entries held ahead still count as part of the list

  assign list_full_held = list_full ||
      (ListW + 2)'(list_count) + (ListW + 2)'(ahead_count) >= (ListW + 2)'(Cfg.frontier_depth);

  // Words of the current vertex: as read, as judged and as written
  logic   [      3:0]                write_word;
  logic   [      3:0][  VpWordW-1:0] word_next;
  logic   [      3:0]                dirty_next;
  logic   [      3:0][  VpWordW-1:0] words_in;
  logic   [      3:0][  VpWordW-1:0] words_cur;
  logic   [      3:0]                last_wr_q;
  logic   [      3:0][          2:0] last_bank_q;
  logic   [      3:0][  VpAddrW-1:0] last_addr_q;

  // Own vertex and slot state
  logic   [GrowW-1:0]                self_grow;
  logic                              self_erasure;
  label_t                            self_label;
  logic   [      5:0]                slot_vertex;
  logic   [      5:0]                slot_untouched;
  logic   [      5:0]                slot_complete;
  logic   [      5:0]                slot_need_query;
  logic   [      5:0]                slot_need_action;
  logic   [      5:0]                slot_pick;
  logic   [      2:0]                pick;
  logic                              pick_any;
  logic   [      5:0][LabelWMax-1:0] slot_label;
  logic                              all_complete;
  logic                              found;
  label_t                            found_root;
  logic                              found_active;
  logic                              cache_valid_q;
  label_t                            cache_label_q;
  label_t                            cache_root_q;
  logic                              cache_active_q;
  logic                              cache_hit;
  label_t                            words_label;
  logic                              grow_bump;
  logic   [GrowW-1:0]                grow_used;
  label_t                            root_used;
  logic   [      5:0]                done_used;
  logic   [      5:0]                queried_used;

  always_comb begin
    self_label = field_label(word_q[0], vp_lane(vertex_q.y, vertex_q.x));
    self_grow = field_grow(word_q[0], vp_lane(vertex_q.y, vertex_q.x));
    self_erasure = field_erasure(word_q[0], vp_lane(vertex_q.y, vertex_q.x));

    // The root of the entry comes from the table or, for the label found last,
    // from the cache. In that cycle the slots are judged with g already raised.
    found = (state_q == StFindWait && uf_find_rsp_valid_i[0]) || state_q == StHit;
    found_root = state_q == StHit ? cache_root_q : uf_find_rsp_i[0].root;
    found_active = state_q == StHit ? cache_active_q :
        uf_find_rsp_i[0].attr.parity && !uf_find_rsp_i[0].attr.boundary;
    grow_bump = found && found_active;
    grow_used = grow_bump && self_grow != 2'd3 ? self_grow + 1'b1 : self_grow;
    root_used = grow_bump ? found_root : root_q;
    done_used = grow_bump ? '0 : done_q;
    queried_used = grow_bump ? '0 : queried_q;

    all_complete = 1'b1;
    for (int slot = 0; slot < 6; slot++) begin
      automatic logic exists = slots[slot].exists;
      automatic logic boundary = slots[slot].boundary;
      automatic logic space = slots[slot].space;
      automatic logic [3:0] lane = slots[slot].lane;
      automatic
      logic [VpWordW-1:0]
      word = words_cur[slot<4?{1'b0, slots[slot].word[0]} : 2'(slot-2)];
      automatic logic [VertexW-1:0] other = field(word, lane);
      automatic logic [GrowW:0] support;
      automatic logic [WeightW-1:0] weight;
      automatic logic other_erasure;

      slot_vertex[slot] = exists && !boundary;
      slot_label[slot] = label_t'(other[LabelW-1:0]);
      slot_untouched[slot] = slot_label[slot] == Untouched;
      other_erasure = slot_vertex[slot] && other[ErasureAt];
      support = (GrowW + 1)'(grow_used) +
          (slot_vertex[slot] ? (GrowW + 1)'(other[GrowAt+:GrowW]) : '0);
      weight = space ? desc_q.cfg.weight_space : desc_q.cfg.weight_time;
      if (space && queried_used[slot] && erased_q[slot]) weight = '0;

      if (load_mode_q) begin
        // At load only erased edges count: up slots, and boundaries below
        slot_need_query[slot] = exists && slot < 4 && !queried_used[slot] &&
            (boundary || (slot < 2 && other_erasure));
        slot_complete[slot] = queried_used[slot] && erased_q[slot];
        slot_need_action[slot] = slot_complete[slot] && !done_used[slot] &&
            (boundary || slot_label[slot] != root_used);
      end else begin
        slot_need_query[slot] = exists && space && self_erasure && !queried_used[slot] &&
            (boundary || other_erasure) && support < (GrowW + 1)'(desc_q.cfg.weight_space);
        slot_complete[slot] = support >= (GrowW + 1)'(weight);
        slot_need_action[slot] = exists && slot_complete[slot] && !done_used[slot] &&
            (boundary || slot_label[slot] != root_used);
        if (exists && !slot_complete[slot]) all_complete = 1'b0;
      end
    end

    slot_pick = (slot_need_query | slot_need_action) & ~done_used;
    pick_any  = |slot_pick;
    pick      = '0;
    for (int slot = 5; slot >= 0; slot--) begin
      if (slot_pick[slot]) pick = 3'(slot);
    end
  end

  // Plane access

  always_comb begin
    vp_rd_en_o   = '0;
    vp_rd_addr_o = '0;
    vp_wr_en_o   = '0;
    vp_wr_col_o  = '1;
    vp_wr_addr_o = '0;
    vp_wr_data_o = '0;
    if (state_q == StRead) begin
      for (int index = 0; index < 4; index++) begin
        if (nbr_word_en[index]) begin
          vp_rd_en_o[nbr_word_bank[index]]   = 1'b1;
          vp_rd_addr_o[nbr_word_bank[index]] = nbr_word_addr[index];
        end
      end
    end
    if (take_next || load_take) begin
      for (int index = 0; index < 4; index++) begin
        if (next_word_en[index]) begin
          vp_rd_en_o[next_word_bank[index]]   = 1'b1;
          vp_rd_addr_o[next_word_bank[index]] = next_word_addr[index];
        end
      end
    end
    if (ahead_rd_grant) begin
      vp_rd_en_o[ahead_rd_bank]   = 1'b1;
      vp_rd_addr_o[ahead_rd_bank] = ahead_rd_addr;
    end
    for (int index = 0; index < 4; index++) begin
      if (write_word[index]) begin
        vp_wr_en_o[word_bank_q[index]]   = 1'b1;
        vp_wr_addr_o[word_bank_q[index]] = word_addr_q[index];
        vp_wr_data_o[word_bank_q[index]] = word_next[index];
      end
    end
  end

  // A read in the cycle of a write to the same word returns X. The words
  // written in the read cycle are still in word_q, so they are taken from there.
  always_comb begin
    for (int index = 0; index < 4; index++) begin
      words_in[index] = vp_rd_data_i[word_bank_q[index]];
      for (int last = 0; last < 4; last++) begin
        if (last_wr_q[last] && last_bank_q[last] == word_bank_q[index] &&
            last_addr_q[last] == word_addr_q[index]) begin
          words_in[index] = word_q[last];
        end
      end
    end
    words_cur = state_q == StLoadWords ? words_in : word_q;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_wr_q <= '0;
    end else begin
      last_wr_q <= write_word;
    end
  end

  always_ff @(posedge clk_i) begin
    last_bank_q <= word_bank_q;
    last_addr_q <= word_addr_q;
  end

  // Control
  label_t                            alloc_label;
  logic                              clusters_full;
  uf_attr_t                          alloc_attr;
  logic                              commit_self;
  logic                              commit_other;
  logic     [      2:0]              pair_slot;
  logic     [GrowW-1:0]              pair_grow;
  logic     [      3:0][VpWordW-1:0] pair_words;
  update_t                           pair_update;
  logic                              item_done;
  vtx_t                              other_vertex;

  always_comb begin
    commit_self = vertex_q.t < desc_q.commit_layers;
    commit_other = slots[pick].t < desc_q.commit_layers;
    alloc_attr = '{
        size: ClusterSizeW'(1),
        parity: item_q.defect,
        boundary: 1'b0,
        commit: commit_self
    };
    alloc_label = label_t'(clusters_q);
    clusters_full = clusters_q == Cfg.cluster_cap;

    // Partner of the later defect of a pair
    unique case (item_q.pair)
      PairUpLeft: pair_slot = 3'(SlotUpLeft);
      PairUpRight: pair_slot = 3'(SlotUpRight);
      default: pair_slot = 3'(SlotBelow);
    endcase
    pair_grow =
        half_weight(pair_slot == 3'(SlotBelow) ? desc_q.cfg.weight_time : desc_q.cfg.weight_space);
    pair_update = '{
        label: slot_label[pair_slot],
        add_size: 1'b1,
        flip_parity: 1'b1,
        set_boundary: 1'b0,
        set_commit: commit_self
    };
    pair_words = words_cur;
    pair_words[slots[pair_slot].word] =
        set_grow(pair_words[slots[pair_slot].word], slots[pair_slot].lane, pair_grow);
    pair_words[0] = set_vertex(
      pair_words[0],
      vp_lane(
        vertex_q.y, vertex_q.x
      ),
      slot_label[pair_slot],
      pair_grow,
      1'b1,
      item_q.erased
    );

    // Vertex at the other end of the picked slot
    other_vertex.t = slots[pick].t;
    other_vertex.y = pick < 3'd2 ? vertex_q.y - 1'b1 :
        (pick < 3'd4 ? vertex_q.y + 1'b1 : vertex_q.y);
    other_vertex.x = slots[pick].lane[XW-1:0];
  end

  // Last label found. Unions and boundary marks may change any root's
  // activity, so they clear it. Absorbs leave it valid.
  assign words_label = field_label(words_in[0], vp_lane(vertex_q.y, vertex_q.x));
  assign cache_hit   = cache_valid_q && cache_label_q == words_label;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cache_valid_q <= 1'b0;
    end else if (state_q == StIdle || (uf_merge_valid_o && uf_merge_ready_i) ||
                 (uf_update_valid_o && uf_update_ready_i &&
                  (uf_update_o.set_boundary || uf_update_o.flip_parity))) begin
      cache_valid_q <= 1'b0;
    end else if ((state_q == StFindWait && uf_find_rsp_valid_i[0]) ||
                 (take_next && ahead_found)) begin
      cache_valid_q <= 1'b1;
    end
  end

  // An entry looked up ahead fills the cache as it is taken
  always_ff @(posedge clk_i) begin
    if (take_next && ahead_found) begin
      cache_label_q  <= ahead_label;
      cache_root_q   <= ahead_root;
      cache_active_q <= ahead_active;
    end else if (state_q == StFindWait && uf_find_rsp_valid_i[0]) begin
      cache_label_q  <= self_label;
      cache_root_q   <= uf_find_rsp_i[0].root;
      cache_active_q <= found_active;
    end
  end

  // Lookups ahead

  assign ahead_stale = (uf_merge_valid_o && uf_merge_ready_i) ||
      (uf_update_valid_o && uf_update_ready_i &&
       (uf_update_o.set_boundary || uf_update_o.flip_parity));

  always_comb begin
    plane_busy = take_next || load_take || state_q == StRead || load_mode_q;
    for (int index = 0; index < 4; index++) begin
      if (write_word[index] && word_bank_q[index] == ahead_rd_bank &&
          word_addr_q[index] == ahead_rd_addr) begin
        plane_busy = 1'b1;
      end
    end
    ahead_rd_grant = ahead_rd_req && !plane_busy;
  end

  bsq_growth_ahead #(
      .Cfg(Cfg)
  ) u_ahead (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .clear_i         (state_q == StIdle && start_i),
      .enable_i        (!load_mode_q && state_q != StIdle && state_q != StDone),
      .push_i          (list_pop_valid && state_q != StFetchData),
      .push_vertex_i   (list_pop_entry),
      .take_i          (take_next),
      .count_o         (ahead_count),
      .head_vertex_o   (next_vertex),
      .head_found_o    (ahead_found),
      .head_label_o    (ahead_label),
      .head_root_o     (ahead_root),
      .head_active_o   (ahead_active),
      .rd_req_o        (ahead_rd_req),
      .rd_bank_o       (ahead_rd_bank),
      .rd_addr_o       (ahead_rd_addr),
      .rd_grant_i      (ahead_rd_grant),
      .rd_data_i       (vp_rd_data_i),
      .stale_i         (ahead_stale),
      .find_valid_o    (uf_find_valid_o[1]),
      .find_ready_i    (uf_find_ready_i[1]),
      .find_o          (uf_find_o[1]),
      .find_rsp_valid_i(uf_find_rsp_valid_i[1]),
      .find_rsp_i      (uf_find_rsp_i[1])
  );

  assign next_valid = ahead_count != '0;

  // Slot actions run in StSlots and in the cycle an active root is found
  logic slot_act;

  assign slot_act = pick_any && (state_q == StSlots || grow_bump);

  // Prefetch of the next entry of this step, and where to go after an entry
  logic   prefetch;
  state_e next_state;

  always_comb begin
    prefetch = !load_mode_q && ahead_count + 4'(list_pop_valid) < 4'(AheadDepth) &&
        step_left_q != '0 && state_q inside {StWords, StFind, StFindWait, StHit, StNext, StSlots,
        StErasureWait, StMergeWait};
    if (next_valid) next_state = StWords;
    else if (list_pop_valid) next_state = StNext;
    else next_state = StFetch;
  end

  always_comb begin
    state_d = state_q;
    item_ready_o = 1'b0;
    uf_clear_o = 1'b0;
    uf_alloc_valid_o = 1'b0;
    uf_alloc_o = '{attr: alloc_attr};
    uf_find_valid_o[0] = 1'b0;
    uf_find_o[0] = '0;
    uf_merge_valid_o = 1'b0;
    uf_merge_o = '{label_a: root_used, label_b: slot_label[pick]};
    uf_update_valid_o = 1'b0;
    uf_update_o = '0;
    ers_q_valid_o = 1'b0;
    ers_q_o = '{
        round: desc_q.first_round + RoundW'(vertex_q.t),
        basis: desc_q.basis,
        row: slots[pick].row,
        col: slots[pick].col
    };
    list_clear = 1'b0;
    list_push = 1'b0;
    list_push_entry = vertex_q;
    list_pop = prefetch;
    write_word = '0;
    word_next = word_q;
    dirty_next = dirty_q;
    grown_valid_o = 1'b0;
    take_next = 1'b0;
    load_take = 1'b0;
    item_done = 1'b0;
    event_o = '0;
    if (state_q == StLoadWords) word_next = words_in;

    unique case (state_q)
      StIdle: begin
        if (start_i) begin
          uf_clear_o = 1'b1;
          list_clear = 1'b1;
          state_d    = StLoadItem;
        end
      end

      // Load: a plain item is written in the cycle its words arrive, and the
      // next item is accepted in the same cycle
      StLoadItem: begin
        item_ready_o = 1'b1;
        if (item_valid_i) begin
          if (!item_i.defect && !item_i.erased) begin
            state_d = item_i.last ? StFence : StLoadItem;
          end else begin
            load_take = 1'b1;
            state_d   = StLoadWords;
          end
        end
      end
      StLoadWords: begin
        if (item_q.pair != PairNone) begin
          // The later defect of a pair joins its partner's cluster
          uf_update_valid_o = 1'b1;
          uf_update_o = pair_update;
          if (uf_update_ready_i) begin
            word_next  = pair_words;
            write_word = 4'b0001 | (4'b0001 << slots[pair_slot].word);
            item_done  = 1'b1;
          end else begin
            state_d = StLoadPair;
          end
        end else if (clusters_full) begin
          event_o.fault_clusters = 1'b1;
          state_d = item_q.last ? StDone : StDrain;
        end else begin
          uf_alloc_valid_o = 1'b1;
          if (uf_alloc_ready_i) begin
            word_next[0] = set_vertex(
              words_in[0],
              vp_lane(
                vertex_q.y, vertex_q.x
              ),
              alloc_label,
              '0,
              item_q.defect,
              item_q.erased
            );
            write_word = 4'b0001;
            item_done = 1'b1;
          end else begin
            state_d = StLoadAlloc;
          end
        end

        // A plain item is done in this cycle, and the next one is taken
        if (item_done) begin
          list_push = 1'b1;
          if (list_full_held) begin
            state_d = item_q.last ? StDone : StDrain;
          end else if (item_q.erased) begin
            state_d = StSlots;
          end else if (item_q.last) begin
            state_d = StFence;
          end else begin
            item_ready_o = 1'b1;
            if (!item_valid_i) begin
              state_d = StLoadItem;
            end else if (!item_i.defect && !item_i.erased) begin
              state_d = item_i.last ? StFence : StLoadItem;
            end else begin
              load_take = 1'b1;
              state_d   = StLoadWords;
            end
          end
        end
      end
      StLoadPair: begin
        uf_update_valid_o = 1'b1;
        uf_update_o = pair_update;
        if (uf_update_ready_i) begin
          word_next  = pair_words;
          dirty_next = 4'b0001 | (4'b0001 << slots[pair_slot].word);
          state_d    = StLoadWrite;
        end
      end
      StLoadAlloc: begin
        uf_alloc_valid_o = 1'b1;
        if (uf_alloc_ready_i) begin
          word_next[0] = set_vertex(
            word_q[0],
            vp_lane(
              vertex_q.y, vertex_q.x
            ),
            alloc_label,
            '0,
            item_q.defect,
            item_q.erased
          );
          dirty_next[0] = 1'b1;
          state_d = StLoadWrite;
        end
      end
      StLoadWrite: begin
        write_word = dirty_q;
        dirty_next = '0;
        list_push  = 1'b1;
        if (list_full_held) begin
          state_d = item_q.last ? StDone : StDrain;
        end else if (item_q.erased) begin
          state_d = StSlots;
        end else begin
          state_d = item_q.last ? StFence : StLoadItem;
        end
      end
      StDrain: begin
        item_ready_o = 1'b1;
        if (item_valid_i && item_i.last) state_d = StDone;
      end

      // Step boundary: a find drains the table, then the active count is exact
      StFence: begin
        if (clusters_q == '0) begin
          state_d = StDone;
        end else begin
          uf_find_valid_o[0] = 1'b1;
          uf_find_o[0]       = '{label: '0, tag: '0};
          if (uf_find_ready_i[0]) state_d = StFenceWait;
        end
      end
      StFenceWait: begin
        if (uf_find_rsp_valid_i[0]) state_d = StStep;
      end
      StStep: begin
        if (uf_active_count_i == '0 || list_count == '0) begin
          state_d = StDone;
        end else begin
          event_o.growth_step = 1'b1;
          state_d = StFetch;
        end
      end

      // Growth: one frontier entry at a time
      StFetch: begin
        if (step_left_q == '0) begin
          state_d = StFence;
        end else begin
          list_pop = 1'b1;
          state_d  = StFetchData;
        end
      end
      StFetchData: state_d = StRead;
      StRead: state_d = StWords;
      StWords: begin
        if (cache_hit) begin
          state_d = StHit;
        end else begin
          uf_find_valid_o[0] = 1'b1;
          uf_find_o[0] = '{label: words_label, tag: '0};
          state_d = uf_find_ready_i[0] ? StFindWait : StFind;
        end
      end
      StFind: begin
        uf_find_valid_o[0] = 1'b1;
        uf_find_o[0]       = '{label: self_label, tag: '0};
        if (uf_find_ready_i[0]) state_d = StFindWait;
      end
      StFindWait, StHit: begin
        if (found) begin
          if (found_active) begin
            word_next[0]  = set_grow(word_q[0], vp_lane(vertex_q.y, vertex_q.x), grow_used);
            dirty_next[0] = 1'b1;
            if (pick_any) begin
              state_d = StSlots;
            end else begin
              // Nothing to act on: write the raised g back at once
              write_word = dirty_q | 4'b0001;
              dirty_next = '0;
              list_push  = !all_complete;
              if (list_push && list_full_held) begin
                state_d = StDone;
              end else begin
                take_next = next_valid;
                state_d   = next_state;
              end
            end
          end else begin
            list_push = 1'b1;
            take_next = next_valid;
            state_d   = next_state;
          end
        end
      end
      StNext: begin
        take_next = next_valid;
        state_d   = next_state;
      end

      // Slots in slot order, at load only the erased edges
      StSlots: begin
        if (!pick_any && load_mode_q) begin
          state_d = item_q.last ? StFence : StLoadItem;
        end else if (!pick_any) begin
          // All slots done: write the words back and take the next entry
          write_word = dirty_q;
          dirty_next = '0;
          list_push  = !all_complete;
          if (list_push && list_full_held) begin
            state_d = StDone;
          end else begin
            take_next = next_valid;
            state_d   = next_state;
          end
        end
      end
      StErasureWait: state_d = StSlots;
      StMergeWait: begin
        if (uf_merge_rsp_valid_i) state_d = StSlots;
      end
      StDone: begin
        grown_valid_o = 1'b1;
        if (grown_ready_i) state_d = StIdle;
      end
      default: state_d = StIdle;
    endcase

    // Action on the first slot that needs one, also in the cycle the root
    // comes back
    if (slot_act) begin
      if (slot_need_query[pick]) begin
        ers_q_valid_o = 1'b1;
        state_d = StErasureWait;
      end else if (slots[pick].boundary) begin
        uf_update_valid_o = 1'b1;
        uf_update_o = '{
            label: root_used,
            add_size: 1'b0,
            flip_parity: 1'b0,
            set_boundary: 1'b1,
            set_commit: 1'b0
        };
      end else if (slot_untouched[pick]) begin
        uf_update_valid_o = 1'b1;
        uf_update_o = '{
            label: root_used,
            add_size: 1'b1,
            flip_parity: 1'b0,
            set_boundary: 1'b0,
            set_commit: commit_other
        };
        if (uf_update_ready_i) begin
          list_push = 1'b1;
          list_push_entry = other_vertex;
          word_next[slots[pick].word] =
              set_vertex(word_next[slots[pick].word], slots[pick].lane, root_used, '0, 1'b0, 1'b0);
          dirty_next[slots[pick].word] = 1'b1;
          if (list_full_held) state_d = StDone;
        end
      end else begin
        uf_merge_valid_o = 1'b1;
        if (uf_merge_ready_i) state_d = StMergeWait;
      end
    end

    if (take_next) dirty_next = '0;
    event_o.fault_frontier = (list_push && list_full_held) ||
        (grown_valid_o && grown_ready_i && oversize_lost);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q      <= StIdle;
      load_mode_q  <= 1'b0;
      lost_q       <= LostNone;
      clusters_q   <= '0;
      step_left_q  <= '0;
      query_slot_q <= '0;
      done_q       <= '0;
      queried_q    <= '0;
      erased_q     <= '0;
      dirty_q      <= '0;
    end else begin
      state_q <= state_d;
      dirty_q <= dirty_next;

      if (state_q == StIdle && start_i) begin
        load_mode_q <= 1'b1;
        lost_q      <= LostNone;
        clusters_q  <= '0;
      end
      if (uf_alloc_valid_o && uf_alloc_ready_i) clusters_q <= clusters_q + 1'b1;
      if (event_o.fault_clusters) lost_q <= LostClusters;
      if (list_push && list_full_held) lost_q <= LostFrontier;
      if (state_q == StFence) load_mode_q <= 1'b0;
      if (state_q == StStep && state_d == StFetch) begin
        step_left_q <= list_count;
      end
      if (list_pop) step_left_q <= step_left_q - 1'b1;

      // Slot bookkeeping of the current vertex
      if (state_q == StLoadWords || state_q == StLoadWrite || grow_bump) begin
        done_q    <= '0;
        queried_q <= '0;
        erased_q  <= '0;
      end
      if (slot_act) begin
        if (slot_need_query[pick]) begin
          queried_q[pick] <= 1'b1;
          query_slot_q    <= pick;
        end else if (slots[pick].boundary || slot_untouched[pick]) begin
          if (uf_update_ready_i) done_q[pick] <= 1'b1;
        end else if (uf_merge_ready_i) begin
          done_q[pick] <= 1'b1;
        end
      end
      if (state_q == StErasureWait) erased_q[query_slot_q] <= ers_a_i.hit;
    end
  end

  // Datapath registers
  always_ff @(posedge clk_i) begin
    if (state_q == StIdle && start_i) desc_q <= start_desc_i;
    if (load_take) begin
      item_q   <= item_i;
      vertex_q <= item_vertex;
    end
    if (list_pop_valid && state_q == StFetchData) vertex_q <= list_pop_entry;
    if (take_next) vertex_q <= next_vertex;
    if (state_q == StRead) begin
      word_bank_q <= nbr_word_bank;
      word_addr_q <= nbr_word_addr;
    end
    if (take_next || load_take) begin
      word_bank_q <= next_word_bank;
      word_addr_q <= next_word_addr;
    end
    if (state_q == StWords) begin
      word_q <= words_in;
    end else begin
      word_q <= word_next;
    end

    // Root of the current vertex's cluster
    if (uf_alloc_valid_o && uf_alloc_ready_i) root_q <= alloc_label;
    if (found) root_q <= found_root;
    if (state_q == StMergeWait && uf_merge_rsp_valid_i) root_q <= uf_merge_rsp_i.root;
  end

  assign oversize_lost = lost_q == LostNone && uf_oversize_i;

  // A window whose cluster outgrew the frontier memory is lost here, before
  // the peel has sent any edge of it
  assign grown_o = '{
          desc: desc_q,
          clusters: clusters_q,
          lost: oversize_lost ? LostFrontier : lost_q
      };
  assign idle_o = state_q == StIdle;

  // Labels are counted here, so the table's allocation answer is not needed
  logic unused_inputs;
  assign unused_inputs = ^{uf_alloc_rsp_valid_i, uf_alloc_rsp_i, uf_merge_rsp_i.absorbed,
                           uf_merge_rsp_i.joined, uf_merge_rsp_i.attr, item_q.t, item_q.y,
                           item_q.x};

`ifndef SYNTHESIS
  // Cycles per phase of every window, printed with +bsq_engine_cycles
  int unsigned load_cycles;
  int unsigned grow_cycles;
  int unsigned steps;

  always_ff @(posedge clk_i) begin
    if (state_q == StIdle) begin
      load_cycles <= 0;
      grow_cycles <= 0;
      steps       <= 0;
    end else if (state_q != StDone) begin
      if (load_mode_q) load_cycles <= load_cycles + 1;
      else grow_cycles <= grow_cycles + 1;
      if (event_o.growth_step) steps <= steps + 1;
    end
    if (state_q != StDone && state_d == StDone && $test$plusargs("bsq_engine_cycles")) begin
      $display(
          "bsq_growth_engine: basis %0d window %0d: load %0d cycles, growth %0d cycles, %0d steps, %0d clusters, lost %0d",
          desc_q.basis, desc_q.index, load_cycles, grow_cycles, steps, clusters_q, lost_q);
    end
  end

  // Assertions
  a_start_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) start_i |-> state_q == StIdle);
  a_alloc_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      uf_alloc_rsp_valid_i |-> !uf_alloc_rsp_i.full);
  a_grown_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      grown_valid_o && !grown_ready_i |=> grown_valid_o && $stable(
      grown_o
  ));
  a_item_ready_states :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      item_ready_o |-> state_q == StLoadItem || state_q == StLoadWords || state_q == StDrain);
  a_pop_in_step :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      list_pop |-> !load_mode_q && step_left_q != '0);
  a_one_read_source :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(take_next && load_take) && !((take_next || load_take) && state_q == StRead));
`endif

endmodule
