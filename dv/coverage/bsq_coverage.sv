// Functional coverage of the decoder top, bound into bsq_decoder
module bsq_coverage
  import bsq_pkg::*;
(
    input logic                      clk,
    input logic                      rst_n,
    // Record stream
    input logic                      m_axis_tvalid,
    input logic                      m_axis_tready,
    input logic          [     63:0] m_axis_tdata,
    input logic                      m_axis_tlast,
    // Engine
    input engine_phase_e             engine_phase,
    input logic                      start,
    input logic                      early_start,
    input logic                      load_abort,
    input logic                      early_match,
    input win_desc_t                 window_desc,
    input logic                      record_start,
    input logic                      window_erased,
    input logic                      edge_valid,
    input logic                      edge_ready,
    input edge_t                     edge_item,
    input logic                      uf_alloc_rsp_valid,
    input uf_alloc_rsp_t             uf_alloc_rsp,
    // Rounds and sessions
    input logic                      begin_valid,
    input logic                      begin_ready,
    input round_begin_t              round_begin,
    input logic                      ers_word_valid,
    input ers_word_t                 ers_word,
    input logic          [DistW-1:0] ingress_distance,
    input logic                      round_take,
    input round_evt_t                round_evt,
    input logic                      queue_waiting,
    input sess_cfg_t                 session_cfg
);

  localparam int unsigned HeaderTypeBit = 62;
  localparam int unsigned HeaderBasisBit = 61;
  localparam int unsigned HeaderLayersLow = 53;
  localparam int unsigned StatusReasonLow = 4;

  typedef enum logic [1:0] {
    KindWindow,
    KindLost,
    KindEmptyFinal,
    KindCutShort
  } record_kind_e;

  typedef enum logic [1:0] {
    BeatHeader,
    BeatBody,
    BeatStatus
  } beat_e;

  typedef enum logic [1:0] {
    LoadCold,
    LoadEarly,
    LoadEarlyReady,
    LoadAborted
  } load_e;

  typedef enum logic [2:0] {
    CornerSeam,
    CornerFinalRound,
    CornerTableFull,
    CornerClusterLost,
    CornerDistanceQueued,
    CornerErasureRow
  } corner_e;

  // Record parse
  logic                header_seen_q;
  logic         [63:0] header_q;
  lost_e               reason;
  logic                status_beat;
  beat_e               beat;
  record_kind_e        record_kind;

  assign status_beat = m_axis_tvalid && m_axis_tlast;
  assign beat = !header_seen_q ? BeatHeader : (m_axis_tlast ? BeatStatus : BeatBody);
  assign reason = lost_e'(m_axis_tdata[StatusReasonLow+:4]);

  always_comb begin
    if (header_q[HeaderTypeBit+:2] == 2'(RecLost)) record_kind = KindLost;
    else if (m_axis_tdata[0]) record_kind = KindCutShort;
    else if (header_q[HeaderLayersLow+:WinLenW] == '0) record_kind = KindEmptyFinal;
    else record_kind = KindWindow;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      header_seen_q <= 1'b0;
    end else if (m_axis_tvalid && m_axis_tready) begin
      header_seen_q <= !m_axis_tlast;
    end
  end

  always_ff @(posedge clk) begin
    if (m_axis_tvalid && m_axis_tready && !header_seen_q) header_q <= m_axis_tdata;
  end

  covergroup cg_record;
    cp_kind: coverpoint record_kind {
      bins window = {KindWindow};
      bins lost = {KindLost};
      bins empty_final = {KindEmptyFinal};
      bins cut_short = {KindCutShort};
    }
    cp_basis: coverpoint header_q[HeaderBasisBit] {bins x = {1'b0}; bins z = {1'b1};}
    cp_reason: coverpoint reason iff (m_axis_tdata[0]) {
      bins malformed = {LostMalformed};
      bins clusters = {LostClusters};
      bins frontier = {LostFrontier};
      bins ring_guard = {LostRingGuard};
      bins queue = {LostQueue};
    }
    x_kind_basis: cross cp_kind, cp_basis;
  endgroup

  covergroup cg_backpressure;
    cp_beat: coverpoint beat {
      bins header = {BeatHeader}; bins body = {BeatBody}; bins status = {BeatStatus};
    }
  endgroup

  // Windows as the engine takes them
  load_e load;

  always_comb begin
    if (load_abort) load = LoadAborted;
    else if (early_match) load = LoadEarlyReady;
    else if (early_start) load = LoadEarly;
    else load = LoadCold;
  end

  covergroup cg_window;
    cp_distance: coverpoint window_desc.cfg.distance {bins d[] = {3, 5, 7, 9, 11, 13, 15, 17};}
    cp_basis: coverpoint window_desc.basis {bins x = {1'b0}; bins z = {1'b1};}
    cp_erased: coverpoint window_erased {bins plain = {1'b0}; bins erased = {1'b1};}
    x_distance_basis: cross cp_distance, cp_basis;
  endgroup

  covergroup cg_load;
    cp_load: coverpoint load {
      bins cold = {LoadCold};
      bins early = {LoadEarly};
      bins early_ready = {LoadEarlyReady};
      bins early_aborted = {LoadAborted};
    }
  endgroup

  covergroup cg_erasure;
    cp_erasure: coverpoint round_begin.erasure {bins plain = {1'b0}; bins erasure = {1'b1};}
  endgroup

  // Reset in each engine phase, taken from the cycle before reset. The
  // reset history starts high so that the reset at time zero is not counted.
  engine_phase_e phase_q;
  logic          rst_n_q = 1'b0;

  always @(posedge clk) begin
    phase_q <= engine_phase;
    rst_n_q <= rst_n;
  end

  covergroup cg_reset;
    cp_phase: coverpoint phase_q {
      bins idle = {PhaseIdle};
      bins load = {PhaseLoad};
      bins label = {PhaseLabel};
      bins grow = {PhaseGrow};
      bins fusion = {PhaseFusion};
      bins bfs = {PhaseBfs};
      bins reverse = {PhaseReverse};
      bins tail = {PhaseTail};
    }
  endgroup

  // Corner cases
  win_desc_t record_desc_q;
  logic      final_round_edge;
  logic      row_all;
  logic      distance_queued;
  corner_e   corner;

  always_ff @(posedge clk) begin
    if (record_start) record_desc_q <= window_desc;
  end

  // A committed space edge in the closed final layer of a session-basis
  // final window joins a cluster that only the readout made
  assign final_round_edge = edge_valid && edge_ready && !edge_item.done &&
      record_desc_q.session_final && !record_desc_q.open_top &&
      edge_item.kind == EdgeSpace && edge_item.layer == RoundW'(record_desc_q.num_layers - 1'b1);

  always_comb begin
    automatic logic [31:0] row_mask = (32'd1 << ingress_distance) - 1'b1;
    row_all = ers_word_valid && ingress_distance != '0 &&
        ((ers_word.data[31:0] & row_mask) == row_mask ||
         (ers_word.data[63:32] & row_mask) == row_mask);
  end

  assign distance_queued = round_take && round_evt.session_start && queue_waiting &&
      round_evt.cfg.distance != session_cfg.distance;

  covergroup cg_corner;
    cp_corner: coverpoint corner {
      bins seam = {CornerSeam};
      bins final_round = {CornerFinalRound};
      bins table_full = {CornerTableFull};
      bins cluster_lost = {CornerClusterLost};
      bins distance_queued = {CornerDistanceQueued};
      bins erasure_row = {CornerErasureRow};
    }
  endgroup

  cg_record       record_cov = new();
  cg_backpressure backpressure_cov = new();
  cg_window       window_cov = new();
  cg_load         load_cov = new();
  cg_erasure      erasure_cov = new();
  cg_reset        reset_cov = new();
  cg_corner       corner_cov = new();

  // Sampling
  always @(posedge clk) begin
    if (rst_n) begin
      if (status_beat && m_axis_tready) record_cov.sample();
      if (m_axis_tvalid && !m_axis_tready) backpressure_cov.sample();
      if (record_start) window_cov.sample();
      if (start || early_match || load_abort) load_cov.sample();
      if (begin_valid && begin_ready) erasure_cov.sample();
      corner = CornerSeam;
      if (edge_valid && edge_ready && edge_item.carry) corner_cov.sample();
      corner = CornerFinalRound;
      if (final_round_edge) corner_cov.sample();
      corner = CornerTableFull;
      if (uf_alloc_rsp_valid && uf_alloc_rsp.full) corner_cov.sample();
      corner = CornerClusterLost;
      if (status_beat && m_axis_tready && m_axis_tdata[0] && reason == LostClusters)
        corner_cov.sample();
      corner = CornerDistanceQueued;
      if (distance_queued) corner_cov.sample();
      corner = CornerErasureRow;
      if (row_all) corner_cov.sample();
    end else if (rst_n_q) begin
      reset_cov.sample();
    end
  end

  // Coverage data is also written when a test ends with $fatal
  import "DPI-C" function void bsq_coverage_write_on_error();
  initial bsq_coverage_write_on_error();

endmodule

bind bsq_decoder bsq_coverage u_coverage (
    .clk               (clk),
    .rst_n             (rst_n),
    .m_axis_tvalid     (m_axis_tvalid),
    .m_axis_tready     (m_axis_tready),
    .m_axis_tdata      (m_axis_tdata),
    .m_axis_tlast      (m_axis_tlast),
    .engine_phase      (engine_phase),
    .start             (start),
    .early_start       (u_window_ctrl.early_q),
    .load_abort        (load_abort),
    .early_match       (u_window_ctrl.early_match),
    .window_desc       (window_desc),
    .record_start      (record_start),
    .window_erased     (window_erased),
    .edge_valid        (edge_valid),
    .edge_ready        (edge_ready),
    .edge_item         (edge_item),
    .uf_alloc_rsp_valid(uf_alloc_rsp_valid),
    .uf_alloc_rsp      (uf_alloc_rsp),
    .begin_valid       (begin_valid),
    .begin_ready       (begin_ready),
    .round_begin       (round_begin),
    .ers_word_valid    (ers_word_valid),
    .ers_word          (ers_word),
    .ingress_distance  (u_ingress.sess_cfg_q.distance),
    .round_take        (round_valid && round_ready),
    .round_evt         (round_evt),
    .queue_waiting     (!(&u_window_ctrl.queue_empty)),
    .session_cfg       (u_window_ctrl.cfg_q)
);
