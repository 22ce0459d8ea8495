// Cluster table of the decode engine: union-find over the cluster labels of a
// window. Parent pointers and root attributes sit in separate banks, each in
// two lockstep copies, so operand a reads copy 0 and operand b copy 1 in the
// same cycle. Operations issue in order, one a cycle, and finish in the execute
// stage a cycle later. An operand that is not a root yet sends its operation
// back with the parent (a hop), and the operation issued behind it is replayed.
module bsq_uf_table
  import bsq_pkg::*;
#(
    parameter cfg_t Cfg = CfgDefault,
    parameter type alloc_req_t = uf_alloc_req_t,
    parameter type alloc_rsp_t = uf_alloc_rsp_t,
    parameter type find_req_t = uf_find_req_t,
    parameter type find_rsp_t = uf_find_rsp_t,
    parameter type merge_req_t = uf_merge_req_t,
    parameter type merge_rsp_t = uf_merge_rsp_t,
    parameter type update_t = uf_update_t,
    parameter type attr_t = uf_attr_t
) (
    input  logic                          clk_i,
    input  logic                          rst_ni,
    input  logic                          clear_i,
    // Allocation
    input  logic                          alloc_valid_i,
    output logic                          alloc_ready_o,
    input  alloc_req_t                    alloc_i,
    output logic                          alloc_rsp_valid_o,
    output alloc_rsp_t                    alloc_rsp_o,
    // Two finds
    input  logic       [             1:0] find_valid_i,
    output logic       [             1:0] find_ready_o,
    input  find_req_t  [             1:0] find_i,
    output logic       [             1:0] find_rsp_valid_o,
    output find_rsp_t  [             1:0] find_rsp_o,
    // Union
    input  logic                          merge_valid_i,
    output logic                          merge_ready_o,
    input  merge_req_t                    merge_i,
    output logic                          merge_rsp_valid_o,
    output merge_rsp_t                    merge_rsp_o,
    // Attribute update of a label's root
    input  logic                          update_valid_i,
    output logic                          update_ready_o,
    input  update_t                       update_i,
    // Peeler find
    input  logic                          peel_find_valid_i,
    output logic                          peel_find_ready_o,
    input  find_req_t                     peel_find_i,
    output logic                          peel_find_rsp_valid_o,
    output find_rsp_t                     peel_find_rsp_o,
    // Clusters that are odd and off the boundary
    output logic       [ClusterSizeW-1:0] active_count_o,
    // Some cluster has outgrown the frontier memory
    output logic                          oversize_o
);

  localparam int unsigned LabelW = int'(Cfg.label_w);
  localparam int unsigned ParentSelW = 3;
  localparam int unsigned ParentsPerWord = 1 << ParentSelW;
  localparam int unsigned ParentDepth = 1 << (LabelW - ParentSelW);
  localparam int unsigned ParentWordW = ParentsPerWord * LabelW;
  localparam int unsigned AttrSelW = LabelW - 7;
  localparam int unsigned AttrsPerWord = 1 << AttrSelW;
  localparam int unsigned AttrDepth = 128;
  localparam int unsigned AttrW = $bits(attr_t);
  localparam int unsigned AttrWordW = AttrsPerWord * AttrW;
  localparam int unsigned ParentAddrW = LabelW - ParentSelW;
  localparam int unsigned AttrAddrW = 7;
  localparam label_t Capacity = label_t'(Cfg.cluster_cap);

  typedef logic [LabelW-1:0] entry_t;

  typedef enum logic [2:0] {
    OpFind,
    OpMerge,
    OpUpdate,
    OpAlloc
  } op_e;

  typedef struct packed {
    op_e        op;
    logic       a_valid;
    logic       b_valid;
    label_t     a;
    label_t     b;
    label_t     a_orig;
    label_t     b_orig;
    logic       a_hopped;
    logic       peel;
    logic [3:0] a_tag;
    logic [3:0] b_tag;
    logic       full;
    update_t    update;
    attr_t      attr;
  } op_t;

  // Field pickers see whole structs and labels
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [ParentAddrW-1:0] parent_addr(label_t label);
    return label[LabelW-1:ParentSelW];
  endfunction

  function automatic logic [AttrAddrW-1:0] attr_addr(label_t label);
    return label[LabelW-1:AttrSelW];
  endfunction

  function automatic logic active(attr_t attr);
    return attr.parity && !attr.boundary;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Input arbitration
  logic   hop_valid_q;
  op_t    hop_q;
  logic   pend_valid_q;
  op_t    pend_q;
  logic   e_valid_q;
  logic   e_squash_q;
  op_t    e_q;
  label_t next_label_q;
  logic   in_valid;
  op_t    in_op;
  logic   sel_alloc;
  logic   sel_merge;
  logic   sel_update;
  logic   sel_find;
  logic   sel_peel;

  always_comb begin
    sel_alloc = alloc_valid_i;
    sel_merge = !sel_alloc && merge_valid_i;
    sel_update = !sel_alloc && !merge_valid_i && update_valid_i;
    sel_find = !sel_alloc && !merge_valid_i && !update_valid_i && |find_valid_i;
    sel_peel   = !sel_alloc && !merge_valid_i && !update_valid_i && !(|find_valid_i) &&
        peel_find_valid_i;
    in_valid = sel_alloc || sel_merge || sel_update || sel_find || sel_peel;

    in_op = '0;
    if (sel_alloc) begin
      in_op.op      = OpAlloc;
      in_op.a_valid = 1'b1;
      in_op.a       = next_label_q;
      in_op.full    = next_label_q >= Capacity;
      in_op.attr    = alloc_i.attr;
    end else if (sel_merge) begin
      in_op.op      = OpMerge;
      in_op.a_valid = 1'b1;
      in_op.b_valid = 1'b1;
      in_op.a       = merge_i.label_a;
      in_op.b       = merge_i.label_b;
    end else if (sel_update) begin
      in_op.op      = OpUpdate;
      in_op.a_valid = 1'b1;
      in_op.a       = update_i.label;
      in_op.update  = update_i;
    end else if (sel_find) begin
      in_op.op      = OpFind;
      in_op.a_valid = find_valid_i[0];
      in_op.b_valid = find_valid_i[1];
      in_op.a       = find_valid_i[0] ? find_i[0].label : '0;
      in_op.b       = find_valid_i[1] ? find_i[1].label : '0;
      in_op.a_tag   = find_i[0].tag;
      in_op.b_tag   = find_i[1].tag;
    end else if (sel_peel) begin
      in_op.op      = OpFind;
      in_op.a_valid = 1'b1;
      in_op.a       = peel_find_i.label;
      in_op.a_tag   = peel_find_i.tag;
      in_op.peel    = 1'b1;
    end
    in_op.a_orig = in_op.a;
    in_op.b_orig = in_op.b;
  end

  // Issue: a hop first, then a replayed operation, then a new one
  logic iss_valid;
  op_t  iss_op;
  logic iss_from_pend;
  logic iss_hazard;
  logic in_accept;

  // Entries that the execute stage may write this cycle
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic word_clash(op_t issue, op_t exec);
    logic clash;
    clash = 1'b0;
    if (exec.op == OpMerge || exec.op == OpAlloc) begin
      for (int side = 0; side < 2; side++) begin
        if (side == 0 ? issue.a_valid : issue.b_valid) begin
          automatic label_t label = side == 0 ? issue.a : issue.b;
          if (exec.a_valid && parent_addr(label) == parent_addr(exec.a) && label != exec.a)
            clash = 1'b1;
          if (exec.a_valid && attr_addr(label) == attr_addr(exec.a) && label != exec.a)
            clash = 1'b1;
          if (exec.b_valid && parent_addr(label) == parent_addr(exec.b) && label != exec.b)
            clash = 1'b1;
          if (exec.b_valid && attr_addr(label) == attr_addr(exec.b) && label != exec.b)
            clash = 1'b1;
        end
      end
    end else if (exec.op == OpUpdate) begin
      for (int side = 0; side < 2; side++) begin
        if (side == 0 ? issue.a_valid : issue.b_valid) begin
          automatic label_t label = side == 0 ? issue.a : issue.b;
          if (attr_addr(label) == attr_addr(exec.a) && label != exec.a) clash = 1'b1;
        end
      end
    end else if (exec.op == OpFind && exec.a_hopped) begin
      for (int side = 0; side < 2; side++) begin
        if (side == 0 ? issue.a_valid : issue.b_valid) begin
          automatic label_t label = side == 0 ? issue.a : issue.b;
          if (parent_addr(label) == parent_addr(exec.a_orig) && label != exec.a_orig) clash = 1'b1;
        end
      end
    end
    return clash;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    iss_from_pend = !hop_valid_q && pend_valid_q;
    iss_op        = hop_valid_q ? hop_q : (pend_valid_q ? pend_q : in_op);
    // An allocation reads nothing, so only reads wait on a word clash
    iss_hazard    = e_valid_q && !e_squash_q && iss_op.op != OpAlloc && word_clash(iss_op, e_q);
    iss_valid     = (hop_valid_q || pend_valid_q || in_valid) && !iss_hazard;
    in_accept     = in_valid && !hop_valid_q && !pend_valid_q && !iss_hazard;
  end

  assign alloc_ready_o     = in_accept && sel_alloc;
  assign merge_ready_o     = in_accept && sel_merge;
  assign update_ready_o    = in_accept && sel_update;
  assign find_ready_o      = {2{in_accept && sel_find}} & find_valid_i;
  assign peel_find_ready_o = in_accept && sel_peel;

  // Label allocation
  logic [ClusterSizeW-1:0] active_count_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      next_label_q <= '0;
    end else if (clear_i) begin
      next_label_q <= '0;
    end else if (in_accept && sel_alloc && !in_op.full) begin
      next_label_q <= next_label_q + 1'b1;
    end
  end

  // Banks
  logic   [            1:0]                  par_rd_en;
  logic   [            1:0][ParentAddrW-1:0] par_rd_addr;
  logic   [            1:0][ParentWordW-1:0] par_rd_data;
  logic   [            1:0]                  attr_rd_en;
  logic   [            1:0][  AttrAddrW-1:0] attr_rd_addr;
  logic   [            1:0][  AttrWordW-1:0] attr_rd_data;
  logic                                      par_wr_en;
  label_t                                    par_wr_label;
  entry_t                                    par_wr_value;
  logic                                      attr_wr_en;
  label_t                                    attr_wr_label;
  attr_t                                     attr_wr_value;
  logic   [ParentWordW-1:0]                  par_wr_data;
  logic   [ParentWordW-1:0]                  par_wr_mask;
  logic   [  AttrWordW-1:0]                  attr_wr_data;
  logic   [  AttrWordW-1:0]                  attr_wr_mask;

  always_comb begin
    par_rd_en[0]    = iss_valid && iss_op.a_valid && iss_op.op != OpAlloc;
    par_rd_en[1]    = iss_valid && iss_op.b_valid && iss_op.op != OpAlloc;
    par_rd_addr[0]  = parent_addr(iss_op.a);
    par_rd_addr[1]  = parent_addr(iss_op.b);
    attr_rd_en      = par_rd_en;
    attr_rd_addr[0] = attr_addr(iss_op.a);
    attr_rd_addr[1] = attr_addr(iss_op.b);
  end

  always_comb begin
    par_wr_data  = '0;
    par_wr_mask  = '0;
    attr_wr_data = '0;
    attr_wr_mask = '0;
    for (int slot = 0; slot < ParentsPerWord; slot++) begin
      par_wr_data[slot*LabelW+:LabelW] = par_wr_value;
      if (par_wr_label[ParentSelW-1:0] == ParentSelW'(slot)) begin
        par_wr_mask[slot*LabelW+:LabelW] = '1;
      end
    end
    for (int slot = 0; slot < AttrsPerWord; slot++) begin
      attr_wr_data[slot*AttrW+:AttrW] = attr_wr_value;
      if (attr_wr_label[AttrSelW-1:0] == AttrSelW'(slot)) begin
        attr_wr_mask[slot*AttrW+:AttrW] = '1;
      end
    end
  end

  for (genvar copy = 0; copy < 2; copy++) begin : g_copy
    bsq_ram_1r1w #(
        .Depth(ParentDepth),
        .Width(ParentWordW)
    ) u_parent_ram (
        .clk_i    (clk_i),
        .rd_en_i  (par_rd_en[copy]),
        .rd_addr_i(par_rd_addr[copy]),
        .rd_data_o(par_rd_data[copy]),
        .wr_en_i  (par_wr_en),
        .wr_addr_i(parent_addr(par_wr_label)),
        .wr_data_i(par_wr_data),
        .wr_mask_i(par_wr_mask)
    );

    bsq_ram_1r1w #(
        .Depth(AttrDepth),
        .Width(AttrWordW)
    ) u_attr_ram (
        .clk_i    (clk_i),
        .rd_en_i  (attr_rd_en[copy]),
        .rd_addr_i(attr_rd_addr[copy]),
        .rd_data_o(attr_rd_data[copy]),
        .wr_en_i  (attr_wr_en),
        .wr_addr_i(attr_addr(attr_wr_label)),
        .wr_data_i(attr_wr_data),
        .wr_mask_i(attr_wr_mask)
    );
  end

  // Last cycle's writes, forwarded to the operation that read alongside them
  logic   fwd_par_valid_q;
  label_t fwd_par_label_q;
  entry_t fwd_par_value_q;
  logic   fwd_attr_valid_q;
  label_t fwd_attr_label_q;
  attr_t  fwd_attr_value_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fwd_par_valid_q  <= 1'b0;
      fwd_attr_valid_q <= 1'b0;
    end else begin
      fwd_par_valid_q  <= par_wr_en;
      fwd_attr_valid_q <= attr_wr_en;
    end
  end

  always_ff @(posedge clk_i) begin
    fwd_par_label_q  <= par_wr_label;
    fwd_par_value_q  <= par_wr_value;
    fwd_attr_label_q <= attr_wr_label;
    fwd_attr_value_q <= attr_wr_value;
  end

  // Execute
  logic                      e_live;
  label_t                    parent_a;
  label_t                    parent_b;
  attr_t                     attr_a;
  attr_t                     attr_b;
  logic                      root_a;
  logic                      root_b;
  logic                      need_hop;
  logic                      e_done;
  op_t                       hop_op;
  logic                      unite;
  logic                      a_wins;
  label_t                    winner;
  label_t                    loser;
  attr_t                     merged;
  attr_t                     updated;
  logic   [ClusterSizeW-1:0] active_next;

  always_comb begin
    automatic entry_t raw_a = par_rd_data[0][e_q.a[ParentSelW-1:0]*LabelW+:LabelW];
    automatic entry_t raw_b = par_rd_data[1][e_q.b[ParentSelW-1:0]*LabelW+:LabelW];
    parent_a = label_t'(raw_a);
    parent_b = label_t'(raw_b);
    attr_a   = attr_rd_data[0][e_q.a[AttrSelW-1:0]*AttrW+:AttrW];
    attr_b   = attr_rd_data[1][e_q.b[AttrSelW-1:0]*AttrW+:AttrW];
    if (fwd_par_valid_q && fwd_par_label_q == e_q.a) parent_a = label_t'(fwd_par_value_q);
    if (fwd_par_valid_q && fwd_par_label_q == e_q.b) parent_b = label_t'(fwd_par_value_q);
    if (fwd_attr_valid_q && fwd_attr_label_q == e_q.a) attr_a = fwd_attr_value_q;
    if (fwd_attr_valid_q && fwd_attr_label_q == e_q.b) attr_b = fwd_attr_value_q;

    e_live   = e_valid_q && !e_squash_q;
    root_a   = !e_q.a_valid || e_q.op == OpAlloc || parent_a == e_q.a;
    root_b   = !e_q.b_valid || parent_b == e_q.b;
    need_hop = e_live && !(root_a && root_b);
    e_done   = e_live && !need_hop;

    hop_op   = e_q;
    if (!root_a) begin
      hop_op.a        = parent_a;
      hop_op.a_hopped = 1'b1;
    end
    if (!root_b) hop_op.b = parent_b;

    // Union by size, the smaller label on a tie
    unite = e_q.op == OpMerge && e_q.a != e_q.b;
    a_wins = attr_a.size > attr_b.size || (attr_a.size == attr_b.size && e_q.a < e_q.b);
    winner = a_wins ? e_q.a : e_q.b;
    loser = a_wins ? e_q.b : e_q.a;
    merged = '{
        size: attr_a.size + attr_b.size,
        parity: attr_a.parity ^ attr_b.parity,
        boundary: attr_a.boundary | attr_b.boundary,
        commit: attr_a.commit | attr_b.commit
    };

    updated = attr_a;
    updated.size = attr_a.size + ClusterSizeW'(e_q.update.add_size);
    updated.parity = attr_a.parity ^ e_q.update.flip_parity;
    updated.boundary = attr_a.boundary | e_q.update.set_boundary;
    updated.commit = attr_a.commit | e_q.update.set_commit;

    par_wr_en = 1'b0;
    par_wr_label = '0;
    par_wr_value = '0;
    attr_wr_en = 1'b0;
    attr_wr_label = '0;
    attr_wr_value = '0;
    active_next = active_count_q;
    if (e_done) begin
      unique case (e_q.op)
        OpAlloc: begin
          if (!e_q.full) begin
            par_wr_en     = 1'b1;
            par_wr_label  = e_q.a;
            par_wr_value  = entry_t'(e_q.a);
            attr_wr_en    = 1'b1;
            attr_wr_label = e_q.a;
            attr_wr_value = e_q.attr;
            active_next   = active_count_q + ClusterSizeW'(active(e_q.attr));
          end
        end
        OpMerge: begin
          if (unite) begin
            par_wr_en = 1'b1;
            par_wr_label = loser;
            par_wr_value = entry_t'(winner);
            attr_wr_en = 1'b1;
            attr_wr_label = winner;
            attr_wr_value = merged;
            active_next = active_count_q + ClusterSizeW'(active(merged)) -
                ClusterSizeW'(active(attr_a)) - ClusterSizeW'(active(attr_b));
          end
        end
        OpUpdate: begin
          attr_wr_en = 1'b1;
          attr_wr_label = e_q.a;
          attr_wr_value = updated;
          active_next = active_count_q + ClusterSizeW'(active(updated)) -
              ClusterSizeW'(active(attr_a));
        end
        default: begin
          // Path compression of operand a
          if (e_q.a_valid && e_q.a_hopped) begin
            par_wr_en    = 1'b1;
            par_wr_label = e_q.a_orig;
            par_wr_value = entry_t'(e_q.a);
          end
        end
      endcase
    end
  end

  // Pipeline registers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hop_valid_q    <= 1'b0;
      pend_valid_q   <= 1'b0;
      e_valid_q      <= 1'b0;
      e_squash_q     <= 1'b0;
      active_count_q <= '0;
    end else begin
      hop_valid_q <= need_hop;
      if (e_valid_q && e_squash_q) pend_valid_q <= 1'b1;
      else if (iss_valid && iss_from_pend) pend_valid_q <= 1'b0;
      e_valid_q      <= iss_valid;
      e_squash_q     <= need_hop;
      active_count_q <= clear_i ? '0 : active_next;
    end
  end

  always_ff @(posedge clk_i) begin
    if (need_hop) hop_q <= hop_op;
    if (e_valid_q && e_squash_q) pend_q <= e_q;
    if (iss_valid) e_q <= iss_op;
  end

  assign active_count_o = active_count_q;

  // A cluster larger than the frontier memory cannot be searched by the peel
  logic oversize_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      oversize_q <= 1'b0;
    end else if (clear_i) begin
      oversize_q <= 1'b0;
    end else if (attr_wr_en && attr_wr_value.size > ClusterSizeW'(Cfg.frontier_depth)) begin
      oversize_q <= 1'b1;
    end
  end

  assign oversize_o = oversize_q;

  // Responses
  logic             alloc_rsp_valid_q;
  alloc_rsp_t       alloc_rsp_q;
  logic       [1:0] find_rsp_valid_q;
  find_rsp_t  [1:0] find_rsp_q;
  logic             merge_rsp_valid_q;
  merge_rsp_t       merge_rsp_q;
  logic             peel_rsp_valid_q;
  find_rsp_t        peel_rsp_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      alloc_rsp_valid_q <= 1'b0;
      find_rsp_valid_q  <= '0;
      merge_rsp_valid_q <= 1'b0;
      peel_rsp_valid_q  <= 1'b0;
    end else begin
      alloc_rsp_valid_q <= e_done && e_q.op == OpAlloc;
      find_rsp_valid_q <= {2{e_done && e_q.op == OpFind && !e_q.peel}} & {e_q.b_valid, e_q.a_valid};
      merge_rsp_valid_q <= e_done && e_q.op == OpMerge;
      peel_rsp_valid_q <= e_done && e_q.op == OpFind && e_q.peel;
    end
  end

  always_ff @(posedge clk_i) begin
    if (e_done) begin
      alloc_rsp_q <= '{label: e_q.a, full: e_q.full};
      find_rsp_q[0] <= '{label: e_q.a_orig, root: e_q.a, attr: attr_a, tag: e_q.a_tag};
      find_rsp_q[1] <= '{label: e_q.b_orig, root: e_q.b, attr: attr_b, tag: e_q.b_tag};
      peel_rsp_q <= '{label: e_q.a_orig, root: e_q.a, attr: attr_a, tag: e_q.a_tag};
      merge_rsp_q <= '{
          root: unite ? winner : e_q.a,
          absorbed: unite ? loser : e_q.a,
          joined: unite,
          attr: unite ? merged : attr_a
      };
    end
  end

  assign alloc_rsp_valid_o     = alloc_rsp_valid_q;
  assign alloc_rsp_o           = alloc_rsp_q;
  assign find_rsp_valid_o      = find_rsp_valid_q;
  assign find_rsp_o            = find_rsp_q;
  assign merge_rsp_valid_o     = merge_rsp_valid_q;
  assign merge_rsp_o           = merge_rsp_q;
  assign peel_find_rsp_valid_o = peel_rsp_valid_q;
  assign peel_find_rsp_o       = peel_rsp_q;

  // Invariants for formal, one expression each
