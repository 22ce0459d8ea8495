// Grow-phase pipeline of the growth engine. Frontier entries enter one a
// cycle, read their four plane words at once, look up their root in the
// cluster table and are judged in the evaluate stage, which raises g, absorbs
// untouched neighbors, appends fusion entries and pushes entries back. We keep
// only the plane columns an entry can write (its own state column and the
// label columns of its neighbors' rows) plus the neighbors' g, from the read
// to the write, and every finished entry forwards its columns to the younger
// ones, so the pipeline gives exactly the results of one entry at a time.
module bsq_growth_pipe
  import bsq_pkg::*;
#(
    parameter cfg_t Cfg = CfgDefault,
    parameter type find_req_t = uf_find_req_t,
    parameter type find_rsp_t = uf_find_rsp_t,
    parameter type update_t = uf_update_t,
    parameter type ers_query_t = bsq_pkg::ers_query_t,
    parameter type ers_answer_t = bsq_pkg::ers_answer_t,
    parameter type fusion_t = fusion_entry_t,
    localparam int unsigned VpWordW = vp_word_bits(Cfg),
    localparam int unsigned VpCols = vp_cols(Cfg)
) (
    input  logic                                   clk_i,
    input  logic                                   rst_ni,
    input  logic                                   flush_i,
    // Window
    input  win_desc_t                              desc_i,
    // Entries
    input  logic                                   entry_valid_i,
    output logic                                   entry_ready_o,
    input  vtx_t                                   entry_i,
    output logic                                   busy_o,
    // Vertex plane
    output logic        [VpBanks-1:0]              vp_rd_en_o,
    output logic        [VpBanks-1:0][VpAddrW-1:0] vp_rd_addr_o,
    input  logic        [VpBanks-1:0][VpWordW-1:0] vp_rd_data_i,
    output logic        [VpBanks-1:0]              vp_wr_en_o,
    output logic        [VpBanks-1:0][ VpCols-1:0] vp_wr_col_o,
    output logic        [VpBanks-1:0][VpAddrW-1:0] vp_wr_addr_o,
    output logic        [VpBanks-1:0][VpWordW-1:0] vp_wr_data_o,
    // Cluster table, answers five or more cycles after the find
    output logic                                   find_valid_o,
    input  logic                                   find_ready_i,
    output find_req_t                              find_o,
    input  logic                                   find_rsp_valid_i,
    input  find_rsp_t                              find_rsp_i,
    output logic                                   update_valid_o,
    input  logic                                   update_ready_i,
    output update_t                                update_o,
    // Erasure point query, answered two cycles later
    output logic                                   ers_q_valid_o,
    output ers_query_t                             ers_q_o,
    input  ers_answer_t                            ers_a_i,
    // Results
    output logic                                   push_o,
    output vtx_t                                   push_entry_o,
    output logic                                   fusion_o,
    output fusion_t                                fusion_entry_o
);

  localparam int unsigned LabelW = int'(Cfg.label_w);
  localparam label_t Untouched = label_mark(Cfg, MarkUntouched);
  localparam int unsigned LabelCols = vp_label_cols(Cfg);
  localparam int unsigned StateCol = LabelCols;
  localparam int unsigned RowLanes = PairVerts / 2;
  localparam int unsigned RowLabelBits = RowLanes * LabelW;

  // Label columns covering one row of a word, by row
  localparam int unsigned RowBase0 = 0;
  localparam int unsigned RowBase1 = RowLabelBits / VpColW;
  localparam int unsigned RowLast0 = (RowLabelBits - 1) / VpColW;
  localparam int unsigned RowLast1 = (2 * RowLabelBits - 1) / VpColW;
  localparam int unsigned SpanCols = (RowLast0 - RowBase0 > RowLast1 - RowBase1 ?
      RowLast0 - RowBase0 : RowLast1 - RowBase1) + 1;
  localparam int unsigned SpanW = SpanCols * VpColW;
  localparam int unsigned RowOffset1 = RowLabelBits - RowBase1 * VpColW;

  // Find latency of the cluster table. The root lands in the last hold stage
  // and reaches the evaluate stage from a flop, so the table's answer never
  // runs into the evaluate logic.
  localparam int unsigned FindLatency = 5;
  localparam int unsigned Stages = FindLatency + 2;
  localparam int unsigned Eval = Stages - 1;
  localparam int unsigned TagW = 4;

  typedef logic [VpWordW-1:0] word_t;
  typedef logic [VpColW-1:0] col_t;
  typedef logic [SpanW-1:0] span_t;
  typedef logic [TagW-1:0] tag_t;

  // Entry with its neighborhood, before the plane read
  typedef struct packed {
    vtx_t                    vertex;
    slot_info_t [5:0]        slots;
    logic [3:0]              word_en;
    logic [3:0][2:0]         word_bank;
    logic [3:0][VpAddrW-1:0] word_addr;
  } info_t;

  // Entry held from the read to the write
  typedef struct packed {
    vtx_t                    vertex;
    logic [3:0]              word_en;
    logic [3:0][2:0]         word_bank;
    logic [3:0][VpAddrW-1:0] word_addr;
    col_t                    state;
    span_t [3:0]             span;
    logic [5:0]              slot_exists;
    logic [5:0]              slot_boundary;
    logic [5:0]              slot_space;
    logic [5:0][1:0]         slot_word;
    logic [5:0][3:0]         slot_lane;
    logic [5:0][GrowW-1:0]   slot_grow;
    logic [3:0]              hit;
    tag_t                    tag;
    logic                    root_valid;
    label_t                  root;
    logic                    parity;
    logic                    boundary;
  } hold_t;

  // What only stage C needs: the lookup label and the erasure queries
  typedef struct packed {
    label_t             self_label;
    logic [3:0]         query;
    logic [3:0][YW-1:0] query_row;
    logic [3:0][YW-1:0] query_col;
  } lookup_t;

  // Columns one finished entry writes
  typedef struct packed {
    logic [3:0]               word_en;
    logic [3:0][2:0]          word_bank;
    logic [3:0][VpAddrW-1:0]  word_addr;
    logic [3:0]               word_row;
    logic                     state_dirty;
    logic [3:0]               own_lane;
    logic [GrowW-1:0]         own_grow;
    col_t                     state;
    logic [3:0][SpanCols-1:0] span_dirty;
    span_t [3:0]              span;
  } wset_t;

  // The helpers below take whole records and use only some of their fields
  /* verilator lint_off UNUSEDSIGNAL */

  // Row of the labels an entry may change in word k: its neighbors' row in
  // its own and the other row pair, its own row in the layers around it
  function automatic logic word_row(logic y0, int unsigned k);
    return k < 2 ? !y0 : y0;
  endfunction

  function automatic int unsigned row_base(logic row);
    return row ? RowBase1 : RowBase0;
  endfunction

  function automatic col_t col_of(word_t word, int unsigned col);
    return word[col*VpColW+:VpColW];
  endfunction

  // Whole-word image and column mask of word k of a write set
  function automatic word_t wset_image(wset_t set, int unsigned k);
    word_t image;
    image = '0;
    for (int span_col = 0; span_col < SpanCols; span_col++) begin
      for (int col = 0; col < LabelCols; col++) begin
        if (col == row_base(set.word_row[k]) + span_col) begin
          image[col*VpColW+:VpColW] = set.span[k][span_col*VpColW+:VpColW];
        end
      end
    end
    if (k == 0) image[StateCol*VpColW+:VpColW] = set.state;
    return image;
  endfunction

  function automatic logic [VpCols-1:0] wset_mask(wset_t set, int unsigned k);
    logic [VpCols-1:0] mask;
    mask = '0;
    for (int span_col = 0; span_col < SpanCols; span_col++) begin
      for (int col = 0; col < LabelCols; col++) begin
        if (col == row_base(set.word_row[k]) + span_col) mask[col] = set.span_dirty[k][span_col];
      end
    end
    if (k == 0) mask[StateCol] = set.state_dirty;
    return mask;
  endfunction

  // Label of a neighbor lane in a held span
  function automatic label_t span_label(span_t span, logic [3:0] lane);
    label_t label;
    label = '0;
    for (int x = 0; x < RowLanes; x++) begin
      if (lane[XW-1:0] == XW'(x)) begin
        for (int bit_index = 0; bit_index < LabelW; bit_index++) begin
          label[bit_index] = lane[3] ? span[RowOffset1+x*LabelW+bit_index] :
              span[x*LabelW+bit_index];
        end
      end
    end
    return label;
  endfunction

  // Newest copy of one column of a word after a write set. The words of one
  // entry lie in four different banks, so at most one word of the set meets
  // the word.
  function automatic col_t col_forward(col_t data, logic [2:0] bank, logic [VpAddrW-1:0] addr,
                                       int unsigned col, wset_t set);
    col_t result;
    result = data;
    for (int k = 0; k < 4; k++) begin
      if (set.word_en[k] && set.word_bank[k] == bank && set.word_addr[k] == addr) begin
        if (k == 0 && col == StateCol && set.state_dirty) result = set.state;
        for (int set_col = 0; set_col < SpanCols; set_col++) begin
          if (set.span_dirty[k][set_col] && row_base(set.word_row[k]) + set_col == col) begin
            result = set.span[k][set_col*VpColW+:VpColW];
          end
        end
      end
    end
    return result;
  endfunction

  function automatic span_t span_forward(span_t span, logic [2:0] bank, logic [VpAddrW-1:0] addr,
                                         logic row, wset_t set);
    span_t result;
    for (int span_col = 0; span_col < SpanCols; span_col++) begin
      result[span_col*VpColW+:VpColW] =
          col_forward(span[span_col*VpColW+:VpColW], bank, addr, row_base(row) + span_col, set);
    end
    return result;
  endfunction

  // Forward the columns and g of a finished entry to a younger one. A
  // finished entry changes one g, its own, so a neighbor's g is compared by
  // lane instead of taken from the column.
  function automatic hold_t forward(hold_t held, wset_t set);
    hold_t result;
    result = held;
    for (int j = 0; j < 4; j++) begin
      result.span[j] = span_forward(held.span[j], held.word_bank[j], held.word_addr[j],
                                    word_row(held.vertex.y[0], j), set);
    end
    result.state = col_forward(held.state, held.word_bank[0], held.word_addr[0], StateCol, set);
    for (int slot = 0; slot < 6; slot++) begin
      automatic logic [1:0] word = held.slot_word[slot];
      if (set.word_en[0] && set.state_dirty && set.word_bank[0] == held.word_bank[word] &&
          set.word_addr[0] == held.word_addr[word] && set.own_lane == held.slot_lane[slot]) begin
        result.slot_grow[slot] = set.own_grow;
      end
    end
    return result;
  endfunction

  function automatic span_t span_set_label(span_t span, logic [3:0] lane, label_t label);
    span_t result;
    result = span;
    for (int x = 0; x < RowLanes; x++) begin
      if (lane[XW-1:0] == XW'(x)) begin
        for (int bit_index = 0; bit_index < LabelW; bit_index++) begin
          if (lane[3]) result[RowOffset1+x*LabelW+bit_index] = label[bit_index];
          else result[x*LabelW+bit_index] = label[bit_index];
        end
      end
    end
    return result;
  endfunction

  function automatic logic [SpanCols-1:0] span_label_cols(logic [3:0] lane);
    logic [SpanCols-1:0] cols;
    cols = '0;
    for (int x = 0; x < RowLanes; x++) begin
      if (lane[XW-1:0] == XW'(x)) begin
        cols[(x*LabelW+(lane[3]?RowOffset1 : 0))/VpColW] = 1'b1;
        cols[(x*LabelW+LabelW-1+(lane[3]?RowOffset1 : 0))/VpColW] = 1'b1;
      end
    end
    return cols;
  endfunction

  /* verilator lint_on UNUSEDSIGNAL */

  // Pipeline control
  logic adv;
  logic e_finish;
  logic c_ok;
  logic e_ready;

  // Stage A: entry taken, neighborhood known, plane read issued
  logic a_valid_q;
  info_t a_q;
  info_t entry_info;
  slot_info_t [5:0] entry_slots;
  logic [3:0] entry_word_en;
  logic [3:0][2:0] entry_word_bank;
  logic [3:0][VpAddrW-1:0] entry_word_addr;

  bsq_growth_neighbors u_neighbors (
      .vertex_i     (entry_i),
      .basis_i      (desc_i.basis),
      .distance_i   (desc_i.cfg.distance),
      .num_layers_i (desc_i.num_layers),
      .open_bottom_i(desc_i.open_bottom),
      .open_top_i   (desc_i.open_top),
      .slots_o      (entry_slots),
      .word_en_o    (entry_word_en),
      .word_bank_o  (entry_word_bank),
      .word_addr_o  (entry_word_addr)
  );

  assign entry_info = '{
          vertex: entry_i,
          slots: entry_slots,
          word_en: entry_word_en,
          word_bank: entry_word_bank,
          word_addr: entry_word_addr
      };
  assign entry_ready_o = adv;

  // Stage B: read data, stages C to E: held entries, W and W2: writes
  logic b_valid_q;
  info_t b_q;
  logic [Stages-1:0] s_valid_q;
  hold_t [Stages-1:0] s_q;
  hold_t [Stages-1:0] s_cap;
  wset_t w_data_q;
  wset_t w2_data_q;
  logic [3:0] w_en_q;
  logic [3:0] w2_en_q;
  wset_t w_q;
  wset_t w2_q;
  logic w_fresh_q;
  wset_t e_out;
  logic [5:0] e_done_q;
  logic [3:0][SpanCols-1:0] e_span_dirty_q;
  tag_t tag_q;
  lookup_t c_q;

  always_comb begin
    vp_rd_en_o   = '0;
    vp_rd_addr_o = '0;
    // The addresses do not wait for the advance, only the enables do
    for (int index = 0; index < 4; index++) begin
      if (a_q.word_en[index]) begin
        vp_rd_en_o[a_q.word_bank[index]]   = a_valid_q && adv;
        vp_rd_addr_o[a_q.word_bank[index]] = a_q.word_addr[index];
      end
    end
  end

  // Capture at stage B. The fields the entry needs are taken from the read
  // data. The write of the read cycle leaves garbage in the columns it
  // writes, so that write is laid over the read data first. The RAM also
  // misses the next write and this cycle's finished entry, which are
  // forwarded after that. Erasure flags and the entry's own label never
  // change in growth, so they need only the first fix. Erased space edges
  // need a query, which the erasure flags of both ends (or of the vertex,
  // for a boundary edge) tell here.
  hold_t   b_read;
  hold_t   b_hold;
  lookup_t b_lookup;

  // Slot records carry more than this stage reads
  /* verilator lint_off UNUSEDSIGNAL */
  always_comb begin
    automatic logic [3:0] self_lane = vp_lane(b_q.vertex.y, b_q.vertex.x);
    automatic col_t [3:0] state;
    automatic span_t own;
    automatic logic self_erased;

    b_read = '0;
    b_lookup = '0;
    b_read.vertex = b_q.vertex;
    b_read.word_en = b_q.word_en;
    b_read.word_bank = b_q.word_bank;
    b_read.word_addr = b_q.word_addr;
    b_read.tag = tag_q;
    for (int j = 0; j < 4; j++) begin
      automatic logic  row = word_row(b_q.vertex.y[0], j);
      automatic word_t word = vp_rd_data_i[b_q.word_bank[j]];
      automatic span_t span;
      for (int span_col = 0; span_col < SpanCols; span_col++) begin
        span[span_col*VpColW+:VpColW] = col_of(word, row_base(row) + span_col);
      end
      b_read.span[j] = span_forward(span, b_q.word_bank[j], b_q.word_addr[j], row, w2_q);
      state[j] =
          col_forward(col_of(word, StateCol), b_q.word_bank[j], b_q.word_addr[j], StateCol, w2_q);
    end
    b_read.state = state[0];
    for (int span_col = 0; span_col < SpanCols; span_col++) begin
      own[span_col*VpColW+:VpColW] =
          col_of(vp_rd_data_i[b_q.word_bank[0]], row_base(b_q.vertex.y[0]) + span_col);
    end
    own = span_forward(own, b_q.word_bank[0], b_q.word_addr[0], b_q.vertex.y[0], w2_q);
    b_lookup.self_label = span_label(own, self_lane);
    self_erased = state[0][self_lane*VpStateW+VpStateW-1];

    for (int slot = 0; slot < 6; slot++) begin
      automatic slot_info_t info = b_q.slots[slot];
      automatic logic [VpStateW-1:0] other = state[info.word][info.lane*VpStateW+:VpStateW];
      automatic logic is_vertex = info.exists && !info.boundary;
      b_read.slot_exists[slot] = info.exists;
      b_read.slot_boundary[slot] = info.boundary;
      b_read.slot_space[slot] = info.space;
      b_read.slot_word[slot] = info.word;
      b_read.slot_lane[slot] = info.lane;
      b_read.slot_grow[slot] = is_vertex ? other[GrowW-1:0] : '0;
      if (slot < 4) begin
        b_lookup.query[slot] = info.exists && self_erased && (info.boundary || other[VpStateW-1]);
        b_lookup.query_row[slot] = info.row;
        b_lookup.query_col[slot] = info.col;
      end
    end
    b_hold = forward(forward(b_read, w_q), e_out);
  end
  /* verilator lint_on UNUSEDSIGNAL */

  // Stage C: the root lookup goes out as the entry leaves, after its queries
  logic [1:0] c_pick;
  logic [3:0] c_left;

  always_comb begin
    c_pick = '0;
    for (int slot = 3; slot >= 0; slot--) begin
      if (c_q.query[slot]) c_pick = 2'(slot);
    end
    c_left = c_q.query & ~(4'd1 << c_pick);

    ers_q_valid_o = s_valid_q[0] && c_q.query != '0;
    ers_q_o = '{
        round: desc_i.first_round + RoundW'(s_q[0].vertex.t),
        basis: desc_i.basis,
        row: c_q.query_row[c_pick],
        col: c_q.query_col[c_pick]
    };

    c_ok = !s_valid_q[0] || (c_left == '0 && find_ready_i);
    find_valid_o = s_valid_q[0] && c_left == '0 && e_finish;
    find_o = '0;
    find_o.label = c_q.self_label;
    find_o.tag = s_q[0].tag;
  end

  // Erasure answers and roots land on the entry of their tag, wherever it is
  logic [1:0] ers_wait_q;
  logic [1:0][1:0] ers_slot_q;
  logic [1:0][TagW-1:0] ers_tag_q;

  always_comb begin
    for (int stage = 0; stage < Stages; stage++) begin
      s_cap[stage] = s_q[stage];
      if (ers_wait_q[1] && s_q[stage].tag == ers_tag_q[1]) begin
        s_cap[stage].hit[ers_slot_q[1]] = ers_a_i.hit;
      end
      if (stage > 0 && find_rsp_valid_i && !s_q[stage].root_valid &&
          s_q[stage].tag == tag_t'(find_rsp_i.tag)) begin
        s_cap[stage].root_valid = 1'b1;
        s_cap[stage].root = find_rsp_i.root;
        s_cap[stage].parity = find_rsp_i.attr.parity;
        s_cap[stage].boundary = find_rsp_i.attr.boundary;
      end
    end
  end

  // Stage E: judge the entry against its root. Its tag is no longer read.
  /* verilator lint_off UNUSEDSIGNAL */
  hold_t e;
  /* verilator lint_on UNUSEDSIGNAL */
  hold_t e_next;
  logic [GrowW-1:0] e_self_grow;
  logic [3:0] e_self_lane;
  logic e_drop;
  logic e_active;
  logic [GrowW-1:0] e_grow;
  logic [5:0] e_absorb;
  logic [5:0] e_fuse;
  logic [5:0] e_left;
  logic [2:0] e_pick;
  logic e_pick_any;
  logic e_last_action;
  logic e_all_complete;
  logic e_push_back;
  label_t [5:0] e_label;
  vtx_t e_other;
  logic [3:0][SpanCols-1:0] e_span_dirty;

  always_comb begin
    e = s_q[Eval];
    e_ready = s_valid_q[Eval] && e.root_valid && c_ok;
    e_self_lane = vp_lane(e.vertex.y, e.vertex.x);
    e_self_grow = e.state[e_self_lane*VpStateW+:GrowW];
    e_drop = e.boundary;
    e_active = e.parity && !e.boundary;
    e_grow = e_self_grow == 2'd3 ? e_self_grow : e_self_grow + 1'b1;

    e_all_complete = 1'b1;
    for (int slot = 0; slot < 6; slot++) begin
      automatic logic is_vertex = e.slot_exists[slot] && !e.slot_boundary[slot];
      automatic logic [GrowW:0] other_grow = is_vertex ? (GrowW + 1)'(e.slot_grow[slot]) : '0;
      automatic logic [GrowW:0] support_old = (GrowW + 1)'(e_self_grow) + other_grow;
      automatic logic [GrowW:0] support_new = (GrowW + 1)'(e_grow) + other_grow;
      automatic logic [WeightW-1:0] weight;
      automatic logic completes;

      weight = e.slot_space[slot] ? desc_i.cfg.weight_space : desc_i.cfg.weight_time;
      if (slot < 4 && e.hit[slot]) weight = '0;

      // An edge already complete is still acted on at the first growth of v
      completes = e.slot_exists[slot] && support_new >= (GrowW + 1)'(weight) &&
          (support_old < (GrowW + 1)'(weight) || e_self_grow == '0);
      if (e.slot_exists[slot] && support_new < (GrowW + 1)'(weight)) e_all_complete = 1'b0;

      e_label[slot] = span_label(e.span[e.slot_word[slot]], e.slot_lane[slot]);
      e_absorb[slot] = completes && is_vertex && e_label[slot] == Untouched;
      e_fuse[slot] = completes && (e.slot_boundary[slot] ||
          (e_label[slot] != Untouched && e_label[slot] != e.root));
    end
    e_left = e_active ? (e_absorb | e_fuse) & ~e_done_q : '0;
    e_pick_any = |e_left;
    e_pick = '0;
    for (int slot = 5; slot >= 0; slot--) begin
      if (e_left[slot]) e_pick = 3'(slot);
    end
    e_last_action = (e_left & ~(6'd1 << e_pick)) == '0;
    e_push_back = !e_drop && !(e_active && e_all_complete);

    e_other.t = e.vertex.t;
    if (e_pick == 3'(SlotBelow)) e_other.t = e.vertex.t - 1'b1;
    if (e_pick == 3'(SlotAbove)) e_other.t = e.vertex.t + 1'b1;
    e_other.y = e_pick < 3'd2 ? e.vertex.y - 1'b1 :
        (e_pick < 3'd4 ? e.vertex.y + 1'b1 : e.vertex.y);
    e_other.x = e.slot_lane[e_pick][XW-1:0];
  end

  // One action a cycle. The entry finishes in the cycle of its last action,
  // unless that action is an absorb and the entry is also pushed back,
  // because the frontier takes one push a cycle.
  always_comb begin
    e_finish = !s_valid_q[Eval];
    update_valid_o = 1'b0;
    update_o = '0;
    update_o.label = e.root;
    update_o.add_size = 1'b1;
    update_o.set_commit = e_other.t < LayerW'(desc_i.commit_layers);
    push_o = 1'b0;
    push_entry_o = e.vertex;
    fusion_o = 1'b0;
    fusion_entry_o = '{
        a: e.root,
        b: e_label[e_pick],
        boundary: e.slot_boundary[e_pick],
        vertex: e_other
    };
    e_next = s_cap[Eval];
    e_span_dirty = e_span_dirty_q;

    if (e_ready) begin
      if (e_pick_any) begin
        if (e_absorb[e_pick]) begin
          update_valid_o = 1'b1;
          if (update_ready_i) begin
            push_o = 1'b1;
            push_entry_o = e_other;
            e_next.span[e.slot_word[e_pick]] =
                span_set_label(e.span[e.slot_word[e_pick]], e.slot_lane[e_pick], e.root);
            e_span_dirty[e.slot_word[e_pick]] = e_span_dirty_q[e.slot_word[e_pick]] |
                span_label_cols(e.slot_lane[e_pick]);
            e_finish = e_last_action && !e_push_back;
          end
        end else begin
          fusion_o = 1'b1;
          e_finish = e_last_action;
          if (e_last_action && e_push_back) push_o = 1'b1;
        end
      end else begin
        e_finish = 1'b1;
        push_o   = e_push_back;
      end
    end

    // The raised g goes into the state column as the entry leaves, so the
    // held copy keeps the old g while the entry spends several cycles here
    e_out = '0;
    e_out.word_bank = e.word_bank;
    e_out.word_addr = e.word_addr;
    for (int k = 0; k < 4; k++) e_out.word_row[k] = word_row(e.vertex.y[0], k);
    e_out.state = e.state;
    e_out.own_lane = e_self_lane;
    e_out.own_grow = e_grow;
    if (e_active) begin
      e_out.state[e_self_lane*VpStateW+:GrowW] = e_grow;
      e_out.state_dirty = 1'b1;
    end
    e_out.span = e_next.span;
    e_out.span_dirty = e_span_dirty;
    for (int k = 0; k < 4; k++) begin
      e_out.word_en[k] = e_ready && e_finish && e.word_en[k] &&
          (e_span_dirty[k] != '0 || (k == 0 && e_out.state_dirty));
    end
  end

  assign adv = e_finish && c_ok;

  // Pipeline registers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      a_valid_q <= 1'b0;
      b_valid_q <= 1'b0;
      s_valid_q <= '0;
      tag_q <= '0;
      ers_wait_q <= '0;
      e_done_q <= '0;
      e_span_dirty_q <= '0;
      w_fresh_q <= 1'b0;
      w_en_q <= '0;
      w2_en_q <= '0;
    end else if (flush_i) begin
      a_valid_q <= 1'b0;
      b_valid_q <= 1'b0;
      s_valid_q <= '0;
      ers_wait_q <= '0;
      e_done_q <= '0;
      e_span_dirty_q <= '0;
      w_fresh_q <= 1'b0;
      w_en_q <= '0;
      w2_en_q <= '0;
    end else begin
      w_fresh_q  <= adv;
      ers_wait_q <= {ers_wait_q[0], ers_q_valid_o};
      if (e_ready && !e_finish && e_pick_any) begin
        if (!e_absorb[e_pick] || update_ready_i) e_done_q[e_pick] <= 1'b1;
      end
      if (!adv) e_span_dirty_q <= e_span_dirty;
      if (adv) begin
        a_valid_q <= entry_valid_i;
        b_valid_q <= a_valid_q;
        s_valid_q <= {s_valid_q[Stages-2:0], b_valid_q};
        if (b_valid_q) tag_q <= tag_q + 1'b1;
        e_done_q <= '0;
        e_span_dirty_q <= '0;
        w_en_q <= e_out.word_en;
        w2_en_q <= w_en_q;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    ers_slot_q <= {ers_slot_q[0], c_pick};
    ers_tag_q  <= {ers_tag_q[0], s_q[0].tag};
  end

  // Datapath
  always_ff @(posedge clk_i) begin
    if (adv) begin
      a_q <= entry_info;
      b_q <= a_q;
      s_q[0] <= b_hold;
      c_q <= b_lookup;
      for (int stage = 1; stage < Stages; stage++) begin
        s_q[stage] <= forward(s_cap[stage-1], e_out);
      end
      w_data_q  <= e_out;
      w2_data_q <= w_data_q;
    end else begin
      for (int stage = 0; stage < Eval; stage++) s_q[stage] <= s_cap[stage];
      s_q[Eval] <= e_next;
      if (ers_q_valid_o) c_q.query[c_pick] <= 1'b0;
    end
  end

  // Writes
  always_comb begin
    w_q = w_data_q;
    w_q.word_en = w_en_q;
    w2_q = w2_data_q;
    w2_q.word_en = w2_en_q;
  end

  always_comb begin
    vp_wr_en_o   = '0;
    vp_wr_col_o  = '0;
    vp_wr_addr_o = '0;
    vp_wr_data_o = '0;
    if (w_fresh_q) begin
      for (int k = 0; k < 4; k++) begin
        if (w_q.word_en[k]) begin
          vp_wr_en_o[w_q.word_bank[k]]   = 1'b1;
          vp_wr_col_o[w_q.word_bank[k]]  = wset_mask(w_q, k);
          vp_wr_addr_o[w_q.word_bank[k]] = w_q.word_addr[k];
          vp_wr_data_o[w_q.word_bank[k]] = wset_image(w_q, k);
        end
      end
    end
  end

  // Only some fields of the descriptor and the find answer are needed
  logic unused_inputs;
  assign unused_inputs = ^{desc_i, find_rsp_i};

  assign busy_o = a_valid_q || b_valid_q || s_valid_q != '0 || (w_fresh_q && w_q.word_en != '0);

`ifndef SYNTHESIS
  // Assertions
  a_update_absorbs :
  assert property (@(posedge clk_i) disable iff (!rst_ni) update_valid_o |-> e_absorb[e_pick]);
  a_root_before_eval :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      find_rsp_valid_i && !flush_i |-> s_valid_q[Stages-1:1] != '0);
  a_find_on_advance :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      find_valid_o && find_ready_i |-> adv && s_valid_q[0]);
  a_queries_hold_c :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ers_q_valid_o && c_left != '0 |-> !adv);
  a_one_push :
  assert property (@(posedge clk_i) disable iff (!rst_ni) push_o |-> !(fusion_o && update_valid_o));
`endif

endmodule
