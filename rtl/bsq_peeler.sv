// Peeler of the decode engine. A scan of the commit layers finds the start
// vertex of every committed cluster in (t, y, x) order and queues it, while
// the walker searches one cluster breadth first and peels the cluster before
// it in reverse visit order. Committed edges stream out in record order, and
// the window ends with a done item that also starts the plane sweep.
module bsq_peeler
  import bsq_pkg::*;
#(
    parameter cfg_t Cfg = CfgDefault,
    parameter type grown_item_t = grown_t,
    parameter type find_req_t = uf_find_req_t,
    parameter type find_rsp_t = uf_find_rsp_t,
    parameter type query_t = ers_query_t,
    parameter type answer_t = ers_answer_t,
    parameter type edge_item_t = edge_t,
    localparam int unsigned VpWordW = vp_word_bits(Cfg),
    localparam int unsigned VpCols = vp_cols(Cfg),
    localparam int unsigned FrDepth = int'(Cfg.frontier_depth) / 4,
    localparam int unsigned FrAddrW = $clog2(FrDepth)
) (
    input  logic                                   clk_i,
    input  logic                                   rst_ni,
    input  logic                                   grown_valid_i,
    output logic                                   grown_ready_o,
    // The cluster count of the grown window is not needed here
    /* verilator lint_off UNUSEDSIGNAL */
    input  grown_item_t                            grown_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic        [VpBanks-1:0]              vp_rd_en_o,
    output logic        [VpBanks-1:0][VpAddrW-1:0] vp_rd_addr_o,
    input  logic        [VpBanks-1:0][VpWordW-1:0] vp_rd_data_i,
    output logic        [VpBanks-1:0]              vp_wr_en_o,
    output logic        [VpBanks-1:0][ VpCols-1:0] vp_wr_col_o,
    output logic        [VpBanks-1:0][VpAddrW-1:0] vp_wr_addr_o,
    output logic        [VpBanks-1:0][VpWordW-1:0] vp_wr_data_o,
    output logic                                   fr_rd_en_o,
    output logic        [FrAddrW-1:0]              fr_rd_addr_o,
    input  logic        [       63:0]              fr_rd_data_i,
    output logic                                   fr_wr_en_o,
    output logic        [FrAddrW-1:0]              fr_wr_addr_o,
    output logic        [       63:0]              fr_wr_data_o,
    output logic                                   uf_find_valid_o,
    input  logic                                   uf_find_ready_i,
    output find_req_t                              uf_find_o,
    input  logic                                   uf_find_rsp_valid_i,
    input  find_rsp_t                              uf_find_rsp_i,
    output logic                                   ers_q_valid_o,
    output query_t                                 ers_q_o,
    input  answer_t                                ers_a_i,
    output logic                                   edge_valid_o,
    input  logic                                   edge_ready_i,
    output edge_item_t                             edge_o,
    output logic                                   active_o,
    input  logic                                   abandoned_i,
    output logic                                   done_o,
    output logic                                   idle_o
);

  localparam int unsigned StartDepth = 8;
  localparam int unsigned EdgeDepth = 4;
  localparam int unsigned RoomW = $clog2(StartDepth + 1);
  localparam int unsigned EdgeCountW = $clog2(EdgeDepth + 1);
  localparam int unsigned EdgePtrW = $clog2(EdgeDepth);

  typedef enum logic [1:0] {
    StIdle,
    StRun,
    StEnd
  } state_e;

  // Window fields the peel uses
  typedef struct packed {
    logic [DistW-1:0]   distance;
    logic               basis;
    logic [WinLenW-1:0] num_layers;
    logic [WinLenW-1:0] commit_layers;
    logic               open_bottom;
    logic               open_top;
    logic [RoundW-1:0]  first_layer;
    logic [RoundW-1:0]  first_round;
    logic [WeightW-1:0] weight_space;
    logic [WeightW-1:0] weight_time;
  } geom_t;

  state_e state_q;
  lost_e lost_q;
  geom_t desc_q;
  logic begin_window;
  logic scan_start_q;

  // Scan to walker
  logic [RoomW-1:0] room;
  logic push;
  vtx_t push_vtx;
  label_t push_root;
  logic push_parity;
  logic push_single;
  logic push_pair;
  logic scan_done;
  logic walk_idle;

  // Find port, shared by the scan and the search
  logic scan_find_valid;
  find_req_t scan_find;
  logic walk_find_valid;
  find_req_t walk_find;
  logic find_hold_q;
  logic find_scan_q;
  logic find_to_scan;

  // Plane ports
  logic [VpBanks-1:0] walk_rd_en;
  logic [VpBanks-1:0][VpAddrW-1:0] walk_rd_addr;
  logic [VpBanks-1:0] scan_rd_en;
  logic [VpAddrW-1:0] scan_rd_addr;
  logic [VpBanks-1:0] write_may;
  logic [VpBanks-1:0][VpAddrW-1:0] write_addr;

  // Edge queue
  edge_item_t [EdgeDepth-1:0] edge_mem_q;
  logic [EdgePtrW-1:0] edge_rd_q;
  logic [EdgePtrW-1:0] edge_wr_q;
  logic [EdgeCountW-1:0] edge_count_q;
  logic [EdgeCountW-1:0] edge_free;
  logic walk_edge_valid;
  edge_item_t walk_edge;
  logic edge_push;
  logic edge_pop;
  edge_item_t edge_in;
  logic end_push;

  // Window sequencing
  assign begin_window = state_q == StIdle && grown_valid_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= StIdle;
      lost_q <= LostNone;
      scan_start_q <= 1'b0;
    end else begin
      scan_start_q <= begin_window && grown_i.lost == LostNone;
      unique case (state_q)
        StIdle: begin
          if (grown_valid_i) begin
            lost_q  <= grown_i.lost;
            state_q <= (grown_i.lost != LostNone) ? StEnd : StRun;
          end
        end
        StRun:   if (!scan_start_q && scan_done && walk_idle) state_q <= StEnd;
        StEnd:   if (end_push) state_q <= StIdle;
        default: state_q <= StIdle;
      endcase
    end
  end

  always_ff @(posedge clk_i) begin
    if (begin_window) begin
      desc_q <= '{
          distance: grown_i.desc.cfg.distance,
          basis: grown_i.desc.basis,
          num_layers: grown_i.desc.num_layers,
          commit_layers: grown_i.desc.commit_layers,
          open_bottom: grown_i.desc.open_bottom,
          open_top: grown_i.desc.open_top,
          first_layer: grown_i.desc.first_layer,
          first_round: grown_i.desc.first_round,
          weight_space: grown_i.desc.cfg.weight_space,
          weight_time: grown_i.desc.cfg.weight_time
      };
    end
  end

  // Scan
  bsq_peeler_scan #(
      .Cfg       (Cfg),
      .find_req_t(find_req_t),
      .find_rsp_t(find_rsp_t),
      .StartDepth(StartDepth)
  ) u_scan (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .start_i         (scan_start_q),
      .distance_i      (desc_q.distance),
      .commit_layers_i (desc_q.commit_layers),
      .bank_blocked_i  (write_may),
      .blocked_addr_i  (write_addr),
      .rd_en_o         (scan_rd_en),
      .rd_addr_o       (scan_rd_addr),
      .rd_data_i       (vp_rd_data_i),
      .find_valid_o    (scan_find_valid),
      .find_ready_i    (uf_find_ready_i && find_to_scan),
      .find_o          (scan_find),
      .find_rsp_valid_i(uf_find_rsp_valid_i),
      .find_rsp_i      (uf_find_rsp_i),
      .room_i          (room),
      .push_o          (push),
      .push_vtx_o      (push_vtx),
      .push_root_o     (push_root),
      .push_parity_o   (push_parity),
      .push_single_o   (push_single),
      .push_pair_o     (push_pair),
      .done_o          (scan_done)
  );

  // Search and reverse pass
  bsq_peeler_walk #(
      .Cfg        (Cfg),
      .find_req_t (find_req_t),
      .find_rsp_t (find_rsp_t),
      .query_t    (query_t),
      .answer_t   (answer_t),
      .edge_item_t(edge_item_t),
      .StartDepth (StartDepth),
      .EdgeDepth  (EdgeDepth)
  ) u_walk (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .clear_i         (begin_window),
      .distance_i      (desc_q.distance),
      .basis_i         (desc_q.basis),
      .num_layers_i    (desc_q.num_layers),
      .commit_layers_i (desc_q.commit_layers),
      .open_bottom_i   (desc_q.open_bottom),
      .open_top_i      (desc_q.open_top),
      .first_layer_i   (desc_q.first_layer),
      .first_round_i   (desc_q.first_round),
      .weight_space_i  (desc_q.weight_space),
      .weight_time_i   (desc_q.weight_time),
      .push_i          (push),
      .push_vtx_i      (push_vtx),
      .push_root_i     (push_root),
      .push_parity_i   (push_parity),
      .push_single_i   (push_single),
      .push_pair_i     (push_pair),
      .room_o          (room),
      .find_valid_o    (walk_find_valid),
      .find_ready_i    (uf_find_ready_i && !find_to_scan),
      .find_o          (walk_find),
      .find_rsp_valid_i(uf_find_rsp_valid_i),
      .find_rsp_i      (uf_find_rsp_i),
      .vp_rd_en_o      (walk_rd_en),
      .vp_rd_addr_o    (walk_rd_addr),
      .vp_rd_data_i    (vp_rd_data_i),
      .vp_wr_en_o      (vp_wr_en_o),
      .vp_wr_col_o     (vp_wr_col_o),
      .vp_wr_addr_o    (vp_wr_addr_o),
      .vp_wr_data_o    (vp_wr_data_o),
      .bank_taken_i    (scan_rd_en),
      .write_may_o     (write_may),
      .write_addr_o    (write_addr),
      .fr_rd_en_o      (fr_rd_en_o),
      .fr_rd_addr_o    (fr_rd_addr_o),
      .fr_rd_data_i    (fr_rd_data_i),
      .fr_wr_en_o      (fr_wr_en_o),
      .fr_wr_addr_o    (fr_wr_addr_o),
      .fr_wr_data_o    (fr_wr_data_o),
      .ers_q_valid_o   (ers_q_valid_o),
      .ers_q_o         (ers_q_o),
      .ers_a_i         (ers_a_i),
      .edge_valid_o    (walk_edge_valid),
      .edge_o          (walk_edge),
      .edge_free_i     (edge_free),
      .abandoned_i     (abandoned_i),
      .idle_o          (walk_idle)
  );

  // The search goes first on the find port, but a request that was not
  // taken stays on the port until it is
  assign find_to_scan = find_hold_q ? find_scan_q : !walk_find_valid;
  assign uf_find_valid_o = find_to_scan ? scan_find_valid : walk_find_valid;
  assign uf_find_o = find_to_scan ? scan_find : walk_find;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      find_hold_q <= 1'b0;
      find_scan_q <= 1'b0;
    end else begin
      find_hold_q <= uf_find_valid_o && !uf_find_ready_i;
      find_scan_q <= find_to_scan;
    end
  end

  // The scan reads first. The walker may ask for the same bank in the same
  // cycle, and then its step waits.
  for (genvar b = 0; b < VpBanks; b++) begin : g_read
    assign vp_rd_en_o[b]   = walk_rd_en[b] || scan_rd_en[b];
    assign vp_rd_addr_o[b] = scan_rd_en[b] ? scan_rd_addr : walk_rd_addr[b];
  end

  // Edge queue, with the done item last
  assign edge_free = EdgeCountW'(EdgeDepth) - edge_count_q;
  assign end_push  = state_q == StEnd && edge_count_q != EdgeCountW'(EdgeDepth);

  always_comb begin
    edge_push = walk_edge_valid;
    edge_in   = walk_edge;
    if (end_push) begin
      edge_push = 1'b1;
      edge_in = '0;
      edge_in.done = 1'b1;
      edge_in.lost = lost_q;
    end
  end

  assign edge_pop = edge_valid_o && edge_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      edge_rd_q <= '0;
      edge_wr_q <= '0;
      edge_count_q <= '0;
    end else begin
      if (edge_push) edge_wr_q <= edge_wr_q + 1'b1;
      if (edge_pop) edge_rd_q <= edge_rd_q + 1'b1;
      edge_count_q <= edge_count_q + EdgeCountW'(edge_push) - EdgeCountW'(edge_pop);
    end
  end

  always_ff @(posedge clk_i) begin
    if (edge_push) edge_mem_q[edge_wr_q] <= edge_in;
  end

  assign edge_valid_o = edge_count_q != '0;
  assign edge_o = edge_mem_q[edge_rd_q];
  assign grown_ready_o = state_q == StIdle;
  assign active_o = state_q != StIdle;
  assign done_o = end_push;
  assign idle_o = state_q == StIdle && edge_count_q == '0;

  // Assertions
`ifndef SYNTHESIS
  a_edge_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      edge_valid_o && !edge_ready_i |=> edge_valid_o && $stable(
      edge_o
  ));
  a_edge_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      edge_push |-> edge_count_q < EdgeCountW'(EdgeDepth) || edge_pop);
  a_one_edge_source :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(end_push && walk_edge_valid));
  a_no_write_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !active_o |-> vp_wr_en_o == '0 && !fr_wr_en_o);
`endif

endmodule
