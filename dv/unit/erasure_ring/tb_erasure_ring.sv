// Erasure ring against the stabilizer geometry of the reference model
module tb_erasure_ring;
  import bsq_pkg::*;
  import bsq_model_pkg::*;

  localparam int unsigned Rounds = 3000;
  localparam int unsigned Watchdog = 2_000_000;
  localparam int unsigned Recent = 34;

  logic                           clk = 1'b0;
  logic                           rst_n = 1'b0;
  logic                           begin_valid;
  round_begin_t                   begin_data;
  logic                           word_valid;
  ers_word_t                      word;
  logic         [     RoundW-1:0] first_round;
  logic         [   ErsSlotW-1:0] first_slot;
  logic                           query_valid;
  ers_query_t                     query;
  ers_answer_t                    answer;
  logic         [   ErsSlotW-1:0] scan_slot;
  logic                           scan_basis;
  logic         [      DistW-1:0] scan_distance;
  logic                           flag_read;
  logic         [   ErsSlotW-1:0] flag_slot;
  logic                           flag_free;
  logic                           flag;
  logic                           edge_read;
  logic                           edge_free;
  logic                           row_read;
  logic                           row_half;
  logic         [         YW-1:0] row;
  logic                           row_free;
  logic         [DataRowsMax-1:0] row_bits;

  always #5 clk = !clk;

  bsq_erasure_ring u_dut (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .begin_valid_i    (begin_valid),
      .begin_i          (begin_data),
      .word_valid_i     (word_valid),
      .word_i           (word),
      .win_first_round_i(first_round),
      .win_first_slot_i (first_slot),
      .query_valid_i    (query_valid),
      .query_i          (query),
      .answer_o         (answer),
      .scan_slot_i      (scan_slot),
      .scan_basis_i     (scan_basis),
      .scan_distance_i  (scan_distance),
      .flag_read_i      (flag_read),
      .flag_slot_i      (flag_slot),
      .flag_free_o      (flag_free),
      .flag_o           (flag),
      .edge_read_i      (edge_read),
      .edge_free_o      (edge_free),
      .row_read_i       (row_read),
      .row_half_i       (row_half),
      .row_i            (row),
      .row_free_o       (row_free),
      .row_o            (row_bits)
  );

  // Rounds as the ingress numbers them: a readout counts as a round but
  // takes no erasure slot, and its begin clears the slot it names
  typedef struct {
    int         slot;
    int         distance;
    bit         readout;
    bit         erasure;
    bit         done;
    int         session;
    data_bits_t data;
  } round_t;

  round_t rounds              [$];
  int     slot_rounds = 0;
  int     errors = 0;
  int     scans = 0;
  int     rows_read = 0;
  int     queries = 0;
  int     query_hits = 0;
  int     tail_queries = 0;
  int     tail_scans = 0;
  int     flush_clashes = 0;
  bit     ingress_done = 1'b0;
  int     scan_busy_slot = -1;

  // Data row r of the basis frame, columns 0 to d-1
  function automatic logic [DataRowsMax-1:0] frame_row(int d, bit basis, data_bits_t data, int r);
    logic [DataRowsMax-1:0] bits = '0;
    for (int c = 0; c < d; c++) bits[c] = data[frame_qubit_bit(basis, r, c)];
    return bits;
  endfunction

  function automatic data_bits_t random_data(int d);
    data_bits_t data = '0;
    int kind = $urandom_range(0, 5);
    for (int r = 0; r < d; r++) begin
      bit whole_row = kind == 0 && $urandom_range(0, 3) == 0;
      for (int c = 0; c < d; c++) begin
        if (whole_row || (kind == 1 && $urandom_range(
                0, 1
            ) == 0) || (kind >= 2 && $urandom_range(
                0, 30
            ) == 0))
          data[data_bit(r, c)] = 1'b1;
      end
    end
    if (kind == 5) data = data_mask(d);
    return data;
  endfunction

  // The word port carries random values in every cycle without valid, so a
  // write that does not wait for valid spoils the slot
  function automatic ers_word_t idle_word();
    ers_word_t w;
    w.slot  = ErsSlotW'($urandom);
    w.index = ErsWordW'($urandom);
    w.data  = {$urandom, $urandom};
    return w;
  endfunction

  // Ingress: begin, event words, erasure words, end
  initial begin
    automatic int slot = 0;
    automatic int d = 17;
    automatic int session = 0;
    begin_valid = 1'b0;
    begin_data  = '0;
    word_valid  = 1'b0;
    word        = '0;
    wait (rst_n);
    repeat (5) @(posedge clk);
    for (int n = 0; n < int'(Rounds); n++) begin
      round_t round;
      automatic bit readout = n > 10 && $urandom_range(0, 40) == 0;
      automatic bit erasure = !readout && $urandom_range(0, 3) != 0;
      // A slot under a layer read is not overwritten, as the ring guard
      // would abandon its window
      while (slot == scan_busy_slot) @(posedge clk);
      round.slot = slot;
      round.distance = d;
      round.readout = readout;
      round.done = 1'b0;
      round.session = session;
      round.erasure = erasure;
      round.data = erasure ? random_data(d) : '0;
      rounds.push_back(round);
      if (rounds.size() > 64) void'(rounds.pop_front());

      @(posedge clk);
      word        <= idle_word();
      begin_valid <= 1'b1;
      begin_data  <= '{round: RoundW'(n), slot: '0, ers_slot: ErsSlotW'(slot), erasure: erasure};
      @(posedge clk);
      begin_valid <= 1'b0;
      repeat ($urandom_range(
          2, 4
      )) begin
        word <= idle_word();
        @(posedge clk);
      end
      if (erasure) begin
        for (int k = 0; k < (d + 1) / 2; k++) begin
          word_valid <= 1'b1;
          word.slot  <= ErsSlotW'(slot);
          word.index <= ErsWordW'(k);
          word.data  <= round.data[64*k+:64];
          @(posedge clk);
          if ($urandom_range(0, 5) == 0) begin
            word_valid <= 1'b0;
            word       <= idle_word();
            @(posedge clk);
          end
        end
        word_valid <= 1'b0;
        word       <= idle_word();
      end
      repeat ($urandom_range(1, 3)) @(posedge clk);
      rounds[rounds.size()-1].done = 1'b1;
      if ($urandom_range(0, 5) == 0) repeat ($urandom_range(5, 60)) @(posedge clk);
      if (readout) begin
        session++;
        d = 3 + 2 * $urandom_range(0, 7);
      end else begin
        slot = (slot + 1) % ErsDepth;
        slot_rounds++;
      end
    end
    repeat (50) @(posedge clk);
    ingress_done = 1'b1;
  end

  // A round that can be read: done, not a readout, and its slot not due to
  // be reused within the next rounds
  function automatic int pick_round(bit recent);
    int newest = rounds.size() - 1;
    int candidates[$];
    int used = 0;
    for (int i = newest; i >= 0 && used < int'(Recent); i--) begin
      if (rounds[i].readout) continue;
      used++;
      if (rounds[i].done) candidates.push_back(i);
      if (recent && candidates.size() >= 2) break;
    end
    if (candidates.size() == 0) return -1;
    return candidates[$urandom_range(0, candidates.size()-1)];
  endfunction

  // Layer reads as the store makes them: the round's flag, its edge word,
  // then every data row of a random basis. Reads are driven at the falling
  // edge once the ring says their banks are free, and checked at the next.
  int scan_stalls = 0;

  initial begin
    flag_read     = 1'b0;
    flag_slot     = '0;
    edge_read     = 1'b0;
    row_read      = 1'b0;
    row_half      = 1'b0;
    row           = '0;
    scan_slot     = '0;
    scan_basis    = 1'b0;
    scan_distance = 5'd3;
    wait (rst_n);
    repeat (40) @(posedge clk);
    while (!ingress_done) begin
      automatic int index = pick_round($urandom_range(0, 2) == 0);
      round_t round;
      bit forward;
      if (index < 0) begin
        @(posedge clk);
        continue;
      end
      round = rounds[index];
      scan_busy_slot = round.slot;
      @(negedge clk);
      scan_slot     = ErsSlotW'(round.slot);
      scan_basis    = 1'($urandom_range(0, 1));
      scan_distance = DistW'(round.distance);
      flag_slot     = ErsSlotW'(round.slot);

      // Flag
      forever begin
        #1;
        if (flag_free) break;
        scan_stalls++;
        @(negedge clk);
      end
      flag_read = 1'b1;
      @(negedge clk);
      flag_read = 1'b0;
      #1;
      if (flag !== round.erasure) begin
        errors++;
        if (errors < 10)
          $display("ERROR: flag of slot %0d: got %0d, want %0d", round.slot, flag, round.erasure);
      end

      // Edge word
      forever begin
        #1;
        if (edge_free) break;
        scan_stalls++;
        @(negedge clk);
      end
      edge_read = 1'b1;
      @(negedge clk);
      edge_read = 1'b0;
      forward   = u_dut.edge_forward_q;
      @(negedge clk);
      if (forward) tail_scans++;

      // Rows
      for (int r = 0; r < round.distance; r++) begin
        logic [DataRowsMax-1:0] want;
        row = YW'(r);
        for (int half = 0; half < 2; half++) begin
          row_half = 1'(half);
          forever begin
            #1;
            if (row_free) break;
            scan_stalls++;
            @(negedge clk);
          end
          row_read = 1'b1;
          @(negedge clk);
          row_read = 1'b0;
          if (half == 0 && $urandom_range(0, 3) == 0) @(negedge clk);
        end
        #1;
        want = frame_row(round.distance, scan_basis, round.data, r);
        if (row_bits !== want) begin
          errors++;
          if (errors < 10)
            $display(
                "ERROR: row %0d of slot %0d, d %0d, basis %0d: got %h, want %h",
                r,
                round.slot,
                round.distance,
                scan_basis,
                row_bits,
                want
            );
        end
        rows_read++;
        if ($urandom_range(0, 3) == 0) @(negedge clk);
      end
      scans++;
      scan_busy_slot = -1;
      repeat ($urandom_range(0, 4)) @(posedge clk);
    end
  end

  // Queries on half the cycles, the answer checked two cycles later
  bit [1:0] want_valid;
  bit [1:0] want_hit;

  initial begin
    query_valid = 1'b0;
    query       = '0;
    first_round = '0;
    first_slot  = '0;
    want_valid  = '0;
    want_hit    = '0;
    wait (rst_n);
    repeat (40) @(posedge clk);
    while (!ingress_done) begin
      automatic int index = pick_round($urandom_range(0, 1) == 0);
      automatic bit valid = 1'b0;
      automatic bit hit = 1'b0;
      if (index >= 0 && $urandom_range(0, 1) != 0) begin
        automatic round_t round = rounds[index];
        automatic int first = index;
        automatic int d = round.distance;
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
        // The window starts at an earlier round of the same session
        while (first > 0 && index - first < 20 && !rounds[first-1].readout &&
               rounds[first-1].session == round.session && $urandom_range(
            0, 2
        ) != 0)
        first--;
        first_round <= RoundW'(first);
        first_slot  <= ErsSlotW'(rounds[first].slot);
        query_valid <= 1'b1;
        query       <= '{round: RoundW'(index), basis: basis, row: YW'(r), col: YW'(c)};
        valid = 1'b1;
        hit   = round.data[frame_qubit_bit(basis, r, c)];
      end else begin
        query_valid <= 1'b0;
      end
      @(posedge clk);
      if (want_valid[1]) begin
        if (answer.hit !== want_hit[1]) begin
          errors++;
          if (errors < 10) $display("ERROR: query answer %0d, want %0d", answer.hit, want_hit[1]);
        end
        queries++;
        if (want_hit[1]) query_hits++;
      end
      want_valid = {want_valid[0], valid};
      want_hit   = {want_hit[0], hit};
      if (u_dut.q1_valid_q && u_dut.q1_forward) begin
        tail_queries++;
        if (u_dut.wr_en[2] && u_dut.wr_line[2] == u_dut.q1_line) flush_clashes++;
      end
    end
    query_valid <= 1'b0;
  end

  // Reset and summary
  initial begin
    repeat (3) @(posedge clk);
    rst_n = 1'b1;
    wait (ingress_done);
    repeat (20) @(posedge clk);
    $display("rounds %0d, slot rounds %0d, scans %0d (rows %0d, bank stalls %0d)", Rounds,
             slot_rounds, scans, rows_read, scan_stalls);
    $display("queries %0d, hits %0d, tail forwards %0d (during the flush %0d), tail scans %0d",
             queries, query_hits, tail_queries, flush_clashes, tail_scans);
    $display("errors %0d", errors);
    if (errors == 0 && scans > 500 && rows_read > 5000 && scan_stalls > 0 && queries > 10000 &&
        query_hits > 100 && tail_queries > 0 && tail_scans > 0)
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
