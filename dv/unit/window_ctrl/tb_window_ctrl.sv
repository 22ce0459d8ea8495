// Window controller, basis scheduler and window store against the window rules
module tb_window_ctrl;
  import bsq_pkg::*;

  localparam cfg_t Cfg = CfgDefault;
  localparam int unsigned Watchdog = 3_000_000;
  localparam int unsigned Ring = RingSlots;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = !clk;

  // Ports
  logic         [    TimeW-1:0]            now;
  logic                                    begin_valid;
  logic                                    begin_ready;
  round_begin_t                            begin_req;
  logic                                    round_valid;
  logic                                    round_ready;
  round_evt_t                              round_evt;
  logic         [          1:0]            cand_valid;
  logic         [          1:0][TimeW-1:0] cand_time;
  logic                                    grant_valid;
  logic                                    grant_basis;
  logic                                    engine_idle;
  logic                                    start;
  win_desc_t                               start_desc;
  logic                                    load_done;
  logic                                    lost_valid;
  logic                                    lost_ready;
  win_desc_t                               lost_desc;
  logic                                    retire_valid;
  retire_t                                 retire;
  logic         [   RoundW-1:0]            keep_round;
  logic                                    engine_busy;
  event_t                                  events;
  logic                                    word_valid;
  logic                                    word_ready;
  ev_word_t                                word;
  logic                                    ers_valid;
  logic                                    ers_full;
  ers_entry_t                              ers_entry;
  logic                                    layer_valid;
  logic                                    layer_ready;
  layer_t                                  layer;
  logic                                    carry_valid;
  logic                                    carry_basis;
  logic         [FrameBits-1:0]            carry;
  logic                                    ers_q_valid;
  ers_query_t                              ers_q;
  ers_answer_t                             ers_a;
  logic                                    store_idle;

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
      .cand_valid_o  (cand_valid),
      .cand_time_o   (cand_time),
      .grant_valid_i (grant_valid),
      .grant_basis_i (grant_basis),
      .engine_idle_i (engine_idle),
      .start_o       (start),
      .start_desc_o  (start_desc),
      .load_done_i   (load_done),
      .lost_valid_o  (lost_valid),
      .lost_ready_i  (lost_ready),
      .lost_desc_o   (lost_desc),
      .retire_valid_i(retire_valid),
      .retire_i      (retire),
      .keep_round_o  (keep_round),
      .engine_busy_o (engine_busy),
      .event_o       (events)
  );

  bsq_basis_sched u_basis_sched (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .cand_valid_i (cand_valid),
      .cand_time_i  (cand_time),
      .engine_idle_i(engine_idle),
      .grant_valid_o(grant_valid),
      .grant_basis_o(grant_basis)
  );

  bsq_window_store #(
      .Cfg(Cfg)
  ) u_window_store (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .word_valid_i (word_valid),
      .word_ready_o (word_ready),
      .word_i       (word),
      .ers_valid_i  (ers_valid),
      .ers_full_o   (ers_full),
      .ers_i        (ers_entry),
      .keep_round_i (keep_round),
      .start_i      (start),
      .start_desc_i (start_desc),
      .load_done_o  (load_done),
      .layer_valid_o(layer_valid),
      .layer_ready_i(layer_ready),
      .layer_o      (layer),
      .carry_valid_i(carry_valid),
      .carry_basis_i(carry_basis),
      .carry_i      (carry),
      .ers_q_valid_i(ers_q_valid),
      .ers_q_i      (ers_q),
      .ers_a_o      (ers_a),
      .idle_o       (store_idle)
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
    int unsigned ers_max;
    int          taint_layer;
    int          order_taint_layer;
    int unsigned engine_lost_pct;
    bit          drops_allowed;
    int          cut_after;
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

  // Stored rounds and erasures as sent
  logic [FrameBits-1:0] mem[2][int unsigned];
  int unsigned arrival_of[int unsigned];
  int unsigned taken_at[int unsigned];
  bit ers_lost_round[int unsigned];
  typedef struct {
    int unsigned round;
    int unsigned row;
    int unsigned col;
  } ers_t;
  ers_t ers_list[$];
  bit drops_allowed = 1'b0;

  int unsigned round_ctr = 0;
  int unsigned max_begun = 0;
  bit begun_any = 1'b0;
  int unsigned rounds_done = 0;

  // Coverage counters
  int unsigned n_started = 0;
  int unsigned n_lost_reason[16];
  int unsigned n_empty = 0;
  int unsigned n_carry_applied = 0;
  int unsigned n_open_after_lost = 0;
  int unsigned n_begin_stall = 0;
  int unsigned n_erased_layers = 0;
  int unsigned n_query_hits = 0;
  int unsigned n_drops = 0;
  int unsigned n_sessions = 0;
  int unsigned n_resets = 0;
  int unsigned n_reset_busy = 0;
  int unsigned n_reset_loading = 0;
  int unsigned n_reset_queued = 0;

  function automatic int unsigned words_of(int unsigned d);
    return (d + 1 + 7) / 8;
  endfunction

  function automatic bit diff_ge(int unsigned later, int unsigned earlier, int unsigned n);
    logic [RoundW-1:0] delta;
    delta = RoundW'(later - earlier);
    return !delta[RoundW-1] && delta >= RoundW'(n);
  endfunction

  // Expected erased bitmap, walking the space slots of every stabilizer
  function automatic logic [FrameBits-1:0] exp_erased(bit basis, int unsigned round,
                                                      int unsigned d);
    logic [FrameBits-1:0] bits = '0;
    foreach (ers_list[e]) begin
      int r, c;
      if (ers_list[e].round != round) continue;
      r = basis ? ers_list[e].col : ers_list[e].row;
      c = basis ? ers_list[e].row : ers_list[e].col;
      for (int y = 0; y <= int'(d); y++) begin
        for (int x = 0; x <= (int'(d) - 3) / 2; x++) begin
          int rho = (y + int'(basis)) % 2;
          int j = 2 * x + 2 - rho;
          bit hit = 1'b0;
          if (y - 1 >= 0 && ((r == y - 1 && c == j - 1) || (r == y - 1 && c == j))) hit = 1'b1;
          if (y + 1 <= int'(d) && ((r == y && c == j - 1) || (r == y && c == j))) hit = 1'b1;
          if (hit) bits[8*y+x] = 1'b1;
        end
      end
    end
    return bits;
  endfunction

  function automatic bit exp_hit(int unsigned round, bit basis, int unsigned row, int unsigned col);
    int unsigned pr = basis ? col : row;
    int unsigned pc = basis ? row : col;
    foreach (ers_list[e]) begin
      if (ers_list[e].round == round && ers_list[e].row == pr && ers_list[e].col == pc) return 1;
    end
    return 0;
  endfunction

  // Window schedule of one session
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

  function automatic bit covers_ers_lost(exp_t e);
    for (int unsigned l = 0; l < e.num_layers; l++) begin
      if (ers_lost_round.exists(e.first_round + l)) return 1'b1;
    end
    return 1'b0;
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

  // Dispatch checks
  bit prev_lost[2] = '{1'b0, 1'b0};
  bit sess_lost[2] = '{1'b0, 1'b0};
  exp_t cur_exp;
  win_desc_t cur_desc;

  function automatic void check_dispatch(win_desc_t desc, bit started);
    exp_t e;
    bit ers_bad;
    bit is_lost;
    int unsigned newer;
    bit exp_open_bottom;
    if (exp_q[desc.basis].size() == 0) begin
      fail($sformatf("basis %0d window %0d dispatched, none expected", desc.basis, desc.index));
      return;
    end
    e = exp_q[desc.basis].pop_front();
    if (started) begin
      cur_exp  = e;
      cur_desc = desc;
    end
    if (desc.index != WinIdxW'(e.index) || desc.first_layer != RoundW'(e.first_layer) ||
        desc.num_layers != WinLenW'(e.num_layers) ||
        desc.commit_layers != WinLenW'(e.commit) || desc.open_top != e.open_top ||
        desc.final_win != e.final_win || desc.session_final != e.session_final ||
        desc.cfg != e.cfg) begin
      fail($sformatf(
           "basis %0d: got %s, expected %s",
           desc.basis,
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
               e.index,
               e.first_layer,
               e.num_layers,
               e.commit,
               e.open_top,
               e.final_win,
               e.session_final
           )
           ));
    end
    if (e.num_layers != 0 && (desc.first_round != RoundW'(e.first_round) ||
                              desc.first_slot != SlotW'(e.first_round % Ring))) begin
      fail($sformatf(
           "basis %0d window %0d: first round %0d slot %0d, expected %0d %0d",
           desc.basis,
           desc.index,
           desc.first_round,
           desc.first_slot,
           e.first_round,
           e.first_round % Ring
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

    // Lost reason
    ers_bad = covers_ers_lost(e);
    newer   = 0;
    foreach (exp_q[desc.basis][i]) begin
      if (rounds_done > exp_q[desc.basis][i].ready_round) newer++;
    end
    if (e.malformed) begin
      if (desc.lost != LostMalformed)
        fail($sformatf(
             "basis %0d window %0d: expected malformed, got %0d", desc.basis, desc.index, desc.lost
             ));
    end else if (ers_bad) begin
      if (desc.lost != LostErasure)
        fail($sformatf(
             "basis %0d window %0d: expected erasure lost, got %0d",
             desc.basis,
             desc.index,
             desc.lost
             ));
    end else begin
      unique case (desc.lost)
        LostNone: begin
          if (e.num_layers != 0 && begun_any && diff_ge(max_begun, e.first_round, Ring))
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
          if (newer < 4)
            fail($sformatf(
                 "basis %0d window %0d: queue loss with %0d newer windows",
                 desc.basis,
                 desc.index,
                 newer
                 ));
        end
        default:
        fail($sformatf(
             "basis %0d window %0d: unexpected reason %0d", desc.basis, desc.index, desc.lost));
      endcase
    end
    // A started window never had four good windows waiting behind it. Only
    // windows whose round was taken three cycles ago surely exist already.
    if (started) begin
      int unsigned behind = 0;
      foreach (exp_q[desc.basis][i]) begin
        exp_t n = exp_q[desc.basis][i];
        if (taken_at.exists(
                n.ready_round
            ) && taken_at[n.ready_round] + 3 <= cycle && !n.malformed && !covers_ers_lost(
                n
            )) begin
          behind++;
        end
      end
      if (behind >= 4) begin
        fail($sformatf(
             "basis %0d window %0d started with %0d good windows behind it",
             desc.basis,
             desc.index,
             behind
             ));
      end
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
    prev_lost[desc.basis] = is_lost;
    if (is_lost) sess_lost[desc.basis] = 1'b1;
    if (started) n_started++;
    if (e.num_layers == 0) n_empty++;
    n_lost_reason[desc.lost]++;
  endfunction

  // Retire queue shared by the engine and the lost path
  typedef struct {
    int unsigned due;
    bit          basis;
    int unsigned index;
    bit          engine;
    bit          lost;
    bit          with_carry;
  } retire_item_t;
  retire_item_t retire_q[$];
  logic [FrameBits-1:0] carry_model[2] = '{default: '0};

  // Engine model
  bit eng_busy = 1'b0;
  bit eng_loading = 1'b0;
  int unsigned eng_t = 0;
  int unsigned eng_wait = 0;
  bit lost_busy = 1'b0;
  int unsigned lost_wait = 0;
  plan_t cur_plan;
  bit q_issued = 1'b0;
  bit q_pending = 1'b0;
  bit q_expect_issued = 1'b0;
  bit q_expect = 1'b0;

  assign engine_idle = !eng_busy && !lost_busy && store_idle;

  always @(posedge clk) begin
    if (rst_n) begin
      if (start) begin
        if (eng_busy) fail("start while the engine holds a window");
        check_dispatch(start_desc, 1'b1);
        eng_busy    <= 1'b1;
        eng_loading <= 1'b1;
        eng_t       <= 0;
      end
      if (layer_valid && layer_ready) begin
        logic [FrameBits-1:0] want;
        logic [FrameBits-1:0] want_erased;
        int unsigned round;
        round = cur_exp.first_round + eng_t;
        if (!eng_loading) fail("layer outside a load");
        want = mem[cur_desc.basis].exists(round) ? mem[cur_desc.basis][round] : 'x;
        if (eng_t == 0 && !cur_desc.open_bottom && cur_desc.index != 0) begin
          want ^= carry_model[cur_desc.basis];
          if (carry_model[cur_desc.basis] != '0) n_carry_applied++;
        end
        if (eng_t == 0) carry_model[cur_desc.basis] = '0;
        want_erased = Cfg.erasure ? exp_erased(cur_desc.basis, round, cur_desc.cfg.distance) : '0;
        if (want_erased != '0) n_erased_layers++;
        if (layer.t != LayerW'(eng_t) || layer.last != (eng_t == cur_exp.num_layers - 1)) begin
          fail($sformatf("layer %0d: got t %0d last %0d", eng_t, layer.t, layer.last));
        end
        if (layer.events !== want) begin
          fail($sformatf(
               "basis %0d window %0d layer %0d (round %0d): events %h, expected %h",
               cur_desc.basis,
               cur_desc.index,
               eng_t,
               round,
               layer.events,
               want
               ));
        end
        if (layer.erased !== want_erased) begin
          fail($sformatf(
               "basis %0d window %0d layer %0d: erased %h, expected %h",
               cur_desc.basis,
               cur_desc.index,
               eng_t,
               layer.erased,
               want_erased
               ));
        end
        eng_t <= eng_t + 1;
        if (layer.last) begin
          eng_loading <= 1'b0;
          eng_wait    <= 1 + $urandom_range(cur_plan.decode_max);
        end
      end
      layer_ready <= ($urandom_range(99) < cur_plan.layer_pct);

      // Erasure queries while the window decodes, answered one cycle later
      ers_q_valid <= 1'b0;
      if (q_pending) begin
        if (ers_a.hit != q_expect)
          fail($sformatf("erasure query: hit %0d, expected %0d", ers_a.hit, q_expect));
        if (q_expect) n_query_hits++;
      end
      q_pending <= q_issued;
      q_expect  <= q_expect_issued;
      q_issued  <= 1'b0;
      if (eng_busy && !eng_loading && eng_wait > 0) begin
        if ($urandom_range(3) == 0) begin
          ers_query_t  q;
          int unsigned round;
          round   = cur_exp.first_round + $urandom_range(cur_exp.num_layers - 1);
          q.round = RoundW'(round);
          q.basis = cur_desc.basis;
          q.row   = YW'($urandom_range(cur_desc.cfg.distance - 1));
          q.col   = YW'($urandom_range(cur_desc.cfg.distance - 1));
          foreach (ers_list[e]) begin
            if (ers_list[e].round == round && $urandom_range(1)) begin
              q.row = YW'(cur_desc.basis ? ers_list[e].col : ers_list[e].row);
              q.col = YW'(cur_desc.basis ? ers_list[e].row : ers_list[e].col);
            end
          end
          ers_q_valid     <= 1'b1;
          ers_q           <= q;
          q_issued        <= 1'b1;
          q_expect_issued <= Cfg.erasure && exp_hit(round, q.basis, q.row, q.col);
        end
        eng_wait <= eng_wait - 1;

        // The engine goes idle before its record has left, so the retire
        // comes some cycles after the engine is free again.
        if (eng_wait == 1) begin
          retire_item_t item;
          eng_busy <= 1'b0;
          item.due        = cycle + 1 + $urandom_range(20);
          item.basis      = cur_desc.basis;
          item.index      = cur_desc.index;
          item.engine     = 1'b1;
          item.lost       = $urandom_range(99) < cur_plan.engine_lost_pct;
          // A record with a zero carry may come without a carry write
          item.with_carry = !item.lost && !cur_desc.final_win && $urandom_range(3) != 0;
          retire_q.push_back(item);
        end
      end

      // The keep round never passes the window in the engine
      if (eng_busy && !diff_ge(cur_exp.first_round, keep_round, 0)) begin
        fail($sformatf(
             "keep round %0d passes engine window first round %0d", keep_round, cur_exp.first_round
             ));
      end

      // Lost path
      if (lost_valid && lost_ready) begin
        retire_item_t item;
        check_dispatch(lost_desc, 1'b0);
        lost_busy <= 1'b1;
        lost_wait <= 1 + $urandom_range(2);
        item.due        = cycle + 2 + $urandom_range(20);
        item.basis      = lost_desc.basis;
        item.index      = lost_desc.index;
        item.engine     = 1'b0;
        item.lost       = lost_desc.lost != LostNone;
        item.with_carry = 1'b0;
        retire_q.push_back(item);
      end
      lost_ready <= $urandom_range(3) != 0;
      if (lost_wait != 0) begin
        lost_wait <= lost_wait - 1;
        if (lost_wait == 1) lost_busy <= 1'b0;
      end

      // Retire one record a cycle
      retire_valid <= 1'b0;
      carry_valid  <= 1'b0;
      if (retire_q.size() != 0 && retire_q[0].due <= cycle) begin
        retire_item_t item;
        item = retire_q.pop_front();
        retire_valid  <= 1'b1;
        retire        <= '0;
        retire.basis  <= item.basis;
        retire.index  <= WinIdxW'(item.index);
        retire.engine <= item.engine;
        retire.lost   <= item.lost;
        if (item.with_carry) begin
          logic [FrameBits-1:0] value;
          for (int w = 0; w < FrameBits; w += 32) value[w+:32] = $urandom();
          carry_valid <= 1'b1;
          carry_basis <= item.basis;
          carry       <= value;
          carry_model[item.basis] = value;
        end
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
      lost_busy    <= 1'b0;
      lost_wait    <= 0;
      layer_ready  <= 1'b0;
      lost_ready   <= 1'b0;
      retire_valid <= 1'b0;
      carry_valid  <= 1'b0;
      ers_q_valid  <= 1'b0;
      q_issued     <= 1'b0;
      q_pending    <= 1'b0;
      retire_q.delete();
      exp_q[0].delete();
      exp_q[1].delete();
      carry_model = '{default: '0};
      prev_lost   = '{1'b0, 1'b0};
      sess_lost   = '{1'b0, 1'b0};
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

  // Begin stalls only behind a window being loaded
  always @(posedge clk) begin
    if (rst_n && begin_valid && !begin_ready) begin
      n_begin_stall++;
      if (!(start && diff_ge(
              begin_req.round, start_desc.first_round, Ring
          )) && !(eng_loading && diff_ge(
              begin_req.round, cur_exp.first_round, Ring
          ))) begin
        fail($sformatf("begin of round %0d held without a conflicting load", begin_req.round));
      end
    end
  end

  // Ingress model
  task automatic write_words(plan_t p, bit basis, int unsigned r, int unsigned slot, bit tainted);
    logic [FrameBits-1:0] frame;
    frame = '0;
    for (int k = 0; k < int'(words_of(p.d)); k++) begin
      logic [63:0] data;
      data = tainted ? 64'd0 : {$urandom(), $urandom()};
      word_valid <= 1'b1;
      word.basis <= basis;
      word.index <= 2'(k);
      word.slot  <= SlotW'(slot);
      word.data  <= data;
      do @(posedge clk); while (!word_ready);
      if (k < 2) frame[64*k+:64] = data;
      else frame[FrameBits-1:128] = data[FrameBits-129:0];
    end
    mem[basis][r] = frame;
  endtask

  task automatic send_round(plan_t p, int unsigned layer, bit session_start, bit last_round,
                            bit readout, bit tainted, bit sess_tainted, bit raw_obs,
                            sess_cfg_t cfg);
    int unsigned r = round_ctr;
    int unsigned slot = r % Ring;

    // Ring guard check before any word of the round is written
    begin_valid <= 1'b1;
    begin_req.round <= RoundW'(r);
    begin_req.slot <= SlotW'(slot);
    do @(posedge clk); while (!begin_ready);
    begin_valid <= 1'b0;
    max_begun = r;
    begun_any = 1'b1;

    // Event words of both bases, only the session basis for the readout
    for (int b = 0; b < 2; b++) begin
      if (!readout || b == int'(p.sb)) write_words(p, 1'(b), r, slot, tainted);
    end
    word_valid <= 1'b0;

    // Erasures of this round
    if (!readout) begin
      int unsigned n = $urandom_range(p.ers_max);
      for (int unsigned i = 0; i < n; i++) begin
        ers_t e;
        e.round = r;
        e.row   = $urandom_range(p.d - 1);
        e.col   = $urandom_range(p.d - 1);
        ers_valid <= 1'b1;
        ers_entry.round <= RoundW'(r);
        ers_entry.row <= YW'(e.row);
        ers_entry.col <= YW'(e.col);
        @(posedge clk);
        if (ers_full) begin
          ers_lost_round[r] = 1'b1;
          n_drops++;
          if (!drops_allowed) fail($sformatf("erasure of round %0d dropped", r));
        end else begin
          ers_list.push_back(e);
        end
      end
      ers_valid <= 1'b0;
    end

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
    round_evt.erasure_lost <= ers_lost_round.exists(r);
    round_evt.raw_observable <= readout && raw_obs;
    round_evt.arrival <= now;
    round_evt.cfg <= cfg;
    do @(posedge clk); while (!round_ready);
    taken_at[r] = cycle;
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
    drops_allowed    = p.drops_allowed;
    plan_windows(p, n_sessions, round_ctr, raw_obs, cfg);
    n_sessions++;
    for (int l = 0; l < int'(p.r); l++) begin
      bit tainted = l == p.taint_layer;
      if (l == p.cut_after) return;
      if (tainted || (p.order_taint_layer >= 0 && l >= p.order_taint_layer)) sess_tainted = 1'b1;
      send_round(p, l, l == 0, l == int'(p.r) - 1, 1'b0, tainted, sess_tainted, raw_obs, cfg);
    end
    send_round(p, p.r, 1'b0, 1'b0, 1'b1, 1'b0, sess_tainted, raw_obs, cfg);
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
    p.ers_max = 1;
    p.taint_layer = -1;
    p.order_taint_layer = -1;
    p.engine_lost_pct = 0;
    p.drops_allowed = 1'b0;
    p.cut_after = -1;
    return p;
  endfunction

  // Reset in the middle of a session. The ingress restarts its round count,
  // and the erasure list and every window in flight are gone.
  task automatic reset_all();
    @(posedge clk);
    if (engine_busy) n_reset_busy++;
    if (!store_idle) n_reset_loading++;
    if (u_window_ctrl.count_q[0] != '0 || u_window_ctrl.count_q[1] != '0) n_reset_queued++;
    rst_n <= 1'b0;
    repeat (3) @(posedge clk);
    round_ctr   = 0;
    rounds_done = 0;
    max_begun   = 0;
    begun_any   = 1'b0;
    ers_list.delete();
    ers_lost_round.delete();
    arrival_of.delete();
    taken_at.delete();
    mem[0].delete();
    mem[1].delete();
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);
    if (start || lost_valid || engine_busy || cand_valid != '0 || !store_idle || layer_valid ||
        keep_round != '0) begin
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
    begin_valid  = 1'b0;
    begin_req    = '0;
    round_valid  = 1'b0;
    round_evt    = '0;
    word_valid   = 1'b0;
    word         = '0;
    ers_valid    = 1'b0;
    ers_entry    = '0;
    layer_ready  = 1'b0;
    lost_ready   = 1'b0;
    retire_valid = 1'b0;
    retire       = '0;
    carry_valid  = 1'b0;
    carry_basis  = 1'b0;
    carry        = '0;
    ers_q_valid  = 1'b0;
    ers_q        = '0;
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
    drain();

    // Engine losses
    p = mk(9, 0, 4, 4, 60);
    p.engine_lost_pct = 30;
    run_session(p);
    p = mk(5, 1, 2, 3, 60);
    p.engine_lost_pct = 40;
    run_session(p);
    drain();

    // Erasure list overflow
    p = mk(9, 0, 4, 4, 40);
    p.ers_max = 12;
    p.drops_allowed = 1'b1;
    run_session(p);
    drain();

    // Slow engine: queue overflow and ring guard
    p = mk(5, 0, 1, 3, 90);
    p.decode_max = 3000;
    run_session(p);
    p = mk(5, 1, 2, 2, 60);
    p.decode_max = 1500;
    run_session(p);
    drain();

    // Slow load of a long window: the round waits for the load
    p = mk(17, 0, 1, 33, 70);
    p.layer_pct = 2;
    p.gap = 10;
    p.decode_max = 10;
    run_session(p);
    drain();

    // Reset with windows waiting, loading and decoding
    p = mk(9, 0, 2, 4, 60);
    p.decode_max = 800;
    p.ers_max = 2;
    p.cut_after = 40;
    run_session(p);
    reset_all();
    p = mk(7, 1, 3, 3, 15);
    p.cut_after = 7;
    p.layer_pct = 1;
    run_session(p);
    reset_all();
    run_session(mk(9, 1, 4, 4, 30));
    run_session(mk(3, 0, 2, 2, 1));
    drain();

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
    $display("resets %0d, with the engine busy %0d, a load running %0d, windows queued %0d",
             n_resets, n_reset_busy, n_reset_loading, n_reset_queued);
    $display("lost: malformed %0d, erasure %0d, ring guard %0d, queue %0d", n_lost_reason[1],
             n_lost_reason[4], n_lost_reason[5], n_lost_reason[6]);
    $display("carry applied %0d, open bottom after loss %0d, begin stalls %0d", n_carry_applied,
             n_open_after_lost, n_begin_stall);
    $display("erased layers %0d, query hits %0d, erasure drops %0d", n_erased_layers, n_query_hits,
             n_drops);
    if (n_lost_reason[1] == 0 || n_lost_reason[5] == 0 ||
        n_lost_reason[6] == 0 || n_empty == 0 || n_carry_applied == 0 ||
        n_open_after_lost == 0 || n_begin_stall == 0 || n_reset_busy == 0 || n_reset_loading == 0 ||
        n_reset_queued == 0 ||
        (Cfg.erasure && (n_lost_reason[4] == 0 || n_erased_layers == 0 || n_query_hits == 0))) begin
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
