// Decode engine testbench against the reference model's window decode
module tb_engine;
  import bsq_pkg::*;
  import bsq_model_pkg::*;
  import bsq_tb_pkg::tb_rng;

  localparam cfg_t Cfg = CfgDefault;
  localparam int unsigned VpWordW = vp_word_bits(Cfg);
  localparam int unsigned VpCols = vp_cols(Cfg);
  localparam int unsigned FrDepth = int'(Cfg.frontier_depth) / 4;
  localparam int unsigned FrAddrW = $clog2(FrDepth);
  localparam int unsigned LabelW = int'(Cfg.label_w);
  localparam int unsigned Watchdog = 400_000;
  localparam int unsigned FirstRound = 1000;
  localparam int unsigned PeelBudget = 400;

  typedef logic [VpBanks-1:0][VpWordW-1:0] words_t;
  typedef logic [VpBanks-1:0][VpAddrW-1:0] addrs_t;
  typedef logic [VpBanks-1:0][VpCols-1:0] cols_t;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  longint unsigned cycle = 0;

  always #5 clk = !clk;

  always @(posedge clk) cycle <= cycle + 1;

  // Window under test, shared by the responders of both harnesses
  bsq_window                  cur;
  win_desc_t                  cur_desc;
  tb_rng                      rng;
  tb_rng                      stim;
  int unsigned                ready_ppm = 800_000;

  // Peel harness: the peeler on a vertex plane preloaded with the model's state
  // after growth, and a cluster table stand-in that answers finds from the model

  logic                       p_grown_valid;
  logic                       p_grown_ready;
  grown_t                     p_grown;
  logic         [VpBanks-1:0] pa_rd_en;
  addrs_t                     pa_rd_addr;
  words_t                     pa_rd_data;
  logic         [VpBanks-1:0] pa_wr_en;
  addrs_t                     pa_wr_addr;
  words_t                     pa_wr_data;
  logic         [       63:0] pa_fr_rd_data;
  logic         [VpBanks-1:0] pb_rd_en;
  addrs_t                     pb_rd_addr;
  words_t                     pb_rd_data;
  logic         [VpBanks-1:0] pb_wr_en;
  cols_t                      pb_wr_col;
  addrs_t                     pb_wr_addr;
  words_t                     pb_wr_data;
  logic                       pb_fr_rd_en;
  logic         [FrAddrW-1:0] pb_fr_rd_addr;
  logic         [       63:0] pb_fr_rd_data;
  logic                       pb_fr_wr_en;
  logic         [FrAddrW-1:0] pb_fr_wr_addr;
  logic         [       63:0] pb_fr_wr_data;
  logic                       p_sweep_busy;
  logic                       p_init_done;
  logic                       p_find_valid;
  logic                       p_find_ready;
  uf_find_req_t               p_find_req;
  logic                       p_find_rsp_valid;
  uf_find_rsp_t               p_find_rsp;
  logic                       p_ers_q_valid;
  ers_query_t                 p_ers_q;
  ers_answer_t                p_ers_a;
  logic                       p_edge_valid;
  logic                       p_edge_ready;
  edge_t                      p_edge;
  logic                       p_active;
  logic                       p_done;
  logic                       p_idle;

  assign pa_rd_en   = '0;
  assign pa_rd_addr = '0;

  bsq_vertex_plane #(
      .Cfg(Cfg)
  ) u_plane_p (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .owner_i       (p_active),
      .a_rd_en_i     (pa_rd_en),
      .a_rd_addr_i   (pa_rd_addr),
      .a_rd_data_o   (pa_rd_data),
      .a_wr_en_i     (pa_wr_en),
      .a_wr_col_i    ('1),
      .a_wr_addr_i   (pa_wr_addr),
      .a_wr_data_i   (pa_wr_data),
      .a_fr_rd_en_i  (1'b0),
      .a_fr_rd_addr_i('0),
      .a_fr_rd_data_o(pa_fr_rd_data),
      .a_fr_wr_en_i  (1'b0),
      .a_fr_wr_addr_i('0),
      .a_fr_wr_data_i('0),
      .b_rd_en_i     (pb_rd_en),
      .b_rd_addr_i   (pb_rd_addr),
      .b_rd_data_o   (pb_rd_data),
      .b_wr_en_i     (pb_wr_en),
      .b_wr_col_i    (pb_wr_col),
      .b_wr_addr_i   (pb_wr_addr),
      .b_wr_data_i   (pb_wr_data),
      .b_fr_rd_en_i  (pb_fr_rd_en),
      .b_fr_rd_addr_i(pb_fr_rd_addr),
      .b_fr_rd_data_o(pb_fr_rd_data),
      .b_fr_wr_en_i  (pb_fr_wr_en),
      .b_fr_wr_addr_i(pb_fr_wr_addr),
      .b_fr_wr_data_i(pb_fr_wr_data),
      .sweep_start_i (p_done),
      .sweep_busy_o  (p_sweep_busy),
      .init_done_o   (p_init_done)
  );

  bsq_peeler #(
      .Cfg(Cfg)
  ) u_peeler_p (
      .clk_i              (clk),
      .rst_ni             (rst_n),
      .grown_valid_i      (p_grown_valid),
      .grown_ready_o      (p_grown_ready),
      .grown_i            (p_grown),
      .vp_rd_en_o         (pb_rd_en),
      .vp_rd_addr_o       (pb_rd_addr),
      .vp_rd_data_i       (pb_rd_data),
      .vp_wr_en_o         (pb_wr_en),
      .vp_wr_col_o        (pb_wr_col),
      .vp_wr_addr_o       (pb_wr_addr),
      .vp_wr_data_o       (pb_wr_data),
      .fr_rd_en_o         (pb_fr_rd_en),
      .fr_rd_addr_o       (pb_fr_rd_addr),
      .fr_rd_data_i       (pb_fr_rd_data),
      .fr_wr_en_o         (pb_fr_wr_en),
      .fr_wr_addr_o       (pb_fr_wr_addr),
      .fr_wr_data_o       (pb_fr_wr_data),
      .uf_find_valid_o    (p_find_valid),
      .uf_find_ready_i    (p_find_ready),
      .uf_find_o          (p_find_req),
      .uf_find_rsp_valid_i(p_find_rsp_valid),
      .uf_find_rsp_i      (p_find_rsp),
      .ers_q_valid_o      (p_ers_q_valid),
      .ers_q_o            (p_ers_q),
      .ers_a_i            (p_ers_a),
      .edge_valid_o       (p_edge_valid),
      .edge_ready_i       (p_edge_ready),
      .edge_o             (p_edge),
      .active_o           (p_active),
      .abandoned_i        (1'b0),
      .done_o             (p_done),
      .idle_o             (p_idle)
  );

  // Cluster table stand-in. Answers come back in order, by default after 2 to
  // 5 cycles with a random ready. With table timing they take the cluster
  // table's latency: five cycles, five more for every hop past the first.
  typedef struct {
    longint unsigned due;
    uf_find_rsp_t    rsp;
  } pending_find_t;

  pending_find_t find_queue[$];
  bit table_timing = 1'b0;
  longint unsigned last_due = 0;

  function automatic int hops(bsq_window w, int label);
    int n = 0;
    while (w.cl_parent[label] != label) begin
      label = w.cl_parent[label];
      n++;
    end
    return n;
  endfunction

  function automatic uf_attr_t model_attr(bsq_window w, int root);
    uf_attr_t attr;
    attr = '0;
    attr.size = ClusterSizeW'(w.cl_size[root]);
    attr.parity = w.cl_parity[root];
    attr.boundary = w.cl_boundary[root];
    attr.commit = w.cl_commit[root];
    return attr;
  endfunction

  always @(posedge clk) begin
    p_find_rsp_valid <= 1'b0;
    if (!rst_n) begin
      p_find_ready <= 1'b0;
      find_queue.delete();
    end else begin
      if (p_find_valid && p_find_ready) begin
        pending_find_t entry;
        int label;
        int root;
        int go_rounds;
        label = int'(p_find_req.label);
        if (label >= cur.cl_parent.size())
          $fatal(1, "peeler asked for label %0d of %0d", label, cur.cl_parent.size());
        root = cur.find(label);
        entry.rsp = '{
            label: p_find_req.label,
            root: label_t'(root),
            attr: model_attr(cur, root),
            tag: p_find_req.tag
        };
        go_rounds = (hops(cur, label) > 1) ? hops(cur, label) - 1 : 0;
        if (table_timing) entry.due = cycle + 5 + 5 * longint'(go_rounds);
        else entry.due = cycle + 2 + longint'(rng.below(4));
        if (entry.due <= last_due) entry.due = last_due + 1;
        last_due = entry.due;
        find_queue.push_back(entry);
      end
      if (find_queue.size() != 0 && find_queue[0].due <= cycle) begin
        p_find_rsp_valid <= 1'b1;
        p_find_rsp <= find_queue.pop_front().rsp;
      end
      p_find_ready <= table_timing || rng.chance(750_000);
    end
  end

  // The peel unit test builds this testbench without the engine harness, so
  // it needs neither the growth engine nor the cluster table
`ifndef TB_PEEL_ONLY
  // Engine harness: growth engine, cluster table, vertex plane and peeler

  logic                             e_start;
  win_desc_t                        e_start_desc;
  logic                             e_item_valid;
  logic                             e_item_ready;
  load_item_t                       e_item;
  logic          [     VpBanks-1:0] ea_rd_en;
  addrs_t                           ea_rd_addr;
  words_t                           ea_rd_data;
  logic          [     VpBanks-1:0] ea_wr_en;
  cols_t                            ea_wr_col;
  addrs_t                           ea_wr_addr;
  words_t                           ea_wr_data;
  logic                             ea_fr_rd_en;
  logic          [     FrAddrW-1:0] ea_fr_rd_addr;
  logic          [            63:0] ea_fr_rd_data;
  logic                             ea_fr_wr_en;
  logic          [     FrAddrW-1:0] ea_fr_wr_addr;
  logic          [            63:0] ea_fr_wr_data;
  logic          [     VpBanks-1:0] eb_rd_en;
  addrs_t                           eb_rd_addr;
  words_t                           eb_rd_data;
  logic          [     VpBanks-1:0] eb_wr_en;
  cols_t                            eb_wr_col;
  addrs_t                           eb_wr_addr;
  words_t                           eb_wr_data;
  logic                             eb_fr_rd_en;
  logic          [     FrAddrW-1:0] eb_fr_rd_addr;
  logic          [            63:0] eb_fr_rd_data;
  logic                             eb_fr_wr_en;
  logic          [     FrAddrW-1:0] eb_fr_wr_addr;
  logic          [            63:0] eb_fr_wr_data;
  logic                             e_sweep_busy;
  logic                             e_growth_sweep;
  logic                             e_init_done;
  logic                             uf_clear;
  logic                             uf_alloc_valid;
  logic                             uf_alloc_ready;
  uf_alloc_req_t                    uf_alloc_req;
  logic                             uf_alloc_rsp_valid;
  uf_alloc_rsp_t                    uf_alloc_rsp;
  logic          [             1:0] uf_find_valid;
  logic          [             1:0] uf_find_ready;
  uf_find_req_t  [             1:0] uf_find_req;
  logic          [             1:0] uf_find_rsp_valid;
  uf_find_rsp_t  [             1:0] uf_find_rsp;
  logic                             uf_merge_valid;
  logic                             uf_merge_ready;
  uf_merge_req_t                    uf_merge_req;
  logic                             uf_merge_rsp_valid;
  uf_merge_rsp_t                    uf_merge_rsp;
  logic                             uf_update_valid;
  logic                             uf_update_ready;
  uf_update_t                       uf_update;
  logic          [ClusterSizeW-1:0] uf_active_count;
  logic                             uf_oversize;
  logic                             e_peel_find_valid;
  logic                             e_peel_find_ready;
  uf_find_req_t                     e_peel_find_req;
  logic                             e_peel_find_rsp_valid;
  uf_find_rsp_t                     e_peel_find_rsp;
  logic                             g_ers_q_valid;
  ers_query_t                       g_ers_q;
  logic                             e_peel_ers_q_valid;
  ers_query_t                       e_peel_ers_q;
  ers_answer_t                      e_ers_a;
  logic                             e_grown_valid;
  logic                             e_grown_ready;
  grown_t                           e_grown;
  logic                             e_growth_idle;
  event_t                           e_growth_event;
  logic                             e_edge_valid;
  logic                             e_edge_ready;
  edge_t                            e_edge;
  logic                             e_active;
  logic                             e_done;
  logic                             e_idle;

  bsq_vertex_plane #(
      .Cfg(Cfg)
  ) u_plane (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .owner_i       (e_active),
      .a_rd_en_i     (ea_rd_en),
      .a_rd_addr_i   (ea_rd_addr),
      .a_rd_data_o   (ea_rd_data),
      .a_wr_en_i     (ea_wr_en),
      .a_wr_col_i    (ea_wr_col),
      .a_wr_addr_i   (ea_wr_addr),
      .a_wr_data_i   (ea_wr_data),
      .a_fr_rd_en_i  (ea_fr_rd_en),
      .a_fr_rd_addr_i(ea_fr_rd_addr),
      .a_fr_rd_data_o(ea_fr_rd_data),
      .a_fr_wr_en_i  (ea_fr_wr_en),
      .a_fr_wr_addr_i(ea_fr_wr_addr),
      .a_fr_wr_data_i(ea_fr_wr_data),
      .b_rd_en_i     (eb_rd_en),
      .b_rd_addr_i   (eb_rd_addr),
      .b_rd_data_o   (eb_rd_data),
      .b_wr_en_i     (eb_wr_en),
      .b_wr_col_i    (eb_wr_col),
      .b_wr_addr_i   (eb_wr_addr),
      .b_wr_data_i   (eb_wr_data),
      .b_fr_rd_en_i  (eb_fr_rd_en),
      .b_fr_rd_addr_i(eb_fr_rd_addr),
      .b_fr_rd_data_o(eb_fr_rd_data),
      .b_fr_wr_en_i  (eb_fr_wr_en),
      .b_fr_wr_addr_i(eb_fr_wr_addr),
      .b_fr_wr_data_i(eb_fr_wr_data),
      .sweep_start_i (e_done || e_growth_sweep),
      .sweep_busy_o  (e_sweep_busy),
      .init_done_o   (e_init_done)
  );

  bsq_growth_engine #(
      .Cfg(Cfg)
  ) u_growth (
      .clk_i               (clk),
      .rst_ni              (rst_n),
      .start_i             (e_start),
      .start_desc_i        (e_start_desc),
      .load_abort_i        (1'b0),
      .item_valid_i        (e_item_valid),
      .item_ready_o        (e_item_ready),
      .item_i              (e_item),
      .vp_rd_en_o          (ea_rd_en),
      .vp_rd_addr_o        (ea_rd_addr),
      .vp_rd_data_i        (ea_rd_data),
      .vp_wr_en_o          (ea_wr_en),
      .vp_wr_col_o         (ea_wr_col),
      .vp_wr_addr_o        (ea_wr_addr),
      .vp_wr_data_o        (ea_wr_data),
      .fr_rd_en_o          (ea_fr_rd_en),
      .fr_rd_addr_o        (ea_fr_rd_addr),
      .fr_rd_data_i        (ea_fr_rd_data),
      .fr_wr_en_o          (ea_fr_wr_en),
      .fr_wr_addr_o        (ea_fr_wr_addr),
      .fr_wr_data_o        (ea_fr_wr_data),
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
      .ers_q_valid_o       (g_ers_q_valid),
      .ers_q_o             (g_ers_q),
      .ers_a_i             (e_ers_a),
      .grown_valid_o       (e_grown_valid),
      .grown_ready_i       (e_grown_ready),
      .grown_o             (e_grown),
      .sweep_start_o       (e_growth_sweep),
      .sweep_busy_i        (e_sweep_busy),
      .idle_o              (e_growth_idle),
      .event_o             (e_growth_event)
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
      .peel_find_valid_i    (e_peel_find_valid),
      .peel_find_ready_o    (e_peel_find_ready),
      .peel_find_i          (e_peel_find_req),
      .peel_find_rsp_valid_o(e_peel_find_rsp_valid),
      .peel_find_rsp_o      (e_peel_find_rsp),
      .active_count_o       (uf_active_count),
      .oversize_o           (uf_oversize)
  );

  bsq_peeler #(
      .Cfg(Cfg)
  ) u_peeler (
      .clk_i              (clk),
      .rst_ni             (rst_n),
      .grown_valid_i      (e_grown_valid),
      .grown_ready_o      (e_grown_ready),
      .grown_i            (e_grown),
      .vp_rd_en_o         (eb_rd_en),
      .vp_rd_addr_o       (eb_rd_addr),
      .vp_rd_data_i       (eb_rd_data),
      .vp_wr_en_o         (eb_wr_en),
      .vp_wr_col_o        (eb_wr_col),
      .vp_wr_addr_o       (eb_wr_addr),
      .vp_wr_data_o       (eb_wr_data),
      .fr_rd_en_o         (eb_fr_rd_en),
      .fr_rd_addr_o       (eb_fr_rd_addr),
      .fr_rd_data_i       (eb_fr_rd_data),
      .fr_wr_en_o         (eb_fr_wr_en),
      .fr_wr_addr_o       (eb_fr_wr_addr),
      .fr_wr_data_o       (eb_fr_wr_data),
      .uf_find_valid_o    (e_peel_find_valid),
      .uf_find_ready_i    (e_peel_find_ready),
      .uf_find_o          (e_peel_find_req),
      .uf_find_rsp_valid_i(e_peel_find_rsp_valid),
      .uf_find_rsp_i      (e_peel_find_rsp),
      .ers_q_valid_o      (e_peel_ers_q_valid),
      .ers_q_o            (e_peel_ers_q),
      .ers_a_i            (e_ers_a),
      .edge_valid_o       (e_edge_valid),
      .edge_ready_i       (e_edge_ready),
      .edge_o             (e_edge),
      .active_o           (e_active),
      .abandoned_i        (1'b0),
      .done_o             (e_done),
      .idle_o             (e_idle)
  );

`endif

  // Erasure ring stand-in, answering two cycles after the query

  function automatic bit erased_at(ers_query_t q);
    int t = int'(q.round) - int'(cur_desc.first_round);
    if (q.basis != cur.basis)
      $fatal(1, "erasure query of basis %0d in a basis-%0d window", q.basis, cur.basis);
    if (t < 0 || t >= cur.num_layers)
      $fatal(1, "erasure query of round %0d outside the window", q.round);
    if (int'(q.row) >= cur.d || int'(q.col) >= cur.d) $fatal(1, "erasure query off the lattice");
    return cur.erased[t][frame_qubit_bit(cur.basis, int'(q.row), int'(q.col))];
  endfunction

  int unsigned peel_queries;
  bit p_ers_first;
  bit e_ers_first;

  always @(posedge clk) begin
    p_ers_first <= 1'b0;
    e_ers_first <= 1'b0;
    p_ers_a.hit <= p_ers_first;
`ifndef TB_PEEL_ONLY
    e_ers_a.hit <= e_ers_first;
`endif
    if (rst_n && p_ers_q_valid) begin
      if (!p_active) $fatal(1, "erasure query while the peeler is not active");
      p_ers_first <= erased_at(p_ers_q);
      peel_queries++;
    end
`ifndef TB_PEEL_ONLY
    if (rst_n && e_active && e_peel_ers_q_valid) e_ers_first <= erased_at(e_peel_ers_q);
    if (rst_n && !e_active && g_ers_q_valid) e_ers_first <= erased_at(g_ers_q);
`endif
  end

`ifndef TB_PEEL_ONLY
  // Load items, offered with random gaps
  load_item_t item_queue[$];

  always @(posedge clk) begin
    if (!rst_n) begin
      e_item_valid <= 1'b0;
    end else begin
      if (e_item_valid && e_item_ready) void'(item_queue.pop_front());
      if (!e_item_valid || e_item_ready) begin
        if (item_queue.size() != 0 && rng.chance(900_000)) begin
          e_item_valid <= 1'b1;
          e_item <= item_queue[0];
        end else begin
          e_item_valid <= 1'b0;
        end
      end
    end
  end

`endif

  edge_t p_got[$];
  edge_t e_got[$];
  bit p_sink_done;
  bit e_sink_done;

  always @(posedge clk) begin
    if (!rst_n) begin
      p_edge_ready <= 1'b0;
`ifndef TB_PEEL_ONLY
      e_edge_ready <= 1'b0;
`endif
    end else begin
      if (p_edge_valid && p_edge_ready) begin
        if (p_sink_done) $fatal(1, "peel harness: edge item after the done item");
        p_got.push_back(p_edge);
        if (p_edge.done) p_sink_done = 1'b1;
      end
`ifndef TB_PEEL_ONLY
      if (e_edge_valid && e_edge_ready) begin
        if (e_sink_done) $fatal(1, "engine harness: edge item after the done item");
        e_got.push_back(e_edge);
        if (e_edge.done) e_sink_done = 1'b1;
      end
      e_edge_ready <= rng.chance(ready_ppm);
`endif
      p_edge_ready <= rng.chance(ready_ppm);
    end
  end

  // Peeler paths seen in the peel harness, printed at the end so that a run
  // shows which of them it reached
  int unsigned seen_steps;
  int unsigned seen_short;
  int unsigned seen_partial;
  int unsigned seen_erasure;
  int unsigned seen_wait;
  int unsigned seen_collide;
  int unsigned seen_forward;
  int unsigned seen_ram_fetch;
  int unsigned seen_overlap;

  always @(posedge clk) begin
    if (rst_n && p_active) begin
      if (u_peeler_p.u_walk.issue) seen_steps++;
      if (u_peeler_p.u_walk.commit && u_peeler_p.u_walk.e_op_q.kind.name() == "OpShort")
        seen_short++;
      if (u_peeler_p.u_walk.commit && u_peeler_p.u_walk.searching && u_peeler_p.u_walk.more)
        seen_partial++;
      if (u_peeler_p.u_walk.ers_start) seen_erasure++;
      if (u_peeler_p.u_walk.e_valid_q && u_peeler_p.u_walk.searching && !u_peeler_p.u_walk.guard_ok)
        seen_wait++;
      if (u_peeler_p.u_walk.issue_valid && u_peeler_p.u_walk.collide) seen_collide++;
      for (int b = 0; b < int'(VpBanks); b++) begin
        if (u_peeler_p.u_walk.c_valid_q && u_peeler_p.u_walk.wr_en[b] &&
            u_peeler_p.u_walk.c_op_q.ctx.rd_en[b] &&
            u_peeler_p.u_walk.c_op_q.ctx.rd_addr[b] == u_peeler_p.u_walk.e_op_q.ctx.rd_addr[b])
          seen_forward++;
      end
      if (u_peeler_p.u_walk.fr_rd_en_o) seen_ram_fetch++;
      if (u_peeler_p.u_walk.issue && u_peeler_p.u_walk.rev_active_q &&
          u_peeler_p.u_walk.issue_op.kind.name() == "OpBfs")
        seen_overlap++;
    end
  end
  // Peel cycles by what the walker waits for, printed for the budget runs
  int unsigned wait_scan;
  int unsigned wait_lookup;
  int unsigned cycles_issue;
  int unsigned scan_reads;
  int unsigned scan_blocked;

  always @(posedge clk) begin
    if (rst_n && p_active) begin
      if (u_peeler_p.u_walk.start_wr_q == u_peeler_p.u_walk.start_done_q &&
          !u_peeler_p.u_walk.bfs_active_q && !u_peeler_p.u_walk.rev_active_q &&
          !u_peeler_p.u_walk.e_valid_q)
        wait_scan++;
      if (u_peeler_p.u_walk.ers_busy || u_peeler_p.u_walk.find_busy) wait_lookup++;
      if (u_peeler_p.u_walk.issue) cycles_issue++;
      if (u_peeler_p.u_scan.read) scan_reads++;
      if (u_peeler_p.u_scan.reading_q && !u_peeler_p.u_scan.read) scan_blocked++;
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

  // Phenomenological noise: data flips at p, measurement flips at p, and data
  // qubits erased at e_ppm, of which half carry a flip
  function automatic bsq_window random_window(int d, bit basis, int layers, int commit,
                                              bit open_bottom, bit open_top, int first_layer,
                                              int unsigned p_ppm, int unsigned e_ppm);
    bsq_window   w = new(d, basis, layers, commit, open_bottom, open_top, first_layer);
    frame_bits_t meas_prev;
    w.ws = int'(stim.range(1, 3));
    w.wt = int'(stim.range(1, 3));
    if (stim.chance(500_000)) begin
      w.ws = 2;
      w.wt = 2;
    end
    meas_prev = open_bottom ? random_frame(d, p_ppm) : '0;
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
    desc.first_round = RoundW'(FirstRound + 7 * index);
    desc.first_layer = RoundW'(w.first_layer);
    desc.num_layers = WinLenW'(w.num_layers);
    desc.commit_layers = WinLenW'(w.commit_layers);
    desc.open_bottom = w.open_bottom;
    desc.open_top = w.open_top;
    desc.final_win = w.commit_layers == w.num_layers;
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


  // Vertex plane word as the growth left it in the model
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

  // Checks

  int unsigned errors = 0;
  int unsigned windows_run = 0;
  int unsigned worst_peel = 0;
  string worst_peel_name = "";
  int unsigned worst_grow = 0;
  string worst_grow_name = "";
  bit at_budget = 1'b0;
  int unsigned budget_peel = 0;
  int unsigned budget_peel_engine = 0;
  int unsigned budget_grow_engine = 0;
  int unsigned budget_peel_sum = 0;

  function automatic model_edge_t to_model(edge_t e);
    model_edge_t m;
    m.kind  = e.kind;
    m.layer = int'(e.layer);
    m.row   = int'(e.row);
    m.col   = int'(e.col);
    return m;
  endfunction

  // The edge list must equal the model's, edge for edge and in order
  function automatic int check_edges(string name, bsq_window w, edge_t got[$]);
    int bad = 0;
    model_edge_t listed[$];
    data_bits_t frame = '0;
    frame_bits_t carry = '0;
    bit parity = 1'b0;
    string inv;

    if (got.size() == 0 || !got[$].done) begin
      $display("%s: no done item", name);
      return 1;
    end
    for (int i = 0; i + 1 < got.size(); i++) begin
      if (got[i].done) begin
        $display("%s: done item before the end", name);
        bad++;
      end
    end
    if (got[$].lost != w.lost) begin
      $display("%s: done item lost reason %0d, model %0d", name, got[$].lost, w.lost);
      bad++;
    end
    begin
      edge_t bare = '0;
      bare.done = 1'b1;
      bare.lost = got[$].lost;
      if (got[$] != bare) begin
        $display("%s: done item carries edge fields", name);
        bad++;
      end
    end
    if (w.lost != LostNone) begin
      if (got.size() != 1) begin
        $display("%s: lost window gave %0d edges", name, got.size() - 1);
        bad++;
      end
      return bad;
    end

    for (int i = 0; i + 1 < got.size(); i++) begin
      edge_t e = got[i];
      model_edge_t m = to_model(e);
      int t = m.layer - w.first_layer;
      listed.push_back(m);
      if (i >= w.edges.size()) begin
        $display("%s: edge %0d %s beyond the model's %0d edges", name, i, edge_str(m),
                 w.edges.size());
        bad++;
      end else if (edge_entry(m) != edge_entry(w.edges[i])) begin
        $display("%s: edge %0d is %s, model %s", name, i, edge_str(m), edge_str(w.edges[i]));
        bad++;
      end
      if (e.left_boundary != (e.kind == EdgeSpace && e.col == '0)) begin
        $display("%s: left-boundary flag wrong on %s", name, edge_str(m));
        bad++;
      end
      if (e.carry != (e.kind == EdgeTime && t == w.commit_layers - 1)) begin
        $display("%s: carry flag wrong on %s", name, edge_str(m));
        bad++;
      end
      if (e.lost != LostNone) begin
        $display("%s: lost reason on an edge item", name);
        bad++;
      end
      if (e.kind == EdgeSpace) frame[frame_qubit_bit(w.basis, m.row, m.col)] ^= 1'b1;
      if (e.left_boundary) parity ^= 1'b1;
      if (e.carry) carry[frame_bit(m.row, m.col)] ^= 1'b1;
    end
    if (got.size() - 1 < w.edges.size()) begin
      $display("%s: %0d edges, model %0d, first missing %s", name, got.size() - 1, w.edges.size(),
               edge_str(w.edges[got.size()-1]));
      bad++;
    end
    if (frame != w.frame) begin
      $display("%s: frame differs", name);
      bad++;
    end
    if (parity != w.logical_parity) begin
      $display("%s: logical parity %0d, model %0d", name, parity, w.logical_parity);
      bad++;
    end
    if (carry != w.carry_out) begin
      $display("%s: carry %h, model %h", name, carry, w.carry_out);
      bad++;
    end
    inv = check_invariant(w, listed);
    if (inv != "") begin
      $display("%s: first invariant: %s", name, inv);
      bad++;
    end
    if (bad != 0) $display("%s: window %s", name, w.describe());
    return bad;
  endfunction

  // Runs

  task automatic wait_cycles(int unsigned n);
    repeat (n) @(posedge clk);
  endtask

  // Peel harness run of one window
  task automatic peel_run(string name, bsq_window w, int index);
    longint unsigned begin_cycle;
    longint unsigned accept_cycle;
    int unsigned peel;
    int bad;

    cur = w;
    cur_desc = window_desc(w, index);
    p_got.delete();
    p_sink_done = 1'b0;

    // Preload over client a once the sweep is over
    while (p_sweep_busy || !p_init_done || !p_idle) @(posedge clk);
    for (int addr = 0; addr < int'(VpDepth); addr++) begin
      addrs_t addrs;
      words_t words;
      for (int bank = 0; bank < int'(VpBanks); bank++) begin
        addrs[bank] = VpAddrW'(addr);
        words[bank] = model_word(w, bank, addr);
      end
      pa_wr_en   <= '1;
      pa_wr_addr <= addrs;
      pa_wr_data <= words;
      @(posedge clk);
    end
    pa_wr_en <= '0;
    @(posedge clk);

    p_grown_valid <= 1'b1;
    p_grown <= '{desc: cur_desc, clusters: 10'(w.cl_parent.size()), lost: w.lost};
    begin_cycle = cycle;
    @(posedge clk);
    while (!p_grown_ready) @(posedge clk);
    accept_cycle = cycle;
    p_grown_valid <= 1'b0;
    while (!p_sink_done) begin
      @(posedge clk);
      if (cycle - begin_cycle > longint'(Watchdog)) $fatal(1, "%s: peel watchdog", name);
    end
    peel = int'(cycle - accept_cycle);
    if (at_budget) begin
      $display(
          "%s: %0d cycles waiting for a start, %0d for lookups, %0d steps, %0d scan reads, %0d scan cycles without a read",
          name, wait_scan, wait_lookup, cycles_issue, scan_reads, scan_blocked);
    end
    wait_scan = 0;
    wait_lookup = 0;
    cycles_issue = 0;
    scan_reads = 0;
    scan_blocked = 0;
    bad = check_edges(name, w, p_got);
    errors += bad;
    windows_run++;
    if (at_budget && peel > budget_peel) budget_peel = peel;
    if (at_budget) budget_peel_sum += peel;
    if (peel > worst_peel && w.lost == LostNone) begin
      worst_peel = peel;
      worst_peel_name = name;
    end
    $display(
        "%s: %s, peel %0d cycles, %0d edges; model %0d clusters, %0d peeled, %0d pairs direct, %0d bfs vertices",
        name, (bad != 0) ? "FAIL" : "ok", peel, p_got.size() - 1, w.work.clusters, w.work.peeled,
        w.work.pair_fast, w.work.bfs_vertices);
  endtask

`ifndef TB_PEEL_ONLY
  // Engine harness run of one window
  task automatic engine_run(string name, bsq_window w, int index);
    longint unsigned start_cycle;
    longint unsigned grown_cycle;
    int unsigned grow;
    int unsigned peel;
    int bad;

    cur = w;
    cur_desc = window_desc(w, index);
    e_got.delete();
    e_sink_done = 1'b0;

    while (e_sweep_busy || !e_init_done || !e_idle || !e_growth_idle) @(posedge clk);
    e_start <= 1'b1;
    e_start_desc <= cur_desc;
    @(posedge clk);
    e_start <= 1'b0;
    start_cycle = cycle;
    grown_cycle = 0;
    foreach (w.load_items[i]) begin
      load_item_t item = w.load_items[i];
      int v = w.vid(int'(item.t), int'(item.y), int'(item.x));
      item.pair_first = (item.defect || item.erased) && w.partner[v] > v;
      item_queue.push_back(item);
    end
    while (!e_sink_done) begin
      @(posedge clk);
      if (e_grown_valid && e_grown_ready) grown_cycle = cycle;
      if (cycle - start_cycle > longint'(Watchdog)) $fatal(1, "%s: engine watchdog", name);
    end
    if (item_queue.size() != 0) begin
      $display("%s: %0d load items left over", name, item_queue.size());
      errors++;
      item_queue.delete();
    end
    grow = int'(grown_cycle - start_cycle);
    peel = int'(cycle - grown_cycle);
    bad  = check_edges(name, w, e_got);
    errors += bad;
    windows_run++;
    if (at_budget && peel > budget_peel_engine) budget_peel_engine = peel;
    if (at_budget && grow > budget_grow_engine) budget_grow_engine = grow;
    if (w.lost == LostNone && peel > worst_peel) begin
      worst_peel = peel;
      worst_peel_name = name;
    end
    if (w.lost == LostNone && grow > worst_grow) begin
      worst_grow = grow;
      worst_grow_name = name;
    end
    $display("%s: %s, lost %0d, %0d clusters, %0d edges, load+growth %0d cycles, peel %0d cycles",
             name, (bad != 0) ? "FAIL" : "ok", w.lost, w.cl_parent.size(), e_got.size() - 1, grow,
             peel);
  endtask

`endif

  // The edge sink is slow now and then, so the edge queue fills
  task automatic run_both(string name, bsq_window w, int index, bit engine);
    int unsigned pick;
    pick = rng.below(4);
    ready_ppm = (pick == 0) ? 250_000 : (pick == 1) ? 1_000_000 : 800_000;
    // The budget point takes the requirements' 10% output backpressure
    if (at_budget) ready_ppm = 900_000;
    w.decode();
    peel_run({name, " peel"}, w, index);
`ifndef TB_PEEL_ONLY
    if (engine) engine_run({name, " engine"}, w, index);
`endif
  endtask

  // Directed windows, each checked on the model to hold what it is meant to
  function automatic bit touches_both(bsq_window w);
    int verts = w.num_layers * (w.d + 1) * stab_cols(w.d);
    foreach (w.cl_parent[l]) begin
      bit left = 1'b0;
      bit right = 1'b0;
      if (w.cl_parent[l] != l || !w.cl_commit[l]) continue;
      for (int v = 0; v < verts; v++) begin
        if (w.label[v] < 0 || w.find(w.label[v]) != l) continue;
        for (int slot = 0; slot < 4; slot++) begin
          slot_end_t e = w.vslot(v, slot);
          if (e.kind == EndLeft && w.slot_complete(v, slot)) left = 1'b1;
          if (e.kind == EndRight && w.slot_complete(v, slot)) right = 1'b1;
        end
      end
      if (left && right) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic bit straddles(bsq_window w);
    int verts = w.num_layers * (w.d + 1) * stab_cols(w.d);
    foreach (w.cl_parent[l]) begin
      bit below = 1'b0;
      bit above = 1'b0;
      if (w.cl_parent[l] != l || !w.cl_commit[l]) continue;
      for (int v = 0; v < verts; v++) begin
        if (w.label[v] < 0 || w.find(w.label[v]) != l) continue;
        if (w.vlayer(v) < w.commit_layers) below = 1'b1;
        else above = 1'b1;
      end
      if (below && above) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic void require(string name, bit holds);
    if (!holds) begin
      $display("%s: the stimulus does not hold what the case is meant to test", name);
      errors++;
    end
  endfunction

  function automatic bsq_window blank(int d, bit basis, int layers, int commit, bit open_bottom,
                                      bit open_top);
    bsq_window w = new(d, basis, layers, commit, open_bottom, open_top, 40);
    return w;
  endfunction

  // Committed clusters that are odd, touch a boundary and hold more than one vertex
  function automatic bit odd_at_boundary(bsq_window w);
    foreach (w.cl_parent[l]) begin
      if (w.cl_parent[l] == l && w.cl_commit[l] && w.cl_parity[l] && w.cl_boundary[l] &&
          w.cl_size[l] > 1)
        return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic int odd_singles(bsq_window w);
    int n = 0;
    foreach (w.cl_parent[l]) begin
      if (w.cl_parent[l] == l && w.cl_commit[l] && w.cl_parity[l] && w.cl_size[l] == 1) n++;
    end
    return n;
  endfunction

  initial begin
    int index;
    int unsigned seed;
    int budget;
    int peel_only;
    bit engine;
    int dists[4];
    int unsigned ps[4];
    bsq_window w;

    index = 0;
    seed = 1;
    dists = '{3, 5, 9, 17};
    ps = '{1_000, 5_000, 10_000, 20_000};
    budget = 20;
    peel_only = 0;
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("peel_only=%d", peel_only));
    void'($value$plusargs("budget=%d", budget));
`ifdef TB_PEEL_ONLY
    peel_only = 1;
`endif
    engine = peel_only == 0;
    rng = new(longint'(seed));
    stim = new(longint'(seed) + 64'd1000);
    p_grown_valid = 1'b0;
    p_grown = '0;
    pa_wr_en = '0;
    pa_wr_addr = '0;
    pa_wr_data = '0;
`ifndef TB_PEEL_ONLY
    e_start = 1'b0;
    e_start_desc = '0;
    e_item = '0;
`endif
    wait_cycles(4);
    rst_n <= 1'b1;
    wait_cycles(4);

    // An isolated pair in a committed layer, sent without a search
    w = blank(5, 0, 6, 3, 1'b0, 1'b1);
    w.events[1][frame_bit(2, 0)] = 1'b1;
    w.events[1][frame_bit(3, 0)] = 1'b1;
    run_both("pair", w, index++, engine);
    require("pair", w.work.pair_fast == 1);

    // Three defects in two rows
    w = blank(5, 1, 4, 4, 1'b0, 1'b0);
    for (int x = 0; x < 2; x++) w.events[2][frame_bit(3, x)] = 1'b1;
    w.events[2][frame_bit(2, 1)] = 1'b1;
    run_both("three defects", w, index++, engine);

    // A time pair across the commit boundary (gives a carry)
    w = blank(5, 0, 8, 4, 1'b1, 1'b1);
    w.events[3][frame_bit(2, 1)] = 1'b1;
    w.events[4][frame_bit(2, 1)] = 1'b1;
    run_both("seam pair", w, index++, engine);
    require("seam pair", straddles(w) && w.carry_out != '0);

    // A larger cluster straddling the commit boundary
    w = blank(9, 1, 10, 5, 1'b1, 1'b1);
    w.events[4][frame_bit(4, 1)] = 1'b1;
    w.events[5][frame_bit(5, 2)] = 1'b1;
    w.events[6][frame_bit(4, 2)] = 1'b1;
    run_both("seam cluster", w, index++, engine);
    require("seam cluster", straddles(w) && w.work.bfs_vertices > 2);

    // One defect next to the left boundary: an odd cluster that peels out
    // through its boundary edge
    w = blank(5, 0, 4, 4, 1'b0, 1'b0);
    w.events[1][frame_bit(1, 0)] = 1'b1;
    run_both("odd at boundary", w, index++, engine);
    require("odd at boundary", odd_at_boundary(w));

    // Defects at the left end of every odd row, each with its boundary edge
    // erased: clusters of one vertex that never grow, back to back in the scan
    w = blank(9, 0, 4, 2, 1'b0, 1'b1);
    for (int y = 1; y < 9; y += 2) begin
      w.set_erased_frame(1, y - 1, 0);
      w.events[1][frame_bit(y, 0)] = 1'b1;
    end
    run_both("single vertices", w, index++, engine);
    require("single vertices", odd_singles(w) >= 4);

    // An erased row: the cluster is joined at load through weight-0 edges and
    // touches both side boundaries. Growth alone stops a cluster at the first
    // boundary it meets, so erasure is the way to reach both.
    w = blank(5, 0, 4, 2, 1'b0, 1'b1);
    for (int c = 0; c < 5; c++) w.set_erased_frame(1, 2, c);
    w.events[1][frame_bit(2, 0)] = 1'b1;
    run_both("both boundaries", w, index++, engine);
    require("both boundaries", touches_both(w));

    // A whole erased layer at d = 17 is one cluster of every vertex in it,
    // searched with an erasure lookup on nearly every edge
    w = blank(17, 1, 4, 3, 1'b1, 1'b1);
    for (int r = 0; r < 17; r++) begin
      for (int c = 0; c < 17; c++) w.set_erased_frame(1, r, c);
    end
    w.events[1][frame_bit(9, 3)] = 1'b1;
    run_both("erased layer", w, index++, engine);
    require("erased layer", w.lost == LostNone && w.work.bfs_vertices >= 144);

    // One defect in the middle of a closed d = 17 window grows a cluster of
    // 506 vertices, close to the frontier capacity
    w = blank(17, 0, 6, 6, 1'b0, 1'b0);
    w.ws = 2;
    w.wt = 1;
    w.events[3][frame_bit(9, 3)] = 1'b1;
    run_both("large cluster", w, index++, engine);
    require("large cluster", w.lost == LostNone && w.work.bfs_vertices >= 400);

    // Overflow of the cluster table
    w = random_window(17, 0, 34, 17, 1'b1, 1'b1, 17, 80_000, 0);
    run_both("overflow", w, index++, engine);
    require("overflow", w.lost == LostClusters);

    // One defect in a closed d = 17 window grows a cluster of 1,022 vertices,
    // more than the frontier memory holds, so the window is lost
    w = blank(17, 0, 34, 34, 1'b0, 1'b0);
    w.ws = 2;
    w.wt = 1;
    w.events[17][frame_bit(8, 4)] = 1'b1;
    run_both("oversized cluster", w, index++, engine);
    require("oversized cluster", w.lost == LostFrontier);

    // Latency budget point
    if (budget != 0) begin
      table_timing = 1'b1;
      at_budget = 1'b1;
      for (int k = 0; k < budget; k++) begin
        w = random_window(17, bit'(k % 2), 34, 17, 1'b1, 1'b1, 17 * k, 5_000, 0);
        w.ws = 2;
        w.wt = 2;
        run_both($sformatf("budget #%0d", k), w, index++, engine);
      end
      table_timing = 1'b0;
      at_budget = 1'b0;
    end

    // Heavy erasure, so that many edges join two flagged vertices without
    // being erased themselves
    for (int k = 0; k < 16; k++) begin
      int d;
      d = (k < 8) ? 5 : 9;
      w = random_window(d, bit'(k % 2), d + 2, d / 2 + 1, 1'b1, 1'b1, 3 * k, 10_000, 150_000);
      run_both($sformatf("heavy erasure d%0d #%0d (w %0d/%0d)", d, k, w.ws, w.wt), w, index++,
               engine);
    end

    // Random windows
    foreach (dists[i]) begin
      foreach (ps[j]) begin
        int n;
        n = (dists[i] == 17) ? 5 : 8;
        for (int k = 0; k < n; k++) begin
          int d;
          int commit;
          int buffer;
          bit open_bottom;
          bit open_top;
          int unsigned e_ppm;
          string name;
          d = dists[i];
          commit = int'(stim.range(1, (d < 9) ? d : 17));
          buffer = int'(stim.range(0, (d < 9) ? d : 17));
          open_bottom = stim.chance(500_000);
          open_top = buffer != 0 || stim.chance(500_000);
          e_ppm = stim.chance(500_000) ? 2 * ps[j] : 0;
          w = random_window(
              d,
              bit'(stim.below(
                  2
              )),
              commit + buffer,
              commit,
              open_bottom,
              open_top,
              int'(stim.below(
                  200
              )),
              ps[j],
              e_ppm
          );
          name = $sformatf(
              "d%0d p%0d #%0d (L %0d, K %0d, ob %0d, ot %0d, ers %0d, w %0d/%0d)",
              d,
              ps[j],
              k,
              commit + buffer,
              commit,
              open_bottom,
              open_top,
              e_ppm,
              w.ws,
              w.wt
          );
          run_both(name, w, index++, engine);
        end
      end
    end

    $display("peeler paths: %0d steps, %0d short clusters, %0d partial passes, %0d lookups",
             seen_steps, seen_short, seen_partial, seen_erasure);
    $display("peeler paths: %0d list waits, %0d read collisions, %0d forwards, %0d list fetches",
             seen_wait, seen_collide, seen_forward, seen_ram_fetch);
    $display("peeler paths: %0d search steps beside a reverse pass", seen_overlap);
    if (budget != 0) begin
      $display(
          "budget point, d 17, C = B = 17, p 0.5%%, %0d windows: worst peel %0d cycles (%0d budgeted)",
          budget, engine ? budget_peel_engine : budget_peel, PeelBudget);
      $display("budget point: mean peel with the cluster table stand-in %0d cycles",
               budget_peel_sum / budget);
      if (engine) begin
        $display("budget point: worst peel with the cluster table stand-in %0d cycles",
                 budget_peel);
        $display("budget point: worst load+growth %0d cycles", budget_grow_engine);
      end
    end
    $display("worst peel: %0d cycles (%s)", worst_peel, worst_peel_name);
    if (engine) $display("worst load+growth: %0d cycles (%s)", worst_grow, worst_grow_name);
    $display("%0d window runs, %0d peel erasure queries, %0d errors", windows_run, peel_queries,
             errors);
    if (errors != 0) $fatal(1, "TEST FAILED");
    $display("TEST PASSED");
    $finish;
  end

endmodule
