// Label scan of the peeler: finds every label in order and queues the roots to peel
module bsq_peeler_scan
  import bsq_pkg::*;
#(
    parameter type find_req_t = uf_find_req_t,
    parameter type find_rsp_t = uf_find_rsp_t,
    parameter type attr_t = uf_attr_t,
    parameter int unsigned RootDepth = 8,
    parameter logic [3:0] TagScan = 4'd0,
    parameter logic [3:0] TagSearch = 4'd1,
    localparam int unsigned RootPtrW = $clog2(RootDepth)
) (
    input  logic            clk_i,
    input  logic            rst_ni,
    input  logic            clear_i,
    input  logic            enable_i,
    input  logic      [9:0] clusters_i,
    // Find of the search, which goes ahead of the scan
    input  logic            search_valid_i,
    input  label_t          search_label_i,
    output logic            search_taken_o,
    // Roots whose commit flag is set, in label order
    output logic            root_valid_o,
    output label_t          root_label_o,
    output attr_t           root_attr_o,
    input  logic            root_pop_i,
    output logic            done_o,
    output logic            busy_o,
    // Cluster table
    output logic            find_valid_o,
    input  logic            find_ready_i,
    output find_req_t       find_o,
    input  logic            find_rsp_valid_i,
    input  find_rsp_t       find_rsp_i
);

  logic [9:0] next_q;
  logic [9:0] seen_q;
  logic hold_q;
  label_t [RootDepth-1:0] label_q;
  attr_t [RootDepth-1:0] attr_q;
  logic [RootPtrW-1:0] rd_q;
  logic [RootPtrW-1:0] wr_q;
  logic [RootPtrW:0] count_q;
  logic want;
  logic scan_issue;
  logic search_issue;
  logic rsp;
  logic push;

  // Every request in flight may turn into a root, so the queue keeps room for all
  assign want = enable_i && next_q != clusters_i && 32'(count_q) + 32'(next_q - seen_q) < RootDepth;

  // A scan request that was not taken stays on the port until it is
  assign scan_issue = hold_q || (want && !search_valid_i);
  assign search_issue = search_valid_i && !hold_q;

  assign find_valid_o = scan_issue || search_issue;
  assign find_o = search_issue ?
      '{label: search_label_i, tag: TagSearch} :
      '{label: label_t'(next_q), tag: TagScan};
  assign search_taken_o = search_issue && find_ready_i;

  assign rsp = find_rsp_valid_i && find_rsp_i.tag == TagScan;
  assign push = rsp && find_rsp_i.root == find_rsp_i.label && find_rsp_i.attr.commit;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      next_q  <= '0;
      seen_q  <= '0;
      hold_q  <= 1'b0;
      rd_q    <= '0;
      wr_q    <= '0;
      count_q <= '0;
    end else if (clear_i) begin
      next_q  <= '0;
      seen_q  <= '0;
      hold_q  <= 1'b0;
      rd_q    <= '0;
      wr_q    <= '0;
      count_q <= '0;
    end else begin
      hold_q <= scan_issue && !find_ready_i;
      if (scan_issue && find_ready_i) next_q <= next_q + 10'd1;
      if (rsp) seen_q <= seen_q + 10'd1;
      if (push) wr_q <= wr_q + 1'b1;
      if (root_pop_i) rd_q <= rd_q + 1'b1;
      count_q <= count_q + (RootPtrW + 1)'(push) - (RootPtrW + 1)'(root_pop_i);
    end
  end

  always_ff @(posedge clk_i) begin
    if (push) begin
      label_q[wr_q] <= find_rsp_i.root;
      attr_q[wr_q]  <= find_rsp_i.attr;
    end
  end

  assign root_valid_o = count_q != '0;
  assign root_label_o = label_q[rd_q];
  assign root_attr_o = attr_q[rd_q];
  assign done_o = seen_q == clusters_i;
  assign busy_o = next_q != seen_q;

  // Assertions
`ifndef SYNTHESIS
  a_find_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      find_valid_o && !find_ready_i |=> find_valid_o && $stable(
      find_o
  ));
  a_rsp_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rsp |-> find_rsp_i.label == label_t'(seen_q));
  a_pop_valid :
  assert property (@(posedge clk_i) disable iff (!rst_ni) root_pop_i |-> root_valid_o);
  a_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      push |-> 32'(count_q) < RootDepth || root_pop_i);
`endif

endmodule
