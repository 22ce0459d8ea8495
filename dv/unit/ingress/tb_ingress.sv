// Unit testbench of bsq_ingress with its own packet encoder and ingress model

module tb_ingress;
  import bsq_pkg::*;

  localparam cfg_t Cfg = CfgDefault;
  localparam bit ErasureOn = Cfg.erasure;
  localparam int Slots = RingSlots;
  localparam int RoundPeriod = 600;

  // Clock, reset and shared inputs
  logic clk = 1'b0;
  always #1 clk = ~clk;

  logic                      rst_n;
  logic                      init_done;
  logic         [ TimeW-1:0] now;
  sess_cfg_t                 reg_cfg;
  logic                      s_tvalid;
  logic                      s_tready;
  logic         [      63:0] s_tdata;
  logic                      s_tlast;
  logic         [TuserW-1:0] s_tuser;
  logic                      begin_valid;
  logic                      begin_ready;
  round_begin_t              round_begin;
  logic                      word_valid;
  logic                      word_ready;
  ev_word_t                  word;
  logic                      ers_word_valid;
  ers_word_t                 ers_word;
  logic                      round_valid;
  logic                      round_ready;
  round_evt_t                round_evt;
  logic                      session_open;
  event_t                    events;

  bsq_ingress #(
      .Cfg(Cfg)
  ) dut (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .init_done_i     (init_done),
      .now_i           (now),
      .reg_cfg_i       (reg_cfg),
      .s_tvalid_i      (s_tvalid),
      .s_tready_o      (s_tready),
      .s_tdata_i       (s_tdata),
      .s_tlast_i       (s_tlast),
      .s_tuser_i       (s_tuser),
      .begin_valid_o   (begin_valid),
      .begin_ready_i   (begin_ready),
      .begin_o         (round_begin),
      .word_valid_o    (word_valid),
      .word_ready_i    (word_ready),
      .word_o          (word),
      .ers_word_valid_o(ers_word_valid),
      .ers_word_o      (ers_word),
      .round_valid_o   (round_valid),
      .round_ready_i   (round_ready),
      .round_o         (round_evt),
      .session_open_o  (session_open),
      .event_o         (events)
  );

  // The cycle counter of the DUT wraps, so the round period is timed by our own
  int cycle = 0;

  always @(posedge clk) begin
    now   <= now + 1'b1;
    cycle <= cycle + 1;
  end

  // Random numbers: xorshift64, one generator for stimulus and one for sinks
  longint unsigned stim_state = 64'h0123_4567_89ab_cdef;
  longint unsigned sink_state = 64'h0fed_cba9_8765_4321;

  function automatic longint unsigned next_random(ref longint unsigned state);
    state ^= state << 13;
    state ^= state >> 7;
    state ^= state << 17;
    return state;
  endfunction

  function automatic int unsigned stim(int unsigned range);
    return int'(next_random(stim_state) % longint'(range));
  endfunction

  function automatic int unsigned sink(int unsigned range);
    return int'(next_random(sink_state) % longint'(range));
  endfunction

  function automatic logic [63:0] stim64();
    return next_random(stim_state);
  endfunction

  function automatic void fail(string msg);
    $display("[%0t] ERROR: %s", $time, msg);
    $fatal(1, "TEST FAILED");
  endfunction

  // Stimulus beats
  typedef struct {
    logic [63:0] data;
    logic        last;
    logic [3:0]  user;
    int          gap;
    bit          switch_cfg;
    sess_cfg_t   new_cfg;
  } tx_beat_t;

  tx_beat_t tx_q                   [ $];
  tx_beat_t drv_cur;
  bit       drv_busy;
  int       last_packet_beats;

  // Stimulus coverage
  int       count_seen             [16];
  int       split_codes;
  int       last_nibble_full_codes;

  // Packet encoder. Each word is a count nibble c and the low 16 - c nibbles
  // of the word. A forced count of -1 picks a random legal count.
  localparam int Normal = 0;
  localparam int Short = 1;
  localparam int Long = 2;

  function automatic int leading_zero_nibbles(logic [63:0] w);
    for (int i = 15; i >= 0; i--) if (w[4*i+:4] != 4'd0) return 15 - i;
    return 16;
  endfunction

  function automatic void encode_packet(input logic [63:0] words[$], input logic [3:0] user,
                                        input int count_mode, input int forced[$],
                                        input int variant, input int gap, input int short_drop = 1);
    logic [3:0] nibbles[$];
    int words_sent = words.size();
    int beats;
    if (variant == Short) words_sent = words_sent - short_drop;
    if (words_sent < 0) words_sent = 0;
    for (int n = 0; n < words_sent; n++) begin
      int limit = leading_zero_nibbles(words[n]);
      int c;
      int pos = nibbles.size() % 16;
      if (limit > 15) limit = 15;
      if (n < forced.size() && forced[n] >= 0) c = forced[n];
      else if (count_mode == 1) c = limit;
      else if (count_mode == 2) c = 0;
      else c = int'(stim(limit + 1));
      if (c > limit) fail("encoder: forced count too large");
      count_seen[c]++;
      if (pos + 17 - c > 16) split_codes++;
      if (pos == 15 && c == 0) last_nibble_full_codes++;
      nibbles.push_back(4'(c));
      for (int i = 15 - c; i >= 0; i--) nibbles.push_back(words[n][4*i+:4]);
    end
    // A short packet is padded with zero nibbles, each of which reads as a
    // full-length code that cannot fit before TLAST.
    while (nibbles.size() % 16 != 0 || nibbles.size() == 0) begin
      nibbles.push_back((variant == Short) ? 4'd0 : 4'(stim(16)));
    end
    beats = nibbles.size() / 16;
    if (variant == Long) begin
      int extra = 1 + int'(stim(2));
      for (int i = 0; i < 16 * extra; i++) nibbles.push_back(4'(stim(16)));
      beats += extra;
    end
    last_packet_beats = beats;
    for (int b = 0; b < beats; b++) begin
      tx_beat_t beat;
      for (int i = 0; i < 16; i++) beat.data[63-4*i-:4] = nibbles[16*b+i];
      beat.last = b == beats - 1;
      beat.user = (b == 0) ? user : 4'(stim(16));
      beat.gap = (b == 0) ? gap : 0;
      beat.switch_cfg = 1'b0;
      beat.new_cfg = '0;
      tx_q.push_back(beat);
    end
  endfunction

  // Random words with a random number of leading zero nibbles
  function automatic logic [63:0] random_word();
    int zeros = int'(stim(17));
    logic [63:0] w = stim64();
    if (zeros == 16) return 64'd0;
    return w & (64'hffff_ffff_ffff_ffff >> (4 * zeros));
  endfunction

  function automatic logic [63:0] erasure_word(int density, bit whole_row, int d);
    logic [63:0] w = '0;
    for (int i = 0; i < 64; i++) if (int'(stim(1000)) < density) w[i] = 1'b1;
    if (whole_row) for (int c = 0; c < d; c++) w[c] = 1'b1;
    return w;
  endfunction

  int ers_density = 30;

  task automatic send_syndrome(int d, bit start, bit last, bit erasure, int variant, int gap,
                               int count_mode = 0, bit whole_row = 0);
    logic [63:0] words[$];
    int forced[$];
    int event_words = (d + 8) / 8;
    int data_words = (d + 1) / 2;
    logic [3:0] user = {erasure, last, start, 1'b0};
    for (int i = 0; i < 2 * event_words; i++) words.push_back(random_word());
    if (erasure) begin
      for (int i = 0; i < data_words; i++) begin
        words.push_back(erasure_word(ers_density, whole_row && i == data_words / 2, d));
      end
    end
    encode_packet(words, user, count_mode, forced, variant, gap);
  endtask

  task automatic send_readout(int d, int variant, int gap, bit erasure_bit = 0, int count_mode = 0);
    logic [63:0] words[$];
    int forced[$];
    for (int i = 0; i < (d + 1) / 2; i++) words.push_back(stim64());
    // The session-start and last-round bits mean nothing on a readout
    encode_packet(words, {erasure_bit, 2'(stim(4)), 1'b1}, count_mode, forced, variant, gap);
  endtask

  task automatic send_session(int rounds, int d, int gap, bit erasure, int count_mode = 0);
    for (int r = 0; r < rounds; r++) begin
      send_syndrome(d, r == 0, r == rounds - 1, erasure && stim(2) == 0, Normal, gap, count_mode);
    end
    send_readout(d, Normal, gap, 0, count_mode);
  endtask

  // Every word of the packet coded with count c, so each costs 68 - 4c bits
  task automatic send_fixed_count(int d, bit start, bit last, bit erasure, int c, int gap,
                                  bit readout = 0);
    logic [63:0] words[$];
    int forced[$];
    int total = readout ? (d + 1) / 2 : 2 * ((d + 8) / 8) + (erasure ? (d + 1) / 2 : 0);
    for (int i = 0; i < total; i++) begin
      words.push_back(stim64() & (64'hffff_ffff_ffff_ffff >> (4 * c)));
      forced.push_back(c);
    end
    encode_packet(words, readout ? 4'b0001 : {erasure, last, start, 1'b0}, 0, forced, Normal, gap);
  endtask

  // Words of a packet, each coded with its own count and as long as that
  // count allows
  function automatic int packet_words(int d, bit readout, bit erasure);
    return readout ? (d + 1) / 2 : 2 * ((d + 8) / 8) + (erasure ? (d + 1) / 2 : 0);
  endfunction

  task automatic send_counts(bit readout, bit start, bit last, bit erasure, int counts[$], int gap);
    logic [63:0] words[$];
    foreach (counts[i]) words.push_back(stim64() & (64'hffff_ffff_ffff_ffff >> (4 * counts[i])));
    encode_packet(words, readout ? 4'b0001 : {erasure, last, start, 1'b0}, 0, counts, Normal, gap);
  endtask

  // Short codes first, long codes after: k codes of 2 nibbles with extra
  // nibbles spread over them, then count 0 (17 nibbles) to the end
  function automatic void short_first(int total, int k, int extra, output int counts[$]);
    counts.delete();
    for (int i = 0; i < total; i++) begin
      if (i < k) counts.push_back(15 - extra / k - int'(i < extra % k));
      else counts.push_back(0);
    end
  endfunction

  function automatic void random_counts(int total, output int counts[$]);
    counts.delete();
    for (int i = 0; i < total; i++) begin
      automatic int pick = int'(stim(10));
      counts.push_back((pick < 3) ? 15 : (pick < 6) ? 0 : int'(stim(16)));
    end
  endfunction

  // Next packet one round period after the start of the last one
  function automatic int period_gap();
    return RoundPeriod - last_packet_beats;
  endfunction

  // Ingress model
  typedef enum int {
    MIdle,
    MOpen,
    MWait,
    MRefusedOpen,
    MRefusedWait
  } model_state_e;

  class expected_round;
    int               round;
    int               slot;
    bit               readout;
    bit               session_start;
    bit               last_round;
    bit               tainted;
    bit               session_tainted;
    bit               raw_observable;
    int               arrival;
    sess_cfg_t        cfg;
    logic      [63:0] frame           [2] [3];
    bit               check           [2];
    int               ers_slot;
    bit               erasure;
    logic      [63:0] ers_words       [$];
    bit               ers_prefix;
  endclass

  expected_round        exp_q               [$];
  model_state_e         m_state;
  sess_cfg_t            m_cfg;
  bit                   m_taint;
  int                   m_round;
  int                   m_slot;
  int                   m_ers_slot;
  logic          [63:0] m_raw               [3];
  int                   m_malformed;
  int                   m_refused;
  int                   m_opened;
  int                   resets_applied;

  // Model coverage
  int                   cov_short;
  int                   cov_long;
  int                   cov_sequence;
  int                   cov_readout_erasure;
  int                   cov_tainted;
  int                   cov_one_round;
  int                   cov_final           [2] [18];
  int                   cov_slot_wrap;
  int                   cov_ers_slot_wrap;
  int                   cov_round_wrap;

  function automatic void model_reset();
    m_state = MIdle;
    m_cfg = '0;
    m_taint = 0;
    m_round = 0;
    m_slot = 0;
    m_ers_slot = 0;
    for (int k = 0; k < 3; k++) m_raw[k] = '0;
    exp_q.delete();
  endfunction

  // Stabilizer (x, y) at bit 8y + x exists for x <= (d-3)/2 and y <= d
  function automatic logic [63:0] event_mask(int d, int k);
    logic [63:0] m = '0;
    for (int i = 0; i < 64; i++) begin
      int y = 8 * k + i / 8;
      int x = i % 8;
      m[i] = (y <= d) && (2 * x <= d - 3);
    end
    return m;
  endfunction

  // Decode the nibble stream. Returns Normal, Short or Long and the words
  // decoded in full before a short packet ran out.
  function automatic int model_parse(tx_beat_t beats[$], int count, output logic [63:0] words[$]);
    logic [3:0] nib[$];
    int pos = 0;
    words.delete();
    foreach (beats[b]) for (int i = 0; i < 16; i++) nib.push_back(beats[b].data[63-4*i-:4]);
    for (int n = 0; n < count; n++) begin
      int c;
      logic [63:0] w = '0;
      if (pos >= nib.size()) return Short;
      c = int'(nib[pos]);
      if (pos + 17 - c > nib.size()) return Short;
      for (int i = 1; i <= 16 - c; i++) w = (w << 4) | 64'(nib[pos+i]);
      words.push_back(w);
      pos += 17 - c;
    end
    if ((pos - 1) / 16 != beats.size() - 1) return Long;
    return Normal;
  endfunction

  // Data-qubit bit maps: qubit (r, c) is bit 32r + c of the word string
  function automatic bit data_bit(logic [63:0] words[$], int first, int r, int c);
    int g = 32 * r + c;
    return words[first+g/64][g%64];
  endfunction

  // Physical corner (i, j) of basis b, from the readout
  function automatic bit stabilizer_value(logic [63:0] words[$], int d, int b, int y, int x);
    int rho = (y + b) % 2;
    int j = 2 * x + 2 - rho;
    int pi = (b == 0) ? y : j;
    int pj = (b == 0) ? j : y;
    bit v = 0;
    if (b == 0 && !((pi + pj) % 2 == 0 && pj >= 1 && pj <= d - 1)) fail("model: not an X corner");
    if (b == 1 && !((pi + pj) % 2 == 1 && pi >= 1 && pi <= d - 1)) fail("model: not a Z corner");
    for (int di = -1; di <= 0; di++) begin
      for (int dj = -1; dj <= 0; dj++) begin
        int r = pi + di;
        int c = pj + dj;
        if (r >= 0 && r < d && c >= 0 && c < d) v ^= data_bit(words, 0, r, c);
      end
    end
    return v;
  endfunction

  function automatic expected_round new_round(bit readout, int arrival);
    expected_round e = new();
    e.round = m_round;
    e.slot = m_slot;
    e.ers_slot = m_ers_slot;
    e.readout = readout;
    e.arrival = arrival;
    e.cfg = m_cfg;
    for (int b = 0; b < 2; b++) for (int k = 0; k < 3; k++) e.frame[b][k] = '0;
    if (m_slot == Slots - 1) cov_slot_wrap++;
    if (m_round == 65535) cov_round_wrap++;
    m_round = (m_round + 1) % 65536;
    m_slot  = (m_slot + 1) % Slots;
    // Every packet is a round, the readout included, and takes an erasure slot
    if (m_ers_slot == ErsDepth - 1) cov_ers_slot_wrap++;
    m_ers_slot = (m_ers_slot + 1) % ErsDepth;
    return e;
  endfunction

  function automatic void model_syndrome(tx_beat_t beats[$], bit start, bit last, bit erasure,
                                         int arrival);
    int d = int'(m_cfg.distance);
    int basis = int'(m_cfg.basis);
    int event_words = (d + 8) / 8;
    int data_words = (d + 1) / 2;
    logic [63:0] words[$];
    int status = model_parse(beats, 2 * event_words + (erasure ? data_words : 0), words);
    expected_round e = new_round(0, arrival);
    e.session_start = start;
    e.last_round = last;
    e.check[0] = 1;
    e.check[1] = 1;
    if (start) for (int k = 0; k < 3; k++) m_raw[k] = '0;
    if (status != Normal) begin
      m_malformed++;
      m_taint = 1;
      e.tainted = 1;
      e.ers_prefix = 1;
      cov_tainted++;
      if (status == Short) cov_short++;
      else cov_long++;
    end else begin
      for (int b = 0; b < 2; b++) begin
        for (int k = 0; k < 3; k++) begin
          logic [63:0] w = (k < event_words) ? words[b*event_words+k] & event_mask(d, k) : '0;
          if (start && b != basis) w = '0;
          e.frame[b][k] = w;
          if (b == basis) m_raw[k] ^= w;
        end
      end
    end
    // Erasure words leave as they are decoded, each cut to the d by d grid,
    // so a short packet gives those decoded before it ran out
    e.erasure = erasure && ErasureOn;
    if (e.erasure) begin
      for (int k = 0; k < data_words && 2 * event_words + k < words.size(); k++) begin
        logic [63:0] w = '0;
        for (int r = 2 * k; r < 2 * k + 2 && r < d; r++) begin
          for (int c = 0; c < d; c++) w[32*(r-2*k)+c] = words[2*event_words+k][32*(r-2*k)+c];
        end
        e.ers_words.push_back(w);
      end
    end
    e.session_tainted = m_taint;
    exp_q.push_back(e);
  endfunction

  function automatic void model_readout(tx_beat_t beats[$], bit erasure_bit, int arrival);
    int d = int'(m_cfg.distance);
    int basis = int'(m_cfg.basis);
    int data_words = (d + 1) / 2;
    logic [63:0] words[$];
    int status;
    expected_round e = new_round(1, arrival);
    e.check[basis] = 1;
    if (erasure_bit) begin
      status = Long;
      cov_readout_erasure++;
    end else begin
      status = model_parse(beats, data_words, words);
      if (status == Short) cov_short++;
      if (status == Long) cov_long++;
    end
    if (status != Normal) begin
      m_malformed++;
      m_taint   = 1;
      e.tainted = 1;
      cov_tainted++;
    end else begin
      logic [191:0] layer = '0;
      bit parity = 0;
      for (int y = 0; y <= d; y++) begin
        for (int x = 0; 2 * x <= d - 3; x++) layer[8*y+x] = stabilizer_value(words, d, basis, y, x);
      end
      for (int k = 0; k < 3; k++) e.frame[basis][k] = layer[64*k+:64] ^ m_raw[k];
      for (int i = 0; i < d; i++)
      parity ^= (basis == 0) ? data_bit(words, 0, i, 0) : data_bit(words, 0, 0, i);
      e.raw_observable = parity;
    end
    e.session_tainted = m_taint;
    // The final layer depends on every round, so its value is only checked
    // in a session without a malformed packet.
    if (m_taint) e.check[basis] = 0;
    else cov_final[basis][d]++;
    exp_q.push_back(e);
    m_state = MIdle;
  endfunction

  function automatic void model_packet(tx_beat_t beats[$], sess_cfg_t latched, int arrival);
    logic [3:0] user = beats[0].user;
    bit readout = user[TuserReadout];
    bit start = user[TuserSessionStart];
    bit last = user[TuserLastRound];
    bit erasure = user[TuserErasure];
    bit bad = 0;
    unique case (m_state)
      MIdle: begin
        if (!readout && start) begin
          if (int'(latched.commit_len) + int'(latched.buffer_len) > 34) begin
            m_refused++;
            m_state = last ? MRefusedWait : MRefusedOpen;
          end else begin
            m_cfg   = latched;
            m_taint = 0;
            m_state = last ? MWait : MOpen;
            m_opened++;
            if (last) cov_one_round++;
            model_syndrome(beats, 1, last, erasure, arrival);
          end
        end else bad = 1;
      end
      MOpen: begin
        if (!readout && !start) begin
          if (last) m_state = MWait;
          model_syndrome(beats, 0, last, erasure, arrival);
        end else bad = 1;
      end
      MWait: begin
        if (readout) model_readout(beats, erasure, arrival);
        else bad = 1;
      end
      MRefusedOpen: begin
        if (!readout && !start) begin
          if (last) m_state = MRefusedWait;
        end else bad = 1;
      end
      MRefusedWait: begin
        if (readout) begin
          m_state = MIdle;
          if (erasure) m_malformed++;
        end else bad = 1;
      end
      default: fail("model state");
    endcase
    if (bad) begin
      m_malformed++;
      cov_sequence++;
      if (m_state == MOpen || m_state == MWait) m_taint = 1;
    end
  endfunction

  // Input monitor: the model sees each packet once its TLAST beat is taken
  tx_beat_t in_beats[$];
  sess_cfg_t in_cfg;
  int stall_cycles;
  bit paced;
  int paced_start = -1;
  int paced_full;

  always @(posedge clk) begin
    if (!rst_n) begin
      in_beats.delete();
      if (s_tready) fail("TREADY high in reset");
    end else begin
      if (!init_done && s_tready) fail("TREADY high before the clear sweep ended");
      if (init_done && s_tvalid && !s_tready) stall_cycles++;
      if (s_tvalid && s_tready) begin
        tx_beat_t beat;
        beat.data = s_tdata;
        beat.last = s_tlast;
        beat.user = s_tuser;
        if (in_beats.size() == 0) begin
          in_cfg = reg_cfg;
          if (paced && paced_start >= 0) begin
            if (cycle - paced_start < RoundPeriod) fail("paced packets faster than a round period");
            if (cycle - paced_start == RoundPeriod) paced_full++;
          end
          paced_start = cycle;
        end
        in_beats.push_back(beat);
        if (s_tlast) begin
          model_packet(in_beats, in_cfg, int'(now));
          in_beats.delete();
        end
      end
    end
  end

  // Stream driver
  always @(posedge clk) begin
    if (!rst_n) begin
      s_tvalid <= 1'b0;
      drv_busy = 0;
    end else begin
      if (s_tvalid && s_tready) begin
        drv_busy = 0;
        if (drv_cur.switch_cfg) reg_cfg <= drv_cur.new_cfg;
      end
      if (!drv_busy && tx_q.size() > 0) begin
        if (tx_q[0].gap > 0) tx_q[0].gap--;
        else begin
          drv_cur  = tx_q.pop_front();
          drv_busy = 1;
        end
      end
      s_tvalid <= drv_busy;
      s_tdata  <= drv_busy ? drv_cur.data : stim64();
      s_tlast  <= drv_busy ? drv_cur.last : 1'b0;
      s_tuser  <= drv_busy ? drv_cur.user : 4'(stim(16));
    end
  end

  // Sinks: always ready, or random ready with a delayed begin handshake
  int sink_mode;
  int begin_delay_max;
  int begin_wait;

  always @(posedge clk) begin
    if (!rst_n) begin
      begin_ready <= 1'b0;
      word_ready  <= 1'b0;
      round_ready <= 1'b0;
      begin_wait = -1;
    end else begin
      if (sink_mode == 0) begin
        begin_ready <= 1'b1;
        word_ready  <= 1'b1;
        round_ready <= 1'b1;
      end else begin
        word_ready  <= sink(10) < 6;
        round_ready <= sink(10) < 5;
        if (begin_valid && begin_ready) begin
          begin_ready <= 1'b0;
          begin_wait = -1;
        end else if (begin_valid) begin
          if (begin_wait < 0) begin_wait = int'(sink(begin_delay_max + 1));
          if (begin_wait == 0) begin_ready <= 1'b1;
          else begin_wait--;
        end else begin
          begin_ready <= 1'b0;
        end
      end
    end
  end

  // Output monitor
  logic          [63:0] ring           [2] [Slots][3];
  bit                   in_round;
  int                   begin_round;
  int                   begin_slot;
  expected_round        cur;
  logic          [63:0] got_ers_words  [$];
  int                   begin_ers_slot;
  bit                   begin_erasure;
  int                   rounds_checked;
  int                   words_seen;
  int                   ers_words_seen;
  int                   malformed_seen;
  int                   refused_seen;
  int                   stall_events;
  int                   open_rises;
  logic                 open_before;

  always @(posedge clk) begin
    if (!rst_n) begin
      in_round = 0;
      open_before = 1'b0;
    end else begin
      if (session_open && !open_before) open_rises++;
      open_before = session_open;

      // The begin of a round can come before its TLAST beat, so the round is
      // compared with the model at its round event.
      if (begin_valid && begin_ready) begin
        if (in_round) fail("begin before the previous round event");
        in_round = 1;
        begin_round = int'(round_begin.round);
        begin_slot = int'(round_begin.slot);
        begin_ers_slot = int'(round_begin.ers_slot);
        begin_erasure = round_begin.erasure;
        got_ers_words.delete();
        for (int b = 0; b < 2; b++) for (int k = 0; k < 3; k++) ring[b][begin_slot][k] = stim64();
      end
      if (word_valid && word_ready) begin
        if (!in_round) fail("word outside a round");
        if (int'(word.slot) != begin_slot) fail("word to the wrong slot");
        if (word.index > 2'd2) fail("word index out of range");
        ring[word.basis][word.slot][word.index] = word.data;
        words_seen++;
      end
      if (ers_word_valid) begin
        if (!in_round) fail("erasure word outside a round");
        if (!begin_erasure) fail("erasure word in a round without the erasure bit");
        if (int'(ers_word.slot) != begin_ers_slot) fail("erasure word to the wrong slot");
        if (int'(ers_word.index) != got_ers_words.size()) fail("erasure word out of order");
        got_ers_words.push_back(ers_word.data);
        ers_words_seen++;
      end
      if (round_valid && round_ready) begin
        if (!in_round) fail("round event without begin");
        if (exp_q.size() == 0) fail("unexpected round event");
        check_round(exp_q.pop_front());
        in_round = 0;
        rounds_checked++;
      end
      if (events.fault_malformed) malformed_seen++;
      if (events.fault_refused) refused_seen++;
      if (events.ingress_stall) stall_events++;
    end
  end

  function automatic void check_round(expected_round e);
    string id = $sformatf("round %0d", e.round);
    if (begin_round != e.round || begin_slot != e.slot) begin
      fail(
          $sformatf(
          "%s: begin had round %0d slot %0d, expected slot %0d", id, begin_round, begin_slot, e.slot
          ));
    end
    if (int'(round_evt.round) != e.round) fail({id, ": round"});
    if (int'(round_evt.slot) != e.slot) fail({id, ": slot"});
    if (round_evt.readout != e.readout) fail({id, ": readout"});
    if (round_evt.session_start != e.session_start) fail({id, ": session_start"});
    if (round_evt.last_round != e.last_round) fail({id, ": last_round"});
    if (round_evt.tainted != e.tainted) fail({id, ": tainted"});
    if (round_evt.session_tainted != e.session_tainted) fail({id, ": session_tainted"});
    if (int'(round_evt.arrival) != e.arrival) fail({id, ": arrival"});
    if (round_evt.cfg != e.cfg) fail({id, ": session values"});
    if (e.readout && !e.tainted && round_evt.raw_observable != e.raw_observable) begin
      fail({id, ": raw observable"});
    end
    for (int b = 0; b < 2; b++) begin
      if (!e.check[b]) continue;
      for (int k = 0; k < 3; k++) begin
        if (ring[b][e.slot][k] !== e.frame[b][k]) begin
          fail($sformatf(
               "%s: basis %0d word %0d is %h, expected %h",
               id,
               b,
               k,
               ring[b][e.slot][k],
               e.frame[b][k]
               ));
        end
      end
    end
    // Erasure slot and words
    if (begin_ers_slot != e.ers_slot) fail({id, ": erasure slot of the begin"});
    if (int'(round_evt.ers_slot) != e.ers_slot) fail({id, ": erasure slot"});
    if (begin_erasure != e.erasure || round_evt.erasure != e.erasure) fail({id, ": erasure bit"});
    if (e.ers_prefix ? got_ers_words.size() > e.ers_words.size() :
        got_ers_words.size() != e.ers_words.size()) begin
      fail($sformatf(
           "%s: %0d erasure words, expected %0d", id, got_ers_words.size(), e.ers_words.size()));
    end
    foreach (got_ers_words[k]) begin
      if (got_ers_words[k] !== e.ers_words[k]) begin
        fail($sformatf(
             "%s: erasure word %0d is %h, expected %h", id, k, got_ers_words[k], e.ers_words[k]));
      end
    end
  endfunction

  // Phase control
  int phase_stall_base;
  bit phase_legal;

  // Session values change only after every queued beat has been taken
  task automatic set_cfg(int d, bit basis, int commit = 5, int buffer = 5);
    @(negedge clk);
    while (tx_q.size() > 0 || s_tvalid) @(negedge clk);
    reg_cfg.distance = DistW'(d);
    reg_cfg.basis = basis;
    reg_cfg.commit_len = WinLenW'(commit);
    reg_cfg.buffer_len = WinLenW'(buffer);
    reg_cfg.weight_space = WeightW'(1 + stim(3));
    reg_cfg.weight_time = WeightW'(1 + stim(3));
    reg_cfg.edge_list_en = 1'(stim(2));
  endtask

  task automatic drain(string name, int limit = 200000);
    int cycles = 0;
    while (tx_q.size() > 0 || s_tvalid || exp_q.size() > 0 || in_round) begin
      @(posedge clk);
      cycles++;
      if (cycles > limit) fail({name, ": watchdog, the ingress stopped"});
    end
    repeat (64) @(posedge clk);
    if (exp_q.size() != 0 || in_round) fail({name, ": rounds left over"});
    if (malformed_seen != m_malformed) begin
      fail($sformatf("%s: %0d malformed faults, expected %0d", name, malformed_seen, m_malformed));
    end
    if (refused_seen != m_refused) begin
      fail($sformatf("%s: %0d refused faults, expected %0d", name, refused_seen, m_refused));
    end
    if (stall_events != stall_cycles) begin
      fail($sformatf("%s: %0d stall events, %0d stall cycles", name, stall_events, stall_cycles));
    end
    if (phase_legal && stall_cycles != phase_stall_base) begin
      fail(
          $sformatf(
          "%s: TREADY dropped for legal traffic (%0d cycles)", name, stall_cycles - phase_stall_base
          ));
    end
    if (session_open != (m_state == MOpen || m_state == MWait)) fail({name, ": session_open"});
    $display("%s: done, %0d rounds checked, %0d malformed, %0d stall cycles", name, rounds_checked,
             m_malformed, stall_cycles - phase_stall_base);
    phase_stall_base = stall_cycles;
  endtask

  task automatic start_phase(bit legal, int mode, int delay_max = 0);
    phase_legal = legal;
    phase_stall_base = stall_cycles;
    sink_mode = mode;
    begin_delay_max = delay_max;
  endtask

  // Reset with the DUT sequence: init_done rises some cycles after reset
  task automatic apply_reset(int sweep);
    @(negedge clk);
    resets_applied++;
    rst_n = 1'b0;
    init_done = 1'b0;
    tx_q.delete();
    model_reset();
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    fork
      begin
        repeat (sweep) @(negedge clk);
        init_done = 1'b1;
      end
    join_none
  endtask

  initial begin
    rst_n = 1'b0;
    init_done = 1'b0;
    now = '0;
    reg_cfg = '0;
    s_tvalid = 1'b0;
    s_tdata = '0;
    s_tlast = 1'b0;
    s_tuser = '0;
    sink_mode = 0;
    begin_delay_max = 0;
    model_reset();

    // Beat offered in the first cycle after reset, taken after the sweep
    set_cfg(3, 0);
    start_phase(0, 0);
    send_session(3, 3, 0, 1);
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    repeat (64) @(negedge clk);
    if (tx_q.size() == 0 || !s_tvalid) fail("first beat was taken before the clear sweep");
    init_done = 1'b1;
    drain("reset_first_beat");

    // Final layer and raw observable, X and Z, d = 3, 5 and 17
    start_phase(1, 0);
    for (int i = 0; i < 3; i++) begin
      automatic int d = (i == 0) ? 3 : (i == 1) ? 5 : 17;
      for (int b = 0; b < 2; b++) begin
        for (int s = 0; s < 3; s++) begin
          set_cfg(d, 1'(b));
          send_session(2 + int'(stim(5)), d, 40, 1);
          drain($sformatf("final_d%0d_%s", d, (b != 0) ? "z" : "x"));
        end
      end
    end

    // Every count, codes across beats, padding, all distances, slot wrap
    start_phase(1, 0);
    for (int s = 0; s < 12; s++) begin
      automatic int d = 3 + 2 * int'(stim(8));
      set_cfg(d, 1'(stim(2)), 1 + int'(stim(17)), 1 + int'(stim(17)));
      send_session(1 + int'(stim(8)), d, 30 + int'(stim(40)), 1, int'(stim(3)));
    end
    drain("counts");
    begin
      logic [63:0] words[$];
      int forced[$];
      // A 15-nibble code followed by a full 17-nibble code whose count nibble
      // is the last nibble of the first beat.
      set_cfg(9, 0);
      words  = {64'h0000_0123_4567_89ab >> 4, 64'hf123_4567_89ab_cdef, 64'd5, 64'd0};
      forced = {2, 0, -1, -1};
      encode_packet(words, 4'b0110, 0, forced, Normal, 10);
      send_readout(9, Normal, 10);
      drain("split_code");
    end

    // Short packets whose words end exactly at the end of the TLAST beat,
    // one of them after a code that fills the whole second beat
    begin
      logic [63:0] words[$];
      int forced[$];
      automatic int shorts = cov_short;
      set_cfg(3, 0);
      words  = {64'd7, 64'd9};
      forced = {1, -1};
      encode_packet(words, 4'b0110, 0, forced, Short, 10);
      send_readout(3, Normal, 10);
      set_cfg(9, 1);
      words  = {64'h0000_0012_3456_789a, 64'hf123_4567_89ab_cdef, 64'd5, 64'd0};
      forced = {2, 0, -1, -1};
      encode_packet(words, 4'b0110, 0, forced, Short, 10, 2);
      send_readout(9, Normal, 10);
      drain("short_on_beat_end");
      if (cov_short != shorts + 2) fail("short_on_beat_end: packets were not short");
    end
    set_cfg(5, 1);
    send_session(45, 5, 12, 0);
    drain("slot_wrap");

    // Back-to-back pairs of the largest packets, then a round period. Rounds
    // faster than one a period may see TREADY low, so only the data is checked.
    start_phase(0, 0);
    set_cfg(17, 0);
    for (int r = 0; r < 8; r += 2) begin
      send_syndrome(17, r == 0, 0, 1, Normal, 600, 2);
      send_syndrome(17, 0, r == 6, 1, Normal, 0, 2);
    end
    send_readout(17, Normal, 600, 0, 2);
    drain("back_to_back_d17");
    set_cfg(5, 1);
    for (int r = 0; r < 24; r++)
    send_syndrome(5, r == 0, r == 23, 1, Normal, (r % 8 == 0) ? 200 : 0);
    send_readout(5, Normal, 0);
    drain("back_to_back_d5");

    // Worst-case words at one beat a cycle, one round a period, every count
    start_phase(1, 0);
    for (int c = 0; c < 16; c++) begin
      set_cfg(17, 1'(c % 2));
      send_fixed_count(17, 1, 0, 1, c, 600);
      send_fixed_count(17, 0, 1, 1, c, 600);
      send_fixed_count(17, 0, 0, 0, c, 600, 1);
    end
    drain("worst_words_d17");
    for (int i = 0; i < 16; i++) begin
      automatic int d = 3 + 2 * int'(stim(8));
      automatic int c = int'(stim(16));
      set_cfg(d, 1'(stim(2)));
      send_fixed_count(d, 1, 1, 1'(stim(2)), c, 600);
      send_fixed_count(d, 0, 0, 0, c, 600, 1);
    end
    drain("worst_words_mixed");

    // Short codes first and long codes after, one beat a cycle and one round
    // a period, at every distance and every number of leading short codes.
    // The short codes share 0 to 15 extra nibbles, so the beat boundaries fall
    // at every place in the long codes (every fifth extra count below d = 15).
    start_phase(1, 0);
    paced = 1;
    for (int d = 3; d <= 17; d += 2) begin
      int shape_k[$];
      int shape_extra[$];
      bit shape_erasure[$];
      int counts[$];
      automatic int step = (d >= 15) ? 1 : 5;
      automatic int paced_before = paced_full;
      automatic int paced_sent = 0;
      for (int e = 0; e < 2; e++) begin
        for (int k = 0; k <= packet_words(d, 0, 1'(e)); k++) begin
          for (int extra = 0; extra < ((k == 0) ? 1 : 16); extra += step) begin
            shape_k.push_back(k);
            shape_extra.push_back(extra);
            shape_erasure.push_back(1'(e));
          end
        end
      end
      set_cfg(d, 1'(d % 4 == 1), 1 + int'(stim(17)), 1 + int'(stim(17)));
      paced_start = -1;
      foreach (shape_k[i]) begin
        short_first(packet_words(d, 0, shape_erasure[i]), shape_k[i], shape_extra[i], counts);
        send_counts(0, i == 0, i == shape_k.size() - 1, shape_erasure[i], counts,
                    (i == 0) ? 20 : period_gap());
        paced_sent += int'(i != 0);
      end
      // Readouts of every shape, each closing the session before it and
      // followed by a one-round session
      for (int k = 0; k <= packet_words(d, 1, 0); k++) begin
        short_first(packet_words(d, 1, 0), k, (k == 0) ? 0 : int'(stim(16)), counts);
        send_counts(1, 0, 0, 0, counts, period_gap());
        short_first(packet_words(d, 0, 1), k, int'(stim(16)), counts);
        if (k < packet_words(d, 1, 0)) send_counts(0, 1, 1, 1, counts, period_gap());
        paced_sent += 1 + int'(k < packet_words(d, 1, 0));
      end
      drain($sformatf("short_first_d%0d", d), RoundPeriod * (paced_sent + 4));
      if (paced_full - paced_before != paced_sent) begin
        fail($sformatf(
             "short_first_d%0d: %0d of %0d packets one period apart",
             d,
             paced_full - paced_before,
             paced_sent
             ));
      end
    end

    // Random legal rounds at one beat a cycle and one round a period, with
    // counts 15 and 0 favored
    begin
      int counts[$];
      automatic int paced_before = paced_full;
      automatic int paced_sent = 0;
      for (int s = 0; s < 40; s++) begin
        automatic int d = 3 + 2 * int'(stim(8));
        automatic int rounds = 1 + int'(stim(16));
        set_cfg(d, 1'(stim(2)), 1 + int'(stim(17)), 1 + int'(stim(17)));
        paced_start = -1;
        for (int r = 0; r < rounds; r++) begin
          automatic bit erasure = 1'(stim(2));
          random_counts(packet_words(d, 0, erasure), counts);
          send_counts(0, r == 0, r == rounds - 1, erasure, counts, (r == 0) ? 20 : period_gap());
          paced_sent += int'(r != 0);
        end
        random_counts(packet_words(d, 1, 0), counts);
        send_counts(1, 0, 0, 0, counts, period_gap());
        paced_sent++;
      end
      drain("random_mix_paced", RoundPeriod * (paced_sent + 80));
      if (paced_full - paced_before != paced_sent) begin
        fail($sformatf(
             "random_mix_paced: %0d of %0d packets one period apart",
             paced_full - paced_before,
             paced_sent
             ));
      end
    end
    paced = 0;

    // Malformed packets of every kind
    start_phase(1, 0);
    set_cfg(7, 0);
    send_syndrome(7, 0, 0, 0, Normal, 20);  // syndrome outside a session
    send_readout(7, Normal, 20);  // readout outside a session
    send_readout(7, Normal, 20, 1);  // readout with the erasure bit outside a session
    send_syndrome(7, 1, 0, 1, Normal, 20);
    send_syndrome(7, 0, 0, 1, Short, 20);
    send_syndrome(7, 0, 0, 1, Normal, 20);
    send_syndrome(7, 1, 0, 0, Normal, 20);  // session start inside the session
    send_readout(7, Normal, 20);  // readout before the last round
    send_syndrome(7, 0, 0, 0, Long, 20);
    send_syndrome(7, 0, 1, 1, Normal, 20);
    send_syndrome(7, 0, 0, 0, Normal, 20);  // syndrome after the last round
    send_readout(7, Normal, 20);
    drain("malformed_sequence");
    for (int s = 0; s < 8; s++) begin
      automatic int d = 3 + 2 * int'(stim(8));
      set_cfg(d, 1'(stim(2)));
      for (int r = 0; r < 4; r++) begin
        send_syndrome(d, r == 0, r == 3, 1'(stim(2)), (stim(3) == 0) ? 1 + int'(stim(2)) : Normal,
                      25);
      end
      send_readout(d, (s % 3 == 0) ? 1 + int'(stim(2)) : Normal, 25, s == 5);
    end
    drain("malformed_length");

    // A short readout as the last packet: the zero padding reads as a code
    // that runs past TLAST, which is decided without a following beat.
    begin
      logic [63:0] words[$];
      int forced[$];
      set_cfg(5, 0);
      send_syndrome(5, 1, 1, 0, Normal, 10);
      words  = {64'h1234_5678, 64'h0abc_def0, 64'd3};
      forced = {8, 8, -1};
      encode_packet(words, 4'b0001, 0, forced, Short, 10);
      drain("short_readout_last");
    end

    // Refused session, then a normal one
    start_phase(1, 0);
    set_cfg(5, 0, 20, 15);
    send_session(4, 5, 20, 1);
    drain("refused");
    set_cfg(5, 0, 17, 17);
    send_session(3, 5, 20, 1);
    drain("after_refused");

    // One-round sessions
    for (int b = 0; b < 2; b++) begin
      set_cfg(3 + 4 * b, 1'(b));
      send_session(1, 3 + 4 * b, 20, 1);
    end
    drain("one_round");

    // Session values switched in the cycle the session start is taken
    begin
      sess_cfg_t next;
      set_cfg(9, 1);
      send_syndrome(9, 1, 0, 0, Normal, 30);
      next = reg_cfg;
      next.distance = 5'd15;
      next.basis = 1'b0;
      tx_q[0].switch_cfg = 1'b1;
      tx_q[0].new_cfg = next;
      for (int r = 0; r < 3; r++) send_syndrome(9, 0, r == 2, 1, Normal, 20);
      send_readout(9, Normal, 20);
      drain("register_write_at_start");
    end

    // Dense erasure words and whole erased rows
    start_phase(1, 0);
    ers_density = 60;
    for (int s = 0; s < 4; s++) begin
      set_cfg(11 + 2 * s, 1'(s));
      for (int r = 0; r < 5; r++)
      send_syndrome(11 + 2 * s, r == 0, r == 4, 1, Normal, 400, 0, r == 2);
      send_readout(11 + 2 * s, Normal, 50);
    end
    drain("erasure_dense");
    ers_density = 30;

    // Random ready, begin held up to 300 cycles, one round every 600 cycles.
    // A held port backs up the short buffer, so TREADY may drop here.
    start_phase(0, 1, 300);
    for (int s = 0; s < 4; s++) begin
      automatic int d = 3 + 2 * int'(stim(8));
      set_cfg(d, 1'(stim(2)));
      send_session(6, d, 600, 1);
    end
    drain("random_ready");

    // Overload: largest packets back to back, TREADY may drop
    start_phase(0, 1, 40);
    set_cfg(17, 1);
    for (int r = 0; r < 10; r++) send_syndrome(17, r == 0, r == 9, 1, Normal, 0, 2);
    send_readout(17, Normal, 0);
    drain("overload");
    if (stall_cycles == 0) fail("overload: no stall cycle was seen");

    // Round counter wrap, only with +round_wrap because it takes 65,600 rounds
    if ($test$plusargs("round_wrap")) begin
      start_phase(0, 0);
      set_cfg(3, 0);
      for (int r = 0; r < 65600; r++) send_syndrome(3, r == 0, r == 65599, 0, Normal, 0, 1);
      send_readout(3, Normal, 0);
      drain("round_wrap", 4000000);
      if (cov_round_wrap == 0) fail("round counter wrap not covered");
    end else begin
      $display("round_wrap: not run, needs +round_wrap");
    end

    // Reset in the middle of a packet
    start_phase(0, 0);
    set_cfg(17, 0);
    send_syndrome(17, 1, 0, 1, Normal, 5, 2);
    while (tx_q.size() > 10) @(posedge clk);
    apply_reset(64);
    start_phase(1, 0);
    set_cfg(5, 1);
    send_session(3, 5, 20, 1);
    drain("after_reset");

    // Coverage of the stimulus and of the model outcomes
    for (int c = 0; c < 16; c++) if (count_seen[c] == 0) fail($sformatf("count %0d never sent", c));
    if (split_codes == 0 || last_nibble_full_codes == 0) fail("codes across beats not covered");
    if (cov_short == 0 || cov_long == 0 || cov_sequence < 6 || cov_readout_erasure == 0) begin
      fail("malformed kinds not covered");
    end
    if (cov_tainted == 0 || cov_one_round < 2 || cov_slot_wrap == 0)
      fail("session cases not covered");
    for (int b = 0; b < 2; b++) begin
      if (cov_final[b][3] == 0 || cov_final[b][5] == 0 || cov_final[b][17] == 0) begin
        fail("final layer not covered at d = 3, 5 and 17");
      end
    end
    // A reset can cut off a session that the design had opened before the
    // model took its packet, so each reset allows one extra rise
    if (open_rises < m_opened || open_rises > m_opened + resets_applied) begin
      fail($sformatf(
           "session_open rose %0d times for %0d accepted sessions and %0d resets",
           open_rises,
           m_opened,
           resets_applied
           ));
    end
    if (ErasureOn && ers_words_seen == 0) fail("erasure words not covered");
    if (cov_ers_slot_wrap == 0) fail("erasure slot wrap not covered");
    $display("rounds %0d, words %0d, erasure words %0d, malformed %0d, refused %0d",
             rounds_checked, words_seen, ers_words_seen, m_malformed, m_refused);
    $display("short %0d, long %0d, out of sequence %0d, tainted %0d, stall cycles %0d", cov_short,
             cov_long, cov_sequence, cov_tainted, stall_cycles);
    $display("TEST PASSED");
    $finish;
  end

endmodule
