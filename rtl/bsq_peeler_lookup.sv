// Lookups of the search for one list entry: the erasure ring for space edges
// between two flagged vertices, and a membership check for an edge that may
// join two clusters. The search replays the entry once the answers are in,
// and the answers are kept until that entry is taken.
module bsq_peeler_lookup
  import bsq_pkg::*;
#(
    parameter type find_rsp_t = uf_find_rsp_t,
    parameter type query_t = ers_query_t,
    parameter type answer_t = ers_answer_t,
    parameter logic [3:0] FindTag = 4'h1
) (
    input  logic                   clk_i,
    input  logic                   rst_ni,
    input  logic                   clear_i,
    input  logic                   basis_i,
    input  logic      [RoundW-1:0] first_round_i,
    input  label_t                 cluster_label_i,
    // Request for one entry
    input  logic                   start_i,
    input  logic                   taken_i,
    input  vtx_t                   vtx_i,
    input  logic      [       3:0] ers_need_i,
    input  logic                   member_need_i,
    input  logic      [       2:0] member_slot_i,
    input  label_t                 member_label_i,
    output logic                   busy_o,
    // Answers for the entry not yet taken
    output logic                   valid_o,
    output logic      [       3:0] ers_known_o,
    output logic      [       3:0] ers_hit_o,
    output logic      [       5:0] member_known_o,
    output logic      [       5:0] member_hit_o,
    // Erasure ring
    output logic                   ers_q_valid_o,
    output query_t                 ers_q_o,
    input  answer_t                ers_a_i,
    // Cluster table
    output logic                   find_valid_o,
    input  logic                   find_ready_i,
    output label_t                 find_label_o,
    input  logic                   find_rsp_valid_i,
    // Only the root and the tag of an answer are used
    /* verilator lint_off UNUSEDSIGNAL */
    input  find_rsp_t              find_rsp_i
    /* verilator lint_on UNUSEDSIGNAL */
);

  typedef enum logic [1:0] {
    FindIdle,
    FindCluster,
    FindOther,
    FindWait
  } find_state_e;

  // Results
  logic valid_q;
  logic [3:0] ers_known_q;
  logic [3:0] ers_hit_q;
  logic [5:0] member_known_q;
  logic [5:0] member_hit_q;

  // Erasure queries, one a cycle, answered two cycles later
  vtx_t ers_vtx_q;
  logic [3:0] ers_need_q;
  logic [1:0] ers_slot;
  logic [1:0] ers_flight_q;
  logic [1:0][1:0] ers_flight_slot_q;
  logic ers_rho;
  logic [YW-1:0] ers_corner;

  // Membership: the roots of the cluster's label and of the other label
  find_state_e find_state_q;
  logic [1:0] find_answers_q;
  label_t member_label_q;
  logic [2:0] member_slot_q;
  label_t cluster_root_q;
  logic find_answer;

  always_comb begin
    ers_slot = '0;
    for (int s = 3; s >= 0; s--) begin
      if (ers_need_q[s]) ers_slot = 2'(s);
    end
  end

  assign ers_rho = ers_vtx_q.y[0] ^ basis_i;
  assign ers_corner = YW'({ers_vtx_q.x, 1'b0}) + YW'(2) - YW'(ers_rho);
  assign ers_q_valid_o = ers_need_q != '0;
  assign ers_q_o = '{
          round: first_round_i + RoundW'(ers_vtx_q.t),
          basis: basis_i,
          row: ers_slot[1] ? ers_vtx_q.y : ers_vtx_q.y - YW'(1),
          col: ers_slot[0] ? ers_corner : ers_corner - YW'(1)
      };

  assign find_answer = find_rsp_valid_i && find_rsp_i.tag == FindTag;
  assign find_valid_o = find_state_q inside {FindCluster, FindOther};
  assign find_label_o = (find_state_q == FindCluster) ? cluster_label_i : member_label_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= 1'b0;
      ers_need_q <= '0;
      ers_flight_q <= '0;
      find_state_q <= FindIdle;
      find_answers_q <= '0;
    end else if (clear_i) begin
      valid_q <= 1'b0;
      ers_need_q <= '0;
      ers_flight_q <= '0;
      find_state_q <= FindIdle;
      find_answers_q <= '0;
    end else begin
      if (start_i) valid_q <= 1'b1;
      else if (taken_i) valid_q <= 1'b0;
      ers_flight_q <= {ers_flight_q[0], ers_q_valid_o};
      if (start_i) ers_need_q <= ers_need_i;
      else if (ers_q_valid_o) ers_need_q[ers_slot] <= 1'b0;

      // The first answer can come back before the second find is taken
      if (start_i) find_answers_q <= '0;
      else if (find_answer) find_answers_q <= find_answers_q + 1'b1;
      unique case (find_state_q)
        FindIdle:    if (start_i && member_need_i) find_state_q <= FindCluster;
        FindCluster: if (find_ready_i) find_state_q <= FindOther;
        FindOther:   if (find_ready_i) find_state_q <= FindWait;
        FindWait:    if (find_answer && find_answers_q == 2'd1) find_state_q <= FindIdle;
        default:     find_state_q <= FindIdle;
      endcase
    end
  end

  always_ff @(posedge clk_i) begin
    ers_flight_slot_q <= {ers_flight_slot_q[0], ers_slot};
    if (start_i) begin
      ers_vtx_q <= vtx_i;
      member_label_q <= member_label_i;
      member_slot_q <= member_slot_i;
      if (!valid_q) begin
        ers_known_q <= '0;
        member_known_q <= '0;
      end
    end else begin
      if (ers_flight_q[1]) begin
        ers_known_q[ers_flight_slot_q[1]] <= 1'b1;
        ers_hit_q[ers_flight_slot_q[1]]   <= ers_a_i.hit;
      end
      if (find_answer && find_answers_q == 2'd0) cluster_root_q <= find_rsp_i.root;
      if (find_answer && find_answers_q == 2'd1) begin
        member_known_q[member_slot_q] <= 1'b1;
        member_hit_q[member_slot_q]   <= find_rsp_i.root == cluster_root_q;
      end
    end
  end

  assign busy_o = ers_need_q != '0 || ers_flight_q != '0 || find_state_q != FindIdle;
  assign valid_o = valid_q;
  assign ers_known_o = ers_known_q;
  assign ers_hit_o = ers_hit_q;
  assign member_known_o = member_known_q;
  assign member_hit_o = member_hit_q;

  // Assertions
`ifndef SYNTHESIS
  a_start_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) start_i |-> !busy_o);
  a_start_asks :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      start_i |-> ers_need_i != '0 || member_need_i);
  a_find_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      find_valid_o && !find_ready_i |=> find_valid_o && $stable(
      find_label_o
  ));
`endif

endmodule
