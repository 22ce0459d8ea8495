// Predecoder on the vertex plane against the reference model's isolated pairs, on random
// windows loaded through the write port
module tb_predecoder;
  import bsq_pkg::*;
  import bsq_model_pkg::*;

  localparam cfg_t Cfg = CfgDefault;
  localparam int unsigned ListDepth = list_bank_depth(Cfg);
  localparam int unsigned ListAddrW = $clog2(ListDepth);
  localparam int unsigned Windows = 300;
  localparam int unsigned LayersMax = 36;
  localparam int unsigned Watchdog = 200_000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = !clk;

  // Plane ports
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
  logic                                       aux_ready;
  logic                                       aux_rsp_valid;
  logic        [ AuxDataW-1:0]                aux_rsp;
  logic        [ListBanks-1:0][ListWordW-1:0] list_rd_data;
  logic                                       sweep_start;
  logic                                       sweep_busy;
  logic                                       init_done;

  // Predecoder ports
  logic                                       flush;
  logic                                       in_valid;
  logic                                       in_ready;
  load_item_t                                 in_item;
  logic                                       out_valid;
  logic                                       out_ready;
  pd_item_t                                   out_item;
  logic                                       pd_idle;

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
      .aux_valid_i    (1'b0),
      .aux_ready_o    (aux_ready),
      .aux_req_i      ('0),
      .aux_rsp_valid_o(aux_rsp_valid),
      .aux_rsp_o      (aux_rsp),
      .list_rd_en_i   ('0),
      .list_rd_addr_i ('0),
      .list_rd_data_o (list_rd_data),
      .list_wr_en_i   ('0),
      .list_wr_addr_i ('0),
      .list_wr_data_i ('0),
      .list_wr_mask_i ('0),
      .sweep_start_i  (sweep_start),
      .sweep_busy_o   (sweep_busy),
      .init_done_o    (init_done)
  );

  bsq_predecoder #(
      .Cfg(Cfg)
  ) u_dut (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .geom_valid_i(geom_valid),
      .geom_i      (geom),
      .flush_i     (flush),
      .in_valid_i  (in_valid),
      .in_ready_o  (in_ready),
      .in_item_i   (in_item),
      .out_valid_o (out_valid),
      .out_ready_i (out_ready),
      .out_item_o  (out_item),
      .nbr_valid_o (nbr_valid),
      .nbr_req_o   (nbr_req),
      .nbr_valid_i (nbr_rsp_valid),
      .nbr_rsp_i   (nbr_rsp),
      .idle_o      (pd_idle)
  );

  // Window
  int distance;
  int basis;
  int layers;
  bit open_bottom;
  bit open_top;
  int weight_space;
  int weight_time;
  bit defect[LayersMax][RowsMax][RowStride];
  bit erased_edge[LayersMax][RowsMax][RowStride * 2 + 1];

  function automatic int cols();
    return (distance - 1) / 2;
  endfunction

  function automatic int row_flip(int y);
    return (y + basis) % 2;
  endfunction

  // Slot s of (t, y, x) from corner columns: kind 0 absent, 1 vertex,
  // 2 boundary, with the neighbor or, for a space slot, the data qubit of
  // the edge (frame row and corner column)
  typedef struct {
    int kind;
    int t;
    int y;
    int x;
    int qubit_row;
    int qubit_col;
  } neighbor_t;

  function automatic neighbor_t neighbor(int t, int y, int x, int s);
    neighbor_t n;
    n.kind = 0;
    n.t = t;
    n.y = y;
    n.x = x;
    n.qubit_row = -1;
    n.qubit_col = -1;
    if (s < 4) begin
      int corner;
      int next_corner;
      corner = 2 * x + 2 - row_flip(y);
      n.y = (s < 2) ? y - 1 : y + 1;
      next_corner = (s % 2 == 0) ? corner - 1 : corner + 1;
      if (n.y < 0 || n.y > distance) return n;
      n.qubit_row = (s < 2) ? y - 1 : y;
      n.qubit_col = (s % 2 == 0) ? corner - 1 : corner;
      if (next_corner < 1 || next_corner > distance - 1) n.kind = 2;
      else begin
        n.kind = 1;
        n.x = (next_corner - 2 + row_flip(n.y)) / 2;
      end
    end else if (s == 4) begin
      if (t > 0) begin
        n.kind = 1;
        n.t = t - 1;
      end else if (open_bottom) n.kind = 2;
    end else begin
      if (t < layers - 1) begin
        n.kind = 1;
        n.t = t + 1;
      end else if (open_top) n.kind = 2;
    end
    return n;
  endfunction

  function automatic logic [3:0] erased_slots(int t, int y, int x);
    logic [3:0] slots;
    for (int s = 0; s < 4; s++) begin
      neighbor_t n;
      n = neighbor(t, y, x, s);
      slots[s] = n.kind != 0 && erased_edge[t][n.qubit_row][n.qubit_col];
    end
    return slots;
  endfunction

  function automatic bit touches_erased(int t, int y, int x);
    return erased_slots(t, y, x) != '0;
  endfunction

  // The only defect neighbor over a window edge, or slot -1
  function automatic int sole_defect_slot(int t, int y, int x);
    int found;
    found = -1;
    for (int s = 0; s < 6; s++) begin
      neighbor_t n;
      n = neighbor(t, y, x, s);
      if (n.kind == 1 && defect[n.t][n.y][n.x]) begin
        if (found >= 0) return -1;
        found = s;
      end
    end
    return found;
  endfunction

  // Isolated-pair rule: partner slot or -1
  // With unequal weights only the lighter kind of edge may join a pair
  function automatic bit light_slot(int s);
    return (s < 4) ? weight_space <= weight_time : weight_time <= weight_space;
  endfunction

  function automatic int pair_slot(int t, int y, int x, bit use_erasure = 1'b1,
                                   bit use_weight = 1'b1);
    int s;
    neighbor_t n;
    int back;
    neighbor_t m;
    if (!defect[t][y][x] || (use_erasure && touches_erased(t, y, x))) return -1;
    s = sole_defect_slot(t, y, x);
    if (s < 0 || (use_weight && !light_slot(s))) return -1;
    n = neighbor(t, y, x, s);
    if (use_erasure && touches_erased(n.t, n.y, n.x)) return -1;
    back = sole_defect_slot(n.t, n.y, n.x);
    if (back < 0) return -1;
    m = neighbor(n.t, n.y, n.x, back);
    if (m.t != t || m.y != y || m.x != x) return -1;
    return s;
  endfunction

  // Items of the window in load order, and the expected answers
  bsq_window model_window;
  int errors;
  int expected_reads;
  int erased_blocks;
  int degraded_windows;
  int heavy_blocks;
  int unequal_pairs[2][2];
  load_item_t items[$];
  pd_item_t expected[$];
  int item_layer_count[LayersMax];

  task automatic make_window(int window);
    int density;
    int erase_density;
    distance = 3 + 2 * (window % 8);
    basis = $urandom % 2;
    layers = (window % 7 == 0) ? LayersMax : 1 + $urandom % LayersMax;
    open_bottom = $urandom % 2;
    open_top = $urandom % 2;
    weight_space = (window % 3 == 1) ? 3 : 2;
    weight_time = (window % 3 == 2) ? 3 : 2;
    density = ($urandom % 5 == 0) ? 0 : 1 + $urandom % 80;
    erase_density = ($urandom % 3 == 0) ? 0 : $urandom % 40;
    foreach (defect[t, y, x]) begin
      defect[t][y][x] = t < layers && y <= distance && x < cols() && $urandom % 1000 < density;
    end
    foreach (erased_edge[t, r, c]) erased_edge[t][r][c] = $urandom % 1000 < erase_density;

    // Planted pairs
    repeat ($urandom % 12) begin
      int t;
      int y;
      int x;
      int s;
      neighbor_t n;
      t = $urandom % layers;
      y = $urandom % (distance + 1);
      x = $urandom % cols();
      s = $urandom % 6;
      n = neighbor(t, y, x, s);
      if (n.kind == 1) begin
        defect[t][y][x] = 1'b1;
        defect[n.t][n.y][n.x] = 1'b1;
      end
    end

    // Items and pairs of the reference model, checked against the corner
    // column geometry above
    model_window = new(distance, basis[0], layers, layers, open_bottom, open_top, 0);
    model_window.predecode = 1'b1;
    model_window.ws = weight_space;
    model_window.wt = weight_time;
    for (int t = 0; t < layers; t++) begin
      for (int y = 0; y <= distance; y++) begin
        for (int x = 0; x < cols(); x++) model_window.events[t][frame_bit(y, x)] = defect[t][y][x];
      end
      for (int r = 0; r < distance; r++) begin
        for (int c = 0; c < distance; c++) begin
          if (erased_edge[t][r][c]) model_window.set_erased_frame(t, r, c);
        end
      end
    end
    model_window.build_load();
    items = model_window.load_items;
    expected_reads = 0;
    expected.delete();
    for (int i = 0; i < items.size(); i++) begin
      pd_item_t answer;
      int t;
      int y;
      int x;
      int v;
      int s;
      t = int'(items[i].vtx.t);
      y = int'(items[i].vtx.y);
      x = int'(items[i].vtx.x);
      if (items[i].layer_end) item_layer_count[t] = i + 1;
      if (items[i].defect || items[i].erased) begin
        if (items[i].defect != defect[t][y][x] || items[i].erased_slots != erased_slots(
                t, y, x
            ) || items[i].erased != touches_erased(
                t, y, x
            )) begin
          $display("ERROR: model item %p, geometry defect %0d erased slots %b", items[i],
                   defect[t][y][x], erased_slots(t, y, x));
          errors++;
        end
      end
      answer.item = items[i];
      answer.pair = PairNone;
      answer.partner = SlotUpLeft;
      v = model_window.vid(t, y, x);
      if (model_window.partner[v] >= 0) begin
        s = model_window.slot_to(v, model_window.partner[v]);
        answer.partner = slot_e'(s);
        answer.pair = model_window.partner[v] > v ? PairFirst : PairSecond;
      end
      if (pair_slot(t, y, x) < 0 && pair_slot(t, y, x, 1'b0) >= 0) erased_blocks++;
      if (pair_slot(t, y, x) < 0 && pair_slot(t, y, x, 1'b1, 1'b0) >= 0) heavy_blocks++;
      if (weight_space != weight_time && pair_slot(t, y, x) >= 0) begin
        unequal_pairs[weight_space<weight_time][pair_slot(t, y, x)>=4]++;
      end

      // One read for every seed
      if (defect[t][y][x] && !touches_erased(t, y, x)) expected_reads++;
      if (pair_slot(t, y, x) != (model_window.partner[v] >= 0 ? s : -1)) begin
        $display(
            "ERROR: d=%0d weights (%0d, %0d) (%0d, %0d, %0d) model partner slot %0d, geometry %0d",
            distance, weight_space, weight_time, t, y, x, model_window.partner[v] >= 0 ? s : -1,
            pair_slot(t, y, x));
        errors++;
      end
      expected.push_back(answer);
    end
  endtask

  // Trace of the predecoder's reads and answers
  bit trace;
  initial trace = $test$plusargs("trace");

  always @(posedge clk) begin
    if (trace && rst_n) begin
      if (nbr_valid)
        $display(
            "%0d read (%0d,%0d,%0d) tag %0d",
            cycle,
            nbr_req.vtx.t,
            nbr_req.vtx.y,
            nbr_req.vtx.x,
            nbr_req.tag
        );
      if (nbr_rsp_valid)
        $display(
            "%0d answer (%0d,%0d,%0d) tag %0d",
            cycle,
            nbr_rsp.vtx.t,
            nbr_rsp.vtx.y,
            nbr_rsp.vtx.x,
            nbr_rsp.tag
        );
      if (in_valid && in_ready)
        $display(
            "%0d in (%0d,%0d,%0d) d %0d e %0d",
            cycle,
            in_item.vtx.t,
            in_item.vtx.y,
            in_item.vtx.x,
            in_item.defect,
            in_item.erased
        );
      if (out_valid && out_ready)
        $display(
            "%0d out (%0d,%0d,%0d) pair %0d slot %0d",
            cycle,
            out_item.item.vtx.t,
            out_item.item.vtx.y,
            out_item.item.vtx.x,
            out_item.pair,
            out_item.partner
        );
      if (u_dut.probe_q)
        $display(
            "%0d probe %0d code %b",
            cycle,
            u_dut.probe_index_q,
            u_dut.entry_q[u_dut.probe_index_q].code
        );
    end
  end

  // Answer checks
  int answers;
  int pairs_seen;
  int pair_slots [6];
  int cycle;
  int reads;
  bit checking;

  bit in_fire_q;

  always @(posedge clk) begin
    in_fire_q = in_valid && in_ready;
    if (rst_n) begin
      cycle++;
      if (nbr_valid) reads++;
      if (checking && out_valid && out_ready && !flush) begin
        if (expected.size() == 0) begin
          $display("ERROR: answer with no item left: %p", out_item);
          errors++;
        end else begin
          pd_item_t want;
          want = expected.pop_front();
          answers++;
          if (want.pair != PairNone) begin
            pairs_seen++;
            pair_slots[want.partner]++;
          end
          if (out_item !== want) begin
            $display("ERROR: d=%0d basis=%0d layers=%0d weights (%0d, %0d) answer %p", distance,
                     basis, layers, weight_space, weight_time, out_item);
            $display("       want %p", want);
            errors++;
            if (trace) $finish;
          end
        end
      end
    end
  end

  // Plane writes: load bits first, then label writes of answered items,
  // which the test ignores but which land between reads and answers
  vp_wr_t label_writes[$];
  int loaded;
  int judged_next;

  function automatic int vertex_bank(vtx_t vtx);
    return 2 * (int'(vtx.t) % 3) + (int'(vtx.y) / 2) % 2;
  endfunction

  task automatic drive_cycle(int ready_percent, int valid_percent);
    int loaded_before;
    loaded_before = loaded;
    wr_valid = 1'b0;
    wr = 'x;
    load_wr_valid = 1'b0;
    load_wr = 'x;
    if (loaded < items.size() && $urandom % 100 < 80) begin
      load_item_t item;
      item = items[loaded];
      load_wr_valid = item.defect || item.erased;
      load_wr = '0;
      load_wr.vtx = item.vtx;
      load_wr.center_en.defect = 1'b1;
      load_wr.center_en.erased = 1'b1;
      load_wr.value.defect = item.defect;
      load_wr.value.erased = item.erased;
      loaded++;
    end
    if (label_writes.size() != 0 && (!load_wr_valid || vertex_bank(
            label_writes[0].vtx
        ) != vertex_bank(
            load_wr.vtx
        ))) begin
      wr_valid = 1'b1;
      wr = label_writes.pop_front();
    end

    // A layer is judged once two more layers are loaded, or all of them
    if (!(in_valid && !in_fire_q)) begin
      in_valid = 1'b0;
      in_item  = 'x;
      if (judged_next < items.size() && $urandom % 100 < valid_percent) begin
        int t;
        t = int'(items[judged_next].vtx.t);
        // Load writes are seen by reads of the next cycle on
        if (loaded_before == items.size() ||
            (t + 2 < layers && loaded >= item_layer_count[t+2])) begin
          in_valid = 1'b1;
          in_item  = items[judged_next];
          judged_next++;
        end
      end
    end
    out_ready = $urandom % 100 < ready_percent;
  endtask

  // The label stage's writes for an answer: a pair code on both ends, or a label
  always @(posedge clk) begin
    if (rst_n && checking && out_valid && out_ready && !flush && out_item.item.defect) begin
      vp_wr_t label_write;
      label_write = '0;
      label_write.vtx = out_item.item.vtx;
      label_write.center_en.label = 1'b1;
      label_write.center_en.grow = out_item.pair != PairNone;
      label_write.value.label = (out_item.pair != PairNone) ?
          label_mark(Cfg, int'(out_item.partner)) : label_t'($urandom % 200);
      label_write.value.grow = 2'd1;
      label_writes.push_back(label_write);
    end
  end

  task automatic start_window();
    geom_valid = 1'b1;
    geom.distance = DistW'(distance);
    geom.basis = basis[0];
    geom.num_layers = WinLenW'(layers);
    geom.open_bottom = open_bottom;
    geom.open_top = open_top;
    geom.weight_space = WeightW'(weight_space);
    geom.weight_time = WeightW'(weight_time);
    @(posedge clk);
    #1;
    geom_valid  = 1'b0;
    sweep_start = 1'b1;
    @(posedge clk);
    #1;
    sweep_start = 1'b0;
    while (sweep_busy) begin
      @(posedge clk);
      #1;
    end
    loaded = 0;
    judged_next = 0;
    label_writes.delete();
  endtask

  // One window, answers checked to the end, or cut off by a flush
  task automatic run_window(int ready_percent, int valid_percent, int flush_after,
                            output int cycles);
    int start;
    int start_reads;
    start = cycle;
    start_reads = reads;
    checking = 1'b1;
    while (expected.size() != 0) begin
      drive_cycle(ready_percent, valid_percent);
      if (flush_after > 0 && cycle - start == flush_after) begin
        flush = 1'b1;
        in_valid = 1'b0;
        checking = 1'b0;
        @(posedge clk);
        #1;
        flush = 1'b0;
        break;
      end
      @(posedge clk);
      #1;
      if (cycle - start > Watchdog) begin
        $display("ERROR: watchdog, %0d answers missing", expected.size());
        errors++;
        break;
      end
    end
    cycles = cycle - start;
    checking = 1'b0;
    in_valid = 1'b0;
    wr_valid = 1'b0;
    load_wr_valid = 1'b0;
    while (label_writes.size() != 0 || loaded < items.size()) begin
      drive_cycle(0, 0);
      @(posedge clk);
      #1;
    end
    wr_valid = 1'b0;
    load_wr_valid = 1'b0;
    // A window whose read-ahead table ran full reads some seeds again, and is
    // counted apart
    if (flush_after == 0 && u_dut.degraded_q) begin
      degraded_windows++;
      if (reads - start_reads < expected_reads) begin
        $display("ERROR: d=%0d window took %0d port reads for %0d seeds", distance,
                 reads - start_reads, expected_reads);
        errors++;
      end
    end else if (flush_after == 0 && reads - start_reads != expected_reads) begin
      $display("ERROR: d=%0d window took %0d port reads, want %0d", distance, reads - start_reads,
               expected_reads);
      errors++;
    end
    if (flush_after == 0 && !pd_idle) begin
      $display("ERROR: predecoder not idle after its window");
      errors++;
    end
  endtask

  initial begin
    int cycles;
    int fast_items;
    int fast_cycles;
    int fast_reads;
    int fast_seeds;
    int reads_before;
    errors = 0;
    erased_blocks = 0;
    degraded_windows = 0;
    heavy_blocks = 0;
    cycle = 0;
    geom_valid = 1'b0;
    sweep_start = 1'b0;
    flush = 1'b0;
    in_valid = 1'b0;
    out_ready = 1'b0;
    wr_valid = 1'b0;
    load_wr_valid = 1'b0;
    checking = 1'b0;
    repeat (3) @(posedge clk);
    #1;
    rst_n = 1'b1;
    while (!init_done) begin
      @(posedge clk);
      #1;
    end

    for (int window = 0; window < Windows; window++) begin
      make_window(window);
      start_window();
      if (window % 10 == 9) begin
        // Cut off, then the same window again from a fresh plane
        run_window(70, 70, 5 + $urandom % 60, cycles);
        make_window(window);
        start_window();
      end
      run_window(window % 3 == 0 ? 100 : 30 + $urandom % 70,
                 window % 3 == 0 ? 100 : 30 + $urandom % 70, 0, cycles);
    end

    // Rate with the window loaded and no backpressure
    fast_items  = 0;
    fast_cycles = 0;
    fast_reads  = 0;
    fast_seeds  = 0;
    for (int window = 0; window < 20; window++) begin
      // Same windows whatever the timing of the windows before
      void'($urandom(1000 + window));
      make_window(7 + 8 * window);
      start_window();
      while (loaded < items.size()) begin
        drive_cycle(0, 0);
        @(posedge clk);
        #1;
      end
      wr_valid = 1'b0;
      load_wr_valid = 1'b0;
      reads_before = reads;
      run_window(100, 100, 0, cycles);
      fast_items += items.size();
      fast_cycles += cycles;
      fast_reads += reads - reads_before;
      fast_seeds += expected_reads;
    end

    $display("answers %0d, pairs %0d (slots %0d %0d %0d %0d %0d %0d)", answers, pairs_seen,
             pair_slots[0], pair_slots[1], pair_slots[2], pair_slots[3], pair_slots[4],
             pair_slots[5]);
    $display(
        "d = 17 windows loaded ahead: %0d items in %0d cycles with %0d port reads for %0d seeds",
        fast_items, fast_cycles, fast_reads, fast_seeds);
    $display("vertices of a pair that an erased edge keeps apart: %0d", erased_blocks);
    $display("windows whose read-ahead table ran full: %0d", degraded_windows);
    $display("vertices of a pair across the heavier edge, not paired: %0d", heavy_blocks);
    $display("pair vertices at weights (2, 3): %0d space, %0d time; at (3, 2): %0d space, %0d time",
             unequal_pairs[1][0], unequal_pairs[1][1], unequal_pairs[0][0], unequal_pairs[0][1]);
    if (answers < 10000 || pairs_seen < 500 || erased_blocks < 100 || heavy_blocks < 100 ||
        unequal_pairs[1][0] < 100 || unequal_pairs[0][1] < 100) begin
      $display("ERROR: stimulus missed a case");
      errors++;
    end
    for (int s = 0; s < 6; s++) begin
      if (pair_slots[s] == 0) begin
        $display("ERROR: no pair over slot %0d", s);
        errors++;
      end
    end
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

endmodule
