// Label assignment of the growth engine. Candidates of layer t go to the
// predecoder once layer t+2 is loaded, and each answer, in load order, makes
// the vertex half of an unclaimed pair or gives it a label: the label of an
// erased up-neighbor, or a new one. Labels of erased vertices of the row
// above are kept in a row buffer, because the plane's read port belongs to
// the predecoder during load.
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
    localparam int unsigned LabelW = int'(Cfg.label_w),
    localparam int unsigned EntryW = LabelW + IdxW
) (
    input  logic                     clk_i,
    input  logic                     rst_ni,
    input  logic                     clear_i,
    input  logic                     basis_i,
    input  logic       [  DistW-1:0] distance_i,
    input  logic       [WinLenW-1:0] commit_layers_i,
    input  logic       [WeightW-1:0] weight_space_i,
    input  logic       [WeightW-1:0] weight_time_i,
    input  logic       [   LayerW:0] layers_ended_i,
    input  logic                     load_done_i,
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
    output logic                     aux_valid_o,
    input  logic                     aux_ready_i,
    output aux_req_t                 aux_req_o,
    // Frontier push
    output logic                     push_valid_o,
    output logic       [ EntryW-1:0] push_entry_o,
    output logic       [        9:0] labels_o,
    output logic       [        9:0] pairs_o,
    output logic                     pair_o,
    output lost_e                    lost_o,
    output logic                     busy_o
);

  localparam int unsigned ClusterCap = int'(Cfg.cluster_cap);
  localparam int unsigned PairCap = int'(Cfg.pair_cap);
  localparam int unsigned Cols = 1 << XW;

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

  // Candidates of layer t wait until layer t+2 has ended
  logic cand_judge;
  item_t cand_view;
  logic [9:0] in_flight_q;

  assign cand_view = cand_item(cand_i);
  assign cand_wait_o = cand_valid_i && !cand_judge;
  assign cand_judge = load_done_i || (LayerW + 1)'(cand_view.vtx.t) + (LayerW + 1)'(3) <=
      layers_ended_i;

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

  // Geometry of the judged vertex
  state_e state_q;
  item_t item;
  logic rho;
  logic [XW-1:0] x_last;
  logic [3:0] slot_vertex;
  logic [3:0] slot_bound;
  logic [XW-1:0] up_x[2];
  logic [1:0] up_erased;
  label_t up_label[2];
  logic boundary;
  logic commit;
  logic [RowIdxW-1:0] row;

  // Row buffer of erased-vertex labels, written one vertex late so that a
  // vertex can still read the row above at the column its left neighbor
  // has just taken
  short_label_t [Cols-1:0] row_label_q;
  logic [RowIdxW-1:0] row_q;
  logic pend_valid_q;
  logic [XW-1:0] pend_x_q;
  short_label_t pend_label_q;
  short_label_t [Cols-1:0] row_view;

  always_comb begin
    item = judge.item;
    rho = item.vtx.y[0] ^ basis_i;
    x_last = XW'((distance_i - DistW'(3)) >> 1);
    row = RowIdxW'(vtx_to_idx(item.vtx) >> XW);
    for (int s = 0; s < 4; s++) begin
      automatic logic up = s < 2;
      automatic logic left = s == 0 || s == 2;
      automatic logic exists = up ? item.vtx.y != '0 : YW'(item.vtx.y) < YW'(distance_i);
      slot_bound[s]  = exists && (left ? rho && item.vtx.x == '0 : !rho && item.vtx.x == x_last);
      slot_vertex[s] = exists && !slot_bound[s];
    end
    up_x[0]  = rho ? item.vtx.x - XW'(1) : item.vtx.x;
    up_x[1]  = rho ? item.vtx.x : item.vtx.x + XW'(1);
    row_view = row_label_q;
    if (row != row_q && pend_valid_q) row_view[pend_x_q] = pend_label_q;
    for (int s = 0; s < 2; s++) begin
      up_erased[s] = item.erased_slots[s] && slot_vertex[s];
      up_label[s]  = label_t'(row_view[up_x[s]]);
    end
    boundary = (item.erased_slots & slot_bound) != '0;
    commit   = int'(item.vtx.t) < int'(commit_layers_i);
  end

  // Decision registers of the item in hand
  logic pair_q;
  logic first_q;
  idx_t idx_q;
  logic new_q;
  logic join_q;
  label_t label_q;
  label_t other_q;
  logic [9:0] labels_q;
  logic [9:0] pairs_q;
  lost_e lost_q;
  logic decide;
  logic finish;
  logic lost_cluster;
  logic lost_pair;

  assign decide = state_q == StIdle && judge_valid && !discard_i && lost_q == LostNone;
  assign lost_cluster = decide && judge.pair == PairNone && up_erased == '0 &&
      int'(labels_q) >= ClusterCap;
  // Without the predecoder no pair is ever judged and the cap is zero
  /* verilator lint_off UNSIGNED */
  assign lost_pair = decide && judge.pair == PairFirst && int'(pairs_q) >= PairCap;
  /* verilator lint_on UNSIGNED */
  assign judge_take = finish ||
      (state_q == StIdle && judge_valid && (discard_i || lost_q != LostNone || lost_cluster || lost_pair));

  // Requests of the item in hand, all from flops. The write and the push go
  // out in the first cycle, the table, union and aux requests as their
  // ports take them.
  vtx_t vtx_q;
  logic defect_q;
  logic erased_q;
  logic boundary_q;
  logic commit_q;
  label_t code_q;
  logic [GrowW-1:0] grow_q;
  logic [1:0] pair_code_q;
  logic act_first_q;
  logic table_done_q;
  logic merge_done_q;
  logic aux_done_q;
  logic table_go;
  logic merge_go;
  logic aux_go;
  logic aux_want;
  aux_req_t aux_own;
  logic aux_orphan_q;
  aux_req_t aux_orphan_req_q;

  // A new label goes to the label table, the first vertex of a pair to the
  // pair list. The second vertex of a pair writes neither.
  assign aux_want = pair_q ? first_q : new_q;

  always_comb begin
    alloc_valid_o = state_q == StAct && !pair_q && new_q && !table_done_q;
    alloc_o = '0;
    alloc_o.attr.size = ClusterSizeW'(1);
    alloc_o.attr.parity = defect_q;
    alloc_o.attr.boundary = boundary_q;
    alloc_o.attr.commit = commit_q;

    update_valid_o = state_q == StAct && !pair_q && !new_q && !table_done_q;
    update_o = '0;
    update_o.label = label_q;
    update_o.add_size = 2'd1;
    update_o.flip_parity = defect_q;
    update_o.set_boundary = boundary_q;
    update_o.set_commit = commit_q;

    // One table request a cycle: the union follows the update
    merge_valid_o = state_q == StAct && join_q && table_done_q && !merge_done_q;
    merge_o = '0;
    merge_o.label_a = label_q;
    merge_o.label_b = other_q;

    aux_own = '0;
    aux_own.write = 1'b1;
    aux_own.pair_list = pair_q;
    aux_own.index = pair_q ? AuxIndexW'(pairs_q) : AuxIndexW'(label_q);
    aux_own.data = pair_q ? AuxDataW'({pair_code_q, vtx_q}) : AuxDataW'(vtx_q);
    aux_valid_o = aux_orphan_q || (state_q == StAct && aux_want && !aux_done_q);
    aux_req_o = aux_orphan_q ? aux_orphan_req_q : aux_own;

    wr_valid_o = state_q == StAct && act_first_q;
    wr_o = '0;
    wr_o.vtx = vtx_q;
    wr_o.center_en.label = 1'b1;
    wr_o.center_en.grow = pair_q;
    wr_o.value.label = pair_q ? code_q : label_q;
    wr_o.value.grow = grow_q;

    push_valid_o = state_q == StAct && act_first_q && !pair_q;
    push_entry_o = {short_label_t'(label_q), idx_q};

    table_go = (alloc_valid_o && alloc_ready_i) || (update_valid_o && update_ready_i);
    merge_go = merge_valid_o && merge_ready_i;
    aux_go = !aux_orphan_q && aux_valid_o && aux_ready_i;
    finish = state_q == StAct && (pair_q || table_done_q || table_go) &&
        (!join_q || merge_done_q || merge_go) && (!aux_want || aux_done_q || aux_go);
  end

  assign labels_o = labels_q;
  assign pairs_o  = pairs_q;
  assign pair_o   = finish && pair_q && first_q;
  assign lost_o   = lost_q;
  assign busy_o   = state_q != StIdle || in_flight_q != '0;

  logic unused_item;
  assign unused_item = ^{item.layer_end, item.last};

  // An abort does not withdraw a label-table write the plane has not taken,
  // because the port holds a request until it is taken. The stale entry is
  // harmless: the next window writes every label it uses before the peel.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) aux_orphan_q <= 1'b0;
    else if (aux_orphan_q) aux_orphan_q <= !aux_ready_i;
    else aux_orphan_q <= clear_i && aux_valid_o && !aux_ready_i;
  end

  always_ff @(posedge clk_i) begin
    if (!aux_orphan_q) aux_orphan_req_q <= aux_own;
  end

  // Control state
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q      <= StIdle;
      labels_q     <= '0;
      pairs_q      <= '0;
      lost_q       <= LostNone;
      in_flight_q  <= '0;
      pend_valid_q <= 1'b0;
      row_q        <= '0;
      act_first_q  <= 1'b0;
      table_done_q <= 1'b0;
      merge_done_q <= 1'b0;
      aux_done_q   <= 1'b0;
    end else if (clear_i) begin
      state_q      <= StIdle;
      labels_q     <= '0;
      pairs_q      <= '0;
      lost_q       <= LostNone;
      in_flight_q  <= '0;
      pend_valid_q <= 1'b0;
      row_q        <= '1;
    end else begin
      if (Cfg.predecode) begin
        in_flight_q <= in_flight_q + 10'(pd_in_valid_o && pd_in_ready_i) -
            10'(pd_out_valid_i && pd_out_ready_o);
      end
      if (lost_cluster) lost_q <= LostClusters;
      if (lost_pair) lost_q <= LostFrontier;
      if (state_q == StIdle) begin
        if (decide && !lost_cluster && !lost_pair) begin
          if (row != row_q) begin
            row_q        <= row;
            pend_valid_q <= 1'b0;
          end
          state_q      <= StAct;
          act_first_q  <= 1'b1;
          table_done_q <= 1'b0;
          merge_done_q <= 1'b0;
          aux_done_q   <= 1'b0;
          if (judge.pair == PairNone && up_erased == '0) labels_q <= labels_q + 1'b1;
        end
      end else begin
        act_first_q <= 1'b0;
        if (table_go) table_done_q <= 1'b1;
        if (merge_go) merge_done_q <= 1'b1;
        if (aux_go) aux_done_q <= 1'b1;
        if (finish) begin
          state_q <= StIdle;
          if (pair_q && first_q) pairs_q <= pairs_q + 1'b1;
          if (!pair_q && erased_q) pend_valid_q <= 1'b1;
        end
      end
    end
  end

  // Datapath registers
  always_ff @(posedge clk_i) begin
    if (decide) begin
      pair_q <= judge.pair != PairNone;
      idx_q <= vtx_to_idx(item.vtx);
      first_q <= judge.pair == PairFirst;
      new_q <= up_erased == '0;
      join_q <= judge.pair == PairNone && up_erased == 2'b11 && up_label[0] != up_label[1];
      label_q <= up_erased[0] ? up_label[0] : up_erased[1] ? up_label[1] : label_t'(labels_q);
      other_q <= up_label[1];
      vtx_q <= item.vtx;
      defect_q <= item.defect;
      erased_q <= item.erased;
      boundary_q <= boundary;
      commit_q <= commit;
      code_q <= label_mark(Cfg, int'(judge.partner));
      grow_q <= (judge.partner == SlotBelow || judge.partner == SlotAbove) ? half_up(
          weight_time_i
      ) : half_up(
          weight_space_i
      );
      pair_code_q <= (judge.partner == SlotDownLeft) ? 2'd0 :
          (judge.partner == SlotDownRight) ? 2'd1 : 2'd2;
      if (row != row_q) row_label_q <= row_view;
    end
    if (finish && !pair_q && erased_q) begin
      if (pend_valid_q && idx_q[IdxW-1:XW] == row_q) row_label_q[pend_x_q] <= pend_label_q;
      pend_x_q     <= vtx_q.x;
      pend_label_q <= short_label_t'(label_q);
    end
  end

  // Assertions
`ifndef SYNTHESIS
  a_alloc_in_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni) alloc_valid_o |-> label_q < label_t'(ClusterCap));
  a_judge_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni) state_q != StIdle |-> judge_valid);
`endif

endmodule
