// Label assignment of the growth engine, one vertex a cycle. Candidates of
// layer t go to the predecoder once layer t+2 is loaded (without it, as soon
// as their row is complete), and each answer, in load order, is decided in
// the cycle it arrives. The vertex becomes half of
// an unclaimed pair or takes a label, that of an erased up-neighbor or a new
// one, and its table, union, plane and aux requests go out while the next
// answer is decided. The label write waits a cycle when the load writes the
// same plane bank. Labels of erased vertices of the row above are kept in
// a row buffer, because the plane's read port belongs to the predecoder
// during load. Without the predecoder a defect with no erased slot also
// takes its first growth with its label, and a read of its neighborhood
// unites it with the earlier neighbors that grew the same way.
module bsq_growth_label
  import bsq_pkg::*;
  import bsq_growth_pkg::*;
#(
    parameter cfg_t Cfg = CfgDefault,
    parameter type item_t = load_item_t,
    parameter type pd_item_t = bsq_pkg::pd_item_t,
    parameter type alloc_req_t = uf_alloc_req_t,
    parameter type merge_req_t = uf_merge_req_t,
    parameter type update_t = uf_update_t,
    parameter type wr_t = vp_wr_t,
    parameter type aux_req_t = vp_aux_req_t,
    parameter type nbr_req_t = vp_nbr_req_t,
    parameter type nbr_rsp_t = vp_nbr_rsp_t,
    localparam int unsigned LabelW = int'(Cfg.label_w),
    localparam int unsigned EntryW = LabelW + IdxW
) (
    input  logic                     clk_i,
    input  logic                     rst_ni,
    input  logic                     clear_i,
    input  logic                     basis_i,
    input  logic       [  DistW-1:0] distance_i,
    input  logic       [WinLenW-1:0] commit_layers_i,
    input  logic       [WinLenW-1:0] num_layers_i,
    input  logic                     open_bottom_i,
    input  logic                     open_top_i,
    input  logic       [WeightW-1:0] weight_space_i,
    input  logic       [WeightW-1:0] weight_time_i,
    input  logic       [   LayerW:0] layers_ended_i,
    input  logic                     load_done_i,
    input  logic                     sweep_busy_i,
    input  logic                     discard_i,
    // Candidates from the list
    input  logic                     cand_valid_i,
    output logic                     cand_ready_o,
    input  logic       [ EntryW-1:0] cand_i,
    output logic                     cand_wait_o,
    // Predecoder
    output logic                     pd_in_valid_o,
    input  logic                     pd_in_ready_i,
    output item_t                    pd_in_o,
    input  logic                     pd_out_valid_i,
    output logic                     pd_out_ready_o,
    input  pd_item_t                 pd_out_i,
    // Cluster table
    output logic                     alloc_valid_o,
    input  logic                     alloc_ready_i,
    output alloc_req_t               alloc_o,
    output logic                     update_valid_o,
    input  logic                     update_ready_i,
    output update_t                  update_o,
    output logic                     merge_valid_o,
    input  logic                     merge_ready_i,
    output merge_req_t               merge_o,
    // Plane write, label table and pair list
    output logic                     wr_valid_o,
    output wr_t                      wr_o,
    input  logic                     load_wr_valid_i,
    input  vtx_t                     load_wr_vtx_i,
    output logic                     load_wr_hold_o,
    output logic                     aux_valid_o,
    input  logic                     aux_ready_i,
    output aux_req_t                 aux_req_o,
    // Neighborhood reads of vertices grown at load
    output logic                     nbr_valid_o,
    output nbr_req_t                 nbr_req_o,
    input  logic                     nbr_valid_i,
    input  nbr_rsp_t                 nbr_rsp_i,
    // Frontier push, or a vertex grown at load that step 1 would drop
    output logic                     push_valid_o,
    output logic       [ EntryW-1:0] push_entry_o,
    output logic                     drop_o,
    output logic                     grown_any_o,
    output logic                     deferred_any_o,
    output logic       [       10:0] load_fusion_o,
    output logic       [        9:0] labels_o,
    output logic       [        9:0] pairs_o,
    output logic                     pair_o,
    output lost_e                    lost_o,
    output logic                     busy_o,
    output logic                     aux_busy_o
);

  localparam int unsigned ClusterCap = int'(Cfg.cluster_cap);
  localparam int unsigned PairCap = int'(Cfg.pair_cap);
  localparam int unsigned Cols = 1 << XW;
  localparam int unsigned LabelCountW = $clog2(ClusterCap + 1);
  localparam int unsigned PairCountW = (PairCap > 0) ? $clog2(PairCap + 1) : 1;

  typedef logic [LabelW-1:0] short_label_t;

  typedef enum logic {
    StIdle,
    StAct
  } state_e;

  // Candidate entry: defect, erased slots and the vertex
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic item_t cand_item(logic [EntryW-1:0] entry);
    item_t item;
    item = '0;
    item.vtx = entry[$bits(vtx_t)-1:0];
    item.erased_slots = entry[$bits(vtx_t)+:4];
    item.defect = entry[$bits(vtx_t)+4];
    item.erased = item.erased_slots != '0;
    return item;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Plane bank of a vertex: layer residue by 3 and row-pair parity
  localparam int unsigned Layers = 1 << LayerW;

  typedef logic [Layers-1:0][1:0] residue_table_t;

  function automatic residue_table_t residue_table();
    residue_table_t table_out;
    for (int t = 0; t < int'(Layers); t++) table_out[t] = 2'(t % 3);
    return table_out;
  endfunction

  localparam residue_table_t Residue = residue_table();

  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [2:0] plane_bank(vtx_t vtx);
    return {Residue[vtx.t], vtx.y[1]};
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Candidates of layer t wait until layer t+2 has ended, because the
  // predecoder looks at the layers above. Without it the store hands out a
  // row only once it is complete, and nothing else waits.
  logic cand_judge;
  item_t cand_view;
  logic [9:0] in_flight_q;

  assign cand_view = cand_item(cand_i);
  assign cand_wait_o = cand_valid_i && !cand_judge;
  assign cand_judge = !Cfg.predecode || load_done_i ||
      (LayerW + 1)'(cand_view.vtx.t) + (LayerW + 1)'(3) <= layers_ended_i;

  // Judged items, from the predecoder or straight from the list
  logic     judge_valid;
  pd_item_t judge;
  logic     judge_take;

  always_comb begin
    pd_in_o = cand_view;
    if (Cfg.predecode) begin
      pd_in_valid_o  = cand_valid_i && cand_judge;
      cand_ready_o   = pd_in_ready_i && cand_judge;
      judge_valid    = pd_out_valid_i;
      judge          = pd_out_i;
      pd_out_ready_o = judge_take;
    end else begin
      pd_in_valid_o  = 1'b0;
      cand_ready_o   = judge_take;
      judge_valid    = cand_valid_i && cand_judge;
      judge          = '0;
      judge.item     = cand_view;
      judge.pair     = PairNone;
      pd_out_ready_o = 1'b0;
    end
  end

  // Act stage registers, loaded by each decision
  state_e state_q;
  logic a_first_q;
  logic pair_q;
  logic first_q;
  logic new_q;
  logic join_q;
  short_label_t label_q;
  short_label_t other_q;
  vtx_t vtx_q;
  logic defect_q;
  logic boundary_q;
  logic commit_q;
  slot_e partner_q;
  logic table_done_q;
  logic merge_done_q;
  logic aux_done_q;
  logic wr_done_q;
  logic orphan_q;
  logic finish;
  logic lg_q;
  logic drop_q;

  // Geometry of the judged vertex
  item_t item;
  logic rho;
  logic [XW-1:0] x_last;
  logic [3:0] slot_vertex;
  logic [3:0] slot_bound;
  logic [XW-1:0] up_x[2];
  logic [1:0] up_erased;
  short_label_t up_label[2];
  logic boundary;
  logic commit;
  logic new_row;

  // Row buffer of erased-vertex labels. A label goes in one decision late,
  // because with odd row parity the next vertex of the row still reads the
  // row above at the column just taken. A vertex of a new row sees the
  // pending label through a bypass. The row is compared with the last
  // decided vertex, which is stale after a clear, and that is safe because
  // an erased up-neighbor is always decided before the vertex below it.
  short_label_t [Cols-1:0] row_label_q;
  logic pend_valid_q;
  logic [XW-1:0] pend_x_q;
  short_label_t pend_label_q;

  always_comb begin
    item = judge.item;
    rho = item.vtx.y[0] ^ basis_i;
    x_last = XW'((distance_i - DistW'(3)) >> 1);
    new_row = {item.vtx.t, item.vtx.y} != {vtx_q.t, vtx_q.y};
    for (int s = 0; s < 4; s++) begin
      automatic logic up = s < 2;
      automatic logic left = s == 0 || s == 2;
      automatic logic exists = up ? item.vtx.y != '0 : YW'(item.vtx.y) < YW'(distance_i);
      slot_bound[s]  = exists && (left ? rho && item.vtx.x == '0 : !rho && item.vtx.x == x_last);
      slot_vertex[s] = exists && !slot_bound[s];
    end
    up_x[0] = rho ? item.vtx.x - XW'(1) : item.vtx.x;
    up_x[1] = rho ? item.vtx.x : item.vtx.x + XW'(1);
    for (int s = 0; s < 2; s++) begin
      up_erased[s] = item.erased_slots[s] && slot_vertex[s];
      up_label[s]  = row_label_q[up_x[s]];
      if (new_row && pend_valid_q && pend_x_q == up_x[s]) up_label[s] = pend_label_q;
    end
    boundary = (item.erased_slots & slot_bound) != '0;
    commit   = int'(item.vtx.t) < int'(commit_layers_i);
  end

  // Decision
  logic [LabelCountW-1:0] labels_q;
  logic [PairCountW-1:0] pairs_q;
  lost_e lost_q;
  logic decide;
  logic accept;
  logic lost_cluster;
  logic lost_pair;
  logic is_pair;
  logic is_new;
  short_label_t label_d;

  // Growth at load, without the predecoder. A defect with no erased slot is
  // a singleton that step 1 grows to g = 1, so it takes that growth with its
  // label. With weights of 2 or more the growth completes only the edges of
  // weight 2 to earlier neighbors grown the same way, and those unions go
  // out at load from the neighborhood read of the vertex. It stays on the
  // frontier list unless every edge it has is complete then, which can only
  // happen in row d of a closed top layer, and that case is judged here from
  // flags of rows d-1 and d. Such a vertex next to a deferred one is deferred too,
  // because step 1 would judge it after that neighbor grows.
  localparam bit LoadGrow = !Cfg.predecode;
  localparam int unsigned ReadDepth = 8;
  localparam int unsigned ReadW = $clog2(ReadDepth);
  localparam int unsigned GroupDepth = 4;
  localparam int unsigned GroupW = $clog2(GroupDepth);

  typedef struct packed {
    logic              valid;
    logic [LayerW-1:0] t;
    logic [Cols-1:0]   grown;
    logic [Cols-1:0]   deferred;
  } flag_row_t;

  // A vertex of a new layer starts the row afresh
  function automatic flag_row_t flag_row_next(flag_row_t row, logic [LayerW-1:0] t,
                                              logic [XW-1:0] x, logic grown);
    flag_row_t next = row;
    if (!row.valid || row.t != t) begin
      next = '0;
      next.valid = 1'b1;
      next.t = t;
    end
    next.grown[x] = grown;
    next.deferred[x] = !grown;
    return next;
  endfunction

  flag_row_t row_above_q;
  flag_row_t row_last_q;
  flag_row_t row_prev_q;
  flag_row_t below_row;
  logic lg_item;
  logic lg_top;
  logic [1:0] up_grown;
  logic [1:0] up_ok;
  logic below_grown;
  logic below_deferred;
  logic below_ok;
  logic near_deferred;
  logic lg_d;
  logic drop_d;
  logic lg_room;
  logic [LayerW-1:0] t_below;

  always_comb begin
    t_below = item.vtx.t - LayerW'(1);
    below_row = (row_last_q.valid && row_last_q.t == t_below) ? row_last_q : row_prev_q;
    lg_item = LoadGrow && item.defect && item.erased_slots == '0 && weight_space_i >= 2'd2 &&
        weight_time_i >= 2'd2;
    lg_top = YW'(item.vtx.y) == YW'(distance_i) && !open_top_i &&
        (LayerW + 1)'(item.vtx.t) + (LayerW + 1)'(1) == (LayerW + 1)'(num_layers_i);
    near_deferred = 1'b0;
    for (int s = 0; s < 2; s++) begin
      automatic logic same_layer = row_above_q.valid && row_above_q.t == item.vtx.t;
      up_grown[s] = same_layer && row_above_q.grown[up_x[s]];
      up_ok[s] = slot_vertex[s] && up_grown[s] && weight_space_i == 2'd2;
      if (slot_vertex[s] && same_layer && row_above_q.deferred[up_x[s]]) near_deferred = 1'b1;
    end
    below_grown = item.vtx.t != '0 && below_row.valid && below_row.t == t_below &&
        below_row.grown[item.vtx.x];
    below_deferred = item.vtx.t != '0 && below_row.valid && below_row.t == t_below &&
        below_row.deferred[item.vtx.x];
    below_ok = (item.vtx.t == '0) ? !open_bottom_i : below_grown && weight_time_i == 2'd2;
    if (below_deferred) near_deferred = 1'b1;
    lg_d   = lg_item && !(lg_top && near_deferred);
    drop_d = lg_d && lg_top && up_ok == 2'b11 && below_ok;
  end

  assign is_pair = judge.pair != PairNone;
  assign is_new = !is_pair && up_erased == '0;
  assign label_d = up_erased[0] ? up_label[0] : up_erased[1] ? up_label[1] :
      short_label_t'(labels_q);
  assign decide = judge_valid && (state_q == StIdle || finish) && !orphan_q && !discard_i &&
      lost_q == LostNone && lg_room;
  assign lost_cluster = decide && is_new && int'(labels_q) >= ClusterCap;
  // Without the predecoder no pair is ever judged and the cap is zero
  /* verilator lint_off UNSIGNED */
  assign lost_pair = decide && judge.pair == PairFirst && int'(pairs_q) >= PairCap;
  /* verilator lint_on UNSIGNED */
  assign accept = decide && !lost_cluster && !lost_pair;
  assign judge_take = decide || (judge_valid && (discard_i || lost_q != LostNone));

  // Requests of the vertex in hand, all from flops. The write and the push
  // go out in its first cycle, the table, union and aux requests as their
  // ports take them. A new label goes to the label table, the first vertex
  // of a pair to the pair list, whose index the decision kept in other_q.
  logic table_go;
  logic merge_go;
  logic aux_go;
  logic aux_want;
  logic wr_want;
  logic wr_go;
  aux_req_t aux_req;

  // Without the predecoder the label-table writes go through a queue of eight,
  // because the plane holds an aux write while its bank is written, and that
  // would hold up every new label behind it. Only label-table writes use it.
  localparam int unsigned AuxQueue = Cfg.predecode ? 0 : 8;
  localparam int unsigned AuxPtrW = (AuxQueue > 1) ? $clog2(AuxQueue) : 1;

  aux_req_t [(AuxQueue > 0 ? AuxQueue : 1)-1:0] auxq_q;
  logic [AuxPtrW-1:0] auxq_head_q;
  logic [AuxPtrW:0] auxq_count_q;
  logic auxq_room;
  logic auxq_push;
  logic auxq_pop;

  assign aux_want = pair_q ? first_q : new_q;

  // Unions of vertices grown at load, a group of up to three per vertex in
  // slot order
  logic [GroupDepth-1:0][LabelW-1:0] grp_root_q;
  logic [GroupDepth-1:0][2:0][LabelW-1:0] grp_label_q;
  logic [GroupDepth-1:0][2:0] grp_left_q;
  logic [GroupW-1:0] grp_head_q;
  logic [GroupW:0] grp_count_q;
  logic grp_valid;
  logic [1:0] grp_slot;
  logic grp_take;
  logic grp_pop;
  logic own_merge_valid;
  merge_req_t grp_merge;

  // A request once offered stays offered, so the label stage's own request
  // goes first unless a union was offered and not taken
  logic grp_hold_q;
  logic own_request;

  always_comb begin
    own_request = state_q == StAct && !pair_q && (!table_done_q || (join_q && !merge_done_q));
    grp_valid = LoadGrow && grp_count_q != '0 && (grp_hold_q || !own_request);
    grp_slot = grp_left_q[grp_head_q][0] ? 2'd0 : grp_left_q[grp_head_q][1] ? 2'd1 : 2'd2;
    grp_merge = '0;
    grp_merge.label_a = label_t'(grp_root_q[grp_head_q]);
    grp_merge.label_b = label_t'(grp_label_q[grp_head_q][grp_slot]);
    grp_take = grp_valid && merge_ready_i;
    grp_pop = grp_take && (grp_left_q[grp_head_q] & ~(3'b001 << grp_slot)) == '0;
  end

  always_comb begin
    alloc_valid_o = state_q == StAct && !pair_q && new_q && !table_done_q && !grp_valid;
    alloc_o = '0;
    alloc_o.attr.size = ClusterSizeW'(1);
    alloc_o.attr.parity = defect_q;
    alloc_o.attr.boundary = boundary_q;
    alloc_o.attr.commit = commit_q;

    update_valid_o = state_q == StAct && !pair_q && !new_q && !table_done_q && !grp_valid;
    update_o = '0;
    update_o.label = label_t'(label_q);
    update_o.add_size = 2'd1;
    update_o.flip_parity = defect_q;
    update_o.set_boundary = boundary_q;
    update_o.set_commit = commit_q;

    // One table request a cycle: the union follows the update
    own_merge_valid = state_q == StAct && join_q && table_done_q && !merge_done_q && !grp_valid;
    merge_valid_o = own_merge_valid || grp_valid;
    merge_o = '0;
    merge_o.label_a = label_t'(label_q);
    merge_o.label_b = label_t'(other_q);
    if (grp_valid) merge_o = grp_merge;

    aux_req = '0;
    aux_req.write = 1'b1;
    aux_req.pair_list = pair_q;
    aux_req.index = pair_q ? AuxIndexW'(other_q) : AuxIndexW'(label_q);
    aux_req.data = AuxDataW'(vtx_q);
    if (pair_q) begin
      aux_req.data[$bits(vtx_t)+:2] = (partner_q == SlotDownLeft) ?
          2'd0 : (partner_q == SlotDownRight) ? 2'd1 : 2'd2;
    end
    // The queue is absent with the predecoder
    /* verilator lint_off UNSIGNED */
    auxq_room = int'(auxq_count_q) < AuxQueue;
    /* verilator lint_on UNSIGNED */
    if (AuxQueue > 0) begin
      aux_valid_o = auxq_count_q != '0;
      aux_req_o   = auxq_q[auxq_head_q];
    end else begin
      aux_valid_o = orphan_q || (state_q == StAct && aux_want && !aux_done_q);
      aux_req_o   = aux_req;
    end

    wr_want = state_q == StAct && !wr_done_q;
    wr_o = '0;
    wr_o.vtx = vtx_q;
    wr_o.center_en.label = 1'b1;
    wr_o.center_en.grow = pair_q || lg_q;
    wr_o.value.label = pair_q ? label_mark(Cfg, int'(partner_q)) : label_t'(label_q);
    wr_o.value.grow = lg_q ? GrowW'(1) :
        (partner_q == SlotBelow || partner_q == SlotAbove) ? half_up(weight_time_i) :
        half_up(weight_space_i);

    push_valid_o = state_q == StAct && a_first_q && !pair_q && !drop_q;
    push_entry_o = {label_q, vtx_to_idx(vtx_q)};
    drop_o = state_q == StAct && a_first_q && drop_q;

    table_go = (alloc_valid_o && alloc_ready_i) || (update_valid_o && update_ready_i);
    merge_go = own_merge_valid && merge_ready_i;
    aux_go = (AuxQueue > 0) ? state_q == StAct && aux_want && !aux_done_q && auxq_room :
        !orphan_q && aux_valid_o && aux_ready_i;
    auxq_push = AuxQueue > 0 && aux_go;
    auxq_pop = AuxQueue > 0 && aux_valid_o && aux_ready_i;
    // Without the predecoder the labels follow the load in the same layer,
    // so the two writes often meet on a bank. The load then waits instead,
    // because it runs ahead of the labels.
    load_wr_hold_o = !Cfg.predecode && wr_want && plane_bank(load_wr_vtx_i) == plane_bank(vtx_q);
    wr_go = wr_want && !(load_wr_valid_i && plane_bank(load_wr_vtx_i) == plane_bank(vtx_q));
    wr_valid_o = wr_go;
    finish = state_q == StAct && (pair_q || table_done_q || table_go) &&
        (!join_q || merge_done_q || merge_go) && (!aux_want || aux_done_q || aux_go) &&
        (wr_done_q || wr_go);
  end

  assign labels_o = 10'(labels_q);
  assign pairs_o  = 10'(pairs_q);
  assign pair_o   = finish && pair_q && first_q;
  assign lost_o   = lost_q;
  // Reads of vertices grown at load wait in order from the cycle the vertex
  // has finished, so its allocation is ahead of its unions in the table. A
  // read goes out only when its group will find room. It also takes the
  // word of the layer above, so while the sweep runs it waits until the
  // load has ended that layer, which the sweep had cleared.
  logic [ReadDepth-1:0][$bits(vtx_t)-1:0] rd_vtx_q;
  logic [ReadW-1:0] rd_head_q;
  logic [ReadW:0] rd_count_q;
  vtx_t rd_head;
  logic rd_valid;
  logic [VpNbrLatency-1:0] rd_flight_q;
  logic rsp_mine;
  logic [2:0] rsp_mask;
  logic [2:0][LabelW-1:0] rsp_label;
  logic [10:0] load_fusion_q;
  logic grown_any_q;
  logic deferred_any_q;

  assign rsp_mine = LoadGrow && rd_flight_q[VpNbrLatency-1];

  always_comb begin
    rd_head = rd_vtx_q[rd_head_q];
    rd_valid = LoadGrow && rd_count_q != '0 && int'(grp_count_q) + $countones(rd_flight_q) <
        GroupDepth && (!sweep_busy_i || load_done_i ||
                       (LayerW + 1)'(rd_head.t) + (LayerW + 1)'(2) <= layers_ended_i);
    nbr_valid_o = rd_valid;
    nbr_req_o = '0;
    nbr_req_o.vtx = rd_head;
    for (int k = 0; k < 3; k++) begin
      automatic int s = (k == 2) ? 4 : k;
      automatic logic [WeightW-1:0] weight = (k == 2) ? weight_time_i : weight_space_i;
      rsp_mask[k] = nbr_rsp_i.slot[s].kind == SlotVertex && nbr_rsp_i.slot[s].field.grow != '0 &&
          weight == 2'd2;
      rsp_label[k] = short_label_t'(nbr_rsp_i.slot[s].field.label);
    end
    lg_room = !LoadGrow || int'(rd_count_q) + int'(state_q == StAct && lg_q) < ReadDepth;
  end

  assign grown_any_o = grown_any_q;
  assign deferred_any_o = deferred_any_q;
  assign load_fusion_o = load_fusion_q;

  if (LoadGrow) begin : g_load_grow
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        rd_head_q         <= '0;
        rd_count_q        <= '0;
        grp_hold_q        <= 1'b0;
        rd_flight_q       <= '0;
        grp_head_q        <= '0;
        grp_count_q       <= '0;
        load_fusion_q     <= '0;
        grown_any_q       <= 1'b0;
        deferred_any_q    <= 1'b0;
        row_above_q.valid <= 1'b0;
        row_last_q.valid  <= 1'b0;
        row_prev_q.valid  <= 1'b0;
      end else if (clear_i) begin
        rd_count_q        <= '0;
        grp_hold_q        <= 1'b0;
        rd_flight_q       <= '0;
        grp_count_q       <= '0;
        load_fusion_q     <= '0;
        grown_any_q       <= 1'b0;
        deferred_any_q    <= 1'b0;
        row_above_q.valid <= 1'b0;
        row_last_q.valid  <= 1'b0;
        row_prev_q.valid  <= 1'b0;
      end else begin
        if (rd_valid) rd_head_q <= rd_head_q + 1'b1;
        rd_count_q  <= rd_count_q + (ReadW + 1)'(finish && lg_q) - (ReadW + 1)'(rd_valid);
        grp_hold_q  <= grp_valid && !merge_ready_i;
        rd_flight_q <= {rd_flight_q[VpNbrLatency-2:0], nbr_valid_o};
        if (grp_pop) grp_head_q <= grp_head_q + 1'b1;
        grp_count_q <= grp_count_q + (GroupW + 1)'(rsp_mine && rsp_mask != '0) -
            (GroupW + 1)'(grp_pop);
        if (rsp_mine) load_fusion_q <= load_fusion_q + 11'($countones(rsp_mask));
        if (accept && lg_d) grown_any_q <= 1'b1;
        if (accept && !lg_d) deferred_any_q <= 1'b1;

        // Flags of rows d-1 and d, for the vertices of row d
        if (accept && YW'(item.vtx.y) + YW'(1) == YW'(distance_i))
          row_above_q <= flag_row_next(row_above_q, item.vtx.t, item.vtx.x, lg_d);
        if (accept && YW'(item.vtx.y) == YW'(distance_i)) begin
          if (!row_last_q.valid || row_last_q.t != item.vtx.t) row_prev_q <= row_last_q;
          row_last_q <= flag_row_next(row_last_q, item.vtx.t, item.vtx.x, lg_d);
        end
      end
    end

    // The read's vertex, tag and center flags are not needed
    logic unused_rsp;
    assign unused_rsp = ^{nbr_valid_i, nbr_rsp_i};

    always_ff @(posedge clk_i) begin
      if (accept) begin
        lg_q   <= lg_d;
        drop_q <= drop_d;
      end
      if (finish && lg_q) rd_vtx_q[rd_head_q+ReadW'(rd_count_q)] <= vtx_q;
      if (rsp_mine && rsp_mask != '0) begin
        automatic logic [GroupW-1:0] tail = grp_head_q + GroupW'(grp_count_q);
        grp_root_q[tail]  <= short_label_t'(nbr_rsp_i.center.label);
        grp_label_q[tail] <= rsp_label;
        grp_left_q[tail]  <= rsp_mask;
      end
      if (grp_take && !grp_pop) grp_left_q[grp_head_q][grp_slot] <= 1'b0;
    end
  end else begin : g_no_load_grow
    logic unused_load_grow;
    assign lg_q = 1'b0;
    assign drop_q = 1'b0;
    assign rd_head_q = '0;
    assign rd_count_q = '0;
    assign grp_hold_q = 1'b0;
    assign rd_vtx_q = '0;
    assign rd_flight_q = '0;
    assign grp_head_q = '0;
    assign grp_count_q = '0;
    assign grp_root_q = '0;
    assign grp_label_q = '0;
    assign grp_left_q = '0;
    assign load_fusion_q = '0;
    assign grown_any_q = 1'b0;
    assign deferred_any_q = 1'b0;
    assign row_above_q = '0;
    assign row_last_q = '0;
    assign row_prev_q = '0;
    assign unused_load_grow = ^{nbr_valid_i, nbr_rsp_i, num_layers_i, open_bottom_i, open_top_i,
                                rsp_mask, rsp_label, rsp_mine, grp_pop, drop_d};
  end

  assign busy_o = state_q == StAct || in_flight_q != '0 || rd_count_q != '0 || rd_flight_q != '0 ||
      grp_count_q != '0;
  assign aux_busy_o = AuxQueue > 0 && auxq_count_q != '0;

  logic unused_item;
  assign unused_item = ^{item.layer_end, item.last};

  // An abort does not withdraw a label-table write the plane has not taken,
  // because the port holds a request until it is taken. We keep the act
  // registers and take no decision until it goes. The stale entry is
  // harmless: the next window writes every label it uses before the peel.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) orphan_q <= 1'b0;
    else if (orphan_q) orphan_q <= !aux_ready_i;
    else orphan_q <= AuxQueue == 0 && clear_i && aux_valid_o && !aux_ready_i;
  end

  // The queue drops its writes at a clear, except the one it offers, which
  // stays until the plane takes it
  if (AuxQueue > 0) begin : g_aux_queue
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        auxq_head_q  <= '0;
        auxq_count_q <= '0;
      end else begin
        if (auxq_pop) auxq_head_q <= auxq_head_q + 1'b1;
        if (clear_i) auxq_count_q <= (AuxPtrW + 1)'(aux_valid_o && !aux_ready_i);
        else auxq_count_q <= auxq_count_q + (AuxPtrW + 1)'(auxq_push) - (AuxPtrW + 1)'(auxq_pop);
      end
    end

    always_ff @(posedge clk_i) begin
      if (auxq_push) auxq_q[AuxPtrW'(auxq_head_q+AuxPtrW'(auxq_count_q))] <= aux_req;
    end
  end else begin : g_no_aux_queue
    logic unused_queue;
    assign auxq_head_q  = '0;
    assign auxq_count_q = '0;
    assign auxq_q       = '0;
    assign unused_queue = auxq_push ^ auxq_pop;
  end

  // Control state
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q      <= StIdle;
      a_first_q    <= 1'b0;
      table_done_q <= 1'b0;
      merge_done_q <= 1'b0;
      aux_done_q   <= 1'b0;
      wr_done_q    <= 1'b0;
      labels_q     <= '0;
      pairs_q      <= '0;
      lost_q       <= LostNone;
      in_flight_q  <= '0;
      pend_valid_q <= 1'b0;
    end else if (clear_i) begin
      state_q      <= StIdle;
      a_first_q    <= 1'b0;
      labels_q     <= '0;
      pairs_q      <= '0;
      lost_q       <= LostNone;
      in_flight_q  <= '0;
      pend_valid_q <= 1'b0;
    end else begin
      if (Cfg.predecode) begin
        in_flight_q <= in_flight_q + 10'(pd_in_valid_o && pd_in_ready_i) -
            10'(pd_out_valid_i && pd_out_ready_o);
      end
      if (lost_cluster) lost_q <= LostClusters;
      if (lost_pair) lost_q <= LostFrontier;

      a_first_q <= accept;
      if (accept) begin
        state_q      <= StAct;
        table_done_q <= 1'b0;
        merge_done_q <= 1'b0;
        aux_done_q   <= 1'b0;
        wr_done_q    <= 1'b0;
        pend_valid_q <= !is_pair && item.erased;
        if (is_new) labels_q <= labels_q + 1'b1;
        if (judge.pair == PairFirst) pairs_q <= pairs_q + 1'b1;
      end else begin
        if (finish) state_q <= StIdle;
        if (table_go) table_done_q <= 1'b1;
        if (merge_go) merge_done_q <= 1'b1;
        if (aux_go) aux_done_q <= 1'b1;
        if (wr_go) wr_done_q <= 1'b1;
      end
    end
  end

  // Datapath registers
  always_ff @(posedge clk_i) begin
    if (accept) begin
      pair_q <= is_pair;
      first_q <= judge.pair == PairFirst;
      new_q <= is_new;
      join_q <= !is_pair && up_erased == 2'b11 && up_label[0] != up_label[1];
      label_q <= label_d;
      other_q <= is_pair ? short_label_t'(pairs_q) : up_label[1];
      vtx_q <= item.vtx;
      defect_q <= item.defect;
      boundary_q <= boundary;
      commit_q <= commit;
      partner_q <= judge.partner;
      if (pend_valid_q) row_label_q[pend_x_q] <= pend_label_q;
      pend_x_q <= item.vtx.x;
      pend_label_q <= label_d;
    end
  end

  // Assertions
`ifndef SYNTHESIS
  initial begin
    assert (PairCap <= (1 << LabelW))
    else $fatal(1, "bsq_growth_label: a pair index must fit a label register");
  end
  a_alloc_in_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      alloc_valid_o |-> int'(label_q) < ClusterCap);
  a_one_vertex :
  assert property (@(posedge clk_i) disable iff (!rst_ni) accept |-> state_q == StIdle || finish);
  if (LoadGrow) begin : g_load_grow_checks
    // The drop judged from the row flags against the read of the vertex
    logic [VpNbrLatency-1:0] drop_flight_q;
    logic drop_wait_q[$];
    logic rsp_drop;

    always_ff @(posedge clk_i) begin
      if (!rst_ni || clear_i) begin
        drop_wait_q.delete();
        drop_flight_q <= '0;
      end else begin
        automatic logic issued = 1'b0;
        if (rd_valid) issued = drop_wait_q.pop_front();
        if (finish && lg_q) drop_wait_q.push_back(drop_q);
        drop_flight_q <= {drop_flight_q[VpNbrLatency-2:0], issued};
      end
    end

    always_comb begin
      rsp_drop = 1'b1;
      for (int s = 0; s < 6; s++) begin
        automatic logic [WeightW-1:0] weight = (s >= 4) ? weight_time_i : weight_space_i;
        if (s == 2 || s == 3 || s == 5) begin
          if (nbr_rsp_i.slot[s].kind != SlotAbsent) rsp_drop = 1'b0;
        end else if (nbr_rsp_i.slot[s].kind == SlotBoundary ||
                     (nbr_rsp_i.slot[s].kind == SlotVertex &&
                      !(nbr_rsp_i.slot[s].field.grow != '0 && weight == 2'd2))) begin
          rsp_drop = 1'b0;
        end
      end
    end

    a_read_answered :
    assert property (@(posedge clk_i) disable iff (!rst_ni) rsp_mine |-> nbr_valid_i &&
        nbr_rsp_i.vtx == $past(
        rd_head, VpNbrLatency
    ));
    a_drop_as_read :
    assert property (@(posedge clk_i) disable iff (!rst_ni || clear_i)
        rsp_mine |-> rsp_drop == drop_flight_q[VpNbrLatency-1]);
    a_group_room :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        rsp_mine && rsp_mask != '0 |-> int'(grp_count_q) < GroupDepth);
    a_one_table_request :
    assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(
        {alloc_valid_o, update_valid_o, merge_valid_o}
    ));
  end
  a_write_off_load_bank :
  assert property (@(posedge clk_i) disable iff (!rst_ni) wr_go && load_wr_valid_i |-> plane_bank(
      load_wr_vtx_i
  ) != plane_bank(
      vtx_q
  ));
`endif

endmodule
