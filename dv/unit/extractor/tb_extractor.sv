// Window store and defect extractor against the reference model's load items
module tb_extractor;
  import bsq_pkg::*;
  import bsq_model_pkg::*;

  localparam int unsigned Windows = 1500;
  localparam int unsigned TimedWindows = 40;
  localparam int unsigned Watchdog = 20_000_000;
  localparam int unsigned EventDepth = RingSlots - 2;

  logic                      clk = 1'b0;
  logic                      rst_n = 1'b0;
  logic                      word_valid;
  logic                      word_ready;
  ev_word_t                  word;
  logic                      begin_valid;
  round_begin_t              begin_data;
  logic                      ers_word_valid;
  ers_word_t                 ers_word;
  logic                      stored_valid;
  logic         [RoundW-1:0] stored_round;
  logic                      start;
  win_desc_t                 desc;
  logic                      load_abort;
  logic                      load_done;
  logic                      out_valid;
  logic                      out_ready;
  store_word_t               out_word;
  logic                      carry_valid;
  carry_word_t               carry;
  logic                      query_valid;
  ers_query_t                query;
  ers_answer_t               answer;
  logic                      erased;
  logic                      store_idle;
  logic                      item_valid;
  logic                      item_ready;
  load_item_t                item;
  logic                      extractor_idle;
  event_t                    stats;

  always #5 clk = !clk;

  bsq_window_store u_store (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .word_valid_i    (word_valid),
      .word_ready_o    (word_ready),
      .word_i          (word),
      .begin_valid_i   (begin_valid),
      .begin_i         (begin_data),
      .ers_word_valid_i(ers_word_valid),
      .ers_word_i      (ers_word),
      .stored_valid_i  (stored_valid),
      .stored_round_i  (stored_round),
      .start_i         (start),
      .start_desc_i    (desc),
      .load_abort_i    (load_abort),
      .load_done_o     (load_done),
      .out_valid_o     (out_valid),
      .out_ready_i     (out_ready),
      .out_o           (out_word),
      .carry_valid_i   (carry_valid),
      .carry_i         (carry),
      .ers_q_valid_i   (query_valid),
      .ers_q_i         (query),
      .ers_a_o         (answer),
      .erased_o        (erased),
      .idle_o          (store_idle)
  );

  bsq_defect_extractor u_extractor (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .start_i     (start),
      .start_desc_i(desc),
      .reshape_i   (1'b0),
      .load_abort_i(load_abort),
      .word_valid_i(out_valid),
      .word_ready_o(out_ready),
      .word_i      (out_word),
      .item_valid_o(item_valid),
      .item_ready_i(item_ready),
      .item_o      (item),
      .idle_o      (extractor_idle),
      .event_o     (stats)
  );

  // Rounds as the ingress writes them: events of both bases, already XORed
  // with the previous round, and the erasure map when the round has one
  typedef struct {
    int          distance;
    frame_bits_t events[2];
    bit          erasure;
    data_bits_t  data;
  } round_t;

  round_t      rounds                [int];
  int          next_round = 0;
  int          session_first = 0;
  int          session_last = 0;
  int          session_distance = 17;
  int          guard_round = -1;
  bit          timing_phase = 1'b0;
  int          timing_ppm = 5000;
  bit          all_done = 1'b0;
  int          errors = 0;

  // Error model of the run: event and erasure densities of the session, or
  // phenomenological noise at noise_ppm per data qubit and measurement
  int          event_rate = 26;
  int          erasure_rate = 0;
  int          noise_ppm = 0;
  data_bits_t  noise_errors          [2];
  frame_bits_t noise_measured        [2];

  function automatic frame_bits_t random_events(int d, int per_mille);
    frame_bits_t f = '0;
    for (int y = 0; y <= d; y++)
    for (int x = 0; x < stab_cols(d); x++)
    if ($urandom_range(0, 999) < per_mille) f[frame_bit(y, x)] = 1'b1;
    return f;
  endfunction

  // Events of one round of phenomenological noise: data flips accumulate,
  // and each event is the change of a stabilizer's measured value
  function automatic frame_bits_t noise_events(int d, int basis);
    frame_bits_t measured;
    frame_bits_t events;
    for (int r = 0; r < d; r++)
    for (int c = 0; c < d; c++)
    if ($urandom_range(0, 999_999) < noise_ppm) noise_errors[basis][data_bit(r, c)] ^= 1'b1;
    measured = stab_parity(d, 1'(basis), noise_errors[basis]);
    for (int y = 0; y <= d; y++)
    for (int x = 0; x < stab_cols(d); x++)
    if ($urandom_range(0, 999_999) < noise_ppm) measured[frame_bit(y, x)] ^= 1'b1;
    events = measured ^ noise_measured[basis];
    noise_measured[basis] = measured;
    return events;
  endfunction

  function automatic data_bits_t random_erasure(int d);
    data_bits_t m = '0;
    int kind = $urandom_range(0, 5);
    for (int r = 0; r < d; r++) begin
      for (int c = 0; c < d; c++) begin
        if ((kind == 0 && $urandom_range(
                0, 60
            ) == 0) || (kind == 1 && $urandom_range(
                0, 6
            ) == 0) || (kind >= 2 && $urandom_range(
                0, 200
            ) == 0))
          m[data_bit(r, c)] = 1'b1;
      end
    end
    if (kind == 5 && $urandom_range(0, 3) == 0) m = data_mask(d);
    return m;
  endfunction

  // Ingress and window controller: begin, event words of X then Z, erasure
  // words, then the round counts as stored. A round waits while a window
  // loading or being queried still needs the slot it would overwrite.
  // Rounds are made ahead of their sending when a window needs them, so an
  // early window's expected items are known at its start
  function automatic void make_round(int n);
    round_t r;
    int d = session_distance;
    if (rounds.exists(n)) return;
    r.distance = d;
    if (noise_ppm > 0) begin
      if (n == session_first) begin
        noise_errors   = '{default: '0};
        noise_measured = '{default: '0};
      end
      r.events[0] = noise_events(d, 0);
      r.events[1] = noise_events(d, 1);
    end else begin
      r.events[0] = random_events(d, event_rate);
      r.events[1] = random_events(d, event_rate);
    end
    r.erasure = erasure_rate > 0 && $urandom_range(0, 99) < erasure_rate;
    r.data = r.erasure ? random_erasure(d) : '0;
    rounds[n] = r;
  endfunction

  task automatic send_round(int n);
    round_t r;
    int d;
    make_round(n);
    r = rounds[n];
    d = r.distance;
    if (rounds.exists(n - 80)) rounds.delete(n - 80);

    begin_valid <= 1'b1;
    begin_data <= '{
        round: RoundW'(n),
        slot: SlotW'(n % RingSlots),
        ers_slot: ErsSlotW'(n % ErsDepth),
        erasure: r.erasure
    };
    @(posedge clk);
    begin_valid <= 1'b0;
    repeat ($urandom_range(0, 2)) @(posedge clk);
    for (int b = 0; b < 2; b++) begin
      for (int k = 0; k < int'(FrameWords); k++) begin
        word_valid <= 1'b1;
        word.basis <= 1'(b);
        word.index <= 2'(k);
        word.slot  <= SlotW'(n % RingSlots);
        word.data  <= 64'(r.events[b] >> (64 * k));
        @(posedge clk);
        while (!word_ready) @(posedge clk);
        if ($urandom_range(0, 4) == 0) begin
          word_valid <= 1'b0;
          @(posedge clk);
        end
      end
    end
    word_valid <= 1'b0;
    if (r.erasure) begin
      for (int k = 0; k < data_words(d); k++) begin
        ers_word_valid <= 1'b1;
        ers_word.slot  <= ErsSlotW'(n % ErsDepth);
        ers_word.index <= ErsWordW'(k);
        ers_word.data  <= r.data[64*k+:64];
        @(posedge clk);
        if ($urandom_range(0, 4) == 0) begin
          ers_word_valid <= 1'b0;
          @(posedge clk);
        end
      end
      ers_word_valid <= 1'b0;
    end
    repeat ($urandom_range(1, 3)) @(posedge clk);
    stored_valid <= 1'b1;
    stored_round <= RoundW'(n);
    @(posedge clk);
  endtask

  initial begin
    begin_valid = 1'b0;
    begin_data = '0;
    word_valid = 1'b0;
    word = '0;
    ers_word_valid = 1'b0;
    ers_word = '0;
    stored_valid = 1'b0;
    stored_round = '0;
    wait (rst_n);
    repeat (5) @(posedge clk);
    while (!all_done) begin
      while (guard_round >= 0 && next_round >= guard_round + int'(EventDepth)) @(posedge clk);
      if (next_round > session_last) begin
        session_first = next_round;
        session_last = next_round + $urandom_range(40, 160);
        session_distance = ($urandom_range(0, 2) == 0) ? 3 + 2 * $urandom_range(0, 7) : 17;
        erasure_rate = ($urandom_range(0, 2) == 0) ? 0 : $urandom_range(5, 100);
        event_rate = ($urandom_range(0, 3) == 0) ? $urandom_range(0, 200) : 26;
        noise_ppm = 0;
        if (timing_phase) begin
          session_distance = 17;
          erasure_rate = 0;
          noise_ppm = timing_ppm;
        end
      end
      send_round(next_round);
      next_round++;
      repeat ($urandom_range(0, 30)) @(posedge clk);
    end
  end

  // Seam carry of each basis as the frame accumulator sends it, and whether
  // it has been applied by a completed load since
  frame_bits_t carry_value[2];
  bit          carry_armed[2];

  task automatic send_carry(int basis, int d);
    frame_bits_t value = random_events(d, 60);
    for (int k = 0; k < int'(FrameWords); k++) begin
      carry_valid <= 1'b1;
      carry.basis <= 1'(basis);
      carry.index <= 2'(k);
      carry.data  <= 64'(value >> (64 * k));
      @(posedge clk);
    end
    carry_valid <= 1'b0;
    @(posedge clk);
    carry_value[basis] = value;
    carry_armed[basis] = 1'b1;
  endtask

  always @(posedge clk) begin
    if (rst_n && load_done) carry_armed[desc.basis] = 1'b0;
  end

  // Engine side: takes items with random stalls
  int stall_rate = 20;

  always @(posedge clk) begin
    item_ready <= $urandom_range(0, 99) >= stall_rate;
  end

  // Erasure queries of the window being loaded, checked two cycles later
  int query_first = -1;
  int query_layers = 0;
  int queries = 0;
  int query_hits = 0;
  bit [2:0] want_valid;
  bit [2:0] want_hit;
  ers_query_t want_query[3];

  always @(posedge clk) begin
    if (!rst_n) begin
      query_valid <= 1'b0;
      want_valid  <= '0;
    end else begin
      automatic bit valid = 1'b0;
      automatic bit hit = 1'b0;
      if (want_valid[2]) begin
        if (answer.hit !== want_hit[2]) begin
          errors++;
          if (errors < 10)
            $display(
                "ERROR: query answer %0d, want %0d (round %0d, basis %0d, row %0d, col %0d, newest %0d)",
                answer.hit,
                want_hit[2],
                want_query[2].round,
                want_query[2].basis,
                want_query[2].row,
                want_query[2].col,
                next_round - 1
            );
        end
        queries++;
        if (want_hit[2]) query_hits++;
      end
      query_valid <= 1'b0;
      if (query_first >= 0 && $urandom_range(0, 1) == 0) begin
        automatic int n = query_first + $urandom_range(0, query_layers - 1);
        if (n < next_round - 1 && rounds.exists(n) && rounds[n].erasure) begin
          automatic int d = rounds[n].distance;
          automatic bit basis = 1'($urandom_range(0, 1));
          automatic
          int
          r = (d == 17 && $urandom_range(
              0, 1
          ) == 0) ? $urandom_range(
              14, 16
          ) : $urandom_range(
              0, d - 1
          );
          automatic int c = $urandom_range(0, d - 1);
          query_valid <= 1'b1;
          query <= '{round: RoundW'(n), basis: basis, row: YW'(r), col: YW'(c)};
          valid = 1'b1;
          hit   = rounds[n].data[frame_qubit_bit(basis, r, c)];
        end
      end
      want_valid <= {want_valid[1:0], valid};
      want_hit <= {want_hit[1:0], hit};
      want_query[2] <= want_query[1];
      want_query[1] <= want_query[0];
      want_query[0] <= query;
    end
  end

  // Windows
  int windows = 0;
  int cold_windows = 0;
  int early_windows = 0;
  int aborted = 0;
  int carried = 0;
  int closed_tops = 0;
  int erasure_layers = 0;
  int items_checked = 0;
  int markers = 0;
  int distances[int];
  int cold_cycles_max[2] = '{0, 0};
  int cold_cycles_sum[2] = '{0, 0};
  int cold_items_sum[2] = '{0, 0};
  int cold_timed[2] = '{0, 0};
  int timed_index = 0;
  int skipped_words = 0;
  int skipped_last = 0;

  always @(posedge clk) begin
    if (rst_n && u_extractor.drop) begin
      skipped_words++;
      if (u_extractor.in_last) skipped_last++;
    end
  end

  // DEFECTS events: each completed load must raise one per defect item of
  // the model's load, and an aborted load none
  int defect_events = 0;
  int defect_events_seen = 0;
  int defect_loads = 0;

  always @(posedge clk) begin
    if (rst_n && stats.defect) defect_events_seen++;
  end

  task automatic check_defect_events(int base, int want, int window);
    while (!extractor_idle) @(posedge clk);
    repeat (2) @(posedge clk);
    if (defect_events_seen - base != want) begin
      errors++;
      if (errors < 10)
        $display(
            "ERROR: window %0d raised %0d defect events, want %0d",
            window,
            defect_events_seen - base,
            want
        );
    end
    defect_events += defect_events_seen - base;
    if (want > 0) defect_loads++;
  endtask

  task automatic run_window(int first, int layers, bit basis, bit bottom, bit top, int index,
                            bit early, bit abort, output bit finished);
    bsq_window w;
    int d = rounds.exists(first) ? rounds[first].distance : session_distance;
    bit use_carry;
    int got = 0;
    int cycles = 0;
    int abort_after = abort ? $urandom_range(0, 40) : -1;
    bit timed;
    int events_base;
    int want_defects = 0;

    guard_round = first;
    while (!store_idle || !extractor_idle) @(posedge clk);
    events_base = defect_events_seen;
    use_carry = !bottom && index != 0 && carry_armed[basis];
    w = new(d, basis, layers, $urandom_range(1, layers), bottom, top, first);
    for (int t = 0; t < layers; t++) begin
      make_round(first + t);
      w.events[t] = rounds[first+t].events[basis];
      w.erased[t] = (t == layers - 1 && !top) ? '0 : rounds[first+t].data;
    end
    if (use_carry) w.events[0] ^= carry_value[basis];
    w.build_load();
    // The descriptor stays as it is until the queries of the last window
    // have been answered, as the window controller holds it until the window
    // retires
    query_first = -1;
    repeat (3) @(posedge clk);
    foreach (w.load_items[i]) if (w.load_items[i].defect) want_defects++;

    desc = '0;
    desc.basis = basis;
    desc.index = WinIdxW'(index);
    desc.first_round = RoundW'(first);
    desc.first_slot = SlotW'(first % RingSlots);
    desc.first_ers_slot = ErsSlotW'(first % ErsDepth);
    desc.num_layers = WinLenW'(layers);
    desc.commit_layers = WinLenW'(w.commit_layers);
    desc.open_bottom = bottom;
    desc.open_top = top;
    desc.cfg.distance = DistW'(d);
    desc.cfg.basis = 1'($urandom_range(0, 1));
    guard_round = first;
    timed = !early && timing_phase && d == 17 && stall_rate == 0 && erasure_rate == 0 &&
        noise_ppm == timing_ppm && layers == 34;
    start <= 1'b1;
    @(posedge clk);
    start <= 1'b0;
    query_first = first;
    query_layers = layers;

    // Items in order
    finished = 1'b0;
    while (!finished) begin
      @(posedge clk);
      cycles++;
      if (abort && cycles >= abort_after && (u_store.active_q || u_store.land_q)) begin
        load_abort <= 1'b1;
        @(posedge clk);
        load_abort <= 1'b0;
        @(posedge clk);
        aborted++;
        query_first = -1;
        check_defect_events(events_base, 0, windows);
        return;
      end
      if (item_valid && item_ready) begin
        load_item_t want;
        if (int'(item.vtx.t) < layers && first + int'(item.vtx.t) >= next_round) begin
          errors++;
          $display("ERROR: item of layer %0d before its round", item.vtx.t);
        end
        want = got < w.load_items.size() ? w.load_items[got] : '0;
        if (got >= w.load_items.size() || item !== want) begin
          errors++;
          if (errors < 10) begin
            $display(
                "ERROR: window %0d (d %0d, basis %0d, first %0d, layers %0d, carry %0d) item %0d: got %p, want %p",
                windows, d, basis, first, layers, use_carry, got, item, want);
          end
        end
        if (!item.defect && !item.erased) markers++;
        got++;
        items_checked++;
        if (item.last) finished = 1'b1;
      end
      if (cycles > 200_000) begin
        errors++;
        $display("ERROR: window %0d stuck after %0d items", windows, got);
        finished = 1'b1;
      end
    end
    if (got != w.load_items.size()) begin
      errors++;
      $display("ERROR: window %0d gave %0d items, want %0d", windows, got, w.load_items.size());
    end
    check_defect_events(events_base, want_defects, windows);
    for (int t = 0; t < layers; t++) if (w.erased[t] != '0) erasure_layers++;
    if (timed) begin
      cold_timed[timed_index]++;
      cold_cycles_sum[timed_index] += cycles;
      cold_items_sum[timed_index] += got;
      if (cycles > cold_cycles_max[timed_index]) cold_cycles_max[timed_index] = cycles;
    end
    windows++;
    if (early) early_windows++;
    else cold_windows++;
    if (use_carry) carried++;
    if (!top) closed_tops++;
    distances[d] = 1;
    query_first  = -1;
    guard_round  = -1;
  endtask

  initial begin
    start = 1'b0;
    desc = '0;
    load_abort = 1'b0;
    carry_valid = 1'b0;
    carry = '0;
    carry_armed[0] = 1'b0;
    carry_armed[1] = 1'b0;
    wait (rst_n);
    repeat (20) @(posedge clk);
    while (windows < int'(Windows) + int'(TimedWindows)) begin
      automatic bit basis = 1'($urandom_range(0, 1));
      automatic
      int
      layers = ($urandom_range(
          0, 3
      ) == 0) ? 34 : $urandom_range(
          1, int'(WindowLayersMax)
      );
      automatic bit early = $urandom_range(0, 2) == 0;
      automatic bit abort = early && $urandom_range(0, 3) == 0;

      automatic int first;
      automatic bit finished;
      automatic int stored;

      // The last windows time cold loads of 34 layers at d = 17 under
      // phenomenological noise, p = 0.5 % and then 1 %, without erasure and
      // with the engine never stalling
      if (windows >= int'(Windows)) begin
        if (!timing_phase || (timed_index == 0 && windows >= int'(Windows + TimedWindows / 2))) begin
          if (timing_phase) begin
            timed_index = 1;
            timing_ppm  = 10_000;
          end
          timing_phase = 1'b1;
          session_last = next_round - 1;
          while (!(session_distance == 17 && noise_ppm == timing_ppm &&
                   next_round > session_first + 40))
          @(posedge clk);
        end
        layers = 34;
        early  = 1'b0;
        abort  = 1'b0;
      end

      stall_rate = ($urandom_range(0, 3) == 0 || timing_phase) ? 0 : $urandom_range(0, 60);
      if ($urandom_range(0, 3) == 0) send_carry(int'(basis), session_distance);
      stored = next_round - 1;

      // The window lies inside one session, and a cold one in stored rounds
      if (early) first = stored - $urandom_range(0, 3);
      else first = stored - layers + 1 - $urandom_range(0, 2);
      if (first < session_first || first + layers - 1 > session_last ||
          (!early && first + int'(EventDepth) <= next_round + 2)) begin
        repeat (20) @(posedge clk);
        continue;
      end
      if (early && first + layers - 1 <= stored) begin
        @(posedge clk);
        continue;
      end
      run_window(first, layers, basis, $urandom_range(0, 3) == 0, $urandom_range(0, 3) != 0,
                 $urandom_range(0, 2), early, abort, finished);
      // An aborted load is loaded again later, cold
      if (abort) begin
        while (next_round <= first + layers) @(posedge clk);
        run_window(first, layers, basis, 1'b0, 1'b1, 1, 1'b0, 1'b0, finished);
      end
    end
    all_done = 1'b1;
  end

  // Reset and summary
  initial begin
    repeat (3) @(posedge clk);
    rst_n = 1'b1;
    wait (all_done);
    repeat (20) @(posedge clk);
    $display(
        "windows %0d (cold %0d, early %0d, aborted and loaded again %0d), carried %0d, closed tops %0d",
        windows, cold_windows, early_windows, aborted, carried, closed_tops);
    $display(
        "items %0d (markers %0d), layers with erasure %0d, distances %0d, queries %0d (hits %0d)",
        items_checked, markers, erasure_layers, distances.num(), queries, query_hits);
    for (int i = 0; i < 2; i++) begin
      if (cold_timed[i] > 0)
        $display(
            "cold load at d = 17, p = %0d.%0d%%, no erasure, no stall: %0d windows, %0d items and %0d cycles a window on average, max %0d cycles",
            i + 0,
            i == 0 ? 5 : 0,
            cold_timed[i],
            cold_items_sum[i] / cold_timed[i],
            cold_cycles_sum[i] / cold_timed[i],
            cold_cycles_max[i]
        );
    end
    $display("defect events %0d over %0d loads with defects", defect_events, defect_loads);
    $display("empty event words dropped %0d (last of their layer %0d)", skipped_words,
             skipped_last);
    $display("errors %0d", errors);
    if (errors == 0 && cold_timed[0] >= int'(TimedWindows) / 4 &&
        cold_timed[1] >= int'(TimedWindows) / 4 && defect_loads > 500 && defect_events > 10_000 && early_windows > 100 && aborted > 20 &&
        carried > 50 && closed_tops > 50 && erasure_layers > 500 && distances.num() == 8 &&
        queries > 1000 && query_hits > 50 && markers > 100 && skipped_last > 100)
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
