// Frame accumulator records against a model of the record format, with the
// edge entries packed here from the interface specification
module tb_frame_acc;
  import bsq_pkg::*;
  import bsq_model_pkg::frame_qubit_bit;
  import bsq_model_pkg::data_bits_t;

  localparam int unsigned Steps = 600;
  localparam int unsigned Watchdog = 3_000_000;
  localparam int unsigned TailMax = 20;
  // Time edges of this window layer cross the seam and flip carry bits
  localparam logic [RoundW-1:0] SeamLayer = 16'd21;

  logic                    clk = 1'b0;
  logic                    rst_n = 1'b0;
  logic        [TimeW-1:0] now;
  logic        [     15:0] latency_bound;
  logic                    start;
  win_desc_t               window_desc;
  logic                    lost_valid;
  logic                    lost_ready;
  logic                    abandon;
  logic                    edge_valid;
  logic                    edge_ready;
  edge_t                   edge_item;
  logic                    m_tvalid;
  logic                    m_tready;
  logic                    sink_ready;
  logic                    sink_hold;
  logic                    probe_flip;
  logic        [     63:0] m_tdata;
  logic                    m_tlast;
  logic                    carry_valid;
  carry_word_t             carry;
  logic                    retire_valid;
  retire_t                 retire;
  logic                    idle;
  event_t                  events;

  always #5 clk = !clk;

  // The sink's ready, flipped for a moment in every cycle by the probe below
  assign m_tready = sink_ready ^ probe_flip;

  bsq_frame_acc u_frame_acc (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .now_i          (now),
      .latency_bound_i(latency_bound),
      .start_i        (start),
      .desc_i         (window_desc),
      .lost_valid_i   (lost_valid),
      .lost_ready_o   (lost_ready),
      .abandon_i      (abandon),
      .edge_valid_i   (edge_valid),
      .edge_ready_o   (edge_ready),
      .edge_i         (edge_item),
      .m_tvalid_o     (m_tvalid),
      .m_tready_i     (m_tready),
      .m_tdata_o      (m_tdata),
      .m_tlast_o      (m_tlast),
      .carry_valid_o  (carry_valid),
      .carry_o        (carry),
      .retire_valid_o (retire_valid),
      .retire_o       (retire),
      .idle_o         (idle),
      .event_o        (events)
  );

  // Expected record
  class record_c;
    logic      [         63:0] beats           [$];
    win_desc_t                 desc;
    logic                      engine;
    logic                      lost;
    logic                      carry_valid;
    logic      [FrameBits-1:0] carry;
    logic      [         15:0] sequence_number;
    logic                      obs_before;
  endclass

  record_c        expected                [$];
  int             errors;
  int             records_checked;
  int             lost_records;
  int             late_records;
  int             late_taken_records;
  int             carry_records;
  int             observable_records;
  int             done_events;
  int             lost_events;
  int             late_events;
  int             guard_events;
  int             frontier_events;
  int             frontier_records;
  int             cut_by_peel;
  int             abandoned_clean;
  int             abandoned_late;
  int             abandoned_ignored;
  int             abandoned_at_once;
  int             abandoned_behind_header;
  int             abandoned_after_edges;
  int             tready_percent;
  bit             tight;
  bit             full_rate;
  int             edge_stalls;
  int             full_rate_records;
  int             tail_max;
  int             ready_probes;
  int             size_records            [6];
  int             sizes_missing;
  logic    [15:0] model_sequence;
  logic    [ 1:0] model_obs;

  // Edge entry of the interface specification: valid, kind, window layer,
  // row and column
  function automatic logic [20:0] pack_entry(win_desc_t desc, edge_t item);
    logic [20:0] value;
    value = '0;
    value[20] = 1'b1;
    value[19:18] = item.kind;
    value[17:12] = 6'(item.layer - desc.first_layer);
    value[11:7] = item.row;
    value[6:2] = item.col;
    return value;
  endfunction

  // Records by edge count: 0, 1, 2, 3, 4 and more
  function automatic int size_class(int count);
    return count < 5 ? count : 5;
  endfunction

  // Model of one record from its descriptor and committed edges
  function automatic record_c model_record(win_desc_t desc, logic engine, lost_e lost,
                                           edge_t edges[$]);
    record_c rec;
    data_bits_t frame;
    logic [FrameBits-1:0] carry_bits;
    logic [63:0] word;
    logic parity;
    logic obs;
    logic empty;
    logic [20:0] entries[$];

    rec = new();
    rec.desc = desc;
    rec.engine = engine;
    rec.lost = lost != LostNone;
    rec.sequence_number = model_sequence;
    rec.obs_before = model_obs[desc.basis];
    empty = !engine && lost == LostNone;
    frame = '0;
    carry_bits = '0;
    parity = 1'b0;
    if (engine && !rec.lost) begin
      foreach (edges[i]) begin
        if (edges[i].kind == EdgeSpace) begin
          frame[frame_qubit_bit(desc.basis, edges[i].row, edges[i].col)] ^= 1'b1;
        end
        if (edges[i].carry) carry_bits[8*edges[i].row+edges[i].col] ^= 1'b1;
        parity ^= edges[i].left_boundary;
        if (desc.cfg.edge_list_en) entries.push_back(pack_entry(desc, edges[i]));
      end
    end

    word = '0;
    word[63:62] = rec.lost ? 2'd1 : 2'd0;
    word[61] = desc.basis;
    word[60] = desc.final_win;
    word[59] = desc.basis == desc.cfg.basis;
    word[58:53] = empty ? '0 : desc.num_layers;
    word[52:47] = empty ? '0 : desc.commit_layers;
    word[46:32] = desc.index[14:0];
    word[31:16] = desc.first_layer;
    word[15:0] = model_sequence;
    model_sequence++;
    rec.beats.push_back(word);

    if (!rec.lost) begin
      for (int i = 0; i < entries.size(); i += 3) begin
        word = '0;
        for (int lane = 0; lane < 3; lane++) begin
          if (i + lane < entries.size()) word[21*lane+:21] = entries[i+lane];
        end
        rec.beats.push_back(word);
      end
      for (int k = 0; k < (desc.cfg.distance + 1) / 2; k++) begin
        rec.beats.push_back(frame[64*k+:64]);
      end
    end

    // Session observable: parities of OK session-basis windows since index 0
    obs = desc.index == 0 ? 1'b0 : model_obs[desc.basis];
    if (!rec.lost) obs ^= parity;
    if (desc.basis == desc.cfg.basis) model_obs[desc.basis] = obs;

    word = '0;
    word[63:48] = 16'(rec.beats.size() + 1);
    word[47:32] = rec.lost ? 16'd0 : 16'(entries.size());
    word[10] = desc.session_final && !desc.obs_invalid && !rec.lost;
    word[9] = desc.session_final && (desc.raw_observable ^ obs);
    word[8] = !rec.lost && parity;
    word[7:4] = lost;
    word[0] = rec.lost;
    rec.beats.push_back(word);

    rec.carry_valid = engine && !rec.lost && !desc.final_win;
    rec.carry = carry_bits;
    return rec;
  endfunction

  // The ring guard closes an engine window as lost (ring guard), whatever the
  // engine finished with, while its header has not left. The expected record
  // is rebuilt in place with the sequence number and session observable it
  // was first given.
  function automatic void abandon_record(record_c rec);
    record_c lost_rec;
    edge_t none[$];
    logic [15:0] sequence_after;
    sequence_after = model_sequence;
    model_sequence = rec.sequence_number;
    model_obs[rec.desc.basis] = rec.obs_before;
    lost_rec = model_record(rec.desc, 1'b1, LostRingGuard, none);
    model_sequence = sequence_after;
    rec.lost = 1'b1;
    rec.carry_valid = 1'b0;
    rec.beats = lost_rec.beats;
  endfunction

  // After its header has left, an abandoned record is cut short: the header,
  // the full edge beats of the edges taken up to the abandon, then the status
  // beat of a lost window with the length of what was sent.
  function automatic void cut_record(record_c rec, int taken, lost_e reason = LostRingGuard);
    record_c lost_rec;
    edge_t none[$];
    logic [15:0] sequence_after;
    logic [63:0] status;
    logic [63:0] beats[$];
    sequence_after = model_sequence;
    model_sequence = rec.sequence_number;
    model_obs[rec.desc.basis] = rec.obs_before;
    lost_rec = model_record(rec.desc, 1'b1, reason, none);
    model_sequence = sequence_after;
    beats.push_back(rec.beats[0]);
    if (rec.desc.cfg.edge_list_en) begin
      for (int i = 0; i < taken / 3; i++) beats.push_back(rec.beats[1+i]);
    end
    status = lost_rec.beats[$];
    status[63:48] = 16'(beats.size() + 1);
    beats.push_back(status);
    rec.lost = 1'b1;
    rec.carry_valid = 1'b0;
    rec.beats = beats;
  endfunction

  // Random descriptor
  logic [WinIdxW-1:0] next_index[2];

  function automatic win_desc_t random_desc();
    win_desc_t desc;
    desc = '0;
    desc.basis = $urandom % 2;
    if ($urandom % 6 == 0) next_index[desc.basis] = 0;
    desc.index = next_index[desc.basis];
    next_index[desc.basis]++;
    desc.first_layer = $urandom;
    desc.first_round = $urandom;
    desc.num_layers = $urandom;
    desc.commit_layers = $urandom;
    desc.final_win = $urandom % 4 == 0;
    desc.cfg.basis = $urandom % 3 == 0 ? !desc.basis : desc.basis;
    desc.session_final = desc.final_win && desc.basis == desc.cfg.basis;
    desc.obs_invalid = $urandom % 5 == 0;
    desc.raw_observable = $urandom % 2;
    desc.cfg.distance = DistW'(3 + 2 * ($urandom % 8));
    desc.cfg.edge_list_en = $urandom % 4 != 0;
    desc.ready_time = now - TimeW'(tight ? $urandom_range(15, 0) : $urandom_range(399, 0));
    return desc;
  endfunction

  function automatic edge_t random_edge(win_desc_t desc);
    edge_t item;
    int d;
    d = desc.cfg.distance;
    item = '0;
    item.kind = edge_kind_e'($urandom % 4);
    item.layer = desc.first_layer + RoundW'($urandom % WindowLayersMax);
    if (item.kind == EdgeTime && $urandom % 3 == 0) item.layer = desc.first_layer + SeamLayer;
    if (item.kind == EdgeSpace) begin
      item.row = YW'($urandom % d);
      item.col = YW'($urandom % d);
      item.left_boundary = item.col == 0 && $urandom % 2;
    end else begin
      item.row   = YW'($urandom % (d + 1));
      item.col   = YW'($urandom % ((d - 1) / 2));
      item.carry = item.kind == EdgeTime && item.layer == desc.first_layer + SeamLayer;
    end
    return item;
  endfunction

  // Edges of one record, none twice, as the interface specifies
  function automatic void random_edges(win_desc_t desc, int count, ref edge_t edges[$]);
    bit seen[logic [27:0]];
    edge_t item;
    while (edges.size() < count) begin
      item = random_edge(desc);
      if (!seen.exists({item.kind, item.layer, item.row, item.col})) begin
        seen[{item.kind, item.layer, item.row, item.col}] = 1'b1;
        edges.push_back(item);
      end
    end
  endfunction

  // Drivers change inputs one time unit after the clock edge
  logic edge_fire_q;
  logic lost_fire_q;

  always @(posedge clk) begin
    edge_fire_q <= edge_valid && edge_ready;
    lost_fire_q <= lost_valid && lost_ready;
  end

  task automatic tick();
    @(posedge clk);
    #1;
  endtask

  // An item with a random gap before it, or none at full rate
  task automatic send_edge(edge_t item);
    if (!full_rate) while ($urandom % 4 == 0) tick();
    send_now(item);
  endtask

  task automatic send_now(edge_t item);
    edge_valid = 1'b1;
    edge_item  = item;
    do tick(); while (!edge_fire_q);
    edge_valid = 1'b0;
    edge_item  = 'x;
  endtask

  task automatic send_lost(win_desc_t desc);
    lost_valid  = 1'b1;
    window_desc = desc;
    do tick(); while (!lost_fire_q);
    lost_valid  = 1'b0;
    window_desc = 'x;
  endtask

  task automatic wait_idle();
    int cycles;
    cycles = 0;
    while ((!idle || expected.size() != 0) && cycles < 100000) begin
      tick();
      cycles++;
    end
    if (cycles >= 100000) begin
      $display("ERROR: no return to idle");
      errors++;
    end
  endtask

  // Ring guard pulse, one cycle
  task automatic pulse_abandon();
    abandon = 1'b1;
    tick();
    abandon = 1'b0;
  endtask

  task automatic start_window(win_desc_t desc);
    start = 1'b1;
    window_desc = desc;
    tick();
    start = 1'b0;
  endtask

  // One engine window, with a lost-path record just before its start or just
  // after its retire. The two share the descriptor and never overlap.
  task automatic engine_step(int mode);
    win_desc_t desc;
    win_desc_t other;
    edge_t edges[$];
    edge_t done;
    lost_e lost;
    record_c rec;
    record_c lost_rec;
    int count;
    logic [TimeW-1:0] tail;

    desc  = random_desc();
    lost  = $urandom % 8 == 0 ? lost_e'(2 + $urandom % 2) : LostNone;
    count = lost != LostNone ? 0 : random_count();
    random_edges(desc, count, edges);
    done = '0;
    done.done = 1'b1;
    done.lost = lost;

    other = random_desc();
    other.lost = $urandom % 3 == 0 ? LostNone : lost_e'(1 + $urandom % 6);

    if (mode == 1) begin
      lost_rec = model_record(other, 1'b0, other.lost, edges);
      expected.push_back(lost_rec);
    end
    rec = model_record(desc, 1'b1, lost, edges);
    expected.push_back(rec);
    if (lost == LostFrontier) frontier_records++;
    if (lost == LostNone && desc.cfg.edge_list_en) size_records[size_class(count)]++;
    if (mode == 2) begin
      lost_rec = model_record(other, 1'b0, other.lost, edges);
      expected.push_back(lost_rec);
    end

    if (mode == 1) send_lost(other);
    start_window(desc);
    repeat ($urandom % 5) tick();
    foreach (edges[i]) send_edge(edges[i]);
    send_edge(done);
    if (mode == 2) begin
      while (!idle) tick();
      send_lost(other);
    end
    wait_idle();

    // At full rate every item is taken when offered, and only the frame and
    // status beats follow the last one
    // The cycle count wraps, so the tail is taken in its width
    tail = last_tlast_time - last_item_time;
    if (full_rate && mode == 0) begin
      full_rate_records++;
      if (tail > TimeW'(TailMax)) begin
        $display("ERROR: record tail of %0d cycles at d = %0d", tail, desc.cfg.distance);
        errors++;
      end
      if (tail > TimeW'(tail_max)) tail_max = int'(tail);
    end
  endtask

  function automatic int random_count();
    int pick;
    pick = $urandom % 8;
    return pick < 5 ? pick : 5 + $urandom % 80;
  endfunction

  // An engine window abandoned by the ring guard before its first item,
  // during its edges, together with its end item, after its end item or after
  // its last edge while the end item is still out. The first gives a lost
  // record, the middle ones a record cut short with a lost status when the
  // end item is not taken with the abandon, and the fourth nothing. The
  // engine sends its end item soon after an abandon, often at once.
  task automatic abandon_step(int mode);
    win_desc_t desc;
    edge_t edges[$];
    edge_t done;
    lost_e lost;
    record_c rec;
    int count;
    int split;
    int more;
    bit taken;
    bit held;

    desc  = random_desc();
    lost  = mode != 1 && mode != 4 && $urandom % 4 == 0 ? lost_e'(2 + $urandom % 2) : LostNone;
    count = lost != LostNone ? 0 : random_count();
    if (mode == 1 && count < 6) count = 6 + $urandom % 12;
    random_edges(desc, count, edges);
    done = '0;
    done.done = 1'b1;
    done.lost = lost;
    rec = model_record(desc, 1'b1, lost, edges);
    expected.push_back(rec);
    if (lost == LostFrontier) frontier_records++;

    start_window(desc);
    repeat ($urandom % 5) tick();
    unique case (mode)
      0: begin
        repeat ($urandom % 20) tick();
        abandon_record(rec);
        abandoned_clean++;
        pulse_abandon();
        if ($urandom % 2) begin
          abandoned_at_once++;
          send_now(done);
        end else begin
          repeat ($urandom % 5) tick();
          foreach (edges[i]) send_edge(edges[i]);
          send_edge(done);
        end
      end
      1: begin
        // With the sink held, the header and up to three edges wait
        held = count > 5 && $urandom % 2 == 0;
        sink_hold = held;
        split = held ? ($urandom % 4 == 0 ? 1 + $urandom % 2 : 3) : 1 + $urandom % (count - 1);
        for (int i = 0; i < split; i++) send_edge(edges[i]);
        if ($urandom % 2) repeat ($urandom % 12) tick();
        cut_record(rec, split);
        abandoned_late++;
        if (held && split >= 3) abandoned_behind_header++;
        pulse_abandon();
        sink_hold = 1'b0;
        more = $urandom % 3 == 0 ? 0 : $urandom % 2 ? count - split : $urandom % (count - split);
        if (more == 0) abandoned_at_once++;
        for (int i = split; i < split + more; i++) send_edge(edges[i]);
        send_now(done);
      end
      2: begin
        foreach (edges[i]) send_edge(edges[i]);
        edge_valid = 1'b1;
        edge_item = done;
        abandon = 1'b1;
        tick();
        abandon = 1'b0;
        taken   = edge_fire_q;
        while (!edge_fire_q) tick();
        edge_valid = 1'b0;
        edge_item  = 'x;
        // The end item wins when it is taken in the cycle of the abandon
        if (taken) begin
          abandoned_ignored++;
        end else if (count != 0) begin
          cut_record(rec, count);
          abandoned_late++;
        end else begin
          abandon_record(rec);
          abandoned_clean++;
        end
      end
      3: begin
        foreach (edges[i]) send_edge(edges[i]);
        send_edge(done);
        pulse_abandon();
        abandoned_ignored++;
      end
      default: begin
        foreach (edges[i]) send_edge(edges[i]);
        repeat ($urandom % 16) tick();
        if (count != 0) begin
          cut_record(rec, count);
          abandoned_late++;
          abandoned_after_edges++;
        end else begin
          abandon_record(rec);
          abandoned_clean++;
        end
        pulse_abandon();
        abandoned_at_once++;
        send_now(done);
      end
    endcase
    wait_idle();
  endtask

  // The peel can lose its window after edges have left (its search ring
  // full). The end item then carries the reason, and the record is cut
  // short as after an abandon, with the full edge beats already sent.
  task automatic late_loss_step();
    win_desc_t desc;
    edge_t edges[$];
    edge_t done;
    record_c rec;
    int count;

    desc  = random_desc();
    count = 1 + random_count();
    random_edges(desc, count, edges);
    done = '0;
    done.done = 1'b1;
    done.lost = LostFrontier;
    rec = model_record(desc, 1'b1, LostNone, edges);
    expected.push_back(rec);

    start_window(desc);
    repeat ($urandom % 5) tick();
    foreach (edges[i]) send_edge(edges[i]);
    repeat ($urandom % 8) tick();
    cut_record(rec, count, LostFrontier);
    cut_by_peel++;
    frontier_records++;
    send_edge(done);
    wait_idle();
  endtask

  task automatic lost_step();
    win_desc_t desc;
    record_c rec;
    edge_t none[$];
    desc = random_desc();
    desc.lost = $urandom % 3 == 0 ? LostNone : lost_e'(1 + $urandom % 6);
    rec = model_record(desc, 1'b0, desc.lost, none);
    expected.push_back(rec);
    send_lost(desc);
    wait_idle();
  endtask

  // Time base and sink
  logic        [             63:0] beats            [$];
  logic                            status_seen;
  logic        [        TimeW-1:0] status_time;
  logic                            held_valid;
  logic        [             63:0] held_data;
  logic                            held_last;
  record_c                         current;
  record_c                         due;
  logic                            retire_due;
  // Carry words seen since the last retire
  logic        [FrameWords*64-1:0] carry_seen = '0;
  int unsigned                     carry_words = 0;
  logic                            carry_basis_seen;
  logic        [        TimeW-1:0] due_taken;
  logic        [             15:0] due_bound;
  logic        [        TimeW-1:0] last_item_time;
  logic        [        TimeW-1:0] last_tlast_time;

  // The edge ready must not follow m_tready within a cycle, so the probe
  // flips m_tready half a cycle after each edge and looks at the ready
  logic                            ready_seen;

  always @(negedge clk) begin
    if (rst_n) begin
      ready_seen = edge_ready;
      probe_flip = 1'b1;
      #1;
      if (edge_ready !== ready_seen) begin
        $display("ERROR: edge ready follows m_tready");
        errors++;
      end
      if (edge_valid && m_tvalid) ready_probes++;
      probe_flip = 1'b0;
    end
  end

  always @(posedge clk) begin
    now <= now + 1'b1;
    if (rst_n) begin
      sink_ready <= !sink_hold && $urandom % 100 < tready_percent;
      if (edge_valid && edge_ready) last_item_time <= now;
      if (m_tvalid && m_tready && m_tlast) last_tlast_time <= now;
      if (full_rate && edge_valid && !edge_ready) edge_stalls++;

      if (held_valid && !(m_tvalid && m_tdata == held_data && m_tlast == held_last)) begin
        $display("ERROR: record beat changed before it was taken");
        errors++;
      end
      held_valid <= m_tvalid && !m_tready;
      held_data  <= m_tdata;
      held_last  <= m_tlast;

      if (m_tvalid && m_tlast && !status_seen) begin
        status_seen <= 1'b1;
        status_time <= now;
      end

      if (events.window_done) done_events++;
      if (events.window_lost) lost_events++;
      if (events.fault_late) late_events++;
      if (events.fault_ring_guard) guard_events++;
      if (events.fault_frontier) frontier_events++;

      // Carry words come in index order, before the retire or with it
      if (carry_valid) begin
        if (carry.index !== 2'(carry_words) || carry_words >= FrameWords ||
            (carry_words > 0 && carry.basis !== carry_basis_seen)) begin
          $display("ERROR: carry word %0d of basis %0d after %0d words", carry.index, carry.basis,
                   carry_words);
          errors++;
        end else begin
          carry_seen[64*carry.index+:64] = carry.data;
        end
        carry_basis_seen = carry.basis;
        carry_words++;
      end

      // Retire follows the last beat by one cycle
      retire_due <= 1'b0;
      if (retire_due) begin
        if (!retire_valid) begin
          $display("ERROR: no retire after the last beat");
          errors++;
        end else if (retire.basis !== due.desc.basis || retire.index !== due.desc.index ||
                     retire.engine !== due.engine || retire.lost !== due.lost ||
                     retire.late !== (due_taken > TimeW'(due_bound)) ||
                     retire.latency !== (due_taken > 65535 ? 16'hffff : due_taken[15:0])) begin
          $display("ERROR: retire %p", retire);
          $display("       want basis %0d index %0d engine %0d lost %0d late %0d latency %0d",
                   due.desc.basis, due.desc.index, due.engine, due.lost,
                   due_taken > TimeW'(due_bound), due_taken);
          errors++;
        end
        if (carry_words != (due.carry_valid ? FrameWords : 0) ||
            (due.carry_valid && (carry_seen !== (FrameWords * 64)'(due.carry) ||
                                 carry_basis_seen !== due.desc.basis))) begin
          $display("ERROR: %0d carry words, basis %0d %h, want valid %0d %h", carry_words,
                   carry_basis_seen, carry_seen, due.carry_valid, due.carry);
          errors++;
        end
        carry_words = 0;
        carry_seen  = '0;
      end else if (retire_valid) begin
        $display("ERROR: retire without a last beat");
        errors++;
      end

      if (m_tvalid && m_tready) begin
        beats.push_back(m_tdata);
        if (m_tlast) begin
          logic [TimeW-1:0] presented;
          logic [TimeW-1:0] taken;
          logic [63:0] want_status;
          logic late;
          status_seen <= 1'b0;
          if (expected.size() == 0) begin
            $display("ERROR: unexpected record");
            errors++;
          end else begin
            current = expected.pop_front();
            presented = (status_seen ? status_time : now) - current.desc.ready_time;
            taken = now - current.desc.ready_time;
            late = presented > TimeW'(latency_bound);
            want_status = current.beats[current.beats.size()-1];
            want_status[11] = late;
            if (beats.size() != current.beats.size()) begin
              $display("ERROR: record of %0d beats, want %0d", beats.size(), current.beats.size());
              errors++;
            end else begin
              current.beats[current.beats.size()-1] = want_status;
              foreach (beats[i]) begin
                if (beats[i] !== current.beats[i]) begin
                  $display("ERROR: beat %0d of %0d is %h, want %h", i, beats.size(), beats[i],
                           current.beats[i]);
                  errors++;
                end
              end
            end
            retire_due <= 1'b1;
            due <= current;
            due_taken <= taken;
            due_bound <= latency_bound;
            records_checked++;
            if (current.lost) lost_records++;
            if (late) late_records++;
            if (taken > TimeW'(latency_bound)) late_taken_records++;
            if (current.carry_valid && current.carry != 0) carry_records++;
            if (want_status[10]) observable_records++;
          end
          beats.delete();
        end
      end

    end
  end

  initial begin
    void'($urandom(32'h5eed_0002));
    now = TimeW'(-3000);
    latency_bound = 16'd100;
    start = 1'b0;
    window_desc = '0;
    lost_valid = 1'b0;
    abandon = 1'b0;
    edge_valid = 1'b0;
    edge_item = '0;
    sink_ready = 1'b0;
    sink_hold = 1'b0;
    probe_flip = 1'b0;
    full_rate = 1'b0;
    edge_stalls = 0;
    full_rate_records = 0;
    tail_max = 0;
    ready_probes = 0;
    abandoned_at_once = 0;
    abandoned_behind_header = 0;
    abandoned_after_edges = 0;
    foreach (size_records[i]) size_records[i] = 0;
    sizes_missing = 0;
    errors = 0;
    records_checked = 0;
    lost_records = 0;
    late_records = 0;
    late_taken_records = 0;
    carry_records = 0;
    observable_records = 0;
    done_events = 0;
    lost_events = 0;
    late_events = 0;
    guard_events = 0;
    frontier_events = 0;
    frontier_records = 0;
    cut_by_peel = 0;
    abandoned_clean = 0;
    abandoned_late = 0;
    abandoned_ignored = 0;
    status_seen = 1'b0;
    retire_due = 1'b0;
    held_valid = 1'b0;
    tready_percent = 100;
    tight = 1'b0;
    model_sequence = '0;
    model_obs = '0;
    next_index[0] = '0;
    next_index[1] = '0;
    repeat (3) tick();
    rst_n = 1'b1;
    // The frame and carry are shifted clear after reset
    while (!idle) tick();

    for (int step = 0; step < Steps; step++) begin
      tready_percent = step % 5 == 0 ? 100 : 10 + $urandom % 91;
      full_rate = step % 5 == 0 && step % 2 == 0;
      // Tight steps put the latency near the bound, so the boundary case is hit
      tight = step % 3 == 0;
      latency_bound = tight ? 16'(20 + $urandom % 31) : 16'(1 + $urandom % 300);
      if ($urandom % 4 == 0) lost_step();
      else if (full_rate) engine_step(0);
      else if ($urandom % 5 == 0) abandon_step($urandom % 5);
      else if ($urandom % 12 == 0) late_loss_step();
      else engine_step($urandom % 3);
      if (errors > 20) break;
    end
    repeat (5) tick();

    if (done_events != records_checked || lost_events != lost_records ||
        late_events != late_taken_records) begin
      $display("ERROR: events done %0d lost %0d late %0d, want %0d %0d %0d", done_events,
               lost_events, late_events, records_checked, lost_records, late_taken_records);
      errors++;
    end
    if (guard_events != abandoned_clean + abandoned_late) begin
      $display("ERROR: %0d ring-guard fault events, want %0d", guard_events,
               abandoned_clean + abandoned_late);
      errors++;
    end
    if (frontier_events != frontier_records) begin
      $display("ERROR: %0d frontier fault events, want %0d", frontier_events, frontier_records);
      errors++;
    end
    if (expected.size() != 0) begin
      $display("ERROR: %0d records never came", expected.size());
      errors++;
    end
    if (edge_stalls != 0) begin
      $display("ERROR: %0d edge stalls at full rate with the sink always ready", edge_stalls);
      errors++;
    end
    $display("abandoned: %0d before the header, %0d after it (%0d after the last edge)",
             abandoned_clean, abandoned_late, abandoned_after_edges);
    $display("abandoned: %0d ignored after the end item, %0d with the end item at once",
             abandoned_ignored, abandoned_at_once);
    $display("abandoned: %0d with a full edge beat behind the header", abandoned_behind_header);
    $display("cut short by a loss of the peel: %0d", cut_by_peel);
    foreach (size_records[i]) if (size_records[i] == 0) sizes_missing++;
    $display("records by edge count 0 to 4 and more: %0d %0d %0d %0d %0d %0d", size_records[0],
             size_records[1], size_records[2], size_records[3], size_records[4], size_records[5]);
    $display("full rate records %0d, longest tail %0d cycles, ready probes with both valid %0d",
             full_rate_records, tail_max, ready_probes);
    $display("records %0d, lost %0d, late %0d, with carry %0d, observable valid %0d, errors %0d",
             records_checked, lost_records, late_records, carry_records, observable_records,
             errors);
    if (errors == 0 && records_checked > Steps && lost_records > 0 && late_records > 0 &&
        carry_records > 0 && observable_records > 0 && abandoned_clean > 0 && abandoned_late > 0 &&
        abandoned_ignored > 0 && abandoned_at_once > 0 && abandoned_after_edges > 0 &&
        abandoned_behind_header > 0 && cut_by_peel > 0 &&
        full_rate_records > 0 && ready_probes > 0 && sizes_missing == 0)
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
