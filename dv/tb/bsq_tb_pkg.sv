// Testbench helpers: random source, lattice geometry, nibble code, records
package bsq_tb_pkg;
  import bsq_pkg::*;

  typedef logic [FrameBits-1:0] frame_t;
  typedef logic [DataBits-1:0] qubits_t;

  // Random source
  // splitmix64, so a seed gives the same stream on every simulator
  class tb_rng;
    longint unsigned state;

    function new(longint unsigned seed);
      state = seed ^ 64'h5bd1_e995_2f6b_a3c1;
    endfunction

    function longint unsigned next64();
      longint unsigned z;
      state = state + 64'h9e37_79b9_7f4a_7c15;
      z = state;
      z = (z ^ (z >> 30)) * 64'hbf58_476d_1ce4_e5b9;
      z = (z ^ (z >> 27)) * 64'h94d0_49bb_1331_11eb;
      return z ^ (z >> 31);
    endfunction

    // Uniform in [0, n)
    function int unsigned below(int unsigned n);
      if (n == 0) return 0;
      return int'(next64() % longint'(n));
    endfunction

    function int unsigned range(int unsigned low, int unsigned high);
      return low + below(high - low + 1);
    endfunction

    // True with probability ppm / 1e6
    function bit chance(int unsigned ppm);
      return (next64() % 64'd1_000_000) < longint'(ppm);
    endfunction
  endclass

  // Lattice geometry
  function automatic int unsigned half_cols(int unsigned d);
    return (d - 1) / 2;
  endfunction

  function automatic int unsigned event_words(int unsigned d);
    return (d + 1 + 7) / 8;
  endfunction

  function automatic int unsigned data_words(int unsigned d);
    return (d + 1) / 2;
  endfunction

  function automatic int unsigned corner_col(bit basis, int unsigned x, int unsigned y);
    return 2 * x + 2 - ((y + basis) % 2);
  endfunction

  // Frame qubit (r, c) of a basis in the physical bit map
  function automatic int unsigned phys_bit(bit basis, int unsigned r, int unsigned c);
    return basis ? DataStride * c + r : DataStride * r + c;
  endfunction

  // Window schedule of the specification, one window a row
  typedef struct {
    int unsigned first;
    int unsigned layers;
    int unsigned commit;
    bit          final_win;
    int unsigned ready_layer;
  } win_plan_t;

  // Heavier lattice helpers are static methods, so the simulator compiles
  // them once instead of inlining them at every call.
  class lattice;
    // Frame corner (i, j) is a stabilizer of the basis; gives its x
    static function bit corner_stab(int unsigned d, bit basis, int i, int j, output int unsigned x);
      x = 0;
      if (i < 0 || i > int'(d) || j < 1 || j > int'(d) - 1) return 1'b0;
      if (((i + j + int'(basis)) % 2) != 0) return 1'b0;
      x = unsigned'(j - 2 + ((i + int'(basis)) % 2)) / 2;
      return 1'b1;
    endfunction

    static function frame_t stab_mask(int unsigned d);
      frame_t mask = '0;
      for (int unsigned y = 0; y <= d; y++)
      for (int unsigned x = 0; x < half_cols(d); x++) mask[RowStride*y+x] = 1'b1;
      return mask;
    endfunction

    // Stabilizer values of one basis for a physical error map
    static function frame_t syndrome(int unsigned d, bit basis, qubits_t errors);
      frame_t values = '0;
      for (int unsigned y = 0; y <= d; y++) begin
        for (int unsigned x = 0; x < half_cols(d); x++) begin
          int j = int'(corner_col(basis, x, y));
          bit parity = 1'b0;
          for (int dr = -1; dr <= 0; dr++) begin
            for (int dc = -1; dc <= 0; dc++) begin
              int r = int'(y) + dr;
              int c = j + dc;
              if (r >= 0 && r < int'(d) && c >= 0 && c < int'(d))
                parity ^= errors[phys_bit(basis, unsigned'(r), unsigned'(c))];
            end
          end
          values[RowStride*y+x] = parity;
        end
      end
      return values;
    endfunction

    // Stabilizers touched by a frame qubit, as a frame bit mask
    static function frame_t qubit_stabs(int unsigned d, bit basis, int unsigned r, int unsigned c);
      frame_t mask = '0;
      for (int i = int'(r); i <= int'(r) + 1; i++) begin
        for (int j = int'(c); j <= int'(c) + 1; j++) begin
          int unsigned x;
          if (corner_stab(d, basis, i, j, x)) mask[RowStride*i+x] = 1'b1;
        end
      end
      return mask;
    endfunction

    // Logical operator of a basis: frame column 0
    static function qubits_t logical_mask(int unsigned d, bit basis);
      qubits_t mask = '0;
      for (int unsigned r = 0; r < d; r++) mask[phys_bit(basis, r, 0)] = 1'b1;
      return mask;
    endfunction

    // Error chain across the patch that flips the logical: frame row 0
    static function qubits_t logical_chain(int unsigned d, bit basis);
      qubits_t chain = '0;
      for (int unsigned c = 0; c < d; c++) chain[phys_bit(basis, 0, c)] = 1'b1;
      return chain;
    endfunction

    static function qubits_t data_mask(int unsigned d);
      qubits_t mask = '0;
      for (int unsigned r = 0; r < d; r++)
      for (int unsigned c = 0; c < d; c++) mask[DataStride*r+c] = 1'b1;
      return mask;
    endfunction

    // Nibble code
    static function int unsigned max_count(logic [63:0] word);
      int unsigned count = 0;
      for (int n = 15; n >= 0; n--) begin
        if (word[4*n+:4] != 4'd0 || count == 15) break;
        count++;
      end
      return count;
    endfunction

    // Appends the code of one word with count c to a nibble queue
    static function void code_word(logic [63:0] word, int unsigned count,
                                   ref logic [3:0] nibbles[$]);
      nibbles.push_back(4'(count));
      for (int n = 15 - int'(count); n >= 0; n--) nibbles.push_back(word[4*n+:4]);
    endfunction

    // Window schedule of the specification, one window a row
    static function void plan_windows(bit session_basis, int unsigned rounds, int unsigned commit,
                                      int unsigned buffer, ref win_plan_t plan[$]);
      int unsigned start;
      int unsigned last_layer;
      int unsigned len;
      bit first_win = 1'b1;
      plan.delete();
      start = session_basis ? 0 : 1;
      last_layer = session_basis ? rounds : rounds - 1;
      forever begin
        len = (!session_basis && first_win) ? (commit + 1) / 2 : commit;
        // A regular window needs its last layer to be a round without the last-round bit
        if (start + len + buffer - 1 < rounds - 1) begin
          plan.push_back('{start, len + buffer, len, 1'b0, start + len + buffer - 1});
          start += len;
          first_win = 1'b0;
        end else begin
          if (start > last_layer) plan.push_back('{start, 0, 0, 1'b1, rounds - 1});
          else
            plan.push_back('{start, last_layer - start + 1, last_layer - start + 1, 1'b1, last_layer
                           });
          break;
        end
      end
    endfunction
  endclass

  // Space graph of one basis: stabilizers joined by the data qubits they
  // share, and boundary edges for qubits with one stabilizer. Directed tests
  // use it to place errors at chosen graph distances.
  class stab_graph;
    int unsigned d;
    bit          basis;
    int          nodes               [$];
    int          nbr[int]                [$];
    int          nbr_qubit[int]          [$];
    int          boundary_qubit[int];
    int          bdist[int];

    // Qubits are named by frame coordinates, r * DataStride + c
    function new(int unsigned distance, bit graph_basis);
      int waiting[$];
      d = distance;
      basis = graph_basis;
      for (int unsigned y = 0; y <= d; y++)
        for (int unsigned x = 0; x < half_cols(d); x++) begin
          nodes.push_back(int'(RowStride * y + x));
          nbr[int'(RowStride*y+x)] = {};
          nbr_qubit[int'(RowStride*y+x)] = {};
        end
      for (int unsigned r = 0; r < d; r++) begin
        for (int unsigned c = 0; c < d; c++) begin
          frame_t mask = lattice::qubit_stabs(d, basis, r, c);
          int ends[$];
          for (int k = 0; k < FrameBits; k++) if (mask[k]) ends.push_back(k);
          if (ends.size() == 1) begin
            if (!boundary_qubit.exists(ends[0])) boundary_qubit[ends[0]] = int'(DataStride * r + c);
          end else if (ends.size() == 2) begin
            nbr[ends[0]].push_back(ends[1]);
            nbr_qubit[ends[0]].push_back(int'(DataStride * r + c));
            nbr[ends[1]].push_back(ends[0]);
            nbr_qubit[ends[1]].push_back(int'(DataStride * r + c));
          end
        end
      end

      // Edges to the nearest boundary
      foreach (boundary_qubit[n]) begin
        bdist[n] = 1;
        waiting.push_back(n);
      end
      while (waiting.size() != 0) begin
        int n = waiting.pop_front();
        foreach (nbr[n][k]) begin
          if (!bdist.exists(nbr[n][k])) begin
            bdist[nbr[n][k]] = bdist[n] + 1;
            waiting.push_back(nbr[n][k]);
          end
        end
      end
    endfunction

    // Edges between two stabilizers, and the qubits of one shortest path
    function int distance(int from, int to, ref int path[$]);
      int seen[int];
      int waiting[$];
      bit reached = 1'b0;
      path.delete();
      seen[from] = 0;
      waiting.push_back(from);
      while (waiting.size() != 0 && !reached) begin
        int n = waiting.pop_front();
        foreach (nbr[n][k]) begin
          if (!seen.exists(nbr[n][k])) begin
            seen[nbr[n][k]] = seen[n] + 1;
            waiting.push_back(nbr[n][k]);
          end
        end
        reached = seen.exists(to);
      end
      if (!seen.exists(to)) return -1;
      for (int n = to; n != from;) begin
        int back = -1;
        int qubit = -1;
        foreach (nbr[n][k]) begin
          if (back < 0 && seen.exists(nbr[n][k]) && seen[nbr[n][k]] == seen[n] - 1) begin
            back  = nbr[n][k];
            qubit = nbr_qubit[n][k];
          end
        end
        path.push_back(qubit);
        n = back;
      end
      return seen[to];
    endfunction

    // Qubits of a shortest path from a stabilizer through the boundary
    function void boundary_path(int from, ref int path[$]);
      int n = from;
      path.delete();
      while (bdist[n] > 1) begin
        foreach (nbr[n][k]) begin
          if (bdist[nbr[n][k]] == bdist[n] - 1) begin
            path.push_back(nbr_qubit[n][k]);
            n = nbr[n][k];
            break;
          end
        end
      end
      path.push_back(boundary_qubit[n]);
    endfunction

    function bit adjacent(int a, int b);
      foreach (nbr[a][k]) if (nbr[a][k] == b) return 1'b1;
      return 1'b0;
    endfunction
  endclass

  // Phenomenological noise on one patch. Each data qubit flips with
  // p_data_ppm per round in each error type, each measurement with p_meas_ppm,
  // and an erased qubit takes a random error of each type.
  class tb_noise;
    tb_rng       rng;
    int unsigned p_data_ppm           = 0;
    int unsigned p_meas_ppm           = 0;
    int unsigned p_erase_ppm          = 0;
    bit          shrink_codes         = 1'b0;
    bit          flag_errors          = 1'b0;
    bit          erase_random         = 1'b1;
    bit          zero_after_empty     = 1'b0;

    int unsigned d                    = 3;
    bit          basis                = 1'b0;
    int unsigned round_index          = 0;
    bit          logical_in           = 1'b0;
    qubits_t     errors          [2];
    qubits_t     errors_seen     [2];
    frame_t      measured        [2];
    frame_t      gauge;

    // Directed extras for the next round or readout, cleared after use
    qubits_t     inject          [2];
    frame_t      inject_meas     [2];
    qubits_t     inject_erase;

    // Counts of the words of the next packet, -1 for the largest, used once
    int          count_plan      [$];

    function new(tb_rng rng);
      this.rng = rng;
      clear_injections();
    endfunction

    function void clear_injections();
      inject[0] = '0;
      inject[1] = '0;
      inject_meas[0] = '0;
      inject_meas[1] = '0;
      inject_erase = '0;
    endfunction

    // The other basis starts from random stabilizer values (gauge)
    function void open(int unsigned distance, bit session_basis);
      d = distance;
      basis = session_basis;
      round_index = 0;
      logical_in = rng.next64() & 1;
      for (int b = 0; b < 2; b++) begin
        errors[b] = '0;
        errors_seen[b] = '0;
        measured[b] = '0;
      end
      gauge = {16'(rng.next64()), rng.next64(), rng.next64()} & lattice::stab_mask(d);
    endfunction

    function qubits_t random_flips(int unsigned ppm);
      qubits_t flips = '0;
      if (ppm == 0) return flips;
      for (int unsigned r = 0; r < d; r++)
      for (int unsigned c = 0; c < d; c++) flips[DataStride*r+c] = rng.chance(ppm);
      return flips;
    endfunction

    function frame_t random_meas(int unsigned ppm);
      frame_t flips = '0;
      if (ppm == 0) return flips;
      for (int unsigned y = 0; y <= d; y++)
      for (int unsigned x = 0; x < half_cols(d); x++) flips[RowStride*y+x] = rng.chance(ppm);
      return flips;
    endfunction

    // Events of one round, as sent (first round of the other basis random)
    // With flag_errors every data error of the round is also sent as an
    // erasure flag. The draws do not depend on it, so one seed gives the same
    // errors flagged and unflagged. With erase_random clear an erased qubit
    // keeps exactly the errors injected on it, for directed cases.
    function void make_round(output frame_t events[2], output qubits_t erased);
      qubits_t flips;
      qubits_t data_flips[2];
      erased = random_flips(p_erase_ppm) | inject_erase;
      for (int b = 0; b < 2; b++) begin
        data_flips[b] = random_flips(p_data_ppm) ^ inject[b];
        flips = data_flips[b];
        if (erase_random) flips ^= erased & random_flips(500_000);
        errors[b] ^= flips;
        if (round_index > 0 || b == int'(basis)) errors_seen[b] ^= flips;
      end
      if (flag_errors) erased |= data_flips[0] | data_flips[1];
      for (int b = 0; b < 2; b++) begin
        frame_t value = lattice::syndrome(d, b[0], errors[b]);
        value ^= random_meas(p_meas_ppm) ^ inject_meas[b];
        if (b != int'(basis)) value ^= gauge;
        events[b]   = value ^ measured[b];
        measured[b] = value;
      end
      clear_injections();
      round_index++;
    endfunction

    // Readout of the session basis after one more round of data errors
    function qubits_t make_readout(output bit raw, output frame_t final_layer);
      qubits_t readout;
      qubits_t flips = random_flips(p_data_ppm) ^ inject[basis];
      errors[basis] ^= flips;
      errors_seen[basis] ^= flips;
      clear_injections();
      readout = errors[basis];
      if (logical_in) readout ^= lattice::logical_chain(d, basis);
      raw = ^(readout & lattice::logical_mask(d, basis));
      final_layer = measured[basis] ^ lattice::syndrome(d, basis, errors[basis]);
      return readout;
    endfunction

    // With zero_after_empty the words after the leading zero words take
    // count 0, the longest code, behind a run of two-nibble codes
    function void code_words(logic [63:0] words[$], ref logic [3:0] nibbles[$]);
      bit leading = 1'b1;
      foreach (words[k]) begin
        int unsigned count = lattice::max_count(words[k]);
        if (words[k] != 64'h0) leading = 1'b0;
        if (shrink_codes) count = rng.below(count + 1);
        if (zero_after_empty && !leading) count = 0;
        if (k < count_plan.size() && count_plan[k] >= 0 && count_plan[k] < int'(count))
          count = count_plan[k];
        lattice::code_word(words[k], count, nibbles);
      end
      count_plan.delete();
    endfunction

    function void syndrome_words(frame_t events[2], qubits_t erased, bit with_erasure,
                                 ref logic [63:0] words[$]);
      for (int b = 0; b < 2; b++)
      for (int unsigned k = 0; k < event_words(d); k++) words.push_back(events[b][64*k+:64]);
      if (with_erasure)
        for (int unsigned k = 0; k < data_words(d); k++) words.push_back(erased[64*k+:64]);
    endfunction
  endclass

  // Parsed output record
  typedef struct {
    logic [63:0] header;
    logic [63:0] status;
    logic [63:0] body[$];
    logic [20:0] edges[$];
    qubits_t     frame_bits;
    int unsigned beats;
    longint      done_cycle;
    longint      offer_cycle;
  } record_t;

  function automatic int unsigned rec_type(logic [63:0] h);
    return h[63:62];
  endfunction
  function automatic bit rec_basis(logic [63:0] h);
    return h[61];
  endfunction
  function automatic bit rec_final(logic [63:0] h);
    return h[60];
  endfunction
  function automatic bit rec_sbasis(logic [63:0] h);
    return h[59];
  endfunction
  function automatic int unsigned rec_layers(logic [63:0] h);
    return h[58:53];
  endfunction
  function automatic int unsigned rec_commit(logic [63:0] h);
    return h[52:47];
  endfunction
  function automatic int unsigned rec_index(logic [63:0] h);
    return h[46:32];
  endfunction
  function automatic int unsigned rec_first(logic [63:0] h);
    return h[31:16];
  endfunction
  function automatic int unsigned rec_seq(logic [63:0] h);
    return h[15:0];
  endfunction

  function automatic int unsigned st_length(logic [63:0] s);
    return s[63:48];
  endfunction
  function automatic int unsigned st_edges(logic [63:0] s);
    return s[47:32];
  endfunction
  function automatic bit st_late(logic [63:0] s);
    return s[11];
  endfunction
  function automatic bit st_obs_valid(logic [63:0] s);
    return s[10];
  endfunction
  function automatic bit st_obs(logic [63:0] s);
    return s[9];
  endfunction
  function automatic bit st_parity(logic [63:0] s);
    return s[8];
  endfunction
  function automatic int unsigned st_reason(logic [63:0] s);
    return s[7:4];
  endfunction
  function automatic bit st_lost(logic [63:0] s);
    return s[0];
  endfunction

  // One session as the testbench tracks it
  class tb_session;
    int                 id;
    int unsigned        d;
    bit                 basis;
    int unsigned        rounds;
    int unsigned        commit;
    int unsigned        buffer;
    bit                 edge_list                   = 1'b1;
    bit                 strict                      = 1'b0;
    bit                 check_other                 = 1'b0;
    bit                 tainted                     = 1'b0;
    bit                 tainted_round[int];
    win_plan_t          plan               [2] [$];
    int unsigned        seen               [2];
    bit                 any_lost           [2];
    bit                 open_bottom        [2];
    frame_t             carry              [2];
    qubits_t            frame_total        [2];
    bit                 parity_total       [2];
    bit                 envelope                    = 1'b0;
    int unsigned        outcome            [2] [$];
    int                 record_seq         [2] [$];
    longint             latency            [2] [$];
    logic        [20:0] first_edges        [2] [$];
    record_t            records            [2] [$];

    function new(int id, int unsigned d, bit basis, int unsigned rounds, int unsigned commit,
                 int unsigned buffer);
      this.id = id;
      this.d = d;
      this.basis = basis;
      this.rounds = rounds;
      this.commit = commit;
      this.buffer = buffer;
      for (int b = 0; b < 2; b++) begin
        lattice::plan_windows(b == int'(basis), rounds, commit, buffer, plan[b]);
        seen[b] = 0;
        any_lost[b] = 1'b0;
        open_bottom[b] = (b != int'(basis));
        carry[b] = '0;
        frame_total[b] = '0;
        parity_total[b] = 1'b0;
      end
    endfunction

    function automatic int unsigned windows();
      return plan[0].size() + plan[1].size();
    endfunction
  endclass

  // Operating envelope of the decoding algorithm specification: the settings
  // at which no window may be lost to the ring guard or the queue. The
  // erasure limit is the rate the cluster table covers at d = 17, p = 1 %.
  localparam int unsigned EnvelopeErasurePpm = 5_000;
  // Erasure flags the default capacities cover at d = 17, p = 1 %
  localparam int unsigned CoveredErasurePpm = 1_000;

  typedef struct {
    int unsigned d;
    int unsigned commit;
    int unsigned buffer;
    int unsigned p_data_ppm;
    int unsigned p_meas_ppm;
    int unsigned p_erase_ppm;
    bit          flag_errors;
    int unsigned space_weight;
    int unsigned time_weight;
    int unsigned period;
    int unsigned stall_ppm;
  } traffic_t;

  function automatic bit inside_envelope(traffic_t t);
    int unsigned erase_ppm = t.p_erase_ppm + (t.flag_errors ? 2 * t.p_data_ppm : 0);
    return t.d >= 3 && t.d <= 17 && t.d % 2 == 1 && t.commit >= t.d && t.buffer >= t.d &&
        t.buffer <= t.commit && t.commit + t.buffer <= WindowSumMax && t.p_data_ppm <= 10_000 &&
        t.p_meas_ppm <= 10_000 && erase_ppm <= EnvelopeErasurePpm && t.space_weight <= 2 &&
        t.time_weight <= 2 && t.period >= 600 && t.stall_ppm <= 500_000;
  endfunction

  // APB access with its expected outcome
  typedef enum int {
    ExpectOk,
    ExpectValue,
    ExpectError
  } expect_e;

  class apb_request;
    bit             write;
    logic    [11:0] addr;
    logic    [31:0] data;
    logic    [ 3:0] strb;
    expect_e        expect_kind;
    logic    [31:0] expected;
    string          what;
    logic    [31:0] rdata;
    bit             err;
    int             waits;
    bit             done         = 1'b0;

    function new(bit write, logic [11:0] addr, logic [31:0] data, logic [3:0] strb,
                 expect_e expect_kind, logic [31:0] expected = 0, string what = "");
      this.write = write;
      this.addr = addr;
      this.data = data;
      this.strb = strb;
      this.expect_kind = expect_kind;
      this.expected = expected;
      this.what = what;
    endfunction
  endclass

  // Register map
  localparam logic [11:0] RegId = 12'h000;
  localparam logic [11:0] RegCtrl = 12'h004;
  localparam logic [11:0] RegDistance = 12'h008;
  localparam logic [11:0] RegBasis = 12'h00C;
  localparam logic [11:0] RegCommit = 12'h010;
  localparam logic [11:0] RegBuffer = 12'h014;
  localparam logic [11:0] RegWeight = 12'h018;
  localparam logic [11:0] RegLatBound = 12'h01C;
  localparam logic [11:0] RegFault = 12'h020;
  localparam logic [11:0] RegIrqEn = 12'h024;
  localparam logic [11:0] RegStatus = 12'h028;
  localparam logic [11:0] RegLatMax = 12'h02C;
  localparam logic [11:0] RegLatLast = 12'h030;
  localparam logic [11:0] RegLateCount = 12'h034;
  localparam logic [11:0] RegWindows = 12'h040;
  localparam logic [11:0] RegLost = 12'h044;
  localparam logic [11:0] RegDefects = 12'h048;
  localparam logic [11:0] RegPairs = 12'h04C;
  localparam logic [11:0] RegGrowthSteps = 12'h050;
  localparam logic [11:0] RegBusy = 12'h054;
  localparam logic [11:0] RegStalls = 12'h058;
  localparam logic [11:0] RegCycles = 12'h05C;

  // Fault bits
  localparam int unsigned FaultMalformed = 0;
  localparam int unsigned FaultRefused = 1;
  localparam int unsigned FaultClusters = 2;
  localparam int unsigned FaultFrontier = 3;
  localparam int unsigned FaultErasure = 4;
  localparam int unsigned FaultRingGuard = 5;
  localparam int unsigned FaultLate = 6;

  // Error layouts of the engine tests. Every group of errors (a pair, a
  // lone defect, an erased edge) keeps its vertices one edge clear of the
  // vertices of every other group, so it forms its own cluster unless a test
  // places it within reach of another on purpose. Layer numbers are rounds.
  typedef struct {
    int unsigned round;
    bit          meas;
    bit          erase;
    int          qubit;
    int          stab;
  } layout_error_t;

  typedef enum int {
    GroupTimePair,
    GroupSpacePair,
    GroupErasedPair,
    GroupErasedEdge,
    GroupTouchingErased,
    GroupTouchingBoundary,
    GroupFarSpace,
    GroupFarTime,
    GroupFarMixed,
    GroupBoundarySingle,
    GroupLone
  } group_e;

  class pair_layout;
    stab_graph     graph;
    tb_rng         rng;
    int unsigned   d;
    int            first_layer;
    int            last_layer;
    layout_error_t errors          [$];
    bit            used[int];
    int            defect_layer    [$];
    int            defect_stab     [$];
    group_e        group_kind      [$];
    int            group_layer     [$];
    int            group_stab      [$];
    int            away_space[int];
    int            away_layer           = 0;
    int            away_reach           = 0;

    function new(int unsigned distance, bit basis, int first, int last, longint unsigned seed);
      d = distance;
      graph = new(distance, basis);
      rng = new(seed);
      first_layer = first;
      last_layer = last;
    endfunction

    function int key(int layer, int stab);
      return layer * int'(FrameBits) + stab;
    endfunction

    function bit at_side(int stab);
      return graph.boundary_qubit.exists(stab) || stab < int'(RowStride) ||
          stab / int'(RowStride) == int'(d);
    endfunction

    // A vertex may join a new group when it and its neighbours are clear
    function bit free(int layer, int stab);
      int dt = layer > away_layer ? layer - away_layer : away_layer - layer;
      if (layer < first_layer || layer > last_layer) return 1'b0;
      if (used.exists(
              key(layer, stab)
          ) || used.exists(
              key(layer - 1, stab)
          ) || used.exists(
              key(layer + 1, stab)
          ))
        return 1'b0;
      foreach (graph.nbr[stab][k]) if (used.exists(key(layer, graph.nbr[stab][k]))) return 1'b0;
      if (away_reach > 0 && away_space[stab] + dt < away_reach) return 1'b0;
      return 1'b1;
    endfunction

    function void take(int layer, int stab);
      used[key(layer, stab)] = 1'b1;
    endfunction

    function void defect(int layer, int stab);
      take(layer, stab);
      defect_layer.push_back(layer);
      defect_stab.push_back(stab);
    endfunction

    function void add_error(int round, bit meas, bit erase, int qubit, int stab);
      errors.push_back('{unsigned'(round), meas, erase, qubit, stab});
    endfunction

    function void note(group_e kind, int layer, int stab);
      group_kind.push_back(kind);
      group_layer.push_back(layer);
      group_stab.push_back(stab);
    endfunction

    // Later groups stay at least reach edges (space plus time) from a vertex
    function void keep_away(int layer, int stab, int reach);
      int path[$];
      away_layer = layer;
      away_reach = reach;
      foreach (graph.nodes[k])
      away_space[graph.nodes[k]] = graph.distance(stab, graph.nodes[k], path);
    endfunction

    // Adjacent pairs
    function bit time_pair(int r, int n);
      if (!free(r, n) || !free(r + 1, n)) return 1'b0;
      defect(r, n);
      defect(r + 1, n);
      add_error(r, 1'b1, 1'b0, 0, n);
      note(GroupTimePair, r, n);
      return 1'b1;
    endfunction

    function bit space_pair(int r, int n, int k, bit erased);
      int m = graph.nbr[n][k];
      int q = graph.nbr_qubit[n][k];
      if (!free(r, n) || !free(r, m)) return 1'b0;
      defect(r, n);
      defect(r, m);
      add_error(r, 1'b0, 1'b0, q, 0);
      if (erased) add_error(r, 1'b0, 1'b1, q, 0);
      note(erased ? GroupErasedPair : GroupSpacePair, r, n);
      return 1'b1;
    endfunction

    // An erased qubit without an error gives two vertices and no defect
    function bit erased_edge(int r, int n, int k);
      int m = graph.nbr[n][k];
      if (!free(r, n) || !free(r, m)) return 1'b0;
      take(r, n);
      take(r, m);
      add_error(r, 1'b0, 1'b1, graph.nbr_qubit[n][k], 0);
      note(GroupErasedEdge, r, n);
      return 1'b1;
    endfunction

    // A space pair (slot k of n) or a time pair (k < 0) whose vertex n also
    // has its edge to neighbour j erased, or its boundary edge when j < 0
    function bit touching_erased(int r, int n, int k, int j);
      int m;
      if (k >= 0 && j == k) return 1'b0;
      if (j < 0 && !graph.boundary_qubit.exists(n)) return 1'b0;
      if (!free(r, n)) return 1'b0;
      if (k >= 0) begin
        m = graph.nbr[n][k];
        if (!free(r, m)) return 1'b0;
      end else if (!free(r + 1, n)) return 1'b0;
      if (j >= 0 && !free(r, graph.nbr[n][j])) return 1'b0;
      defect(r, n);
      if (k >= 0) begin
        defect(r, m);
        add_error(r, 1'b0, 1'b0, graph.nbr_qubit[n][k], 0);
      end else begin
        defect(r + 1, n);
        add_error(r, 1'b1, 1'b0, 0, n);
      end
      if (j >= 0) begin
        take(r, graph.nbr[n][j]);
        add_error(r, 1'b0, 1'b1, graph.nbr_qubit[n][j], 0);
      end else add_error(r, 1'b0, 1'b1, graph.boundary_qubit[n], 0);
      note(j >= 0 ? GroupTouchingErased : GroupTouchingBoundary, r, n);
      return 1'b1;
    endfunction

    // Two defects two edges apart: in space, in time, or one of each
    function bit far_space(int r, int n, int k, int k2);
      int m = graph.nbr[n][k];
      int p;
      if (k2 >= graph.nbr[m].size()) return 1'b0;
      p = graph.nbr[m][k2];
      if (p == n || graph.adjacent(n, p)) return 1'b0;
      if (!free(r, n) || !free(r, m) || !free(r, p)) return 1'b0;
      defect(r, n);
      take(r, m);
      defect(r, p);
      add_error(r, 1'b0, 1'b0, graph.nbr_qubit[n][k], 0);
      add_error(r, 1'b0, 1'b0, graph.nbr_qubit[m][k2], 0);
      note(GroupFarSpace, r, n);
      return 1'b1;
    endfunction

    function bit far_time(int r, int n);
      if (!free(r, n) || !free(r + 1, n) || !free(r + 2, n)) return 1'b0;
      defect(r, n);
      take(r + 1, n);
      defect(r + 2, n);
      add_error(r, 1'b1, 1'b0, 0, n);
      add_error(r + 1, 1'b1, 1'b0, 0, n);
      note(GroupFarTime, r, n);
      return 1'b1;
    endfunction

    function bit far_mixed(int r, int n, int k);
      int m = graph.nbr[n][k];
      if (!free(r, n) || !free(r, m) || !free(r + 1, m)) return 1'b0;
      defect(r, n);
      take(r, m);
      defect(r + 1, m);
      add_error(r, 1'b0, 1'b0, graph.nbr_qubit[n][k], 0);
      add_error(r, 1'b1, 1'b0, 0, m);
      note(GroupFarMixed, r, n);
      return 1'b1;
    endfunction

    // One defect at a side boundary, from an error on its boundary qubit
    function bit boundary_single(int r, int n);
      if (!graph.boundary_qubit.exists(n) || !free(r, n)) return 1'b0;
      defect(r, n);
      add_error(r, 1'b0, 1'b0, graph.boundary_qubit[n], 0);
      note(GroupBoundarySingle, r, n);
      return 1'b1;
    endfunction

    // A chain from n to its nearest side boundary leaves one defect at n.
    // The stabilizers along the chain are kept clear, so that no later group
    // cancels one of its errors.
    function bit lone(int r, int n);
      int path[$];
      int stops[$];
      int at = n;
      if (!free(r, n)) return 1'b0;
      graph.boundary_path(n, path);
      foreach (path[k]) begin
        foreach (graph.nbr[at][i]) begin
          if (graph.nbr_qubit[at][i] == path[k]) begin
            at = graph.nbr[at][i];
            break;
          end
        end
        if (at != n && !free(r, at)) return 1'b0;
        stops.push_back(at);
      end
      foreach (path[k]) begin
        take(r, stops[k]);
        add_error(r, 1'b0, 1'b0, path[k], 0);
      end
      defect(r, n);
      note(GroupLone, r, n);
      return 1'b1;
    endfunction

    // One group of a kind at (r, n), its slots drawn at random
    function bit place(group_e kind, int r, int n);
      int k = int'(rng.below(graph.nbr[n].size()));
      int j = int'(rng.below(graph.nbr[n].size()));
      bit as_time = rng.below(2) == 0;
      case (kind)
        GroupTimePair: return time_pair(r, n);
        GroupSpacePair: return space_pair(r, n, k, 1'b0);
        GroupErasedPair: return space_pair(r, n, k, 1'b1);
        GroupErasedEdge: return erased_edge(r, n, k);
        GroupTouchingErased: return touching_erased(r, n, as_time ? -1 : k, j);
        GroupTouchingBoundary: return touching_erased(r, n, as_time ? -1 : k, -1);
        GroupFarSpace: return far_space(r, n, k, int'(rng.below(4)));
        GroupFarTime: return far_time(r, n);
        GroupFarMixed: return far_mixed(r, n, k);
        GroupBoundarySingle: return boundary_single(r, n);
        default: return lone(r, n);
      endcase
    endfunction

    function void shuffled(ref int order[$]);
      order = graph.nodes;
      for (int i = order.size() - 1; i > 0; i--) begin
        int j = int'(rng.below(unsigned'(i + 1)));
        int swap = order[i];
        order[i] = order[j];
        order[j] = swap;
      end
    endfunction

    // Up to count groups of a kind in every step-th layer from first to last
    function int fill(group_e kind, int count, int first = -1, int last = -1, int step = 1);
      int made = 0;
      if (first < 0) first = first_layer;
      if (last < 0) last = last_layer;
      for (int r = first; r <= last; r += step) begin
        int order[$];
        int placed = 0;
        shuffled(order);
        foreach (order[i]) begin
          if (placed >= count) break;
          if (place(kind, r, order[i])) placed++;
        end
        made += placed;
      end
      return made;
    endfunction

    // Up to count groups of a kind on stabilizers at a side boundary or in
    // the first or last row, in random layers
    function int fill_sides(group_e kind, int count);
      int made = 0;
      int order[$];
      shuffled(order);
      foreach (order[i]) begin
        int r = first_layer + int'(rng.below(unsigned'(last_layer - first_layer)));
        if (made >= count) break;
        if (at_side(order[i]) && place(kind, r, order[i])) made++;
      end
      return made;
    endfunction

    // Up to count adjacent pairs whose first vertex lies reach edges from
    // stabilizer n in layer r
    function int fill_near(int r, int n, int reach, int count);
      int made = 0;
      int path[$];
      int order[$];
      shuffled(order);
      foreach (order[i]) begin
        if (made >= count) break;
        if (graph.distance(n, order[i], path) != reach) continue;
        if (rng.below(
                2
            ) == 0 ? time_pair(
                r, order[i]
            ) : space_pair(
                r, order[i], int'(rng.below(graph.nbr[order[i]].size())), 1'b0
            ))
          made++;
      end
      return made;
    endfunction

    // Stabilizers at a given distance from the side boundaries, in random order
    function void at_depth(int depth, ref int found[$]);
      int order[$];
      found.delete();
      shuffled(order);
      foreach (order[i]) if (graph.bdist[order[i]] == depth) found.push_back(order[i]);
    endfunction

    function int defects_in(int first, int last);
      int count = 0;
      foreach (defect_layer[k]) if (defect_layer[k] >= first && defect_layer[k] <= last) count++;
      return count;
    endfunction

    function int groups_in(group_e kind, int first, int last);
      int count = 0;
      foreach (group_kind[k])
      if (group_kind[k] == kind && group_layer[k] >= first && group_layer[k] <= last) count++;
      return count;
    endfunction
  endclass

endpackage
