// Shadow of the cluster table's parent and attribute stores, bound into the table
module bsq_uf_table_shadow
  import bsq_pkg::*;
#(
    parameter cfg_t Cfg = CfgDefault,
    parameter int unsigned LabelW = int'(Cfg.label_w)
) (
    input logic                             clk_i,
    input logic                             rst_ni,
    input logic                             clear_i,
    input logic                             alloc_accept_i,
    input uf_alloc_req_t                    alloc_i,
    input logic                             update_accept_i,
    input uf_update_t                       update_i,
    input logic                             rsp_accept_i,
    input logic                             rsp_valid_i,
    input logic                             alloc_rsp_valid_i,
    input uf_alloc_rsp_t                    alloc_rsp_i,
    input logic                             alloc_write_i,
    input label_t                           alloc_label_i,
    input logic                             par_wr_en_i,
    input logic          [      LabelW-1:0] par_wr_label_i,
    input logic          [      LabelW-1:0] par_wr_value_i,
    input logic                             attr_wr_en_i,
    input logic          [      LabelW-1:0] attr_wr_label_i,
    input uf_attr_t                         attr_wr_value_i,
    input logic                             exec_live_i,
    input logic                             exec_round_i,
    input logic                             exec_root_merge_i,
    input logic          [             1:0] exec_ok_i,
    input label_t        [             1:0] exec_parent_i,
    input uf_attr_t      [             1:0] exec_attr_i,
    input logic          [ClusterSizeW-1:0] active_count_i
);

  localparam int unsigned Labels = int'(Cfg.cluster_cap);
  localparam int unsigned CountW = LabelWMax + 1;

  // Store contents, from the label writes of the table
  label_t   parent [Labels];
  uf_attr_t attr   [Labels];
  logic     written[Labels];

  always_ff @(posedge clk_i) begin
    for (int unsigned index = 0; index < Labels; index++) begin
      if (par_wr_en_i && par_wr_label_i == LabelW'(index))
        parent[index] <= label_t'(par_wr_value_i);
      if (attr_wr_en_i && attr_wr_label_i == LabelW'(index)) attr[index] <= attr_wr_value_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned index = 0; index < Labels; index++) written[index] <= 1'b0;
    end else begin
      for (int unsigned index = 0; index < Labels; index++) begin
        if (clear_i) written[index] <= 1'b0;
        else if (alloc_write_i && alloc_label_i == label_t'(index)) written[index] <= 1'b1;
      end
    end
  end

  // Totals from the requests, and drain tracking
  logic [    CountW-1:0] accepted_q;
  logic [    CountW-1:0] live_q;
  logic [ClusterSizeW:0] total_size_q;
  logic                  total_parity_q;
  logic [           3:0] outstanding_q;
  logic                  trailing_update_q;
  logic                  alloc_new;
  logic                  quiet;

  assign alloc_new = alloc_accept_i && accepted_q < CountW'(Labels);
  assign quiet     = outstanding_q == '0 && !trailing_update_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      accepted_q        <= '0;
      live_q            <= '0;
      total_size_q      <= '0;
      total_parity_q    <= 1'b0;
      outstanding_q     <= '0;
      trailing_update_q <= 1'b0;
    end else begin
      outstanding_q <= outstanding_q + 4'(alloc_accept_i || rsp_accept_i) -
          4'(alloc_rsp_valid_i || rsp_valid_i);
      if (alloc_accept_i || rsp_accept_i) trailing_update_q <= 1'b0;
      else if (update_accept_i) trailing_update_q <= 1'b1;
      if (clear_i) begin
        accepted_q     <= '0;
        live_q         <= '0;
        total_size_q   <= '0;
        total_parity_q <= 1'b0;
      end else begin
        if (alloc_new) begin
          accepted_q     <= accepted_q + 1'b1;
          total_size_q   <= total_size_q + (ClusterSizeW + 1)'(alloc_i.attr.size);
          total_parity_q <= total_parity_q ^ alloc_i.attr.parity;
        end
        if (update_accept_i) begin
          total_size_q   <= total_size_q + (ClusterSizeW + 1)'(update_i.add_size);
          total_parity_q <= total_parity_q ^ update_i.flip_parity;
        end
        if (alloc_rsp_valid_i && !alloc_rsp_i.full) live_q <= live_q + 1'b1;
      end
    end
  end

  function automatic logic written_at(label_t label);
    logic seen;
    seen = 1'b0;
    for (int unsigned index = 0; index < Labels; index++) begin
      if (label == label_t'(index)) seen = written[index];
    end
    return seen;
  endfunction

  // Root walk of every written label, and root totals
  logic                    parents_in_range;
  logic                    chains_end_at_roots;
  logic [  ClusterSizeW:0] root_size;
  logic                    root_parity;
  logic                    first_is_root;
  logic [ClusterSizeW-1:0] root_active;

  always_comb begin
    parents_in_range = 1'b1;
    chains_end_at_roots = 1'b1;
    root_size = '0;
    root_parity = 1'b0;
    root_active = '0;
    first_is_root = parent[0] == label_t'(0);
    for (int unsigned index = 0; index < Labels; index++) begin
      automatic label_t node = label_t'(index);
      if (written[index]) begin
        if (!written_at(parent[index])) parents_in_range = 1'b0;
        for (int unsigned step = 1; step < Labels; step++) begin
          for (int unsigned other = 0; other < Labels; other++) begin
            if (node == label_t'(other)) node = parent[other];
          end
        end
        for (int unsigned other = 0; other < Labels; other++) begin
          if (node == label_t'(other) && parent[other] != node) chains_end_at_roots = 1'b0;
        end
        if (parent[index] == label_t'(index)) begin
          root_size   = root_size + (ClusterSizeW + 1)'(attr[index].size);
          root_parity = root_parity ^ attr[index].parity;
          root_active = root_active + ClusterSizeW'(attr[index].parity && !attr[index].boundary);
        end
      end
    end
  end

  // A lane that the execute stage takes as finished holds a root of the
  // store and that root's current attributes
  logic [1:0] root_ok;
  logic [1:0] attr_ok;

  always_comb begin
    for (int side = 0; side < 2; side++) begin
      root_ok[side] = 1'b1;
      attr_ok[side] = 1'b1;
      for (int unsigned index = 0; index < Labels; index++) begin
        if (exec_live_i && exec_ok_i[side] && written[index] &&
            exec_parent_i[side] == label_t'(index)) begin
          if (parent[index] != label_t'(index)) root_ok[side] = 1'b0;
          if (exec_attr_i[side] != attr[index]) attr_ok[side] = 1'b0;
        end
      end
    end
  end

  // Properties
  a_writes_allocated :
  assert property (@(posedge clk_i) !rst_ni || !alloc_write_i ||
                   CountW'(alloc_label_i) < accepted_q);
  a_parents_in_range :
  assert property (@(posedge clk_i) !rst_ni || parents_in_range);
  a_chains_acyclic :
  assert property (@(posedge clk_i) !rst_ni || chains_end_at_roots);
  a_all_written :
  assert property (@(posedge clk_i) !rst_ni || !quiet || live_q == accepted_q);
  a_size_kept :
  assert property (@(posedge clk_i) !rst_ni || !quiet || root_size == total_size_q);
  a_parity_kept :
  assert property (@(posedge clk_i) !rst_ni || !quiet || root_parity == total_parity_q);
  a_active_count :
  assert property (@(posedge clk_i) !rst_ni || !quiet || root_active == active_count_i);
  a_root_current :
  assert property (@(posedge clk_i) !rst_ni || &root_ok);
  a_attr_current :
  assert property (@(posedge clk_i) !rst_ni || &attr_ok);
  a_root_merge_no_round :
  assert property (@(posedge clk_i) !rst_ni || !exec_root_merge_i || !exec_round_i);

`ifndef FORMAL
  s_all_written :
  assert property (@(posedge clk_i) disable iff (!rst_ni) quiet |-> live_q == accepted_q);
  s_size_kept :
  assert property (@(posedge clk_i) disable iff (!rst_ni) quiet |-> root_size == total_size_q);
  s_parity_kept :
  assert property (@(posedge clk_i) disable iff (!rst_ni) quiet |-> root_parity == total_parity_q);
  s_active_count :
  assert property (@(posedge clk_i) disable iff (!rst_ni) quiet |-> root_active == active_count_i);
  s_root_merge_no_round :
  assert property (@(posedge clk_i) disable iff (!rst_ni) exec_root_merge_i |-> !exec_round_i);
  s_alloc_write :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   alloc_write_i |-> CountW'(alloc_label_i) < accepted_q);
  for (genvar side = 0; side < 2; side++) begin : g_side
    s_root_current :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     exec_live_i && exec_ok_i[side] |-> root_ok[side]);
    s_attr_current :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     exec_live_i && exec_ok_i[side] |-> attr_ok[side]);
  end
`endif

  // Reachability
  c_go_round :
  cover property (@(posedge clk_i) rst_ni && exec_round_i);
  c_root_merge :
  cover property (@(posedge clk_i) rst_ni && exec_root_merge_i);
  c_quiet_merged :
  cover property (@(posedge clk_i) rst_ni && quiet && live_q >= 3 && !first_is_root);

endmodule
