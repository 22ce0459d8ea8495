// Strengthening invariants of the cluster table proof, included by bsq_uf_table_props.
// They tie the register files, the lost flags, the pipeline and the held
// compression to the shadow store, so that the properties are inductive.

// Operation codes of the table (op_e)
localparam logic [2:0] CodeAlloc = 3'd0;
localparam logic [2:0] CodeFind = 3'd1;
localparam logic [2:0] CodePeel = 3'd2;
localparam logic [2:0] CodeMerge = 3'd3;
localparam logic [2:0] CodeUpdate = 3'd4;
localparam logic [2:0] CodeFindUpdate = 3'd5;
localparam int unsigned Stages = 3;
localparam int unsigned WordLabels = 4;
localparam int unsigned RamLabels = (Labels < WordLabels) ? Labels : WordLabels;
localparam int unsigned EntryW = int'(Cfg.label_w);
localparam int unsigned AttrW = $bits(uf_attr_t);

typedef struct packed {
  logic         valid;
  logic         ghost;
  logic [2:0]   kind;
  logic [1:0]   lane_valid;
  label_t [1:0] label;
  label_t [1:0] orig;
  logic         full;
  uf_attr_t     alloc_attr;
  logic [1:0]   add_size;
  logic         flip;
} stage_t;

// Shadow store and pipeline, by hierarchical reference
label_t                store_parent [Labels];
uf_attr_t              store_attr   [Labels];
logic                  store_written[Labels];
logic     [Labels-1:0] lost;
stage_t   [Stages-1:0] stage;

always_comb begin
  for (int unsigned index = 0; index < Labels; index++) begin
    store_parent[index]  = u_table.u_shadow.parent[index];
    store_attr[index]    = u_table.u_shadow.attr[index];
    store_written[index] = u_table.u_shadow.written[index];
  end
  lost = u_table.u_root_flags.lost_q[Labels-1:0];

  stage[0] = '{
      valid: u_table.s1_valid_q,
      ghost: 1'b0,
      kind: u_table.s1_op_q.kind,
      lane_valid: {u_table.s1_op_q.lane[1].valid, u_table.s1_op_q.lane[0].valid},
      label: {label_t'(u_table.s1_op_q.lane[1].label), label_t'(u_table.s1_op_q.lane[0].label)},
      orig: {label_t'(u_table.s1_op_q.lane[1].orig), label_t'(u_table.s1_op_q.lane[0].orig)},
      full: u_table.s1_op_q.full,
      alloc_attr: u_table.s1_op_q.info.attr,
      add_size: u_table.s1_op_q.info.request.change.add_size,
      flip: u_table.s1_op_q.info.request.change.flip_parity
  };
  stage[1] = '{
      valid: u_table.s2_valid_q,
      ghost: u_table.s2_ghost_q,
      kind: u_table.s2_op_q.kind,
      lane_valid: {u_table.s2_op_q.lane[1].valid, u_table.s2_op_q.lane[0].valid},
      label: {label_t'(u_table.s2_op_q.lane[1].label), label_t'(u_table.s2_op_q.lane[0].label)},
      orig: {label_t'(u_table.s2_op_q.lane[1].orig), label_t'(u_table.s2_op_q.lane[0].orig)},
      full: u_table.s2_op_q.full,
      alloc_attr: u_table.s2_op_q.info.attr,
      add_size: u_table.s2_op_q.info.request.change.add_size,
      flip: u_table.s2_op_q.info.request.change.flip_parity
  };
  stage[2] = '{
      valid: u_table.s3_valid_q,
      ghost: u_table.s3_ghost_q,
      kind: u_table.s3_op_q.kind,
      lane_valid: {u_table.s3_op_q.lane[1].valid, u_table.s3_op_q.lane[0].valid},
      label: {label_t'(u_table.s3_op_q.lane[1].label), label_t'(u_table.s3_op_q.lane[0].label)},
      orig: {label_t'(u_table.s3_op_q.lane[1].orig), label_t'(u_table.s3_op_q.lane[0].orig)},
      full: u_table.s3_op_q.full,
      alloc_attr: u_table.s3_op_q.info.attr,
      add_size: u_table.s3_op_q.info.request.change.add_size,
      flip: u_table.s3_op_q.info.request.change.flip_parity
  };
end

// Age of each stage, 0 the oldest. Stage 3 is the oldest unless ghosts
// wait: after a go-round stage 1 holds the oldest and stage 2 the youngest,
// a cycle later stage 2 the oldest and stage 3 the youngest.
logic [Stages-1:0][1:0] rank;

