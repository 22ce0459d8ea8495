// Growth engine: loads a window's defects and erased vertices into the vertex
// plane and the cluster table, then grows the clusters in steps until no
// cluster is active, and hands the result to the peeler. A step is a grow
// phase, in which bsq_growth_pipe takes one frontier entry a cycle and fills
// the fusion list, and a fusion phase, in which we issue one union a cycle
// from that list. Load works one item at a time with the words around it.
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
    parameter type fusion_t = fusion_entry_t,
    localparam int unsigned VpWordW = vp_word_bits(Cfg),
    localparam int unsigned VpCols = vp_cols(Cfg),
    localparam int unsigned FrDepth = int'(Cfg.frontier_depth) / 4,
    localparam int unsigned FrAddrW = $clog2(FrDepth)
) (
    input  logic                                        clk_i,
    input  logic                                        rst_ni,
    // Window start and early-load abort
    input  logic                                        start_i,
    input  desc_t                                       start_desc_i,
    input  logic                                        load_abort_i,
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
    output logic                                        sweep_start_o,
    input  logic                                        sweep_busy_i,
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
    // Erasure point query, answered two cycles later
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
  localparam int unsigned LabelCap = 1 << LabelW;
  localparam int unsigned ListW = $clog2(int'(Cfg.frontier_depth));
  localparam int unsigned FusionDepth = int'(Cfg.fusion_depth);
  localparam int unsigned FusionW = $clog2(FusionDepth + 1);
  localparam int unsigned FetchDepth = 4;
  localparam int unsigned RecentDepth = 4;

  typedef enum logic [4:0] {
    StIdle,
    StLoadItem,
    StLoadWords,
    StLoadPair,
    StLoadAlloc,
    StLoadWrite,
    StDrain,
    StSlots,
    StErasureWait,
    StErasureAnswer,
    StMergeWait,
    StFence,
    StFenceWait,
    StStep,
    StGrow,
    StFuse,
    StPairRead,
    StPairData,
    StPairMerge,
    StPairPush,
    StDone,
    StAbort,
    StAbortWait,
    StAbortSweep
  } state_e;

  state_e                        state_q;
  state_e                        state_d;

  // Window state
  desc_t                         desc_q;
  item_t                         item_q;
  vtx_t                          vertex_q;
  label_t                        root_q;
  logic   [    9:0]              clusters_q;
  lost_e                         lost_q;
  logic                          oversize_lost;
  logic   [ListW:0]              step_left_q;
  logic                          speculative_q;
  logic   [    5:0]              done_q;
  logic   [    5:0]              queried_q;
  logic   [    5:0]              erased_q;
  logic   [    2:0]              query_slot_q;
  logic   [    1:0]              dirty_q;
  logic   [    1:0][VpWordW-1:0] word_q;
  logic   [    1:0][        2:0] word_bank_q;
  logic   [    1:0][VpAddrW-1:0] word_addr_q;

  // The helpers and slot loops below unpack whole vertices and use some fields
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic vp_vertex_t field(logic [VpWordW-1:0] word, logic [3:0] lane);
    return vp_get(Cfg, vp_word_t'(word), lane);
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
    vertex = field(word, lane);
    return VpWordW'(vp_set_state(Cfg, vp_word_t'(word), lane, grow, vertex.pending, vertex.erased));
  endfunction

  function automatic logic [GrowW-1:0] half_weight(logic [WeightW-1:0] weight);
    return GrowW'((3'(weight) + 3'd1) >> 1);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Neighbor slots of the vertex being loaded, or of a pair vertex in fusion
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

  // Words of the item being accepted
  vtx_t                          item_vertex;
  logic                          load_take;
  slot_info_t [5:0]              unused_item_slots;
  logic       [3:0]              item_word_en;
  logic       [3:0][        2:0] item_word_bank;
  logic       [3:0][VpAddrW-1:0] item_word_addr;

  assign item_vertex = '{t: item_i.t, y: item_i.y, x: item_i.x};

  bsq_growth_neighbors u_item_neighbors (
      .vertex_i     (item_vertex),
      .basis_i      (desc_q.basis),
      .distance_i   (desc_q.cfg.distance),
      .num_layers_i (desc_q.num_layers),
      .open_bottom_i(desc_q.open_bottom),
      .open_top_i   (desc_q.open_top),
      .slots_o      (unused_item_slots),
      .word_en_o    (item_word_en),
      .word_bank_o  (item_word_bank),
      .word_addr_o  (item_word_addr)
  );

  // Frontier list
  logic           list_clear;
  logic           list_push;
  vtx_t           list_push_entry;
  logic           list_full;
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
      .push_i      (list_push),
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

  // Entries fetched ahead of the pipeline still count as part of the list
  logic [FetchDepth-1:0][$bits(vtx_t)-1:0] fetch_q;
  logic [$clog2(FetchDepth):0] fetch_count_q;
  logic [$clog2(FetchDepth)-1:0] fetch_head_q;
  logic [$clog2(FetchDepth)-1:0] fetch_tail_q;
  logic fetch_take;
  logic list_full_held;

  assign list_full_held = list_full ||
      (ListW + 2)'(list_count) + (ListW + 2)'(fetch_count_q) + (ListW + 2)'(list_pop_valid) >=
      (ListW + 2)'(Cfg.frontier_depth);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fetch_count_q <= '0;
      fetch_head_q  <= '0;
      fetch_tail_q  <= '0;
    end else if (state_q == StIdle) begin
      fetch_count_q <= '0;
      fetch_head_q  <= '0;
      fetch_tail_q  <= '0;
    end else begin
      if (list_pop_valid && state_q == StGrow) fetch_tail_q <= fetch_tail_q + 1'b1;
      if (fetch_take) fetch_head_q <= fetch_head_q + 1'b1;
      fetch_count_q <= fetch_count_q + ($clog2(
          FetchDepth
      ) + 1)'(list_pop_valid && state_q == StGrow) - ($clog2(
          FetchDepth
      ) + 1)'(fetch_take);
    end
  end

  always_ff @(posedge clk_i) begin
    if (list_pop_valid) fetch_q[fetch_tail_q] <= list_pop_entry;
  end

  // Pairs still exactly their two loaded vertices
  logic [LabelCap-1:0] pair_intact_q;
  logic                pair_set;
  logic [  LabelW-1:0] pair_set_label;
  logic                pair_clear;
  logic [  LabelW-1:0] pair_clear_label;

  if (Cfg.predecode) begin : g_pairs
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        pair_intact_q <= '0;
      end else if (state_q == StIdle) begin
        pair_intact_q <= '0;
      end else begin
        if (pair_set) pair_intact_q[pair_set_label] <= 1'b1;
        if (pair_clear) pair_intact_q[pair_clear_label] <= 1'b0;
      end
    end
  end else begin : g_no_pairs
    logic unused_pairs;
    assign pair_intact_q = '0;
    assign unused_pairs  = ^{pair_set, pair_set_label, pair_clear, pair_clear_label};
  end

  // Grow pipeline
  logic                                  pipe_flush;
  logic                                  pipe_entry_ready;
  logic                                  pipe_busy;
  logic       [VpBanks-1:0]              pipe_rd_en;
  logic       [VpBanks-1:0][VpAddrW-1:0] pipe_rd_addr;
  logic       [VpBanks-1:0]              pipe_wr_en;
  logic       [VpBanks-1:0][ VpCols-1:0] pipe_wr_col;
  logic       [VpBanks-1:0][VpAddrW-1:0] pipe_wr_addr;
  logic       [VpBanks-1:0][VpWordW-1:0] pipe_wr_data;
  logic                                  pipe_find_valid;
  find_req_t                             pipe_find;
  logic                                  pipe_update_valid;
  update_t                               pipe_update;
  logic                                  pipe_ers_valid;
  ers_query_t                            pipe_ers;
  logic                                  pipe_push;
  vtx_t                                  pipe_push_entry;
  logic                                  pipe_fusion;
  fusion_t                               pipe_fusion_entry;
  logic                                  grow_phase;

  assign grow_phase = state_q == StGrow;
  assign fetch_take = grow_phase && fetch_count_q != '0 && pipe_entry_ready;

  bsq_growth_pipe #(
      .Cfg(Cfg),
      .find_req_t(find_req_t),
      .find_rsp_t(find_rsp_t),
      .update_t(update_t),
      .ers_query_t(ers_query_t),
      .ers_answer_t(ers_answer_t),
      .fusion_t(fusion_t)
  ) u_pipe (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .flush_i         (pipe_flush),
      .desc_i          (desc_q),
      .entry_valid_i   (grow_phase && fetch_count_q != '0),
      .entry_ready_o   (pipe_entry_ready),
      .entry_i         (vtx_t'(fetch_q[fetch_head_q])),
      .busy_o          (pipe_busy),
      .vp_rd_en_o      (pipe_rd_en),
      .vp_rd_addr_o    (pipe_rd_addr),
      .vp_rd_data_i    (vp_rd_data_i),
      .vp_wr_en_o      (pipe_wr_en),
      .vp_wr_col_o     (pipe_wr_col),
      .vp_wr_addr_o    (pipe_wr_addr),
      .vp_wr_data_o    (pipe_wr_data),
      .find_valid_o    (pipe_find_valid),
      .find_ready_i    (uf_find_ready_i[0]),
      .find_o          (pipe_find),
      .find_rsp_valid_i(uf_find_rsp_valid_i[0] && grow_phase),
      .find_rsp_i      (uf_find_rsp_i[0]),
      .update_valid_o  (pipe_update_valid),
      .update_ready_i  (uf_update_ready_i),
      .update_o        (pipe_update),
      .ers_q_valid_o   (pipe_ers_valid),
      .ers_q_o         (pipe_ers),
      .ers_a_i         (ers_a_i),
      .push_o          (pipe_push),
      .push_entry_o    (pipe_push_entry),
      .fusion_o        (pipe_fusion),
      .fusion_entry_o  (pipe_fusion_entry)
  );

  // Fusion list, one entry a RAM word. The first entry of a step that
  // reaches a pair still intact names the pair vertex instead of the pair's
  // label, because the fusion phase needs the vertex to push the pair and
  // reads the label from the plane there. Every other entry holds its two
  // labels, with the top bits of the vertex code all ones, which no vertex
  // code reaches, and a boundary entry repeats its first label.
  localparam int unsigned VertexCodeW = 13;
  localparam int unsigned FusionEntryW = LabelW + (Cfg.predecode ? VertexCodeW : LabelW);
  localparam int unsigned FusionAddrW = $clog2(FusionDepth);

  typedef logic [FusionEntryW-1:0] fusion_code_t;

  // A vertex code is {t * 18 + y, x}, at most 5,039, and t comes back from
  // t * 18 + y by a multiply with 911 / 2^14, exact for every window layer
  function automatic logic [VertexCodeW-1:0] vertex_code(vtx_t vertex);
    logic [9:0] row_index;
    row_index = 10'(vertex.t) * 10'd18 + 10'(vertex.y);
    return {row_index, vertex.x};
  endfunction

  function automatic vtx_t vertex_decode(logic [VertexCodeW-1:0] code);
    logic [9:0] row_index;
    vtx_t vertex;
    row_index = code[VertexCodeW-1:XW];
    vertex.t  = LayerW'((20'(row_index) * 20'd911) >> 14);
    vertex.y  = YW'(row_index - 10'(vertex.t) * 10'd18);
    vertex.x  = code[XW-1:0];
    return vertex;
  endfunction

  function automatic fusion_code_t fusion_pack(fusion_t entry, logic pair);
    fusion_code_t code;
    logic [VertexCodeW-1:0] vertex;
    vertex = vertex_code(entry.vertex);
    code = '0;
    code[FusionEntryW-1-:LabelW] = LabelW'(entry.a);
    for (int bit_index = 0; bit_index < FusionEntryW - LabelW; bit_index++) begin
      if (pair) code[bit_index] = vertex[bit_index];
      else if (bit_index >= LabelW) code[bit_index] = 1'b1;
    end
    if (!pair) code[LabelW-1:0] = entry.boundary ? LabelW'(entry.a) : LabelW'(entry.b);
    return code;
  endfunction

  // Entry and kind of a stored code
  typedef struct packed {
    logic    pair;
    fusion_t entry;
  } fusion_item_t;

  function automatic fusion_item_t fusion_unpack(fusion_code_t code);
    fusion_item_t item;
    logic [VertexCodeW-1:0] vertex;
    vertex = '0;
    item   = '0;
    for (int bit_index = 0; bit_index < FusionEntryW - LabelW; bit_index++) begin
      vertex[bit_index] = code[bit_index];
      if (bit_index >= LabelW && !code[bit_index]) item.pair = 1'b1;
    end
    item.entry.a = label_t'(code[FusionEntryW-1-:LabelW]);
    item.entry.b = label_t'(code[LabelW-1:0]);
    item.entry.boundary = !item.pair && code[FusionEntryW-1-:LabelW] == code[LabelW-1:0];
    item.entry.vertex = vertex_decode(vertex);
    return item;
  endfunction

  logic         [    FusionW-1:0]             fusion_count_q;
  logic         [    FusionW-1:0]             fusion_index_q;
  logic                                       fusion_full;
  logic         [    FusionW-1:0]             fusion_appended_q;
  logic         [RecentDepth-1:0]             recent_valid_q;
  logic         [RecentDepth-1:0][2*LabelW:0] recent_q;
  logic         [     2*LabelW:0]             fusion_key;
  logic                                       fusion_repeat;
  logic                                       fusion_store;
  fusion_item_t                               fusion_head_item;
  fusion_t                                    fusion_head;
  logic                                       fusion_head_pair;
  logic                                       fusion_head_valid;
  logic                                       fusion_next;
  logic                                       fusion_reset;
  logic                                       append_valid_q;
  fusion_t                                    append_q;
  logic                                       append_pair;
  logic                                       fusion_ram_en;
  logic         [FusionAddrW-1:0]             fusion_ram_addr;
  fusion_code_t                               fusion_rd_code;

  // The depth counts every append, as the specification's list does, but an
  // entry equal to one of the last few stored ones is not stored again: its
  // union would find both labels already joined and only cost a table
  // go-round. Appends are stored one cycle after the grow pipeline makes
  // them.
  assign fusion_full = fusion_appended_q == FusionW'(FusionDepth);
  assign fusion_key = {
    append_q.boundary, LabelW'(append_q.a), append_q.boundary ? LabelW'(0) : LabelW'(append_q.b)
  };
  always_comb begin
    fusion_repeat = 1'b0;
    for (int index = 0; index < RecentDepth; index++) begin
      if (recent_valid_q[index] && recent_q[index] == fusion_key) fusion_repeat = 1'b1;
    end
  end
  assign fusion_store = append_valid_q && !fusion_repeat;
  assign append_pair = !append_q.boundary && pair_intact_q[LabelW'(append_q.b)];
  assign fusion_reset = state_q == StIdle ||
      (state_q == StFuse && fusion_index_q == fusion_count_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fusion_count_q <= '0;
      fusion_index_q <= '0;
      fusion_appended_q <= '0;
      recent_valid_q <= '0;
      append_valid_q <= 1'b0;
    end else if (fusion_reset) begin
      fusion_count_q <= '0;
      fusion_index_q <= '0;
      fusion_appended_q <= '0;
      recent_valid_q <= '0;
      append_valid_q <= 1'b0;
    end else begin
      append_valid_q <= grow_phase && pipe_fusion && !fusion_full;
      if (pipe_fusion && !fusion_full) fusion_appended_q <= fusion_appended_q + 1'b1;
      if (fusion_store) begin
        fusion_count_q <= fusion_count_q + 1'b1;
        recent_valid_q <= {recent_valid_q[RecentDepth-2:0], 1'b1};
      end
      if (fusion_next) fusion_index_q <= fusion_index_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    append_q <= pipe_fusion_entry;
    if (fusion_store) recent_q <= {recent_q[RecentDepth-2:0], fusion_key};
  end

  // Entries are read ahead into a two-entry queue, so the fusion phase takes
  // its head from flops. The grow phase writes and the fusion phase reads,
  // so the one port never sees both.
  logic [          1:0]                   fetch_words_q;
  logic                                   fetch_pending_q;
  logic [FusionAddrW:0]                   fetch_addr_q;
  logic [          1:0][FusionEntryW-1:0] fetch_buf_q;
  logic                                   fetch_pop;
  logic                                   fetch_issue;
  logic [          1:0]                   fetch_words_left;
  logic                                   grow_done;

  // The first read goes out in the last cycle of the grow phase
  assign grow_done = grow_phase && step_left_q == '0 && !list_pop_valid && fetch_count_q == '0 &&
      !pipe_busy && !append_valid_q;

  assign fusion_head_valid = fetch_words_q != '0;
  assign fetch_pop = fusion_next;
  assign fetch_words_left = fetch_words_q - 2'(fetch_pop);
  assign fetch_issue = (state_q == StFuse || grow_done) && !fusion_reset &&
      (FusionAddrW + 1)'(fetch_addr_q) < (FusionAddrW + 1)'(fusion_count_q) &&
      fetch_words_left + 2'(fetch_pending_q) < 2'd2;
  assign fusion_head_item = fusion_unpack(fetch_buf_q[0]);
  assign fusion_head = fusion_head_item.entry;
  assign fusion_head_pair = fusion_head_item.pair;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fetch_words_q   <= '0;
      fetch_pending_q <= 1'b0;
      fetch_addr_q    <= '0;
    end else if (fusion_reset) begin
      fetch_words_q   <= '0;
      fetch_pending_q <= 1'b0;
      fetch_addr_q    <= '0;
    end else begin
      fetch_pending_q <= fetch_issue;
      fetch_words_q   <= fetch_words_left + 2'(fetch_pending_q);
      if (fetch_issue) fetch_addr_q <= fetch_addr_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (fetch_pop) fetch_buf_q[0] <= fetch_buf_q[1];
    if (fetch_pending_q) fetch_buf_q[fetch_words_left[0]] <= fusion_rd_code;
  end

  // Off in reset, because the append and fetch state may be random until the
  // first clock edge of reset, and an address past the depth must not reach
  // the RAM
  assign fusion_ram_en = rst_ni && (fusion_store || fetch_issue);
  assign fusion_ram_addr = fusion_store ? FusionAddrW'(fusion_count_q) : FusionAddrW'(fetch_addr_q);

  bsq_ram_1p #(
      .Depth(FusionDepth),
      .Width(FusionEntryW),
      .Macro(1'b1)
  ) u_fusion_ram (
      .clk_i    (clk_i),
      .en_i     (fusion_ram_en),
      .we_i     (fusion_store),
      .addr_i   (fusion_ram_addr),
      .wr_data_i(fusion_pack(append_q, append_pair)),
      .rd_data_o(fusion_rd_code)
  );

  // Load keeps two words: its own and one other, which is the word below for a
  // pair across layers and the other row pair's word otherwise. Every slot
  // that load looks at lies in one of them.
  logic [1:0]              write_word;
  logic [1:0][VpWordW-1:0] word_next;
  logic [1:0]              dirty_next;
  logic [1:0][VpWordW-1:0] words_in;
  logic [1:0][VpWordW-1:0] words_cur;
  logic [1:0]              last_wr_q;
  logic [1:0][        2:0] last_bank_q;
  logic [1:0][VpAddrW-1:0] last_addr_q;
  logic [1:0]              item_aux_word;

  assign item_aux_word = item_i.pair == PairBelow ? 2'd2 : 2'd1;

  function automatic logic held_of(logic [1:0] word);
    return word != 2'd0;
  endfunction

  // Slot state of the loaded vertex: only erased edges count at load
  logic   [5:0] slot_need_query;
  logic   [5:0] slot_need_action;
  logic   [5:0] slot_pick;
  logic   [2:0] pick;
  logic         pick_any;
  label_t [4:0] slot_label;
  logic   [3:0] slot_erased;

  always_comb begin
    for (int slot = 0; slot < 5; slot++) begin
      slot_label[slot] =
          vp_get(Cfg, vp_word_t'(words_cur[held_of(slots[slot].word)]), slots[slot].lane).label;
    end
    for (int slot = 0; slot < 4; slot++) begin
      slot_erased[slot] =
          vp_get(Cfg, vp_word_t'(words_cur[held_of(slots[slot].word)]), slots[slot].lane).erased;
    end
    slot_need_query  = '0;
    slot_need_action = '0;
    for (int slot = 0; slot < 4; slot++) begin
      automatic logic exists = slots[slot].exists;
      automatic logic boundary = slots[slot].boundary;
      slot_need_query[slot] = exists && !queried_q[slot] &&
          (boundary || (slot < 2 && !boundary && slot_erased[slot]));
      slot_need_action[slot] = queried_q[slot] && erased_q[slot] && !done_q[slot] &&
          (boundary || slot_label[slot] != root_q);
    end

    slot_pick = (slot_need_query | slot_need_action) & ~done_q;
    pick_any  = |slot_pick;
    pick      = '0;
    for (int slot = 3; slot >= 0; slot--) begin
      if (slot_pick[slot]) pick = 3'(slot);
    end
  end

  // A read in the cycle of a write to one of its columns returns garbage
  // there. The words written in the read cycle are still in word_q, so they
  // are taken from there.
  always_comb begin
    for (int index = 0; index < 2; index++) begin
      words_in[index] = vp_rd_data_i[word_bank_q[index]];
      for (int last = 0; last < 2; last++) begin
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

  // Plane access: load and pair reads here, growth in the pipeline
  always_comb begin
    vp_rd_en_o   = pipe_rd_en;
    vp_rd_addr_o = pipe_rd_addr;
    vp_wr_en_o   = pipe_wr_en;
    vp_wr_col_o  = pipe_wr_col;
    vp_wr_addr_o = pipe_wr_addr;
    vp_wr_data_o = pipe_wr_data;
    if (load_take) begin
      for (int index = 0; index < 4; index++) begin
        if (item_word_en[index] && (index == 0 || 2'(index) == item_aux_word)) begin
          vp_rd_en_o[item_word_bank[index]]   = 1'b1;
          vp_rd_addr_o[item_word_bank[index]] = item_word_addr[index];
        end
      end
    end
    if (state_q == StPairRead) begin
      for (int index = 0; index < 4; index++) begin
        if (nbr_word_en[index]) begin
          vp_rd_en_o[nbr_word_bank[index]]   = 1'b1;
          vp_rd_addr_o[nbr_word_bank[index]] = nbr_word_addr[index];
        end
      end
    end
    for (int index = 0; index < 2; index++) begin
      if (write_word[index]) begin
        vp_wr_en_o[word_bank_q[index]]   = 1'b1;
        vp_wr_col_o[word_bank_q[index]]  = '1;
        vp_wr_addr_o[word_bank_q[index]] = word_addr_q[index];
        vp_wr_data_o[word_bank_q[index]] = word_next[index];
      end
    end
  end

  // Load
  label_t                            alloc_label;
  logic                              clusters_full;
  uf_attr_t                          alloc_attr;
  logic                              commit_self;
  logic     [      2:0]              pair_slot;
  logic     [GrowW-1:0]              pair_grow;
  logic     [      1:0][VpWordW-1:0] pair_words;
  update_t                           pair_update;
  logic                              item_done;
  logic                              item_pushed;

  always_comb begin
    commit_self = vertex_q.t < desc_q.commit_layers;
    alloc_attr = '{
        size: ClusterSizeW'(1),
        parity: item_q.defect,
        boundary: 1'b0,
        commit: commit_self
    };
    alloc_label = label_t'(clusters_q);
    clusters_full = clusters_q == Cfg.cluster_cap;
    item_pushed = item_q.pair == PairNone && !item_q.pair_first;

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
    pair_words[held_of(slots[pair_slot].word)] =
        set_grow(pair_words[held_of(slots[pair_slot].word)], slots[pair_slot].lane, pair_grow);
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
  end

  // Partner of a pair vertex in the fusion phase: the one neighbor under the
  // pair's label. The labels around the vertex are taken into flops first.
  // The slots above and below come first in (t, y, x) order.
  logic   [5:0] partner_hit;
  logic   [2:0] partner_slot;
  vtx_t         partner_vertex;
  logic         partner_first;
  label_t       pair_label_q;
  label_t [5:0] pair_around_q;
  label_t       pair_root_q;

  always_ff @(posedge clk_i) begin
    if (state_q == StPairData) begin
      pair_label_q <= vp_get(
          Cfg, vp_word_t'(vp_rd_data_i[nbr_word_bank[0]]), vp_lane(vertex_q.y, vertex_q.x)
      ).label;
      for (int slot = 0; slot < 6; slot++) begin
        pair_around_q[slot] <= vp_get(
            Cfg, vp_word_t'(vp_rd_data_i[nbr_word_bank[slots[slot].word]]), slots[slot].lane).label;
      end
    end
  end

  always_comb begin
    for (int slot = 0; slot < 6; slot++) begin
      partner_hit[slot] = slots[slot].exists && !slots[slot].boundary &&
          pair_around_q[slot] == pair_label_q;
    end
    partner_slot = '0;
    for (int slot = 5; slot >= 0; slot--) begin
      if (partner_hit[slot]) partner_slot = 3'(slot);
    end
    partner_vertex.t = slots[partner_slot].t;
    partner_vertex.y = partner_slot < 3'd2 ? vertex_q.y - 1'b1 :
        (partner_slot < 3'd4 ? vertex_q.y + 1'b1 : vertex_q.y);
    partner_vertex.x = slots[partner_slot].lane[XW-1:0];
    partner_first = partner_slot inside {3'(SlotUpLeft), 3'(SlotUpRight), 3'(SlotBelow)};
  end

  vtx_t pair_second_q;

  // Control
  logic fusion_lost;
  logic push_lost;

  always_comb begin
    state_d = state_q;
    item_ready_o = 1'b0;
    uf_clear_o = 1'b0;
    uf_alloc_valid_o = 1'b0;
    uf_alloc_o = '{attr: alloc_attr};
    uf_find_valid_o = '0;
    uf_find_o = '0;
    uf_merge_valid_o = 1'b0;
    uf_merge_o = '{label_a: root_q, label_b: slot_label[pick]};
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
    list_pop = 1'b0;
    write_word = '0;
    word_next = word_q;
    dirty_next = dirty_q;
    grown_valid_o = 1'b0;
    load_take = 1'b0;
    item_done = 1'b0;
    pipe_flush = 1'b0;
    sweep_start_o = 1'b0;
    fusion_next = 1'b0;
    pair_set = 1'b0;
    pair_set_label = LabelW'(slot_label[pair_slot]);
    pair_clear = fusion_store && append_pair;
    pair_clear_label = LabelW'(append_q.b);
    event_o = '0;
    if (state_q == StLoadWords) word_next = words_in;

    unique case (state_q)
      StIdle: begin
        if (start_i) begin
          uf_clear_o = 1'b1;
          list_clear = 1'b1;
          pipe_flush = 1'b1;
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
            write_word = {held_of(slots[pair_slot].word), 1'b1};
            item_done  = 1'b1;
            pair_set   = 1'b1;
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
            write_word = 2'b01;
            item_done = 1'b1;
          end else begin
            state_d = StLoadAlloc;
          end
        end

        // A plain item is done in this cycle, and the next one is taken
        if (item_done) begin
          list_push = item_pushed;
          if (list_push && list_full_held) begin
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
          dirty_next = {held_of(slots[pair_slot].word), 1'b1};
          pair_set   = 1'b1;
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
        list_push  = item_pushed;
        if (list_push && list_full_held) begin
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

      // Erased edges of a loaded vertex, in slot order
      StSlots: begin
        if (!pick_any) begin
          state_d = item_q.last ? StFence : StLoadItem;
        end else if (slot_need_query[pick]) begin
          ers_q_valid_o = 1'b1;
          state_d = StErasureWait;
        end else if (slots[pick].boundary) begin
          uf_update_valid_o = 1'b1;
          uf_update_o = '{
              label: root_q,
              add_size: 1'b0,
              flip_parity: 1'b0,
              set_boundary: 1'b1,
              set_commit: 1'b0
          };
        end else begin
          uf_merge_valid_o = 1'b1;
          if (uf_merge_ready_i) state_d = StMergeWait;
        end
      end
      StErasureWait:   state_d = StErasureAnswer;
      StErasureAnswer: state_d = StSlots;
      StMergeWait: begin
        if (uf_merge_rsp_valid_i) state_d = StSlots;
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
          state_d = StGrow;
        end
      end

      // Grow phase: the step's entries stream through the pipeline
      StGrow: begin
        list_pop = step_left_q != '0 && ($clog2(FetchDepth) + 1)'(fetch_count_q) +
            ($clog2(FetchDepth) + 1)'(list_pop_valid) < ($clog2(FetchDepth) + 1)'(FetchDepth - 1);
        uf_find_valid_o[0] = pipe_find_valid;
        uf_find_o[0] = pipe_find;
        uf_update_valid_o = pipe_update_valid;
        uf_update_o = pipe_update;
        ers_q_valid_o = pipe_ers_valid;
        ers_q_o = pipe_ers;
        list_push = pipe_push;
        list_push_entry = pipe_push_entry;
        if (grow_done) begin
          state_d = StFuse;
        end

        // A step after a fusion phase starts before the table's active count
        // is known. The first root answer of the step comes after every union,
        // so the count is exact with it, and the step is either confirmed or
        // dropped before any entry can have changed the plane.
        if (speculative_q && uf_find_rsp_valid_i[0]) begin
          if (uf_active_count_i == '0) begin
            pipe_flush = 1'b1;
            list_push = 1'b0;
            state_d = StDone;
          end else begin
            event_o.growth_step = 1'b1;
          end
        end
      end

      // Fusion phase: one union or boundary mark a cycle, in list order
      StFuse: begin
        if (fusion_index_q == fusion_count_q) begin
          state_d = list_count == '0 ? StDone : StGrow;
        end else if (!fusion_head_valid) begin
          state_d = StFuse;
        end else if (fusion_head.boundary) begin
          uf_update_valid_o = 1'b1;
          uf_update_o = '{
              label: fusion_head.a,
              add_size: 1'b0,
              flip_parity: 1'b0,
              set_boundary: 1'b1,
              set_commit: 1'b0
          };
          fusion_next = uf_update_ready_i;
        end else if (fusion_head_pair) begin
          state_d = StPairRead;
        end else begin
          uf_merge_valid_o = 1'b1;
          uf_merge_o = '{label_a: fusion_head.a, label_b: fusion_head.b};
          fusion_next = uf_merge_ready_i;
        end
      end

      // The first entry of the step on an intact pair: the pair's label and
      // partner come from the plane, then the union, then both pushes
      StPairRead: state_d = StPairData;
      StPairData: state_d = StPairMerge;
      StPairMerge: begin
        uf_merge_valid_o = 1'b1;
        uf_merge_o = '{label_a: pair_root_q, label_b: pair_label_q};
        if (uf_merge_ready_i) begin
          list_push = 1'b1;
          list_push_entry = partner_first ? partner_vertex : vertex_q;
          state_d = list_full_held ? StDone : StPairPush;
        end
      end
      StPairPush: begin
        list_push = 1'b1;
        list_push_entry = pair_second_q;
        fusion_next = 1'b1;
        state_d = list_full_held ? StDone : StFuse;
      end

      StDone: begin
        grown_valid_o = 1'b1;
        if (grown_ready_i) state_d = StIdle;
      end

      // Early-load abort: a find drains the table, which may be clearing
      // only when every accepted operation has answered, then the table is
      // cleared and the plane swept. Without an allocated label nothing is in
      // flight, and a find on label 0 would go round forever, so we skip it.
      StAbort: begin
        if (clusters_q == '0) begin
          state_d = StAbortWait;
        end else begin
          uf_find_valid_o[0] = 1'b1;
          uf_find_o[0]       = '{label: '0, tag: '0};
          if (uf_find_ready_i[0]) state_d = StAbortWait;
        end
      end
      StAbortWait: begin
        if (uf_find_rsp_valid_i[0] || clusters_q == '0) begin
          uf_clear_o    = 1'b1;
          list_clear    = 1'b1;
          pipe_flush    = 1'b1;
          sweep_start_o = 1'b1;
          state_d       = StAbortSweep;
        end
      end
      StAbortSweep: begin
        if (!sweep_busy_i) state_d = StIdle;
      end
      default: state_d = StIdle;
    endcase

    // Losses in growth
    fusion_lost = pipe_fusion && fusion_full;
    push_lost   = list_push && list_full_held;
    if (grow_phase && (fusion_lost || push_lost)) begin
      pipe_flush = 1'b1;
      state_d = StDone;
    end

    if (load_abort_i && state_q inside {StLoadItem, StLoadWords, StLoadPair, StLoadAlloc,
                                        StLoadWrite, StDrain, StSlots, StErasureWait,
                                        StErasureAnswer, StMergeWait}) begin
      item_ready_o = 1'b0;
      load_take = 1'b0;
      state_d = StAbort;
    end

    event_o.fault_frontier = push_lost || (grow_phase && fusion_lost) ||
        (grown_valid_o && grown_ready_i && oversize_lost);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q       <= StIdle;
      lost_q        <= LostNone;
      clusters_q    <= '0;
      step_left_q   <= '0;
      speculative_q <= 1'b0;
      query_slot_q  <= '0;
      done_q        <= '0;
      queried_q     <= '0;
      erased_q      <= '0;
      dirty_q       <= '0;
    end else begin
      state_q <= state_d;
      dirty_q <= dirty_next;

      if (state_q == StIdle && start_i) begin
        lost_q     <= LostNone;
        clusters_q <= '0;
      end
      if (uf_alloc_valid_o && uf_alloc_ready_i) clusters_q <= clusters_q + 1'b1;
      if (event_o.fault_clusters) lost_q <= LostClusters;
      if (push_lost || (grow_phase && fusion_lost)) lost_q <= LostFrontier;
      if ((state_q == StStep || state_q == StFuse) && state_d == StGrow) step_left_q <= list_count;
      if (state_q == StFuse && state_d == StGrow) speculative_q <= 1'b1;
      if (state_q == StGrow && uf_find_rsp_valid_i[0]) speculative_q <= 1'b0;
      if (list_pop) step_left_q <= step_left_q - 1'b1;

      // Slot bookkeeping of the loaded vertex
      if (state_q == StLoadWords || state_q == StLoadWrite) begin
        done_q    <= '0;
        queried_q <= '0;
        erased_q  <= '0;
      end
      if (state_q == StSlots && pick_any) begin
        if (slot_need_query[pick]) begin
          queried_q[pick] <= 1'b1;
          query_slot_q    <= pick;
        end else if (slots[pick].boundary) begin
          if (uf_update_ready_i) done_q[pick] <= 1'b1;
        end else if (uf_merge_ready_i) begin
          done_q[pick] <= 1'b1;
        end
      end
      if (state_q == StErasureAnswer) erased_q[query_slot_q] <= ers_a_i.hit;
    end
  end

  // Datapath registers
  always_ff @(posedge clk_i) begin
    if (state_q == StIdle && start_i) desc_q <= start_desc_i;
    if (load_take) begin
      item_q         <= item_i;
      vertex_q       <= item_vertex;
      word_bank_q[0] <= item_word_bank[0];
      word_addr_q[0] <= item_word_addr[0];
      word_bank_q[1] <= item_word_bank[item_aux_word];
      word_addr_q[1] <= item_word_addr[item_aux_word];
    end
    if (state_q == StFuse) begin
      vertex_q    <= fusion_head.vertex;
      pair_root_q <= fusion_head.a;
    end
    if (state_q == StPairMerge) pair_second_q <= partner_first ? vertex_q : partner_vertex;
    word_q <= word_next;

    // Root of the loaded vertex's cluster
    if (uf_alloc_valid_o && uf_alloc_ready_i) root_q <= alloc_label;
    if (state_q == StLoadWords && item_q.pair != PairNone) root_q <= slot_label[pair_slot];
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
                           item_q.x, uf_find_rsp_valid_i[1], uf_find_rsp_i[1], uf_find_ready_i[1]};

`ifndef SYNTHESIS
  // Cycles per phase of every window, printed with +bsq_engine_cycles
  int unsigned load_cycles;
  int unsigned grow_cycles;
  int unsigned fuse_cycles;
  int unsigned other_cycles;
  int unsigned entries;
  int unsigned steps;

  always_ff @(posedge clk_i) begin
    if (state_q == StIdle) begin
      load_cycles  <= 0;
      grow_cycles  <= 0;
      fuse_cycles  <= 0;
      other_cycles <= 0;
      entries      <= 0;
      steps        <= 0;
    end else if (state_q != StDone) begin
      if (state_q inside {StLoadItem, StLoadWords, StLoadPair, StLoadAlloc, StLoadWrite, StDrain,
                          StSlots, StErasureWait, StErasureAnswer, StMergeWait}) begin
        load_cycles <= load_cycles + 1;
      end else if (state_q == StGrow) begin
        grow_cycles <= grow_cycles + 1;
      end else if (state_q inside {StFuse, StPairRead, StPairData, StPairMerge, StPairPush}) begin
        fuse_cycles <= fuse_cycles + 1;
      end else begin
        other_cycles <= other_cycles + 1;
      end
      if (fetch_take) entries <= entries + 1;
      if (event_o.growth_step) steps <= steps + 1;
    end
    if (state_q != StDone && state_d == StDone && $test$plusargs("bsq_engine_cycles")) begin
      $display(
          "bsq_growth_engine: basis %0d window %0d: load %0d, grow %0d for %0d entries, fusion %0d, other %0d cycles, %0d steps, %0d clusters, lost %0d",
          desc_q.basis, desc_q.index, load_cycles, grow_cycles, entries, fuse_cycles, other_cycles,
          steps, clusters_q, lost_q);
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
  a_pop_in_step :
  assert property (@(posedge clk_i) disable iff (!rst_ni) list_pop |-> step_left_q != '0);
  a_fetch_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) fetch_count_q <= ($clog2(
      FetchDepth
  ) + 1)'(FetchDepth));
  a_pipe_idle_outside_growth :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !grow_phase |-> !pipe_update_valid);
  a_fusion_in_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni) fusion_index_q <= fusion_count_q);
  a_fusion_one_port :
  assert property (@(posedge clk_i) disable iff (!rst_ni) fusion_store |-> !fetch_issue);
  a_fusion_queue :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      fetch_words_q + 2'(fetch_pending_q) <= 2'd2);
  a_fusion_head_stored :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      fusion_head_valid |-> fusion_index_q < fusion_count_q);
  a_fusion_pair_kind :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      fusion_head_valid |-> Cfg.predecode || !fusion_head_pair);
`endif

endmodule
