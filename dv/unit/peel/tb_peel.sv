// Peeler unit test: post-growth state from the reference model, edge sets
// compared with the model's record
module tb_peel;
  import bsq_pkg::*;
  import bsq_model_pkg::*;

  // A list of 128 entries, so that clusters of the random windows also run
  // as trees and some trees pass the list
  function automatic cfg_t small_list();
    cfg_t c;
    c = CfgDefault;
    c.bfs_depth = 10'd128;
    return c;
  endfunction

`ifdef TB_PEEL_SMALL_LIST
  localparam bit SmallList = 1'b1;
  localparam cfg_t Cfg = small_list();
`else
  localparam bit SmallList = 1'b0;
  localparam cfg_t Cfg = CfgDefault;
`endif
`ifdef TB_PEEL_RTL_PLANE
  localparam bit RtlPlane = 1'b1;
`else
  localparam bit RtlPlane = 1'b0;
`endif
  localparam int unsigned ListDepth = list_bank_depth(Cfg);
  localparam int unsigned ListAddrW = $clog2(ListDepth);
  localparam int unsigned FirstRound = 700;
  localparam longint unsigned Watchdog = 100_000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  longint unsigned cycle = 0;

  always #5 clk = !clk;
  always @(posedge clk) cycle <= cycle + 1;

  // Random numbers of the testbench, apart from the stand-ins' own
  longint unsigned seed = 64'h0bad_5eed_0042_0001;

  function automatic int unsigned rnd();
    seed = seed * 64'd6364136223846793005 + 64'd1442695040888963407;
    return int'(seed[62:32]);
  endfunction

  // Windows draw from their own sequence, so they do not depend on timing
  longint unsigned stim_seed = 64'h5eed_0f00_dead_0007;

  function automatic int unsigned stim();
    stim_seed = stim_seed * 64'd6364136223846793005 + 64'd1442695040888963407;
    return int'(stim_seed[62:32]);
  endfunction

  function automatic int unsigned below(int unsigned n);
    return (n == 0) ? 0 : stim() % n;
  endfunction

  function automatic bit chance(int unsigned ppm);
    return below(1_000_000) < ppm;
  endfunction

  // Device under test and its neighbours
  logic grown_valid = 1'b0;
  logic grown_ready;
  grown_t grown;
  logic nbr_valid_req;
  vp_nbr_req_t nbr_req;
  logic nbr_valid_rsp;
  vp_nbr_rsp_t nbr_rsp;
  logic wr_valid;
  vp_wr_t wr;
  logic aux_valid;
  logic aux_ready;
  vp_aux_req_t aux_req;
  logic aux_rsp_valid;
  logic [AuxDataW-1:0] aux_rsp;
  logic [ListBanks-1:0] list_rd_en;
  logic [ListBanks-1:0][ListAddrW-1:0] list_rd_addr;
  logic [ListBanks-1:0][ListWordW-1:0] list_rd_data;
  logic [ListBanks-1:0] list_wr_en;
  logic [ListBanks-1:0][ListAddrW-1:0] list_wr_addr;
  logic [ListBanks-1:0][ListWordW-1:0] list_wr_data;
  logic [ListBanks-1:0][ListWordW-1:0] list_wr_mask;
  logic find_valid;
  logic find_ready = 1'b0;
  uf_find_req_t find_req;
  logic find_rsp_valid = 1'b0;
  uf_find_rsp_t find_rsp = '0;
  logic ers_q_valid;
  ers_query_t ers_q;
  ers_answer_t ers_a = '0;
  logic edge_valid;
  logic edge_ready = 1'b0;
  edge_t edge_item;
  logic active;
  logic abandoned = 1'b0;
  logic done;
  logic idle;
  engine_phase_e phase;

  bsq_peeler #(
      .Cfg(Cfg)
  ) u_dut (
      .clk_i              (clk),
      .rst_ni             (rst_n),
      .grown_valid_i      (grown_valid),
      .grown_ready_o      (grown_ready),
      .grown_i            (grown),
      .nbr_valid_o        (nbr_valid_req),
      .nbr_req_o          (nbr_req),
      .nbr_valid_i        (nbr_valid_rsp),
      .nbr_rsp_i          (nbr_rsp),
      .wr_valid_o         (wr_valid),
      .wr_o               (wr),
      .aux_valid_o        (aux_valid),
      .aux_ready_i        (aux_ready),
      .aux_req_o          (aux_req),
      .aux_rsp_valid_i    (aux_rsp_valid),
      .aux_rsp_i          (aux_rsp),
      .list_rd_en_o       (list_rd_en),
      .list_rd_addr_o     (list_rd_addr),
      .list_rd_data_i     (list_rd_data),
      .list_wr_en_o       (list_wr_en),
      .list_wr_addr_o     (list_wr_addr),
      .list_wr_data_o     (list_wr_data),
      .list_wr_mask_o     (list_wr_mask),
      .uf_find_valid_o    (find_valid),
      .uf_find_ready_i    (find_ready),
      .uf_find_o          (find_req),
      .uf_find_rsp_valid_i(find_rsp_valid),
      .uf_find_rsp_i      (find_rsp),
      .ers_q_valid_o      (ers_q_valid),
      .ers_q_o            (ers_q),
      .ers_a_i            (ers_a),
      .edge_valid_o       (edge_valid),
      .edge_ready_i       (edge_ready),
      .edge_o             (edge_item),
      .active_o           (active),
      .abandoned_i        (abandoned),
      .done_o             (done),
      .idle_o             (idle),
      .phase_o            (phase)
  );

  // Vertex plane: the RTL plane, loaded through its write and aux ports,
  // or its behavioural copy alone. The copy always checks the peeler's
  // writes, and it checks every answer of the RTL plane.
  logic geom_valid = 1'b0;
  vp_geom_t geom = '0;
  logic sweep_start = 1'b0;
  logic sweep_busy;
  logic init_done;
  logic load_wr_valid = 1'b0;
  vp_wr_t load_wr = '0;
  logic load_aux_valid = 1'b0;
  vp_aux_req_t load_aux = '0;
  logic plane_aux_ready;
  logic shadow_valid;
  vp_nbr_rsp_t shadow_rsp;
  logic shadow_aux_ready;
  logic shadow_aux_valid;
  logic [AuxDataW-1:0] shadow_aux;

  tb_peel_plane #(
      .Cfg(Cfg)
  ) u_shadow (
      .clk_i          (clk),
      .nbr_valid_i    (nbr_valid_req),
      .nbr_req_i      (nbr_req),
      .nbr_valid_o    (shadow_valid),
      .nbr_rsp_o      (shadow_rsp),
      .wr_valid_i     (wr_valid),
      .wr_i           (wr),
      .aux_valid_i    (aux_valid && !RtlPlane),
      .aux_ready_o    (shadow_aux_ready),
      .aux_req_i      (aux_req),
      .aux_rsp_valid_o(shadow_aux_valid),
      .aux_rsp_o      (shadow_aux)
  );

  if (RtlPlane) begin : g_rtl_plane
    logic plane_wr_valid;
    vp_wr_t plane_wr;
    logic plane_aux_valid;
    vp_aux_req_t plane_aux;

    // The testbench's load and the peeler never use the ports together
    assign plane_wr_valid = wr_valid || load_wr_valid;
    assign plane_wr = wr_valid ? wr : load_wr;
    assign plane_aux_valid = aux_valid || load_aux_valid;
    assign plane_aux = load_aux_valid ? load_aux : aux_req;
    assign aux_ready = plane_aux_ready && !load_aux_valid;

    bsq_vertex_plane #(
        .Cfg(Cfg)
    ) u_plane (
        .clk_i          (clk),
        .rst_ni         (rst_n),
        .geom_valid_i   (geom_valid),
        .geom_i         (geom),
        .reshape_i      (1'b0),
        .nbr_valid_i    (nbr_valid_req),
        .nbr_req_i      (nbr_req),
        .nbr_valid_o    (nbr_valid_rsp),
        .nbr_rsp_o      (nbr_rsp),
        .wr_valid_i     (plane_wr_valid),
        .wr_i           (plane_wr),
        .load_wr_valid_i(1'b0),
        .load_wr_i      ('0),
        .aux_valid_i    (plane_aux_valid),
        .aux_ready_o    (plane_aux_ready),
        .aux_req_i      (plane_aux),
        .aux_rsp_valid_o(aux_rsp_valid),
        .aux_rsp_o      (aux_rsp),
        .list_rd_en_i   (list_rd_en),
        .list_rd_addr_i (list_rd_addr),
        .list_rd_data_o (list_rd_data),
        .list_wr_en_i   (list_wr_en),
        .list_wr_addr_i (list_wr_addr),
        .list_wr_data_i (list_wr_data),
        .list_wr_mask_i (list_wr_mask),
        .sweep_start_i  (sweep_start),
        .sweep_busy_o   (sweep_busy),
        .init_done_o    (init_done)
    );
  end else begin : g_copy_plane
    assign nbr_valid_rsp = shadow_valid;
    assign nbr_rsp = shadow_rsp;
    assign aux_ready = shadow_aux_ready;
    assign aux_rsp_valid = shadow_aux_valid;
    assign aux_rsp = shadow_aux;
    assign plane_aux_ready = 1'b0;
    assign sweep_busy = 1'b0;
    assign init_done = 1'b1;

    for (genvar b = 0; b < ListBanks; b++) begin : g_list
      bsq_ram_1r1w #(
          .Depth(ListDepth),
          .Width(ListWordW)
      ) u_list (
          .clk_i    (clk),
          .rd_en_i  (list_rd_en[b]),
          .rd_addr_i(list_rd_addr[b]),
          .rd_data_o(list_rd_data[b]),
          .wr_en_i  (list_wr_en[b]),
          .wr_addr_i(list_wr_addr[b]),
          .wr_data_i(list_wr_data[b]),
          .wr_mask_i(list_wr_mask[b])
      );
    end
  end

  // Window under test
  bsq_window cur;
  string cur_name = "";
  int first_round = FirstRound;
  int find_ready_pct = 80;
  int edge_ready_pct = 90;
  int slow_find_pct = 10;
  int errors = 0;

  function automatic void fail(string message);
    errors++;
    if (errors <= 40) $display("ERROR %s", message);
  endfunction

  function automatic string field_str(vp_field_t f);
    return $sformatf("%0d/%0d/%0d/%0d", f.label, f.grow, f.defect, f.erased);
  endfunction

  function automatic string answer_str(vp_nbr_rsp_t a);
    string line;
    line = $sformatf("tag %0d center %s slots", a.tag, field_str(a.center));
    for (int s = 0; s < 6; s++) begin
      line = {
        line,
        $sformatf(
            " %0d:%s",
            a.slot[s].kind,
            (a.slot[s].kind == SlotVertex) ? field_str(
                a.slot[s].field
            ) : $sformatf(
                "%0d", a.slot[s].left
            )
        )
      };
    end
    return line;
  endfunction

  // Every plane answer against the behavioural copy
  int plane_answers = 0;

  always @(posedge clk) begin
    if (!RtlPlane || !rst_n) begin
    end else if (nbr_valid_rsp != shadow_valid) begin
      fail("the plane answered in a cycle other than the one three cycles after the request");
    end else if (nbr_valid_rsp) begin
      bit same;
      plane_answers++;
      same = nbr_rsp.vtx == shadow_rsp.vtx && nbr_rsp.tag == shadow_rsp.tag &&
          nbr_rsp.center == shadow_rsp.center;
      for (int s = 0; s < 6; s++) begin
        if (nbr_rsp.slot[s].kind != shadow_rsp.slot[s].kind) same = 1'b0;
        else if (nbr_rsp.slot[s].kind == SlotVertex && nbr_rsp.slot[s].field != shadow_rsp.slot[s].field)
          same = 1'b0;
        else if (nbr_rsp.slot[s].kind == SlotBoundary && nbr_rsp.slot[s].left != shadow_rsp.slot[s].left)
          same = 1'b0;
      end
      if (!same)
        fail($sformatf(
             "%s: plane answer for (t%0d,y%0d,x%0d) differs from the model: %s, model %s",
             cur_name,
             nbr_rsp.vtx.t,
             nbr_rsp.vtx.y,
             nbr_rsp.vtx.x,
             answer_str(
                 nbr_rsp
             ),
             answer_str(
                 shadow_rsp
             )
             ));
    end
  end

  // Cluster table: answers five cycles after acceptance and five more for a
  // go-round, from the model's table after growth. Answers come back in
  // acceptance order, as the cluster table gives them, unless
  // find_in_order is cleared: then a slow answer lets later ones pass it.
  // slow_label names a label whose find always takes the second pass.
  typedef struct {
    longint unsigned due;
    uf_find_rsp_t rsp;
  } find_pending_t;

  find_pending_t find_queue[$];
  longint unsigned find_last_due = 0;
  int finds = 0;
  bit find_in_order = 1'b1;
  int slow_label = -1;
  int overtaken = 0;

  always @(posedge clk) begin
    find_rsp_valid <= 1'b0;
    if (find_valid && find_ready) begin
      find_pending_t p;
      int label;
      int root;
      label = int'(find_req.label);
      finds++;
      p.rsp = '0;
      p.rsp.label = find_req.label;
      p.rsp.tag = find_req.tag;
      if (label >= cur.cl_parent.size()) begin
        fail($sformatf("find of label %0d, only %0d labels", label, cur.cl_parent.size()));
      end else begin
        root = cur.find(label);
        p.rsp.root = label_t'(root);
        p.rsp.attr.size = ClusterSizeW'(cur.cl_size[root]);
        p.rsp.attr.parity = cur.cl_parity[root];
        p.rsp.attr.boundary = cur.cl_boundary[root];
        p.rsp.attr.commit = cur.cl_commit[root];
      end
      p.due = cycle + 5 + ((rnd() % 100 < slow_find_pct || label == slow_label) ? 5 : 0);
      if (find_in_order) begin
        if (p.due <= find_last_due) p.due = find_last_due + 1;
        find_last_due = p.due;
        find_queue.push_back(p);
      end else begin
        int at;
        at = find_queue.size();
        for (int i = 0; i < find_queue.size(); i++) begin
          if (find_queue[i].due == p.due) p.due++;
        end
        for (int i = find_queue.size() - 1; i >= 0 && find_queue[i].due > p.due; i--) at = i;
        if (at != find_queue.size()) overtaken++;
        find_queue.insert(at, p);
      end
    end
    if (find_queue.size() != 0 && find_queue[0].due <= cycle + 1) begin
      find_rsp_valid <= 1'b1;
      find_rsp <= find_queue[0].rsp;
      void'(find_queue.pop_front());
    end
    find_ready <= (rnd() % 100) < find_ready_pct;
  end

  // Erasure ring: the hit bit two cycles after the query
  logic ers_valid_1 = 1'b0;
  logic ers_hit_1 = 1'b0;
  int   ers_queries = 0;

  always @(posedge clk) begin
    logic hit;
    hit = 1'b0;
    if (ers_q_valid) begin
      int t;
      ers_queries++;
      t = int'(ers_q.round) - first_round;
      if (t < 0 || t >= cur.num_layers || ers_q.basis != cur.basis || int'(ers_q.row) >= cur.d ||
          int'(ers_q.col) >= cur.d)
        fail($sformatf(
             "erasure query round %0d basis %0d row %0d col %0d outside the window",
             ers_q.round,
             ers_q.basis,
             ers_q.row,
             ers_q.col
             ));
      else hit = cur.erased[t][frame_qubit_bit(cur.basis, int'(ers_q.row), int'(ers_q.col))];
    end
    ers_valid_1 <= ers_q_valid;
    ers_hit_1   <= hit;
    ers_a.hit   <= ers_valid_1 && ers_hit_1;
  end

  // Edge sink
  edge_t seen[$];
  bit seen_done = 1'b0;

  // Edge output held off from the window's start until a tree is offered
  // with every earlier cluster finished
  bit edge_hold = 1'b0;
  int hold_side = -1;

  always @(posedge clk) begin
    bit draw;
    if (edge_valid && edge_ready) begin
      if (seen_done) fail("edge after the done item");
      if (edge_item.done) seen_done <= 1'b1;
      seen.push_back(edge_item);
    end
    draw = (rnd() % 100) < edge_ready_pct;
    edge_ready <= draw && !edge_hold;
    if (edge_hold && u_dut.insert_valid && u_dut.insert_huge && u_dut.u_walk.slot_valid_q == '0) begin
      edge_hold <= 1'b0;
      hold_side = int'(u_dut.u_walk.side_count_q);
    end
  end

  // Peel cycles per window
  int windows = 0;
  longint unsigned peel_cycles_sum = 0;
  longint unsigned peel_cycles_max = 0;
  int lost_windows = 0;
  int edges_checked = 0;
  int pairs_emitted = 0;
  int clusters_peeled = 0;
  int largest_cluster = 0;
  int phase_seen[engine_phase_e];

  always @(posedge clk) begin
    if (active) phase_seen[phase]++;
  end

  // How the reverse pass delivered each sibling run to its parent, and how
  // often the search went back for a lookup or a busy appender
  int run_folded = 0;
  int run_forwarded[3];
  int run_written = 0;
  int run_of_start = 0;
  int sent_back = 0;
  int starts_dropped = 0;
  int member_finds = 0;
  int overlap_cycles = 0;

  bit trace = 1'b0;
  initial trace = $test$plusargs("trace");

  // Per-window counts of the directed cases: searches started and not
  // finished at once, labels dropped by the root table, batches handed to
  // the reverse pass, boundary marks, and the last cycle of the label walk,
  // searches or reverse pass
  int window_in_flight;
  int window_table_drops;
  int window_batches;
  int window_marks;
  int window_trees;
  int window_ring;
  int window_duos;
  int window_sent_back;
  // Label walk cycles: retiring, waiting for a find, for a label table read
  // and for a root slot
  int walk_stall[4];
  longint unsigned window_search_end;

  // Even clusters of two vertices finished at their start's answer, and the
  // slots their starts followed
  int duos = 0;
  bit [5:0] duo_slots = '0;
  // Ways of the build without the predecoder
  int direct_requests = 0;
  int batches_cut = 0;
  int labels_retired_two = 0;
  int pointer_leaps = 0;
  int large_shared = 0;
  int children_held = 0;

  always @(posedge clk) begin
    int started;
    started = 0;
    for (int k = 0; k < $size(u_dut.u_walk.slot_valid_q); k++) begin
      if (u_dut.u_walk.slot_valid_q[k] && u_dut.u_walk.slot_started_q[k]) started++;
    end
    if (started > window_in_flight) window_in_flight = started;
    if (u_dut.u_scan.head_valid && u_dut.u_scan.head.keep && u_dut.query_hit) window_table_drops++;
    if (u_dut.hand_over) window_batches++;
    if (u_dut.u_walk.bound_mark_q) window_marks++;
    if (u_dut.u_walk.tree_searched && u_dut.u_walk.tree_started_q) window_trees++;
    if (u_dut.u_walk.tree_q && int'(u_dut.u_walk.written_q - u_dut.u_walk.judge_q) > window_ring)
      window_ring = int'(u_dut.u_walk.written_q - u_dut.u_walk.judge_q);
    if (u_dut.u_walk.accept && u_dut.u_walk.duo) begin
      window_duos++;
      duos++;
      duo_slots |= u_dut.u_walk.take;
    end
    if (u_dut.u_walk.squash) window_sent_back++;
    if (u_dut.u_walk.issue_direct) direct_requests++;
    if (u_dut.u_walk.children && !u_dut.u_walk.app_from_judge) children_held++;
    if (u_dut.hand_over && u_dut.u_walk.cut) batches_cut++;
    if (u_dut.u_scan.retire_two) labels_retired_two++;
    if (u_dut.active_o && !u_dut.u_scan.retire_two &&
        int'(u_dut.u_scan.read_label_next) - int'(u_dut.u_scan.read_label_q) >= 2)
      pointer_leaps++;
    if (u_dut.u_walk.insert && u_dut.insert_units > 1 && u_dut.u_walk.slot_valid_q != '0)
      large_shared++;
    if (active && u_dut.state_q == 1 && !u_dut.scan_done) begin
      if (u_dut.u_scan.retire) walk_stall[0]++;
      else if (!u_dut.u_scan.head_valid) walk_stall[1]++;
      else if (!u_dut.u_scan.have) walk_stall[2]++;
      else walk_stall[3]++;
    end
    if (active && (phase == PhaseBfs || phase == PhaseReverse)) window_search_end = cycle + 1;
  end

  // Abandon: raised in the chosen phase of the peel, held until the window
  // has ended, as the frame accumulator holds it
  localparam int AbortWalk = 0;
  localparam int AbortSearch = 1;
  localparam int AbortReverse = 2;
  localparam int AbortPairs = 3;
  localparam int AbortTreeWalk = 4;
  localparam int AbortTreeEmit = 5;
  localparam int AbortDuo = 6;
  int abort_phase = -1;
  longint unsigned abort_cycle;
  int abort_writes;

  always @(posedge clk) begin
    bit hit;
    hit = 1'b0;
    if (active && !abandoned && u_dut.state_q == 1) begin
      unique case (abort_phase)
        AbortWalk:
        hit = u_dut.u_scan.outstanding_q != 0 &&
            (u_dut.u_walk.slot_valid_q & u_dut.u_walk.slot_started_q) == 0;
        AbortSearch:
        hit = u_dut.u_walk.req_valid_q &&
            (u_dut.u_walk.slot_valid_q & u_dut.u_walk.slot_started_q) != 0;
        AbortReverse: hit = u_dut.rev_busy && u_dut.u_order.proc_valid_q;
        AbortPairs: hit = u_dut.pair_flight_q != 0;
        AbortTreeWalk: hit = u_dut.u_walk.climb_busy;
        AbortTreeEmit: hit = u_dut.u_walk.tree_emit_q && u_dut.u_walk.req_valid_q;
        AbortDuo: hit = u_dut.u_walk.arrive && u_dut.u_walk.duo;
        default: hit = 1'b0;
      endcase
    end
    if (hit) begin
      abandoned <= 1'b1;
      abort_cycle = cycle;
    end
    // Two cycles after the abandon no visit mark goes out
    if (abandoned && cycle > abort_cycle + 1 && wr_valid) abort_writes++;
  end

  always @(posedge clk) begin
    if (trace && u_dut.u_walk.accept)
      $display(
          "%0d judge %0d (t%0d,y%0d,x%0d) take %b root %0d first %0d",
          cycle,
          u_dut.u_walk.judge_q,
          nbr_rsp.vtx.t,
          nbr_rsp.vtx.y,
          nbr_rsp.vtx.x,
          u_dut.u_walk.take,
          u_dut.u_walk.slot_root_q[u_dut.u_walk.cluster],
          u_dut.u_walk.first
      );
    if (trace && u_dut.u_order.proc_valid_q)
      $display(
          "%0d reverse %0d parent %h defect %0d parity %0d mark %0d fwd %b -> %0d",
          cycle,
          u_dut.u_order.proc_index_q,
          u_dut.u_order.proc_q.parent,
          u_dut.u_order.proc_q.defect,
          u_dut.u_order.proc_q.parity,
          u_dut.u_order.proc_q.mark,
          u_dut.u_order.forward_q,
          u_dut.u_order.parity
      );
    if (trace && (u_dut.u_walk.issue_read || u_dut.u_walk.issue_bypass || u_dut.u_walk.issue_start || u_dut.u_walk.app_write))
      $display(
          "%0d issue read %0d bypass %0d start %0d head %0d written %0d app write %0d count %0d held %b squash %0d",
          cycle,
          u_dut.u_walk.issue_read,
          u_dut.u_walk.issue_bypass,
          u_dut.u_walk.issue_start,
          u_dut.u_walk.head_q,
          u_dut.u_walk.written_q,
          u_dut.u_walk.app_write,
          u_dut.u_walk.app_count,
          u_dut.bank_held,
          u_dut.u_walk.squash
      );
    if (trace && u_dut.hand_over)
      $display("%0d hand over %0d entries bank %0d", cycle, u_dut.walk_count, u_dut.walk_bank);
    if (trace && u_dut.list_wr_en_o != 0)
      $display(
          "%0d list write %b addr %0d data %h mask %h",
          cycle,
          u_dut.list_wr_en_o,
          u_dut.list_wr_addr_o[u_dut.list_wr_en_o[1]],
          u_dut.list_wr_data_o[u_dut.list_wr_en_o[1]],
          u_dut.list_wr_mask_o[u_dut.list_wr_en_o[1]]
      );
    // Every vertex the search takes is in the cluster it searches
    if (u_dut.u_walk.accept) begin
      int v;
      int root;
      v = cur.vid(int'(nbr_rsp.vtx.t), int'(nbr_rsp.vtx.y), int'(nbr_rsp.vtx.x));
      root = cur.find(int'(u_dut.u_walk.slot_root_q[u_dut.u_walk.cluster]));
      for (int s = 0; s < 6; s++) begin
        slot_end_t e;
        int n;
        if (!u_dut.u_walk.take[s]) continue;
        e = cur.vslot(v, s);
        n = cur.vid(e.t, e.y, e.x);
        if (cur.label[n] < 0 || cur.find(cur.label[n]) != root)
          fail($sformatf(
               "search of root %0d took (t%0d,y%0d,x%0d) g %0d defect %0d label %0d from (t%0d,y%0d,x%0d) g %0d defect %0d label %0d, slot %0d",
               root,
               e.t,
               e.y,
               e.x,
               cur.grow[n],
               cur.defect[n],
               cur.label[n],
               nbr_rsp.vtx.t,
               nbr_rsp.vtx.y,
               nbr_rsp.vtx.x,
               cur.grow[v],
               cur.defect[v],
               cur.label[v],
               s
               ));
      end
    end
    if (u_dut.u_order.proc_valid_q && u_dut.u_order.close) begin
      if (u_dut.u_order.run_root_q) run_of_start++;
      else if (u_dut.u_order.fold) run_folded++;
      else if (u_dut.u_order.spill_write) run_written++;
      else run_forwarded[int'(u_dut.u_order.distance)-1]++;
    end
    if (u_dut.u_walk.squash) sent_back++;
    if (u_dut.u_walk.skip) starts_dropped++;
    if (find_valid && find_ready && find_req.tag == 4'h1) member_finds++;
    if (u_dut.walk_busy && u_dut.rev_busy) overlap_cycles++;
  end

  // An edge with its carry and left-boundary bits, for the set compare
  function automatic string edge_key(model_edge_t m, bit carry, bit left);
    return $sformatf("%s carry %0d left %0d", edge_str(m), carry, left);
  endfunction

  function automatic logic [AuxDataW-1:0] vtx_word(int v);
    int t, y, x;
    vtx_t vx;
    cur.vcoord(v, t, y, x);
    vx = '{t: LayerW'(t), y: YW'(y), x: XW'(x)};
    return AuxDataW'(vx);
  endfunction

  // Slot of a pair's partner as the pair list codes it
  function automatic int pair_code(int first);
    for (int s = 2; s < 6; s++) begin
      slot_end_t e;
      if (s == 4) continue;
      e = cur.vslot(first, s);
      if (e.kind == EndVertex && cur.vid(e.t, e.y, e.x) == cur.partner[first])
        return (s == 2) ? 0 : (s == 3) ? 1 : 2;
    end
    fail("pair partner not in slot 2, 3 or 5");
    return 0;
  endfunction

  task automatic aux_write(bit pair_list, int index, logic [AuxDataW-1:0] data);
    load_aux = '{write: 1'b1, pair_list: pair_list, index: AuxIndexW'(index), data: data};
    load_aux_valid = 1'b1;
    #1;
    while (!plane_aux_ready) begin
      @(negedge clk);
      #1;
    end
    @(negedge clk);
    load_aux_valid = 1'b0;
  endtask

  // Post-growth state of the model into the plane and its copy
  task automatic load_plane();
    u_shadow.d = cur.d;
    u_shadow.basis = cur.basis;
    u_shadow.num_layers = cur.num_layers;
    u_shadow.open_bottom = cur.open_bottom;
    u_shadow.open_top = cur.open_top;
    u_shadow.field = new[cur.num_vertices()];
    for (int v = 0; v < cur.num_vertices(); v++) begin
      u_shadow.field[v] = '{
          label: cur.label_field(Cfg, v),
          grow: GrowW'(cur.grow[v]),
          defect: cur.defect[v],
          erased: cur.touches_erased[v]
      };
      // The emit pass of a tree takes a neighbour with the tree mark and a
      // nonzero code in its erased and g fields as a child, so an untouched
      // vertex must hold zero there
      if (u_shadow.field[v].label == label_mark(
              Cfg, MarkUntouched
          ) && (cur.grow[v] != 0 || cur.touches_erased[v]))
        fail($sformatf(
             "%s: untouched vertex %0d with g %0d and erased flag %0d",
             cur_name,
             v,
             cur.grow[v],
             cur.touches_erased[v]
             ));
    end

    u_shadow.label_table.delete();
    foreach (cur.label_first[l]) u_shadow.label_table.push_back(vtx_word(cur.label_first[l]));
    u_shadow.pair_table.delete();
    foreach (cur.pair_list[i]) begin
      u_shadow.pair_table.push_back(
          {2'(pair_code(cur.pair_list[i])), vtx_word(cur.pair_list[i]) [AuxDataW-3:0]});
    end
    if (!RtlPlane) return;

    // Geometry, then every vertex that is not in its swept state, then the
    // label table and the pair list
    @(negedge clk);
    while (sweep_busy || !init_done) @(negedge clk);
    geom = '{
        distance: DistW'(cur.d),
        basis: cur.basis,
        num_layers: WinLenW'(cur.num_layers),
        open_bottom: cur.open_bottom,
        open_top: cur.open_top,
        weight_space: WeightW'(cur.ws),
        weight_time: WeightW'(cur.wt)
    };
    geom_valid = 1'b1;
    @(negedge clk);
    geom_valid = 1'b0;
    for (int v = 0; v < cur.num_vertices(); v++) begin
      if (u_shadow.field[v] ==
          '{label: label_mark(Cfg, MarkUntouched), grow: '0, defect: 1'b0, erased: 1'b0}
          )
        continue;
      load_wr = '0;
      load_wr.vtx = vtx_t'(vtx_word(v));
      load_wr.center_en = '1;
      load_wr.value = u_shadow.field[v];
      load_wr_valid = 1'b1;
      @(negedge clk);
    end
    load_wr_valid = 1'b0;
    foreach (cur.label_first[l]) aux_write(1'b0, l, vtx_word(cur.label_first[l]));
    foreach (cur.pair_list[i]) begin
      aux_write(1'b1, i, {2'(pair_code(cur.pair_list[i])), vtx_word(cur.pair_list[i]) [AuxDataW-3:0]
                });
    end
  endtask

  // An abandoned window: the done item within AbortLimit cycles of the
  // abandon, with the lost status of the window, after every find, label
  // table and pair list answer owed, and no visit mark after the stop. The
  // abandon is then dropped, as the next record's start drops it.
  localparam int AbortLimit = 40;
  int abort_worst = 0;
  int aborts_done[7];

  task automatic check_abort(string name, longint unsigned cycles);
    edge_t last;
    longint unsigned took;
    if (!abandoned) begin
      fail($sformatf("%s: the window ended before the abandon in phase %0d", name, abort_phase));
    end else begin
      took = (cycle > abort_cycle) ? cycle - abort_cycle : 0;
      last = seen[$];
      if (!last.done) fail($sformatf("%s: no done item after the abandon", name));
      if (find_queue.size() != 0)
        fail($sformatf("%s: %0d finds still owed at the end", name, find_queue.size()));
      if (u_shadow.aux_valid_1 || aux_rsp_valid)
        fail($sformatf(
             "%s: a label table or pair list answer still owed at the end (%0d %0d)",
             name,
             u_shadow.aux_valid_1,
             aux_rsp_valid
             ));
      if (abort_writes != 0)
        fail($sformatf("%s: %0d visit marks after the abandon", name, abort_writes));
      if (u_dut.state_q != 0) fail($sformatf("%s: the peeler is not idle after its end", name));
      $display("%s: abandoned in phase %0d, idle %0d cycles later, window %0d cycles", name,
               abort_phase, took, cycles);
      if (took > AbortLimit)
        fail($sformatf("%s: idle %0d cycles after the abandon, limit %0d", name, took, AbortLimit));
      if (took > abort_worst) abort_worst = int'(took);
      aborts_done[abort_phase]++;
    end
    @(negedge clk);
    abandoned   = 1'b0;
    abort_phase = -1;
    sweep_start = RtlPlane;
    @(negedge clk);
    sweep_start = 1'b0;
    windows++;
  endtask

  // Committed labels of the window: labels whose root is committed
  function automatic int committed_labels();
    int n;
    n = 0;
    foreach (cur.label_first[l]) begin
      if (cur.cl_commit[cur.find(l)]) n++;
    end
    return n;
  endfunction

  // The peel bound: the label walk, the searches and the last reverse pass
  // take at most one cycle a searched vertex plus one a committed label plus
  // PeelConstant
  localparam int PeelConstant = 48;
  int bound_windows = 0;
  int bound_misses = 0;
  int bound_worst_excess = -1_000_000;

  task automatic check_bound(string name, longint unsigned cycles, longint unsigned begin_cycle);
    int search_cycles, vertices, labels, limit;
    search_cycles = (window_search_end > begin_cycle) ? int'(window_search_end - begin_cycle) : 0;
    vertices = cur.work.bfs_vertices;
    labels = committed_labels();
    limit = vertices + labels + PeelConstant;
    $display(
        "%s: peel %0d cycles to the done item, %0d to the end of the searches and reverse pass; model %0d searched vertices, %0d committed labels, %0d pairs; bound %0d",
        name, cycles, search_cycles, vertices, labels, cur.pair_list.size(), limit);
    bound_windows++;
    if (search_cycles - (vertices + labels) > bound_worst_excess)
      bound_worst_excess = search_cycles - (vertices + labels);
    if (search_cycles > limit) begin
      bound_misses++;
      fail($sformatf("%s: %0d peel cycles, bound %0d", name, search_cycles, limit));
    end
  endtask

  // Largest ring fill of the tree searches of a window, from the model's
  // state after growth: every committed cluster larger than the list, from
  // the first vertex of its smallest label, in the model's search order. The
  // fill after a vertex is expanded is the number of vertices found and not
  // yet expanded.
  function automatic int tree_ring(bsq_window w);
    int worst;
    bit started[int];
    worst = 0;
    foreach (w.label_first[l]) begin
      int root;
      int order[$];
      bit seen [int];
      root = w.find(l);
      if (started.exists(root) || !w.cl_commit[root] || w.cl_size[root] <= int'(Cfg.bfs_depth))
        continue;
      started[root] = 1'b1;
      order.delete();
      seen.delete();
      order.push_back(w.label_first[l]);
      seen[w.label_first[l]] = 1'b1;
      for (int h = 0; h < order.size(); h++) begin
        int u;
        u = order[h];
        for (int s = 0; s < 6; s++) begin
          int n;
          n = w.slot_vertex(u, s);
          if (n < 0 || !w.slot_complete(u, s) || w.label[n] < 0 || seen.exists(n)) continue;
          if (w.find(w.label[n]) != root) continue;
          seen[n] = 1'b1;
          order.push_back(n);
        end
        if (order.size() - 1 - h > worst) worst = order.size() - 1 - h;
      end
    end
    return worst;
  endfunction

  int ring_lost = 0;

  task automatic run_window(string name);
    longint unsigned begin_cycle;
    longint unsigned cycles;
    model_edge_t expected[$];
    lost_e lost;
    bit ring_full;
    int errors_before;
    errors_before = errors;
    cur_name = name;
    lost = cur.lost;
    // A tree whose wavefront passes the list loses the window with reason 3,
    // after whatever edges went out before it
    ring_full = lost == LostNone && tree_ring(cur) > int'(Cfg.bfs_depth);
    if (lost == LostNone) expected = cur.edges;
    if (lost == LostNone) void'(cross_cases(cur, 1'b0));
    load_plane();
    seen.delete();
    seen_done = 1'b0;
    window_in_flight = 0;
    window_table_drops = 0;
    window_batches = 0;
    window_marks = 0;
    window_trees = 0;
    window_ring = 0;
    window_duos = 0;
    window_sent_back = 0;
    walk_stall = '{default: 0};
    window_search_end = 0;
    abort_writes = 0;

    grown = '0;
    grown.desc.basis = cur.basis;
    grown.desc.first_layer = RoundW'(cur.first_layer);
    grown.desc.first_round = RoundW'(first_round);
    grown.desc.num_layers = WinLenW'(cur.num_layers);
    grown.desc.commit_layers = WinLenW'(cur.commit_layers);
    grown.desc.open_bottom = cur.open_bottom;
    grown.desc.open_top = cur.open_top;
    grown.desc.cfg.distance = DistW'(cur.d);
    grown.desc.cfg.basis = cur.basis;
    grown.desc.cfg.weight_space = WeightW'(cur.ws);
    grown.desc.cfg.weight_time = WeightW'(cur.wt);
    grown.labels = 10'(cur.label_first.size());
    grown.pairs = 10'(cur.pair_list.size());
    grown.lost = lost;
    if (ring_full) begin
      lost = LostFrontier;
      ring_lost++;
    end

    @(negedge clk);
    grown_valid = 1'b1;
    do @(posedge clk); while (!grown_ready);
    begin_cycle = cycle;
    @(negedge clk);
    grown_valid = 1'b0;
    while (!seen_done && cycle - begin_cycle < Watchdog) @(posedge clk);
    cycles = cycle - begin_cycle;
    if (!seen_done) begin
      fail($sformatf("%s: no done item after %0d cycles", name, Watchdog));
      $display(
          "  state %0d, labels retired %0d of %0d, slots %b started %b asked %b, replay %0d, lookups %0d, pairs %0d, batch %0d, reverse %0d",
          u_dut.state_q, u_dut.u_scan.retire_label_q, u_dut.win_q.labels, u_dut.u_walk.slot_valid_q,
          u_dut.u_walk.slot_started_q, u_dut.u_walk.slot_asked_q, u_dut.u_walk.replay_q,
          u_dut.u_walk.lookup_busy, u_dut.pairs_done, u_dut.u_walk.written_q, u_dut.rev_busy);
      $display(
          "  head %0d judge %0d written %0d app %0d side %0d, scan next %0d answered %b reads %0d outstanding %0d insert %0d ready %0d hit %0d",
          u_dut.u_walk.head_q, u_dut.u_walk.judge_q, u_dut.u_walk.written_q,
          u_dut.u_walk.app_valid_q, u_dut.u_walk.side_count_q, u_dut.u_scan.next_label_q,
          u_dut.u_scan.answered_q, u_dut.u_scan.read_flight_q, u_dut.u_scan.outstanding_q,
          u_dut.insert_valid, u_dut.insert_ready, u_dut.query_hit);
      $display("  window: %s", cur.describe());
      $display("TEST FAILED: %0d errors", errors);
      $finish;
    end
    while (!idle && cycle - begin_cycle < Watchdog + 100) @(posedge clk);
    if (abort_phase >= 0) begin
      check_abort(name, cycles);
      return;
    end
    @(negedge clk);
    sweep_start = RtlPlane;
    @(negedge clk);
    sweep_start = 1'b0;

    // Compare with the model's record edges
    if (seen.size() == 0 || !seen[$].done) begin
      fail($sformatf("%s: the window did not end with a done item", name));
    end else begin
      edge_t last;
      last = seen.pop_back();
      if (last.lost != lost)
        fail($sformatf("%s: done item lost %0d, model %0d", name, last.lost, lost));
    end
    if (ring_full) begin
      seen.delete();
      expected.delete();
    end
    if (seen.size() != expected.size())
      fail($sformatf("%s: %0d edges, model %0d", name, seen.size(), expected.size()));
    begin
      int unmatched[string];
      foreach (expected[i]) begin
        model_edge_t m;
        bit carry;
        m = expected[i];
        carry = m.kind == EdgeTime && m.layer - cur.first_layer == cur.commit_layers - 1;
        unmatched[edge_key(m, carry, m.kind==EdgeSpace&&m.col==0)]++;
      end
      foreach (seen[i]) begin
        string key;
        key = edge_key(
            '{
                kind: seen[i].kind,
                layer: int'(seen[i].layer),
                row: int'(seen[i].row),
                col: int'(seen[i].col)
            },
            seen[i].carry,
            seen[i].left_boundary
        );
        if (unmatched.exists(key) && unmatched[key] > 0) unmatched[key]--;
        else fail($sformatf("%s: edge %s is not in the model's record", name, key));
        edges_checked++;
      end
      foreach (unmatched[key]) begin
        if (unmatched[key] != 0)
          fail($sformatf("%s: the model's edge %s is missing (%0d)", name, key, unmatched[key]));
      end
    end
    if (u_shadow.errors != 0) begin
      fail($sformatf("%s: plane writes: %s (%0d)", name, u_shadow.first_error, u_shadow.errors));
      u_shadow.errors = 0;
      u_shadow.first_error = "";
    end
    if (errors != errors_before && errors <= 10) begin
      string line;
      line = "";
      foreach (seen[i])
      line = {
        line,
        " ",
        edge_str(
            '{
                kind: seen[i].kind,
                layer: int'(seen[i].layer),
                row: int'(seen[i].row),
                col: int'(seen[i].col)
            }
        )
      };
      $display("  window: %s", cur.describe());
      $display("  peeler edges:%s", line);
    end

`ifdef TB_PEEL_BOUND
    check_bound(name, cycles, begin_cycle);
`endif
    windows++;
    if (lost != LostNone) lost_windows++;
    peel_cycles_sum += cycles;
    if (cycles > peel_cycles_max) peel_cycles_max = cycles;
    clusters_peeled += cur.work.peeled;
    pairs_emitted += cur.work.pair_fast;
    if (lost == LostNone && cur.work.largest_cluster > largest_cluster)
      largest_cluster = cur.work.largest_cluster;
  endtask

  // Windows
  function automatic bsq_window new_window(int d, int layers, int commit, int ws, int wt);
    bsq_window w;
    bit basis;
    bit bottom;
    bit top;
    basis = 1'(stim());
    bottom = 1'(stim());
    top = 1'(stim());
    w = new(d, basis, layers, commit, bottom, top, 40 + int'(below(20)));
    w.ws = ws;
    w.wt = wt;
    if (SmallList) w.bfs_depth = 1 << ClusterSizeW;
    return w;
  endfunction

  function automatic void set_event(bsq_window w, int t, int y, int x);
    w.events[t][frame_bit(y, x)] = 1'b1;
  endfunction

  function automatic void fill_random(bsq_window w, int defect_ppm, int erasure_ppm);
    for (int t = 0; t < w.num_layers; t++) begin
      for (int y = 0; y <= w.d; y++) begin
        for (int x = 0; x < (w.d - 1) / 2; x++) begin
          if (chance(defect_ppm)) set_event(w, t, y, x);
        end
      end
      for (int r = 0; r < w.d; r++) begin
        for (int c = 0; c < w.d; c++) begin
          if (chance(erasure_ppm)) w.set_erased_frame(t, r, c);
        end
      end
    end
  endfunction

  // Independent errors on every edge of the window: a space or time edge
  // flips both ends, a boundary edge its one vertex
  function automatic void fill_edges(bsq_window w, int error_ppm);
    for (int t = 0; t < w.num_layers; t++) begin
      for (int y = 0; y <= w.d; y++) begin
        for (int x = 0; x < (w.d - 1) / 2; x++) begin
          for (int s = 0; s < 6; s++) begin
            slot_end_t e;
            e = slot_end(w.d, w.basis, w.num_layers, w.open_bottom, w.open_top, t, y, x, s);
            // Each vertex pair is visited from its earlier end only
            if (e.kind == EndNone || s == 0 || s == 1 || s == 4) continue;
            if (!chance(error_ppm)) continue;
            w.events[t][frame_bit(y, x)] ^= 1'b1;
            if (e.kind == EndVertex) w.events[e.t][frame_bit(e.y, e.x)] ^= 1'b1;
          end
          // Boundary edges reached through the slots skipped above
          for (int s = 0; s < 6; s += (s == 1) ? 3 : 1) begin
            slot_end_t e;
            if (s != 0 && s != 1 && s != 4) continue;
            e = slot_end(w.d, w.basis, w.num_layers, w.open_bottom, w.open_top, t, y, x, s);
            if (e.kind == EndNone || e.kind == EndVertex) continue;
            if (chance(error_ppm)) w.events[t][frame_bit(y, x)] ^= 1'b1;
          end
        end
      end
    end
  endfunction

  function automatic int weight();
    int pick;
    pick = below(10);
    return (pick < 6) ? 2 : (pick < 8) ? 3 : 1;
  endfunction

  // A chain of defects on consecutive vertices through one slot
  function automatic bit put_chain(bsq_window w, int t, int y, int x, int slot, int length);
    int ct, cy, cx;
    ct = t;
    cy = y;
    cx = x;
    for (int i = 0; i < length; i++) begin
      slot_end_t e;
      set_event(w, ct, cy, cx);
      if (i == length - 1) break;
      e = slot_end(w.d, w.basis, w.num_layers, w.open_bottom, w.open_top, ct, cy, cx, slot);
      if (e.kind != EndVertex) return 1'b0;
      ct = e.t;
      cy = e.y;
      cx = e.x;
    end
    return 1'b1;
  endfunction

  // A complete edge between two labelled vertices of different clusters,
  // which only a vertex of a pair with its load g can leave behind
  function automatic bit has_cross_edge(bsq_window w);
    for (int v = 0; v < w.num_vertices(); v++) begin
      if (w.label[v] < 0) continue;
      for (int s = 0; s < 6; s++) begin
        slot_end_t e;
        int n;
        e = w.vslot(v, s);
        if (e.kind != EndVertex) continue;
        n = w.vid(e.t, e.y, e.x);
        if (w.label[n] < 0 || !w.slot_complete(v, s)) continue;
        if (w.find(
            w.label[n]
            ) != w.find(
            w.label[v]
            ) && (w.cl_commit[w.find(
            w.label[v]
            )] || w.cl_commit[w.find(
            w.label[n]
            )]))
          return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // Complete edges between labelled vertices of two clusters, by the cases
  // of the growth argument behind the search's membership finds. The end
  // that is not a pair vertex was absorbed across a space edge (bit 0) or a
  // time edge (bit 1), or was loaded for an erased edge (bit 2). An edge
  // outside these cases fails the test, because the search would follow it
  // without a find.
  localparam int CrossSpace = 0;
  localparam int CrossTime = 1;
  localparam int CrossErased = 2;

  function automatic int cross_cases(bsq_window w, bit committed_only);
    int mask;
    mask = 0;
    for (int v = 0; v < w.num_vertices(); v++) begin
      if (w.label[v] < 0) continue;
      for (int s = 0; s < 6; s++) begin
        int n, p, q, pair_weight, load_grow;
        n = w.slot_vertex(v, s);
        if (n < 0 || w.label[n] < 0 || !w.slot_complete(v, s)) continue;
        if (w.find(w.label[n]) == w.find(w.label[v])) continue;
        if (committed_only && !w.cl_commit[w.find(w.label[v])] && !w.cl_commit[w.find(w.label[n])])
          continue;
        p = (w.partner[v] >= 0) ? v : n;
        q = (p == v) ? n : v;
        pair_weight = 0;
        for (int k = 0; k < 6; k++) begin
          if (w.partner[p] >= 0 && w.slot_vertex(p, k) == w.partner[p])
            pair_weight = (k < 4) ? w.ws : w.wt;
        end
        load_grow = (pair_weight + 1) / 2;
        if (w.partner[p] < 0 || w.partner[q] >= 0 || w.grow[q] != 0 || w.defect[q] ||
            ((s < 4) ? w.ws : w.wt) > load_grow) begin
          fail($sformatf(
               "%s: complete edge between clusters outside the argument, slot %0d, g %0d and %0d, pair vertex %0d and %0d",
               cur_name,
               s,
               w.grow[v],
               w.grow[n],
               w.partner[v] >= 0,
               w.partner[n] >= 0
               ));
          continue;
        end
        if (w.touches_erased[q]) mask |= 1 << CrossErased;
        else if (s < 4) mask |= 1 << CrossSpace;
        else mask |= 1 << CrossTime;
      end
    end
    return mask;
  endfunction

  task automatic random_windows(int count, int d_low, int d_high, int defect_ppm, int erasure_ppm,
                                bit mixed_weights);
    for (int i = 0; i < count; i++) begin
      int d, layers, commit;
      d = 3 + 2 * below((d_high - d_low) / 2 + 1) + (d_low - 3);
      layers = 1 + below(d + 3);
      commit = 1 + below(layers);
      cur =
          new_window(d, layers, commit, mixed_weights ? weight() : 2, mixed_weights ? weight() : 2);
      fill_random(cur, defect_ppm, erasure_ppm);
      cur.decode();
      run_window($sformatf("random d=%0d #%0d", d, i));
    end
  endtask

  // A row of the given rho (y + basis mod 2) at or below y
  function automatic int rho_row(bsq_window w, int y, int rho);
    return ((y + int'(w.basis)) % 2 == rho) ? y : y + 1;
  endfunction

  // Two defects that meet in one cluster: (t, y, x) and the down-left
  // neighbour of the vertex above it. The search from the first reaches the
  // second through its own down-left neighbour, the search from the second
  // through the vertex above the first, so the two starts give different
  // edges.
  function automatic bit put_cross_pair(bsq_window w, int t, int y, int x);
    slot_end_t e;
    e = slot_end(w.d, w.basis, w.num_layers, w.open_bottom, w.open_top, t + 1, y, x, 2);
    if (e.kind != EndVertex) return 1'b0;
    set_event(w, t, y, x);
    set_event(w, e.t, e.y, e.x);
    return 1'b1;
  endfunction

  // Two defects joined by a chain of erased edges through slot 3
  function automatic bit put_erased_chain(bsq_window w, int t, int y, int x, int edges);
    set_event(w, t, y, x);
    for (int i = 0; i < edges; i++) begin
      slot_end_t e;
      e = slot_end(w.d, w.basis, w.num_layers, w.open_bottom, w.open_top, t, y, x, 3);
      if (e.kind != EndVertex) return 1'b0;
      w.set_erased_frame(t, e.row, e.col);
      y = e.y;
      x = e.x;
    end
    set_event(w, t, y, x);
    return 1'b1;
  endfunction

  // Budget point window: d = 17, C = B = 17, independent errors of 0.5 %
  function automatic void budget_window();
    cur = new_window(17, 34, 17, 2, 2);
    cur.open_bottom = 1'b1;
    cur.open_top = 1'b1;
    fill_edges(cur, 5_000);
    cur.decode();
  endfunction

  task automatic expect_case(bit ok, string what);
    if (!ok)
      fail($sformatf(
           "%s: %s (%0d searches in flight at most, %0d table drops, %0d batches, %0d marks, %0d clusters)",
           cur_name,
           what,
           window_in_flight,
           window_table_drops,
           window_batches,
           window_marks,
           cur.work.peeled
           ));
    if (!ok) $display("  window: %s", cur.describe());
  endtask

  // Directed windows of the interleaved searches
  task automatic directed_windows();
    bit placed;

    // Two clusters searched together
    cur = new_window(11, 6, 5, 2, 2);
    placed = put_cross_pair(cur, 1, 2, 1) && put_cross_pair(cur, 1, 8, 3);
    cur.decode();
    run_window("two clusters");
    expect_case(placed && window_in_flight >= 2, "the two searches were never in flight together");

    // A label whose find takes the second pass, ahead of a later label of
    // the same cluster whose answer passes it
    cur = new_window(11, 6, 5, 2, 2);
    placed = put_cross_pair(cur, 1, 4, 2);
    cur.decode();
    find_in_order = 1'b0;
    slow_label = 0;
    overtaken = 0;
    find_ready_pct = 100;
    slow_find_pct = 0;
    run_window("slow first label");
    find_ready_pct = 80;
    slow_find_pct  = 10;
    expect_case(placed && overtaken != 0, "the answer of label 1 never passed label 0's");
    find_in_order = 1'b1;
    slow_label = -1;

    // A second label of a cluster while the cluster's search is in flight
    cur = new_window(11, 6, 5, 2, 2);
    placed = put_cross_pair(cur, 2, 3, 1) && put_cross_pair(cur, 1, 9, 2);
    cur.decode();
    run_window("second label in flight");
    expect_case(placed && window_table_drops != 0, "no label was dropped by the root table");

    // Chain clusters of two to six vertices, time-like and space-like,
    // searched together in one batch. Chains of an even number of defects
    // and chains of erased edges between two defects are even from the
    // start, so each cluster is the chain alone.
    for (int k = 0; k < 2; k++) begin
      cur = new_window(13, 12, 10, 2, 2);
      placed = put_chain(cur, 1, 1, k, 5, 4) && put_chain(cur, 2 + k, 1, 4, 5, 6) &&
          put_chain(cur, 3, 5, k, 3, 4) && put_chain(cur, 9, 12, 1, 1, 6) &&
          put_chain(cur, 6, 4, 3 + k, 5, 2) && put_erased_chain(cur, 6, 9, k, 2) &&
          put_erased_chain(cur, 10, 2, 1, 4);
      cur.decode();
      run_window($sformatf("chains in one batch #%0d", k));
      expect_case(
          placed && window_in_flight >= 2 && window_batches == 1 && cur.work.peeled >= 5 &&
                      cur.work.largest_cluster <= 6,
          "the chain clusters were not searched together in one batch");
    end

    // An odd cluster that ends at a boundary through a list entry, in one
    // batch with two others: a defect at the left end of a row of rho 0,
    // an erased edge to its down-left neighbour and that neighbour's erased
    // left boundary edge. The cluster touches the boundary from load, so it
    // stays at two vertices, and the search starts at the defect.
    cur = new_window(13, 8, 6, 2, 2);
    placed = put_cross_pair(cur, 4, 9, 4) && put_chain(cur, 1, 12, 2, 5, 4);
    begin
      int y;
      y = rho_row(cur, 2, 0);
      set_event(cur, 2, y, 0);
      cur.set_erased_frame(2, y, 1);
      cur.set_erased_frame(2, y + 1, 0);
    end
    cur.decode();
    run_window("odd boundary cluster in a batch");
    expect_case(placed && window_marks != 0 && window_batches == 1 && cur.work.peeled >= 3,
                "no boundary mark in a batch of three clusters");

    // A run of small clusters over more than one batch
    cur = new_window(17, 20, 18, 2, 2);
    for (int t = 1; t <= 16; t += 5) begin
      for (int y = 2; y <= 12; y += 5) begin
        for (int x = 1; x <= 5; x += 4) begin
          set_event(cur, t, y, x);
          set_event(cur, t + 2, y, x);
        end
      end
    end
    cur.decode();
    run_window("small clusters over two batches");
    expect_case(window_batches >= 2 && cur.work.peeled >= 12 && cur.work.largest_cluster <= 16,
                "the small clusters did not run over a batch boundary");

    duo_windows();
  endtask

  // Even clusters of two vertices, which end at their start's answer. The
  // predecoder takes an isolated defect pair as a pair, so there only the
  // clusters joined by an erased edge are searched.
  task automatic duo_windows();
    bit placed;
    int y;

    // A defect pair through each slot
    for (int s = 0; s < 6; s++) begin
      cur = new_window(11, 8, 6, 2, 2);
      placed = put_chain(cur, 2, 5, 2, s, 2);
      cur.decode();
      run_window($sformatf("two vertices through slot %0d", s));
      expect_case(placed && (Cfg.predecode || window_duos == 1),
                  "the pair was not finished at its start");
    end

    // Time pairs from layer C - 1 to C, which carries, and from C to C + 1,
    // which is not committed, and a space pair in layer C
    cur = new_window(11, 8, 6, 2, 2);
    placed = put_chain(cur, 5, 3, 1, 5, 2) && put_chain(cur, 6, 8, 3, 5, 2) &&
        put_chain(cur, 6, 2, 3, 3, 2);
    cur.decode();
    run_window("two vertices across the commit boundary");
    expect_case(placed && (Cfg.predecode || window_duos == 1),
                "the committed pair was not finished at its start");

    // Defects joined by an erased edge, which needs a lookup
    cur = new_window(11, 6, 4, 2, 2);
    placed = put_erased_chain(cur, 1, 4, 1, 1) && put_erased_chain(cur, 3, 8, 2, 1);
    cur.decode();
    run_window("two vertices joined by an erased edge");
    expect_case(placed && window_duos == 2 && window_sent_back >= 2 && cur.edges.size() == 2,
                "the erased pairs were not finished at their starts after a lookup");

    // An erased edge without a defect, which emits nothing
    cur = new_window(11, 6, 4, 2, 2);
    cur.set_erased_frame(2, 5, 5);
    cur.decode();
    run_window("two vertices without a defect");
    expect_case(window_duos == 1 && cur.edges.size() == 0,
                "the erased edge alone was not finished at its start");

    // A defect and the vertex it absorbed through an erased edge, at an
    // erased boundary edge: odd, so it takes the list
    cur = new_window(13, 8, 6, 2, 2);
    y   = rho_row(cur, 2, 0);
    set_event(cur, 2, y, 0);
    cur.set_erased_frame(2, y, 1);
    cur.set_erased_frame(2, y + 1, 0);
    cur.decode();
    run_window("odd cluster of two vertices");
    expect_case(window_duos == 0 && window_marks != 0 && cur.work.largest_cluster == 2,
                "the odd cluster of two vertices did not take the list");
  endtask

  // Lone defects whose cluster outgrows the search list. A defect far from
  // the side boundaries grows as a ball in space and time until it meets
  // one, so the cluster holds a few hundred vertices. The model gets a list
  // deep enough for any cluster, and the peel must search the cluster in
  // the plane. The first case is a window of a d = 13 session (the first X
  // window, commit and buffer of 13) with one event in round 6 at (y7, x3).
  int large_trees = 0;
  int large_largest = 0;
  int large_ring = 0;
  longint unsigned large_cycles_max = 0;

  task automatic large_window(string name, bsq_window w);
    longint unsigned cycles_before;
    cur = w;
    cur.bfs_depth = 1 << ClusterSizeW;
    cur.decode();
    cycles_before = peel_cycles_sum;
    run_window(name);
    $display(
        "%s: cluster of %0d vertices, %0d defects, %0d edges, %0d peel cycles, searched in the plane %0d, ring fill %0d of %0d",
        name, cur.work.largest_cluster, cur.work.defects, cur.edges.size(),
        peel_cycles_sum - cycles_before, window_trees, window_ring, Cfg.bfs_depth);
    if (window_ring > large_ring) large_ring = window_ring;
    if (peel_cycles_sum - cycles_before > large_cycles_max)
      large_cycles_max = peel_cycles_sum - cycles_before;
    if (cur.work.largest_cluster > large_largest) large_largest = cur.work.largest_cluster;
    if (cur.work.largest_cluster > int'(Cfg.bfs_depth) && window_trees == 0 && tree_ring(
            cur
        ) <= int'(Cfg.bfs_depth))
      fail($sformatf(
           "%s: the cluster of %0d vertices was not searched in the plane",
           name,
           cur.work.largest_cluster
           ));
    large_trees += window_trees;
  endtask

  // The lone defect of the middle layer with the largest cluster
  function automatic bsq_window largest_lone(int d, int ws, int wt);
    bsq_window best;
    int best_size;
    best_size = -1;
    for (int y = 0; y <= d; y++) begin
      for (int x = 0; x < (d - 1) / 2; x++) begin
        bsq_window w;
        int size;
        if (!stab_exists(d, y, x)) continue;
        w = lone_window(d, ws, wt, d / 2, y, x);
        w.bfs_depth = 1 << ClusterSizeW;
        w.decode();
        size = w.work.largest_cluster;
        if (size > best_size) begin
          best_size = size;
          best = lone_window(d, ws, wt, d / 2, y, x);
        end
        w.free_state();
      end
    end
    return best;
  endfunction

  task automatic large_windows();
    int distances[2] = '{13, 17};
    large_window("lone defect d=13 round 6", lone_window(13, 2, 2, 6, 7, 3));
    // The largest lone-defect cluster at d = 17, 1,104 vertices, lies in
    // layer 12 with weights of 3 and 2
    large_window("lone defect d=17 ws=3 wt=2 layer 12", lone_window(17, 3, 2, 12, 8, 3));
    foreach (distances[i]) begin
      for (int k = 0; k < 4; k++) begin
        int d, ws, wt;
        d  = distances[i];
        ws = 2 + k % 2;
        wt = 2 + k / 2;
        large_window($sformatf("lone defect d=%0d ws=%0d wt=%0d", d, ws, wt), largest_lone(d, ws, wt
                     ));
      end
    end

    // Several pending vertices: a lone defect with a few more defects inside
    // its ball, in windows with small clusters and pairs around it
    for (int k = 0; k < 6; k++) begin
      bsq_window w;
      int d;
      d = 17;
      w = lone_window(d, 3, 2 + k % 2, 8, 9, 4);
      for (int n = 0; n < 2 + k % 3; n++)
      set_event(w, 6 + int'(below(5)), 5 + int'(below(9)), 2 + int'(below(4)));
      for (int n = 0; n < 4; n++)
      void'(put_chain(
          w, 20 + int'(below(10)), int'(below(16)), int'(below(8)), 1 + 2 * int'(below(3)), 2
      ));
      if (k % 2 == 1) set_event(w, 28, 3, 1);
      large_window($sformatf("lone defect with company #%0d", k), w);
    end
  endtask

  function automatic bsq_window lone_window(int d, int ws, int wt, int t, int y, int x);
    bsq_window w;
    w = new(d, 1'b0, 2 * d, d, 1'b0, 1'b1, 0);
    w.ws = ws;
    w.wt = wt;
    set_event(w, t, y, x);
    return w;
  endfunction

  // A tree handed over while two edges wait in the side queue. Six even
  // pairs joined by erased edges (the predecoder leaves them alone) finish
  // at their starts in layers 0 and 1 with the edge output refused, which
  // fills the edge queue and then the side queue. The lone defect's odd
  // tree must still place its boundary edge.
  task automatic side_full_tree();
    bit placed;
    cur = largest_lone(17, 2, 2);
    cur.bfs_depth = 1 << ClusterSizeW;
    placed = 1'b1;
    for (int k = 0; k < 6; k++) placed &= put_erased_chain(cur, k % 2, 2 + 3 * (k / 2), k % 2, 1);
    cur.decode();
    hold_side = -1;
    edge_hold = 1'b1;
    run_window("tree after a full side queue");
    edge_hold = 1'b0;
    $display("tree after a full side queue: cluster of %0d vertices, side queue %0d at the offer",
             cur.work.largest_cluster, hold_side);
    expect_case(
        placed && window_duos == 6 && hold_side == 2 &&
                cur.work.largest_cluster > int'(Cfg.bfs_depth),
        "the tree was not offered with a full side queue");
  endtask

  // Abandoned windows in each phase, each followed by a window checked
  // against the model
  task automatic abort_windows();
    // Abandoned at the answer of a two-vertex start
    cur = new_window(11, 8, 6, 2, 2);
    for (int k = 0; k < 4; k++) void'(put_erased_chain(cur, 1 + k, 2 + 2 * k, 1 + k % 3, 1));
    cur.decode();
    abort_phase = AbortDuo;
    run_window("abandon at a two-vertex start");
    cur = new_window(9 + 2 * int'(below(5)), 8, 6, 2, 2);
    fill_random(cur, 15_000, 5_000);
    cur.decode();
    run_window("window after the abandon at a two-vertex start");

    // The build without the predecoder has no pairs to abandon
    for (int phase = AbortWalk; phase <= (Cfg.predecode ? AbortPairs : AbortReverse); phase++) begin
      budget_window();
      abort_phase = phase;
      run_window($sformatf("abandon in phase %0d", phase));
      cur = new_window(9 + 2 * int'(below(5)), 8, 6, 2, 2);
      fill_random(cur, 15_000, 5_000);
      cur.decode();
      run_window($sformatf("window after the abandon in phase %0d", phase));
    end

    // A tree abandoned while a path walk runs and in its emit pass. The lone
    // defect's cluster must be larger than the list, and its wavefront must
    // fit it.
    for (int phase = AbortTreeWalk; phase <= AbortTreeEmit; phase++) begin
      if (Cfg.bfs_depth < 256) cur = largest_lone(13, 2, 3);
      else if (Cfg.bfs_depth < 512) cur = lone_window(13, 2, 2, 6, 7, 3);
      else cur = largest_lone(17, 2, 2);
      cur.bfs_depth = 1 << ClusterSizeW;
      cur.decode();
      abort_phase = phase;
      run_window($sformatf("abandon in phase %0d", phase));
      cur = new_window(9 + 2 * int'(below(5)), 8, 6, 2, 2);
      fill_random(cur, 15_000, 5_000);
      cur.decode();
      run_window($sformatf("window after the abandon in phase %0d", phase));
    end
  endtask

  int cross_found[3];
  int cross_met[3];
  longint unsigned budget_max;
  longint unsigned budget_sum;

  initial begin
    int chains;
    int crossing;
    repeat (3) @(posedge clk);
    rst_n = 1'b1;
    repeat (2) @(posedge clk);

`ifdef TB_PEEL_BOUND
    // Bound windows: the budget point, the directed interleaved windows and
    // random windows at d = 9 to 17
    find_ready_pct = 100;
    u_shadow.aux_ready_pct = 100;
    for (int k = 0; k < 20; k++) begin
      budget_window();
      run_window($sformatf("budget point #%0d", k));
    end
    directed_windows();
    random_windows(20, 9, 17, 5_000, 5_000, 1'b0);
    $display(
        "bound: %0d windows, %0d over the bound, worst excess over vertices and labels %0d, constant %0d",
        bound_windows, bound_misses, bound_worst_excess, PeelConstant);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
`endif

    // Directed chains of two to six defects, time-like and space-like,
    // each alone in its window so that its search list is a chain
    chains = 0;
    for (int length = 2; length <= 6; length++) begin
      for (int slot = 1; slot <= 5; slot += 2) begin
        for (int k = 0; k < 3; k++) begin
          int d;
          d   = 7 + 2 * k;
          cur = new_window(d, 9, 7, 2, 2);
          if (!put_chain(cur, 1, 2, 1 + k % 2, slot, length)) continue;
          cur.decode();
          run_window($sformatf("chain length %0d slot %0d d=%0d", length, slot, d));
          chains++;
        end
      end
    end

    // Chains of erased edges between two defects: even from load, so the
    // cluster is the chain itself
    for (int length = 2; length <= 6; length++) begin
      int t, y, x;
      cur = new_window(9, 4, 3, 2, 2);
      t   = 1;
      y   = 2;
      x   = 1;
      set_event(cur, t, y, x);
      for (int i = 0; i < length; i++) begin
        slot_end_t e;
        e = slot_end(cur.d, cur.basis, cur.num_layers, cur.open_bottom, cur.open_top, t, y, x, 3);
        if (e.kind != EndVertex) break;
        cur.set_erased_frame(t, e.row, e.col);
        y = e.y;
        x = e.x;
      end
      set_event(cur, t, y, x);
      cur.decode();
      run_window($sformatf("erased chain length %0d", length));
      chains++;
    end

    // Single defects next to every boundary: odd clusters that end there
    for (int k = 0; k < 24; k++) begin
      int d, y, x, t;
      d   = 3 + 2 * below(4);
      cur = new_window(d, 4, 1 + below(4), 2, 2);
      y   = below(d + 1);
      x   = (k % 2 == 0) ? 0 : (d - 1) / 2 - 1;
      t   = (k % 3 == 0) ? 0 : (k % 3 == 1) ? 3 : 1;
      set_event(cur, t, y, x);
      cur.decode();
      run_window($sformatf("boundary single d=%0d", d));
    end

    // Isolated pairs, several per window, some left unclaimed and some
    // reached by a cluster
    for (int k = 0; k < 20; k++) begin
      cur = new_window(11, 6, 3 + below(3), 2, 2);
      for (int n = 0; n < 5; n++) begin
        void'(put_chain(cur, below(6), below(12), below(5), 1 + 2 * below(3), 2));
      end
      if (k % 2 == 1) set_event(cur, below(6), below(12), below(5));
      cur.decode();
      run_window($sformatf("pairs #%0d", k));
    end

    // Complete edges between two clusters next to a claimed pair
    crossing = 0;
    // Without the predecoder no such edge exists, and the search asks no
    // membership find
    for (int tries = 0; Cfg.predecode && tries < 20_000 && crossing < 12; tries++) begin
      int ws, wt;
      ws  = (tries % 2 == 0) ? 2 : 1 + int'(below(3));
      wt  = (tries % 2 == 0) ? 3 : 1 + int'(below(3));
      cur = new_window(5 + 2 * int'(below(3)), 4 + int'(below(4)), 3, ws, wt);
      fill_random(cur, 60_000, 0);
      cur.decode();
      if (cur.lost != LostNone || !has_cross_edge(cur)) continue;
      run_window($sformatf("cross edge #%0d", crossing));
      crossing++;
    end
    if (Cfg.predecode && crossing == 0)
      fail("no window with a complete edge between two clusters was found");

    // Clusters larger than the search list
    large_windows();
    if (large_trees == 0) fail("no cluster was searched in the plane");
    $display(
        "clusters searched in the plane: %0d, largest %0d vertices, worst %0d peel cycles, ring fill %0d of %0d",
        large_trees, large_largest, large_cycles_max, large_ring, Cfg.bfs_depth);

    // Random windows at every distance, with erasures and mixed weights
    random_windows(60, 3, 7, 20_000, 0, 1'b0);
    random_windows(60, 3, 17, 10_000, 0, 1'b1);
    random_windows(60, 5, 17, 10_000, 5_000, 1'b0);
    random_windows(40, 9, 17, 10_000, 5_000, 1'b1);

    // Dense windows whose clusters outgrow one list bank
    for (int k = 0; k < 6; k++) begin
      cur = new_window(17, 8, 4, 2, 2);
      fill_random(cur, 60_000, 10_000);
      cur.decode();
      run_window($sformatf("dense #%0d", k));
    end

    // Budget point: d = 17, C = B = 17, independent errors of 0.5 % on
    // every edge, a random tenth of the edge output taken away, the label
    // table and cluster table always ready and a tenth of the finds slow
    budget_max = 0;
    find_ready_pct = 100;
    u_shadow.aux_ready_pct = 100;
    budget_sum = 0;
    for (int k = 0; k < 20; k++) begin
      longint unsigned cycles_before;
      int tail_before;
      int sent_before;
      cur = new_window(17, 34, 17, 2, 2);
      cur.open_bottom = 1'b1;
      cur.open_top = 1'b1;
      fill_edges(cur, 5_000);
      cur.decode();
      cycles_before = peel_cycles_sum;
      tail_before   = phase_seen[PhaseTail];
      sent_before   = sent_back;
      run_window($sformatf("budget point #%0d", k));
      $display(
          "budget point #%0d: %0d peel cycles (%0d pairs and end), %0d labels, %0d pairs, %0d clusters peeled, %0d search entries, %0d sent back, %0d edges, label walk %0d/%0d/%0d/%0d cycles retiring/find/read/slot",
          k, peel_cycles_sum - cycles_before, phase_seen[PhaseTail] - tail_before,
          cur.label_first.size(), cur.pair_list.size(), cur.work.peeled, cur.work.bfs_vertices,
          sent_back - sent_before, cur.edges.size(), walk_stall[0], walk_stall[1], walk_stall[2],
          walk_stall[3]);
      if (peel_cycles_sum - cycles_before > budget_max)
        budget_max = peel_cycles_sum - cycles_before;
      budget_sum += peel_cycles_sum - cycles_before;
    end
    find_ready_pct = 80;
    u_shadow.aux_ready_pct = 70;

    // Slow neighbours
    find_ready_pct = 30;
    edge_ready_pct = 30;
    slow_find_pct = 50;
    u_shadow.aux_ready_pct = 30;
    random_windows(30, 5, 13, 15_000, 5_000, 1'b1);

    // Complete edges between two clusters in each case of the growth
    // argument, from small dense windows with mixed weights, and with
    // erasures for the third case
    find_ready_pct = 80;
    edge_ready_pct = 90;
    slow_find_pct = 10;
    u_shadow.aux_ready_pct = 70;
    for (int tries = 0; Cfg.predecode && tries < 60_000; tries++) begin
      int want;
      int mask;
      int finds_before;
      int d, layers, commit, ws, wt;
      if (cross_found[0] >= 4 && cross_found[1] >= 4 && cross_found[2] >= 4) break;
      want = tries % 3;
      if (cross_found[want] >= 4) continue;
      d = 5 + 2 * int'(below(2));
      layers = 3 + int'(below(4));
      commit = 2 + int'(below(2));
      ws = 1 + int'(below(3));
      wt = 1 + int'(below(3));
      cur = new_window(d, layers, commit, ws, wt);
      fill_random(cur, 60_000, (want == CrossErased) ? 40_000 : 0);
      cur.decode();
      if (cur.lost != LostNone) continue;
      cur_name = $sformatf("argument case %0d try %0d", want, tries);
      mask = cross_cases(cur, 1'b1);
      if (!mask[want]) continue;
      finds_before = member_finds;
      run_window($sformatf("argument case %0d #%0d", want, cross_found[want]));
      if (member_finds != finds_before) cross_met[want]++;
      cross_found[want]++;
    end
    for (int c = 0; Cfg.predecode && c < 3; c++) begin
      $display("argument case %0d: %0d windows, %0d with a membership find", c, cross_found[c],
               cross_met[c]);
      if (cross_found[c] < 4) fail($sformatf("argument case %0d met in fewer than 4 windows", c));
      if (cross_met[c] == 0)
        fail($sformatf("no window of argument case %0d made a membership find", c));
    end

    // Interleaved searches and abandoned windows
    directed_windows();
    abort_windows();
    side_full_tree();
    for (int phase = AbortWalk; phase <= AbortDuo; phase++) begin
      if (!Cfg.predecode && phase == AbortPairs) continue;
      if (aborts_done[phase] == 0) fail($sformatf("no window was abandoned in phase %0d", phase));
    end
    $display("abandoned windows idle at most %0d cycles after the abandon", abort_worst);

    $display("windows with a complete edge between two clusters: %0d", crossing);
    $display(
        "windows %0d (%0d lost), chain windows %0d, edges checked %0d, clusters %0d, pairs %0d",
        windows, lost_windows, chains, edges_checked, clusters_peeled, pairs_emitted);
    $display(
        "largest cluster %0d, list bank %0d entries, finds %0d, erasure queries %0d, plane answers %0d",
        largest_cluster, 2 * ListDepth, finds, ers_queries, plane_answers);
    $display("peel cycles: worst %0d, mean %0d", peel_cycles_max, peel_cycles_sum / 64'(windows));
    $display("peel cycles at the budget point: worst %0d, mean %0d", budget_max, budget_sum / 20);
    foreach (phase_seen[p]) $display("phase %s: %0d cycles", p.name(), phase_seen[p]);
    $display("sibling runs: %0d folded, %0d/%0d/%0d forwarded one/two/three ahead, %0d written",
             run_folded, run_forwarded[0], run_forwarded[1], run_forwarded[2], run_written);
    $display("sent back %0d, membership finds %0d, search and reverse pass overlapped %0d cycles",
             sent_back, member_finds, overlap_cycles);
    $display("starts dropped by the search at a visited start vertex: %0d", starts_dropped);
    $display("two-vertex clusters finished at their start: %0d, slots followed %b", duos,
             duo_slots);
    if (duos == 0) fail("no two-vertex cluster was finished at its start");
    if (starts_dropped == 0)
      fail("the search never dropped the start of a cluster searched before");
    if (run_folded == 0 || run_forwarded[0] == 0 || run_forwarded[1] == 0 || run_written == 0)
      fail("a way of delivering a sibling run to its parent was never taken");
    if (Cfg.predecode && member_finds == 0) fail("no membership find was made");
    if (Cfg.predecode && pairs_emitted == 0) fail("no unclaimed pair was emitted");
    if (overlap_cycles == 0) fail("the search never overlapped the reverse pass");
    // One bank holds the whole search list where the banks are deep enough
    if (2 * int'(ListDepth) < int'(Cfg.bfs_depth) && largest_cluster <= 2 * int'(ListDepth))
      fail("no cluster used both list banks");
    if (ers_queries == 0) fail("no erasure query was made");
    $display(
        "first children requested from the judge %0d, children held behind the appender %0d, batches closed early %0d, labels retired in pairs %0d, read pointer leaps %0d, clusters of more than 16 vertices joining a busy batch %0d",
        direct_requests, children_held, batches_cut, labels_retired_two, pointer_leaps,
        large_shared);
    if (!Cfg.predecode && (direct_requests == 0 || children_held == 0 || batches_cut == 0 ||
                           labels_retired_two == 0 || pointer_leaps == 0 || large_shared == 0))
      fail("a way of the build without the predecoder was never taken");
    $display("windows lost to the list by a tree search: %0d", ring_lost);
    if (SmallList && ring_lost == 0) fail("no tree search passed the list");
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

endmodule
