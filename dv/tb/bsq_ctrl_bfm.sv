// Quantum controller model: noisy syndrome rounds onto the ingress stream
module bsq_ctrl_bfm
  import bsq_pkg::*;
  import bsq_tb_pkg::*;
(
    input  logic        clk,
    input  logic        rst_n,
    output logic        s_axis_tvalid,
    input  logic        s_axis_tready,
    output logic [63:0] s_axis_tdata,
    output logic        s_axis_tlast,
    output logic [ 3:0] s_axis_tuser
);

  typedef enum int {
    MalNone,
    MalShort,
    MalLong,
    MalErasureReadout
  } malform_e;

  // Pacing
  int unsigned period = 600;
  bit          packet_log = 1'b0;
  int unsigned gap_ppm = 0;
  bit          aborting = 1'b0;

  tb_rng       rng = new(1);
  tb_noise     noise = new(rng);
  int          sess_id = -1;

  // Per packet log for the checkers
  frame_t      layer_events      [longint];
  longint      packet_done       [longint];
  longint      packet_begin      [longint];
  bit          raw_observable    [int];
  bit          sess_logical      [int];
  qubits_t     sess_final_errors [int];
  qubits_t     sess_other_errors [int];

  // Stream statistics
  longint      cycle = 0;
  longint      next_start = 0;
  longint      stall_cycles = 0;
  longint      beats_sent = 0;
  longint      packets_sent = 0;
  int unsigned last_stalls = 0;

  always_ff @(posedge clk) begin
    cycle <= cycle + 1;
    if (s_axis_tvalid && !s_axis_tready && rst_n) stall_cycles <= stall_cycles + 1;
  end

  initial begin
    packet_log = $test$plusargs("PACKET_LOG");
    s_axis_tvalid = 1'b0;
    s_axis_tdata = '0;
    s_axis_tlast = 1'b0;
    s_axis_tuser = '0;
  end

  function automatic longint layer_key(int session, bit basis, int unsigned layer);
    return (longint'(session) << 20) | (longint'(basis) << 19) | longint'(layer);
  endfunction

  function automatic void set_seed(longint unsigned seed);
    rng   = new(seed);
    noise = new(rng);
  endfunction

  class ctrl_packet;
    logic   [3:0] nibbles    [$];
    logic   [3:0] kind;
    int           extra_beats     = 0;
    bit           zero_pad        = 1'b0;
    longint       key             = -1;
    longint       done;
    bit           sent            = 1'b0;
    int unsigned  stalls          = 0;
  endclass

  ctrl_packet outbox[$];
  event       kick;

  // Sender
  // Each packet starts no earlier than one period after the previous one.
  // Beats go out one a cycle unless gap_ppm asks for idle cycles. Padding and
  // the TUSER of later beats are random because the block must ignore them.
  initial begin
    ctrl_packet p;
    forever begin
      if (outbox.size() == 0) @kick;
      p = outbox.pop_front();
      while (cycle < next_start && !aborting) @(posedge clk);
      next_start = cycle + period;
      send_beats(p);
      if (p.key >= 0) packet_done[p.key] = p.done;
      packets_sent++;
      last_stalls = p.stalls;
      p.sent = 1'b1;
    end
  end

  // Outputs change on the falling edge only, so they never race the block
  task automatic send_beats(ctrl_packet p);
    int unsigned total = (p.nibbles.size() + 15) / 16 + unsigned'(p.extra_beats);
    if (clk) @(negedge clk);
    for (int unsigned beat = 0; beat < total && !aborting; beat++) begin
      logic [63:0] data = p.zero_pad ? 64'h0 : rng.next64();
      for (int unsigned n = 0; n < 16; n++)
      if (beat * 16 + n < p.nibbles.size()) data[60-4*n+:4] = p.nibbles[beat*16+n];
      while (gap_ppm != 0 && rng.chance(gap_ppm)) begin
        s_axis_tvalid = 1'b0;
        @(negedge clk);
      end
      s_axis_tvalid = 1'b1;
      s_axis_tdata  = data;
      s_axis_tlast  = (beat == total - 1);
      s_axis_tuser  = (beat == 0) ? p.kind : 4'(rng.next64());
      @(posedge clk);
      while (!(s_axis_tready && rst_n) && !aborting) begin
        p.stalls++;
        @(posedge clk);
      end
      if (beat == 0 && p.key >= 0) packet_begin[p.key] = cycle;
      p.done = cycle;
      if (!aborting) beats_sent++;
      @(negedge clk);
    end
    s_axis_tvalid = 1'b0;
    s_axis_tlast  = 1'b0;
  endtask

  function automatic void log_packet(string what, logic [3:0] kind, logic [63:0] words[$]);
    string text = $sformatf("packet session %0d %s kind %b:", sess_id, what, kind);
    foreach (words[k]) text = {text, $sformatf(" %016x", words[k])};
    $display("%s", text);
  endfunction

  // Queues a packet and waits until its last beat is accepted
  task automatic send(ctrl_packet p);
    outbox.push_back(p);
    ->kick;
    while (!p.sent) @(posedge clk);
  endtask

  // Session
  function automatic void open_session(int unsigned distance, bit basis, int session);
    sess_id = session;
    noise.open(distance, basis);
    sess_logical[session] = noise.logical_in;
  endfunction

  // Sends the next round of the open session. A malformed round is logged as
  // the all-zero tainted round that the block stores in its place. With
  // queue_only the packet is queued and the task returns at once, so that
  // rounds queued together leave back to back.
  task automatic send_round(bit last, malform_e malform = MalNone, bit queue_only = 1'b0);
    ctrl_packet p = new();
    frame_t events[2];
    qubits_t erased;
    logic [63:0] words[$];
    int unsigned round = noise.round_index;

    noise.make_round(events, erased);
    p.kind = {erased != '0, last, round == 0, 1'b0};
    noise.syndrome_words(events, erased, erased != '0, words);
    // Zero padding after a dropped word reads as a count of 0, whose 16
    // nibbles cannot fit in the rest of the beat, so the packet is short
    // whatever the padding would have held.
    if (malform == MalShort) begin
      void'(words.pop_back());
      p.zero_pad = 1'b1;
    end
    if (malform == MalLong) p.extra_beats = 1;
    noise.code_words(words, p.nibbles);
    p.key = layer_key(sess_id, 1'b0, round);
    if (packet_log) log_packet($sformatf("round %0d", round), p.kind, words);

    if (malform != MalNone) begin
      events[0] = '0;
      events[1] = '0;
    end
    if (round == 0) events[!noise.basis] = '0;
    layer_events[layer_key(sess_id, 1'b0, round)] = events[0];
    layer_events[layer_key(sess_id, 1'b1, round)] = events[1];
    if (queue_only) begin
      outbox.push_back(p);
      ->kick;
    end else send(p);
  endtask

  task automatic send_readout(malform_e malform = MalNone);
    ctrl_packet p = new();
    qubits_t readout;
    frame_t final_layer;
    logic [63:0] words[$];
    bit raw;

    readout = noise.make_readout(raw, final_layer);
    for (int unsigned k = 0; k < data_words(noise.d); k++) words.push_back(readout[64*k+:64]);
    noise.code_words(words, p.nibbles);
    p.kind = malform == MalErasureReadout ? 4'b1001 : 4'b0001;
    p.key  = layer_key(sess_id, 1'b0, noise.round_index);
    if (packet_log) log_packet("readout", p.kind, words);

    raw_observable[sess_id] = raw;
    layer_events[layer_key(sess_id, noise.basis, noise.round_index)] = final_layer;
    sess_final_errors[sess_id] = noise.errors_seen[noise.basis];
    sess_other_errors[sess_id] = noise.errors_seen[!noise.basis];
    send(p);
  endtask

  task automatic run_session(int unsigned distance, bit basis, int session, int unsigned rounds);
    open_session(distance, basis, session);
    for (int unsigned r = 0; r < rounds && !aborting; r++) send_round(r == rounds - 1);
    if (!aborting) send_readout();
  endtask

  // Packet of random words, for out-of-sequence and stray packets
  task automatic send_words(logic [3:0] kind, int unsigned count);
    ctrl_packet p = new();
    logic [63:0] words[$];
    repeat (count) words.push_back(rng.next64() & 64'h0000_ffff_ffff_ffff);
    noise.code_words(words, p.nibbles);
    p.kind = kind;
    send(p);
  endtask

  // Idles the stream at once when reset is applied mid-packet. The sender in
  // flight leaves at its next clock edge.
  function automatic void abort();
    aborting = 1'b1;
    foreach (outbox[k]) outbox[k].sent = 1'b1;
    outbox.delete();
    s_axis_tvalid = 1'b0;
    s_axis_tlast  = 1'b0;
  endfunction

endmodule
