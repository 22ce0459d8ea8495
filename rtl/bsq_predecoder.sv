// Isolated-pair predecoder on the vertex plane's neighborhood port.
// Items wait in a short in-order queue. A defect that is not erased reads its
// neighborhood, and when it has exactly one defect neighbor over a window
// edge and that neighbor is not erased, the neighbor's neighborhood is read
// too. The two are a pair when the neighbor's only defect neighbor is the
// first. Answers leave in item order, and reads of different items overlap.
module bsq_predecoder
  import bsq_pkg::*;
#(
    parameter cfg_t Cfg = CfgDefault,
    parameter type geom_t = vp_geom_t,
    parameter type item_t = load_item_t,
    parameter type pd_item_t = bsq_pkg::pd_item_t,
    parameter type nbr_req_t = vp_nbr_req_t,
    parameter type nbr_rsp_t = vp_nbr_rsp_t
) (
    input  logic     clk_i,
    input  logic     rst_ni,
    input  logic     geom_valid_i,
    input  geom_t    geom_i,
    input  logic     flush_i,
    // Candidates from the growth engine
    input  logic     in_valid_i,
    output logic     in_ready_o,
    input  item_t    in_item_i,
    // Answers
    output logic     out_valid_o,
    input  logic     out_ready_i,
    output pd_item_t out_item_o,
    // Neighborhood port
    output logic     nbr_valid_o,
    output nbr_req_t nbr_req_o,
    input  logic     nbr_valid_i,
    input  nbr_rsp_t nbr_rsp_i,
    output logic     idle_o
);

  localparam int unsigned Entries = 4;
  localparam int unsigned IndexW = $clog2(Entries);

  typedef logic [IndexW-1:0] index_t;

  // A judged item is always a defect with no erased slot, so its flag bits
  // are free while it waits and hold the partner slot
  typedef enum logic [2:0] {
    StPlain  = 3'd0,
    StAlone  = 3'd1,
    StPaired = 3'd2,
    StIssue  = 3'd3,
    StWait   = 3'd4,
    StCheck  = 3'd5
  } state_e;

  typedef struct packed {
    vtx_t       vtx;
    logic [5:0] flags;
    logic       layer_end;
    logic       last;
  } entry_t;

  typedef struct packed {
    logic   epoch;
    logic   partner;
    index_t index;
  } tag_t;

  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic judged(item_t item);
    return item.defect && !item.erased;
  endfunction

  // Vertex in a neighbor slot of a vertex inside the window
  function automatic vtx_t neighbor(vtx_t vtx, slot_e slot, logic basis);
    vtx_t next;
    logic flip;
    flip = vtx.y[0] ^ basis;
    next = vtx;
    case (slot)
      SlotUpLeft: begin
        next.y = vtx.y - 1'b1;
        next.x = flip ? vtx.x - 1'b1 : vtx.x;
      end
      SlotUpRight: begin
        next.y = vtx.y - 1'b1;
        next.x = flip ? vtx.x : vtx.x + 1'b1;
      end
      SlotDownLeft: begin
        next.y = vtx.y + 1'b1;
        next.x = flip ? vtx.x - 1'b1 : vtx.x;
      end
      SlotDownRight: begin
        next.y = vtx.y + 1'b1;
        next.x = flip ? vtx.x : vtx.x + 1'b1;
      end
      SlotBelow: next.t = vtx.t - 1'b1;
      default:   next.t = vtx.t + 1'b1;
    endcase
    return next;
  endfunction

  // Defect neighbors over window edges: none, one (and which), or more
  typedef struct packed {
    logic  one;
    slot_e slot;
  } sole_t;

  function automatic sole_t sole_defect(nbr_rsp_t rsp);
    sole_t       sole;
    logic  [5:0] hit;
    for (int slot = 0; slot < 6; slot++) begin
      hit[slot] = rsp.slot[slot].kind == SlotVertex && rsp.slot[slot].field.defect;
    end
    sole.one  = hit != '0 && (hit & (hit - 1'b1)) == '0;
    sole.slot = SlotUpLeft;
    for (int slot = 5; slot >= 0; slot--) begin
      if (hit[slot]) sole.slot = slot_e'(slot);
    end
    return sole;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  logic                 basis_q;
  logic                 epoch_q;
  entry_t [Entries-1:0] entry_q;
  state_e [Entries-1:0] state_q;
  index_t               head_q;
  index_t               tail_q;
  logic   [   IndexW:0] count_q;

  always_ff @(posedge clk_i) begin
    if (geom_valid_i) basis_q <= geom_i.basis;
  end

  // Answers from the port
  tag_t   rsp_tag;
  logic   rsp_ours;
  sole_t  rsp_sole;
  logic   rsp_clear;
  logic   rsp_partner;
  state_e rsp_state;

  assign rsp_tag = tag_t'(nbr_rsp_i.tag[$bits(tag_t)-1:0]);
  assign rsp_ours = nbr_valid_i && rsp_tag.epoch == epoch_q && !flush_i;
  assign rsp_sole = sole_defect(nbr_rsp_i);
  assign rsp_clear = !nbr_rsp_i.center.erased && nbr_rsp_i.center.defect;
  assign rsp_partner = rsp_ours && !rsp_tag.partner && rsp_sole.one && rsp_clear &&
      !nbr_rsp_i.slot[rsp_sole.slot].field.erased;
  assign rsp_state = rsp_tag.partner && rsp_sole.one && rsp_clear ? StPaired : StAlone;

  // Port requests: a partner read in the cycle the first answer asks for
  // it, else a first read, oldest first, else the first read of an
  // arriving item
  logic                 in_fire;
  logic   [Entries-1:0] want_first;
  logic                 issue;
  logic                 issue_input;
  index_t               issue_index;
  index_t               slot_index;
  vtx_t                 issue_vtx;

  always_comb begin
    for (int i = 0; i < Entries; i++) want_first[i] = state_q[i] == StIssue;
    issue       = 1'b0;
    issue_input = 1'b0;
    issue_index = '0;
    for (int age = Entries - 1; age >= 0; age--) begin
      slot_index = head_q + index_t'(age);
      if (want_first[slot_index] && !rsp_partner) begin
        issue       = 1'b1;
        issue_index = slot_index;
      end
    end
    // A read that leaves with a flush carries the old epoch and is dropped
    if (!issue && !rsp_partner && in_valid_i && in_ready_o && judged(in_item_i)) begin
      issue       = 1'b1;
      issue_input = 1'b1;
      issue_index = tail_q;
    end
    if (rsp_partner) issue_vtx = neighbor(nbr_rsp_i.vtx, rsp_sole.slot, basis_q);
    else if (issue_input) issue_vtx = in_item_i.vtx;
    else issue_vtx = entry_q[issue_index].vtx;
  end

  assign nbr_valid_o = issue || rsp_partner;
  assign nbr_req_o.vtx = issue_vtx;
  assign nbr_req_o.tag = VpTagW'({epoch_q, rsp_partner, rsp_partner ? rsp_tag.index : issue_index});

  // Queue
  entry_t head;
  state_e head_state;
  logic   out_fire;
  entry_t in_entry;

  assign in_ready_o = count_q != (IndexW + 1)'(Entries);
  assign in_fire = in_valid_i && in_ready_o && !flush_i;
  assign out_valid_o = count_q != '0 &&
      (head_state == StPlain || head_state == StAlone || head_state == StPaired);
  assign out_fire = out_valid_o && out_ready_i && !flush_i;

  assign in_entry.vtx = in_item_i.vtx;
  assign in_entry.flags = {in_item_i.defect, in_item_i.erased, in_item_i.erased_slots};
  assign in_entry.layer_end = in_item_i.layer_end;
  assign in_entry.last = in_item_i.last;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      epoch_q <= 1'b0;
      head_q  <= '0;
      tail_q  <= '0;
      count_q <= '0;
      state_q <= '{default: StPlain};
    end else if (flush_i) begin
      epoch_q <= !epoch_q;
      head_q  <= '0;
      tail_q  <= '0;
      count_q <= '0;
      state_q <= '{default: StPlain};
    end else begin
      if (issue && !issue_input) state_q[issue_index] <= StWait;
      if (rsp_ours) state_q[rsp_tag.index] <= rsp_partner ? StCheck : rsp_state;
      if (in_fire) state_q[tail_q] <= !judged(in_item_i) ? StPlain : issue_input ? StWait : StIssue;
      if (in_fire) tail_q <= tail_q + 1'b1;
      if (out_fire) head_q <= head_q + 1'b1;
      count_q <= count_q + (IndexW + 1)'(in_fire) - (IndexW + 1)'(out_fire);
    end
  end

  always_ff @(posedge clk_i) begin
    if (in_fire) entry_q[tail_q] <= in_entry;
    if (rsp_ours && !rsp_tag.partner) entry_q[rsp_tag.index].flags[2:0] <= rsp_sole.slot;
  end

  // Answer of the oldest item, taken from the port in the cycle it arrives
  assign head = entry_q[head_q];
  assign head_state = rsp_ours && !rsp_partner && rsp_tag.index == head_q ? rsp_state :
      state_q[head_q];

  always_comb begin
    out_item_o.item.vtx       = head.vtx;
    out_item_o.item.layer_end = head.layer_end;
    out_item_o.item.last      = head.last;
    out_item_o.pair           = PairNone;
    out_item_o.partner        = SlotUpLeft;
    if (head_state == StPlain) begin
      out_item_o.item.defect       = head.flags[5];
      out_item_o.item.erased       = head.flags[4];
      out_item_o.item.erased_slots = head.flags[3:0];
    end else begin
      out_item_o.item.defect       = 1'b1;
      out_item_o.item.erased       = 1'b0;
      out_item_o.item.erased_slots = '0;
    end
    if (head_state == StPaired) begin
      out_item_o.partner = slot_e'(head.flags[2:0]);
      out_item_o.pair = (head.flags[2:0] == 3'(SlotDownLeft) || head.flags[2:0] == 3'(SlotDownRight) ||
          head.flags[2:0] == 3'(SlotAbove)) ? PairFirst : PairSecond;
    end
  end

  assign idle_o = count_q == '0;

  logic unused_cfg;
  assign unused_cfg = ^{Cfg, geom_i};

  // Assertions
`ifndef SYNTHESIS
  vtx_t expected_vtx;

  assign expected_vtx = rsp_tag.partner ? neighbor(
      entry_q[rsp_tag.index].vtx, slot_e'(entry_q[rsp_tag.index].flags[2:0]), basis_q
  ) : entry_q[rsp_tag.index].vtx;

  a_answer_waited :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rsp_ours |-> state_q[rsp_tag.index] == (rsp_tag.partner ? StCheck : StWait));
  a_answer_vertex :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rsp_ours |-> nbr_rsp_i.vtx == expected_vtx);
  a_count :
  assert property (@(posedge clk_i) disable iff (!rst_ni) count_q <= (IndexW + 1)'(Entries));
  a_out_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      out_valid_o && !out_ready_i && !flush_i |=> out_valid_o && $stable(
      out_item_o
  ));
  a_in_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      in_valid_i && !in_ready_o && !flush_i |=> flush_i || in_valid_i && $stable(
      in_item_i
  ));
  a_judged_flags :
  assert property (@(posedge clk_i) disable iff (!rst_ni) in_fire && judged(
      in_item_i
  ) |-> in_item_i.erased_slots == '0);
`endif

endmodule
