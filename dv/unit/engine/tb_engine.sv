// The growth engine with the vertex plane, the predecoder, the cluster table
// and the peeler against the reference model's record edges. The erasure
// store is a behavioural stand-in of this testbench.
module tb_engine;
  import bsq_pkg::*;
  import bsq_model_pkg::*;
  import bsq_tb_pkg::tb_rng;

  localparam cfg_t Cfg = CfgDefault;
  localparam int unsigned ListDepth = list_bank_depth(Cfg);
  localparam int unsigned ListAddrW = $clog2(ListDepth);
  localparam int unsigned Watchdog = 400_000;
  localparam int unsigned FirstRound = 500;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  longint unsigned cycle = 0;

  always #5 clk = !clk;
  always @(posedge clk) cycle <= cycle + 1;

  bsq_window cur;
  win_desc_t cur_desc;
  tb_rng rng;
  int errors = 0;
  int edges_checked = 0;
  int swept_starts = 0;
  int held_items = 0;
  int sweep_restarts = 0;

  // Engine
  logic start;
  win_desc_t start_desc;
  logic item_valid;
  logic item_ready;
  load_item_t item;
  logic pd_in_valid;
  logic pd_in_ready;
  load_item_t pd_in;
  logic pd_out_valid;
  logic pd_out_ready;
  pd_item_t pd_out;
  logic geom_valid;
  vp_geom_t geom;
  logic eng_nbr_valid;
  vp_nbr_req_t eng_nbr_req;
  logic eng_wr_valid;
  vp_wr_t eng_wr;
  logic load_wr_valid;
  vp_wr_t load_wr;
  logic eng_aux_valid;
  vp_aux_req_t eng_aux_req;
  logic eng_sweep;
  logic [ListBanks-1:0] eng_rd_en;
  logic [ListBanks-1:0][ListAddrW-1:0] eng_rd_addr;
  logic [ListBanks-1:0] eng_wr_en;
  logic [ListBanks-1:0][ListAddrW-1:0] eng_wr_addr;
  logic [ListBanks-1:0][ListWordW-1:0] eng_wr_data;
  logic [ListBanks-1:0][ListWordW-1:0] eng_wr_mask;
  logic uf_clear;
  logic uf_alloc_valid;
  logic uf_alloc_ready;
  uf_alloc_req_t uf_alloc_req;
  logic uf_alloc_rsp_valid;
  uf_alloc_rsp_t uf_alloc_rsp;
  logic [1:0] uf_find_valid;
  logic [1:0] uf_find_ready;
  uf_find_req_t [1:0] uf_find_req;
  logic [1:0] uf_find_rsp_valid;
  uf_find_rsp_t [1:0] uf_find_rsp;
  logic uf_merge_valid;
  logic uf_merge_ready;
  uf_merge_req_t uf_merge_req;
  logic uf_merge_rsp_valid;
  uf_merge_rsp_t uf_merge_rsp;
  logic uf_update_valid;
  logic uf_update_ready;
  uf_update_t uf_update;
  logic [ClusterSizeW-1:0] uf_active_count;
  logic eng_ers_valid;
  ers_query_t eng_ers_q;
  ers_answer_t eng_ers_a;
  logic grown_valid;
  logic grown_ready;
  grown_t grown;
  engine_phase_e eng_phase;
  logic eng_idle;
  event_t eng_event;

  // Plane
  logic nbr_valid;
  vp_nbr_req_t nbr_req;
  logic nbr_rsp_valid;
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
  logic sweep_start;
  logic sweep_busy;
  logic [LayerW:0] clear_layers;
  logic init_done;

  // Predecoder
  logic pd_nbr_valid;
  vp_nbr_req_t pd_nbr_req;
  logic pd_idle;

  // Peeler
  logic peel_nbr_valid;
  vp_nbr_req_t peel_nbr_req;
  logic peel_wr_valid;
  vp_wr_t peel_wr;
  logic peel_aux_valid;
  vp_aux_req_t peel_aux_req;
  logic [ListBanks-1:0] peel_rd_en;
  logic [ListBanks-1:0][ListAddrW-1:0] peel_rd_addr;
  logic [ListBanks-1:0] peel_wr_en;
  logic [ListBanks-1:0][ListAddrW-1:0] peel_wr_addr;
  logic [ListBanks-1:0][ListWordW-1:0] peel_wr_data;
  logic [ListBanks-1:0][ListWordW-1:0] peel_wr_mask;
  logic peel_find_valid;
  logic peel_find_ready;
  uf_find_req_t peel_find_req;
  logic peel_find_rsp_valid;
  uf_find_rsp_t peel_find_rsp;
  logic peel_ers_valid;
  ers_query_t peel_ers_q;
  ers_answer_t peel_ers_a;
  logic edge_valid;
  edge_t edge_item;
  logic peel_active;
  logic peel_done;
  logic peel_idle;
  engine_phase_e peel_phase;
  engine_phase_e engine_phase;

  bsq_growth_engine #(
      .Cfg(Cfg)
  ) u_growth (
      .clk_i               (clk),
      .rst_ni              (rst_n),
      .start_i             (start),
      .start_desc_i        (start_desc),
      .reshape_i           (1'b0),
      .load_abort_i        (1'b0),
      .abandoned_i         (1'b0),
      .item_valid_i        (item_valid && item_clear),
      .item_ready_o        (engine_item_ready),
      .item_i              (item),
      .pd_in_valid_o       (pd_in_valid),
      .pd_in_ready_i       (pd_in_ready),
      .pd_in_o             (pd_in),
      .pd_out_valid_i      (pd_out_valid),
      .pd_out_ready_o      (pd_out_ready),
      .pd_out_i            (pd_out),
      .geom_valid_o        (geom_valid),
      .geom_o              (geom),
      .nbr_valid_o         (eng_nbr_valid),
      .nbr_req_o           (eng_nbr_req),
      .nbr_valid_i         (nbr_rsp_valid && eng_asked[VpNbrLatency-1]),
      .nbr_rsp_i           (nbr_rsp),
      .wr_valid_o          (eng_wr_valid),
      .wr_o                (eng_wr),
      .load_wr_valid_o     (load_wr_valid),
      .load_wr_o           (load_wr),
      .aux_valid_o         (eng_aux_valid),
      .aux_ready_i         (aux_ready),
      .aux_req_o           (eng_aux_req),
      .sweep_start_o       (eng_sweep),
      .sweep_busy_i        (sweep_busy),
      .list_rd_en_o        (eng_rd_en),
      .list_rd_addr_o      (eng_rd_addr),
      .list_rd_data_i      (list_rd_data),
      .list_wr_en_o        (eng_wr_en),
      .list_wr_addr_o      (eng_wr_addr),
      .list_wr_data_o      (eng_wr_data),
      .list_wr_mask_o      (eng_wr_mask),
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
      .ers_q_valid_o       (eng_ers_valid),
      .ers_q_o             (eng_ers_q),
      .ers_a_i             (eng_ers_a),
      .grown_valid_o       (grown_valid),
      .grown_ready_i       (grown_ready),
      .grown_o             (grown),
      .phase_o             (eng_phase),
      .idle_o              (eng_idle),
      .event_o             (eng_event)
  );

  bsq_predecoder #(
      .Cfg(Cfg)
  ) u_predecoder (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .geom_valid_i(geom_valid),
      .geom_i      (geom),
      .flush_i     (1'b0),
      .in_valid_i  (pd_in_valid),
      .in_ready_o  (pd_in_ready),
      .in_item_i   (pd_in),
      .out_valid_o (pd_out_valid),
      .out_ready_i (pd_out_ready),
      .out_item_o  (pd_out),
      .nbr_valid_o (pd_nbr_valid),
      .nbr_req_o   (pd_nbr_req),
      .nbr_valid_i (nbr_rsp_valid && pd_asked[VpNbrLatency-1]),
      .nbr_rsp_i   (nbr_rsp),
      .idle_o      (pd_idle)
  );

  // One client of the plane at a time: requests merge AND-OR by valid
  always_comb begin
    nbr_valid = eng_nbr_valid || pd_nbr_valid || peel_nbr_valid;
    nbr_req = (eng_nbr_valid ? eng_nbr_req : '0) | (pd_nbr_valid ? pd_nbr_req : '0) |
        (peel_nbr_valid ? peel_nbr_req : '0);
    wr_valid = eng_wr_valid || peel_wr_valid;
    wr = (eng_wr_valid ? eng_wr : '0) | (peel_wr_valid ? peel_wr : '0);
    aux_valid = eng_aux_valid || peel_aux_valid;
    aux_req = (eng_aux_valid ? eng_aux_req : '0) | (peel_aux_valid ? peel_aux_req : '0);
    list_rd_en = eng_rd_en | peel_rd_en;
    for (int b = 0; b < ListBanks; b++) begin
      list_rd_addr[b] = (eng_rd_en[b] ? eng_rd_addr[b] : '0) | (peel_rd_en[b] ? peel_rd_addr[b] : '0);
      list_wr_addr[b] = (eng_wr_en[b] ? eng_wr_addr[b] : '0) | (peel_wr_en[b] ? peel_wr_addr[b] : '0);
      list_wr_data[b] = (eng_wr_en[b] ? eng_wr_data[b] : '0) | (peel_wr_en[b] ? peel_wr_data[b] : '0);
      list_wr_mask[b] = (eng_wr_en[b] ? eng_wr_mask[b] : '0) | (peel_wr_en[b] ? peel_wr_mask[b] : '0);
    end
    list_wr_en   = eng_wr_en | peel_wr_en;
    engine_phase = engine_phase_e'(eng_phase | peel_phase);
  end

  // Shadow of the plane's fields: every response must match the writes
  // presented up to the cycle before it
  localparam int unsigned PlaneSize = 8192;
  vp_field_t shadow[PlaneSize];
  vp_geom_t geom_q;
  vp_nbr_req_t req_pipe[2];
  logic [1:0] req_pipe_valid;
  vp_nbr_rsp_t expect_rsp;
  logic expect_valid;
  int plane_mismatches = 0;

  function automatic int pidx(int t, int y, int x);
    return (t * RowsMax + y) * RowStride + x;
  endfunction

  function automatic slot_end_t geom_slot(vtx_t v, int slot);
    return slot_end(
        int'(geom_q.distance),
        geom_q.basis,
        int'(geom_q.num_layers),
        geom_q.open_bottom,
        geom_q.open_top,
        int'(v.t),
        int'(v.y),
        int'(v.x),
        slot
    );
  endfunction

  function automatic vp_nbr_rsp_t shadow_read(vp_nbr_req_t req);
    vp_nbr_rsp_t r;
    r = '0;
    r.vtx = req.vtx;
    r.tag = req.tag;
    r.center = shadow[pidx(int'(req.vtx.t), int'(req.vtx.y), int'(req.vtx.x))];
    for (int s = 0; s < 6; s++) begin
      slot_end_t e = geom_slot(req.vtx, s);
      r.slot[s].kind = (e.kind == EndNone) ? SlotAbsent : (e.kind == EndVertex) ? SlotVertex :
          SlotBoundary;
      r.slot[s].left = e.kind == EndLeft;
      if (e.kind == EndVertex) r.slot[s].field = shadow[pidx(e.t, e.y, e.x)];
    end
    return r;
  endfunction

  // The plane does not correct an answer for the load's writes, so the
  // defect and erased fields of a vertex the load wrote in the cycle of the
  // request or later are left out. Only the load-time reads without the
  // predecoder meet such a vertex, so the default build compares every field.
  longint unsigned load_wr_cycle[PlaneSize];

  function automatic vp_field_t settled(vp_field_t f, int t, int y, int x, longint unsigned asked);
    vp_field_t o = f;
    if (!Cfg.predecode && load_wr_cycle[pidx(t, y, x)] + 1 > asked) begin
      o.defect = 1'b0;
      o.erased = 1'b0;
    end
    return o;
  endfunction

  function automatic bit same_rsp(vp_nbr_rsp_t a, vp_nbr_rsp_t b, longint unsigned asked);
    vtx_t v = b.vtx;
    if (a.vtx != b.vtx || a.tag != b.tag ||
        settled(a.center, int'(v.t), int'(v.y), int'(v.x), asked) !=
        settled(b.center, int'(v.t), int'(v.y), int'(v.x), asked))
      return 1'b0;
    for (int s = 0; s < 6; s++) begin
      slot_end_t e = geom_slot(v, s);
      if (a.slot[s].kind != b.slot[s].kind || a.slot[s].left != b.slot[s].left) return 1'b0;
      if (b.slot[s].kind == SlotVertex &&
          settled(a.slot[s].field, e.t, e.y, e.x, asked) !=
          settled(b.slot[s].field, e.t, e.y, e.x, asked))
        return 1'b0;
    end
    return 1'b1;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      req_pipe_valid <= '0;
      expect_valid   <= 1'b0;
      foreach (shadow[i]) begin
        shadow[i] = '0;
        shadow[i].label = label_mark(Cfg, MarkUntouched);
      end
    end else begin
      if (geom_valid) geom_q = geom;
      if (sweep_start || eng_sweep) begin
        foreach (shadow[i]) begin
          shadow[i] = '0;
          shadow[i].label = label_mark(Cfg, MarkUntouched);
        end
      end
      if (wr_valid) begin
        automatic int c = pidx(int'(wr.vtx.t), int'(wr.vtx.y), int'(wr.vtx.x));
        if (wr.center_en.label) shadow[c].label = wr.value.label;
        if (wr.center_en.grow) shadow[c].grow = wr.value.grow;
        if (wr.center_en.defect) shadow[c].defect = wr.value.defect;
        if (wr.center_en.erased) shadow[c].erased = wr.value.erased;
        for (int s = 0; s < 6; s++) begin
          if (wr.slot_label_en[s]) begin
            automatic slot_end_t e = geom_slot(wr.vtx, s);
            if (e.kind == EndVertex) shadow[pidx(e.t, e.y, e.x)].label = wr.value.label;
          end
        end
      end
      if (load_wr_valid) begin
        automatic int c = pidx(int'(load_wr.vtx.t), int'(load_wr.vtx.y), int'(load_wr.vtx.x));
        if (load_wr.center_en.defect) shadow[c].defect = load_wr.value.defect;
        if (load_wr.center_en.erased) shadow[c].erased = load_wr.value.erased;
        load_wr_cycle[c] = cycle;
      end
      expect_valid <= req_pipe_valid[1];
      if (req_pipe_valid[1]) expect_rsp <= shadow_read(req_pipe[1]);
      req_pipe_valid <= {req_pipe_valid[0], nbr_valid};
      req_pipe[1] <= req_pipe[0];
      req_pipe[0] <= nbr_req;
      if (nbr_rsp_valid && expect_valid && !same_rsp(
              nbr_rsp, expect_rsp, cycle - VpNbrLatency
          ) && plane_mismatches < 5) begin
        plane_mismatches++;
        $display(
            "ERROR plane response for (%0d,%0d,%0d) in cycle %0d: %h, expected from the writes %h",
            nbr_rsp.vtx.t, nbr_rsp.vtx.y, nbr_rsp.vtx.x, cycle, nbr_rsp, expect_rsp);
        errors++;
      end
    end
  end

  // Each response goes back to the client that asked, three cycles earlier
  logic [VpNbrLatency-1:0] eng_asked;
  logic [VpNbrLatency-1:0] pd_asked;
  logic [VpNbrLatency-1:0] peel_asked;

  always @(posedge clk) begin
    if (!rst_n) begin
      eng_asked  <= '0;
      pd_asked   <= '0;
      peel_asked <= '0;
    end else begin
      eng_asked  <= {eng_asked[VpNbrLatency-2:0], eng_nbr_valid};
      pd_asked   <= {pd_asked[VpNbrLatency-2:0], pd_nbr_valid};
      peel_asked <= {peel_asked[VpNbrLatency-2:0], peel_nbr_valid};
    end
  end

  // Two clients in one cycle would be merged into garbage
  always @(posedge clk) begin
    if (rst_n) begin
      if (int'(eng_nbr_valid) + int'(pd_nbr_valid) + int'(peel_nbr_valid) > 1 ||
          (eng_wr_valid && peel_wr_valid) || (eng_aux_valid && peel_aux_valid) ||
          (eng_rd_en & peel_rd_en) != '0 || (eng_wr_en & peel_wr_en) != '0) begin
        $display("ERROR two plane clients in cycle %0d", cycle);
        errors++;
      end
    end
  end

  bsq_vertex_plane #(
      .Cfg(Cfg)
  ) u_plane (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .geom_valid_i   (geom_valid),
      .geom_i         (geom),
      .reshape_i      (1'b0),
      .nbr_valid_i    (nbr_valid),
      .nbr_req_i      (nbr_req),
      .nbr_valid_o    (nbr_rsp_valid),
      .nbr_rsp_o      (nbr_rsp),
      .wr_valid_i     (wr_valid),
      .wr_i           (wr),
      .load_wr_valid_i(load_wr_valid),
      .load_wr_i      (load_wr),
      .aux_valid_i    (aux_valid),
      .aux_ready_o    (aux_ready),
      .aux_req_i      (aux_req),
      .aux_rsp_valid_o(aux_rsp_valid),
      .aux_rsp_o      (aux_rsp),
      .list_rd_en_i   (list_rd_en),
      .list_rd_addr_i (list_rd_addr),
      .list_rd_data_o (list_rd_data),
      .list_wr_en_i   (list_wr_en),
      .list_wr_addr_i (list_wr_addr),
      .list_wr_data_i (list_wr_data),
      .list_wr_mask_i (list_wr_mask),
      .sweep_start_i  (sweep_start || eng_sweep),
      .sweep_busy_o   (sweep_busy),
      .clear_layers_o (clear_layers),
      .init_done_o    (init_done)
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
      .active_count_o       (uf_active_count)
  );

  bsq_peeler #(
      .Cfg(Cfg)
  ) u_peeler (
      .clk_i              (clk),
      .rst_ni             (rst_n),
      .grown_valid_i      (grown_valid),
      .grown_ready_o      (grown_ready),
      .grown_i            (grown),
      .nbr_valid_o        (peel_nbr_valid),
      .nbr_req_o          (peel_nbr_req),
      .nbr_valid_i        (nbr_rsp_valid && peel_asked[VpNbrLatency-1]),
      .nbr_rsp_i          (nbr_rsp),
      .wr_valid_o         (peel_wr_valid),
      .wr_o               (peel_wr),
      .aux_valid_o        (peel_aux_valid),
      .aux_ready_i        (aux_ready),
      .aux_req_o          (peel_aux_req),
      .aux_rsp_valid_i    (aux_rsp_valid),
      .aux_rsp_i          (aux_rsp),
      .list_rd_en_o       (peel_rd_en),
      .list_rd_addr_o     (peel_rd_addr),
      .list_rd_data_i     (list_rd_data),
      .list_wr_en_o       (peel_wr_en),
      .list_wr_addr_o     (peel_wr_addr),
      .list_wr_data_o     (peel_wr_data),
      .list_wr_mask_o     (peel_wr_mask),
      .uf_find_valid_o    (peel_find_valid),
      .uf_find_ready_i    (peel_find_ready),
      .uf_find_o          (peel_find_req),
      .uf_find_rsp_valid_i(peel_find_rsp_valid),
      .uf_find_rsp_i      (peel_find_rsp),
      .ers_q_valid_o      (peel_ers_valid),
      .ers_q_o            (peel_ers_q),
      .ers_a_i            (peel_ers_a),
      .edge_valid_o       (edge_valid),
      .edge_ready_i       (1'b1),
      .edge_o             (edge_item),
      .active_o           (peel_active),
      .abandoned_i        (1'b0),
      .done_o             (peel_done),
      .idle_o             (peel_idle),
      .phase_o            (peel_phase)
  );

  // Erasure store stand-ins: answer two cycles after the query
  function automatic bit erased_at(ers_query_t q);
    int t = int'(q.round) - int'(cur_desc.first_round);
    if (q.basis != cur.basis || t < 0 || t >= cur.num_layers || int'(q.row) >= cur.d ||
        int'(q.col) >= cur.d) begin
      $display("ERROR erasure query off the window: round %0d (%0d, %0d)", q.round, q.row, q.col);
      errors++;
      return 1'b0;
    end
    return cur.erased[t][frame_qubit_bit(cur.basis, int'(q.row), int'(q.col))];
  endfunction

  logic [1:0] eng_hit;
  logic [1:0] peel_hit;

  always @(posedge clk) begin
    eng_hit  <= {eng_hit[0], rst_n && eng_ers_valid && erased_at(eng_ers_q)};
    peel_hit <= {peel_hit[0], rst_n && peel_ers_valid && erased_at(peel_ers_q)};
  end

  assign eng_ers_a.hit  = eng_hit[1];
  assign peel_ers_a.hit = peel_hit[1];

  bit trace;

  always @(posedge clk) begin
    if (trace && uf_merge_valid && uf_merge_ready)
      $display("%0d merge %0d %0d", cycle, uf_merge_req.label_a, uf_merge_req.label_b);
    if (trace && uf_update_valid && uf_update_ready)
      $display(
          "%0d update %0d add %0d bnd %0d",
          cycle,
          uf_update.label,
          uf_update.add_size,
          uf_update.set_boundary
      );
    if (trace && uf_alloc_valid && uf_alloc_ready) $display("%0d alloc", cycle);
    if (trace && uf_find_valid[0] && uf_find_ready[0])
      $display("%0d find %0d tag %0d", cycle, uf_find_req[0].label, uf_find_req[0].tag);
    if (trace && eng_wr_valid)
      $display(
          "%0d write (%0d,%0d,%0d) en %b slots %b label %0d g %0d",
          cycle,
          eng_wr.vtx.t,
          eng_wr.vtx.y,
          eng_wr.vtx.x,
          eng_wr.center_en,
          eng_wr.slot_label_en,
          eng_wr.value.label,
          eng_wr.value.grow
      );
    if (trace && u_growth.u_fuse.u_valid_q)
      $display(
          "%0d U root %0d bnd %0d claim %0d merge %0d label %0d go %0d",
          cycle,
          u_growth.u_fuse.u_root_q,
          u_growth.u_fuse.u_boundary_q,
          u_growth.u_fuse.u_claim_q,
          u_growth.u_fuse.u_merge_q,
          u_growth.u_fuse.u_label_q,
          u_growth.u_fuse.u_go
      );
  end

  // Load items, each once the sweep has cleared its layer, as at the top
  load_item_t item_queue[$];
  logic item_clear;
  logic engine_item_ready;

  assign item_clear = {1'b0, item.vtx.t} < clear_layers;
  assign item_ready = engine_item_ready && item_clear;

  always @(posedge clk) begin
    if (!rst_n) begin
      item_valid <= 1'b0;
    end else begin
      if (start && sweep_busy) swept_starts++;
      if (sweep_start && sweep_busy) sweep_restarts++;
      if (item_valid && !item_clear && engine_item_ready) held_items++;
      if (item_valid && item_ready) void'(item_queue.pop_front());
      if (!item_valid || item_ready) begin
        if (item_queue.size() != 0) begin
          item_valid <= 1'b1;
          item <= item_queue[0];
        end else begin
          item_valid <= 1'b0;
        end
      end
    end
  end

  // Peeler edges
  edge_t seen[$];
  bit seen_done;

  always @(posedge clk) begin
    if (rst_n && edge_valid) begin
      seen.push_back(edge_item);
      if (edge_item.done) seen_done = 1'b1;
    end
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
    w.ws = default_weights ? 2 : int'(rng.range(2, 3));
    w.wt = default_weights ? 2 : int'(rng.range(2, 3));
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

  function automatic bsq_window empty_window(int d, int layers, int commit);
    bsq_window w = new(d, 1'b0, layers, commit, 1'b1, 1'b1, 40);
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


  function automatic void fail(string what);
    $display("ERROR %s: %s", what, cur.describe());
    errors++;
  endfunction

  // One window through load, growth and peel, then the sweep
  task automatic run_window(string name, bsq_window w, int index);
    longint unsigned t0;
    int errors_before = errors;
    cur = w;
    w.decode();
    cur_desc = window_desc(w, index);
    seen.delete();
    seen_done = 1'b0;
    foreach (w.load_items[i]) item_queue.push_back(w.load_items[i]);
    @(negedge clk);
    start = 1'b1;
    start_desc = cur_desc;
    @(negedge clk);
    start = 1'b0;
    t0 = cycle;
    while (!seen_done) begin
      @(posedge clk);
      if (cycle - t0 > Watchdog) begin
        fail($sformatf(
             "%s: no record after %0d cycles (engine state %0d, peeler phase %0d, %0d items left)",
             name,
             Watchdog,
             u_growth.state_q,
             peel_phase,
             item_queue.size()
             ));
        $display(
            "fuse stale %b valid %b u %0d out %0d head %0d.%0d limit %0d.%0d tail %0d.%0d ready %0d %0d busy %0d",
            u_growth.u_fuse.stale_q, u_growth.u_fuse.valid_q, u_growth.u_fuse.u_valid_q,
            u_growth.fu_out_valid, u_growth.u_fusion.head_q.word, u_growth.u_fusion.head_q.lane,
            u_growth.u_fusion.limit_q.word, u_growth.u_fusion.limit_q.lane,
            u_growth.u_fusion.tail_q.word, u_growth.u_fusion.tail_q.lane, uf_merge_ready,
            uf_update_ready, u_growth.fs_busy);
        $display("TEST FAILED: %0d errors", errors);
        $finish;
      end
    end
    while (!peel_idle) @(posedge clk);
    if (!seen[$].done) fail($sformatf("%s: no done item at the end", name));
    else begin
      edge_t last = seen.pop_back();
      if (last.lost != w.lost) fail($sformatf("%s: lost %0d, model %0d", name, last.lost, w.lost));
    end
    if (w.lost == LostNone) begin
      if (seen.size() != w.edges.size())
        fail($sformatf("%s: %0d edges, model %0d", name, seen.size(), w.edges.size()));
      // The order of edges in a record is free, so the sets are compared
      begin
        int expected[string];
        foreach (w.edges[i]) expected[edge_str(w.edges[i])]++;
        foreach (seen[i]) begin
          model_edge_t got = '{
              kind: seen[i].kind,
              layer: int'(seen[i].layer),
              row: int'(seen[i].row),
              col: int'(seen[i].col)
          };
          string key = edge_str(got);
          if (!expected.exists(key) || expected[key] == 0) begin
            fail($sformatf("%s: edge %0d is %s, which the model does not have", name, i, key));
            break;
          end
          expected[key]--;
          edges_checked++;
        end
      end
    end
    $display("%s: %0d cycles, %0d edges, lost %0d", name, cycle - t0, w.edges.size(), w.lost);
    if (errors != errors_before && errors < 10) begin
      string line = "";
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
      $display("  engine edges:%s", line);
    end

    // Sweep, which the next window waits for only every fourth time
    @(negedge clk);
    sweep_start = 1'b1;
    @(negedge clk);
    sweep_start = 1'b0;
    if (index % 4 == 0) begin
      @(posedge clk);
      while (sweep_busy) @(posedge clk);
    end
  endtask

  function automatic void defect_at(bsq_window w, int t, int y, int x);
    w.events[t][frame_bit(y, x)] = 1'b1;
  endfunction

  // Neighbor of (t, y, x) through a space slot, in the model's geometry
  function automatic slot_end_t step_slot(bsq_window w, int t, int y, int x, int slot);
    return slot_end(w.d, w.basis, w.num_layers, w.open_bottom, w.open_top, t, y, x, slot);
  endfunction

  initial begin
    int seed = 1;
    int windows = 0;
    void'($value$plusargs("SEED=%d", seed));
    rng = new(seed);
    trace = $test$plusargs("trace");
    start = 1'b0;
    sweep_start = 1'b0;
    repeat (4) @(posedge clk);
    rst_n = 1'b1;
    while (!init_done) @(posedge clk);

    // Chain clusters of two to six defects, along time and along a space diagonal
    for (int n = 2; n <= 6; n++) begin
      bsq_window w;
      w = empty_window(9, 10, 5);
      for (int t = 1; t < 1 + n; t++) defect_at(w, t, 4, 1);
      run_window($sformatf("time chain %0d", n), w, windows++);
      w = empty_window(13, 4, 2);
      begin
        int y;
        int x;
        y = 2;
        x = 1;
        for (int k = 0; k < n; k++) begin
          slot_end_t e;
          defect_at(w, 1, y, x);
          e = step_slot(w, 1, y, x, 3);
          if (e.kind != EndVertex) break;
          y = e.y;
          x = e.x;
        end
      end
      run_window($sformatf("space chain %0d", n), w, windows++);
    end

    // Two clusters reaching one pair, and a weight-3 error with an erased middle edge
    begin
      bsq_window w;
      w = empty_window(11, 8, 4);
      defect_at(w, 3, 5, 2);
      defect_at(w, 3, 6, 2);
      defect_at(w, 3, 3, 2);
      defect_at(w, 3, 8, 2);
      run_window("pair reached in one step", w, windows++);
      for (int d = 5; d <= 7; d += 2) begin
        w = empty_window(d, 4, 2);
        defect_at(w, 1, 1, 0);
        defect_at(w, 1, 4, 1);
        w.set_erased_frame(1, 2, 2);
        run_window($sformatf("erased middle edge d=%0d", d), w, windows++);
      end
    end

    // Random windows at every distance
    for (int d = 3; d <= 17; d += 2) begin
      for (int k = 0; k < 4; k++) begin
        bsq_window w;
        w = random_window(
            d,
            k % 2,
            d + int'(rng.below(
                3
            )),
            (d + 1) / 2,
            k != 0,
            k != 1,
            (k < 2) ? 10_000 : 25_000,
            (k == 3) ? 15_000 : 0,
            k < 3
        );
        run_window($sformatf("random d=%0d k=%0d", d, k), w, windows++);
      end
    end

    $display("%0d windows, %0d edges checked", windows, edges_checked);
    $display(
        "%0d windows started during a sweep, %0d cycles with an item held for it, %0d sweeps restarted",
        swept_starts, held_items, sweep_restarts);
    if (swept_starts < windows / 2 || held_items == 0 || sweep_restarts == 0) begin
      $display("ERROR: too few windows overlap a sweep");
      errors++;
    end
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

endmodule
