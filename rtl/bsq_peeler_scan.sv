// Label walk of the peeler. We ask the cluster table for the root of every
// label, a few labels ahead, and retire the answers strictly in label order
// whatever order they come back in. A read pointer runs between the oldest
// label and the finds, and reads the first vertex of every kept label from the
// label table, so a cluster is handed to the search with its start vertex.
module bsq_peeler_scan
  import bsq_pkg::*;
#(
    parameter cfg_t Cfg = CfgDefault,
    parameter type find_rsp_t = uf_find_rsp_t,
    parameter logic [3:0] FindTag = 4'h0,
    parameter int unsigned Depth = 8,
    parameter int unsigned Reads = 2,
    parameter int unsigned SmallSize = 16,
    localparam int unsigned LabelCountW = $clog2(int'(Cfg.cluster_cap) + 1),
    localparam int unsigned UnitW = $clog2(int'(Cfg.bfs_depth) / 2 / SmallSize + 1)
) (
    input  logic                        clk_i,
    input  logic                        rst_ni,
    input  logic                        begin_i,
    input  logic                        run_i,
    input  logic                        stop_i,
    input  logic                        block_i,
    input  logic      [LabelCountW-1:0] labels_i,
    input  logic                        commit_all_i,
    // Cluster table
    output logic                        find_valid_o,
    input  logic                        find_ready_i,
    output label_t                      find_label_o,
    input  logic                        find_rsp_valid_i,
    // Only the root, the label, the tag and three attributes are used
    /* verilator lint_off UNUSEDSIGNAL */
    input  find_rsp_t                   find_rsp_i,
    /* verilator lint_on UNUSEDSIGNAL */
    // Label table
    output logic                        aux_valid_o,
    input  logic                        aux_ready_i,
    output label_t                      aux_label_o,
    input  logic                        aux_rsp_valid_i,
    // A label table entry is a vertex in the low bits
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic      [   AuxDataW-1:0] aux_rsp_i,
    /* verilator lint_on UNUSEDSIGNAL */
    // Clusters handed to the search
    output logic                        insert_valid_o,
    input  logic                        insert_ready_i,
    output label_t                      insert_root_o,
    output logic                        insert_odd_o,
    output logic                        insert_big_o,
    output logic                        insert_huge_o,
    output logic                        insert_duo_o,
    output logic      [      UnitW-1:0] insert_units_o,
    output vtx_t                        insert_vtx_o,
    input  logic                        query_hit_i,
    output logic                        want_o,
    output logic                        yield_o,
    output logic                        done_o,
    output logic                        quiet_o
);

  localparam int unsigned LabelW = int'(Cfg.label_w);
  localparam int unsigned PtrW = $clog2(Depth);
  localparam int unsigned CountW = $clog2(Depth + 1);
  localparam int unsigned ReadPtrW = $clog2(Reads);
  localparam int unsigned ReadCountW = $clog2(Reads + 1);
  // Without the predecoder a cluster joins a batch with its own size, so
  // only one larger than a list bank runs alone
  localparam int unsigned BankEntries = int'(Cfg.bfs_depth) / 2;
  localparam int unsigned BigSize = Cfg.predecode ? SmallSize : BankEntries;

  typedef struct packed {
    logic [LabelW-1:0] root;
    logic              odd;
    logic              keep;
    logic              big;
    logic              oversize;
    logic              duo;
  } answer_t;

  // Finds a few labels ahead of the oldest label not yet retired
  logic [LabelCountW-1:0] next_label_q;
  logic [LabelCountW-1:0] retire_label_q;
  logic [CountW-1:0] outstanding_q;
  logic issue;
  logic answer;
  logic [PtrW-1:0] answer_ptr;
  logic two;

  // Answers by label
  answer_t [Depth-1:0] answer_q;
  logic [Depth-1:0] answered_q;
  answer_t head;
  logic head_valid;
  logic head_wanted;
  logic drop;
  logic retire;

  // Label table reads ahead of the oldest label: the label under the read
  // pointer, reads in flight and first vertices held, in label order
  logic [LabelCountW-1:0] read_label_q;
  logic read_offer_q;
  logic [ReadCountW-1:0] read_flight_q;
  logic [ReadCountW-1:0] held_q;
  logic [ReadPtrW-1:0] held_head_q;
  vtx_t [Reads-1:0] held_vtx_q;
  logic read_more;
  logic read_take;
  logic read_back;
  logic read_room;
  logic read_idle;
  logic head_read;
  logic [CountW-1:0] lead_q;
  logic retire_two;
  logic [PtrW-1:0] second_ptr;
  logic [LabelCountW-1:0] read_label_next;
  logic [CountW-1:0] lead_next;
  logic head_open;
  logic have;
  logic pop;

  assign issue = find_valid_o && find_ready_i;
  assign find_valid_o = run_i && !stop_i && next_label_q < labels_i &&
      32'(next_label_q - retire_label_q) < Depth;
  assign find_label_o = label_t'(next_label_q);
  assign answer = find_rsp_valid_i && find_rsp_i.tag == FindTag;
  assign answer_ptr = PtrW'(find_rsp_i.label);
  assign two = find_rsp_i.attr.size == ClusterSizeW'(2);

  // A committed cluster is kept, except one of one vertex and even parity,
  // which holds no defect. A cluster of two vertices with two labels was
  // united from two clusters of one, so its root is the smaller label and it
  // was handed over at its root. Every cluster of a final window is
  // committed, also one whose labels were made while an early window still
  // had the regular shape and carry commit 0.
  logic committed;

  assign committed = find_rsp_i.attr.commit || commit_all_i;

  always_ff @(posedge clk_i) begin
    if (answer) begin
      answer_q[answer_ptr] <= '{
          root: find_rsp_i.root[LabelW-1:0],
          odd: find_rsp_i.attr.parity,
          keep:
          committed
          && !(
          find_rsp_i.attr.size == ClusterSizeW'(1) && !find_rsp_i.attr.parity
          ) && !(
          two && find_rsp_i.root[LabelW-1:0] != find_rsp_i.label[LabelW-1:0]
          ),
          big: find_rsp_i.attr.size > ClusterSizeW'(BigSize),
          oversize: find_rsp_i.attr.size > ClusterSizeW'(Cfg.bfs_depth),
          duo: two && !find_rsp_i.attr.parity
      };
    end
  end

  // Size of a cluster that joins a batch, in units of SmallSize entries
  if (Cfg.predecode) begin : g_unit_size
    assign insert_units_o = UnitW'(1);
  end else begin : g_sizes
    logic [Depth-1:0][UnitW-1:0] units_q;

    always_ff @(posedge clk_i) begin
      if (answer) begin
        units_q[answer_ptr] <= UnitW'((find_rsp_i.attr.size + ClusterSizeW'(SmallSize - 1)) >>
                                      $clog2(SmallSize));
      end
    end

    assign insert_units_o = units_q[PtrW'(retire_label_q)];
  end

  // Reads in label order. A label that is not kept is passed over, and a
  // kept one is offered once there is room for its vertex. An offer stays
  // until taken, also when the window is abandoned. The next label's offer
  // follows a taken offer or a label passed over at once when it is kept.
  assign read_room = 32'(read_flight_q) + 32'(held_q) < Reads;
  assign read_take = read_offer_q && aux_ready_i;
  assign read_back = aux_rsp_valid_i;
  assign read_idle = !read_offer_q && read_flight_q == '0;

  // Retire in label order. The read pointer has passed the oldest label once
  // its read is taken, and the oldest read not yet held is its read. A kept
  // label whose root has a search in flight is dropped here when its read is
  // not owed, and one whose cluster has finished is dropped by the search at
  // its visited start vertex.
  assign head = answer_q[PtrW'(retire_label_q)];
  assign head_valid = answered_q[PtrW'(retire_label_q)];
  // The pointer's lead over the oldest label is counted, because a compare of
  // the two labels would sit on the path from the yield to the list reads
  assign head_read = lead_q != '0;
  assign head_open = !head_read && !read_offer_q;
  assign have = head_read && (held_q != '0 || read_back);
  assign head_wanted = head_valid && head.keep && !query_hit_i;
  assign drop = head_valid && (!head.keep || (query_hit_i && (head_open || have)));
  assign insert_valid_o = head_wanted && have && !stop_i;
  assign insert_root_o = label_t'(head.root);
  assign insert_odd_o = head.odd;
  assign insert_big_o = head.big;
  assign insert_huge_o = head.oversize;
  assign insert_duo_o = head.duo;
  assign insert_vtx_o = (held_q != '0) ? held_vtx_q[held_head_q] : vtx_t'(aux_rsp_i[$bits(
      vtx_t
  )-1:0]);
  assign retire = drop || (insert_valid_o && insert_ready_i);
  assign pop = retire && head_read && head.keep;

  assign second_ptr = PtrW'(retire_label_q) + 1'b1;
  if (Cfg.predecode) begin : g_step
    logic read_keep;
    logic read_answered;
    logic read_skip;
    logic advance;
    logic [LabelCountW-1:0] read_after;
    logic read_next_keep;

    assign read_keep = answer_q[PtrW'(read_label_q)].keep;
    assign read_answered = read_label_q != next_label_q && answered_q[PtrW'(read_label_q)];
    assign read_skip = read_answered && !read_keep && !read_offer_q;
    assign read_after = read_label_q + 1'b1;
    assign read_next_keep = read_after != next_label_q && answered_q[PtrW'(read_after)] &&
        answer_q[PtrW'(read_after)].keep;
    assign read_more = read_next_keep && 32'(read_flight_q) + 32'(held_q) + 1 < Reads &&
        !stop_i && !block_i;
    assign want_o = !read_offer_q && read_room && !stop_i &&
        ((read_answered && read_keep && !(drop && !head_read)) || (read_skip && read_next_keep));
    assign advance = read_skip || read_take || (retire && !head_read);
    assign retire_two = 1'b0;
    assign read_label_next = read_label_q + LabelCountW'(advance);
    assign lead_next = lead_q + CountW'(advance) - CountW'(retire);
  end else begin : g_leap
    // Without the predecoder most labels are passed over. The read pointer
    // passes every answered label that is not kept in one cycle, up to the
    // next kept or unanswered one, and a label that is not kept retires
    // behind the oldest one in the same cycle. The walk then catches up
    // with the finds after a wait. The pointer is carried along when the
    // retired labels pass it.
    logic [LabelCountW-1:0] ahead;
    logic [LabelCountW-1:0] second_label;
    logic [Depth:0] passable;
    logic [Depth:0] kept;
    logic [CountW-1:0] stop_here;
    logic [CountW-1:0] stop_next;
    logic [CountW:0] lead_moved;
    logic [CountW:0] retired;
    logic [CountW-1:0] moved;

    // The labels from the pointer on, and the first one the pointer stops
    // at, counted from the pointer and from the label after it. The offer
    // moves on to the next kept label in the cycle its read is taken.
    assign ahead = next_label_q - read_label_q;
    always_comb begin
      passable = '0;
      kept = '0;
      for (int k = 0; k < Depth; k++) begin
        logic [PtrW-1:0] index;
        index = PtrW'(read_label_q) + PtrW'(k);
        passable[k] = LabelCountW'(k) < ahead && answered_q[index] && !answer_q[index].keep;
        kept[k] = LabelCountW'(k) < ahead && answered_q[index] && answer_q[index].keep;
      end
      stop_here = CountW'(Depth);
      for (int k = Depth - 1; k >= 0; k--) begin
        if (!passable[k]) stop_here = CountW'(k);
      end
      stop_next = CountW'(Depth);
      for (int k = Depth - 1; k >= 1; k--) begin
        if (!passable[k]) stop_next = CountW'(k);
      end
    end
    assign want_o = !read_offer_q && read_room && !stop_i && kept[stop_here] &&
        !(drop && !head_read && stop_here == '0);
    assign read_more = kept[stop_next] && 32'(read_flight_q) + 32'(held_q) + 1 < Reads &&
        !stop_i && !block_i;
    assign moved = read_take ? stop_next : read_offer_q ? '0 : stop_here;

    assign second_label = retire_label_q + 1'b1;
    assign retire_two = retire && second_label != next_label_q && answered_q[second_ptr] &&
        !answer_q[second_ptr].keep;
    assign lead_moved = (CountW + 1)'(lead_q) + (CountW + 1)'(moved);
    assign retired = (CountW + 1)'(retire) + (CountW + 1)'(retire_two);
    assign read_label_next = (lead_moved < retired) ? retire_label_q + LabelCountW'(retired) :
        read_label_q + LabelCountW'(moved);
    assign lead_next = (lead_moved < retired) ? '0 : CountW'(lead_moved - retired);
  end

  // The search yields only to the oldest label's read
  assign aux_valid_o = read_offer_q;
  assign aux_label_o = label_t'(read_label_q);
  assign yield_o = read_offer_q && !aux_ready_i && !head_read;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      next_label_q <= '0;
      retire_label_q <= '0;
      lead_q <= '0;
      outstanding_q <= '0;
      answered_q <= '0;
      read_label_q <= '0;
      read_offer_q <= 1'b0;
      read_flight_q <= '0;
      held_q <= '0;
      held_head_q <= '0;
    end else if (begin_i) begin
      next_label_q <= '0;
      retire_label_q <= '0;
      lead_q <= '0;
      outstanding_q <= '0;
      answered_q <= '0;
      read_label_q <= '0;
      read_offer_q <= 1'b0;
      read_flight_q <= '0;
      held_q <= '0;
      held_head_q <= '0;
    end else begin
      if (issue) next_label_q <= next_label_q + 1'b1;
      if (retire) retire_label_q <= retire_label_q + 1'b1 + LabelCountW'(retire_two);
      outstanding_q <= outstanding_q + CountW'(issue) - CountW'(answer);
      if (retire) answered_q[PtrW'(retire_label_q)] <= 1'b0;
      if (retire_two) answered_q[second_ptr] <= 1'b0;
      if (answer) answered_q[answer_ptr] <= 1'b1;

      // A label dropped before the pointer reached it is passed over too
      read_label_q <= read_label_next;
      lead_q <= lead_next;
      if (want_o && !block_i) read_offer_q <= 1'b1;
      else if (read_take) read_offer_q <= read_more;
      read_flight_q <= read_flight_q + ReadCountW'(read_take) - ReadCountW'(read_back);
      held_q <= held_q + ReadCountW'(read_back) - ReadCountW'(pop);
      if (pop && held_q != '0) held_head_q <= held_head_q + 1'b1;
    end
  end

  // A vertex taken in the cycle it arrives is not held
  always_ff @(posedge clk_i) begin
    if (read_back) held_vtx_q[held_head_q+ReadPtrW'(held_q)] <= vtx_t'(aux_rsp_i[$bits(vtx_t)-1:0]);
  end

  assign done_o  = retire_label_q == labels_i && read_idle && held_q == '0;
  assign quiet_o = outstanding_q == '0 && read_idle;

  // Assertions
`ifndef SYNTHESIS
  initial assert (Depth == 1 << PtrW && SmallSize == 1 << $clog2(SmallSize));
  a_answer_expected :
  assert property (@(posedge clk_i) disable iff (!rst_ni) answer |-> outstanding_q != '0);
  a_answer_window :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      answer |-> find_rsp_i.label[LabelW-1:0] - retire_label_q[LabelW-1:0] < LabelW'(Depth) &&
      !answered_q[answer_ptr]);
  a_root_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      answer |-> 32'(find_rsp_i.root) < int'(Cfg.cluster_cap));
  a_read_owed :
  assert property (@(posedge clk_i) disable iff (!rst_ni) aux_rsp_valid_i |-> read_flight_q != '0);
  a_read_behind_finds :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      read_label_q - retire_label_q <= next_label_q - retire_label_q &&
      read_label_q - retire_label_q == LabelCountW'(lead_q));
  a_held_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      32'(read_flight_q) + 32'(held_q) <= Reads);
  a_two_root_smaller :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      answer && two |-> find_rsp_i.root[LabelW-1:0] <= find_rsp_i.label[LabelW-1:0]);
`endif

endmodule