always_comb begin
  if (stage[1].ghost) rank = {2'd1, 2'd2, 2'd0};
  else if (stage[2].ghost) rank = {2'd2, 2'd0, 2'd1};
  else rank = {2'd0, 2'd1, 2'd2};
end

// Store helpers
function automatic label_t parent_of(label_t label);
  label_t parent;
  parent = label;
  for (int unsigned index = 0; index < Labels; index++) begin
    if (label == label_t'(index)) parent = store_parent[index];
  end
  return parent;
endfunction

function automatic logic written_of(label_t label);
  logic written;
  written = 1'b0;
  for (int unsigned index = 0; index < Labels; index++) begin
    if (label == label_t'(index)) written = store_written[index];
  end
  return written;
endfunction

function automatic uf_attr_t store_attr_of(label_t label);
  uf_attr_t attr;
  attr = '0;
  for (int unsigned index = 0; index < Labels; index++) begin
    if (label == label_t'(index)) attr = store_attr[index];
  end
  return attr;
endfunction

function automatic label_t root_in_store(label_t label);
  label_t node;
  node = label;
  for (int unsigned step = 1; step < Labels; step++) node = parent_of(node);
  return node;
endfunction

// The label to is on the chain from the label from, or is that label
function automatic logic reaches(label_t from, label_t to);
  label_t node;
  logic   seen;
  node = from;
  seen = from == to;
  for (int unsigned step = 1; step < Labels; step++) begin
    node = parent_of(node);
    if (node == to) seen = 1'b1;
  end
  return seen;
endfunction

function automatic logic allocated(label_t label);
  return CountW'(label) < ref_count_q;
endfunction

// Two labels of one cluster: written, and with the same root
function automatic logic same_cluster(label_t first, label_t second);
  return first == second ||
      (written_of(first) && written_of(second) && root_in_store(first) == root_in_store(second));
endfunction

// Allocations still in the pipeline
logic [Labels-1:0] alloc_pending;

always_comb begin
  alloc_pending = '0;
  for (int unsigned index = 0; index < Labels; index++) begin
    for (int unsigned step = 0; step < Stages; step++) begin
      if (stage[step].valid && stage[step].kind == CodeAlloc && !stage[step].full &&
          stage[step].label[0] == label_t'(index))
        alloc_pending[index] = 1'b1;
    end
  end
end

// The allocation of a label is pending in a stage older than the given one
function automatic logic pending_before(label_t label, int unsigned at);
  logic pending;
  pending = 1'b0;
  for (int unsigned step = 0; step < Stages; step++) begin
    if (stage[step].valid && stage[step].kind == CodeAlloc && !stage[step].full &&
        stage[step].label[0] == label && rank[step] < rank[at])
      pending = 1'b1;
  end
  return pending;
endfunction

// An allocation in stage 3 that executes in this cycle
function automatic logic fresh_in_exec(label_t label);
  return stage[2].valid && !stage[2].ghost && stage[2].kind == CodeAlloc && !stage[2].full &&
      stage[2].label[0] == label;
endfunction

// Operation shapes: the lanes that each kind uses
logic inv_shape;

always_comb begin
  inv_shape = 1'b1;
  for (int unsigned step = 0; step < Stages; step++) begin
    if (stage[step].valid) begin
      unique case (stage[step].kind)
        CodeAlloc: if (stage[step].lane_valid != 2'b01) inv_shape = 1'b0;
        CodeFind: if (stage[step].lane_valid == 2'b00) inv_shape = 1'b0;
        CodePeel: if (stage[step].lane_valid != 2'b01) inv_shape = 1'b0;
        CodeMerge, CodeFindUpdate: if (stage[step].lane_valid != 2'b11) inv_shape = 1'b0;
        CodeUpdate: if (stage[step].lane_valid != 2'b10) inv_shape = 1'b0;
        default: inv_shape = 1'b0;
      endcase
    end
  end
end

// Labels, allocations and store
logic inv_count;
logic [CountW-1:0] written_count;
logic inv_alloc;
logic inv_store;

always_comb begin
  inv_count = CountW'(u_table.next_label_q) == ref_count_q &&
      u_table.u_shadow.accepted_q == ref_count_q && ref_count_q <= CountW'(Labels);
  inv_alloc = 1'b1;
  inv_store = 1'b1;
  written_count = '0;
  for (int unsigned index = 0; index < Labels; index++) begin
    written_count = written_count + CountW'(store_written[index]);
  end
  if (written_count != u_table.u_shadow.live_q + CountW'(alloc_rsp_valid && !alloc_rsp.full))
    inv_count = 1'b0;
  for (int unsigned index = 0; index < Labels; index++) begin
    if (allocated(label_t'(index)) != (store_written[index] || alloc_pending[index]))
      inv_alloc = 1'b0;
    if (store_written[index] && alloc_pending[index]) inv_alloc = 1'b0;
  end
  for (int unsigned step = 0; step < Stages; step++) begin
    if (stage[step].valid && stage[step].kind == CodeAlloc && !stage[step].full) begin
      if (!allocated(stage[step].label[0]) || CountW'(stage[step].label[0]) >= CountW'(Labels))
        inv_alloc = 1'b0;
      for (int unsigned other = 0; other < step; other++) begin
        if (stage[other].valid && stage[other].kind == CodeAlloc && !stage[other].full &&
            stage[other].label[0] == stage[step].label[0])
          inv_alloc = 1'b0;
      end
    end
  end
  for (int unsigned index = 0; index < Labels; index++) begin
    if (store_written[index] && !(allocated(
            store_parent[index]
        ) && written_of(
            store_parent[index]
        )))
      inv_store = 1'b0;
    if (store_written[index] && parent_of(
            root_in_store(label_t'(index))
        ) != root_in_store(
            label_t'(index)
        ))
      inv_store = 1'b0;
  end
end

// Register files against the store. The label written in this cycle is
// ahead in the store.
logic inv_ram;
logic inv_ram_attr;

always_comb begin
  inv_ram = 1'b1;
  inv_ram_attr = 1'b1;
  for (int unsigned copy = 0; copy < 2; copy++) begin
    for (int unsigned index = 0; index < RamLabels; index++) begin
      automatic logic [4*EntryW-1:0] parent_word;
      automatic logic [ 4*AttrW-1:0] attr_word;
      if (copy == 0) begin
        parent_word = u_table.g_copy[0].u_parent_ram.mem[0];
        attr_word   = u_table.g_copy[0].u_attr_ram.mem[0];
      end else begin
        parent_word = u_table.g_copy[1].u_parent_ram.mem[0];
        attr_word   = u_table.g_copy[1].u_attr_ram.mem[0];
      end
      if (store_written[index] &&
          !(u_table.par_wr_live_q && u_table.par_wr_label_q == EntryW'(index)) &&
          label_t'(parent_word[index*EntryW+:EntryW]) != store_parent[index])
        inv_ram = 1'b0;
      if (store_written[index] &&
          !(u_table.attr_wr_live_q && u_table.attr_wr_label_q == EntryW'(index)) &&
          attr_word[index*AttrW+:AttrW] != store_attr[index])
        inv_ram_attr = 1'b0;
    end
  end
end

// Writes in flight are in the store, unless a later write replaced them
logic inv_writes;
logic inv_writes_attr;

always_comb begin
  inv_writes = 1'b1;
  inv_writes_attr = 1'b1;
  if (u_table.par_wr_live_q && parent_of(
          label_t'(u_table.par_wr_label_q)
      ) != label_t'(u_table.par_wr_value_q))
    inv_writes = 1'b0;
  if (u_table.attr_wr_live_q && store_attr_of(
          label_t'(u_table.attr_wr_label_q)
      ) != u_table.attr_wr_value_q)
    inv_writes_attr = 1'b0;
  if (u_table.par_old_live_q &&
      !(u_table.par_wr_live_q && u_table.par_wr_label_q == u_table.par_old_label_q) &&
      parent_of(
          label_t'(u_table.par_old_label_q)
      ) != label_t'(u_table.par_old_value_q))
    inv_writes = 1'b0;
  if (u_table.attr_old_live_q &&
      !(u_table.attr_wr_live_q && u_table.attr_wr_label_q == u_table.attr_old_label_q) &&
      store_attr_of(
          label_t'(u_table.attr_old_label_q)
      ) != u_table.attr_old_value_q)
    inv_writes_attr = 1'b0;
  if (u_table.par_wr_slot_q != 4'(1 << u_table.par_wr_label_q[1:0]) ||
      u_table.attr_wr_slot_q != 4'(1 << u_table.attr_wr_label_q[1:0]))
    inv_writes = 1'b0;
  if (u_table.par_wr_live_q && !written_of(label_t'(u_table.par_wr_label_q))) inv_writes = 1'b0;
  if (u_table.attr_wr_live_q && !written_of(label_t'(u_table.attr_wr_label_q))) inv_writes = 1'b0;
end

// Lost flags: every written label that is not its own root, but the loser
// of the union in flight, whose flag is set in the next cycle
logic inv_flags;
logic inv_union;

always_comb begin
  inv_flags = 1'b1;
  for (int unsigned index = 0; index < Labels; index++) begin
    if (lost[index] != (store_written[index] && store_parent[index] != label_t'(index) &&
                        !(u_table.union_q && u_table.par_wr_label_q == EntryW'(index))))
      inv_flags = 1'b0;
  end
  inv_union = !u_table.union_q ||
      (u_table.par_wr_live_q && u_table.attr_wr_live_q &&
       parent_of(label_t'(u_table.par_wr_label_q)) == label_t'(u_table.attr_wr_label_q) &&
       parent_of(label_t'(u_table.attr_wr_label_q)) == label_t'(u_table.attr_wr_label_q) &&
       u_table.par_wr_label_q != u_table.attr_wr_label_q);
end

// Lanes: every lane of a live or ghost operation names allocated labels of
// one cluster, and the stage registers hold what the store holds
logic inv_lanes;
logic inv_stage1;
logic inv_stage2;
logic inv_stage3;
logic inv_stage2_attr;
logic inv_stage3_attr;

always_comb begin
  inv_lanes = 1'b1;
  for (int unsigned step = 0; step < Stages; step++) begin
    for (int unsigned lane = 0; lane < 2; lane++) begin
      if (stage[step].valid && stage[step].kind != CodeAlloc && stage[step].lane_valid[lane]) begin
        if (!allocated(stage[step].label[lane]) || !allocated(stage[step].orig[lane]))
          inv_lanes = 1'b0;
        if (!same_cluster(stage[step].label[lane], stage[step].orig[lane])) inv_lanes = 1'b0;
        if (!written_of(stage[step].label[lane]) && !pending_before(stage[step].label[lane], step))
          inv_lanes = 1'b0;
        if (stage[step].label[lane] != stage[step].orig[lane] && !(written_of(
                stage[step].label[lane]
            ) && written_of(
                stage[step].orig[lane]
            ) && parent_of(
                stage[step].orig[lane]
            ) != stage[step].orig[lane]))
          inv_lanes = 1'b0;
      end
    end
  end

  inv_stage1 = 1'b1;
  inv_stage2 = 1'b1;
  inv_stage3 = 1'b1;
  inv_stage2_attr = 1'b1;
  inv_stage3_attr = 1'b1;
  for (int unsigned lane = 0; lane < 2; lane++) begin
    automatic label_t label1 = stage[0].label[lane];
    automatic label_t label2 = stage[1].label[lane];
    automatic label_t label3 = stage[2].label[lane];
    automatic label_t parent2 = label_t'(u_table.s2_parent_q[lane]);
    automatic label_t parent2_next = label_t'(u_table.s2_parent[lane]);
    automatic label_t parent3 = label_t'(u_table.s3_parent_q[lane]);

    // Stage 1: the parent read, corrected by the writes it met
    if (stage[0].valid && stage[0].kind != CodeAlloc && stage[0].lane_valid[lane]) begin
      if (!written_of(label1) && !u_table.s1_fresh[lane]) inv_stage1 = 1'b0;
      if (!u_table.s1_dirty[lane] && label_t'(u_table.s1_parent[lane]) != (written_of(
              label1
          ) ? parent_of(
              label1
          ) : label1))
        inv_stage1 = 1'b0;
    end

    // Stage 2: a parent of the lane's cluster, and its attributes
    if (stage[1].valid && !stage[1].ghost && stage[1].kind != CodeAlloc &&
        stage[1].lane_valid[lane]) begin
      if (!written_of(label2) && !fresh_in_exec(label2)) inv_stage2 = 1'b0;
      if (u_table.s2_dirty_q[lane] && parent2 != label2) inv_stage2 = 1'b0;
      if (!written_of(label2) && parent2 != label2) inv_stage2 = 1'b0;
      if (written_of(label2) && !(allocated(parent2) && same_cluster(parent2, label2)))
        inv_stage2 = 1'b0;
      if (parent2 != label2 && parent_of(label2) == label2) inv_stage2 = 1'b0;
      if (!u_table.s2_dirty[lane] && written_of(
              parent2_next
          ) && u_table.s2_attr[lane] != store_attr_of(
              parent2_next
          ))
        inv_stage2_attr = 1'b0;
    end

    // Stage 3: a finished lane holds the root and its attributes, the
    // others a label of their cluster to walk on from
    if (stage[2].valid && !stage[2].ghost && stage[2].kind != CodeAlloc &&
        stage[2].lane_valid[lane]) begin
      if (!allocated(parent3) || !written_of(parent3) || !same_cluster(parent3, label3))
        inv_stage3 = 1'b0;
      if (parent3 != label3 && parent_of(label3) == label3) inv_stage3 = 1'b0;
      if (u_table.s3_ok_q[lane] && parent_of(parent3) != parent3) inv_stage3 = 1'b0;
      if (u_table.s3_ok_q[lane] && u_table.attr[lane] != store_attr_of(parent3))
        inv_stage3_attr = 1'b0;
    end
  end
end

// Held compression: the label points into its own cluster and never at a
// label below it
logic inv_held;

always_comb begin
  automatic label_t held_label = label_t'(u_table.held_label_q);
  automatic label_t held_value = label_t'(u_table.held_value_q);
  inv_held = !u_table.held_valid_q ||
      (allocated(held_label) && allocated(held_value) && written_of(held_label) && written_of(
       held_value) && same_cluster(held_label, held_value) && !reaches(held_value, held_label));
end

// Totals: the roots and the operations in flight make up every size and
// parity accepted, and the active count follows the roots
localparam int unsigned SumW = ClusterSizeW + 3;
logic [        SumW-1:0] flight_size;
logic                    flight_parity;
logic [        SumW-1:0] store_size;
logic                    store_parity;
logic [ClusterSizeW-1:0] store_active;
logic                    inv_size;
logic                    inv_parity;
logic                    inv_active;

always_comb begin
  flight_size   = '0;
  flight_parity = 1'b0;
  for (int unsigned step = 0; step < Stages; step++) begin
    if (stage[step].valid && stage[step].kind == CodeAlloc && !stage[step].full) begin
      flight_size   = flight_size + SumW'(stage[step].alloc_attr.size);
      flight_parity = flight_parity ^ stage[step].alloc_attr.parity;
    end
    if (stage[step].valid && (stage[step].kind == CodeUpdate ||
                              stage[step].kind == CodeFindUpdate)) begin
      flight_size   = flight_size + SumW'(stage[step].add_size);
      flight_parity = flight_parity ^ stage[step].flip;
    end
  end
  store_size   = '0;
  store_parity = 1'b0;
  store_active = '0;
  for (int unsigned index = 0; index < Labels; index++) begin
    if (store_written[index] && store_parent[index] == label_t'(index)) begin
      store_size = store_size + SumW'(store_attr[index].size);
      store_parity = store_parity ^ store_attr[index].parity;
      store_active = store_active +
          ClusterSizeW'(store_attr[index].parity && !store_attr[index].boundary);
    end
  end
  inv_size = SumW'(u_table.u_shadow.total_size_q) == store_size + flight_size &&
      u_table.u_shadow.total_size_q == total_size_q;
  inv_parity = u_table.u_shadow.total_parity_q == (store_parity ^ flight_parity);
  inv_active = u_table.active_q == store_active;
end

// Order in the pipeline: the youngest operation decides whether the last
// request was an update, and every answer still owed is in a stage or in
// the answer registers
logic [1:0] youngest;
logic       any_stage;
logic [3:0] owed;
logic       inv_order;

always_comb begin
  any_stage = stage[0].valid || stage[1].valid || stage[2].valid;
  youngest  = '0;
  for (int unsigned step = 0; step < Stages; step++) begin
    if (stage[step].valid && (!stage[youngest].valid || rank[step] > rank[youngest]))
      youngest = 2'(step);
  end
  owed = 4'(alloc_rsp_valid || (|find_rsp_valid) || merge_rsp_valid || peel_rsp_valid);
  for (int unsigned step = 0; step < Stages; step++) begin
    owed = owed + 4'(stage[step].valid && stage[step].kind != CodeUpdate);
  end
  inv_order = u_table.u_shadow.outstanding_q == owed && fill_q == owed &&
      (!any_stage || trailing_update_q == (stage[youngest].kind == CodeUpdate)) &&
      trailing_update_q == u_table.u_shadow.trailing_update_q &&
      (!stage[1].ghost || stage[1].valid) && (!stage[2].ghost || stage[2].valid) &&
      (!u_table.go_round || u_table.round_next_q) &&
      (!u_table.held_valid_q || owed != '0 || trailing_update_q) &&
      at_most_one({1'b0, alloc_rsp_valid, |find_rsp_valid, merge_rsp_valid, peel_rsp_valid}) &&
      (!stage[1].ghost || (stage[0].valid && (!stage[2].valid || stage[2].ghost)));
end

// Checks. The proof takes them as immediate assertions, so that each one
// holds in the very state that the next state is built from.
`ifdef FORMAL
always_comb begin
  a_inv_shape : assert (!rst_ni || inv_shape);
  a_inv_count : assert (!rst_ni || inv_count);
  a_inv_alloc : assert (!rst_ni || inv_alloc);
  a_inv_store : assert (!rst_ni || inv_store);
  a_inv_ram : assert (!rst_ni || inv_ram);
  a_inv_writes : assert (!rst_ni || inv_writes);
  a_inv_flags : assert (!rst_ni || inv_flags);
  a_inv_union : assert (!rst_ni || inv_union);
  a_inv_lanes : assert (!rst_ni || inv_lanes);
  a_inv_stage1 : assert (!rst_ni || inv_stage1);
  a_inv_stage2 : assert (!rst_ni || inv_stage2);
  a_inv_stage3 : assert (!rst_ni || inv_stage3);
  a_inv_held : assert (!rst_ni || inv_held);
  a_inv_ram_attr : assert (!rst_ni || inv_ram_attr);
  a_inv_writes_attr : assert (!rst_ni || inv_writes_attr);
  a_inv_stage2_attr : assert (!rst_ni || inv_stage2_attr);
  a_inv_stage3_attr : assert (!rst_ni || inv_stage3_attr);
  a_inv_size : assert (!rst_ni || inv_size);
  a_inv_parity : assert (!rst_ni || inv_parity);
  a_inv_active : assert (!rst_ni || inv_active);
  a_inv_order : assert (!rst_ni || inv_order);
end
`else
a_inv_shape :
assert property (@(posedge clk_i) disable iff (!rst_ni) inv_shape);
a_inv_count :
assert property (@(posedge clk_i) disable iff (!rst_ni) inv_count);
a_inv_alloc :
assert property (@(posedge clk_i) disable iff (!rst_ni) inv_alloc);
a_inv_store :
assert property (@(posedge clk_i) disable iff (!rst_ni) inv_store);
a_inv_ram :
assert property (@(posedge clk_i) disable iff (!rst_ni) inv_ram);
a_inv_writes :
assert property (@(posedge clk_i) disable iff (!rst_ni) inv_writes);
a_inv_flags :
assert property (@(posedge clk_i) disable iff (!rst_ni) inv_flags);
a_inv_union :
assert property (@(posedge clk_i) disable iff (!rst_ni) inv_union);
a_inv_lanes :
assert property (@(posedge clk_i) disable iff (!rst_ni) inv_lanes);
a_inv_stage1 :
assert property (@(posedge clk_i) disable iff (!rst_ni) inv_stage1);
a_inv_stage2 :
assert property (@(posedge clk_i) disable iff (!rst_ni) inv_stage2);
a_inv_stage3 :
assert property (@(posedge clk_i) disable iff (!rst_ni) inv_stage3);
a_inv_held :
assert property (@(posedge clk_i) disable iff (!rst_ni) inv_held);
a_inv_ram_attr :
assert property (@(posedge clk_i) disable iff (!rst_ni) inv_ram_attr);
a_inv_writes_attr :
assert property (@(posedge clk_i) disable iff (!rst_ni) inv_writes_attr);
a_inv_stage2_attr :
assert property (@(posedge clk_i) disable iff (!rst_ni) inv_stage2_attr);
a_inv_stage3_attr :
assert property (@(posedge clk_i) disable iff (!rst_ni) inv_stage3_attr);
a_inv_size :
assert property (@(posedge clk_i) disable iff (!rst_ni) inv_size);
a_inv_parity :
assert property (@(posedge clk_i) disable iff (!rst_ni) inv_parity);
a_inv_active :
assert property (@(posedge clk_i) disable iff (!rst_ni) inv_active);
a_inv_order :
assert property (@(posedge clk_i) disable iff (!rst_ni) inv_order);
`endif
