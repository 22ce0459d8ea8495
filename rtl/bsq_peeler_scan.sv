// Label walk of the peeler. We ask the cluster table for the root of every
// label, a few labels ahead, and retire the answers strictly in label order
// whatever order they come back in. A label of a committed cluster whose root
// is not in the search's root table hands its cluster over, and its first
// vertex is then read from the label table for the search to start from.
module bsq_peeler_scan
  import bsq_pkg::*;
#(
    parameter cfg_t Cfg = CfgDefault,
    parameter type find_rsp_t = uf_find_rsp_t,
    parameter logic [3:0] FindTag = 4'h0,
    parameter int unsigned Depth = 4,
    parameter int unsigned RootSlots = 2,
    parameter int unsigned SmallSize = 16,
    localparam int unsigned RootW = $clog2(RootSlots),
    localparam int unsigned LabelCountW = $clog2(int'(Cfg.cluster_cap) + 1)
) (
    input  logic                        clk_i,
    input  logic                        rst_ni,
    input  logic                        begin_i,
    input  logic                        run_i,
    input  logic                        stop_i,
    input  logic                        block_i,
    input  logic      [LabelCountW-1:0] labels_i,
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
    input  logic      [      RootW-1:0] insert_slot_i,
    input  logic                        query_hit_i,
    output logic                        start_valid_o,
    output logic      [      RootW-1:0] start_slot_o,
    output vtx_t                        start_vtx_o,
    output logic                        want_o,
    output logic                        yield_o,
    output logic                        done_o,
    output logic                        quiet_o
);

  localparam int unsigned LabelW = int'(Cfg.label_w);
  localparam int unsigned PtrW = $clog2(Depth);
  localparam int unsigned CountW = $clog2(Depth + 1);

  typedef struct packed {
    logic [LabelW-1:0] root;
    logic              odd;
    logic              keep;
    logic              big;
    logic              oversize;
  } answer_t;

  // Finds a few labels ahead of the oldest label not yet retired
  logic [LabelCountW-1:0] next_label_q;
  logic [LabelCountW-1:0] retire_label_q;
  logic [CountW-1:0] outstanding_q;
  logic issue;
  logic answer;
  logic [PtrW-1:0] answer_ptr;

  // Answers by label
  answer_t [Depth-1:0] answer_q;
  logic [Depth-1:0] answered_q;
  answer_t head;
  logic head_valid;
  logic drop;
  logic retire;

  // Label table read of the cluster handed over last
  logic read_offer_q;
  logic read_wait_q;
  label_t read_label_q;
  logic [RootW-1:0] read_slot_q;
  logic read_free;
  logic insert;

  assign issue = find_valid_o && find_ready_i;
  assign find_valid_o = run_i && !stop_i && next_label_q < labels_i &&
      32'(next_label_q - retire_label_q) < Depth;
  assign find_label_o = label_t'(next_label_q);
  assign answer = find_rsp_valid_i && find_rsp_i.tag == FindTag;
  assign answer_ptr = PtrW'(find_rsp_i.label);

  // A committed cluster is kept, except one of one vertex and even parity,
  // which holds no defect
  always_ff @(posedge clk_i) begin
    if (answer) begin
      answer_q[answer_ptr] <= '{
          root: find_rsp_i.root[LabelW-1:0],
          odd: find_rsp_i.attr.parity,
          keep:
          find_rsp_i.attr.commit
          && !(
          find_rsp_i.attr.size == ClusterSizeW'(1) && !find_rsp_i.attr.parity
          ),
          big: find_rsp_i.attr.size > ClusterSizeW'(SmallSize),
          oversize: find_rsp_i.attr.size > ClusterSizeW'(Cfg.bfs_depth)
      };
    end
  end

  // Retire in label order. A label whose root has a search in flight is
  // dropped here, and one whose cluster has finished is dropped by the
  // search at its visited start vertex.
  assign head = answer_q[PtrW'(retire_label_q)];
  assign head_valid = answered_q[PtrW'(retire_label_q)];
  // A cluster handed over offers its label table read in the next cycle,
  // and the read stays offered until it is taken, also when the window is
  // abandoned
  assign read_free = !read_offer_q && (!read_wait_q || aux_rsp_valid_i);
  assign drop = head_valid && (!head.keep || query_hit_i);
  assign want_o = head_valid && head.keep && !query_hit_i && read_free && !stop_i;
  assign insert_valid_o = want_o && !block_i;
  assign insert_root_o = label_t'(head.root);
  assign insert_odd_o = head.odd;
  assign insert_big_o = head.big;
  assign insert_huge_o = head.oversize;
  assign insert = insert_valid_o && insert_ready_i;
  assign aux_valid_o = read_offer_q;
  assign yield_o = read_offer_q && !aux_ready_i;
  assign retire = drop || insert;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      next_label_q <= '0;
      retire_label_q <= '0;
      outstanding_q <= '0;
      answered_q <= '0;
      read_offer_q <= 1'b0;
      read_wait_q <= 1'b0;
    end else if (begin_i) begin
      next_label_q <= '0;
      retire_label_q <= '0;
      outstanding_q <= '0;
      answered_q <= '0;
      read_offer_q <= 1'b0;
      read_wait_q <= 1'b0;
    end else begin
      if (issue) next_label_q <= next_label_q + 1'b1;
      if (retire) retire_label_q <= retire_label_q + 1'b1;
      outstanding_q <= outstanding_q + CountW'(issue) - CountW'(answer);
      if (retire) answered_q[PtrW'(retire_label_q)] <= 1'b0;
      if (answer) answered_q[answer_ptr] <= 1'b1;

      if (insert) read_offer_q <= 1'b1;
      else if (aux_ready_i) read_offer_q <= 1'b0;
      if (read_offer_q && aux_ready_i) read_wait_q <= 1'b1;
      else if (aux_rsp_valid_i) read_wait_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (insert) begin
      read_label_q <= label_t'(retire_label_q);
      read_slot_q  <= insert_slot_i;
    end
  end

  assign aux_label_o = read_label_q;
  assign start_valid_o = read_wait_q && aux_rsp_valid_i;
  assign start_slot_o = read_slot_q;
  assign start_vtx_o = vtx_t'(aux_rsp_i[$bits(vtx_t)-1:0]);
  assign done_o = retire_label_q == labels_i && !read_offer_q && !read_wait_q;
  assign quiet_o = outstanding_q == '0 && !read_offer_q && !read_wait_q;

  // Assertions
`ifndef SYNTHESIS
  initial assert (Depth == 1 << PtrW);
  a_answer_expected :
  assert property (@(posedge clk_i) disable iff (!rst_ni) answer |-> outstanding_q != '0);
  a_answer_window :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      answer |-> find_rsp_i.label[LabelW-1:0] - retire_label_q[LabelW-1:0] < LabelW'(Depth) &&
      !answered_q[answer_ptr]);
  a_root_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      answer |-> 32'(find_rsp_i.root) < int'(Cfg.cluster_cap));
  a_one_read :
  assert property (@(posedge clk_i) disable iff (!rst_ni) aux_rsp_valid_i |-> read_wait_q);
`endif

endmodule
