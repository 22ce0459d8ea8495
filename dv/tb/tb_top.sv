// Decoder top-level testbench
module tb_top;
  import bsq_pkg::*;
  import bsq_tb_pkg::*;

  // Clock and reset
  // rst_n falls before the first clock edge so that asynchronous resets act
  // at once, as they would at power-up.
  logic clk = 1'b0;
  logic rst_n = 1'b1;

  initial begin
    #1 rst_n = 1'b0;
    #1 forever #1 clk = ~clk;
  end

  // Ports
  logic               s_axis_tvalid;
  logic               s_axis_tready;
  logic        [63:0] s_axis_tdata;
  logic               s_axis_tlast;
  logic        [ 3:0] s_axis_tuser;
  logic               m_axis_tvalid;
  logic               m_axis_tready;
  logic        [63:0] m_axis_tdata;
  logic               m_axis_tlast;
  logic               psel;
  logic               penable;
  logic               pwrite;
  logic        [11:0] paddr;
  logic        [31:0] pwdata;
  logic        [ 3:0] pstrb;
  logic        [ 2:0] pprot;
  logic        [31:0] prdata;
  logic               pready;
  logic               pslverr;
  logic               irq;

  // Scoreboard settings
  int unsigned        sb_lat_bound = 1200;
  logic               sb_allow_erasure_loss = 1'b0;

  bsq_decoder #(
      .Cfg(CfgDefault)
  ) u_dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .s_axis_tvalid(s_axis_tvalid),
      .s_axis_tready(s_axis_tready),
      .s_axis_tdata (s_axis_tdata),
      .s_axis_tlast (s_axis_tlast),
      .s_axis_tuser (s_axis_tuser),
      .m_axis_tvalid(m_axis_tvalid),
      .m_axis_tready(m_axis_tready),
      .m_axis_tdata (m_axis_tdata),
      .m_axis_tlast (m_axis_tlast),
      .psel         (psel),
      .penable      (penable),
      .pwrite       (pwrite),
      .paddr        (paddr),
      .pwdata       (pwdata),
      .pstrb        (pstrb),
      .pprot        (pprot),
      .prdata       (prdata),
      .pready       (pready),
      .pslverr      (pslverr),
      .irq          (irq)
  );

  bsq_ctrl_bfm u_ctrl (
      .clk          (clk),
      .rst_n        (rst_n),
      .s_axis_tvalid(s_axis_tvalid),
      .s_axis_tready(s_axis_tready),
      .s_axis_tdata (s_axis_tdata),
      .s_axis_tlast (s_axis_tlast),
      .s_axis_tuser (s_axis_tuser)
  );

  bsq_sink_bfm u_sink (
      .clk          (clk),
      .rst_n        (rst_n),
      .m_axis_tvalid(m_axis_tvalid),
      .m_axis_tready(m_axis_tready),
      .m_axis_tdata (m_axis_tdata),
      .m_axis_tlast (m_axis_tlast)
  );

  bsq_apb_bfm u_apb (
      .clk    (clk),
      .rst_n  (rst_n),
      .psel   (psel),
      .penable(penable),
      .pwrite (pwrite),
      .paddr  (paddr),
      .pwdata (pwdata),
      .pstrb  (pstrb),
      .pprot  (pprot),
      .prdata (prdata),
      .pready (pready),
      .pslverr(pslverr)
  );

  bsq_scoreboard #(
      .Cfg(CfgDefault)
  ) u_scoreboard (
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
      .prdata            (prdata),
      .pready            (pready),
      .pslverr           (pslverr),
      .irq               (irq),
      .lat_bound         (sb_lat_bound),
      .allow_erasure_loss(sb_allow_erasure_loss)
  );

  bsq_protocol_checks u_checks (
      .clk          (clk),
      .rst_n        (rst_n),
      .s_axis_tvalid(s_axis_tvalid),
      .s_axis_tready(s_axis_tready),
      .s_axis_tdata (s_axis_tdata),
      .s_axis_tlast (s_axis_tlast),
      .s_axis_tuser (s_axis_tuser),
      .m_axis_tvalid(m_axis_tvalid),
      .m_axis_tready(m_axis_tready),
      .m_axis_tdata (m_axis_tdata),
      .m_axis_tlast (m_axis_tlast),
      .psel         (psel),
      .penable      (penable),
      .pwrite       (pwrite),
      .paddr        (paddr),
      .pwdata       (pwdata),
      .pstrb        (pstrb),
      .prdata       (prdata),
      .pready       (pready),
      .pslverr      (pslverr),
      .irq          (irq)
  );

  // Cycle watchdog
  // Any accepted beat or completed APB access counts as progress.
  longint cycle = 0;
  longint idle_cycles = 0;
  longint watchdog_limit = 100_000;
  bit     watchdog_fired = 1'b0;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if ((s_axis_tvalid && s_axis_tready) || (m_axis_tvalid && m_axis_tready) ||
        (psel && penable && pready))
      idle_cycles <= 0;
    else idle_cycles <= idle_cycles + 1;
    if (idle_cycles == watchdog_limit && !watchdog_fired) begin
      watchdog_fired = 1'b1;
      $display("[%0d] WATCHDOG no progress for %0d cycles", cycle, watchdog_limit);
      end_test();
    end
  end

  // Test state
  string           test_name;
  longint unsigned seed = 1;
  int              errors = 0;
  tb_session       pending               [ 2] [$];
  int              next_session = 0;
  int              expected_seq = 0;
  int unsigned     lat_bound = 1200;
  int unsigned     allowed_lost = 0;
  bit              window_log = 1'b0;

  // Results
  int              windows_checked = 0;
  int              lost_seen             [16];
  int              sessions_done = 0;
  int              obs_checked = 0;
  int              obs_invalid = 0;
  int              logical_failures = 0;
  longint          worst_latency = 0;
  longint          last_latency = 0;
  int              late_seen = 0;
  int              late_bits = 0;
  int              min_windows = 1;
  int              record_reasons        [ $];

  // Operating envelope
  // A session that starts while windows of a session outside the envelope
  // may still wait counts as outside too, until a drain.
  bit              backlog = 1'b0;
  int              envelope_sessions = 0;
  int              outside_sessions = 0;
  int              envelope_lost = 0;
  int              outside_lost = 0;

  function automatic void fail(string text);
    errors++;
    $display("[%0d] TB ERROR %s", cycle, text);
  endfunction

  // Engine phase of every cycle
  // The top ORs the growth engine's and the peeler's phase into
  // engine_phase. The log holds one code a cycle, indexed by the cycle count
  // of the BFMs, and the codes double as the columns of a window's row, with
  // idle cycles split between wait and tail.
  localparam int unsigned SlotWait = 0;
  localparam int unsigned SlotLoad = 1;
  localparam int unsigned SlotLabel = 2;
  localparam int unsigned SlotGrow = 3;
  localparam int unsigned SlotFusion = 4;
  localparam int unsigned SlotBfs = 5;
  localparam int unsigned SlotReverse = 6;
  localparam int unsigned SlotTail = 7;
  localparam int unsigned PhaseSlots = 8;

  typedef struct {
    bit          basis;
    int          session;
    int unsigned index;
    longint      latency;
    bit          early;
    longint      cycles[PhaseSlots];
    int unsigned grow_phases;
    int unsigned fusion_phases;
  } phase_row_t;

  byte unsigned phase_log             [$];
  phase_row_t   phase_rows            [$];
  longint       last_record_done = -1;
  bit           phases_sampled = 1'b0;

