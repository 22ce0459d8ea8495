// Window controller and basis scheduler against the window rules
module tb_window_ctrl;
  import bsq_pkg::*;

  localparam cfg_t Cfg = CfgDefault;
  localparam int unsigned Watchdog = 4_000_000;
  localparam int unsigned Ring = RingSlots;
  localparam int unsigned ErsRing = ErsDepth;
  localparam int unsigned QueueWait = 2;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = !clk;

  // Ports
  logic         [ TimeW-1:0]            now;
  logic                                 begin_valid;
  logic                                 begin_ready;
  round_begin_t                         begin_req;
  logic                                 round_valid;
  logic                                 round_ready;
  round_evt_t                           round_evt;
  logic         [       1:0]            cand_valid;
  logic         [       1:0][TimeW-1:0] cand_time;
  logic                                 grant_valid;
  logic                                 grant_basis;
  logic                                 engine_idle;
  logic                                 start;
  win_desc_t                            start_desc;
  logic                                 load_done;
  logic                                 load_abort;
  logic                                 reshape;
  logic                                 stored_valid;
  logic         [RoundW-1:0]            stored_round;
  logic                                 record_start;
  win_desc_t                            record_desc;
  logic                                 abandon;
  logic                                 window_erased = 1'b1;
  logic                                 lost_valid;
  logic                                 lost_ready;
  win_desc_t                            lost_desc;
  logic                                 retire_valid;
  retire_t                              retire;
  logic                                 engine_busy;
  event_t                               events;

  bsq_window_ctrl #(
      .Cfg(Cfg)
  ) u_window_ctrl (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .now_o         (now),
      .init_done_i   (1'b1),
      .begin_valid_i (begin_valid),
      .begin_ready_o (begin_ready),
      .begin_i       (begin_req),
      .round_valid_i (round_valid),
      .round_ready_o (round_ready),
      .round_i       (round_evt),
      .stored_valid_o(stored_valid),
      .stored_round_o(stored_round),
      .cand_valid_o  (cand_valid),
      .cand_time_o   (cand_time),
      .grant_valid_i (grant_valid),
      .grant_basis_i (grant_basis),
      .engine_idle_i (engine_idle),
      .start_o       (start),
      .desc_o        (start_desc),
      .load_abort_o  (load_abort),
      .reshape_o     (reshape),
      .load_done_i   (load_done),
      .record_start_o(record_start),
      .abandon_o     (abandon),
      .erased_i      (window_erased),
      .lost_valid_o  (lost_valid),
      .lost_ready_i  (lost_ready),
      .retire_valid_i(retire_valid),
      .retire_i      (retire),
      .engine_busy_o (engine_busy),
      .event_o       (events)
  );

  // One descriptor register serves the start, record and lost outputs
  assign record_desc = start_desc;
  assign lost_desc   = start_desc;

  bsq_basis_sched u_basis_sched (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .cand_valid_i (cand_valid),
      .cand_time_i  (cand_time),
      .engine_idle_i(engine_idle),
      .grant_valid_o(grant_valid),
      .grant_basis_o(grant_basis)
  );

  int unsigned cycle = 0;

  always @(posedge clk) cycle <= cycle + 1;

  // Failures
  int errors = 0;

  function automatic void fail(string msg);
    errors++;
    $display("ERROR t=%0t: %s", $time, msg);
    if (errors >= 10) $fatal(1, "TEST FAILED: too many errors");
  endfunction

  // Session plan
  typedef struct {
    int unsigned d;
    bit          sb;
    int unsigned c;
    int unsigned b;
    int unsigned r;
    int unsigned gap;
    int unsigned decode_max;
    int unsigned layer_pct;
    int          taint_layer;
    int          order_taint_layer;
    int unsigned engine_lost_pct;
    int          cut_after;
    int          release_layer;
    int unsigned tail_max;
    bit          hold_at_end;
    bit          release_at_readout;
    bit          no_hold;
  } plan_t;

  // Expected window, from the rules of the window schedule
  typedef struct {
    int unsigned sess;
    bit          basis;
    int unsigned index;
    int unsigned first_layer;
    int unsigned first_round;
    int unsigned num_layers;
    int unsigned commit;
    int unsigned ready_round;
    bit          open_top;
    bit          final_win;
    bit          session_final;
    bit          malformed;
    bit          sess_tainted;
    bit          raw_obs;
    sess_cfg_t   cfg;
  } exp_t;

  exp_t exp_q[2][$];

  int unsigned arrival_of[int unsigned];
  int unsigned taken_at[int unsigned];
  int unsigned begun_at[int unsigned];

  int unsigned round_ctr = 0;
  int unsigned last_taken = 0;
  bit taken_any = 1'b0;
  int unsigned max_begun = 0;
  int unsigned load_begun = 0;
  int unsigned begun_prev = 0;
  bit begun_any = 1'b0;
  int unsigned rounds_done = 0;
  int unsigned last_held = 0;

  // Coverage counters
  int unsigned n_started = 0;
  int unsigned n_lost_reason[16];
  int unsigned n_empty = 0;
  int unsigned n_open_after_lost = 0;
  int unsigned n_begin_stall = 0;
  int unsigned n_round_hold = 0;
  int unsigned n_early = 0;
  int unsigned n_early_drop = 0;
  int unsigned n_early_redone = 0;
  int unsigned n_early_final = 0;
  int unsigned n_reshape = 0;
  int unsigned n_reshape_one = 0;
  int unsigned n_reshape_full = 0;
  int unsigned n_reshape_guard = 0;
  int unsigned n_drop_lost_final = 0;
  int unsigned n_guard_abort = 0;
  int unsigned n_abandon = 0;
  int unsigned n_abandon_loaded = 0;
  int unsigned n_abandon_decode = 0;
  int unsigned n_abandon_tail = 0;
  int unsigned n_reset_early = 0;
  int unsigned n_sessions = 0;
  int unsigned n_resets = 0;
  int unsigned n_reset_busy = 0;
  int unsigned n_reset_loading = 0;
  int unsigned n_reset_queued = 0;
  int unsigned n_two_waiting = 0;
  int unsigned n_tail_guard = 0;
  int unsigned n_pending = 0;

  function automatic bit diff_ge(int unsigned later, int unsigned earlier, int unsigned n);
    logic [RoundW-1:0] delta;
    delta = RoundW'(later - earlier);
    return !delta[RoundW-1] && delta >= RoundW'(n);
  endfunction

  // Window schedule of one session: regular windows end on a round without
  // the last-round bit, the other basis closes on the last syndrome round and
  // the session basis on the readout
  function automatic void plan_windows(plan_t p, int unsigned sess, int unsigned start_round,
                                       bit raw_obs, sess_cfg_t cfg);
    int s, k, idx, half, rr;
    bit tainted_sess;
    bit ob;
    rr = int'(p.r);
    half = (int'(p.c) + 1) / 2;
    tainted_sess = p.taint_layer >= 0 || p.order_taint_layer >= 0;
    ob = !p.sb;

    // Session basis: layers 0 to R
    s = 0;
    idx = 0;
    while (s + int'(p.c + p.b) - 1 <= rr - 2) begin
      push_exp(sess, p.sb, idx, s, start_round, p.c + p.b, p.c, s + p.c + p.b - 1, 1'b1, 1'b0, 1'b0,
               covers_taint(p, s, p.c + p.b), 1'b0, 1'b0, cfg);
      s += int'(p.c);
      idx++;
    end
    push_exp(sess, p.sb, idx, s, start_round, rr - s + 1, rr - s + 1, rr, 1'b0, 1'b1, 1'b1,
             tainted_sess, tainted_sess, raw_obs, cfg);

    // Other basis: layers 1 to R-1
    s   = 1;
    k   = half;
    idx = 0;
    while (s + k + int'(p.b) - 1 <= rr - 2) begin
      push_exp(sess, ob, idx, s, start_round, k + p.b, k, s + k + p.b - 1, 1'b1, 1'b0, 1'b0,
               covers_taint(p, s, k + p.b), 1'b0, 1'b0, cfg);
      s += k;
      k = int'(p.c);
      idx++;
    end
    push_exp(sess, ob, idx, s, start_round, (rr - 1 >= s) ? rr - s : 0, (rr - 1 >= s) ? rr - s : 0,
             rr - 1, 1'b1, 1'b1, 1'b0, (rr - 1 >= s) && covers_taint(p, s, rr - s), 1'b0, 1'b0,
             cfg);
  endfunction

  function automatic bit covers_taint(plan_t p, int s, int n);
    return p.taint_layer >= s && p.taint_layer < s + n;
  endfunction

  function automatic void push_exp(int unsigned sess, bit basis, int idx, int s,
                                   int unsigned start_round, int n, int k, int ready_layer,
                                   bit open_top, bit final_win, bit session_final, bit malformed,
                                   bit sess_tainted, bit raw_obs, sess_cfg_t cfg);
    exp_t e;
    e.sess          = sess;
    e.basis         = basis;
    e.index         = idx;
    e.first_layer   = s;
    e.first_round   = start_round + s;
    e.num_layers    = n;
    e.commit        = k;
    e.ready_round   = start_round + ready_layer;
    e.open_top      = open_top;
    e.final_win     = final_win;
    e.session_final = session_final;
    e.malformed     = malformed;
    e.sess_tainted  = sess_tainted;
    e.raw_obs       = raw_obs;
    e.cfg           = cfg;
    exp_q[basis].push_back(e);
  endfunction

  // Ready round of the next window of a basis as far as an early load can
  // know it: a final window is known once the last syndrome round is in, and
  // before that it counts as the regular window it would have been
  function automatic bit known(int unsigned round);
    // A round taken in the cycle of the decision is not yet known
    return taken_at.exists(round) && taken_at[round] + 2 <= cycle;
  endfunction

  function automatic int unsigned known_ready(exp_t e);
    int unsigned len;
    if (!e.final_win || known(e.ready_round - (e.session_final ? 1 : 0))) begin
      return e.ready_round;
    end
    len = (e.index == 0 && e.basis != e.cfg.basis) ? (e.cfg.commit_len + 1) / 2 + e.cfg.buffer_len :
        e.cfg.commit_len + e.cfg.buffer_len;
    return e.first_round + len - 1;
  endfunction

  function automatic string shape_str(int unsigned index, int unsigned first, int unsigned n,
                                      int unsigned k, bit top, bit final_win, bit sf);
    return $sformatf(
        "index %0d first %0d layers %0d commit %0d top %0d final %0d sf %0d",
        index,
        first,
        n,
        k,
        top,
        final_win,
        sf
    );
  endfunction

  function automatic string shapes_str(win_desc_t desc, exp_t e);
    return $sformatf(
        "%s, expected %s",
        shape_str(
            desc.index,
            desc.first_layer,
            desc.num_layers,
            desc.commit_layers,
            desc.open_top,
            desc.final_win,
            desc.session_final
        ),
        shape_str(
            e.index, e.first_layer, e.num_layers, e.commit, e.open_top, e.final_win, e.session_final
        )
    );
  endfunction

  function automatic bit same_shape(win_desc_t desc, exp_t e);
    return desc.index == WinIdxW'(e.index) && desc.first_layer == RoundW'(e.first_layer) &&
        desc.num_layers == WinLenW'(e.num_layers) && desc.commit_layers == WinLenW'(e.commit) &&
        desc.open_top == e.open_top && desc.final_win == e.final_win &&
        desc.session_final == e.session_final && desc.cfg == e.cfg;
  endfunction

  // Outcomes of the windows of one watched session
  int unsigned watch_sess = '1;
  lost_e watch_lost[2][int unsigned];
  bit watch_bottom[2][int unsigned];
  bit watch_started[2][int unsigned];

  // Dispatch checks
  bit prev_lost[2] = '{1'b0, 1'b0};
  bit sess_lost[2] = '{1'b0, 1'b0};
  bit outstanding[2] = '{1'b0, 1'b0};
  exp_t cur_exp;
  win_desc_t cur_desc;

  function automatic void check_dispatch(win_desc_t desc, bit started);
    exp_t e;
    bit   is_lost;
    bit   exp_open_bottom;
    if (exp_q[desc.basis].size() == 0) begin
      fail($sformatf("basis %0d window %0d dispatched, none expected", desc.basis, desc.index));
      return;
    end
    e = exp_q[desc.basis].pop_front();
    if (started && (desc.basis != cur_desc.basis || desc.index != cur_desc.index)) begin
      fail($sformatf(
           "record for basis %0d window %0d, engine holds basis %0d window %0d",
           desc.basis,
           desc.index,
           cur_desc.basis,
           cur_desc.index
           ));
    end
    if (!same_shape(desc, e)) begin
      fail($sformatf("basis %0d: got %s", desc.basis, shapes_str(desc, e)));
    end
    if (e.num_layers != 0 && (desc.first_round != RoundW'(e.first_round) ||
                              desc.first_slot != SlotW'(e.first_round % Ring) ||
                              desc.first_ers_slot != ErsSlotW'(e.first_round % ErsRing))) begin
      fail($sformatf(
           "basis %0d window %0d: first round %0d slots %0d %0d, expected %0d %0d %0d",
           desc.basis,
           desc.index,
           desc.first_round,
           desc.first_slot,
           desc.first_ers_slot,
           e.first_round,
           e.first_round % Ring,
           e.first_round % ErsRing
           ));
    end
    if (desc.ready_time != TimeW'(arrival_of[e.ready_round])) begin
      fail($sformatf(
           "basis %0d window %0d: ready time %0d, expected %0d",
           desc.basis,
           desc.index,
           desc.ready_time,
           arrival_of[e.ready_round]
           ));
    end
    if (e.session_final && desc.raw_observable != e.raw_obs) begin
      fail($sformatf("basis %0d final: raw observable wrong", desc.basis));
    end
    if (!e.session_final && desc.raw_observable) begin
      fail($sformatf("basis %0d window %0d: raw observable set", desc.basis, desc.index));
    end

    // Lost reason
    if (e.malformed) begin
      if (desc.lost != LostMalformed)
        fail($sformatf(
             "basis %0d window %0d: expected malformed, got %0d", desc.basis, desc.index, desc.lost
             ));
    end else begin
      unique case (desc.lost)
        LostNone: begin
          if (e.num_layers != 0 && begun_any && diff_ge(
                  started ? load_begun : max_begun, e.first_round, Ring
              ))
            fail($sformatf(
                 "basis %0d window %0d: started after round %0d reused its slot",
                 desc.basis,
                 desc.index,
                 max_begun
                 ));
        end
        LostRingGuard: begin
          if (e.num_layers == 0 || !diff_ge(max_begun, e.first_round, Ring))
            fail($sformatf(
                 "basis %0d window %0d: ring guard without a conflict", desc.basis, desc.index));
        end
        LostQueue: begin
          // The two windows behind it were made while it waited. Behind a
          // final window they belong to later sessions.
          if (exp_q[desc.basis].size() < QueueWait || !taken_at.exists(
                  exp_q[desc.basis][0].ready_round
              ) || !taken_at.exists(
                  exp_q[desc.basis][1].ready_round
              ))
            fail($sformatf(
                 "basis %0d window %0d: lost to the queue with fewer than %0d windows behind it",
                 desc.basis,
                 desc.index,
                 QueueWait
                 ));
        end
        default:
        fail($sformatf(
             "basis %0d window %0d: unexpected reason %0d", desc.basis, desc.index, desc.lost));
      endcase
    end
    is_lost = desc.lost != LostNone;
    if (started != (!is_lost && e.num_layers != 0)) begin
      fail($sformatf(
           "basis %0d window %0d: started %0d with lost %0d and %0d layers",
           desc.basis,
           desc.index,
           started,
           desc.lost,
           e.num_layers
           ));
    end

    // Time boundary below and observable validity
    exp_open_bottom = (desc.basis != e.cfg.basis && e.index == 0) ||
        (e.index != 0 && prev_lost[desc.basis]);
    if (desc.open_bottom != exp_open_bottom) begin
      fail($sformatf(
           "basis %0d window %0d: open bottom %0d, expected %0d",
           desc.basis,
           desc.index,
           desc.open_bottom,
           exp_open_bottom
           ));
    end
    if (e.index != 0 && prev_lost[desc.basis] && started) n_open_after_lost++;
    if (e.index == 0) sess_lost[desc.basis] = 1'b0;
    if (e.session_final) begin
      bit exp_invalid = e.sess_tainted || sess_lost[desc.basis] || is_lost;
      if (desc.obs_invalid != exp_invalid) begin
        fail($sformatf(
             "basis %0d final: obs invalid %0d, expected %0d",
             desc.basis,
             desc.obs_invalid,
             exp_invalid
             ));
      end
    end
    if (e.sess == watch_sess) begin
      watch_lost[desc.basis][e.index] = desc.lost;
      watch_bottom[desc.basis][e.index] = desc.open_bottom;
      watch_started[desc.basis][e.index] = started;
    end
    prev_lost[desc.basis] = is_lost;
    if (is_lost) sess_lost[desc.basis] = 1'b1;
    if (started) n_started++;
    if (e.num_layers == 0) n_empty++;
    n_lost_reason[desc.lost]++;
  endfunction

  // A start, early or not, names the next window of its basis. An early start
  // comes before that window is ready and takes the basis whose next window
  // would be ready first, X on a tie. The carry of the basis is in place,
  // because its previous window has retired.
  bit cur_early = 1'b0;
  bit cur_ready = 1'b0;
  bit cur_record = 1'b0;
  bit cur_abandoned = 1'b0;
  bit dropped[logic [WinIdxW:0]];
  bit abandon_want = 1'b0;
  bit reshape_want = 1'b0;
  bit cur_loaded = 1'b0;
  bit cur_retired = 1'b0;

  function automatic void on_start(win_desc_t desc);
    exp_t e;
    if (exp_q[desc.basis].size() == 0) begin
      fail($sformatf("basis %0d window %0d started, none expected", desc.basis, desc.index));
      return;
    end
    e = exp_q[desc.basis][0];
    cur_exp = e;
    cur_desc = desc;
    // A window made by a round taken in the last three cycles cannot have
    // been granted yet
    cur_early = !taken_at.exists(e.ready_round) || taken_at[e.ready_round] + 3 > cycle;
    cur_ready = !cur_early;
    cur_record = 1'b0;
    cur_abandoned = 1'b0;
    // A window without an erased qubit is never abandoned after its load
    window_erased = $urandom_range(3) != 0;
    cur_loaded = 1'b0;
    cur_retired = 1'b0;
    // A begin in the cycle of the start is met by the load's own guard
    if (diff_ge(
            max_begun, e.first_round, Ring
        ) && begun_at.exists(
            e.first_round + Ring
        ) && begun_at[e.first_round+Ring] + 1 < cycle) begin
      fail($sformatf(
           "basis %0d window %0d started after round %0d reused its first slot",
           desc.basis,
           desc.index,
           max_begun
           ));
    end
    if (outstanding[desc.basis]) begin
      fail($sformatf(
           "basis %0d window %0d started before the previous record retired", desc.basis, desc.index
           ));
    end
    if (desc.index != WinIdxW'(e.index) || desc.first_round != RoundW'(e.first_round) ||
        desc.first_slot != SlotW'(e.first_round % Ring) ||
        desc.first_ers_slot != ErsSlotW'(e.first_round % ErsRing) || desc.cfg != e.cfg) begin
      fail($sformatf(
           "basis %0d start: index %0d round %0d slots %0d %0d, expected %0d %0d %0d %0d",
           desc.basis,
           desc.index,
           desc.first_round,
           desc.first_slot,
           desc.first_ers_slot,
           e.index,
           e.first_round,
           e.first_round % Ring,
           e.first_round % ErsRing
           ));
    end
    if (cur_early) begin
      n_early++;
      if (exp_q[!desc.basis].size() != 0) begin
        int unsigned mine = known_ready(e);
        int unsigned other = known_ready(exp_q[!desc.basis][0]);
        if (other < mine || (other == mine && desc.basis == 1'b1))
          fail($sformatf(
               "early start of basis %0d (ready %0d) while basis %0d is ready at %0d",
               desc.basis,
               mine,
               !desc.basis,
               other
               ));
      end

      // A final window is started early only once its shape is known, and
      // then exactly in that shape
      if (desc.final_win) begin
        if (!e.session_final || !taken_at.exists(e.ready_round - 1) || !same_shape(desc, e))
          fail($sformatf("early start of a final of basis %0d: %s", desc.basis, shapes_str(desc, e)
               ));
      end else if (!e.final_win && !same_shape(desc, e)) begin
        fail($sformatf(
             "early start of basis %0d window %0d with %0d layers, expected %0d",
             desc.basis,
             desc.index,
             desc.num_layers,
             e.num_layers
             ));
      end
    end else begin
      // A started window never had QueueWait good windows waiting behind
      // it, because the next one makes it lost to the queue. Only windows
      // whose round was taken three cycles ago surely exist already.
      int unsigned behind = 0;
      foreach (exp_q[desc.basis][i]) begin
        exp_t n = exp_q[desc.basis][i];
        if (i == 0 || n.malformed) continue;
        if (taken_at.exists(n.ready_round) && taken_at[n.ready_round] + 3 <= cycle) behind++;
      end
      if (behind >= QueueWait) begin
        fail($sformatf(
             "basis %0d window %0d started with %0d windows behind it",
             desc.basis,
             desc.index,
             behind
             ));
      end
      if (behind == 1) n_two_waiting++;
    end
  endfunction

  // Retire queue shared by the engine and the lost path
  typedef struct {
    int unsigned due;
    bit          basis;
    int unsigned index;
    bit          engine;
    bit          lost;
  } retire_item_t;
  retire_item_t retire_q[$];

  // Engine model, with the store's load: a layer is read once the controller
  // reports its round stored, and the load completes one cycle after the
  // last layer
  bit eng_busy = 1'b0;
  bit eng_loading = 1'b0;
  int unsigned eng_t = 0;
  int unsigned eng_wait = 0;
  bit lost_busy = 1'b0;
  int unsigned lost_wait = 0;
  plan_t cur_plan;
  int unsigned eng_sweep = 0;
  int unsigned eng_tail = 0;

  // The directed queue case keeps the engine from taking windows
  bit engine_hold = 1'b0;

  assign engine_idle = !eng_busy && !lost_busy && !engine_hold;

  always @(posedge clk) begin
    if (rst_n) begin
      load_done <= 1'b0;
      if (start) begin
        if (eng_busy) fail("start while the engine holds a window");
        on_start(start_desc);
        eng_busy    <= 1'b1;
        eng_loading <= 1'b1;
        eng_t       <= 0;
      end

      // The last syndrome round cuts the early regular window of the other
      // basis short, and the window becomes that basis' final unless the
      // final is lost or empty
      if (reshape != reshape_want) begin
        fail($sformatf("reshape %0d, expected %0d", reshape, reshape_want));
      end
      if (reshape_want && !same_shape(start_desc, cur_exp)) begin
        fail($sformatf("reshaped to %s", shapes_str(start_desc, cur_exp)));
      end
      reshape_want <= 1'b0;
      if (round_valid && round_ready && eng_busy && eng_sweep == 0 && cur_early && !cur_ready &&
          !cur_desc.final_win && cur_exp.final_win && !cur_exp.session_final &&
          !cur_exp.malformed && cur_exp.num_layers != 0 &&
          round_evt.round == RoundW'(cur_exp.ready_round)) begin
        reshape_want <= 1'b1;
        n_reshape++;
        if (cur_exp.num_layers == 1) n_reshape_one++;
        if (cur_exp.num_layers == int'(cur_desc.num_layers)) n_reshape_full++;
      end

      // Ready as predicted: nothing to do but note it
      if (eng_busy && cur_early && !cur_ready && taken_at.exists(cur_exp.ready_round)) begin
        cur_ready = 1'b1;
        if (cur_desc.final_win && cur_exp.session_final && !cur_exp.malformed) n_early_final++;
      end

      // Abort: the window was early and another one became ready first, its
      // shape changed at the session end, or the ring guard hit its load
      if (load_abort) begin
        bit other_ready;
        bit good_final;
        // A load whose last layer has gone but whose load_done is still to
        // come can be aborted by the ring guard
        if (!eng_busy || (!eng_loading && !load_done)) fail("load abort outside a load");
        other_ready = exp_q[!cur_desc.basis].size() != 0 &&
            taken_at.exists(exp_q[!cur_desc.basis][0].ready_round);
        good_final = taken_at.exists(cur_exp.ready_round) && cur_exp.final_win &&
            !cur_exp.session_final && !cur_exp.malformed && cur_exp.num_layers != 0;
        if (diff_ge(max_begun, cur_exp.first_round, Ring)) begin
          if (!taken_at.exists(cur_exp.ready_round)) fail("ring guard on a window not ready yet");
          n_guard_abort++;
          if (cur_early && !cur_desc.final_win && start_desc.final_win) n_reshape_guard++;
        end else if (!cur_early) begin
          fail($sformatf("load of basis %0d window %0d dropped", cur_desc.basis, cur_desc.index));
        end else if (cur_desc.final_win && !cur_exp.malformed) begin
          fail($sformatf("early final of basis %0d dropped", cur_desc.basis));
        end else if (good_final) begin
          fail($sformatf(
               "early load of basis %0d window %0d dropped, expected to become the final",
               cur_desc.basis,
               cur_desc.index
               ));
        end else if (taken_at.exists(
                cur_exp.ready_round
            ) ? !cur_exp.final_win && !cur_exp.malformed : !other_ready) begin
          fail($sformatf(
               "early load of basis %0d window %0d dropped without cause",
               cur_desc.basis,
               cur_desc.index
               ));
        end else begin
          n_early_drop++;
          if (taken_at.exists(cur_exp.ready_round) && cur_exp.final_win) n_drop_lost_final++;
          dropped[{cur_desc.basis, cur_desc.index}] = 1'b1;
        end
        eng_loading <= 1'b0;
        eng_wait    <= 0;
        eng_sweep   <= 1 + $urandom_range(8);
      end
      if (eng_sweep != 0) begin
        eng_sweep <= eng_sweep - 1;
        if (eng_sweep == 1) eng_busy <= 1'b0;
      end
      if (eng_tail != 0) begin
        eng_tail <= eng_tail - 1;
        if (eng_tail == 1) eng_busy <= 1'b0;
      end

      // Newest round begun before the load completed. A round begun in the
      // same cycle is written only after the last read.
      if (load_done && !load_abort) begin
        load_begun = begun_prev;
        cur_loaded = 1'b1;
      end
      if (begin_valid && begin_ready) begun_prev = begin_req.round;

      if (record_start) begin
        if (!eng_busy || cur_record || !cur_loaded) fail("record start without a loaded window");
        if (dropped.exists({record_desc.basis, record_desc.index})) begin
          n_early_redone++;
          dropped.delete({record_desc.basis, record_desc.index});
        end
        check_dispatch(record_desc, 1'b1);
        outstanding[record_desc.basis] = 1'b1;
        cur_record = 1'b1;
      end

      // Ring guard on the erasure rows of the window being decoded, flagged
      // in the cycle after the round begins. A window whose record retires in
      // the cycle of the begin is no longer being decoded.
      if (retire_valid && retire.engine && retire.basis == cur_desc.basis &&
          retire.index == cur_desc.index) begin
        cur_retired = 1'b1;
      end
      if (abandon != abandon_want)
        fail($sformatf(
             "abandon %0d, expected %0d after round %0d", abandon, abandon_want, begun_prev));
      abandon_want <= 1'b0;
      if (begin_valid && begin_ready) begin
        bit want;
        want = cur_loaded && !cur_retired && !cur_abandoned && eng_sweep == 0 &&
            diff_ge(begin_req.round, cur_exp.first_round, ErsRing) && window_erased;
        abandon_want <= want;
        if (want) begin
          cur_abandoned = 1'b1;
          n_abandon++;
          if (!cur_record) n_abandon_loaded++;
          else if (eng_wait != 0) n_abandon_decode++;
          else n_abandon_tail++;
          foreach (retire_q[i]) begin
            if (retire_q[i].engine && retire_q[i].basis == cur_desc.basis &&
                retire_q[i].index == cur_desc.index) begin
              retire_q[i].lost = 1'b1;
            end
          end
        end
      end

      // Load one layer, only of a stored round
      if (eng_loading && eng_sweep == 0 && !load_abort && $urandom_range(
              99
          ) < cur_plan.layer_pct) begin
        logic [RoundW-1:0] gap;
        gap = stored_round - RoundW'(cur_exp.first_round + eng_t);
        if (stored_valid && !gap[RoundW-1]) begin
          if (!taken_at.exists(cur_exp.first_round + eng_t))
            fail($sformatf("round %0d reported stored before it was taken", stored_round));
          eng_t <= eng_t + 1;
          if (eng_t + 1 == int'(start_desc.num_layers)) begin
            eng_loading <= 1'b0;
            load_done   <= 1'b1;
            eng_wait    <= 1 + $urandom_range(cur_plan.decode_max);
          end
        end
      end

      if (eng_busy && !eng_loading && eng_wait > 0 && cur_record) begin
        eng_wait <= eng_wait - 1;

        // The engine sweeps the plane while the record tail leaves, and
        // either can end first
        if (eng_wait == 1) begin
          retire_item_t item;
          eng_tail <= 1 + $urandom_range(80);
          item.due    = cycle + 1 + $urandom_range(cur_plan.tail_max);
          item.basis  = cur_desc.basis;
          item.index  = cur_desc.index;
          item.engine = 1'b1;
          item.lost   = cur_abandoned || $urandom_range(99) < cur_plan.engine_lost_pct;
          retire_q.push_back(item);
        end
      end

      // Lost path
      if (lost_valid && lost_ready) begin
        retire_item_t item;
        check_dispatch(lost_desc, 1'b0);
        outstanding[lost_desc.basis] = 1'b1;
        lost_busy <= 1'b1;
        lost_wait <= 1 + $urandom_range(2);
        item.due    = cycle + 2 + $urandom_range(20);
        item.basis  = lost_desc.basis;
        item.index  = lost_desc.index;
        item.engine = 1'b0;
        item.lost   = lost_desc.lost != LostNone;
        retire_q.push_back(item);
      end
      lost_ready <= $urandom_range(3) != 0;
      if (lost_wait != 0) begin
        lost_wait <= lost_wait - 1;
        if (lost_wait == 1) lost_busy <= 1'b0;
      end

      // Retire one record a cycle
      retire_valid <= 1'b0;
      if (retire_q.size() != 0 && retire_q[0].due <= cycle) begin
        retire_item_t item;
        item = retire_q.pop_front();
        retire_valid  <= 1'b1;
        retire        <= '0;
        retire.basis  <= item.basis;
        retire.index  <= WinIdxW'(item.index);
        retire.engine <= item.engine;
        retire.lost   <= item.lost;
        outstanding[item.basis] = 1'b0;
        if (item.engine && item.lost) begin
          prev_lost[item.basis] = 1'b1;
          sess_lost[item.basis] = 1'b1;
        end
      end
    end else begin
      // A reset drops every window and record in flight
      eng_busy     <= 1'b0;
      eng_loading  <= 1'b0;
      eng_wait     <= 0;
      eng_sweep    <= 0;
      eng_tail     <= 0;
      load_done    <= 1'b0;
      abandon_want <= 1'b0;
      reshape_want <= 1'b0;
      cur_loaded = 1'b0;
      lost_busy    <= 1'b0;
      lost_wait    <= 0;
      lost_ready   <= 1'b0;
      retire_valid <= 1'b0;
      retire_q.delete();
      exp_q[0].delete();
      exp_q[1].delete();
      prev_lost   = '{1'b0, 1'b0};
      sess_lost   = '{1'b0, 1'b0};
      outstanding = '{1'b0, 1'b0};
    end
  end

  // Busy rule. The engine works on a window from its start when it is ready
  // then, or else from the cycle after the round that makes it ready, until
  // its record retires or its load is dropped by the ring guard, and then
  // until the engine is idle after the sweep. An early load dropped before
  // its window is ready counts for nothing. The ready round of every window
  // is its first round plus its layers less one, the readout for the
  // session-basis final. The last syndrome round ends every window of the
  // other basis, so an early window of that basis works from then on unless
  // it is dropped.
  bit busy_win = 1'b0;
  bit busy_work = 1'b0;
  bit busy_tail = 1'b0;
  bit busy_ready_seen = 1'b0;
  bit busy_basis;
  logic [WinIdxW-1:0] busy_index;
  logic [RoundW-1:0] busy_ready;
  bit busy_taken[logic [RoundW-1:0]];
  int unsigned n_busy_work = 0;
  int unsigned n_busy_wait = 0;
  int unsigned n_busy_tail = 0;
  int unsigned n_busy_errors = 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      busy_win = 1'b0;
      busy_work = 1'b0;
      busy_tail = 1'b0;
      busy_ready_seen = 1'b0;
      busy_taken.delete();
    end else begin
      bit want;

      // An early window whose ready round was taken last cycle works from
      // now on, unless the controller drops it for a changed shape
      if (busy_ready_seen) begin
        busy_ready_seen = 1'b0;
        if (busy_win && !load_abort) busy_work = 1'b1;
      end
      if (start) begin
        busy_win   = 1'b1;
        busy_basis = start_desc.basis;
        busy_index = start_desc.index;
        busy_ready = start_desc.first_round + RoundW'(start_desc.num_layers) - 1'b1;
        busy_work  = busy_taken.exists(busy_ready);
      end
      if (load_abort && busy_win) begin
        busy_tail = busy_work;
        busy_win  = 1'b0;
        busy_work = 1'b0;
      end

      want = busy_work || (busy_tail && !engine_idle);
      if (engine_busy != want) begin
        n_busy_errors++;
        if (n_busy_errors <= 5)
          fail($sformatf(
               "engine busy %0d, expected %0d (window %0d, working %0d, sweep %0d)",
               engine_busy,
               want,
               busy_win,
               busy_work,
               busy_tail
               ));
      end
      if (want && busy_tail && !busy_work) n_busy_tail++;
      else if (want) n_busy_work++;
      else if (busy_win) n_busy_wait++;

      if (busy_tail && engine_idle) busy_tail = 1'b0;
      if (retire_valid && retire.engine && busy_win && retire.basis == busy_basis &&
          retire.index == busy_index) begin
        busy_win  = 1'b0;
        busy_work = 1'b0;
        busy_tail = 1'b1;
      end
      if (round_valid && round_ready) begin
        busy_taken[round_evt.round] = 1'b1;
        if (busy_win && !busy_work && (round_evt.round == busy_ready || (round_evt.last_round &&
            !round_evt.readout && busy_basis != round_evt.cfg.basis)))
          busy_ready_seen = 1'b1;
      end
    end
  end

  // Earliest ready time first, X on a tie
  logic [1:0]            cand_valid_prev = '0;
  logic [1:0][TimeW-1:0] cand_time_prev;

  always @(posedge clk) begin
    cand_valid_prev <= cand_valid;
    cand_time_prev  <= cand_time;
    if (rst_n && grant_valid) begin
      logic [TimeW-1:0] delta;
      delta = cand_time_prev[grant_basis] - cand_time_prev[!grant_basis];
      if (!cand_valid_prev[grant_basis]) fail("grant without a candidate");
      else if (cand_valid_prev[!grant_basis] && !delta[TimeW-1] &&
               !(delta == '0 && grant_basis == 1'b0)) begin
        fail($sformatf(
             "basis %0d granted at ready time %0d before basis %0d at %0d",
             grant_basis,
             cand_time_prev[grant_basis],
             !grant_basis,
             cand_time_prev[!grant_basis]
             ));
      end
    end
  end

  // Sessions that start while windows of the previous one still wait
  always @(posedge clk) begin
    if (rst_n && round_valid && round_ready && round_evt.session_start &&
        !(&u_window_ctrl.queue_empty)) begin
      n_pending++;
    end
  end

  // Ring guard hits on a window waiting behind another one
  always @(posedge clk) begin
    if (rst_n && (u_window_ctrl.g_queue[0].guard_hit[1] || u_window_ctrl.g_queue[1].guard_hit[1]))
    begin
      n_tail_guard++;
    end
  end

  // The ring guard never holds the ingress, and a round is reported stored
  // only once its event has been taken
  always @(posedge clk) begin
    if (rst_n && begin_valid && !begin_ready) begin
      n_begin_stall++;
      fail($sformatf("begin of round %0d held", begin_req.round));
    end
    if (rst_n && stored_valid) begin
      logic [RoundW-1:0] ahead;
      ahead = stored_round - RoundW'(last_taken);
      if (!taken_any || (ahead != '0 && !ahead[RoundW-1]))
        fail($sformatf("round %0d reported stored, last taken %0d", stored_round, last_taken));
    end
  end

  // Ingress model
  task automatic send_round(plan_t p, int unsigned layer, bit session_start, bit last_round,
                            bit readout, bit tainted, bit sess_tainted, bit raw_obs,
                            sess_cfg_t cfg);
    int unsigned r = round_ctr;
    int unsigned slot = r % Ring;
    int unsigned ers_slot = r % ErsRing;
    bit flagged = !readout && $urandom_range(99) < 70;
    int unsigned held = 0;

    // Ring guard check before any word of the round is written
    begin_valid <= 1'b1;
    begin_req.round <= RoundW'(r);
    begin_req.slot <= SlotW'(slot);
    begin_req.ers_slot <= ErsSlotW'(ers_slot);
    begin_req.erasure <= flagged;
    do @(posedge clk); while (!begin_ready);
    begin_valid <= 1'b0;
    begun_at[r] = cycle;
    max_begun   = r;
    begun_any   = 1'b1;

    // Event and erasure words go to the store meanwhile
    repeat (2 + (p.d + 8) / 8 * (readout ? 1 : 2) + (flagged ? (p.d + 1) / 2 : 0)) @(posedge clk);

    // Round event
    arrival_of[r] = now;
    round_valid <= 1'b1;
    round_evt <= '0;
    round_evt.round <= RoundW'(r);
    round_evt.slot <= SlotW'(slot);
    round_evt.readout <= readout;
    round_evt.session_start <= session_start;
    round_evt.last_round <= last_round;
    round_evt.tainted <= tainted;
    round_evt.session_tainted <= sess_tainted;
    round_evt.ers_slot <= ErsSlotW'(ers_slot);
    round_evt.erasure <= flagged;
    round_evt.raw_observable <= readout && raw_obs;
    round_evt.arrival <= now;
    round_evt.cfg <= cfg;
    do begin
      @(posedge clk);
      if (!round_ready) begin
        held++;
        // Fail once and let the engine go, so the run goes on
        if (p.no_hold && held == 1) begin
          fail($sformatf("round %0d held", r));
          engine_hold <= 1'b0;
        end
      end
    end while (!round_ready);
    if (held != 0) n_round_hold++;
    last_held   = held;
    taken_at[r] = cycle;
    last_taken  = r;
    taken_any   = 1'b1;
    round_valid <= 1'b0;
    round_ctr++;
    rounds_done = round_ctr;
    repeat (p.gap) @(posedge clk);
  endtask

  task automatic run_session(plan_t p);
    sess_cfg_t cfg;
    bit raw_obs = 1'($urandom());
    bit sess_tainted = 1'b0;
    cfg.distance     = DistW'(p.d);
    cfg.basis        = p.sb;
    cfg.commit_len   = WinLenW'(p.c);
    cfg.buffer_len   = WinLenW'(p.b);
    cfg.weight_space = 2'd2;
    cfg.weight_time  = 2'd2;
    cfg.edge_list_en = 1'b1;
    cur_plan         = p;
    plan_windows(p, n_sessions, round_ctr, raw_obs, cfg);
    n_sessions++;
    for (int l = 0; l < int'(p.r); l++) begin
      bit tainted = l == p.taint_layer;
      if (l == p.cut_after) return;
      if (tainted || (p.order_taint_layer >= 0 && l >= p.order_taint_layer)) sess_tainted = 1'b1;
      if (p.hold_at_end && l == int'(p.r) - 1) engine_hold <= 1'b1;
      send_round(p, l, l == 0, l == int'(p.r) - 1, 1'b0, tainted, sess_tainted, raw_obs, cfg);
      if (l <= p.release_layer && last_held != 0)
        fail($sformatf("round %0d held %0d cycles with the engine held", l, last_held));
      if (l == p.release_layer) engine_hold <= 1'b0;
    end
    send_round(p, p.r, 1'b0, 1'b0, 1'b1, 1'b0, sess_tainted, raw_obs, cfg);
    if (p.release_at_readout) engine_hold <= 1'b0;
  endtask

  function automatic plan_t mk(int unsigned d, bit sb, int unsigned c, int unsigned b,
                               int unsigned r);
    plan_t p;
    p.d = d;
    p.sb = sb;
    p.c = c;
    p.b = b;
    p.r = r;
    p.gap = 20;
    p.decode_max = 40;
    p.layer_pct = 80;
    p.taint_layer = -1;
    p.order_taint_layer = -1;
    p.engine_lost_pct = 0;
    p.cut_after = -1;
    p.release_layer = -1;
    p.tail_max = 20;
    p.hold_at_end = 1'b0;
    p.release_at_readout = 1'b0;
    p.no_hold = 1'b0;
    return p;
  endfunction

  // Session at one round a period with C = B = d, an engine of the envelope's
  // pace, and the engine held from its last syndrome round or released once
  // its readout is taken
  function automatic plan_t b2b(int unsigned d, bit sb, int unsigned r, bit hold, bit let_go);
    plan_t p;
    p = mk(d, sb, d, d, r);
    p.gap = 560;
    p.decode_max = 300;
    p.hold_at_end = hold;
    p.release_at_readout = let_go;
    p.no_hold = 1'b1;
    return p;
  endfunction

  // Reset in the middle of a session. The ingress restarts its round count,
  // and every window in flight is gone.
  task automatic reset_all();
    @(posedge clk);
    if (engine_busy) n_reset_busy++;
    if (eng_loading) n_reset_loading++;
    if (!(&u_window_ctrl.queue_empty)) n_reset_queued++;
    if (eng_busy && eng_loading && cur_early && !cur_ready) n_reset_early++;
    rst_n <= 1'b0;
    repeat (3) @(posedge clk);
    round_ctr   = 0;
    rounds_done = 0;
    last_taken  = 0;
    taken_any   = 1'b0;
    max_begun   = 0;
    load_begun  = 0;
    begun_prev  = 0;
    begun_any   = 1'b0;
    dropped.delete();
    arrival_of.delete();
    taken_at.delete();
    begun_at.delete();
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);
    if (start || lost_valid || engine_busy || cand_valid != '0 || stored_valid || load_abort ||
        record_start) begin
      fail("window state left over after reset");
    end
    n_resets++;
  endtask

  // Wait until every expected window has been dispatched and retired
  task automatic drain();
    int unsigned limit = cycle + 200_000;
    while (exp_q[0].size() != 0 || exp_q[1].size() != 0 || eng_busy || lost_busy ||
           retire_q.size() != 0) begin
      @(posedge clk);
      if (cycle > limit) begin
        fail($sformatf(
             "drain timed out with %0d and %0d windows left", exp_q[0].size(), exp_q[1].size()));
        break;
      end
    end
  endtask

  initial begin
    plan_t p;
    int unsigned seed;
    int unsigned early_finals;
    int unsigned lost_guard;
    int unsigned lost_queue;
    int unsigned behind_sessions;
    int unsigned reshapes;
    begin_valid  = 1'b0;
    begin_req    = '0;
    round_valid  = 1'b0;
    round_evt    = '0;
    lost_ready   = 1'b0;
    retire_valid = 1'b0;
    retire       = '0;
    load_done    = 1'b0;
    if (!$value$plusargs("seed=%d", seed)) seed = 7;
    void'($urandom(seed));
    cur_plan = mk(3, 0, 1, 1, 1);
    repeat (4) @(posedge clk);
    rst_n = 1'b1;
    repeat (4) @(posedge clk);

    // Short sessions, one-round sessions and ends on a window boundary
    run_session(mk(3, 0, 2, 2, 1));
    run_session(mk(3, 1, 2, 2, 1));
    run_session(mk(3, 1, 2, 2, 2));
    run_session(mk(5, 0, 3, 3, 6));
    run_session(mk(5, 0, 3, 3, 7));
    run_session(mk(5, 1, 3, 3, 8));
    run_session(mk(7, 1, 1, 1, 20));
    run_session(mk(9, 0, 4, 4, 40));
    run_session(mk(9, 1, 4, 5, 12));
    run_session(mk(11, 0, 2, 32, 60));
    run_session(mk(13, 1, 32, 2, 70));
    run_session(mk(17, 1, 17, 17, 100));
    run_session(mk(17, 0, 17, 17, 35));
    run_session(mk(17, 0, 17, 17, 36));
    run_session(mk(15, 0, 5, 5, 16));
    run_session(mk(15, 1, 5, 5, 17));
    drain();

    // Two-round sessions whose other basis is loaded early after the first
    // round. Its regular window of four layers becomes a final of one.
    for (int sb = 0; sb < 2; sb++) begin
      reshapes = n_reshape;
      run_session(mk(5, 1'(sb), 4, 2, 2));
      drain();
      if (n_reshape != reshapes + 1 || n_reshape_one == 0)
        fail($sformatf("basis %0d: early window not made the one-layer final", !sb));
    end

    // Session ends at d = 17 with C = B = 17, for every residue of the
    // session length modulo C, at one round per 600 cycles and with an
    // engine that finishes the other basis's final before the readout. The
    // session-basis final must then be loaded early, before the readout.
    for (int unsigned residue = 0; residue < 17; residue++) begin
      p = mk(17, 1'(residue % 2), 17, 17, 34 + residue);
      p.gap = 560;
      p.decode_max = 300;
      early_finals = n_early_final;
      run_session(p);
      drain();
      if (n_early_final != early_finals + 1)
        fail($sformatf(
             "session of %0d rounds: session-basis final not loaded before the readout", p.r));
    end

    // The same session ends with a slow engine, so the final windows queue
    for (int unsigned residue = 0; residue < 17; residue++) begin
      p = mk(17, 1'(residue % 2), 17, 17, 51 + residue);
      p.gap = 100;
      p.decode_max = 900;
      run_session(p);
    end
    drain();

    // A tainted round, and a session tainted by a dropped packet only
    p = mk(5, 0, 3, 3, 30);
    p.taint_layer = 10;
    run_session(p);
    p = mk(5, 1, 3, 4, 30);
    p.taint_layer = 0;
    run_session(p);
    p = mk(9, 1, 4, 4, 20);
    p.order_taint_layer = 8;
    run_session(p);
    p = mk(17, 0, 17, 17, 40);
    p.taint_layer = 39;
    p.gap = 560;
    p.decode_max = 300;
    run_session(p);
    drain();

    // Engine losses
    p = mk(9, 0, 4, 4, 60);
    p.engine_lost_pct = 30;
    run_session(p);
    p = mk(5, 1, 2, 3, 60);
    p.engine_lost_pct = 40;
    run_session(p);
    drain();

    // Long sessions at d = 17, as the erasure runs of the block use them
    run_session(mk(17, 0, 17, 17, 80));
    run_session(mk(17, 1, 5, 9, 60));
    drain();

    // Slow decode of long windows: the erasure ring guard abandons them
    p = mk(17, 1, 3, 31, 120);
    p.decode_max = 5000;
    p.gap = 10;
    run_session(p);
    drain();

    // Decodes that outlast the erasure ring at several points of the decode.
    // Each abandoned window retires lost, and the next window of its basis
    // opens at the bottom.
    for (int i = 0; i < 3; i++) begin
      p = mk(9, 1'(i), 17, 17, 200);
      p.decode_max = 1500 + 500 * i;
      p.gap = 100;
      p.tail_max = 400;
      run_session(p);
    end
    drain();

    // Slow engine: windows are lost to the queue and the ring guard, the
    // ring guard reaches the second of two waiting windows of a basis, and
    // four waiting windows, two of them lost, hold a round event
    p = mk(9, 0, 30, 3, 150);
    p.decode_max = 6000;
    run_session(p);
    p = mk(9, 1, 28, 4, 150);
    p.decode_max = 6000;
    run_session(p);
    p = mk(5, 0, 1, 3, 90);
    p.decode_max = 3000;
    run_session(p);
    p = mk(5, 1, 2, 2, 60);
    p.decode_max = 1500;
    run_session(p);
    drain();

    // Full queues with the engine held: the round event that makes the third
    // good window of each basis is taken at once, window 0 of each basis is
    // lost to the queue, and window 1 decodes with a time boundary below it.
    // The engine is released once that round is in.
    p = mk(5, 0, 2, 2, 20);
    p.gap = 400;
    p.decode_max = 10;
    watch_sess = n_sessions;
    engine_hold <= 1'b1;
    p.release_layer = 7;
    run_session(p);
    drain();
    for (int b = 0; b < 2; b++) begin
      if (!watch_lost[b].exists(0) || watch_lost[b][0] != LostQueue)
        fail($sformatf("basis %0d window 0 not lost to the queue", b));
      if (!watch_started[b].exists(1) || !watch_started[b][1] || !watch_bottom[b][1])
        fail($sformatf("basis %0d window 1 not started open at the bottom", b));
      for (int unsigned i = 2; i < 8; i++) begin
        if (!watch_lost[b].exists(i) || watch_lost[b][i] != LostNone)
          fail($sformatf("basis %0d window %0d lost or missing", b, i));
      end
    end
    watch_sess = '1;

    // The same with window 0 of each basis tainted: at round 9 each basis has
    // three windows waiting, one of them lost. The round event is taken at
    // once, window 1 is lost to the queue and window 2 decodes with a time
    // boundary below it. The rounds come slowly enough for the engine to
    // drain the queues once it is released.
    p = mk(5, 1, 2, 2, 20);
    p.gap = 400;
    p.decode_max = 10;
    p.taint_layer = 1;
    watch_sess = n_sessions;
    engine_hold <= 1'b1;
    p.release_layer = 9;
    run_session(p);
    drain();
    for (int b = 0; b < 2; b++) begin
      if (!watch_lost[b].exists(0) || watch_lost[b][0] != LostMalformed)
        fail($sformatf("basis %0d window 0 not lost as malformed", b));
      if (!watch_lost[b].exists(1) || watch_lost[b][1] != LostQueue)
        fail($sformatf("basis %0d window 1 not lost to the queue", b));
      if (!watch_started[b].exists(2) || !watch_started[b][2] || !watch_bottom[b][2])
        fail($sformatf(
             "basis %0d window 2 not started open at the bottom (%0d %0d %0d)",
             b,
             watch_started[b].exists(
                 2
             ) ? watch_started[b][2] : 2,
             watch_bottom[b].exists(
                 2
             ) ? watch_bottom[b][2] : 2,
             watch_lost[b].exists(
                 2
             ) ? watch_lost[b][2] : 99
             ));
      for (int unsigned i = 3; i < 8; i++) begin
        if (!watch_lost[b].exists(i) || watch_lost[b][i] != LostNone)
          fail($sformatf("basis %0d window %0d lost or missing", b, i));
      end
    end
    watch_sess = '1;

    // Slow load of a long window: the ring guard drops the load and the
    // window goes out lost
    p = mk(17, 0, 1, 33, 70);
    p.layer_pct = 2;
    p.gap = 10;
    p.decode_max = 10;
    run_session(p);
    drain();

    // The same for an early Z window that became the final at round 14. Its
    // load is still slow when the next session's rounds reach its first slot.
    p = mk(17, 0, 32, 2, 15);
    p.layer_pct = 1;
    p.gap = 10;
    p.decode_max = 10;
    run_session(p);
    p = mk(17, 1, 17, 17, 40);
    p.layer_pct = 1;
    p.gap = 10;
    p.decode_max = 10;
    run_session(p);
    drain();

    // Reset with windows waiting, loading early, loading and decoding
    p = mk(9, 0, 2, 4, 60);
    p.decode_max = 800;
    p.cut_after = 40;
    run_session(p);
    reset_all();
    p = mk(7, 1, 3, 3, 15);
    p.cut_after = 7;
    p.layer_pct = 1;
    run_session(p);
    reset_all();
    p = mk(11, 0, 5, 5, 30);
    p.decode_max = 5;
    p.cut_after = 17;
    run_session(p);
    reset_all();
    p = mk(17, 0, 17, 17, 60);
    p.decode_max = 5;
    p.cut_after = 40;
    run_session(p);
    reset_all();
    run_session(mk(9, 1, 4, 4, 30));
    run_session(mk(3, 0, 2, 2, 1));
    drain();

    // Back-to-back sessions at one round a period, with one- and two-round
    // sessions between long ones. The engine is held from the end of a
    // session to the readout of the short one behind it, so the finals of the
    // earlier session still wait when the next sessions start. No round event
    // may wait and no window may be lost to the ring guard or the queue.
    lost_guard = n_lost_reason[LostRingGuard];
    lost_queue = n_lost_reason[LostQueue];
    behind_sessions = n_pending;
    run_session(b2b(17, 1, 57, 1'b1, 1'b0));
    run_session(b2b(15, 1, 1, 1'b0, 1'b1));
    run_session(b2b(13, 1, 45, 1'b1, 1'b0));
    run_session(b2b(13, 0, 2, 1'b0, 1'b1));
    run_session(b2b(17, 0, 40, 1'b1, 1'b0));
    run_session(b2b(3, 1, 2, 1'b0, 1'b1));
    run_session(b2b(11, 1, 30, 1'b1, 1'b0));
    run_session(b2b(9, 0, 1, 1'b0, 1'b1));
    run_session(b2b(17, 1, 51, 1'b0, 1'b0));
    drain();
    if (n_lost_reason[LostRingGuard] != lost_guard || n_lost_reason[LostQueue] != lost_queue)
      fail("back-to-back sessions lost windows to the ring guard or the queue");
    if (n_pending < behind_sessions + 4)
      fail($sformatf("only %0d sessions started behind waiting windows", n_pending - behind_sessions
           ));

    // The same with three one-round sessions behind a long one and the engine
    // held throughout. Windows of four sessions wait in each queue, the
    // oldest good ones go out lost to the queue, and still no round event
    // waits. The long session ends at round 46, while the X window of round
    // 50 is loaded early, so that load is dropped and the Z final is queued.
    // A Z window loaded early would become the final and leave the queue
    // one short.
    lost_queue = n_lost_reason[LostQueue];
    run_session(b2b(17, 0, 47, 1'b1, 1'b0));
    run_session(b2b(7, 1, 1, 1'b0, 1'b0));
    run_session(b2b(5, 0, 1, 1'b0, 1'b0));
    run_session(b2b(3, 1, 1, 1'b0, 1'b1));
    run_session(b2b(13, 1, 30, 1'b0, 1'b0));
    drain();
    if (n_lost_reason[LostQueue] < lost_queue + 4)
      fail("windows of four sessions never filled a queue");

    // Random sessions
    for (int i = 0; i < 40; i++) begin
      int unsigned d, c, b;
      d = 3 + 2 * $urandom_range(7);
      c = 1 + $urandom_range(31);
      b = 1 + $urandom_range(33 - c);
      p = mk(d, 1'($urandom()), c, b, 1 + $urandom_range(80));
      p.gap = 16 + $urandom_range(80);
      p.decode_max = $urandom_range(300);
      p.engine_lost_pct = $urandom_range(10);
      run_session(p);
    end
    drain();

    // Coverage of the special cases
    $display("sessions %0d, started %0d, empty finals %0d", n_sessions, n_started, n_empty);
    $display("resets %0d, engine busy %0d, load running %0d, early load %0d, windows queued %0d",
             n_resets, n_reset_busy, n_reset_loading, n_reset_early, n_reset_queued);
    $display("lost: malformed %0d, ring guard %0d, queue %0d", n_lost_reason[1], n_lost_reason[5],
             n_lost_reason[6]);
    $display("early starts %0d, dropped %0d, redone %0d, early finals %0d", n_early, n_early_drop,
             n_early_redone, n_early_final);
    $display("reshaped %0d, of one layer %0d, of all layers %0d, ring guard after %0d", n_reshape,
             n_reshape_one, n_reshape_full, n_reshape_guard);
    $display("early loads dropped at a lost final %0d", n_drop_lost_final);
    $display("load guard aborts %0d, abandoned %0d, open bottom after loss %0d", n_guard_abort,
             n_abandon, n_open_after_lost);
    $display("starts with a window waiting behind %0d, round events held %0d, begin stalls %0d",
             n_two_waiting, n_round_hold, n_begin_stall);
    $display("ring guard hits on a second waiting window %0d, sessions started behind windows %0d",
             n_tail_guard, n_pending);
    $display("abandoned before the record %0d, while decoding %0d, in the record tail %0d",
             n_abandon_loaded, n_abandon_decode, n_abandon_tail);
    $display("busy cycles: working %0d, early window waiting %0d, sweep after a window %0d",
             n_busy_work, n_busy_wait, n_busy_tail);
    if (n_lost_reason[1] == 0 || n_lost_reason[5] == 0 || n_lost_reason[6] < 2 || n_empty == 0 ||
        n_open_after_lost == 0 ||
        n_reset_busy == 0 || n_reset_loading == 0 || n_reset_queued == 0 || n_reset_early == 0 ||
        n_early == 0 || n_early_drop == 0 || n_early_redone == 0 || n_early_final < 17 ||
        n_guard_abort == 0 || n_abandon < 10 || n_two_waiting == 0 || n_round_hold == 0 ||
        n_tail_guard == 0 || n_pending == 0 || n_abandon_decode == 0 || n_abandon_tail == 0 ||
        n_busy_wait == 0 || n_busy_tail == 0 || n_reshape_one == 0 || n_reshape_full == 0 ||
        n_reshape_guard == 0 || n_drop_lost_final == 0) begin
      fail("a special case was never reached");
    end
    if (errors != 0) $fatal(1, "TEST FAILED: %0d errors", errors);
    $display("TEST PASSED");
    $finish;
  end

  initial begin
    repeat (Watchdog) @(posedge clk);
    $fatal(1, "TEST FAILED: watchdog after %0d cycles", Watchdog);
  end

endmodule
