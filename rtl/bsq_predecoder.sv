// Isolated-pair predecoder on the vertex plane's neighborhood port.
// Items wait in a short in-order queue, and every seed (a defect with no
// erased slot) reads its neighborhood once, in item order. A seed whose only
// seed neighbor comes later waits for that neighbor's own read when the
// neighbor is already queued, and otherwise reads it ahead and keeps its
// answer in a small table until it arrives, so every pair is decided from
// the later seed's read. Answers leave in item order.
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

  localparam int unsigned Entries = 8;
  localparam int unsigned IndexW = $clog2(Entries);
  localparam int unsigned KeptEntries = 2;

  typedef logic [IndexW-1:0] index_t;

  // A judged item is always a defect with no erased slot, so the four
  // erased-slot bits of its entry are free while it waits. They hold its
  // state and partner slot. Slot codes 6 and 7 are no slot, so they name the
  // states without a partner.
  typedef enum logic [3:0] {
    CodeIssue = 4'b0110,
    CodeWait  = 4'b0111,
    CodeAlone = 4'b1110,
    CodeKept  = 4'b1111
  } code_e;

  localparam logic CodeLinked = 1'b0;
  localparam logic CodePaired = 1'b1;

  typedef struct packed {
    vtx_t       vtx;
    logic       erased;
    logic [3:0] code;
    logic       layer_end;
    logic       last;
  } entry_t;

  // A read-ahead answer waiting for its seed to arrive
  typedef struct packed {
    vtx_t       vtx;
    logic [3:0] code;
  } kept_t;

  // An entry has one read out at a time, so its state tells an answer to its
  // own read from an answer to a partner read
  typedef struct packed {
    logic   epoch;
    index_t index;
  } tag_t;

  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic judged(logic defect, logic erased);
    return defect && !erased;
  endfunction

  // Slot of the way back, and slots that lead to a later item
  function automatic logic [2:0] opposite(logic [2:0] slot);
    return (slot[2]) ? {2'b10, !slot[0]} : 3'd3 - slot;
  endfunction

  function automatic logic later(logic [2:0] slot);
    return slot == 3'(SlotDownLeft) || slot == 3'(SlotDownRight) || slot == 3'(SlotAbove);
  endfunction

  // Defect neighbors over window edges: none, one (and which), or more
  typedef struct packed {
    logic       one;
    logic [2:0] slot;
  } sole_t;

  function automatic sole_t sole_defect(nbr_rsp_t rsp);
    sole_t       sole;
    logic  [5:0] hit;
    for (int slot = 0; slot < 6; slot++) begin
      hit[slot] = rsp.slot[slot].kind == SlotVertex && rsp.slot[slot].field.defect;
    end
    sole.one  = hit != '0 && (hit & (hit - 1'b1)) == '0;
    sole.slot = '0;
    for (int slot = 5; slot >= 0; slot--) begin
      if (hit[slot]) sole.slot = 3'(slot);
    end
    return sole;
  endfunction

  function automatic index_t step(index_t index);
    return (index == index_t'(Entries - 1)) ? '0 : index + 1'b1;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  logic                     basis_q;
  logic                     space_ok_q;
  logic                     time_ok_q;
  logic                     epoch_q;
  entry_t [    Entries-1:0] entry_q;
  index_t                   head_q;
  index_t                   tail_q;
  logic                     full_q;
  logic   [    Entries-1:0] defect_q;
  logic   [    Entries-1:0] partner_out_q;
  logic                     probe_q;
  index_t                   probe_index_q;
  vtx_t                     probe_vtx_q;
  logic   [KeptEntries-1:0] kept_valid_q;
  kept_t  [KeptEntries-1:0] kept_q;
  logic                     degraded_q;

  // A pair across the heavier edge would take a g that completes the lighter
  // edges around it from one side, so only the lighter kind may pair
  always_ff @(posedge clk_i) begin
    if (geom_valid_i) begin
      basis_q    <= geom_i.basis;
      space_ok_q <= geom_i.weight_space <= geom_i.weight_time;
      time_ok_q  <= geom_i.weight_time <= geom_i.weight_space;
    end
  end

  // Occupied and judged entries
  logic [Entries-1:0] occupied;
  logic [Entries-1:0] seed;

  always_comb begin
    for (int i = 0; i < Entries; i++) begin
      automatic index_t idx = index_t'(i);
      if (full_q) occupied[i] = 1'b1;
      else if (tail_q >= head_q) occupied[i] = idx >= head_q && idx < tail_q;
      else occupied[i] = idx >= head_q || idx < tail_q;
      seed[i] = occupied[i] && judged(defect_q[i], entry_q[i].erased);
    end
  end

  // Answers from the port. An own answer with one light, unerased seed
  // neighbor links the entry to it, and the probe a cycle later looks for the
  // neighbor. A partner answer decides the pair.
  tag_t        rsp_tag;
  logic        rsp_ours;
  logic        rsp_own;
  logic        rsp_partner;
  sole_t       rsp_sole;
  logic        rsp_light;
  logic        rsp_ok;
  logic  [3:0] rsp_code;

  assign rsp_tag = tag_t'(nbr_rsp_i.tag[$bits(tag_t)-1:0]);
  assign rsp_ours = nbr_valid_i && rsp_tag.epoch == epoch_q && !flush_i;
  assign rsp_own = rsp_ours && entry_q[rsp_tag.index].code == CodeWait;
  assign rsp_partner = rsp_ours && !rsp_own;
  assign rsp_sole = sole_defect(nbr_rsp_i);
  assign rsp_light = (rsp_sole.slot[2]) ? time_ok_q : space_ok_q;
  assign rsp_ok = rsp_sole.one && rsp_light && nbr_rsp_i.center.defect &&
      !nbr_rsp_i.center.erased && !nbr_rsp_i.slot[rsp_sole.slot].field.erased;

  always_comb begin
    if (rsp_own) rsp_code = rsp_ok ? {CodeLinked, rsp_sole.slot} : CodeAlone;
    else rsp_code = rsp_ok ? {CodePaired, entry_q[rsp_tag.index].code[2:0]} : CodeAlone;
  end

  // Kept answers that a partner answer completes
  logic [KeptEntries-1:0] kept_answer;

  always_comb begin
    for (int m = 0; m < KeptEntries; m++) begin
      kept_answer[m] = rsp_partner && kept_valid_q[m] && kept_q[m].code == CodeKept &&
          kept_q[m].vtx == nbr_rsp_i.vtx;
    end
  end

  // Probe of a linked entry, from flops. A later neighbor already queued is
  // left to its own answer, one already kept has another seed neighbor, and
  // any other later neighbor is read ahead. An earlier neighbor linked or
  // paired to this entry makes a pair. The earlier neighbor's state is
  // changed here unless its own read-ahead of this entry decides it.
  logic [            2:0] probe_slot;
  vtx_t                   probe_vtx;
  logic [    Entries-1:0] probe_queued;
  logic [    Entries-1:0] probe_linked;
  logic [    Entries-1:0] probe_waiting;
  logic [KeptEntries-1:0] probe_kept;
  logic                   probe_later;
  logic                   probe_ahead;
  logic                   probe_back;
  logic                   probe_pair;
  logic [KeptEntries-1:0] kept_free;
  logic [KeptEntries-1:0] kept_alloc;

  assign probe_slot  = entry_q[probe_index_q].code[2:0];
  assign probe_vtx   = probe_vtx_q;
  assign probe_later = later(probe_slot);

  always_comb begin
    for (int i = 0; i < Entries; i++) begin
      probe_queued[i]  = seed[i] && index_t'(i) != probe_index_q && entry_q[i].vtx == probe_vtx;
      probe_linked[i]  = probe_queued[i] && entry_q[i].code[2:0] == opposite(probe_slot);
      probe_waiting[i] = probe_linked[i] && entry_q[i].code[3] == CodeLinked && !partner_out_q[i];
    end
    for (int m = 0; m < KeptEntries; m++) begin
      probe_kept[m] = kept_valid_q[m] && kept_q[m].vtx == probe_vtx;
    end
    probe_ahead = probe_q && probe_later && probe_kept == '0 && probe_queued == '0;
    probe_pair  = probe_q && !probe_later && probe_linked != '0;
    probe_back  = probe_q && !probe_later && probe_queued == '0 && degraded_q;

    // First free slot for a read-ahead
    kept_free   = ~kept_valid_q;
    kept_alloc  = '0;
    for (int m = KeptEntries - 1; m >= 0; m--) begin
      if (kept_free[m]) kept_alloc = KeptEntries'(1) << m;
    end
    if (!probe_ahead) kept_alloc = '0;
  end

  // Port requests: the probe's read first, then the oldest entry waiting for
  // its first read, else the first read of an arriving item. An arriving
  // item reads at once only while the table is empty and no probe runs, so
  // that its read does not wait for the table's compares.
  logic                 in_fire;
  logic                 in_judged;
  logic   [Entries-1:0] want_first;
  logic                 first_valid;
  logic                 first_input;
  index_t               first_index;
  index_t               queue_index;
  vtx_t                 first_vtx;
  logic                 issue;
  logic                 issue_input;
  logic                 probe_read;

  assign in_judged = judged(in_item_i.defect, in_item_i.erased);

  // An arriving seed that was read ahead takes its answer from the table
  logic [KeptEntries-1:0] in_kept;

  always_comb begin
    for (int m = 0; m < KeptEntries; m++) begin
      in_kept[m] = kept_valid_q[m] && kept_q[m].vtx == in_item_i.vtx;
    end
  end
  assign probe_read = probe_ahead || probe_back;

  always_comb begin
    for (int i = 0; i < Entries; i++) begin
      want_first[i] = seed[i] && entry_q[i].code == CodeIssue;
    end
    first_valid = 1'b0;
    first_input = 1'b0;
    first_index = '0;
    for (int d = Entries - 1; d >= 0; d--) begin
      automatic int unsigned slot = int'(head_q) + d;
      if (slot >= Entries) slot -= Entries;
      if (want_first[slot]) begin
        first_valid = 1'b1;
        first_index = index_t'(slot);
      end
    end
    queue_index = first_index;
    if (!first_valid && in_valid_i && in_ready_o && in_judged && kept_valid_q == '0 && !probe_q)
    begin
      first_valid = 1'b1;
      first_input = 1'b1;
      first_index = tail_q;
    end

    // The queue's entry is read by the scan's index, so in_valid_i only picks
    // between it and the input at the port
    first_vtx = first_input ? in_item_i.vtx : entry_q[queue_index].vtx;
  end

  assign issue = first_valid && !probe_read;
  assign issue_input = first_input && !probe_read;
  assign nbr_valid_o = first_valid || probe_read;
  assign nbr_req_o.vtx = probe_read ? probe_vtx : first_vtx;
  assign nbr_req_o.tag = VpTagW'({epoch_q, probe_read ? probe_index_q : first_index});

  // Queue
  entry_t                   head;
  logic                     head_judged;
  logic   [            3:0] head_code;
  logic                     head_out;
  logic                     head_done;
  logic                     empty;
  logic                     out_fire;
  entry_t                   in_entry;
  logic   [KeptEntries-1:0] head_kept;
  logic   [            3:0] head_kept_code;

  assign empty = head_q == tail_q && !full_q;
  assign in_ready_o = !full_q;
  assign in_fire = in_valid_i && in_ready_o && !flush_i;

  // An arriving seed takes a kept answer, or waits for a read-ahead in flight
  always_comb begin
    in_entry.vtx       = in_item_i.vtx;
    in_entry.erased    = in_item_i.erased;
    in_entry.code      = in_item_i.erased_slots;
    in_entry.layer_end = in_item_i.layer_end;
    in_entry.last      = in_item_i.last;
    if (in_judged) begin
      in_entry.code = issue_input ? CodeWait : CodeIssue;
      for (int m = 0; m < KeptEntries; m++) begin
        if (in_kept[m]) in_entry.code = kept_q[m].code;
      end
      if (kept_alloc != '0 && in_item_i.vtx == probe_vtx) in_entry.code = CodeKept;
    end
  end

  // Head of the queue. A kept head takes its answer from the table, and a head
  // linked to a queued later neighbor follows that neighbor's answer.
  vtx_t               head_next;
  logic [Entries-1:0] head_queued;
  logic [        3:0] head_partner_code;
  logic               head_linked;
  logic               head_follow;

  assign head = entry_q[head_q];
  assign head_judged = judged(defect_q[head_q], head.erased);
  assign head_next = slot_vtx(head.vtx, head.code[2:0], basis_q);
  assign head_linked = head_judged && head.code[3] == CodeLinked && head.code[2:1] != 2'b11 &&
      later(
      head.code[2:0]
  ) && !partner_out_q[head_q] && !(probe_q && probe_index_q == head_q);

  always_comb begin
    head_partner_code = CodeIssue;
    for (int i = 0; i < Entries; i++) begin
      head_queued[i] = seed[i] && index_t'(i) != head_q && entry_q[i].vtx == head_next;
      if (head_queued[i]) head_partner_code = entry_q[i].code;
    end
    head_follow = head_linked && head_queued != '0 && head_partner_code[3] &&
        head_partner_code != CodeKept;
    for (int m = 0; m < KeptEntries; m++) begin
      head_kept[m] = kept_valid_q[m] && kept_q[m].code != CodeKept && kept_q[m].vtx == head.vtx &&
          head_judged && head.code == CodeKept;
    end
    head_kept_code = CodeKept;
    for (int m = 0; m < KeptEntries; m++) begin
      if (head_kept[m]) head_kept_code = kept_q[m].code;
    end
  end

  // The head leaves a cycle after its last answer, so the answers reach the
  // label stage from flops
  assign head_out = partner_out_q[head_q];
  assign head_code = head.code;
  assign head_done = !head_judged || (head_code[3] == CodePaired && head_code != CodeKept && !head_out);
  assign out_valid_o = !empty && head_done;
  assign out_fire = out_valid_o && out_ready_i && !flush_i;

  // Control state. The defect bits are kept apart with a reset, because they
  // also decide which entries may ask for a read, and clearing them at reset
  // and flush keeps a stale entry from ever sending one.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      epoch_q       <= 1'b0;
      head_q        <= '0;
      tail_q        <= '0;
      full_q        <= 1'b0;
      defect_q      <= '0;
      partner_out_q <= '0;
      probe_q       <= 1'b0;
      kept_valid_q  <= '0;
      degraded_q    <= 1'b0;
    end else if (flush_i) begin
      epoch_q       <= !epoch_q;
      head_q        <= '0;
      tail_q        <= '0;
      full_q        <= 1'b0;
      defect_q      <= '0;
      partner_out_q <= '0;
      probe_q       <= 1'b0;
      kept_valid_q  <= '0;
      degraded_q    <= 1'b0;
    end else begin
      if (in_fire) defect_q[tail_q] <= in_item_i.defect;
      if (in_fire) tail_q <= step(tail_q);
      if (out_fire) head_q <= step(head_q);
      if (in_fire != out_fire) full_q <= in_fire && step(tail_q) == head_q;

      probe_q <= rsp_own && rsp_ok;
      if (rsp_partner) partner_out_q[rsp_tag.index] <= 1'b0;
      if (probe_read) partner_out_q[probe_index_q] <= 1'b1;

      // Kept answers: a read-ahead takes a slot, its answer fills it, and the
      // seed takes it on arrival or at the head. A read-ahead with no free
      // slot leaves its seed to read itself, and from then on a seed whose
      // earlier neighbor has left reads that neighbor again.
      for (int m = 0; m < KeptEntries; m++) begin
        if (kept_alloc[m]) kept_valid_q[m] <= 1'b1;
        if (in_fire && in_judged && in_kept[m] && kept_q[m].code != CodeKept) begin
          kept_valid_q[m] <= 1'b0;
        end
        if (head_kept[m]) kept_valid_q[m] <= 1'b0;
      end
      if (probe_ahead && kept_free == '0) degraded_q <= 1'b1;
      if (geom_valid_i) begin
        kept_valid_q <= '0;
        degraded_q   <= 1'b0;
      end
    end
  end

  // The probe index has a reset although it is read only with probe_q. In
  // the netlist an unknown index gets past probe_q through the table reads
  // it selects.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) probe_index_q <= '0;
    else if (rsp_own && rsp_ok) probe_index_q <= rsp_tag.index;
  end

  always_ff @(posedge clk_i) begin
    // The neighbor's vertex is worked out with the answer, so the probe
    // compares flops only
    if (rsp_own && rsp_ok) probe_vtx_q <= slot_vtx(nbr_rsp_i.vtx, rsp_sole.slot, basis_q);
    for (int m = 0; m < KeptEntries; m++) begin
      if (kept_alloc[m]) kept_q[m] <= '{vtx: probe_vtx, code: CodeKept};
      if (kept_answer[m]) begin
        kept_q[m].code <= rsp_ok ? {CodePaired, opposite(entry_q[rsp_tag.index].code[2:0])} :
            CodeAlone;
      end
    end
  end

  // Entry state. The writers below change entries in different states, so at
  // most one of them changes an entry in a cycle.
  always_ff @(posedge clk_i) begin
    if (issue && !issue_input) entry_q[first_index].code <= CodeWait;
    if (rsp_ours) entry_q[rsp_tag.index].code <= rsp_code;
    if (probe_q && probe_later && probe_kept != '0) entry_q[probe_index_q].code <= CodeAlone;
    if (probe_q && !probe_later && !probe_back) begin
      entry_q[probe_index_q].code <= probe_pair ? {CodePaired, probe_slot} : CodeAlone;
    end
    for (int i = 0; i < Entries; i++) begin
      if (probe_q && !probe_later && probe_waiting[i]) begin
        entry_q[i].code <= {CodePaired, opposite(probe_slot)};
      end
    end
    if (head_follow) begin
      entry_q[head_q].code <= head_partner_code == {CodePaired, opposite(head.code[2:0])} ?
          {CodePaired, head.code[2:0]} : CodeAlone;
    end
    if (head_kept != '0) entry_q[head_q].code <= head_kept_code;
    if (in_fire) entry_q[tail_q] <= in_entry;
  end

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
      out_item_o.pair    = later(head_code[2:0]) ? PairFirst : PairSecond;
    end
  end

  assign idle_o = empty;

  logic unused_cfg;
  assign unused_cfg = ^{Cfg, geom_i};

  // Assertions
`ifndef SYNTHESIS
  a_answer_waited :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rsp_ours |-> seed[rsp_tag.index] &&
      (entry_q[rsp_tag.index].code == CodeWait || partner_out_q[rsp_tag.index]));
  a_answer_vertex :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rsp_ours |-> nbr_rsp_i.vtx == (rsp_own ?
      entry_q[rsp_tag.index].vtx :
      slot_vtx(
      entry_q[rsp_tag.index].vtx, entry_q[rsp_tag.index].code[2:0], basis_q
  )));
  a_probe_linked :
  assert property (@(posedge clk_i) disable iff (!rst_ni) probe_q |-> seed[probe_index_q] &&
      entry_q[probe_index_q].code[3] == CodeLinked && entry_q[probe_index_q].code[2:1] != 2'b11 &&
      !partner_out_q[probe_index_q]);
  a_kept_answered :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rsp_partner && later(
      entry_q[rsp_tag.index].code[2:0]
  ) |-> $countones(
      kept_answer
  ) <= 1);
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
