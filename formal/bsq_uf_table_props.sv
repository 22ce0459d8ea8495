// Cluster table properties against a reference union-find, for sby and simulation
module bsq_uf_table_props
  import bsq_pkg::*;
#(
    parameter int unsigned Labels = 4,
    parameter int unsigned LatencyMax = 64
) (
    input  logic                        clk_i,
    input  logic                        rst_ni,
    input  logic                        clear_i,
    input  logic                        alloc_valid_i,
    input  uf_alloc_req_t               alloc_i,
    input  logic          [        1:0] find_valid_i,
    input  uf_find_req_t  [        1:0] find_i,
    input  logic                        merge_valid_i,
    input  uf_merge_req_t               merge_i,
    input  logic                        update_valid_i,
    input  uf_update_t                  update_i,
    input  logic                        peel_find_valid_i,
    input  uf_find_req_t                peel_find_i,
    output logic          [LabelWMax:0] label_count_o,
    output logic                        quiet_o
);

  // Smallest build the table elaborates in: 8-bit labels, few clusters
  function automatic cfg_t small_cfg();
    cfg_t cfg;
    cfg = CfgDefault;
    cfg.label_w = 4'd8;
    cfg.cluster_cap = 10'(Labels);
    return cfg;
  endfunction

  localparam cfg_t Cfg = small_cfg();
  localparam int unsigned QueueDepth = 8;
  localparam int unsigned SizeMax = (1 << ClusterSizeW) - 1;
  localparam int unsigned CountW = LabelWMax + 1;

  logic                             alloc_ready;
  logic                             alloc_rsp_valid;
  uf_alloc_rsp_t                    alloc_rsp;
  logic          [             1:0] find_ready;
  logic          [             1:0] find_rsp_valid;
  uf_find_rsp_t  [             1:0] find_rsp;
  logic                             merge_ready;
  logic                             merge_rsp_valid;
  uf_merge_rsp_t                    merge_rsp;
  logic                             update_ready;
  logic                             peel_ready;
  logic                             peel_rsp_valid;
  uf_find_rsp_t                     peel_rsp;
  logic          [ClusterSizeW-1:0] active_count;

  // Every label in one word, so that every read meets the writes ahead of it
  bsq_uf_table #(
      .Cfg(Cfg),
      .Interleave(1'b0)
  ) u_table (
      .clk_i                (clk_i),
      .rst_ni               (rst_ni),
      .clear_i              (clear_i),
      .alloc_valid_i        (alloc_valid_i),
      .alloc_ready_o        (alloc_ready),
      .alloc_i              (alloc_i),
      .alloc_rsp_valid_o    (alloc_rsp_valid),
      .alloc_rsp_o          (alloc_rsp),
      .find_valid_i         (find_valid_i),
      .find_ready_o         (find_ready),
      .find_i               (find_i),
      .find_rsp_valid_o     (find_rsp_valid),
      .find_rsp_o           (find_rsp),
      .merge_valid_i        (merge_valid_i),
      .merge_ready_o        (merge_ready),
      .merge_i              (merge_i),
      .merge_rsp_valid_o    (merge_rsp_valid),
      .merge_rsp_o          (merge_rsp),
      .update_valid_i       (update_valid_i),
      .update_ready_o       (update_ready),
      .update_i             (update_i),
      .peel_find_valid_i    (peel_find_valid_i),
      .peel_find_ready_o    (peel_ready),
      .peel_find_i          (peel_find_i),
      .peel_find_rsp_valid_o(peel_rsp_valid),
      .peel_find_rsp_o      (peel_rsp),
      .active_count_o       (active_count)
  );

  // Parent and attribute shadow inside the table
  bind bsq_uf_table bsq_uf_table_shadow #(
      .Cfg(Cfg)
  ) u_shadow (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .clear_i(clear_i),
      .alloc_accept_i(alloc_valid_i && alloc_ready_o),
      .alloc_i(alloc_i),
      .update_accept_i(update_valid_i && update_ready_o),
      .update_i(update_i),
      .rsp_accept_i      ((merge_valid_i && merge_ready_o) || (|(find_valid_i & find_ready_o)) ||
                          (peel_find_valid_i && peel_find_ready_o)),
      .rsp_valid_i(merge_rsp_valid_o || (|find_rsp_valid_o) || peel_find_rsp_valid_o),
      .alloc_rsp_valid_i(alloc_rsp_valid_o),
      .alloc_rsp_i(alloc_rsp_o),
      .alloc_write_i(done && s3_op_q.kind == OpAlloc && !s3_op_q.full),
      .alloc_label_i(label_t'(s3_op_q.lane[0].label)),
      .par_wr_en_i(par_wr.en),
      .par_wr_label_i(par_wr.label),
      .par_wr_value_i(par_wr.value),
      .attr_wr_en_i(attr_wr.en),
      .attr_wr_label_i(attr_wr.label),
      .attr_wr_value_i(attr_wr.value),
      .exec_live_i(s3_live),
      .exec_round_i(go_round),
      .exec_root_merge_i(s3_live && s3_op_q.kind == OpMerge && &s3_ok_q),
      .exec_ok_i({2{s3_op_q.kind != OpAlloc}} &
                 {s3_op_q.lane[1].valid && lane_ok[1], s3_op_q.lane[0].valid && lane_ok[0]}),
      .exec_parent_i({label_t'(s3_parent_q[1]), label_t'(s3_parent_q[0])}),
      .exec_attr_i(attr),
      .active_count_i(active_count_o)
  );

  // Reference union-find: flat roots, attributes kept at the roots
  typedef enum logic [1:0] {
    KindAlloc,
    KindFind,
    KindMerge,
    KindPeel
  } kind_e;

  typedef struct packed {
    kind_e              kind;
    logic [1:0]         answer_valid;
    uf_find_rsp_t [1:0] answer;
    uf_merge_rsp_t      merge;
    uf_alloc_rsp_t      alloc;
    logic [6:0]         stamp;
  } expect_t;

  label_t                    ref_root     [Labels];
  uf_attr_t                  ref_attr     [Labels];
  logic     [    CountW-1:0] ref_count_q;
  logic     [ClusterSizeW:0] total_size_q;

  function automatic label_t root_of(label_t label);
    label_t root;
    root = '0;
    for (int unsigned index = 0; index < Labels; index++) begin
      if (label == label_t'(index)) root = ref_root[index];
    end
    return root;
  endfunction

  function automatic uf_attr_t attr_of(label_t label);
    uf_attr_t attr;
    attr = '0;
    for (int unsigned index = 0; index < Labels; index++) begin
      if (label == label_t'(index)) attr = ref_attr[index];
    end
    return attr;
  endfunction

  // An update taken with a find is applied first, so the find sees it
  function automatic uf_find_rsp_t find_of(uf_find_req_t req, logic after_update,
                                           label_t update_root, uf_attr_t updated);
    uf_find_rsp_t rsp;
    rsp.label = req.label;
    rsp.root  = root_of(req.label);
    rsp.attr  = attr_of(rsp.root);
    if (after_update && rsp.root == update_root) rsp.attr = updated;
    rsp.tag = req.tag;
    return rsp;
  endfunction

  function automatic logic at_most_one(logic [4:0] bits);
    return (bits & (bits - 1'b1)) == '0;
  endfunction

  // Accepted operation
  logic                alloc_accept;
  logic                merge_accept;
  logic                update_accept;
  logic                find_accept;
  logic                peel_accept;
  logic                any_accept;
  label_t              merge_ra;
  label_t              merge_rb;
  uf_attr_t            merge_attr_a;
  uf_attr_t            merge_attr_b;
  logic                a_wins;
  label_t              winner;
  label_t              loser;
  uf_attr_t            merged;
  uf_merge_rsp_t       merge_expect;
  label_t              update_root;
  uf_attr_t            updated;
  logic                alloc_full;
  expect_t             new_expect;
  logic          [6:0] cycle_q;

  always_comb begin
    alloc_accept = alloc_valid_i && alloc_ready;
    merge_accept = merge_valid_i && merge_ready;
    update_accept = update_valid_i && update_ready;
    find_accept = |(find_valid_i & find_ready);
    peel_accept = peel_find_valid_i && peel_ready;
    any_accept = alloc_accept || merge_accept || update_accept || find_accept || peel_accept;

    merge_ra = root_of(merge_i.label_a);
    merge_rb = root_of(merge_i.label_b);
    merge_attr_a = attr_of(merge_ra);
    merge_attr_b = attr_of(merge_rb);
    a_wins = merge_attr_a.size > merge_attr_b.size ||
        (merge_attr_a.size == merge_attr_b.size && merge_ra < merge_rb);
    winner = a_wins ? merge_ra : merge_rb;
    loser = a_wins ? merge_rb : merge_ra;
    merged = a_wins ? merge_attr_a : merge_attr_b;
    merged.size = merge_attr_a.size + merge_attr_b.size;
    merged.parity = merge_attr_a.parity ^ merge_attr_b.parity;
    merged.boundary = merge_attr_a.boundary | merge_attr_b.boundary;
    merged.commit = merge_attr_a.commit | merge_attr_b.commit;
    if (merge_ra == merge_rb) begin
      merge_expect = '{root: merge_ra, absorbed: merge_ra, joined: 1'b0, attr: merge_attr_a};
    end else begin
      merge_expect = '{root: winner, absorbed: loser, joined: 1'b1, attr: merged};
    end

    update_root = root_of(update_i.label);
    updated = attr_of(update_root);
    updated.size = updated.size + ClusterSizeW'(update_i.add_size);
    updated.parity = updated.parity ^ update_i.flip_parity;
    updated.boundary = updated.boundary | update_i.set_boundary;
    updated.commit = updated.commit | update_i.set_commit;

    alloc_full = ref_count_q >= CountW'(Labels);

    new_expect = '0;
    new_expect.stamp = cycle_q;
    new_expect.alloc = '{label: label_t'(ref_count_q), full: alloc_full};
    new_expect.merge = merge_expect;
    if (alloc_accept) begin
      new_expect.kind = KindAlloc;
    end else if (merge_accept) begin
      new_expect.kind = KindMerge;
    end else if (peel_accept) begin
      new_expect.kind = KindPeel;
      new_expect.answer[0] = find_of(peel_find_i, 1'b0, update_root, updated);
    end else begin
      new_expect.kind = KindFind;
      new_expect.answer_valid = find_valid_i & find_ready;
      new_expect.answer[0] = find_of(find_i[0], update_accept, update_root, updated);
      new_expect.answer[1] = find_of(find_i[1], update_accept, update_root, updated);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ref_count_q  <= '0;
      total_size_q <= '0;
      cycle_q      <= '0;
    end else begin
      cycle_q <= cycle_q + 1'b1;
      if (clear_i) begin
        ref_count_q  <= '0;
        total_size_q <= '0;
      end else if (alloc_accept && !alloc_full) begin
        ref_count_q  <= ref_count_q + 1'b1;
        total_size_q <= total_size_q + (ClusterSizeW + 1)'(alloc_i.attr.size);
      end else if (update_accept) begin
        total_size_q <= total_size_q + (ClusterSizeW + 1)'(update_i.add_size);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (alloc_accept && !alloc_full) begin
      for (int unsigned index = 0; index < Labels; index++) begin
        if (ref_count_q == CountW'(index)) begin
          ref_root[index] <= label_t'(index);
          ref_attr[index] <= alloc_i.attr;
        end
      end
    end
    if (merge_accept && merge_ra != merge_rb) begin
      for (int unsigned index = 0; index < Labels; index++) begin
        if (ref_root[index] == loser) ref_root[index] <= winner;
        if (winner == label_t'(index)) ref_attr[index] <= merged;
      end
    end
    if (update_accept) begin
      for (int unsigned index = 0; index < Labels; index++) begin
        if (update_root == label_t'(index)) ref_attr[index] <= updated;
      end
    end
  end

  // Expected responses in acceptance order
  expect_t       queue             [QueueDepth];
  logic    [2:0] head_q;
  logic    [2:0] tail_q;
  logic    [3:0] fill_q;
  logic          rsp_any;
  logic          trailing_update_q;
  expect_t       head;
  logic          pushes;

  assign head    = queue[head_q];
  assign pushes  = alloc_accept || merge_accept || find_accept || peel_accept;
  assign rsp_any = alloc_rsp_valid || (|find_rsp_valid) || merge_rsp_valid || peel_rsp_valid;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_q            <= '0;
      tail_q            <= '0;
      fill_q            <= '0;
      trailing_update_q <= 1'b0;
    end else begin
      if (pushes) tail_q <= tail_q + 1'b1;
      if (rsp_any) head_q <= head_q + 1'b1;
      fill_q <= fill_q + 4'(pushes) - 4'(rsp_any && fill_q != '0);
      if (pushes) trailing_update_q <= 1'b0;
      else if (update_accept) trailing_update_q <= 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (pushes) queue[tail_q] <= new_expect;
  end

  // An update has no response, so the table is drained once an operation
  // accepted after it has answered
  assign quiet_o       = fill_q == '0 && !trailing_update_q;
  assign label_count_o = ref_count_q;

  // Environment
  logic request_any;
  logic labels_allocated;

  always_comb begin
    request_any = alloc_valid_i || (|find_valid_i) || merge_valid_i || update_valid_i ||
        peel_find_valid_i;
    labels_allocated =
        (!merge_valid_i || (CountW'(merge_i.label_a) < ref_count_q &&
                            CountW'(merge_i.label_b) < ref_count_q)) &&
        (!update_valid_i || CountW'(update_i.label) < ref_count_q) &&
        (!find_valid_i[0] || CountW'(find_i[0].label) < ref_count_q) &&
        (!find_valid_i[1] || CountW'(find_i[1].label) < ref_count_q) &&
        (!peel_find_valid_i || CountW'(peel_find_i.label) < ref_count_q);
  end

`ifdef FORMAL
  logic first_q = 1'b1;
  always_ff @(posedge clk_i) first_q <= 1'b0;

  always_comb begin
    assume (first_q != rst_ni);
  end
`endif

  // The readies do not arbitrate, so the engine offers one kind of request
  // a cycle, or an update beside a find on lane 0 alone
  m_one_request :
  assume property (@(posedge clk_i) !rst_ni || at_most_one(
      {alloc_valid_i, merge_valid_i, update_valid_i && find_valid_i != 2'b01, |find_valid_i,
       peel_find_valid_i}
  ));
  m_labels :
  assume property (@(posedge clk_i) !rst_ni || labels_allocated);
  m_clear_quiet :
  assume property (@(posedge clk_i) !rst_ni || !clear_i || (quiet_o && !request_any));
  m_alloc_size :
  assume property (@(posedge clk_i) !rst_ni || !alloc_valid_i ||
                   alloc_i.attr.size == 1 || alloc_i.attr.size == 2);
  m_size_fits :
  assume property (@(posedge clk_i) !rst_ni || total_size_q < (ClusterSizeW + 1)'(SizeMax - 2));

  // Properties
  a_one_accept :
  assert property (@(posedge clk_i) !rst_ni || at_most_one(
      {alloc_accept, merge_accept, update_accept && !find_accept, find_accept, peel_accept}
  ));
  a_ready_same :
  assert property (@(posedge clk_i) !rst_ni ||
                   (alloc_ready == merge_ready && merge_ready == update_ready &&
                    update_ready == peel_ready && find_ready == {2{peel_ready}}));
  a_queue_room :
  assert property (@(posedge clk_i) !rst_ni || !pushes || fill_q < 4'(QueueDepth));
  a_rsp_expected :
  assert property (@(posedge clk_i) !rst_ni || !rsp_any || fill_q != '0);
  a_rsp_one_kind :
  assert property (@(posedge clk_i) !rst_ni || at_most_one(
      {1'b0, alloc_rsp_valid, |find_rsp_valid, merge_rsp_valid, peel_rsp_valid}
  ));
  a_rsp_latency :
  assert property (@(posedge clk_i) !rst_ni || fill_q == '0 ||
                   7'(cycle_q - head.stamp) < 7'(LatencyMax));
  a_alloc_rsp :
  assert property (@(posedge clk_i) !rst_ni || !alloc_rsp_valid ||
                   (head.kind == KindAlloc && alloc_rsp.full == head.alloc.full &&
                    (head.alloc.full || alloc_rsp.label == head.alloc.label)));
  a_find_rsp_valid :
  assert property (@(posedge clk_i) !rst_ni || !(|find_rsp_valid) ||
                   (head.kind == KindFind && find_rsp_valid == head.answer_valid));
  a_find_rsp_0 :
  assert property (@(posedge clk_i) !rst_ni || !find_rsp_valid[0] || find_rsp[0] == head.answer[0]);
  a_find_rsp_1 :
  assert property (@(posedge clk_i) !rst_ni || !find_rsp_valid[1] || find_rsp[1] == head.answer[1]);
  a_peel_rsp :
  assert property (@(posedge clk_i) !rst_ni || !peel_rsp_valid ||
                   (head.kind == KindPeel && peel_rsp == head.answer[0]));
  a_merge_rsp :
  assert property (@(posedge clk_i) !rst_ni || !merge_rsp_valid ||
                   (head.kind == KindMerge && merge_rsp == head.merge));

`ifndef FORMAL
  // The same checks as implications, for simulation
  s_rsp_expected :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rsp_any |-> fill_q != '0);
  s_rsp_latency :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   fill_q != '0 |-> 7'(cycle_q - head.stamp) < 7'(LatencyMax));
  s_alloc_rsp :
  assert property (@(posedge clk_i) disable iff (!rst_ni) alloc_rsp_valid |->
                   head.kind == KindAlloc && alloc_rsp.full == head.alloc.full &&
                   (head.alloc.full || alloc_rsp.label == head.alloc.label));
  s_find_rsp_valid :
  assert property (@(posedge clk_i) disable iff (!rst_ni) |find_rsp_valid |->
                   head.kind == KindFind && find_rsp_valid == head.answer_valid);
  s_find_rsp_0 :
  assert property (@(posedge clk_i) disable iff (!rst_ni) find_rsp_valid[0] |->
                   find_rsp[0] == head.answer[0]);
  s_find_rsp_1 :
  assert property (@(posedge clk_i) disable iff (!rst_ni) find_rsp_valid[1] |->
                   find_rsp[1] == head.answer[1]);
  s_peel_rsp :
  assert property (@(posedge clk_i) disable iff (!rst_ni) peel_rsp_valid |->
                   head.kind == KindPeel && peel_rsp == head.answer[0]);
  s_merge_rsp :
  assert property (@(posedge clk_i) disable iff (!rst_ni) merge_rsp_valid |->
                   head.kind == KindMerge && merge_rsp == head.merge);
`endif

  `include "bsq_uf_table_invariants.svh"

  // Reachability
  c_merge_joined :
  cover property (@(posedge clk_i) rst_ni && merge_rsp_valid && merge_rsp.joined);
  c_find_after_hop :
  cover property (@(posedge clk_i) rst_ni && find_rsp_valid[0] &&
                  find_rsp[0].root != find_rsp[0].label);

endmodule
