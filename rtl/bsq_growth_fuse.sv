// Fusion phase of the growth engine, one fusion-list entry a cycle. Each
// entry reads the label of the vertex it reached: a pair code claims the
// pair for the entry's cluster, a label is united with it, and a boundary
// entry sets the boundary flag. The claims of the two entries ahead are
// forwarded by vertex. While the table is busy the issue stage U holds its
// request, and the entries behind it go round the read stages again. Without
// the predecoder an entry already carries the label and skips the read.
module bsq_growth_fuse
  import bsq_pkg::*;
  import bsq_growth_pkg::*;
#(
    parameter cfg_t Cfg = CfgDefault,
    parameter type merge_req_t = uf_merge_req_t,
    parameter type update_t = uf_update_t,
    parameter type nbr_req_t = vp_nbr_req_t,
    parameter type nbr_rsp_t = vp_nbr_rsp_t,
    parameter type wr_t = vp_wr_t,
    localparam int unsigned LabelW = int'(Cfg.label_w),
    localparam int unsigned EntryW = LabelW + IdxW,
    localparam int unsigned CountW = 11
) (
    input  logic                                 clk_i,
    input  logic                                 rst_ni,
    input  logic                                 run_i,
    input  logic                                 abort_i,
    input  logic                                 basis_i,
    input  logic       [WinLenW-1:0]             commit_layers_i,
    input  logic       [ CountW-1:0]             frontier_count_i,
    // Fusion-list entries
    input  logic                                 entry_valid_i,
    output logic                                 entry_ready_o,
    input  logic       [ EntryW-1:0]             entry_i,
    input  vtx_t                                 entry_vtx_i,
    output logic                                 eval_o,
    // Cluster table
    output logic                                 merge_valid_o,
    input  logic                                 merge_ready_i,
    output merge_req_t                           merge_o,
    output logic                                 update_valid_o,
    input  logic                                 update_ready_i,
    output update_t                              update_o,
    // Plane
    output logic                                 nbr_valid_o,
    output nbr_req_t                             nbr_req_o,
    input  logic                                 nbr_valid_i,
    input  nbr_rsp_t                             nbr_rsp_i,
    input  idx_t                                 nbr_idx_i,
    output logic                                 wr_valid_o,
    output wr_t                                  wr_o,
    // Claimed pairs go on the next step's list
    output logic       [        1:0]             push_valid_o,
    output logic       [        1:0][EntryW-1:0] push_entry_o,
    output logic                                 lost_o,
    output logic                                 busy_o
);

  localparam int unsigned FrontierCap = frontier_cap(Cfg);
  localparam int unsigned Stages = VpNbrLatency + 1;
  localparam label_t PairLow = label_mark(Cfg, 0);
  localparam label_t PairHigh = label_mark(Cfg, 5);

  typedef logic [LabelW-1:0] short_label_t;

  typedef struct packed {
    logic valid;
    logic boundary;
    short_label_t root;
  } stage_t;

  // Stage 0 issues the read, the last stage meets the response
  stage_t       [Stages-1:0] stage_q;
  logic         [Stages-1:0] valid_q;
  logic         [Stages-1:0] stale_q;
  logic         [Stages-1:0] boundary_q;
  short_label_t [Stages-1:0] root_q;
  vtx_t                      read_vtx_q;
  logic                      epoch_q;
  logic                      u_wait;
  logic                      take;
  logic                      recirc;
  logic                      turn_back;
  logic                      e_fresh;
  logic                      e_accept;
  logic                      e_to_u;
  idx_t                      entry_idx;

  // Without the predecoder an entry carries the label it reached instead of
  // the vertex, because no label changes after growth has read it. It then
  // goes straight to U, and U waiting only holds the list.
  localparam bit Direct = !Cfg.predecode;

  // An entry that meets a waiting U goes round the stages again with a new
  // read, and every entry behind it follows once, so the order holds. No
  // entry is taken from the list while one of them is still going round.
  assign entry_idx = entry_i[IdxW-1:0];

  always_comb begin
    for (int k = 0; k < Stages; k++)
    stage_q[k] = '{valid: valid_q[k], boundary: boundary_q[k], root: root_q[k]};
  end

  assign nbr_valid_o = stage_q[0].valid && !stage_q[0].boundary;
  always_comb begin
    nbr_req_o     = '0;
    nbr_req_o.vtx = read_vtx_q;
    nbr_req_o.tag = {{(VpTagW - 1) {1'b0}}, epoch_q};
  end

  // Decide at the response
  stage_t e;
  logic e_read;
  idx_t e_idx;
  logic e_rho;
  label_t e_label;
  logic e_pair;
  slot_e e_slot;
  logic e_commit;

  // Issue stage: one table request, and for a claim the plane write and
  // the two pushes
  logic u_valid_q;
  logic u_boundary_q;
  logic u_claim_q;
  logic u_merge_q;
  short_label_t u_root_q;
  short_label_t u_label_q;
  vtx_t u_vtx_q;
  idx_t u_idx_q;
  idx_t u_partner_q;
  slot_e u_slot_q;
  logic u_commit_q;
  logic u_ready;
  logic u_go;


  always_comb begin
    e       = stage_q[Stages-1];
    e_read  = e.valid && !stale_q[Stages-1] && !e.boundary;
    e_idx   = nbr_idx_i;
    e_rho   = idx_rho(e_idx, basis_i);
    e_label = nbr_rsp_i.center.label;
    // The plane has not seen the claim in U, which writes as it leaves
    if (u_valid_q && u_claim_q && (e_idx == u_idx_q || e_idx == u_partner_q))
      e_label = label_t'(u_root_q);
    e_pair = e_label >= PairLow && e_label <= PairHigh;
    e_slot = slot_e'(3'(e_label - PairLow));
    e_commit = int'(nbr_rsp_i.vtx.t) < int'(commit_layers_i) ||
        (e_slot == SlotBelow && int'(nbr_rsp_i.vtx.t) <= int'(commit_layers_i));
  end

  logic u_issue;

  assign take = run_i && entry_valid_i && (Direct ? !u_valid_q || u_go : !recirc && stale_q == '0);
  assign entry_ready_o = take;

  // A merge of two labels of one cluster is still sent, because the table
  // answers it as a find of both
  assign u_issue = u_go && (u_claim_q || u_merge_q || u_boundary_q);

  // U holds its entry while the table is busy, and every fresh entry that
  // meets it then is turned back, whether it needs a request or not, so
  // that the list's ready waits for no compare of the response. An entry
  // that needs no request is dropped at E.
  always_comb begin
    automatic logic e_request;
    u_ready = (u_boundary_q || u_claim_q) ? update_ready_i : u_merge_q ? merge_ready_i : 1'b1;
    u_go = u_valid_q && u_ready;
    u_wait = u_valid_q && !u_ready;
    e_fresh = e.valid && !stale_q[Stages-1];
    turn_back = e_fresh && u_wait;
    recirc = e.valid && (stale_q[Stages-1] || turn_back);
    e_request = e.boundary || (e_read && (e_pair || e_label != label_t'(e.root)));
    e_accept = e_fresh && !turn_back;
    e_to_u = e_accept && e_request;
    if (Direct) begin
      e_accept = take;
      e_to_u   = take;
    end
  end

  assign eval_o = e_accept;

  always_comb begin
    merge_valid_o = u_issue && u_merge_q;
    merge_o = '0;
    merge_o.label_a = label_t'(u_root_q);
    merge_o.label_b = label_t'(u_label_q);

    update_valid_o = u_issue && (u_boundary_q || u_claim_q);
    update_o = '0;
    update_o.label = label_t'(u_root_q);
    update_o.set_boundary = u_boundary_q;
    update_o.add_size = u_claim_q ? 2'd2 : 2'd0;
    update_o.set_commit = u_claim_q && u_commit_q;
  end

  // The claim's write leaves with the table update and its pushes a cycle
  // later, the earlier vertex first. The pushes come from flops because the
  // table's ready would otherwise run on into the list's write mask.
  logic partner_first;
  logic claim_go;
  logic push_q;
  logic [1:0][EntryW-1:0] push_entry_q;

  assign partner_first = u_slot_q == SlotUpLeft || u_slot_q == SlotUpRight || u_slot_q == SlotBelow;
  assign claim_go = u_go && u_claim_q;

  always_comb begin
    wr_valid_o = claim_go;
    wr_o = '0;
    wr_o.vtx = u_vtx_q;
    wr_o.center_en.label = 1'b1;
    wr_o.slot_label_en[u_slot_q] = 1'b1;
    wr_o.value.label = label_t'(u_root_q);

    push_valid_o = {2{push_q}};
    push_entry_o = push_entry_q;
  end

  // The pushes of the claim before are not counted yet
  assign lost_o = claim_go && int'(frontier_count_i) + (push_q ? 4 : 2) > FrontierCap;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q   <= '0;
      stale_q   <= '0;
      epoch_q   <= 1'b0;
      u_valid_q <= 1'b0;
      push_q    <= 1'b0;
    end else begin
      push_q  <= claim_go && !abort_i;
      valid_q <= {valid_q[Stages-2:0], !Direct && (take || recirc)};
      stale_q <= {stale_q[Stages-2:0], 1'b0};
      if (e_to_u) u_valid_q <= 1'b1;
      else if (u_go) u_valid_q <= 1'b0;

      // A fresh entry turned back marks the reads behind it
      if (turn_back) begin
        stale_q[Stages-1:1] <= valid_q[Stages-2:0];
        epoch_q <= !epoch_q;
      end

      // An abandoned window drops every entry. A table request is only
      // ever offered in a cycle in which it is taken, so none is withdrawn.
      if (abort_i) begin
        valid_q   <= '0;
        stale_q   <= '0;
        u_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    boundary_q <= {boundary_q[Stages-2:0], recirc ? e.boundary : entry_idx == BoundaryIdx};
    root_q     <= {root_q[Stages-2:0], recirc ? e.root : short_label_t'(entry_i[EntryW-1:IdxW])};
    read_vtx_q <= recirc ? nbr_rsp_i.vtx : entry_vtx_i;
    if (claim_go) begin
      push_entry_q[0] <= {u_root_q, partner_first ? u_partner_q : u_idx_q};
      push_entry_q[1] <= {u_root_q, partner_first ? u_idx_q : u_partner_q};
    end
    if (e_to_u && Direct) begin
      u_boundary_q <= entry_idx == BoundaryIdx;
      u_claim_q    <= 1'b0;
      u_merge_q    <= entry_idx != BoundaryIdx;
      u_root_q     <= short_label_t'(entry_i[EntryW-1:IdxW]);
      u_label_q    <= short_label_t'(entry_idx);
    end else if (e_to_u) begin
      u_boundary_q <= e.boundary;
      u_claim_q    <= e_read && e_pair;
      u_merge_q    <= !e.boundary && !e_pair;
      u_root_q     <= e.root;
      u_label_q    <= short_label_t'(e_label);
      u_vtx_q      <= nbr_rsp_i.vtx;
      u_idx_q      <= e_idx;
      u_partner_q  <= nbr_idx(e_idx, int'(e_slot), e_rho);
      u_slot_q     <= e_slot;
      u_commit_q   <= e_commit;
    end
  end

  // Responses are matched by stage, and only the center and slot kinds are read
  logic unused_rsp;
  assign unused_rsp = ^{nbr_valid_i, nbr_rsp_i};

  always_comb begin
    // U's last cycle counts as idle unless it claims, because the claim's
    // pushes leave in the next cycle, which then counts as idle
    busy_o = (u_valid_q && !u_go) || claim_go;
    for (int k = 0; k < Stages; k++) if (stage_q[k].valid) busy_o = 1'b1;
  end

  // Assertions
`ifndef SYNTHESIS
  a_response_in_step :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      e_read |-> nbr_valid_i && nbr_rsp_i.tag[0] == epoch_q);
  a_u_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni) e_to_u |-> !u_wait);
  a_turned_back_read :
  assert property (@(posedge clk_i) disable iff (!rst_ni) recirc && !e.boundary |-> nbr_valid_i);
  a_one_table_request :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(merge_valid_o && update_valid_o));
  a_claim_partner_exists :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      e_read && e_pair |-> nbr_rsp_i.slot[e_slot].kind == SlotVertex);
`endif

endmodule
