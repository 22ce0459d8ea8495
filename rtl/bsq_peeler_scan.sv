// Label walk of the peeler. We ask the cluster table for the root of every
// label in label order and queue each label of a committed cluster, with the
// start vertex from the label table read one start ahead of the search. The
// search drops a label whose start vertex it has already visited, so only
// the first label of each cluster starts it, and no flag per label is kept.
module bsq_peeler_scan
  import bsq_pkg::*;
#(
    parameter cfg_t Cfg = CfgDefault,
    parameter type find_rsp_t = uf_find_rsp_t,
    parameter logic [3:0] FindTag = 4'h0,
    parameter int unsigned QueueDepth = 4,
    // Without the predecoder every pair is a cluster of two labels, so more
    // repeats follow each other
    parameter int unsigned RecentDepth = Cfg.predecode ? 2 : 4,
    localparam int unsigned LabelCountW = $clog2(int'(Cfg.cluster_cap) + 1)
) (
    input  logic                        clk_i,
    input  logic                        rst_ni,
    input  logic                        begin_i,
    input  logic                        run_i,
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
    // Next cluster start
    output logic                        start_valid_o,
    output vtx_t                        start_vtx_o,
    output label_t                      start_label_o,
    output logic                        start_odd_o,
    input  logic                        start_take_i,
    output logic                        done_o
);

  localparam int unsigned LabelW = int'(Cfg.label_w);
  // Only the assertions use the label count
  /* verilator lint_off UNUSEDPARAM */
  localparam int unsigned Labels = int'(Cfg.cluster_cap);
  /* verilator lint_on UNUSEDPARAM */
  localparam int unsigned PtrW = $clog2(QueueDepth);
  localparam int unsigned CountW = $clog2(QueueDepth + 1);

  typedef struct packed {
    logic [LabelW-1:0] label;
    logic              odd;
  } start_t;

  // Finds in label order
  logic [LabelCountW-1:0] next_label_q;
  logic more;
  logic [CountW-1:0] outstanding_q;
  logic [CountW-1:0] queued_q;
  logic issue;
  logic answer;

  logic push;

  // Roots of the labels queued last
  logic [RecentDepth-1:0][LabelW-1:0] recent_q;
  logic [RecentDepth-1:0] recent_valid_q;
  logic [$clog2(RecentDepth)-1:0] recent_ptr_q;
  logic recent_hit;

  // Start queue
  start_t [QueueDepth-1:0] queue_q;
  logic [PtrW-1:0] head_q;
  logic [PtrW-1:0] tail_q;
  logic pop;

  // Start handed to the search
  logic ready_valid_q;
  logic ready_wait_q;
  start_t ready_q;
  vtx_t ready_vtx_q;

  // Finds go out while every answer has a queue entry to go to
  assign issue = find_valid_o && find_ready_i;
  assign more = next_label_q < labels_i;
  assign find_valid_o = run_i && more && 32'(outstanding_q) + 32'(queued_q) < QueueDepth;
  assign find_label_o = label_t'(next_label_q);
  assign answer = find_rsp_valid_i && find_rsp_i.tag == FindTag;

  // A cluster of one vertex and even parity holds no defect, so its label
  // is dropped here, and so is a label of a root queued lately. The labels of
  // one cluster often follow each other, and every other repeat is dropped
  // by the search.
  always_comb begin
    recent_hit = 1'b0;
    for (int i = 0; i < RecentDepth; i++) begin
      if (recent_valid_q[i] && recent_q[i] == find_rsp_i.root[LabelW-1:0]) recent_hit = 1'b1;
    end
  end

  assign push = answer && find_rsp_i.attr.commit && !recent_hit &&
      !(find_rsp_i.attr.size == ClusterSizeW'(1) && !find_rsp_i.attr.parity);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      recent_valid_q <= '0;
      recent_ptr_q   <= '0;
    end else if (begin_i) begin
      recent_valid_q <= '0;
      recent_ptr_q   <= '0;
    end else if (push) begin
      recent_valid_q[recent_ptr_q] <= 1'b1;
      recent_ptr_q <= recent_ptr_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (push) recent_q[recent_ptr_q] <= find_rsp_i.root[LabelW-1:0];
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      next_label_q  <= '0;
      outstanding_q <= '0;
    end else if (begin_i) begin
      next_label_q  <= '0;
      outstanding_q <= '0;
    end else begin
      if (issue) next_label_q <= next_label_q + 1'b1;
      outstanding_q <= outstanding_q + CountW'(issue) - CountW'(answer);
    end
  end

  // Start queue, then one label table read per start
  assign pop = queued_q != '0 && !ready_valid_q && !ready_wait_q && aux_ready_i;
  assign aux_valid_o = queued_q != '0 && !ready_valid_q && !ready_wait_q;
  assign aux_label_o = label_t'(queue_q[head_q].label);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_q <= '0;
      tail_q <= '0;
      queued_q <= '0;
      ready_valid_q <= 1'b0;
      ready_wait_q <= 1'b0;
    end else if (begin_i) begin
      head_q <= '0;
      tail_q <= '0;
      queued_q <= '0;
      ready_valid_q <= 1'b0;
      ready_wait_q <= 1'b0;
    end else begin
      if (push) tail_q <= (32'(tail_q) == QueueDepth - 1) ? '0 : tail_q + 1'b1;
      if (pop) head_q <= (32'(head_q) == QueueDepth - 1) ? '0 : head_q + 1'b1;
      queued_q <= queued_q + CountW'(push) - CountW'(pop);
      if (pop) ready_wait_q <= 1'b1;
      else if (aux_rsp_valid_i && ready_wait_q) ready_wait_q <= 1'b0;
      if (aux_rsp_valid_i && ready_wait_q) ready_valid_q <= 1'b1;
      else if (start_take_i) ready_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (push)
      queue_q[tail_q] <= '{label: find_rsp_i.label[LabelW-1:0], odd: find_rsp_i.attr.parity};
    if (pop) ready_q <= queue_q[head_q];
    if (aux_rsp_valid_i && ready_wait_q) ready_vtx_q <= vtx_t'(aux_rsp_i[$bits(vtx_t)-1:0]);
  end

  assign start_valid_o = ready_valid_q;
  assign start_vtx_o = ready_vtx_q;
  assign start_label_o = label_t'(ready_q.label);
  assign start_odd_o = ready_q.odd;
  assign done_o = !more && outstanding_q == '0 && queued_q == '0 && !ready_valid_q && !ready_wait_q;

  // Assertions
`ifndef SYNTHESIS
  a_queue_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      push |-> 32'(queued_q) < QueueDepth || pop);
  a_root_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) answer |-> 32'(find_rsp_i.root) < Labels);
  a_answer_expected :
  assert property (@(posedge clk_i) disable iff (!rst_ni) answer |-> outstanding_q != '0);
  a_take_ready :
  assert property (@(posedge clk_i) disable iff (!rst_ni) start_take_i |-> ready_valid_q);
`endif

endmodule
