// Peeler of the decode engine. The label walk finds the committed clusters
// in label order, the search builds the spanning trees of several clusters
// at once in the search list, and the reverse pass peels one batch of
// clusters from one list bank while the next batch is searched in the other.
// A cluster larger than the list is searched alone with its tree kept in the
// plane. The unclaimed pairs are read from the pair list from the start, in
// the cycles the search leaves the port free, and the window ends with a done
// item that also starts the plane sweep.
module bsq_peeler
  import bsq_pkg::*;
#(
    parameter cfg_t Cfg = CfgDefault,
    parameter type grown_item_t = grown_t,
    parameter type nbr_req_t = vp_nbr_req_t,
    parameter type nbr_rsp_t = vp_nbr_rsp_t,
    parameter type wr_req_t = vp_wr_t,
    parameter type aux_req_t = vp_aux_req_t,
    parameter type find_req_t = uf_find_req_t,
    parameter type find_rsp_t = uf_find_rsp_t,
    parameter type query_t = ers_query_t,
    parameter type answer_t = ers_answer_t,
    parameter type edge_item_t = edge_t,
    localparam int unsigned ListAddrW = $clog2(list_bank_depth(Cfg))
) (
    input  logic                                         clk_i,
    input  logic                                         rst_ni,
    // Growth engine
    input  logic                                         grown_valid_i,
    output logic                                         grown_ready_o,
    input  grown_item_t                                  grown_i,
    // Vertex plane: neighbourhood, field writes, label table and pair list
    output logic                                         nbr_valid_o,
    output nbr_req_t                                     nbr_req_o,
    input  logic                                         nbr_valid_i,
    input  nbr_rsp_t                                     nbr_rsp_i,
    output logic                                         wr_valid_o,
    output wr_req_t                                      wr_o,
    output logic                                         aux_valid_o,
    input  logic                                         aux_ready_i,
    output aux_req_t                                     aux_req_o,
    input  logic                                         aux_rsp_valid_i,
    input  logic          [ AuxDataW-1:0]                aux_rsp_i,
    // Search list
    output logic          [ListBanks-1:0]                list_rd_en_o,
    output logic          [ListBanks-1:0][ListAddrW-1:0] list_rd_addr_o,
    input  logic          [ListBanks-1:0][ListWordW-1:0] list_rd_data_i,
    output logic          [ListBanks-1:0]                list_wr_en_o,
    output logic          [ListBanks-1:0][ListAddrW-1:0] list_wr_addr_o,
    output logic          [ListBanks-1:0][ListWordW-1:0] list_wr_data_o,
    output logic          [ListBanks-1:0][ListWordW-1:0] list_wr_mask_o,
    // Cluster table
    output logic                                         uf_find_valid_o,
    input  logic                                         uf_find_ready_i,
    output find_req_t                                    uf_find_o,
    input  logic                                         uf_find_rsp_valid_i,
    input  find_rsp_t                                    uf_find_rsp_i,
    // Erasure ring
    output logic                                         ers_q_valid_o,
    output query_t                                       ers_q_o,
    input  answer_t                                      ers_a_i,
    // Frame accumulator
    output logic                                         edge_valid_o,
    input  logic                                         edge_ready_i,
    output edge_item_t                                   edge_o,
    // Control
    output logic                                         active_o,
    input  logic                                         abandoned_i,
    output logic                                         done_o,
    output logic                                         idle_o,
    output engine_phase_e                                phase_o
);

  localparam int unsigned LabelW = int'(Cfg.label_w);
  localparam int unsigned LabelCountW = $clog2(int'(Cfg.cluster_cap) + 1);
  localparam int unsigned PairCountW = $clog2(int'(Cfg.pair_cap) + 2);
  localparam int unsigned IndexW = $clog2(int'(Cfg.bfs_depth));
  localparam int unsigned CountW = IndexW + 1;
  // Without the predecoder every defect pair is a cluster of its own, so that
  // build keeps more searches, label finds and reads in flight
  localparam int unsigned RootSlots = Cfg.predecode ? 2 : 4;
  localparam int unsigned RootW = $clog2(RootSlots);
  localparam int unsigned FindsAhead = Cfg.predecode ? 8 : 32;
  localparam int unsigned ReadsAhead = Cfg.predecode ? 2 : 4;
  localparam int unsigned SmallSize = 16;
  localparam int unsigned UnitW = $clog2(int'(Cfg.bfs_depth) / 2 / SmallSize + 1);
  localparam int unsigned EdgeDepth = 4;
  localparam int unsigned EdgePtrW = $clog2(EdgeDepth);
  localparam int unsigned RoomW = $clog2(EdgeDepth + 1);
  localparam int unsigned DrainCycles = VpNbrLatency + 1;
  localparam logic [3:0] ScanTag = 4'h0;
  localparam logic [3:0] WalkTag = 4'h1;

  typedef enum logic [1:0] {
    StIdle,
    StRun,
    StDrain,
    StEnd
  } state_e;

  // Edge queue entry: the vertex and slot of an edge, or the window end as
  // slot 7 with vertex 0. A time edge down from t is kept as the edge up
  // from t - 1.
  typedef struct packed {
    vtx_t       vtx;
    logic [2:0] slot;
    logic       bound;
  } pending_t;
  localparam logic [2:0] SlotDone = 3'd7;

  // Pair list entry: the first vertex and the code of its partner's slot
  typedef struct packed {
    vtx_t       vtx;
    logic [1:0] code;
  } pair_t;

  // Window fields the peel uses
  typedef struct packed {
    logic                   basis;
    logic [WinLenW-1:0]     commit_layers;
    logic                   final_win;
    logic [RoundW-1:0]      first_layer;
    logic [RoundW-1:0]      first_round;
    logic [WeightW-1:0]     weight_space;
    logic [WeightW-1:0]     weight_time;
    logic [LabelCountW-1:0] labels;
    logic [PairCountW-1:0]  pairs;
  } window_t;

  state_e state_q;
  lost_e lost_q;
  window_t win_q;
  logic begin_window;
  logic run_begin_q;
  logic stop;
  logic abandoned_q;
  logic [$clog2(DrainCycles+1)-1:0] drain_q;

  // Label walk
  logic scan_find_valid;
  label_t scan_find_label;
  logic scan_aux_valid;
  label_t scan_aux_label;
  logic scan_aux_rsp_valid;
  logic insert_valid;
  logic insert_ready;
  label_t insert_root;
  logic insert_odd;
  logic insert_big;
  logic insert_huge;
  logic insert_duo;
  logic [UnitW-1:0] insert_units;
  vtx_t insert_vtx;
  logic query_hit;
  logic slot_free;
  logic scan_want;
  logic scan_want_q;
  logic scan_yield;
  logic scan_done;
  logic scan_quiet;

  // Search
  logic walk_nbr_valid;
  vtx_t walk_nbr_vtx;
  logic [VpTagW-1:0] walk_nbr_tag;
  logic [ListBanks-1:0] walk_rd_en;
  logic [ListAddrW-1:0] walk_rd_addr;
  logic [ListBanks-1:0] walk_wr_en;
  logic [ListAddrW-1:0] walk_wr_addr;
  // The parity bits of the search's data are always clear
  /* verilator lint_off UNUSEDSIGNAL */
  logic [ListWordW-1:0] walk_wr_data;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [1:0] walk_wr_half;
  logic walk_wr_mark;
  logic walk_find_valid;
  label_t walk_find_label;
  logic side_valid;
  vtx_t side_vtx;
  logic [2:0] side_slot;
  logic side_bound;
  logic side_take;
  logic walk_done;
  logic walk_busy;
  logic walk_quiet;
  logic [CountW-1:0] walk_count;
  logic walk_bank;
  logic hand_over;
  logic tree_edge_valid;
  logic tree_push;
  vtx_t tree_edge_vtx;
  logic [2:0] tree_edge_slot;
  logic overflow;
  logic tree_search;
  logic edge_room;

  // Reverse pass
  logic [ListBanks-1:0] rev_rd_en;
  logic [ListAddrW-1:0] rev_rd_addr;
  logic [ListBanks-1:0] rev_wr_en;
  logic [ListAddrW-1:0] rev_wr_addr;
  logic rev_wr_parity;
  logic [1:0] rev_wr_half;
  logic [ListBanks-1:0] bank_held;
  logic [1:0] rev_reserve;
  logic rev_edge_valid;
  vtx_t rev_edge_vtx;
  logic [2:0] rev_edge_slot;
  logic rev_busy;

  // Unclaimed pairs
  logic [PairCountW-1:0] pair_next_q;
  logic pair_offer_q;
  logic pair_read_q;
  logic pair_held_q;
  pair_t pair_q;
  logic [RoomW-1:0] pair_flight_q;
  logic pair_port_q;
  logic [VpAuxLatency-1:0] aux_pair_q;
  logic pair_raise;
  logic pair_answer;
  logic pair_keep;
  logic pair_port;
  logic pair_direct;
  logic pair_room;
  logic pair_back;
  logic pair_live;
  logic pair_edge;
  logic pairs_done;
  logic [2:0] pair_slot;

  // Edge queue. The reverse pass has an entry kept for each of its reads,
  // and so does each pair read.
  pending_t [EdgeDepth-1:0] queue_q;
  logic [EdgePtrW-1:0] queue_rd_q;
  logic [EdgePtrW-1:0] queue_wr_q;
  logic [RoomW-1:0] queue_used_q;
  logic [RoomW:0] reserved;
  pending_t cand;
  logic push_rev;
  logic push;
  logic pop;
  logic end_push;
  logic finish;

  // Window sequencing. An abandoned window stops its requests, waits for
  // the answers it is owed, and ends with the done item alone.
  assign begin_window = state_q == StIdle && grown_valid_i;
  assign stop = state_q != StRun || abandoned_q || overflow;
  assign finish = state_q == StRun && !abandoned_q && !overflow && !run_begin_q && scan_done &&
      !walk_busy && !rev_busy && pairs_done;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= StIdle;
      lost_q <= LostNone;
      run_begin_q <= 1'b0;
      drain_q <= '0;
      abandoned_q <= 1'b0;
    end else begin
      abandoned_q <= abandoned_i;
      run_begin_q <= begin_window && grown_i.lost == LostNone;
      if (drain_q != '0) drain_q <= drain_q - 1'b1;
      unique case (state_q)
        StIdle: begin
          if (grown_valid_i) begin
            lost_q  <= grown_i.lost;
            state_q <= (grown_i.lost != LostNone || abandoned_i) ? StEnd : StRun;
          end
        end
        StRun: begin
          // A tree search whose wavefront passes the list loses the window
          if (abandoned_q || overflow) begin
            state_q <= StDrain;
            drain_q <= ($bits(drain_q))'(DrainCycles);
            if (overflow && !abandoned_q) lost_q <= LostFrontier;
          end else if (finish) begin
            state_q <= end_push ? StIdle : StEnd;
          end
        end
        StDrain: begin
          if (drain_q == '0 && scan_quiet && walk_quiet && !rev_busy && !pair_offer_q && !pair_read_q)
            state_q <= StEnd;
        end
        StEnd:   if (end_push) state_q <= StIdle;
        default: state_q <= StIdle;
      endcase
    end
  end

  always_ff @(posedge clk_i) begin
    if (begin_window) begin
      win_q <= '{
          basis: grown_i.desc.basis,
          commit_layers: grown_i.desc.commit_layers,
          final_win: grown_i.desc.final_win,
          first_layer: grown_i.desc.first_layer,
          first_round: grown_i.desc.first_round,
          weight_space: grown_i.desc.cfg.weight_space,
          weight_time: grown_i.desc.cfg.weight_time,
          labels: LabelCountW'(grown_i.labels),
          pairs: PairCountW'(grown_i.pairs)
      };
    end
  end

  // Label walk
  bsq_peeler_scan #(
      .Cfg       (Cfg),
      .find_rsp_t(find_rsp_t),
      .FindTag   (ScanTag),
      .Depth     (FindsAhead),
      .Reads     (ReadsAhead),
      .SmallSize (SmallSize)
  ) u_scan (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .begin_i         (begin_window),
      .run_i           (state_q == StRun),
      .stop_i          (stop),
      .block_i         (pair_offer_q),
      .labels_i        (win_q.labels),
      .commit_all_i    (win_q.final_win),
      .find_valid_o    (scan_find_valid),
      .find_ready_i    (uf_find_ready_i && !walk_find_valid),
      .find_label_o    (scan_find_label),
      .find_rsp_valid_i(uf_find_rsp_valid_i),
      .find_rsp_i      (uf_find_rsp_i),
      .aux_valid_o     (scan_aux_valid),
      .aux_ready_i     (aux_ready_i && !pair_offer_q),
      .aux_label_o     (scan_aux_label),
      .aux_rsp_valid_i (scan_aux_rsp_valid),
      .aux_rsp_i       (aux_rsp_i),
      .insert_valid_o  (insert_valid),
      .insert_ready_i  (insert_ready),
      .insert_root_o   (insert_root),
      .insert_odd_o    (insert_odd),
      .insert_big_o    (insert_big),
      .insert_huge_o   (insert_huge),
      .insert_duo_o    (insert_duo),
      .insert_units_o  (insert_units),
      .insert_vtx_o    (insert_vtx),
      .query_hit_i     (query_hit),
      .want_o          (scan_want),
      .yield_o         (scan_yield),
      .done_o          (scan_done),
      .quiet_o         (scan_quiet)
  );

  // Searches
  bsq_peeler_walk #(
      .Cfg       (Cfg),
      .nbr_rsp_t (nbr_rsp_t),
      .wr_req_t  (wr_req_t),
      .find_rsp_t(find_rsp_t),
      .query_t   (query_t),
      .answer_t  (answer_t),
      .FindTag   (WalkTag),
      .RootSlots (RootSlots),
      .SmallSize (SmallSize)
  ) u_walk (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .clear_i          (begin_window),
      .stop_i           (stop),
      .yield_i          (scan_yield || (pair_offer_q && scan_want_q && !aux_ready_i && slot_free)),
      .abandoned_i      (abandoned_i),
      .basis_i          (win_q.basis),
      .weight_space_i   (win_q.weight_space),
      .weight_time_i    (win_q.weight_time),
      .first_round_i    (win_q.first_round),
      .insert_valid_i   (insert_valid),
      .insert_ready_o   (insert_ready),
      .insert_go_i      (1'b1),
      .insert_root_i    (insert_root),
      .insert_odd_i     (insert_odd),
      .insert_big_i     (insert_big),
      .insert_huge_i    (insert_huge),
      .insert_duo_i     (insert_duo),
      .insert_units_i   (insert_units),
      .insert_vtx_i     (insert_vtx),
      .query_hit_o      (query_hit),
      .slot_free_o      (slot_free),
      .last_i           (scan_done),
      .nbr_valid_o      (walk_nbr_valid),
      .nbr_vtx_o        (walk_nbr_vtx),
      .nbr_tag_o        (walk_nbr_tag),
      .nbr_valid_i      (nbr_valid_i),
      .nbr_rsp_i        (nbr_rsp_i),
      .wr_valid_o       (wr_valid_o),
      .wr_o             (wr_o),
      .list_rd_en_o     (walk_rd_en),
      .list_rd_addr_o   (walk_rd_addr),
      .list_rd_data_i   (list_rd_data_i),
      .list_wr_en_o     (walk_wr_en),
      .list_wr_addr_o   (walk_wr_addr),
      .list_wr_data_o   (walk_wr_data),
      .list_wr_half_o   (walk_wr_half),
      .list_wr_mark_o   (walk_wr_mark),
      .bank_held_i      (bank_held),
      .ers_q_valid_o    (ers_q_valid_o),
      .ers_q_o          (ers_q_o),
      .ers_a_i          (ers_a_i),
      .find_valid_o     (walk_find_valid),
      .find_ready_i     (uf_find_ready_i),
      .find_label_o     (walk_find_label),
      .find_rsp_valid_i (uf_find_rsp_valid_i),
      .find_rsp_i       (uf_find_rsp_i),
      .side_valid_o     (side_valid),
      .side_vtx_o       (side_vtx),
      .side_slot_o      (side_slot),
      .side_bound_o     (side_bound),
      .side_take_i      (side_take),
      .edge_room_i      (edge_room),
      .tree_edge_take_i (tree_push),
      .tree_edge_valid_o(tree_edge_valid),
      .tree_edge_vtx_o  (tree_edge_vtx),
      .tree_edge_slot_o (tree_edge_slot),
      .overflow_o       (overflow),
      .tree_search_o    (tree_search),
      .done_o           (walk_done),
      .done_take_i      (hand_over),
      .count_o          (walk_count),
      .bank_o           (walk_bank),
      .busy_o           (walk_busy),
      .quiet_o          (walk_quiet)
  );

  // A finished batch goes to the reverse pass once the batch before is
  // peeled
  assign hand_over = walk_done && !rev_busy && !stop;

  bsq_peeler_order #(
      .Cfg      (Cfg),
      .EdgeDepth(EdgeDepth)
  ) u_order (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .clear_i         (begin_window),
      .stop_i          (stop),
      .hold_i          (pair_port_q),
      .start_i         (hand_over),
      .count_i         (walk_count),
      .bank_i          (walk_bank),
      .list_rd_en_o    (rev_rd_en),
      .list_rd_addr_o  (rev_rd_addr),
      .list_rd_data_i  (list_rd_data_i),
      .list_wr_en_o    (rev_wr_en),
      .list_wr_addr_o  (rev_wr_addr),
      .list_wr_parity_o(rev_wr_parity),
      .list_wr_half_o  (rev_wr_half),
      .bank_held_o     (bank_held),
      .used_i          (RoomW'(queue_used_q + pair_flight_q)),
      .reserve_o       (rev_reserve),
      .edge_valid_o    (rev_edge_valid),
      .edge_vtx_o      (rev_edge_vtx),
      .edge_slot_o     (rev_edge_slot),
      .busy_o          (rev_busy)
  );

  // The search and the reverse pass never use one bank at once. The search
  // writes whole entries with the parity bit clear, or the mark bit alone,
  // and the reverse pass writes the parity bit, which is ORed into the data.
  for (genvar b = 0; b < ListBanks; b++) begin : g_list
    for (genvar h = 0; h < 2; h++) begin : g_half
      logic entry;
      logic mark;
      logic parity;

      assign entry = walk_wr_en[b] && walk_wr_half[h] && !walk_wr_mark;
      assign mark = walk_wr_en[b] && walk_wr_half[h];
      assign parity = rev_wr_en[b] && rev_wr_half[h];
      assign list_wr_mask_o[b][h*32+:32] = {
        {(3 - RootW) {1'b0}}, {RootW{entry}}, mark, entry || parity, {27{entry}}
      };
      assign list_wr_data_o[b][h*32+:32] = {
        walk_wr_data[h*32+28+:4], parity && rev_wr_parity, walk_wr_data[h*32+:27]
      };
    end
    assign list_rd_en_o[b]   = walk_rd_en[b] || rev_rd_en[b];
    assign list_rd_addr_o[b] = walk_rd_en[b] ? walk_rd_addr : rev_rd_addr;
    assign list_wr_en_o[b]   = walk_wr_en[b] || rev_wr_en[b];
    assign list_wr_addr_o[b] = walk_wr_en[b] ? walk_wr_addr : rev_wr_addr;
  end

  // Unclaimed pairs, from the start of the peel, one at a time. A pair list
  // read is offered when the label walk neither offers nor wants a label
  // table read, after a cycle without a port request, so the plane
  // can take it at once. It stays offered until it is taken. Its answer waits
  // for a cycle in
  // which the search
  // leaves the neighbourhood port free, and a port read goes out only with
  // an edge queue entry kept for it. The reverse pass reads nothing in the
  // cycle after a port read, so the pair's answer and the reverse pass never
  // queue an edge in one cycle.
  // No pair read starts during the first search of a tree, and its boundary
  // edge waits for the emit pass, so a tree that passes the list before any
  // other edge has left loses a record that holds no edge
  assign pair_raise = state_q == StRun && !stop && !tree_search && !pair_offer_q &&
      !scan_aux_valid && !scan_want && !nbr_valid_o && pair_next_q < win_q.pairs && !pair_read_q && !pair_held_q;
  assign pair_answer = aux_rsp_valid_i && aux_pair_q[VpAuxLatency-1];
  // A pair whose edge lies above the commit region is not looked at
  assign pair_keep = aux_rsp_i[$bits(vtx_t)-1-:LayerW] < LayerW'(win_q.commit_layers);
  // A pair answer goes to the port in the cycle it arrives when it can, and
  // waits in the pair register otherwise
  assign pair_room = state_q == StRun && !stop && !walk_nbr_valid &&
      32'(queue_used_q) + 32'(pair_flight_q) + 32'(rev_reserve) + 32'(tree_edge_valid) < EdgeDepth;
  assign pair_direct = pair_answer && pair_keep && !pair_held_q && pair_room;
  assign pair_port = pair_direct || (pair_held_q && pair_room);
  assign pair_back = nbr_valid_i && nbr_rsp_i.tag[VpTagW-1] && !nbr_rsp_i.tag[0];
  assign pair_live = nbr_rsp_i.center.label[LabelW-1:3] == '1 && nbr_rsp_i.center.label[2:0] < 3'd6;
  assign pair_edge = pair_back && pair_live && state_q == StRun;
  assign pairs_done = pair_next_q >= win_q.pairs && !pair_offer_q && !pair_read_q && !pair_held_q &&
      pair_flight_q == '0;

  always_comb begin
    unique case (nbr_rsp_i.tag[2:1])
      2'd0:    pair_slot = 3'd2;
      2'd1:    pair_slot = 3'd3;
      default: pair_slot = 3'd5;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pair_next_q <= '0;
      pair_offer_q <= 1'b0;
      pair_read_q <= 1'b0;
      pair_held_q <= 1'b0;
      pair_flight_q <= '0;
      pair_port_q <= 1'b0;
      aux_pair_q <= '0;
      scan_want_q <= 1'b0;
    end else if (begin_window) begin
      pair_next_q <= '0;
      pair_offer_q <= 1'b0;
      pair_read_q <= 1'b0;
      pair_held_q <= 1'b0;
      pair_flight_q <= '0;
      pair_port_q <= 1'b0;
      aux_pair_q <= '0;
      scan_want_q <= 1'b0;
    end else begin
      aux_pair_q <= {aux_pair_q[VpAuxLatency-2:0], pair_offer_q && aux_ready_i};
      if (pair_raise) pair_offer_q <= 1'b1;
      else if (aux_ready_i) pair_offer_q <= 1'b0;
      if (pair_offer_q && aux_ready_i) pair_next_q <= pair_next_q + 1'b1;
      if (pair_offer_q && aux_ready_i) pair_read_q <= 1'b1;
      else if (pair_answer) pair_read_q <= 1'b0;
      if (pair_answer && pair_keep && !pair_direct) pair_held_q <= 1'b1;
      else if (pair_port) pair_held_q <= 1'b0;
      pair_port_q   <= pair_port;
      scan_want_q   <= scan_want;
      pair_flight_q <= pair_flight_q + RoomW'(pair_port) - RoomW'(pair_back);
    end
  end

  always_ff @(posedge clk_i) begin
    if (pair_answer) begin
      pair_q <= '{
          vtx: vtx_t'(aux_rsp_i[$bits(vtx_t)-1:0]),
          code: aux_rsp_i[AuxDataW-1:AuxDataW-2]
      };
    end
  end

  // Port sharing: the search goes first on the neighbourhood port and the
  // label walk on the aux port, and the search's lookups go ahead of the
  // label walk's finds
  assign nbr_valid_o = walk_nbr_valid || pair_port;
  always_comb begin
    pair_t pair;
    pair = pair_held_q ? pair_q : '{
        vtx: vtx_t'(aux_rsp_i[$bits(vtx_t)-1:0]),
        code: aux_rsp_i[AuxDataW-1:AuxDataW-2]
    };
    nbr_req_o = walk_nbr_valid ?
    '{vtx: walk_nbr_vtx, tag: walk_nbr_tag}
    :
    '{vtx: pair.vtx, tag: VpTagW'({1'b1, pair.code, 1'b0})};
  end
  assign aux_valid_o = pair_offer_q || scan_aux_valid;
  assign scan_aux_rsp_valid = aux_rsp_valid_i && !aux_pair_q[VpAuxLatency-1];
  assign aux_req_o = '{
          write: 1'b0,
          pair_list: pair_offer_q,
          index: pair_offer_q ? AuxIndexW'(pair_next_q) : AuxIndexW'(scan_aux_label),
          data: '0
      };
  assign uf_find_valid_o = walk_find_valid || scan_find_valid;
  assign uf_find_o = '{
          label: walk_find_valid ? walk_find_label : scan_find_label,
          tag: walk_find_valid ? WalkTag : ScanTag
      };

  // Edges, one a cycle: the reverse pass or the emit pass of a tree, which
  // never run together, then a pair's answer, whose cycle they leave free,
  // then a boundary or two-vertex edge when an entry is left after every
  // reservation, then the end. Only committed edges are queued.
  always_comb begin
    cand = '{vtx: rev_edge_vtx, slot: rev_edge_slot, bound: 1'b0};
    if (tree_push) cand = '{vtx: tree_edge_vtx, slot: tree_edge_slot, bound: 1'b0};
    else if (!rev_edge_valid) begin
      if (pair_edge) cand = '{vtx: nbr_rsp_i.vtx, slot: pair_slot, bound: 1'b0};
      else if (end_push) cand = '{vtx: '0, slot: SlotDone, bound: 1'b0};
      else cand = '{vtx: side_vtx, slot: side_slot, bound: side_bound};
    end
    if (!cand.bound && cand.slot == 3'd4) begin
      cand.vtx.t = cand.vtx.t - LayerW'(1);
      cand.slot  = 3'd5;
    end
  end

  assign reserved = (RoomW + 1)'(queue_used_q) + (RoomW + 1)'(pair_flight_q) +
      (RoomW + 1)'(rev_reserve) + (RoomW + 1)'(pair_port) + (RoomW + 1)'(tree_edge_valid);
  // The emit pass of a tree checks its room from flops alone, for its
  // registered edge and a pair read of the same cycle. The registered edge
  // goes after a pair's answer.
  assign edge_room = 32'(queue_used_q) + 32'(pair_flight_q) + 2 <= EdgeDepth;
  assign tree_push = state_q == StRun && tree_edge_valid && !pair_edge;
  assign side_take = state_q == StRun && side_valid && !rev_edge_valid && !pair_edge &&
      !tree_edge_valid && !tree_search && 32'(reserved) < EdgeDepth;
  // Without the predecoder the done item goes out in the cycle the last
  // phase ends, a cycle before the end state
  assign end_push = (state_q == StEnd || (!Cfg.predecode && finish)) &&
      32'(queue_used_q) < EdgeDepth;
  assign push_rev = state_q == StRun && rev_edge_valid;
  assign push = end_push || pair_edge ||
      ((push_rev || side_take || tree_push) &&
       cand.vtx.t < LayerW'(win_q.commit_layers));
  assign pop = edge_valid_o && edge_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      queue_rd_q   <= '0;
      queue_wr_q   <= '0;
      queue_used_q <= '0;
    end else begin
      if (push) queue_wr_q <= queue_wr_q + 1'b1;
      if (pop) queue_rd_q <= queue_rd_q + 1'b1;
      queue_used_q <= queue_used_q + RoomW'(push) - RoomW'(pop);
    end
  end

  always_ff @(posedge clk_i) begin
    if (push) queue_q[queue_wr_q] <= cand;
  end

  // Edge of the queue head
  always_comb begin
    pending_t head;
    logic rho;
    logic [YW-1:0] corner;
    head = queue_q[queue_rd_q];
    rho = head.vtx.y[0] ^ win_q.basis;
    corner = YW'({head.vtx.x, 1'b0}) + YW'(2) - YW'(rho);
    edge_o = '0;
    edge_o.row = head.vtx.y;
    edge_o.col = YW'(head.vtx.x);
    if (head.slot < 3'd4) begin
      edge_o.kind = EdgeSpace;
      edge_o.row = head.slot[1] ? head.vtx.y : head.vtx.y - YW'(1);
      edge_o.col = head.slot[0] ? corner : corner - YW'(1);
      // Only a left end of a row has a left boundary through slot 0 or 2
      edge_o.left_boundary = head.bound && !head.slot[0] && rho && head.vtx.x == '0;
    end else if (head.bound) begin
      edge_o.kind = (head.slot == 3'd4) ? EdgeTimeBelow : EdgeTimeAbove;
    end else begin
      edge_o.kind  = EdgeTime;
      edge_o.carry = head.vtx.t == LayerW'(win_q.commit_layers - 1'b1);
    end
    edge_o.layer = win_q.first_layer + RoundW'(head.vtx.t);
    edge_o.lost  = LostNone;
    // The done entry holds vertex 0 and no boundary, so only these fields
    // need clearing
    if (head.slot == SlotDone) begin
      edge_o.kind  = EdgeSpace;
      edge_o.carry = 1'b0;
      edge_o.layer = '0;
      edge_o.done  = 1'b1;
      edge_o.lost  = lost_q;
    end
  end

  assign edge_valid_o = queue_used_q != '0;
  assign grown_ready_o = state_q == StIdle;
  assign active_o = state_q != StIdle;
  assign done_o = end_push;
  assign idle_o = state_q == StIdle && queue_used_q == '0;

  always_comb begin
    unique case (state_q)
      StIdle:  phase_o = PhaseIdle;
      StRun: begin
        if (walk_busy || !scan_done) phase_o = PhaseBfs;
        else if (rev_busy) phase_o = PhaseReverse;
        else phase_o = PhaseTail;
      end
      default: phase_o = PhaseTail;
    endcase
  end

  // Assertions
`ifndef SYNTHESIS
  // The queue pointers wrap by overflow
  initial assert ((EdgeDepth & (EdgeDepth - 1)) == 0);
  a_edge_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      edge_valid_o && !edge_ready_i |=> edge_valid_o && $stable(
      edge_o
  ));
  a_queue_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) push |-> 32'(queue_used_q) < EdgeDepth);
  a_pair_answer_alone :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pair_back |-> !rev_edge_valid);
  a_reservations :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      32'(queue_used_q) + 32'(pair_flight_q) <= EdgeDepth);
  a_one_edge_source :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(
      {end_push, pair_edge, side_take, rev_edge_valid, tree_push}
  ));
  a_banks_apart :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (walk_rd_en & rev_rd_en) == '0 && (walk_wr_en & rev_wr_en) == '0);
  a_one_find :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(walk_find_valid && state_q == StIdle));
  a_no_write_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !active_o |-> !wr_valid_o && list_wr_en_o == '0);
  a_window_fits :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      begin_window && grown_i.lost == LostNone |->
      32'(grown_i.labels) <= int'(Cfg.cluster_cap) && 32'(grown_i.pairs) <= int'(Cfg.pair_cap));
  a_one_aux_offer :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(pair_offer_q && scan_aux_valid));
  a_end_quiet :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      state_q == StEnd |-> !walk_nbr_valid && !pair_port && !uf_find_valid_o && !aux_valid_o);
`endif

endmodule
