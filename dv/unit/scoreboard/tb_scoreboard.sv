// Self-test of the record scoreboard against a behavioral stand-in of the block
module tb_scoreboard;
  import bsq_pkg::*;
  import bsq_model_pkg::*;

  logic        clk = 1'b0;
  logic        rst_n = 1'b0;
  logic        s_axis_tvalid = 1'b0;
  logic        s_axis_tready = 1'b0;
  logic [63:0] s_axis_tdata = '0;
  logic        s_axis_tlast = 1'b0;
  logic [ 3:0] s_axis_tuser = '0;
  logic        m_axis_tvalid = 1'b0;
  logic        m_axis_tready = 1'b0;
  logic [63:0] m_axis_tdata = '0;
  logic        m_axis_tlast = 1'b0;
  logic        psel = 1'b0;
  logic        penable = 1'b0;
  logic        pwrite = 1'b0;
  logic [11:0] paddr = '0;
  logic [31:0] pwdata = '0;
  logic [ 3:0] pstrb = '0;
  logic        pready = 1'b0;
  logic        pslverr = 1'b0;

  always #1 clk = ~clk;

  bsq_scoreboard u_scoreboard (
      .clk               (clk),
      .rst_n             (rst_n),
      .s_axis_tvalid     (s_axis_tvalid),
      .s_axis_tready     (s_axis_tready),
      .s_axis_tdata      (s_axis_tdata),
      .s_axis_tlast      (s_axis_tlast),
      .s_axis_tuser      (s_axis_tuser),
      .m_axis_tvalid     (m_axis_tvalid),
      .m_axis_tready     (m_axis_tready),
      .m_axis_tdata      (m_axis_tdata),
      .m_axis_tlast      (m_axis_tlast),
      .psel              (psel),
      .penable           (penable),
      .pwrite            (pwrite),
      .paddr             (paddr),
      .pwdata            (pwdata),
      .pstrb             (pstrb),
      .prdata            (32'h0),
      .pready            (pready),
      .pslverr           (pslverr),
      .irq               (1'b0),
      .lat_bound         (32'd400),
      .allow_erasure_loss(1'b0)
  );

  // A second scoreboard on idle ports, with options and capacities of no
  // real build, to see that its model takes them from the configuration
  localparam cfg_t CfgOther = '{
      predecode: !CfgDefault.predecode,
      erasure: !CfgDefault.erasure,
      stats: CfgDefault.stats,
      label_w: CfgDefault.label_w,
      cluster_cap: 10'd100,
      frontier_depth: 11'd101,
      erasure_entries: CfgDefault.erasure_entries,
      fusion_depth: 9'd102,
      bfs_depth: 10'd103,
      pair_cap: 10'd104
  };

  bsq_scoreboard #(
      .Cfg(CfgOther)
  ) u_other_config (
      .clk               (clk),
      .rst_n             (rst_n),
      .s_axis_tvalid     (1'b0),
      .s_axis_tready     (1'b0),
      .s_axis_tdata      (64'h0),
      .s_axis_tlast      (1'b0),
      .s_axis_tuser      (4'h0),
      .m_axis_tvalid     (1'b0),
      .m_axis_tready     (1'b0),
      .m_axis_tdata      (64'h0),
      .m_axis_tlast      (1'b0),
      .psel              (1'b0),
      .penable           (1'b0),
      .pwrite            (1'b0),
      .paddr             (12'h0),
      .pwdata            (32'h0),
      .pstrb             (4'h0),
      .prdata            (32'h0),
      .pready            (1'b0),
      .pslverr           (1'b0),
      .irq               (1'b0),
      .lat_bound         (32'd400),
      .allow_erasure_loss(1'b0)
  );

  typedef enum int {
    FaultNone,
    FaultFrame,
    FaultSequence,
    FaultRingGuard,
    FaultDropEdge,
    FaultLate,
    FaultObservable,
    FaultIndex,
    FaultClusters,
    FaultSwapEdge,
    FaultDuplicateEdge,
    FaultCutForeign,
    FaultCount
  } fault_e;

  bsq_model stand_in;
  sess_cfg_t regs;
  longint cycle = 0;
  int failures = 0;
  int records_sent = 0;
  int faults_planted = 0;
  int planted_kind[FaultCount];
  int faults_caught = 0;
  int ring_guard_planted = 0;
  int cut_short_sent = 0;
  int shuffled_sent = 0;
  bit inject = 1'b0;
  bit stop_producer = 1'b0;
  bit producer_idle = 1'b1;

  always @(posedge clk) cycle++;

  function automatic void fail(string msg);
    $display("FAIL @%0d %s", cycle, msg);
    failures++;
  endfunction

  // APB write, completing in its first access cycle
  task automatic apb_write(logic [11:0] addr, logic [31:0] data);
    @(negedge clk);
    psel   = 1'b1;
    pwrite = 1'b1;
    paddr  = addr;
    pwdata = data;
    pstrb  = 4'hf;
    @(negedge clk);
    penable = 1'b1;
    pready  = 1'b1;
    pslverr = 1'b0;
    @(negedge clk);
    psel = 1'b0;
    penable = 1'b0;
    pready = 1'b0;
  endtask

  task automatic set_session(int d, bit basis, int commit, int buffer, int ws, int wt, bit edges);
    apb_write(12'h008, 32'(d));
    apb_write(12'h00C, 32'(basis));
    apb_write(12'h010, 32'(commit));
    apb_write(12'h014, 32'(buffer));
    apb_write(12'h018, 32'(ws) | (32'(wt) << 8));
    apb_write(12'h004, 32'(edges));
    regs.distance = 5'(d);
    regs.basis = basis;
    regs.commit_len = 6'(commit);
    regs.buffer_len = 6'(buffer);
    regs.weight_space = 2'(ws);
    regs.weight_time = 2'(wt);
    regs.edge_list_en = edges;
  endtask

  // One packet on the sink, with random gaps and stalls
  task automatic send_packet(logic [3:0] kind, logic [63:0] words[$], int damage);
    logic [63:0] beats[$];
    bit bad = 1'b0;
    pack_words(words, 32'($urandom) | 32'h1, beats);
    if (damage == 1 && beats.size() > 1) begin
      void'(beats.pop_back());
      bad = 1'b1;
    end else if (damage == 2) begin
      beats.push_back(64'h0);
      bad = 1'b1;
    end
    foreach (beats[i]) begin
      @(negedge clk);
      while ($urandom_range(
          3, 0
      ) == 0) begin
        s_axis_tvalid = 1'b0;
        @(negedge clk);
      end
      s_axis_tvalid = 1'b1;
      s_axis_tdata  = beats[i];
      s_axis_tlast  = (i == beats.size() - 1);
      s_axis_tuser  = (i == 0) ? kind : 4'($urandom);
      s_axis_tready = ($urandom_range(4, 0) != 0);
      @(posedge clk);
      while (!s_axis_tready) begin
        @(negedge clk);
        s_axis_tready = 1'b1;
        @(posedge clk);
      end
    end
    @(negedge clk);
    stand_in.packet(kind, words, bad, regs, u_scoreboard.cycle);
    s_axis_tvalid = 1'b0;
    s_axis_tready = 1'b0;
  endtask

  // Random session on the current registers
  task automatic send_session(int rounds, bit malformed);
    int d = int'(regs.distance);
    for (int r = 0; r < rounds; r++) begin
      logic [63:0] words[$];
      logic [3:0] kind = '0;
      int damage = 0;
      kind[TuserSessionStart] = (r == 0);
      kind[TuserLastRound] = (r == rounds - 1);
      kind[TuserErasure] = ($urandom_range(4, 0) == 0);
      for (int k = 0; k < 2 * event_words(d); k++) begin
        logic [63:0] v = '0;
        for (int b = 0; b < 64; b++) v[b] = ($urandom_range(99, 0) < 4);
        words.push_back(v);
      end
      if (kind[TuserErasure])
        for (int k = 0; k < data_words(d); k++) begin
          logic [63:0] v = '0;
          for (int b = 0; b < 64; b++) v[b] = ($urandom_range(99, 0) < 2);
          words.push_back(v);
        end
      if (malformed && r > 0 && $urandom_range(9, 0) == 0) damage = $urandom_range(2, 1);
      send_packet(kind, words, damage);
      if (malformed && r > 0 && $urandom_range(19, 0) == 0) send_packet(4'b0010, words, 0);
    end
    begin
      logic [63:0] words[$];
      for (int k = 0; k < data_words(d); k++) words.push_back({$urandom, $urandom});
      send_packet(4'b0001, words, 0);
    end
  endtask

  // Stand-in record source: resolves windows in model order, plants faults
  // The late bit is decided when the status beat is first driven
  task automatic send_record(logic [63:0] beats[$], int cut, longint ready, bit flip_late);
    foreach (beats[i]) begin
      @(negedge clk);
      if (i == beats.size() - 1) begin
        beats[i][11] = (u_scoreboard.cycle + 1 - ready) > longint'(lat_bound_now);
        if (flip_late) beats[i][11] ^= 1'b1;
      end
      if (cut >= 0 && i == cut) begin
        rst_n = 1'b0;
        m_axis_tvalid = 1'b0;
        return;
      end
      m_axis_tvalid = 1'b1;
      m_axis_tdata  = beats[i];
      m_axis_tlast  = (i == beats.size() - 1);
      @(posedge clk);
      while (!m_axis_tready) @(posedge clk);
    end
    @(negedge clk);
    m_axis_tvalid = 1'b0;
    m_axis_tlast  = 1'b0;
  endtask

  // Valid edge entries of a full window record
  function automatic void record_entries(logic [63:0] beats[$], int edges, ref entry_t entries[$]);
    for (int i = 0; i < edges; i++)
    entries.push_back(beat_entry(beats[1+i/EntriesPerBeat], i % EntriesPerBeat));
  endfunction

  // Header, edge beats of the entries, frame words and status, with the
  // status length and edge count made to fit
  function automatic void rebuild(logic [63:0] header, entry_t entries[$],
                                  logic [63:0] frame_words[$], logic [63:0] status, bit count_edges,
                                  ref logic [63:0] beats[$]);
    beats.delete();
    beats.push_back(header);
    pack_entries(entries, beats);
    foreach (frame_words[k]) beats.push_back(frame_words[k]);
    if (count_edges) status[47:32] = 16'(entries.size());
    status[63:48] = 16'(beats.size() + 1);
    beats.push_back(status);
  endfunction

  int seq = 0;
  int cut_at = -1;
  int lat_bound_now = 1200;

  task automatic producer();
    forever begin
      window_desc_t w;
      bsq_window win;
      logic [63:0] beats[$];
      int basis;
      lost_e reason;
      bit obs_valid, obs;
      fault_e fault = FaultNone;
      int errors_before;
      bit cut_short;
      int dw;

      @(negedge clk);
      if (stop_producer) begin
        producer_idle = 1'b1;
        continue;
      end
      if (stand_in.queue[0].size() == 0 && stand_in.queue[1].size() == 0) begin
        producer_idle = 1'b1;
        continue;
      end
      producer_idle = 1'b0;
      if (stand_in.queue[0].size() != 0 && stand_in.queue[1].size() != 0)
        basis = $urandom_range(1, 0);
      else basis = (stand_in.queue[1].size() != 0) ? 1 : 0;
      repeat ($urandom_range(30, 0)) @(negedge clk);

      win = stand_in.resolve(basis[0], w);
      reason = win.lost;
      if (inject && $urandom_range(3, 0) == 0) fault = fault_e'($urandom_range(FaultCount - 1, 1));
      if (fault == FaultRingGuard) reason = LostRingGuard;

      // A ring-guard loss after the header keeps type 0 and the edges sent
      cut_short = (fault == FaultRingGuard || fault == FaultCutForeign) && win.lost == LostNone &&
          w.cfg.edge_list_en && win.edges.size() > 0 && $urandom_range(3, 0) != 0;
      if (fault == FaultCutForeign && !cut_short) fault = FaultNone;
      if (fault == FaultCutForeign) reason = LostRingGuard;
      stand_in.settle(w, win, reason != LostNone, obs_valid, obs);

      // Records with an observable are rare, so half of them get that fault
      if (inject && fault == FaultNone && obs_valid && $urandom_range(1, 0) == 0)
        fault = FaultObservable;
      stand_in.make_record(w, win, cut_short ? LostNone : reason, obs_valid, obs, seq, 1'b0, beats);
      dw = data_words(int'(w.cfg.distance));

      if (cut_short) begin
        entry_t entries[$];
        entry_t kept[$];
        logic [63:0] no_frame[$];
        logic [63:0] status = '0;
        int sent_beats = $urandom_range(entry_beats(win.edges.size()), 0);
        record_entries(beats, win.edges.size(), entries);
        for (int i = 0; i < entries.size() && i < EntriesPerBeat * sent_beats; i++)
        kept.push_back(entries[i]);
        if (fault == FaultCutForeign) begin
          if (kept.size() == 0) kept.push_back(entries[0]);
          kept[$][6:2] = 5'd31;
        end
        status[7:4] = LostRingGuard;
        status[0]   = 1'b1;
        rebuild(beats[0], kept, no_frame, status, 1'b0, beats);
        cut_short_sent++;
      end

      // Any order of the entries is a correct record
      if (!cut_short && reason == LostNone && w.cfg.edge_list_en && win.edges.size() > 1 &&
          $urandom_range(
              1, 0
          ) == 0) begin
        entry_t entries[$];
        logic [63:0] frame_words[$];
        record_entries(beats, win.edges.size(), entries);
        entries.shuffle();
        for (int k = 0; k < dw; k++) frame_words.push_back(beats[beats.size()-1-dw+k]);
        rebuild(beats[0], entries, frame_words, beats[$], 1'b1, beats);
        shuffled_sent++;
      end

      case (fault)
        // Index drawn first, because a compound assignment may evaluate a
        // function call in its index twice
        FaultFrame:
        if (reason == LostNone) begin
          int frame_bit_index = $urandom_range(2 * int'(w.cfg.distance), 0);
          beats[beats.size()-2][frame_bit_index] ^= 1'b1;
        end else fault = FaultNone;
        FaultSequence: beats[0][15:0] ^= 16'h1;
        FaultDropEdge, FaultDuplicateEdge:
        if (reason == LostNone && w.cfg.edge_list_en &&
            win.edges.size() > (fault == FaultDropEdge ? 0 : 1)) begin
          entry_t entries[$];
          logic [63:0] frame_words[$];
          record_entries(beats, win.edges.size(), entries);
          if (fault == FaultDropEdge) void'(entries.pop_front());
          else entries[1] = entries[0];
          for (int k = 0; k < dw; k++) frame_words.push_back(beats[beats.size()-1-dw+k]);
          rebuild(beats[0], entries, frame_words, beats[$], 1'b1, beats);
        end else fault = FaultNone;
        FaultObservable:
        if (reason == LostNone && obs_valid) beats[$][9] ^= 1'b1;
        else fault = FaultNone;
        FaultIndex: beats[0][32] ^= 1'b1;
        FaultClusters:
        if (reason == LostNone) begin
          beats = '{
              beats[0],
              {16'd2, 16'd0, 20'd0, 1'b0, 1'b0, 1'b0, 1'b0, LostClusters, 3'd0, 1'b1}
          };
          beats[0][63:62] = RecLost;
        end else fault = FaultNone;
        FaultSwapEdge:
        if (reason == LostNone && w.cfg.edge_list_en && win.edges.size() > 0)
          beats[1][11:7] ^= 5'h1;
        else fault = FaultNone;
        default: ;
      endcase

      errors_before = u_scoreboard.errors;
      send_record(beats, (cut_at == records_sent) ? beats.size() / 2 : -1, w.ready_cycle,
                  fault == FaultLate);
      if (cut_at == records_sent) begin
        cut_at = -1;
        stop_producer = 1'b1;
        continue;
      end
      @(negedge clk);
      records_sent++;
      seq++;
      if (fault == FaultRingGuard || fault == FaultCutForeign) ring_guard_planted++;
      if (fault != FaultNone && fault != FaultRingGuard) begin
        faults_planted++;
        planted_kind[fault]++;
        if (u_scoreboard.errors > errors_before) faults_caught++;
        else
          fail($sformatf("planted fault %s on record %0d was not flagged", fault.name(), seq - 1));
      end else if (u_scoreboard.errors != errors_before)
        fail($sformatf("clean record %0d flagged (fault %s)", seq - 1, fault.name()));
    end
  endtask

  task automatic drain();
    int guard = 0;
    while ((stand_in.pending() != 0 || !producer_idle) && guard < 200000) begin
      @(negedge clk);
      guard++;
    end
    repeat (5) @(negedge clk);
    if (u_scoreboard.pending() != 0)
      fail($sformatf("scoreboard still expects %0d windows", u_scoreboard.pending()));
  endtask

  task automatic set_lat_bound(int bound);
    apb_write(12'h01C, 32'(bound));
    lat_bound_now = bound;
  endtask

  task automatic reset_block();
    @(negedge clk);
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    repeat (3) @(negedge clk);
    stand_in.reset();
    regs = reset_regs();
    seq = 0;
    lat_bound_now = 1200;
  endtask

  task automatic random_sessions(int count, bit malformed);
    for (int n = 0; n < count; n++) begin
      int d = 2 * $urandom_range(4, 1) + 1;
      int commit = $urandom_range(6, 1);
      int buffer = $urandom_range(6, 1);
      if ($urandom_range(15, 0) == 0) begin
        commit = 20;
        buffer = 20;
      end
      set_session(d, 1'($urandom), commit, buffer, $urandom_range(3, 2), $urandom_range(3, 2),
                  1'($urandom_range(3, 0) != 0));
      send_session($urandom_range(24, 1), malformed);
    end
  endtask

  always @(posedge clk) m_axis_tready <= ($urandom_range(3, 0) != 0);

  initial begin
    int expected_lost5;
    void'($urandom(32'd7));
    stand_in = new();
    regs = reset_regs();
    fork
      producer();
    join_none
    reset_block();

    // Model options of the configuration
    if (u_other_config.model.predecode != CfgOther.predecode ||
        u_other_config.model.erasure != CfgOther.erasure ||
        u_other_config.model.cluster_cap != int'(CfgOther.cluster_cap) ||
        u_other_config.model.frontier_cap != int'(CfgOther.frontier_depth) ||
        u_other_config.model.fusion_depth != int'(CfgOther.fusion_depth) ||
        u_other_config.model.bfs_depth != int'(CfgOther.bfs_depth) ||
        u_other_config.model.pair_cap != int'(CfgOther.pair_cap))
      fail($sformatf(
           "the scoreboard's model runs with predecode %0d, erasure %0d, capacities %0d %0d %0d %0d %0d",
           u_other_config.model.predecode,
           u_other_config.model.erasure,
           u_other_config.model.cluster_cap,
           u_other_config.model.frontier_cap,
           u_other_config.model.fusion_depth,
           u_other_config.model.bfs_depth,
           u_other_config.model.pair_cap
           ));

    // Clean traffic, then planted faults
    random_sessions(40, 1'b0);
    drain();
    set_lat_bound(150);
    random_sessions(20, 1'b0);
    drain();
    if (u_scoreboard.errors != 0) fail("errors on clean traffic");
    inject = 1'b1;
    random_sessions(120, 1'b1);
    drain();
    inject = 1'b0;

    // A reset cuts a record in flight
    cut_at = records_sent + 2;
    set_session(5, 1'b0, 2, 2, 2, 2, 1'b1);
    send_session(12, 1'b0);
    while (!stop_producer) @(negedge clk);
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    repeat (3) @(negedge clk);
    stand_in.reset();
    regs = reset_regs();
    seq = 0;
    lat_bound_now = 1200;
    stop_producer = 1'b0;
    if (u_scoreboard.truncated != 1)
      fail($sformatf("%0d truncated records", u_scoreboard.truncated));
    random_sessions(4, 1'b0);
    drain();

    expected_lost5 = ring_guard_planted;
    u_scoreboard.summary();
    $display(
        "stand-in: %0d records, %0d faults planted, %0d caught, %0d ring-guard losses, %0d of them cut short, %0d records with shuffled edges",
        records_sent, faults_planted, faults_caught, ring_guard_planted, cut_short_sent,
        shuffled_sent);
    if (u_scoreboard.lost_count[5] != expected_lost5 || u_scoreboard.timing_lost != expected_lost5)
      fail($sformatf(
           "ring-guard losses counted %0d, planted %0d", u_scoreboard.lost_count[5], expected_lost5
           ));
    if (u_scoreboard.records_checked != records_sent)
      fail($sformatf("%0d records checked, %0d sent", u_scoreboard.records_checked, records_sent));
    if (faults_planted < 60 || records_sent < 800 || cut_short_sent < 5 || shuffled_sent < 50)
      fail($sformatf(
           "too little traffic: %0d records, %0d faults, %0d cut short, %0d shuffled",
           records_sent,
           faults_planted,
           cut_short_sent,
           shuffled_sent
           ));
    for (int k = FaultFrame; k < FaultCount; k++) begin
      fault_e kind;
      kind = fault_e'(k);
      if (kind != FaultRingGuard && planted_kind[k] == 0)
        fail($sformatf("no %s fault planted", kind.name()));
    end
    if (failures != 0) $fatal(1, "TEST FAILED");
    $display("TEST PASSED");
    $finish;
  end
endmodule
