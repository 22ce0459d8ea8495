// Isolated-pair predecoder on the vertex plane's neighborhood port.
// Items wait in a short in-order queue. A defect that is not erased reads its
// neighborhood, and when it has exactly one defect neighbor over a window
// edge and that neighbor is not erased, the neighbor's neighborhood is read
// too. The two are a pair when the neighbor's only defect neighbor is the
// first. With unequal weights only a neighbor across the lighter edge is
// read. Answers leave in item order, and reads of different items overlap.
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

  localparam int unsigned Entries = 5;
  localparam int unsigned IndexW = $clog2(Entries);

  typedef logic [IndexW-1:0] index_t;

  // A judged item is always a defect with no erased slot, so the four
  // erased-slot bits of its entry are free while it waits. They hold its
  // state, and the partner slot once the first answer has named one. Slot
  // codes 6 and 7 are no slot, so they name the states without a partner.
  typedef enum logic [3:0] {
    CodeIssue = 4'b0110,
    CodeWait  = 4'b0111,
    CodeAlone = 4'b1110
  } code_e;

  localparam logic CodeCheck = 1'b0;
  localparam logic CodePaired = 1'b1;

  typedef struct packed {
    vtx_t       vtx;
    logic       erased;
    logic [3:0] code;
    logic       layer_end;
    logic       last;
  } entry_t;

  // An entry has one read out at a time, so its state tells a first answer
  // from a partner answer
  typedef struct packed {
    logic   epoch;
    index_t index;
  } tag_t;

  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic judged(logic defect, logic erased);
    return defect && !erased;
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

  function automatic index_t step(index_t index);
    return (index == index_t'(Entries - 1)) ? '0 : index + 1'b1;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  logic                 basis_q;
  logic                 space_ok_q;
  logic                 time_ok_q;
  logic                 epoch_q;
  entry_t [Entries-1:0] entry_q;
  index_t               head_q;
  index_t               tail_q;
  logic                 full_q;
  logic   [Entries-1:0] defect_q;

  // A pair across the heavier edge would take a g that completes the lighter
  // edges around it from one side, so only the lighter kind may pair
  always_ff @(posedge clk_i) begin
    if (geom_valid_i) begin
      basis_q    <= geom_i.basis;
      space_ok_q <= geom_i.weight_space <= geom_i.weight_time;
      time_ok_q  <= geom_i.weight_time <= geom_i.weight_space;
    end
  end

  // Answers from the port
  tag_t        rsp_tag;
  logic        rsp_ours;
  logic        rsp_second;
  sole_t       rsp_sole;
  logic        rsp_clear;
  logic        rsp_partner;
  logic        rsp_light;
  logic  [3:0] rsp_code;

  assign rsp_tag = tag_t'(nbr_rsp_i.tag[$bits(tag_t)-1:0]);
  assign rsp_ours = nbr_valid_i && rsp_tag.epoch == epoch_q && !flush_i;
  assign rsp_second = entry_q[rsp_tag.index].code != CodeWait;
  assign rsp_sole = sole_defect(nbr_rsp_i);
  assign rsp_clear = !nbr_rsp_i.center.erased && nbr_rsp_i.center.defect;
  assign rsp_light = (rsp_sole.slot == SlotBelow || rsp_sole.slot == SlotAbove) ? time_ok_q :
      space_ok_q;
  assign rsp_partner = rsp_ours && !rsp_second && rsp_sole.one && rsp_clear && rsp_light &&
      !nbr_rsp_i.slot[rsp_sole.slot].field.erased;

  // New code of the answered entry
  always_comb begin
    if (rsp_partner) rsp_code = {CodeCheck, rsp_sole.slot};
    else if (rsp_second && rsp_sole.one && rsp_clear)
      rsp_code = {CodePaired, entry_q[rsp_tag.index].code[2:0]};
    else rsp_code = CodeAlone;
  end

  // Port requests: a partner read in the cycle the first answer asks for
  // it, else a waiting first read, else the first read of an arriving item.
  // The partner read is chosen last, so the answer only drives the final
  // multiplexer.
  logic                 in_fire;
  logic                 in_judged;
  logic   [Entries-1:0] want_first;
  logic                 first_valid;
  logic                 first_input;
  index_t               first_index;
  vtx_t                 first_vtx;
  logic                 issue;
  logic                 issue_input;

  assign in_judged = judged(in_item_i.defect, in_item_i.erased);

  always_comb begin
    for (int i = 0; i < Entries; i++) begin
      want_first[i] = judged(defect_q[i], entry_q[i].erased) && entry_q[i].code == CodeIssue;
    end
    first_valid = 1'b0;
    first_input = 1'b0;
    first_index = '0;
    for (int i = Entries - 1; i >= 0; i--) begin
      if (want_first[i]) begin
        first_valid = 1'b1;
        first_index = index_t'(i);
      end
    end
    if (!first_valid && in_valid_i && in_ready_o && in_judged) begin
      first_valid = 1'b1;
      first_input = 1'b1;
      first_index = tail_q;
    end
    first_vtx = first_input ? in_item_i.vtx : entry_q[first_index].vtx;
  end

  assign issue = first_valid && !rsp_partner;
  assign issue_input = first_input && !rsp_partner;
  assign nbr_valid_o = first_valid || rsp_partner;
  assign nbr_req_o.vtx = rsp_partner ? neighbor(nbr_rsp_i.vtx, rsp_sole.slot, basis_q) : first_vtx;
  assign nbr_req_o.tag = VpTagW'({epoch_q, rsp_partner ? rsp_tag.index : first_index});

  // Queue
  entry_t head;
  logic   head_done;
  logic   empty;
  logic   out_fire;
  entry_t in_entry;

  assign empty = head_q == tail_q && !full_q;
  assign in_ready_o = !full_q;
  assign in_fire = in_valid_i && in_ready_o && !flush_i;
  assign out_valid_o = !empty && head_done;
  assign out_fire = out_valid_o && out_ready_i && !flush_i;

  always_comb begin
    in_entry.vtx       = in_item_i.vtx;
    in_entry.erased    = in_item_i.erased;
    in_entry.code      = in_item_i.erased_slots;
    in_entry.layer_end = in_item_i.layer_end;
    in_entry.last      = in_item_i.last;
    if (in_judged) in_entry.code = issue_input ? CodeWait : CodeIssue;
  end

  // The defect bits are kept apart with a reset, because they also decide
  // which entries may ask for a read. Clearing them at reset and flush keeps
  // a power-up or stale entry from ever sending one.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      epoch_q  <= 1'b0;
      head_q   <= '0;
      tail_q   <= '0;
      full_q   <= 1'b0;
      defect_q <= '0;
    end else if (flush_i) begin
      epoch_q  <= !epoch_q;
      head_q   <= '0;
      tail_q   <= '0;
      full_q   <= 1'b0;
      defect_q <= '0;
    end else begin
      if (in_fire) defect_q[tail_q] <= in_item_i.defect;
      if (in_fire) tail_q <= step(tail_q);
      if (out_fire) head_q <= step(head_q);
      if (in_fire != out_fire) full_q <= in_fire && step(tail_q) == head_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (issue && !issue_input) entry_q[first_index].code <= CodeWait;
    if (rsp_ours) entry_q[rsp_tag.index].code <= rsp_code;
    if (in_fire) entry_q[tail_q] <= in_entry;
  end

  // Answer of the oldest item, taken from the port in the cycle it arrives
  logic [3:0] head_code;
  logic       head_judged;

  assign head = entry_q[head_q];
  assign head_judged = judged(defect_q[head_q], head.erased);
  assign head_code = rsp_ours && !rsp_partner && rsp_tag.index == head_q ? rsp_code : head.code;
  assign head_done = !head_judged || head_code[3] == CodePaired;

  always_comb begin
    out_item_o.item.vtx          = head.vtx;
    out_item_o.item.defect       = defect_q[head_q];
    out_item_o.item.erased       = head.erased;
    out_item_o.item.erased_slots = head_judged ? '0 : head.code;
    out_item_o.item.layer_end    = head.layer_end;
    out_item_o.item.last         = head.last;
    out_item_o.pair              = PairNone;
    out_item_o.partner           = SlotUpLeft;
    if (head_judged && head_code != CodeAlone) begin
      out_item_o.partner = slot_e'(head_code[2:0]);
      out_item_o.pair = (head_code[2:0] == 3'(SlotDownLeft) || head_code[2:0] == 3'(SlotDownRight) ||
          head_code[2:0] == 3'(SlotAbove)) ? PairFirst : PairSecond;
    end
  end

  assign idle_o = empty;

  logic unused_cfg;
  assign unused_cfg = ^{Cfg, geom_i};

  // Assertions
`ifndef SYNTHESIS
  vtx_t expected_vtx;

  assign expected_vtx = rsp_second ? neighbor(
      entry_q[rsp_tag.index].vtx, slot_e'(entry_q[rsp_tag.index].code[2:0]), basis_q
  ) : entry_q[rsp_tag.index].vtx;

  a_answer_waited :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rsp_ours |-> judged(
      defect_q[rsp_tag.index], entry_q[rsp_tag.index].erased
  ) && (entry_q[rsp_tag.index].code == CodeWait ||
        entry_q[rsp_tag.index].code[3] == CodeCheck && entry_q[rsp_tag.index].code[2:1] != 2'b11));
  a_answer_vertex :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rsp_ours |-> nbr_rsp_i.vtx == expected_vtx);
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
  assert property (@(posedge clk_i) disable iff (!rst_ni) in_fire && in_judged |->
      in_item_i.erased_slots == '0);
`endif

endmodule
