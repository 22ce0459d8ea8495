// Boneset-QEC streaming union-find decoder.
// Syndrome rounds come in compressed on s_axis and are kept in per-basis
// rings. The window controller hands one window at a time to the engine,
// which extracts its defects into the vertex plane, predecodes, grows and
// peels, and the frame accumulator sends each window's record out on m_axis.
// Registers sit on APB4.
module bsq_decoder
  import bsq_pkg::*;
#(
    parameter cfg_t Cfg = CfgDefault
) (
    input  logic        clk,
    input  logic        rst_n,
    // Syndrome stream
    input  logic        s_axis_tvalid,
    output logic        s_axis_tready,
    input  logic [63:0] s_axis_tdata,
    input  logic        s_axis_tlast,
    input  logic [ 3:0] s_axis_tuser,
    // Record stream
    output logic        m_axis_tvalid,
    input  logic        m_axis_tready,
    output logic [63:0] m_axis_tdata,
    output logic        m_axis_tlast,
    // APB4
    input  logic        psel,
    input  logic        penable,
    input  logic        pwrite,
    input  logic [11:0] paddr,
    input  logic [31:0] pwdata,
    input  logic [ 3:0] pstrb,
    input  logic [ 2:0] pprot,
    output logic [31:0] prdata,
    output logic        pready,
    output logic        pslverr,
    output logic        irq
);

  localparam int unsigned ListAddrW = $clog2(list_bank_depth(Cfg));

  // Reset
  logic rst_sync_n;

  bsq_reset_sync u_reset_sync (
      .clk_i (clk),
      .rst_ni(rst_n),
      .rst_no(rst_sync_n)
  );

  // Registers and shared status
  sess_cfg_t                                       reg_cfg;
  logic          [            15:0]                latency_bound;
  logic          [       TimeW-1:0]                now;
  logic                                            init_done;
  logic                                            session_open;
  logic                                            engine_busy;
  logic                                            engine_idle;
  event_t                                          ev_ingress;
  event_t                                          ev_window_ctrl;
  event_t                                          ev_extractor;
  event_t                                          ev_growth;
  event_t                                          ev_frame_acc;
  event_t                                          ev_all;

  // Ingress to window store and controller
  logic                                            begin_valid;
  logic                                            begin_ready;
  round_begin_t                                    round_begin;
  logic                                            word_valid;
  logic                                            word_ready;
  ev_word_t                                        word;
  logic                                            ers_word_valid;
  ers_word_t                                       ers_word;
  logic                                            store_begin_valid;
  logic                                            round_valid;
  logic                                            round_ready;
  round_evt_t                                      round_evt;

  // Window controller and scheduler
  logic          [             1:0]                cand_valid;
  logic          [             1:0][    TimeW-1:0] cand_time;
  logic                                            grant_valid;
  logic                                            grant_basis;
  logic                                            start;
  win_desc_t                                       window_desc;
  logic                                            load_done;
  logic                                            load_abort;
  logic                                            reshape;
  logic                                            stored_valid;
  logic          [      RoundW-1:0]                stored_round;
  logic                                            record_start;
  logic                                            engine_abandon;
  logic                                            engine_abandoned;
  logic                                            window_erased;
  logic                                            lost_valid;
  logic                                            lost_ready;

  // Load path
  logic                                            store_word_valid;
  logic                                            store_word_ready;
  store_word_t                                     store_word;
  logic                                            item_valid;
  logic                                            item_ready;
  load_item_t                                      item;
  logic                                            pd_in_valid;
  logic                                            pd_in_ready;
  load_item_t                                      pd_in;
  logic                                            pd_out_valid;
  logic                                            pd_out_ready;
  pd_item_t                                        pd_out;

  // Vertex plane: one port shared by the predecoder, growth engine and peeler
  logic                                            geom_valid;
  vp_geom_t                                        geom;
  logic                                            nbr_valid;
  vp_nbr_req_t                                     nbr_req;
  logic                                            nbr_rsp_valid;
  vp_nbr_rsp_t                                     nbr_rsp;
  logic                                            pd_nbr_valid;
  vp_nbr_req_t                                     pd_nbr_req;
  logic                                            grow_nbr_valid;
  vp_nbr_req_t                                     grow_nbr_req;
  logic                                            peel_nbr_valid;
  vp_nbr_req_t                                     peel_nbr_req;
  logic                                            pd_rsp_valid;
  logic                                            grow_rsp_valid;
  logic                                            peel_rsp_valid;
  logic                                            wr_valid;
  vp_wr_t                                          wr;
  logic                                            grow_wr_valid;
  vp_wr_t                                          grow_wr;
  logic                                            load_wr_valid;
  vp_wr_t                                          load_wr;
  logic                                            peel_wr_valid;
  vp_wr_t                                          peel_wr;
  logic                                            aux_valid;
  logic                                            aux_ready;
  vp_aux_req_t                                     aux_req;
  logic                                            aux_rsp_valid;
  logic          [    AuxDataW-1:0]                aux_rsp;
  logic                                            grow_aux_valid;
  vp_aux_req_t                                     grow_aux_req;
  logic                                            peel_aux_valid;
  vp_aux_req_t                                     peel_aux_req;
  logic                                            sweep_busy;
  logic                                            engine_sweep;
  logic          [        LayerW:0]                clear_layers;
  logic                                            engine_item_valid;
  logic                                            engine_item_ready;
  logic                                            sweep_start;

  // Frontier and search list banks
  logic          [   ListBanks-1:0]                list_rd_en;
  logic          [   ListBanks-1:0][ListAddrW-1:0] list_rd_addr;
  logic          [   ListBanks-1:0][ListWordW-1:0] list_rd_data;
  logic          [   ListBanks-1:0]                list_wr_en;
  logic          [   ListBanks-1:0][ListAddrW-1:0] list_wr_addr;
  logic          [   ListBanks-1:0][ListWordW-1:0] list_wr_data;
  logic          [   ListBanks-1:0][ListWordW-1:0] list_wr_mask;
  logic          [   ListBanks-1:0]                grow_list_rd_en;
  logic          [   ListBanks-1:0][ListAddrW-1:0] grow_list_rd_addr;
  logic          [   ListBanks-1:0]                grow_list_wr_en;
  logic          [   ListBanks-1:0][ListAddrW-1:0] grow_list_wr_addr;
  logic          [   ListBanks-1:0][ListWordW-1:0] grow_list_wr_data;
  logic          [   ListBanks-1:0][ListWordW-1:0] grow_list_wr_mask;
  logic          [   ListBanks-1:0]                peel_list_rd_en;
  logic          [   ListBanks-1:0][ListAddrW-1:0] peel_list_rd_addr;
  logic          [   ListBanks-1:0]                peel_list_wr_en;
  logic          [   ListBanks-1:0][ListAddrW-1:0] peel_list_wr_addr;
  logic          [   ListBanks-1:0][ListWordW-1:0] peel_list_wr_data;
  logic          [   ListBanks-1:0][ListWordW-1:0] peel_list_wr_mask;

  // Cluster table ports
  logic                                            uf_clear;
  logic                                            uf_alloc_valid;
  logic                                            uf_alloc_ready;
  uf_alloc_req_t                                   uf_alloc_req;
  logic                                            uf_alloc_rsp_valid;
  uf_alloc_rsp_t                                   uf_alloc_rsp;
  logic          [             1:0]                uf_find_valid;
  logic          [             1:0]                uf_find_ready;
  uf_find_req_t  [             1:0]                uf_find_req;
  logic          [             1:0]                uf_find_rsp_valid;
  uf_find_rsp_t  [             1:0]                uf_find_rsp;
  logic                                            uf_merge_valid;
  logic                                            uf_merge_ready;
  uf_merge_req_t                                   uf_merge_req;
  logic                                            uf_merge_rsp_valid;
  uf_merge_rsp_t                                   uf_merge_rsp;
  logic                                            uf_update_valid;
  logic                                            uf_update_ready;
  uf_update_t                                      uf_update;
  logic          [ClusterSizeW-1:0]                uf_active_count;
  logic                                            uf_peel_find_valid;
  logic                                            uf_peel_find_ready;
  uf_find_req_t                                    uf_peel_find_req;
  logic                                            uf_peel_find_rsp_valid;
  uf_find_rsp_t                                    uf_peel_find_rsp;

  // Erasure queries
  logic                                            grow_ers_q_valid;
  ers_query_t                                      grow_ers_q;
  logic                                            peel_ers_q_valid;
  ers_query_t                                      peel_ers_q;
  logic                                            ers_q_valid;
  ers_query_t                                      ers_q;
  ers_answer_t                                     ers_a;

  // Engine back end
  logic                                            grown_valid;
  logic                                            grown_ready;
  grown_t                                          grown;
  logic                                            peel_active;
  logic                                            peel_done;
  logic                                            edge_valid;
  logic                                            edge_ready;
  edge_t                                           edge_item;
  logic                                            carry_valid;
  carry_word_t                                     carry;
  logic                                            retire_valid;
  retire_t                                         retire;
  engine_phase_e                                   growth_phase;
  engine_phase_e                                   peel_phase;
  logic                                            idle_store;
  logic                                            idle_predecoder;
  logic                                            idle_extractor;
  logic                                            idle_growth;
  logic                                            idle_peeler;
  logic                                            idle_frame_acc;

  // Registers
  bsq_regs #(
      .Cfg(Cfg)
  ) u_regs (
      .clk_i          (clk),
      .rst_ni         (rst_sync_n),
      .psel_i         (psel),
      .penable_i      (penable),
      .pwrite_i       (pwrite),
      .paddr_i        (paddr),
      .pwdata_i       (pwdata),
      .pstrb_i        (pstrb),
      .pprot_i        (pprot),
      .prdata_o       (prdata),
      .pready_o       (pready),
      .pslverr_o      (pslverr),
      .reg_cfg_o      (reg_cfg),
      .latency_bound_o(latency_bound),
      .event_i        (ev_all),
      .retire_valid_i (retire_valid),
      .retire_i       (retire),
      .session_open_i (session_open),
      .engine_busy_i  (engine_busy),
      .irq_o          (irq)
  );

  // Ingress
  bsq_ingress #(
      .Cfg(Cfg)
  ) u_ingress (
      .clk_i           (clk),
      .rst_ni          (rst_sync_n),
      .init_done_i     (init_done),
      .now_i           (now),
      .reg_cfg_i       (reg_cfg),
      .s_tvalid_i      (s_axis_tvalid),
      .s_tready_o      (s_axis_tready),
      .s_tdata_i       (s_axis_tdata),
      .s_tlast_i       (s_axis_tlast),
      .s_tuser_i       (s_axis_tuser),
      .begin_valid_o   (begin_valid),
      .begin_ready_i   (begin_ready),
      .begin_o         (round_begin),
      .word_valid_o    (word_valid),
      .word_ready_i    (word_ready),
      .word_o          (word),
      .ers_word_valid_o(ers_word_valid),
      .ers_word_o      (ers_word),
      .round_valid_o   (round_valid),
      .round_ready_i   (round_ready),
      .round_o         (round_evt),
      .session_open_o  (session_open),
      .event_o         (ev_ingress)
  );

  // Window store with the event and erasure rings
  bsq_window_store #(
      .Cfg(Cfg)
  ) u_window_store (
      .clk_i           (clk),
      .rst_ni          (rst_sync_n),
      .word_valid_i    (word_valid),
      .word_ready_o    (word_ready),
      .word_i          (word),
      .begin_valid_i   (store_begin_valid),
      .begin_i         (round_begin),
      .ers_word_valid_i(ers_word_valid),
      .ers_word_i      (ers_word),
      .stored_valid_i  (stored_valid),
      .stored_round_i  (stored_round),
      .start_i         (start),
      .start_desc_i    (window_desc),
      .load_abort_i    (load_abort),
      .load_done_o     (load_done),
      .out_valid_o     (store_word_valid),
      .out_ready_i     (store_word_ready),
      .out_o           (store_word),
      .carry_valid_i   (carry_valid),
      .carry_i         (carry),
      .ers_q_valid_i   (ers_q_valid),
      .ers_q_i         (ers_q),
      .ers_a_o         (ers_a),
      .erased_o        (window_erased),
      .idle_o          (idle_store)
  );

  // Window controller
  bsq_window_ctrl #(
      .Cfg(Cfg)
  ) u_window_ctrl (
      .clk_i         (clk),
      .rst_ni        (rst_sync_n),
      .now_o         (now),
      .init_done_i   (init_done),
      .begin_valid_i (begin_valid),
      .begin_ready_o (begin_ready),
      .begin_i       (round_begin),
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
      .desc_o        (window_desc),
      .load_abort_o  (load_abort),
      .reshape_o     (reshape),
      .load_done_i   (load_done),
      .record_start_o(record_start),
      .abandon_o     (engine_abandon),
      .erased_i      (window_erased),
      .lost_valid_o  (lost_valid),
      .lost_ready_i  (lost_ready),
      .retire_valid_i(retire_valid),
      .retire_i      (retire),
      .engine_busy_o (engine_busy),
      .event_o       (ev_window_ctrl)
  );

  // Basis scheduler
  bsq_basis_sched u_basis_sched (
      .clk_i        (clk),
      .rst_ni       (rst_sync_n),
      .cand_valid_i (cand_valid),
      .cand_time_i  (cand_time),
      .engine_idle_i(engine_idle),
      .grant_valid_o(grant_valid),
      .grant_basis_o(grant_basis)
  );

  // Defect extractor
  bsq_defect_extractor #(
      .Cfg(Cfg)
  ) u_defect_extractor (
      .clk_i       (clk),
      .rst_ni      (rst_sync_n),
      .start_i     (start),
      .start_desc_i(window_desc),
      .reshape_i   (reshape),
      .load_abort_i(load_abort),
      .word_valid_i(store_word_valid),
      .word_ready_o(store_word_ready),
      .word_i      (store_word),
      .item_valid_o(item_valid),
      .item_ready_i(item_ready),
      .item_o      (item),
      .idle_o      (idle_extractor),
      .event_o     (ev_extractor)
  );

  // Predecoder, left out at build time when not configured
  if (Cfg.predecode) begin : g_predecoder
    bsq_predecoder #(
        .Cfg(Cfg)
    ) u_predecoder (
        .clk_i       (clk),
        .rst_ni      (rst_sync_n),
        .geom_valid_i(geom_valid),
        .geom_i      (geom),
        .flush_i     (load_abort),
        .in_valid_i  (pd_in_valid),
        .in_ready_o  (pd_in_ready),
        .in_item_i   (pd_in),
        .out_valid_o (pd_out_valid),
        .out_ready_i (pd_out_ready),
        .out_item_o  (pd_out),
        .nbr_valid_o (pd_nbr_valid),
        .nbr_req_o   (pd_nbr_req),
        .nbr_valid_i (pd_rsp_valid),
        .nbr_rsp_i   (nbr_rsp),
        .idle_o      (idle_predecoder)
    );
  end else begin : g_no_predecoder
    assign pd_in_ready     = 1'b0;
    assign pd_out_valid    = 1'b0;
    assign pd_out          = '0;
    assign pd_nbr_valid    = 1'b0;
    assign pd_nbr_req      = '0;
    assign idle_predecoder = 1'b1;
    logic unused_pd;
    assign unused_pd = ^{pd_in_valid, pd_in, pd_out_ready, pd_rsp_valid};
  end

  // Plane port, list banks, erasure queries and the gates between units
  bsq_plane_port #(
      .Cfg(Cfg)
  ) u_plane_port (
      .clk_i                 (clk),
      .rst_ni                (rst_sync_n),
      .predecoder_nbr_valid_i(pd_nbr_valid),
      .predecoder_nbr_req_i  (pd_nbr_req),
      .growth_nbr_valid_i    (grow_nbr_valid),
      .growth_nbr_req_i      (grow_nbr_req),
      .peeler_nbr_valid_i    (peel_nbr_valid),
      .peeler_nbr_req_i      (peel_nbr_req),
      .plane_nbr_valid_o     (nbr_valid),
      .plane_nbr_req_o       (nbr_req),
      .plane_rsp_valid_i     (nbr_rsp_valid),
      .predecoder_rsp_valid_o(pd_rsp_valid),
      .growth_rsp_valid_o    (grow_rsp_valid),
      .peeler_rsp_valid_o    (peel_rsp_valid),
      .growth_wr_valid_i     (grow_wr_valid),
      .growth_wr_i           (grow_wr),
      .peeler_wr_valid_i     (peel_wr_valid),
      .peeler_wr_i           (peel_wr),
      .plane_wr_valid_o      (wr_valid),
      .plane_wr_o            (wr),
      .growth_aux_valid_i    (grow_aux_valid),
      .growth_aux_req_i      (grow_aux_req),
      .peeler_aux_valid_i    (peel_aux_valid),
      .peeler_aux_req_i      (peel_aux_req),
      .plane_aux_valid_o     (aux_valid),
      .plane_aux_req_o       (aux_req),
      .peel_active_i         (peel_active),
      .growth_list_rd_en_i   (grow_list_rd_en),
      .growth_list_rd_addr_i (grow_list_rd_addr),
      .growth_list_wr_en_i   (grow_list_wr_en),
      .growth_list_wr_addr_i (grow_list_wr_addr),
      .growth_list_wr_data_i (grow_list_wr_data),
      .growth_list_wr_mask_i (grow_list_wr_mask),
      .peeler_list_rd_en_i   (peel_list_rd_en),
      .peeler_list_rd_addr_i (peel_list_rd_addr),
      .peeler_list_wr_en_i   (peel_list_wr_en),
      .peeler_list_wr_addr_i (peel_list_wr_addr),
      .peeler_list_wr_data_i (peel_list_wr_data),
      .peeler_list_wr_mask_i (peel_list_wr_mask),
      .plane_list_rd_en_o    (list_rd_en),
      .plane_list_rd_addr_o  (list_rd_addr),
      .plane_list_wr_en_o    (list_wr_en),
      .plane_list_wr_addr_o  (list_wr_addr),
      .plane_list_wr_data_o  (list_wr_data),
      .plane_list_wr_mask_o  (list_wr_mask),
      .growth_ers_q_valid_i  (grow_ers_q_valid),
      .growth_ers_q_i        (grow_ers_q),
      .peeler_ers_q_valid_i  (peel_ers_q_valid),
      .peeler_ers_q_i        (peel_ers_q),
      .store_ers_q_valid_o   (ers_q_valid),
      .store_ers_q_o         (ers_q),
      .peeler_done_i         (peel_done),
      .growth_sweep_i        (engine_sweep),
      .plane_sweep_start_o   (sweep_start),
      .clear_layers_i        (clear_layers),
      .item_valid_i          (item_valid),
      .item_ready_o          (item_ready),
      .item_layer_i          (item.vtx.t),
      .growth_item_valid_o   (engine_item_valid),
      .growth_item_ready_i   (engine_item_ready),
      .begin_valid_i         (begin_valid),
      .begin_ready_i         (begin_ready),
      .store_begin_valid_o   (store_begin_valid),
      .init_done_i           (init_done),
      .store_idle_i          (idle_store),
      .predecoder_idle_i     (idle_predecoder),
      .extractor_idle_i      (idle_extractor),
      .growth_idle_i         (idle_growth),
      .peeler_idle_i         (idle_peeler),
      .frame_idle_i          (idle_frame_acc),
      .engine_idle_o         (engine_idle),
      .ingress_event_i       (ev_ingress),
      .controller_event_i    (ev_window_ctrl),
      .extractor_event_i     (ev_extractor),
      .growth_event_i        (ev_growth),
      .frame_event_i         (ev_frame_acc),
      .register_event_o      (ev_all)
  );

  // Vertex plane with the list banks
  bsq_vertex_plane #(
      .Cfg(Cfg)
  ) u_vertex_plane (
      .clk_i          (clk),
      .rst_ni         (rst_sync_n),
      .geom_valid_i   (geom_valid),
      .geom_i         (geom),
      .reshape_i      (reshape),
      .nbr_valid_i    (nbr_valid),
      .nbr_req_i      (nbr_req),
      .nbr_valid_o    (nbr_rsp_valid),
      .nbr_rsp_o      (nbr_rsp),
      .wr_valid_i     (wr_valid),
      .wr_i           (wr),
      .load_wr_valid_i(load_wr_valid),
      .load_wr_i      (load_wr),
      .aux_valid_i    (aux_valid),
      .aux_ready_o    (aux_ready),
      .aux_req_i      (aux_req),
      .aux_rsp_valid_o(aux_rsp_valid),
      .aux_rsp_o      (aux_rsp),
      .list_rd_en_i   (list_rd_en),
      .list_rd_addr_i (list_rd_addr),
      .list_rd_data_o (list_rd_data),
      .list_wr_en_i   (list_wr_en),
      .list_wr_addr_i (list_wr_addr),
      .list_wr_data_i (list_wr_data),
      .list_wr_mask_i (list_wr_mask),
      .sweep_start_i  (sweep_start),
      .sweep_busy_o   (sweep_busy),
      .clear_layers_o (clear_layers),
      .init_done_o    (init_done)
  );

  // Growth engine
  bsq_growth_engine #(
      .Cfg(Cfg)
  ) u_growth_engine (
      .clk_i               (clk),
      .rst_ni              (rst_sync_n),
      .start_i             (start),
      .start_desc_i        (window_desc),
      .reshape_i           (reshape),
      .load_abort_i        (load_abort),
      .abandoned_i         (engine_abandoned),
      .item_valid_i        (engine_item_valid),
      .item_ready_o        (engine_item_ready),
      .item_i              (item),
      .pd_in_valid_o       (pd_in_valid),
      .pd_in_ready_i       (pd_in_ready),
      .pd_in_o             (pd_in),
      .pd_out_valid_i      (pd_out_valid),
      .pd_out_ready_o      (pd_out_ready),
      .pd_out_i            (pd_out),
      .geom_valid_o        (geom_valid),
      .geom_o              (geom),
      .nbr_valid_o         (grow_nbr_valid),
      .nbr_req_o           (grow_nbr_req),
      .nbr_valid_i         (grow_rsp_valid),
      .nbr_rsp_i           (nbr_rsp),
      .wr_valid_o          (grow_wr_valid),
      .wr_o                (grow_wr),
      .load_wr_valid_o     (load_wr_valid),
      .load_wr_o           (load_wr),
      .aux_valid_o         (grow_aux_valid),
      .aux_ready_i         (aux_ready),
      .aux_req_o           (grow_aux_req),
      .sweep_start_o       (engine_sweep),
      .sweep_busy_i        (sweep_busy),
      .list_rd_en_o        (grow_list_rd_en),
      .list_rd_addr_o      (grow_list_rd_addr),
      .list_rd_data_i      (list_rd_data),
      .list_wr_en_o        (grow_list_wr_en),
      .list_wr_addr_o      (grow_list_wr_addr),
      .list_wr_data_o      (grow_list_wr_data),
      .list_wr_mask_o      (grow_list_wr_mask),
      .uf_clear_o          (uf_clear),
      .uf_alloc_valid_o    (uf_alloc_valid),
      .uf_alloc_ready_i    (uf_alloc_ready),
      .uf_alloc_o          (uf_alloc_req),
      .uf_alloc_rsp_valid_i(uf_alloc_rsp_valid),
      .uf_alloc_rsp_i      (uf_alloc_rsp),
      .uf_find_valid_o     (uf_find_valid),
      .uf_find_ready_i     (uf_find_ready),
      .uf_find_o           (uf_find_req),
      .uf_find_rsp_valid_i (uf_find_rsp_valid),
      .uf_find_rsp_i       (uf_find_rsp),
      .uf_merge_valid_o    (uf_merge_valid),
      .uf_merge_ready_i    (uf_merge_ready),
      .uf_merge_o          (uf_merge_req),
      .uf_merge_rsp_valid_i(uf_merge_rsp_valid),
      .uf_merge_rsp_i      (uf_merge_rsp),
      .uf_update_valid_o   (uf_update_valid),
      .uf_update_ready_i   (uf_update_ready),
      .uf_update_o         (uf_update),
      .uf_active_count_i   (uf_active_count),
      .ers_q_valid_o       (grow_ers_q_valid),
      .ers_q_o             (grow_ers_q),
      .ers_a_i             (ers_a),
      .grown_valid_o       (grown_valid),
      .grown_ready_i       (grown_ready),
      .grown_o             (grown),
      .phase_o             (growth_phase),
      .idle_o              (idle_growth),
      .event_o             (ev_growth)
  );

  // Cluster table
  bsq_uf_table #(
      .Cfg(Cfg)
  ) u_uf_table (
      .clk_i                (clk),
      .rst_ni               (rst_sync_n),
      .clear_i              (uf_clear),
      .alloc_valid_i        (uf_alloc_valid),
      .alloc_ready_o        (uf_alloc_ready),
      .alloc_i              (uf_alloc_req),
      .alloc_rsp_valid_o    (uf_alloc_rsp_valid),
      .alloc_rsp_o          (uf_alloc_rsp),
      .find_valid_i         (uf_find_valid),
      .find_ready_o         (uf_find_ready),
      .find_i               (uf_find_req),
      .find_rsp_valid_o     (uf_find_rsp_valid),
      .find_rsp_o           (uf_find_rsp),
      .merge_valid_i        (uf_merge_valid),
      .merge_ready_o        (uf_merge_ready),
      .merge_i              (uf_merge_req),
      .merge_rsp_valid_o    (uf_merge_rsp_valid),
      .merge_rsp_o          (uf_merge_rsp),
      .update_valid_i       (uf_update_valid),
      .update_ready_o       (uf_update_ready),
      .update_i             (uf_update),
      .peel_find_valid_i    (uf_peel_find_valid),
      .peel_find_ready_o    (uf_peel_find_ready),
      .peel_find_i          (uf_peel_find_req),
      .peel_find_rsp_valid_o(uf_peel_find_rsp_valid),
      .peel_find_rsp_o      (uf_peel_find_rsp),
      .active_count_o       (uf_active_count)
  );

  // Peeler
  bsq_peeler #(
      .Cfg(Cfg)
  ) u_peeler (
      .clk_i              (clk),
      .rst_ni             (rst_sync_n),
      .grown_valid_i      (grown_valid),
      .grown_ready_o      (grown_ready),
      .grown_i            (grown),
      .nbr_valid_o        (peel_nbr_valid),
      .nbr_req_o          (peel_nbr_req),
      .nbr_valid_i        (peel_rsp_valid),
      .nbr_rsp_i          (nbr_rsp),
      .wr_valid_o         (peel_wr_valid),
      .wr_o               (peel_wr),
      .aux_valid_o        (peel_aux_valid),
      .aux_ready_i        (aux_ready),
      .aux_req_o          (peel_aux_req),
      .aux_rsp_valid_i    (aux_rsp_valid),
      .aux_rsp_i          (aux_rsp),
      .list_rd_en_o       (peel_list_rd_en),
      .list_rd_addr_o     (peel_list_rd_addr),
      .list_rd_data_i     (list_rd_data),
      .list_wr_en_o       (peel_list_wr_en),
      .list_wr_addr_o     (peel_list_wr_addr),
      .list_wr_data_o     (peel_list_wr_data),
      .list_wr_mask_o     (peel_list_wr_mask),
      .uf_find_valid_o    (uf_peel_find_valid),
      .uf_find_ready_i    (uf_peel_find_ready),
      .uf_find_o          (uf_peel_find_req),
      .uf_find_rsp_valid_i(uf_peel_find_rsp_valid),
      .uf_find_rsp_i      (uf_peel_find_rsp),
      .ers_q_valid_o      (peel_ers_q_valid),
      .ers_q_o            (peel_ers_q),
      .ers_a_i            (ers_a),
      .edge_valid_o       (edge_valid),
      .edge_ready_i       (edge_ready),
      .edge_o             (edge_item),
      .active_o           (peel_active),
      .abandoned_i        (engine_abandoned),
      .done_o             (peel_done),
      .idle_o             (idle_peeler),
      .phase_o            (peel_phase)
  );

  // Engine phase, read only by the testbench: one of the two is always idle
  /* verilator lint_off UNUSEDSIGNAL */
  engine_phase_e engine_phase;
  /* verilator lint_on UNUSEDSIGNAL */
  assign engine_phase = engine_phase_e'(growth_phase | peel_phase);

  // Frame accumulator and record source
  bsq_frame_acc #(
      .Cfg(Cfg)
  ) u_frame_acc (
      .clk_i          (clk),
      .rst_ni         (rst_sync_n),
      .now_i          (now),
      .latency_bound_i(latency_bound),
      .start_i        (record_start),
      .desc_i         (window_desc),
      .lost_valid_i   (lost_valid),
      .lost_ready_o   (lost_ready),
      .abandon_i      (engine_abandon),
      .abandoned_o    (engine_abandoned),
      .edge_valid_i   (edge_valid),
      .edge_ready_o   (edge_ready),
      .edge_i         (edge_item),
      .m_tvalid_o     (m_axis_tvalid),
      .m_tready_i     (m_axis_tready),
      .m_tdata_o      (m_axis_tdata),
      .m_tlast_o      (m_axis_tlast),
      .carry_valid_o  (carry_valid),
      .carry_o        (carry),
      .retire_valid_o (retire_valid),
      .retire_o       (retire),
      .idle_o         (idle_frame_acc),
      .event_o        (ev_frame_acc)
  );

  // Assertions
`ifndef SYNTHESIS
  property p_m_axis_hold;
    @(posedge clk) disable iff (!rst_sync_n)
        m_axis_tvalid && !m_axis_tready |=> m_axis_tvalid && $stable(
        m_axis_tdata
    ) && $stable(
        m_axis_tlast
    );
  endproperty
  property p_no_ready_in_reset;
    @(posedge clk) !rst_sync_n |-> !s_axis_tready && !m_axis_tvalid;
  endproperty

  a_m_axis_hold :
  assert property (p_m_axis_hold);
  a_no_ready_in_reset :
  assert property (p_no_ready_in_reset);
  a_start_when_idle :
  assert property (@(posedge clk) disable iff (!rst_sync_n) start |-> engine_idle);
  a_one_phase :
  assert property (@(posedge clk) disable iff (!rst_sync_n)
      growth_phase == PhaseIdle || peel_phase == PhaseIdle);
`endif

endmodule
