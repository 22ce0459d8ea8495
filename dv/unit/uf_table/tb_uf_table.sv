// Cluster table unit test against a behavioural union-find, in the build's
// configuration (dv/unit/uf_table_wide runs it with 9-bit labels)
module tb_uf_table;
  import bsq_pkg::*;

  localparam cfg_t Cfg = CfgDefault;
  localparam int unsigned Capacity = int'(Cfg.cluster_cap);
  localparam int unsigned Watchdog = 2000;
  localparam int unsigned MergeLatency = 4;
  // Labels this far apart share a parent and an attribute word
  localparam int unsigned WordStride = 1 << (int'(Cfg.label_w) - 2);

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = !clk;

  // Ports
  logic                             clear;
  logic                             alloc_valid;
  logic                             alloc_ready;
  uf_alloc_req_t                    alloc_req;
  logic                             alloc_rsp_valid;
  uf_alloc_rsp_t                    alloc_rsp;
  logic          [             1:0] find_valid;
  logic          [             1:0] find_ready;
  uf_find_req_t  [             1:0] find_req;
  logic          [             1:0] find_rsp_valid;
  uf_find_rsp_t  [             1:0] find_rsp;
  logic                             merge_valid;
  logic                             merge_ready;
  uf_merge_req_t                    merge_req;
  logic                             merge_rsp_valid;
  uf_merge_rsp_t                    merge_rsp;
  logic                             update_valid;
  logic                             update_ready;
  uf_update_t                       update_req;
  logic                             peel_valid;
  logic                             peel_ready;
  uf_find_req_t                     peel_req;
  logic                             peel_rsp_valid;
  uf_find_rsp_t                     peel_rsp;
  logic          [ClusterSizeW-1:0] active_count;

  bsq_uf_table #(
      .Cfg(Cfg)
  ) u_dut (
      .clk_i                (clk),
      .rst_ni               (rst_n),
      .clear_i              (clear),
      .alloc_valid_i        (alloc_valid),
      .alloc_ready_o        (alloc_ready),
      .alloc_i              (alloc_req),
      .alloc_rsp_valid_o    (alloc_rsp_valid),
      .alloc_rsp_o          (alloc_rsp),
      .find_valid_i         (find_valid),
      .find_ready_o         (find_ready),
      .find_i               (find_req),
      .find_rsp_valid_o     (find_rsp_valid),
      .find_rsp_o           (find_rsp),
      .merge_valid_i        (merge_valid),
      .merge_ready_o        (merge_ready),
      .merge_i              (merge_req),
      .merge_rsp_valid_o    (merge_rsp_valid),
      .merge_rsp_o          (merge_rsp),
      .update_valid_i       (update_valid),
      .update_ready_o       (update_ready),
      .update_i             (update_req),
      .peel_find_valid_i    (peel_valid),
      .peel_find_ready_o    (peel_ready),
      .peel_find_i          (peel_req),
      .peel_find_rsp_valid_o(peel_rsp_valid),
      .peel_find_rsp_o      (peel_rsp),
      .active_count_o       (active_count)
  );

  // Behavioural union-find
  int unsigned model_parent[Capacity];
  uf_attr_t    model_attr  [Capacity];
  int unsigned model_count;

  function automatic int unsigned model_root(int unsigned label);
    int unsigned node = label;
    while (model_parent[node] != node) node = model_parent[node];
    return node;
  endfunction

  function automatic int unsigned model_active();
    int unsigned count = 0;
    for (int unsigned label = 0; label < model_count; label++) begin
      if (model_parent[label] == label && model_attr[label].parity && !model_attr[label].boundary)
        count++;
    end
    return count;
  endfunction

  // Expected responses, in acceptance order
  uf_alloc_rsp_t exp_alloc[$];
  uf_find_rsp_t  exp_find0[$];
  uf_find_rsp_t  exp_find1[$];
  uf_merge_rsp_t exp_merge[$];
  uf_find_rsp_t  exp_peel [$];

  function automatic uf_find_rsp_t model_find(uf_find_req_t req);
    uf_find_rsp_t rsp;
    int unsigned  root = model_root(int'(req.label));
    rsp.label = req.label;
    rsp.root  = label_t'(root);
    rsp.attr  = model_attr[root];
    rsp.tag   = req.tag;
    return rsp;
  endfunction

  function automatic void model_alloc(uf_alloc_req_t req);
    uf_alloc_rsp_t rsp;
    rsp.label = label_t'(model_count);
    rsp.full  = model_count >= Capacity;
    if (!rsp.full) begin
      model_parent[model_count] = model_count;
      model_attr[model_count]   = req.attr;
      model_count++;
    end
    exp_alloc.push_back(rsp);
  endfunction

  function automatic void model_merge(uf_merge_req_t req);
    uf_merge_rsp_t rsp;
    int unsigned   ra = model_root(int'(req.label_a));
    int unsigned   rb = model_root(int'(req.label_b));
    if (ra == rb) begin
      rsp = '{root: label_t'(ra), absorbed: label_t'(ra), joined: 1'b0, attr: model_attr[ra]};
    end else begin
      int unsigned win;
      int unsigned lose;
      uf_attr_t    sum;
      if (model_attr[ra].size > model_attr[rb].size ||
          (model_attr[ra].size == model_attr[rb].size && ra < rb)) begin
        win  = ra;
        lose = rb;
      end else begin
        win  = rb;
        lose = ra;
      end
      sum = model_attr[win];
      sum.size = model_attr[ra].size + model_attr[rb].size;
      sum.parity = model_attr[ra].parity ^ model_attr[rb].parity;
      sum.boundary = model_attr[ra].boundary | model_attr[rb].boundary;
      sum.commit = model_attr[ra].commit | model_attr[rb].commit;
      model_parent[lose] = win;
      model_attr[win] = sum;
      rsp = '{root: label_t'(win), absorbed: label_t'(lose), joined: 1'b1, attr: sum};
    end
    exp_merge.push_back(rsp);
  endfunction

  function automatic void model_update(uf_update_t req);
    int unsigned root = model_root(int'(req.label));
    model_attr[root].size += ClusterSizeW'(req.add_size);
    model_attr[root].parity ^= req.flip_parity;
    model_attr[root].boundary |= req.set_boundary;
    model_attr[root].commit |= req.set_commit;
  endfunction

  // Requests. The table takes one kind a cycle, or an update beside a lane-0
  // find, so the testbench offers exactly that.
  typedef enum int {
    ReqAlloc,
    ReqMerge,
    ReqFind,
    ReqFindPair,
    ReqFindUpdate,
    ReqUpdate,
    ReqPeel
  } req_kind_e;

  typedef struct {
    req_kind_e   kind;
    int unsigned a;
    int unsigned b;
    uf_attr_t    attr;
    logic [4:0]  change;
  } req_s;

  typedef enum int {
    ModeIdle,
    ModeRandom,
    ModeHot,
    ModeGrow,
    ModeShared
  } mode_e;

  mode_e       mode;
  int unsigned hot_base;
  int unsigned hot_span;
  int unsigned busy_pct;
  int unsigned errors;
  int unsigned cycle;
  int unsigned last_progress;
  logic        peel_enable;
  req_s        script            [$];
  int unsigned script_accepts;
  int unsigned script_first;
  int unsigned script_last;
  int unsigned script_waits;
  int unsigned merge_rsp_count;
  int unsigned merge_rsp_late;
  int unsigned merge_accept_cycle[$];
  int unsigned find_accept_cycle [$];
  int unsigned last_find_latency;
  bit          driving_script;
  bit          rate_check;

  function automatic label_t pick_label();
    if (model_count == 0) return '0;
    if (mode == ModeShared && model_count > WordStride) begin
      automatic int unsigned label;
      do begin
        label = ($urandom % 4) + WordStride * ($urandom % (1 + (model_count - 1) / WordStride));
      end while (label >= model_count);
      return label_t'(label);
    end
    if (mode == ModeHot) begin
      return label_t'(hot_base + ($urandom % (hot_span < model_count - hot_base ?
                                              hot_span : model_count - hot_base)));
    end
    return label_t'($urandom % model_count);
  endfunction

  function automatic uf_attr_t random_attr();
    uf_attr_t attr;
    attr.size     = ClusterSizeW'(1 + ($urandom % 3));
    attr.parity   = 1'($urandom);
    attr.boundary = ($urandom % 8) == 0;
    attr.commit   = 1'($urandom);
    return attr;
  endfunction

  // Size added (0 to 3, a pair claim adds 2), parity, boundary, commit
  function automatic logic [4:0] random_change();
    return {2'($urandom), ($urandom % 4) == 0, ($urandom % 16) == 0, ($urandom % 4) == 0};
  endfunction

  function automatic req_s random_req();
    req_s        req;
    int unsigned roll = $urandom % 100;
    req.a = int'(pick_label());
    req.b = int'(pick_label());
    req.attr = random_attr();
    req.change = random_change();
    if (mode == ModeGrow) begin
      // Grow phase: a find every cycle and an absorb on a root beside most
      req.kind = roll < 60 ? ReqFindUpdate : ReqFind;
      req.b = model_root(req.b);
      req.change[2] = 1'b0;
      req.change[1] = 1'b0;
    end else if (model_count == 0 || roll < busy_pct / 10) begin
      req.kind = ReqAlloc;
    end else if (roll < 35) begin
      req.kind = ReqMerge;
    end else if (roll < 55) begin
      req.kind = ReqFind;
    end else if (roll < 65) begin
      req.kind = ReqFindPair;
    end else if (roll < 75) begin
      req.kind = ReqFindUpdate;
    end else if (roll < 90) begin
      req.kind = ReqUpdate;
    end else begin
      req.kind = peel_enable ? ReqPeel : ReqFind;
    end
    if (req.kind == ReqAlloc && model_count + 4 >= Capacity) req.kind = ReqFind;
    return req;
  endfunction

  int unsigned checked[5];

  function automatic void check(bit ok, string what);
    if (!ok) begin
      errors++;
      $display("ERROR cycle %0d: %s", cycle, what);
    end
  endfunction

  function automatic uf_update_t make_update(int unsigned label, logic [4:0] change);
    return
    '{
        label: label_t'(label),
        add_size: change[4:3],
        flip_parity: change[2],
        set_boundary: change[1],
        set_commit: change[0]
    }
    ;
  endfunction

  logic request_waiting;
  logic ready;

  assign ready = alloc_ready;
  assign request_waiting = (alloc_valid || merge_valid || update_valid || |find_valid ||
                            peel_valid) && !ready;

  // One clocked process samples handshakes before the edge, runs the model in
  // acceptance order and drives the next requests after the edge.
  always @(posedge clk) begin
    cycle++;
    if (rst_n) begin
      // Responses
      if (alloc_rsp_valid) begin
        check(exp_alloc.size() > 0, "unexpected alloc response");
        if (exp_alloc.size() > 0) begin
          automatic uf_alloc_rsp_t exp = exp_alloc.pop_front();
          check(alloc_rsp === exp, $sformatf("alloc rsp %p exp %p", alloc_rsp, exp));
          checked[0]++;
        end
        last_progress = cycle;
      end
      if (find_rsp_valid[0]) begin
        check(exp_find0.size() > 0, "unexpected find0 response");
        if (exp_find0.size() > 0) begin
          automatic uf_find_rsp_t exp = exp_find0.pop_front();
          check(find_rsp[0] === exp, $sformatf("find0 rsp %p exp %p", find_rsp[0], exp));
          checked[1]++;
        end
        if (find_accept_cycle.size() > 0) last_find_latency = cycle - find_accept_cycle.pop_front();
        last_progress = cycle;
      end
      if (find_rsp_valid[1]) begin
        check(exp_find1.size() > 0, "unexpected find1 response");
        if (exp_find1.size() > 0) begin
          automatic uf_find_rsp_t exp = exp_find1.pop_front();
          check(find_rsp[1] === exp, $sformatf("find1 rsp %p exp %p", find_rsp[1], exp));
          checked[2]++;
        end
        last_progress = cycle;
      end
      if (merge_rsp_valid) begin
        check(exp_merge.size() > 0, "unexpected merge response");
        if (exp_merge.size() > 0) begin
          automatic uf_merge_rsp_t exp = exp_merge.pop_front();
          check(merge_rsp === exp, $sformatf("merge rsp %p exp %p", merge_rsp, exp));
          checked[3]++;
        end
        if (merge_accept_cycle.size() > 0 &&
            cycle - merge_accept_cycle.pop_front() != MergeLatency) begin
          merge_rsp_late++;
        end
        merge_rsp_count++;
        last_progress = cycle;
      end
      if (peel_rsp_valid) begin
        check(exp_peel.size() > 0, "unexpected peel response");
        if (exp_peel.size() > 0) begin
          automatic uf_find_rsp_t exp = exp_peel.pop_front();
          check(peel_rsp === exp, $sformatf("peel rsp %p exp %p", peel_rsp, exp));
          checked[4]++;
        end
        last_progress = cycle;
      end

      // Accepted requests, in the table's order: an update goes before the
      // find it came with
      check(
          alloc_ready == merge_ready && merge_ready == update_ready &&
            update_ready == peel_ready && find_ready == {2{peel_ready}},
          "readies differ between ports");
      if (ready && (alloc_valid || merge_valid || update_valid || |find_valid || peel_valid)) begin
        last_progress = cycle;
        if (driving_script) begin
          if (script_accepts == 0) script_first = cycle;
          script_last = cycle;
          script_accepts++;
        end
      end
      if (driving_script && request_waiting) script_waits++;
      if (alloc_valid && alloc_ready) model_alloc(alloc_req);
      if (merge_valid && merge_ready) begin
        model_merge(merge_req);
        merge_accept_cycle.push_back(cycle);
      end
      if (update_valid && update_ready) model_update(update_req);
      if (find_valid[0] && find_ready[0]) begin
        exp_find0.push_back(model_find(find_req[0]));
        find_accept_cycle.push_back(cycle);
      end
      if (find_valid[1] && find_ready[1]) exp_find1.push_back(model_find(find_req[1]));
      if (peel_valid && peel_ready) exp_peel.push_back(model_find(peel_req));
      check(cycle - last_progress < Watchdog, "no progress (watchdog)");
      if (cycle - last_progress >= Watchdog) $fatal(1, "TEST FAILED: watchdog");

      // Next request; a request that is waiting keeps its payload
      if (!request_waiting) begin
        automatic req_s req;
        automatic bit   send = 1'b0;
        alloc_valid  <= 1'b0;
        merge_valid  <= 1'b0;
        update_valid <= 1'b0;
        find_valid   <= '0;
        peel_valid   <= 1'b0;
        if (script.size() > 0) begin
          req  = script.pop_front();
          send = 1'b1;
        end else if (mode != ModeIdle && ($urandom % 100) < busy_pct) begin
          req  = random_req();
          send = 1'b1;
        end
        if (send) begin
          unique case (req.kind)
            ReqAlloc: begin
              alloc_valid    <= 1'b1;
              alloc_req.attr <= req.attr;
            end
            ReqMerge: begin
              merge_valid <= 1'b1;
              merge_req   <= '{label_a: label_t'(req.a), label_b: label_t'(req.b)};
            end
            ReqFind, ReqFindPair, ReqFindUpdate: begin
              find_valid  <= {req.kind == ReqFindPair, 1'b1};
              find_req[0] <= '{label: label_t'(req.a), tag: 4'($urandom)};
              find_req[1] <= '{label: label_t'(req.b), tag: 4'($urandom)};
              if (req.kind == ReqFindUpdate) begin
                update_valid <= 1'b1;
                update_req   <= make_update(req.b, req.change);
              end
            end
            ReqUpdate: begin
              update_valid <= 1'b1;
              update_req   <= make_update(req.a, req.change);
            end
            ReqPeel: begin
              peel_valid <= 1'b1;
              peel_req   <= '{label: label_t'(req.a), tag: 4'($urandom)};
            end
            default: ;
          endcase
        end
      end
    end
  end

  // Pipeline cases reached, read from the design
  int unsigned rounds;
  int unsigned parent_forwards;
  int unsigned parent_collisions;
  int unsigned attr_forwards;
  int unsigned attr_collisions;
  int unsigned late_forwards;
  int unsigned fresh_reads;
  int unsigned moved_roots;
  int unsigned held_writes;
  int unsigned compressions;

  // Go-rounds in the random windows, by the kind of operation in stage 3
  // Position of OpMerge in the table's operation kinds
  localparam int KindMerge = 3;

  bit          random_phase;
  int unsigned random_ops;
  int unsigned random_finds;
  int unsigned random_merges;
  int unsigned random_rounds;
  int unsigned random_find_rounds;
  int unsigned random_merge_rounds;
  int unsigned random_cycles;

  always @(posedge clk) begin
    if (rst_n && random_phase) begin
      random_cycles++;
      if (ready && (alloc_valid || merge_valid || update_valid || |find_valid || peel_valid)) begin
        random_ops++;
        if (merge_valid) random_merges++;
        else if (!alloc_valid) random_finds++;
      end
      if (u_dut.go_round) begin
        random_rounds++;
        if (int'(u_dut.s3_op_q.kind) == KindMerge) random_merge_rounds++;
        else random_find_rounds++;
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      if (u_dut.go_round) rounds++;
      for (int lane = 0; lane < 2; lane++) begin
        if (u_dut.s1_valid_q && int'(u_dut.s1_op_q.kind) != 0 &&
            u_dut.s1_op_q.lane[lane].valid) begin
          if (u_dut.s1_taken[lane]) parent_forwards++;
          if (u_dut.s1_dirty[lane]) parent_collisions++;
        end
        if (u_dut.s2_valid_q && !u_dut.s2_ghost_q && int'(u_dut.s2_op_q.kind) != 0 &&
            u_dut.s2_op_q.lane[lane].valid) begin
          if (u_dut.s2_taken[lane]) attr_forwards++;
          if (u_dut.s2_dirty[lane] && !u_dut.s2_dirty_q[lane]) attr_collisions++;
        end
        if (u_dut.s3_live && int'(u_dut.s3_op_q.kind) != 0 && u_dut.s3_op_q.lane[lane].valid &&
            u_dut.attr_wr_live_q && u_dut.attr_wr_label_q == u_dut.s3_parent_q[lane])
          late_forwards++;
      end
      if (u_dut.s1_valid_q && |u_dut.s1_fresh) fresh_reads++;
      for (int lane = 0; lane < 2; lane++) begin
        if (u_dut.s2_valid_q && !u_dut.s2_ghost_q && u_dut.s2_op_q.lane[lane].valid &&
            (u_dut.s2_moved[lane] || u_dut.s2_parent[lane] != u_dut.s3_parent_next[lane]))
          moved_roots++;
      end
      if (u_dut.done && u_dut.compress) compressions++;
      if (u_dut.held_write) held_writes++;
    end
  end

  // Full-rate lists: every request offered is taken in the same cycle
  a_full_rate :
  assert property (@(posedge clk) disable iff (!rst_n)
      rate_check && (alloc_valid || merge_valid || update_valid || |find_valid || peel_valid) |->
      ready)
  else begin
    errors++;
    $display("ERROR cycle %0d: a request waited in a full-rate list", cycle);
  end

  task automatic wait_quiet();
    int unsigned waited = 0;
    while ((alloc_valid || merge_valid || update_valid || |find_valid || peel_valid ||
            script.size() > 0 || exp_alloc.size() + exp_find0.size() + exp_find1.size() +
            exp_merge.size() + exp_peel.size() != 0) && waited < Watchdog) begin
      @(posedge clk);
      waited++;
    end
    check(waited < Watchdog, "drain did not finish");
    repeat (3) @(posedge clk);
  endtask

  task automatic check_active(string phase);
    check(int'(active_count) == int'(model_active()), $sformatf(
          "%s: active count %0d exp %0d", phase, active_count, model_active()));
  endtask

  task automatic start_window();
    @(negedge clk);
    clear = 1'b1;
    @(negedge clk);
    clear = 1'b0;
    model_count = 0;
  endtask

  // Send a list back to back. With full_rate set, every request must be taken
  // in the cycle after the one before, and every merge must answer after the
  // pipeline latency, so merges of roots go at one a cycle.
  task automatic run_script(string name, bit full_rate);
    int unsigned sent = script.size();
    int unsigned merges = 0;
    foreach (script[index]) if (script[index].kind == ReqMerge) merges++;
    @(negedge clk);
    mode = ModeIdle;
    script_accepts = 0;
    script_waits = 0;
    merge_rsp_count = 0;
    merge_rsp_late = 0;
    driving_script = 1'b1;
    rate_check = full_rate;
    wait_quiet();
    driving_script = 1'b0;
    rate_check = 1'b0;
    check(script_accepts == sent, $sformatf(
          "%s: %0d of %0d requests taken", name, script_accepts, sent));
    if (full_rate) begin
      check(script_waits == 0 && script_last - script_first + 1 == sent, $sformatf(
            "%s: %0d requests took %0d cycles", name, sent, script_last - script_first + 1));
      check(merge_rsp_count == merges && merge_rsp_late == 0, $sformatf(
            "%s: %0d of %0d merges answered late", name, merge_rsp_late, merge_rsp_count));
    end
  endtask

  function automatic req_s make_req(req_kind_e kind, int unsigned a, int unsigned b = 0,
                                    logic [4:0] change = 5'b01001);
    req_s item;
    item.kind   = kind;
    item.a      = a;
    item.b      = b;
    item.attr   = '0;
    item.change = change;
    return item;
  endfunction

  // Allocate clusters back to back through the alloc port
  task automatic alloc_burst(int unsigned count, bit odd);
    for (int unsigned index = 0; index < count; index++) begin
      automatic req_s item = make_req(ReqAlloc, 0);
      item.attr = random_attr();
      item.attr.size = 1;
      item.attr.boundary = 1'b0;
      if (odd) item.attr.parity = 1'b1;
      script.push_back(item);
    end
    run_script("alloc burst", 1'b1);
  endtask

  task automatic run_mode(mode_e new_mode, int unsigned cycles, int unsigned pct, bit peel);
    @(negedge clk);
    busy_pct    = pct;
    peel_enable = peel;
    mode        = new_mode;
    repeat (cycles) @(posedge clk);
    @(negedge clk);
    mode        = ModeIdle;
    peel_enable = 1'b0;
    wait_quiet();
  endtask

  int unsigned window;

  initial begin
    clear          = 1'b0;
    alloc_valid    = 1'b0;
    alloc_req      = '0;
    find_valid     = '0;
    find_req       = '0;
    merge_valid    = 1'b0;
    merge_req      = '0;
    update_valid   = 1'b0;
    update_req     = '0;
    peel_valid     = 1'b0;
    peel_req       = '0;
    mode           = ModeIdle;
    peel_enable    = 1'b0;
    busy_pct       = 0;
    hot_base       = 0;
    hot_span       = 16;
    errors         = 0;
    cycle          = 0;
    driving_script = 1'b0;
    rate_check     = 1'b0;
    random_phase   = 1'b0;
    void'($urandom(32'h5eed_0001));
    repeat (4) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    repeat (2) @(posedge clk);

    // Roots in disjoint words, one merge a cycle
    start_window();
    alloc_burst(240, 1'b1);
    check_active("after alloc burst");
    for (int unsigned pair = 0; pair < 15; pair++) begin
      script.push_back(make_req(ReqMerge, pair, pair + 16));
    end
    run_script("disjoint merges", 1'b1);
    check_active("after disjoint merges");

    // Neighbouring roots, survivors merged again at once, so every merge
    // needs the attributes written by the one before
    start_window();
    alloc_burst(64, 1'b1);
    for (int unsigned base = 0; base < 64; base += 8) begin
      script.push_back(make_req(ReqMerge, base, base + 1));
      script.push_back(make_req(ReqMerge, base + 2, base + 3));
      script.push_back(make_req(ReqMerge, base, base + 2));
      script.push_back(make_req(ReqMerge, base + 5, base + 4));
      script.push_back(make_req(ReqMerge, base + 7, base + 6));
      script.push_back(make_req(ReqMerge, base + 6, base + 4));
      script.push_back(make_req(ReqMerge, base + 4, base));
    end
    run_script("neighbour merges", 1'b1);
    check_active("after neighbour merges");

    // Merges of 8-label trees give chains of three, then of four and five
    for (int unsigned base = 0; base < 64; base += 16) begin
      script.push_back(make_req(ReqMerge, base, base + 8));
    end
    run_script("chain merges 16", 1'b1);
    script.push_back(make_req(ReqMerge, 0, 16));
    script.push_back(make_req(ReqMerge, 32, 48));
    run_script("chain merges 32", 1'b1);
    script.push_back(make_req(ReqMerge, 0, 32));
    run_script("chain merges 64", 1'b1);
    check(model_root(7) == 0 && model_parent[7] != 0 && model_parent[model_parent[7]] != 0,
          "chain set-up: label 7 is not three hops from its root");

    // Long chains: every find walks, the second find of a label goes straight
    for (int label = 63; label > 0; label -= 5) begin
      script.push_back(make_req(ReqFind, label));
      run_script("chain find", 1'b0);
      script.push_back(make_req(ReqFind, label));
      run_script("chain find again", 1'b1);
      check(last_find_latency == MergeLatency, $sformatf(
            "find of %0d after compression took %0d cycles", label, last_find_latency));
    end
    for (int unsigned label = 1; label < 64; label += 3) begin
      script.push_back(make_req(ReqFindPair, label, 64 - label));
      script.push_back(make_req(ReqPeel, label + 1));
      script.push_back(make_req(ReqUpdate, label + 2));
    end
    run_script("chain walks", 1'b0);
    check_active("after chain finds");

    // Updates and finds right behind the merges that move their roots
    start_window();
    alloc_burst(48, 1'b0);
    for (int unsigned base = 0; base < 48; base += 6) begin
      script.push_back(make_req(ReqMerge, base, base + 1));
      script.push_back(make_req(ReqUpdate, base, 0, 5'b11101));
      script.push_back(make_req(ReqUpdate, base + 1, 0, 5'b01110));
      script.push_back(make_req(ReqFindUpdate, base + 1, base + 2, 5'b01001));
      script.push_back(make_req(ReqMerge, base + 2, base + 3));
      script.push_back(make_req(ReqFindUpdate, base + 3, base, 5'b10100));
      script.push_back(make_req(ReqMerge, base + 1, base + 3));
      script.push_back(make_req(ReqUpdate, base + 3, 0, 5'b01111));
      script.push_back(make_req(ReqFind, base + 2));
    end
    run_script("updates behind merges", 1'b0);
    check_active("after updates behind merges");

    // Labels that share words: every read meets the writes of the operations
    // ahead, which costs a round trip each, so the rate is not checked
    start_window();
    alloc_burst(3 * WordStride + 8, 1'b1);
    for (int unsigned base = 0; base < 8; base += 2) begin
      script.push_back(make_req(ReqMerge, base, base + WordStride));
      script.push_back(make_req(ReqMerge, base + 1, base + 2 * WordStride));
      script.push_back(make_req(ReqFindUpdate, base + WordStride, base + 1, 5'b01101));
      script.push_back(make_req(ReqMerge, base + 2 * WordStride, base + WordStride));
      script.push_back(make_req(ReqFind, base + 2 * WordStride));
      script.push_back(make_req(ReqFindPair, base + 1, base + 3 * WordStride));
      script.push_back(make_req(ReqUpdate, base + 3 * WordStride));
    end
    run_script("shared-word operations", 1'b0);
    check_active("after shared-word operations");

    // Allocations merged as soon as they are made
    start_window();
    for (int unsigned label = 0; label < 40; label += 2) begin
      automatic req_s item = make_req(ReqAlloc, 0);
      item.attr = random_attr();
      script.push_back(item);
      item.attr = random_attr();
      script.push_back(item);
      script.push_back(make_req(ReqMerge, label, label + 1));
    end
    run_script("fresh merges", 1'b1);
    check_active("after fresh merges");

    // Grow phase: a find each cycle and an absorb beside most, on labels that
    // point straight at roots
    for (int unsigned label = 0; label < 40; label++) script.push_back(make_req(ReqFind, label));
    run_script("compress all", 1'b0);
    for (int unsigned step = 0; step < 200; step++) begin
      automatic int unsigned label = $urandom % 40;
      automatic int unsigned root = model_root($urandom % 40);
      script.push_back(make_req(step % 3 == 0 ? ReqFind : ReqFindUpdate, label, root, 5'b01001));
    end
    run_script("grow phase", 1'b1);
    check_active("after grow phase");

    // Random windows, full rate and with gaps, wide and hot label sets
    random_phase = 1'b1;
    for (window = 0; window < 24; window++) begin
      start_window();
      alloc_burst(8 + $urandom % 40, 1'b0);
      hot_base = 0;
      hot_span = window % 2 == 0 ? 16 : 4;
      run_mode(window % 3 == 0 ? ModeRandom : ModeHot, 1500, window % 4 == 0 ? 60 : 100,
               window % 5 == 0);
      check_active($sformatf("window %0d", window));
      run_mode(ModeGrow, 300, 100, 1'b0);
      check_active($sformatf("window %0d grow", window));
      run_mode(ModeHot, 50, 0, 1'b1);
      check_active($sformatf("window %0d peel", window));
    end

    // Random windows on labels that share words
    for (window = 0; window < 16; window++) begin
      start_window();
      alloc_burst(2 * WordStride + $urandom % WordStride, 1'b0);
      run_mode(ModeShared, 1500, window % 2 == 0 ? 60 : 100, window % 3 == 0);
      check_active($sformatf("shared window %0d", window));
      run_mode(ModeGrow, 300, 100, 1'b0);
      check_active($sformatf("shared window %0d grow", window));
    end

    random_phase = 1'b0;

    // Merges whose operands lost the two unions right ahead of them: the
    // third merge of each group finds one loser in the flags' blind cycle
    // and the other in the union executing beside it
    start_window();
    alloc_burst(64, 1'b1);
    for (int unsigned base = 0; base < 64; base += 4) begin
      script.push_back(make_req(ReqMerge, base, base + 1));
      script.push_back(make_req(ReqMerge, base + 2, base + 3));
      script.push_back(make_req(ReqMerge, base + 1, base + 3));
    end
    run_script("survivor merges", 1'b1);
    check_active("after survivor merges");
    check(model_root(1) == 0 && model_root(3) == 0, "survivor merges: labels 1 and 3 not under 0");

    // Capacity: the request past the configured count reports full
    start_window();
    alloc_burst(Capacity + 1, 1'b0);
    check(model_count == Capacity, "model capacity");
    check_active("capacity");
    for (int unsigned label = 0; label + 1 < Capacity; label += 2) begin
      script.push_back(make_req(ReqMerge, label, label + 1));
    end
    run_script("capacity merges", 1'b1);
    check_active("capacity merges");

    $display("responses checked: alloc %0d find0 %0d find1 %0d merge %0d peel %0d", checked[0],
             checked[1], checked[2], checked[3], checked[4]);
    $display(
        "round trips %0d, forwards %0d/%0d/%0d, collisions %0d/%0d, fresh %0d, moved %0d, compressions %0d/%0d",
        rounds, parent_forwards, attr_forwards, late_forwards, parent_collisions, attr_collisions,
        fresh_reads, moved_roots, compressions, held_writes);
    $display(
        "random windows: %0d operations in %0d cycles, %0d go-rounds (%0d of %0d finds and updates, %0d of %0d merges)",
        random_ops, random_cycles, random_rounds, random_find_rounds, random_finds,
        random_merge_rounds, random_merges);
    for (int port = 0; port < 5; port++) begin
      check(checked[port] > (port == 4 ? 300 : 500), "too few responses checked");
    end
    check(
        rounds > 100 && parent_forwards > 50 && attr_forwards > 50 && late_forwards > 50 &&
          parent_collisions > 50 && attr_collisions > 50 && fresh_reads > 30 && moved_roots > 20 &&
          compressions > 100 && held_writes > 20,
        "pipeline cases not reached");
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d errors", errors);
      $fatal(1, "TEST FAILED");
    end
    $finish;
  end

endmodule
