// Peeler of the decode engine. The label walk finds the committed clusters
// in label order, the search builds each one's spanning tree in the search
// list, and the reverse pass peels it from that list while the next cluster
// is searched, the two using the list banks in turn. After every cluster the
// unclaimed pairs are read from the pair list, and the window ends with a
// done item that also starts the plane sweep.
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
  localparam int unsigned EdgeDepth = 4;
  localparam int unsigned EdgePtrW = $clog2(EdgeDepth);
  localparam int unsigned RoomW = $clog2(EdgeDepth + 1);
  localparam logic [3:0] ScanTag = 4'h0;
  localparam logic [3:0] WalkTag = 4'h1;

  typedef enum logic [1:0] {
    StIdle,
    StRun,
    StTail,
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

  // Window fields the peel uses
  typedef struct packed {
    logic                   basis;
    logic [WinLenW-1:0]     commit_layers;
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

  // Label walk
  logic scan_find_valid;
  label_t scan_find_label;
  logic scan_aux_valid;
  label_t scan_aux_label;
  logic start_valid;
  vtx_t start_vtx;
  label_t start_label;
  logic start_odd;
  logic start_take;
  logic scan_done;

  // Search
  logic walk_nbr_valid;
  vtx_t walk_nbr_vtx;
  logic walk_nbr_epoch;
  logic [ListBanks-1:0] walk_rd_en;
  logic [ListAddrW-1:0] walk_rd_addr;
  logic [ListBanks-1:0] walk_wr_en;
  logic [ListAddrW-1:0] walk_wr_addr;
  logic [ListWordW-1:0] walk_wr_data;
  logic [1:0] walk_wr_half;
  logic walk_find_valid;
  label_t walk_find_label;
  logic walk_done;
  logic walk_busy;
  logic [CountW-1:0] walk_count;
  logic walk_bank;
  logic walk_odd;
  logic bound_found;
  logic [IndexW-1:0] bound_index;
  vtx_t bound_vtx;
  logic [2:0] bound_slot;
  logic hand_over;

  // Reverse pass
  logic [ListBanks-1:0] rev_rd_en;
  logic [ListAddrW-1:0] rev_rd_addr;
  logic [ListBanks-1:0] rev_wr_en;
  logic [ListAddrW-1:0] rev_wr_addr;
  logic rev_wr_parity;
  logic [1:0] rev_wr_half;
  logic [ListBanks-1:0] bank_held;
  logic rev_edge_valid;
  vtx_t rev_edge_vtx;
  logic [2:0] rev_edge_slot;
  logic rev_busy;

  // Unclaimed pairs
  logic [PairCountW-1:0] pair_next_q;
  logic [RoomW-1:0] pair_flight_q;
  logic pair_ask_q;
  logic pair_take;
  logic pair_raise;
  logic pair_back;
  logic pair_read;
  logic pair_keep;
  logic pair_live;
  logic [2:0] pair_slot;

  // Edge queue
  pending_t [EdgeDepth-1:0] queue_q;
  logic [EdgePtrW-1:0] queue_rd_q;
  logic [EdgePtrW-1:0] queue_wr_q;
  logic [RoomW-1:0] queue_used_q;
  logic cand_valid;
  pending_t cand;
  pending_t cand_up;
  logic push;
  logic pop;
  logic end_push;

  // Window sequencing
  assign begin_window = state_q == StIdle && grown_valid_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= StIdle;
      lost_q <= LostNone;
      run_begin_q <= 1'b0;
    end else begin
      run_begin_q <= begin_window && grown_i.lost == LostNone;
      unique case (state_q)
        StIdle: begin
          if (grown_valid_i) begin
            lost_q  <= grown_i.lost;
            state_q <= (grown_i.lost != LostNone) ? StEnd : StRun;
          end
        end
        StRun: begin
          if (!run_begin_q && scan_done && !walk_busy && !rev_busy) state_q <= StTail;
        end
        StTail: begin
          if (pair_next_q >= win_q.pairs && pair_flight_q == '0 && !pair_ask_q) state_q <= StEnd;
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
      .FindTag   (ScanTag)
  ) u_scan (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .begin_i         (begin_window),
      .run_i           (state_q == StRun),
      .labels_i        (win_q.labels),
      .find_valid_o    (scan_find_valid),
      .find_ready_i    (uf_find_ready_i && !walk_find_valid),
      .find_label_o    (scan_find_label),
      .find_rsp_valid_i(uf_find_rsp_valid_i),
      .find_rsp_i      (uf_find_rsp_i),
      .aux_valid_o     (scan_aux_valid),
      .aux_ready_i     (aux_ready_i && state_q == StRun),
      .aux_label_o     (scan_aux_label),
      .aux_rsp_valid_i (aux_rsp_valid_i && state_q == StRun),
      .aux_rsp_i       (aux_rsp_i),
      .start_valid_o   (start_valid),
      .start_vtx_o     (start_vtx),
      .start_label_o   (start_label),
      .start_odd_o     (start_odd),
      .start_take_i    (start_take),
      .done_o          (scan_done)
  );

  // Search
  bsq_peeler_walk #(
      .Cfg       (Cfg),
      .nbr_rsp_t (nbr_rsp_t),
      .wr_req_t  (wr_req_t),
      .find_rsp_t(find_rsp_t),
      .query_t   (query_t),
      .answer_t  (answer_t),
      .FindTag   (WalkTag)
  ) u_walk (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .clear_i         (begin_window),
      .abandoned_i     (abandoned_i),
      .basis_i         (win_q.basis),
      .weight_space_i  (win_q.weight_space),
      .weight_time_i   (win_q.weight_time),
      .first_round_i   (win_q.first_round),
      .start_valid_i   (start_valid && state_q == StRun),
      .start_vtx_i     (start_vtx),
      .start_label_i   (start_label),
      .start_odd_i     (start_odd),
      .start_take_o    (start_take),
      .nbr_valid_o     (walk_nbr_valid),
      .nbr_vtx_o       (walk_nbr_vtx),
      .nbr_epoch_o     (walk_nbr_epoch),
      .nbr_valid_i     (nbr_valid_i),
      .nbr_rsp_i       (nbr_rsp_i),
      .wr_valid_o      (wr_valid_o),
      .wr_o            (wr_o),
      .list_rd_en_o    (walk_rd_en),
      .list_rd_addr_o  (walk_rd_addr),
      .list_rd_data_i  (list_rd_data_i),
      .list_wr_en_o    (walk_wr_en),
      .list_wr_addr_o  (walk_wr_addr),
      .list_wr_data_o  (walk_wr_data),
      .list_wr_half_o  (walk_wr_half),
      .bank_held_i     (bank_held),
      .ers_q_valid_o   (ers_q_valid_o),
      .ers_q_o         (ers_q_o),
      .ers_a_i         (ers_a_i),
      .find_valid_o    (walk_find_valid),
      .find_ready_i    (uf_find_ready_i),
      .find_label_o    (walk_find_label),
      .find_rsp_valid_i(uf_find_rsp_valid_i),
      .find_rsp_i      (uf_find_rsp_i),
      .done_o          (walk_done),
      .done_take_i     (hand_over),
      .count_o         (walk_count),
      .bank_o          (walk_bank),
      .odd_o           (walk_odd),
      .bound_found_o   (bound_found),
      .bound_index_o   (bound_index),
      .bound_vtx_o     (bound_vtx),
      .bound_slot_o    (bound_slot),
      .busy_o          (walk_busy)
  );

  // A finished search goes to the reverse pass once the cluster before is
  // peeled, with its boundary edge first when it is odd
  assign hand_over = walk_done && !rev_busy && 32'(queue_used_q) < EdgeDepth;

  bsq_peeler_order #(
      .Cfg      (Cfg),
      .EdgeDepth(EdgeDepth)
  ) u_order (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .clear_i         (begin_window),
      .start_i         (hand_over),
      .count_i         (walk_count),
      .bank_i          (walk_bank),
      .bound_i         (walk_odd && bound_found),
      .bound_index_i   (bound_index),
      .list_rd_en_o    (rev_rd_en),
      .list_rd_addr_o  (rev_rd_addr),
      .list_rd_data_i  (list_rd_data_i),
      .list_wr_en_o    (rev_wr_en),
      .list_wr_addr_o  (rev_wr_addr),
      .list_wr_parity_o(rev_wr_parity),
      .list_wr_half_o  (rev_wr_half),
      .bank_held_o     (bank_held),
      .used_i          (queue_used_q),
      .edge_valid_o    (rev_edge_valid),
      .edge_vtx_o      (rev_edge_vtx),
      .edge_slot_o     (rev_edge_slot),
      .busy_o          (rev_busy)
  );

  // The search and the reverse pass never use one bank at once. The search
  // writes whole entries (bits 27 to 0 of a half word), the reverse pass only
  // the parity bit 27, which is zero in every entry the search writes, so
  // the reverse pass's bit is ORed into the search's data.
  for (genvar b = 0; b < ListBanks; b++) begin : g_list
    logic [1:0] walk_half;
    logic [1:0] rev_half;

    assign walk_half = walk_wr_en[b] ? walk_wr_half : 2'b00;
    assign rev_half = rev_wr_en[b] ? rev_wr_half : 2'b00;
    assign list_rd_en_o[b] = walk_rd_en[b] || rev_rd_en[b];
    assign list_rd_addr_o[b] = walk_rd_en[b] ? walk_rd_addr : rev_rd_addr;
    assign list_wr_en_o[b] = walk_wr_en[b] || rev_wr_en[b];
    assign list_wr_addr_o[b] = walk_wr_en[b] ? walk_wr_addr : rev_wr_addr;

    for (genvar h = 0; h < 2; h++) begin : g_half
      assign list_wr_mask_o[b][h*32+:32] = {
        4'b0000, walk_half[h] || rev_half[h], {27{walk_half[h]}}
      };
      assign list_wr_data_o[b][h*32+:32] = {
        walk_wr_data[h*32+28+:4],
        walk_wr_data[h*32+27] || (rev_half[h] && rev_wr_parity),
        walk_wr_data[h*32+:27]
      };
    end
  end

  // Unclaimed pairs: read the pair list, then the first vertex's label.
  // A vertex that still holds a pair code sends the pair edge.
  // A read is offered with a queue entry kept for it and stays offered until
  // it is taken. The count in flight runs from the offer to the answer.
  assign pair_take = pair_ask_q && aux_ready_i;
  assign pair_raise = state_q == StTail && (!pair_ask_q || pair_take) &&
      32'(pair_next_q) + 32'(pair_take) < 32'(win_q.pairs) &&
      32'(queue_used_q) + 32'(pair_flight_q) < EdgeDepth;
  assign pair_back = nbr_valid_i && state_q == StTail;

  // A pair whose edge lies above the commit region is not looked at
  assign pair_read = aux_rsp_valid_i && state_q == StTail;
  assign pair_keep = pair_read && aux_rsp_i[$bits(vtx_t)-1-:LayerW] < LayerW'(win_q.commit_layers);
  assign pair_live = nbr_rsp_i.center.label[LabelW-1:3] == '1 && nbr_rsp_i.center.label[2:0] < 3'd6;

  always_comb begin
    unique case (nbr_rsp_i.tag[1:0])
      2'd0:    pair_slot = 3'd2;
      2'd1:    pair_slot = 3'd3;
      default: pair_slot = 3'd5;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pair_next_q <= '0;
      pair_flight_q <= '0;
      pair_ask_q <= 1'b0;
    end else if (begin_window) begin
      pair_next_q <= '0;
      pair_flight_q <= '0;
      pair_ask_q <= 1'b0;
    end else begin
      if (pair_take) pair_next_q <= pair_next_q + 1'b1;
      if (pair_raise) pair_ask_q <= 1'b1;
      else if (pair_take) pair_ask_q <= 1'b0;
      pair_flight_q <= pair_flight_q + RoomW'(pair_raise) - RoomW'(pair_back) -
          RoomW'(pair_read && !pair_keep);
    end
  end

  // Port sharing: the label walk and the pairs never run together, and the
  // search's lookups go ahead of the label walk's finds. A pair list entry
  // goes to the neighbourhood port in the cycle it arrives, because the
  // plane answers aux reads from a register.
  assign nbr_valid_o = (state_q == StTail) ? pair_keep : walk_nbr_valid;
  assign nbr_req_o = (state_q == StTail) ?
      '{vtx: vtx_t'(aux_rsp_i[$bits(vtx_t)-1:0]), tag: VpTagW'(aux_rsp_i[AuxDataW-1:AuxDataW-2])}
      : '{vtx: walk_nbr_vtx, tag: VpTagW'(walk_nbr_epoch)};
  assign aux_valid_o = (state_q == StTail) ? pair_ask_q : scan_aux_valid && state_q == StRun;
  assign aux_req_o = '{
          write: 1'b0,
          pair_list: state_q == StTail,
          index: (state_q == StTail) ? AuxIndexW'(pair_next_q) : AuxIndexW'(scan_aux_label),
          data: '0
      };
  assign uf_find_valid_o = walk_find_valid || scan_find_valid;
  assign uf_find_o = '{
          label: walk_find_valid ? walk_find_label : scan_find_label,
          tag: walk_find_valid ? WalkTag : ScanTag
      };

  // Edges in record order: a boundary edge at hand-over, the reverse pass,
  // then the pairs. Only committed edges are queued.
  always_comb begin
    cand_valid = 1'b0;
    cand = '0;
    if (hand_over && walk_odd && bound_found) begin
      cand_valid = 1'b1;
      cand = '{vtx: bound_vtx, slot: bound_slot, bound: 1'b1};
    end else if (rev_edge_valid) begin
      cand_valid = 1'b1;
      cand = '{vtx: rev_edge_vtx, slot: rev_edge_slot, bound: 1'b0};
    end else if (pair_back && pair_live) begin
      cand_valid = 1'b1;
      cand = '{vtx: nbr_rsp_i.vtx, slot: pair_slot, bound: 1'b0};
    end
    cand_up = cand;
    if (cand.slot == 3'd4 && !cand.bound) begin
      cand_up.vtx.t = cand.vtx.t - LayerW'(1);
      cand_up.slot  = 3'd5;
    end
  end

  assign end_push = state_q == StEnd && 32'(queue_used_q) < EdgeDepth;
  assign push = end_push || (cand_valid && cand_up.vtx.t < LayerW'(win_q.commit_layers));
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
    if (push) begin
      queue_q[queue_wr_q] <= cand_up;
      if (end_push) queue_q[queue_wr_q].slot <= SlotDone;
    end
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
      StRun:   phase_o = (!walk_busy && rev_busy) ? PhaseReverse : PhaseBfs;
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
  a_one_edge_source :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(
      {hand_over && walk_odd && bound_found, rev_edge_valid, pair_back && pair_live, end_push}
  ));
  a_banks_apart :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (walk_rd_en & rev_rd_en) == '0 && (walk_wr_en & rev_wr_en) == '0);
  a_one_find :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(walk_find_valid && state_q != StRun));
  a_no_write_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !active_o |-> !wr_valid_o && list_wr_en_o == '0);
  a_end_entry_zero :
  assert property (@(posedge clk_i) disable iff (!rst_ni) end_push |-> !cand_valid && cand == '0);
  a_window_fits :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      begin_window && grown_i.lost == LostNone |->
      32'(grown_i.labels) <= int'(Cfg.cluster_cap) && 32'(grown_i.pairs) <= int'(Cfg.pair_cap));
  a_pair_code_walk :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      state_q == StTail |-> !walk_busy && !rev_busy);
`endif

endmodule