`ifndef SYNTHESIS
  logic [ClusterSizeW:0] size_sum;
  assign size_sum = {1'b0, attr_a.size} + {1'b0, attr_b.size};

  always_comb begin
    if (rst_ni) begin
      assert (!(e_done && unite) || {1'b0, merged.size} == size_sum);
      assert (!(e_done && unite) || merged.parity == (attr_a.parity ^ attr_b.parity));
      assert (!(e_done && unite) || (parent_a == e_q.a && parent_b == e_q.b));
      assert (!(par_wr_en && e_q.op == OpMerge) || par_wr_value != entry_t'(par_wr_label));
      assert (!(par_wr_en && e_q.op == OpFind) || parent_a == e_q.a);
      assert (!(e_done && e_q.op == OpUpdate) || {1'b0, updated.size} ==
          {1'b0, attr_a.size} + (ClusterSizeW + 1)'(e_q.update.add_size));
    end
  end

  // Handshakes and pipeline
  a_one_port :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(
      {alloc_ready_o, merge_ready_o, update_ready_o, |find_ready_o, peel_find_ready_o}
  ));
  a_merge_rate :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      merge_valid_i && !alloc_valid_i && !hop_valid_q && !pend_valid_q && !iss_hazard |->
      merge_ready_o);
  a_hop_issues :
  assert property (@(posedge clk_i) disable iff (!rst_ni) hop_valid_q |-> iss_valid);
  a_no_write_squashed :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      e_valid_q && e_squash_q |-> !par_wr_en && !attr_wr_en);
  a_squash_after_hop :
  assert property (@(posedge clk_i) disable iff (!rst_ni) need_hop |=> hop_valid_q);
  a_label_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) next_label_q <= Capacity);
  a_clear_quiet :
  assert property (@(posedge clk_i) disable iff (!rst_ni) clear_i |-> !e_valid_q && !hop_valid_q
      && !pend_valid_q);
`endif

endmodule
