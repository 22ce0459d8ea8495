// Grow phase of the growth engine. Entries come off the frontier list two a
// cycle with a find each, and only those of active or boundary clusters are
// read from the plane, one a cycle, while the others go straight back to the
// list. Evaluate forwards the previous entry's write, which the plane has not
// yet seen, so every entry sees the plane as if taken one at a time. An entry
// that cannot finish in its cycle (erased edges to look up, a busy write
// stage) is read again with the entries behind it, keeping its answer.
module bsq_growth_grow
  import bsq_pkg::*;
  import bsq_growth_pkg::*;
#(
    parameter cfg_t Cfg = CfgDefault,
    parameter type find_req_t = uf_find_req_t,
    parameter type find_rsp_t = uf_find_rsp_t,
    parameter type update_t = uf_update_t,
    parameter type ers_query_t = bsq_pkg::ers_query_t,
    parameter type ers_answer_t = bsq_pkg::ers_answer_t,
    parameter type nbr_req_t = vp_nbr_req_t,
    parameter type nbr_rsp_t = vp_nbr_rsp_t,
    parameter type wr_t = vp_wr_t,
    localparam int unsigned LabelW = int'(Cfg.label_w),
    localparam int unsigned CountW = 11,
    // Appends a cycle, one list word
    localparam int unsigned AppLanes = entries_per_word(Cfg),
    localparam int unsigned PushInputs = push_inputs(Cfg)
) (
    input  logic                                     clk_i,
    input  logic                                     rst_ni,
    input  logic                                     run_i,
    input  logic                                     abort_i,
    input  logic                                     start_i,
    // Step 1 after growth at load, and the fusion entries found at load
    input  logic                                     first_step_i,
    input  logic        [    CountW-1:0]             fusion_init_i,
    input  logic        [    CountW-1:0]             frontier_count_i,
    input  logic                                     basis_i,
    input  logic        [   WeightW-1:0]             weight_space_i,
    input  logic        [   WeightW-1:0]             weight_time_i,
    input  logic        [   WinLenW-1:0]             commit_layers_i,
    input  logic        [    RoundW-1:0]             first_round_i,
    // Frontier entries, the older one on lane 0
    input  logic        [           1:0]             entry_valid_i,
    output logic        [           1:0]             entry_take_o,
    input  logic        [           1:0][LabelW-1:0] entry_label_i,
    input  vtx_t        [           1:0]             entry_vtx_i,
    output logic        [           1:0]             eval_o,
    // Cluster table: finds on both lanes and updates
    output logic        [           1:0]             find_valid_o,
    input  logic                                     find_ready_i,
    output find_req_t   [           1:0]             find_o,
    input  logic        [           1:0]             find_rsp_valid_i,
    input  find_rsp_t   [           1:0]             find_rsp_i,
    output logic                                     update_valid_o,
    input  logic                                     update_ready_i,
    output update_t                                  update_o,
    // Plane
    output logic                                     nbr_valid_o,
    output nbr_req_t                                 nbr_req_o,
    input  logic                                     nbr_valid_i,
    input  nbr_rsp_t                                 nbr_rsp_i,
    output logic                                     wr_valid_o,
    output wr_t                                      wr_o,
    // Frontier pushes and fusion appends
    output logic        [PushInputs-1:0]             push_valid_o,
    output logic        [PushInputs-1:0][LabelW-1:0] push_label_o,
    output idx_t        [PushInputs-1:0]             push_idx_o,
    output logic        [PushInputs-1:0][       2:0] push_pos_o,
    output logic        [           3:0]             push_count_o,
    output logic        [  AppLanes-1:0]             app_valid_o,
    output logic        [    LabelW-1:0]             app_label_o,
    output idx_t        [  AppLanes-1:0]             app_idx_o,
    input  logic                                     push_room_i,
    input  logic                                     push_idle_i,
    output logic        [    CountW-1:0]             fusion_count_o,
    // Erasure point queries
    output logic                                     ers_q_valid_o,
    output ers_query_t                               ers_q_o,
    input  ers_answer_t                              ers_a_i,
    output logic                                     lost_o,
    output logic                                     busy_o,
    output logic                                     upd_busy_o
);

  localparam int unsigned ErsLatency = 2;
  localparam int unsigned FrontierCap = frontier_cap(Cfg);
  localparam int unsigned FusionCap = int'(Cfg.fusion_depth);
  localparam label_t Untouched = label_mark(Cfg, MarkUntouched);

  typedef logic [LabelW-1:0] short_label_t;

  // Largest size step of one table update
  localparam update_t UpdateNone = '0;
  localparam int unsigned MaxAdd = (1 << $bits(UpdateNone.add_size)) - 1;

  // Offset in index space from a center to a slot's vertex
  function automatic idx_t slot_offset(int unsigned slot, logic rho);
    return nbr_idx(idx_t'(0), slot, rho);
  endfunction


  // Entries wait for their answers in find slots and are dispatched in order
  // once the answer is in, two a cycle. An active or boundary entry moves to a
  // read slot and is read from the plane, one a cycle, and an inactive one goes
  // to the skip stage and back to the list. An entry turned back at evaluate is
  // read again from its read slot, with the ones behind it, and keeps its
  // answer, so no find is repeated and the frontier list is never rewound.
  // Four read slots cover the plane's latency at one entry a cycle. Eight
  // find slots fall one cycle short of the answer latency at two a cycle,
  // which costs a few percent of grow cycles and saves the area of two more
  // slots and of pointers that are not a power of two.
  localparam int unsigned FindSlots = Cfg.predecode ? 8 : 12;
  localparam int unsigned FindSlotW = $clog2(FindSlots);
  localparam int unsigned ReadSlots = 4;
  localparam int unsigned ReadSlotW = $clog2(ReadSlots);

  // Find positions count modulo twice the slots and read positions carry a
  // wrap bit, so that a full ring differs from an empty one
  localparam int unsigned FindPos = 2 * FindSlots;
  typedef logic [$clog2(FindPos)-1:0] find_ptr_t;
  typedef logic [ReadSlotW:0] read_ptr_t;

  typedef struct packed {
    vtx_t         vtx;
    short_label_t root;
    logic         active;
    logic         bnd;
  } slot_t;

  logic                            replay;
  logic                            epoch_q;
  logic         [             1:0] f0_take;
  logic                            read_go;
  logic                            hold_reads;
  logic         [             1:0] answer_lane;
  find_ptr_t                       tail_q;
  find_ptr_t                       dispatch_q;
  find_ptr_t                       answered_q;
  find_ptr_t                       answered_next;
  find_ptr_t                       in_use;
  read_ptr_t                       r_tail_q;
  read_ptr_t                       r_read_q;
  read_ptr_t                       r_head_q;
  logic         [VpNbrLatency-1:0] read_valid_q;
  vtx_t         [   FindSlots-1:0] slot_vtx_q;
  short_label_t [   FindSlots-1:0] slot_root_q;
  logic         [   FindSlots-1:0] slot_active_q;
  logic         [   FindSlots-1:0] slot_bnd_q;
  slot_t        [   ReadSlots-1:0] r_slot_q;
  logic                            upd_held_q;
  logic                            upd_defer;

  function automatic find_ptr_t find_add(find_ptr_t p, logic [1:0] count);
    int unsigned sum;
    sum = int'(p) + int'(count);
    return find_ptr_t'((sum >= FindPos) ? sum - FindPos : sum);
  endfunction

  function automatic find_ptr_t find_diff(find_ptr_t later, find_ptr_t earlier);
    return find_ptr_t'((later >= earlier) ? int'(later) - int'(earlier) :
                       int'(later) + FindPos - int'(earlier));
  endfunction

  function automatic logic [FindSlotW-1:0] find_slot(find_ptr_t p);
    return FindSlotW'((int'(p) >= FindSlots) ? int'(p) - FindSlots : int'(p));
  endfunction

  // The wrap bit is not part of the slot
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [ReadSlotW-1:0] read_slot(read_ptr_t p);
    return p[ReadSlotW-1:0];
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Finds on both lanes. A size update can only share the cycle with a lane 0
  // find, so while a second entry waits the update queue is held back until
  // it has UpdHold or more, and an update once offered stays offered.
  assign in_use = find_diff(tail_q, dispatch_q);
  assign f0_take[0] = run_i && entry_valid_i[0] && find_ready_i && int'(in_use) < FindSlots;
  assign f0_take[1] = f0_take[0] && entry_valid_i[1] && int'(in_use) < FindSlots - 1 &&
      !update_valid_o;
  assign entry_take_o = f0_take;
  assign find_valid_o = f0_take;
  always_comb begin
    find_o = '0;
    for (int lane = 0; lane < 2; lane++) find_o[lane].label = label_t'(entry_label_i[lane]);
  end

  // Engine sync finds carry a nonzero tag and are never ours, and lane 1
  // answers only our finds
  assign answer_lane[0] = find_rsp_valid_i[0] && find_rsp_i[0].tag == '0;
  assign answer_lane[1] = find_rsp_valid_i[1];
  assign answered_next  = find_add(answered_q, 2'(answer_lane[0]) + 2'(answer_lane[1]));

  // Dispatch of the two oldest entries, an answer of this cycle used as it
  // arrives. Reads left over from a turn-back go first.
  localparam int unsigned SkipCap = 2;

  logic [1:0] cand_known;
  logic [1:0] cand_read;
  slot_t [1:0] cand;
  logic [1:0] go;
  logic [1:0] skip;
  logic reread;
  logic r_room;
  logic dispatch_read;
  slot_t read_entry;
  logic [1:0] skip_n_q;
  short_label_t [SkipCap-1:0] skip_root_q;
  idx_t [SkipCap-1:0] skip_idx_q;
  logic skip_push;
  logic skip_room;
  short_label_t [SkipCap-1:0] skip_root_d;
  idx_t [SkipCap-1:0] skip_idx_d;

  assign reread = r_read_q != r_tail_q;
  assign r_room = int'(read_ptr_t'(r_tail_q - r_head_q)) < ReadSlots;

  always_comb begin
    automatic find_ptr_t gap = find_diff(answered_q, dispatch_q);
    automatic find_ptr_t pending = find_diff(tail_q, dispatch_q);
    automatic logic read_taken = reread || !r_room;
    for (int j = 0; j < 2; j++) begin
      automatic logic [FindSlotW-1:0] slot = find_slot(find_add(dispatch_q, 2'(j)));
      cand[j].vtx = slot_vtx_q[slot];
      if (int'(gap) > j) begin
        cand_known[j]  = 1'b1;
        cand[j].root   = slot_root_q[slot];
        cand[j].active = slot_active_q[slot];
        cand[j].bnd    = slot_bnd_q[slot];
      end else begin
        automatic int lane = j - int'(gap);
        cand_known[j]  = answer_lane[lane];
        cand[j].root   = short_label_t'(find_rsp_i[lane].root);
        cand[j].active = find_rsp_i[lane].attr.parity && !find_rsp_i[lane].attr.boundary;
        cand[j].bnd    = find_rsp_i[lane].attr.boundary;
      end
      cand_known[j] = cand_known[j] && int'(pending) > j;
      cand_read[j]  = cand[j].active || cand[j].bnd;
    end

    go   = '0;
    skip = '0;
    for (int j = 0; j < 2; j++) begin
      if ((j == 0 || go[0]) && cand_known[j] && run_i && !hold_reads &&
          (cand_read[j] ? !read_taken : skip_room)) begin
        go[j]   = 1'b1;
        skip[j] = !cand_read[j];
        if (cand_read[j]) read_taken = 1'b1;
      end
    end
    // The read is written out flat rather than from go, because it reaches
    // the plane port in the cycle the answer arrives
    dispatch_read = run_i && !hold_reads && !reread && r_room && cand_known[0] &&
        (cand_read[0] || (skip_room && cand_known[1] && cand_read[1]));
    read_entry = (go[0] && cand_read[0]) ? cand[0] : cand[1];
    read_go = run_i && !hold_reads && (reread || dispatch_read);

    // Skipped entries leave in order, lane 0 first
    skip_root_d = skip_root_q;
    skip_idx_d = skip_idx_q;
    if (skip_room) begin
      automatic int n = 0;
      for (int j = 0; j < 2; j++) begin
        if (skip[j]) begin
          skip_root_d[n] = cand[j].root;
          skip_idx_d[n]  = vtx_to_idx(cand[j].vtx);
          n++;
        end
      end
    end
  end

  assign nbr_valid_o = read_go;
  always_comb begin
    nbr_req_o     = '0;
    nbr_req_o.vtx = reread ? r_slot_q[read_slot(r_read_q)].vtx : read_entry.vtx;
    nbr_req_o.tag = {{(VpTagW - 1) {1'b0}}, epoch_q};
  end

  // The entry at evaluate
  logic [ReadSlotW-1:0] e_slot;
  assign e_slot = read_slot(r_head_q);

  // Erasure state
  logic [3:0] ers_left_q;
  logic [3:0] ers_mask_q;
  logic ers_open_q;
  logic ers_known;
  vtx_t ers_vtx_q;
  logic [ErsLatency-1:0] ers_wait_q;
  logic [ErsLatency-1:0][1:0] ers_slot_q;
  logic [1:0] ers_pick;
  logic [YW-1:0] ers_j;

  // Evaluate
  logic e_valid;
  vtx_t e_vtx;
  idx_t e_idx;
  logic e_rho;
  label_t e_root;
  logic e_active;
  logic e_bnd_root;
  logic [GrowW-1:0] g_before;
  logic [GrowW-1:0] g_new;
  logic [5:0] nbr_vertex;
  logic [5:0] nbr_bnd;
  logic [GrowW-1:0] nbr_g[6];
  label_t nbr_label[6];
  logic [3:0] ers_need;
  logic ers_match;
  logic [3:0] ers_edge;
  logic [5:0] acted;
  logic [5:0] absorb;
  logic [5:0] append;
  logic all_complete;
  logic e_advance;
  logic e_squash;
  logic e_query;
  logic e_fresh;
  logic e_grows;

  // Write stage
  logic w_valid_q;
  logic w_first_q;
  vtx_t w_vtx_q;
  idx_t w_idx_q;
  logic w_rho_q;
  short_label_t w_root_q;
  logic [GrowW-1:0] w_g_q;
  logic w_grew_q;
  logic w_self_q;
  logic [2:0] w_push_n_q;
  logic [5:0] w_abs_q;
  logic [5:0] w_app_q;
  logic [5:0] w_app_bnd_q;
  logic w_app_wait;
  logic w_upd_q;
  logic [2:0] w_upd_size;
  logic w_commit_q;
  logic w_done;
  logic upd_take;

  // Size updates wait in a short queue, one slot an entry, so an entry with
  // many absorbs does not hold up the next one. A slot holds up to 7 and
  // leaves in steps of MaxAdd, and an entry of the same root as the last
  // slot adds to it while it fits. An update takes the second find lane,
  // so while a second entry waits the queue holds its updates back up to
  // UpdHold. Without the predecoder the queue is deeper and holds back
  // more, because runs of skipped entries need both lanes and the updates
  // can drain at the end of the phase.
  localparam int unsigned UpdDepth = Cfg.predecode ? 4 : 8;
  localparam int unsigned UpdHold = Cfg.predecode ? 2 : 6;
  localparam int unsigned UqW = $clog2(UpdDepth);
  localparam int unsigned UpdMax = 7;

  typedef struct packed {
    short_label_t label;
    logic [2:0]   size;
    logic         commit;
  } upd_t;

  // Append queue: an entry's appends, its root and its vertex, taken from
  // the head a list word a cycle in slot order
  localparam int unsigned AppDepth = 2;

  typedef struct packed {
    short_label_t root;
    idx_t         idx;
    logic         rho;
    logic [5:0]   slots;
    logic [5:0]   bnd;
  } app_t;

  app_t [AppDepth-1:0] aq_q;
  logic aq_head_q;

  // Without the predecoder no label changes after it is read in a grow
  // phase, because no pair can be claimed, so an append carries the label
  // of the vertex it reached and the fusion phase needs no plane read. The
  // labels are kept beside the queue, for every slot of the entry.
  localparam bit AppLabels = !Cfg.predecode;
  localparam bit LoadGrown = !Cfg.predecode;

  short_label_t [5:0] w_lab_q;
  short_label_t [AppDepth-1:0][5:0] aq_lab_q;
  short_label_t [5:0] aq_head_lab;
  logic [1:0] aq_count_q;
  app_t aq_head;
  logic aq_bypass;
  logic [5:0] aq_left;
  logic aq_pop;
  logic aq_room;
  logic aq_push;
  logic aq_store;
  idx_t [5:0] aq_nbr;

  upd_t [UpdDepth-1:0] uq_q;
  logic [UqW-1:0] uq_head_q;
  logic [UqW-1:0] uq_tail_q;
  logic [UqW:0] uq_count_q;
  logic [UqW-1:0] uq_last;
  logic uq_merge;
  logic uq_pop;

  // Forwarding matches against the entry in its first write cycle
  logic [5:0] fwd_center;
  logic [5:0] fwd_label;
  idx_t delta;

  always_comb begin
    // The center comes from the read slot, so that no index is formed from
    // the response on the way to the forwarding compares
    e_vtx = r_slot_q[e_slot].vtx;
    e_idx = vtx_to_idx(e_vtx);
    e_rho = idx_rho(e_idx, basis_i);
    delta = w_idx_q - e_idx;
    fwd_center = '0;
    fwd_label = '0;
    for (int s = 0; s < 6; s++) begin
      for (int rc = 0; rc < 2; rc++) begin
        if (e_rho == rc[0] && delta == slot_offset(s, rc[0])) fwd_center[s] = 1'b1;
        for (int rw = 0; rw < 2; rw++) begin
          for (int sw = 0; sw < 6; sw++) begin
            if (e_rho == rc[0] && w_rho_q == rw[0] && w_abs_q[sw] && delta == slot_offset(
                    s, rc[0]
                ) - slot_offset(
                    sw, rw[0]
                ))
              fwd_label[s] = 1'b1;
          end
        end
      end
    end
    if (!(w_first_q)) begin
      fwd_center = '0;
      fwd_label  = '0;
    end
    if (!w_grew_q) fwd_center = '0;
  end

  always_comb begin
    e_valid = run_i && read_valid_q[VpNbrLatency-1] && nbr_valid_i && nbr_rsp_i.tag[0] == epoch_q;
    e_root = label_t'(r_slot_q[e_slot].root);
    e_bnd_root = r_slot_q[e_slot].bnd;
    e_active = r_slot_q[e_slot].active;
    g_before = nbr_rsp_i.center.grow;
    g_new = (g_before == '1) ? g_before : g_before + GrowW'(1);

    for (int s = 0; s < 6; s++) begin
      nbr_vertex[s] = nbr_rsp_i.slot[s].kind == SlotVertex;
      nbr_bnd[s]    = nbr_rsp_i.slot[s].kind == SlotBoundary;
      nbr_g[s]      = fwd_center[s] ? w_g_q : nbr_rsp_i.slot[s].field.grow;
      nbr_label[s]  = fwd_label[s] ? label_t'(w_root_q) : nbr_rsp_i.slot[s].field.label;
    end

    // Space edges between two erased-flag vertices, or from an erased-flag
    // vertex to the boundary, need the erasure ring
    for (int s = 0; s < 4; s++) begin
      ers_need[s] = nbr_rsp_i.center.erased &&
          (nbr_bnd[s] || (nbr_vertex[s] && nbr_rsp_i.slot[s].field.erased));
    end
    ers_known = ers_open_q && ers_left_q == '0 && ers_wait_q == '0;
    ers_match = ers_known && ers_vtx_q == e_vtx;
    ers_edge = ers_match ? ers_mask_q & ers_need : '0;

    // Without the predecoder, step 1 after growth at load meets entries that
    // already grew there and pushes them back unchanged. A later slot's
    // vertex that grew at load has not grown yet in the model's order, so
    // the push-back decision takes its g as 0. Its edge is still acted on
    // here, because that vertex did not see this one grow.
    e_fresh = LoadGrown && first_step_i && g_before != '0;
    e_grows = e_active && !e_fresh;

    acted = '0;
    absorb = '0;
    append = '0;
    all_complete = 1'b1;
    for (int s = 0; s < 6; s++) begin
      automatic logic [2:0] weight;
      automatic logic [2:0] other;
      automatic logic now;
      automatic logic now_in_order;
      automatic logic done_before;
      weight = (s < 4) ? (ers_edge[s%4] ? 3'd0 : 3'(weight_space_i)) : 3'(weight_time_i);
      other = nbr_vertex[s] ? 3'(nbr_g[s]) : 3'd0;
      now = 3'(g_new) + other >= weight;
      now_in_order = now;
      if (LoadGrown && first_step_i && (s == 2 || s == 3 || s == 5))
        now_in_order = 3'(g_new) >= weight;
      done_before = g_before != '0 && 3'(g_before) + other >= weight;
      if (nbr_vertex[s] || nbr_bnd[s]) begin
        if (!now_in_order) all_complete = 1'b0;
        acted[s] = now && !done_before;
      end
      if (acted[s]) begin
        if (nbr_bnd[s]) append[s] = 1'b1;
        else if (nbr_label[s] == Untouched) absorb[s] = 1'b1;
        else if (nbr_label[s] != e_root) append[s] = 1'b1;
      end
    end

    // The entry is read again while its queries are answered, and arrives
    // after the last answer. A second entry waits until the first is done.
    e_query = e_valid && e_active && (ers_need != '0) && !ers_match && !ers_open_q;
    e_squash = e_valid && ((e_active && (ers_need != '0) && !ers_match) || !w_done || !push_room_i);
    e_advance = e_valid && !e_squash;
  end

  // Without the predecoder the skipped entries also join a write-stage group
  // of up to four pushes while the list's buffer is empty, because skipped
  // entries between reads would otherwise wait for a cycle without a write.
  // The buffer then holds at most four entries whenever a group arrives, as
  // it does with the skipped entries alone.
  localparam bit SkipBeside = !Cfg.predecode;

  assign skip_push = skip_n_q != '0 && push_room_i && run_i && !abort_i &&
      (!w_first_q || (SkipBeside && push_idle_i && w_push_n_q <= 3'd4));
  assign skip_room = skip_n_q == '0 || skip_push;

  assign replay = e_squash;
  assign eval_o = 2'(e_advance) + (skip_push ? skip_n_q : 2'd0);

  // Reads wait while more than one erasure query is left, so the entry's
  // read comes back after the last answer
  assign hold_reads = (ers_left_q & (ers_left_q - 4'd1)) != '0;

  // Erasure queries of one entry, answered ErsLatency cycles later

  always_comb begin
    ers_pick = '0;
    for (int s = 3; s >= 0; s--) if (ers_left_q[s]) ers_pick = 2'(s);
    ers_j = YW'({ers_vtx_q.x, 1'b0}) + YW'(2) - YW'(ers_vtx_q.y[0] ^ basis_i);
    ers_q_valid_o = ers_left_q != '0;
    ers_q_o = '0;
    ers_q_o.round = first_round_i + RoundW'(ers_vtx_q.t);
    ers_q_o.basis = basis_i;
    ers_q_o.row = ers_pick[1] ? ers_vtx_q.y : ers_vtx_q.y - YW'(1);
    ers_q_o.col = ers_pick[0] ? ers_j : ers_j - YW'(1);
  end

  assign upd_defer = run_i && !abort_i && entry_valid_i[1] && int'(in_use) < FindSlots - 1 && !upd_held_q &&
      int'(uq_count_q) < UpdHold;

  // Write stage: plane write and pushes in the first cycle, then updates
  // and appends as the table and the fusion list take them
  logic [2:0] push_count;
  logic [6:0][2:0] w_pos;
  logic [2:0] app_count;
  logic [AppLanes-1:0][2:0] app_slot;
  logic [AppLanes-1:0] app_lane;
  logic [CountW-1:0] fusion_q;
  logic w_lost;

  // An empty queue passes the write stage's group straight on. The write
  // stage's mask is cleared once it has left, so that no reduction of the
  // evaluated appends sits in front of a flop.
  assign w_app_wait = w_app_q != '0;
  assign aq_bypass  = aq_count_q == '0 && w_valid_q && w_app_wait;

  always_comb begin
    aq_head = aq_q[aq_head_q];
    aq_head_lab = (aq_count_q == '0) ? w_lab_q : aq_lab_q[aq_head_q];
    if (aq_count_q == '0) begin
      aq_head.root  = w_root_q;
      aq_head.idx   = w_idx_q;
      aq_head.rho   = w_rho_q;
      aq_head.slots = w_app_wait ? w_app_q : '0;
      aq_head.bnd   = w_app_bnd_q;
    end
  end

  always_comb begin
    // The first appends of the head's mask, lowest slot first, one list word
    // a cycle
    begin
      automatic logic [5:0] left;
      left = aq_head.slots;
      app_slot = '0;
      for (int k = 0; k < AppLanes; k++) begin
        for (int s = 5; s >= 0; s--) if (left[s]) app_slot[k] = 3'(s);
        app_lane[k] = (aq_count_q != '0 || aq_bypass) && left != '0 && !abort_i;
        left[app_slot[k]] = 1'b0;
      end
      aq_left = left;
    end
    aq_pop   = aq_count_q != '0 && aq_left == '0;
    aq_room  = int'(aq_count_q) < AppDepth;
    aq_push  = w_valid_q && w_app_wait && aq_room && !abort_i;
    // What a bypassed group leaves over, or a whole group behind the head
    aq_store = aq_push && (!aq_bypass || aq_left != '0);
    for (int s = 0; s < 6; s++) aq_nbr[s] = nbr_idx(aq_head.idx, s, aq_head.rho);
    uq_last = uq_tail_q - UqW'(1);
    uq_pop = uq_count_q != '0 && !upd_defer && update_ready_i && int'(uq_q[uq_head_q].size) <= MaxAdd;
    w_upd_size = 3'($countones(w_abs_q));
    uq_merge = uq_count_q >= (UqW + 1)'(2) && uq_q[uq_last].label == w_root_q &&
        int'(uq_q[uq_last].size) + int'(w_upd_size) <= UpdMax;
    upd_take = w_valid_q && w_upd_q && (uq_merge || int'(uq_count_q) < UpdDepth) && !abort_i;
    w_done = !w_valid_q || abort_i || ((!w_app_wait || aq_push) && (!w_upd_q || upd_take));
  end

  always_comb begin
    wr_valid_o = w_first_q && (w_grew_q || w_abs_q != '0);
    wr_o = '0;
    wr_o.vtx = w_vtx_q;
    wr_o.center_en.grow = w_grew_q;
    wr_o.slot_label_en = w_abs_q;
    wr_o.value.label = label_t'(w_root_q);
    wr_o.value.grow = w_g_q;

    // Places of the pushes in their group, so the list needs no count
    begin
      automatic logic [6:0] pushes = {w_self_q, w_abs_q};
      automatic logic [2:0] seen = '0;
      for (int i = 0; i < 7; i++) begin
        w_pos[i] = seen;
        seen = seen + 3'(pushes[i]);
      end
      // The count comes from a flop set at evaluate, because it sets the
      // list's write masks
      push_count = w_first_q ? w_push_n_q : '0;
    end

    // The entries of the write stage share one label and are not gated,
    // their valids are. Skipped entries go in a cycle without them.
    push_label_o = {PushInputs{w_root_q}};
    push_valid_o = '0;
    push_valid_o[6:0] = w_first_q ? {w_self_q, w_abs_q} : '0;
    push_idx_o = '0;
    push_idx_o[6] = w_idx_q;
    for (int s = 0; s < 6; s++) push_idx_o[s] = nbr_idx(w_idx_q, s, w_rho_q);
    push_pos_o = '0;
    push_pos_o[6:0] = w_pos;
    push_count_o = {1'b0, push_count};
    if (skip_push && SkipBeside) begin
      // Inputs 7 and 8, placed after the write stage's pushes
      for (int k = 0; k < SkipCap; k++) begin
        push_valid_o[PushInputs-SkipCap+k] = skip_n_q > 2'(k);
        push_label_o[PushInputs-SkipCap+k] = skip_root_q[k];
        push_idx_o[PushInputs-SkipCap+k]   = skip_idx_q[k];
        push_pos_o[PushInputs-SkipCap+k]   = push_count + 3'(k);
      end
      push_count_o = {1'b0, push_count} + 4'(skip_n_q);
    end else if (skip_push) begin
      push_valid_o[6:0] = {5'b0, skip_n_q == 2'd2, 1'b1};
      for (int k = 0; k < SkipCap; k++) begin
        push_label_o[k] = skip_root_q[k];
        push_idx_o[k]   = skip_idx_q[k];
        push_pos_o[k]   = 3'(k);
      end
      push_count_o = 4'(skip_n_q);
    end

    app_count   = w_first_q ? 3'($countones(w_app_q)) : '0;
    app_label_o = aq_head.root;
    for (int k = 0; k < AppLanes; k++) begin
      app_valid_o[k] = app_lane[k];
      app_idx_o[k]   = aq_head.bnd[app_slot[k]] ? BoundaryIdx :
          AppLabels ? idx_t'(aq_head_lab[app_slot[k]]) : aq_nbr[app_slot[k]];
    end

    update_valid_o = uq_count_q != '0 && !upd_defer;
    update_o = '0;
    update_o.label = label_t'(uq_q[uq_head_q].label);
    update_o.add_size = (int'(uq_q[uq_head_q].size) > MaxAdd) ? $bits(update_o.add_size)'(MaxAdd) :
        $bits(update_o.add_size)'(uq_q[uq_head_q].size);
    update_o.set_commit = uq_q[uq_head_q].commit;

    // Lost when a push or an append finds its list full, counted as the
    // entries are taken one at a time
    w_lost = w_first_q &&
        (int'(frontier_count_i) + int'(push_count) > FrontierCap ||
         int'(fusion_q) + int'(app_count) > FusionCap);
  end

  assign lost_o = w_lost;
  assign fusion_count_o = fusion_q;

  // Control state
  logic [3:0] ers_query_slots;
  assign ers_query_slots = ers_need;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      epoch_q      <= 1'b0;
      tail_q       <= '0;
      dispatch_q   <= '0;
      answered_q   <= '0;
      r_tail_q     <= '0;
      r_read_q     <= '0;
      r_head_q     <= '0;
      read_valid_q <= '0;
      skip_n_q     <= '0;
      upd_held_q   <= 1'b0;
      w_valid_q    <= 1'b0;
      w_first_q    <= 1'b0;
      w_upd_q      <= 1'b0;
      uq_head_q    <= '0;
      uq_tail_q    <= '0;
      uq_count_q   <= '0;
      w_app_q      <= '0;
      aq_head_q    <= 1'b0;
      aq_count_q   <= '0;
      ers_left_q   <= '0;
      ers_wait_q   <= '0;
      ers_open_q   <= 1'b0;
      fusion_q     <= '0;
    end else begin
      answered_q <= answered_next;
      tail_q <= find_add(tail_q, 2'(f0_take[0]) + 2'(f0_take[1]));
      dispatch_q <= find_add(dispatch_q, 2'(go[0]) + 2'(go[1]));
      if (dispatch_read) r_tail_q <= r_tail_q + 1'b1;
      if (read_go) r_read_q <= r_read_q + 1'b1;
      if (e_advance) r_head_q <= r_head_q + 1'b1;
      read_valid_q <= {read_valid_q[VpNbrLatency-2:0], read_go};
      if (skip_room) skip_n_q <= 2'(skip[0]) + 2'(skip[1]);
      upd_held_q <= update_valid_o && !update_ready_i;

      if (replay) begin
        epoch_q      <= !epoch_q;
        r_read_q     <= r_head_q;
        read_valid_q <= '0;
      end

      // Out of the grow phase, entries are dropped as their answers come
      if (!run_i) begin
        dispatch_q <= answered_next;
        r_read_q   <= r_tail_q;
        r_head_q   <= r_tail_q;
        skip_n_q   <= '0;
      end

      // Erasure queries of one entry, one a cycle
      if (e_query) begin
        ers_left_q <= ers_query_slots;
        ers_open_q <= 1'b1;
      end else if (ers_left_q != '0) begin
        ers_left_q[ers_pick] <= 1'b0;
      end
      ers_wait_q <= {ers_wait_q[ErsLatency-2:0], ers_q_valid_o};
      if (e_advance && ers_match) ers_open_q <= 1'b0;
      if (start_i) ers_open_q <= 1'b0;

      // Write stage
      if (w_done) begin
        w_valid_q <= e_advance && !e_bnd_root;
        w_first_q <= e_advance && !e_bnd_root;
        w_upd_q   <= e_advance && e_grows && absorb != '0;
        w_app_q   <= (e_advance && e_grows) ? append : '0;
      end else begin
        w_first_q <= 1'b0;
        if (aq_push) w_app_q <= '0;
        if (upd_take) w_upd_q <= 1'b0;
      end

      if (aq_pop) aq_head_q <= !aq_head_q;
      aq_count_q <= aq_count_q + 2'(aq_store) - 2'(aq_pop);

      if (uq_pop) uq_head_q <= uq_head_q + 1'b1;
      if (upd_take && !uq_merge) uq_tail_q <= uq_tail_q + UqW'(1);
      uq_count_q <= uq_count_q + (UqW + 1)'(upd_take && !uq_merge) - (UqW + 1)'(uq_pop);

      // An abandoned window keeps only the update the table is offered,
      // which must stay until it is taken, and drops its erasure queries
      if (abort_i) begin
        uq_tail_q  <= uq_head_q + UqW'(uq_count_q != '0 && (!update_ready_i || uq_pop));
        uq_count_q <= (UqW + 1)'(uq_count_q != '0 && !update_ready_i);
        ers_left_q <= '0;
        ers_open_q <= 1'b0;
        aq_count_q <= '0;
        skip_n_q   <= '0;
      end

      // Counts for the capacity checks
      if (start_i) begin
        fusion_q <= LoadGrown ? fusion_init_i : '0;
      end else begin
        fusion_q <= fusion_q + CountW'(app_count);
      end
    end
  end

  // Datapath registers
  always_ff @(posedge clk_i) begin
    for (int k = 0; k < 2; k++) begin
      automatic logic [FindSlotW-1:0] slot = find_slot(find_add(tail_q, 2'(k)));
      automatic logic [FindSlotW-1:0] answered_slot = find_slot(find_add(answered_q, 2'(k)));
      if (f0_take[k]) slot_vtx_q[slot] <= entry_vtx_i[k];
      if (answer_lane[k]) begin
        slot_root_q[answered_slot]   <= short_label_t'(find_rsp_i[k].root);
        slot_active_q[answered_slot] <= find_rsp_i[k].attr.parity && !find_rsp_i[k].attr.boundary;
        slot_bnd_q[answered_slot]    <= find_rsp_i[k].attr.boundary;
      end
    end
    skip_root_q <= skip_root_d;
    skip_idx_q  <= skip_idx_d;
    if (dispatch_read) r_slot_q[read_slot(r_tail_q)] <= read_entry;

    if (e_query) ers_vtx_q <= e_vtx;
    for (int k = 0; k < ErsLatency; k++) begin
      if (k == 0) ers_slot_q[0] <= ers_pick;
      else ers_slot_q[k] <= ers_slot_q[k-1];
    end
    if (ers_wait_q[ErsLatency-1]) ers_mask_q[ers_slot_q[ErsLatency-1]] <= ers_a_i.hit;
    if (e_query) ers_mask_q <= '0;

    if (uq_count_q != '0 && !upd_defer && update_ready_i && int'(uq_q[uq_head_q].size) > MaxAdd)
      uq_q[uq_head_q].size <= uq_q[uq_head_q].size - 3'(MaxAdd);
    if (upd_take && uq_merge) begin
      uq_q[uq_last].size   <= uq_q[uq_last].size + w_upd_size;
      uq_q[uq_last].commit <= uq_q[uq_last].commit || w_commit_q;
    end else if (upd_take) begin
      uq_q[uq_tail_q] <= '{label: w_root_q, size: w_upd_size, commit: w_commit_q};
    end
    if (aq_store) aq_lab_q[aq_head_q^aq_count_q[0]] <= w_lab_q;
    if (aq_store) begin
      aq_q[aq_head_q^aq_count_q[0]] <= '{
          root: w_root_q,
          idx: w_idx_q,
          rho: w_rho_q,
          slots: aq_bypass ? aq_left : w_app_q,
          bnd: w_app_bnd_q
      };
    end
    if (!aq_pop && aq_count_q != '0) aq_q[aq_head_q].slots <= aq_left;
    if (w_done) begin
      automatic logic commit = 1'b0;
      for (int s = 0; s < 6; s++) begin
        automatic int unsigned layer = int'(e_vtx.t) + ((s == 4) ? -1 : (s == 5) ? 1 : 0);
        if (absorb[s] && layer < int'(commit_layers_i)) commit = 1'b1;
      end
      w_vtx_q     <= e_vtx;
      w_idx_q     <= e_idx;
      w_rho_q     <= e_rho;
      w_root_q    <= short_label_t'(e_root);
      w_g_q       <= e_grows ? g_new : g_before;
      w_grew_q    <= e_grows && g_new != g_before;
      w_self_q    <= !e_grows || !all_complete;
      w_push_n_q  <= 3'(!e_grows || !all_complete) + (e_grows ? 3'($countones(absorb)) : 3'd0);
      w_abs_q     <= e_grows ? absorb : '0;
      w_app_bnd_q <= nbr_bnd;
      w_commit_q  <= commit;
      for (int s = 0; s < 6; s++) w_lab_q[s] <= short_label_t'(nbr_label[s]);
    end
  end

  // The step 1 inputs are left over with the predecoder
  logic unused_step;
  assign unused_step = ^{first_step_i, fusion_init_i};

  logic unused_answer;
  // The response's vertex is checked against the read slot in simulation only
  assign unused_answer = ^{find_rsp_i[0].label, find_rsp_i[1].label, find_rsp_i[1].tag,
                           nbr_rsp_i.vtx};

  // The write stage's last cycle counts as idle, because its appends are in
  // the fusion list by the next cycle
  assign busy_o = dispatch_q != tail_q || answered_q != tail_q || r_head_q != r_tail_q ||
      read_valid_q != '0 || skip_n_q != '0 ||
      (w_valid_q && !(w_done && !e_advance)) || ers_left_q != '0 || ers_wait_q != '0 ||
      (aq_count_q != '0 && !(aq_pop && aq_count_q == 2'd1)) || aq_store;
  assign upd_busy_o = uq_count_q != '0;

  // Assertions
`ifndef SYNTHESIS
  // Finds in flight, so that an answer is checked against the entry it meets
  typedef struct packed {
    label_t label;
    vtx_t   vtx;
  } sent_t;
  sent_t sent_q[$];

  always @(posedge clk_i) begin
    if (!rst_ni) sent_q.delete();
    else begin
      for (int k = 0; k < 2; k++) begin
        if (answer_lane[k]) begin
          automatic sent_t sent_head = sent_q.pop_front();
          a_answer_label : assert (sent_head.label == find_rsp_i[k].label);
          a_answer_entry :
          assert (sent_head.vtx == slot_vtx_q[find_slot(find_add(answered_q, 2'(k)))]);
        end
      end
      for (int k = 0; k < 2; k++)
      if (f0_take[k]) sent_q.push_back('{label: find_o[k].label, vtx: entry_vtx_i[k]});
    end
  end
  a_response_expected :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      e_valid |-> nbr_valid_i && nbr_rsp_i.tag[0] == epoch_q && nbr_rsp_i.vtx == r_slot_q[e_slot].vtx);
  a_answer_taken :
  assert property (@(posedge clk_i) disable iff (!rst_ni) answer_lane[0] |-> answered_q != tail_q);
  a_answer_lanes :
  assert property (@(posedge clk_i) disable iff (!rst_ni) answer_lane[1] |-> answer_lane[0]);
  a_push_count :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      w_first_q |-> int'(w_push_n_q) == $countones(
      {w_self_q, w_abs_q}
  ));
  if (SkipBeside) begin : g_skip_beside
    a_skip_beside :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        skip_push && w_first_q |-> push_idle_i && w_push_n_q <= 3'd4);
  end else begin : g_skip_alone
    a_skip_alone :
    assert property (@(posedge clk_i) disable iff (!rst_ni) !(skip_push && w_first_q));
  end
`endif

endmodule
