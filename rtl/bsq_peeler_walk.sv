// Breadth-first search of one cluster through the plane's neighbourhood
// port, one list entry a cycle. Each answer is judged in the cycle it
// arrives, and its visit marks go out on the plane write port in that cycle,
// so the next answer already sees them. Children are appended to the search
// list, two entries a list word. An entry that needs a lookup, or that finds
// the appender still busy, is sent back and requested again together with
// every younger entry.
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
    localparam int unsigned IndexW = $clog2(int'(Cfg.bfs_depth)),
    localparam int unsigned CountW = IndexW + 1,
    localparam int unsigned ListAddrW = $clog2(list_bank_depth(Cfg))
) (
    input  logic                                     clk_i,
    input  logic                                     rst_ni,
    input  logic                                     clear_i,
    input  logic                                     abandoned_i,
    // Window
    input  logic                                     basis_i,
    input  logic      [  WeightW-1:0]                weight_space_i,
    input  logic      [  WeightW-1:0]                weight_time_i,
    input  logic      [   RoundW-1:0]                first_round_i,
    // Next cluster from the label walk
    input  logic                                     start_valid_i,
    input  vtx_t                                     start_vtx_i,
    input  label_t                                   start_label_i,
    input  logic                                     start_odd_i,
    output logic                                     start_take_o,
    // Plane
    output logic                                     nbr_valid_o,
    output vtx_t                                     nbr_vtx_o,
    output logic                                     nbr_epoch_o,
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
    // Finished search, handed to the reverse pass
    output logic                                     done_o,
    input  logic                                     done_take_i,
    output logic      [   CountW-1:0]                count_o,
    output logic                                     bank_o,
    output logic                                     odd_o,
    output logic                                     bound_found_o,
    output logic      [   IndexW-1:0]                bound_index_o,
    output vtx_t                                     bound_vtx_o,
    output logic      [          2:0]                bound_slot_o,
    output logic                                     busy_o
);

  localparam int unsigned LabelW = int'(Cfg.label_w);
  localparam int unsigned EntryW = ListWordW / 2;

  // Search list entry; the parity bit is written by the reverse pass
  typedef struct packed {
    logic [EntryW-29:0] spare;
    logic               parity;
    logic               defect;
    logic [2:0]         dir;
    logic [8:0]         parent;
    vtx_t               vtx;
  } entry_t;

  // Vertex through slot s
  function automatic vtx_t slot_vtx(vtx_t v, logic [2:0] s, logic basis);
    vtx_t n;
    logic rho;
    logic right;
    n = v;
    rho = v.y[0] ^ basis;
    right = s[0];
    unique case (s)
      3'd0, 3'd1: n.y = v.y - YW'(1);
      3'd2, 3'd3: n.y = v.y + YW'(1);
      default: ;
    endcase
    if (s < 3'd4) begin
      if (rho) n.x = right ? v.x : v.x - XW'(1);
      else n.x = right ? v.x + XW'(1) : v.x;
    end
    if (s == 3'd4) n.t = v.t - LayerW'(1);
    if (s == 3'd5) n.t = v.t + LayerW'(1);
    return n;
  endfunction

  // Slot that leads back from the vertex reached through slot s
  function automatic logic [2:0] back_slot(logic [2:0] s);
    return (s < 3'd4) ? 3'd3 - s : 3'(4'd9 - 4'(s));
  endfunction

  // Cluster
  logic busy_q;
  logic start_wait_q;
  label_t label_q;
  logic odd_q;
  logic bank_q;

  // List positions: next request, next answer, written
  logic [CountW-1:0] head_q;
  logic [CountW-1:0] judge_q;
  logic [CountW-1:0] written_q;

  // Requests
  logic epoch_q;
  logic read_valid_q;
  logic read_bank_q;
  logic read_half_q;
  logic req_valid_q;
  vtx_t req_vtx_q;
  logic issue_start;
  logic issue_read;
  logic issue_bypass;
  logic read_bank;
  // Only the vertex of an entry is requested
  /* verilator lint_off UNUSEDSIGNAL */
  entry_t read_entry;
  /* verilator lint_on UNUSEDSIGNAL */

  // Judge
  vp_field_t center;
  logic arrive;
  logic first;
  logic lookup_busy;
  logic lookup_valid;
  logic [3:0] ers_known;
  logic [3:0] ers_hit;
  logic [5:0] member_known;
  logic [5:0] member_hit;
  logic lookup_match;
  logic [WeightW-1:0] weight_max;
  logic [WeightW-1:0] preload;
  logic [5:0] vertex;
  logic [5:0] bound;
  logic [5:0] live;
  logic [5:0] complete;
  logic [5:0] need_ers;
  logic [5:0] need_member;
  logic [5:0] take;
  logic bound_wanted;
  logic bound_hit;
  logic [2:0] bound_slot;
  logic [2:0] member_slot;
  logic skip;
  logic need;
  logic accept;
  logic squash;

  // Appender
  logic app_valid_q;
  vtx_t app_vtx_q;
  logic [IndexW-1:0] app_index_q;
  logic [5:0] app_take_q;
  logic [5:0] app_defect_q;
  logic app_two;
  logic app_three;
  logic [1:0] app_room;
  logic [1:0] app_count;
  logic app_bank;
  logic app_write;
  logic app_last;
  logic app_free;
  logic [2:0] slot_first;
  logic [2:0] slot_second;
  logic [5:0] take_rest;
  logic [5:0] take_third;
  entry_t entry_low;
  entry_t entry_high;

  // Boundary edge of the cluster
  logic bound_found_q;
  logic [IndexW-1:0] bound_index_q;
  vtx_t bound_vtx_q;
  logic [2:0] bound_slot_q;

  // Requests: the start vertex first, then list entries in order. A word
  // the appender may write in this cycle is not read. A request issued in
  // the cycle of a send-back is dropped, so the list read enable and address
  // come from flops only.
  assign issue_start = busy_q && start_wait_q && head_q == '0 && !lookup_busy;
  assign issue_read = busy_q && !start_wait_q && head_q < written_q && !lookup_busy &&
      !(app_valid_q && head_q[CountW-1:1] == written_q[CountW-1:1]);

  // An entry the appender writes in this cycle is requested from the
  // appender, a cycle and a list read earlier
  assign issue_bypass = busy_q && !start_wait_q && !lookup_busy && app_write && !read_valid_q &&
      (head_q == written_q || (head_q == written_q + 1'b1 && app_count == 2'd2));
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
      req_valid_q  <= issue_start || issue_bypass || read_valid_q;
    end
  end

  // The request vertex is loaded every cycle, and it matters only while the
  // request is valid
  always_ff @(posedge clk_i) begin
    read_bank_q <= read_bank;
    read_half_q <= head_q[0];
    if (issue_start) req_vtx_q <= start_vtx_i;
    else if (issue_bypass) req_vtx_q <= (head_q == written_q) ? entry_low.vtx : entry_high.vtx;
    else req_vtx_q <= read_entry.vtx;
  end

  assign nbr_valid_o = req_valid_q;
  assign nbr_vtx_o = req_vtx_q;
  assign nbr_epoch_o = epoch_q;

  // Judge the answer. A complete edge to a live label is followed when both
  // ends are in the cluster. That holds for every complete edge except one
  // that growth never acted on: a vertex of a pair, whose g was set at load,
  // next to a vertex of g 0 in another cluster. Such an edge is complete
  // with a weight no larger than a pair's load g, and it is checked with a
  // find.
  assign center = nbr_rsp_i.center;
  assign arrive = nbr_valid_i && busy_q && nbr_rsp_i.tag == VpTagW'(epoch_q);
  assign first = judge_q == '0;
  assign lookup_match = lookup_valid;
  assign weight_max = (weight_space_i > weight_time_i) ? weight_space_i : weight_time_i;
  assign preload = WeightW'(({1'b0, weight_max} + 3'd1) >> 1);
  assign bound_wanted = odd_q && !bound_found_q;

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
      slot = nbr_rsp_i.slot[s];
      weight = (s < 4) ? weight_space_i : weight_time_i;
      vertex[s] = slot.kind == SlotVertex;
      bound[s] = slot.kind == SlotBoundary;
      sum = (GrowW + 1)'(center.grow) + (vertex[s] ? (GrowW + 1)'(slot.field.grow) : '0);
      plain = (vertex[s] || bound[s]) && sum >= (GrowW + 1)'(weight);
      maybe = s < 4 && (vertex[s] || bound[s]) && center.erased && (bound[s] || slot.field.erased) &&
          !plain;
      known = (s < 4) ? lookup_match && ers_known[s%4] : 1'b0;
      complete[s] = plain || (maybe && known && ers_hit[s%4]);
      live[s] = vertex[s] && slot.field.label[LabelW-1:3] != '1;
      doubt = Cfg.predecode && plain && live[s] && weight <= preload &&
          ((center.grow == '0 && slot.field.defect && !slot.field.erased) ||
           (slot.field.grow == '0 && center.defect && !center.erased));
      need_ers[s] = maybe && !known && (live[s] || (bound[s] && bound_wanted));
      need_member[s] = doubt && !(lookup_match && member_known[s]);
      take[s] = live[s] && complete[s] && (!doubt || member_hit[s]);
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

  // A start vertex that already holds the visit mark lies in a cluster
  // searched before, from a smaller label, so that label is dropped
  assign skip = arrive && first && center.label[LabelW-1:3] == '1;
  assign need = need_ers != '0 || need_member != '0;
  assign accept = arrive && !skip && !need && (take == '0 || app_free);
  assign squash = arrive && !skip && !accept;

  // Visit marks: the children, and the start vertex itself
  assign wr_valid_o = accept && (take != '0 || first);
  always_comb begin
    wr_o = '0;
    wr_o.vtx = nbr_rsp_i.vtx;
    wr_o.center_en.label = first;
    wr_o.slot_label_en = take;
    wr_o.value.label = label_mark(Cfg, MarkVisited);
  end

  assign start_take_o = (accept && first) || skip;

  // Lookups
  bsq_peeler_lookup #(
      .find_rsp_t(find_rsp_t),
      .query_t   (query_t),
      .answer_t  (answer_t),
      .FindTag   (FindTag)
  ) u_lookup (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .clear_i         (clear_i || (!busy_q && start_valid_i)),
      .basis_i         (basis_i),
      .first_round_i   (first_round_i),
      .cluster_label_i (label_q),
      .start_i         (squash && need),
      .taken_i         (accept),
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

  // Appender: the children in slot order, at most one list word a cycle.
  // Entry 0, the start vertex, is never written, because the search requests
  // it from the start register and the reverse pass stops at entry 1.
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
    // At least two and at least three children left
    take_third = take_rest;
    take_third[slot_second] = 1'b0;
    app_two = take_rest != '0;
    app_three = take_third != '0;
  end

  assign app_room  = written_q[0] ? 2'd1 : 2'd2;
  assign app_count = (app_room == 2'd2 && app_two) ? 2'd2 : 2'd1;
  assign app_bank  = bank_q ^ written_q[IndexW-1];
  assign app_write = app_valid_q && !bank_held_i[app_bank];
  assign app_last  = app_write && !((app_room == 2'd2) ? app_three : app_two);
  assign app_free  = !app_valid_q || app_last;

  always_comb begin
    entry_t child_first;
    entry_t child_second;
    child_first = '{
        spare: '0,
        parity: 1'b0,
        defect: app_defect_q[slot_first],
        dir: back_slot(slot_first),
        parent: 9'(app_index_q),
        vtx: slot_vtx(app_vtx_q, slot_first, basis_i)
    };
    child_second = '{
        spare: '0,
        parity: 1'b0,
        defect: app_defect_q[slot_second],
        dir: back_slot(slot_second),
        parent: 9'(app_index_q),
        vtx: slot_vtx(app_vtx_q, slot_second, basis_i)
    };
    entry_low = child_first;
    // An odd position takes the first entry in the high half
    entry_high = written_q[0] ? child_first : child_second;
  end

  always_comb begin
    list_wr_en_o = '0;
    list_wr_en_o[app_bank] = app_write;
  end
  assign list_wr_addr_o = ListAddrW'(written_q[IndexW-2:1]);
  assign list_wr_data_o = {entry_high, entry_low};
  assign list_wr_half_o = {written_q[0] || app_count == 2'd2, !written_q[0]};

  // Cluster and list positions
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q <= 1'b0;
      start_wait_q <= 1'b0;
      bank_q <= 1'b0;
      head_q <= '0;
      judge_q <= '0;
      written_q <= '0;
      epoch_q <= 1'b0;
      app_valid_q <= 1'b0;
      bound_found_q <= 1'b0;
    end else if (clear_i) begin
      busy_q <= 1'b0;
      start_wait_q <= 1'b0;
      bank_q <= 1'b0;
      app_valid_q <= 1'b0;
    end else begin
      if (!busy_q && start_valid_i) begin
        busy_q <= 1'b1;
        start_wait_q <= 1'b1;
        head_q <= '0;
        judge_q <= '0;
        written_q <= '0;
        bound_found_q <= 1'b0;
      end else begin
        // The next cluster takes the other bank
        if (done_take_i) begin
          busy_q <= 1'b0;
          bank_q <= !bank_q;
        end
        if (skip) busy_q <= 1'b0;
        if (start_take_o) start_wait_q <= 1'b0;
        if (squash) head_q <= judge_q;
        else if (issue_start || issue_read || issue_bypass) head_q <= head_q + 1'b1;
        if (accept) judge_q <= judge_q + 1'b1;
        if (accept && first) written_q <= CountW'(1);
        else if (app_write) written_q <= written_q + CountW'(app_count);
        if (accept && bound_wanted && bound_hit) bound_found_q <= 1'b1;
      end
      if (squash) epoch_q <= !epoch_q;
      if (accept && take != '0) app_valid_q <= 1'b1;
      else if (app_last) app_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!busy_q && start_valid_i) begin
      label_q <= start_label_i;
      odd_q   <= start_odd_i;
    end
    if (accept && take != '0) begin
      app_vtx_q   <= nbr_rsp_i.vtx;
      app_index_q <= judge_q[IndexW-1:0];
      app_take_q  <= take;
      for (int s = 0; s < 6; s++) app_defect_q[s] <= nbr_rsp_i.slot[s].field.defect;
    end else if (app_write) begin
      app_take_q[slot_first] <= 1'b0;
      if (!written_q[0]) app_take_q[slot_second] <= 1'b0;
    end
    if (accept && bound_wanted && bound_hit) begin
      bound_index_q <= judge_q[IndexW-1:0];
      bound_vtx_q   <= nbr_rsp_i.vtx;
      bound_slot_q  <= bound_slot;
    end
  end

  // Every entry written has been judged, and none is left to write
  assign done_o = busy_q && !start_wait_q && judge_q == written_q && !app_valid_q && !lookup_busy;
  assign count_o = written_q;
  assign bank_o = bank_q;
  assign odd_o = odd_q;
  assign bound_found_o = bound_found_q;
  assign bound_index_o = bound_index_q;
  assign bound_vtx_o = bound_vtx_q;
  assign bound_slot_o = bound_slot_q;
  assign busy_o = busy_q;

  // Assertions
`ifndef SYNTHESIS
  a_list_depth :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(written_q) <= int'(Cfg.bfs_depth));
  a_written_behind :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      judge_q <= written_q && head_q <= written_q + 1'b1);
  a_answer_in_cluster :
  assert property (@(posedge clk_i) disable iff (!rst_ni) arrive |-> judge_q < written_q || first);
  a_take_only_live :
  assert property (@(posedge clk_i) disable iff (!rst_ni) accept |-> (take & ~live) == '0);
  // An odd cluster meets a boundary only when its erasure rows are intact
  a_odd_has_boundary :
  assert property (@(posedge clk_i) disable iff (!rst_ni || abandoned_i)
      done_o && odd_q |-> bound_found_q);
  a_done_taken :
  assert property (@(posedge clk_i) disable iff (!rst_ni) done_take_i |-> done_o);
  a_skip_marked :
  assert property (@(posedge clk_i) disable iff (!rst_ni) skip |-> center.label == label_mark(
      Cfg, MarkVisited
  ));
`else
  logic unused_abandoned;
  assign unused_abandoned = abandoned_i;
`endif

endmodule
