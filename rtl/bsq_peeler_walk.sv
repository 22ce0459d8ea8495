// Breadth-first searches of several clusters at once through the plane's
// neighbourhood port, one request a cycle. Each cluster holds a slot of a
// small root table from its hand-over by the label walk until its last list
// entry is judged. The starts and the list entries of every slot share the
// port and one search list, so a batch of clusters fills a list bank while
// the reverse pass peels the batch before it from the other. An answer is
// judged in the cycle it arrives and its visit marks go out in that cycle.
// An entry that needs a lookup, or finds the appender busy, is sent back and
// requested again with every younger request. An even cluster of two
// vertices ends at its start's answer, which emits its one edge. A cluster
// larger than the list is searched alone and keeps its tree in the plane, so
// the list holds only its wavefront, and a second search of that tree emits
// its edges.
module bsq_peeler_walk
  import bsq_pkg::*;
#(
    parameter cfg_t Cfg = CfgDefault,
    parameter type nbr_rsp_t = vp_nbr_rsp_t,
    parameter type wr_req_t = vp_wr_t,
    parameter type find_rsp_t = uf_find_rsp_t,
    parameter type query_t = ers_query_t,
    parameter type answer_t = ers_answer_t,
    parameter logic [3:0] FindTag = 4'h1,
    parameter int unsigned RootSlots = 2,
    // A cluster of at most this many vertices is small. A small one reserves
    // that many entries of its batch, a larger one runs alone in its batch.
    parameter int unsigned SmallSize = 16,
    // Without the predecoder a batch of this many entries is closed early
    parameter int unsigned CutEntries = 32,
    localparam int unsigned RootW = $clog2(RootSlots),
    localparam int unsigned IndexW = $clog2(int'(Cfg.bfs_depth)),
    localparam int unsigned CountW = IndexW + 1,
    localparam int unsigned ListAddrW = $clog2(list_bank_depth(Cfg)),
    localparam int unsigned UnitW = $clog2(int'(Cfg.bfs_depth) / 2 / SmallSize + 1)
) (
    input  logic                                     clk_i,
    input  logic                                     rst_ni,
    input  logic                                     clear_i,
    input  logic                                     stop_i,
    input  logic                                     yield_i,
    input  logic                                     abandoned_i,
    // Window
    input  logic                                     basis_i,
    input  logic      [  WeightW-1:0]                weight_space_i,
    input  logic      [  WeightW-1:0]                weight_time_i,
    input  logic      [   RoundW-1:0]                first_round_i,
    // Clusters from the label walk
    input  logic                                     insert_valid_i,
    output logic                                     insert_ready_o,
    input  logic                                     insert_go_i,
    // Roots fit the build's label width
    /* verilator lint_off UNUSEDSIGNAL */
    input  label_t                                   insert_root_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                                     insert_odd_i,
    input  logic                                     insert_big_i,
    input  logic                                     insert_huge_i,
    input  logic                                     insert_duo_i,
    input  logic      [    UnitW-1:0]                insert_units_i,
    input  vtx_t                                     insert_vtx_i,
    output logic                                     query_hit_o,
    output logic                                     slot_free_o,
    input  logic                                     last_i,
    // Plane
    output logic                                     nbr_valid_o,
    output vtx_t                                     nbr_vtx_o,
    output logic      [   VpTagW-1:0]                nbr_tag_o,
    input  logic                                     nbr_valid_i,
    input  nbr_rsp_t                                 nbr_rsp_i,
    output logic                                     wr_valid_o,
    output wr_req_t                                  wr_o,
    // Search list
    output logic      [ListBanks-1:0]                list_rd_en_o,
    output logic      [ListAddrW-1:0]                list_rd_addr_o,
    input  logic      [ListBanks-1:0][ListWordW-1:0] list_rd_data_i,
    output logic      [ListBanks-1:0]                list_wr_en_o,
    output logic      [ListAddrW-1:0]                list_wr_addr_o,
    output logic      [ListWordW-1:0]                list_wr_data_o,
    output logic      [          1:0]                list_wr_half_o,
    output logic                                     list_wr_mark_o,
    input  logic      [ListBanks-1:0]                bank_held_i,
    // Lookups
    output logic                                     ers_q_valid_o,
    output query_t                                   ers_q_o,
    input  answer_t                                  ers_a_i,
    output logic                                     find_valid_o,
    input  logic                                     find_ready_i,
    output label_t                                   find_label_o,
    input  logic                                     find_rsp_valid_i,
    input  find_rsp_t                                find_rsp_i,
    // Boundary edge of an odd cluster, or the edge of an even cluster of two
    output logic                                     side_valid_o,
    output vtx_t                                     side_vtx_o,
    output logic      [          2:0]                side_slot_o,
    output logic                                     side_bound_o,
    input  logic                                     side_take_i,
    // Edge of a cluster searched in the plane, and the search list passed
    input  logic                                     edge_room_i,
    input  logic                                     tree_edge_take_i,
    output logic                                     tree_edge_valid_o,
    output vtx_t                                     tree_edge_vtx_o,
    output logic      [          2:0]                tree_edge_slot_o,
    output logic                                     overflow_o,
    output logic                                     tree_search_o,
    // Finished batch, handed to the reverse pass
    output logic                                     done_o,
    input  logic                                     done_take_i,
    output logic      [   CountW-1:0]                count_o,
    output logic                                     bank_o,
    output logic                                     busy_o,
    output logic                                     quiet_o
);

  localparam int unsigned LabelW = int'(Cfg.label_w);
  localparam int unsigned EntryW = ListWordW / 2;
  localparam int unsigned BankEntries = int'(Cfg.bfs_depth) / 2;
  localparam logic [8:0] ParentRoot = '1;
  localparam int unsigned PosW = ClusterSizeW;
  // A search's tag is its slot and epoch with the top bit clear. A pair read
  // has the top bit set and bit 0 clear, so a path walk takes all ones.
  localparam logic [VpTagW-1:0] ClimbTag = '1;

  // A vertex of a tree in the plane holds the tree mark, and once expanded,
  // the slot to its parent plus one in its erased and g fields (seven at the
  // start) and its edge bit in its defect field. Code 0 never occurs, so a
  // vertex no search reached never reads as a child.
  localparam label_t TreeMark = label_mark(Cfg, MarkUntouched);
  localparam logic [2:0] CodeStart = 3'd7;
  localparam int unsigned SideDepth = 2;

  typedef struct packed {
    vtx_t       vtx;
    logic [2:0] slot;
    logic       bound;
  } side_t;

  // Search list entry. A child of a start vertex has the parent ParentRoot,
  // because the start itself is never written. The reverse pass writes the
  // parity bit, and the mark bit flips the boundary vertex of an odd cluster.
  typedef struct packed {
    logic [EntryW-30-RootW:0] spare;
    logic [RootW-1:0]         cluster;
    logic                     mark;
    logic                     parity;
    logic                     defect;
    logic [2:0]               dir;
    logic [8:0]               parent;
    vtx_t                     vtx;
  } entry_t;

  // Vertex through slot s
  // Slot that leads back from the vertex reached through slot s
  function automatic logic [2:0] back_slot(logic [2:0] s);
    return (s < 3'd4) ? 3'd3 - s : 3'(4'd9 - 4'(s));
  endfunction

  // Root table. The data field holds the start vertex until the start is
  // judged, and then the count of the cluster's entries not yet judged.
  logic [RootSlots-1:0] slot_valid_q;
  logic [RootSlots-1:0] slot_started_q;
  logic [RootSlots-1:0] slot_asked_q;
  logic [RootSlots-1:0] slot_odd_q;
  logic [RootSlots-1:0] slot_duo_q;
  logic [RootSlots-1:0] slot_bound_q;
  logic [RootSlots-1:0][LabelW-1:0] slot_root_q;
  logic [RootSlots-1:0][$bits(vtx_t)-1:0] slot_data_q;
  logic [RootW-1:0] free_slot;
  logic any_free;
  logic [RootW:0] in_use;
  logic fits_small;
  logic batch_empty;
  logic insert;
  logic need_close;
  logic cut;
  logic big_q;

  // List positions of the batch: next read, next judged, written
  logic bank_q;
  logic [PosW-1:0] head_q;
  logic [PosW-1:0] judge_q;
  logic [PosW-1:0] written_q;

  // Cluster searched in the plane: the search, then the emit pass over its
  // tree
  logic tree_q;
  logic tree_emit_q;
  logic tree_started_q;
  logic [RootW-1:0] tree_slot_q;
  vtx_t tree_start_q;
  logic tree_searched;
  logic tree_finished;
  logic overflow_q;
  logic overflow_now;
  logic [PosW-1:0] app_judged_q;
  logic pause;

  // Requests
  logic epoch_q;
  logic read_valid_q;
  logic read_bank_q;
  logic read_half_q;
  logic req_valid_q;
  vtx_t req_vtx_q;
  logic [RootW-1:0] req_slot_q;
  logic [2:0] req_dir_q;
  logic [VpNbrLatency-1:0][2:0] dir_line_q;
  logic issue_start;
  logic issue_read;
  logic issue_bypass;
  logic issue_direct;
  logic [RootW-1:0] start_pick;
  logic start_ready;
  logic read_bank;
  logic mark_clash;
  // Only the vertex and the cluster of an entry are requested
  /* verilator lint_off UNUSEDSIGNAL */
  entry_t read_entry;
  /* verilator lint_on UNUSEDSIGNAL */

  // Send-back and replay of the entry sent back
  logic replay_q;
  logic replay_start_q;
  logic [RootW-1:0] replay_slot_q;

  // Judge
  vp_field_t center;
  logic [RootW-1:0] cluster;
  logic arrive;
  logic first;
  logic lookup_busy;
  logic lookup_valid;
  logic [3:0] ers_known;
  logic [3:0] ers_hit;
  logic [5:0] member_known;
  logic [5:0] member_hit;
  logic [WeightW-1:0] weight_max;
  logic [WeightW-1:0] preload;
  logic [5:0] vertex;
  logic [5:0] bound;
  logic [5:0] live;
  logic [5:0] complete;
  logic [5:0] need_ers;
  logic [5:0] need_member;
  logic [5:0] take;
  logic [5:0] child;
  logic [2:0] answer_dir;
  logic [2:0] code;
  logic pend;
  logic emit;
  logic climb_start;
  logic climb_busy;
  logic climb_quiet;
  logic climb_nbr_valid;
  vtx_t climb_nbr_vtx;
  logic [VpTagW-1:0] climb_nbr_tag;
  logic climb_wr_valid;
  wr_req_t climb_wr;
  logic search_wr_valid;
  wr_req_t search_wr;
  logic tree_edge_q;
  vtx_t tree_edge_vtx_q;
  logic [2:0] tree_edge_slot_q;
  logic bound_wanted;
  logic bound_hit;
  logic bound_busy;
  logic [2:0] bound_slot;
  logic duo;
  logic duo_busy;
  logic [2:0] take_slot;
  logic [2:0] member_slot;
  logic skip;
  logic need;
  logic admit;
  logic accept;
  logic squash;

  // Count update a cycle after the judge
  logic count_valid_q;
  logic count_first_q;
  logic [RootW-1:0] count_slot_q;
  logic [5:0] count_take_q;
  logic [2:0] count_children;
  logic [CountW-1:0] count_next;

  // Appender
  logic app_valid_q;
  vtx_t app_vtx_q;
  logic [8:0] app_parent_q;
  logic [RootW-1:0] app_slot_q;
  logic [5:0] app_take_q;
  logic [5:0] app_defect_q;
  logic app_two;
  logic app_three;
  logic [1:0] app_room;
  logic [1:0] app_count;
  logic app_bank;
  logic app_try;
  logic app_write;
  logic app_last;
  logic app_free;
  logic children;
  logic app_from_judge;
  logic app_from_pend;
  logic pend_valid;
  vtx_t pend_vtx;
  logic [8:0] pend_parent;
  logic [PosW-1:0] pend_judged;
  logic [RootW-1:0] pend_slot;
  logic [5:0] pend_take;
  logic [5:0] pend_defect;
  logic [2:0] slot_first;
  logic [2:0] slot_second;
  logic [5:0] take_rest;
  entry_t entry_low;
  entry_t entry_high;

  // Boundary and two-vertex edges waiting for the edge queue, and the list
  // mark of a boundary vertex
  side_t [SideDepth-1:0] side_q;
  logic side_head_q;
  logic [1:0] side_count_q;
  logic side_push;
  logic side_full;
  side_t side_in;
  logic bound_mark_q;
  logic [PosW-1:0] bound_index;

  // Root table
  always_comb begin
    free_slot = '0;
    any_free = 1'b0;
    in_use = '0;
    for (int s = RootSlots - 1; s >= 0; s--) begin
      if (!slot_valid_q[s]) begin
        free_slot = RootW'(s);
        any_free  = 1'b1;
      end
    end
    for (int s = 0; s < RootSlots; s++) in_use = in_use + (RootW + 1)'(slot_valid_q[s]);
  end

  always_comb begin
    query_hit_o = 1'b0;
    for (int s = 0; s < RootSlots; s++) begin
      if (slot_valid_q[s] && slot_root_q[s] == insert_root_i[LabelW-1:0]) query_hit_o = 1'b1;
    end
  end

  // A batch takes small clusters while their reservations fit one bank, and
  // a large cluster only when it is empty. A cluster that does not fit
  // closes the batch.
  assign batch_empty = written_q == '0 && slot_valid_q == '0 && !app_valid_q;
  if (Cfg.predecode) begin : g_fixed_reserve
    assign cut = 1'b0;
    assign fits_small = 32'(written_q) + SmallSize * (32'(in_use) + 1) <= BankEntries;
    logic unused_units;
    assign unused_units = ^insert_units_i;
  end else begin : g_sized_reserve
    // Each cluster in flight keeps the entries it may still write, its size
    // rounded up to 16 entries less what it has written, and gives the rest back
    // when it finishes. The claim is the written entries plus all of these.
    logic [RootSlots-1:0][IndexW-1:0] slot_left_q;
    logic [IndexW:0] claim_q;
    logic [IndexW:0] own_entries;
    logic [IndexW:0] release_first;
    logic [IndexW:0] release_last;
    logic free_first;
    logic free_last;

    // A batch of CutEntries or more is closed while the reverse pass is
    // idle, so its reverse pass overlaps the next batch's search and the
    // window's last batch stays short. It takes no cluster until handed over.
    assign cut = !big_q && !tree_q && bank_held_i == '0 && 32'(written_q) >= CutEntries;
    assign own_entries = (IndexW + 1)'(insert_units_i) << $clog2(SmallSize);
    assign fits_small = 32'(claim_q) + 32'(own_entries) <= BankEntries;
    assign free_first = skip || (accept && duo);
    assign free_last = count_valid_q && count_next == '0;
    assign release_first = free_first ? (IndexW + 1)'(slot_left_q[cluster]) : '0;
    assign release_last = free_last ? (IndexW + 1)'(slot_left_q[count_slot_q]) : '0;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) claim_q <= '0;
      else if (clear_i || done_take_i || tree_q || big_q) claim_q <= '0;
      else
        claim_q <= claim_q + ((insert && !insert_big_i) ? own_entries : '0) - release_first -
            release_last;
    end

    always_ff @(posedge clk_i) begin
      if (app_write) slot_left_q[app_slot_q] <= slot_left_q[app_slot_q] - IndexW'(app_count);
      if (insert) slot_left_q[free_slot] <= insert_big_i ? '0 : IndexW'(own_entries);
    end
  end

  // A cluster larger than the list also waits for the reverse pass, because
  // its wavefront may take both banks. It waits for an empty side queue as
  // well, because the queue does not drain during the first tree search and
  // the tree's boundary edge needs an entry.
  assign insert_ready_o = any_free && !big_q && !stop_i && !cut &&
      (insert_huge_i ? batch_empty && bank_held_i == '0 && side_count_q == '0 :
       insert_big_i ? batch_empty : fits_small);
  assign insert = insert_valid_i && insert_ready_o && insert_go_i;
  assign slot_free_o = any_free && !big_q;
  assign need_close = insert_valid_i && any_free && !(insert_big_i ? batch_empty : fits_small);

  // Requests: list entries in order first, starts in the free cycles. A
  // word the appender or the boundary mark may write in this cycle is not
  // read. After a send-back the entry sent back goes first, so the lookup
  // answers kept for it meet it.
  always_comb begin
    start_pick  = '0;
    start_ready = 1'b0;
    for (int s = RootSlots - 1; s >= 0; s--) begin
      if (slot_valid_q[s] && !slot_started_q[s] && !slot_asked_q[s]) begin
        start_pick  = RootW'(s);
        start_ready = 1'b1;
      end
    end
    if (replay_q && replay_start_q) begin
      start_pick  = replay_slot_q;
      start_ready = !slot_asked_q[replay_slot_q];
    end
  end

  // The mark goes out in the cycle after its entry was judged, when the
  // judge has moved on by exactly that entry
  assign bound_index = judge_q - 1'b1;
  assign mark_clash = bound_mark_q && head_q[CountW-1:1] == bound_index[CountW-1:1];
  assign pause = yield_i || climb_busy;
  assign issue_read = !stop_i && !pause && !lookup_busy && !(replay_q && replay_start_q) &&
      head_q < written_q && !mark_clash &&
      !(app_valid_q && head_q[CountW-1:1] == written_q[CountW-1:1]);

  // An entry the appender writes in this cycle is requested from the
  // appender, a cycle and a list read earlier
  assign issue_bypass = !stop_i && !pause && !lookup_busy && !(replay_q && replay_start_q) && app_write &&
      !read_valid_q && (head_q == written_q || (head_q == written_q + 1'b1 && app_count == 2'd2));
  // Without the predecoder the first child of an answer is requested in the
  // next cycle, straight from the judge, when every entry before it has
  // gone. This takes a cycle off each breadth-first level. The appender must
  // be free to write the child in the next cycle, or in the one after a
  // boundary mark, so the entry is in the list before its answer is judged.
  // A path walk that starts takes the port first.
  if (Cfg.predecode) begin : g_no_direct
    assign issue_direct = 1'b0;
  end else begin : g_direct
    assign issue_direct = admit && take != '0 && !duo && !(tree_q && !tree_emit_q && pend && !first) &&
        !stop_i && !pause &&
        !lookup_busy && !replay_q && !app_valid_q && !read_valid_q && head_q == written_q &&
        !bank_held_i[app_bank];
  end
  assign issue_start = !stop_i && !pause && !lookup_busy && !(replay_q && !replay_start_q) &&
      start_ready && !read_valid_q && !issue_bypass && !issue_direct;
  assign read_bank = bank_q ^ head_q[IndexW-1];

  always_comb begin
    list_rd_en_o = '0;
    list_rd_en_o[read_bank] = issue_read;
  end
  assign list_rd_addr_o = ListAddrW'(head_q[IndexW-2:1]);

  assign read_entry = entry_t'(read_half_q ? list_rd_data_i[read_bank_q][ListWordW-1:EntryW] :
                                             list_rd_data_i[read_bank_q][EntryW-1:0]);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_valid_q <= 1'b0;
      req_valid_q  <= 1'b0;
    end else if (clear_i || squash) begin
      read_valid_q <= 1'b0;
      req_valid_q  <= 1'b0;
    end else begin
      read_valid_q <= issue_read;
      req_valid_q  <= issue_start || issue_bypass || issue_direct || read_valid_q;
    end
  end

  // The request registers load every cycle and matter only while valid
  always_ff @(posedge clk_i) begin
    read_bank_q <= read_bank;
    read_half_q <= head_q[0];
    if (issue_start) begin
      req_vtx_q  <= vtx_t'(slot_data_q[start_pick]);
      req_slot_q <= start_pick;
      req_dir_q  <= '0;
    end else if (issue_direct) begin
      req_vtx_q  <= slot_vtx(nbr_rsp_i.vtx, take_slot, basis_i);
      req_slot_q <= cluster;
      req_dir_q  <= back_slot(take_slot);
    end else if (issue_bypass) begin
      req_vtx_q  <= (head_q == written_q) ? entry_low.vtx : entry_high.vtx;
      req_slot_q <= app_slot_q;
      req_dir_q  <= (head_q == written_q) ? entry_low.dir : entry_high.dir;
    end else begin
      req_vtx_q  <= read_entry.vtx;
      req_slot_q <= read_entry.cluster;
      req_dir_q  <= read_entry.dir;
    end
    dir_line_q <= {dir_line_q[VpNbrLatency-2:0], req_dir_q};
  end

  // The path walk takes the port in the cycles the search leaves free, and
  // the search pauses while a walk runs
  assign nbr_valid_o = req_valid_q || climb_nbr_valid;
  assign nbr_vtx_o = req_valid_q ? req_vtx_q : climb_nbr_vtx;
  assign nbr_tag_o = req_valid_q ? VpTagW'({req_slot_q, epoch_q}) : climb_nbr_tag;

  // Judge the answer. A complete edge to a live label is followed when both
  // ends are in the cluster. That holds for every complete edge except one
  // that growth never acted on: a vertex of a pair, whose g was set at load,
  // next to a vertex of g 0 in another cluster. Such an edge is complete
  // with a weight no larger than a pair's load g, and it is checked with a
  // find.
  assign center = nbr_rsp_i.center;
  assign cluster = nbr_rsp_i.tag[RootW:1];
  assign arrive = nbr_valid_i && !stop_i && !nbr_rsp_i.tag[VpTagW-1] && nbr_rsp_i.tag[0] == epoch_q;
  assign first = !slot_started_q[cluster];
  assign weight_max = (weight_space_i > weight_time_i) ? weight_space_i : weight_time_i;
  assign preload = WeightW'(({1'b0, weight_max} + 3'd1) >> 1);
  assign bound_wanted = slot_odd_q[cluster] && !slot_bound_q[cluster];

  // Without the predecoder an edge's completeness by g is looked up in a
  // table of every pair of g values, built from the window's weights, with
  // the row of the center's g picked once for all slots. The sum and
  // compare of the other build sit on the path from the answer to the
  // field write.
  localparam int unsigned GrowValues = 1 << GrowW;
  logic [GrowValues-1:0][GrowValues-1:0] reach_space;
  logic [GrowValues-1:0][GrowValues-1:0] reach_time;
  logic [GrowValues-1:0] reach_space_row;
  logic [GrowValues-1:0] reach_time_row;

  always_comb begin
    for (int c = 0; c < GrowValues; c++) begin
      for (int g = 0; g < GrowValues; g++) begin
        reach_space[c][g] = (GrowW + 1)'(c + g) >= (GrowW + 1)'(weight_space_i);
        reach_time[c][g]  = (GrowW + 1)'(c + g) >= (GrowW + 1)'(weight_time_i);
      end
    end
  end
  assign reach_space_row = reach_space[center.grow];
  assign reach_time_row  = reach_time[center.grow];

  // The left flag of a slot is not needed, the edge builder derives it
  /* verilator lint_off UNUSEDSIGNAL */
  always_comb begin
    for (int s = 0; s < 6; s++) begin
      vp_slot_t slot;
      logic [WeightW-1:0] weight;
      logic [GrowW:0] sum;
      logic plain;
      logic maybe;
      logic known;
      logic doubt;
      logic [GrowValues-1:0] row;
      slot = nbr_rsp_i.slot[s];
      weight = (s < 4) ? weight_space_i : weight_time_i;
      vertex[s] = slot.kind == SlotVertex;
      bound[s] = slot.kind == SlotBoundary;
      sum = (GrowW + 1)'(center.grow) + (vertex[s] ? (GrowW + 1)'(slot.field.grow) : '0);
      row = (s < 4) ? reach_space_row : reach_time_row;
      if (Cfg.predecode) plain = (vertex[s] || bound[s]) && sum >= (GrowW + 1)'(weight);
      else plain = (vertex[s] && row[slot.field.grow]) || (bound[s] && row[0]);
      maybe = s < 4 && (vertex[s] || bound[s]) && center.erased && (bound[s] || slot.field.erased) &&
          !plain;
      known = (s < 4) ? lookup_valid && ers_known[s%4] : 1'b0;
      complete[s] = plain || (maybe && known && ers_hit[s%4]);
      live[s] = vertex[s] && slot.field.label[LabelW-1:3] != '1;
      doubt = Cfg.predecode && plain && live[s] && weight <= preload &&
          ((center.grow == '0 && slot.field.defect && !slot.field.erased) ||
           (slot.field.grow == '0 && center.defect && !center.erased));
      // The emit pass follows the parent codes alone, because the g and
      // erased fields of an expanded vertex hold its code
      need_ers[s] = !tree_emit_q && maybe && !known && (live[s] || (bound[s] && bound_wanted));
      need_member[s] = !tree_emit_q && doubt && !(lookup_valid && member_known[s]);
      child[s] = vertex[s] && slot.field.label == TreeMark &&
          {slot.field.erased, slot.field.grow} == back_slot(3'(s)) + 3'd1;
      take[s] = tree_emit_q ? child[s] : live[s] && complete[s] && (!doubt || member_hit[s]);
    end

    bound_hit  = 1'b0;
    bound_slot = '0;
    for (int s = 5; s >= 0; s--) begin
      if (bound[s] && complete[s]) begin
        bound_hit  = 1'b1;
        bound_slot = 3'(s);
      end
    end
    member_slot = '0;
    for (int s = 5; s >= 0; s--) begin
      if (need_member[s]) member_slot = 3'(s);
    end
  end
  /* verilator lint_on UNUSEDSIGNAL */

  // A start vertex that already holds the visit mark lies in a cluster that
  // has finished its search, started from a smaller label, so its slot is
  // given back. A boundary edge found while the last one still waits for
  // the edge queue sends the entry back.
  assign skip = arrive && first && center.label[LabelW-1:3] == '1 && !tree_emit_q;
  assign need = need_ers != '0 || need_member != '0;
  assign side_full = side_count_q == 2'(SideDepth);
  assign bound_busy = bound_wanted && bound_hit && side_full;

  // The start of an even cluster of two vertices follows exactly one slot,
  // to its partner, which has no child. Its marks finish the search, and
  // the partner's edge is the cluster's only edge when both are defects.
  assign duo = first && slot_duo_q[cluster] && !tree_q;
  assign duo_busy = duo && side_full;
  always_comb begin
    take_slot = '0;
    for (int s = 5; s >= 0; s--) begin
      if (take[s]) take_slot = 3'(s);
    end
  end

  // In a tree search a vertex is pending when it is a defect or the
  // boundary vertex of an odd cluster, and below the start it needs a
  // path walk from its parent. Every answer that arrives while a walk runs
  // is sent back, which keeps the pending test off the accept path. An emit
  // pass answer with an edge waits until the last edge has gone.
  assign answer_dir = dir_line_q[VpNbrLatency-1];
  assign code = first ? CodeStart : answer_dir + 3'd1;
  assign pend = center.defect ^ (bound_wanted && bound_hit);
  assign emit = tree_emit_q && !first && center.defect;
  assign admit = arrive && !skip && !need && !bound_busy && !duo_busy &&
      !(tree_q && !tree_emit_q && climb_busy) && (!emit || (edge_room_i && !tree_edge_q));
  assign accept = admit && (take == '0 || duo || app_free);
  assign squash = arrive && !skip && !accept;
  assign climb_start = accept && tree_q && !tree_emit_q && pend && !first;

  // Visit marks: the children, and a start vertex itself. A tree search
  // also writes the parent code and edge bit of the vertex it expands.
  if (Cfg.predecode) begin : g_wr_accept
    assign search_wr_valid = accept && (tree_q ? !tree_emit_q : (take != '0 || first));
  end else begin : g_wr_admit
    // The same condition with the children's room folded in after the
    // admit, so the write enable does not wait behind the fanout of accept
    assign search_wr_valid = admit && ((take != '0) ? (duo || app_free) && !tree_emit_q :
                                                      (tree_q ? !tree_emit_q : first));
  end
  always_comb begin
    search_wr = '0;
    search_wr.vtx = nbr_rsp_i.vtx;
    search_wr.center_en.label = first;
    search_wr.slot_label_en = take;
    search_wr.value.label = tree_q ? TreeMark : label_mark(Cfg, MarkVisited);
    if (tree_q) begin
      search_wr.center_en.grow = 1'b1;
      search_wr.center_en.erased = 1'b1;
      search_wr.center_en.defect = 1'b1;
      search_wr.value.grow = code[GrowW-1:0];
      search_wr.value.erased = code[2];
      search_wr.value.defect = pend;
    end
  end

  // Path walks of the tree search
  bsq_peeler_climb #(
      .nbr_rsp_t(nbr_rsp_t),
      .wr_req_t (wr_req_t),
      .Tag      (ClimbTag)
  ) u_climb (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (clear_i),
      .stop_i     (stop_i),
      .basis_i    (basis_i),
      .start_i    (climb_start),
      .start_vtx_i(slot_vtx(nbr_rsp_i.vtx, answer_dir, basis_i)),
      .port_free_i(!req_valid_q),
      .nbr_valid_o(climb_nbr_valid),
      .nbr_vtx_o  (climb_nbr_vtx),
      .nbr_tag_o  (climb_nbr_tag),
      .nbr_valid_i(nbr_valid_i),
      .nbr_rsp_i  (nbr_rsp_i),
      .wr_valid_o (climb_wr_valid),
      .wr_o       (climb_wr),
      .busy_o     (climb_busy),
      .quiet_o    (climb_quiet)
  );

  // The search and the walk write in the cycles of their own answers. The
  // walk's answer selects, because it is known early.
  assign wr_valid_o = search_wr_valid || climb_wr_valid;
  assign wr_o = climb_wr_valid ? climb_wr : search_wr;

  // Edge to the parent of an expanded vertex whose edge bit is set,
  // registered, because the judge is too late for the edge queue
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) tree_edge_q <= 1'b0;
    else if (clear_i) tree_edge_q <= 1'b0;
    else if (accept && emit) tree_edge_q <= 1'b1;
    else if (tree_edge_take_i) tree_edge_q <= 1'b0;
  end

  always_ff @(posedge clk_i) begin
    if (accept && emit) begin
      tree_edge_vtx_q  <= nbr_rsp_i.vtx;
      tree_edge_slot_q <= {center.erased, center.grow} - 3'd1;
    end
  end

  assign tree_edge_valid_o = tree_edge_q;
  assign tree_edge_vtx_o   = tree_edge_vtx_q;
  assign tree_edge_slot_o  = tree_edge_slot_q;

  // Lookups
  bsq_peeler_lookup #(
      .find_rsp_t(find_rsp_t),
      .query_t   (query_t),
      .answer_t  (answer_t),
      .FindTag   (FindTag)
  ) u_lookup (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .clear_i         (clear_i),
      .basis_i         (basis_i),
      .first_round_i   (first_round_i),
      .cluster_label_i (label_t'(slot_root_q[replay_slot_q])),
      .start_i         (squash && need),
      .taken_i         (accept || skip),
      .vtx_i           (nbr_rsp_i.vtx),
      .ers_need_i      (need_ers[3:0]),
      .member_need_i   (need_member != '0),
      .member_slot_i   (member_slot),
      .member_label_i  (nbr_rsp_i.slot[member_slot].field.label),
      .busy_o          (lookup_busy),
      .valid_o         (lookup_valid),
      .ers_known_o     (ers_known),
      .ers_hit_o       (ers_hit),
      .member_known_o  (member_known),
      .member_hit_o    (member_hit),
      .ers_q_valid_o   (ers_q_valid_o),
      .ers_q_o         (ers_q_o),
      .ers_a_i         (ers_a_i),
      .find_valid_o    (find_valid_o),
      .find_ready_i    (find_ready_i),
      .find_label_o    (find_label_o),
      .find_rsp_valid_i(find_rsp_valid_i),
      .find_rsp_i      (find_rsp_i)
  );

  // Appender: the children in slot order, at most one list word a cycle
  always_comb begin
    slot_first = '0;
    for (int s = 5; s >= 0; s--) begin
      if (app_take_q[s]) slot_first = 3'(s);
    end
    take_rest = app_take_q;
    take_rest[slot_first] = 1'b0;
    slot_second = '0;
    for (int s = 5; s >= 0; s--) begin
      if (take_rest[s]) slot_second = 3'(s);
    end
  end

  // At least two and at least three children left. Without the predecoder
  // these are taken from every pair and triple of the mask, because the
  // chain through the first and second slot sits on the path from the mask
  // to the list write enables.
  if (Cfg.predecode) begin : g_count_chain
    logic [5:0] take_third;

    always_comb begin
      take_third = take_rest;
      take_third[slot_second] = 1'b0;
    end
    assign app_two   = take_rest != '0;
    assign app_three = take_third != '0;
  end else begin : g_count_flat
    always_comb begin
      app_two   = 1'b0;
      app_three = 1'b0;
      for (int i = 0; i < 6; i++) begin
        for (int j = i + 1; j < 6; j++) begin
          app_two = app_two || (app_take_q[i] && app_take_q[j]);
          for (int k = j + 1; k < 6; k++) begin
            app_three = app_three || (app_take_q[i] && app_take_q[j] && app_take_q[k]);
          end
        end
      end
    end
  end

  // The boundary mark takes the write port for one cycle, ahead of the
  // appender
  assign app_room  = written_q[0] ? 2'd1 : 2'd2;
  assign app_count = (app_room == 2'd2 && app_two) ? 2'd2 : 2'd1;
  assign app_bank  = bank_q ^ written_q[IndexW-1];
  assign app_try   = app_valid_q && !bank_held_i[app_bank] && !bound_mark_q;
  // The wavefront of a tree search wraps around the list. The children of
  // an entry may overwrite only entries judged up to and including it, so the
  // limit does not depend on how far the judge has moved on meanwhile.
  if (Cfg.predecode) begin : g_overflow_sum
    assign overflow_now = tree_q && app_try &&
        32'(written_q) + 32'(app_count) - 32'(app_judged_q) > int'(Cfg.bfs_depth);
  end else begin : g_overflow_pick
    // Both sums are formed from flops and the count only selects
    logic over_one;
    logic over_two;

    assign over_one = 32'(written_q) + 1 - 32'(app_judged_q) > int'(Cfg.bfs_depth);
    assign over_two = 32'(written_q) + 2 - 32'(app_judged_q) > int'(Cfg.bfs_depth);
    assign overflow_now = tree_q && app_try && ((app_count == 2'd2) ? over_two : over_one);
  end
  assign app_write = app_try && !overflow_now;
  assign app_last = app_write && !((app_room == 2'd2) ? app_three : app_two);
  // Without the predecoder the children of one more answer wait behind the
  // appender, so an answer with children that meets a busy appender is sent
  // back only when that place is taken too
  assign children = accept && take != '0 && !duo;
  assign app_from_judge = children && (!app_valid_q || (app_last && !pend_valid));
  assign app_from_pend = pend_valid && app_last;
  if (Cfg.predecode) begin : g_no_pend
    assign app_free = !app_valid_q || app_last;
    assign pend_valid = 1'b0;
    assign pend_vtx = '0;
    assign pend_parent = '0;
    assign pend_judged = '0;
    assign pend_slot = '0;
    assign pend_take = '0;
    assign pend_defect = '0;
  end else begin : g_pend
    logic valid_q;
    vtx_t vtx_q;
    logic [8:0] parent_q;
    logic [PosW-1:0] judged_q;
    logic [RootW-1:0] slot_q;
    logic [5:0] take_q;
    logic [5:0] defect_q;
    logic pend_load;

    assign app_free  = !app_valid_q || app_last || !valid_q;
    assign pend_load = children && !app_from_judge;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) valid_q <= 1'b0;
      else if (clear_i) valid_q <= 1'b0;
      else if (pend_load) valid_q <= 1'b1;
      else if (app_from_pend) valid_q <= 1'b0;
    end

    always_ff @(posedge clk_i) begin
      if (pend_load) begin
        vtx_q    <= nbr_rsp_i.vtx;
        parent_q <= first ? ParentRoot : 9'(judge_q[IndexW-1:0]);
        judged_q <= first ? judge_q : judge_q + 1'b1;
        slot_q   <= cluster;
        take_q   <= take;
        for (int s = 0; s < 6; s++) defect_q[s] <= nbr_rsp_i.slot[s].field.defect;
      end
    end

    assign pend_valid = valid_q;
    assign pend_vtx = vtx_q;
    assign pend_parent = parent_q;
    assign pend_judged = judged_q;
    assign pend_slot = slot_q;
    assign pend_take = take_q;
    assign pend_defect = defect_q;
  end

  always_comb begin
    entry_t child_first;
    entry_t child_second;
    child_first = '{
        spare: '0,
        cluster: app_slot_q,
        mark: 1'b0,
        parity: 1'b0,
        defect: app_defect_q[slot_first],
        dir: back_slot(slot_first),
        parent: app_parent_q,
        vtx: slot_vtx(app_vtx_q, slot_first, basis_i)
    };
    child_second = child_first;
    child_second.defect = app_defect_q[slot_second];
    child_second.dir = back_slot(slot_second);
    child_second.vtx = slot_vtx(app_vtx_q, slot_second, basis_i);
    entry_low = child_first;
    // An odd position takes the first entry in the high half
    entry_high = written_q[0] ? child_first : child_second;
  end

  // The top forms the masks: the whole entry of each half written, or the
  // mark bit alone. The mark bit of the data is the mark flag itself, so an
  // entry is written with it clear.
  always_comb begin
    entry_t high;
    entry_t low;
    high = entry_high;
    low = entry_low;
    high.mark = bound_mark_q;
    low.mark = bound_mark_q;
    list_wr_en_o = '0;
    if (bound_mark_q) begin
      list_wr_en_o[bank_q^bound_index[IndexW-1]] = 1'b1;
      list_wr_addr_o = ListAddrW'(bound_index[IndexW-2:1]);
      list_wr_half_o = {bound_index[0], !bound_index[0]};
    end else begin
      list_wr_en_o[app_bank] = app_write;
      list_wr_addr_o = ListAddrW'(written_q[IndexW-2:1]);
      list_wr_half_o = {written_q[0] || app_count == 2'd2, !written_q[0]};
    end
    list_wr_data_o = {high, low};
  end
  assign list_wr_mark_o = bound_mark_q;

  // Children counted a cycle after the judge
  always_comb begin
    count_children = '0;
    for (int s = 0; s < 6; s++) count_children = count_children + 3'(count_take_q[s]);
    count_next = count_first_q ? CountW'(count_children) :
        CountW'(slot_data_q[count_slot_q]) + CountW'(count_children) - 1'b1;
  end

  // The tree search ends when its last entry is judged and its last walk is
  // done, and the emit pass when its last entry is judged
  assign tree_searched = tree_q && !tree_emit_q && slot_valid_q == '0 && !app_valid_q &&
      !climb_busy && !count_valid_q;
  assign tree_finished = tree_q && tree_emit_q && slot_valid_q == '0 && !app_valid_q &&
      !count_valid_q;

  // Root table and list positions
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_valid_q <= '0;
      slot_started_q <= '0;
      slot_asked_q <= '0;
      slot_bound_q <= '0;
      big_q <= 1'b0;
      bank_q <= 1'b0;
      head_q <= '0;
      judge_q <= '0;
      written_q <= '0;
      epoch_q <= 1'b0;
      replay_q <= 1'b0;
      count_valid_q <= 1'b0;
      app_valid_q <= 1'b0;
      side_head_q <= 1'b0;
      side_count_q <= '0;
      bound_mark_q <= 1'b0;
      tree_q <= 1'b0;
      tree_emit_q <= 1'b0;
      tree_started_q <= 1'b0;
      overflow_q <= 1'b0;
    end else if (clear_i) begin
      slot_valid_q <= '0;
      big_q <= 1'b0;
      bank_q <= 1'b0;
      head_q <= '0;
      judge_q <= '0;
      written_q <= '0;
      replay_q <= 1'b0;
      count_valid_q <= 1'b0;
      app_valid_q <= 1'b0;
      side_head_q <= 1'b0;
      side_count_q <= '0;
      bound_mark_q <= 1'b0;
      tree_q <= 1'b0;
      tree_emit_q <= 1'b0;
      tree_started_q <= 1'b0;
      overflow_q <= 1'b0;
    end else begin
      if (insert) begin
        slot_valid_q[free_slot]   <= 1'b1;
        slot_started_q[free_slot] <= 1'b0;
        slot_asked_q[free_slot]   <= 1'b0;
        slot_bound_q[free_slot]   <= 1'b0;
        if (insert_big_i) big_q <= 1'b1;
        if (insert_huge_i) begin
          tree_q <= 1'b1;
          tree_started_q <= 1'b0;
        end
      end
      if (accept && first && tree_q) tree_started_q <= 1'b1;
      if (overflow_now) overflow_q <= 1'b1;
      if (squash) slot_asked_q <= '0;
      else if (issue_start) slot_asked_q[start_pick] <= 1'b1;
      if (accept && first) slot_started_q[cluster] <= 1'b1;
      if (accept && bound_wanted && bound_hit) slot_bound_q[cluster] <= 1'b1;
      if (skip || (accept && duo)) slot_valid_q[cluster] <= 1'b0;
      if (count_valid_q && count_next == '0) slot_valid_q[count_slot_q] <= 1'b0;

      count_valid_q <= accept && !duo;

      if (squash) begin
        head_q   <= judge_q;
        replay_q <= 1'b1;
      end else begin
        if (issue_read || issue_bypass || issue_direct) head_q <= head_q + 1'b1;
        if (issue_read || issue_start) replay_q <= 1'b0;
      end
      if (squash) epoch_q <= !epoch_q;
      if (accept && !first) judge_q <= judge_q + 1'b1;
      if (app_write) written_q <= written_q + PosW'(app_count);

      if (app_from_judge || app_from_pend) app_valid_q <= 1'b1;
      else if (app_last) app_valid_q <= 1'b0;

      if (side_push) side_count_q <= side_count_q + 1'b1 - 2'(side_take_i);
      else if (side_take_i) side_count_q <= side_count_q - 1'b1;
      if (side_take_i) side_head_q <= !side_head_q;
      bound_mark_q <= accept && bound_wanted && bound_hit && !first && !tree_q;

      // A large cluster whose start was dropped leaves its batch empty
      if (big_q && !tree_q && batch_empty) big_q <= 1'b0;

      // After its search a tree is searched again from its start to emit
      // its edges. A tree whose start was dropped ends at once.
      if (tree_searched && tree_started_q) begin
        tree_emit_q <= 1'b1;
        head_q <= '0;
        judge_q <= '0;
        written_q <= '0;
        replay_q <= 1'b0;
        slot_valid_q[tree_slot_q] <= 1'b1;
        slot_started_q[tree_slot_q] <= 1'b0;
        slot_asked_q[tree_slot_q] <= 1'b0;
        slot_bound_q[tree_slot_q] <= 1'b0;
      end
      if ((tree_searched && !tree_started_q) || tree_finished) begin
        tree_q <= 1'b0;
        tree_emit_q <= 1'b0;
        big_q <= 1'b0;
        head_q <= '0;
        judge_q <= '0;
        written_q <= '0;
      end

      // The next batch takes the other bank
      if (done_take_i) begin
        big_q <= 1'b0;
        bank_q <= !bank_q;
        head_q <= '0;
        judge_q <= '0;
        written_q <= '0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (insert) begin
      slot_root_q[free_slot] <= insert_root_i[LabelW-1:0];
      slot_odd_q[free_slot]  <= insert_odd_i;
      slot_duo_q[free_slot]  <= insert_duo_i;
      slot_data_q[free_slot] <= insert_vtx_i;
    end
    if (insert && insert_huge_i) tree_slot_q <= free_slot;
    if (accept && first && tree_q) tree_start_q <= nbr_rsp_i.vtx;
    if (count_valid_q) slot_data_q[count_slot_q] <= $bits(vtx_t)'(count_next);
    if (tree_searched && tree_started_q) begin
      slot_odd_q[tree_slot_q]  <= 1'b0;
      slot_data_q[tree_slot_q] <= tree_start_q;
    end
    if (squash) begin
      replay_start_q <= first;
      replay_slot_q  <= cluster;
    end
    count_first_q <= first;
    count_slot_q  <= cluster;
    count_take_q  <= take;
    if (app_from_pend) begin
      app_vtx_q    <= pend_vtx;
      app_parent_q <= pend_parent;
      app_judged_q <= pend_judged;
      app_slot_q   <= pend_slot;
      app_take_q   <= pend_take;
      app_defect_q <= pend_defect;
    end else if (app_from_judge) begin
      app_vtx_q    <= nbr_rsp_i.vtx;
      app_parent_q <= first ? ParentRoot : 9'(judge_q[IndexW-1:0]);
      app_judged_q <= first ? judge_q : judge_q + 1'b1;
      app_slot_q   <= cluster;
      app_take_q   <= take;
      for (int s = 0; s < 6; s++) app_defect_q[s] <= nbr_rsp_i.slot[s].field.defect;
    end else if (app_write) begin
      app_take_q[slot_first] <= 1'b0;
      if (!written_q[0]) app_take_q[slot_second] <= 1'b0;
    end
    // The free tail entry loads every cycle, so the judge reaches only the
    // count and not the enables of the entry
    if (!side_full) side_q[side_head_q^side_count_q[0]] <= side_in;
  end

  // Side edges in arrival order. A two-vertex edge of a non-defect start is
  // dropped, because its partner is no defect either.
  assign side_push = accept && ((bound_wanted && bound_hit) || (duo && center.defect));
  assign side_in = duo ?
      '{vtx: nbr_rsp_i.vtx, slot: take_slot, bound: 1'b0} :
      '{vtx: nbr_rsp_i.vtx, slot: bound_slot, bound: 1'b1};

  // A batch is handed over once it is closed, every slot has finished and
  // the boundary marks are written
  assign done_o = !tree_q && (big_q || last_i || need_close || cut) && slot_valid_q == '0 &&
      !app_valid_q && !bound_mark_q && written_q != '0;
  assign count_o = CountW'(written_q);
  assign bank_o = bank_q;
  assign side_valid_o = side_count_q != '0;
  assign side_vtx_o = side_q[side_head_q].vtx;
  assign side_slot_o = side_q[side_head_q].slot;
  assign side_bound_o = side_q[side_head_q].bound;
  assign busy_o = slot_valid_q != '0 || written_q != '0 || side_count_q != '0 || tree_q || tree_edge_q;
  assign quiet_o = !lookup_busy && climb_quiet;
  assign overflow_o = overflow_q;
  assign tree_search_o = tree_q && !tree_emit_q;

  // Assertions
`ifndef SYNTHESIS
  initial assert (RootSlots == 1 << RootW && RootW + 2 <= VpTagW);
  a_list_depth :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !tree_q |-> 32'(written_q) <= int'(Cfg.bfs_depth));
  a_wavefront :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      32'(written_q) - 32'(judge_q) <= int'(Cfg.bfs_depth));
  a_positions :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      judge_q <= written_q && head_q <= written_q + 1'b1);
  a_answer_in_cluster :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      arrive |-> slot_valid_q[cluster] && (first || judge_q < written_q));
  a_take_only_live :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      accept && !tree_emit_q |-> (take & ~live) == '0);
  a_tree_alone :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      tree_q |-> (slot_valid_q & ~(RootSlots'(1) << tree_slot_q)) == '0);
  // The field write without the predecoder relies on this
  a_emit_in_tree :
  assert property (@(posedge clk_i) disable iff (!rst_ni) tree_emit_q |-> tree_q);
  a_emit_parent :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      arrive && tree_emit_q && !first |-> {center.erased, center.grow} inside {[3'd1 : 3'd6]});
  // An odd cluster meets a boundary only when its erasure rows are intact
  a_odd_has_boundary :
  assert property (@(posedge clk_i) disable iff (!rst_ni || abandoned_i)
      count_valid_q && count_next == '0 && slot_odd_q[count_slot_q] |->
      slot_bound_q[count_slot_q]);
  a_done_taken :
  assert property (@(posedge clk_i) disable iff (!rst_ni) done_take_i |-> done_o);
  a_skip_marked :
  assert property (@(posedge clk_i) disable iff (!rst_ni) skip |-> center.label == label_mark(
      Cfg, MarkVisited
  ) || center.label == TreeMark);
  a_mark_apart :
  assert property (@(posedge clk_i) disable iff (!rst_ni) bound_mark_q |-> !app_write);
  a_duo_one_child :
  assert property (@(posedge clk_i) disable iff (!rst_ni) accept && duo |-> $onehot(take));
  a_side_take :
  assert property (@(posedge clk_i) disable iff (!rst_ni) side_take_i |-> side_count_q != '0);
  a_tree_side_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) side_push && tree_q |-> side_count_q == '0);
  a_small_fits :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !big_q |-> 32'(written_q) <= BankEntries);
  if (!Cfg.predecode) begin : g_claim_checks
    a_claim_kept :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        app_write && !big_q && !tree_q |->
        32'(g_sized_reserve.slot_left_q[app_slot_q]) >= 32'(app_count));
    a_claim_covers :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        !big_q && !tree_q |-> g_sized_reserve.claim_q >= (IndexW + 1)'(written_q) &&
        32'(g_sized_reserve.claim_q) <= BankEntries);
    a_direct_in_order :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        issue_direct |-> !issue_read && !issue_bypass && !issue_start && !read_valid_q);
  end
`else
  logic unused_abandoned;
  assign unused_abandoned = abandoned_i;
`endif

endmodule
