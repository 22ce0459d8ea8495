// Lookups of the peeler's search: erasure-ring queries for the edges of one
// step and a small label-to-root cache with its own finds. Both answer a step
// that was sent back, so they keep their results until it comes again.
module bsq_peeler_lookup
  import bsq_pkg::*;
#(
    parameter type find_req_t = uf_find_req_t,
    parameter type find_rsp_t = uf_find_rsp_t,
    parameter type query_t = ers_query_t,
    parameter type answer_t = ers_answer_t,
    parameter int unsigned CacheSize = 16,
    parameter logic [3:0] FindTag = 4'h8,
    parameter int unsigned LabelW = LabelWMax
) (
    input  logic                             clk_i,
    input  logic                             rst_ni,
    input  logic                             clear_i,
    input  logic                             basis_i,
    input  logic      [RoundW-1:0]           first_round_i,
    // Erasure answers for the evaluated step
    input  vtx_t                             step_vtx_i,
    input  logic                             ers_start_i,
    input  logic      [       5:0]           ers_need_i,
    input  logic      [       5:0][2*YW-1:0] ers_where_i,
    output logic                             ers_busy_o,
    output logic      [       5:0]           ers_known_o,
    output logic      [       5:0]           ers_hit_o,
    output logic                             ers_q_valid_o,
    output query_t                           ers_q_o,
    input  answer_t                          ers_a_i,
    // Label roots for the evaluated step. Labels above the configured width
    // are zero, so only the low bits are compared and cached.
    /* verilator lint_off UNUSEDSIGNAL */
    input  label_t    [       5:0]           labels_i,
    input  label_t                           root_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic      [       5:0]           known_o,
    output logic      [       5:0]           member_o,
    input  logic                             find_start_i,
    input  label_t                           find_label_i,
    output logic                             find_busy_o,
    output logic                             find_valid_o,
    input  logic                             find_ready_i,
    output find_req_t                        find_o,
    input  logic                             find_rsp_valid_i,
    // Only the labels and the tag of a response are used here
    /* verilator lint_off UNUSEDSIGNAL */
    input  find_rsp_t                        find_rsp_i
    /* verilator lint_on UNUSEDSIGNAL */
);

  // Erasure queries
  logic ers_busy_q;
  logic [5:0] ers_need_q;
  vtx_t ers_key_q;
  logic ers_key_valid_q;
  logic [5:0] ers_known_q;
  logic [5:0] ers_hit_q;
  logic [5:0][2*YW-1:0] ers_where_q;
  logic [RoundW-1:0] ers_round_q;
  logic [1:0] ers_valid_q;
  logic [1:0][2:0] ers_slot_q;
  logic [2:0] ers_next;
  logic ers_match;

  // Label cache
  logic [CacheSize-1:0] cache_valid_q;
  logic [CacheSize-1:0][LabelW-1:0] cache_label_q;
  logic [CacheSize-1:0][LabelW-1:0] cache_root_q;
  logic [$clog2(CacheSize)-1:0] cache_ptr_q;
  logic find_busy_q;
  logic find_sent_q;
  label_t find_label_q;

  // Erasure answers count only for the step they were asked for
  assign ers_match   = ers_key_valid_q && ers_key_q == step_vtx_i;
  assign ers_known_o = ers_match ? ers_known_q : '0;
  assign ers_hit_o   = ers_hit_q;
  assign ers_busy_o  = ers_busy_q;

  always_comb begin
    ers_next = '0;
    for (int s = 5; s >= 0; s--) begin
      if (ers_need_q[s]) ers_next = 3'(s);
    end
  end

  assign ers_q_valid_o = ers_busy_q && ers_need_q != '0;
  assign ers_q_o = '{
          round: ers_round_q,
          basis: basis_i,
          row: ers_where_q[ers_next][2*YW-1:YW],
          col: ers_where_q[ers_next][YW-1:0]
      };

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ers_busy_q <= 1'b0;
      ers_need_q <= '0;
      ers_valid_q <= '0;
      ers_key_valid_q <= 1'b0;
      ers_known_q <= '0;
    end else if (clear_i) begin
      ers_busy_q <= 1'b0;
      ers_need_q <= '0;
      ers_valid_q <= '0;
      ers_key_valid_q <= 1'b0;
      ers_known_q <= '0;
    end else begin
      ers_valid_q <= {ers_valid_q[0], ers_q_valid_o};
      if (ers_start_i) begin
        ers_busy_q <= 1'b1;
        ers_need_q <= ers_need_i;
        ers_key_valid_q <= 1'b1;
        if (!ers_match) ers_known_q <= '0;
      end else begin
        if (ers_q_valid_o) ers_need_q[ers_next] <= 1'b0;
        if (ers_busy_q && ers_need_q == '0 && ers_valid_q == '0) ers_busy_q <= 1'b0;
        if (ers_valid_q[1]) ers_known_q[ers_slot_q[1]] <= 1'b1;
      end
    end
  end

  // The answer comes two cycles after its query
  always_ff @(posedge clk_i) begin
    ers_slot_q <= {ers_slot_q[0], ers_next};
    if (ers_valid_q[1]) ers_hit_q[ers_slot_q[1]] <= ers_a_i.hit;
    if (ers_start_i) begin
      ers_key_q   <= step_vtx_i;
      ers_round_q <= first_round_i + RoundW'(step_vtx_i.t);
      ers_where_q <= ers_where_i;
    end
  end

  // Membership: a label equal to the root is in the cluster, others are
  // looked up in the cache, which every find answer fills
  always_comb begin
    known_o  = '0;
    member_o = '0;
    for (int s = 0; s < 6; s++) begin
      if (labels_i[s][LabelW-1:0] == root_i[LabelW-1:0]) begin
        known_o[s]  = 1'b1;
        member_o[s] = 1'b1;
      end
      for (int c = 0; c < CacheSize; c++) begin
        if (cache_valid_q[c] && cache_label_q[c] == labels_i[s][LabelW-1:0]) begin
          known_o[s]  = 1'b1;
          member_o[s] = member_o[s] || cache_root_q[c] == root_i[LabelW-1:0];
        end
      end
    end
  end

  assign find_busy_o = find_busy_q;
  assign find_valid_o = find_busy_q && !find_sent_q;
  assign find_o = '{label: find_label_q, tag: FindTag};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      find_busy_q   <= 1'b0;
      find_sent_q   <= 1'b0;
      cache_valid_q <= '0;
      cache_ptr_q   <= '0;
    end else if (clear_i) begin
      find_busy_q   <= 1'b0;
      find_sent_q   <= 1'b0;
      cache_valid_q <= '0;
      cache_ptr_q   <= '0;
    end else begin
      if (find_start_i) begin
        find_busy_q <= 1'b1;
        find_sent_q <= 1'b0;
      end else begin
        if (find_valid_o && find_ready_i) find_sent_q <= 1'b1;
        if (find_rsp_valid_i && find_rsp_i.tag == FindTag) find_busy_q <= 1'b0;
      end
      if (find_rsp_valid_i) begin
        cache_valid_q[cache_ptr_q] <= 1'b1;
        cache_ptr_q <= cache_ptr_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (find_start_i) find_label_q <= find_label_i;
    if (find_rsp_valid_i) begin
      cache_label_q[cache_ptr_q] <= find_rsp_i.label[LabelW-1:0];
      cache_root_q[cache_ptr_q]  <= find_rsp_i.root[LabelW-1:0];
    end
  end

  // Assertions
`ifndef SYNTHESIS
  a_find_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      find_valid_o && !find_ready_i |=> find_valid_o && $stable(
      find_o
  ));
  a_one_lookup :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(ers_start_i && (ers_busy_q || find_busy_q)) && !(find_start_i && (ers_busy_q || find_busy_q)));
  a_erasure_start :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ers_start_i |-> ers_need_i != '0);
`endif

endmodule
