// Vertex plane against an array model of the window, the label table and the list banks
module tb_plane;
  import bsq_pkg::*;
  import bsq_model_pkg::slot_end;
  import bsq_model_pkg::slot_end_t;
  import bsq_model_pkg::EndNone;
  import bsq_model_pkg::EndVertex;
  import bsq_model_pkg::EndLeft;

  localparam cfg_t Cfg = CfgDefault;
  localparam int unsigned LabelW = int'(Cfg.label_w);
  localparam int unsigned ListDepth = list_bank_depth(Cfg);
  localparam int unsigned ListAddrW = $clog2(ListDepth);
  localparam int unsigned Windows = 150;
  localparam int unsigned WindowCycles = 500;
  localparam int unsigned LayersMax = 36;
  localparam int unsigned AuxEntries = 512;
  // One address a cycle, through every word of the banks
  localparam int unsigned SweepWords = VpDepth;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = !clk;

  // Ports
  logic                                       geom_valid;
  vp_geom_t                                   geom;
  logic                                       nbr_valid;
  vp_nbr_req_t                                nbr_req;
  logic                                       nbr_rsp_valid;
  vp_nbr_rsp_t                                nbr_rsp;
  logic                                       wr_valid;
  vp_wr_t                                     wr;
  logic                                       load_wr_valid;
  vp_wr_t                                     load_wr;
  logic                                       aux_valid;
  logic                                       aux_ready;
  vp_aux_req_t                                aux_req;
  logic                                       aux_rsp_valid;
  logic        [ AuxDataW-1:0]                aux_rsp;
  logic        [ListBanks-1:0]                list_rd_en;
  logic        [ListBanks-1:0][ListAddrW-1:0] list_rd_addr;
  logic        [ListBanks-1:0][ListWordW-1:0] list_rd_data;
  logic        [ListBanks-1:0]                list_wr_en;
  logic        [ListBanks-1:0][ListAddrW-1:0] list_wr_addr;
  logic        [ListBanks-1:0][ListWordW-1:0] list_wr_data;
  logic        [ListBanks-1:0][ListWordW-1:0] list_wr_mask;
  logic                                       sweep_start;
  logic                                       sweep_busy;
  logic        [     LayerW:0]                clear_layers;
  logic                                       init_done;

  bsq_vertex_plane #(
      .Cfg(Cfg)
  ) u_dut (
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
      .sweep_start_i  (sweep_start),
      .sweep_busy_o   (sweep_busy),
      .clear_layers_o (clear_layers),
      .init_done_o    (init_done)
  );

  // Window geometry
  int distance;
  int basis;
  int layers;
  bit open_bottom;
  bit open_top;

  function automatic int cols();
    return (distance - 1) / 2;
  endfunction

  function automatic int row_flip(int y);
    return (y + basis) % 2;
  endfunction

  // Neighbor in slot s, from corner columns: a vertex (y, x) sits at corner
  // column 2x + 2 - flip(y), its space neighbors one row and one corner
  // column away, and corner columns 1 to d - 1 hold vertices
  typedef struct {
    slot_kind_e kind;
    bit         left;
    int         t;
    int         y;
    int         x;
  } neighbor_t;

  function automatic neighbor_t neighbor(int t, int y, int x, int s);
    neighbor_t n;
    n.kind = SlotAbsent;
    n.left = 1'b0;
    n.t = t;
    n.y = y;
    n.x = x;
    if (s < 4) begin
      int corner;
      int next_corner;
      corner = 2 * x + 2 - row_flip(y);
      n.y = (s < 2) ? y - 1 : y + 1;
      next_corner = (s % 2 == 0) ? corner - 1 : corner + 1;
      if (n.y < 0 || n.y > distance) return n;
      if (next_corner < 1) begin
        n.kind = SlotBoundary;
        n.left = 1'b1;
      end else if (next_corner > distance - 1) begin
        n.kind = SlotBoundary;
      end else begin
        n.kind = SlotVertex;
        n.x = (next_corner - 2 + row_flip(n.y)) / 2;
      end
    end else if (s == 4) begin
      if (t > 0) begin
        n.kind = SlotVertex;
        n.t = t - 1;
      end else if (open_bottom) n.kind = SlotBoundary;
    end else begin
      if (t < layers - 1) begin
        n.kind = SlotVertex;
        n.t = t + 1;
      end else if (open_top) n.kind = SlotBoundary;
    end
    return n;
  endfunction

  // The geometry above against the reference model's slot ends
  task automatic check_geometry();
    for (int t = 0; t < layers; t++) begin
      for (int y = 0; y <= distance; y++) begin
        for (int x = 0; x < cols(); x++) begin
          for (int s = 0; s < 6; s++) begin
            neighbor_t n;
            slot_end_t e;
            bit same;
            n = neighbor(t, y, x, s);
            e = slot_end(distance, basis[0], layers, open_bottom, open_top, t, y, x, s);
            case (e.kind)
              EndNone:   same = n.kind == SlotAbsent;
              EndVertex: same = n.kind == SlotVertex && n.t == e.t && n.y == e.y && n.x == e.x;
              EndLeft:   same = n.kind == SlotBoundary && n.left;
              default:   same = n.kind == SlotBoundary && !n.left;
            endcase
            if (!same) begin
              $display("ERROR: d=%0d basis=%0d slot %0d of (%0d, %0d, %0d): model %p", distance,
                       basis, s, t, y, x, e);
              errors++;
            end
          end
        end
      end
    end
  endtask

  // Reference plane, label kept at the stored width
  vp_field_t plane[LayersMax][RowsMax][RowStride];

  function automatic vp_field_t clear_field();
    vp_field_t field;
    field.label  = label_mark(Cfg, MarkUntouched);
    field.grow   = '0;
    field.defect = 1'b0;
    field.erased = 1'b0;
    return field;
  endfunction

  task automatic clear_plane();
    foreach (plane[t, y, x]) plane[t][y][x] = clear_field();
  endtask

  function automatic label_t stored_label(label_t label);
    return label_t'(label[LabelW-1:0]);
  endfunction

  task automatic apply_write(vp_wr_t w);
    int t;
    int y;
    int x;
    t = int'(w.vtx.t);
    y = int'(w.vtx.y);
    x = int'(w.vtx.x);
    if (w.center_en.label) plane[t][y][x].label = stored_label(w.value.label);
    if (w.center_en.grow) plane[t][y][x].grow = w.value.grow;
    if (w.center_en.defect) plane[t][y][x].defect = w.value.defect;
    if (w.center_en.erased) plane[t][y][x].erased = w.value.erased;
    for (int s = 0; s < 6; s++) begin
      neighbor_t n;
      n = neighbor(t, y, x, s);
      if (w.slot_label_en[s] && n.kind == SlotVertex) begin
        plane[n.t][n.y][n.x].label = stored_label(w.value.label);
      end
    end
  endtask

  function automatic vp_nbr_rsp_t expected_rsp(vp_nbr_req_t req);
    vp_nbr_rsp_t rsp;
    int t;
    int y;
    int x;
    t = int'(req.vtx.t);
    y = int'(req.vtx.y);
    x = int'(req.vtx.x);
    rsp = '0;
    rsp.vtx = req.vtx;
    rsp.tag = req.tag;
    rsp.center = plane[t][y][x];
    for (int s = 0; s < 6; s++) begin
      neighbor_t n;
      n = neighbor(t, y, x, s);
      rsp.slot[s].kind = n.kind;
      rsp.slot[s].left = n.left;
      if (n.kind == SlotVertex) rsp.slot[s].field = plane[n.t][n.y][n.x];
    end
    return rsp;
  endfunction

  function automatic bit rsp_matches(vp_nbr_rsp_t got, vp_nbr_rsp_t want);
    if (got.vtx !== want.vtx || got.tag !== want.tag || got.center !== want.center) return 1'b0;
    for (int s = 0; s < 6; s++) begin
      if (got.slot[s].kind !== want.slot[s].kind || got.slot[s].left !== want.slot[s].left) begin
        return 1'b0;
      end
      if (want.slot[s].kind == SlotVertex && got.slot[s].field !== want.slot[s].field) return 1'b0;
    end
    return 1'b1;
  endfunction

  // Random traffic, with a hot spot where reads and writes meet
  int read_percent;
  int write_percent;
  int hot_percent;
  int hot_t;
  int hot_y;
  int hot_x;
  // Traffic under a sweep stays in the layers it has cleared
  int layer_limit;

  function automatic vtx_t random_vertex();
    vtx_t vtx;
    int   t;
    int   y;
    int   x;
    if ($urandom % 100 < hot_percent) begin
      t = hot_t + int'($urandom % 3) - 1;
      y = hot_y + int'($urandom % 5) - 2;
      x = hot_x + int'($urandom % 3) - 1;
      if (t < 0) t = 0;
      if (t > layer_limit - 1) t = layer_limit - 1;
      if (y < 0) y = 0;
      if (y > distance) y = distance;
      if (x < 0) x = 0;
      if (x > cols() - 1) x = cols() - 1;
    end else begin
      t = $urandom % layer_limit;
      y = $urandom % (distance + 1);
      x = $urandom % cols();
    end
    vtx.t = LayerW'(t);
    vtx.y = YW'(y);
    vtx.x = XW'(x);
    return vtx;
  endfunction

  function automatic vp_wr_t random_write();
    vp_wr_t w;
    w.vtx = random_vertex();
    w.center_en = vp_field_en_t'($urandom);
    w.slot_label_en = ($urandom % 3 == 0) ? 6'($urandom) : '0;
    w.value.label = label_t'($urandom);
    w.value.grow = GrowW'($urandom);
    w.value.defect = 1'($urandom);
    w.value.erased = 1'($urandom);
    return w;
  endfunction

  // Banks by (layer mod 3, row-pair parity)
  function automatic int vertex_bank(int t, int y);
    return 2 * (t % 3) + (y / 2) % 2;
  endfunction

  // Banks a first-channel write may touch
  function automatic logic [VpBanks-1:0] write_banks(vp_wr_t w);
    logic [VpBanks-1:0] banks;
    int t;
    int y;
    t = int'(w.vtx.t);
    y = int'(w.vtx.y);
    banks = '0;
    banks[vertex_bank(t, y)] = 1'b1;
    if (w.slot_label_en[3:0] != '0) banks[vertex_bank(t, y)^1] = 1'b1;
    if (w.slot_label_en[4] && t > 0) banks[vertex_bank(t-1, y)] = 1'b1;
    if (w.slot_label_en[5] && t < layers - 1) banks[vertex_bank(t+1, y)] = 1'b1;
    return banks;
  endfunction

  // A vertex among the center and the six slots of a read
  function automatic bit in_neighborhood(vtx_t center, vtx_t vtx);
    if (center == vtx) return 1'b1;
    for (int s = 0; s < 6; s++) begin
      neighbor_t n;
      n = neighbor(int'(center.t), int'(center.y), int'(center.x), s);
      if (n.kind == SlotVertex && n.t == int'(vtx.t) && n.y == int'(vtx.y) && n.x == int'(vtx.x)) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // Second channel: the defect and erased fields of the center, on a bank the
  // first channel leaves free
  function automatic vp_wr_t random_load_write();
    vp_wr_t w;
    w = random_write();
    w.slot_label_en = '0;
    w.center_en.label = 1'b0;
    w.center_en.grow = 1'b0;
    return w;
  endfunction

  // Label table and pair list
  logic [AuxDataW-1:0] aux_model[AuxEntries];
  bit aux_known[AuxEntries];
  bit aux_fire_q;
  vp_aux_req_t aux_written[$];

  function automatic int aux_entry(vp_aux_req_t req);
    return req.pair_list ? 256 + int'(req.index[7:0]) : int'(req.index);
  endfunction

  function automatic vp_aux_req_t random_aux();
    vp_aux_req_t req;
    req.write = $urandom % 2;
    req.pair_list = Cfg.predecode && $urandom % 2;
    req.index = AuxIndexW'($urandom % (Cfg.predecode ? 256 : 512));
    req.data = AuxDataW'($urandom);
    if (!req.write && aux_written.size() != 0 && $urandom % 4 != 0) begin
      vp_aux_req_t old;
      old = aux_written[$urandom%aux_written.size()];
      req.pair_list = old.pair_list;
      req.index = old.index;
    end
    return req;
  endfunction

  // List banks
  logic [ListWordW-1:0] list_model[ListBanks][ListDepth];
  logic [ListWordW-1:0] list_known[ListBanks][ListDepth];

  // Checks and counts
  typedef struct {
    vp_nbr_req_t req;
    vp_nbr_rsp_t seen;
    int          due;
  } pending_t;

  pending_t pending[$];

  typedef struct {
    int                  entry;
    bit                  known;
    logic [AuxDataW-1:0] data;
    int                  due;
  } aux_pending_t;

  aux_pending_t aux_pending[$];
  int list_rd_addr_q[ListBanks];
  bit list_rd_q[ListBanks];

  int cycle;
  int errors;
  int responses;
  int corrected[3];
  int kinds[4];
  int left_boundaries;
  int time_boundaries;
  int aux_reads;
  int aux_writes;
  int aux_stalls;
  int list_reads;
  int distances[18];
  bit traffic;
  int load_writes;
  int both_writes;
  int bank_handovers;
  int same_word_reads;
  int swept_reads;
  int swept_writes;
  int sweep_stalls;
  logic [VpBanks-1:0] load_bank_q;
  logic [VpBanks-1:0] write_bank_q;

  always @(posedge clk) begin
    if (!rst_n) begin
      pending.delete();
      aux_pending.delete();
      aux_fire_q <= 1'b0;
      foreach (list_rd_q[bank]) list_rd_q[bank] = 1'b0;
    end else begin
      // Responses due now
      if (nbr_rsp_valid) begin
        if (pending.size() == 0 || pending[0].due != cycle) begin
          $display("ERROR: unexpected response at cycle %0d", cycle);
          errors++;
        end else begin
          vp_nbr_rsp_t want;
          pending_t entry;
          entry = pending.pop_front();
          want  = expected_rsp(entry.req);
          responses++;
          if (!rsp_matches(nbr_rsp, want)) begin
            $display("ERROR: d=%0d basis=%0d layers=%0d bottom=%0d top=%0d response %p", distance,
                     basis, layers, open_bottom, open_top, nbr_rsp);
            $display("       want %p", want);
            errors++;
          end
          for (int s = 0; s < 6; s++) begin
            kinds[want.slot[s].kind]++;
            if (want.slot[s].left) left_boundaries++;
            if (s >= 4 && want.slot[s].kind == SlotBoundary) time_boundaries++;
          end
        end
      end else if (pending.size() != 0 && pending[0].due <= cycle) begin
        $display("ERROR: missing response at cycle %0d", cycle);
        errors++;
        void'(pending.pop_front());
      end

      // Writes that change a pending answer, by age
      if (nbr_valid) begin
        pending_t entry;
        entry.req = nbr_req;
        entry.due = cycle + VpNbrLatency;
        pending.push_back(entry);
      end
      foreach (pending[i]) pending[i].seen = expected_rsp(pending[i].req);
      if (wr_valid) apply_write(wr);
      if (load_wr_valid) apply_write(load_wr);
      foreach (pending[i]) begin
        if (expected_rsp(pending[i].req) != pending[i].seen) begin
          corrected[VpNbrLatency-(pending[i].due-cycle)]++;
        end
      end

      // Second channel: writes beside the first, a bank handed from one
      // channel to the other in the next cycle, and reads of a word written
      // in the cycle the banks are read
      if (load_wr_valid) load_writes++;
      if (load_wr_valid && wr_valid) both_writes++;
      if (((load_bank_q & (wr_valid ? write_banks(
              wr
          ) : '0)) | (write_bank_q & (load_wr_valid ? write_banks(
              load_wr
          ) : '0))) != '0) begin
        bank_handovers++;
      end
      load_bank_q  = load_wr_valid ? write_banks(load_wr) : '0;
      write_bank_q = wr_valid ? write_banks(wr) : '0;
      if (nbr_valid && ((wr_valid && int'(wr.vtx.t) == int'(nbr_req.vtx.t) &&
                         int'(wr.vtx.y) / 2 == int'(nbr_req.vtx.y) / 2) ||
                        (load_wr_valid && int'(load_wr.vtx.t) == int'(nbr_req.vtx.t) &&
                         int'(load_wr.vtx.y) / 2 == int'(nbr_req.vtx.y) / 2))) begin
        same_word_reads++;
      end

      // Label table and pair list
      if (aux_rsp_valid) begin
        if (aux_pending.size() == 0 || aux_pending[0].due != cycle) begin
          $display("ERROR: unexpected aux answer at cycle %0d", cycle);
          errors++;
        end else begin
          aux_pending_t entry;
          entry = aux_pending.pop_front();
          if (entry.known) aux_reads++;
          if (entry.known && aux_rsp !== entry.data) begin
            $display("ERROR: cycle %0d aux entry %0d read %h, want %h", cycle, entry.entry,
                     aux_rsp, entry.data);
            errors++;
          end
        end
      end else if (aux_pending.size() != 0 && aux_pending[0].due <= cycle) begin
        $display("ERROR: missing aux answer at cycle %0d", cycle);
        errors++;
        void'(aux_pending.pop_front());
      end
      if (aux_valid && !aux_ready) aux_stalls++;
      aux_fire_q <= aux_valid && aux_ready;
      if (aux_valid && aux_ready) begin
        if (aux_req.write) begin
          aux_model[aux_entry(aux_req)] = aux_req.data;
          aux_known[aux_entry(aux_req)] = 1'b1;
          aux_written.push_back(aux_req);
          if (aux_written.size() > 16) void'(aux_written.pop_front());
          aux_writes++;
        end else begin
          aux_pending_t entry;
          entry.entry = aux_entry(aux_req);
          entry.known = aux_known[entry.entry];
          entry.data  = aux_model[entry.entry];
          entry.due   = cycle + VpAuxLatency;
          aux_pending.push_back(entry);
        end
      end

      // List banks
      for (int bank = 0; bank < ListBanks; bank++) begin
        if (list_rd_q[bank]) begin
          logic [ListWordW-1:0] known;
          known = list_known[bank][list_rd_addr_q[bank]];
          list_reads++;
          if (((list_rd_data[bank] ^ list_model[bank][list_rd_addr_q[bank]]) & known) !== '0) begin
            $display("ERROR: list bank %0d word %0d read %h, want %h where %h", bank,
                     list_rd_addr_q[bank], list_rd_data[bank],
                     list_model[bank][list_rd_addr_q[bank]], known);
            errors++;
          end
        end
        list_rd_q[bank] = list_rd_en[bank];
        list_rd_addr_q[bank] = int'(list_rd_addr[bank]);
        if (list_wr_en[bank]) begin
          int addr;
          addr = int'(list_wr_addr[bank]);
          list_model[bank][addr] = (list_model[bank][addr] & ~list_wr_mask[bank]) |
              (list_wr_data[bank] & list_wr_mask[bank]);
          list_known[bank][addr] |= list_wr_mask[bank];
        end
      end
      cycle++;
    end
  end

  // Driver, one time unit after the clock edge
  task automatic idle_inputs();
    geom_valid = 1'b0;
    nbr_valid = 1'b0;
    nbr_req = 'x;
    wr_valid = 1'b0;
    wr = 'x;
    load_wr_valid = 1'b0;
    load_wr = 'x;
    aux_valid = 1'b0;
    aux_req = 'x;
    list_rd_en = '0;
    list_wr_en = '0;
    sweep_start = 1'b0;
  endtask

  task automatic drive_cycle();
    bit aux_hold;
    aux_hold = aux_valid && !aux_fire_q;
    nbr_valid = $urandom % 100 < read_percent;
    nbr_req.vtx = random_vertex();
    nbr_req.tag = VpTagW'($urandom);
    wr_valid = $urandom % 100 < write_percent;
    wr = random_write();
    load_wr = random_load_write();
    load_wr_valid = $urandom % 100 < write_percent &&
        (!wr_valid || (write_banks(load_wr) & write_banks(wr)) == '0);

    // The second channel is not corrected, so its writes stay out of the
    // neighborhoods of the reads still in the port
    if (load_wr_valid && nbr_valid && in_neighborhood(nbr_req.vtx, load_wr.vtx)) begin
      load_wr_valid = 1'b0;
    end
    foreach (pending[i]) begin
      if (load_wr_valid && in_neighborhood(pending[i].req.vtx, load_wr.vtx)) load_wr_valid = 1'b0;
    end
    if (!aux_hold) begin
      aux_valid = $urandom % 100 < 30;
      aux_req   = random_aux();
    end
    for (int bank = 0; bank < ListBanks; bank++) begin
      list_rd_en[bank]   = $urandom % 2;
      list_rd_addr[bank] = ListAddrW'($urandom % ListDepth);
      list_wr_en[bank]   = $urandom % 2;
      list_wr_addr[bank] = ListAddrW'($urandom % ListDepth);
      list_wr_data[bank] = {$urandom, $urandom};
      list_wr_mask[bank] = ($urandom % 2) ? '1 : {$urandom, $urandom};
      if (list_wr_en[bank] && list_wr_addr[bank] == list_rd_addr[bank]) list_rd_en[bank] = 1'b0;
    end
  endtask

  // A new window: geometry, then the sweep after the window before. Every
  // other window sends traffic while the sweep runs, in the layers the sweep
  // has cleared, and the others check the pace of an undisturbed sweep. The
  // label table and pair list are kept across the sweep.
  task automatic start_window(int window);
    int cycles;
    int writes;
    bit overlap;
    bit quiet;
    distance = 3 + 2 * (window % 8);
    basis = $urandom % 2;
    layers = (window % 5 == 0) ? LayersMax : 1 + $urandom % LayersMax;
    open_bottom = $urandom % 2;
    open_top = $urandom % 2;
    distances[distance]++;
    check_geometry();
    idle_inputs();
    geom_valid = 1'b1;
    geom.distance = DistW'(distance);
    geom.basis = basis[0];
    geom.num_layers = WinLenW'(layers);
    geom.open_bottom = open_bottom;
    geom.open_top = open_top;
    @(posedge clk);
    #1;
    idle_inputs();
    sweep_start = 1'b1;
    @(posedge clk);
    #1;
    sweep_start = 1'b0;
    clear_plane();
    if (!sweep_busy) begin
      $display("ERROR: no sweep after sweep_start");
      errors++;
    end

    // A write holds the sweep of the banks it takes for a cycle
    overlap = window % 2 == 1;
    read_percent = 40 + $urandom % 61;
    write_percent = 5 + $urandom % 56;
    hot_percent = $urandom % 90;
    hot_t = $urandom % layers;
    hot_y = $urandom % (distance + 1);
    hot_x = $urandom % cols();
    cycles = 0;
    writes = 0;
    while (sweep_busy && cycles <= 8 * SweepWords) begin
      // Clear layers after k cycles: 3 for every five words, at most a cycle late
      if (int'(clear_layers) > 3 * (cycles / 5) ||
          (!overlap && cycles > 0 && int'(clear_layers) < 3 * ((cycles - 1) / 5))) begin
        $display("ERROR: %0d layers clear after %0d sweep cycles", clear_layers, cycles);
        errors++;
      end
      if (overlap) begin
        // A read or a write reaches one layer above its center
        layer_limit = (int'(clear_layers) >= layers) ? layers : int'(clear_layers) - 1;
        quiet = layer_limit <= 0;
        if (quiet) layer_limit = 1;
        drive_cycle();
        if (quiet) begin
          nbr_valid = 1'b0;
          wr_valid = 1'b0;
          load_wr_valid = 1'b0;
        end
        writes += int'(wr_valid) + int'(load_wr_valid) + int'(aux_valid && aux_req.write);
        if (nbr_valid) swept_reads++;
        if (wr_valid || load_wr_valid) swept_writes++;
      end
      @(posedge clk);
      #1;
      cycles++;
    end
    layer_limit = layers;
    if (sweep_busy) begin
      $display("ERROR: sweep longer than %0d cycles", cycles);
      errors++;
    end else if (!overlap && cycles != SweepWords) begin
      $display("ERROR: sweep took %0d cycles, want %0d", cycles, SweepWords);
      errors++;
    end else if (overlap && (cycles < SweepWords || cycles > SweepWords + 2 * writes + 1)) begin
      $display("ERROR: sweep took %0d cycles under %0d writes", cycles, writes);
      errors++;
    end
    if (int'(clear_layers) < LayersMax) begin
      $display("ERROR: %0d layers clear after the sweep", clear_layers);
      errors++;
    end
    if (overlap) sweep_stalls += cycles - SweepWords;
  endtask

  task automatic run_window();
    read_percent  = 40 + $urandom % 61;
    write_percent = 30 + $urandom % 71;
    hot_percent   = $urandom % 90;
    for (int i = 0; i < WindowCycles; i++) begin
      if (i % 16 == 0) begin
        hot_t = $urandom % layers;
        hot_y = $urandom % (distance + 1);
        hot_x = $urandom % cols();
      end
      drive_cycle();
      @(posedge clk);
      #1;
    end
    // Drain, keeping a stalled aux request until it is taken
    nbr_valid = 1'b0;
    wr_valid = 1'b0;
    load_wr_valid = 1'b0;
    list_rd_en = '0;
    list_wr_en = '0;
    while (aux_valid) begin
      @(posedge clk);
      #1;
      if (aux_fire_q) aux_valid = 1'b0;
    end
    idle_inputs();
    repeat (4) @(posedge clk);
    #1;
  endtask

  task automatic reset_dut();
    rst_n = 1'b0;
    idle_inputs();
    repeat (3) @(posedge clk);
    #1;
    rst_n = 1'b1;
    if (init_done) begin
      $display("ERROR: init_done before the first sweep");
      errors++;
    end
    for (int i = 0; i < SweepWords; i++) begin
      if (!sweep_busy || init_done) begin
        $display("ERROR: reset sweep ended after %0d cycles", i);
        errors++;
        break;
      end
      @(posedge clk);
      #1;
    end
    if (sweep_busy || !init_done) begin
      $display("ERROR: no init_done after the reset sweep");
      errors++;
    end
    foreach (aux_known[i]) aux_known[i] = 1'b0;
    aux_written.delete();
  endtask

  initial begin
    errors = 0;
    cycle  = 0;
    idle_inputs();
    layer_limit  = 1;
    swept_reads  = 0;
    swept_writes = 0;
    sweep_stalls = 0;
    foreach (list_known[bank, addr]) list_known[bank][addr] = '0;
    reset_dut();
    for (int window = 0; window < Windows; window++) begin
      if (window == Windows / 2) reset_dut();
      start_window(window);
      run_window();
    end

    $display(
        "responses %0d, changed by the write of the read cycle %0d, of the next %0d, of the one after %0d",
        responses, corrected[0], corrected[1], corrected[2]);
    $display("slots: absent %0d, vertex %0d, boundary %0d (left %0d, time %0d)", kinds[SlotAbsent],
             kinds[SlotVertex], kinds[SlotBoundary], left_boundaries, time_boundaries);
    $display("aux writes %0d, reads %0d, stalls %0d, list reads %0d", aux_writes, aux_reads,
             aux_stalls, list_reads);
    $display(
        "second channel: %0d writes, %0d beside a first-channel write, %0d banks handed over between channels in consecutive cycles",
        load_writes, both_writes, bank_handovers);
    $display("reads of a word written in the cycle its banks are read: %0d", same_word_reads);
    $display("under a sweep: %0d reads, %0d cycles with writes, %0d sweep cycles held",
             swept_reads, swept_writes, sweep_stalls);
    for (int d = 3; d <= 17; d += 2) begin
      if (distances[d] == 0) begin
        $display("ERROR: no window at d = %0d", d);
        errors++;
      end
    end
    if (responses < 10000 || corrected[0] == 0 || corrected[1] == 0 || corrected[2] == 0 ||
        kinds[SlotAbsent] == 0 || kinds[SlotBoundary] == 0 || left_boundaries == 0 ||
        time_boundaries == 0 || aux_reads < 1000 || aux_stalls == 0 || list_reads < 1000 ||
        load_writes < 10000 || both_writes < 5000 || bank_handovers < 1000 ||
        same_word_reads < 1000 || swept_reads < 500 || swept_writes < 500 || sweep_stalls < 500) begin
      $display("ERROR: stimulus missed a case");
      errors++;
    end
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

endmodule
