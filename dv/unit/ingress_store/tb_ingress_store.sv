// Ingress and window store together: TREADY under seam carry words
module tb_ingress_store;
  import bsq_pkg::*;

  localparam int RoundPeriod = 600;
  localparam int Dist = 17;
  localparam int EventWords = (Dist + 8) / 8;
  localparam int DataWords = (Dist + 1) / 2;
  localparam int RoundWords = 2 * EventWords + DataWords;
  localparam int SlotWords = 3;
  localparam int CarryBase = 2 * RingSlots * SlotWords;
  localparam int CarryEarly = 4;
  localparam int CarryLate = 36;
  localparam int CarrySettle = 16;
  localparam int Watchdog = 20_000_000;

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
  round_begin_t              round_begin;
  logic                      word_valid;
  logic                      word_ready;
  ev_word_t                  word;
  logic                      ers_word_valid;
  ers_word_t                 ers_word;
  logic                      round_valid;
  round_evt_t                round_evt;
  logic                      session_open;
  event_t                    events;
  logic                      carry_valid;
  carry_word_t               carry;
  logic                      load_done;
  logic                      out_valid;
  store_word_t               out_word;
  ers_answer_t               answer;
  logic                      erased;
  logic                      store_idle;

  bsq_ingress u_ingress (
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
      .begin_ready_i   (1'b1),
      .begin_o         (round_begin),
      .word_valid_o    (word_valid),
      .word_ready_i    (word_ready),
      .word_o          (word),
      .ers_word_valid_o(ers_word_valid),
      .ers_word_o      (ers_word),
      .round_valid_o   (round_valid),
      .round_ready_i   (1'b1),
      .round_o         (round_evt),
      .session_open_o  (session_open),
      .event_o         (events)
  );

  bsq_window_store u_store (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .word_valid_i    (word_valid),
      .word_ready_o    (word_ready),
      .word_i          (word),
      .begin_valid_i   (begin_valid),
      .begin_i         (round_begin),
      .ers_word_valid_i(ers_word_valid),
      .ers_word_i      (ers_word),
      .stored_valid_i  (1'b0),
      .stored_round_i  ('0),
      .start_i         (1'b0),
      .start_desc_i    ('0),
      .load_abort_i    (1'b0),
      .load_done_o     (load_done),
      .out_valid_o     (out_valid),
      .out_ready_i     (1'b1),
      .out_o           (out_word),
      .carry_valid_i   (carry_valid),
      .carry_i         (carry),
      .ers_q_valid_i   (1'b0),
      .ers_q_i         ('0),
      .ers_a_o         (answer),
      .erased_o        (erased),
      .idle_o          (store_idle)
  );

  int cycle = 0;

  always @(posedge clk) begin
    now   <= now + 1'b1;
    cycle <= cycle + 1;
  end

  // Random numbers: xorshift64 with a fixed seed
  longint unsigned rand_state = 64'h2545_f491_4f6c_dd1d;

  function automatic logic [63:0] rand64();
    rand_state ^= rand_state << 13;
    rand_state ^= rand_state >> 7;
    rand_state ^= rand_state << 17;
    return rand_state;
  endfunction

  function automatic int unsigned pick(int unsigned range);
    return int'(rand64() % longint'(range));
  endfunction

  function automatic void fail(string msg);
    $display("[%0t] ERROR: %s", $time, msg);
    $fatal(1, "TEST FAILED");
  endfunction

  // Packet encoder: count nibble c, then the low 16 - c nibbles of the word
  typedef struct {
    logic [63:0] data;
    logic        last;
    logic [3:0]  user;
  } beat_t;

  function automatic void encode(input logic [63:0] words[$], input int counts[$],
                                 input logic [3:0] user, output beat_t beats[$]);
    logic [3:0] nibbles[$];
    beats.delete();
    foreach (words[n]) begin
      nibbles.push_back(4'(counts[n]));
      for (int i = 15 - counts[n]; i >= 0; i--) nibbles.push_back(words[n][4*i+:4]);
    end
    while (nibbles.size() % 16 != 0) nibbles.push_back(4'(pick(16)));
    for (int b = 0; b < nibbles.size() / 16; b++) begin
      beat_t beat;
      for (int i = 0; i < 16; i++) beat.data[63-4*i-:4] = nibbles[16*b+i];
      beat.last = b == nibbles.size() / 16 - 1;
      beat.user = (b == 0) ? user : 4'(pick(16));
      beats.push_back(beat);
    end
  endfunction

  // Short codes first: k codes of two nibbles with extra nibbles spread over
  // them, then count 0 to the end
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
      automatic int choice = int'(pick(10));
      counts.push_back((choice < 3) ? 15 : (choice < 6) ? 0 : int'(pick(16)));
    end
  endfunction

  // Event word k of a basis keeps frame rows 8k to 8k+7 up to row d and the
  // columns below (d-1)/2
  function automatic logic [63:0] event_mask(int k);
    logic [63:0] mask = '0;
    for (int r = 0; r < 8; r++) begin
      for (int x = 0; x < int'(RowStride); x++) begin
        if (8 * k + r <= Dist && x < (Dist - 1) / 2) mask[8*r+x] = 1'b1;
      end
    end
    return mask;
  endfunction

  // Expected event words of every round, checked in the RAM at its round event
  typedef struct {
    int          slot;
    bit          readout;
    logic [63:0] events[2][EventWords];
  } round_exp_t;

  round_exp_t exp_q          [$];

  // Stream driver: one packet a round period, one beat a cycle, TVALID held
  // through the packet. The carry burst of each packet starts a chosen number
  // of cycles after its first beat.
  beat_t      tx_q           [$];
  int         carry_at_q     [$];
  int         packets;
  int         tready_low;
  int         carry_bursts;
  int         carry_checks;
  int         carry_clashes;
  int         rounds_checked;

  task automatic send_packet(logic [63:0] words[$], int counts[$], logic [3:0] user,
                             int carry_offset);
    beat_t beats[$];
    int start;
    encode(words, counts, user, beats);
    @(negedge clk);
    start = cycle;
    carry_at_q.push_back(start + CarryEarly + carry_offset);
    repeat (CarryEarly) @(negedge clk);
    foreach (beats[b]) tx_q.push_back(beats[b]);
    packets++;
    while (cycle < start + RoundPeriod) @(negedge clk);
  endtask

  always @(posedge clk) begin
    if (!rst_n) begin
      s_tvalid <= 1'b0;
    end else begin
      if (s_tvalid && !s_tready) tready_low++;
      if (!s_tvalid || s_tready) begin
        if (tx_q.size() > 0) begin
          automatic beat_t beat = tx_q.pop_front();
          s_tvalid <= 1'b1;
          s_tdata  <= beat.data;
          s_tlast  <= beat.last;
          s_tuser  <= beat.user;
        end else begin
          s_tvalid <= 1'b0;
          s_tdata  <= rand64();
          s_tlast  <= 1'b0;
          s_tuser  <= 4'(pick(16));
        end
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n && init_done && s_tvalid && !s_tready) begin
      fail($sformatf("TREADY low for a legal round (packet %0d)", packets));
    end
    if (!word_ready) fail("store dropped the word ready");
    if (carry_valid && word_valid) carry_clashes++;
  end

  // Carry driver: three words on consecutive cycles, as the frame
  // accumulator sends them, and the words the RAM must hold afterwards
  logic [63:0] carry_exp     [2] [3];
  int          carry_check_at[$];
  int          carry_basis_q [$];
  int          carry_k;
  bit          carry_basis;
  logic [63:0] carry_value   [3];

  always @(posedge clk) begin
    if (!rst_n) begin
      carry_valid <= 1'b0;
      carry_k = -1;
    end else begin
      carry_valid <= 1'b0;
      if (carry_k < 0 && carry_at_q.size() > 0 && cycle >= carry_at_q[0]) begin
        void'(carry_at_q.pop_front());
        carry_k = 0;
        carry_basis = 1'(pick(2));
        carry_value[0] = rand64();
        carry_value[1] = rand64();
        carry_value[2] = rand64() & 64'hffff;
      end
      if (carry_k >= 0) begin
        carry_valid <= 1'b1;
        carry.basis <= carry_basis;
        carry.index <= 2'(carry_k);
        carry.data  <= carry_value[carry_k];
        carry_k++;
        if (carry_k == 3) begin
          for (int k = 0; k < 3; k++) carry_exp[carry_basis][k] = carry_value[k];
          carry_check_at.push_back(cycle + 1 + CarrySettle);
          carry_basis_q.push_back(int'(carry_basis));
          carry_bursts++;
          carry_k = -1;
        end
      end
    end
  end

  // RAM checks. The flop model of the RAM stands behind the wrapper in
  // simulation, so its words are read in place.
  function automatic logic [63:0] ram_word(int addr);
    return u_store.u_ram.g_flops.mem[addr];
  endfunction

  always @(posedge clk) begin
    if (rst_n) begin
      if (carry_check_at.size() > 0 && cycle >= carry_check_at[0]) begin
        automatic int b = carry_basis_q.pop_front();
        void'(carry_check_at.pop_front());
        for (int k = 0; k < 3; k++) begin
          if (ram_word(CarryBase + SlotWords * b + k) !== carry_exp[b][k]) begin
            fail($sformatf(
                 "carry word %0d of basis %0d: RAM %h, sent %h",
                 k,
                 b,
                 ram_word(
                     CarryBase + SlotWords * b + k
                 ),
                 carry_exp[b][k]
                 ));
          end
        end
        carry_checks++;
      end
      if (round_valid) begin
        round_exp_t e;
        if (exp_q.size() == 0) fail("round event without a packet");
        e = exp_q.pop_front();
        if (int'(round_evt.slot) != e.slot) fail("round event in the wrong slot");
        if (!e.readout) begin
          for (int b = 0; b < 2; b++) begin
            for (int k = 0; k < EventWords; k++) begin
              automatic
              logic [63:0]
              got = ram_word(
                  b * RingSlots * SlotWords + e.slot * SlotWords + k
              );
              if (got !== e.events[b][k]) begin
                fail($sformatf(
                     "slot %0d basis %0d word %0d: RAM %h, sent %h",
                     e.slot,
                     b,
                     k,
                     got,
                     e.events[b][k]
                     ));
              end
            end
          end
          rounds_checked++;
        end
      end
      if (events.ingress_stall && init_done) fail("stall counted for a legal round");
      if (events.fault_malformed) fail("malformed fault for a legal packet");
    end
  end

  // Rounds of a session at d = 17, X the session basis
  int slot_next = 0;

  task automatic send_round(bit start, bit last, bit erasure, int counts[$], int carry_offset);
    logic [63:0] words[$];
    round_exp_t e;
    int total = 2 * EventWords + (erasure ? DataWords : 0);
    if (counts.size() != total) fail("bad count list");
    for (int i = 0; i < total; i++) words.push_back(rand64() & ({64{1'b1}} >> (4 * counts[i])));
    e.slot = slot_next;
    e.readout = 1'b0;
    for (int b = 0; b < 2; b++) begin
      for (int k = 0; k < EventWords; k++) begin
        e.events[b][k] = (start && b != 0) ? '0 : words[b*EventWords+k] & event_mask(k);
      end
    end
    exp_q.push_back(e);
    slot_next = (slot_next + 1) % RingSlots;
    send_packet(words, counts, {erasure, last, start, 1'b0}, carry_offset);
  endtask

  task automatic send_readout(int counts[$], int carry_offset);
    logic [63:0] words[$];
    round_exp_t e;
    for (int i = 0; i < DataWords; i++) words.push_back(rand64() & ({64{1'b1}} >> (4 * counts[i])));
    e.slot = slot_next;
    e.readout = 1'b1;
    exp_q.push_back(e);
    slot_next = (slot_next + 1) % RingSlots;
    send_packet(words, counts, 4'b0001, carry_offset);
  endtask

  task automatic settle();
    int waited = 0;
    while (tx_q.size() > 0 || s_tvalid || exp_q.size() > 0 || carry_check_at.size() > 0 ||
           carry_k >= 0) begin
      @(posedge clk);
      waited++;
      if (waited > Watchdog) fail("watchdog");
    end
  endtask

  initial begin
    int counts[$];
    int rounds_in_session;
    int shapes;

    rst_n = 1'b0;
    init_done = 1'b0;
    now = '0;
    s_tvalid = 1'b0;
    s_tdata = '0;
    s_tlast = 1'b0;
    s_tuser = '0;
    carry_valid = 1'b0;
    carry = '0;
    reg_cfg = '0;
    reg_cfg.distance = DistW'(Dist);
    reg_cfg.basis = 1'b0;
    reg_cfg.commit_len = WinLenW'(Dist);
    reg_cfg.buffer_len = WinLenW'(Dist);
    reg_cfg.weight_space = WeightW'(2);
    reg_cfg.weight_time = WeightW'(2);
    reg_cfg.edge_list_en = 1'b1;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    repeat (20) @(negedge clk);
    init_done = 1'b1;
    repeat (4) @(negedge clk);

    // Erasure rounds at d = 17 with k short codes first and count 0 after
    // them, every one meeting a carry burst at every offset from a few
    // cycles before its first beat to after its last word. The session
    // restarts every 30 rounds, so its readout meets bursts too.
    rounds_in_session = 0;
    shapes = 0;
    for (int k = 1; k < RoundWords; k++) begin
      for (int extra = 0; extra <= 15; extra += (extra < 3) ? 1 : 4) begin
        shapes++;
        for (int offset = -CarryEarly; offset <= CarryLate; offset++) begin
          short_first(RoundWords, k, extra, counts);
          send_round(rounds_in_session == 0, rounds_in_session == 29, 1'b1, counts, offset);
          rounds_in_session++;
          if (rounds_in_session == 30) begin
            short_first(DataWords, k % DataWords + 1, extra, counts);
            send_readout(counts, offset);
            rounds_in_session = 0;
          end
        end
      end
    end
    if (rounds_in_session != 0) begin
      random_counts(RoundWords, counts);
      send_round(1'b0, 1'b1, 1'b1, counts, 0);
      random_counts(DataWords, counts);
      send_readout(counts, 0);
    end
    settle();
    $display("short-first phase: %0d shapes, %0d packets, %0d carry bursts, TREADY low %0d cycles",
             shapes, packets, carry_bursts, tready_low);

    // Random counts, with and without erasure, random burst offsets
    for (int session = 0; session < 8; session++) begin
      int rounds = 5 + int'(pick(30));
      for (int r = 0; r < rounds; r++) begin
        automatic bit erasure = pick(2) == 0;
        random_counts(2 * EventWords + (erasure ? DataWords : 0), counts);
        send_round(r == 0, r == rounds - 1, erasure, counts, int'(pick(CarryEarly + CarryLate + 1
                   )) - CarryEarly);
      end
      random_counts(DataWords, counts);
      send_readout(counts, int'(pick(CarryEarly + CarryLate + 1)) - CarryEarly);
    end
    settle();

    if (tready_low != 0) fail($sformatf("TREADY low for %0d cycles", tready_low));
    if (rounds_checked < 2500 || carry_checks != carry_bursts || carry_clashes < 1000) begin
      fail("too few checks");
    end
    $display("%0d packets, %0d rounds checked in the RAM, %0d carry bursts checked", packets,
             rounds_checked, carry_checks);
    $display("%0d carry words met an ingress word", carry_clashes);
    $display("TEST PASSED");
    $finish;
  end

  initial begin
    #(2 * Watchdog);
    fail("cycle watchdog");
  end

endmodule
