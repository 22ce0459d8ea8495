// Test bodies of tb_top, selected by +TEST

// Noise and pacing of the controller, backpressure of the sink
task automatic set_traffic(int unsigned p_ppm, int unsigned stall_ppm = 0,
                           int unsigned period = 600, int unsigned erase_ppm = 0);
  u_ctrl.noise.p_data_ppm = p_ppm;
  u_ctrl.noise.p_meas_ppm = p_ppm;
  u_ctrl.noise.p_erase_ppm = erase_ppm;
  u_ctrl.period = period;
  u_sink.stall_ppm = stall_ppm;
endtask

task automatic expect_fault(int unsigned bit_index, bit value, string what);
  logic [31:0] fault;
  u_apb.read_fault(fault);
  if (fault[bit_index] != value) fail($sformatf("%s: FAULT = 0x%02x", what, fault));
endtask

// Smoke
task automatic test_smoke();
  tb_session s;
  set_traffic(10_000);
  for (int b = 0; b < 2; b++) begin
    s = new_session(3, b[0], 10, 3, 3);
    run_session(s);
  end
  drain();
  min_windows = 12;
endtask

// Short run for the netlist test: reset values, refused accesses, the
// malformed fault and its interrupt, then sessions at d = 3 and 5 with
// record backpressure, and the counters against the model
task automatic test_netlist();
  tb_session   s;
  int unsigned defects = 0;
  int unsigned pairs = 0;

  check_reset_values();
  rw_refused(RegDistance, 32'd4, 4'hf, "DISTANCE after illegal value");
  u_apb.read_expect_error(12'h100);

  u_apb.write_irq_en(7'h1);
  u_ctrl.send_words(4'b0000, 2);
  wait_cycles(50);
  u_apb.read_expect(RegFault, 32'h1, "FAULT after a stray packet");
  if (!irq) fail("irq low with FAULT.malformed set and enabled");
  u_apb.clear_fault(7'h1);
  u_apb.read_expect(RegFault, 32'h0, "FAULT after W1C");
  u_apb.write_irq_en(7'h0);

  set_traffic(30_000, 200_000, 150);
  s = new_session(3, 1'b0, 8, 3, 3);
  run_session(s);
  s = new_session(5, 1'b1, 10, 5, 5);
  run_session(s);
  drain();
  wait_cycles(64);
  u_apb.read_expect(RegStatus, 32'h0, "STATUS after the sessions drained");
  if (CfgDefault.stats) begin
    foreach (u_scoreboard.work_log[k]) begin
      defects += u_scoreboard.work_log[k].defects;
      pairs += u_scoreboard.work_log[k].pairs;
    end
    u_apb.read_expect(RegWindows, u_scoreboard.work_log.size(), "WINDOWS");
    u_apb.read_expect(RegLost, 32'h0, "LOST");
    u_apb.read_expect(RegDefects, defects, "DEFECTS");
    u_apb.read_expect(RegPairs, pairs, "PAIRS");
  end
  min_windows = 7;
endtask

// Registers
task automatic check_reset_values();
  u_apb.read_expect(RegId, 32'h4253_5101, "ID");
  u_apb.read_expect(RegCtrl, 32'h1, "CTRL");
  u_apb.read_expect(RegDistance, 32'd17, "DISTANCE");
  u_apb.read_expect(RegBasis, 32'd0, "BASIS");
  u_apb.read_expect(RegCommit, 32'd17, "COMMIT");
  u_apb.read_expect(RegBuffer, 32'd17, "BUFFER");
  u_apb.read_expect(RegWeight, 32'h202, "WEIGHT");
  u_apb.read_expect(RegLatBound, 32'd1200, "LAT_BOUND");
  u_apb.read_expect(RegFault, 32'd0, "FAULT");
  u_apb.read_expect(RegIrqEn, 32'd0, "IRQ_EN");
  u_apb.read_expect(RegStatus, 32'd0, "STATUS");
  u_apb.read_expect(RegLatMax, 32'd0, "LAT_MAX");
  u_apb.read_expect(RegLatLast, 32'd0, "LAT_LAST");
  u_apb.read_expect(RegLateCount, 32'd0, "LATE_COUNT");
  if (CfgDefault.stats) begin
    u_apb.read_expect(RegWindows, 32'd0, "WINDOWS");
    u_apb.read_expect(RegLost, 32'd0, "LOST");
    u_apb.read_expect(RegDefects, 32'd0, "DEFECTS");
    u_apb.read_expect(RegPairs, 32'd0, "PAIRS");
    u_apb.read_expect(RegGrowthSteps, 32'd0, "GROWTH_STEPS");
    u_apb.read_expect(RegBusy, 32'd0, "BUSY");
    u_apb.read_expect(RegStalls, 32'd0, "STALLS");
  end
endtask

// Legal write and read-back, with every unlisted bit set on the write
task automatic rw_field(logic [11:0] addr, logic [31:0] value, logic [31:0] mask, string what);
  u_apb.write(addr, value | ~mask);
  u_apb.read_expect(addr, value & mask, what);
endtask

// Illegal value or strobe: PSLVERR and no change
task automatic rw_refused(logic [11:0] addr, logic [31:0] value, logic [3:0] strb, string what);
  logic [31:0] previous;
  u_apb.read(addr, previous);
  u_apb.write_expect_error(addr, value, strb);
  u_apb.read_expect(addr, previous, what);
endtask

task automatic test_registers();
  logic [31:0] value;
  logic [31:0] cycles_before;
  tb_session s;
  logic [11:0] read_only[$];
  logic [11:0] unmapped[$];
  logic [11:0] counters[$] = '{
      RegWindows,
      RegLost,
      RegDefects,
      RegPairs,
      RegGrowthSteps,
      RegBusy,
      RegStalls
  };
  logic [31:0] values[$];
  logic [31:0] bounds[$];
  int unsigned weight_sum;
  int unsigned parity_sum;
  longint stalls_at_clear;
  int records_at_clear;
  int work_at_clear;

  check_reset_values();

  // Every field
  rw_field(RegCtrl, 32'h0, 32'h1, "CTRL.EDGE_LIST clear");
  rw_field(RegCtrl, 32'h1, 32'h1, "CTRL.EDGE_LIST set");
  for (int unsigned d = 3; d <= 17; d += 2) rw_field(RegDistance, d, 32'h1f, "DISTANCE");
  rw_field(RegBasis, 1, 32'h1, "BASIS");
  rw_field(RegBasis, 0, 32'h1, "BASIS");
  for (int unsigned c = 1; c <= 32; c++) rw_field(RegCommit, c, 32'h3f, "COMMIT");
  for (int unsigned b = 1; b <= 32; b++) rw_field(RegBuffer, b, 32'h3f, "BUFFER");
  for (int unsigned ws = 2; ws <= 3; ws++)
    for (int unsigned wt = 2; wt <= 3; wt++) rw_field(RegWeight, (wt << 8) | ws, 32'h303, "WEIGHT");
  bounds = '{1, 2, 600, 1200, 40000, 65535};
  foreach (bounds[k]) rw_field(RegLatBound, bounds[k], 32'hffff, "LAT_BOUND");
  for (int unsigned k = 0; k < 7; k++) rw_field(RegIrqEn, 1 << k, 32'h7f, "IRQ_EN");
  rw_field(RegIrqEn, 32'h7f, 32'h7f, "IRQ_EN");
  rw_field(RegIrqEn, 32'h0, 32'h7f, "IRQ_EN");

  // Illegal values
  values = '{0, 1, 2, 4, 16, 18, 19, 21, 31};
  foreach (values[k]) rw_refused(RegDistance, values[k], 4'hf, "DISTANCE after illegal value");
  values = '{0, 33, 40, 63};
  foreach (values[k]) begin
    rw_refused(RegCommit, values[k], 4'hf, "COMMIT after illegal value");
    rw_refused(RegBuffer, values[k], 4'hf, "BUFFER after illegal value");
  end
  // Weights of 0 or 1 in either field
  values.delete();
  for (int unsigned ws = 0; ws <= 3; ws++)
    for (int unsigned wt = 0; wt <= 3; wt++) if (ws < 2 || wt < 2) values.push_back((wt << 8) | ws);
  foreach (values[k]) rw_refused(RegWeight, values[k], 4'hf, "WEIGHT after illegal value");
  rw_field(RegWeight, 32'h202, 32'h303, "WEIGHT");
  foreach (values[k]) rw_refused(RegWeight, values[k], 4'hf, "WEIGHT after illegal value");
  rw_refused(RegLatBound, 32'h0, 4'hf, "LAT_BOUND after zero");
  rw_refused(RegLatBound, 32'hffff_0000, 4'hf, "LAT_BOUND after zero field");

  // Partial strobes
  values = '{4'h0, 4'h1, 4'h3, 4'h7, 4'he, 4'h8};
  foreach (values[k]) begin
    rw_refused(RegDistance, 32'd5, 4'(values[k]), "DISTANCE after partial strobe");
    rw_refused(RegIrqEn, 32'h7f, 4'(values[k]), "IRQ_EN after partial strobe");
  end

  // Read-only registers
  read_only = '{RegId, RegStatus, RegLatMax, RegLatLast, RegLateCount};
  if (CfgDefault.stats) foreach (counters[k]) read_only.push_back(counters[k]);
  foreach (read_only[k]) rw_refused(read_only[k], 32'hffff_ffff, 4'hf, "read-only register");

  // Unmapped addresses, and bits 1:0 ignored
  unmapped = '{12'h038, 12'h03C, 12'h060, 12'h100, 12'h7FC, 12'hFFC};
  if (!CfgDefault.stats) foreach (counters[k]) unmapped.push_back(counters[k]);
  foreach (unmapped[k]) begin
    u_apb.read_expect_error(unmapped[k]);
    u_apb.write_expect_error(unmapped[k], 32'h1);
  end
  u_apb.write(RegDistance, 32'd9);
  u_apb.read_expect(RegDistance | 12'h3, 32'd9, "DISTANCE at byte address 0x00B");

  // CYCLES counts
  if (CfgDefault.stats) begin
    u_apb.read_cycles(cycles_before);
    wait_cycles(50);
    u_apb.read_cycles(value);
    if (value - cycles_before < 50 || value - cycles_before > 60)
      fail($sformatf("CYCLES went from %0d to %0d over about 54 cycles", cycles_before, value));
  end

  // Malformed fault, RW1C and IRQ
  if (irq) fail("irq high with IRQ_EN clear");
  u_ctrl.send_words(4'b0000, 2);
  wait_cycles(50);
  expect_fault(FaultMalformed, 1'b1, "stray packet outside a session");
  if (irq) fail("irq high with the fault disabled");
  u_apb.write_irq_en(7'h1);
  wait_cycles(2);
  if (!irq) fail("irq low with FAULT.malformed set and enabled");
  u_apb.clear_fault(7'h0);
  expect_fault(FaultMalformed, 1'b1, "FAULT after writing 0");
  u_apb.write(RegFault, 32'hffff_ff80);
  expect_fault(FaultMalformed, 1'b1, "FAULT after writing 1 to unlisted bits");
  u_apb.clear_fault(7'h1);
  expect_fault(FaultMalformed, 1'b0, "FAULT after W1C");
  wait_cycles(2);
  if (irq) fail("irq high after the fault was cleared");

  // Refused session
  u_apb.write_irq_en(7'h2);
  s = new_session(5, 1'b0, 4, 17, 18);
  run_session(s);
  wait_cycles(100);
  expect_fault(FaultRefused, 1'b1, "session with C + B = 35");
  if (!irq) fail("irq low with FAULT.refused set and enabled");
  u_apb.clear_fault(7'h2);
  u_apb.write_irq_en(7'h0);

  // Session open and counters over a short session
  u_apb.write_ctrl(1'b1, 1'b1);
  u_apb.read_expect(RegCtrl, 32'h1, "CTRL after CLEAR");
  stalls_at_clear = u_ctrl.stall_cycles;
  records_at_clear = u_sink.received;
  work_at_clear = u_scoreboard.work_log.size();
  worst_latency = 0;
  set_traffic(20_000);
  s = new_session(5, 1'b1, 12, 4, 4);
  u_apb.set_session(s.d, s.basis, s.commit, s.buffer);
  pending[0].push_back(s);
  pending[1].push_back(s);
  u_ctrl.open_session(s.d, s.basis, s.id);
  for (int unsigned r = 0; r < s.rounds; r++) begin
    u_ctrl.send_round(r == s.rounds - 1);
    if (r == 0) begin
      u_apb.read_status(value);
      if (!value[0]) fail($sformatf("STATUS = 0x%x inside a session", value));
    end
  end
  u_ctrl.send_readout();
  drain();
  // The clear sweep after the last record is engine work, so STATUS and BUSY
  // settle only once its 64 cycles are over
  wait_cycles(64);
  u_apb.read_status(value);
  if (value != 0) fail($sformatf("STATUS = 0x%x after the session drained", value));
  u_apb.read_lat_last(value);
  if (value != last_latency)
    fail($sformatf("LAT_LAST %0d, latency of the last record at the ports %0d", value, last_latency));
  u_apb.read_lat_max(value);
  if (value != worst_latency)
    fail($sformatf("LAT_MAX %0d, worst latency at the ports %0d", value, worst_latency));
  if (CfgDefault.stats) begin
    u_apb.read_windows(value);
    if (value != u_sink.received - records_at_clear)
      fail($sformatf("WINDOWS %0d, records %0d", value, u_sink.received - records_at_clear));
    u_apb.read_lost(value);
    if (value != 0) fail($sformatf("LOST %0d", value));
    weight_sum = 0;
    parity_sum = 0;
    for (int k = work_at_clear; k < u_scoreboard.work_log.size(); k++) begin
      weight_sum += u_scoreboard.work_log[k].defects;
      parity_sum += u_scoreboard.work_log[k].pairs;
    end
    u_apb.read_defects(value);
    if (value != weight_sum) fail($sformatf("DEFECTS %0d, model %0d", value, weight_sum));
    u_apb.read_pairs(value);
    if (value != parity_sum) fail($sformatf("PAIRS %0d, model %0d", value, parity_sum));
    u_apb.read_stalls(value);
    if (value != u_ctrl.stall_cycles - stalls_at_clear)
      fail($sformatf("STALLS %0d, stream %0d", value, u_ctrl.stall_cycles - stalls_at_clear));
    u_apb.read_busy(value);
    u_apb.read_cycles(cycles_before);
    if (value == 0 || value > cycles_before)
      fail($sformatf("BUSY %0d of CYCLES %0d", value, cycles_before));
  end

  // CLEAR acts on the latency registers in every build
  u_apb.write_ctrl(1'b1, 1'b1);
  if (CfgDefault.stats) begin
    foreach (counters[k]) u_apb.read_expect(counters[k], 32'd0, "counter after CLEAR");
  end
  u_apb.read_expect(RegLatMax, 32'd0, "LAT_MAX after CLEAR");
  u_apb.read_expect(RegLatLast, 32'd0, "LAT_LAST after CLEAR");

  // Late records with a bound of one cycle
  lat_bound = 1;
  sb_lat_bound = 1;
  u_apb.write_lat_bound(1);
  u_apb.write_irq_en(7'h40);
  late_bits = 0;
  late_seen = 0;
  s = new_session(3, 1'b0, 4, 2, 2);
  run_session(s);
  drain();
  if (late_bits == 0) fail("no record was late with a bound of one cycle");
  expect_fault(FaultLate, 1'b1, "late records");
  if (!irq) fail("irq low with FAULT.late set and enabled");
  u_apb.read_late_count(value);
  if (value != late_seen)
    fail($sformatf("LATE_COUNT %0d, records over the bound at the ports %0d", value, late_seen));
  u_apb.read_lat_last(value);
  if (value != last_latency)
    fail($sformatf("LAT_LAST %0d, latency of the last record at the ports %0d", value, last_latency));
  u_apb.clear_fault(7'h7f);
  u_apb.write_irq_en(7'h0);
  min_windows = 6;
endtask

// Random windows across distances, noise, bases and settings. Ring-guard and
// queue losses fail a session inside the operating envelope and are counted
// outside it.
task automatic test_random(int unsigned distances[$], int unsigned target, int unsigned stall_ppm,
                           bit erasures = 1'b1, bit long_windows = 1'b0,
                           bit envelope_only = 1'b0);
  int unsigned planned = 0;
  int unsigned p_list[$] = '{1_000, 5_000, 10_000, 20_000};
  allowed_lost = (1 << LostClusters) | (1 << LostFrontier);
  allowed_lost |= (1 << LostRingGuard) | (1 << LostQueue);
  u_sink.stall_ppm = stall_ppm;
  u_ctrl.period = 600;
  while (planned < target) begin
    tb_session s;
    int unsigned d = distances[u_ctrl.rng.below(distances.size())];
    int unsigned commit;
    int unsigned buffer;
    int unsigned rounds;
    int unsigned p;
    int unsigned space;
    int unsigned time_weight;
    if (envelope_only) begin
      commit = u_ctrl.rng.range(d, WindowSumMax - d);
      buffer = u_ctrl.rng.range(d, commit < WindowSumMax - commit ? commit : WindowSumMax - commit);
      p = p_list[u_ctrl.rng.below(3)];
    end else begin
      // Short commits at large distances ask more of the engine than the
      // 600-cycle round allows, so they start at 4 there
      commit = long_windows ? u_ctrl.rng.range(4, 20) : u_ctrl.rng.range(d >= 9 ? 4 : 1, 8);
      buffer = long_windows ? u_ctrl.rng.range(1, 34 - commit) : u_ctrl.rng.range(1, 8);
    end
    rounds = u_ctrl.rng.range(1, 3 * (commit + buffer) + 4);
    if (!envelope_only) p = p_list[u_ctrl.rng.below(d>=17?2 : d>=9?3 : 4)];
    s = new_session(d, u_ctrl.rng.below(2), rounds, commit, buffer);
    s.edge_list = u_ctrl.rng.below(10) != 0;
    u_ctrl.noise.p_data_ppm = p;
    u_ctrl.noise.p_meas_ppm = p;
    u_ctrl.noise.p_erase_ppm = (erasures && CfgDefault.erasure && u_ctrl.rng.below(3) == 0) ?
        1_000 : 0;
    u_ctrl.noise.shrink_codes = u_ctrl.rng.below(4) == 0;
    u_ctrl.gap_ppm = u_ctrl.rng.below(4) == 0 ? 200_000 : 0;
    space = u_ctrl.rng.range(2, envelope_only ? 2 : 3);
    time_weight = u_ctrl.rng.range(2, envelope_only ? 2 : 3);
    // A session inside the envelope starts on an empty queue
    if (backlog && inside_envelope(traffic_now(s, space, time_weight))) drain();
    mark_envelope(s, space, time_weight);
    if (envelope_only && !s.envelope) fail($sformatf("session %0d drawn outside the envelope", s.id));
    run_session(s, 1'b1, space, time_weight);
    planned += s.windows();
  end
  drain();
  $display("random: %0d windows planned, %0d lost to the ring guard or queue outside the envelope",
           planned, outside_lost);
  min_windows = target * 9 / 10;
endtask

// A measurement error on both sides of the seam, and a time chain across it
task automatic test_seam();
  tb_session s;
  set_traffic(0);
  for (int b = 0; b < 2; b++) begin
    s = new_session(5, b[0], 20, 4, 4);
    s.strict = 1'b1;
    s.check_other = 1'b1;
    u_apb.set_session(s.d, s.basis, s.commit, s.buffer);
    pending[0].push_back(s);
    pending[1].push_back(s);
    u_ctrl.open_session(s.d, s.basis, s.id);
    for (int unsigned r = 0; r < s.rounds; r++) begin
      // Session basis: commit ends after layer 3; other basis: after layer 2
      if (r == 3) u_ctrl.noise.inject_meas[s.basis][RowStride*2+1] = 1'b1;
      if (r == 2) u_ctrl.noise.inject_meas[!s.basis][RowStride*3+0] = 1'b1;
      if (r == 7) u_ctrl.noise.inject[s.basis][phys_bit(s.basis, 2, 2)] = 1'b1;
      if (r == 8) u_ctrl.noise.inject_meas[s.basis][RowStride*1+1] = 1'b1;
      u_ctrl.send_round(r == s.rounds - 1);
    end
    u_ctrl.send_readout();
  end
  drain();
  min_windows = 10;
endtask

// A readout flip next to the left boundary gives one defect in the closed
// final layer, which can only reach the boundary in that layer
task automatic test_final_boundary();
  tb_session s;
  set_traffic(0);
  for (int b = 0; b < 2; b++) begin
    for (int unsigned row = 0; row < 5; row += 2) begin
      s = new_session(5, b[0], 6, 3, 3);
      s.strict = 1'b1;
      u_apb.set_session(s.d, s.basis, s.commit, s.buffer);
      pending[0].push_back(s);
      pending[1].push_back(s);
      u_ctrl.open_session(s.d, s.basis, s.id);
      for (int unsigned r = 0; r < s.rounds; r++) u_ctrl.send_round(r == s.rounds - 1);
      u_ctrl.noise.inject[s.basis][phys_bit(s.basis, row, 0)] = 1'b1;
      u_ctrl.send_readout();
    end
  end
  drain();
  min_windows = 6;
endtask

task automatic test_one_round();
  tb_session   s;
  int unsigned distances[$] = '{3, 9, 17};
  set_traffic(20_000);
  for (int b = 0; b < 2; b++) begin
    foreach (distances[k]) begin
      s = new_session(distances[k], b[0], 1, 4, 4);
      run_session(s);
    end
  end
  drain();
  min_windows = 12;
endtask

// First windows at several commit lengths
task automatic test_first_windows();
  tb_session   s;
  int unsigned commits[$] = '{1, 2, 3, 4, 5, 8, 16, 17, 32};
  set_traffic(5_000);
  foreach (commits[k]) begin
    int unsigned commit = commits[k];
    int unsigned buffer = commit == 32 ? 2 : 3;
    s = new_session(5, k % 2, 2 * commit + buffer + 3, commit, buffer);
    run_session(s);
  end
  drain();
  min_windows = 30;
endtask

// Session ends exactly on a window boundary: session-basis final of C+B+1 layers
task automatic test_end_on_boundary();
  tb_session   s;
  int unsigned commits[$] = '{1, 3, 5, 17};
  int unsigned buffers[$] = '{1, 4, 5, 17};
  set_traffic(10_000);
  foreach (commits[k]) begin
    int unsigned commit = commits[k];
    int unsigned buffer = buffers[k];
    for (int b = 0; b < 2; b++) begin
      s = new_session(5, b[0], 2 * commit + buffer, commit, buffer);
      run_session(s);
      if (s.plan[b][$].layers != commit + buffer + 1)
        fail($sformatf("schedule gives a final window of %0d layers", s.plan[b][$].layers));
    end
  end
  drain();
  min_windows = 20;
endtask

// Reset while a record is at the sink, then both ports in the first cycle
task automatic test_reset();
  tb_session  s;
  apb_request first;
  set_traffic(5_000, 900_000);
  s = new_session(9, 1'b0, 40, 2, 2);
  fork
    run_session(s);
  join_none
  while (u_sink.beats.size() == 0) @(posedge clk);
  wait_cycles(1);
  u_apb.write_distance(3);

  @(negedge clk);
  rst_n = 1'b0;
  u_ctrl.abort();
  pending[0].delete();
  pending[1].delete();
  expected_seq = 0;
  wait_cycles(3);
  u_ctrl.aborting = 1'b0;
  u_sink.stall_ppm = 100_000;

  // rst_n rises with an APB access and a session start already waiting.
  // The session takes the reset values of the registers.
  s = new_session(17, 1'b0, 6, 17, 17);
  pending[0].push_back(s);
  pending[1].push_back(s);
  u_ctrl.next_start = 0;
  first = u_apb.request(1'b0, RegDistance, 0, 0, ExpectValue, 32'd17,
                        "DISTANCE in the first cycle after reset");
  @(negedge clk);
  rst_n = 1'b1;
  u_apb.post(first);
  fork
    u_ctrl.run_session(s.d, s.basis, s.id, s.rounds);
  join_none
  while (!first.done) @(posedge clk);
  if (first.waits == 0) fail("APB access in the first cycle after reset did not wait");
  check_reset_registers();
  wait_ready();
  wait_cycles(1);
  $display("APB waited %0d cycles, s_axis_tready first high %0d cycles after rst_n rose",
           first.waits, u_checks.first_ready);
  drain();
  if (u_sink.truncated != 1)
    fail($sformatf("%0d truncated records at the sink, expected 1", u_sink.truncated));
  s = new_session(5, 1'b0, 10, 3, 3);
  run_session(s);
  drain();
  min_windows = 3;
endtask

task automatic check_reset_registers();
  u_apb.read_expect(RegCommit, 32'd17, "COMMIT after reset");
  u_apb.read_expect(RegBuffer, 32'd17, "BUFFER after reset");
  u_apb.read_expect(RegFault, 32'd0, "FAULT after reset");
endtask

// New distance while windows of the old session wait
task automatic test_distance_change();
  tb_session first;
  tb_session second;
  set_traffic(10_000, 300_000, 120);
  allowed_lost = (1 << LostRingGuard) | (1 << LostQueue);
  first = new_session(5, 1'b0, 40, 2, 3);
  second = new_session(9, 1'b1, 30, 3, 2);
  u_apb.set_session(first.d, first.basis, first.commit, first.buffer);
  pending[0].push_back(first);
  pending[1].push_back(first);
  u_ctrl.open_session(first.d, first.basis, first.id);
  for (int unsigned r = 0; r < first.rounds; r++) begin
    u_ctrl.send_round(r == first.rounds - 1);
    if (r == 5) u_apb.set_session(second.d, second.basis, second.commit, second.buffer);
  end
  u_ctrl.send_readout();
  pending[0].push_back(second);
  pending[1].push_back(second);
  u_ctrl.run_session(second.d, second.basis, second.id, second.rounds);
  u_apb.set_session(3, 1'b0, 2, 2);
  begin
    tb_session third = new_session(3, 1'b0, 12, 2, 2);
    pending[0].push_back(third);
    pending[1].push_back(third);
    u_ctrl.run_session(third.d, third.basis, third.id, third.rounds);
  end
  drain();
  min_windows = 40;
endtask

// Malformed packets, then 200 good rounds that must not stall
task automatic test_malformed();
  tb_session s;
  longint stalls_before;
  logic [31:0] fault;
  set_traffic(5_000);
  allowed_lost = 0;

  // Short and long rounds inside a session taint it
  for (int k = 0; k < 2; k++) begin
    s = new_session(5, k[0], 12, 3, 3);
    s.tainted = 1'b1;
    s.tainted_round[5] = 1'b1;
    u_apb.set_session(s.d, s.basis, s.commit, s.buffer);
    pending[0].push_back(s);
    pending[1].push_back(s);
    u_ctrl.open_session(s.d, s.basis, s.id);
    for (int unsigned r = 0; r < s.rounds; r++)
    u_ctrl.send_round(r == s.rounds - 1,
                      r == 5 ? (k == 0 ? u_ctrl.MalShort : u_ctrl.MalLong) : u_ctrl.MalNone);
    u_ctrl.send_readout();
  end

  // Out of sequence inside a session: a second session start is dropped whole
  s = new_session(5, 1'b0, 12, 3, 3);
  s.tainted = 1'b1;
  u_apb.set_session(s.d, s.basis, s.commit, s.buffer);
  pending[0].push_back(s);
  pending[1].push_back(s);
  u_ctrl.open_session(s.d, s.basis, s.id);
  for (int unsigned r = 0; r < s.rounds; r++) begin
    u_ctrl.send_round(r == s.rounds - 1);
    if (r == 6) u_ctrl.send_words(4'b0010, 2 * event_words(s.d));
    if (r == 8) u_ctrl.send_words(4'b0001, data_words(s.d));
  end
  u_ctrl.send_readout();

  // Readout with the erasure bit, then the proper readout
  s = new_session(5, 1'b1, 8, 3, 3);
  s.tainted = 1'b1;
  u_apb.set_session(s.d, s.basis, s.commit, s.buffer);
  pending[0].push_back(s);
  pending[1].push_back(s);
  u_ctrl.open_session(s.d, s.basis, s.id);
  for (int unsigned r = 0; r < s.rounds; r++) u_ctrl.send_round(r == s.rounds - 1);
  u_ctrl.send_readout(u_ctrl.MalErasureReadout);
  u_ctrl.send_readout();

  // Outside any session
  u_ctrl.send_words(4'b0000, 2);
  u_ctrl.send_words(4'b0100, 2);
  u_ctrl.send_words(4'b0001, 3);
  drain();
  expect_fault(FaultMalformed, 1'b1, "malformed packets");
  u_apb.clear_fault(7'h7f);

  // 200 good rounds
  stalls_before = u_ctrl.stall_cycles;
  s = new_session(9, 1'b0, 200, 8, 8);
  run_session(s);
  drain();
  if (u_ctrl.stall_cycles != stalls_before)
    fail($sformatf("%0d stall cycles on the good rounds", u_ctrl.stall_cycles - stalls_before));
  u_apb.read_fault(fault);
  if (fault != 0) fail($sformatf("FAULT 0x%02x after the good rounds", fault));
  min_windows = 50;
endtask

// A session start of the wrong length still opens its session, tainted
task automatic test_malformed_start();
  tb_session s;
  set_traffic(5_000);
  for (int k = 0; k < 2; k++) begin
    s = new_session(5, k[0], 10, 3, 3);
    s.tainted = 1'b1;
    s.tainted_round[0] = 1'b1;
    u_apb.set_session(s.d, s.basis, s.commit, s.buffer);
    pending[0].push_back(s);
    pending[1].push_back(s);
    u_ctrl.open_session(s.d, s.basis, s.id);
    for (int unsigned r = 0; r < s.rounds; r++)
      u_ctrl.send_round(r == s.rounds - 1,
                        r != 0 ? u_ctrl.MalNone : k == 0 ? u_ctrl.MalShort : u_ctrl.MalLong);
    u_ctrl.send_readout();
  end
  drain();
  expect_fault(FaultMalformed, 1'b1, "session start of the wrong length");
  u_apb.clear_fault(7'h7f);
  s = new_session(5, 1'b0, 10, 3, 3);
  run_session(s);
  drain();
  expect_fault(FaultMalformed, 1'b0, "good session after a malformed start");
  min_windows = 10;
endtask

// C + B over 34 is refused, and the next session runs
task automatic test_refused();
  tb_session   s;
  int unsigned commits[$] = '{17, 32, 3};
  int unsigned buffers[$] = '{18, 3, 32};
  set_traffic(5_000);
  foreach (commits[k]) begin
    s = new_session(5, k[0], 10, commits[k], buffers[k]);
    run_session(s);
    wait_cycles(200);
    expect_fault(FaultRefused, 1'b1, "refused session");
    u_apb.clear_fault(7'h2);
  end
  s = new_session(5, 1'b0, 10, 17, 17);
  run_session(s);
  drain();
  expect_fault(FaultRefused, 1'b0, "legal session after refused ones");
  min_windows = 2;
endtask

// Model work of one window of a session. The model numbers its sessions from
// 1 in the order their start packets arrive, the testbench from 0 in the
// order it makes them, so this holds for tests that send every session they
// make.
function automatic bit model_work(tb_session s, bit basis, int index,
                                  output bsq_model_pkg::work_t work);
  work = '{default: 0};
  foreach (u_scoreboard.work_log[k]) begin
    bsq_model_pkg::work_t w = u_scoreboard.work_log[k];
    if (w.session == s.id + 1 && w.basis == int'(basis) && w.index == index) begin
      work = w;
      return 1'b1;
    end
  end
  fail($sformatf("session %0d: no model work for window %0d of basis %0d", s.id, index, basis));
  return 1'b0;
endfunction

// Chains of four defects on stabilizers of the even rows. Measurement errors
// in rounds 1 and 3 leave events in layers 1 to 4, and the two inner
// vertices have two defect neighbours each, so no pair forms and every
// vertex takes a label. The four clusters of a chain unite into an even
// cluster in the first growth step, with three fusion entries. The extra
// defect is a data error on a boundary qubit in round 10.
task automatic chain_burst(bit basis, int unsigned chains, bit extra, output tb_session s);
  stab_graph   g = new(17, basis);
  int unsigned placed = 0;
  int          boundary_qubit = -1;
  foreach (g.boundary_qubit[n]) if (boundary_qubit < 0) boundary_qubit = g.boundary_qubit[n];
  s = new_session(17, basis, 60, 17, 17);
  open_tracked(s);
  for (int unsigned r = 0; r < s.rounds; r++) begin
    if (r == 1 || r == 3) begin
      placed = 0;
      for (int unsigned y = 0; y <= 16 && placed < chains; y += 2)
      for (int unsigned x = 0; x < 8 && placed < chains; x++) begin
        u_ctrl.noise.inject_meas[basis][RowStride*y+x] = 1'b1;
        placed++;
      end
    end
    if (r == 10 && extra) inject_qubit(basis, boundary_qubit);
    u_ctrl.send_round(r == s.rounds - 1);
  end
  u_ctrl.send_readout();
  if (placed != chains) fail($sformatf("placed %0d chains of %0d", placed, chains));
endtask

// 62 chains give exactly the 248 labels of the cluster table, with 248
// frontier entries and 186 fusion entries, and one more defect loses the
// window at load
task automatic test_cluster_full();
  tb_session             s[2];
  bsq_model_pkg::work_t  work;
  int unsigned           chains = CfgDefault.cluster_cap / 4;
  set_traffic(0, 0, 2_000);
  allowed_lost = 1 << LostClusters;
  chain_burst(1'b0, chains, 1'b0, s[0]);
  drain();
  if (lost_seen[LostClusters] != 0) fail("window lost at exactly the cluster capacity");
  expect_fault(FaultClusters, 1'b0, "clusters at capacity");
  if (model_work(s[0], 1'b0, 0, work)) begin
    $display("cluster_full: the model gives %0d labels, %0d pairs, frontier %0d, fusion %0d, %0d step(s)",
             work.labels, work.pairs, work.peak_frontier, work.peak_fusion, work.growth_steps);
    if (work.labels != int'(CfgDefault.cluster_cap) || work.pairs != 0 ||
        work.peak_frontier >= int'(CfgDefault.frontier_depth) ||
        work.peak_fusion >= int'(CfgDefault.fusion_depth) || work.growth_steps != 1)
      fail("burst at capacity: not what the model should give");
  end
  chain_burst(1'b1, chains, 1'b1, s[1]);
  drain();
  if (lost_seen[LostClusters] != 1)
    fail($sformatf("%0d windows lost for clusters at capacity + 1, expected 1",
                   lost_seen[LostClusters]));
  expect_fault(FaultClusters, 1'b1, "clusters at capacity + 1");
  if (model_work(s[1], 1'b1, 0, work))
    if (work.labels != int'(CfgDefault.cluster_cap) || work.defects != 4 * int'(chains) + 1 ||
        work.growth_steps != 0)
      fail($sformatf("burst at capacity + 1: the model gives %0d labels of %0d defects, %0d steps",
                     work.labels, work.defects, work.growth_steps));
  min_windows = 8;
endtask

// Isolated time pairs. A measurement error on a stabilizer of the even rows
// in round 0, 3, 6 or 9 leaves events in that layer and the next, and no
// defect next to either, so window 0 holds up to 288 pairs and no label.
task automatic pair_burst(bit basis, int unsigned pairs, output tb_session s);
  int unsigned placed = 0;
  s = new_session(17, basis, 60, 17, 17);
  open_tracked(s);
  for (int unsigned r = 0; r < s.rounds; r++) begin
    if (r % 3 == 0 && r < 12) begin
      for (int unsigned y = 0; y <= 16 && placed < pairs; y += 2)
      for (int unsigned x = 0; x < 8 && placed < pairs; x++) begin
        u_ctrl.noise.inject_meas[basis][RowStride*y+x] = 1'b1;
        placed++;
      end
    end
    u_ctrl.send_round(r == s.rounds - 1);
  end
  u_ctrl.send_readout();
  if (placed != pairs) fail($sformatf("placed %0d pairs of %0d", placed, pairs));
endtask

task automatic test_pair_full();
  tb_session            s[2];
  bsq_model_pkg::work_t work;
  int unsigned          cap = CfgDefault.pair_cap;
  set_traffic(0, 0, 2_000);
  allowed_lost = 1 << LostFrontier;
  pair_burst(1'b0, cap, s[0]);
  drain();
  if (lost_seen[LostFrontier] != 0) fail("window lost at exactly the pair capacity");
  expect_fault(FaultFrontier, 1'b0, "pairs at capacity");
  if (model_work(s[0], 1'b0, 0, work)) begin
    $display("pair_full: the model gives %0d pairs, %0d labels, %0d emitted from the pair list",
             work.pairs, work.labels, work.pair_fast);
    if (work.pairs != int'(cap) || work.labels != 0 || work.pair_fast != int'(cap))
      fail("pairs at capacity: not what the model should give");
  end
  pair_burst(1'b1, cap + 1, s[1]);
  drain();
  if (lost_seen[LostFrontier] != 1)
    fail($sformatf("%0d windows lost for pairs at capacity + 1, expected 1",
                   lost_seen[LostFrontier]));
  expect_fault(FaultFrontier, 1'b1, "pairs at capacity + 1");
  if (model_work(s[1], 1'b1, 0, work))
    if (work.pairs != int'(cap) + 1 || work.labels != 0 || work.growth_steps != 0)
      fail($sformatf("pairs at capacity + 1: the model gives %0d pairs, %0d labels, %0d steps",
                     work.pairs, work.labels, work.growth_steps));
  min_windows = 8;
endtask

// Isolated single defects in a burst. Measurement errors on every stabilizer
// of the even rows in rounds 4k and 4k + 1 leave events in layers 4k and
// 4k + 2 only, none of them next to another, so each takes a label of its own
// with or without the predecoder. Two blocks give 288 labels at d = 17.
task automatic label_burst(bit basis, int unsigned first_round, int unsigned round);
  if (round < first_round || round >= first_round + 8 || (round - first_round) % 4 > 1) return;
  for (int unsigned y = 0; y <= 16; y += 2)
  for (int unsigned x = 0; x < 8; x++) u_ctrl.noise.inject_meas[basis][RowStride*y+x] = 1'b1;
endtask

// The window after a lost one has an open bottom and no carry
task automatic test_lost_open_bottom();
  tb_session s;
  set_traffic(0, 0, 2_000);
  allowed_lost = 1 << LostClusters;
  s = new_session(17, 1'b0, 60, 17, 17);
  u_apb.set_session(s.d, s.basis, s.commit, s.buffer);
  pending[0].push_back(s);
  pending[1].push_back(s);
  u_ctrl.open_session(s.d, s.basis, s.id);
  for (int unsigned r = 0; r < s.rounds; r++) begin
    label_burst(1'b0, 0, r);
    // A cluster across the seam of the lost window
    if (r == 16) u_ctrl.noise.inject_meas[0][RowStride*5+3] = 1'b1;
    u_ctrl.send_round(r == s.rounds - 1);
  end
  u_ctrl.send_readout();
  drain();
  if (lost_seen[LostClusters] == 0) fail("the burst did not lose window 0");
  if (obs_invalid != 1) fail("observable not invalidated after a lost session-basis window");
  min_windows = 4;
endtask

// Erasure flags on a whole row
task automatic test_erasure_row();
  tb_session s;
  set_traffic(2_000);
  for (int b = 0; b < 2; b++) begin
    s = new_session(9, b[0], 16, 4, 4);
    u_apb.set_session(s.d, s.basis, s.commit, s.buffer);
    pending[0].push_back(s);
    pending[1].push_back(s);
    u_ctrl.open_session(s.d, s.basis, s.id);
    for (int unsigned r = 0; r < s.rounds; r++) begin
      if (r == 5 || r == 10)
        for (int unsigned c = 0; c < s.d; c++)
        u_ctrl.noise.inject_erase[DataStride*(r==5?4 : 0)+c] = 1'b1;
      if (r == 7)
        for (int unsigned q = 0; q < s.d; q++) u_ctrl.noise.inject_erase[DataStride*q+3] = 1'b1;
      u_ctrl.send_round(r == s.rounds - 1);
    end
    u_ctrl.send_readout();
  end
  drain();
  min_windows = 10;
endtask

// d = 9, errors on row edges 0-1, 2-3, 3-4 and 4-5 of one round
task automatic test_predecode_row();
  tb_session   s;
  int unsigned columns[$] = '{1, 3, 4, 5};
  set_traffic(0);
  for (int b = 0; b < 2; b++) begin
    for (int unsigned row = 0; row < 9; row += 4) begin
      s = new_session(9, b[0], 12, 4, 4);
      s.strict = 1'b1;
      s.check_other = 1'b1;
      u_apb.set_session(s.d, s.basis, s.commit, s.buffer);
      pending[0].push_back(s);
      pending[1].push_back(s);
      u_ctrl.open_session(s.d, s.basis, s.id);
      for (int unsigned r = 0; r < s.rounds; r++) begin
        if (r == 5)
          foreach (columns[k]) begin
            u_ctrl.noise.inject[0][phys_bit(1'b0, row, columns[k])] = 1'b1;
            u_ctrl.noise.inject[1][phys_bit(1'b1, row, columns[k])] = 1'b1;
          end
        u_ctrl.send_round(r == s.rounds - 1);
      end
      u_ctrl.send_readout();
    end
  end
  drain();
  min_windows = 12;
endtask

// Random errors of weight at most (d-1)/2 inside one window span
task automatic test_invariant();
  tb_session   s;
  int unsigned distances[$] = '{3, 5, 9, 17};
  set_traffic(0);
  repeat (40) begin
    int unsigned d = distances[u_ctrl.rng.below(4)];
    int unsigned weight = u_ctrl.rng.range(1, (d - 1) / 2);
    int unsigned commit = u_ctrl.rng.range(2, 8);
    int unsigned buffer = u_ctrl.rng.range(d, 17);
    int unsigned span_start = d + 2;
    int unsigned rounds = span_start + commit + buffer + d + 2;
    bit basis = u_ctrl.rng.below(2);
    bit [1:0] which[int];
    int unsigned at_round[$];
    int unsigned at_row[$];
    int unsigned at_col[$];
    bit [1:0] kinds[$];
    s = new_session(d, basis, rounds, commit, buffer);
    s.strict = 1'b1;
    s.check_other = 1'b1;
    s.edge_list = 1'b1;
    repeat (weight) begin
      at_round.push_back(span_start + u_ctrl.rng.below(commit + buffer));
      at_row.push_back(u_ctrl.rng.below(d + 1));
      at_col.push_back(u_ctrl.rng.below(d));
      kinds.push_back(2'(u_ctrl.rng.below(3)));
    end
    u_apb.set_session(s.d, s.basis, s.commit, s.buffer);
    pending[0].push_back(s);
    pending[1].push_back(s);
    u_ctrl.open_session(s.d, s.basis, s.id);
    for (int unsigned r = 0; r < s.rounds; r++) begin
      foreach (at_round[k]) begin
        if (at_round[k] != r) continue;
        // Kind 0 and 1: data error of either error type; 2: measurement error
        case (kinds[k])
          0, 1:
          u_ctrl.noise.inject[kinds[k][0]][phys_bit(kinds[k][0], at_row[k]%d, at_col[k])] ^= 1'b1;
          default:
          u_ctrl.noise.inject_meas[at_col[k]%2][RowStride*at_row[k]+(at_col[k]%((d-1)/2))] ^= 1'b1;
        endcase
      end
      u_ctrl.send_round(r == s.rounds - 1);
    end
    u_ctrl.send_readout();
  end
  drain();
  min_windows = 100;
endtask

// Latency at d = 17, p = 0.5 %, 10 % backpressure. Session lengths run
// through 85 to 101 rounds, so every residue of the length mod C ends a
// session, and both session-end bounds are checked on each.
task automatic test_latency(int unsigned rounds);
  tb_session   sessions[$];
  int unsigned done = 0;
  int unsigned planned = 0;
  set_traffic(5_000, 100_000);
  while (done < rounds) begin
    int unsigned length = 5 * 17 + sessions.size() % 17;
    tb_session s;
    if (length > rounds - done) length = rounds - done;
    s = new_session(17, sessions.size() % 2, length, 17, 17);
    run_session(s);
    sessions.push_back(s);
    planned += s.windows();
    done += s.rounds;
  end
  drain();
  print_windows();
  print_worst();
  foreach (sessions[i]) check_session_end(sessions[i]);
  $display("latency: worst %0d cycles, %0d windows over %0d", worst_latency, late_seen, lat_bound);
  if (worst_latency > 1200 || late_seen != 0)
    fail($sformatf("latency target missed: worst %0d cycles, %0d late windows", worst_latency,
                   late_seen));
  min_windows = planned;
endtask

// BUSY beside the model's work and the phase probe. BUSY leaves out the
// cycles in which an early-loaded window waits for its last round, so it
// must cover at least every probe cycle of labels, growth and peel.
task automatic print_busy(logic [31:0] busy, logic [31:0] cycles, longint from);
  longint phase_cycles[PhaseSlots];
  longint work_cycles = 0;
  bsq_model_pkg::work_t total = '{default: 0};
  foreach (phase_cycles[k]) phase_cycles[k] = 0;
  foreach (u_scoreboard.work_log[k]) begin
    bsq_model_pkg::work_t w = u_scoreboard.work_log[k];
    total.load_items += w.load_items;
    total.defects += w.defects;
    total.labels += w.labels;
    total.growth_steps += w.growth_steps;
    total.frontier_visits += w.frontier_visits;
    total.fusion_entries += w.fusion_entries;
    total.bfs_vertices += w.bfs_vertices;
    total.reverse_entries += w.reverse_entries;
    total.edges += w.edges;
  end
  $display("busy: BUSY %0d of %0d cycles (%0.1f %%) over %0d windows, %0.1f cycles a window", busy,
           cycles, 100.0 * real'(busy) / real'(cycles), u_scoreboard.work_log.size(),
           real'(busy) / real'(u_scoreboard.work_log.size() == 0 ? 1 : u_scoreboard.work_log.size()));
  $display("busy: model work in total: %0d load items, %0d defects, %0d labels, %0d growth steps, %0d frontier visits, %0d fusion entries, %0d BFS vertices, %0d reverse entries, %0d edges",
           total.load_items, total.defects, total.labels, total.growth_steps,
           total.frontier_visits, total.fusion_entries, total.bfs_vertices,
           total.reverse_entries, total.edges);
  if (!phases_sampled) begin
    $display("busy: engine phases not sampled, the testbench was built without BSQ_ENGINE_PHASE");
    return;
  end
  for (longint c = from; c < phase_log.size(); c++) phase_cycles[phase_log[c]]++;
  for (int k = SlotLabel; k <= SlotReverse; k++) work_cycles += phase_cycles[k];
  $display("busy: probe cycles load %0d, label %0d, grow %0d, fusion %0d, bfs %0d, reverse %0d, tail %0d, idle %0d",
           phase_cycles[SlotLoad], phase_cycles[SlotLabel], phase_cycles[SlotGrow],
           phase_cycles[SlotFusion], phase_cycles[SlotBfs], phase_cycles[SlotReverse],
           phase_cycles[SlotTail], phase_cycles[SlotWait]);
  if (longint'(busy) < work_cycles)
    fail($sformatf("BUSY %0d is below the %0d probe cycles of labels, growth and peel", busy,
                   work_cycles));
  if (busy > cycles) fail($sformatf("BUSY %0d exceeds CYCLES %0d", busy, cycles));
endtask

// BUSY against early loads: d = 17, C = B = 17, p = 1 %, one round every 600
// cycles, so most windows are loaded early. A cycle in which the probe shows
// a load while no window is ready (its last packet taken and its record not
// yet) belongs to an early-loaded window that waits for its last round, which
// BUSY must leave out. BUSY may exceed the other cycles by a few a window for
// the hand-over at the ready and the retire.
task automatic test_busy_early(int unsigned rounds);
  localparam int unsigned SlackPerWindow = 16;
  tb_session   sessions[$];
  int unsigned done = 0;
  int unsigned planned = 0;
  int          change[longint];
  longint      clear_cycle;
  longint      early_wait = 0;
  longint      limit;
  int          ready = 0;
  logic [31:0] busy;
  logic [31:0] cycles;
  if (!CfgDefault.stats) fail("this test needs a build with statistics");
  if (!phases_sampled) fail("this test needs the engine phase probe (BSQ_ENGINE_PHASE)");
  allowed_lost = (1 << LostClusters) | (1 << LostFrontier);
  set_traffic(10_000);
  u_apb.write_ctrl(1'b1, 1'b1);
  clear_cycle = cycle;
  while (done < rounds) begin
    tb_session s = new_session(17, sessions.size() % 2, 100, 17, 17);
    mark_envelope(s);
    run_session(s);
    sessions.push_back(s);
    done += s.rounds;
    planned += s.windows();
  end
  drain();
  u_apb.read_busy(busy);
  u_apb.read_cycles(cycles);

  // Windows ready at the ports, cycle by cycle
  foreach (sessions[i]) begin
    tb_session s = sessions[i];
    for (int b = 0; b < 2; b++) begin
      foreach (s.records[b][k]) begin
        longint key = u_ctrl.layer_key(s.id, 1'b0, s.plan[b][k].ready_layer);
        longint from = u_ctrl.packet_done[key];
        longint to = s.records[b][k].done_cycle;
        change[from] = change.exists(from) ? change[from] + 1 : 1;
        change[to] = change.exists(to) ? change[to] - 1 : -1;
      end
    end
  end
  limit = phase_log.size();
  for (longint c = clear_cycle; c < limit; c++) begin
    if (change.exists(c)) ready += change[c];
    if (ready == 0 && phase_log[c] == SlotLoad) early_wait++;
  end
  print_busy(busy, cycles, clear_cycle);
  $display("busy_early: %0d probe cycles of loads while no window was ready", early_wait);
  if (longint'(busy) > longint'(cycles) - early_wait + longint'(SlackPerWindow * planned))
    fail($sformatf("BUSY %0d counts early-load waits: CYCLES %0d less %0d waiting cycles leaves %0d",
                   busy, cycles, early_wait, longint'(cycles) - early_wait));
  min_windows = planned - lost_seen[LostClusters] - lost_seen[LostFrontier];
endtask

// Throughput at d = 17, p = 1 %
task automatic test_throughput(int unsigned rounds);
  tb_session s;
  int unsigned done = 0;
  logic [31:0] busy;
  logic [31:0] cycles;
  int unsigned planned = 0;
  int unsigned capacity_lost;
  int unsigned lost_total = 0;
  logic [31:0] value;
  longint clear_cycle;
  allowed_lost = (1 << LostClusters) | (1 << LostFrontier);
  set_traffic(10_000);
  u_apb.write_ctrl(1'b1, 1'b1);
  clear_cycle = cycle;
  while (done < rounds) begin
    s = new_session(17, done / 1000 % 2, rounds - done < 1000 ? rounds - done : 1000, 17, 17);
    mark_envelope(s);
    run_session(s);
    done += s.rounds;
    planned += s.windows();
  end
  drain();
  print_windows();
  print_worst();
  capacity_lost = lost_seen[LostClusters] + lost_seen[LostFrontier];
  foreach (lost_seen[k]) lost_total += lost_seen[k];
  $display("throughput: %0d windows planned, %0d decoded, lost to the cluster table %0d, frontier %0d, ring guard %0d, queue %0d",
           planned, windows_checked, lost_seen[LostClusters], lost_seen[LostFrontier],
           lost_seen[LostRingGuard], lost_seen[LostQueue]);
  $display("throughput: %0d records late, worst latency %0d cycles, %0d stall cycles", late_seen,
           worst_latency, u_ctrl.stall_cycles);
  if (u_ctrl.stall_cycles != 0) fail($sformatf("%0d stall cycles on s_axis", u_ctrl.stall_cycles));
  if (lost_seen[LostRingGuard] + lost_seen[LostQueue] != 0)
    fail("windows lost to the ring guard or queue");
  if (envelope_sessions == 0 || outside_sessions != 0)
    fail("the throughput sessions are not all inside the operating envelope");
  if (CfgDefault.stats) begin
    u_apb.read_busy(busy);
    u_apb.read_cycles(cycles);
    $display("throughput: engine busy %0d of %0d cycles (%0.1f %%), %0d cluster, %0d frontier loss",
             busy, cycles, 100.0 * real'(busy) / real'(cycles), lost_seen[LostClusters],
             lost_seen[LostFrontier]);
    print_busy(busy, cycles, clear_cycle);
    u_apb.read_lost(value);
    if (value != lost_total)
      fail($sformatf("LOST %0d, lost records at the ports %0d", value, lost_total));
    u_apb.read_stalls(value);
    if (value != 0) fail($sformatf("STALLS %0d", value));
  end
  min_windows = planned - capacity_lost;
endtask

// Logical failures of d = 9 at most half those of d = 5, each decoded with
// the reset window C = B = d. Sessions of 40 rounds give both bases four or
// more windows at d = 9, so commit seams and carries are part of every run.
task automatic test_accuracy(int unsigned rounds);
  tb_session   s;
  int unsigned distances[$] = '{5, 9};
  int unsigned session_rounds = 40;
  int unsigned failures [2];
  int unsigned sessions [2];
  int unsigned invalid  [2];
  set_traffic(10_000, 0, 600);
  allowed_lost = (1 << LostClusters) | (1 << LostFrontier);
  foreach (distances[k]) begin
    int unsigned d = distances[k];
    int unsigned done = 0;
    int unsigned count = 0;
    int failures_before = logical_failures;
    int invalid_before = obs_invalid;
    int sessions_before = obs_checked;
    int windows_before = windows_checked;
    int lost_before = lost_seen[LostClusters] + lost_seen[LostFrontier];
    while (done < rounds) begin
      s = new_session(d, 1'(count % 2), session_rounds, d, d);
      run_session(s);
      done += s.rounds;
      count++;
    end
    drain();
    failures[k] = logical_failures - failures_before;
    sessions[k] = obs_checked - sessions_before;
    invalid[k]  = obs_invalid - invalid_before;
    $display(
        "accuracy: d = %0d, C = B = %0d, p = 1%%, %0d-round sessions, %0d rounds: %0d logical failures in %0d sessions, %0d invalid, %0d windows decoded, %0d lost",
        d, d, session_rounds, done, failures[k], sessions[k], invalid[k],
        windows_checked - windows_before,
        lost_seen[LostClusters] + lost_seen[LostFrontier] - lost_before);
  end
  if (failures[0] == 0) fail("d = 5 gave no logical failure, so the comparison decides nothing");
  if (2 * (failures[1] + invalid[1]) > failures[0])
    fail($sformatf("d = 9 failures %0d (+%0d invalid) exceed half of d = 5 failures %0d",
                   failures[1], invalid[1], failures[0]));
  min_windows = rounds / 10;
endtask

// Session registers, then the session opened at the controller and tracked
task automatic open_tracked(tb_session s);
  u_apb.set_session(s.d, s.basis, s.commit, s.buffer);
  pending[0].push_back(s);
  pending[1].push_back(s);
  u_ctrl.open_session(s.d, s.basis, s.id);
endtask

// Erasure flags on a whole row, in every round of a window and in one round
task automatic test_erasure_ring_row();
  tb_session s;
  int unsigned planned = 0;
  logic [31:0] fault;
  set_traffic(5_000);
  allowed_lost = 0;

  // d = 9: physical row 4 in every round of the first session-basis window,
  // row 0 once in the second
  for (int b = 0; b < 2; b++) begin
    s = new_session(9, b[0], 40, 9, 9);
    mark_envelope(s);
    open_tracked(s);
    for (int unsigned r = 0; r < s.rounds; r++) begin
      if (r < 18) for (int unsigned c = 0; c < 9; c++) u_ctrl.noise.inject_erase[DataStride*4+c] = 1'b1;
      if (r == 24) for (int unsigned c = 0; c < 9; c++) u_ctrl.noise.inject_erase[c] = 1'b1;
      u_ctrl.send_round(r == s.rounds - 1);
    end
    u_ctrl.send_readout();
    planned += s.windows();
  end

  // d = 17: one whole row and one whole column in single rounds, and the
  // last row in four rounds in a row
  for (int b = 0; b < 2; b++) begin
    s = new_session(17, b[0], 60, 17, 17);
    mark_envelope(s);
    open_tracked(s);
    for (int unsigned r = 0; r < s.rounds; r++) begin
      if (r == 5) for (int unsigned c = 0; c < 17; c++) u_ctrl.noise.inject_erase[DataStride*8+c] = 1'b1;
      if (r == 20) for (int unsigned q = 0; q < 17; q++) u_ctrl.noise.inject_erase[DataStride*q+16] = 1'b1;
      if (r >= 30 && r < 34)
        for (int unsigned c = 0; c < 17; c++) u_ctrl.noise.inject_erase[DataStride*16+c] = 1'b1;
      u_ctrl.send_round(r == s.rounds - 1);
    end
    u_ctrl.send_readout();
    planned += s.windows();
  end
  drain();

  u_apb.read_fault(fault);
  if (fault[5:0] != 0) fail($sformatf("FAULT 0x%02x after whole-row erasures", fault));
  min_windows = planned;
endtask

// d = 17, p = 1 % with every data error flagged
task automatic test_erasure_flag_all(int unsigned rounds);
  tb_session s;
  int unsigned done = 0;
  int unsigned planned = 0;
  logic [31:0] busy;
  logic [31:0] cycles;
  if (!CfgDefault.erasure) fail("this test needs a build with erasure support");
  set_traffic(10_000);
  u_ctrl.noise.flag_errors = 1'b1;
  allowed_lost = (1 << LostClusters) | (1 << LostFrontier);
  u_apb.write_ctrl(1'b1, 1'b1);
  while (done < rounds) begin
    s = new_session(17, done / 100 % 2, 100, 17, 17);
    mark_envelope(s);
    run_session(s);
    done += s.rounds;
    planned += s.windows();
  end
  drain();
  if (lost_seen[LostErasure] != 0)
    fail($sformatf("%0d windows lost to erasure capacity", lost_seen[LostErasure]));
  $display("flagged errors: %0d of %0d windows decoded, %0d lost to the cluster table, %0d to the frontier",
           windows_checked, planned, lost_seen[LostClusters], lost_seen[LostFrontier]);
  if (CfgDefault.stats) begin
    u_apb.read_busy(busy);
    u_apb.read_cycles(cycles);
    $display("flagged errors: engine busy %0d of %0d cycles (%0.1f %%), %0d cluster, %0d frontier loss",
             busy, cycles, 100.0 * real'(busy) / real'(cycles), lost_seen[LostClusters],
             lost_seen[LostFrontier]);
  end
  min_windows = planned * 9 / 10;
endtask

// Erasure ring guard. Rounds come every 24 cycles, far outside the envelope.
// The first non-session window (layers 1 to 26) is loaded early and is ready
// at round 26, so its event slots are free long before round 40 needs them.
// Its erasure slots are needed again from round 43 on, 17 rounds (408 cycles)
// after it is ready, which is shorter than a decode at p = 1 %, so it must be
// abandoned as lost with reason 5. Every round flags a different qubit, so a
// window decoded from overwritten erasure data differs from the model.
task automatic test_ring_guard_erasure();
  tb_session s;
  logic [31:0] fault;
  if (!CfgDefault.erasure) fail("this test needs a build with erasure support");
  set_traffic(10_000, 0, 24);
  allowed_lost = (1 << LostClusters) | (1 << LostFrontier) | (1 << LostRingGuard) | (1 << LostQueue);
  for (int b = 0; b < 2; b++) begin
    s = new_session(17, b[0], 160, 17, 17);
    u_ctrl.period = 24;
    mark_envelope(s);
    open_tracked(s);
    for (int unsigned r = 0; r < s.rounds; r++) begin
      if (r == 70) u_ctrl.period = 600;
      u_ctrl.noise.inject_erase[DataStride*(r%2)+(r%17)] = 1'b1;
      u_ctrl.send_round(r == s.rounds - 1);
    end
    u_ctrl.send_readout();
    drain();
    if (s.outcome[!s.basis].size() == 0 || s.outcome[!s.basis][0] != LostRingGuard)
      fail($sformatf("session %0d: first window of basis %0d not lost to the ring guard", s.id,
                     !s.basis));
    for (int k = 0; k < 2; k++)
      if (s.outcome[k].size() != 0 && s.outcome[k][$] != 0)
        fail($sformatf("session %0d: final window of basis %0d lost after the ring caught up",
                       s.id, k));
    expect_fault(FaultRingGuard, 1'b1, "erasure ring overrun");
    u_apb.clear_fault(7'h7f);
  end
  min_windows = 8;
endtask

// The same errors on one seed, unflagged and then flagged as erasures.
// Rounds come faster than 600 cycles at small d to save simulation time,
// and any timing loss still fails the test.
task automatic test_erasure_gain(int unsigned d, int unsigned rounds);
  tb_session   s;
  int unsigned failures[2];
  int unsigned invalid [2];
  int unsigned sessions[2];
  int unsigned planned = 0;
  if (!CfgDefault.erasure) fail("this test needs a build with erasure support");
  set_traffic(10_000, 0, d <= 5 ? 200 : d <= 9 ? 300 : 600);
  allowed_lost = (1 << LostClusters) | (1 << LostFrontier);
  for (int flagged = 0; flagged < 2; flagged++) begin
    int unsigned done = 0;
    int failures_before = logical_failures;
    int invalid_before = obs_invalid;
    int sessions_before = obs_checked;
    u_ctrl.noise.rng = new(seed ^ 64'h0e7a_5e00);
    u_ctrl.noise.flag_errors = flagged[0];
    while (done < rounds) begin
      s = new_session(d, done / (4 * d) % 2, 4 * d, d, d);
      mark_envelope(s);
      run_session(s);
      done += s.rounds;
      planned += s.windows();
    end
    drain();
    failures[flagged] = logical_failures - failures_before;
    invalid[flagged]  = obs_invalid - invalid_before;
    sessions[flagged] = obs_checked - sessions_before;
  end
  $display("erasure gain: d = %0d, %0d rounds, unflagged %0d logical failures (%0d invalid) in %0d sessions, flagged %0d (%0d invalid) in %0d",
           d, rounds, failures[0], invalid[0], sessions[0], failures[1], invalid[1], sessions[1]);
  if (failures[0] == 0)
    fail("the unflagged errors gave no logical failure, so the comparison decides nothing");
  else if (failures[1] + invalid[1] >= failures[0])
    fail($sformatf("flagged %0d failures (+%0d invalid) are not fewer than unflagged %0d",
                   failures[1], invalid[1], failures[0]));
  min_windows = planned * 9 / 10;
endtask

// Sessions that end on the ready round of a session-basis window. That window
// is being loaded early when the last round arrives, and the non-session final
// window, ready on the same round, must go first.
task automatic test_early_load_end();
  tb_session   s;
  tb_session   sessions[$];
  int unsigned distances[$] = '{5, 17};
  int unsigned planned = 0;
  logic [31:0] stalls_before;
  set_traffic(5_000);
  allowed_lost = 0;
  foreach (distances[i]) begin
    for (int b = 0; b < 2; b++) begin
      for (int unsigned k = 1; k <= 2; k++) begin
        int unsigned d = distances[i];
        s = new_session(d, b[0], (k + 1) * d + d, d, d);
        if (s.plan[b][$].layers != 2 * d + 1)
          fail($sformatf("schedule gives a final window of %0d layers", s.plan[b][$].layers));
        mark_envelope(s);
        run_session(s);
        sessions.push_back(s);
        planned += s.windows();
      end
    end
  end
  drain();
  foreach (sessions[i]) check_session_end(sessions[i]);
  if (late_seen != 0 || worst_latency > longint'(lat_bound))
    fail($sformatf("%0d records over %0d cycles, worst %0d", late_seen, lat_bound, worst_latency));
  if (u_ctrl.stall_cycles != 0) fail($sformatf("%0d stall cycles on s_axis", u_ctrl.stall_cycles));
  min_windows = planned;
endtask

// Reset while the session-basis window waits in early load, each time with an
// APB access and a session start waiting in the first cycle after reset
task automatic reset_in_early_load(tb_session next, int unsigned records, int unsigned delay);
  apb_request first;
  while (u_sink.received < records) @(posedge clk);
  wait_cycles(delay);
  while (!s_axis_tvalid) @(posedge clk);

  @(negedge clk);
  rst_n = 1'b0;
  u_ctrl.abort();
  pending[0].delete();
  pending[1].delete();
  expected_seq = 0;
  backlog = 1'b0;
  wait_cycles(3);
  u_ctrl.aborting = 1'b0;

  pending[0].push_back(next);
  pending[1].push_back(next);
  u_ctrl.next_start = 0;
  first = u_apb.request(1'b0, RegDistance, 0, 0, ExpectValue, 32'd17,
                        "DISTANCE in the first cycle after reset");
  @(negedge clk);
  rst_n = 1'b1;
  u_apb.post(first);
  fork
    u_ctrl.run_session(next.d, next.basis, next.id, next.rounds);
  join_none
  while (!first.done) @(posedge clk);
  if (first.waits == 0) fail("APB access in the first cycle after reset did not wait");
  check_reset_registers();
endtask

task automatic test_early_load_reset();
  tb_session s;
  set_traffic(5_000);
  allowed_lost = 0;

  // Two rounds after the first record, the session-basis window 0 (ready at
  // round 33) is part loaded
  s = new_session(17, 1'b0, 60, 17, 17);
  fork
    run_session(s);
  join_none
  // The sessions after reset take the reset values of the registers
  s = new_session(17, 1'b0, 60, 17, 17);
  reset_in_early_load(s, 1, 1_200);

  // Right after the first record of the new session, as early load starts
  reset_in_early_load(new_session(17, 1'b0, 40, 17, 17), u_sink.received + 1, 0);
  drain();
  if (late_seen != 0) fail($sformatf("%0d records over %0d cycles", late_seen, lat_bound));
  s = new_session(9, 1'b1, 30, 9, 9);
  run_session(s);
  drain();
  min_windows = 4;
endtask

// A new distance written while the old session ends with an early load in
// progress, twice in a row
task automatic test_early_load_distance();
  tb_session sessions[3];
  int unsigned distances[3] = '{17, 5, 9};
  int unsigned planned = 0;
  set_traffic(5_000);
  allowed_lost = 0;
  foreach (distances[i])
    sessions[i] = new_session(distances[i], i % 2, 3 * distances[i], distances[i], distances[i]);
  u_apb.set_session(sessions[0].d, sessions[0].basis, sessions[0].commit, sessions[0].buffer);
  foreach (sessions[i]) begin
    tb_session s = sessions[i];
    mark_envelope(s);
    pending[0].push_back(s);
    pending[1].push_back(s);
    u_ctrl.open_session(s.d, s.basis, s.id);
    for (int unsigned r = 0; r < s.rounds; r++) begin
      u_ctrl.send_round(r == s.rounds - 1);
      if (r == s.rounds - 3 && i < 2)
        u_apb.set_session(sessions[i+1].d, sessions[i+1].basis, sessions[i+1].commit,
                          sessions[i+1].buffer);
    end
    u_ctrl.send_readout();
    planned += s.windows();
  end
  drain();
  if (late_seen != 0) fail($sformatf("%0d records over %0d cycles", late_seen, lat_bound));
  if (u_ctrl.stall_cycles != 0) fail($sformatf("%0d stall cycles on s_axis", u_ctrl.stall_cycles));
  min_windows = planned;
endtask

// Session start: the non-session window 0 is ready first (round h + B - 1 + 1
// against C + B - 1) and must be the first record, within the bound, with
// LAT_LAST showing its latency. The ports cannot show which window the engine
// loaded early, only the latency that a wrong choice costs.
task automatic test_early_load_start();
  tb_session   sessions[$];
  int unsigned planned = 0;
  set_traffic(10_000);
  allowed_lost = (1 << LostClusters) | (1 << LostFrontier);
  for (int k = 0; k < 6; k++) begin
    tb_session s = new_session(17, k % 2, 40, 17, 17);
    mark_envelope(s);
    sessions.push_back(s);
    fork
      begin
        logic [31:0] last;
        while (s.outcome[0].size() + s.outcome[1].size() == 0) @(posedge clk);
        u_apb.read_lat_last(last);
        if (s.outcome[!s.basis].size() != 1 || s.latency[!s.basis].size() != 1)
          fail($sformatf("session %0d: first record is not window 0 of basis %0d", s.id,
                         !s.basis));
        else if (longint'(last) != s.latency[!s.basis][0])
          fail($sformatf("session %0d: LAT_LAST %0d, first record latency at the ports %0d",
                         s.id, last, s.latency[!s.basis][0]));
        else
          $display("session %0d: first record basis %0d window 0, latency %0d cycles", s.id,
                   !s.basis, last);
      end
    join_none
    run_session(s);
    planned += s.windows();
  end
  drain();
  foreach (sessions[i])
    if (sessions[i].record_seq[!sessions[i].basis][0] > sessions[i].record_seq[sessions[i].basis][0])
      fail($sformatf("session %0d: session-basis window 0 left first", sessions[i].id));
  if (late_seen != 0) fail($sformatf("%0d records over %0d cycles", late_seen, lat_bound));
  min_windows = planned * 9 / 10;
endtask

// Build without the predecoder at d = 17, p = 1 %: no window lost to the
// cluster table or the frontier
task automatic test_no_predecode_d17(int unsigned rounds);
  tb_session s;
  int unsigned done = 0;
  int unsigned planned = 0;
  if (CfgDefault.predecode) fail("this test needs the build without the predecoder");
  set_traffic(10_000);
  allowed_lost = (1 << LostClusters) | (1 << LostFrontier);
  while (done < rounds) begin
    s = new_session(17, done / 100 % 2, 100, 17, 17);
    mark_envelope(s);
    run_session(s);
    done += s.rounds;
    planned += s.windows();
  end
  drain();
  if (lost_seen[LostClusters] + lost_seen[LostFrontier] != 0)
    fail($sformatf("%0d windows lost to the cluster table and %0d to the frontier",
                   lost_seen[LostClusters], lost_seen[LostFrontier]));
  min_windows = planned * 9 / 10;
endtask

// Build variants run random traffic; without statistics the counters are unmapped
task automatic test_no_stats();
  logic [11:0] counters[$] = '{
      RegWindows,
      RegLost,
      RegDefects,
      RegPairs,
      RegGrowthSteps,
      RegBusy,
      RegStalls,
      RegCycles
  };
  foreach (counters[k]) u_apb.read_expect_error(counters[k]);
endtask

// Session end. The non-session final is ready on the last syndrome round and
// must leave within the bound of it. The session-basis final is ready on the
// readout and must leave within the bound of the readout, and within the
// bound plus one round period of the last syndrome round.
function automatic void check_session_end(tb_session s);
  bit other = !s.basis;
  longint last_round;
  longint readout;
  longint other_final;
  longint basis_final;
  longint basis_readout;
  longint basis_bound = longint'(lat_bound) + longint'(u_ctrl.period);
  if (s.latency[0].size() != s.plan[0].size() || s.latency[1].size() != s.plan[1].size()) begin
    fail($sformatf("session %0d: %0d and %0d latencies for %0d and %0d windows", s.id,
                   s.latency[0].size(), s.latency[1].size(), s.plan[0].size(), s.plan[1].size()));
    return;
  end
  last_round = u_ctrl.packet_done[u_ctrl.layer_key(s.id, 1'b0, s.rounds - 1)];
  readout = u_ctrl.packet_done[u_ctrl.layer_key(s.id, 1'b0, s.rounds)];
  other_final = s.latency[other][$];
  basis_readout = s.latency[s.basis][$];
  basis_final = basis_readout + readout - last_round;
  $display("session %0d: %0d rounds (%0d mod C), non-session final %0d cycles after the last syndrome round, session-basis final %0d after it and %0d after the readout",
           s.id, s.rounds, s.rounds % s.commit, other_final, basis_final, basis_readout);
  if (other_final > longint'(lat_bound))
    fail($sformatf("session %0d: non-session final %0d cycles after the last syndrome round",
                   s.id, other_final));
  if (basis_readout > longint'(lat_bound))
    fail($sformatf("session %0d: session-basis final %0d cycles after the readout", s.id,
                   basis_readout));
  if (basis_final > basis_bound)
    fail($sformatf("session %0d: session-basis final %0d cycles after the last syndrome round, bound %0d",
                   s.id, basis_final, basis_bound));
  if (s.record_seq[other][$] > s.record_seq[s.basis][$])
    fail($sformatf("session %0d: session-basis final record before the non-session final", s.id));
endfunction

// Session end at d = 17, C = B = 17. Sessions of 34 to 50 rounds give every
// residue of the length mod C in both bases, and sessions of 51 and 68 rounds
// more whole multiples. On a multiple of C the session-basis window that would
// end on the last syndrome round is folded into the final window.
task automatic test_session_end_d17();
  tb_session   sessions[$];
  int unsigned lengths[$];
  int unsigned planned = 0;
  set_traffic(5_000, 100_000);
  allowed_lost = 0;
  for (int unsigned residue = 0; residue < 17; residue++) lengths.push_back(34 + residue);
  lengths.push_back(51);
  lengths.push_back(68);
  foreach (lengths[i]) begin
    for (int b = 0; b < 2; b++) begin
      tb_session s = new_session(17, b[0], lengths[i], 17, 17);
      if (lengths[i] % 17 == 0 &&
          (s.plan[b][$].layers != 35 || s.plan[b][$].first != lengths[i] - 34))
        fail($sformatf("schedule gives a session-basis final of %0d layers from layer %0d",
                       s.plan[b][$].layers, s.plan[b][$].first));
      mark_envelope(s);
      run_session(s);
      sessions.push_back(s);
      planned += s.windows();
    end
  end
  drain();
  print_phases();
  foreach (sessions[i]) check_session_end(sessions[i]);
  if (late_seen != 0 || worst_latency > longint'(lat_bound))
    fail($sformatf("%0d records over %0d cycles, worst %0d", late_seen, lat_bound, worst_latency));
  if (u_ctrl.stall_cycles != 0) fail($sformatf("%0d stall cycles on s_axis", u_ctrl.stall_cycles));
  min_windows = planned;
endtask

// A measurement error of the non-session basis in round 0 leaves a single
// event in its layer 1. The stabilizer is two edges from either side
// boundary, so the time boundary below layer 1 is the only nearest match,
// and the first window of that basis must commit it with layer 1.
task automatic test_round_zero_meas();
  tb_session   sessions[$];
  int unsigned distances[$] = '{5, 17};
  foreach (distances[i]) begin
    for (int b = 0; b < 2; b++) begin
      int unsigned d = distances[i];
      tb_session s = new_session(d, b[0], 3 * d, d, d);
      bit other = !s.basis;
      int unsigned x = (d - 3) / 4;
      int unsigned y = (d + 1) / 2 + ((d + 1) / 2 + other) % 2;
      set_traffic(0);
      s.strict = 1'b1;
      s.check_other = 1'b1;
      open_tracked(s);
      for (int unsigned r = 0; r < s.rounds; r++) begin
        if (r == 0) u_ctrl.noise.inject_meas[other][RowStride*y+x] = 1'b1;
        u_ctrl.send_round(r == s.rounds - 1);
      end
      u_ctrl.send_readout();
      sessions.push_back(s);
    end
  end
  drain();

  foreach (sessions[i]) begin
    tb_session s = sessions[i];
    bit other = !s.basis;
    int unsigned x = (s.d - 3) / 4;
    int unsigned y = (s.d + 1) / 2 + ((s.d + 1) / 2 + other) % 2;
    logic [20:0] expected = {1'b1, 2'd2, 6'd0, 5'(y), 5'(x), 2'd0};
    if (s.first_edges[other].size() != 1 || s.first_edges[other][0] != expected)
      fail($sformatf("session %0d d = %0d: first window of basis %0d lists %0d edges, expected only 0x%06x",
                     s.id, s.d, other, s.first_edges[other].size(), expected));
    else
      $display("session %0d d = %0d: basis %0d window 0 commits the time boundary below (%0d, %0d, 1)",
               s.id, s.d, other, x, y);
  end
  min_windows = 8;
endtask

// Ring guard on the window in the engine. The second session-basis window
// (layers 17 to 50) is ready at round 50, and rounds 51 to 59 then come 20
// cycles apart, so round 59 reuses the erasure slot of its round 17 while it
// is still being decoded. No record may be offered in between, which shows
// that its header is not out yet. It must be lost with reason 5 and the next
// window of its basis decoded without its carry, which a measurement error
// across its seam makes visible. Every round flags an erasure, so a decode
// with overwritten flags differs from the model. Random erasures are left
// out, because every flagged vertex takes a cluster label at load and p = 1 %
// with them overflows the cluster table.
task automatic test_ring_guard_decode();
  localparam int unsigned ErasureRounds = 42;
  localparam int unsigned FastPeriod = 20;
  tb_session   s;
  win_plan_t   victim;
  int unsigned reuse;
  int unsigned expected;
  int unsigned lost_total = 0;
  longint      stalls_at_clear;
  longint      first_offer = -1;
  bit          watching = 1'b0;
  logic [31:0] value;
  if (!CfgDefault.erasure) fail("this test needs a build with erasure support");
  set_traffic(5_000);
  allowed_lost = 1 << LostRingGuard;
  u_apb.write_ctrl(1'b1, 1'b1);
  u_apb.write_irq_en(7'h20);
  stalls_at_clear = u_ctrl.stall_cycles;

  s = new_session(17, 1'b0, 80, 17, 17);
  victim = s.plan[s.basis][1];
  reuse = victim.first + ErasureRounds;
  if (victim.first != 17 || victim.ready_layer != 50 || s.plan[!s.basis][2].ready_layer <= reuse)
    fail("the schedule does not give the planned windows");
  open_tracked(s);

  fork
    forever begin
      @(posedge clk);
      if (watching && m_axis_tvalid && first_offer < 0) first_offer = cycle;
    end
  join_none

  for (int unsigned r = 0; r < s.rounds; r++) begin
    // No other window may be ready while the victim decodes
    if (r == reuse - 3) begin
      u_apb.read_status(value);
      if (!value[1])
        fail($sformatf("STATUS 0x%x before round %0d: no window in the engine", value, r));
    end

    u_ctrl.period = (r >= victim.ready_layer && r < reuse) ? FastPeriod : 600;
    u_ctrl.noise.inject_erase[DataStride*(r%17)+(5*r)%17] = 1'b1;
    if (r == victim.first + s.commit - 1) u_ctrl.noise.inject_meas[s.basis][RowStride*8+4] = 1'b1;
    u_ctrl.send_round(r == s.rounds - 1);

    if (r == victim.ready_layer) watching = 1'b1;
    if (r == reuse) begin
      longint begin_cycle = u_ctrl.packet_begin[u_ctrl.layer_key(s.id, 1'b0, r)];
      longint ready_cycle = u_ctrl.packet_done[u_ctrl.layer_key(s.id, 1'b0, victim.ready_layer)];
      watching = 1'b0;
      $display("round %0d began %0d cycles after the victim was ready, first record beat offered at %0d",
               r, begin_cycle - ready_cycle, first_offer < 0 ? -1 : first_offer - ready_cycle);
      if (first_offer >= 0 && first_offer <= begin_cycle)
        fail("a record was offered before the victim's erasure slot came round, the case is not reached");
    end
  end
  u_ctrl.send_readout();
  drain();

  // Outcome of every window
  for (int b = 0; b < 2; b++) begin
    if (s.outcome[b].size() != s.plan[b].size()) begin
      fail($sformatf("basis %0d: %0d records for %0d windows", b, s.outcome[b].size(),
                     s.plan[b].size()));
      continue;
    end
    foreach (s.plan[b][k]) begin
      expected = (b[0] == s.basis && k == 1) ? LostRingGuard : 0;
      if (s.outcome[b][k] != expected)
        fail($sformatf("basis %0d window %0d (layers %0d to %0d): outcome %0d, expected %0d", b, k,
                       s.plan[b][k].first, s.plan[b][k].first + s.plan[b][k].layers - 1,
                       s.outcome[b][k], expected));
      if (expected != 0) lost_total++;
    end
  end

  // Faults and counters
  u_apb.read_fault(value);
  if (value[5:0] != 6'h20 || value[6] != (late_seen != 0))
    fail($sformatf("FAULT 0x%02x with %0d late records, expected ring guard only besides late",
                   value, late_seen));
  if (!irq) fail("irq low with FAULT.ring_guard set and enabled");
  u_apb.read_late_count(value);
  if (value != late_seen)
    fail($sformatf("LATE_COUNT %0d, late records at the ports %0d", value, late_seen));
  u_apb.read_lat_max(value);
  if (value != worst_latency)
    fail($sformatf("LAT_MAX %0d, worst latency at the ports %0d", value, worst_latency));
  if (CfgDefault.stats) begin
    u_apb.read_lost(value);
    if (value != lost_total) fail($sformatf("LOST %0d, expected %0d", value, lost_total));
    u_apb.read_windows(value);
    if (value != u_sink.received)
      fail($sformatf("WINDOWS %0d, records %0d", value, u_sink.received));
    u_apb.read_stalls(value);
    if (value != u_ctrl.stall_cycles - stalls_at_clear)
      fail($sformatf("STALLS %0d, stream %0d", value, u_ctrl.stall_cycles - stalls_at_clear));
  end
  u_apb.clear_fault(7'h7f);
  u_apb.write_irq_en(7'h0);
  min_windows = s.windows() - lost_total;
endtask

// Early-loaded and cold windows. The same sessions run twice on one noise
// seed. In the first run rounds come 3,000 cycles apart, so the engine idles
// as each round arrives and loads every window early. In the second the
// rounds of a session come back to back, so most windows are ready before
// the engine is free and are loaded cold. Each session fits the queue and the
// event ring, so no window can be lost to timing, and the next session starts
// on an empty engine. Windows lost to capacity are decided by the model and
// must be lost in both runs. The records of the two runs must be equal beat by
// beat, sequence number and late bit aside, and both must match the model.
task automatic test_early_cold();
  int unsigned distances[$] = '{5, 9, 17};
  int unsigned lengths[$] = '{14, 22, 36};
  int unsigned repeats[$] = '{8, 6, 4};
  tb_session   runs[2][$];
  int unsigned compared = 0;
  int unsigned early[2] = '{0, 0};
  int unsigned cold[2] = '{0, 0};
  set_traffic(10_000);
  allowed_lost = (1 << LostClusters) | (1 << LostFrontier);
  for (int run = 0; run < 2; run++) begin
    foreach (distances[i]) begin
      for (int k = 0; k < int'(repeats[i]); k++) begin
        tb_session s = new_session(distances[i], k[0], lengths[i], distances[i], distances[i]);
        if (s.plan[0].size() > 2 || s.plan[1].size() > 2)
          fail($sformatf("session %0d has more than two windows of a basis", s.id));
        u_ctrl.period = run == 0 ? 3_000 : 1;
        u_ctrl.noise.rng = new(seed ^ 64'h0ea7_c01d ^ (longint'(i) << 8) ^ longint'(k));
        u_ctrl.noise.p_erase_ppm = (k % 3 == 0 && CfgDefault.erasure) ? 2_000 : 0;
        mark_envelope(s);
        run_session(s);
        drain();
        runs[run].push_back(s);
      end
    end
  end

  foreach (runs[0][i]) begin
    tb_session a = runs[0][i];
    tb_session b = runs[1][i];
    for (int basis = 0; basis < 2; basis++) begin
      if (a.records[basis].size() != b.records[basis].size()) begin
        fail($sformatf("sessions %0d and %0d: %0d and %0d records of basis %0d", a.id, b.id,
                       a.records[basis].size(), b.records[basis].size(), basis));
        continue;
      end
      foreach (a.records[basis][k]) begin
        record_t x = a.records[basis][k];
        record_t y = b.records[basis][k];
        string where = $sformatf("sessions %0d and %0d basis %0d window %0d", a.id, b.id, basis, k);
        compared++;
        if (x.header[63:16] != y.header[63:16])
          fail($sformatf("%s: header %016x early, %016x cold", where, x.header, y.header));
        if ((x.status & ~64'h800) != (y.status & ~64'h800))
          fail($sformatf("%s: status %016x early, %016x cold", where, x.status, y.status));
        // Edges in any order, the frame word by word
        x.edges.sort();
        y.edges.sort();
        if (x.body.size() != y.body.size() || x.edges != y.edges || x.frame_bits != y.frame_bits)
          fail($sformatf("%s: %0d body beats early, %0d cold, or their edges or frames differ",
                         where, x.body.size(), y.body.size()));
      end
    end
  end
  $display("early and cold: %0d window records compared", compared);

  // Which loads the two runs reached, from the engine phase at the ready cycle
  if (phases_sampled) begin
    foreach (phase_rows[k]) begin
      int run = phase_rows[k].session >= runs[1][0].id ? 1 : 0;
      if (phase_rows[k].early) early[run]++;
      else cold[run]++;
    end
    $display("early and cold: spaced run %0d early and %0d cold loads, burst run %0d and %0d",
             early[0], cold[0], early[1], cold[1]);
    if (early[0] == 0) fail("the spaced run loaded no window early");
    if (cold[1] == 0) fail("the burst run loaded no window cold");
  end else begin
    $display("early and cold: load kinds not counted, the testbench was built without BSQ_ENGINE_PHASE");
  end
  min_windows = compared;
endtask

// Erasure flags at a rate the capacities cover: d = 17, C = B = 17, p = 1 %,
// random flags on erase_ppm of the data qubits a round, no window lost. The
// default is the covered rate of the decoding algorithm specification, and
// the envelope's 0.5 % runs the same body.
task automatic test_erasure_rate_d17(int unsigned rounds, int unsigned erase_ppm);
  tb_session   s;
  int unsigned done = 0;
  int unsigned planned = 0;
  logic [31:0] fault;
  if (!CfgDefault.erasure) fail("this test needs a build with erasure support");
  set_traffic(10_000, 0, 600, erase_ppm);
  allowed_lost = 0;
  $display("erasure_rate_d17: flags on %0d ppm of the data qubits a round", erase_ppm);
  while (done < rounds) begin
    s = new_session(17, done / 100 % 2, 100, 17, 17);
    mark_envelope(s);
    if (!s.envelope) fail($sformatf("session %0d is outside the operating envelope", s.id));
    run_session(s);
    done += s.rounds;
    planned += s.windows();
  end
  drain();
  u_apb.read_fault(fault);
  if (fault[5:0] != 0) fail($sformatf("FAULT 0x%02x at the stated erasure rate", fault));
  min_windows = planned;
endtask

// Erasure flags above the covered rate: d = 17, C = B = 17, p = 1 %, random
// flags on 1 % of the data qubits a round, outside the operating envelope.
// Windows lost to the cluster table or the frontier list must come as
// window-lost records with their fault bits, every decoded window must match
// the model and the true error, and losses to the ring guard or the queue are
// printed.
task automatic test_erasure_above_d17(int unsigned rounds);
  tb_session   s;
  int unsigned done = 0;
  int unsigned planned = 0;
  int unsigned lost_total = 0;
  logic [31:0] fault;
  if (!CfgDefault.erasure) fail("this test needs a build with erasure support");
  set_traffic(10_000, 0, 600, 10_000);
  allowed_lost = (1 << LostClusters) | (1 << LostFrontier) | (1 << LostRingGuard) | (1 << LostQueue);
  u_apb.clear_fault(7'h7f);
  while (done < rounds) begin
    s = new_session(17, done / 100 % 2, 100, 17, 17);
    mark_envelope(s);
    if (s.envelope) fail($sformatf("session %0d is inside the operating envelope", s.id));
    run_session(s);
    done += s.rounds;
    planned += s.windows();
  end
  drain();
  foreach (lost_seen[k]) lost_total += lost_seen[k];
  $display("erasure_above_d17: %0d windows planned, %0d decoded, lost to the cluster table %0d, frontier %0d, ring guard %0d, queue %0d",
           planned, windows_checked, lost_seen[LostClusters], lost_seen[LostFrontier],
           lost_seen[LostRingGuard], lost_seen[LostQueue]);
  if (lost_seen[LostClusters] + lost_seen[LostFrontier] == 0)
    fail("no window lost to the capacities, the case is not reached");
  u_apb.read_fault(fault);
  if (fault[FaultClusters] != (lost_seen[LostClusters] != 0) ||
      fault[FaultFrontier] != (lost_seen[LostFrontier] != 0) ||
      fault[FaultRingGuard] != (lost_seen[LostRingGuard] + lost_seen[LostQueue] != 0) ||
      fault[FaultMalformed] || fault[FaultRefused])
    fail($sformatf("FAULT 0x%02x for the losses seen", fault));
  if (CfgDefault.stats) begin
    u_apb.read_lost(fault);
    if (fault != lost_total) fail($sformatf("LOST %0d, lost records at the ports %0d", fault,
                                            lost_total));
  end
  u_apb.clear_fault(7'h7f);
  min_windows = planned - lost_total;
endtask

// Erasure flags above the covered rate. First random flags on 4 % of the data
// qubits for two window spans, then flags on every other qubit of both side
// columns, which in the X graph are boundary edges of separate stabilizers.
// Each of those vertices takes a label of its own and goes onto the frontier
// list once, so the X windows run out of labels before frontier entries.
task automatic test_erasure_overflow();
  tb_session   s;
  logic [31:0] fault;
  int unsigned x_clusters = 0;
  if (!CfgDefault.erasure) fail("this test needs a build with erasure support");
  set_traffic(1_000);
  allowed_lost = (1 << LostClusters) | (1 << LostFrontier);
  u_apb.clear_fault(7'h7f);

  // Random flags at 4 %
  s = new_session(17, 1'b0, 85, 17, 17);
  open_tracked(s);
  for (int unsigned r = 0; r < s.rounds; r++) begin
    u_ctrl.noise.p_erase_ppm = (r >= 34 && r < 68) ? 40_000 : 0;
    u_ctrl.send_round(r == s.rounds - 1);
  end
  u_ctrl.noise.p_erase_ppm = 0;
  u_ctrl.send_readout();
  drain();
  if (lost_seen[LostClusters] + lost_seen[LostFrontier] == 0)
    fail("4 % erasure flags lost no window");
  u_apb.read_fault(fault);
  if (fault[FaultClusters] != (lost_seen[LostClusters] != 0) ||
      fault[FaultFrontier] != (lost_seen[LostFrontier] != 0))
    fail($sformatf("FAULT 0x%02x after %0d cluster and %0d frontier losses", fault,
                   lost_seen[LostClusters], lost_seen[LostFrontier]));
  $display("erasure overflow: 4 %% flags lost %0d windows to the cluster table and %0d to the frontier",
           lost_seen[LostClusters], lost_seen[LostFrontier]);
  u_apb.clear_fault(7'h7f);

  // Side columns, every other row, in rounds 34 to 50, so 306 labels fall
  // in X windows 1 and 2 and none in either final window
  s = new_session(17, 1'b0, 85, 17, 17);
  open_tracked(s);
  for (int unsigned r = 0; r < s.rounds; r++) begin
    if (r >= 34 && r < 51)
      for (int unsigned row = 0; row < 17; row += 2) begin
        u_ctrl.noise.inject_erase[phys_bit(1'b0, row, 0)] = 1'b1;
        u_ctrl.noise.inject_erase[phys_bit(1'b0, row, 16)] = 1'b1;
      end
    u_ctrl.send_round(r == s.rounds - 1);
  end
  u_ctrl.send_readout();
  drain();
  foreach (s.outcome[0][k]) if (s.outcome[0][k] == LostClusters) x_clusters++;
  if (x_clusters == 0) fail("no X window lost to the cluster table under side-column flags");
  expect_fault(FaultClusters, 1'b1, "X windows out of labels");
  if (s.outcome[0].size() == 0 || s.outcome[0][$] != 0 || s.outcome[1][$] != 0)
    fail("a final window after the flags was not decoded");
  $display("erasure overflow: side-column flags lost %0d X windows to the cluster table", x_clusters);
  u_apb.clear_fault(7'h7f);
  min_windows = 6;
endtask

// Erasure gain where the unflagged errors fail often enough to decide it:
// the same errors unflagged and flagged, at least 20 unflagged failures, and
// fewer flagged ones, invalid observables counted as failures
task automatic test_erasure_gain_decided(int unsigned d, int unsigned p_ppm, int unsigned rounds);
  tb_session   s;
  int unsigned failures[2];
  int unsigned invalid [2];
  int unsigned sessions[2];
  int unsigned planned = 0;
  if (!CfgDefault.erasure) fail("this test needs a build with erasure support");
  set_traffic(p_ppm, 0, d <= 5 ? 400 : 600);
  allowed_lost = (1 << LostClusters) | (1 << LostFrontier);
  for (int flagged = 0; flagged < 2; flagged++) begin
    int unsigned done = 0;
    int failures_before = logical_failures;
    int invalid_before = obs_invalid;
    int sessions_before = obs_checked;
    u_ctrl.noise.rng = new(seed ^ 64'h0e7a_5e00);
    u_ctrl.noise.flag_errors = flagged[0];
    while (done < rounds) begin
      s = new_session(d, done / (4 * d) % 2, 4 * d, d, d);
      mark_envelope(s);
      run_session(s);
      done += s.rounds;
      planned += s.windows();
    end
    drain();
    failures[flagged] = logical_failures - failures_before;
    invalid[flagged]  = obs_invalid - invalid_before;
    sessions[flagged] = obs_checked - sessions_before;
  end
  $display("erasure gain: d = %0d, p = %0d ppm, %0d rounds, unflagged %0d logical failures (%0d invalid) in %0d sessions, flagged %0d (%0d invalid) in %0d",
           d, p_ppm, rounds, failures[0], invalid[0], sessions[0], failures[1], invalid[1],
           sessions[1]);
  if (failures[0] + invalid[0] < 20)
    fail($sformatf("the unflagged errors gave %0d logical failures, fewer than the 20 that decide the comparison",
                   failures[0] + invalid[0]));
  else if (failures[1] + invalid[1] >= failures[0] + invalid[0])
    fail($sformatf("flagged %0d failures (+%0d invalid) are not fewer than unflagged %0d (+%0d)",
                   failures[1], invalid[1], failures[0], invalid[0]));
  min_windows = planned * 9 / 10;
endtask

// A burst that loses session-basis windows clears the observable-valid bit
// of the final record, whether the lost window is a middle one or the final
// window itself. A burst in the other basis only must leave it set.
task automatic test_lost_observable();
  int unsigned burst_at[4] = '{20, 20, 72, 40};
  bit          burst_basis_is_session[4] = '{1'b1, 1'b1, 1'b1, 1'b0};
  bit          session_basis[4] = '{1'b0, 1'b1, 1'b0, 1'b1};
  tb_session   sessions[4];
  set_traffic(2_000);
  allowed_lost = (1 << LostClusters) | (1 << LostFrontier);
  foreach (sessions[i]) begin
    tb_session s = new_session(17, session_basis[i], 85, 17, 17);
    bit burst_basis = burst_basis_is_session[i] ? s.basis : !s.basis;
    sessions[i] = s;
    open_tracked(s);
    for (int unsigned r = 0; r < s.rounds; r++) begin
      label_burst(burst_basis, burst_at[i], r);
      u_ctrl.send_round(r == s.rounds - 1);
    end
    u_ctrl.send_readout();
  end
  drain();

  foreach (sessions[i]) begin
    tb_session s = sessions[i];
    bit burst_basis = burst_basis_is_session[i] ? s.basis : !s.basis;
    bit lost_any = 1'b0;
    bit valid;
    foreach (s.outcome[burst_basis][k]) if (s.outcome[burst_basis][k] != 0) lost_any = 1'b1;
    if (!lost_any) begin
      fail($sformatf("session %0d: the burst in basis %0d lost no window", s.id, burst_basis));
      continue;
    end
    if (s.records[s.basis].size() != s.plan[s.basis].size()) begin
      fail($sformatf("session %0d: no session-basis final record", s.id));
      continue;
    end
    valid = st_obs_valid(s.records[s.basis][$].status);
    if (i == 2 && s.outcome[s.basis][$] == 0)
      fail($sformatf("session %0d: the burst before the readout did not lose the final window",
                     s.id));
    if (valid != !burst_basis_is_session[i])
      fail($sformatf("session %0d: observable valid %0d after a burst in basis %0d", s.id, valid,
                     burst_basis));
    $display("session %0d: burst in basis %0d from round %0d, outcomes %p, observable valid %0d",
             s.id, burst_basis, burst_at[i], s.outcome[burst_basis], valid);
  end
  min_windows = 20;
endtask

// Errors placed by graph distance. A qubit is given in frame coordinates of
// its basis, r * DataStride + c.
function automatic void inject_qubit(bit basis, int qubit, bit erase = 1'b0);
  int unsigned r = unsigned'(qubit) / DataStride;
  int unsigned c = unsigned'(qubit) % DataStride;
  if (erase) u_ctrl.noise.inject_erase[phys_bit(basis, r, c)] = 1'b1;
  else u_ctrl.noise.inject[basis][phys_bit(basis, r, c)] ^= 1'b1;
endfunction

typedef struct {
  int  round;
  int  qubit;
  bit  erase;
  bit  meas;
  int  stab;
} placed_t;

// Runs one strict session of a basis with the errors placed in its rounds
task automatic run_placed(int unsigned d, bit basis, placed_t errors[$], string what,
                          output tb_session s);
  s = new_session(d, basis, 2 * d + 4, d, d);
  s.strict = 1'b1;
  s.check_other = 1'b1;
  open_tracked(s);
  if (window_log) $display("session %0d: %s", s.id, what);
  for (int unsigned r = 0; r < s.rounds; r++) begin
    foreach (errors[k]) begin
      if (errors[k].round != int'(r)) continue;
      if (errors[k].meas) u_ctrl.noise.inject_meas[basis][errors[k].stab] ^= 1'b1;
      else inject_qubit(basis, errors[k].qubit, errors[k].erase);
    end
    u_ctrl.send_round(r == s.rounds - 1);
  end
  u_ctrl.send_readout();
endtask

// Window 0 of a session of run_placed as the model decodes it
function automatic bsq_model_pkg::work_t placed_work(int unsigned d, bit basis,
                                                     placed_t errors[$]);
  int layers = 2 * int'(d);
  bsq_model_pkg::bsq_window w = new(int'(d), basis, layers, int'(d), 1'b0, 1'b1, 0);
  foreach (errors[k]) begin
    int unsigned r = unsigned'(errors[k].qubit) / DataStride;
    int unsigned c = unsigned'(errors[k].qubit) % DataStride;
    int t = errors[k].round;
    if (errors[k].meas) begin
      if (t < layers) w.events[t][errors[k].stab] ^= 1'b1;
      if (t + 1 < layers) w.events[t+1][errors[k].stab] ^= 1'b1;
    end else if (t < layers) begin
      if (errors[k].erase) w.set_erased_frame(t, int'(r), int'(c));
      else w.events[t] ^= lattice::qubit_stabs(d, basis, r, c);
    end
  end
  w.decode();
  return w.work;
endfunction

// Two odd clusters reach one unclaimed pair. The pair is a measurement error
// (vertices (r, P) and (r + 1, P)) or a data error (vertices (r, P) and
// (r, Q)). Each odd cluster is one defect, the end of an error chain from it
// to the nearest side boundary. Defect a is two edges from P and defect c
// two or three edges from the other vertex, both at least two edges from
// either pair vertex, so the pair stays isolated. The whole error weighs at
// most (d - 1) / 2, so it must be corrected. Of the placements that fit, the
// model picks one in which cluster c reaches the other pair vertex in the
// fusion phase of the claim (two edges) or in a later step (three edges),
// because the clusters of a and c can also meet each other first. After the
// run the model's work of the real window must say the same.
task automatic test_pair_claims();
  int unsigned d = 17;
  int unsigned cases[2][2] = '{'{0, 0}, '{0, 0}};
  int unsigned wanted = 4;
  int unsigned tried = 0;
  int          path[$];
  tb_session   sessions[$];
  bit          same_steps[$];
  string       names[$];
  set_traffic(0);
  for (int b = 0; b < 2; b++) begin
    stab_graph g = new(d, b[0]);
    foreach (g.nodes[i]) begin
      int p = g.nodes[i];
      for (int space_pair = 0; space_pair < 2; space_pair++) begin
        int q = space_pair != 0 ? g.nbr[p][0] : p;
        int pair_qubit = space_pair != 0 ? g.nbr_qubit[p][0] : -1;
        for (int spread = 2; spread <= 3; spread++) begin
          int near_p[$];
          int near_q[$];
          bit same_step = spread == 2;
          bit placed = 1'b0;
          if (cases[space_pair][!same_step] >= wanted) continue;

          // Candidates for a next to P and c next to the other vertex
          foreach (g.nodes[j]) begin
            int n = g.nodes[j];
            if (g.bdist[n] >= 2 && g.distance(n, p, path) == 2 && g.distance(n, q, path) >= 2)
              near_p.push_back(n);
            if (g.bdist[n] >= spread && g.distance(n, q, path) == spread &&
                g.distance(n, p, path) >= 2)
              near_q.push_back(n);
          end

          foreach (near_p[ia]) begin
            foreach (near_q[ic]) begin
              int a = near_p[ia];
              int c = near_q[ic];
              placed_t errors[$];
              tb_session s;
              bsq_model_pkg::work_t work;
              int round = int'(d) / 2;
              int c_round = space_pair != 0 ? round : round + 1;
              bit crossed = 1'b0;
              if (placed || a == c || 1 + g.bdist[a] + g.bdist[c] > int'((d - 1) / 2)) continue;
              if (space_pair != 0 && g.distance(c, a, path) < 2) continue;

              // A chain through the pair's own qubit would cancel the pair
              if (space_pair != 0) errors.push_back('{round, pair_qubit, 1'b0, 1'b0, 0});
              else errors.push_back('{round, 0, 1'b0, 1'b1, p});
              g.boundary_path(a, path);
              foreach (path[k]) begin
                errors.push_back('{round, path[k], 1'b0, 1'b0, 0});
                if (path[k] == pair_qubit) crossed = 1'b1;
              end
              g.boundary_path(c, path);
              foreach (path[k]) begin
                errors.push_back('{c_round, path[k], 1'b0, 1'b0, 0});
                if (path[k] == pair_qubit) crossed = 1'b1;
              end
              if (crossed) continue;

              tried++;
              work = placed_work(d, b[0], errors);
              if (work.claims != 1 || work.claims_one_phase != int'(same_step) ||
                  work.claims_two_phases != int'(!same_step))
                continue;
              names.push_back($sformatf("basis %0d %s pair at stabilizer %0d, defects %0d and %0d, %s step",
                                        b, space_pair != 0 ? "space" : "time", p, a, c,
                                        same_step ? "same" : "different"));
              run_placed(d, b[0], errors, names[$], s);
              sessions.push_back(s);
              same_steps.push_back(same_step);
              cases[space_pair][!same_step]++;
              placed = 1'b1;
            end
          end
        end
      end
    end
  end
  drain();
  foreach (sessions[i]) begin
    bsq_model_pkg::work_t work;
    if (!model_work(sessions[i], sessions[i].basis, 0, work)) continue;
    if (work.claims != 1 || work.claims_one_phase != int'(same_steps[i]) ||
        work.claims_two_phases != int'(!same_steps[i]))
      fail($sformatf("%s: the model claims %0d pair(s), %0d reached twice in one phase and %0d in two",
                     names[i], work.claims, work.claims_one_phase, work.claims_two_phases));
  end
  $display("pair claims: %0d placements tried, time pair %0d same-step and %0d different-step cases, space pair %0d and %0d",
           tried, cases[0][0], cases[0][1], cases[1][0], cases[1][1]);
  foreach (cases[i, j])
    if (cases[i][j] < wanted)
      fail($sformatf("%0d %s pair cases with the claims in %s, %0d wanted", cases[i][j],
                     i ? "space" : "time", j ? "different steps" : "one step", wanted));
  min_windows = 10;
endtask

// A weight-3 error whose middle edge is erased at d = 5 and 7: three data
// errors along a path of one round, or a measurement error, an erased data
// error and a measurement error across two rounds. Both ends are at least two
// edges from the side boundaries, so joining them costs less than any match
// to a boundary. Erased qubits keep exactly the injected errors here.
task automatic test_erased_middle();
  int unsigned distances[$] = '{5, 7};
  int unsigned cases[2] = '{0, 0};
  int          path[$];
  set_traffic(0);
  u_ctrl.noise.erase_random = 1'b0;
  foreach (distances[i]) begin
    int unsigned d = distances[i];
    for (int b = 0; b < 2; b++) begin
      stab_graph g = new(d, b[0]);
      int space_made = 0;
      int mixed_made = 0;
      foreach (g.nodes[j]) begin
        foreach (g.nodes[k]) begin
          int v0 = g.nodes[j];
          int v3 = g.nodes[k];
          int round = int'(d) / 2;
          tb_session s;
          if (v0 >= v3 || g.bdist[v0] < 2 || g.bdist[v3] < 2) continue;

          // Three data errors of one round, the middle one erased
          if (space_made < 3 && g.distance(v0, v3, path) == 3) begin
            placed_t errors[$];
            foreach (path[e]) errors.push_back('{round, path[e], 1'b0, 1'b0, 0});
            errors.push_back('{round, path[1], 1'b1, 1'b0, 0});
            run_placed(d, b[0], errors, $sformatf("d = %0d basis %0d space chain %0d to %0d", d, b,
                                                  v0, v3), s);
            space_made++;
            cases[0]++;
          end

          // Measurement error, erased data error, measurement error
          if (mixed_made < 3 && g.adjacent(v0, v3)) begin
            placed_t errors[$];
            void'(g.distance(v0, v3, path));
            errors.push_back('{round, 0, 1'b0, 1'b1, v0});
            errors.push_back('{round + 1, path[0], 1'b0, 1'b0, 0});
            errors.push_back('{round + 1, path[0], 1'b1, 1'b0, 0});
            errors.push_back('{round + 1, 0, 1'b0, 1'b1, v3});
            run_placed(d, b[0], errors, $sformatf("d = %0d basis %0d mixed chain %0d to %0d", d, b,
                                                  v0, v3), s);
            mixed_made++;
            cases[1]++;
          end
        end
      end
    end
  end
  drain();
  u_ctrl.noise.erase_random = 1'b1;
  $display("erased middle: %0d space chains and %0d mixed chains", cases[0], cases[1]);
  if (cases[0] == 0 || cases[1] == 0) fail("a kind of erased-middle chain was never placed");
  min_windows = 20;
endtask

// Overload at the round rate. At d = 17, C = B = 4 and p = 2 % the engine
// decodes slower than the rounds arrive, so the window queues fill. Windows
// may then be lost to the ring guard or the queue, but the stream must
// never stall. We use short windows because with C = B = 17 the ring guard
// takes a waiting window long before a third one waits, and an error rate
// high enough to fall behind loses many windows to the frontier list.
task automatic test_overload_no_stall(int unsigned p_ppm, int unsigned rounds,
                                      int unsigned commit, int unsigned weight);
  tb_session   s;
  int unsigned done = 0;
  int unsigned planned = 0;
  int unsigned lost_total = 0;
  int unsigned timing_lost;
  logic [31:0] value;
  set_traffic(p_ppm);
  allowed_lost = (1 << LostClusters) | (1 << LostFrontier) | (1 << LostRingGuard) |
      (1 << LostQueue);
  u_apb.write_ctrl(1'b1, 1'b1);
  while (done < rounds) begin
    s = new_session(17, done / 100 % 2, rounds - done < 100 ? rounds - done : 100, commit,
                    commit);
    mark_envelope(s, weight, weight);
    if (s.envelope) fail($sformatf("session %0d is inside the operating envelope", s.id));
    run_session(s, 1'b1, weight, weight);
    done += s.rounds;
    planned += s.windows();
  end
  drain();
  print_worst();

  // Losses by reason
  foreach (lost_seen[k]) lost_total += lost_seen[k];
  timing_lost = lost_seen[LostRingGuard] + lost_seen[LostQueue];
  $display("overload: d = 17, C = B = %0d, weights %0d, p = %0d ppm, %0d rounds, %0d windows planned, %0d decoded, %0d lost",
           commit, weight, p_ppm, rounds, planned, windows_checked, lost_total);
  $display("overload: lost by reason: cluster table %0d, frontier %0d, ring guard %0d, queue %0d",
           lost_seen[LostClusters], lost_seen[LostFrontier], lost_seen[LostRingGuard],
           lost_seen[LostQueue]);
  $display("overload: %0d stall cycles on s_axis, worst latency %0d cycles", u_ctrl.stall_cycles,
           worst_latency);

  if (u_ctrl.stall_cycles != 0)
    fail($sformatf("%0d stall cycles on s_axis at one round every 600 cycles",
                   u_ctrl.stall_cycles));
  if (timing_lost == 0)
    fail("no window lost to the ring guard or the queue, so the queues never filled");
  expect_fault(FaultRingGuard, timing_lost != 0, "ring-guard fault after overload");
  if (CfgDefault.stats) begin
    u_apb.read_stalls(value);
    if (value != 0) fail($sformatf("STALLS %0d", value));
    u_apb.read_lost(value);
    if (value != lost_total) fail($sformatf("LOST %0d, lost records at the ports %0d", value,
                                            lost_total));
  end
  min_windows = planned - lost_total;
endtask

// Decoding above the envelope's error rate. At d = 17, C = B = 17 and
// p = 1.5 % windows are lost to the cluster table and the frontier list, and
// every window that is decoded must still match the model and leave no
// wrong frame.
task automatic test_high_rate_d17(int unsigned p_ppm, int unsigned rounds);
  tb_session   s;
  int unsigned done = 0;
  int unsigned planned = 0;
  int unsigned lost_total = 0;
  set_traffic(p_ppm);
  allowed_lost = (1 << LostClusters) | (1 << LostFrontier) | (1 << LostRingGuard) |
      (1 << LostQueue);
  u_apb.write_ctrl(1'b1, 1'b1);
  while (done < rounds) begin
    s = new_session(17, done / 100 % 2, rounds - done < 100 ? rounds - done : 100, 17, 17);
    mark_envelope(s);
    run_session(s);
    done += s.rounds;
    planned += s.windows();
  end
  drain();

  // Model's list and cluster figures of every window beside its outcome
  $display("window  basis index  labels pairs frontier fusion cluster  lost reason at the ports");
  foreach (u_scoreboard.work_log[k]) begin
    bsq_model_pkg::work_t w = u_scoreboard.work_log[k];
    $display("%6d  %5d %5d  %6d %5d %8d %6d %7d  %0d", k, w.basis, w.index, w.labels, w.pairs,
             w.peak_frontier, w.peak_fusion, w.largest_cluster, k < record_reasons.size() ?
             record_reasons[k] : -1);
  end

  foreach (lost_seen[k]) lost_total += lost_seen[k];
  $display("high rate: p = %0d ppm, %0d rounds, %0d windows planned, %0d decoded, lost to the cluster table %0d, frontier %0d, ring guard %0d, queue %0d",
           p_ppm, rounds, planned, windows_checked, lost_seen[LostClusters],
           lost_seen[LostFrontier], lost_seen[LostRingGuard], lost_seen[LostQueue]);
  min_windows = planned - lost_total;
endtask

// Erasure rounds at the ingress line rate. The directed rounds at d = 17
// have k leading empty words (two nibbles each) and count 0 on every later
// word, for k = 0 to 14 and then 5 to 7 again. The random mix draws a
// layout per round at d = 5 to 17 with noise and erasures. Every round
// starts one period after the previous one and goes out at one beat a
// cycle, so s_axis_tready must stay high for every beat.
localparam int unsigned LayoutMax = 0;
localparam int unsigned LayoutShrunk = 1;
localparam int unsigned LayoutZeroAfterEmpty = 2;
localparam int unsigned LayoutAllZero = 3;

task automatic test_ingress_tready_erasure();
  tb_session   s;
  int unsigned words = 2 * event_words(17) + data_words(17);
  int unsigned worst_empty[int];
  int unsigned stalled_empty[int];
  int unsigned worst_layout[4];
  int unsigned stalled_layout[4];
  int unsigned rounds_layout[4];
  int unsigned distances[$] = '{17, 13, 9, 5, 17};
  int unsigned planned = 0;
  string names[4] = '{"largest count", "random count", "count 0 after empty", "count 0"};
  logic [31:0] value;
  if (!CfgDefault.erasure) fail("this test needs a build with erasure support");
  allowed_lost = (1 << LostClusters) | (1 << LostFrontier);
  u_apb.write_ctrl(1'b1, 1'b1);

  // Directed layouts, noise off, erased qubits without errors
  set_traffic(0);
  u_ctrl.noise.erase_random = 1'b0;
  for (int b = 0; b < 2; b++) begin
    s = new_session(17, b[0], 2 * words + 30, 17, 17);
    mark_envelope(s);
    open_tracked(s);
    for (int unsigned r = 0; r < s.rounds; r++) begin
      int unsigned empty = r < 2 * words ? r % words : 5 + r % 3;
      // One flag a round, in an erasure word after the empty ones
      int unsigned first_flag_word = empty > 2 * event_words(17) ?
          empty - 2 * event_words(17) : 0;
      int unsigned flag_word = first_flag_word + r % (data_words(17) - first_flag_word);
      int unsigned flag_row = 2 * flag_word + (flag_word < 8 ? r % 2 : 0);
      u_ctrl.noise.inject_erase[DataStride*flag_row+(5*r%17)] = 1'b1;
      for (int unsigned k = 0; k < words; k++) u_ctrl.noise.count_plan.push_back(k < empty ? -1 : 0);
      u_ctrl.send_round(r == s.rounds - 1);
      if (!worst_empty.exists(empty)) begin
        worst_empty[empty] = 0;
        stalled_empty[empty] = 0;
      end
      if (u_ctrl.last_stalls > worst_empty[empty]) worst_empty[empty] = u_ctrl.last_stalls;
      if (u_ctrl.last_stalls != 0) stalled_empty[empty]++;
    end
    u_ctrl.send_readout();
    planned += s.windows();
  end
  u_ctrl.noise.erase_random = 1'b1;

  // Random mix of layouts
  set_traffic(5_000, 0, 600, 3_000);
  foreach (distances[i]) begin
    int unsigned d = distances[i];
    s = new_session(d, i[0], d == 17 ? 80 : 40, d, d);
    mark_envelope(s);
    open_tracked(s);
    for (int unsigned r = 0; r < s.rounds; r++) begin
      int unsigned layout = u_ctrl.rng.below(4);
      u_ctrl.noise.shrink_codes = layout == LayoutShrunk;
      u_ctrl.noise.zero_after_empty = layout == LayoutZeroAfterEmpty;
      if (layout == LayoutAllZero)
        repeat (2 * event_words(d) + data_words(d)) u_ctrl.noise.count_plan.push_back(0);
      u_ctrl.send_round(r == s.rounds - 1);
      rounds_layout[layout]++;
      if (u_ctrl.last_stalls > worst_layout[layout]) worst_layout[layout] = u_ctrl.last_stalls;
      if (u_ctrl.last_stalls != 0) stalled_layout[layout]++;
    end
    u_ctrl.noise.shrink_codes = 1'b0;
    u_ctrl.noise.zero_after_empty = 1'b0;
    u_ctrl.send_readout();
    planned += s.windows();
  end
  drain();
  print_windows();

  // Stalls by layout
  $display("ingress_tready_erasure: d = 17 rounds with k empty words, then count 0");
  foreach (worst_empty[k])
    $display("  k = %2d: %0d rounds stalled, at most %0d cycles", k, stalled_empty[k],
             worst_empty[k]);
  $display("ingress_tready_erasure: random layouts at d = 5 to 17");
  foreach (names[k])
    $display("  %-20s %4d rounds, %0d stalled, at most %0d cycles", names[k], rounds_layout[k],
             stalled_layout[k], worst_layout[k]);
  $display("ingress_tready_erasure: %0d stall cycles on s_axis", u_ctrl.stall_cycles);
  if (u_ctrl.stall_cycles != 0)
    fail($sformatf("%0d stall cycles on s_axis with one round every 600 cycles",
                   u_ctrl.stall_cycles));
  if (CfgDefault.stats) begin
    u_apb.read_stalls(value);
    if (value != u_ctrl.stall_cycles)
      fail($sformatf("STALLS %0d, stream %0d", value, u_ctrl.stall_cycles));
  end
  foreach (rounds_layout[k])
    if (rounds_layout[k] == 0) fail($sformatf("no round of layout %s", names[k]));
  min_windows = planned;
endtask

// PAIRS after a window lost to the pair list. The first session fills the
// pair list exactly, and window 0 of the second holds pair_cap + 1 isolated
// pairs and is lost at load with reason 3. After each session PAIRS must
// equal the pairs the model counts in the windows of that session.
task automatic test_pair_count_lost();
  tb_session            s;
  bsq_model_pkg::work_t work;
  int unsigned          cap = CfgDefault.pair_cap;
  if (!CfgDefault.stats || !CfgDefault.predecode)
    fail("this test needs a build with statistics and the predecoder");
  set_traffic(0, 0, 2_000);
  allowed_lost = 1 << LostFrontier;
  for (int k = 0; k < 2; k++) begin
    int          first;
    int unsigned model_pairs = 0;
    logic [31:0] value;
    u_apb.write_ctrl(1'b1, 1'b1);
    first = u_scoreboard.work_log.size();
    pair_burst(k[0], cap + k, s);
    drain();
    for (int i = first; i < u_scoreboard.work_log.size(); i++)
      model_pairs += u_scoreboard.work_log[i].pairs;
    u_apb.read_pairs(value);
    $display("pair_count_lost: %0d pairs placed, window 0 %s, PAIRS %0d, model %0d", cap + k,
             s.outcome[k].size() != 0 && s.outcome[k][0] != 0 ? "lost" : "decoded", value,
             model_pairs);
    if (model_work(s, k[0], 0, work) && work.pairs != int'(cap) + k)
      fail($sformatf("the model counts %0d pairs in window 0, the burst holds %0d", work.pairs,
                     cap + k));
    if (value != model_pairs)
      fail($sformatf("PAIRS %0d after %0d pairs, the model counts %0d", value, cap + k,
                     model_pairs));
  end
  if (lost_seen[LostFrontier] != 1)
    fail($sformatf("%0d windows lost to the pair list, expected 1", lost_seen[LostFrontier]));
  expect_fault(FaultFrontier, 1'b1, "pairs at capacity + 1");
  min_windows = 10;
endtask

// Test selection
// Each test body sits in its own process, which keeps every generated
// function small enough to compile quickly.
bit test_started = 1'b0;
bit test_finished = 1'b0;

// Engine phase of the last sampled cycle, idle without the phase probe
function automatic engine_phase_e phase_now();
  if (phase_log.size() == 0) return PhaseIdle;
  return engine_phase_e'(phase_log[$]);
endfunction

// Ring guard on the window in the engine, in growth or in the peel. The
// victim is the second session-basis window (layers 17 to 50) of a d = 17
// session with C = B = 17, p = 1 % and a flagged qubit in every round.
// Rounds 51 to 58 come 20 cycles apart, and round 59, which reuses the
// erasure slot of the victim's first round, begins once the phase probe shows
// growth, or, for the peel, once the sink has taken the victim's header and
// three edge beats and holds the rest of its record. The victim must be lost
// with reason 5, and every other window must be decoded and match the model.
task automatic test_ring_guard_phase(bit peel);
  localparam int unsigned ErasureRounds = 42;
  localparam int unsigned FastPeriod = 20;
  localparam longint WaitLimit = 20_000;
  localparam int unsigned EdgeBeatsTaken = 3;
  tb_session     s;
  win_plan_t     victim;
  int unsigned   reuse;
  int unsigned   expected;
  int unsigned   lost_total = 0;
  longint        begin_cycle;
  longint        ready_cycle;
  longint        start;
  bit            header_taken = 1'b0;
  int unsigned   taken = 0;
  bit            placed = 1'b0;
  engine_phase_e phase;
  string         what = peel ? "peel" : "growth";
  logic [31:0]   value;
  if (!CfgDefault.erasure) fail("this test needs a build with erasure support");
  if (!phases_sampled) fail("this test needs the engine phase probe (BSQ_ENGINE_PHASE)");
  set_traffic(10_000);
  allowed_lost = 1 << LostRingGuard;
  u_apb.write_ctrl(1'b1, 1'b1);

  s = new_session(17, peel, 80, 17, 17);
  victim = s.plan[s.basis][1];
  reuse = victim.first + ErasureRounds;
  if (victim.first != 17 || victim.ready_layer != 50 || s.plan[!s.basis][2].ready_layer <= reuse)
    fail("the schedule does not give the planned windows");
  open_tracked(s);

  for (int unsigned r = 0; r < s.rounds; r++) begin
    u_ctrl.period = (r >= victim.ready_layer && r < reuse) ? FastPeriod : 600;
    u_ctrl.noise.inject_erase[DataStride*(r%17)+(5*r)%17] = 1'b1;

    // Place the reuse round
    if (r == reuse) begin
      start = cycle;
      if (peel) begin
        while (!header_taken && cycle - start < WaitLimit) @(posedge clk);
      end else begin
        while (!(phase_now() inside {PhaseLoad, PhaseLabel, PhaseGrow, PhaseFusion}) &&
               cycle - start < WaitLimit)
          @(posedge clk);
        while (phase_now() inside {PhaseLoad, PhaseLabel} && cycle - start < WaitLimit)
          @(posedge clk);
      end
    end

    u_ctrl.send_round(r == s.rounds - 1);

    // The sink holds every beat from the victim's ready round on, and lets
    // its header and first edge beats through
    if (peel && r == victim.ready_layer) begin
      fork
        begin
          @(negedge clk);
          u_sink.hold_all = 1'b1;
          while (!m_axis_tvalid) @(posedge clk);
          if (rec_basis(m_axis_tdata) != s.basis || rec_index(m_axis_tdata) != 1 ||
              rec_type(m_axis_tdata) != 0)
            fail($sformatf("the beat offered after the victim's ready round is 0x%016x", m_axis_tdata
                 ));
          @(negedge clk);
          u_sink.hold_all = 1'b0;
          while (taken < 1 + EdgeBeatsTaken) begin
            @(posedge clk);
            if (m_axis_tvalid && m_axis_tready) taken++;
          end
          @(negedge clk);
          u_sink.hold_all = 1'b1;
          header_taken = 1'b1;
        end
      join_none
    end

    if (r == reuse) begin
      begin_cycle = u_ctrl.packet_begin[u_ctrl.layer_key(s.id, 1'b0, r)];
      ready_cycle = u_ctrl.packet_done[u_ctrl.layer_key(s.id, 1'b0, victim.ready_layer)];
      phase = engine_phase_e'(phase_log[begin_cycle]);
      placed = peel ? header_taken : phase inside {PhaseGrow, PhaseFusion};
      $display("ring_guard_%s: round %0d began %0d cycles after the victim was ready, engine phase %s",
               what, r, begin_cycle - ready_cycle, phase.name());
      if (!placed) fail($sformatf("round %0d did not begin in the victim's %s", r, what));
      @(negedge clk);
      u_sink.hold_all = 1'b0;
    end
  end
  u_ctrl.send_readout();
  drain();

  // Outcome of every window
  for (int b = 0; b < 2; b++) begin
    if (s.outcome[b].size() != s.plan[b].size()) begin
      fail($sformatf("basis %0d: %0d records for %0d windows", b, s.outcome[b].size(),
                     s.plan[b].size()));
      continue;
    end
    foreach (s.plan[b][k]) begin
      expected = (b[0] == s.basis && k == 1) ? LostRingGuard : 0;
      if (s.outcome[b][k] != expected)
        fail($sformatf("basis %0d window %0d (layers %0d to %0d): outcome %0d, expected %0d", b, k,
                       s.plan[b][k].first, s.plan[b][k].first + s.plan[b][k].layers - 1,
                       s.outcome[b][k], expected));
      if (expected != 0) lost_total++;
    end
  end
  if (s.records[s.basis].size() > 1) begin
    record_t rec = s.records[s.basis][1];
    $display("ring_guard_%s: victim record of type %0d, %0d beats, reason %0d", what,
             rec_type(rec.header), rec.beats, st_reason(rec.status));
    if (peel && (rec_type(rec.header) != 0 || rec.beats < 2 + EdgeBeatsTaken))
      fail($sformatf("the victim's header and %0d edge beats had left, but its record is not cut short after them",
                     EdgeBeatsTaken));
  end

  u_apb.read_fault(value);
  if (value[5:0] != 6'h20) fail($sformatf("FAULT 0x%02x, expected the ring guard only", value));
  if (CfgDefault.stats) begin
    u_apb.read_lost(value);
    if (value != lost_total) fail($sformatf("LOST %0d, expected %0d", value, lost_total));
  end
  u_apb.clear_fault(7'h7f);
  min_windows = s.windows() - lost_total;
endtask

// TREADY against the carry words of a retiring window. A d = 17 erasure
// round of the worst shape (its seven leading words empty, count 0 on the
// other eight, no event) is placed at every offset from -40 to 0 cycles
// between its first beat and the TLAST handshake of a record of a regular
// window, whose carry words go to the store while the record is sent. The
// sink holds each record at its header until the trial round is due and then
// releases it. The errors repeat with the commit length, so every regular
// window of a basis has the same defects and its record takes the same time
// from its release, which the test measures on the first trial of each basis
// and uses to aim the others. Rounds start at least 600 cycles apart and the
// stream never pauses inside a round, so every round is legal and any cycle
// with TREADY low fails the test.
task automatic test_ingress_tready_retire();
  localparam int OffsetFirst = -40;
  localparam int OffsetLast = 0;
  localparam int unsigned EmptyWords = 7;
  localparam int unsigned SessionRounds = 170;
  localparam int unsigned MaxSessions = 8;
  localparam int DecideLead = 80;
  int unsigned words = 2 * event_words(17) + data_words(17);
  int          stalls[int];
  int          tried[int];
  int          flow[2] = '{-1, -1};
  int          trials = 0;
  int          missing = OffsetLast - OffsetFirst + 1;
  int          stalled_rounds = 0;
  int unsigned planned = 0;
  int unsigned sessions = 0;
  longint      begin_cycle = -1;
  longint      tlast_cycle = -1;
  bit          watch_begin = 1'b0;
  logic [31:0] value;
  if (!CfgDefault.erasure) fail("this test needs a build with erasure support");
  set_traffic(0);
  u_ctrl.noise.erase_random = 1'b0;
  allowed_lost = 0;
  u_apb.write_ctrl(1'b1, 1'b1);

  // First beat of a watched round and TLAST of every record
  fork
    forever begin
      @(posedge clk);
      if (watch_begin && s_axis_tvalid && s_axis_tready) begin
        begin_cycle = cycle;
        watch_begin = 1'b0;
      end
      if (m_axis_tvalid && m_axis_tready && m_axis_tlast) tlast_cycle = cycle;
    end
  join_none

  while (missing > 0 && sessions < MaxSessions) begin
    tb_session s = new_session(17, sessions[0], SessionRounds, 17, 17);
    sessions++;
    mark_envelope(s);
    open_tracked(s);
    @(negedge clk);
    u_sink.hold_header = 1'b1;
    for (int unsigned r = 0; r < s.rounds; r++) begin
      // Trial rounds follow the ready round of a regular window: layer
      // 17k + 33 of the session basis, 17k + 26 of the other
      int unsigned phase = r % 17;
      bit          trial_round = (phase == 0 || phase == 10) && r >= 34 && r < s.rounds - 1;
      bit          trial = 1'b0;
      int          wanted = OffsetFirst;
      int          length = 0;
      int          basis = 0;
      int          lead;
      longint      start;
      longint      release_at;
      logic [63:0] header;

      // Some cycles before the round is due, pick the held record
      while (cycle + DecideLead < u_ctrl.next_start) @(posedge clk);
      header = m_axis_tdata;
      if (trial_round && m_axis_tvalid && !m_axis_tready && rec_type(header) == 0 &&
          !rec_final(header) && missing > 0) begin
        bsq_model_pkg::window_desc_t desc;
        bsq_model_pkg::bsq_window    win;
        basis = rec_basis(header);
        desc = u_scoreboard.model.queue[basis][0];
        win = u_scoreboard.model.build(desc);
        win.decode();
        length = 2 + bsq_model_pkg::entry_beats(win.edges.size()) + data_words(17);
        win.free_state();
        for (int o = OffsetFirst; o <= OffsetLast; o++)
          if (!tried.exists(o)) begin
            wanted = o;
            break;
          end
        trial = 1'b1;
      end

      if (!trial) begin
        // A held record that is not used leaves now. The errors depend on the
        // round's place in the commit period only, and trial rounds carry none.
        @(negedge clk);
        u_sink.hold_header = 1'b0;
        if (!(phase == 0 || phase == 10))
          for (int b = 0; b < 2; b++)
            for (int k = 0; k < 2; k++)
              u_ctrl.noise.inject[b][DataStride*((5*phase+7*k+3*b)%17)+(3*phase+11*k+b)%17] ^= 1'b1;
        u_ctrl.send_round(r == s.rounds - 1);
        @(negedge clk);
        u_sink.hold_header = r < s.rounds - 2;
        continue;
      end

      // The record ends flow cycles after its release, the model's length
      // less one until the first trial of the basis has measured it
      lead = (flow[basis] < 0 ? length - 1 : flow[basis]) + wanted;
      start = u_ctrl.next_start + 2;
      if (start - lead < cycle + 4) start = cycle + 4 + lead;
      release_at = start - lead;

      // A flag in each erasure word but the first, and count 0 after the
      // seven empty words
      for (int unsigned k = 1; k < data_words(17); k++)
        u_ctrl.noise.inject_erase[DataStride*(2*k)+(3*k+phase)%17] = 1'b1;
      for (int unsigned k = 0; k < words; k++)
        u_ctrl.noise.count_plan.push_back(k < EmptyWords ? -1 : 0);
      tlast_cycle = -1;
      fork
        begin
          while (cycle + 1 < release_at) @(posedge clk);
          @(negedge clk);
          u_sink.hold_header = 1'b0;
        end
        begin
          while (cycle + 1 < start) @(posedge clk);
          watch_begin = 1'b1;
          u_ctrl.send_round(1'b0);
        end
      join
      while (tlast_cycle < 0) @(posedge clk);
      begin
        int realized = int'(begin_cycle - tlast_cycle);
        trials++;
        flow[basis] = int'(tlast_cycle - release_at);
        if (!tried.exists(realized)) begin
          tried[realized] = 0;
          stalls[realized] = 0;
          if (realized >= OffsetFirst && realized <= OffsetLast) missing--;
        end
        tried[realized]++;
        if (u_ctrl.last_stalls != 0) begin
          stalls[realized] += u_ctrl.last_stalls;
          stalled_rounds++;
          fail($sformatf("round %0d of session %0d, %0d cycles after the TLAST of record 0x%016x, saw TREADY low for %0d cycles",
                         r, s.id, realized, header, u_ctrl.last_stalls));
        end
        if (realized != wanted)
          $display("ingress_tready_retire: aimed at offset %0d, reached %0d, the record took %0d cycles from its release",
                   wanted, realized, flow[basis]);
      end
      @(negedge clk);
      u_sink.hold_header = 1'b1;
    end
    @(negedge clk);
    u_sink.hold_header = 1'b0;
    u_ctrl.send_readout();
    drain();
    planned += s.windows();
  end

  // Offsets reached and stalls
  $display("ingress_tready_retire: %0d trials in %0d sessions", trials, sessions);
  foreach (tried[o])
    $display("  offset %4d: %0d round(s), %0d stall cycles", o, tried[o], stalls[o]);
  for (int o = OffsetFirst; o <= OffsetLast; o++)
    if (!tried.exists(o)) fail($sformatf("offset %0d was never reached", o));
  if (u_ctrl.stall_cycles != 0)
    fail($sformatf("%0d stall cycles on s_axis in %0d rounds", u_ctrl.stall_cycles,
                   stalled_rounds));
  if (CfgDefault.stats) begin
    u_apb.read_stalls(value);
    if (value != u_ctrl.stall_cycles)
      fail($sformatf("STALLS %0d, stream %0d", value, u_ctrl.stall_cycles));
  end
  u_ctrl.noise.erase_random = 1'b1;
  min_windows = planned;
endtask

function automatic bit known_test(string name);
  string names[$] = '{
      "smoke", "registers", "random_d3", "random_d5", "random_d9", "random_d17", "random_mix",
      "seam", "final_boundary", "one_round", "first_windows", "end_on_boundary", "reset",
      "distance_change", "malformed", "malformed_start", "refused", "cluster_full",
      "lost_open_bottom", "erasure_row", "predecode_row", "invariant", "latency",
      "latency_short", "throughput", "throughput_short", "accuracy", "accuracy_short",
      "build_no_predecode", "build_no_erasure", "build_no_stats", "random_envelope",
      "erasure_ring_row", "erasure_flag_all", "ring_guard_erasure", "erasure_gain",
      "erasure_gain_short", "early_load_end", "early_load_reset", "early_load_distance",
      "early_load_start", "no_predecode_d17", "session_end_d17", "round_zero_meas",
      "ring_guard_decode", "early_cold", "erasure_rate_d17", "erasure_overflow",
      "erasure_gain_decided", "erasure_gain_decided_short", "lost_observable", "pair_claims",
      "pair_full", "erased_middle", "overload_no_stall", "ingress_tready_erasure",
      "pair_count_lost", "high_rate_d17", "ring_guard_growth", "ring_guard_peel",
      "ingress_tready_retire", "erasure_above_d17", "busy_early", "netlist"
  };
  foreach (names[k]) if (names[k] == name) return 1'b1;
  return stream_test(name) || capacity_test(name) || engine_test(name);
endfunction

// Random traffic settings by test name: distances, windows, stall ppm, erasures, long windows
function automatic void random_setup(string name, ref int unsigned distances[$],
                                     output int unsigned target, output int unsigned stall_ppm,
                                     output bit erasures, output bit long_windows);
  erasures = 1'b1;
  long_windows = 1'b0;
  case (name)
    "random_d3": begin
      distances = '{3};
      target = 600;
      stall_ppm = 200_000;
    end
    "random_d5": begin
      distances = '{5};
      target = 500;
      stall_ppm = 300_000;
    end
    "random_d9": begin
      distances = '{9};
      target = 500;
      stall_ppm = 100_000;
      long_windows = 1'b1;
    end
    "random_d17": begin
      distances = '{17};
      target = 400;
      stall_ppm = 200_000;
      long_windows = 1'b1;
    end
    "build_no_predecode": begin
      distances = '{5, 9, 17};
      target = 300;
      stall_ppm = 200_000;
    end
    "build_no_erasure": begin
      distances = '{3, 9};
      target = 300;
      stall_ppm = 200_000;
      erasures = 1'b0;
    end
    "build_no_stats": begin
      distances = '{3, 9};
      target = 200;
      stall_ppm = 200_000;
    end
    "random_envelope": begin
      distances = '{3, 5, 7, 9, 11, 13, 15, 17};
      target = 250;
      stall_ppm = 100_000;
    end
    default: begin
      distances = '{3, 5, 9, 17};
      target = 300;
      stall_ppm = 500_000;
    end
  endcase
endfunction

function automatic bit is_random(string name);
  return name.substr(0, 6) == "random_" || name.substr(0, 5) == "build_";
endfunction

initial begin
  int unsigned distances[$];
  int unsigned target;
  int unsigned stall_ppm;
  bit erasures;
  bit long_windows;
  wait (test_started);
  if (is_random(test_name)) begin
    random_setup(test_name, distances, target, stall_ppm, erasures, long_windows);
    test_random(distances, target, stall_ppm, erasures, long_windows,
                test_name == "random_envelope");
    if (test_name == "build_no_stats") test_no_stats();
    test_finished = 1'b1;
  end
end

initial begin
  wait (test_started);
  case (test_name)
    "latency", "latency_short": test_latency(test_name == "latency" ? 20_000 : 2_000);
    default: ;
  endcase
  if (test_name == "latency" || test_name == "latency_short") test_finished = 1'b1;
end

initial begin
  wait (test_started);
  if (test_name == "throughput" || test_name == "throughput_short") begin
    test_throughput(test_name == "throughput" ? 20_000 : 2_000);
    test_finished = 1'b1;
  end
end

initial begin
  wait (test_started);
  if (test_name == "accuracy" || test_name == "accuracy_short") begin
    test_accuracy(test_name == "accuracy" ? 20_000 : 2_000);
    test_finished = 1'b1;
  end
end

initial begin
  wait (test_started);
  if (test_name == "smoke") begin
    test_smoke();
    test_finished = 1'b1;
  end
end

initial begin
  wait (test_started);
  if (test_name == "netlist") begin
    test_netlist();
    test_finished = 1'b1;
  end
end

initial begin
  wait (test_started);
  if (test_name == "registers") begin
    test_registers();
    test_finished = 1'b1;
  end
end

initial begin
  wait (test_started);
  if (test_name == "seam") begin
    test_seam();
    test_finished = 1'b1;
  end
end

initial begin
  wait (test_started);
  if (test_name == "final_boundary") begin
    test_final_boundary();
    test_finished = 1'b1;
  end
end

initial begin
  wait (test_started);
  if (test_name == "one_round") begin
    test_one_round();
    test_finished = 1'b1;
  end
end

initial begin
  wait (test_started);
  if (test_name == "first_windows") begin
    test_first_windows();
    test_finished = 1'b1;
  end
end

initial begin
  wait (test_started);
  if (test_name == "end_on_boundary") begin
    test_end_on_boundary();
    test_finished = 1'b1;
  end
end

initial begin
  wait (test_started);
  if (test_name == "reset") begin
    test_reset();
    test_finished = 1'b1;
  end
end

initial begin
  wait (test_started);
  if (test_name == "distance_change") begin
    test_distance_change();
    test_finished = 1'b1;
  end
end

initial begin
  wait (test_started);
  if (test_name == "malformed") begin
    test_malformed();
    test_finished = 1'b1;
  end
end

initial begin
  wait (test_started);
  if (test_name == "malformed_start") begin
    test_malformed_start();
    test_finished = 1'b1;
  end
end

initial begin
  wait (test_started);
  if (test_name == "refused") begin
    test_refused();
    test_finished = 1'b1;
  end
end

initial begin
  wait (test_started);
  if (test_name == "cluster_full") begin
    test_cluster_full();
    test_finished = 1'b1;
  end
end

initial begin
  wait (test_started);
  if (test_name == "lost_open_bottom") begin
    test_lost_open_bottom();
    test_finished = 1'b1;
  end
end

initial begin
  wait (test_started);
  if (test_name == "erasure_row") begin
    test_erasure_row();
    test_finished = 1'b1;
  end
end

initial begin
  wait (test_started);
  if (test_name == "predecode_row") begin
    test_predecode_row();
    test_finished = 1'b1;
  end
end

initial begin
  wait (test_started);
  if (test_name == "invariant") begin
    test_invariant();
    test_finished = 1'b1;
  end
end

initial begin
  int unsigned distance = 9;
  bit finished;
  wait (test_started);
  void'($value$plusargs("DISTANCE=%d", distance));
  finished = 1'b1;
  case (test_name)
    "erasure_ring_row": test_erasure_ring_row();
    "erasure_flag_all": test_erasure_flag_all(1_000);
    "ring_guard_erasure": test_ring_guard_erasure();
    "erasure_gain": test_erasure_gain(distance, 20_000);
    "erasure_gain_short": test_erasure_gain(distance, distance >= 17 ? 500 : 2_000);
    "early_load_end": test_early_load_end();
    "early_load_reset": test_early_load_reset();
    "early_load_distance": test_early_load_distance();
    "early_load_start": test_early_load_start();
    "no_predecode_d17": test_no_predecode_d17(1_000);
    "session_end_d17": test_session_end_d17();
    "round_zero_meas": test_round_zero_meas();
    "ring_guard_decode": test_ring_guard_decode();
    default: finished = 1'b0;
  endcase
  if (finished) test_finished = 1'b1;
end

initial begin
  int unsigned distance = 5;
  int unsigned p_ppm = 25_000;
  int unsigned rounds = 0;
  int unsigned erase_ppm = CoveredErasurePpm;
  bit finished;
  wait (test_started);
  void'($value$plusargs("DISTANCE=%d", distance));
  void'($value$plusargs("ERASE_PPM=%d", erase_ppm));
  void'($value$plusargs("P_PPM=%d", p_ppm));
  void'($value$plusargs("ROUNDS=%d", rounds));
  finished = 1'b1;
  case (test_name)
    "early_cold": test_early_cold();
    "erasure_rate_d17": test_erasure_rate_d17(1_000, erase_ppm);
    "erasure_above_d17": test_erasure_above_d17(1_000);
    "erasure_overflow": test_erasure_overflow();
    "erasure_gain_decided": test_erasure_gain_decided(distance, p_ppm, rounds != 0 ? rounds : 20_000);
    "erasure_gain_decided_short":
    test_erasure_gain_decided(distance, p_ppm, rounds != 0 ? rounds : 2_000);
    "lost_observable": test_lost_observable();
    "pair_claims": test_pair_claims();
    "pair_full": test_pair_full();
    "erased_middle": test_erased_middle();
    default: finished = 1'b0;
  endcase
  if (finished) test_finished = 1'b1;
end

initial begin
  int unsigned p_ppm;
  int unsigned rounds = 1_000;
  int unsigned commit = 4;
  int unsigned weight = 2;
  bit finished;
  wait (test_started);
  if (!$value$plusargs("P_PPM=%d", p_ppm)) p_ppm = test_name == "high_rate_d17" ? 15_000 : 20_000;
  void'($value$plusargs("ROUNDS=%d", rounds));
  void'($value$plusargs("COMMIT=%d", commit));
  void'($value$plusargs("WEIGHT=%d", weight));
  if (weight < 2 || weight > 3) fail($sformatf("+WEIGHT=%0d, the WEIGHT register takes 2 or 3", weight));
  finished = 1'b1;
  case (test_name)
    "overload_no_stall": test_overload_no_stall(p_ppm, rounds, commit, weight);
    "ingress_tready_erasure": test_ingress_tready_erasure();
    "pair_count_lost": test_pair_count_lost();
    "high_rate_d17": test_high_rate_d17(p_ppm, rounds);
    "ring_guard_growth": test_ring_guard_phase(1'b0);
    "ring_guard_peel": test_ring_guard_phase(1'b1);
    "ingress_tready_retire": test_ingress_tready_retire();
    "busy_early": test_busy_early(1_000);
    default: finished = 1'b0;
  endcase
  if (finished) test_finished = 1'b1;
end

`include "bsq_tests_stream.svh"
`include "bsq_tests_capacity.svh"
`include "bsq_tests_engine.svh"
