// Plane scan of the peeler. We read the commit layers one plane word a cycle
// in (t, y, x) order, on a bank the search is not using, and look up the root
// of every labelled vertex whose label is new to us. The first vertex of each
// cluster met this way is queued as that cluster's start, in scan order.
module bsq_peeler_scan
  import bsq_pkg::*;
#(
    parameter cfg_t Cfg = CfgDefault,
    parameter type find_req_t = uf_find_req_t,
    parameter type find_rsp_t = uf_find_rsp_t,
    parameter int unsigned StartDepth = 4,
    localparam int unsigned VpWordW = vp_word_bits(Cfg),
    localparam int unsigned RoomW = $clog2(StartDepth + 1)
) (
    input  logic                                 clk_i,
    input  logic                                 rst_ni,
    input  logic                                 start_i,
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic      [  DistW-1:0]              distance_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic      [WinLenW-1:0]              commit_layers_i,
    input  logic      [VpBanks-1:0]              bank_blocked_i,
    input  logic      [VpBanks-1:0][VpAddrW-1:0] blocked_addr_i,
    output logic      [VpBanks-1:0]              rd_en_o,
    output logic      [VpAddrW-1:0]              rd_addr_o,
    input  logic      [VpBanks-1:0][VpWordW-1:0] rd_data_i,
    output logic                                 find_valid_o,
    input  logic                                 find_ready_i,
    output find_req_t                            find_o,
    input  logic                                 find_rsp_valid_i,
    input  find_rsp_t                            find_rsp_i,
    input  logic      [  RoomW-1:0]              room_i,
    output logic                                 push_o,
    output vtx_t                                 push_vtx_o,
    output label_t                               push_root_o,
    output logic                                 push_parity_o,
    output logic                                 push_single_o,
    output logic                                 push_pair_o,
    output logic                                 done_o
);

  localparam int unsigned LabelW = int'(Cfg.label_w);
  localparam int unsigned Labels = 1 << LabelW;
  localparam logic [LabelW-1:0] MarkBase = LabelW'((1 << LabelW) - 8);
  localparam int unsigned WordDepth = 2;

  typedef struct packed {
    logic [PairVerts-1:0]             live;
    logic [PairVerts-1:0][LabelW-1:0] label;
    logic [LayerW-1:0]                t;
    logic [3:0]                       pair;
  } scan_word_t;

  typedef struct packed {
    logic   valid;
    label_t label;
    vtx_t   vertex;
  } request_t;

  // Read sequence
  logic reading_q;
  logic [LayerW-1:0] t_q;
  logic [3:0] quo_q;
  logic [1:0] res_q;
  logic [3:0] pair_q;
  logic [3:0] last_pair;
  logic [2:0] bank;
  logic [VpAddrW-1:0] addr;
  logic read;
  logic want;
  logic read_last;
  logic arrive_q;
  logic [2:0] arrive_bank_q;
  logic [LayerW-1:0] arrive_t_q;
  logic [3:0] arrive_pair_q;

  // Captured words with a live vertex
  scan_word_t [WordDepth-1:0] words_q;
  logic [WordDepth-1:0] word_valid_q;
  logic word_rd_q;
  logic word_wr_q;
  logic [1:0] word_count;
  scan_word_t arrived;
  logic keep;

  // Lane pick
  scan_word_t head;
  logic [3:0] lane;
  logic [LabelW-1:0] lane_label;
  logic any_live;
  logic pick;
  logic word_end;
  logic word_dead;
  logic [PairVerts-1:0] head_same;
  logic [PairVerts-1:0] other_same;

  // Labels whose cluster is handled
  logic [Labels-1:0] seen_q;

  // Find requests and responses, in order
  request_t request_q;
  logic load_request;
  logic [2:0] tag_q;
  logic [2:0] rsp_tag_q;
  logic rsp;
  vtx_t [StartDepth-1:0] flight_q;
  logic [$clog2(StartDepth)-1:0] flight_rd_q;
  logic [$clog2(StartDepth)-1:0] flight_wr_q;
  logic [RoomW-1:0] flight_count_q;
  logic issue;
  logic root_new;
  logic [LabelW-1:0] rsp_root;
  logic [LabelW-1:0] rsp_label;

  // Read sequence over the commit layers. The last row pair of an odd
  // distance d is (d - 1) / 2, so bit 0 of the distance is not needed.
  assign last_pair = 4'(distance_i[DistW-1:1]);
  assign bank = vp_bank(res_q, pair_q);
  assign addr = vp_addr(quo_q, pair_q);
  assign want = reading_q && 32'(word_count) + 32'(arrive_q) < WordDepth;
  // The scan takes its bank ahead of the walker. Its read then depends on
  // flops only, and the walker's long issue path ends at the plane ports.
  assign read = want && !(bank_blocked_i[bank] && blocked_addr_i[bank] == addr);

  assign read_last = pair_q == last_pair && t_q == LayerW'(commit_layers_i - 1'b1);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reading_q <= 1'b0;
      arrive_q <= 1'b0;
      t_q <= '0;
      quo_q <= '0;
      res_q <= '0;
      pair_q <= '0;
    end else if (start_i) begin
      reading_q <= commit_layers_i != '0;
      arrive_q <= 1'b0;
      t_q <= '0;
      quo_q <= '0;
      res_q <= '0;
      pair_q <= '0;
    end else begin
      arrive_q <= read;
      if (read) begin
        if (read_last) reading_q <= 1'b0;
        if (pair_q == last_pair) begin
          pair_q <= '0;
          t_q <= t_q + 1'b1;
          res_q <= (res_q == 2'd2) ? 2'd0 : res_q + 2'd1;
          if (res_q == 2'd2) quo_q <= quo_q + 1'b1;
        end else begin
          pair_q <= pair_q + 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    arrive_bank_q <= bank;
    arrive_t_q <= t_q;
    arrive_pair_q <= pair_q;
  end

  assign rd_en_o   = read ? VpBanks'(1) << bank : '0;
  assign rd_addr_o = addr;

  // Capture: the labels and which vertices hold a live label. A stale word
  // is harmless, because the search only ever turns live labels into marks.
  always_comb begin
    vp_word_t word;
    word = vp_word_t'(rd_data_i[arrive_bank_q]);
    arrived = '0;
    arrived.t = arrive_t_q;
    arrived.pair = arrive_pair_q;
    for (int l = 0; l < PairVerts; l++) begin
      arrived.label[l] = LabelW'(vp_get(Cfg, word, 4'(l)).label);
      arrived.live[l]  = arrived.label[l] < MarkBase;
    end
  end

  assign keep = arrive_q && arrived.live != '0;
  assign word_count = 2'(word_valid_q[0]) + 2'(word_valid_q[1]);

  // Lane pick, one a cycle
  assign head = words_q[word_rd_q];

  always_comb begin
    lane = '0;
    any_live = 1'b0;
    for (int l = PairVerts - 1; l >= 0; l--) begin
      if (head.live[l]) begin
        lane = 4'(l);
        any_live = 1'b1;
      end
    end
    lane_label = head.label[lane];
  end

  // A request slot is free when empty or taken this cycle
  assign load_request = !request_q.valid || find_ready_i;
  assign pick = word_valid_q[word_rd_q] && any_live && load_request &&
      32'(flight_count_q) + 32'(request_q.valid) + 1 <= 32'(room_i);

  // Every lane of the picked label is done with it, in both buffered words
  always_comb begin
    for (int l = 0; l < PairVerts; l++) begin
      head_same[l]  = head.label[l] == lane_label;
      other_same[l] = words_q[!word_rd_q].label[l] == lane_label;
    end
  end

  assign word_end  = pick && (head.live & ~head_same) == '0;

  // A word whose lanes all went with a label picked in the word before
  assign word_dead = word_valid_q[word_rd_q] && !any_live;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      word_valid_q <= '0;
      word_rd_q <= 1'b0;
      word_wr_q <= 1'b0;
    end else if (start_i) begin
      word_valid_q <= '0;
      word_rd_q <= 1'b0;
      word_wr_q <= 1'b0;
    end else begin
      if (keep) begin
        word_valid_q[word_wr_q] <= 1'b1;
        word_wr_q <= !word_wr_q;
      end
      if (word_end || word_dead) begin
        word_valid_q[word_rd_q] <= 1'b0;
        word_rd_q <= !word_rd_q;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (keep) words_q[word_wr_q] <= arrived;
    if (pick && !word_end) words_q[word_rd_q].live <= head.live & ~head_same;
    if (pick && word_valid_q[!word_rd_q])
      words_q[!word_rd_q].live <= words_q[!word_rd_q].live & ~other_same;
  end

  // Find requests. A lane whose label is already handled is dropped without
  // a find. One whose label is in flight costs a second find, which the
  // response then drops.
  assign issue = request_q.valid && find_ready_i;
  assign find_valid_o = request_q.valid;
  assign find_o = '{label: request_q.label, tag: {1'b0, tag_q}};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      request_q.valid <= 1'b0;
      tag_q <= '0;
    end else if (start_i) begin
      request_q.valid <= 1'b0;
    end else begin
      if (pick) request_q.valid <= !seen_q[lane_label];
      else if (issue) request_q.valid <= 1'b0;
      if (issue) tag_q <= tag_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (pick) begin
      request_q.label  <= label_t'(lane_label);
      request_q.vertex <= '{t: head.t, y: YW'({head.pair, lane[3]}), x: lane[2:0]};
    end
  end

  // Vertices of the finds in flight
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flight_rd_q <= '0;
      flight_wr_q <= '0;
      flight_count_q <= '0;
      rsp_tag_q <= '0;
    end else if (start_i) begin
      flight_rd_q <= '0;
      flight_wr_q <= '0;
      flight_count_q <= '0;
      rsp_tag_q <= tag_q;
    end else begin
      if (issue) flight_wr_q <= flight_wr_q + 1'b1;
      if (rsp) begin
        flight_rd_q <= flight_rd_q + 1'b1;
        rsp_tag_q   <= rsp_tag_q + 1'b1;
      end
      flight_count_q <= flight_count_q + RoomW'(issue) - RoomW'(rsp);
    end
  end

  always_ff @(posedge clk_i) begin
    if (issue) flight_q[flight_wr_q] <= request_q.vertex;
  end

  // Responses: the first one of a root starts its cluster, unless the
  // cluster is a single vertex with no defect, which has nothing to peel.
  // Responses with the top tag bit set belong to the search.
  assign rsp = find_rsp_valid_i && !find_rsp_i.tag[3];
  assign rsp_root = LabelW'(find_rsp_i.root);
  assign rsp_label = LabelW'(find_rsp_i.label);
  assign root_new = rsp && !seen_q[rsp_root];

  assign push_o = root_new && !(find_rsp_i.attr.size == ClusterSizeW'(1) &&
      !find_rsp_i.attr.parity);
  assign push_vtx_o = flight_q[flight_rd_q];
  assign push_root_o = find_rsp_i.root;
  assign push_parity_o = find_rsp_i.attr.parity;
  assign push_single_o = find_rsp_i.attr.size == ClusterSizeW'(1);
  assign push_pair_o = find_rsp_i.attr.size == ClusterSizeW'(2) && !find_rsp_i.attr.parity;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      seen_q <= '0;
    end else if (start_i) begin
      seen_q <= '0;
    end else if (rsp) begin
      seen_q[rsp_root]  <= 1'b1;
      seen_q[rsp_label] <= 1'b1;
    end
  end

  assign done_o = !reading_q && !arrive_q && word_valid_q == '0 &&
      !request_q.valid && flight_count_q == '0;

  // Assertions
`ifndef SYNTHESIS
  a_find_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      find_valid_o && !find_ready_i |=> find_valid_o && $stable(
      find_o
  ));
  a_rsp_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rsp |-> find_rsp_i.tag[2:0] == rsp_tag_q && flight_count_q != '0);
  a_committed :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rsp |-> find_rsp_i.attr.commit);
  a_root_is_root :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rsp |-> rsp_root < MarkBase);
  a_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) push_o |-> room_i != '0);
`endif

endmodule
