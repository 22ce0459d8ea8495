// Window controller.
// Each stored round steps a per-basis window schedule, and every window that
// becomes ready is queued as a descriptor, lost already when it holds a bad
// round. When the basis scheduler grants a basis, its queue head is started on
// the engine, or sent on the lost path when it is lost or empty. While the
// engine is idle, the window that will be ready first is started early and
// loads as its rounds arrive. It is dropped with load_abort when another
// window becomes ready first or its shape turns out different. The ring guard
// abandons windows instead of holding the ingress.
module bsq_window_ctrl
  import bsq_pkg::*;
#(
    parameter cfg_t Cfg = CfgDefault,
    parameter type begin_t = round_begin_t,
    parameter type round_t = round_evt_t,
    parameter type desc_t = win_desc_t,
    parameter type retire_t = bsq_pkg::retire_t,
    parameter type event_t = bsq_pkg::event_t
) (
    input  logic                            clk_i,
    input  logic                            rst_ni,
    output logic    [ TimeW-1:0]            now_o,
    input  logic                            init_done_i,
    input  logic                            begin_valid_i,
    output logic                            begin_ready_o,
    input  begin_t                          begin_i,
    input  logic                            round_valid_i,
    output logic                            round_ready_o,
    input  round_t                          round_i,
    output logic                            stored_valid_o,
    output logic    [RoundW-1:0]            stored_round_o,
    output logic    [       1:0]            cand_valid_o,
    output logic    [       1:0][TimeW-1:0] cand_time_o,
    input  logic                            grant_valid_i,
    input  logic                            grant_basis_i,
    input  logic                            engine_idle_i,
    output logic                            start_o,
    output desc_t                           desc_o,
    output logic                            load_abort_o,
    input  logic                            load_done_i,
    output logic                            record_start_o,
    output logic                            abandon_o,
    input  logic                            erased_i,
    output logic                            lost_valid_o,
    input  logic                            lost_ready_i,
    input  logic                            retire_valid_i,
    input  retire_t                         retire_i,
    output logic                            engine_busy_o,
    output event_t                          event_o
);

  // The queue holds WaitMax windows waiting to be decoded, which covers the
  // operating envelope, where at most one window of a basis waits. The third
  // entry takes the window that a new one pushes out, or another lost window,
  // until its record can be sent. When every entry of a basis is taken, round
  // events wait.
  localparam int unsigned QueueDepth = 3;
  localparam int unsigned WaitMax = 2;
  localparam int unsigned IdxW = $clog2(QueueDepth);
  localparam int unsigned CountW = IdxW + 1;
  localparam logic [RoundW-1:0] RingRounds = RoundW'(RingSlots);
  localparam logic [RoundW-1:0] ErsRounds = RoundW'(ErsDepth);

  // Cycle counter
  logic [TimeW-1:0] now_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) now_q <= '0;
    else now_q <= now_q + 1'b1;
  end

  assign now_o = now_q;

  // Queue entry: the descriptor fields that are not derived at dispatch.
  // Windows of a basis leave the queue in index order, so an entry keeps only
  // whether it is the first of its session, and the index is counted at the head.
  typedef struct packed {
    logic                first;
    logic [RoundW-1:0]   first_round;
    logic [RoundW-1:0]   first_layer;
    logic [SlotW-1:0]    first_slot;
    logic [ErsSlotW-1:0] first_ers_slot;
    logic [WinLenW-1:0]  num_layers;
    logic                final_win;
    logic                raw_observable;
    logic [TimeW-1:0]    ready_time;
    sess_cfg_t           cfg;
  } entry_t;

  // Ring slot of a round near the newest stored round, one wrap at most
  function automatic logic [SlotW-1:0] ring_slot(
      logic [RoundW-1:0] round, logic [RoundW-1:0] ref_round, logic [SlotW-1:0] ref_slot);
    logic [SlotW+1:0] sum;
    sum = {2'b00, ref_slot} + (SlotW + 2)'(round - ref_round);
    if (sum[SlotW+1]) return SlotW'(sum + (SlotW + 2)'(RingSlots));
    else if (sum >= (SlotW + 2)'(RingSlots)) return SlotW'(sum - (SlotW + 2)'(RingSlots));
    else return sum[SlotW-1:0];
  endfunction

  function automatic logic [ErsSlotW-1:0] ers_slot(
      logic [RoundW-1:0] round, logic [RoundW-1:0] ref_round, logic [ErsSlotW-1:0] ref_slot);
    logic [ErsSlotW+1:0] sum;
    sum = {2'b00, ref_slot} + (ErsSlotW + 2)'(round - ref_round);
    if (sum[ErsSlotW+1]) return ErsSlotW'(sum + (ErsSlotW + 2)'(ErsDepth));
    else if (sum >= (ErsSlotW + 2)'(ErsDepth)) return ErsSlotW'(sum - (ErsSlotW + 2)'(ErsDepth));
    else return sum[ErsSlotW-1:0];
  endfunction

  // Queue index a number of entries on, with the wrap of a ring of any depth
  function automatic logic [IdxW-1:0] queue_step(logic [IdxW-1:0] index, logic [IdxW-1:0] step);
    logic [IdxW:0] sum;
    sum = {1'b0, index} + {1'b0, step};
    if (sum >= (IdxW + 1)'(QueueDepth)) return IdxW'(sum - (IdxW + 1)'(QueueDepth));
    else return IdxW'(sum);
  endfunction

  // Queue state, declared early for the ready terms
  logic   [CountW-1:0] count_q        [2];
  logic   [       1:0] queue_room;

  // Round capture
  logic                evt_valid_q;
  round_t              evt_q;
  logic   [RoundW-1:0] evt_layer_q;
  logic   [RoundW-1:0] start_round_q;
  logic                round_take;
  logic                stored_valid_q;
  logic   [RoundW-1:0] stored_round_q;

  assign queue_room[0] = count_q[0] < CountW'(QueueDepth);
  assign queue_room[1] = count_q[1] < CountW'(QueueDepth);
  assign round_ready_o = !evt_valid_q && &queue_room;
  assign round_take = round_valid_i && round_ready_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      evt_valid_q    <= 1'b0;
      evt_layer_q    <= '0;
      start_round_q  <= '0;
      stored_valid_q <= 1'b0;
      stored_round_q <= '0;
    end else begin
      evt_valid_q <= round_take;
      if (round_take) begin
        evt_layer_q <= round_i.session_start ? '0 : round_i.round - start_round_q;
        if (round_i.session_start) start_round_q <= round_i.round;
      end

      // A round is handed to the load only once its windows are known
      if (evt_valid_q) begin
        stored_valid_q <= 1'b1;
        stored_round_q <= evt_q.round;
      end
    end
  end

  // The event is read only while evt_valid_q is set or after a first event
  // has opened a schedule, so it needs no reset
  always_ff @(posedge clk_i) begin
    if (round_take) evt_q <= round_i;
  end

  assign stored_valid_o = stored_valid_q;
  assign stored_round_o = stored_round_q;

  // Bad rounds seen in the session
  logic              sess_start;
  logic              taint_seen_q;
  logic [RoundW-1:0] taint_layer_q;
  logic              taint_seen;
  logic [RoundW-1:0] taint_layer;

  assign sess_start  = evt_q.session_start;
  assign taint_seen  = (taint_seen_q && !sess_start) || evt_q.tainted;
  assign taint_layer = evt_q.tainted ? evt_layer_q : taint_layer_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      taint_seen_q  <= 1'b0;
      taint_layer_q <= '0;
    end else if (evt_valid_q) begin
      taint_seen_q  <= taint_seen;
      taint_layer_q <= taint_layer;
    end
  end

  // Window schedule per basis
  logic   [        1:0] make;
  entry_t               make_entry  [2];
  lost_e  [        1:0] make_lost;
  logic   [        1:0] future_open;
  logic   [ RoundW-1:0] future_start[2];
  logic   [ RoundW-1:0] future_ready[2];
  logic   [WinIdxW-1:0] future_index[2];
  logic   [WinIdxW-1:0] make_index  [2];

  for (genvar b = 0; b < 2; b++) begin : g_schedule
    logic [  RoundW-1:0] next_start_q;
    logic [  RoundW-1:0] next_ready_q;
    logic [ WinIdxW-1:0] index_q;
    logic                open_q;
    logic                is_session;
    logic [ WinLenW-1:0] half_commit;
    logic [  RoundW-1:0] start_layer;
    logic [  RoundW-1:0] ready_layer;
    logic [ WinIdxW-1:0] index;
    logic                open;
    logic                regular;
    logic                closing;
    logic [ WinLenW-1:0] span;
    logic [ WinLenW-1:0] num_layers;
    logic [     SlotW:0] slot_back;
    logic [   SlotW-1:0] first_slot;
    logic [  ErsSlotW:0] ers_back;
    logic [ErsSlotW-1:0] first_ers_slot;
    logic [  RoundW-1:0] taint_gap;
    logic                has_taint;

    assign is_session  = evt_q.cfg.basis == 1'(b);
    assign half_commit = (evt_q.cfg.commit_len + 1'b1) >> 1;

    // A session start replaces the state left by the previous session
    always_comb begin
      if (sess_start) begin
        start_layer = is_session ? '0 : RoundW'(1);
        ready_layer = is_session ? RoundW'(evt_q.cfg.commit_len) + RoundW'(evt_q.cfg.buffer_len) -
            1'b1 : RoundW'(half_commit) + RoundW'(evt_q.cfg.buffer_len);
        index = '0;
        open = 1'b1;
      end else begin
        start_layer = next_start_q;
        ready_layer = next_ready_q;
        index       = index_q;
        open        = open_q;
      end
    end

    // Regular and final windows
    assign regular = evt_valid_q && open && !evt_q.readout && !evt_q.last_round &&
        evt_layer_q == ready_layer;
    assign closing = evt_valid_q && open &&
        (is_session ? evt_q.readout : evt_q.last_round && !evt_q.readout);

    // The span wraps to all ones for the empty final window, so its layer
    // count comes out as zero.
    assign span = evt_layer_q[WinLenW-1:0] - start_layer[WinLenW-1:0];
    assign num_layers = span + 1'b1;

    assign slot_back = {1'b0, evt_q.slot} - {1'b0, span[SlotW-1:0]};
    assign first_slot = (num_layers == '0) ? evt_q.slot :
        slot_back[SlotW] ? slot_back[SlotW-1:0] + SlotW'(RingSlots) : slot_back[SlotW-1:0];

    // The erasure slot is counted back from the ready round like the event slot
    assign ers_back = {1'b0, evt_q.ers_slot} - {1'b0, span[ErsSlotW-1:0]};
    assign first_ers_slot = (num_layers == '0) ? evt_q.ers_slot :
        ers_back[ErsSlotW] ? ers_back[ErsSlotW-1:0] + ErsSlotW'(ErsDepth) : ers_back[ErsSlotW-1:0];

    // Bad rounds inside the window
    assign taint_gap = taint_layer - start_layer;
    assign has_taint = taint_seen && !taint_gap[RoundW-1] && num_layers != '0;

    always_comb begin
      if (has_taint || (closing && is_session && (evt_q.session_tainted || taint_seen))) begin
        make_lost[b] = LostMalformed;
      end else begin
        make_lost[b] = LostNone;
      end
    end

    always_comb begin
      make_entry[b].first          = index == '0;
      make_entry[b].first_round    = start_round_q + start_layer;
      make_entry[b].first_layer    = start_layer;
      make_entry[b].first_slot     = first_slot;
      make_entry[b].first_ers_slot = first_ers_slot;
      make_entry[b].num_layers     = num_layers;
      make_entry[b].final_win      = closing;
      make_entry[b].raw_observable = closing && is_session && evt_q.raw_observable;
      make_entry[b].ready_time     = evt_q.arrival;
      make_entry[b].cfg            = evt_q.cfg;
    end
    assign make[b] = regular || closing;
    assign make_index[b] = index;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        next_start_q <= '0;
        next_ready_q <= '0;
        index_q      <= '0;
        open_q       <= 1'b0;
      end else if (evt_valid_q) begin
        next_start_q <= regular ? start_layer + RoundW'(num_layers - evt_q.cfg.buffer_len) :
            start_layer;
        next_ready_q <= regular ? ready_layer + RoundW'(evt_q.cfg.commit_len) : ready_layer;
        index_q <= make[b] ? index + 1'b1 : index;
        open_q <= open && !closing;
      end
    end

    // Next window of the basis as a regular window, for an early load
    assign future_open[b]  = open_q;
    assign future_start[b] = next_start_q;
    assign future_ready[b] = next_ready_q;
    assign future_index[b] = index_q;
  end

  // Dispatch state
  logic                             desc_valid_q;
  logic                             start_q;
  logic                             lost_valid_q;
  desc_t                            desc_q;
  logic                             engine_busy_q;
  logic                             eng_basis_q;
  logic  [WinIdxW-1:0]              eng_index_q;
  logic  [ RoundW-1:0]              eng_first_round_q;
  logic                             loading_q;
  logic                             early_q;
  logic                             early_ready_q;
  logic                             abandoned_q;
  logic                             abort_q;
  logic                             abandon_q;
  logic  [        1:0][WinIdxW-1:0] next_index_q;
  logic                             record_q;
  logic  [        1:0]              wait_retire_q;
  logic  [        1:0]              prev_lost_q;
  logic  [        1:0]              sess_lost_q;

  // Ring guard on the window in the engine. While it loads, a round that
  // would overwrite its events or erasure rows aborts the load and the window
  // goes out lost. After its load only the erasure ring matters, and the
  // window is flagged for the record source to close as lost. A window whose
  // record retires in this cycle is past the guard, and so is one without an
  // erased qubit, because the engine reads no erasure row for it after load.
  logic                             retire_engine;
  logic                             begin_take;
  logic  [ RoundW-1:0]              engine_gap;
  logic                             load_conflict;
  logic                             decode_conflict;
  logic                             guard_abort;

  assign begin_ready_o = 1'b1;
  assign begin_take = begin_valid_i;
  assign engine_gap = begin_i.round - eng_first_round_q;
  assign load_conflict   = begin_take && loading_q && !engine_gap[RoundW-1] &&
      engine_gap >= RingRounds;
  assign decode_conflict = begin_take && engine_busy_q && !loading_q && !abandoned_q &&
      erased_i && !retire_engine && !engine_gap[RoundW-1] && engine_gap >= ErsRounds;
  // A load that completes in this cycle no longer needs the ring
  assign guard_abort = load_conflict && (!early_q || early_ready_q) && !load_done_i;

  // Queue per basis: a ring of entries with a lost reason each
  logic   [1:0] pop;
  logic   [1:0] push;
  entry_t       head_entry  [2];
  lost_e  [1:0] head_lost;
  logic   [1:0] fault_guard;

  for (genvar b = 0; b < 2; b++) begin : g_queue
    entry_t                  entry_q    [QueueDepth];
    lost_e  [QueueDepth-1:0] lost_q;
    logic   [QueueDepth-1:0] valid_q;
    logic   [      IdxW-1:0] head_q;
    logic   [      IdxW-1:0] tail_q;
    logic   [QueueDepth-1:0] guard_hit;
    logic   [QueueDepth-1:0] ok;
    logic   [QueueDepth-1:0] ok_waiting;
    logic   [QueueDepth-1:0] ok_age;
    logic   [QueueDepth-1:0] evict;
    logic   [    CountW-1:0] ok_count;
    logic   [      IdxW-1:0] ok_oldest;
    logic                    push_good;

    assign pop[b] = grant_valid_i && grant_basis_i == 1'(b);

    // Every begin moves both rings on by one slot, so a waiting window first
    // loses data exactly when the round of its first event slot comes around
    // again. The erasure ring is deeper, so comparing event slots is enough.
    for (genvar i = 0; i < QueueDepth; i++) begin : g_guard
      assign guard_hit[i] = begin_take && valid_q[i] && lost_q[i] == LostNone &&
          entry_q[i].num_layers != '0 && begin_i.slot == entry_q[i].first_slot;
      assign ok[i] = valid_q[i] && lost_q[i] == LostNone && !guard_hit[i];
    end

    // Good windows in age order, oldest first
    assign ok_waiting = ok & ~(QueueDepth'(pop[b]) << head_q);
    assign ok_age = QueueDepth'({ok_waiting, ok_waiting} >> head_q);

    always_comb begin
      ok_count = '0;
      for (int i = 0; i < QueueDepth; i++) ok_count += CountW'(ok_waiting[i]);
    end

    always_comb begin
      ok_oldest = '0;
      for (int k = QueueDepth - 1; k >= 0; k--) begin
        if (ok_age[k]) ok_oldest = queue_step(head_q, IdxW'(k));
      end
    end

    // A new good window over a full wait list pushes out the oldest good one
    assign push_good = push[b] && make_lost[b] == LostNone;
    assign evict = (push_good && ok_count >= CountW'(WaitMax)) ? QueueDepth'(1) << ok_oldest : '0;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        lost_q <= '0;
        valid_q <= '0;
        head_q <= '0;
        tail_q <= '0;
        count_q[b] <= '0;
      end else begin
        for (int i = 0; i < QueueDepth; i++) begin
          if (guard_hit[i]) lost_q[i] <= LostRingGuard;
          if (evict[i]) lost_q[i] <= LostQueue;
        end
        if (pop[b]) begin
          valid_q[head_q] <= 1'b0;
          head_q <= queue_step(head_q, IdxW'(1));
        end
        if (push[b]) begin
          valid_q[tail_q] <= 1'b1;
          lost_q[tail_q] <= make_lost[b];
          tail_q <= queue_step(tail_q, IdxW'(1));
        end
        count_q[b] <= count_q[b] + CountW'(push[b]) - CountW'(pop[b]);
      end
    end

    // One register per entry. As an array the entries are read as a memory,
    // which synthesis rounds up to a power of two.
    for (genvar i = 0; i < QueueDepth; i++) begin : g_entry
      entry_t entry_d;

      always_ff @(posedge clk_i) begin
        if (push[b] && tail_q == IdxW'(i)) entry_d <= make_entry[b];
      end

      assign entry_q[i] = entry_d;
    end

    // Head, with this cycle's ring guard applied
    assign head_entry[b]  = entry_q[head_q];
    assign head_lost[b]   = guard_hit[head_q] ? LostRingGuard : lost_q[head_q];
    assign fault_guard[b] = |guard_hit || |evict;
  end

  // Early load: the next window of the basis that is ready first, started
  // once that basis has no record outstanding, so its carry is in the store
  logic                dispatch_free;
  logic                queues_empty;
  logic                early_basis;
  logic  [ RoundW-1:0] early_order;
  logic  [ RoundW-1:0] early_gap;
  logic                early_ahead;
  logic                early_go;
  desc_t               early_desc;
  logic  [WinLenW-1:0] early_layers;

  assign dispatch_free = init_done_i && !engine_busy_q && !desc_valid_q && !grant_valid_i;
  assign queues_empty  = count_q[0] == '0 && count_q[1] == '0;
  assign early_order   = future_ready[1] - future_ready[0];

  always_comb begin
    unique case (future_open)
      2'b01:   early_basis = 1'b0;
      2'b10:   early_basis = 1'b1;
      default: early_basis = early_order[RoundW-1];
    endcase
  end

  // A predicted ready round that has passed without a window is the last
  // syndrome round, whose window is folded into the final one. Its rounds are
  // all stored, so an early load would complete before the window is ready.
  assign early_gap = future_ready[early_basis] - evt_layer_q;
  assign early_ahead = !early_gap[RoundW-1] && early_gap != '0;

  assign early_layers = WinLenW'(future_ready[early_basis] - future_start[early_basis]) + 1'b1;
  assign early_go = dispatch_free && engine_idle_i && queues_empty && !evt_valid_q &&
      |future_open && !wait_retire_q[early_basis] && early_ahead;

  always_comb begin
    early_desc = '0;
    early_desc.basis = early_basis;
    early_desc.index = future_index[early_basis];
    early_desc.first_round = start_round_q + future_start[early_basis];
    early_desc.first_layer = future_start[early_basis];
    early_desc.first_slot = ring_slot(early_desc.first_round, evt_q.round, evt_q.slot);
    early_desc.first_ers_slot = ers_slot(early_desc.first_round, evt_q.round, evt_q.ers_slot);
    early_desc.num_layers = early_layers;
    early_desc.commit_layers = early_layers - evt_q.cfg.buffer_len;
    early_desc.open_bottom    = (future_index[early_basis] == '0) ?
        evt_q.cfg.basis != early_basis : prev_lost_q[early_basis];
    early_desc.open_top = 1'b1;
    early_desc.lost = LostNone;
    early_desc.cfg = evt_q.cfg;
  end

  // The early window becomes ready as predicted, or the load is dropped
  logic early_match;
  logic early_miss;

  assign early_match = early_q && !early_ready_q && make[eng_basis_q] &&
      make_lost[eng_basis_q] == LostNone && !make_entry[eng_basis_q].final_win &&
      make_index[eng_basis_q] == eng_index_q &&
      make_entry[eng_basis_q].num_layers == desc_q.num_layers;
  assign early_miss = early_q && !early_ready_q && evt_valid_q && !early_match &&
      (|make || sess_start);

  always_comb begin
    push = make;
    if (early_match) push[eng_basis_q] = 1'b0;
  end

  // Candidates for the basis scheduler
  for (genvar b = 0; b < 2; b++) begin : g_cand
    assign cand_valid_o[b] = dispatch_free && count_q[b] != '0 && !wait_retire_q[b];
    assign cand_time_o[b]  = head_entry[b].ready_time;
  end

  // Granted head as a descriptor, with the lost history of its basis
  entry_t grant_entry;
  logic [WinIdxW-1:0] grant_index;
  desc_t grant_desc;
  logic grant_lost;
  logic grant_first;
  logic grant_session;

  assign grant_entry   = head_entry[grant_basis_i];
  assign grant_lost    = head_lost[grant_basis_i] != LostNone;
  assign grant_index   = grant_entry.first ? '0 : next_index_q[grant_basis_i];
  assign grant_first   = grant_entry.first;
  assign grant_session = grant_entry.cfg.basis == grant_basis_i;

  always_comb begin
    grant_desc = '0;
    grant_desc.basis = grant_basis_i;
    grant_desc.index = grant_index;
    grant_desc.first_round = grant_entry.first_round;
    grant_desc.first_layer = grant_entry.first_layer;
    grant_desc.first_slot = grant_entry.first_slot;
    grant_desc.first_ers_slot = grant_entry.first_ers_slot;
    grant_desc.num_layers = grant_entry.num_layers;
    grant_desc.commit_layers  = grant_entry.final_win ? grant_entry.num_layers :
        grant_entry.num_layers - grant_entry.cfg.buffer_len;
    grant_desc.open_bottom = grant_first ? !grant_session : prev_lost_q[grant_basis_i];
    grant_desc.open_top = !(grant_entry.final_win && grant_session);
    grant_desc.final_win = grant_entry.final_win;
    grant_desc.session_final = grant_entry.final_win && grant_session;
    grant_desc.obs_invalid    = grant_entry.final_win && grant_session &&
        (grant_lost || (sess_lost_q[grant_basis_i] && !grant_first));
    grant_desc.raw_observable = grant_entry.raw_observable;
    grant_desc.lost = head_lost[grant_basis_i];
    grant_desc.ready_time = grant_entry.ready_time;
    grant_desc.cfg = grant_entry.cfg;
  end

  // Start, lost path and retire bookkeeping. One descriptor register serves
  // every output, because nothing is dispatched while the engine holds a
  // window or a lost descriptor waits.
  assign retire_engine = retire_valid_i && engine_busy_q && !loading_q &&
      retire_i.basis == eng_basis_q && retire_i.index == eng_index_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      desc_valid_q      <= 1'b0;
      start_q           <= 1'b0;
      lost_valid_q      <= 1'b0;
      engine_busy_q     <= 1'b0;
      eng_basis_q       <= 1'b0;
      eng_index_q       <= '0;
      eng_first_round_q <= '0;
      loading_q         <= 1'b0;
      early_q           <= 1'b0;
      early_ready_q     <= 1'b0;
      abandoned_q       <= 1'b0;
      abort_q           <= 1'b0;
      abandon_q         <= 1'b0;
      next_index_q      <= '0;
      record_q          <= 1'b0;
      wait_retire_q     <= '0;
      prev_lost_q       <= '0;
      sess_lost_q       <= '0;
    end else begin
      start_q   <= 1'b0;
      abort_q   <= 1'b0;
      abandon_q <= decode_conflict;
      record_q  <= 1'b0;
      if (start_q && !lost_valid_q) desc_valid_q <= 1'b0;
      if (lost_valid_q && lost_ready_i) begin
        lost_valid_q <= 1'b0;
        desc_valid_q <= 1'b0;
      end
      if (retire_engine) engine_busy_q <= 1'b0;
      if (decode_conflict) abandoned_q <= 1'b1;

      if (retire_valid_i) begin
        wait_retire_q[retire_i.basis] <= 1'b0;
        if (retire_i.lost) begin
          prev_lost_q[retire_i.basis] <= 1'b1;
          sess_lost_q[retire_i.basis] <= 1'b1;
        end
      end

      // Load complete: the record source takes the final descriptor
      if (load_done_i && loading_q) begin
        loading_q <= 1'b0;
        record_q  <= 1'b1;
      end

      // The early window became ready as predicted
      if (early_match) begin
        next_index_q[eng_basis_q]  <= eng_index_q + 1'b1;
        early_ready_q              <= 1'b1;
        wait_retire_q[eng_basis_q] <= 1'b1;
        prev_lost_q[eng_basis_q]   <= 1'b0;
        sess_lost_q[eng_basis_q]   <= sess_lost_q[eng_basis_q] && eng_index_q != '0;
      end

      // Drop the early window. Nothing of it has reached the record source.
      if (early_miss) begin
        abort_q       <= 1'b1;
        engine_busy_q <= 1'b0;
        loading_q     <= 1'b0;
        early_q       <= 1'b0;
      end else if (guard_abort) begin
        abort_q       <= 1'b1;
        engine_busy_q <= 1'b0;
        loading_q     <= 1'b0;
        early_q       <= 1'b0;
        desc_valid_q  <= 1'b1;
        lost_valid_q  <= 1'b1;
      end
      if (grant_valid_i) begin
        next_index_q[grant_basis_i]  <= grant_index + 1'b1;
        desc_valid_q                 <= 1'b1;
        wait_retire_q[grant_basis_i] <= 1'b1;
        prev_lost_q[grant_basis_i]   <= grant_lost;
        sess_lost_q[grant_basis_i]   <= grant_lost || (sess_lost_q[grant_basis_i] && !grant_first);
        if (grant_lost || grant_entry.num_layers == '0) begin
          lost_valid_q <= 1'b1;
        end else begin
          start_q           <= 1'b1;
          engine_busy_q     <= 1'b1;
          eng_basis_q       <= grant_basis_i;
          eng_index_q       <= grant_index;
          eng_first_round_q <= grant_entry.first_round;
          loading_q         <= 1'b1;
          early_q           <= 1'b0;
          early_ready_q     <= 1'b0;
          abandoned_q       <= 1'b0;
        end
      end else if (early_go) begin
        desc_valid_q      <= 1'b1;
        start_q           <= 1'b1;
        engine_busy_q     <= 1'b1;
        eng_basis_q       <= early_basis;
        eng_index_q       <= early_desc.index;
        eng_first_round_q <= early_desc.first_round;
        loading_q         <= 1'b1;
        early_q           <= 1'b1;
        early_ready_q     <= 1'b0;
        abandoned_q       <= 1'b0;
      end
    end
  end

  // Descriptor register, qualified by start, record_start and lost_valid. Every
  // path that raises them writes it first, and it holds while the engine or
  // the lost path has the window.
  always_ff @(posedge clk_i) begin
    if (early_match) desc_q.ready_time <= evt_q.arrival;
    if (!early_miss && guard_abort) begin
      desc_q.lost        <= LostRingGuard;
      desc_q.obs_invalid <= desc_q.session_final;
    end
    if (grant_valid_i) desc_q <= grant_desc;
    else if (early_go) desc_q <= early_desc;
  end

  assign start_o        = start_q;
  assign desc_o         = desc_q;
  assign load_abort_o   = abort_q;
  assign record_start_o = record_q;
  assign abandon_o      = abandon_q;
  assign lost_valid_o   = lost_valid_q;
  assign engine_busy_o  = engine_busy_q && (!early_q || early_ready_q);

  // Events
  logic fault_guard_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) fault_guard_q <= 1'b0;
    else fault_guard_q <= |fault_guard || guard_abort;
  end

  always_comb begin
    event_o                  = '0;
    event_o.fault_ring_guard = fault_guard_q;
    event_o.engine_busy      = engine_busy_o;
  end

  // Unused fields
  logic unused;
  assign unused = ^{Cfg, retire_i, begin_i.ers_slot, begin_i.erasure, evt_q.erasure,
                    evt_q.erasure_lost};

`ifndef SYNTHESIS
  // Newest round begun, to check the slot comparison of the ring guard
  logic [RoundW-1:0] begun_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begun_q <= '0;
    else if (begin_take) begun_q <= begin_i.round;
  end

  for (genvar b = 0; b < 2; b++) begin : g_assert
    logic [RoundW-1:0] fresh_gap;

    assign fresh_gap = begun_q - make_entry[b].first_round;

    a_queue_overflow :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        !(push[b] && !pop[b] && count_q[b] == CountW'(QueueDepth)));
    a_desc_layers :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        !(make[b] && make_entry[b].num_layers > WinLenW'(WindowLayersMax)));
    a_desc_commit :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        !(make[b] && !make_entry[b].final_win &&
          make_entry[b].num_layers <= make_entry[b].cfg.buffer_len));
    a_created_in_ring :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        !(make[b] && make_entry[b].num_layers != '0 && !fresh_gap[RoundW-1] &&
          fresh_gap >= RingRounds));
  end

  a_grant_nonempty :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(grant_valid_i && count_q[grant_basis_i] == '0));
  a_grant_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(grant_valid_i && (engine_busy_q || desc_valid_q || wait_retire_q[grant_basis_i])));
  a_one_in_engine :
  assert property (@(posedge clk_i) disable iff (!rst_ni) start_o |-> !$past(engine_busy_q));
  a_start_when_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) start_o |-> engine_idle_i);
  a_start_legal :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(start_o && (desc_o.num_layers == '0 ||
        desc_o.num_layers > WinLenW'(WindowLayersMax) ||
        desc_o.commit_layers > desc_o.num_layers ||
        desc_o.lost != LostNone)));
  a_abort_while_loading :
  assert property (@(posedge clk_i) disable iff (!rst_ni) load_abort_o |-> $past(loading_q));
  a_early_never_lost :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(load_conflict && early_q && !early_ready_q));
  a_record_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni) record_start_o |-> !$past(
      early_q
  ) || $past(
      early_ready_q
  ));
  a_lost_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      lost_valid_o && !lost_ready_i |=> lost_valid_o && $stable(
      desc_o
  ));
  a_round_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      round_valid_i && !round_ready_o |=> round_valid_i);
`endif

endmodule
