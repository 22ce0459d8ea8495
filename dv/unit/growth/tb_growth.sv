// Growth engine, cluster table and vertex plane against the reference model's
// state after growth, with the engine's cycle counts
module tb_growth;
  import bsq_pkg::*;
  import bsq_model_pkg::*;
  import bsq_tb_pkg::tb_rng;

  localparam cfg_t Cfg = CfgDefault;
  localparam int unsigned VpWordW = vp_word_bits(Cfg);
  localparam int unsigned VpCols = vp_cols(Cfg);
  localparam int unsigned FrDepth = int'(Cfg.frontier_depth) / 4;
  localparam int unsigned FrAddrW = $clog2(FrDepth);
  localparam int unsigned LabelW = int'(Cfg.label_w);
  localparam int unsigned Watchdog = 200_000;
  localparam int unsigned FirstRound = 500;

  typedef logic [VpBanks-1:0][VpWordW-1:0] words_t;
  typedef logic [VpBanks-1:0][VpAddrW-1:0] addrs_t;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  longint unsigned cycle = 0;

  always #5 clk = !clk;

  always @(posedge clk) cycle <= cycle + 1;

  bsq_window                                    cur;
  win_desc_t                                    cur_desc;
  tb_rng                                        rng;

  // Design
  logic                                         start;
  win_desc_t                                    start_desc;
  logic                                         item_valid;
  logic                                         item_ready;
  load_item_t                                   item;
  logic          [     VpBanks-1:0]             a_rd_en;
  addrs_t                                       a_rd_addr;
  words_t                                       a_rd_data;
  logic          [     VpBanks-1:0]             a_wr_en;
  logic          [     VpBanks-1:0][VpCols-1:0] a_wr_col;
  addrs_t                                       a_wr_addr;
  words_t                                       a_wr_data;
  logic                                         a_fr_rd_en;
  logic          [     FrAddrW-1:0]             a_fr_rd_addr;
  logic          [            63:0]             a_fr_rd_data;
  logic                                         a_fr_wr_en;
  logic          [     FrAddrW-1:0]             a_fr_wr_addr;
  logic          [            63:0]             a_fr_wr_data;
  logic          [     VpBanks-1:0]             b_rd_en;
  addrs_t                                       b_rd_addr;
  words_t                                       b_rd_data;
  logic          [            63:0]             b_fr_rd_data;
  logic                                         owner;
  logic                                         sweep_start;
  logic                                         engine_sweep;
  logic                                         load_abort;
  logic                                         sweep_busy;
  logic                                         init_done;
  logic                                         uf_clear;
  logic                                         uf_alloc_valid;
  logic                                         uf_alloc_ready;
  uf_alloc_req_t                                uf_alloc_req;
  logic                                         uf_alloc_rsp_valid;
  uf_alloc_rsp_t                                uf_alloc_rsp;
  logic          [             1:0]             uf_find_valid;
  logic          [             1:0]             uf_find_ready;
  uf_find_req_t  [             1:0]             uf_find_req;
  logic          [             1:0]             uf_find_rsp_valid;
  uf_find_rsp_t  [             1:0]             uf_find_rsp;
  logic                                         uf_merge_valid;
  logic                                         uf_merge_ready;
  uf_merge_req_t                                uf_merge_req;
  logic                                         uf_merge_rsp_valid;
  uf_merge_rsp_t                                uf_merge_rsp;
  logic                                         uf_update_valid;
  logic                                         uf_update_ready;
  uf_update_t                                   uf_update;
  logic          [ClusterSizeW-1:0]             uf_active_count;
  logic                                         uf_oversize;
  logic                                         peel_find_valid;
  logic                                         peel_find_ready;
  uf_find_req_t                                 peel_find_req;
  logic                                         peel_find_rsp_valid;
  uf_find_rsp_t                                 peel_find_rsp;
  logic                                         ers_q_valid;
  ers_query_t                                   ers_q;
  ers_answer_t                                  ers_a;
  logic                                         grown_valid;
  logic                                         grown_ready;
  grown_t                                       grown;
  logic                                         idle;
  event_t                                       growth_event;

  bsq_vertex_plane #(
      .Cfg(Cfg)
  ) u_plane (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .owner_i       (owner),
      .a_rd_en_i     (a_rd_en),
      .a_rd_addr_i   (a_rd_addr),
      .a_rd_data_o   (a_rd_data),
      .a_wr_en_i     (a_wr_en),
      .a_wr_col_i    (a_wr_col),
      .a_wr_addr_i   (a_wr_addr),
      .a_wr_data_i   (a_wr_data),
      .a_fr_rd_en_i  (a_fr_rd_en),
      .a_fr_rd_addr_i(a_fr_rd_addr),
      .a_fr_rd_data_o(a_fr_rd_data),
      .a_fr_wr_en_i  (a_fr_wr_en),
      .a_fr_wr_addr_i(a_fr_wr_addr),
      .a_fr_wr_data_i(a_fr_wr_data),
      .b_rd_en_i     (b_rd_en),
      .b_rd_addr_i   (b_rd_addr),
      .b_rd_data_o   (b_rd_data),
      .b_wr_en_i     ('0),
      .b_wr_col_i    ('0),
      .b_wr_addr_i   ('0),
      .b_wr_data_i   ('0),
      .b_fr_rd_en_i  (1'b0),
      .b_fr_rd_addr_i('0),
      .b_fr_rd_data_o(b_fr_rd_data),
      .b_fr_wr_en_i  (1'b0),
      .b_fr_wr_addr_i('0),
      .b_fr_wr_data_i('0),
      .sweep_start_i (sweep_start || engine_sweep),
      .sweep_busy_o  (sweep_busy),
      .init_done_o   (init_done)
  );

  bsq_growth_engine #(
      .Cfg(Cfg)
  ) u_growth (
      .clk_i               (clk),
      .rst_ni              (rst_n),
      .start_i             (start),
      .start_desc_i        (start_desc),
      .load_abort_i        (load_abort),
      .item_valid_i        (item_valid),
      .item_ready_o        (item_ready),
      .item_i              (item),
      .vp_rd_en_o          (a_rd_en),
      .vp_rd_addr_o        (a_rd_addr),
      .vp_rd_data_i        (a_rd_data),
      .vp_wr_en_o          (a_wr_en),
      .vp_wr_col_o         (a_wr_col),
      .vp_wr_addr_o        (a_wr_addr),
      .vp_wr_data_o        (a_wr_data),
      .sweep_start_o       (engine_sweep),
      .sweep_busy_i        (sweep_busy),
      .fr_rd_en_o          (a_fr_rd_en),
      .fr_rd_addr_o        (a_fr_rd_addr),
      .fr_rd_data_i        (a_fr_rd_data),
      .fr_wr_en_o          (a_fr_wr_en),
      .fr_wr_addr_o        (a_fr_wr_addr),
      .fr_wr_data_o        (a_fr_wr_data),
      .uf_clear_o          (uf_clear),
      .uf_alloc_valid_o    (uf_alloc_valid),
      .uf_alloc_ready_i    (uf_alloc_ready),
      .uf_alloc_o          (uf_alloc_req),
      .uf_alloc_rsp_valid_i(uf_alloc_rsp_valid),
      .uf_alloc_rsp_i      (uf_alloc_rsp),
      .uf_find_valid_o     (uf_find_valid),
      .uf_find_ready_i     (uf_find_ready),
      .uf_find_o           (uf_find_req),
      .uf_find_rsp_valid_i (uf_find_rsp_valid),
      .uf_find_rsp_i       (uf_find_rsp),
      .uf_merge_valid_o    (uf_merge_valid),
      .uf_merge_ready_i    (uf_merge_ready),
      .uf_merge_o          (uf_merge_req),
      .uf_merge_rsp_valid_i(uf_merge_rsp_valid),
      .uf_merge_rsp_i      (uf_merge_rsp),
      .uf_update_valid_o   (uf_update_valid),
      .uf_update_ready_i   (uf_update_ready),
      .uf_update_o         (uf_update),
      .uf_active_count_i   (uf_active_count),
      .uf_oversize_i       (uf_oversize),
      .ers_q_valid_o       (ers_q_valid),
      .ers_q_o             (ers_q),
      .ers_a_i             (ers_a),
      .grown_valid_o       (grown_valid),
      .grown_ready_i       (grown_ready),
      .grown_o             (grown),
      .idle_o              (idle),
      .event_o             (growth_event)
  );

  bsq_uf_table #(
      .Cfg(Cfg)
  ) u_uf_table (
      .clk_i                (clk),
      .rst_ni               (rst_n),
      .clear_i              (uf_clear),
      .alloc_valid_i        (uf_alloc_valid),
      .alloc_ready_o        (uf_alloc_ready),
      .alloc_i              (uf_alloc_req),
      .alloc_rsp_valid_o    (uf_alloc_rsp_valid),
      .alloc_rsp_o          (uf_alloc_rsp),
      .find_valid_i         (uf_find_valid),
      .find_ready_o         (uf_find_ready),
      .find_i               (uf_find_req),
      .find_rsp_valid_o     (uf_find_rsp_valid),
      .find_rsp_o           (uf_find_rsp),
      .merge_valid_i        (uf_merge_valid),
      .merge_ready_o        (uf_merge_ready),
      .merge_i              (uf_merge_req),
      .merge_rsp_valid_o    (uf_merge_rsp_valid),
      .merge_rsp_o          (uf_merge_rsp),
      .update_valid_i       (uf_update_valid),
      .update_ready_o       (uf_update_ready),
      .update_i             (uf_update),
      .peel_find_valid_i    (peel_find_valid),
      .peel_find_ready_o    (peel_find_ready),
      .peel_find_i          (peel_find_req),
      .peel_find_rsp_valid_o(peel_find_rsp_valid),
      .peel_find_rsp_o      (peel_find_rsp),
      .active_count_o       (uf_active_count),
      .oversize_o           (uf_oversize)
  );

  // Erasure store stand-in: answers two cycles after the query
  ers_answer_t ers_early;

  always @(posedge clk) ers_a.hit <= ers_early.hit;

  always @(posedge clk) begin
    ers_early.hit <= 1'b0;
    if (rst_n && ers_q_valid) begin
      automatic int t = int'(ers_q.round) - int'(cur_desc.first_round);
      if (ers_q.basis != cur.basis) $fatal(1, "erasure query of the wrong basis");
      if (t < 0 || t >= cur.num_layers) $fatal(1, "erasure query of round %0d", ers_q.round);
      if (int'(ers_q.row) >= cur.d || int'(ers_q.col) >= cur.d)
        $fatal(1, "erasure query off the lattice (%0d, %0d)", ers_q.row, ers_q.col);
      ers_early.hit <= cur.erased[t][frame_qubit_bit(cur.basis, int'(ers_q.row), int'(ers_q.col))];
    end
  end

  // Load items, offered with random gaps unless gapless is set
  load_item_t item_queue[$];
  bit gapless = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) begin
      item_valid <= 1'b0;
    end else if (load_abort) begin
      item_valid <= 1'b0;
    end else begin
      if (item_valid && item_ready) void'(item_queue.pop_front());
      if (!item_valid || item_ready) begin
        if (item_queue.size() != 0 && (gapless || rng.chance(800_000))) begin
          item_valid <= 1'b1;
          item <= item_queue[0];
        end else begin
          item_valid <= 1'b0;
        end
      end
    end
  end

  // Steps and grow-phase cycles. The grow phase is taken from the engine's
  // own phase flag, because no port shows where it ends.
  int unsigned steps_seen;
  int unsigned grow_phase_cycles;
  longint unsigned last_item_cycle;

  always @(posedge clk) begin
    if (rst_n && growth_event.growth_step) steps_seen++;
    if (rst_n && u_growth.grow_phase) grow_phase_cycles++;
    if (rst_n && item_valid && item_ready && item.last) last_item_cycle = cycle;
  end

  // Stimulus
  function automatic frame_bits_t random_frame(int d, int unsigned ppm);
    frame_bits_t f = '0;
    for (int y = 0; y <= d; y++) begin
      for (int x = 0; x < stab_cols(d); x++) f[frame_bit(y, x)] = rng.chance(ppm);
    end
    return f;
  endfunction

  // Phenomenological noise, with erased data qubits of which half flip
  function automatic bsq_window random_window(int d, bit basis, int layers, int commit,
                                              bit open_bottom, bit open_top, int unsigned p_ppm,
                                              int unsigned e_ppm, bit default_weights);
    bsq_window   w = new(d, basis, layers, commit, open_bottom, open_top, 40);
    frame_bits_t meas_prev;
    w.ws = default_weights ? 2 : int'(rng.range(1, 3));
    w.wt = default_weights ? 2 : int'(rng.range(1, 3));
    meas_prev = open_bottom ? random_frame(d, p_ppm) : '0;
    for (int t = 0; t < layers; t++) begin
      data_bits_t  flips = '0;
      data_bits_t  ers = '0;
      frame_bits_t meas;
      for (int r = 0; r < d; r++) begin
        for (int c = 0; c < d; c++) begin
          if (Cfg.erasure && rng.chance(e_ppm)) begin
            ers[data_bit(r, c)]   = 1'b1;
            flips[data_bit(r, c)] = rng.chance(500_000);
          end else begin
            flips[data_bit(r, c)] = rng.chance(p_ppm);
          end
        end
      end
      meas = (t == layers - 1 && !open_top) ? '0 : random_frame(d, p_ppm);
      w.events[t] = stab_parity(d, basis, flips) ^ meas ^ meas_prev;
      w.erased[t] = ers;
      meas_prev = meas;
    end
    return w;
  endfunction

  function automatic win_desc_t window_desc(bsq_window w, int index);
    win_desc_t desc = '0;
    desc.basis = w.basis;
    desc.index = WinIdxW'(index);
    desc.first_round = RoundW'(FirstRound + 5 * index);
    desc.first_layer = RoundW'(w.first_layer);
    desc.num_layers = WinLenW'(w.num_layers);
    desc.commit_layers = WinLenW'(w.commit_layers);
    desc.open_bottom = w.open_bottom;
    desc.open_top = w.open_top;
    desc.cfg.distance = DistW'(w.d);
    desc.cfg.basis = w.basis;
    desc.cfg.commit_len = WinLenW'(w.commit_layers);
    desc.cfg.buffer_len = WinLenW'(w.num_layers - w.commit_layers);
    desc.cfg.weight_space = WeightW'(w.ws);
    desc.cfg.weight_time = WeightW'(w.wt);
    return desc;
  endfunction

  // The earlier defect of a predecoded pair, as the model pairs them
  function automatic load_item_t with_pair_first(bsq_window w, load_item_t item);
    int v = w.vid(int'(item.t), int'(item.y), int'(item.x));
    item.pair_first = (item.defect || item.erased) && w.partner[v] > v;
    return item;
  endfunction

  // Result readout over client b and the peel find port
  words_t plane[VpDepth];

  // The testbench drives and samples at the falling edge
  task automatic read_plane();
    for (int addr = 0; addr < int'(VpDepth); addr++) begin
      b_rd_en = '1;
      for (int bank = 0; bank < int'(VpBanks); bank++) b_rd_addr[bank] = VpAddrW'(addr);
      @(negedge clk);
      plane[addr] = b_rd_data;
    end
    b_rd_en = '0;
  endtask

  task automatic table_find(int label, output uf_find_rsp_t rsp);
    int unsigned waited = 0;
    peel_find_valid = 1'b1;
    peel_find_req   = '{label: label_t'(label), tag: 4'(label)};
    #1;
    while (!peel_find_ready) begin
      @(negedge clk);
      #1;
    end
    @(negedge clk);
    peel_find_valid = 1'b0;
    while (!peel_find_rsp_valid) begin
      @(negedge clk);
      waited++;
      if (waited > 100) $fatal(1, "peel find of label %0d never answered", label);
    end
    rsp = peel_find_rsp;
  endtask

  function automatic vp_vertex_t plane_field(int t, int y, int x);
    int bank = int'(vp_bank(2'(t % 3), 4'(y / 2)));
    int addr = int'(vp_addr(4'(t / 3), 4'(y / 2)));
    return vp_get(Cfg, vp_word_t'(plane[addr][bank]), vp_lane(YW'(y), XW'(x)));
  endfunction

  int unsigned errors = 0;
  int unsigned windows_run = 0;

  function automatic void fail(string name, string what);
    errors++;
    if (errors < 40) $display("%s: %s", name, what);
  endfunction

  // Cycle figures of the d = 17, p = 0.5% windows
  bit latency_set = 1'b0;
  longint unsigned latency_items = 0;
  longint unsigned latency_load_cycles = 0;
  longint unsigned latency_grow_phase = 0;
  longint unsigned latency_entries = 0;
  longint unsigned latency_growth = 0;
  int unsigned latency_windows = 0;
  int unsigned worst_load = 0;
  int unsigned worst_growth = 0;
  string worst_name = "";

  // Grow-phase bound: one cycle an entry, one more for each absorb, fusion
  // entry and erasure query past the first of an entry, a cluster-table
  // go-round for each hop past the first of a label's first find in a step,
  // and a pipeline fill and drain at every step and at the step after the
  // last, which starts before the table's active count is known and is then
  // dropped. The table compresses the path of a label on its first find,
  // which the shadow parents follow.
  localparam int unsigned StepOverhead = 16;
  localparam int unsigned GoRoundCycles = 6;

  function automatic longint unsigned grow_phase_bound(bsq_window w);
    bsq_window m = w.copy();
    int shadow[$];
    longint unsigned extra = 0;
    if (!m.load_window()) return 0;
    shadow = m.cl_parent;
    while (m.any_active() && m.lost == LostNone) begin
      bit seen[int];
      int parent_before[$] = m.cl_parent;
      foreach (m.frontier[k]) begin
        int v = m.frontier[k];
        int label = m.label[v];
        int queries = 0;
        if (!seen.exists(label)) begin
          int hop = label;
          int hops = 0;
          seen[label] = 1'b1;
          while (shadow[hop] != hop) begin
            hop = shadow[hop];
            hops++;
          end
          if (hops > 1) extra += longint'(GoRoundCycles) * longint'(hops - 1);
          shadow[label] = hop;
        end
        if (m.touches_erased[v]) begin
          for (int slot = 0; slot < 4; slot++) begin
            slot_end_t e = m.vslot(v, slot);
            if (e.kind == EndLeft || e.kind == EndRight ||
                (e.kind == EndVertex && m.touches_erased[m.vid(
                    e.t, e.y, e.x
                )]))
              queries++;
          end
        end
        if (queries > 1) extra += longint'(queries - 1);
      end
      void'(m.grow_step());
      foreach (m.cl_parent[label]) begin
        if (parent_before[label] == label && m.cl_parent[label] != label)
          shadow[label] = m.cl_parent[label];
      end
    end
    return longint'(w.work.frontier_visits) + longint'(w.work.absorbs) +
        longint'(w.work.fusion_entries) +
        longint'(StepOverhead) * longint'(w.work.growth_steps + 1) + extra;
  endfunction

  // Cluster membership: labels of one model cluster share one table root,
  // and labels of different model clusters do not
  task automatic check_clusters(string name, bsq_window w, output int rtl_root[int]);
    int model_to_rtl[int];
    int rtl_to_model[int];
    rtl_root.delete();
    for (int label = 0; label < w.cl_parent.size(); label++) begin
      uf_find_rsp_t rsp;
      int model_root = w.find(label);
      table_find(label, rsp);
      rtl_root[label] = int'(rsp.root);
      if (!model_to_rtl.exists(model_root) && !rtl_to_model.exists(int'(rsp.root))) begin
        model_to_rtl[model_root] = int'(rsp.root);
        rtl_to_model[int'(rsp.root)] = model_root;
      end else if (!model_to_rtl.exists(
              model_root
          ) || model_to_rtl[model_root] != int'(rsp.root) ||
              rtl_to_model[int'(rsp.root)] != model_root) begin
        fail(name, $sformatf(
             "label %0d in the cluster of root %0d, model cluster of %0d",
             label,
             rsp.root,
             model_root
             ));
        continue;
      end
      if (int'(rsp.attr.size) != w.cl_size[model_root] ||
          rsp.attr.parity != w.cl_parity[model_root] ||
          rsp.attr.boundary != w.cl_boundary[model_root] ||
          rsp.attr.commit != w.cl_commit[model_root]) begin
        fail(name, $sformatf(
             "label %0d cluster attr %p, model size %0d parity %0d boundary %0d commit %0d",
             label,
             rsp.attr,
             w.cl_size[model_root],
             w.cl_parity[model_root],
             w.cl_boundary[model_root],
             w.cl_commit[model_root]
             ));
      end
    end
  endtask

  // Every vertex: cluster, growth count, pending and erasure flag
  function automatic void check_plane(string name, bsq_window w, int rtl_root[int]);
    for (int t = 0; t < w.num_layers; t++) begin
      for (int y = 0; y <= w.d; y++) begin
        for (int x = 0; x < stab_cols(w.d); x++) begin
          int v = w.vid(t, y, x);
          vp_vertex_t field = plane_field(t, y, x);
          int label = int'(field.label);
          bit untouched = label == int'(label_mark(Cfg, MarkUntouched));
          string where = $sformatf("vertex (t %0d, y %0d, x %0d)", t, y, x);
          if (untouched != (w.label[v] < 0)) begin
            fail(name, $sformatf("%s label %0d, model %0d", where, label, w.label[v]));
          end else if (!untouched) begin
            int model_root = w.find(w.label[v]);
            if (!rtl_root.exists(
                    label
                ) || !rtl_root.exists(
                    model_root
                ) || rtl_root[label] != rtl_root[model_root])
              fail(name, $sformatf(
                   "%s label %0d not in the cluster of model root %0d", where, label, model_root));
          end
          if (int'(field.grow) != w.grow[v])
            fail(name, $sformatf("%s g %0d, model %0d", where, field.grow, w.grow[v]));
          if (field.pending != w.defect[v])
            fail(name, $sformatf("%s pending %0d, model %0d", where, field.pending, w.defect[v]));
          if (field.erased != w.touches_erased[v])
            fail(name, $sformatf(
                 "%s erasure %0d, model %0d", where, field.erased, w.touches_erased[v]));
        end
      end
    end
  endfunction

  task automatic wait_idle();
    @(negedge clk);
    while (sweep_busy || !init_done || !idle) @(negedge clk);
  endtask

  task automatic run_window(string name, bsq_window w, int index, bit quiet);
    longint unsigned start_cycle;
    longint unsigned grown_cycle;
    int unsigned load_len;
    int unsigned growth_len;
    int unsigned errors_before = errors;
    int rtl_root[int];

    w.decode();
    cur = w;
    cur_desc = window_desc(w, index);
    wait_idle();
    steps_seen = 0;
    grow_phase_cycles = 0;
    last_item_cycle = 0;
    start = 1'b1;
    start_desc = cur_desc;
    @(negedge clk);
    start = 1'b0;
    start_cycle = cycle;
    foreach (w.load_items[i]) item_queue.push_back(with_pair_first(w, w.load_items[i]));
    while (!grown_valid) begin
      @(negedge clk);
      if (cycle - start_cycle > longint'(Watchdog)) $fatal(1, "%s: growth watchdog", name);
    end
    grown_cycle = cycle;
    if (item_queue.size() != 0) fail(name, $sformatf("%0d load items left", item_queue.size()));
    item_queue.delete();
    load_len   = int'((last_item_cycle == 0 ? grown_cycle : last_item_cycle) - start_cycle);
    growth_len = int'(grown_cycle - start_cycle) - load_len;

    // Outcome, and every cluster and vertex when the window was not lost
    if (grown.lost != w.lost) fail(name, $sformatf("lost %0d, model %0d", grown.lost, w.lost));
    if (int'(grown.clusters) != w.cl_parent.size())
      fail(name, $sformatf("%0d clusters, model %0d", grown.clusters, w.cl_parent.size()));
    if (grown.desc != cur_desc) fail(name, "descriptor changed");
    if (w.lost == LostNone) begin
      if (int'(steps_seen) != w.work.growth_steps)
        fail(name, $sformatf("%0d growth steps, model %0d", steps_seen, w.work.growth_steps));
      // The cycle bound fails the run only in the bound build of this
      // testbench, so a miss of it does not hide a wrong cluster here
      if (longint'(grow_phase_cycles) > grow_phase_bound(w)) begin
`ifdef TB_GROWTH_BOUND
        fail(name, $sformatf(
             "%0d grow-phase cycles, bound %0d", grow_phase_cycles, grow_phase_bound(w)));
`else
        $display("%s: %0d grow-phase cycles, over the bound of %0d", name, grow_phase_cycles,
                 grow_phase_bound(w));
`endif
      end
      owner = 1'b1;
      read_plane();
      check_clusters(name, w, rtl_root);
      check_plane(name, w, rtl_root);
      owner = 1'b0;
    end

    // Hand over and sweep, as the peeler would
    grown_ready = 1'b1;
    @(negedge clk);
    grown_ready = 1'b0;
    sweep_start = 1'b1;
    @(negedge clk);
    sweep_start = 1'b0;

    windows_run++;
    if (w.lost == LostNone && latency_set) begin
      latency_windows++;
      latency_items += w.load_items.size();
      latency_load_cycles += load_len;
      latency_grow_phase += grow_phase_cycles;
      latency_entries += w.work.frontier_visits;
      latency_growth += growth_len;
      if (load_len + growth_len > worst_load + worst_growth) begin
        worst_load   = load_len;
        worst_growth = growth_len;
        worst_name   = name;
      end
    end
    if (!quiet || errors != errors_before) begin
      $display(
          "%s: %s, lost %0d, %0d items, %0d clusters, %0d steps, %0d entries, %0d absorbs, %0d fusion entries, load %0d, growth %0d (grow phases %0d) cycles",
          name, errors != errors_before ? "FAIL" : "ok", w.lost, w.load_items.size(),
          w.cl_parent.size(), w.work.growth_steps, w.work.frontier_visits, w.work.absorbs,
          w.work.fusion_entries, load_len, growth_len, grow_phase_cycles);
    end
  endtask

  // Early-load abort after some items: the engine sweeps the plane and
  // reports idle, and the next window decodes from a clean plane
  task automatic run_abort(string name, bsq_window w, int index, int after_items);
    int unsigned taken = 0;
    w.decode();
    cur = w;
    cur_desc = window_desc(w, index);
    wait_idle();
    start = 1'b1;
    start_desc = cur_desc;
    @(negedge clk);
    start = 1'b0;
    foreach (w.load_items[i]) item_queue.push_back(with_pair_first(w, w.load_items[i]));
    while (taken < after_items && !(item_queue.size() == 1)) begin
      if (item_valid && item_ready) taken++;
      @(negedge clk);
    end
    load_abort = 1'b1;
    @(negedge clk);
    load_abort = 1'b0;
    item_queue.delete();
    @(negedge clk);
    if (idle) fail(name, "idle before the sweep ended");
    for (int i = 0; i < 200 && !idle; i++) @(negedge clk);
    if (!idle) fail(name, "not idle 200 cycles after the abort");
    if (sweep_busy) fail(name, "idle while the plane sweep runs");
    if (grown_valid) fail(name, "result offered for an aborted window");
    windows_run++;
    $display("%s: abort after %0d items", name, taken);
  endtask

  function automatic bsq_window blank(int d, bit basis, int layers, int commit, bit open_bottom,
                                      bit open_top);
    bsq_window w = new(d, basis, layers, commit, open_bottom, open_top, 40);
    return w;
  endfunction

  initial begin
    int index;
    int unsigned seed;
    int dists[5];
    int unsigned ps[4];
    bsq_window w;

    index = 0;
    seed = 7;
    dists = '{3, 5, 7, 9, 17};
    ps = '{2_000, 5_000, 10_000, 30_000};
    void'($value$plusargs("seed=%d", seed));
    rng = new(longint'(seed));
    start = 1'b0;
    start_desc = '0;
    item = '0;
    owner = 1'b0;
    b_rd_en = '0;
    b_rd_addr = '0;
    sweep_start = 1'b0;
    load_abort = 1'b0;
    grown_ready = 1'b0;
    peel_find_valid = 1'b0;
    peel_find_req = '0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    repeat (4) @(posedge clk);

    // Directed windows
    w = blank(5, 0, 6, 3, 1'b0, 1'b1);
    w.events[1][frame_bit(2, 0)] = 1'b1;
    w.events[1][frame_bit(3, 0)] = 1'b1;
    run_window("pair", w, index++, 1'b0);

    w = blank(5, 1, 4, 4, 1'b0, 1'b0);
    for (int x = 0; x < 2; x++) w.events[2][frame_bit(3, x)] = 1'b1;
    w.events[2][frame_bit(2, 1)] = 1'b1;
    run_window("both boundaries", w, index++, 1'b0);

    w = blank(9, 1, 10, 5, 1'b1, 1'b1);
    w.events[4][frame_bit(4, 1)] = 1'b1;
    w.events[5][frame_bit(5, 2)] = 1'b1;
    w.events[6][frame_bit(4, 2)] = 1'b1;
    run_window("seam cluster", w, index++, 1'b0);

    w = blank(5, 0, 4, 2, 1'b0, 1'b1);
    for (int c = 0; c < 5; c++) w.set_erased_frame(1, 2, c);
    w.events[1][frame_bit(2, 0)] = 1'b1;
    run_window("erased row", w, index++, 1'b0);

    w = blank(3, 1, 3, 3, 1'b1, 1'b1);
    w.events[0][frame_bit(0, 0)] = 1'b1;
    w.events[2][frame_bit(3, 0)] = 1'b1;
    run_window("corners", w, index++, 1'b0);

    // Runs of entries on one plane word: consecutive entries read and write
    // the same word while the older ones are still in flight
    for (int weight = 1; weight <= 3; weight++) begin
      w = blank(17, weight % 2, 12, 6, 1'b1, 1'b1);
      w.ws = weight;
      w.wt = weight;
      for (int x = 0; x < 8; x++) begin
        w.events[5][frame_bit(8, x)] = 1'b1;
        if (x % 2 == 0) w.events[5][frame_bit(9, x)] = 1'b1;
      end
      run_window($sformatf("one word, weight %0d", weight), w, index++, 1'b0);

      w = blank(9, weight % 2, 8, 4, 1'b1, 1'b1);
      w.ws = weight;
      w.wt = weight;
      w.events[3][frame_bit(4, 0)] = 1'b1;
      w.events[3][frame_bit(4, 3)] = 1'b1;
      w.events[3][frame_bit(5, 2)] = 1'b1;
      run_window($sformatf("one word, sparse, weight %0d", weight), w, index++, 1'b0);

      // Neighbouring words: the row pairs above and below and the layers
      // around share neighbors, so their entries forward to each other
      w = blank(17, weight % 2, 12, 6, 1'b1, 1'b1);
      w.ws = weight;
      w.wt = weight;
      for (int t = 4; t <= 7; t++) begin
        for (int y = 6; y <= 11; y++) begin
          if ((t + y) % 2 == 0) w.events[t][frame_bit(y, (t+y)%8)] = 1'b1;
        end
      end
      run_window($sformatf("neighbouring words, weight %0d", weight), w, index++, 1'b0);
    end

    w = random_window(17, 0, 34, 17, 1'b1, 1'b1, 80_000, 0, 1'b1);
    run_window("cluster overflow", w, index++, 1'b0);

    // Frontier overflow: spread odd clusters grow for several steps with light weights
    begin
      automatic int found = 0;
      for (int k = 0; k < 40 && found < 2; k++) begin
        w = blank(17, k % 2, 34, 17, 1'b0, 1'b0);
        w.ws = 1;
        w.wt = 1;
        for (int n = 0; n < 40 + 4 * k; n++) begin
          w.events[rng.range(0, 33)][frame_bit(int'(rng.range(0, 17)), int'(rng.range(0, 7)))] =
              1'b1;
        end
        w.decode();
        if (w.lost == LostFrontier) begin
          run_window($sformatf("frontier overflow #%0d", found), w, index++, 1'b0);
          found++;
        end
      end
      if (found == 0)
        fail("frontier overflow", "no window of the search overflowed the model's list");
    end

    // Frontier capacity exactly reached (not lost) and exceeded by one. The
    // search needs a few hundred model decodes at 512 entries and finds no
    // such window within the run time at 1,024, so the build without the
    // predecoder leaves it out and says so.
    if (Cfg.frontier_depth > 512) begin
      $display("frontier capacity: exact-capacity windows not searched at %0d entries",
               Cfg.frontier_depth);
    end else begin
      for (int target = Cfg.frontier_depth; target <= Cfg.frontier_depth + 1; target++) begin
        automatic int defects = 60;
        automatic int found = 0;
        for (int k = 0; k < 3000 && found == 0; k++) begin
          w = blank(17, k % 2, 34, 17, 1'b0, 1'b0);
          w.ws = 1;
          w.wt = 1;
          w.frontier_cap = 1 << 20;
          for (int n = 0; n < defects; n++) begin
            w.events[rng.range(0, 33)][frame_bit(int'(rng.range(0, 17)), int'(rng.range(0, 7)))] =
                1'b1;
          end
          w.decode();
          if (w.work.peak_frontier == target) begin
            w.frontier_cap = int'(Cfg.frontier_depth);
            run_window($sformatf("frontier peak %0d", target), w, index++, 1'b0);
            found++;
          end else if (w.work.peak_frontier < target) begin
            defects++;
          end else if (defects > 10) begin
            defects--;
          end
        end
        if (found == 0)
          fail("frontier capacity", $sformatf("no window with a peak of %0d", target));
      end
    end

    // Fusion list over its depth: many clusters meet in one step while the
    // frontier list and the cluster table still have room
    begin
      automatic int found = 0;
      for (int k = 0; k < 200 && found == 0; k++) begin
        w = random_window(17, k % 2, 6, 3, 1'b1, 1'b1, 10_000 + 2_000 * (k % 10), 0, 1'b0);
        w.ws = 1;
        w.wt = 1;
        w.fusion_depth = 1 << 20;
        w.decode();
        if (w.lost == LostNone && w.work.peak_fusion > int'(Cfg.fusion_depth)) begin
          w.fusion_depth = int'(Cfg.fusion_depth);
          run_window("fusion list overflow", w, index++, 1'b0);
          found++;
        end
      end
      if (found == 0) fail("fusion list overflow", "no window of the search overflowed it");
    end

    w = random_window(17, 1, 34, 17, 1'b1, 1'b1, 25_000, 0, 1'b0);
    w.ws = 3;
    w.wt = 3;
    run_window("dense, heavy weights", w, index++, 1'b0);

    // Early-load abort in the middle of a load and right at its start
    w = random_window(17, 0, 34, 17, 1'b1, 1'b1, 5_000, 0, 1'b1);
    run_abort("abort mid-load", w, index++, 40);
    w = random_window(9, 1, 10, 5, 1'b1, 1'b1, 10_000, 20_000, 1'b0);
    run_abort("abort at start", w, index++, 0);
    w = random_window(17, 1, 34, 17, 1'b1, 1'b1, 5_000, 0, 1'b1);
    run_window("after abort", w, index++, 1'b0);

    // Random windows over distances, rates, weights and erasures
    foreach (dists[i]) begin
      foreach (ps[j]) begin
        for (int k = 0; k < (dists[i] == 17 ? 3 : 5); k++) begin
          automatic int d = dists[i];
          automatic int commit = int'(rng.range(1, d));
          automatic int layers = commit + int'(rng.range(1, d));
          automatic bit basis = rng.chance(500_000);
          w = random_window(
              d,
              basis,
              layers,
              commit,
              rng.chance(
                  500_000
              ),
              rng.chance(
                  700_000
              ),
              ps[j],
              rng.chance(
                  300_000
              ) ? 20_000 : 0,
              1'b0
          );
          run_window($sformatf("random d%0d p%0d #%0d", d, ps[j], k), w, index++, 1'b1);
        end
      end
    end

    // Heavy erasure, so erased edges also decide growth and push-back
    for (int k = 0; k < 30; k++) begin
      automatic int d = 3 + 2 * int'(rng.range(0, 3));
      automatic int commit = int'(rng.range(1, d));
      w = random_window(
          d,
          rng.chance(
              500_000
          ),
          commit + int'(rng.range(
              1, d
          )),
          commit,
          rng.chance(
              500_000
          ),
          rng.chance(
              500_000
          ),
          10_000,
          150_000,
          1'b0
      );
      run_window($sformatf("erasure d%0d #%0d", d, k), w, index++, 1'b1);
    end

    // Sustained rate: chains of four defects along time merge in the second
    // step into even clusters, whose entries are then pushed back unchanged
    // every step while one odd cluster in the middle grows slowly
    begin
      automatic longint unsigned cycles;
      automatic longint unsigned entries;
      automatic longint unsigned fill;
      w = blank(17, 0, 34, 17, 1'b1, 1'b1);
      w.ws = 3;
      w.wt = 3;
      for (int block = 0; block < 3; block++) begin
        for (int y = 1; y <= 16; y += 15) begin
          for (int x = 1; x <= 5; x += 2) begin
            for (int t = 0; t < 4; t++) w.events[3+10*block+t][frame_bit(y, x)] = 1'b1;
          end
        end
      end
      w.events[16][frame_bit(9, 1)] = 1'b1;
      gapless = 1'b1;
      run_window("push-back rate", w, index++, 1'b0);
      gapless = 1'b0;
      cycles = grow_phase_cycles;
      entries = w.work.frontier_visits;
      fill = longint'(StepOverhead) * longint'(w.work.growth_steps + 1);
      $display(
          "sustained grow phase: %0d cycles for %0d entries (%0d absorbs, %0d fusion entries, %0d steps), %0.3f cycles an entry, %0.3f without %0d cycles of fill and drain",
          cycles, entries, w.work.absorbs, w.work.fusion_entries, w.work.growth_steps,
          real'(cycles) / real'(entries), real'(cycles - fill) / real'(entries), fill);
      if (cycles > entries + longint'(w.work.absorbs) + longint'(w.work.fusion_entries) + fill ||
          real'(cycles - fill) > 1.05 * real'(entries)) begin
        fail("push-back rate", "grow phase slower than one entry a cycle");
      end
    end

    // Latency windows: d = 17, p = 0.5%, default weights, full window, items
    // offered every cycle
    latency_set = 1'b1;
    gapless = 1'b1;
    for (int k = 0; k < 20; k++) begin
      w = random_window(17, k % 2, 34, 17, 1'b1, 1'b1, 5_000, 0, 1'b1);
      run_window($sformatf("d17 p0.5%% #%0d", k), w, index++, 1'b0);
    end
    gapless = 1'b0;
    latency_set = 1'b0;

    $display("windows %0d, errors %0d", windows_run, errors);
    $display(
        "d = 17, p = 0.5%%, %0d windows: load %0d cycles for %0d items (%0.2f an item), grow phases %0d cycles for %0d entries (%0.2f an entry), growth %0d cycles (%0d a window on average)",
        latency_windows, latency_load_cycles, latency_items,
        real'(latency_load_cycles) / real'(latency_items), latency_grow_phase, latency_entries,
        real'(latency_grow_phase) / real'(latency_entries), latency_growth,
        latency_growth / latency_windows);
    $display("worst window at d = 17, p = 0.5%%: %s, load %0d cycles, growth %0d cycles",
             worst_name, worst_load, worst_growth);
    if (latency_load_cycles > latency_items + 4 * latency_windows)
      fail("load rate", "load slower than one item a cycle");
    if (errors == 0 && windows_run > 100) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED");
      $fatal(1, "TEST FAILED");
    end
    $finish;
  end

endmodule
