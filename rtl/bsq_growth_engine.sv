// Growth engine: loads a window into the vertex plane, labels its vertices
// behind the load (two layers behind for the predecoder), and grows the
// clusters in steps of a grow phase and a fusion phase until no cluster is
// active. The frontier list is
// packed into the plane's two list banks and the fusion list has its own
// register file, which holds the load's candidates a row to a word while the
// window loads. No plane word is held anywhere. The result goes to the peeler.
module bsq_growth_engine
  import bsq_pkg::*;
  import bsq_growth_pkg::*;
#(
    parameter cfg_t Cfg = CfgDefault,
    parameter type desc_t = win_desc_t,
    parameter type item_t = load_item_t,
    parameter type pd_item_t = bsq_pkg::pd_item_t,
    parameter type alloc_req_t = uf_alloc_req_t,
    parameter type alloc_rsp_t = uf_alloc_rsp_t,
    parameter type find_req_t = uf_find_req_t,
    parameter type find_rsp_t = uf_find_rsp_t,
    parameter type merge_req_t = uf_merge_req_t,
    parameter type merge_rsp_t = uf_merge_rsp_t,
    parameter type update_t = uf_update_t,
    parameter type ers_query_t = bsq_pkg::ers_query_t,
    parameter type ers_answer_t = bsq_pkg::ers_answer_t,
    parameter type nbr_req_t = vp_nbr_req_t,
    parameter type nbr_rsp_t = vp_nbr_rsp_t,
    parameter type wr_t = vp_wr_t,
    parameter type aux_req_t = vp_aux_req_t,
    parameter type geom_t = vp_geom_t,
    parameter type grown_t = bsq_pkg::grown_t,
    parameter type event_t = bsq_pkg::event_t,
    localparam int unsigned ListDepth = list_bank_depth(Cfg),
    localparam int unsigned ListAddrW = $clog2(ListDepth)
) (
    input  logic                                            clk_i,
    input  logic                                            rst_ni,
    // Window start, reshape, early-load abort and abandoned window
    input  logic                                            start_i,
    input  desc_t                                           start_desc_i,
    input  logic                                            reshape_i,
    input  logic                                            load_abort_i,
    input  logic                                            abandoned_i,
    // Load items from the defect extractor
    input  logic                                            item_valid_i,
    output logic                                            item_ready_o,
    input  item_t                                           item_i,
    // Predecoder
    output logic                                            pd_in_valid_o,
    input  logic                                            pd_in_ready_i,
    output item_t                                           pd_in_o,
    input  logic                                            pd_out_valid_i,
    output logic                                            pd_out_ready_o,
    input  pd_item_t                                        pd_out_i,
    // Vertex plane
    output logic                                            geom_valid_o,
    output geom_t                                           geom_o,
    output logic                                            nbr_valid_o,
    output nbr_req_t                                        nbr_req_o,
    input  logic                                            nbr_valid_i,
    input  nbr_rsp_t                                        nbr_rsp_i,
    output logic                                            wr_valid_o,
    output wr_t                                             wr_o,
    output logic                                            load_wr_valid_o,
    output wr_t                                             load_wr_o,
    output logic                                            aux_valid_o,
    input  logic                                            aux_ready_i,
    output aux_req_t                                        aux_req_o,
    output logic                                            sweep_start_o,
    input  logic                                            sweep_busy_i,
    // List banks of the plane
    output logic          [   ListBanks-1:0]                list_rd_en_o,
    output logic          [   ListBanks-1:0][ListAddrW-1:0] list_rd_addr_o,
    input  logic          [   ListBanks-1:0][ListWordW-1:0] list_rd_data_i,
    output logic          [   ListBanks-1:0]                list_wr_en_o,
    output logic          [   ListBanks-1:0][ListAddrW-1:0] list_wr_addr_o,
    output logic          [   ListBanks-1:0][ListWordW-1:0] list_wr_data_o,
    output logic          [   ListBanks-1:0][ListWordW-1:0] list_wr_mask_o,
    // Cluster table
    output logic                                            uf_clear_o,
    output logic                                            uf_alloc_valid_o,
    input  logic                                            uf_alloc_ready_i,
    output alloc_req_t                                      uf_alloc_o,
    input  logic                                            uf_alloc_rsp_valid_i,
    input  alloc_rsp_t                                      uf_alloc_rsp_i,
    output logic          [             1:0]                uf_find_valid_o,
    input  logic          [             1:0]                uf_find_ready_i,
    output find_req_t     [             1:0]                uf_find_o,
    input  logic          [             1:0]                uf_find_rsp_valid_i,
    input  find_rsp_t     [             1:0]                uf_find_rsp_i,
    output logic                                            uf_merge_valid_o,
    input  logic                                            uf_merge_ready_i,
    output merge_req_t                                      uf_merge_o,
    input  logic                                            uf_merge_rsp_valid_i,
    input  merge_rsp_t                                      uf_merge_rsp_i,
    output logic                                            uf_update_valid_o,
    input  logic                                            uf_update_ready_i,
    output update_t                                         uf_update_o,
    input  logic          [ClusterSizeW-1:0]                uf_active_count_i,
    // Erasure point queries
    output logic                                            ers_q_valid_o,
    output ers_query_t                                      ers_q_o,
    input  ers_answer_t                                     ers_a_i,
    // Result to the peeler
    output logic                                            grown_valid_o,
    input  logic                                            grown_ready_i,
    output grown_t                                          grown_o,
    output engine_phase_e                                   phase_o,
    output logic                                            idle_o,
    output event_t                                          event_o
);

  localparam int unsigned LabelW = int'(Cfg.label_w);
  localparam int unsigned EntryW = LabelW + IdxW;
  localparam int unsigned CountW = 11;
  localparam int unsigned FusionWords = fusion_words(Cfg);
  localparam int unsigned FrontierCap = frontier_cap(Cfg);
  localparam int unsigned FusionCap = int'(Cfg.fusion_depth);
  localparam int unsigned AppLanes = entries_per_word(Cfg);
  localparam int unsigned PushInputs = push_inputs(Cfg);
  localparam logic [3:0] SyncTag = 4'b1000;

  typedef enum logic [3:0] {
    StIdle,
    StLoad,
    StSync,
    StSyncWait,
    StStep,
    StGrow,
    StFuseStart,
    StFuse,
    StDrain,
    StDone,
    StAbort,
    StSweep,
    StQuiet
  } state_e;

  state_e state_q;
  state_e state_d;
  desc_t  desc_q;
  lost_e  lost_q;
  logic   sync_pend_q;
  logic   sync_sent_q;
  logic   stop_q;
  logic   step_ok_q;
  logic   step_begun_q;

  // Abandoned window
  logic   abort_q;
  logic   abandoned_seen_q;
  logic   decoding;

  // A table request in hand at an early-load abort
  typedef enum logic [1:0] {
    HoldNone,
    HoldAlloc,
    HoldUpdate,
    HoldMerge
  } hold_e;

  localparam int unsigned HoldW = ($bits(
      alloc_req_t
  ) > $bits(
      update_t
  )) ? (($bits(
      alloc_req_t
  ) > $bits(
      merge_req_t
  )) ? $bits(
      alloc_req_t
  ) : $bits(
      merge_req_t
  )) : (($bits(
      update_t
  ) > $bits(
      merge_req_t
  )) ? $bits(
      update_t
  ) : $bits(
      merge_req_t
  ));

  hold_e hold_q;
  logic [HoldW-1:0] hold_data_q;
  logic hold_taken;

  // Load register: one item, written to the plane and appended as a candidate
  logic load_valid_q;
  item_t load_q;
  logic load_wrote_q;
  logic load_listed_q;
  logic load_real;
  logic load_wr_go;
  logic load_list_go;
  logic load_finish;
  logic [LayerW:0] layers_ended_q;
  logic load_done_q;

  // Label stage
  logic lab_cand_valid;
  logic lab_cand_ready;
  logic lab_cand_wait;
  logic [EntryW-1:0] lab_cand;
  logic lab_alloc_valid;
  alloc_req_t lab_alloc;
  logic lab_update_valid;
  update_t lab_update;
  logic lab_merge_valid;
  merge_req_t lab_merge;
  logic lab_wr_valid;
  wr_t lab_wr;
  logic lab_push_valid;
  logic [EntryW-1:0] lab_push;
  logic [9:0] labels;
  logic [9:0] pairs;
  logic lab_pair;
  lost_e lab_lost;
  logic lab_busy;
  logic lab_aux_busy;
  logic lab_discard;
  logic lab_load_hold;
  logic lab_nbr_valid;
  nbr_req_t lab_nbr;
  logic lab_drop;
  logic lab_grown_any;
  logic lab_deferred_any;
  logic [CountW-1:0] lab_load_fusion;

  // Step 1 done at load. With deferred entries the step still runs, and
  // step1_q marks its grow phase and holds back its step event, which went
  // out when the labels were done.
  logic step1_q;
  logic step1_counted;
  logic [CountW-1:0] drops_q;

  // Growth at load exists only without the predecoder. Its outputs of the
  // label stage are tied off here as well, because the units are
  // synthesized apart and a constant does not cross a module port.
  localparam bit LoadGrow = !Cfg.predecode;
  logic lab_nbr_valid_raw;
  logic lab_drop_raw;
  logic lab_grown_any_raw;
  logic lab_deferred_any_raw;
  logic [CountW-1:0] lab_load_fusion_raw;

  assign lab_nbr_valid = LoadGrow && lab_nbr_valid_raw;
  assign lab_drop = LoadGrow && lab_drop_raw;
  assign lab_grown_any = LoadGrow && lab_grown_any_raw;
  assign lab_deferred_any = LoadGrow && lab_deferred_any_raw;
  assign lab_load_fusion = LoadGrow ? lab_load_fusion_raw : '0;

  // Frontier list
  logic [PushInputs-1:0] fr_push_valid;
  logic [PushInputs-1:0][EntryW-1:0] fr_push_entry;
  logic [PushInputs-1:0][2:0] fr_push_pos;
  logic [3:0] fr_push_count;
  logic [LabelW-1:0] fr_push_tag;
  logic [LabelW-1:0] fu_push_tag;
  logic [PushInputs-1:0][2:0] gr_push_pos;
  logic [3:0] gr_push_count;
  logic fr_push_idle;
  logic fr_push_room;
  logic fr_run;
  logic fr_start;
  logic [1:0] fr_eval;
  logic fr_rewind;
  logic [1:0] fr_out_valid;
  logic [1:0] fr_out_take;
  logic [1:0][EntryW-1:0] fr_out;
  logic fr_drained;
  logic [CountW-1:0] fr_step_count;
  logic fr_clear;
  logic cand_valid;
  logic cand_ready;
  logic st_drained;

  // Fusion list
  logic [AppLanes-1:0] fu_push_valid;
  logic [AppLanes-1:0][EntryW-1:0] fu_push_entry;
  logic fu_push_idle;
  logic fu_run;
  logic fu_start;
  logic fu_eval;
  logic fu_rewind;
  logic fu_out_valid;
  logic fu_out_take;
  logic fs_entry_ready;
  logic [EntryW-1:0] fu_out;
  logic fu_drained;
  logic fu_clear;
  logic fu_rd_en;
  logic [$clog2(FusionWords)-1:0] fu_rd_addr;
  logic [63:0] fu_rd_data;
  logic fu_wr_en;
  logic [$clog2(FusionWords)-1:0] fu_wr_addr;
  logic [63:0] fu_wr_data;
  logic [63:0] fu_wr_mask;
  logic [CountW-1:0] fu_step_count;
  logic unused_fu_push_room;

  // Grow phase
  logic [1:0] gr_entry_take;
  logic [1:0] gr_eval;
  logic gr_rewind;
  logic gr_run;
  logic gr_start;
  logic [1:0] gr_find_valid;
  find_req_t [1:0] gr_find;
  logic gr_update_valid;
  update_t gr_update;
  logic gr_nbr_valid;
  nbr_req_t gr_nbr;
  logic gr_wr_valid;
  wr_t gr_wr;
  logic [PushInputs-1:0] gr_push_valid;
  logic [PushInputs-1:0][EntryW-1:0] gr_push_entry;
  logic [PushInputs-1:0][LabelW-1:0] gr_push_label;
  logic [LabelW-1:0] gr_app_label;
  idx_t [PushInputs-1:0] gr_push_idx;
  idx_t [AppLanes-1:0] gr_app_idx;
  logic [AppLanes-1:0] gr_app_valid;
  logic [AppLanes-1:0][EntryW-1:0] gr_app_entry;
  logic [CountW-1:0] gr_fusion_count;
  logic gr_lost;
  logic gr_busy;
  logic gr_upd_busy;

  // Fusion phase
  logic fs_run;
  logic fs_merge_valid;
  merge_req_t fs_merge;
  logic fs_update_valid;
  update_t fs_update;
  logic fs_nbr_valid;
  nbr_req_t fs_nbr;
  logic fs_wr_valid;
  wr_t fs_wr;
  logic [1:0] fs_push_valid;
  logic [1:0][EntryW-1:0] fs_push_entry;
  logic fs_lost;
  logic fs_busy;
  logic [CountW-1:0] occupancy_q;

  // Phases
  logic loading;
  logic label_done;
  logic sync_answer;
  logic sync_take;
  logic sync_ok;
  logic stop_now;
  logic step_begin;

  assign loading = state_q == StLoad;
  assign gr_run = state_q == StGrow;
  assign fs_run = state_q == StFuse;
  assign sync_answer = uf_find_rsp_valid_i[0] && uf_find_rsp_i[0].tag == SyncTag;
  assign sync_take = (state_q == StSync || (state_q == StStep && !sync_sent_q) ||
                     (state_q == StQuiet && !sync_pend_q)) && !gr_upd_busy && uf_find_ready_i[0];
  assign sync_ok = sync_answer && uf_active_count_i != '0 && lost_q == LostNone;
  assign stop_now = (sync_answer && !sync_ok) || (!sync_pend_q && stop_q);
  assign step_begin = state_q == StStep && state_d == StGrow;
  assign label_done = load_done_q && !load_valid_q && st_drained && !lab_busy;

  // Load: its writes have the plane's second channel, and a label write on
  // the same bank waits (without the predecoder the load waits instead)
  assign load_real = load_q.defect || load_q.erased;
  assign load_wr_go = load_valid_q && load_real && !load_wrote_q && !lab_load_hold;
  assign load_list_go = cand_valid && (cand_ready || lost_q != LostNone || abort_q);
  assign load_finish  = load_valid_q && (!load_real ||
                                         ((load_wrote_q || load_wr_go) && (load_listed_q || load_list_go)));
  assign item_ready_o = loading && (!load_valid_q || load_finish);

  assign cand_valid = load_valid_q && load_real && !load_listed_q;

  // Candidate store in the fusion list's register file, which is idle during
  // load. Each word holds one row (t, y) that has candidates, with a field of
  // defect and erased slots for each of its eight columns. A candidate waits
  // at most until two more layers are loaded, so at most three layers of
  // rows (54 at d = 17) are held while the oldest waits, and the store is
  // never full then. The load only waits for room while the oldest row can
  // be labelled.
  localparam int unsigned LaneW = 5;
  localparam int unsigned StoreAddrW = $clog2(FusionWords);
  localparam int unsigned StoreNumW = StoreAddrW + 1;

  typedef struct packed {
    logic [ListWordW-RowStride*LaneW-LayerW-YW-1:0] spare;
    logic [RowStride-1:0][LaneW-1:0]                lanes;
    logic [LayerW-1:0]                              t;
    logic [YW-1:0]                                  y;
  } cand_word_t;

  logic [StoreNumW-1:0] st_head_q;
  logic [StoreNumW-1:0] st_tail_q;
  logic st_open_q;
  logic [LayerW-1:0] st_row_t_q;
  logic [YW-1:0] st_row_y_q;
  logic st_full_q;
  logic st_word_q;
  logic [RowStride-1:0][LaneW-1:0] st_cur_lanes_q;
  logic [LayerW-1:0] st_cur_t_q;
  logic [YW-1:0] st_cur_y_q;
  logic [RowStride-1:0] st_left_q;
  logic st_out_valid_q;
  logic [EntryW-1:0] st_out_q;

  logic st_new_row;
  logic st_write;
  logic st_open_done;
  logic st_readable;
  logic st_take;
  logic st_step;
  logic st_last;
  logic st_load;
  logic st_rd_en;
  logic [XW-1:0] st_lane;
  cand_word_t st_wr_data;
  cand_word_t st_wr_mask;
  cand_word_t st_rd_word;
  logic [RowStride-1:0] st_rd_lanes;
  vtx_t st_vtx;

  // Fusion register file ports
  logic fu_ram_rd_en;
  logic [$clog2(FusionWords)-1:0] fu_ram_rd_addr;
  logic [63:0] fu_ram_rd_data;
  logic fu_ram_wr_en;
  logic [$clog2(FusionWords)-1:0] fu_ram_wr_addr;
  logic [63:0] fu_ram_wr_data;
  logic [63:0] fu_ram_wr_mask;

  // Writes: a new row writes its whole word, a row already open only its lane
  assign st_new_row = !st_open_q || load_q.vtx.t != st_row_t_q || load_q.vtx.y != st_row_y_q;
  assign cand_ready = !st_new_row || !st_full_q;
  assign st_write   = loading && load_list_go && lost_q == LostNone && !abort_q;

  always_comb begin
    st_wr_data = '0;
    st_wr_data.t = load_q.vtx.t;
    st_wr_data.y = load_q.vtx.y;
    st_wr_data.lanes[load_q.vtx.x] = {load_q.defect, load_q.erased_slots};
    st_wr_mask = '0;
    st_wr_mask.lanes[load_q.vtx.x] = '1;
    if (st_new_row) st_wr_mask = '1;
  end

  // Reads. The open row is read once its layer can be labelled, because no
  // later item can join it then. Without the predecoder that is as soon as
  // its layer has ended.
  assign st_open_done = load_done_q ||
      (LayerW + 1)'(st_row_t_q) + (LayerW + 1)'(Cfg.predecode ? 3 : 1) <= layers_ended_q;
  assign st_readable = st_head_q != st_tail_q &&
      !(st_open_q && !st_open_done && st_head_q + StoreNumW'(1) == st_tail_q);

  always_comb begin
    st_lane = '0;
    for (int x = RowStride - 1; x >= 0; x--) if (st_left_q[x]) st_lane = XW'(x);
    st_last = (st_left_q & ~(RowStride'(1) << st_lane)) == '0;
    st_vtx.t = st_cur_t_q;
    st_vtx.y = st_cur_y_q;
    st_vtx.x = st_lane;
    st_rd_word = cand_word_t'(fu_ram_rd_data);
    for (int x = 0; x < RowStride; x++) st_rd_lanes[x] = st_rd_word.lanes[x] != '0;
  end

  // Hand-out: RAM output word, word in hand, then one candidate register
  assign st_take = lab_cand_valid && lab_cand_ready;
  assign st_step = (!st_out_valid_q || st_take) && st_left_q != '0;
  assign st_load = st_word_q && (st_left_q == '0 || (st_step && st_last));
  assign st_rd_en = loading && st_readable && (!st_word_q || st_load);
  assign st_drained = st_head_q == st_tail_q && !st_word_q && st_left_q == '0 && !st_out_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      st_head_q      <= '0;
      st_tail_q      <= '0;
      st_open_q      <= 1'b0;
      st_full_q      <= 1'b0;
      st_word_q      <= 1'b0;
      st_left_q      <= '0;
      st_out_valid_q <= 1'b0;
    end else if (state_q == StIdle) begin
      st_head_q      <= '0;
      st_tail_q      <= '0;
      st_open_q      <= 1'b0;
      st_full_q      <= 1'b0;
      st_word_q      <= 1'b0;
      st_left_q      <= '0;
      st_out_valid_q <= 1'b0;
    end else if (loading) begin
      if (st_write && st_new_row) begin
        st_tail_q <= st_tail_q + StoreNumW'(1);
        st_open_q <= 1'b1;
      end
      if (st_rd_en) st_head_q <= st_head_q + StoreNumW'(1);
      // One word early, because a word may be opened meanwhile
      st_full_q <= st_tail_q - st_head_q >= StoreNumW'(FusionWords - 1);

      if (st_rd_en) st_word_q <= 1'b1;
      else if (st_load) st_word_q <= 1'b0;
      if (st_load) st_left_q <= st_rd_lanes;
      else if (st_step) st_left_q <= st_left_q & ~(RowStride'(1) << st_lane);
      if (st_step) st_out_valid_q <= 1'b1;
      else if (st_take) st_out_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (st_write && st_new_row) begin
      st_row_t_q <= load_q.vtx.t;
      st_row_y_q <= load_q.vtx.y;
    end
    if (st_load) begin
      st_cur_lanes_q <= st_rd_word.lanes;
      st_cur_t_q <= st_rd_word.t;
      st_cur_y_q <= st_rd_word.y;
    end
    if (st_step) st_out_q <= EntryW'({st_cur_lanes_q[st_lane], st_vtx});
  end

  // A candidate offered to the predecoder stays offered through an abandon
  // until it is taken, because the predecoder's input must not be withdrawn
  logic st_offered_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) st_offered_q <= 1'b0;
    else st_offered_q <= loading && !load_abort_i && pd_in_valid_o && !pd_in_ready_i;
  end

  assign lab_cand_valid = loading && st_out_valid_q && (!abort_q || st_offered_q);
  assign lab_cand = st_out_q;
  assign lab_discard = lost_q != LostNone || abort_q;

  // An abort drops the item in hand and the predecoder's answers with it,
  // because the predecoder is flushed in the same cycle and the window is
  // loaded again from the start
  bsq_growth_label #(
      .Cfg        (Cfg),
      .item_t     (item_t),
      .pd_item_t  (pd_item_t),
      .alloc_req_t(alloc_req_t),
      .merge_req_t(merge_req_t),
      .update_t   (update_t),
      .wr_t       (wr_t),
      .aux_req_t  (aux_req_t),
      .nbr_req_t  (nbr_req_t),
      .nbr_rsp_t  (nbr_rsp_t)
  ) u_label (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .clear_i        (state_q == StIdle || (loading && load_abort_i)),
      .basis_i        (desc_q.basis),
      .distance_i     (desc_q.cfg.distance),
      .commit_layers_i(desc_q.commit_layers),
      .num_layers_i   (desc_q.num_layers),
      .open_bottom_i  (desc_q.open_bottom),
      .open_top_i     (desc_q.open_top),
      .weight_space_i (desc_q.cfg.weight_space),
      .weight_time_i  (desc_q.cfg.weight_time),
      .layers_ended_i (layers_ended_q),
      .load_done_i    (load_done_q),
      .sweep_busy_i   (sweep_busy_i),
      .discard_i      (lab_discard),
      .cand_valid_i   (lab_cand_valid),
      .cand_ready_o   (lab_cand_ready),
      .cand_i         (lab_cand),
      .cand_wait_o    (lab_cand_wait),
      .pd_in_valid_o  (pd_in_valid_o),
      .pd_in_ready_i  (pd_in_ready_i),
      .pd_in_o        (pd_in_o),
      .pd_out_valid_i (pd_out_valid_i),
      .pd_out_ready_o (pd_out_ready_o),
      .pd_out_i       (pd_out_i),
      .alloc_valid_o  (lab_alloc_valid),
      .alloc_ready_i  (uf_alloc_ready_i),
      .alloc_o        (lab_alloc),
      .update_valid_o (lab_update_valid),
      .update_ready_i (uf_update_ready_i),
      .update_o       (lab_update),
      .merge_valid_o  (lab_merge_valid),
      .merge_ready_i  (uf_merge_ready_i),
      .merge_o        (lab_merge),
      .wr_valid_o     (lab_wr_valid),
      .wr_o           (lab_wr),
      .load_wr_valid_i(load_wr_go),
      .load_wr_vtx_i  (load_q.vtx),
      .load_wr_hold_o (lab_load_hold),
      .aux_valid_o    (aux_valid_o),
      .aux_ready_i    (aux_ready_i),
      .aux_req_o      (aux_req_o),
      .nbr_valid_o    (lab_nbr_valid_raw),
      .nbr_req_o      (lab_nbr),
      .nbr_valid_i    (nbr_valid_i),
      .nbr_rsp_i      (nbr_rsp_i),
      .push_valid_o   (lab_push_valid),
      .push_entry_o   (lab_push),
      .drop_o         (lab_drop_raw),
      .grown_any_o    (lab_grown_any_raw),
      .deferred_any_o (lab_deferred_any_raw),
      .load_fusion_o  (lab_load_fusion_raw),
      .labels_o       (labels),
      .pairs_o        (pairs),
      .pair_o         (lab_pair),
      .lost_o         (lab_lost),
      .busy_o         (lab_busy),
      .aux_busy_o     (lab_aux_busy)
  );

  always_comb begin
    for (int i = 0; i < PushInputs; i++) gr_push_entry[i] = {gr_push_label[i], gr_push_idx[i]};
    for (int i = 0; i < AppLanes; i++) gr_app_entry[i] = {gr_app_label, gr_app_idx[i]};
  end

  // Frontier list on the plane's list banks. Entries are picked by phase
  // without gating, because their valids are.
  always_comb begin
    fr_push_valid = '0;
    fr_push_entry = gr_push_entry;
    fr_push_tag   = gr_push_label[0];
    fr_push_pos   = '0;
    fr_push_count = '0;
    if (loading) begin
      fr_push_valid[0] = lab_push_valid;
      fr_push_entry[0] = lab_push;
      fr_push_count    = 4'(lab_push_valid);
      fr_push_tag      = lab_push[EntryW-1-:LabelW];
    end else if (state_q == StFuse || state_q == StDrain) begin
      fr_push_valid[1:0] = fs_push_valid;
      fr_push_entry[1:0] = fs_push_entry;
      fr_push_pos[1]     = 3'd1;
      fr_push_count      = fs_push_valid[0] ? 4'd2 : 4'd0;
      fr_push_tag        = fs_push_entry[0][EntryW-1-:LabelW];
    end else begin
      fr_push_valid = gr_push_valid;
      fr_push_pos   = gr_push_pos;
      fr_push_count = gr_push_count;
    end
  end

  assign fr_clear    = state_q == StIdle;
  // Both readers run in their phase's start cycle too, so the first word is
  // read while the phase starts
  assign fr_run      = gr_run || fr_start;
  assign fr_out_take = gr_run ? gr_entry_take : 2'b00;
  assign fr_start    = state_q == StStep && fr_push_idle;

  bsq_growth_list #(
      .EntryW   (EntryW),
      .Banks    (ListBanks),
      .BankDepth(ListDepth),
      .MaxPush  (PushInputs),
      .BufCap   ((entries_per_word(Cfg) >= 3) ? 2 : 8),
      .CountW   (CountW),
      .PosGiven (1'b1),
      .SharedTag(1'b0),
      .TagW     (LabelW),
      .OutLanes (2)
  ) u_frontier (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .clear_i      (fr_clear),
      .push_valid_i (fr_push_valid),
      .push_entry_i (fr_push_entry),
      .push_pos_i   (fr_push_pos),
      .push_count_i (fr_push_count),
      .push_tag_i   (fr_push_tag),
      .push_idle_o  (fr_push_idle),
      .push_room_o  (fr_push_room),
      .run_i        (fr_run),
      .start_i      (fr_start),
      .eval_i       (fr_eval),
      .rewind_i     (fr_rewind),
      .out_valid_o  (fr_out_valid),
      .out_take_i   (fr_out_take),
      .out_entry_o  (fr_out),
      .drained_o    (fr_drained),
      .step_count_o (fr_step_count),
      .ram_rd_en_o  (list_rd_en_o),
      .ram_rd_addr_o(list_rd_addr_o),
      .ram_rd_data_i(list_rd_data_i),
      .ram_wr_en_o  (list_wr_en_o),
      .ram_wr_addr_o(list_wr_addr_o),
      .ram_wr_data_o(list_wr_data_o),
      .ram_wr_mask_o(list_wr_mask_o)
  );

  // Fusion list in its own register file

  assign fu_push_valid = gr_app_valid;
  assign fu_push_entry = gr_app_entry;
  assign fu_push_tag = gr_app_label;
  assign fu_clear = state_q == StIdle || state_q == StStep;
  assign fu_run = fs_run || fu_start;
  assign fu_start = state_q == StFuseStart && fu_push_idle;
  assign fu_out_take = fs_entry_ready;

  bsq_growth_list #(
      .EntryW   (EntryW),
      .Banks    (1),
      .BankDepth(FusionWords),
      .MaxPush  (AppLanes),
      .BufCap   (2),
      .CountW   (CountW),
      .SharedTag(1'b1),
      .TagW     (LabelW),
      .Live     (1'b1)
  ) u_fusion (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .clear_i      (fu_clear),
      .push_valid_i (fu_push_valid),
      .push_entry_i (fu_push_entry),
      .push_pos_i   ('0),
      .push_count_i ('0),
      .push_tag_i   (fu_push_tag),
      .push_idle_o  (fu_push_idle),
      .push_room_o  (unused_fu_push_room),
      .run_i        (fu_run),
      .start_i      (fu_start),
      .eval_i       ({1'b0, fu_eval}),
      .rewind_i     (fu_rewind && fs_run),
      .out_valid_o  (fu_out_valid),
      .out_take_i   (fu_out_take),
      .out_entry_o  (fu_out),
      .drained_o    (fu_drained),
      .step_count_o (fu_step_count),
      .ram_rd_en_o  (fu_rd_en),
      .ram_rd_addr_o(fu_rd_addr),
      .ram_rd_data_i(fu_rd_data),
      .ram_wr_en_o  (fu_wr_en),
      .ram_wr_addr_o(fu_wr_addr),
      .ram_wr_data_o(fu_wr_data),
      .ram_wr_mask_o(fu_wr_mask)
  );

  // The candidate store has the register file during load
  always_comb begin
    fu_ram_rd_en   = fu_rd_en;
    fu_ram_rd_addr = fu_rd_addr;
    fu_ram_wr_en   = fu_wr_en;
    fu_ram_wr_addr = fu_wr_addr;
    fu_ram_wr_data = fu_wr_data;
    fu_ram_wr_mask = fu_wr_mask;
    if (loading) begin
      fu_ram_rd_en = st_rd_en;
      fu_ram_rd_addr = st_head_q[StoreAddrW-1:0];
      fu_ram_wr_en = st_write;
      fu_ram_wr_addr = st_new_row ? st_tail_q[StoreAddrW-1:0] :
          st_tail_q[StoreAddrW-1:0] - StoreAddrW'(1);
      fu_ram_wr_data = st_wr_data;
      fu_ram_wr_mask = st_wr_mask;
    end
  end

  assign fu_rd_data = fu_ram_rd_data;

  bsq_ram_1r1w #(
      .Depth(FusionWords),
      .Width(64),
      .Macro(1'b1)
  ) u_fusion_ram (
      .clk_i    (clk_i),
      .rd_en_i  (fu_ram_rd_en),
      .rd_addr_i(fu_ram_rd_addr),
      .rd_data_o(fu_ram_rd_data),
      .wr_en_i  (fu_ram_wr_en),
      .wr_addr_i(fu_ram_wr_addr),
      .wr_data_i(fu_ram_wr_data),
      .wr_mask_i(fu_ram_wr_mask)
  );


  // One index conversion each way, shared by the two phases
  vtx_t list_vtx;
  idx_t rsp_idx;

  assign list_vtx = idx_to_vtx(gr_run ? fr_out[0][IdxW-1:0] : fu_out[IdxW-1:0]);

  // The grow phase takes a second entry a cycle, with a converter of its own
  vtx_t list_vtx_second;
  assign list_vtx_second = idx_to_vtx(fr_out[1][IdxW-1:0]);
  assign rsp_idx = vtx_to_idx(nbr_rsp_i.vtx);

  // Grow phase. Its entries never go back to the list either.
  assign gr_start = fr_start;
  assign gr_rewind = 1'b0;

  bsq_growth_grow #(
      .Cfg         (Cfg),
      .find_req_t  (find_req_t),
      .find_rsp_t  (find_rsp_t),
      .update_t    (update_t),
      .ers_query_t (ers_query_t),
      .ers_answer_t(ers_answer_t),
      .nbr_req_t   (nbr_req_t),
      .nbr_rsp_t   (nbr_rsp_t),
      .wr_t        (wr_t)
  ) u_grow (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .run_i           (gr_run),
      .abort_i         (abort_q),
      .start_i         (gr_start),
      .first_step_i    (step1_q),
      .fusion_init_i   (step1_q ? lab_load_fusion : '0),
      .frontier_count_i(step1_q ? occupancy_q + drops_q : occupancy_q),
      .basis_i         (desc_q.basis),
      .weight_space_i  (desc_q.cfg.weight_space),
      .weight_time_i   (desc_q.cfg.weight_time),
      .commit_layers_i (desc_q.commit_layers),
      .first_round_i   (desc_q.first_round),
      .entry_valid_i   (fr_out_valid & {2{gr_run}}),
      .entry_take_o    (gr_entry_take),
      .entry_label_i   ({fr_out[1][EntryW-1:IdxW], fr_out[0][EntryW-1:IdxW]}),
      .entry_vtx_i     ({list_vtx_second, list_vtx}),
      .eval_o          (gr_eval),
      .find_valid_o    (gr_find_valid),
      .find_ready_i    (uf_find_ready_i[0]),
      .find_o          (gr_find),
      .find_rsp_valid_i(uf_find_rsp_valid_i),
      .find_rsp_i      (uf_find_rsp_i),
      .update_valid_o  (gr_update_valid),
      .update_ready_i  (uf_update_ready_i),
      .update_o        (gr_update),
      .nbr_valid_o     (gr_nbr_valid),
      .nbr_req_o       (gr_nbr),
      .nbr_valid_i     (nbr_valid_i),
      .nbr_rsp_i       (nbr_rsp_i),
      .wr_valid_o      (gr_wr_valid),
      .wr_o            (gr_wr),
      .push_valid_o    (gr_push_valid),
      .push_label_o    (gr_push_label),
      .push_idx_o      (gr_push_idx),
      .push_pos_o      (gr_push_pos),
      .push_count_o    (gr_push_count),
      .app_valid_o     (gr_app_valid),
      .app_label_o     (gr_app_label),
      .app_idx_o       (gr_app_idx),
      .push_room_i     (fr_push_room),
      .push_idle_i     (fr_push_idle),
      .fusion_count_o  (gr_fusion_count),
      .ers_q_valid_o   (ers_q_valid_o),
      .ers_q_o         (ers_q_o),
      .ers_a_i         (ers_a_i),
      .lost_o          (gr_lost),
      .busy_o          (gr_busy),
      .upd_busy_o      (gr_upd_busy)
  );

  assign fr_eval   = gr_eval;
  assign fr_rewind = gr_rewind || (state_q == StStep && fr_push_idle);

  // Fusion phase. Its entries never go back to the list.
  assign fu_rewind = 1'b0;

  bsq_growth_fuse #(
      .Cfg        (Cfg),
      .merge_req_t(merge_req_t),
      .update_t   (update_t),
      .nbr_req_t  (nbr_req_t),
      .nbr_rsp_t  (nbr_rsp_t),
      .wr_t       (wr_t)
  ) u_fuse (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .run_i           (fs_run),
      .abort_i         (abort_q),
      .basis_i         (desc_q.basis),
      .commit_layers_i (desc_q.commit_layers),
      .frontier_count_i(occupancy_q),
      .entry_valid_i   (fs_run && fu_out_valid),
      .entry_ready_o   (fs_entry_ready),
      .entry_i         (fu_out),
      .entry_vtx_i     (list_vtx),
      .eval_o          (fu_eval),
      .merge_valid_o   (fs_merge_valid),
      .merge_ready_i   (uf_merge_ready_i && !gr_upd_busy),
      .merge_o         (fs_merge),
      .update_valid_o  (fs_update_valid),
      .update_ready_i  (uf_update_ready_i && !gr_upd_busy),
      .update_o        (fs_update),
      .nbr_valid_o     (fs_nbr_valid),
      .nbr_req_o       (fs_nbr),
      .nbr_valid_i     (nbr_valid_i),
      .nbr_rsp_i       (nbr_rsp_i),
      .nbr_idx_i       (rsp_idx),
      .wr_valid_o      (fs_wr_valid),
      .wr_o            (fs_wr),
      .push_valid_o    (fs_push_valid),
      .push_entry_o    (fs_push_entry),
      .lost_o          (fs_lost),
      .busy_o          (fs_busy)
  );

  // Port sharing by phase
  always_comb begin
    uf_clear_o = state_q == StIdle && start_i;
    uf_alloc_valid_o = loading && lab_alloc_valid;
    uf_alloc_o = lab_alloc;
    uf_find_valid_o = '0;
    uf_find_o = '0;
    uf_merge_valid_o = 1'b0;
    uf_merge_o = lab_merge;
    uf_update_valid_o = 1'b0;
    uf_update_o = lab_update;
    nbr_valid_o = 1'b0;
    nbr_req_o = gr_nbr;
    wr_valid_o = 1'b0;
    wr_o = lab_wr;

    if (loading) begin
      uf_merge_valid_o  = lab_merge_valid;
      uf_update_valid_o = lab_update_valid;
      wr_valid_o        = lab_wr_valid;
      wr_o              = lab_wr;
    end
    if (LoadGrow && loading) begin
      nbr_valid_o = lab_nbr_valid;
      nbr_req_o   = lab_nbr;
    end
    if (state_q == StGrow || state_q == StDrain) begin
      uf_find_valid_o = gr_find_valid;
      uf_find_o = gr_find;
      uf_update_valid_o = gr_update_valid;
      uf_update_o = gr_update;
      nbr_valid_o = gr_nbr_valid;
      nbr_req_o = gr_nbr;
      wr_valid_o = gr_wr_valid;
      wr_o = gr_wr;
    end
    if (state_q == StFuse || (state_q == StDrain && fs_busy)) begin
      uf_merge_valid_o = fs_merge_valid;
      uf_merge_o = fs_merge;
      uf_update_valid_o = fs_update_valid;
      uf_update_o = fs_update;
      nbr_valid_o = fs_nbr_valid;
      nbr_req_o = fs_nbr;
      wr_valid_o = fs_wr_valid;
      wr_o = fs_wr;
    end
    // The grow phase's last size updates may still drain during the next
    // phase, and the fusion phase waits for them
    if (!loading && gr_upd_busy) begin
      uf_update_valid_o = gr_update_valid;
      uf_update_o = gr_update;
    end
    if ((state_q == StSync || (state_q == StStep && !sync_sent_q) ||
         (state_q == StQuiet && !sync_pend_q)) && !gr_upd_busy) begin
      uf_find_valid_o[0] = 1'b1;
      uf_find_o[0].label = '0;
      uf_find_o[0].tag   = SyncTag;
    end

    // The label stage is cleared at an early-load abort, so we present a
    // request it had not yet handed over until the table takes it
    if (state_q == StAbort) begin
      uf_alloc_valid_o  = hold_q == HoldAlloc;
      uf_alloc_o        = alloc_req_t'(hold_data_q[$bits(alloc_req_t)-1:0]);
      uf_update_valid_o = hold_q == HoldUpdate;
      uf_update_o       = update_t'(hold_data_q[$bits(update_t)-1:0]);
      uf_merge_valid_o  = hold_q == HoldMerge;
      uf_merge_o        = merge_req_t'(hold_data_q[$bits(merge_req_t)-1:0]);
    end
  end

  assign hold_taken = state_q == StAbort &&
      ((hold_q == HoldAlloc && uf_alloc_ready_i) || (hold_q == HoldUpdate && uf_update_ready_i) ||
       (hold_q == HoldMerge && uf_merge_ready_i));

  // Load writes
  always_comb begin
    load_wr_valid_o = loading && load_wr_go;
    load_wr_o = '0;
    load_wr_o.vtx = load_q.vtx;
    load_wr_o.center_en.defect = 1'b1;
    load_wr_o.center_en.erased = 1'b1;
    load_wr_o.value.defect = load_q.defect;
    load_wr_o.value.erased = load_q.erased;
  end

  // Geometry for the plane's slot kinds
  assign geom_valid_o = state_q == StIdle && start_i;
  always_comb begin
    geom_o = '0;
    geom_o.distance = start_desc_i.cfg.distance;
    geom_o.basis = start_desc_i.basis;
    geom_o.num_layers = start_desc_i.num_layers;
    geom_o.open_bottom = start_desc_i.open_bottom;
    geom_o.open_top = start_desc_i.open_top;
    geom_o.weight_space = start_desc_i.cfg.weight_space;
    geom_o.weight_time = start_desc_i.cfg.weight_time;
  end

  // Lost outcomes
  lost_e lost_now;

  always_comb begin
    lost_now = LostNone;
    if (loading && label_done && int'(lab_load_fusion) > FusionCap) lost_now = LostFrontier;
    if (loading && lab_lost != LostNone) lost_now = lab_lost;
    if (loading && (lab_push_valid || lab_drop) && int'(occupancy_q) + int'(drops_q) >= FrontierCap)
      lost_now = LostFrontier;
    if (gr_run && gr_lost) lost_now = LostFrontier;
    if (fs_run && fs_lost) lost_now = LostFrontier;
    if (abort_q) lost_now = LostNone;
  end

  // Control. After an abort the engine starts the sweep and goes idle once
  // a sync find shows the table quiet. It does not wait for the sweep,
  // because the next window's load waits for it layer by layer.

  always_comb begin
    state_d = state_q;
    unique case (state_q)
      StIdle:  if (start_i) state_d = StLoad;
      StLoad: begin
        if (load_abort_i) state_d = StAbort;
        else if (abort_q) begin
          // The remaining items are taken and dropped, and the answers the
          // predecoder still owes are discarded
          if (load_done_q && !load_valid_q && !lab_busy) state_d = (labels == '0) ? StDone : StSync;
        end else if (label_done) state_d = (labels == '0) ? StDone : StStep;
      end
      // The next grow phase starts behind the sync find. Its answers come
      // after the sync answer, so no entry is evaluated before we know that
      // a cluster is still active.
      StSync:  if (sync_take) state_d = (lost_q != LostNone || abort_q) ? StSyncWait : StStep;
      StSyncWait: begin
        // The answer comes after every earlier request, so the count is exact
        // and the table is quiet
        if (sync_answer || !sync_pend_q) state_d = StDone;
      end
      StStep: begin
        if (abort_q) state_d = (sync_sent_q || sync_take || sync_pend_q) ? StSyncWait : StSync;
        else if (stop_now) state_d = StSyncWait;
        else if (fr_push_idle && (sync_sent_q || sync_take))
          state_d = (fr_step_count == '0) ? StSyncWait : StGrow;
      end
      StGrow: begin
        if (abort_q || lost_now != LostNone || stop_now) state_d = StDrain;
        else if (fr_drained && !gr_busy && !sync_pend_q) state_d = StFuseStart;
      end
      StFuseStart: begin
        if (abort_q) state_d = StDrain;
        else if (fu_push_idle) state_d = (fu_step_count == '0) ? StStep : StFuse;
      end
      StFuse: begin
        if (abort_q || lost_now != LostNone) state_d = StDrain;
        else if (fu_drained && !fs_busy) state_d = StStep;
      end
      StDrain: begin
        if (!gr_busy && !gr_upd_busy && !fs_busy && !sync_pend_q)
          state_d = stop_q ? StSyncWait : StSync;
      end
      StDone:  if (grown_valid_o && grown_ready_i) state_d = StIdle;
      StAbort: if (hold_q == HoldNone && !lab_busy && !lab_aux_busy) state_d = StSweep;
      StSweep: state_d = StQuiet;
      StQuiet: if (sync_answer) state_d = StIdle;
      default: state_d = StIdle;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q          <= StIdle;
      lost_q           <= LostNone;
      load_valid_q     <= 1'b0;
      load_wrote_q     <= 1'b0;
      load_listed_q    <= 1'b0;
      layers_ended_q   <= '0;
      load_done_q      <= 1'b0;
      sync_pend_q      <= 1'b0;
      sync_sent_q      <= 1'b0;
      stop_q           <= 1'b0;
      step_ok_q        <= 1'b0;
      step_begun_q     <= 1'b0;
      occupancy_q      <= '0;
      abort_q          <= 1'b0;
      abandoned_seen_q <= 1'b0;
      hold_q           <= HoldNone;
    end else begin
      // The abandoned level of the window before may still be high when a
      // window starts, so only a rise counts
      abandoned_seen_q <= abandoned_i;
      if (abandoned_i && !abandoned_seen_q && decoding) abort_q <= 1'b1;
      if (state_q == StIdle && start_i) abort_q <= 1'b0;

      if (loading && load_abort_i) begin
        if (uf_alloc_valid_o && !uf_alloc_ready_i) hold_q <= HoldAlloc;
        else if (uf_update_valid_o && !uf_update_ready_i) hold_q <= HoldUpdate;
        else if (uf_merge_valid_o && !uf_merge_ready_i) hold_q <= HoldMerge;
      end else if (hold_taken) begin
        hold_q <= HoldNone;
      end

      state_q <= state_d;
      if (sync_take) begin
        sync_pend_q  <= 1'b1;
        stop_q       <= 1'b0;
        step_ok_q    <= 1'b0;
        step_begun_q <= 1'b0;
      end
      if (sync_answer) begin
        sync_pend_q <= 1'b0;
        stop_q      <= !sync_ok;
        step_ok_q   <= sync_ok;
      end
      if (step_begin) step_begun_q <= 1'b1;
      sync_sent_q <= state_d == StStep && (sync_sent_q || sync_take);
      if (state_q == StIdle && start_i) begin
        stop_q         <= 1'b0;
        step_ok_q      <= 1'b0;
        step_begun_q   <= 1'b0;
        lost_q         <= LostNone;
        layers_ended_q <= '0;
        load_done_q    <= 1'b0;
      end
      if (lost_now != LostNone && lost_q == LostNone) lost_q <= lost_now;

      // Load register
      if (item_valid_i && item_ready_o) begin
        load_valid_q  <= 1'b1;
        load_wrote_q  <= 1'b0;
        load_listed_q <= 1'b0;
      end else if (load_finish) begin
        load_valid_q <= 1'b0;
      end else begin
        if (load_wr_go) load_wrote_q <= 1'b1;
        if (load_list_go) load_listed_q <= 1'b1;
      end
      if (load_finish) begin
        if (load_q.layer_end) layers_ended_q <= layers_ended_q + 1'b1;
        if (load_q.last) load_done_q <= 1'b1;
      end
      if (state_q == StAbort) load_valid_q <= 1'b0;

      // Frontier occupancy: pushes in, entries taken out
      occupancy_q <= occupancy_q + CountW'($countones(fr_push_valid)) - CountW'(fr_eval);
      if (state_q == StIdle) occupancy_q <= '0;
    end
  end

  if (!Cfg.predecode) begin : g_step1
    // Vertices grown at load that step 1 drops count against the frontier
    // list through the load and step 1, as in the model until step 1
    // reaches them. They all lie in the last row, so it reaches them last.
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        drops_q <= '0;
        step1_q <= 1'b0;
      end else begin
        if (state_q == StIdle) drops_q <= '0;
        else if (loading && lab_drop) drops_q <= drops_q + 1'b1;

        if (step1_counted && lab_deferred_any) step1_q <= 1'b1;
        if (state_q == StIdle || (state_q == StGrow && state_d != StGrow) ||
            (state_q == StStep && state_d == StSyncWait))
          step1_q <= 1'b0;
      end
    end
  end else begin : g_no_step1
    logic unused_step1;
    assign drops_q = '0;
    assign step1_q = 1'b0;
    assign unused_step1 = lab_deferred_any;
  end

  always_ff @(posedge clk_i) begin
    // An early window that becomes its basis' final takes the final's shape
    if (state_q == StIdle && start_i) desc_q <= start_desc_i;
    else if (reshape_i) desc_q <= start_desc_i;
    if (item_valid_i && item_ready_o) load_q <= item_i;
    if (loading && load_abort_i) begin
      if (uf_alloc_valid_o) hold_data_q <= HoldW'(uf_alloc_o);
      else if (uf_update_valid_o) hold_data_q <= HoldW'(uf_update_o);
      else hold_data_q <= HoldW'(uf_merge_o);
    end
  end

  assign decoding = state_q inside {StLoad, StSync, StSyncWait, StStep, StGrow, StFuseStart, StFuse,
                                    StDrain};

  assign sweep_start_o = state_q == StSweep;

  // Result. Label-table writes still queued when the labels are done drain
  // during growth, and the peeler, which reads the table, waits for them.
  assign grown_valid_o = state_q == StDone && !lab_aux_busy;
  always_comb begin
    grown_o = '0;
    grown_o.desc = desc_q;
    grown_o.labels = labels;
    grown_o.pairs = pairs;
    grown_o.lost = abort_q ? LostRingGuard : lost_q;
  end

  always_comb begin
    unique case (state_q)
      StIdle, StAbort, StSweep, StQuiet, StDone: phase_o = PhaseIdle;
      StLoad: phase_o = load_done_q ? PhaseLabel : PhaseLoad;
      StFuseStart, StFuse: phase_o = PhaseFusion;
      default: phase_o = PhaseGrow;
    endcase
  end

  assign idle_o = state_q == StIdle;

  // Pair events. An aborted early load is loaded again later, so we send the
  // window's pair count once its labels are done, one event a cycle, while
  // the engine goes on. A window labels four cycles or more a pair, so the
  // count in hand stays below two windows' worth.
  logic [10:0] pairs_left_q;

  assign step1_counted = loading && label_done && !load_abort_i && !abort_q && lab_grown_any &&
      lost_q == LostNone && lab_lost == LostNone;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) pairs_left_q <= '0;
    else begin
      pairs_left_q <= pairs_left_q - 11'(pairs_left_q != '0) +
          ((loading && label_done && !load_abort_i) ? 11'(pairs) : 11'd0);
    end
  end

  // Events leave a cycle late, from flops
  event_t event_d;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) event_o <= '0;
    else event_o <= event_d;
  end

  always_comb begin
    event_d = '0;
    event_d.fault_clusters = lost_now == LostClusters && lost_q == LostNone;
    event_d.fault_frontier = lost_now == LostFrontier && lost_q == LostNone;
    event_d.growth_step = ((sync_ok && (step_begun_q || step_begin)) ||
                           (step_begin && sync_sent_q && step_ok_q)) && !step1_q ||
        step1_counted;
    event_d.pair = pairs_left_q != '0;
  end

  logic unused_inputs;
  assign unused_inputs = ^{st_rd_word.spare, uf_alloc_rsp_valid_i, uf_alloc_rsp_i, uf_merge_rsp_valid_i, uf_merge_rsp_i,
                           uf_find_ready_i[1],
                           gr_fusion_count, lab_pair, lab_cand_wait};

  // Assertions
`ifndef SYNTHESIS
  a_start_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) start_i |-> state_q == StIdle);
  a_grown_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      grown_valid_o && !grown_ready_i |=> grown_valid_o && $stable(
      grown_o
  ));
  a_hold_in_abort :
  assert property (@(posedge clk_i) disable iff (!rst_ni) hold_q != HoldNone |-> state_q == StAbort);
  a_abort_in_decode :
  assert property (@(posedge clk_i) disable iff (!rst_ni) abort_q |-> state_q != StAbort);
  initial begin
    assert (FusionWords - 1 >= 3 * RowsMax)
    else $fatal(1, "bsq_growth_engine: the candidate store must hold three layers of rows");
  end
  // The load waits for store room only while the oldest candidate can be labelled
  a_store_no_wait :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      loading && cand_valid && !cand_ready && !lab_discard |-> !lab_cand_wait);
  // Reads and unions of growth at load end with the load
  a_load_read_in_load :
  assert property (@(posedge clk_i) disable iff (!rst_ni) lab_nbr_valid |-> loading);
  a_step1_after_load :
  assert property (@(posedge clk_i) disable iff (!rst_ni) step1_q |-> !loading);
  a_store_no_overwrite :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      st_write && st_new_row |-> st_tail_q - st_head_q < StoreNumW'(FusionWords));
`endif

endmodule
