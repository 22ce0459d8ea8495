// Predecoder and defect extractor against the reference model's load items
module tb_predecoder_extractor;
  import bsq_pkg::*;
  import bsq_model_pkg::*;

  localparam int unsigned Windows = 400;
  localparam int unsigned Watchdog = 2_000_000;

  logic       clk = 1'b0;
  logic       rst_n = 1'b0;
  logic       start;
  win_desc_t  desc;
  logic       load_abort;
  logic       layer_valid;
  logic       layer_ready;
  layer_t     layer;
  logic       pd_valid;
  logic       pd_ready;
  pd_layer_t  pd_layer;
  logic       item_valid;
  logic       item_ready;
  load_item_t item;
  logic       pd_idle;
  logic       ex_idle;
  event_t     pd_event;
  event_t     ex_event;

  always #5 clk = !clk;

  bsq_predecoder u_predecoder (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .start_i      (start),
      .start_desc_i (desc),
      .load_abort_i (load_abort),
      .layer_valid_i(layer_valid),
      .layer_ready_o(layer_ready),
      .layer_i      (layer),
      .out_valid_o  (pd_valid),
      .out_ready_i  (pd_ready),
      .out_o        (pd_layer),
      .idle_o       (pd_idle),
      .event_o      (pd_event)
  );

  bsq_defect_extractor u_defect_extractor (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .start_i      (start),
      .start_desc_i (desc),
      .load_abort_i (load_abort),
      .layer_valid_i(pd_valid),
      .layer_ready_o(pd_ready),
      .layer_i      (pd_layer),
      .item_valid_o (item_valid),
      .item_ready_i (item_ready),
      .item_o       (item),
      .idle_o       (ex_idle),
      .event_o      (ex_event)
  );

  // Window under test
  int                         distance;
  int                         basis;
  int                         num_layers;
  logic       [FrameBits-1:0] events           [];
  logic       [FrameBits-1:0] erased           [];
  bsq_window                  window;
  load_item_t                 expected         [$ ];
  load_item_t                 geometry         [$ ];
  int                         expected_pairs;
  int                         expected_firsts;
  int                         total_firsts;
  int                         geometry_errors;
  int                         erased_vertices;
  int                         expected_defects;
  int                         seen_pairs;
  int                         seen_defects;
  int                         errors;
  int                         items_checked;
  int                         total_pairs;
  int                         direction_pairs  [4 ];
  int                         ready_percent;
  int                         valid_percent;
  bit                         after_abort;
  int                         aborts;
  int                         abort_items;

  function automatic bit in_corner(int y, int x);
    return y >= 0 && y <= distance && x >= 0 && x < (distance - 1) / 2;
  endfunction

  function automatic bit is_defect(int t, int y, int x);
    return in_corner(y, x) && events[t][8*y+x];
  endfunction

  function automatic bit is_erased(int t, int y, int x);
    return in_corner(y, x) && erased[t][8*y+x];
  endfunction

  // Stabilizer at frame row y whose corner column is j, or -1
  function automatic int column_at(int y, int j);
    int rho;
    rho = (y + basis) % 2;
    if (y < 0 || y > distance || j <= 0 || j >= distance) return -1;
    if ((j + rho) % 2 != 0) return -1;
    return (j - 2 + rho) / 2;
  endfunction

  // Neighbor of slot s of (t, y, x), as a flag and coordinates
  function automatic bit neighbor(int t, int y, int x, int s, output int nt, output int ny,
                                  output int nx);
    int j;
    j  = 2 * x + 2 - (y + basis) % 2;
    nt = t;
    ny = y;
    nx = x;
    case (s)
      0: begin
        ny = y - 1;
        nx = column_at(y - 1, j - 1);
      end
      1: begin
        ny = y - 1;
        nx = column_at(y - 1, j + 1);
      end
      2: begin
        ny = y + 1;
        nx = column_at(y + 1, j - 1);
      end
      3: begin
        ny = y + 1;
        nx = column_at(y + 1, j + 1);
      end
      4: nt = t - 1;
      default: nt = t + 1;
    endcase
    return nt >= 0 && nt < num_layers && nx >= 0 && in_corner(ny, nx);
  endfunction

  function automatic int defect_neighbors(int t, int y, int x);
    int count;
    int nt;
    int ny;
    int nx;
    count = 0;
    for (int s = 0; s < 6; s++) begin
      if (neighbor(t, y, x, s, nt, ny, nx) && is_defect(nt, ny, nx)) count++;
    end
    return count;
  endfunction

  function automatic bit lone(int t, int y, int x);
    return is_defect(t, y, x) && !is_erased(t, y, x) && defect_neighbors(t, y, x) == 1;
  endfunction

  function automatic pair_e pair_of(int t, int y, int x);
    int nt;
    int ny;
    int nx;
    if (!lone(t, y, x)) return PairNone;
    if (neighbor(t, y, x, 0, nt, ny, nx) && lone(nt, ny, nx)) return PairUpLeft;
    if (neighbor(t, y, x, 1, nt, ny, nx) && lone(nt, ny, nx)) return PairUpRight;
    if (neighbor(t, y, x, 4, nt, ny, nx) && lone(nt, ny, nx)) return PairBelow;
    return PairNone;
  endfunction

  // The earlier vertex of a pair: a lone defect whose partner, its one defect
  // neighbor, is lone and comes later in (t, y, x) order
  function automatic bit pair_first_of(int t, int y, int x);
    int nt;
    int ny;
    int nx;
    if (!lone(t, y, x)) return 1'b0;
    for (int s = 2; s < 6; s++) begin
      if (s == 4) continue;
      if (neighbor(t, y, x, s, nt, ny, nx) && lone(nt, ny, nx)) return 1'b1;
    end
    return 1'b0;
  endfunction

  // pair_first of the model's items. A model without the field leaves it
  // clear everywhere, and then the geometry model fills it in.
  task automatic mark_pair_first();
    int model_firsts;
    model_firsts = 0;
    foreach (expected[i]) if (expected[i].pair_first) model_firsts++;
    foreach (expected[i]) begin
      bit first;
      first = (expected[i].defect || expected[i].erased) &&
          pair_first_of(int'(expected[i].t), int'(expected[i].y), int'(expected[i].x));
      if (model_firsts == 0) expected[i].pair_first = first;
      else if (expected[i].pair_first != first) geometry_errors++;
    end
  endtask

  // Random window, sometimes with pairs planted on purpose. The reference
  // model takes erasures as data qubits, and the vertex flags of the layers
  // are its erasure contacts, as the window store would send them.
  task automatic make_window();
    int density;
    int erase_density;
    int garbage;
    distance = 3 + 2 * ($urandom % 8);
    basis = $urandom % 2;
    num_layers = 1 + $urandom % 35;
    density = $urandom % 4 == 0 ? 0 : 1 + $urandom % 60;
    erase_density = $urandom % 3 == 0 ? 0 : $urandom % 30;
    garbage = $urandom % 4 == 0;
    window = new(distance, basis[0], num_layers, num_layers, $urandom % 2, $urandom % 2, 0);
    window.predecode = 1'b1;
    events = new[num_layers];
    erased = new[num_layers];
    for (int t = 0; t < num_layers; t++) begin
      for (int v = 0; v < FrameBits; v++) begin
        events[t][v] = in_corner(v / 8, v % 8) && ($urandom % 1000) < density;
      end
      for (int r = 0; r < distance; r++) begin
        for (int c = 0; c < distance; c++) begin
          if (($urandom % 1000) < erase_density) window.set_erased_frame(t, r, c);
        end
      end
    end
    repeat ($urandom % 6) begin
      int t;
      int y;
      int x;
      int s;
      int nt;
      int ny;
      int nx;
      t = $urandom % num_layers;
      y = $urandom % (distance + 1);
      x = $urandom % ((distance - 1) / 2);
      s = $urandom % 6;
      if (neighbor(t, y, x, s, nt, ny, nx)) begin
        events[t][8*y+x] = 1'b1;
        events[nt][8*ny+nx] = 1'b1;
      end
    end
    for (int t = 0; t < num_layers; t++) window.events[t] = events[t];
    window.build_load();
    expected = window.load_items;

    for (int t = 0; t < num_layers; t++) begin
      erased[t] = '0;
      for (int y = 0; y <= distance; y++) begin
        for (int x = 0; x < (distance - 1) / 2; x++) begin
          erased[t][8*y+x] = window.touches_erased[window.vid(t, y, x)];
          if (erased[t][8*y+x]) erased_vertices++;
        end
      end
      if (garbage) begin
        for (int v = 0; v < FrameBits; v++) begin
          if (!in_corner(v / 8, v % 8)) begin
            events[t][v] = $urandom % 2;
            erased[t][v] = $urandom % 2;
          end
        end
      end
    end
    mark_pair_first();
  endtask

  // Second model from the corner geometry, checked against the reference model
  task automatic cross_check();
    load_item_t entry;
    int nxs;
    bit last_has_item;
    nxs = (distance - 1) / 2;
    geometry.delete();
    expected_pairs = 0;
    expected_firsts = 0;
    expected_defects = 0;
    last_has_item = 1'b0;
    for (int t = 0; t < num_layers; t++) begin
      for (int y = 0; y <= distance; y++) begin
        for (int x = 0; x < nxs; x++) begin
          if (is_defect(t, y, x) || is_erased(t, y, x)) begin
            entry.t = LayerW'(t);
            entry.y = YW'(y);
            entry.x = XW'(x);
            entry.defect = is_defect(t, y, x);
            entry.erased = is_erased(t, y, x);
            entry.pair = pair_of(t, y, x);
            entry.pair_first = pair_first_of(t, y, x);
            if (entry.pair_first) expected_firsts++;
            entry.last = t == num_layers - 1 && y == distance && x == nxs - 1;
            if (entry.last) last_has_item = 1'b1;
            if (entry.pair != PairNone) expected_pairs++;
            direction_pairs[entry.pair]++;
            if (entry.defect) expected_defects++;
            geometry.push_back(entry);
          end
        end
      end
    end
    if (!last_has_item) begin
      entry.t = LayerW'(num_layers - 1);
      entry.y = YW'(distance);
      entry.x = XW'(nxs - 1);
      entry.defect = 1'b0;
      entry.erased = 1'b0;
      entry.pair = PairNone;
      entry.pair_first = 1'b0;
      entry.last = 1'b1;
      geometry.push_back(entry);
    end
    if (expected_firsts != expected_pairs) begin
      $display("ERROR: %0d earlier and %0d later pair vertices", expected_firsts, expected_pairs);
      geometry_errors++;
    end
    total_firsts += expected_firsts;
    if (geometry.size() != expected.size()) begin
      $display("ERROR: geometry check has %0d items, reference model %0d", geometry.size(),
               expected.size());
      geometry_errors++;
    end else begin
      foreach (geometry[i]) begin
        if (geometry[i] !== expected[i]) geometry_errors++;
      end
    end
  endtask

  // Layer driver, changing inputs one time unit after the clock edge
  logic layer_fire_q;

  always @(posedge clk) layer_fire_q <= layer_valid && layer_ready;

  task automatic drive_window();
    for (int t = 0; t < num_layers; t++) begin
      while ($urandom % 100 >= valid_percent) begin
        layer_valid = 1'b0;
        layer = 'x;
        @(posedge clk);
        #1;
      end
      layer_valid = 1'b1;
      layer.t = LayerW'(t);
      layer.last = t == num_layers - 1;
      layer.events = events[t];
      layer.erased = erased[t];
      do begin
        @(posedge clk);
        #1;
      end while (!layer_fire_q);
    end
    layer_valid = 1'b0;
    layer = 'x;
  endtask

  // Item checker. After an abort nothing may come out until the next start.
  always @(posedge clk) begin
    if (rst_n) begin
      item_ready <= $urandom % 100 < ready_percent;
      if (after_abort && (item_valid || pd_valid || !pd_idle || !ex_idle)) begin
        $display("ERROR: output or busy after an abort");
        errors++;
      end
      if (ex_event.pair) seen_pairs++;
      if (ex_event.defect) seen_defects++;
      if (item_valid && item_ready) begin
        if (expected.size() == 0) begin
          $display("ERROR: unexpected item t=%0d y=%0d x=%0d", item.t, item.y, item.x);
          errors++;
        end else begin
          load_item_t want;
          want = expected.pop_front();
          items_checked++;
          if (item !== want) begin
            $display("ERROR: d=%0d b=%0d item %p", distance, basis, item);
            $display("       want %p", want);
            errors++;
          end
        end
      end
    end
  end

  task automatic start_window();
    desc = '0;
    desc.basis = basis[0];
    desc.num_layers = WinLenW'(num_layers);
    desc.cfg.distance = DistW'(distance);
    desc.cfg.basis = $urandom % 2;
    #1;
    after_abort = 1'b0;
    start = 1'b1;
    @(posedge clk);
    #1;
    start = 1'b0;
  endtask

  // A window cut off at a random cycle of its load. Items taken before the
  // abort must match the model's; none may follow.
  task automatic aborted_window();
    int wait_cycles;
    make_window();
    start_window();
    wait_cycles = 1 + $urandom % (2 * num_layers + 2);
    fork
      drive_window();
      repeat (wait_cycles) @(posedge clk);
    join_any
    disable fork;
    // A layer taken at this edge is not offered again
    #1;
    if (layer_fire_q) begin
      layer_valid = 1'b0;
      layer = 'x;
    end
    if (expected.size() == 0) begin
      // Every item already went out, so no abort is legal any more
      layer_valid = 1'b0;
      layer = 'x;
      repeat (4) @(posedge clk);
      return;
    end
    // The store drops its layer at the same edge as the units
    load_abort = 1'b1;
    @(posedge clk);
    #1;
    load_abort = 1'b0;
    layer_valid = 1'b0;
    layer = 'x;
    after_abort = 1'b1;
    aborts++;
    abort_items += window.load_items.size() - expected.size();
    repeat (1 + $urandom % 4) @(posedge clk);
    #1;
    expected.delete();
  endtask

  initial begin
    int cycles;
    void'($urandom(32'h5eed_0001));
    start = 1'b0;
    desc = '0;
    layer_valid = 1'b0;
    layer = '0;
    load_abort = 1'b0;
    after_abort = 1'b0;
    aborts = 0;
    abort_items = 0;
    item_ready = 1'b0;
    errors = 0;
    geometry_errors = 0;
    direction_pairs = '{default: 0};
    erased_vertices = 0;
    items_checked = 0;
    total_pairs = 0;
    total_firsts = 0;
    ready_percent = 100;
    valid_percent = 100;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    repeat (3) @(posedge clk);

    for (int w = 0; w < Windows; w++) begin
      ready_percent = w % 4 == 0 ? 100 : 20 + $urandom % 81;
      valid_percent = w % 3 == 0 ? 100 : 20 + $urandom % 81;
      if (w % 5 == 2) aborted_window();
      make_window();
      cross_check();
      seen_pairs   = 0;
      seen_defects = 0;
      start_window();
      drive_window();
      cycles = 0;
      while ((expected.size() != 0 || !pd_idle || !ex_idle) && cycles < 20000) begin
        @(posedge clk);
        cycles++;
      end
      repeat (2) @(posedge clk);
      if (expected.size() != 0) begin
        $display("ERROR: window %0d ended with %0d items missing", w, expected.size());
        errors++;
      end
      if (seen_pairs != expected_pairs) begin
        $display("ERROR: window %0d pair events %0d, want %0d", w, seen_pairs, expected_pairs);
        errors++;
      end
      if (pd_event != '0) begin
        $display("ERROR: window %0d predecoder events %h", w, pd_event);
        errors++;
      end
      if (seen_defects != expected_defects) begin
        $display("ERROR: window %0d defect events %0d, want %0d", w, seen_defects,
                 expected_defects);
        errors++;
      end
      total_pairs += expected_pairs;
      if (errors > 20) break;
    end

    $display("windows %0d, items %0d, pairs %0d, erased vertices %0d", Windows, items_checked,
             total_pairs, erased_vertices);
    $display("pairs up-left %0d, up-right %0d, below %0d", direction_pairs[PairUpLeft],
             direction_pairs[PairUpRight], direction_pairs[PairBelow]);
    $display("aborted windows %0d after %0d items, earlier pair vertices %0d", aborts, abort_items,
             total_firsts);
    $display("errors %0d, geometry model errors %0d", errors, geometry_errors);
    if (errors == 0 && geometry_errors == 0 && items_checked > 0 && erased_vertices > 0 &&
        aborts > 40 && abort_items > 0 &&
        direction_pairs[PairUpLeft] > 0 && direction_pairs[PairUpRight] > 0 &&
        direction_pairs[PairBelow] > 0 && total_firsts == total_pairs)
      $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

  initial begin
    repeat (Watchdog) @(posedge clk);
    $display("ERROR: watchdog");
    $display("TEST FAILED");
    $finish;
  end

endmodule
