// Growth engine with the cluster table against the reference model's state
// after growth. The vertex plane, its list banks, the predecoder and the
// erasure store are behavioural stand-ins of this testbench.
module tb_growth;
  import bsq_pkg::*;
  import bsq_model_pkg::*;
  import bsq_tb_pkg::tb_rng;

  localparam cfg_t Cfg = CfgDefault;
  localparam int unsigned LabelW = int'(Cfg.label_w);
  localparam int unsigned ListDepth = list_bank_depth(Cfg);
  localparam int unsigned ListAddrW = $clog2(ListDepth);
  localparam int unsigned Watchdog = 400_000;
  localparam int unsigned FirstRound = 500;
  localparam int unsigned PlaneSize = 8192;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  longint unsigned cycle = 0;

  always #5 clk = !clk;
  always @(posedge clk) cycle <= cycle + 1;

  bsq_window cur;
  win_desc_t cur_desc;
  tb_rng rng;
  int errors = 0;
  bit busy_ports = 1'b0;

  // Design ports
  logic start;
  win_desc_t start_desc;
  logic load_abort;
  logic abandoned;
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
  logic nbr_valid;
  vp_nbr_req_t nbr_req;
  logic nbr_rsp_valid;
  vp_nbr_rsp_t nbr_rsp;
  logic wr_valid;
  vp_wr_t wr;
  logic load_wr_valid;
  vp_wr_t load_wr;
  logic aux_valid;
  logic aux_ready;
  vp_aux_req_t aux_req;
  logic sweep_start;
  logic sweep_busy;
  logic [ListBanks-1:0] list_rd_en;
  logic [ListBanks-1:0][ListAddrW-1:0] list_rd_addr;
  logic [ListBanks-1:0][ListWordW-1:0] list_rd_data;
  logic [ListBanks-1:0] list_wr_en;
  logic [ListBanks-1:0][ListAddrW-1:0] list_wr_addr;
  logic [ListBanks-1:0][ListWordW-1:0] list_wr_data;
  logic [ListBanks-1:0][ListWordW-1:0] list_wr_mask;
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

  // Stalls between the engine and the table, in the tests that ask for them,
  // keep table requests waiting
  bit table_stalls = 1'b0;
  logic table_stall;
  logic eng_alloc_ready;
  logic [1:0] eng_find_ready;
  logic eng_merge_ready;
  logic eng_update_ready;

  assign eng_alloc_ready  = uf_alloc_ready && !table_stall;
  assign eng_find_ready   = uf_find_ready & {2{!table_stall}};
  assign eng_merge_ready  = uf_merge_ready && !table_stall;
  assign eng_update_ready = uf_update_ready && !table_stall;
  logic peel_find_valid;
  logic peel_find_ready;
  uf_find_req_t peel_find_req;
  logic peel_find_rsp_valid;
  uf_find_rsp_t peel_find_rsp;
  logic ers_q_valid;
  ers_query_t ers_q;
  ers_answer_t ers_a;
  logic grown_valid;
  logic grown_ready;
  grown_t grown;
  engine_phase_e phase;
  logic idle;
  event_t growth_event;

  bsq_growth_engine #(
      .Cfg(Cfg)
  ) u_growth (
      .clk_i               (clk),
      .rst_ni              (rst_n),
      .start_i             (start),
      .start_desc_i        (start_desc),
      .reshape_i           (1'b0),
      .load_abort_i        (load_abort),
      .abandoned_i         (abandoned),
      .item_valid_i        (item_valid),
      .item_ready_o        (item_ready),
      .item_i              (item),
      .pd_in_valid_o       (pd_in_valid),
      .pd_in_ready_i       (pd_in_ready),
      .pd_in_o             (pd_in),
      .pd_out_valid_i      (pd_out_valid),
      .pd_out_ready_o      (pd_out_ready),
      .pd_out_i            (pd_out),
      .geom_valid_o        (geom_valid),
      .geom_o              (geom),
      .nbr_valid_o         (nbr_valid),
      .nbr_req_o           (nbr_req),
      .nbr_valid_i         (nbr_rsp_valid),
      .nbr_rsp_i           (nbr_rsp),
      .wr_valid_o          (wr_valid),
      .wr_o                (wr),
      .load_wr_valid_o     (load_wr_valid),
      .load_wr_o           (load_wr),
      .aux_valid_o         (aux_valid),
      .aux_ready_i         (aux_ready),
      .aux_req_o           (aux_req),
      .sweep_start_o       (sweep_start),
      .sweep_busy_i        (sweep_busy),
      .list_rd_en_o        (list_rd_en),
      .list_rd_addr_o      (list_rd_addr),
      .list_rd_data_i      (list_rd_data),
      .list_wr_en_o        (list_wr_en),
      .list_wr_addr_o      (list_wr_addr),
      .list_wr_data_o      (list_wr_data),
      .list_wr_mask_o      (list_wr_mask),
      .uf_clear_o          (uf_clear),
      .uf_alloc_valid_o    (uf_alloc_valid),
      .uf_alloc_ready_i    (eng_alloc_ready),
      .uf_alloc_o          (uf_alloc_req),
      .uf_alloc_rsp_valid_i(uf_alloc_rsp_valid),
      .uf_alloc_rsp_i      (uf_alloc_rsp),
      .uf_find_valid_o     (uf_find_valid),
      .uf_find_ready_i     (eng_find_ready),
      .uf_find_o           (uf_find_req),
      .uf_find_rsp_valid_i (uf_find_rsp_valid),
      .uf_find_rsp_i       (uf_find_rsp),
      .uf_merge_valid_o    (uf_merge_valid),
      .uf_merge_ready_i    (eng_merge_ready),
      .uf_merge_o          (uf_merge_req),
      .uf_merge_rsp_valid_i(uf_merge_rsp_valid),
      .uf_merge_rsp_i      (uf_merge_rsp),
      .uf_update_valid_o   (uf_update_valid),
      .uf_update_ready_i   (eng_update_ready),
      .uf_update_o         (uf_update),
      .uf_active_count_i   (uf_active_count),
      .ers_q_valid_o       (ers_q_valid),
      .ers_q_o             (ers_q),
      .ers_a_i             (ers_a),
      .grown_valid_o       (grown_valid),
      .grown_ready_i       (grown_ready),
      .grown_o             (grown),
      .phase_o             (phase),
      .idle_o              (idle),
      .event_o             (growth_event)
  );

  bsq_uf_table #(
      .Cfg(Cfg)
  ) u_uf_table (
      .clk_i                (clk),
      .rst_ni               (rst_n),
      .clear_i              (uf_clear),
      .alloc_valid_i        (uf_alloc_valid && !table_stall),
      .alloc_ready_o        (uf_alloc_ready),
      .alloc_i              (uf_alloc_req),
      .alloc_rsp_valid_o    (uf_alloc_rsp_valid),
      .alloc_rsp_o          (uf_alloc_rsp),
      .find_valid_i         (uf_find_valid & {2{!table_stall}}),
      .find_ready_o         (uf_find_ready),
      .find_i               (uf_find_req),
      .find_rsp_valid_o     (uf_find_rsp_valid),
      .find_rsp_o           (uf_find_rsp),
      .merge_valid_i        (uf_merge_valid && !table_stall),
      .merge_ready_o        (uf_merge_ready),
      .merge_i              (uf_merge_req),
      .merge_rsp_valid_o    (uf_merge_rsp_valid),
      .merge_rsp_o          (uf_merge_rsp),
      .update_valid_i       (uf_update_valid && !table_stall),
      .update_ready_o       (uf_update_ready),
      .update_i             (uf_update),
      .peel_find_valid_i    (peel_find_valid),
      .peel_find_ready_o    (peel_find_ready),
      .peel_find_i          (peel_find_req),
      .peel_find_rsp_valid_o(peel_find_rsp_valid),
      .peel_find_rsp_o      (peel_find_rsp),
      .active_count_o       (uf_active_count)
  );

  // List banks of the plane
  for (genvar bank = 0; bank < ListBanks; bank++) begin : g_list
    bsq_ram_1r1w #(
        .Depth(ListDepth),
        .Width(ListWordW)
    ) u_bank (
        .clk_i    (clk),
        .rd_en_i  (list_rd_en[bank]),
        .rd_addr_i(list_rd_addr[bank]),
        .rd_data_o(list_rd_data[bank]),
        .wr_en_i  (list_wr_en[bank]),
        .wr_addr_i(list_wr_addr[bank]),
        .wr_data_i(list_wr_data[bank]),
        .wr_mask_i(list_wr_mask[bank])
    );
  end

  // Plane stand-in: fields by vertex index {t * 18 + y, x}
  vp_field_t plane[PlaneSize];
  vp_geom_t geom_q;
  vp_nbr_req_t nbr_pipe[2];
  logic [1:0] nbr_pipe_valid;
  logic [15:0] label_table[512];
  logic [15:0] pair_table[512];
  int sweep_left;

  function automatic int pidx(int t, int y, int x);
    return (t * RowsMax + y) * RowStride + x;
  endfunction

  function automatic vp_field_t swept();
    vp_field_t f;
    f = '0;
    f.label = label_mark(Cfg, MarkUntouched);
    return f;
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

  function automatic vp_nbr_rsp_t neighborhood(vp_nbr_req_t req);
    vp_nbr_rsp_t r;
    r = '0;
    r.vtx = req.vtx;
    r.tag = req.tag;
    r.center = plane[pidx(int'(req.vtx.t), int'(req.vtx.y), int'(req.vtx.x))];
    for (int s = 0; s < 6; s++) begin
      slot_end_t e = geom_slot(req.vtx, s);
      r.slot[s].kind = (e.kind == EndNone) ? SlotAbsent : (e.kind == EndVertex) ? SlotVertex :
          SlotBoundary;
      r.slot[s].left = e.kind == EndLeft;
      if (e.kind == EndVertex) r.slot[s].field = plane[pidx(e.t, e.y, e.x)];
    end
    return r;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      nbr_pipe_valid <= '0;
      nbr_rsp_valid <= 1'b0;
      sweep_left <= 0;
    end else begin
      if (geom_valid) geom_q = geom;
      if (wr_valid) begin
        automatic int c = pidx(int'(wr.vtx.t), int'(wr.vtx.y), int'(wr.vtx.x));
        if (wr.center_en.label) plane[c].label = wr.value.label;
        if (wr.center_en.grow) plane[c].grow = wr.value.grow;
        if (wr.center_en.defect) plane[c].defect = wr.value.defect;
        if (wr.center_en.erased) plane[c].erased = wr.value.erased;
        for (int s = 0; s < 6; s++) begin
          if (wr.slot_label_en[s]) begin
            automatic slot_end_t e = geom_slot(wr.vtx, s);
            if (e.kind != EndVertex) begin
              $display("ERROR plane write to slot %0d of (%0d,%0d,%0d), which has no vertex", s,
                       wr.vtx.t, wr.vtx.y, wr.vtx.x);
              errors++;
            end else plane[pidx(e.t, e.y, e.x)].label = wr.value.label;
          end
        end
      end
      if (load_wr_valid) begin
        automatic int c = pidx(int'(load_wr.vtx.t), int'(load_wr.vtx.y), int'(load_wr.vtx.x));
        if (load_wr.center_en.defect) plane[c].defect = load_wr.value.defect;
        if (load_wr.center_en.erased) plane[c].erased = load_wr.value.erased;
      end
      nbr_rsp_valid <= nbr_pipe_valid[1];
      if (nbr_pipe_valid[1]) nbr_rsp <= neighborhood(nbr_pipe[1]);
      nbr_pipe_valid <= {nbr_pipe_valid[0], nbr_valid};
      nbr_pipe[1] <= nbr_pipe[0];
      nbr_pipe[0] <= nbr_req;
      if (aux_valid && aux_ready) begin
        if (aux_req.pair_list) pair_table[aux_req.index] = aux_req.data;
        else label_table[aux_req.index] = aux_req.data;
      end
      if (sweep_start) begin
        foreach (plane[i]) plane[i] = swept();
        sweep_left <= 20;
      end else if (sweep_left > 0) sweep_left <= sweep_left - 1;
    end
  end

  assign sweep_busy = sweep_left > 0;

  always @(posedge clk) aux_ready <= !busy_ports || ($urandom % 10) < 6;

  always @(posedge clk) table_stall <= table_stalls && ($urandom % 10) < 4;

  int loaded_count;
  int loaded_layers;
  bit loaded_last;

`ifdef TB_GROWTH_LOAD
  // The load rate is measured with the predecoder and the vertex plane of the
  // design. The plane takes every write and serves the predecoder's reads,
  // and the stand-in plane serves the growth phases.
  logic pd_nbr_valid;
  vp_nbr_req_t pd_nbr_req;
  logic pd_rsp_valid;
  vp_nbr_rsp_t pd_rsp;
  logic real_sweep = 1'b0;
  logic real_sweep_busy;
  logic real_init_done;
  logic real_aux_ready;
  logic real_aux_rsp_valid;
  logic [AuxDataW-1:0] real_aux_rsp;
  logic [ListBanks-1:0][ListWordW-1:0] real_list_rd_data;
  logic pd_idle;

  bsq_vertex_plane #(
      .Cfg(Cfg)
  ) u_plane (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .geom_valid_i   (geom_valid),
      .geom_i         (geom),
      .reshape_i      (1'b0),
      .nbr_valid_i    (pd_nbr_valid),
      .nbr_req_i      (pd_nbr_req),
      .nbr_valid_o    (pd_rsp_valid),
      .nbr_rsp_o      (pd_rsp),
      .wr_valid_i     (wr_valid),
      .wr_i           (wr),
      .load_wr_valid_i(load_wr_valid),
      .load_wr_i      (load_wr),
      .aux_valid_i    (1'b0),
      .aux_ready_o    (real_aux_ready),
      .aux_req_i      ('0),
      .aux_rsp_valid_o(real_aux_rsp_valid),
      .aux_rsp_o      (real_aux_rsp),
      .list_rd_en_i   ('0),
      .list_rd_addr_i ('0),
      .list_rd_data_o (real_list_rd_data),
      .list_wr_en_i   ('0),
      .list_wr_addr_i ('0),
      .list_wr_data_i ('0),
      .list_wr_mask_i ('0),
      .sweep_start_i  (real_sweep || sweep_start),
      .sweep_busy_o   (real_sweep_busy),
      .init_done_o    (real_init_done)
  );

  bsq_predecoder #(
      .Cfg(Cfg)
  ) u_predecoder (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .geom_valid_i(geom_valid),
      .geom_i      (geom),
      .flush_i     (load_abort),
      .in_valid_i  (pd_in_valid),
      .in_ready_o  (pd_in_ready),
      .in_item_i   (pd_in),
      .out_valid_o (pd_out_valid),
      .out_ready_i (pd_out_ready),
      .out_item_o  (pd_out),
      .nbr_valid_o (pd_nbr_valid),
      .nbr_req_o   (pd_nbr_req),
      .nbr_valid_i (pd_rsp_valid),
      .nbr_rsp_i   (pd_rsp),
      .idle_o      (pd_idle)
  );

  // Reads a candidate takes from the port, and the layer rule at its input
  int unsigned pd_reads;
  int unsigned pd_seeds;

  always @(posedge clk) begin
    if (rst_n && pd_nbr_valid) pd_reads++;
    if (rst_n && pd_in_valid && pd_in_ready && !load_abort) begin
      if (pd_in.defect && !pd_in.erased) pd_seeds++;
      if (!loaded_last && int'(pd_in.vtx.t) + 3 > loaded_layers) begin
        $display("ERROR layer %0d handed to the predecoder with %0d layers loaded", pd_in.vtx.t,
                 loaded_layers);
        errors++;
      end
    end
  end

  logic unused_real;
  assign unused_real = ^{real_init_done, real_aux_ready, real_aux_rsp_valid, real_aux_rsp,
                         real_list_rd_data, pd_idle};
`else
  // Predecoder stand-in: the model's isolated pairs, in order, after a delay
  pd_item_t pd_queue[$];
  int pd_delay;

  function automatic pd_item_t judge(load_item_t it);
    pd_item_t p;
    int v;
    int q;
    p = '0;
    p.item = it;
    p.pair = PairNone;
    v = cur.vid(int'(it.vtx.t), int'(it.vtx.y), int'(it.vtx.x));
    q = cur.partner[v];
    if (q >= 0) begin
      p.pair = (q > v) ? PairFirst : PairSecond;
      p.partner = slot_e'(cur.slot_to(v, q));
    end
    return p;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      pd_out_valid <= 1'b0;
      pd_in_ready <= 1'b0;
      pd_delay <= 0;
    end else begin
      pd_in_ready <= !busy_ports || ($urandom % 10) < 7;
      if (load_abort) begin
        pd_queue.delete();
        pd_out_valid <= 1'b0;
      end else if (pd_in_valid && pd_in_ready) begin
        if (!loaded_last && int'(pd_in.vtx.t) + 3 > loaded_layers) begin
          $display("ERROR layer %0d handed to the predecoder with %0d layers loaded", pd_in.vtx.t,
                   loaded_layers);
          errors++;
        end
        pd_queue.push_back(judge(pd_in));
      end
      if (load_abort) begin
      end else if (pd_out_valid && pd_out_ready) begin
        void'(pd_queue.pop_front());
        pd_out_valid <= 1'b0;
        pd_delay <= busy_ports ? int'($urandom % 4) : 0;
      end else if (!pd_out_valid && pd_queue.size() != 0) begin
        if (pd_delay > 0) pd_delay <= pd_delay - 1;
        else begin
          pd_out_valid <= 1'b1;
          pd_out <= pd_queue[0];
        end
      end
    end
  end

`endif

  // Erasure store stand-in: answers two cycles after the query
  ers_answer_t ers_early;
  int ers_queries;

  always @(posedge clk) ers_a.hit <= ers_early.hit;

  always @(posedge clk) begin
    ers_early.hit <= 1'b0;
    if (rst_n && ers_q_valid) begin
      automatic int t = int'(ers_q.round) - int'(cur_desc.first_round);
      ers_queries++;
      if (ers_q.basis != cur.basis) begin
        $display("ERROR erasure query of the wrong basis");
        errors++;
      end
      if (t < 0 || t >= cur.num_layers || int'(ers_q.row) >= cur.d || int'(ers_q.col) >= cur.d) begin
        $display("ERROR erasure query off the window: round %0d (%0d, %0d)", ers_q.round,
                 ers_q.row, ers_q.col);
        errors++;
      end else begin
        ers_early.hit <=
            cur.erased[t][frame_qubit_bit(cur.basis, int'(ers_q.row), int'(ers_q.col))];
      end
    end
  end

  // Load items, offered with random gaps when the ports are busy
  load_item_t item_queue[$];

  always @(posedge clk) begin
    if (!rst_n) begin
      item_valid <= 1'b0;
    end else if (load_abort) begin
      item_queue.delete();
      item_valid <= 1'b0;
    end else begin
      if (item_valid && item_ready) begin
        void'(item_queue.pop_front());
        loaded_count++;
        if (item.layer_end) loaded_layers++;
        if (item.last) loaded_last = 1'b1;
      end
      if (!item_valid || item_ready) begin
        if (item_queue.size() != 0 && (!busy_ports || ($urandom % 10) < 8)) begin
          item_valid <= 1'b1;
          item <= item_queue[0];
        end else begin
          item_valid <= 1'b0;
        end
      end
    end
  end

  // Table requests are never withdrawn: one offered and not taken is offered
  // again, unchanged, in the next cycle
  logic held_alloc_q;
  logic held_update_q;
  logic held_merge_q;
  logic held_find_q;
  uf_alloc_req_t held_alloc_req_q;
  uf_update_t held_update_req_q;
  uf_merge_req_t held_merge_req_q;
  uf_find_req_t held_find_req_q;

  always @(posedge clk) begin
    if (!rst_n) begin
      held_alloc_q  <= 1'b0;
      held_update_q <= 1'b0;
      held_merge_q  <= 1'b0;
      held_find_q   <= 1'b0;
    end else begin
      if (held_alloc_q && !(uf_alloc_valid && uf_alloc_req == held_alloc_req_q)) begin
        $display("ERROR %0d: allocation withdrawn or changed before it was taken", cycle);
        errors++;
      end
      if (held_update_q && !(uf_update_valid && uf_update == held_update_req_q)) begin
        $display("ERROR %0d: update withdrawn or changed before it was taken", cycle);
        errors++;
      end
      if (held_merge_q && !(uf_merge_valid && uf_merge_req == held_merge_req_q)) begin
        $display("ERROR %0d: merge withdrawn or changed before it was taken", cycle);
        errors++;
      end
      if (held_find_q && !(uf_find_valid[0] && uf_find_req[0] == held_find_req_q)) begin
        $display("ERROR %0d: find withdrawn or changed before it was taken", cycle);
        errors++;
      end
      held_alloc_q      <= uf_alloc_valid && !eng_alloc_ready;
      held_update_q     <= uf_update_valid && !eng_update_ready;
      held_merge_q      <= uf_merge_valid && !eng_merge_ready;
      held_find_q       <= uf_find_valid[0] && !eng_find_ready[0];
      held_alloc_req_q  <= uf_alloc_req;
      held_update_req_q <= uf_update;
      held_merge_req_q  <= uf_merge_req;
      held_find_req_q   <= uf_find_req[0];
    end
  end

  // Abandoned level, dropped some cycles into the next window as the record
  // source drops it once that window's load is done
  int abandon_hold;

  always @(posedge clk) if (start && abandoned) abandon_hold = 20;

  always @(negedge clk) begin
    if (abandon_hold > 0) begin
      abandon_hold--;
      if (abandon_hold == 0) abandoned = 1'b0;
    end
  end

  // Squashed entries by cause
  int unsigned skipped;
  int unsigned squash_erasure;
  int unsigned squash_busy;
  int unsigned squash_fusion;

  // Busy write stage squashes by what holds the stage, and fusion cycles in
  // which the issue stage waits for the table
  int unsigned squash_appends;
  int unsigned squash_update;
  int unsigned squash_room;
  int unsigned fusion_waits;

  // Grow-phase cycles without an evaluated entry: before the first of the
  // phase, between entries, and after the last
  int unsigned grow_head_idle;
  int unsigned grow_mid_idle;
  int unsigned grow_tail_idle;
  int unsigned grow_idle_run;
  bit grow_seen_eval;

  always @(posedge clk) begin
    if (rst_n && phase == PhaseGrow) begin
      if (u_growth.u_grow.e_advance) begin
        if (grow_seen_eval) grow_mid_idle += grow_idle_run;
        else grow_head_idle += grow_idle_run;
        grow_idle_run  = 0;
        grow_seen_eval = 1'b1;
      end else grow_idle_run++;
    end else if (rst_n && (grow_idle_run != 0 || grow_seen_eval)) begin
      if (grow_seen_eval) grow_tail_idle += grow_idle_run;
      else grow_head_idle += grow_idle_run;
      grow_idle_run  = 0;
      grow_seen_eval = 1'b0;
    end
  end

  always @(posedge clk) begin
    if (rst_n && u_growth.u_grow.e_squash) begin
      if (u_growth.u_grow.e_query) squash_erasure++;
      else squash_busy++;
      if (!u_growth.u_grow.w_done) begin
        if (u_growth.u_grow.w_upd_q && !u_growth.u_grow.upd_take) squash_update++;
        else squash_appends++;
      end else if (!u_growth.fr_push_room) squash_room++;
    end
    if (rst_n) skipped += $countones(u_growth.u_grow.skip);
    if (rst_n && u_growth.u_fuse.turn_back) squash_fusion++;
    if (rst_n && u_growth.u_fuse.u_wait) fusion_waits++;
  end

`ifdef TB_GROWTH_LOAD
  // Label stalls: an answer offered and not taken during load. With ready
  // ports only a union (a second table request) or a table that takes no
  // request may hold the next answer back, one cycle each.
  // A label write that meets a load write on its bank waits a cycle, and
  // that may hold an answer back too.
  int unsigned label_stalls;
  int unsigned label_unions;
  int unsigned table_shut;
  int unsigned write_waits;
  int unsigned total_stalls;
  int unsigned total_answers;
  int unsigned total_write_waits;
  int unsigned items_cycles;
  int unsigned queue_full;
  int unsigned layer_waits;

  always @(posedge clk) begin
    if (rst_n && (phase == PhaseLoad || phase == PhaseLabel)) begin
      if (pd_out_valid && !pd_out_ready) label_stalls++;
      if (pd_out_valid && pd_out_ready) total_answers++;
      if (uf_merge_valid && uf_merge_ready) label_unions++;
      if (!uf_alloc_ready) table_shut++;
      if (u_growth.u_label.wr_want && !u_growth.u_label.wr_go) begin
        write_waits++;
        total_write_waits++;
      end
      if (phase == PhaseLoad) items_cycles++;
      if (pd_in_valid && !pd_in_ready) queue_full++;
      if (u_growth.u_label.cand_wait_o) layer_waits++;
    end
  end
`endif

  // List lane of each entry in the grow slots, so that skips are counted by
  // the lane of the list word they came from
  localparam int unsigned GrowSlots = 10;
  int unsigned lane_skips[3];
  int out_lane[2];
  int slot_lane[GrowSlots];

  always @(posedge clk) begin
    if (rst_n) begin
      automatic int tail = int'(u_growth.u_grow.tail_q) % GrowSlots;
      automatic int next_lane[2] = out_lane;
      for (int k = 0; k < 2; k++)
      if (u_growth.u_grow.f0_take[k]) slot_lane[(tail+k)%GrowSlots] = out_lane[k];
      for (int j = 0; j < 2; j++)
      if (u_growth.u_grow.skip[j])
        lane_skips[slot_lane[(int'(u_growth.u_grow.dispatch_q)+j)%GrowSlots]]++;
      if (u_growth.fr_out_take[0] && !u_growth.fr_out_take[1]) next_lane[0] = out_lane[1];
      if (u_growth.u_frontier.deliver_second) begin
        next_lane[0] = int'(u_growth.u_frontier.head_q.lane);
        next_lane[1] = int'(u_growth.u_frontier.second.lane);
      end else if (u_growth.u_frontier.deliver) begin
        if (u_growth.u_frontier.out_valid_d[1])
          next_lane[1] = int'(u_growth.u_frontier.head_q.lane);
        else next_lane[0] = int'(u_growth.u_frontier.head_q.lane);
      end
      out_lane = next_lane;
    end
  end

  // Cycles by phase
  int unsigned steps_seen;
  int unsigned pairs_seen;
  bit pairs_kept;
  int unsigned grow_cycles;
  int unsigned fusion_cycles;
  int unsigned load_cycles;

  always @(posedge clk) begin
    if (rst_n && growth_event.growth_step) steps_seen++;
    if (rst_n && growth_event.pair) pairs_seen++;
    if (rst_n && phase == PhaseGrow) grow_cycles++;
    if (rst_n && phase == PhaseFusion) fusion_cycles++;
    if (rst_n && (phase == PhaseLoad || phase == PhaseLabel)) load_cycles++;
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

  // Another window's descriptor, driven whenever start is low, so a
  // descriptor taken outside the start cycle shows up as a wrong result
  function automatic win_desc_t decoy_desc(win_desc_t d);
    win_desc_t o = d;
    o.basis = !d.basis;
    o.cfg.basis = !d.cfg.basis;
    o.first_round = d.first_round + RoundW'(77);
    o.commit_layers = d.commit_layers + WinLenW'(1);
    o.num_layers = d.num_layers - WinLenW'(1);
    o.cfg.distance = (d.cfg.distance > DistW'(5)) ? d.cfg.distance - DistW'(2) : DistW'(9);
    o.cfg.weight_space = WeightW'(int'(d.cfg.weight_space) % 3 + 1);
    o.cfg.weight_time = WeightW'(int'(d.cfg.weight_time) % 3 + 1);
    o.open_bottom = !d.open_bottom;
    o.open_top = !d.open_top;
    return o;
  endfunction

  // Start pulse with the window's descriptor, then the decoy
  task automatic start_window();
    @(negedge clk);
    start = 1'b1;
    start_desc = cur_desc;
    @(negedge clk);
    start = 1'b0;
    start_desc = decoy_desc(cur_desc);
  endtask

  // Roots and attributes of the design's labels through the peel find port
  task automatic read_roots(int labels, ref int root[], ref uf_attr_t attr[]);
    root = new[labels];
    attr = new[labels];
    for (int l = 0; l < labels; l++) begin
      @(negedge clk);
      peel_find_valid = 1'b1;
      peel_find_req = '0;
      peel_find_req.label = label_t'(l);
      do @(posedge clk); while (!peel_find_ready);
      #1 peel_find_valid = 1'b0;
      while (!peel_find_rsp_valid) @(posedge clk);
      root[l] = int'(peel_find_rsp.root);
      attr[l] = peel_find_rsp.attr;
      @(posedge clk);
    end
  endtask

  function automatic void fail(string what);
    $display("ERROR %s: %s", what, cur.describe());
    errors++;
  endfunction

  // Largest frontier occupancy and fusion list of the design in a window
  int unsigned peak_occupancy;
  int unsigned peak_fusion_list;

  always @(posedge clk) begin
    if (rst_n && int'(u_growth.occupancy_q) > peak_occupancy)
      peak_occupancy = int'(u_growth.occupancy_q);
    if (rst_n && phase == PhaseFusion && int'(u_growth.fu_step_count) > peak_fusion_list)
      peak_fusion_list = int'(u_growth.fu_step_count);
  end

  // State after growth against the model
  task automatic check_window(string name);
    int root[];
    uf_attr_t attr[];
    int map_model[int];
    int map_design[int];
    int labels = cur.label_first.size();
    lost_e expected = cur.lost;
    if (grown.lost != expected) begin
      fail($sformatf(
           "%s: lost %0d, model %0d (model peak frontier %0d, peak fusion %0d, largest cluster %0d)",
           name,
           grown.lost,
           expected,
           cur.work.peak_frontier,
           cur.work.peak_fusion,
           cur.work.largest_cluster
           ));
      return;
    end
    if (cur.lost != LostNone) return;
    if (int'(grown.labels) != labels || int'(grown.pairs) != cur.pair_list.size()) begin
      fail($sformatf(
           "%s: %0d labels and %0d pairs, model %0d and %0d",
           name,
           grown.labels,
           grown.pairs,
           labels,
           cur.pair_list.size()
           ));
      return;
    end
    if (steps_seen != cur.work.growth_steps) begin
      fail($sformatf("%s: %0d growth steps, model %0d", name, steps_seen, cur.work.growth_steps));
    end
    for (int l = 0; l < labels; l++) begin
      if (label_table[l][$bits(vtx_t)-1:0] != cur.vtx(cur.label_first[l])) begin
        fail($sformatf("%s: label table entry %0d", name, l));
        return;
      end
    end
    foreach (cur.pair_list[i]) begin
      int f = cur.pair_list[i];
      int s = cur.slot_to(f, cur.partner[f]);
      logic [1:0] code = (s == 2) ? 2'd0 : (s == 3) ? 2'd1 : 2'd2;
      if (pair_table[i] != {code, cur.vtx(f)}) begin
        fail($sformatf("%s: pair list entry %0d", name, i));
        return;
      end
    end
    read_roots(labels, root, attr);
    for (int v = 0; v < cur.num_vertices(); v++) begin
      int t, y, x;
      vp_field_t f;
      cur.vcoord(v, t, y, x);
      f = plane[pidx(t, y, x)];
      if (f.grow != GrowW'(cur.grow[v]) || f.defect != cur.defect[v] ||
          f.erased != cur.touches_erased[v]) begin
        fail($sformatf(
             "%s: vertex (%0d,%0d,%0d) g %0d defect %0d erased %0d, model %0d %0d %0d",
             name,
             t,
             y,
             x,
             f.grow,
             f.defect,
             f.erased,
             cur.grow[v],
             cur.defect[v],
             cur.touches_erased[v]
             ));
        return;
      end
      if (cur.label[v] < 0) begin
        if (f.label != cur.label_field(Cfg, v)) begin
          fail($sformatf(
               "%s: vertex (%0d,%0d,%0d) label %0h, model code %0h",
               name,
               t,
               y,
               x,
               f.label,
               cur.label_field(
                   Cfg, v
               )
               ));
          return;
        end
      end else begin
        int mr = cur.find(cur.label[v]);
        int dr;
        if (int'(f.label) >= labels) begin
          fail($sformatf(
               "%s: vertex (%0d,%0d,%0d) label %0h, model label %0d",
               name,
               t,
               y,
               x,
               f.label,
               cur.label[v]
               ));
          return;
        end
        dr = root[f.label];
        if (map_model.exists(
                mr
            ) && map_model[mr] != dr || map_design.exists(
                dr
            ) && map_design[dr] != mr) begin
          fail($sformatf("%s: vertex (%0d,%0d,%0d) in another cluster", name, t, y, x));
          return;
        end
        map_model[mr]  = dr;
        map_design[dr] = mr;
      end
    end
    foreach (map_model[mr]) begin
      uf_attr_t a = attr[map_model[mr]];
      if (int'(a.size) != cur.cl_size[mr] || a.parity != cur.cl_parity[mr] ||
          a.boundary != cur.cl_boundary[mr] || a.commit != cur.cl_commit[mr]) begin
        fail($sformatf(
             "%s: cluster %0d size %0d parity %0d boundary %0d commit %0d, model %0d %0d %0d %0d",
             name,
             mr,
             a.size,
             a.parity,
             a.boundary,
             a.commit,
             cur.cl_size[mr],
             cur.cl_parity[mr],
             cur.cl_boundary[mr],
             cur.cl_commit[mr]
             ));
        return;
      end
    end
  endtask

  // One window through the engine
  localparam int unsigned StepFill = 24;
  int unsigned total_grow_cycles;
  int unsigned bound_misses;
  int unsigned total_entries;
  int unsigned rate_grow_cycles;
  int unsigned rate_grow_entries;
  int unsigned rate_fusion_cycles;
  int unsigned rate_fusion_entries;
  bit rate_window;

  task automatic run_window(string name, bsq_window w, int index);
    longint unsigned t0;
    cur = w;
    if (trace) begin
      bsq_window c = w.copy();
      void'(c.load_window());
      for (int st = 0; st < 8 && c.any_active(); st++) begin
        int act = 0;
        void'(c.grow_step());
        foreach (c.cl_parent[l]) if (c.cl_parent[l] == l && c.active(l)) act++;
        $display("model step %0d: %0d entries, %0d fusion entries, %0d active after", st,
                 c.step_entries[st], c.step_fusions[st], act);
      end
    end
    w.decode();
    cur_desc = window_desc(w, index);
    loaded_count = 0;
    loaded_layers = 0;
    loaded_last = 1'b0;
    steps_seen = 0;
    if (!pairs_kept) pairs_seen = 0;
    pairs_kept = 1'b0;
    grow_cycles = 0;
    fusion_cycles = 0;
    load_cycles = 0;
    peak_occupancy = 0;
    peak_fusion_list = 0;
`ifdef TB_GROWTH_LOAD
    label_stalls = 0;
    label_unions = 0;
    table_shut   = 0;
    write_waits  = 0;
    items_cycles = 0;
    queue_full   = 0;
    layer_waits  = 0;
    pd_reads     = 0;
    pd_seeds     = 0;
    @(negedge clk);
    real_sweep = 1'b1;
    @(negedge clk);
    real_sweep = 1'b0;
    while (real_sweep_busy) @(negedge clk);
`endif
    foreach (w.load_items[i]) item_queue.push_back(w.load_items[i]);
    foreach (plane[i]) plane[i] = swept();
    start_window();
    t0 = cycle;
    while (!grown_valid) begin
      @(posedge clk);
      if (cycle - t0 > Watchdog) begin
        fail($sformatf("%s: no result after %0d cycles", name, Watchdog));
        $fatal(1, "TEST FAILED");
      end
    end
    check_window(name);
    $display(
        "%s: load %0d, grow %0d for %0d entries, fusion %0d for %0d entries, %0d steps, %0d absorbs, lost %0d",
        name, load_cycles, grow_cycles, cur.work.frontier_visits, fusion_cycles,
        cur.work.fusion_entries, cur.work.growth_steps, cur.work.absorbs, cur.lost);
    total_grow_cycles += grow_cycles + fusion_cycles;
`ifdef TB_GROWTH_LOAD
    begin
      int candidates = 0;
      foreach (cur.load_items[i])
      candidates += cur.load_items[i].defect || cur.load_items[i].erased;
      $display(
          "%s: %0d load items, %0d candidates, %0d label stalls, %0d unions, %0d label writes waiting, %0d port reads for %0d seeds",
          name, cur.load_items.size(), candidates, label_stalls, label_unions, write_waits,
          pd_reads, pd_seeds);
    end
    total_stalls += label_stalls;
    if (!busy_ports && label_stalls > label_unions + table_shut + write_waits) begin
      fail($sformatf(
           "%s: %0d label stalls with ready ports, %0d unions, %0d shut table cycles and %0d waiting writes",
           name,
           label_stalls,
           label_unions,
           table_shut,
           write_waits
           ));
    end
`endif

    // Grow and fusion phases at one entry a cycle each, with a fill of
    // StepFill cycles a step for the pipelines and the table's sync find
    if (cur.lost == LostNone && !busy_ports &&
        grow_cycles + fusion_cycles > cur.work.frontier_visits + cur.work.fusion_entries +
        StepFill * (cur.work.growth_steps + 1)) begin
`ifdef TB_GROWTH_BOUND
      fail($sformatf(
           "%s: %0d grow and fusion cycles, bound %0d",
           name,
           grow_cycles + fusion_cycles,
           cur.work.frontier_visits + cur.work.fusion_entries +
                     StepFill * (cur.work.growth_steps + 1)
           ));
`else
      bound_misses++;
`endif
    end
    total_entries += cur.work.frontier_visits + cur.work.fusion_entries;
    if (rate_window && cur.lost == LostNone && !busy_ports) begin
      rate_grow_cycles += grow_cycles;
      rate_grow_entries += cur.work.frontier_visits;
      rate_fusion_cycles += fusion_cycles;
      rate_fusion_entries += cur.work.fusion_entries;
    end
    @(negedge clk);
    grown_ready = 1'b1;
    @(negedge clk);
    grown_ready = 1'b0;

    // Pair events, counted over an aborted load too
    t0 = cycle;
    while (u_growth.pairs_left_q != '0 && cycle - t0 < Watchdog) @(negedge clk);
    repeat (2) @(negedge clk);
    if (cur.lost == LostNone && pairs_seen != cur.pair_list.size()) begin
      fail($sformatf("%s: %0d pair events, model %0d pairs", name, pairs_seen, cur.pair_list.size()
           ));
    end
  endtask

  // A load aborted while a vertex is being labelled and stays so past the
  // abort, then the same window loaded again and checked
  task automatic run_aborted(string name, bsq_window w, int index, bit pending = 1'b0);
    longint unsigned t0;
    bsq_window first = w.copy();
    pairs_seen = 0;
    pairs_kept = 1'b1;
    cur = first;
    first.decode();
    cur_desc = window_desc(first, index);
    loaded_count = 0;
    loaded_layers = 0;
    loaded_last = 1'b0;
    foreach (first.load_items[i]) item_queue.push_back(first.load_items[i]);
    foreach (plane[i]) plane[i] = swept();
    start_window();
    t0 = cycle;
    while (!(u_growth.u_label.state_q != '0 && !u_growth.u_label.finish && u_growth.labels != '0 &&
             item_queue.size() != 0 && (!pending || (uf_alloc_valid && !eng_alloc_ready) ||
             (uf_update_valid && !eng_update_ready) || (uf_merge_valid && !eng_merge_ready)))) begin
      @(negedge clk);
      if (item_queue.size() == 0 || cycle - t0 > Watchdog) begin
        fail($sformatf("%s: no vertex in labelling at an abort point", name));
        $fatal(1, "TEST FAILED");
      end
    end
    load_abort = 1'b1;
    @(negedge clk);
    load_abort = 1'b0;
    t0 = cycle;
    while (!idle || sweep_busy) begin
      @(negedge clk);
      if (cycle - t0 > Watchdog) begin
        fail($sformatf("%s: engine not idle %0d cycles after the abort", name, Watchdog));
        $fatal(1, "TEST FAILED");
      end
    end
    run_window(name, w, index);
  endtask

  // A window abandoned in the given phase, a few cycles in. The engine must
  // hand over a ring-guard result within AbandonBound cycles of the abandon
  // or of the last answer the predecoder still owed it, whichever is later.
  // The stand-in keeps any number of answers, the predecoder only a few. The
  // next window is checked against the model.
  localparam int unsigned AbandonBound = 32;
  int unsigned abandon_worst;

  task automatic run_abandoned(string name, bsq_window w, int index, engine_phase_e at, int delay,
                               bsq_window next, bit at_skip = 1'b0);
    longint unsigned t0;
    int owed;
    int spent;
    longint unsigned t_owed;
    cur = w;
    w.decode();
    cur_desc = window_desc(w, index);
    loaded_count = 0;
    loaded_layers = 0;
    loaded_last = 1'b0;
    foreach (w.load_items[i]) item_queue.push_back(w.load_items[i]);
    foreach (plane[i]) plane[i] = swept();
    start_window();
    t0 = cycle;
    while (phase != at) begin
      @(negedge clk);
      if (grown_valid || cycle - t0 > Watchdog) begin
        fail($sformatf("%s: the window never reached phase %s", name, at.name()));
        $fatal(1, "TEST FAILED");
      end
    end
    for (int k = 0; k < delay && phase == at; k++) @(negedge clk);
    // Or once entries are being skipped, in a later grow phase if need be
    while (at_skip && !(phase == at && u_growth.u_grow.skip != '0)) begin
      @(negedge clk);
      if (grown_valid || cycle - t0 > Watchdog) begin
        fail($sformatf("%s: no entry skipped before the result", name));
        $fatal(1, "TEST FAILED");
      end
    end
    if (phase != at) begin
      fail($sformatf("%s: phase %s left before the abandon", name, at.name()));
      $fatal(1, "TEST FAILED");
    end
    abandoned = 1'b1;
    owed = int'(u_growth.u_label.in_flight_q);
    t0 = cycle;
    t_owed = cycle;
    while (!grown_valid) begin
      @(negedge clk);
      if (u_growth.u_label.in_flight_q != '0) t_owed = cycle;
      if (cycle - t0 > Watchdog) begin
        fail($sformatf("%s: no result after %0d cycles", name, Watchdog));
        $fatal(1, "TEST FAILED");
      end
    end
    spent = int'(cycle - t_owed);
    $display(
        "%s: result %0d cycles after the abandon in %s and %0d after the last of %0d answers owed",
        name, cycle - t0, at.name(), spent, owed);
    if (spent > abandon_worst) abandon_worst = spent;
    if (grown.lost != LostRingGuard) begin
      fail($sformatf("%s: lost reason %0d after the abandon", name, grown.lost));
    end
    if (spent > int'(AbandonBound)) begin
      fail($sformatf("%s: %0d cycles from the abandon to the result", name, spent));
    end
    @(negedge clk);
    grown_ready = 1'b1;
    @(negedge clk);
    grown_ready = 1'b0;
    t0 = cycle;
    while (!idle || u_growth.pairs_left_q != '0 || u_growth.u_label.in_flight_q != '0) begin
      @(negedge clk);
      if (cycle - t0 > Watchdog) begin
        fail($sformatf("%s: engine not idle %0d cycles after the result", name, Watchdog));
        $fatal(1, "TEST FAILED");
      end
    end
    if (item_queue.size() != 0) fail($sformatf("%s: load items left after the abandon", name));
    repeat (2) @(negedge clk);
    pairs_kept = 1'b0;
    run_window({name, ", next window"}, next, index + 1);
  endtask

  // Directed windows
  function automatic void defect_at(bsq_window w, int t, int y, int x);
    w.events[t][frame_bit(y, x)] = 1'b1;
  endfunction

  // Windows whose first step the build without the predecoder takes at load:
  // a weight-2 edge between two defects, row d of a closed top layer, where
  // a defect can have every edge complete after its first growth, the same
  // next to a deferred vertex, and fusion entries past the list at load
  task automatic load_growth_runs();
    bsq_window w;

    w = new(5, 1'b1, 1, 1, 1'b0, 1'b1, 40);
    defect_at(w, 0, 2, 1);
    defect_at(w, 0, 3, 1);
    run_window("diagonal pair", w, 60);

    for (int top = 0; top < 2; top++) begin
      w = new(5, 1'b1, 1, 1, 1'b0, top[0], 40);
      defect_at(w, 0, 4, 0);
      defect_at(w, 0, 4, 1);
      defect_at(w, 0, 5, 0);
      run_window(top ? "row d below an open top" : "row d below a closed top", w, 61 + top);
    end

    w = new(5, 1'b1, 2, 2, 1'b0, 1'b0, 40);
    defect_at(w, 1, 4, 0);
    defect_at(w, 1, 4, 1);
    defect_at(w, 1, 5, 0);
    defect_at(w, 0, 5, 0);
    run_window("row d of two closed layers", w, 63);
    if (w.work.step_fusion[0] != 3) begin
      $display("ERROR row d of two closed layers: model step 1 has %0d fusion entries, not 3",
               w.work.step_fusion[0]);
      errors++;
    end

    if (Cfg.erasure) begin
      w = new(5, 1'b1, 1, 1, 1'b0, 1'b0, 40);
      defect_at(w, 0, 4, 0);
      defect_at(w, 0, 4, 1);
      defect_at(w, 0, 5, 0);
      w.set_erased_frame(0, 3, 1);
      run_window("row d next to an erased vertex", w, 64);
    end

    // Every stabilizer a defect: three layers fit the labels but not the
    // fusion list, four do not fit the labels
    for (int layers = 3; layers <= 4; layers++) begin
      w = new(17, 1'b0, layers, layers, 1'b0, 1'b0, 40);
      for (int t = 0; t < layers; t++) begin
        for (int y = 0; y <= 17; y++) begin
          for (int x = 0; x < stab_cols(17); x++) defect_at(w, t, y, x);
        end
      end
      run_window($sformatf("all defects in %0d layers", layers), w, 65 + layers);
      if (!Cfg.predecode && w.lost != ((layers == 3) ? LostFrontier : LostClusters)) begin
        $display("ERROR all defects in %0d layers: model lost %0d", layers, w.lost);
        errors++;
      end
    end
  endtask

  task automatic directed_runs();
    bsq_window w;

    // Runs of adjacent entries and seeds at distance one (no pair: three in a row)
    w = empty_window(9, 6, 3);
    for (int x = 0; x < 4; x++) defect_at(w, 2, 4, x);
    defect_at(w, 2, 5, 1);
    run_window("adjacent run", w, 1);

    // Entries sharing an untouched neighbor
    w = empty_window(9, 6, 3);
    defect_at(w, 1, 4, 1);
    defect_at(w, 1, 6, 1);
    defect_at(w, 3, 4, 1);
    run_window("shared neighbor", w, 2);

    // Consecutive seeds at distance one along time
    w = empty_window(7, 8, 4);
    for (int t = 1; t < 6; t++) defect_at(w, t, 3, 1);
    run_window("time run", w, 3);

    // Two clusters reaching one pair in the same step, then in different steps
    w = empty_window(11, 8, 4);
    defect_at(w, 3, 5, 2);
    defect_at(w, 3, 6, 2);
    defect_at(w, 3, 3, 2);
    defect_at(w, 3, 8, 2);
    run_window("pair reached in one step", w, 4);
    w = empty_window(11, 8, 4);
    defect_at(w, 3, 5, 2);
    defect_at(w, 3, 6, 2);
    defect_at(w, 3, 3, 2);
    defect_at(w, 3, 9, 3);
    run_window("pair reached in two steps", w, 5);

    // A weight-3 error whose middle edge is erased, at d = 5 and 7: the two
    // middle vertices form an erased cluster without a seed
    for (int d = 5; d <= 7; d += 2) begin
      w = empty_window(d, 4, 2);
      defect_at(w, 1, 1, 0);
      defect_at(w, 1, 4, 1);
      w.set_erased_frame(1, 2, 2);
      run_window($sformatf("erased middle edge d=%0d", d), w, 6);
      if (w.work.frontier_visits == 0) begin
        $display("ERROR erased middle edge d=%0d: the model grew nothing", d);
        errors++;
      end
    end

    // Chains of three to six seeds along a space diagonal
    for (int n = 3; n <= 6; n++) begin
      int y = 2;
      int x = 1;
      w = empty_window(13, 4, 2);
      for (int k = 0; k < n; k++) begin
        slot_end_t e;
        defect_at(w, 1, y, x);
        e = slot_end(w.d, w.basis, w.num_layers, w.open_bottom, w.open_top, 1, y, x, 3);
        if (e.kind != EndVertex) break;
        y = e.y;
        x = e.x;
      end
      run_window($sformatf("space chain %0d", n), w, 9);
    end

    // Six absorbs an entry: isolated seeds far apart at weight 2
    w = empty_window(17, 12, 6);
    for (int t = 2; t < 10; t += 3)
      for (int y = 3; y < 16; y += 4) for (int x = 1; x < 7; x += 3) defect_at(w, t, y, x);
    run_window("six absorbs", w, 7);

    // A merge chain: a line of seeds two apart, every pair of them joined in one fusion phase
    w = empty_window(17, 6, 3);
    for (int y = 1; y < 17; y += 2) defect_at(w, 2, y, 3);
    for (int x = 0; x < 8; x += 2) defect_at(w, 2, 0, x);
    run_window("merge chain", w, 8);
  endtask

  // Inactive entries, which the grow phase skips: even clusters (time runs of
  // four seeds) around one seed that grows for several steps and makes some of
  // them odd again, and random d = 17 windows of four steps or more, also with
  // erasures, busy ports and table stalls, and abandoned while skipping
  // Labels of the model whose cluster was even at a step's start and
  // active at a later one, and boundary clusters after growth
  function automatic int reactivated(bsq_window w);
    bsq_window c = w.copy();
    bit was_even[int];
    int count = 0;
    void'(c.load_window());
    while (c.any_active()) begin
      foreach (c.cl_parent[l]) begin
        automatic int r = c.find(l);
        if (was_even.exists(l) && c.active(r)) count++;
        if (!c.active(r) && !c.cl_boundary[r]) was_even[l] = 1'b1;
        else was_even.delete(l);
      end
      if (!c.grow_step()) break;
    end
    return count;
  endfunction

  function automatic int boundary_clusters(bsq_window w);
    int count = 0;
    foreach (w.cl_parent[l]) if (w.cl_parent[l] == l && w.cl_boundary[l]) count++;
    return count;
  endfunction

  task automatic skip_runs();
    bsq_window w;
    bsq_window next;
    int found;
    int unsigned skipped_before;
    int boundaries = 0;
    int again;

    for (int k = 0; k < 2; k++) begin
      w = empty_window(17, 12, 6);
      for (int t0 = 1; t0 < 8; t0 += 6)
      for (int y = 0; y < 17; y += 5)
      for (int x = 1; x < 8; x += 4) for (int t = t0; t < t0 + 4; t++) defect_at(w, t, y, x);
      defect_at(w, 5 + k, 8, 3);
      table_stalls = k == 1;
      busy_ports = k == 1;
      again = reactivated(w);
      skipped_before = skipped;
      run_window($sformatf("even runs around a seed %0d", k), w, 130 + k);
      begin
        $display("even runs around a seed %0d: %0d labels even at a step's start and active later",
                 k, again);
        if (w.work.growth_steps < 4 || skipped == skipped_before || again == 0) begin
          $display("ERROR even runs around a seed %0d: %0d steps, %0d entries skipped", k,
                   w.work.growth_steps, skipped - skipped_before);
          errors++;
        end
      end
    end
    table_stalls = 1'b0;
    busy_ports = 1'b0;

    found = 0;
    for (int k = 0; k < 400 && found < 6; k++) begin
      w = random_window(17, k % 2, 34, 17, 1'b1, 1'b1, 5_000, (found >= 4) ? 5_000 : 0, 1'b1);
      w.decode();
      if (w.lost == LostNone && w.work.growth_steps >= 4) begin
        table_stalls = found == 2 || found == 5;
        busy_ports = found >= 2;
        skipped_before = skipped;
        run_window($sformatf("four steps %0d", found), w, 140 + found);
        boundaries += boundary_clusters(w);
        if (skipped == skipped_before) begin
          $display("ERROR four steps %0d: no entry skipped", found);
          errors++;
        end
        found++;
      end
    end
    table_stalls = 1'b0;
    busy_ports   = 1'b0;
    $display("four steps: %0d boundary clusters in %0d windows", boundaries, found);
    if (found < 6 || boundaries == 0) begin
      $display("ERROR only %0d random windows of four steps or more found", found);
      errors++;
    end

    for (int k = 0; k < 2; k++) begin
      w = empty_window(17, 24, 12);
      for (int t0 = 3; t0 < 20; t0 += 9)
      for (int y = 0; y < 17; y += 5)
      for (int x = 1; x < 8; x += 4) for (int t = t0; t < t0 + 4; t++) defect_at(w, t, y, x);
      defect_at(w, 9, 8, 3);
      next = random_window(11, 1'b1, 12, 6, 1'b1, 1'b1, 20_000, 0, 1'b1);
      busy_ports = k == 1;
      run_abandoned($sformatf("abandoned while skipping %0d", k), w, 150 + 2 * k, PhaseGrow, 1,
                    next, 1'b1);
    end
    busy_ports = 1'b0;

    $display("skipped entries by list lane: %0d %0d %0d", lane_skips[0], lane_skips[1],
             lane_skips[2]);
    for (int lane = 0; lane < int'(bsq_growth_pkg::entries_per_word(Cfg)); lane++) begin
      if (lane_skips[lane] == 0) begin
        $display("ERROR no entry skipped from lane %0d of a list word", lane);
        errors++;
      end
    end
  endtask

  // Erased data qubits, each on its own, in the first layers of a d = 17
  // window of 34 layers. The qubits of a round are taken row by row from
  // rows 0, 2, ..., 16 and the given columns, full rounds first, and the
  // last round gets what is left of count. With boundary set, columns 0 and
  // 16 of the same rows are erased too, in rounds first to last.
  function automatic bsq_window erased_rows(int count, int columns[], int boundary_first = -1,
                                            int boundary_last = -1);
    bsq_window w = new(17, 1'b0, 34, 17, 1'b0, 1'b1, 0);
    int left = count;
    for (int t = 0; left > 0; t++) begin
      for (int r = 0; r <= 16 && left > 0; r += 2) begin
        foreach (columns[i]) begin
          if (left > 0) w.set_erased_frame(t, r, columns[i]);
          left--;
        end
      end
    end
    for (int t = boundary_first; t >= 0 && t <= boundary_last; t++) begin
      for (int r = 0; r <= 16; r += 2) begin
        w.set_erased_frame(t, r, 0);
        w.set_erased_frame(t, r, 16);
      end
    end
    return w;
  endfunction

  // A layer's candidates wait for the two layers above it, so a window whose
  // first three layers are full of candidates holds every row of them at once
  task automatic erased_row_runs();
    int sparse[] = '{2, 6, 10, 14};
    int dense[] = '{2, 4, 6, 8, 10, 12, 14};
    int counts[] = '{94, 95, 96, 108, 150, 192, 193};
    bsq_window w;
    foreach (counts[i]) begin
      w = erased_rows(counts[i], sparse);
      run_window($sformatf("erased qubits %0d", counts[i]), w, 130 + i);
      $display("erased qubits %0d: model %0d labels, frontier peak %0d, lost %0d", counts[i],
               w.work.labels, w.work.peak_frontier, w.lost);
      if (counts[i] == 95 && (w.work.labels != 95 || w.work.peak_frontier != 190)) begin
        $display("ERROR erased qubits 95: the model loads %0d labels and %0d frontier entries",
                 w.work.labels, w.work.peak_frontier);
        errors++;
      end
    end
    w = erased_rows(189, dense);
    run_window("erased qubits 189 in three layers", w, 140);
    $display("erased qubits 189 in three layers: model %0d labels, frontier peak %0d, lost %0d",
             w.work.labels, w.work.peak_frontier, w.lost);
    w = erased_rows(189, dense, 0, 2);
    run_window("three erased layers", w, 141);
    $display("three erased layers: model %0d load items, frontier peak %0d, lost %0d",
             w.work.load_items, w.work.peak_frontier, w.lost);
    w = erased_rows(126, dense, 0, 6);
    run_window("erased layers past the labels", w, 142);
    $display("erased layers past the labels: model %0d labels, frontier peak %0d, lost %0d",
             w.work.labels, w.work.peak_frontier, w.lost);
  endtask

  // Lone defects of weight-(d-1)/2 chains: a straight chain of (d-1)/2 data
  // errors on frame row r from the left or right side boundary, in layer t of
  // a first session-basis window (C = B = d). The model's search ring is
  // made deep enough that only growth decides.
  task automatic lone_defect_runs();
    int index = 200;
    for (int d = 3; d <= 17; d += 2) begin
      for (int weights = 0; weights < 4; weights++) begin
        int worst_cluster = 0;
        int worst_frontier = 0;
        int worst_fusion = 0;
        int unsigned worst_occupancy = 0;
        int unsigned worst_fusion_list = 0;
        int windows = 0;
        for (int basis = 0; basis < 2; basis++) begin
          for (int r = 0; r < d; r++) begin
            for (int side = 0; side < 2; side++) begin
              for (int k = 0; k < 2; k++) begin
                bsq_window w;
                data_bits_t flips = '0;
                int t = (k == 0) ? 0 : d - 1;
                int events = 0;
                w = new(d, basis[0], 2 * d, d, 1'b0, 1'b1, 0);
                w.ws = 2 + weights / 2;
                w.wt = 2 + weights % 2;
                w.bfs_depth = 1 << 16;
                for (int i = 0; i < (d - 1) / 2; i++)
                flips[frame_qubit_bit(basis[0], r, side?d-1-i : i)] = 1'b1;
                w.events[t] = stab_parity(d, basis[0], flips);
                for (int b = 0; b < FrameBits; b++) events += w.events[t][b];
                if (events != 1) begin
                  $display("ERROR lone defect d=%0d row %0d side %0d: %0d events", d, r, side,
                           events);
                  errors++;
                end
                run_window($sformatf(
                           "lone defect d=%0d ws=%0d wt=%0d basis %0d row %0d side %0d t %0d",
                           d,
                           w.ws,
                           w.wt,
                           basis,
                           r,
                           side,
                           t
                           ), w, index++);
                windows++;
                if (w.work.largest_cluster > worst_cluster) worst_cluster = w.work.largest_cluster;
                if (w.work.peak_frontier > worst_frontier) worst_frontier = w.work.peak_frontier;
                if (w.work.peak_fusion > worst_fusion) worst_fusion = w.work.peak_fusion;
                if (peak_occupancy > worst_occupancy) worst_occupancy = peak_occupancy;
                if (peak_fusion_list > worst_fusion_list) worst_fusion_list = peak_fusion_list;
              end
            end
          end
        end
        $display(
            "lone defects d=%0d ws=%0d wt=%0d: %0d windows, largest cluster %0d, model frontier %0d, fusion %0d, design frontier %0d, fusion %0d",
            d, 2 + weights / 2, 2 + weights % 2, windows, worst_cluster, worst_frontier,
            worst_fusion, worst_occupancy, worst_fusion_list);
      end
    end
  endtask

  bit trace;
  always @(posedge clk) begin
    if (u_growth.lost_now != LostNone && u_growth.lost_q == LostNone)
      $display(
          "%0d lost %0d: label %0d room %0d grow %0d fuse %0d fusion %0d occ %0d",
          cycle,
          u_growth.lost_now,
          u_growth.lab_lost,
          u_growth.cand_ready,
          u_growth.gr_lost,
          u_growth.fs_lost,
          u_growth.u_grow.fusion_q,
          u_growth.occupancy_q
      );
    if (trace && growth_event.growth_step) $display("%0d growth step event", cycle);
    if (trace && u_growth.state_q != u_growth.state_d)
      $display(
          "%0d state %0d -> %0d labels %0d active %0d",
          cycle,
          u_growth.state_q,
          u_growth.state_d,
          u_growth.labels,
          uf_active_count
      );
  end

  int skip = 0;

  always @(posedge clk) begin
    if (trace && u_growth.u_fuse.u_valid_q)
      $display(
          "%0d U root %0d bnd %0d claim %0d merge %0d label %0d go %0d vtx (%0d,%0d,%0d)",
          cycle,
          u_growth.u_fuse.u_root_q,
          u_growth.u_fuse.u_boundary_q,
          u_growth.u_fuse.u_claim_q,
          u_growth.u_fuse.u_merge_q,
          u_growth.u_fuse.u_label_q,
          u_growth.u_fuse.u_go,
          u_growth.u_fuse.u_vtx_q.t,
          u_growth.u_fuse.u_vtx_q.y,
          u_growth.u_fuse.u_vtx_q.x
      );
    if (trace && u_growth.fu_wr_en)
      $display(
          "%0d FW addr %0d data %h mask %h tail %0d.%0d buf %0d",
          cycle,
          u_growth.fu_wr_addr,
          u_growth.fu_wr_data,
          u_growth.fu_wr_mask,
          u_growth.u_fusion.tail_q.word,
          u_growth.u_fusion.tail_q.lane,
          u_growth.u_fusion.buf_n_q
      );
    if (trace && u_growth.fu_rd_en)
      $display(
          "%0d FR addr %0d head %0d.%0d",
          cycle,
          u_growth.fu_rd_addr,
          u_growth.u_fusion.head_q.word,
          u_growth.u_fusion.head_q.lane
      );
    if (trace && u_growth.gr_app_valid != 0)
      $display("%0d A root %0d lanes %b", cycle, u_growth.gr_app_label, u_growth.gr_app_valid);
  end

  always @(posedge clk) begin
    if (trace && u_growth.u_grow.e_valid)
      $display(
          "%0d E (%0d,%0d,%0d) root %0d act %0d slot %0d sq %0d g %0d abs %b app %b fwdc %b fwdl %b",
          cycle,
          u_growth.u_grow.e_vtx.t,
          u_growth.u_grow.e_vtx.y,
          u_growth.u_grow.e_vtx.x,
          u_growth.u_grow.e_root,
          u_growth.u_grow.e_active,
          u_growth.u_grow.e_slot,
          u_growth.u_grow.e_squash,
          u_growth.u_grow.g_before,
          u_growth.u_grow.absorb,
          u_growth.u_grow.append,
          u_growth.u_grow.fwd_center,
          u_growth.u_grow.fwd_label
      );
  end

  initial begin
    int windows = 0;
    int seed = 1;
    trace = $test$plusargs("trace");
    void'($value$plusargs("SKIP=%d", skip));
    if (skip != 0) begin
      $display("skipping the directed windows and %0d random ones", skip);
    end
    void'($value$plusargs("SEED=%d", seed));
    rng = new(seed);
    start = 1'b0;
    load_abort = 1'b0;
    abandoned = 1'b0;
    grown_ready = 1'b0;
    peel_find_valid = 1'b0;
    peel_find_req = '0;
    repeat (4) @(posedge clk);
    rst_n = 1'b1;
    repeat (4) @(posedge clk);

`ifdef TB_GROWTH_LONE
    lone_defect_runs();
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
`endif

    if (skip == 0) begin
      directed_runs();
      busy_ports = 1'b1;
      directed_runs();
      busy_ports = 1'b0;
      load_growth_runs();
      busy_ports = 1'b1;
      load_growth_runs();
      busy_ports = 1'b0;
    end

    // Random windows at every distance
    for (int d = 3; d <= 17; d += 2) begin
      for (int k = 0; k < 6; k++) begin
        bsq_window w;
        busy_ports = k % 2;
        w = random_window(
            d,
            k % 2,
            d + int'(rng.below(
                3
            )),
            (d + 1) / 2,
            k != 0,
            k != 1,
            (k < 3) ? 10_000 : 30_000,
            (k % 3 == 2) ? 20_000 : 0,
            k < 4
        );
        rate_window = 1'b1;
        if (windows >= skip) run_window($sformatf("random d=%0d k=%0d", d, k), w, 10 + windows);
        rate_window = 1'b0;
        windows++;
      end
    end

    // A dense window past the candidate capacity, and a full frontier list:
    // sparse seeds whose shells overflow the list, found by the model
    begin
      bsq_window w;
      int found = 0;
      w = random_window(17, 0, 20, 10, 1'b1, 1'b1, 120_000, 0, 1'b1);
      run_window("dense window", w, 90);
      for (int k = 0; k < 40 && found < 2; k++) begin
        int step;
        step = 3 + k % 3;
        w = empty_window(17, 24, 12);
        for (int t = 1 + k % 2; t < 23; t += step)
        for (int y = 1 + k % 4; y < 17; y += step)
        for (int x = k % 2; x < 8; x += 3) if (rng.chance(800_000)) defect_at(w, t, y, x);
        w.decode();
        if (w.lost == LostFrontier && w.work.peak_frontier >= int'(Cfg.frontier_depth) - 6) begin
          run_window($sformatf("full frontier %0d", found), w, 91 + k);
          $display("full frontier: model peak %0d, lost %0d", w.work.peak_frontier, w.lost);
          found++;
        end
      end
      if (found == 0) begin
        $display("ERROR no window with a full frontier list found");
        errors++;
      end
    end

    // Lists at their capacity at a step start. Each pair of defects three
    // layers apart absorbs two shells of six in step 2, so step 3 starts with
    // 384 entries from lane 2 of a word. With one pair starting in layer 0 it
    // starts with 383, and the tail lane is then below the oldest entry's lane.
    for (int k = 0; k < 2; k++) begin
      bsq_window w;
      int n;
      w = new(17, 1'b0, 18, 9, 1'b0, 1'b0, 40);
      n = 0;
      for (int t = 1; t < 17 && n < 64; t += 6)
      for (int y = 2; y < 17 && n < 64; y += 4)
      for (int x = 1; x < 7 && n < 64; x += 2) begin
        int first;
        first = (k == 1 && n == 0) ? 0 : t;
        defect_at(w, first, y, x);
        defect_at(w, first + 3, y, x);
        n += 2;
      end
      w.decode();
      if (w.step_entries.size() < 3 || w.step_entries[2] != 384 - k) begin
        $display("ERROR full list %0d: step 3 of the model takes %0d entries, not %0d", k,
                 w.step_entries.size() < 3 ? 0 : w.step_entries[2], 384 - k);
        errors++;
      end
      run_window($sformatf("full list %0d", k), w, 100 + k);
    end

    erased_row_runs();
    busy_ports = 1'b1;
    erased_row_runs();
    busy_ports = 1'b0;

    // Aborted loads, each window then loaded again. The ports are busy, so
    // that a vertex stays in labelling past the abort.
    for (int k = 0; k < 4; k++) begin
      bsq_window w;
      busy_ports = 1'b1;
      w = random_window(13, k % 2, 14, 7, 1'b1, 1'b1, 30_000, (k >= 2) ? 20_000 : 0, 1'b1);
      run_aborted($sformatf("aborted load %0d", k), w, 95 + k);
    end

    // Aborted loads with a table request waiting to be taken, which the
    // engine must keep offering
    table_stalls = 1'b1;
    for (int k = 0; k < 3; k++) begin
      bsq_window w;
      w = random_window(13, k % 2, 14, 7, 1'b1, 1'b1, 30_000, (k == 1) ? 20_000 : 0, 1'b1);
      run_aborted($sformatf("aborted load with a request waiting %0d", k), w, 120 + k, 1'b1);
    end
    table_stalls = 1'b0;
    busy_ports   = 1'b0;

    // Windows abandoned in labels, grow and fusion, with ready and busy ports
    for (int k = 0; k < 6; k++) begin
      bsq_window w;
      bsq_window next;
      engine_phase_e at;
      at = (k % 3 == 0) ? PhaseLabel : (k % 3 == 1) ? PhaseGrow : PhaseFusion;
      busy_ports = k >= 3;
      w = random_window(13, k % 2, 14, 7, 1'b1, 1'b1, 30_000, (k == 4) ? 20_000 : 0, 1'b1);
      next = random_window(11, !(k % 2), 12, 6, 1'b1, 1'b1, 20_000, (k == 1) ? 20_000 : 0, 1'b1);
      run_abandoned($sformatf("abandoned %0d", k), w, 110 + 2 * k, at, 1 + k, next);
    end
    busy_ports = 1'b0;
    $display("abandoned windows: result at most %0d cycles after the abandon", abandon_worst);

    $display("grow and fusion cycles %0d for %0d entries", total_grow_cycles, total_entries);
    $display("windows over the cycle bound: %0d", bound_misses);
`ifdef TB_GROWTH_LOAD
    // Cold loads of whole windows at d = 17, p = 0.5 %, items offered one a
    // cycle: cycles from start to the last label
    begin
      int unsigned cold_total = 0;
      int unsigned cold_worst = 0;
      int unsigned cold_items = 0;
      for (int k = 0; k < 20; k++) begin
        bsq_window w;
        w = random_window(17, k % 2, 34, 17, 1'b1, 1'b1, 5_000, 0, 1'b1);
        run_window($sformatf("cold d=17 %0d", k), w, 120 + k);
        $display(
            "cold load d=17 window %0d: %0d cycles for %0d load items, %0d until the last item, %0d with the predecoder full, %0d with a candidate waiting for its layers",
            k, load_cycles, w.load_items.size(), items_cycles, queue_full, layer_waits);
        cold_total += load_cycles;
        cold_items += w.load_items.size();
        if (load_cycles > cold_worst) cold_worst = load_cycles;
      end
      $display("cold load d=17, p=0.5%%: mean %0.1f cycles, worst %0d, for %0.1f items a window",
               real'(cold_total) / 20.0, cold_worst, real'(cold_items) / 20.0);
    end
    $display("label stalls %0d for %0d predecoder answers, %0d label writes waiting", total_stalls,
             total_answers, total_write_waits);
`endif
`ifndef TB_GROWTH_BOUND
    // Grow and fusion rates of whole windows at d = 17, p = 0.5 %, ready ports
    begin
      int unsigned grow_sum;
      int unsigned grow_entries;
      int unsigned fusion_sum;
      int unsigned fusion_entries;
      int unsigned skipped0;
      int unsigned appends0;
      int unsigned update0;
      int unsigned room0;
      int unsigned turned0;
      int unsigned waits0;
      int unsigned steps;
      int unsigned head0;
      int unsigned mid0;
      int unsigned tail0;

      grow_sum = 0;
      grow_entries = 0;
      fusion_sum = 0;
      fusion_entries = 0;
      skipped0 = skipped;
      appends0 = squash_appends;
      update0 = squash_update;
      room0 = squash_room;
      turned0 = squash_fusion;
      waits0 = fusion_waits;
      steps = 0;
      head0 = grow_head_idle;
      mid0 = grow_mid_idle;
      tail0 = grow_tail_idle;
      for (int k = 0; k < 20; k++) begin
        bsq_window w;
        w = random_window(17, k % 2, 34, 17, 1'b1, 1'b1, 5_000, 0, 1'b1);
        run_window($sformatf("rate d=17 %0d", k), w, 160 + k);
        grow_sum += grow_cycles;
        fusion_sum += fusion_cycles;
        grow_entries += w.work.frontier_visits;
        fusion_entries += w.work.fusion_entries;
        steps += w.work.growth_steps;
      end
      $display(
          "d=17, p=0.5%%: %0.2f cycles a grow entry (%0d for %0d), %0.2f a fusion entry (%0d for %0d), %0d steps",
          real'(grow_sum) / real'(grow_entries), grow_sum, grow_entries,
          real'(fusion_sum) / real'(fusion_entries), fusion_sum, fusion_entries, steps);
      $display(
          "d=17, p=0.5%%: skipped entries %0d, squashes for appends %0d, size updates %0d, list room %0d; fusion entries turned back %0d, cycles U waits %0d",
          skipped - skipped0, squash_appends - appends0, squash_update - update0,
          squash_room - room0, squash_fusion - turned0, fusion_waits - waits0);
      $display(
          "d=17, p=0.5%%: grow cycles without an entry %0d before the first, %0d between, %0d after the last",
          grow_head_idle - head0, grow_mid_idle - mid0, grow_tail_idle - tail0);
    end
`endif
    // After the rate windows, so that those stay the same windows
    skip_runs();

    if (rate_grow_entries != 0 && rate_fusion_entries != 0) begin
      $display(
          "random windows with ready ports: %0.2f cycles a grow entry (%0d for %0d), %0.2f a fusion entry (%0d for %0d), fill included",
          real'(rate_grow_cycles) / real'(rate_grow_entries), rate_grow_cycles, rate_grow_entries,
          real'(rate_fusion_cycles) / real'(rate_fusion_entries), rate_fusion_cycles,
          rate_fusion_entries);
    end
    $display(
        "skipped entries %0d, squashes: erasure %0d, write stage busy %0d; fusion entries turned back %0d",
        skipped, squash_erasure, squash_busy, squash_fusion);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

endmodule
