// Each round event steps a countdown per basis to its next regular window,
// and every window that becomes ready is queued with its first slot and the
// tag of its session, lost already when it holds a bad round. A grant of the
// basis scheduler turns the queue head into a descriptor from its session's
// values and the cursor of its basis, and starts it on the engine or sends it
// on the lost path. While the engine is idle the window that will be ready
// first is started early, after the last syndrome round the session-basis
// final.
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
    output logic                            reshape_o,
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

  localparam int unsigned QueueDepth = 4;
  // Every session older than the newest one that still has a window queued
  // has one in the queue of the basis with the oldest window, so one more
  // slot than a queue has entries is never short.
  localparam int unsigned SessSlots = QueueDepth + 1;
  localparam int unsigned SessW = $clog2(SessSlots);
  localparam int unsigned CountdownW = WinLenW + 1;
  localparam int unsigned TaintAgeW = WinLenW;
  // The record header carries 15 bits of the window index, so the cursor
  // keeps no more and marks the first window of its basis with a flag.
  localparam int unsigned IndexW = WinIdxW - 1;

  typedef enum logic [1:0] {
    EntryGood      = 2'd0,
    EntryMalformed = 2'd1,
    EntryRingGuard = 2'd2,
    EntryQueue     = 2'd3
  } entry_lost_e;

  // Values of a session that windows still need after the next session has
  // started. The other basis starts one round later, so it has its own first
  // erasure slot.
  typedef struct packed {
    sess_cfg_t                cfg;
    logic [RoundW-1:0]        start_round;
    logic [1:0][ErsSlotW-1:0] start_ers_slot;
    logic                     raw_observable;
  } sess_t;

  // A queued window keeps its ready time, lost state, session tag, first
  // event slot and the layers of a final. The rest of its place in the
  // session comes from the cursor of its basis, or from its session's values
  // when it is the first window of its basis in the session.
  typedef struct packed {
    logic [SessW-1:0]   sess;
    logic               first;
    logic               final_win;
    logic [WinLenW-1:0] final_layers;
    logic [SlotW-1:0]   slot;
  } entry_t;

  // Next window of a basis to dispatch. A cursor restarts at the session's
  // first round, and the other basis adds the round it starts later as a
  // carry until its first window has gone.
  typedef struct packed {
    logic                first;
    logic [RoundW-1:0]   round;
    logic [IndexW-1:0]   index;
    logic [ErsSlotW-1:0] ers_slot;
  } cursor_t;

  // Descriptor fields chosen at a dispatch and held while the window is out.
  // The others follow from these and the session values with it.
  typedef struct packed {
    logic                basis;
    logic [IndexW-1:0]   index;
    logic [RoundW-1:0]   first_round;
    logic [SlotW-1:0]    first_slot;
    logic [ErsSlotW-1:0] first_ers_slot;
    logic [WinLenW-1:0]  num_layers;
    logic                open_bottom;
    logic                final_win;
    logic                obs_invalid;
    logic                raw_observable;
    entry_lost_e         lost;
    logic [TimeW-1:0]    ready_time;
    logic [RoundW-1:0]   start_round;
    sess_cfg_t           cfg;
  } held_t;

  function automatic lost_e entry_reason(entry_lost_e code);
    unique case (code)
      EntryMalformed: return LostMalformed;
      EntryRingGuard: return LostRingGuard;
      EntryQueue:     return LostQueue;
      default:        return LostNone;
    endcase
  endfunction

  // Slot a number of rounds on, for steps below one ring
  function automatic logic [SlotW-1:0] slot_step(logic [SlotW-1:0] slot, logic [WinLenW-1:0] step);
    logic [SlotW:0] sum;
    sum = {1'b0, slot} + (SlotW + 1)'(step);
    if (sum >= (SlotW + 1)'(RingSlots)) return SlotW'(sum - (SlotW + 1)'(RingSlots));
    else return sum[SlotW-1:0];
  endfunction

  function automatic logic [ErsSlotW-1:0] ers_step(logic [ErsSlotW-1:0] slot,
                                                   logic [WinLenW-1:0] step);
    logic [ErsSlotW:0] sum;
    sum = {1'b0, slot} + (ErsSlotW + 1)'(step);
    if (sum >= (ErsSlotW + 1)'(ErsDepth)) return ErsSlotW'(sum - (ErsSlotW + 1)'(ErsDepth));
    else return sum[ErsSlotW-1:0];
  endfunction

  // Round sums of the cursors and the first layer, as a ripple chain. The
  // synthesis maps a plain + for speed as a lookahead adder of about twice
  // the cells, and these sums have most of the period to spare.
  function automatic logic [RoundW-1:0] ripple_add(logic [RoundW-1:0] a, logic [RoundW-1:0] b,
                                                   logic carry_in);
    logic [RoundW-1:0] sum;
    logic              carry;
    carry = carry_in;
    for (int i = 0; i < RoundW; i++) begin
      sum[i] = a[i] ^ b[i] ^ carry;
      carry  = (a[i] & b[i]) | (carry & (a[i] ^ b[i]));
    end
    return sum;
  endfunction

  // Cycle counter
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) now_o <= '0;
    else now_o <= now_o + 1'b1;
  end

  // Queue occupancy and schedule state, declared early for the ready term
  logic [1:0] queue_full;
  logic [1:0] queue_empty;
  logic [1:0] open_q;
  logic [1:0] made_q;
  logic [1:0] ready_make;

  // Round events are taken and decided in one cycle. An event waits only when
  // it would make a window of a basis whose four entries are taken. Its ready
  // term depends on the event, which the ingress holds in flops.
  logic       round_take;
  logic       sess_start;

  assign sess_start = round_i.session_start;
  assign round_ready_o = !(|(ready_make & queue_full));
  assign round_take = round_valid_i && round_ready_o;

  // Window lengths of the session the round event belongs to
  logic [WinLenW-1:0] make_full_len;
  logic [WinLenW-1:0] make_first_len;
  logic [WinLenW-1:0] make_half_commit;

  assign make_half_commit = (round_i.cfg.commit_len + 1'b1) >> 1;
  assign make_full_len    = round_i.cfg.commit_len + round_i.cfg.buffer_len;
  assign make_first_len   = make_half_commit + round_i.cfg.buffer_len;

  // Session table. A session start takes the next slot at once, whatever
  // still waits, because every queued window and the descriptor register
  // name their own session. Every round event carries the session values.
  sess_t             sess_q     [SessSlots];
  logic  [SessW-1:0] sess_now_q;
  logic  [SessW-1:0] sess_next;
  logic  [SessW-1:0] make_sess;
  sess_t             sess_now;

  assign sess_next = (sess_now_q == SessW'(SessSlots - 1)) ? '0 : sess_now_q + 1'b1;
  assign make_sess = sess_start ? sess_next : sess_now_q;
  assign sess_now  = sess_q[sess_now_q];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stored_valid_o <= 1'b0;
      sess_now_q     <= '0;
    end else if (round_take) begin
      stored_valid_o <= 1'b1;
      if (sess_start) sess_now_q <= sess_next;
    end
  end

  always_ff @(posedge clk_i) begin
    if (round_take) begin
      stored_round_o <= round_i.round;
      if (sess_start) begin
        sess_q[sess_next].cfg <= round_i.cfg;
        sess_q[sess_next].start_round <= round_i.round;
        sess_q[sess_next].start_ers_slot[round_i.cfg.basis] <= round_i.ers_slot;
        sess_q[sess_next].start_ers_slot[!round_i.cfg.basis] <= ers_step(
            round_i.ers_slot, WinLenW'(1)
        );
      end
      if (round_i.readout) sess_q[sess_now_q].raw_observable <= round_i.raw_observable;
    end
  end

  // Bad rounds of the session: rounds since the last one, saturating one
  // below all ones, which stands for none yet
  localparam logic [TaintAgeW-1:0] TaintNone = '1;

  logic [TaintAgeW-1:0] taint_age_q;
  logic                 taint_before;
  logic                 taint_buffer;

  assign taint_before = taint_age_q != TaintNone && !sess_start;
  // A bad round among the B - 1 rounds before this one
  assign taint_buffer = taint_before && taint_age_q + 1'b1 < round_i.cfg.buffer_len;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      taint_age_q <= TaintNone;
    end else if (round_take) begin
      if (round_i.tainted) taint_age_q <= '0;
      else if (sess_start) taint_age_q <= TaintNone;
      else if (taint_age_q < TaintNone - 1'b1) taint_age_q <= taint_age_q + 1'b1;
    end
  end

  // Window schedule per basis. The countdown reaches zero on the round that
  // completes the next regular window, and it steps to -1 when the session
  // basis folds that window into its final.
  logic        [           1:0] taint_q;
  logic        [CountdownW-1:0] countdown_q  [2];
  logic        [     SlotW-1:0] next_slot_q  [2];
  logic        [           1:0] make;
  logic        [           1:0] make_closing;
  entry_lost_e [           1:0] make_lost;
  entry_t      [           1:0] make_entry;

  for (genvar b = 0; b < 2; b++) begin : g_schedule
    logic                  is_session;
    logic                  made;
    logic                  open;
    logic [   WinLenW-1:0] len;
    logic [CountdownW-1:0] count;
    logic                  regular;
    logic                  closing;
    logic [   WinLenW-1:0] final_layers;
    logic                  tainted;
    logic [     SlotW-1:0] start_slot;

    assign is_session = round_i.cfg.basis == 1'(b);
    assign made       = made_q[b] && !sess_start;
    assign open       = open_q[b] || sess_start;
    assign len        = (is_session || made) ? make_full_len : make_first_len;

    // The other basis has no layer 0, so its first window is one round later
    always_comb begin
      if (sess_start) count = is_session ? CountdownW'(len) - 1'b1 : CountdownW'(len);
      else count = countdown_q[b];
    end

    assign regular = open && count == '0 && !round_i.readout && !round_i.last_round;
    assign closing = open &&
        (is_session ? round_i.readout : round_i.last_round && !round_i.readout);

    // Layers from the next commit start to this round
    assign final_layers = WinLenW'(CountdownW'(len) - count);
`ifndef SYNTHESIS
    logic [WinLenW-1:0] layers;
    assign layers = regular ? len : final_layers;
`endif

    // A bad round among the window's layers, or anywhere in the session for
    // the session-basis final, whose closed layer depends on every round.
    // The flag covers the stored layers of the next window, and at a session
    // start the other basis has none.
    assign tainted = sess_start ? is_session && round_i.tainted : round_i.tainted || taint_q[b];

    // The same decision from few inputs, for the ready term and the queue
    // push. No regular window ends on a session start.
    assign ready_make[b] = (!sess_start && open_q[b] && countdown_q[b] == '0 &&
                            !round_i.readout && !round_i.last_round) || closing;
    assign make[b] = round_take && ready_make[b];
    assign make_closing[b] = round_take && closing;

    always_comb begin
      if (tainted || (closing && is_session &&
                      (round_i.session_tainted || round_i.tainted || taint_before))) begin
        make_lost[b] = EntryMalformed;
      end else begin
        make_lost[b] = EntryGood;
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        open_q[b] <= 1'b0;
        made_q[b] <= 1'b0;
      end else if (round_take && open) begin
        open_q[b] <= !closing;
        made_q[b] <= made || regular || closing;
      end
    end

    // After a regular window the next one holds its last B layers
    always_ff @(posedge clk_i) begin
      if (round_take && open) begin
        if (sess_start) taint_q[b] <= is_session && round_i.tainted;
        else if (regular) taint_q[b] <= round_i.tainted || taint_buffer;
        else taint_q[b] <= taint_q[b] || round_i.tainted;
      end
    end

    // The countdown is read only while its basis is open
    always_ff @(posedge clk_i) begin
      if (round_take && open) begin
        if (regular) countdown_q[b] <= CountdownW'(round_i.cfg.commit_len) - 1'b1;
        else countdown_q[b] <= count - 1'b1;
      end
    end

    // First event slot of the next window to be made. It steps when a window
    // is made, from flops and the session values of the event, so the ready
    // decision only enables it.
    assign start_slot = is_session ? round_i.slot : slot_step(round_i.slot, WinLenW'(1));

    always_ff @(posedge clk_i) begin
      if (round_take && sess_start) begin
        next_slot_q[b] <= start_slot;
      end else if (make[b]) begin
        next_slot_q[b] <= slot_step(
            next_slot_q[b], (is_session || made) ? round_i.cfg.commit_len : make_half_commit);
      end
    end

    // Queue entry of a window made by this event. Only the other basis can
    // make one on a session start, its empty final in a one-round session.
    always_comb begin
      make_entry[b].sess         = make_sess;
      make_entry[b].first        = !made;
      make_entry[b].final_win    = closing;
      make_entry[b].final_layers = final_layers;
      make_entry[b].slot         = sess_start ? start_slot : next_slot_q[b];
    end
  end

  // Dispatch state
  logic          engine_busy_q;
  logic          loading_q;
  logic          early_q;
  logic          early_ready_q;
  logic          early_pending;
  logic          abandoned_q;
  logic          finish_owed_q;
  logic          ers_passed_q;
  logic    [1:0] wait_retire_q;
  logic    [1:0] prev_lost_q;
  logic    [1:0] sess_lost_q;
  cursor_t       cursor_q      [2];
  held_t         desc_q;
  logic          desc_session;
  logic          desc_valid;

  assign desc_valid    = start_o || lost_valid_o;
  assign early_pending = early_q && !early_ready_q;
  assign desc_session  = desc_q.basis == desc_q.cfg.basis;

  // Ring guard on the window in the engine. While it loads, a round that
  // would overwrite its events aborts the load and the window goes out lost.
  // After its load only the erasure rows matter, and the window is flagged for
  // the record source to close as lost. A window whose record retires in this
  // cycle is past the guard, and so is one without an erased qubit, because
  // the engine reads no erasure row for it after load.
  //
  // Rounds step the slots by one, and a window is less than a ring behind
  // the newest round when it is started or becomes ready, so the first round
  // a ring on is the one that meets its first slot again. The erasure guard
  // keeps a flag once that round has passed, because the window can still be
  // loading then.
  logic begin_take;
  logic retire_engine;
  logic ers_hit;
  logic load_conflict;
  logic decode_conflict;
  logic guard_abort;

  assign begin_ready_o = 1'b1;
  assign begin_take = begin_valid_i;
  assign load_conflict = begin_take && loading_q && !early_pending &&
      begin_i.slot == desc_q.first_slot;
  assign ers_hit = begin_take && engine_busy_q && !early_pending &&
      begin_i.ers_slot == desc_q.first_ers_slot;
  assign decode_conflict = begin_take && engine_busy_q && !loading_q && !abandoned_q &&
      erased_i && !retire_engine && (ers_hit || ers_passed_q);
  // A load that completes in this cycle no longer needs the ring
  assign guard_abort = load_conflict && !load_done_i;

  // Queue per basis, head in entry 0. Two good windows may wait, because at
  // a session end a regular window two rounds before the last can still wait
  // when the final of its basis becomes ready. A third good window makes the
  // oldest good one lost to the queue, so the round event is taken. The lost
  // windows keep their entries and ready times until their records can leave,
  // and the fourth entry lets one of them wait beside two good windows and a
  // new one. Only a window that would need a fifth entry holds the round
  // event, which takes two lost windows held back by the engine. Windows of
  // several sessions can wait in one queue, each with its own session tag.
  logic        [1:0] pop;
  logic        [1:0] early_taken;
  entry_lost_e [1:0] head_lost;
  entry_t      [1:0] head;
  logic        [1:0] fault_guard;

  for (genvar b = 0; b < 2; b++) begin : g_queue
    entry_lost_e [QueueDepth-1:0]            lost_q;
    entry_lost_e [QueueDepth-1:0]            lost_hit;
    entry_lost_e [QueueDepth-1:0]            shift_lost;
    entry_t      [QueueDepth-1:0]            entry_q;
    entry_t      [QueueDepth-1:0]            shift_entry;
    logic        [QueueDepth-1:1][TimeW-1:0] time_q;
    logic        [QueueDepth-1:0][TimeW-1:0] shift_time;
    logic        [QueueDepth-1:0]            valid_q;
    logic        [QueueDepth-1:0]            kept;
    logic        [QueueDepth-1:0]            push_at;
    logic                                    push;
    logic                                    overflow;
    logic        [QueueDepth-1:0]            guarded;
    logic        [QueueDepth-1:0]            guard_hit;
    logic        [QueueDepth-1:0]            good;
    logic        [QueueDepth-1:0]            oldest_good;

    assign pop[b] = grant_valid_i && grant_basis_i == 1'(b);
    assign push = make[b] && !early_taken[b];
    assign kept = pop[b] ? valid_q >> 1 : valid_q;

    // First free entry after the pop
    assign push_at = push ? ~kept & {kept[QueueDepth-2:0], 1'b1} : '0;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) valid_q <= '0;
      else valid_q <= kept | push_at;
    end

    // Every begin moves the event ring on by one slot, so a waiting window
    // first loses data when the round of its first event slot comes around
    // again. The erasure ring is deeper, so comparing event slots is enough.
    // An empty final window has nothing to lose.
    for (genvar i = 0; i < QueueDepth; i++) begin : g_entry
      assign guarded[i] = valid_q[i] && lost_q[i] == EntryGood &&
          !(entry_q[i].final_win && entry_q[i].final_layers == '0);
      assign guard_hit[i] = begin_take && guarded[i] && begin_i.slot == entry_q[i].slot;

      always_comb begin
        lost_hit[i] = guard_hit[i] ? EntryRingGuard : lost_q[i];
      end
    end

    // Entries as they stand after the pop
    always_comb begin
      shift_lost  = lost_hit;
      shift_entry = entry_q;
      shift_time  = {time_q, cand_time_o[b]};
      if (pop[b]) begin
        shift_lost  = {EntryGood, lost_hit[QueueDepth-1:1]};
        shift_entry = {entry_q[QueueDepth-1], entry_q[QueueDepth-1:1]};
        shift_time  = {time_q[QueueDepth-1], time_q};
      end
    end

    // Three good windows: the oldest goes out lost. No more than two good
    // ones wait, so the second good entry tells.
    always_comb begin
      logic [1:0] seen;
      seen = '0;
      for (int i = 0; i < QueueDepth; i++) begin
        good[i] = kept[i] && shift_lost[i] == EntryGood;
        oldest_good[i] = good[i] && seen == '0;
        if (good[i]) seen = {seen[0], 1'b1};
      end
      overflow = push && make_lost[b] == EntryGood && seen[1];
    end

    always_ff @(posedge clk_i) begin
      for (int i = 0; i < QueueDepth; i++) begin
        if (push_at[i]) lost_q[i] <= make_lost[b];
        else if (overflow && oldest_good[i]) lost_q[i] <= EntryQueue;
        else lost_q[i] <= shift_lost[i];
        entry_q[i] <= push_at[i] ? make_entry[b] : shift_entry[i];
      end
      cand_time_o[b] <= push_at[0] ? round_i.arrival : shift_time[0];
      for (int i = 1; i < QueueDepth; i++) begin
        time_q[i] <= push_at[i] ? round_i.arrival : shift_time[i];
      end
    end

`ifndef SYNTHESIS
    logic [QueueDepth-1:0] good_q;
    logic [QueueDepth-1:0] sess_hit;
    for (genvar i = 0; i < QueueDepth; i++) begin : g_good
      assign good_q[i]   = valid_q[i] && lost_q[i] == EntryGood;
      assign sess_hit[i] = valid_q[i] && entry_q[i].sess == sess_next;
    end
`endif

    assign queue_full[b]  = &valid_q;
    assign queue_empty[b] = !valid_q[0];
    assign head_lost[b]   = lost_hit[0];
    assign head[b]        = entry_q[0];
    assign fault_guard[b] = |guard_hit || overflow;
  end

  // Early load: the next window of the basis that is ready first, started
  // once that basis has no record outstanding, so its carry is in the store.
  // After the last syndrome round only the session basis is open, and its
  // final window is started with the shape it will have at the readout.
  logic                  dispatch_free;
  logic                  early_basis;
  logic [CountdownW-1:0] early_order;
  logic                  early_go;

  assign dispatch_free = init_done_i && !engine_busy_q && !desc_valid && !grant_valid_i;
  assign early_order   = countdown_q[1] - countdown_q[0];

  always_comb begin
    unique case (open_q)
      2'b01:   early_basis = 1'b0;
      2'b10:   early_basis = 1'b1;
      default: early_basis = early_order[CountdownW-1];
    endcase
  end

  // A round taken in this cycle may complete the window, so the start waits
  assign early_go = dispatch_free && engine_idle_i && &queue_empty &&
      !round_valid_i && |open_q && !wait_retire_q[early_basis];

  // The granted head or the early window as a descriptor, from the cursor of
  // its basis and the values of its session. The first window of a basis in
  // a session takes a fresh cursor from those values instead. A final window
  // holds the layers from the cursor to the round at which the countdown
  // stopped. The early window is always of the newest session.
  logic                      pick_basis;
  sess_t                     pick_sess;
  logic                      pick_restart;
  cursor_t                   restart_cursor;
  cursor_t                   pick_cursor;
  logic                      pick_first;
  logic                      pick_late;
  logic                      pick_session;
  logic                      pick_final;
  logic        [WinLenW-1:0] pick_half_commit;
  logic        [WinLenW-1:0] pick_stride;
  logic        [WinLenW-1:0] pick_len;
  logic        [WinLenW-1:0] pick_rest;
  logic        [WinLenW-1:0] pick_layers;
  logic        [WinLenW-1:0] pick_commit;
  entry_lost_e               pick_lost;
  logic                      grant_start;
  held_t                     pick_desc;

  assign pick_basis = grant_valid_i ? grant_basis_i : early_basis;
  assign pick_sess = grant_valid_i ? sess_q[head[pick_basis].sess] : sess_now;
  assign pick_restart = grant_valid_i ? head[pick_basis].first : !made_q[pick_basis];

  assign restart_cursor.first = 1'b1;
  assign restart_cursor.round = pick_sess.start_round;
  assign restart_cursor.index = '0;
  assign restart_cursor.ers_slot = pick_sess.start_ers_slot[pick_basis];

  assign pick_cursor = pick_restart ? restart_cursor : cursor_q[pick_basis];
  assign pick_first = pick_cursor.first;
  assign pick_late = pick_first && !pick_session;
  assign pick_session = pick_sess.cfg.basis == pick_basis;
  assign pick_final = grant_valid_i ? head[pick_basis].final_win : open_q != 2'b11;
  assign pick_half_commit = (pick_sess.cfg.commit_len + 1'b1) >> 1;
  assign pick_stride = (pick_session || !pick_first) ? pick_sess.cfg.commit_len : pick_half_commit;
  assign pick_len = pick_stride + pick_sess.cfg.buffer_len;
  assign pick_rest = grant_valid_i ? head[pick_basis].final_layers :
      WinLenW'(CountdownW'(pick_len) - countdown_q[pick_basis]);
  assign pick_layers = pick_final ? pick_rest : pick_len;
  assign pick_commit = pick_final ? pick_rest : pick_stride;
  assign pick_lost = grant_valid_i ? head_lost[pick_basis] : EntryGood;
  assign grant_start = pick_lost == EntryGood && pick_layers != '0;

  always_comb begin
    pick_desc.basis = pick_basis;
    pick_desc.index = pick_cursor.index;
    pick_desc.first_round = ripple_add(pick_cursor.round, '0, pick_late);
    pick_desc.first_slot = grant_valid_i ? head[pick_basis].slot : next_slot_q[pick_basis];
    pick_desc.first_ers_slot = pick_cursor.ers_slot;
    pick_desc.num_layers = pick_layers;
    pick_desc.open_bottom = pick_first ? !pick_session : prev_lost_q[pick_basis];
    pick_desc.final_win = pick_final;
    pick_desc.obs_invalid    = pick_final && pick_session &&
        (pick_lost != EntryGood || (sess_lost_q[pick_basis] && !pick_first));
    pick_desc.raw_observable = grant_valid_i && pick_final && pick_session &&
        pick_sess.raw_observable;
    pick_desc.lost = pick_lost;
    pick_desc.ready_time = cand_time_o[pick_basis];
    pick_desc.start_round = pick_sess.start_round;
    pick_desc.cfg = pick_sess.cfg;
  end

  // The early window becomes ready with the predicted shape, or as the final
  // of its basis when the last syndrome round cuts its regular window short,
  // or the load is dropped. The final starts at the same layer and ends no
  // later, so only its layer count and final flag differ. Its layers come
  // from flops, the predicted count less the rounds the countdown still had,
  // to keep the round event off that subtract.
  logic               early_match;
  logic               early_reshape;
  logic               early_ready;
  logic               early_miss;
  logic [WinLenW-1:0] reshape_layers;

  assign early_match = early_pending && make[desc_q.basis] &&
      make_lost[desc_q.basis] == EntryGood && make_closing[desc_q.basis] == desc_q.final_win;
  assign reshape_layers = desc_q.num_layers - WinLenW'(countdown_q[desc_q.basis]);
  assign early_reshape = early_pending && !sess_start && make_closing[desc_q.basis] &&
      !desc_q.final_win && make_lost[desc_q.basis] == EntryGood && reshape_layers != '0;
  assign early_ready = early_match || early_reshape;
  assign early_miss = early_pending && round_take && !early_ready && (|make || sess_start);

  always_comb begin
    early_taken = '0;
    early_taken[desc_q.basis] = early_ready;
  end

  // Candidates for the basis scheduler
  assign cand_valid_o = dispatch_free ? ~queue_empty & ~wait_retire_q : 2'b00;

  // Cursor step of a dispatched window, one datapath for both bases. The
  // early window steps its cursor in the cycle after it becomes ready, to
  // keep the round event's decision off the cursor adders. Its basis has
  // nothing queued or dispatched before then. An early start writes its
  // cursor back, so a fresh cursor of a new session is in place for the step.
  logic                  step_valid;
  logic                  early_step_q;
  logic                  step_basis;
  logic    [WinLenW-1:0] step_commit;
  cursor_t               step_cursor;
  logic                  step_late;
  cursor_t               step_next;

  assign step_valid         = grant_valid_i || early_step_q;
  assign step_basis         = grant_valid_i ? grant_basis_i : desc_q.basis;
  assign step_commit        = grant_valid_i ? pick_commit : desc_o.commit_layers;
  assign step_cursor        = grant_valid_i ? pick_cursor : cursor_q[desc_q.basis];
  assign step_late          = step_cursor.first && !(grant_valid_i ? pick_session : desc_session);

  assign step_next.round    = ripple_add(step_cursor.round, RoundW'(step_commit), step_late);
  assign step_next.first    = 1'b0;
  assign step_next.index    = step_cursor.index + 1'b1;
  assign step_next.ers_slot = ers_step(step_cursor.ers_slot, step_commit);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) early_step_q <= 1'b0;
    else early_step_q <= early_ready;
  end

  for (genvar b = 0; b < 2; b++) begin : g_cursor
    always_ff @(posedge clk_i) begin
      if (step_valid && step_basis == 1'(b)) cursor_q[b] <= step_next;
      else if (early_go && early_basis == 1'(b)) cursor_q[b] <= pick_cursor;
    end
  end

  // Start, lost path and retire bookkeeping. One descriptor register serves
  // every output, because nothing is dispatched while the engine holds a
  // window or a lost descriptor waits. A basis has at most one window out
  // until it retires, so the basis alone names the engine's window.
  assign retire_engine = retire_valid_i && engine_busy_q && !loading_q &&
      retire_i.basis == desc_q.basis;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      start_o        <= 1'b0;
      lost_valid_o   <= 1'b0;
      load_abort_o   <= 1'b0;
      reshape_o      <= 1'b0;
      abandon_o      <= 1'b0;
      record_start_o <= 1'b0;
      engine_busy_q  <= 1'b0;
      loading_q      <= 1'b0;
      early_q        <= 1'b0;
      early_ready_q  <= 1'b0;
      abandoned_q    <= 1'b0;
      ers_passed_q   <= 1'b0;
      wait_retire_q  <= '0;
      prev_lost_q    <= '0;
      sess_lost_q    <= '0;
    end else begin
      start_o        <= 1'b0;
      load_abort_o   <= 1'b0;
      reshape_o      <= early_reshape;
      abandon_o      <= decode_conflict;
      record_start_o <= 1'b0;
      if (lost_valid_o && lost_ready_i) lost_valid_o <= 1'b0;
      if (retire_engine) engine_busy_q <= 1'b0;
      if (decode_conflict) abandoned_q <= 1'b1;
      if (ers_hit) ers_passed_q <= 1'b1;

      if (retire_valid_i) begin
        wait_retire_q[retire_i.basis] <= 1'b0;
        if (retire_i.lost) begin
          prev_lost_q[retire_i.basis] <= 1'b1;
          sess_lost_q[retire_i.basis] <= 1'b1;
        end
      end

      // Load complete: the record source takes the final descriptor
      if (load_done_i && loading_q) begin
        loading_q      <= 1'b0;
        record_start_o <= 1'b1;
      end

      // The early window became ready
      if (early_ready) begin
        early_ready_q               <= 1'b1;
        wait_retire_q[desc_q.basis] <= 1'b1;
        prev_lost_q[desc_q.basis]   <= 1'b0;
        sess_lost_q[desc_q.basis]   <= sess_lost_q[desc_q.basis] && !cursor_q[desc_q.basis].first;
      end

      // Drop the early window. Nothing of it has reached the record source.
      if (early_miss) begin
        load_abort_o  <= 1'b1;
        engine_busy_q <= 1'b0;
        loading_q     <= 1'b0;
        early_q       <= 1'b0;
      end else if (guard_abort) begin
        load_abort_o  <= 1'b1;
        engine_busy_q <= 1'b0;
        loading_q     <= 1'b0;
        early_q       <= 1'b0;
        lost_valid_o  <= 1'b1;
      end

      if (grant_valid_i) begin
        wait_retire_q[grant_basis_i] <= 1'b1;
        prev_lost_q[grant_basis_i] <= pick_lost != EntryGood;
        sess_lost_q[grant_basis_i]   <= pick_lost != EntryGood ||
            (sess_lost_q[grant_basis_i] && !pick_first);
        early_q <= 1'b0;
        early_ready_q <= 1'b0;
        if (grant_start) begin
          start_o       <= 1'b1;
          engine_busy_q <= 1'b1;
          loading_q     <= 1'b1;
          abandoned_q   <= 1'b0;
          ers_passed_q  <= 1'b0;
        end else begin
          lost_valid_o <= 1'b1;
        end
      end else if (early_go) begin
        start_o       <= 1'b1;
        engine_busy_q <= 1'b1;
        loading_q     <= 1'b1;
        early_q       <= 1'b1;
        early_ready_q <= 1'b0;
        abandoned_q   <= 1'b0;
        ers_passed_q  <= 1'b0;
      end
    end
  end

  // Descriptor register, qualified by start, record_start and lost_valid.
  // Every path that raises them writes it first, and it holds while the engine
  // or the lost path has the window. The port is the register with the
  // session values, so the record source and the engine units read flops
  // through a few gates at most.
  always_ff @(posedge clk_i) begin
    if (grant_valid_i || early_go) begin
      desc_q <= pick_desc;
    end else begin
      if (early_ready) begin
        desc_q.ready_time     <= round_i.arrival;
        desc_q.raw_observable <= desc_q.final_win && round_i.raw_observable;
      end
      if (early_reshape) begin
        desc_q.final_win  <= 1'b1;
        desc_q.num_layers <= reshape_layers;
      end
      if (!early_miss && guard_abort) begin
        desc_q.lost        <= EntryRingGuard;
        desc_q.obs_invalid <= desc_q.final_win && desc_session;
      end
    end
  end

  // Fields that follow from the register. A regular window commits all but
  // its buffer layers.
  always_comb begin
    desc_o.basis = desc_q.basis;
    desc_o.index = WinIdxW'(desc_q.index);
    desc_o.first_round = desc_q.first_round;
    desc_o.first_layer = ripple_add(desc_q.first_round, ~desc_q.start_round, 1'b1);
    desc_o.first_slot = desc_q.first_slot;
    desc_o.first_ers_slot = desc_q.first_ers_slot;
    desc_o.num_layers = desc_q.num_layers;
    desc_o.commit_layers  = desc_q.final_win ? desc_q.num_layers :
        desc_q.num_layers - desc_q.cfg.buffer_len;
    desc_o.open_bottom = desc_q.open_bottom;
    desc_o.open_top = !(desc_q.final_win && desc_session);
    desc_o.final_win = desc_q.final_win;
    desc_o.session_final = desc_q.final_win && desc_session;
    desc_o.obs_invalid = desc_q.obs_invalid;
    desc_o.raw_observable = desc_q.raw_observable;
    desc_o.lost = entry_reason(desc_q.lost);
    desc_o.ready_time = desc_q.ready_time;
    desc_o.cfg = desc_q.cfg;
  end

  // Engine work for the busy count: a window from its start, or an early
  // window from its ready round, until it retires or its load is dropped by
  // the ring guard, and then until every engine unit is idle again. The clear
  // sweep runs under the next window and is not counted.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) finish_owed_q <= 1'b0;
    else if (retire_engine || guard_abort) finish_owed_q <= 1'b1;
    else if (engine_idle_i) finish_owed_q <= 1'b0;
  end

  assign engine_busy_o = (engine_busy_q && !early_pending) || (finish_owed_q && !engine_idle_i);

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
  assign unused = ^{Cfg, retire_i, begin_i.round, begin_i.erasure, round_i.erasure,
                    round_i.erasure_lost};

`ifndef SYNTHESIS
  // Rounds from the first round of the window in the engine, for the
  // guard checks below
  localparam logic [RoundW-1:0] RingRounds = RoundW'(RingSlots);
  localparam logic [RoundW-1:0] ErsRounds = RoundW'(ErsDepth);

  logic [RoundW-1:0] engine_gap;
  logic              gap_event;
  logic              gap_erasure;

  assign engine_gap  = begin_i.round - desc_o.first_round;
  assign gap_event   = !engine_gap[RoundW-1] && engine_gap >= RingRounds;
  assign gap_erasure = !engine_gap[RoundW-1] && engine_gap >= ErsRounds;

  for (genvar b = 0; b < 2; b++) begin : g_assert
    a_queue_overflow :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        !(g_queue[b].push && !pop[b] && queue_full[b]));
    a_two_good :
    assert property (@(posedge clk_i) disable iff (!rst_ni) $countones(g_queue[b].good_q) <= 2);
    a_desc_layers :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        !(make[b] && g_schedule[b].layers > WinLenW'(WindowLayersMax)));
    a_ready_make :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        round_valid_i |-> ready_make[b] == (g_schedule[b].regular || g_schedule[b].closing));
    a_taint_window :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        make[b] |-> g_schedule[b].tainted == (g_schedule[b].layers != '0 && (round_i.tainted ||
        (taint_before && TaintAgeW'(g_schedule[b].layers) > taint_age_q + 1'b1))));
    a_countdown_floor :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        !(round_take && g_schedule[b].open && !g_schedule[b].closing &&
          g_schedule[b].count == '1 && !sess_start));
  end

  a_load_guard :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      begin_take && loading_q && !early_pending |-> load_conflict == gap_event);
  a_erasure_guard :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      begin_take && engine_busy_q && !loading_q && !early_pending |->
      (ers_hit || ers_passed_q) == gap_erasure);
  a_reshape_layers :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      early_reshape |-> !desc_session && reshape_layers <= desc_q.num_layers &&
      reshape_layers == make_entry[desc_q.basis].final_layers);
  a_reshape_loading :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      early_reshape |-> loading_q && !load_done_i && !guard_abort && !grant_valid_i);
  a_early_step_alone :
  assert property (@(posedge clk_i) disable iff (!rst_ni) early_step_q |-> !grant_valid_i);
  a_session_slot_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      round_take && sess_start |-> !(|{g_queue[1].sess_hit, g_queue[0].sess_hit}));
  a_restart_fresh :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (grant_valid_i || early_go) && !pick_restart |-> !cursor_q[pick_basis].first);
  a_retire_index :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      retire_engine |-> retire_i.index == desc_o.index);
  a_begin_after_event :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(begin_take && round_take));
  a_start_no_early :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(round_take && sess_start && early_pending));
  a_grant_nonempty :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(grant_valid_i && queue_empty[grant_basis_i]));
  a_grant_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(grant_valid_i && (engine_busy_q || desc_valid || wait_retire_q[grant_basis_i])));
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
      !(begin_take && loading_q && early_pending && gap_event));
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
