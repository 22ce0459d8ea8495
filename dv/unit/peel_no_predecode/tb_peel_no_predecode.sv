// Peeler testbench of the build without the predecoder (9-bit labels)
module tb_peel_no_predecode;
  import bsq_pkg::*;
  import bsq_model_pkg::*;
  import bsq_tb_pkg::tb_rng;

  localparam cfg_t Cfg = CfgDefault;
  localparam int unsigned VpWordW = vp_word_bits(Cfg);
  localparam int unsigned VpCols = vp_cols(Cfg);
  localparam int unsigned FrDepth = int'(Cfg.frontier_depth) / 4;
  localparam int unsigned FrAddrW = $clog2(FrDepth);
  localparam int unsigned Watchdog = 200_000;
  localparam int unsigned FirstRound = 500;

  typedef logic [VpBanks-1:0][VpWordW-1:0] words_t;
  typedef logic [VpBanks-1:0][VpAddrW-1:0] addrs_t;
  typedef logic [VpBanks-1:0][VpCols-1:0] cols_t;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  longint unsigned cycle = 0;

  always #5 clk = !clk;

  always @(posedge clk) cycle <= cycle + 1;

  bsq_window cur;
  win_desc_t cur_desc;
  tb_rng rng;
  tb_rng stim;
  int unsigned ready_ppm = 800_000;

  // Plane and peeler
  logic grown_valid;
  logic grown_ready;
  grown_t grown;
  logic [VpBanks-1:0] a_rd_en;
  addrs_t a_rd_addr;
  words_t a_rd_data;
  logic [VpBanks-1:0] a_wr_en;
  addrs_t a_wr_addr;
  words_t a_wr_data;
  logic [63:0] a_fr_rd_data;
  logic [VpBanks-1:0] b_rd_en;
  addrs_t b_rd_addr;
  words_t b_rd_data;
  logic [VpBanks-1:0] b_wr_en;
  cols_t b_wr_col;
  addrs_t b_wr_addr;
  words_t b_wr_data;
  logic b_fr_rd_en;
  logic [FrAddrW-1:0] b_fr_rd_addr;
  logic [63:0] b_fr_rd_data;
  logic b_fr_wr_en;
  logic [FrAddrW-1:0] b_fr_wr_addr;
  logic [63:0] b_fr_wr_data;
  logic sweep_busy;
  logic init_done;
  logic find_valid;
  logic find_ready;
  uf_find_req_t find_req;
  logic find_rsp_valid;
  uf_find_rsp_t find_rsp;
  logic ers_q_valid;
  ers_query_t ers_q;
  ers_answer_t ers_a;
  logic edge_valid;
  logic edge_ready;
  edge_t edge_item;
  logic active;
  logic done;
  logic idle;

  assign a_rd_en   = '0;
  assign a_rd_addr = '0;

  bsq_vertex_plane #(
      .Cfg(Cfg)
  ) u_plane (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .owner_i       (active),
      .a_rd_en_i     (a_rd_en),
      .a_rd_addr_i   (a_rd_addr),
      .a_rd_data_o   (a_rd_data),
      .a_wr_en_i     (a_wr_en),
      .a_wr_col_i    ('1),
      .a_wr_addr_i   (a_wr_addr),
      .a_wr_data_i   (a_wr_data),
      .a_fr_rd_en_i  (1'b0),
      .a_fr_rd_addr_i('0),
      .a_fr_rd_data_o(a_fr_rd_data),
      .a_fr_wr_en_i  (1'b0),
      .a_fr_wr_addr_i('0),
      .a_fr_wr_data_i('0),
      .b_rd_en_i     (b_rd_en),
      .b_rd_addr_i   (b_rd_addr),
      .b_rd_data_o   (b_rd_data),
      .b_wr_en_i     (b_wr_en),
      .b_wr_col_i    (b_wr_col),
      .b_wr_addr_i   (b_wr_addr),
      .b_wr_data_i   (b_wr_data),
      .b_fr_rd_en_i  (b_fr_rd_en),
      .b_fr_rd_addr_i(b_fr_rd_addr),
      .b_fr_rd_data_o(b_fr_rd_data),
      .b_fr_wr_en_i  (b_fr_wr_en),
      .b_fr_wr_addr_i(b_fr_wr_addr),
      .b_fr_wr_data_i(b_fr_wr_data),
      .sweep_start_i (done),
      .sweep_busy_o  (sweep_busy),
      .init_done_o   (init_done)
  );

  bsq_peeler #(
      .Cfg(Cfg)
  ) u_peeler (
      .clk_i              (clk),
      .rst_ni             (rst_n),
      .grown_valid_i      (grown_valid),
      .grown_ready_o      (grown_ready),
      .grown_i            (grown),
      .vp_rd_en_o         (b_rd_en),
      .vp_rd_addr_o       (b_rd_addr),
      .vp_rd_data_i       (b_rd_data),
      .vp_wr_en_o         (b_wr_en),
      .vp_wr_col_o        (b_wr_col),
      .vp_wr_addr_o       (b_wr_addr),
      .vp_wr_data_o       (b_wr_data),
      .fr_rd_en_o         (b_fr_rd_en),
      .fr_rd_addr_o       (b_fr_rd_addr),
      .fr_rd_data_i       (b_fr_rd_data),
      .fr_wr_en_o         (b_fr_wr_en),
      .fr_wr_addr_o       (b_fr_wr_addr),
      .fr_wr_data_o       (b_fr_wr_data),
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
      .abandoned_i        (1'b0),
      .done_o             (done),
      .idle_o             (idle)
  );

  // Cluster table stand-in: answers in order after 2 to 5 cycles, from the model
  typedef struct {
    longint unsigned due;
    uf_find_rsp_t    rsp;
  } pending_find_t;

  pending_find_t find_queue[$];
  longint unsigned last_due = 0;

  always @(posedge clk) begin
    find_rsp_valid <= 1'b0;
    if (!rst_n) begin
      find_ready <= 1'b0;
      find_queue.delete();
    end else begin
      if (find_valid && find_ready) begin
        pending_find_t entry;
        int label;
        int root;
        label = int'(find_req.label);
        if (label >= cur.cl_parent.size())
          $fatal(1, "peeler asked for label %0d of %0d", label, cur.cl_parent.size());
        root = cur.find(label);
        entry.rsp = '{
            label: find_req.label,
            root: label_t'(root),
            attr: '{
                size: ClusterSizeW'(cur.cl_size[root]),
                parity: cur.cl_parity[root],
                boundary: cur.cl_boundary[root],
                commit: cur.cl_commit[root]
            },
            tag: find_req.tag
        };
        entry.due = cycle + 2 + longint'(rng.below(4));
        if (entry.due <= last_due) entry.due = last_due + 1;
        last_due = entry.due;
        find_queue.push_back(entry);
      end
      if (find_queue.size() != 0 && find_queue[0].due <= cycle) begin
        find_rsp_valid <= 1'b1;
        find_rsp <= find_queue.pop_front().rsp;
      end
      find_ready <= rng.chance(750_000);
    end
  end

  // Erasure ring stand-in, answering two cycles after the query
  bit ers_first;

  always @(posedge clk) begin
    ers_first <= 1'b0;
    ers_a.hit <= ers_first;
    if (rst_n && ers_q_valid) begin
      int t;
      t = int'(ers_q.round) - int'(cur_desc.first_round);
      if (t < 0 || t >= cur.num_layers || ers_q.basis != cur.basis)
        $fatal(1, "erasure query outside the window");
      ers_first <= cur.erased[t][frame_qubit_bit(cur.basis, int'(ers_q.row), int'(ers_q.col))];
    end
  end

  // Edge sink
  edge_t got[$];
  bit sink_done;

  always @(posedge clk) begin
    if (!rst_n) begin
      edge_ready <= 1'b0;
    end else begin
      if (edge_valid && edge_ready) begin
        if (sink_done) $fatal(1, "edge item after the done item");
        got.push_back(edge_item);
        if (edge_item.done) sink_done = 1'b1;
      end
      edge_ready <= rng.chance(ready_ppm);
    end
  end

  // Stimulus

  function automatic frame_bits_t random_frame(int d, int unsigned ppm);
    frame_bits_t f = '0;
    for (int y = 0; y <= d; y++) begin
      for (int x = 0; x < stab_cols(d); x++) f[frame_bit(y, x)] = stim.chance(ppm);
    end
    return f;
  endfunction

  function automatic bsq_window random_window(int d, bit basis, int layers, int commit,
                                              int unsigned p_ppm, int unsigned e_ppm);
    bsq_window   w = new(d, basis, layers, commit, 1'b1, 1'b1, int'(stim.below(200)));
    frame_bits_t meas_prev;
    w.ws = int'(stim.range(1, 3));
    w.wt = int'(stim.range(1, 3));
    meas_prev = random_frame(d, p_ppm);
    for (int t = 0; t < layers; t++) begin
      data_bits_t  flips = '0;
      data_bits_t  ers = '0;
      frame_bits_t meas;
      for (int r = 0; r < d; r++) begin
        for (int c = 0; c < d; c++) begin
          if (Cfg.erasure && stim.chance(e_ppm)) begin
            ers[data_bit(r, c)]   = 1'b1;
            flips[data_bit(r, c)] = stim.chance(500_000);
          end else begin
            flips[data_bit(r, c)] = stim.chance(p_ppm);
          end
        end
      end
      meas = random_frame(d, p_ppm);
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
    desc.first_round = RoundW'(FirstRound + 7 * index);
    desc.first_layer = RoundW'(w.first_layer);
    desc.num_layers = WinLenW'(w.num_layers);
    desc.commit_layers = WinLenW'(w.commit_layers);
    desc.open_bottom = w.open_bottom;
    desc.open_top = w.open_top;
    desc.lost = LostNone;
    desc.cfg.distance = DistW'(w.d);
    desc.cfg.basis = w.basis;
    desc.cfg.commit_len = WinLenW'(w.commit_layers);
    desc.cfg.buffer_len = WinLenW'(w.num_layers - w.commit_layers);
    desc.cfg.weight_space = WeightW'(w.ws);
    desc.cfg.weight_time = WeightW'(w.wt);
    desc.cfg.edge_list_en = 1'b1;
    return desc;
  endfunction

  // Plane word as the model's growth left it
  function automatic logic [VpWordW-1:0] model_word(bsq_window w, int bank, int addr);
    vp_lanes_t lanes;
    int pair = 2 * (addr % int'(PairsPerBank)) + (bank % 2);
    int t = 3 * (addr / int'(PairsPerBank)) + bank / 2;
    for (int lane = 0; lane < int'(PairVerts); lane++) begin
      int y = 2 * pair + lane / 8;
      int x = lane % 8;
      lanes[lane] = '0;
      lanes[lane].label = label_mark(Cfg, MarkUntouched);
      if (t < w.num_layers && y <= w.d && x < stab_cols(w.d)) begin
        int v = w.vid(t, y, x);
        if (w.label[v] >= 0) lanes[lane].label = label_t'(w.label[v]);
        lanes[lane].grow = GrowW'(w.grow[v]);
        lanes[lane].pending = w.defect[v];
        lanes[lane].erased = w.touches_erased[v];
      end
    end
    return VpWordW'(vp_pack(Cfg, lanes));
  endfunction

  // The edge list must equal the model's, edge for edge and in order
  function automatic int check_edges(string name, bsq_window w);
    int bad = 0;
    model_edge_t listed[$];
    string inv;
    if (got.size() == 0 || !got[$].done) begin
      $display("%s: no done item", name);
      return 1;
    end
    if (got[$].lost != w.lost) begin
      $display("%s: done item lost reason %0d, model %0d", name, got[$].lost, w.lost);
      bad++;
    end
    if (w.lost != LostNone) return bad + ((got.size() != 1) ? 1 : 0);
    for (int i = 0; i + 1 < got.size(); i++) begin
      model_edge_t m;
      m.kind  = got[i].kind;
      m.layer = int'(got[i].layer);
      m.row   = int'(got[i].row);
      m.col   = int'(got[i].col);
      listed.push_back(m);
      if (got[i].done) begin
        $display("%s: done item before the end", name);
        bad++;
      end else if (i >= w.edges.size()) begin
        $display("%s: edge %0d %s beyond the model's %0d", name, i, edge_str(m), w.edges.size());
        bad++;
      end else if (edge_entry(m) != edge_entry(w.edges[i])) begin
        $display("%s: edge %0d is %s, model %s", name, i, edge_str(m), edge_str(w.edges[i]));
        bad++;
      end
    end
    if (got.size() - 1 != w.edges.size()) begin
      $display("%s: %0d edges, model %0d", name, got.size() - 1, w.edges.size());
      bad++;
    end
    inv = check_invariant(w, listed);
    if (inv != "") begin
      $display("%s: first invariant: %s", name, inv);
      bad++;
    end
    return bad;
  endfunction

  int unsigned errors = 0;
  int unsigned windows_run = 0;
  int unsigned edges_seen = 0;

  task automatic peel_run(string name, bsq_window w, int index);
    longint unsigned begin_cycle;
    int bad;

    w.decode();
    cur = w;
    cur_desc = window_desc(w, index);
    got.delete();
    sink_done = 1'b0;
    ready_ppm = rng.chance(500_000) ? 1_000_000 : 600_000;

    while (sweep_busy || !init_done || !idle) @(posedge clk);
    for (int addr = 0; addr < int'(VpDepth); addr++) begin
      addrs_t addrs;
      words_t words;
      for (int bank = 0; bank < int'(VpBanks); bank++) begin
        addrs[bank] = VpAddrW'(addr);
        words[bank] = model_word(w, bank, addr);
      end
      a_wr_en   <= '1;
      a_wr_addr <= addrs;
      a_wr_data <= words;
      @(posedge clk);
    end
    a_wr_en <= '0;
    @(posedge clk);

    grown_valid <= 1'b1;
    grown <= '{desc: cur_desc, clusters: 10'(w.cl_parent.size()), lost: w.lost};
    begin_cycle = cycle;
    @(posedge clk);
    while (!grown_ready) @(posedge clk);
    grown_valid <= 1'b0;
    while (!sink_done) begin
      @(posedge clk);
      if (cycle - begin_cycle > longint'(Watchdog)) $fatal(1, "%s: peel watchdog", name);
    end
    bad = check_edges(name, w);
    errors += bad;
    windows_run++;
    edges_seen += got.size() - 1;
    $display("%s: %s, %0d edges, %0d cycles", name, (bad != 0) ? "FAIL" : "ok", got.size() - 1,
             cycle - begin_cycle);
  endtask

  initial begin
    int index;
    int unsigned seed;
    bsq_window w;

    index = 0;
    seed  = 7;
    void'($value$plusargs("seed=%d", seed));
    rng = new(longint'(seed));
    stim = new(longint'(seed) + 64'd1000);
    grown_valid = 1'b0;
    grown = '0;
    a_wr_en = '0;
    a_wr_addr = '0;
    a_wr_data = '0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    repeat (4) @(posedge clk);

    // Clusters along the last column at d = 17, whose vertices in the even
    // row of a row pair hold the label that straddles two columns
    for (int k = 0; k < 6; k++) begin
      w = new(17, bit'(k % 2), 8, 4, 1'b1, 1'b1, 30 * k);
      w.ws = 1 + k % 2;
      w.wt = 2;
      for (int y = 1 + k % 2; y < 17; y += 3) w.events[1+k%3][frame_bit(y, 7)] = 1'b1;
      for (int y = 2; y < 17; y += 4) w.events[2][frame_bit(y, 6)] = 1'b1;
      peel_run($sformatf("last column #%0d", k), w, index++);
    end

    // Random windows at d = 17, up to the densest that the cluster table holds
    for (int k = 0; k < 24; k++) begin
      int unsigned p;
      p = (k < 8) ? 5_000 : (k < 16) ? 7_500 : 10_000;
      w = random_window(17, bit'(stim.below(2)), 34, 17, p, (k % 4 == 3) ? 2 * p : 0);
      peel_run($sformatf("d17 p%0d #%0d (w %0d/%0d)", p, k, w.ws, w.wt), w, index++);
    end

    $display("%0d windows, %0d edges, %0d errors", windows_run, edges_seen, errors);
    if (Cfg.label_w != 4'd9) begin
      $display("built with %0d-bit labels, the test needs 9", Cfg.label_w);
      errors++;
    end
    if (errors != 0) $fatal(1, "TEST FAILED");
    $display("TEST PASSED");
    $finish;
  end

endmodule
