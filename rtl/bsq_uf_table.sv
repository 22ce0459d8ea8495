// Cluster table of the decode engine: union-find over the cluster labels of a
// window. Parents and root attributes sit in register files, four labels a
// word, two lockstep copies each, written one label at a time by bit mask,
// with a lost flag per label in flops. Every operation takes the same four
// stages (parent read, attribute read, root test, execute in order), and one
// whose parent is not yet its root goes round again with the younger
// operations following it round as ghosts, so answers keep their order.
module bsq_uf_table
  import bsq_pkg::*;
#(
    parameter cfg_t Cfg = CfgDefault,
    // Neighbouring labels in different words, so that the operations of one
    // region of the lattice rarely meet a write to the word they read
    parameter bit Interleave = 1'b1,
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
    output logic       [ClusterSizeW-1:0] active_count_o
);

  localparam int unsigned LabelW = int'(Cfg.label_w);
  localparam int unsigned WordSlotW = 2;
  localparam int unsigned Slots = 1 << WordSlotW;
  localparam int unsigned WordAddrW = LabelW - WordSlotW;
  localparam int unsigned Words = 1 << WordAddrW;
  localparam int unsigned ParentWordW = Slots * LabelW;
  localparam int unsigned AttrW = $bits(attr_t);
  localparam int unsigned AttrWordW = Slots * AttrW;
  localparam int unsigned Lanes = 2;
  localparam int unsigned LaneA = 0;
  localparam int unsigned LaneB = 1;
  localparam int unsigned TagW = 4;
  typedef logic [LabelW-1:0] entry_t;

  localparam entry_t Capacity = entry_t'(Cfg.cluster_cap);
  typedef logic [WordAddrW-1:0] word_addr_t;
  typedef logic [WordSlotW-1:0] slot_t;
  typedef logic [ParentWordW-1:0] parent_word_t;
  typedef logic [AttrWordW-1:0] attr_word_t;

  typedef enum logic [2:0] {
    OpAlloc,
    OpFind,
    OpPeel,
    OpMerge,
    OpUpdate,
    OpFindUpdate
  } op_e;

  // A lane walks from its original label towards the root
  typedef struct packed {
    logic   valid;
    entry_t label;
    entry_t orig;
  } lane_t;

  typedef struct packed {
    logic [1:0] add_size;
    logic       flip_parity;
    logic       set_boundary;
    logic       set_commit;
  } change_t;

  // An allocation carries its attributes where other operations carry tags
  typedef struct packed {
    logic [AttrW-$bits(change_t)-2*TagW-1:0] spare;
    change_t                                 change;
    logic [TagW-1:0]                         tag_b;
    logic [TagW-1:0]                         tag_a;
  } request_t;

  typedef union packed {
    attr_t    attr;
    request_t request;
  } info_t;

  typedef struct packed {
    op_e               kind;
    lane_t [Lanes-1:0] lane;
    info_t             info;
    logic              full;
  } op_t;

  // One label written, as the register files take it and as later reads see it
  typedef struct packed {
    logic   en;
    entry_t label;
    entry_t value;
  } par_write_t;

  typedef struct packed {
    logic   en;
    entry_t label;
    attr_t  value;
  } attr_write_t;

  // Word and slot of a label
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic word_addr_t word_of(entry_t label);
    return Interleave ? label[WordAddrW-1:0] : label[LabelW-1:WordSlotW];
  endfunction

  function automatic slot_t slot_of(entry_t label);
    return Interleave ? label[LabelW-1:WordAddrW] : label[WordSlotW-1:0];
  endfunction

  function automatic entry_t parent_in(parent_word_t word, entry_t label);
    return word[slot_of(label)*LabelW+:LabelW];
  endfunction

  function automatic attr_t attr_in(attr_word_t word, entry_t label);
    return word[slot_of(label)*AttrW+:AttrW];
  endfunction

  function automatic logic active(attr_t attr);
    return attr.parity && !attr.boundary;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Pipeline state
  logic                    s1_valid_q;
  op_t                     s1_op_q;
  logic                    s2_valid_q;
  logic                    s2_ghost_q;
  op_t                     s2_op_q;
  entry_t      [Lanes-1:0] s2_parent_q;
  logic        [Lanes-1:0] s2_dirty_q;
  logic                    s3_valid_q;
  logic                    s3_ghost_q;
  op_t                     s3_op_q;
  entry_t      [Lanes-1:0] s3_parent_q;
  logic        [Lanes-1:0] s3_ok_q;
  attr_t       [Lanes-1:0] s3_attr_q;
  logic                    round_next_q;
  logic                    go_round;
  logic                    flush;
  op_t                     round_op;
  // Writes leave the execute stage in flops (wr) and go to the register files
  // a cycle later, so that the mask pins are driven from flops. They are then
  // kept a cycle more (old), because that is the write that a read of the
  // same cycle met.
  par_write_t              par_wr;
  logic                    par_wr_live_q;
  entry_t                  par_wr_label_q;
  entry_t                  par_wr_value_q;
  logic        [Slots-1:0] par_wr_slot_q;
  logic                    par_old_live_q;
  entry_t                  par_old_label_q;
  entry_t                  par_old_value_q;
  attr_write_t             attr_wr;
  logic                    attr_wr_live_q;
  entry_t                  attr_wr_label_q;
  attr_t                   attr_wr_value_q;
  logic        [Slots-1:0] attr_wr_slot_q;
  logic                    attr_old_live_q;
  entry_t                  attr_old_label_q;
  attr_t                   attr_old_value_q;

  // Requests. Every ready is the same flop state, so the engine may offer
  // one kind of request a cycle, or an update with a lane-0 find.
  entry_t                  next_label_q;
  logic                    open;
  logic                    in_valid;
  op_t                     in_op;
  entry_t                  in_label_a;
  entry_t                  in_label_b;

  assign open = !round_next_q && !s2_ghost_q && !s3_ghost_q;

  // Lane labels as and-or of the offered requests, which are one-hot, so
  // the parent read address is a short path from the request ports
  always_comb begin
    in_label_a = ({LabelW{alloc_valid_i}} & next_label_q) |
        ({LabelW{merge_valid_i}} & entry_t'(merge_i.label_a)) |
        ({LabelW{find_valid_i[0]}} & entry_t'(find_i[0].label)) |
        ({LabelW{peel_find_valid_i}} & entry_t'(peel_find_i.label));
    in_label_b = ({LabelW{merge_valid_i}} & entry_t'(merge_i.label_b)) |
        ({LabelW{update_valid_i}} & entry_t'(update_i.label)) |
        ({LabelW{find_valid_i[1]}} & entry_t'(find_i[1].label));
  end

  always_comb begin
    in_valid = alloc_valid_i || merge_valid_i || update_valid_i || (|find_valid_i) ||
        peel_find_valid_i;
    in_op = '0;
    if (alloc_valid_i) begin
      in_op.kind = OpAlloc;
      in_op.lane[LaneA].valid = 1'b1;
      in_op.info.attr = alloc_i.attr;
      in_op.full = next_label_q >= Capacity;
    end else if (merge_valid_i) begin
      in_op.kind = OpMerge;
      in_op.lane[LaneA].valid = 1'b1;
      in_op.lane[LaneB].valid = 1'b1;
    end else if (|find_valid_i) begin
      in_op.kind = update_valid_i ? OpFindUpdate : OpFind;
      in_op.lane[LaneA].valid = find_valid_i[0];
      in_op.info.request.tag_a = find_i[0].tag;
      in_op.lane[LaneB].valid = find_valid_i[1] || update_valid_i;
      in_op.info.request.tag_b = find_i[1].tag;
    end else if (update_valid_i) begin
      in_op.kind = OpUpdate;
      in_op.lane[LaneB].valid = 1'b1;
    end else if (peel_find_valid_i) begin
      in_op.kind = OpPeel;
      in_op.lane[LaneA].valid = 1'b1;
      in_op.info.request.tag_a = peel_find_i.tag;
    end
    if (!alloc_valid_i && !merge_valid_i) begin
      in_op.info.request.change = '{
          add_size: update_i.add_size,
          flip_parity: update_i.flip_parity,
          set_boundary: update_i.set_boundary,
          set_commit: update_i.set_commit
      };
    end
    in_op.lane[LaneA].label = in_label_a;
    in_op.lane[LaneA].orig  = in_label_a;
    in_op.lane[LaneB].label = in_label_b;
    in_op.lane[LaneB].orig  = in_label_b;
  end

  assign alloc_ready_o     = open;
  assign merge_ready_o     = open;
  assign update_ready_o    = open;
  assign find_ready_o      = {2{open}};
  assign peel_find_ready_o = open;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      next_label_q <= '0;
    end else if (clear_i) begin
      next_label_q <= '0;
    end else if (open && alloc_valid_i && !in_op.full) begin
      next_label_q <= next_label_q + 1'b1;
    end
  end

  // Stage 0: a round trip or a ghost first, then a new request, reads its
  // parent words
  logic                     s0_valid;
  op_t                      s0_op;
  logic         [Lanes-1:0] par_rd_en;
  word_addr_t   [Lanes-1:0] par_rd_addr;
  parent_word_t [Lanes-1:0] par_rd_data;

  always_comb begin
    s0_valid = go_round || (s3_valid_q && s3_ghost_q) || (open && in_valid);
    s0_op    = go_round ? round_op : s3_ghost_q ? s3_op_q : in_op;
    for (int lane = 0; lane < Lanes; lane++) begin
      par_rd_en[lane]   = s0_valid && s0_op.kind != OpAlloc && s0_op.lane[lane].valid;
      par_rd_addr[lane] = word_of(s0_op.lane[lane].label);
    end
  end

  // Stage 1: parent out of the word, attribute read of the parent.
  // An allocation still ahead has not written its self pointer yet, so a lane
  // naming its label takes the label as its own root (fresh). A lane takes
  // its own label from the write the read met (old) or the one after it
  // (wr). Any other label of the word that the read met is undefined, so the
  // lane goes round.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic fresh_in(logic valid, logic ghost, op_t op, entry_t label);
    return valid && !ghost && op.kind == OpAlloc && !op.full && op.lane[LaneA].label == label;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  entry_t     [Lanes-1:0] s1_parent;
  logic       [Lanes-1:0] s1_fresh;
  logic       [Lanes-1:0] s1_dirty;
  logic       [Lanes-1:0] s1_taken;
  logic       [Lanes-1:0] attr_rd_en;
  word_addr_t [Lanes-1:0] attr_rd_addr;
  attr_word_t [Lanes-1:0] attr_rd_data;

  always_comb begin
    for (int lane = 0; lane < Lanes; lane++) begin
      automatic entry_t label = s1_op_q.lane[lane].label;
      automatic logic   own_new = par_wr_live_q && par_wr_label_q == label;
      automatic logic   own_old = par_old_live_q && par_old_label_q == label;
      automatic logic   met = par_old_live_q && word_of(par_old_label_q) == word_of(label);
      s1_fresh[lane] = fresh_in(s2_valid_q, s2_ghost_q, s2_op_q, label) ||
          fresh_in(s3_valid_q, s3_ghost_q, s3_op_q, label);
      s1_parent[lane] = parent_in(par_rd_data[lane], label);
      if (own_old) s1_parent[lane] = par_old_value_q;
      if (own_new) s1_parent[lane] = par_wr_value_q;
      if (s1_fresh[lane] || s1_op_q.kind == OpAlloc) s1_parent[lane] = label;
      s1_taken[lane] = own_new || own_old;
      s1_dirty[lane] = met && !s1_taken[lane] && !s1_fresh[lane] && s1_op_q.kind != OpAlloc;
      attr_rd_en[lane] = s1_valid_q && s1_op_q.kind != OpAlloc && s1_op_q.lane[lane].valid;
      attr_rd_addr[lane] = word_of(s1_parent[lane]);
    end
  end

  // Stage 2: attribute out of the word, lost flag of the parent. The
  // attribute writes are taken as in stage 1.
  //
  // A parent that lost the union of the last cycle (moved) or of this cycle
  // (joined) is seen neither by the parent read nor by the flags, so the
  // lane moves on to the survivor here instead of going round. The survivor
  // of the last union is the label of the attribute write in flight, with
  // its merged attributes.
  logic               union_q;
  logic               merge_rsp_valid_q;
  logic               joined_q;
  logic               union_now;
  logic   [Lanes-1:0] s2_root;
  attr_t  [Lanes-1:0] s2_attr;
  logic   [Lanes-1:0] s2_dirty;
  logic   [Lanes-1:0] s2_taken;
  logic   [Lanes-1:0] s2_moved;
  logic   [Lanes-1:0] s2_joined;
  logic   [Lanes-1:0] s2_flag_root;
  entry_t [Lanes-1:0] s2_parent;
  entry_t [Lanes-1:0] s3_parent_next;
  logic   [Lanes-1:0] ok_next;
  entry_t             winner;
  entry_t             loser;

  assign union_q = merge_rsp_valid_q && joined_q;

  always_comb begin
    for (int lane = 0; lane < Lanes; lane++) begin
      automatic entry_t parent = s2_parent_q[lane];
      automatic logic   own_new = attr_wr_live_q && attr_wr_label_q == parent;
      automatic logic   own_old = attr_old_live_q && attr_old_label_q == parent;
      automatic logic   met = attr_old_live_q && word_of(attr_old_label_q) == word_of(parent);
      s2_moved[lane] = union_q && par_wr_label_q == parent;
      s2_attr[lane]  = attr_in(attr_rd_data[lane], parent);
      if (own_old) s2_attr[lane] = attr_old_value_q;
      if (own_new) s2_attr[lane] = attr_wr_value_q;
      if (s2_moved[lane]) s2_attr[lane] = attr_wr_value_q;
      s2_parent[lane] = s2_moved[lane] ? attr_wr_label_q : parent;
      s2_taken[lane] = own_new || own_old;
      s2_dirty[lane] = s2_dirty_q[lane] ||
          (met && !s2_taken[lane] && !s2_moved[lane] && s2_op_q.kind != OpAlloc);
      s2_root[lane] = s2_moved[lane] || s2_flag_root[lane];
      s2_joined[lane] = union_now && (s2_parent[lane] == s3_parent_q[LaneA] ||
                                      s2_parent[lane] == s3_parent_q[LaneB]);
      s3_parent_next[lane] = s2_joined[lane] ? winner : s2_parent[lane];
      ok_next[lane] = !s2_op_q.lane[lane].valid ||
          ((s2_root[lane] || s2_joined[lane]) && !s2_dirty[lane]);
    end
  end

  // The flag is set from the loser write in flight, a cycle after the
  // union, which the moved test covers
  bsq_uf_root_flags #(
      .LabelW(LabelW),
      .Labels(int'(Cfg.cluster_cap)),
      .Ports (Lanes)
  ) u_root_flags (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clear_i     (clear_i),
      .lose_i      (union_q),
      .lose_label_i(par_wr_label_q),
      .label_i     (s2_parent_q),
      .root_o      (s2_flag_root)
  );

  // Register files, written one label at a time
  parent_word_t par_wr_data;
  parent_word_t par_wr_mask;
  attr_word_t   attr_wr_data;
  attr_word_t   attr_wr_mask;

  always_comb begin
    par_wr_data  = {Slots{par_wr_value_q}};
    attr_wr_data = {Slots{attr_wr_value_q}};
    for (int slot = 0; slot < Slots; slot++) begin
      par_wr_mask[slot*LabelW+:LabelW] = {LabelW{par_wr_slot_q[slot]}};
      attr_wr_mask[slot*AttrW+:AttrW]  = {AttrW{attr_wr_slot_q[slot]}};
    end
  end

  for (genvar copy = 0; copy < Lanes; copy++) begin : g_copy
    bsq_ram_1r1w #(
        .Depth(Words),
        .Width(ParentWordW),
        .Macro(1'b1)
    ) u_parent_ram (
        .clk_i    (clk_i),
        .rd_en_i  (par_rd_en[copy]),
        .rd_addr_i(par_rd_addr[copy]),
        .rd_data_o(par_rd_data[copy]),
        .wr_en_i  (par_wr_live_q),
        .wr_addr_i(word_of(par_wr_label_q)),
        .wr_data_i(par_wr_data),
        .wr_mask_i(par_wr_mask)
    );

    bsq_ram_1r1w #(
        .Depth(Words),
        .Width(AttrWordW),
        .Macro(1'b1)
    ) u_attr_ram (
        .clk_i    (clk_i),
        .rd_en_i  (attr_rd_en[copy]),
        .rd_addr_i(attr_rd_addr[copy]),
        .rd_data_o(attr_rd_data[copy]),
        .wr_en_i  (attr_wr_live_q),
        .wr_addr_i(word_of(attr_wr_label_q)),
        .wr_data_i(attr_wr_data),
        .wr_mask_i(attr_wr_mask)
    );
  end

  // Stage 3: execute in order
  logic                      s3_live;
  attr_t  [       Lanes-1:0] attr;
  logic   [       Lanes-1:0] lane_ok;
  logic   [       Lanes-1:0] walked;
  logic                      same_root;
  logic                      a_wins;
  logic                      win_lane;
  logic                      lose_lane;
  attr_t                     merged;
  attr_t                     updated;
  attr_t                     find_attr;
  logic                      done;
  logic                      joined;
  logic                      compress;
  logic                      compress_lane;
  logic                      par_op_en;
  logic                      held_take;
  logic                      held_write;
  logic                      held_valid_q;
  entry_t                    held_label;
  entry_t                    held_value;
  entry_t                    held_label_q;
  entry_t                    held_value_q;
  logic   [ClusterSizeW-1:0] active_q;
  logic   [ClusterSizeW-1:0] active_next;

  always_comb begin
    s3_live = s3_valid_q && !s3_ghost_q;
    for (int lane = 0; lane < Lanes; lane++) begin
      // The write executed in the cycle after the read
      attr[lane] = s3_attr_q[lane];
      if (attr_wr_live_q && attr_wr_label_q == s3_parent_q[lane]) attr[lane] = attr_wr_value_q;
      lane_ok[lane] = !s3_op_q.lane[lane].valid || s3_ok_q[lane];
      walked[lane] = s3_op_q.lane[lane].valid && s3_op_q.lane[lane].label != s3_op_q.lane[lane].orig;
    end

    // Union by size, the smaller root label on a tie
    same_root = s3_parent_q[LaneA] == s3_parent_q[LaneB];
    a_wins = attr[LaneA].size > attr[LaneB].size ||
        (attr[LaneA].size == attr[LaneB].size && s3_parent_q[LaneA] < s3_parent_q[LaneB]);
    win_lane = !a_wins;
    lose_lane = a_wins;
    winner = s3_parent_q[win_lane];
    loser = s3_parent_q[lose_lane];
    merged = '{
        size: attr[LaneA].size + attr[LaneB].size,
        parity: attr[LaneA].parity ^ attr[LaneB].parity,
        boundary: attr[LaneA].boundary | attr[LaneB].boundary,
        commit: attr[LaneA].commit | attr[LaneB].commit
    };

    // Updates name lane b, and a find beside one sees it
    updated = attr[LaneB];
    updated.size = attr[LaneB].size + ClusterSizeW'(s3_op_q.info.request.change.add_size);
    updated.parity = attr[LaneB].parity ^ s3_op_q.info.request.change.flip_parity;
    updated.boundary = attr[LaneB].boundary | s3_op_q.info.request.change.set_boundary;
    updated.commit = attr[LaneB].commit | s3_op_q.info.request.change.set_commit;
    find_attr = attr[LaneA];
    if (s3_op_q.kind == OpFindUpdate && same_root) find_attr = updated;

    go_round = s3_live && s3_op_q.kind != OpAlloc && !(&lane_ok);
    done = s3_live && !go_round;
    joined = s3_op_q.kind == OpMerge && !same_root;
    union_now = done && joined;

    // A lane that went round points its original label at the root. A union
    // writes the loser's parent instead, so its chains wait for a later
    // operation.
    compress_lane = !walked[LaneA];
    compress = s3_op_q.kind != OpAlloc && !joined && (|walked);

    par_wr = '{
        en: 1'b0,
        label: s3_op_q.lane[compress_lane].orig,
        value: s3_parent_q[compress_lane]
    };
    attr_wr = '{en: 1'b0, label: s3_parent_q[LaneB], value: updated};
    if (s3_op_q.kind == OpAlloc) begin
      par_wr.label  = s3_op_q.lane[LaneA].label;
      par_wr.value  = s3_op_q.lane[LaneA].label;
      attr_wr.label = s3_op_q.lane[LaneA].label;
      attr_wr.value = s3_op_q.info.attr;
    end else if (joined) begin
      par_wr.label  = loser;
      par_wr.value  = winner;
      attr_wr.label = winner;
      attr_wr.value = merged;
    end

    if (done) begin
      unique case (s3_op_q.kind)
        OpAlloc: begin
          par_wr.en  = !s3_op_q.full;
          attr_wr.en = !s3_op_q.full;
        end
        OpMerge: begin
          par_wr.en  = joined || compress;
          attr_wr.en = joined;
        end
        OpUpdate, OpFindUpdate: begin
          par_wr.en  = compress;
          attr_wr.en = 1'b1;
        end
        default: par_wr.en = compress;
      endcase
    end
    par_op_en  = par_wr.en;

    // A compression that finds the parent port taken, by the loser of a
    // union or by lane a, waits for a cycle in which it is free
    held_take  = done && s3_op_q.kind != OpAlloc && (joined ? |walked : &walked);
    held_label = joined ? s3_op_q.lane[compress_lane].orig : s3_op_q.lane[LaneB].orig;
    held_value = joined ? winner : s3_parent_q[LaneB];
    held_write = !par_op_en && held_valid_q;
    if (held_write) par_wr = '{en: 1'b1, label: held_label_q, value: held_value_q};
  end

  // Held compression. Its root may lose a union while it waits, which is
  // harmless, because any ancestor is a valid parent.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_valid_q <= 1'b0;
    end else if (clear_i) begin
      held_valid_q <= 1'b0;
    end else begin
      held_valid_q <= held_take || (held_valid_q && !held_write);
    end
  end

  always_ff @(posedge clk_i) begin
    if (held_take) begin
      held_label_q <= held_label;
      held_value_q <= held_value;
    end
  end

  // Round trip: walk on from the parents read. A lane whose parent read met
  // a write carries its own label as the parent, so it reads again.
  always_comb begin
    round_op = s3_op_q;
    for (int lane = 0; lane < Lanes; lane++) begin
      if (s3_op_q.lane[lane].valid) round_op.lane[lane].label = s3_parent_q[lane];
    end
    flush = go_round;
  end

  // Go-round forecast for the operation in stage 2
  logic round_next;

  assign round_next = s2_valid_q && !s2_ghost_q && s2_op_q.kind != OpAlloc && !(&ok_next);

  // Pipeline registers. An operation that goes round issues again in the same
  // cycle, and the two behind it turn into ghosts, which issue again
  // unchanged from stage 3 right after it. The ready is low in the cycle of a
  // go-round, because it was foreseen a cycle earlier from stage 2, with the
  // union of that cycle. The forecast may be high for an operation that then
  // turns into a ghost, which only costs that cycle.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid_q      <= 1'b0;
      s2_valid_q      <= 1'b0;
      s2_ghost_q      <= 1'b0;
      s3_valid_q      <= 1'b0;
      s3_ghost_q      <= 1'b0;
      round_next_q    <= 1'b0;
      par_wr_live_q   <= 1'b0;
      par_old_live_q  <= 1'b0;
      attr_wr_live_q  <= 1'b0;
      attr_old_live_q <= 1'b0;
    end else begin
      s1_valid_q      <= s0_valid;
      s2_valid_q      <= s1_valid_q;
      s2_ghost_q      <= s1_valid_q && flush;
      s3_valid_q      <= s2_valid_q;
      s3_ghost_q      <= s2_valid_q && (s2_ghost_q || flush);
      round_next_q    <= round_next;
      par_wr_live_q   <= par_wr.en;
      par_old_live_q  <= par_wr_live_q;
      attr_wr_live_q  <= attr_wr.en;
      attr_old_live_q <= attr_wr_live_q;
    end
  end

  always_ff @(posedge clk_i) begin
    s1_op_q <= s0_op;
    s2_op_q <= s1_op_q;
    for (int lane = 0; lane < Lanes; lane++) begin
      s2_parent_q[lane] <= s1_dirty[lane] ? s1_op_q.lane[lane].label : s1_parent[lane];
    end
    s2_dirty_q       <= s1_dirty;
    s3_op_q          <= s2_op_q;
    s3_parent_q      <= s3_parent_next;
    s3_ok_q          <= ok_next;
    s3_attr_q        <= s2_attr;
    par_wr_label_q   <= par_wr.label;
    par_wr_value_q   <= par_wr.value;
    par_old_label_q  <= par_wr_label_q;
    par_old_value_q  <= par_wr_value_q;
    attr_wr_label_q  <= attr_wr.label;
    attr_wr_value_q  <= attr_wr.value;
    attr_old_label_q <= attr_wr_label_q;
    attr_old_value_q <= attr_wr_value_q;
    for (int slot = 0; slot < Slots; slot++) begin
      par_wr_slot_q[slot]  <= slot_of(par_wr.label) == slot_t'(slot);
      attr_wr_slot_q[slot] <= slot_of(attr_wr.label) == slot_t'(slot);
    end
  end

  // Counters. Every attribute write of an operation replaces the roots it
  // read: none for an allocation, lane b for an update, both lanes for a merge.

  always_comb begin
    active_next = active_q;
    if (attr_wr.en) begin
      active_next = active_q + ClusterSizeW'(active(attr_wr.value)) -
          ClusterSizeW'(s3_op_q.kind == OpMerge && active(attr[LaneA])) -
          ClusterSizeW'(s3_op_q.kind != OpAlloc && active(attr[LaneB]));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= '0;
    end else if (clear_i) begin
      active_q <= '0;
    end else begin
      active_q <= active_next;
    end
  end

  assign active_count_o = active_q;

  // Responses share one set of registers. A merge answers in lane a with
  // the survivor and in lane b with the absorbed root.
  logic                         alloc_rsp_valid_q;
  logic   [Lanes-1:0]           find_rsp_valid_q;
  logic                         peel_rsp_valid_q;
  logic                         full_q;
  entry_t [Lanes-1:0]           rsp_label_q;
  entry_t [Lanes-1:0]           rsp_root_q;
  attr_t  [Lanes-1:0]           rsp_attr_q;
  logic   [Lanes-1:0][TagW-1:0] rsp_tag_q;
  logic   [Lanes-1:0]           find_lanes;

  always_comb begin
    find_lanes[0] = s3_op_q.lane[LaneA].valid;
    find_lanes[1] = s3_op_q.kind == OpFind && s3_op_q.lane[LaneB].valid;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      alloc_rsp_valid_q <= 1'b0;
      find_rsp_valid_q  <= '0;
      merge_rsp_valid_q <= 1'b0;
      peel_rsp_valid_q  <= 1'b0;
    end else begin
      alloc_rsp_valid_q <= done && s3_op_q.kind == OpAlloc;
      find_rsp_valid_q <= {2{done && (s3_op_q.kind == OpFind || s3_op_q.kind == OpFindUpdate)}} &
          find_lanes;
      merge_rsp_valid_q <= done && s3_op_q.kind == OpMerge;
      peel_rsp_valid_q <= done && s3_op_q.kind == OpPeel;
    end
  end

  // Answer fields load in every cycle, so they hold only beside their valid
  always_ff @(posedge clk_i) begin
    full_q <= s3_op_q.full;
    joined_q <= joined;
    rsp_tag_q[LaneA] <= s3_op_q.info.request.tag_a;
    rsp_tag_q[LaneB] <= s3_op_q.info.request.tag_b;
    for (int lane = 0; lane < Lanes; lane++) begin
      rsp_label_q[lane] <= s3_op_q.lane[lane].orig;
    end
    rsp_root_q <= s3_parent_q;
    rsp_attr_q[LaneA] <= find_attr;
    rsp_attr_q[LaneB] <= attr[LaneB];
    if (s3_op_q.kind == OpMerge) begin
      rsp_root_q[LaneA] <= joined ? winner : s3_parent_q[LaneA];
      rsp_root_q[LaneB] <= joined ? loser : s3_parent_q[LaneA];
      rsp_attr_q[LaneA] <= joined ? merged : attr[LaneA];
    end
  end

  always_comb begin
    alloc_rsp_o = '{label: label_t'(rsp_label_q[LaneA]), full: full_q};
    for (int lane = 0; lane < Lanes; lane++) begin
      find_rsp_o[lane] = '{
          label: label_t'(rsp_label_q[lane]),
          root: label_t'(rsp_root_q[lane]),
          attr: rsp_attr_q[lane],
          tag: rsp_tag_q[lane]
      };
    end
    peel_find_rsp_o = find_rsp_o[LaneA];
    merge_rsp_o = '{
        root: label_t'(rsp_root_q[LaneA]),
        absorbed: label_t'(rsp_root_q[LaneB]),
        joined: joined_q,
        attr: rsp_attr_q[LaneA]
    };
  end

  assign alloc_rsp_valid_o     = alloc_rsp_valid_q;
  assign find_rsp_valid_o      = find_rsp_valid_q;
  assign merge_rsp_valid_o     = merge_rsp_valid_q;
  assign peel_find_rsp_valid_o = peel_rsp_valid_q;