`ifdef BSQ_ENGINE_PHASE
  function automatic byte unsigned phase_code(engine_phase_e phase);
    case (phase)
      PhaseLoad: return byte'(SlotLoad);
      PhaseLabel: return byte'(SlotLabel);
      PhaseGrow: return byte'(SlotGrow);
      PhaseFusion: return byte'(SlotFusion);
      PhaseBfs: return byte'(SlotBfs);
      PhaseReverse: return byte'(SlotReverse);
      PhaseTail: return byte'(SlotTail);
      default: return byte'(SlotWait);
    endcase
  endfunction

  initial phases_sampled = 1'b1;
  always @(posedge clk) phase_log.push_back(phase_code(u_dut.engine_phase));
`endif

  // Splits a window's latency by the engine phase of each cycle. Cycles up to
  // the previous record's TLAST count as wait, idle cycles before the engine
  // takes the window too, and idle cycles after it as record tail. A window
  // whose load was under way when it became ready was loaded early.
  function automatic phase_row_t phase_row(longint ready, longint done);
    phase_row_t row;
    bit started = 1'b0;
    byte unsigned previous = 8'hff;
    row.early = 1'b0;
    row.grow_phases = 0;
    row.fusion_phases = 0;
    foreach (row.cycles[k]) row.cycles[k] = 0;
    if (!phases_sampled || ready < 0 || done >= longint'(phase_log.size())) return row;
    if (ready > last_record_done &&
        (phase_log[ready] == byte'(SlotLoad) || phase_log[ready] == byte'(SlotLabel)))
      row.early = 1'b1;
    for (longint c = ready + 1; c <= done; c++) begin
      byte unsigned code = phase_log[c];
      if (c <= last_record_done) row.cycles[SlotWait]++;
      else if (code == byte'(SlotWait)) row.cycles[started?SlotTail : SlotWait]++;
      else begin
        started = 1'b1;
        row.cycles[code]++;
        if (code == byte'(SlotGrow) && previous != byte'(SlotGrow)) row.grow_phases++;
        if (code == byte'(SlotFusion) && previous != byte'(SlotFusion)) row.fusion_phases++;
      end
      previous = code;
    end
    return row;
  endfunction

  // Record checks
  // These use the ports and the controller's true error only, so they hold
  // whatever the model says.
  function automatic frame_t layer_events(tb_session s, bit basis, int unsigned layer);
    longint key = u_ctrl.layer_key(s.id, basis, layer);
    if (!u_ctrl.layer_events.exists(key)) begin
      fail($sformatf("session %0d basis %0d has no events logged for layer %0d", s.id, basis, layer
           ));
      return '0;
    end
    return u_ctrl.layer_events[key];
  endfunction

  function automatic bit window_tainted(tb_session s, bit basis, win_plan_t plan);
    if (basis == s.basis && plan.final_win && s.tainted) return 1'b1;
    for (int unsigned layer = plan.first; layer < plan.first + plan.layers; layer++)
    if (s.tainted_round.exists(int'(layer))) return 1'b1;
    return 1'b0;
  endfunction

  function automatic void check_edges(tb_session s, bit basis, win_plan_t plan, record_t rec,
                                      bit open_bottom, bit open_top, output frame_t carry_out);
    frame_t ends[int];
    qubits_t flips = '0;
    bit parity = 1'b0;
    bit listed[logic [20:0]];
    int unsigned last_layer = plan.first + plan.layers - 1;

    for (int unsigned layer = plan.first; layer <= plan.first + plan.commit; layer++)
    ends[int'(layer)] = '0;

    foreach (rec.edges[k]) begin
      logic [20:0] entry = rec.edges[k];
      int unsigned kind = entry[19:18];
      int unsigned layer = plan.first + entry[17:12];
      int unsigned row = entry[11:7];
      int unsigned col = entry[6:2];
      string where = $sformatf("basis %0d window %0d edge 0x%06x", basis, s.seen[basis], entry);
      frame_t stab = '0;

      if (entry[1:0] != 2'd0) fail({where, ": zero bits set"});
      if (listed.exists(entry)) fail({where, ": listed twice"});
      listed[entry] = 1'b1;
      if (layer < plan.first || layer >= plan.first + plan.commit) begin
        fail({where, ": layer outside the committed layers"});
        continue;
      end
      if (kind != 0) begin
        if (row > s.d || col >= half_cols(s.d)) begin
          fail({where, ": no such stabilizer"});
          continue;
        end
        stab[RowStride*row+col] = 1'b1;
      end
      case (kind)
        0: begin
          if (row >= s.d || col >= s.d) begin
            fail({where, ": no such data qubit"});
            continue;
          end
          ends[int'(layer)] ^= lattice::qubit_stabs(s.d, basis, row, col);
          flips[phys_bit(basis, row, col)] ^= 1'b1;
          if (col == 0) parity ^= 1'b1;
        end
        1: begin
          if (layer + 1 > last_layer) fail({where, ": time edge above the last layer"});
          ends[int'(layer)] ^= stab;
          if (ends.exists(int'(layer) + 1)) ends[int'(layer)+1] ^= stab;
        end
        2: begin
          if (!open_bottom || layer != plan.first)
            fail({where, ": time boundary below not at an open bottom"});
          ends[int'(layer)] ^= stab;
        end
        default: begin
          if (!open_top || layer != last_layer)
            fail({where, ": time boundary above not at an open top"});
          ends[int'(layer)] ^= stab;
        end
      endcase
    end

    // First invariant
    for (int unsigned layer = plan.first; layer < plan.first + plan.commit; layer++) begin
      frame_t expected = layer_events(s, basis, layer);
      if (layer == plan.first && !open_bottom) expected ^= s.carry[basis];
      if (ends[int'(layer)] != expected)
        fail($sformatf(
             "basis %0d window %0d layer %0d: edge ends 0x%036x, events 0x%036x",
             basis,
             s.seen[basis],
             layer,
             ends[int'(layer)],
             expected
             ));
    end
    carry_out = (plan.commit < plan.layers) ? ends[int'(plan.first+plan.commit)] : '0;

    if (flips != rec.frame_bits)
      fail($sformatf(
           "basis %0d window %0d: frame does not match the space edges", basis, s.seen[basis]));
    if (parity != st_parity(rec.status))
      fail($sformatf(
           "basis %0d window %0d: logical parity %0d, left-boundary edges give %0d",
           basis,
           s.seen[basis],
           st_parity(
               rec.status
           ),
           parity
           ));
  endfunction

  // Splits the body into edge and frame beats
  function automatic bit split_record(tb_session s, ref record_t rec);
    int unsigned frame_beats = data_words(s.d);
    int unsigned edge_beats;
    int unsigned count = st_edges(rec.status);
    if (rec.body.size() < frame_beats) begin
      fail($sformatf(
           "window record of %0d beats has no room for %0d frame words", rec.beats, frame_beats));
      return 1'b0;
    end
    edge_beats = rec.body.size() - frame_beats;
    if (!s.edge_list && edge_beats != 0) fail("edge beats in a session without the edge list");
    if (s.edge_list && edge_beats != (count + 2) / 3)
      fail($sformatf("%0d edge beats for %0d edges", edge_beats, count));
    for (int unsigned k = 0; k < edge_beats; k++) begin
      if (rec.body[k][63]) fail($sformatf("edge beat %0d has bit 63 set", k));
      for (int third = 0; third < 3; third++) begin
        logic [20:0] entry = rec.body[k][21*third+:21];
        if (entry[20]) begin
          if (third > 0 && !rec.body[k][21*third-1]) fail("edge entry after an empty one");
          rec.edges.push_back(entry);
        end else if (k != edge_beats - 1 || third == 0)
          fail("empty edge entry before the last beat's tail");
        else if (entry != 21'h0) fail($sformatf("empty edge entry 0x%06x is not zero", entry));
      end
    end
    if (s.edge_list && rec.edges.size() != count)
      fail($sformatf("status gives %0d edges, %0d valid entries", count, rec.edges.size()));
    rec.frame_bits = '0;
    for (int unsigned k = 0; k < frame_beats; k++)
    rec.frame_bits[64*k+:64] = rec.body[edge_beats+k];
    if ((rec.frame_bits & ~lattice::data_mask(s.d)) != '0) fail("frame bits set outside the patch");
    return 1'b1;
  endfunction

  function automatic void close_session(tb_session s, bit basis, record_t rec);
    bit obs_ok = !(s.any_lost[basis] || s.tainted);
    qubits_t residual;
    bit flipped;

    if (basis == s.basis) begin
      if (st_obs_valid(rec.status) != obs_ok)
        fail($sformatf(
             "session %0d: observable valid %0d, expected %0d",
             s.id,
             st_obs_valid(
                 rec.status
             ),
             obs_ok
             ));
      if (!obs_ok) begin
        obs_invalid++;
        return;
      end
      obs_checked++;
      if (st_obs(rec.status) != (u_ctrl.raw_observable[s.id] ^ s.parity_total[basis]))
        fail($sformatf(
             "session %0d: observable %0d is not raw %0d XOR window parities %0d",
             s.id,
             st_obs(
                 rec.status
             ),
             u_ctrl.raw_observable[s.id],
             s.parity_total[basis]
             ));

      // Second invariant: the corrected frame leaves no syndrome
      residual = u_ctrl.sess_final_errors[s.id] ^ s.frame_total[basis];
      if (lattice::syndrome(s.d, basis, residual) != '0)
        fail($sformatf("session %0d basis %0d: error XOR frame leaves a syndrome", s.id, basis));
      if (st_obs(rec.status) != u_ctrl.sess_logical[s.id]) begin
        logical_failures++;
        if (s.strict) fail($sformatf("session %0d: logical failure on a correctable error", s.id));
      end
      flipped = ^(residual & lattice::logical_mask(s.d, basis));
      if ((st_obs(rec.status) ^ u_ctrl.sess_logical[s.id]) != flipped)
        fail($sformatf("session %0d: observable disagrees with the residual error", s.id));
    end else if (s.check_other && !s.any_lost[basis] && !s.tainted) begin
      residual = u_ctrl.sess_other_errors[s.id] ^ s.frame_total[basis];
      flipped  = ^(residual & lattice::logical_mask(s.d, basis));
      if (lattice::syndrome(s.d, basis, residual) != '0 || flipped)
        fail($sformatf("session %0d basis %0d: correction of the other basis is wrong", s.id, basis
             ));
    end
  endfunction

  function automatic void check_record(record_t rec);
    bit basis = rec_basis(rec.header);
    tb_session s;
    win_plan_t plan;
    longint key;
    longint latency;
    bit open_top;
    bit expect_taint;
    frame_t carry_out;
    string where;

    record_reasons.push_back(st_lost(rec.status) ? int'(st_reason(rec.status)) : 0);
    if (rec_seq(rec.header) != (expected_seq & 16'hffff))
      fail($sformatf("sequence %0d, expected %0d", rec_seq(rec.header), expected_seq & 16'hffff));
    expected_seq++;
    if (pending[basis].size() == 0) begin
      fail($sformatf("record 0x%016x of basis %0d with no session waiting", rec.header, basis));
      return;
    end
    s = pending[basis][0];
    if (s.seen[basis] >= s.plan[basis].size()) begin
      fail($sformatf("session %0d basis %0d: more records than windows", s.id, basis));
      return;
    end
    plan  = s.plan[basis][s.seen[basis]];
    where = $sformatf("session %0d basis %0d window %0d", s.id, basis, s.seen[basis]);
    s.record_seq[basis].push_back(expected_seq - 1);

    // Header against the window schedule
    if (rec_type(rec.header) > 1) fail({where, ": bad record type"});
    if (rec_sbasis(rec.header) != (basis == s.basis)) fail({where, ": session-basis bit"});
    if (rec_index(rec.header) != (s.seen[basis] & 15'h7fff))
      fail($sformatf("%s: index %0d", where, rec_index(rec.header)));
    if (rec_first(
            rec.header
        ) != plan.first || rec_layers(
            rec.header
        ) != plan.layers || rec_commit(
            rec.header
        ) != plan.commit || rec_final(
            rec.header
        ) != plan.final_win)
      fail($sformatf(
           "%s: first %0d layers %0d commit %0d final %0d, schedule %0d %0d %0d %0d",
           where,
           rec_first(
               rec.header
           ),
           rec_layers(
               rec.header
           ),
           rec_commit(
               rec.header
           ),
           rec_final(
               rec.header
           ),
           plan.first,
           plan.layers,
           plan.commit,
           plan.final_win
           ));
    if (rec.status[31:12] != 0 || rec.status[3:1] != 0) fail({where, ": status zero bits set"});

    // Latency from the ports
    key = u_ctrl.layer_key(s.id, 1'b0, plan.ready_layer);
    // The late bit is fixed when the status beat is first offered, while
    // the latency and the late count run to its acceptance.
    if (u_ctrl.packet_done.exists(key)) begin
      longint offered = rec.offer_cycle - u_ctrl.packet_done[key];
      bit late = offered > longint'(lat_bound);
      latency = rec.done_cycle - u_ctrl.packet_done[key];
      last_latency = latency;
      if (latency > worst_latency) worst_latency = latency;
      if (latency > longint'(lat_bound)) late_seen++;
      if (st_late(rec.status)) late_bits++;
      if (st_late(rec.status) != late)
        fail($sformatf(
             "%s: late bit %0d, offered at latency %0d", where, st_late(rec.status), offered));
      s.latency[basis].push_back(latency);
      if (phases_sampled) begin
        phase_row_t row = phase_row(u_ctrl.packet_done[key], rec.done_cycle);
        row.basis   = basis;
        row.session = s.id;
        row.index   = s.seen[basis];
        row.latency = latency;
        phase_rows.push_back(row);
      end
      if (window_log)
        $display(
            "window basis %0d session %0d index %0d layers %0d latency %0d",
            basis,
            s.id,
            s.seen[basis],
            plan.layers,
            latency
        );
    end else fail({where, ": ready packet not logged"});

    expect_taint = window_tainted(s, basis, plan);
    open_top = !plan.final_win || basis != s.basis;
    if ((basis != s.basis || !plan.final_win) && rec.status[10:9] != 2'b00)
      fail({where, ": observable bits set on a record that is not the session-basis final"});

    if (rec_type(rec.header) == 1 || st_lost(rec.status)) begin
      int unsigned reason = st_reason(rec.status);
      // A record cut short by the ring guard after its header left keeps
      // type 0 and ends in a lost status
      if (!st_lost(rec.status)) fail({where, ": type and lost bit disagree"});
      else if (rec_type(rec.header) == 1 && rec.beats != 2)
        fail($sformatf("%s: window-lost record of %0d beats", where, rec.beats));
      else if (rec_type(rec.header) == 0 && reason != LostRingGuard)
        fail($sformatf("%s: record of type 0 lost with reason %0d", where, reason));
      lost_seen[reason]++;
      s.outcome[basis].push_back(reason);
      if (st_parity(rec.status) || st_edges(rec.status) != 0)
        fail({where, ": logical parity or edge count set on a lost record"});
      if (!expect_taint && (reason == LostRingGuard || reason == LostQueue)) begin
        if (s.envelope) begin
          envelope_lost++;
          fail($sformatf("%s: lost with reason %0d inside the operating envelope", where, reason));
        end else outside_lost++;
      end
      if (expect_taint) begin
        if (reason != LostMalformed)
          fail($sformatf("%s: tainted window lost with reason %0d", where, reason));
      end else if (reason == 0 || !allowed_lost[reason]) begin
        fail($sformatf("%s: window lost with reason %0d", where, reason));
      end
      s.any_lost[basis] = 1'b1;
      s.open_bottom[basis] = 1'b1;
      s.carry[basis] = '0;
    end else begin
      s.outcome[basis].push_back(0);
      if (expect_taint) fail({where, ": window holding a tainted round was decoded"});
      if (st_reason(rec.status) != 0) fail({where, ": reason set on a decoded window"});
      if (split_record(s, rec)) begin
        if (s.seen[basis] == 0) s.first_edges[basis] = rec.edges;
        if (s.edge_list) begin
          check_edges(s, basis, plan, rec, s.open_bottom[basis], open_top, carry_out);
          s.carry[basis] = carry_out;
        end else if (st_parity(
                rec.status
            ) != ^(rec.frame_bits & lattice::logical_mask(
                s.d, basis
            ))) begin
          fail({where, ": logical parity does not match the frame"});
        end
        s.frame_total[basis] ^= rec.frame_bits;
        s.parity_total[basis] ^= st_parity(rec.status);
        if (plan.layers == 0 && (rec.frame_bits != '0 || rec.edges.size() != 0))
          fail({where, ": empty final window with a correction"});
      end
      s.open_bottom[basis] = 1'b0;
      windows_checked++;
    end

    last_record_done = rec.done_cycle;
    s.records[basis].push_back(rec);
    s.seen[basis]++;
    if (plan.final_win) begin
      close_session(s, basis, rec);
      void'(pending[basis].pop_front());
      sessions_done++;
    end
  endfunction

  initial begin
    record_t rec;
    forever begin
      u_sink.next_record(rec);
      check_record(rec);
    end
  end

  // Session helpers
  function automatic tb_session new_session(int unsigned d, bit basis, int unsigned rounds,
                                            int unsigned commit, int unsigned buffer);
    tb_session s = new(next_session, d, basis, rounds, commit, buffer);
    next_session++;
    return s;
  endfunction

  // Traffic of a session under the current controller and sink settings
  function automatic traffic_t traffic_now(tb_session s, int unsigned space,
                                           int unsigned time_weight);
    traffic_t t;
    t.d = s.d;
    t.commit = s.commit;
    t.buffer = s.buffer;
    t.p_data_ppm = u_ctrl.noise.p_data_ppm;
    t.p_meas_ppm = u_ctrl.noise.p_meas_ppm;
    t.p_erase_ppm = u_ctrl.noise.p_erase_ppm;
    t.flag_errors = u_ctrl.noise.flag_errors;
    t.space_weight = space;
    t.time_weight = time_weight;
    t.period = u_ctrl.period;
    t.stall_ppm = u_sink.stall_ppm;
    return t;
  endfunction

  // Marks a session inside or outside the envelope
  function automatic void mark_envelope(tb_session s, int unsigned space = 2,
                                        int unsigned time_weight = 2);
    traffic_t t = traffic_now(s, space, time_weight);
    s.envelope = inside_envelope(t) && !backlog;
    if (!inside_envelope(t)) backlog = 1'b1;
    if (s.envelope) envelope_sessions++;
    else outside_sessions++;
  endfunction

  // Registers first, then the rounds; a refused session is not tracked
  task automatic run_session(tb_session s, bit write_regs = 1'b1, int unsigned space = 2,
                             int unsigned time_weight = 2);
    if (write_regs)
      u_apb.set_session(s.d, s.basis, s.commit, s.buffer, space, time_weight, s.edge_list);
    if (s.commit + s.buffer <= WindowSumMax) begin
      pending[0].push_back(s);
      pending[1].push_back(s);
    end
    u_ctrl.run_session(s.d, s.basis, s.id, s.rounds);
  endtask

  task automatic wait_cycles(int unsigned count);
    repeat (count) @(posedge clk);
  endtask

  // Waits until every tracked window and every model window has come out
  task automatic drain(longint limit = 2_000_000);
    longint start = cycle;
    while ((pending[0].size() != 0 || pending[1].size() != 0 || u_scoreboard.pending() != 0) &&
           cycle - start < limit)
      @(posedge clk);
    if (pending[0].size() != 0 || pending[1].size() != 0)
      fail($sformatf(
           "drain: %0d X and %0d Z sessions still wait for records",
           pending[0].size(),
           pending[1].size()
           ));
    if (u_scoreboard.pending() != 0)
      fail($sformatf("drain: the model still expects %0d windows", u_scoreboard.pending()));
    wait_cycles(20);
    backlog = 1'b0;
  endtask

  task automatic apply_reset(int unsigned low_cycles = 4);
    @(negedge clk);
    rst_n = 1'b0;
    u_ctrl.abort();
    pending[0].delete();
    pending[1].delete();
    expected_seq = 0;
    backlog = 1'b0;
    repeat (low_cycles) @(negedge clk);
    u_ctrl.aborting = 1'b0;
    rst_n = 1'b1;
  endtask

  // Waits for the clear sweep after reset
  task automatic wait_ready();
    while (!s_axis_tready) @(posedge clk);
  endtask

  task automatic print_windows();
    $display("window  basis index  latency  defects pairs clusters steps  visits  bfs  edges");
    foreach (u_scoreboard.work_log[k]) begin
      bsq_model_pkg::work_t w = u_scoreboard.work_log[k];
      $display("%6d  %5d %5d  %7d  %7d %5d %8d %5d %7d %4d %6d", k, w.basis, w.index, w.latency,
               w.defects, w.pairs, w.clusters, w.growth_steps, w.frontier_visits, w.bfs_vertices,
               w.edges);
    end
    print_phases();
  endtask

  // Cycles by engine phase beside the model's work, one line a window
  task automatic print_phases();
    longint busy = 0;
    if (!phases_sampled) begin
      $display("engine phases: not sampled, the testbench was built without BSQ_ENGINE_PHASE");
      return;
    end
    foreach (phase_rows[k])
      for (int unsigned slot = SlotLoad; slot < SlotTail; slot++)
        busy += phase_rows[k].cycles[slot];
    if (phase_rows.size() != 0 && busy == 0) fail("engine_phase never left idle in a window");
    $display(
        "phases  basis index latency  wait kind  load  label  grow fusion   bfs reverse  tail | grows fusions | model: defects pairs clusters steps visits merges fusions  bfs edges");
    foreach (phase_rows[k]) begin
      phase_row_t r = phase_rows[k];
      bsq_model_pkg::work_t w = '{default: 0};
      if (k < u_scoreboard.work_log.size()) w = u_scoreboard.work_log[k];
      if (w.basis != int'(r.basis))
        $display(
            "phases: window %0d of the testbench and the model's work log disagree on the basis", k
        );
      $display(
          "%6d  %5d %5d %7d %5d %s %5d %6d %5d %6d %5d %7d %5d | %5d %7d |        %7d %5d %8d %5d %6d %6d %7d %4d %5d",
          k, r.basis, r.index, r.latency, r.cycles[SlotWait], r.early ? "tail" : "cold",
          r.cycles[SlotLoad], r.cycles[SlotLabel], r.cycles[SlotGrow], r.cycles[SlotFusion],
          r.cycles[SlotBfs], r.cycles[SlotReverse], r.cycles[SlotTail], r.grow_phases,
          r.fusion_phases, w.defects, w.pairs, w.clusters, w.growth_steps, w.frontier_visits,
          w.merges, w.fusion_entries, w.bfs_vertices, w.edges);
    end
  endtask

  task automatic print_worst();
    bsq_model_pkg::work_t w = u_scoreboard.worst_work;
    $display("worst window: basis %0d index %0d latency %0d cycles", w.basis, w.index, w.latency);
    $display("  model work: %0d defects, %0d pairs, %0d clusters, %0d growth steps", w.defects,
             w.pairs, w.clusters, w.growth_steps);
    $display("  %0d frontier visits, %0d merges, %0d BFS vertices, %0d edges", w.frontier_visits,
             w.merges, w.bfs_vertices, w.edges);
  endtask

  // Verdict
  task automatic end_test();
    int total;
    if (tracing) trace_write();
    $display("---- %s seed %0d at cycle %0d", test_name, seed, cycle);
    $display("windows checked %0d, sessions closed %0d", windows_checked, sessions_done);
    $display("observables checked %0d (invalid %0d), logical failures %0d", obs_checked,
             obs_invalid, logical_failures);
    $display("worst latency %0d cycles, late %0d", worst_latency, late_seen);
    $display("lost by reason 1 to 6: %0d %0d %0d %0d %0d %0d", lost_seen[1], lost_seen[2],
             lost_seen[3], lost_seen[4], lost_seen[5], lost_seen[6]);
    if (envelope_sessions + outside_sessions != 0)
      $display(
          "envelope: %0d sessions inside, %0d outside; ring-guard and queue losses %0d inside, %0d outside",
          envelope_sessions,
          outside_sessions,
          envelope_lost,
          outside_lost
      );
    $display("controller: %0d packets, %0d stall cycles; sink: %0d records, %0d truncated",
             u_ctrl.packets_sent, u_ctrl.stall_cycles, u_sink.received, u_sink.truncated);
    u_scoreboard.summary();
    if (windows_checked < min_windows)
      fail($sformatf("only %0d windows checked, the test needs %0d", windows_checked, min_windows));
    if (u_scoreboard.records_checked < min_windows)
      fail($sformatf("scoreboard compared %0d records", u_scoreboard.records_checked));
    total = errors + u_sink.errors + u_apb.errors + u_checks.errors + u_scoreboard.errors;
    $display("errors: testbench %0d, sink %0d, APB %0d, protocol %0d, scoreboard %0d", errors,
             u_sink.errors, u_apb.errors, u_checks.errors, u_scoreboard.errors);
    if (total == 0 && !watchdog_fired) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $display("TEST FAILED");
      $fatal(1, "%s failed", test_name);
    end
  endtask

  `include "bsq_tests.svh"
  `include "bsq_trace.svh"

  initial begin
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "smoke";
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    if ($value$plusargs("WATCHDOG=%d", watchdog_limit))
      $display("watchdog at %0d cycles", watchdog_limit);
    window_log = $test$plusargs("WINDOW_LOG");
    u_ctrl.set_seed(seed);
    u_sink.set_seed(seed);
    $display("test %s seed %0d", test_name, seed);

    wait_cycles(3);
    rst_n = 1'b1;
    wait_ready();
    if (!known_test(test_name)) begin
      fail({"unknown test ", test_name});
      end_test();
    end
    test_started = 1'b1;
    wait (test_finished);
    end_test();
  end

endmodule
