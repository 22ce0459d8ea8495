// Cluster table unit test against a behavioural union-find
module tb_uf_table;
  import bsq_pkg::*;

  localparam cfg_t Cfg = CfgDefault;
  localparam int unsigned Capacity = int'(Cfg.cluster_cap);
  localparam int unsigned Watchdog = 2000;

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
  logic                             oversize;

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
      .active_count_o       (active_count),
      .oversize_o           (oversize)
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

  // Stimulus control
  typedef enum int {
    ModeIdle,
    ModeRandom,
    ModeHot,
    ModeMergeRate
  } mode_e;

  mode_e       mode;
  int unsigned hot_base;
  int unsigned hot_span;
  int unsigned busy_pct;
  int unsigned errors;
  int unsigned cycle;
  int unsigned last_progress;
  int unsigned merges_accepted;
  int unsigned merge_rate_cycles;
  int unsigned rate_pairs        [$];
  logic        peel_enable;
  int unsigned alloc_left;
  bit          alloc_odd;

  function automatic label_t pick_label();
    if (model_count == 0) return '0;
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

  int unsigned checked[5];

  function automatic void check(bit ok, string what);
    if (!ok) begin
      errors++;
      $display("ERROR cycle %0d: %s", cycle, what);
    end
  endfunction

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

      // Accepted requests, at most one port a cycle (two finds count as one)
      check($countones(
            {alloc_valid && alloc_ready, merge_valid && merge_ready,
                        update_valid && update_ready, |(find_valid & find_ready),
                        peel_valid && peel_ready}
            ) <= 1, "two ports accepted in one cycle");
      if (alloc_valid && alloc_ready) model_alloc(alloc_req);
      if (merge_valid && merge_ready) begin
        model_merge(merge_req);
        merges_accepted++;
      end
      if (update_valid && update_ready) model_update(update_req);
      if (find_valid[0] && find_ready[0]) exp_find0.push_back(model_find(find_req[0]));
      if (find_valid[1] && find_ready[1]) exp_find1.push_back(model_find(find_req[1]));
      if (peel_valid && peel_ready) exp_peel.push_back(model_find(peel_req));
      if (|{alloc_valid && alloc_ready, merge_valid && merge_ready, update_valid && update_ready,
            find_valid & find_ready, peel_valid && peel_ready}) begin
        last_progress = cycle;
      end
      check(cycle - last_progress < Watchdog, "no progress (watchdog)");
      if (cycle - last_progress >= Watchdog) $fatal(1, "TEST FAILED: watchdog");

      // Next requests; a request that is waiting keeps its payload
      if (!(alloc_valid && !alloc_ready)) begin
        alloc_valid <= 1'b0;
        if (alloc_left > 0) begin
          automatic uf_attr_t attr = random_attr();
          attr.size     = 1;
          attr.boundary = 1'b0;
          if (alloc_odd) attr.parity = 1'b1;
          alloc_valid    <= 1'b1;
          alloc_req.attr <= attr;
          alloc_left--;
        end else if ((mode == ModeRandom || mode == ModeHot) && model_count + 4 < Capacity &&
            ($urandom % 100) < busy_pct / 8) begin
          alloc_valid    <= 1'b1;
          alloc_req.attr <= random_attr();
        end
      end
      if (mode == ModeMergeRate) begin
        if (!(merge_valid && !merge_ready)) begin
          merge_valid <= rate_pairs.size() > 0;
          if (rate_pairs.size() > 0) begin
            automatic int unsigned pair = rate_pairs.pop_front();
            merge_req <= '{label_a: label_t'(pair[15:0]), label_b: label_t'(pair[31:16])};
          end
        end
      end else if (!(merge_valid && !merge_ready)) begin
        merge_valid <= 1'b0;
        if (mode != ModeIdle && model_count > 1 && ($urandom % 100) < busy_pct / 3) begin
          merge_valid <= 1'b1;
          merge_req   <= '{label_a: pick_label(), label_b: pick_label()};
        end
      end
      if (!(update_valid && !update_ready)) begin
        update_valid <= 1'b0;
        if (mode != ModeIdle && mode != ModeMergeRate && model_count > 0 &&
            ($urandom % 100) < busy_pct / 4) begin
          update_valid <= 1'b1;
          update_req <= '{
              label: pick_label(),
              add_size: 1'($urandom),
              flip_parity: ($urandom % 4) == 0,
              set_boundary: ($urandom % 16) == 0,
              set_commit: ($urandom % 4) == 0
          };
        end
      end
      for (int port = 0; port < 2; port++) begin
        if (!(find_valid[port] && !find_ready[port])) begin
          find_valid[port] <= 1'b0;
          if (mode != ModeIdle && mode != ModeMergeRate && model_count > 0 &&
              ($urandom % 100) < busy_pct) begin
            find_valid[port] <= 1'b1;
            find_req[port]   <= '{label: pick_label(), tag: 4'($urandom)};
          end
        end
      end
      if (!(peel_valid && !peel_ready)) begin
        peel_valid <= 1'b0;
        if (peel_enable && model_count > 0 && ($urandom % 100) < 70) begin
          peel_valid <= 1'b1;
          peel_req   <= '{label: pick_label(), tag: 4'($urandom)};
        end
      end
    end
  end

  // Hazard coverage, read from the design's pipeline
  int unsigned hops;
  int unsigned stalls;
  int unsigned forwards;

  always @(posedge clk) begin
    if (rst_n) begin
      if (u_dut.need_hop) hops++;
      if (u_dut.iss_hazard && (u_dut.in_valid || u_dut.pend_valid_q)) stalls++;
      if (u_dut.e_valid_q && (u_dut.fwd_par_valid_q || u_dut.fwd_attr_valid_q) &&
          (u_dut.fwd_par_label_q == u_dut.e_q.a || u_dut.fwd_par_label_q == u_dut.e_q.b ||
           u_dut.fwd_attr_label_q == u_dut.e_q.a || u_dut.fwd_attr_label_q == u_dut.e_q.b))
        forwards++;
    end
  end

  // Count cycles with a merge waiting during the rate check
  always @(posedge clk) begin
    if (rst_n && mode == ModeMergeRate && merge_valid) merge_rate_cycles++;
  end

  task automatic wait_quiet();
    int unsigned waited = 0;
    while ((alloc_valid || merge_valid || update_valid || |find_valid || peel_valid ||
            exp_alloc.size() + exp_find0.size() + exp_find1.size() + exp_merge.size() +
            exp_peel.size() != 0) && waited < Watchdog) begin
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

  // Allocate clusters back to back through the alloc port
  task automatic alloc_burst(int unsigned count, bit odd);
    @(negedge clk);
    mode       = ModeIdle;
    alloc_odd  = odd;
    alloc_left = count;
    wait (alloc_left == 0);
    wait_quiet();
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
    clear        = 1'b0;
    alloc_valid  = 1'b0;
    alloc_req    = '0;
    find_valid   = '0;
    find_req     = '0;
    merge_valid  = 1'b0;
    merge_req    = '0;
    update_valid = 1'b0;
    update_req   = '0;
    peel_valid   = 1'b0;
    peel_req     = '0;
    mode         = ModeIdle;
    alloc_left   = 0;
    alloc_odd    = 1'b0;
    peel_enable  = 1'b0;
    busy_pct     = 0;
    hot_base     = 0;
    hot_span     = 16;
    errors       = 0;
    hops         = 0;
    stalls       = 0;
    forwards     = 0;
    cycle        = 0;
    void'($urandom(32'h5eed_0001));
    repeat (4) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    repeat (2) @(posedge clk);

    // Directed: one merge per cycle over roots in disjoint words
    start_window();
    alloc_burst(240, 1'b1);
    check_active("after alloc burst");
    for (int unsigned pair = 0; pair < 15; pair++) begin
      rate_pairs.push_back(((16 * pair + 8) << 16) | (16 * pair));
    end
    merges_accepted = 0;
    merge_rate_cycles = 0;
    mode = ModeMergeRate;
    wait (rate_pairs.size() == 0 && !merge_valid);
    @(negedge clk);
    mode = ModeIdle;
    wait_quiet();
    check(merges_accepted == 15, $sformatf("merge rate: %0d merges accepted", merges_accepted));
    check(merge_rate_cycles == 15, $sformatf(
          "merge rate: 15 merges took %0d cycles", merge_rate_cycles));
    check_active("after rate merges");

    // Directed: back-to-back merges on roots sharing one parent and attribute word
    for (int unsigned step = 0; step < 8; step++) begin
      rate_pairs.push_back(((step + 1) << 16) | 0);
    end
    rate_pairs.push_back((3 << 16) | 2);
    rate_pairs.push_back((5 << 16) | 4);
    rate_pairs.push_back((7 << 16) | 1);
    rate_pairs.push_back((6 << 16) | 7);
    mode = ModeMergeRate;
    wait (rate_pairs.size() == 0 && !merge_valid);
    @(negedge clk);
    mode = ModeIdle;
    wait_quiet();
    check_active("after shared-word merges");

    // Directed: a tree of pairwise unions gives long chains, then finds walk them
    for (int unsigned span = 1; span < 128; span *= 2) begin
      for (int unsigned base = 112; base + span < 240; base += 2 * span) begin
        rate_pairs.push_back(((base + span) << 16) | base);
      end
    end
    mode = ModeMergeRate;
    wait (rate_pairs.size() == 0 && !merge_valid);
    @(negedge clk);
    mode = ModeIdle;
    wait_quiet();
    hot_base = 112;
    hot_span = 128;
    run_mode(ModeHot, 400, 100, 1'b0);
    check_active("after chain finds");

    // Random windows, full rate and with gaps, wide and hot label sets
    for (window = 0; window < 24; window++) begin
      start_window();
      alloc_burst(8 + $urandom % 40, 1'b0);
      hot_base = 0;
      hot_span = window % 2 == 0 ? 16 : 4;
      run_mode(window % 3 == 0 ? ModeRandom : ModeHot, 1500, window % 4 == 0 ? 60 : 100,
               window % 5 == 0);
      check_active($sformatf("window %0d", window));
      run_mode(ModeHot, 50, 0, 1'b1);
      check_active($sformatf("window %0d peel", window));
    end

    // Capacity: allocation past the configured count reports full
    start_window();
    alloc_burst(Capacity + 3, 1'b0);
    check(model_count == Capacity, "model capacity");
    check_active("capacity");

    $display("responses checked: alloc %0d find0 %0d find1 %0d merge %0d peel %0d", checked[0],
             checked[1], checked[2], checked[3], checked[4]);
    $display("hops %0d, hazard stalls %0d, forwarded reads %0d", hops, stalls, forwards);
    for (int port = 0; port < 5; port++) begin
      check(checked[port] > (port == 4 ? 300 : 500), "too few responses checked");
    end
    check(hops > 100 && stalls > 100 && forwards > 100, "hazard cases not reached");
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d errors", errors);
      $fatal(1, "TEST FAILED");
    end
    $finish;
  end

endmodule