`ifndef SYNTHESIS
  // Invariants, one expression each. The proof reads the table with SYNTHESIS
  // defined, so these run in simulation only.
  logic [ClusterSizeW:0] size_sum;
  assign size_sum = {1'b0, attr[LaneA].size} + {1'b0, attr[LaneB].size};

  always_comb begin
    if (rst_ni) begin
      assert (!(done && joined) || {1'b0, merged.size} == size_sum);
      assert (!(done && joined) || merged.parity == (attr[LaneA].parity ^ attr[LaneB].parity));
      assert (!(done && joined) || (s3_ok_q[LaneA] && s3_ok_q[LaneB]));
      assert (!(done && joined) || winner != loser);
      assert (!(done && s3_op_q.kind == OpMerge && !joined) || winner == s3_parent_q[LaneA] &&
              loser == s3_parent_q[LaneA]);
      assert (!(done && compress) || s3_parent_q[compress_lane] !=
              s3_op_q.lane[compress_lane].orig);
      assert (!held_take || held_value != held_label);
      assert (!(done && s3_op_q.kind == OpUpdate) || {1'b0, updated.size} ==
          {1'b0, attr[LaneB].size} + (ClusterSizeW + 1)'(s3_op_q.info.request.change.add_size));
    end
  end

  // Handshakes and pipeline
  a_one_request :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(
      {
        alloc_valid_i,
        merge_valid_i,
        update_valid_i && !(find_valid_i == 2'b01),
        |find_valid_i,
        peel_find_valid_i
      }
  ));
  a_ready_flops :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      alloc_ready_o == merge_ready_o && merge_ready_o == update_ready_o &&
      update_ready_o == peel_find_ready_o && find_ready_o == {2{peel_find_ready_o}});
  a_root_merge_no_round :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      s3_live && s3_op_q.kind == OpMerge && &s3_ok_q |-> !go_round);
  a_no_write_on_flush :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      go_round |-> !par_op_en && !attr_wr.en && !union_now);
  a_ghost_quiet :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      s3_valid_q && s3_ghost_q |-> !par_op_en && !attr_wr.en && !done);

  a_alloc_never_rounds :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      s3_live && s3_op_q.kind == OpAlloc |-> !go_round);
  a_label_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) next_label_q <= Capacity);
  a_clear_quiet :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      clear_i |-> !s1_valid_q && !s2_valid_q && !s3_valid_q && !in_valid);
  a_round_foreseen :
  assert property (@(posedge clk_i) disable iff (!rst_ni) go_round |-> round_next_q);

  // Labels are carried at the build's label width
  initial begin
    assert (Cfg.cluster_cap < (1 << LabelW))
    else $fatal(1, "bsq_uf_table: capacity does not fit the label width");
  end

  function automatic logic fits(label_t label);
    return label_t'(entry_t'(label)) == label;
  endfunction

  logic request_fits;

  always_comb begin
    request_fits = !merge_valid_i || fits(merge_i.label_a) && fits(merge_i.label_b);
    if (find_valid_i[0] && !fits(find_i[0].label)) request_fits = 1'b0;
    if (find_valid_i[1] && !fits(find_i[1].label)) request_fits = 1'b0;
    if (update_valid_i && !fits(update_i.label)) request_fits = 1'b0;
    if (peel_find_valid_i && !fits(peel_find_i.label)) request_fits = 1'b0;
  end

  a_request_label_width :
  assert property (@(posedge clk_i) disable iff (!rst_ni) request_fits);
`endif

endmodule
