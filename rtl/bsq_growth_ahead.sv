// Entries taken from the frontier list ahead of the growth engine's current
// vertex. For each one we read its own plane word for the label and look the
// label up on the table's second find port, so its root is often known when
// the engine takes it. A union or a boundary mark can change any root, so
// the engine flags it as stale and the lookups are made again.
module bsq_growth_ahead
  import bsq_pkg::*;
#(
    parameter cfg_t Cfg = CfgDefault,
    parameter type find_req_t = uf_find_req_t,
    parameter type find_rsp_t = uf_find_rsp_t,
    localparam int unsigned VpWordW = vp_word_bits(Cfg),
    localparam int unsigned AheadW = 3,
    localparam int unsigned Slots = 1 << AheadW
) (
    input  logic                                 clk_i,
    input  logic                                 rst_ni,
    input  logic                                 clear_i,
    input  logic                                 enable_i,
    // Entries in list order
    input  logic                                 push_i,
    input  vtx_t                                 push_vertex_i,
    input  logic                                 take_i,
    output logic      [   AheadW:0]              count_o,
    output vtx_t                                 head_vertex_o,
    output logic                                 head_found_o,
    output label_t                               head_label_o,
    output label_t                               head_root_o,
    output logic                                 head_active_o,
    // Read of an entry's own plane word
    output logic                                 rd_req_o,
    output logic      [        2:0]              rd_bank_o,
    output logic      [VpAddrW-1:0]              rd_addr_o,
    input  logic                                 rd_grant_i,
    input  logic      [VpBanks-1:0][VpWordW-1:0] rd_data_i,
    // Lookups on the second find port
    input  logic                                 stale_i,
    output logic                                 find_valid_o,
    input  logic                                 find_ready_i,
    output find_req_t                            find_o,
    input  logic                                 find_rsp_valid_i,
    input  find_rsp_t                            find_rsp_i
);


  typedef logic [AheadW-1:0] slot_t;

  // Layer split by 3 with a constant multiply, exact for every window layer
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [3:0] layer_quo(logic [LayerW-1:0] t);
    logic [LayerW+6:0] product;
    product = (LayerW + 7)'(t) * (LayerW + 7)'(43);
    return product[10:7];
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic logic [1:0] layer_res(logic [LayerW-1:0] t);
    return 2'(t - LayerW'(layer_quo(t)) * LayerW'(3));
  endfunction

  vtx_t   [Slots-1:0] vertex_q;
  logic   [Slots-1:0] labeled_q;
  label_t [Slots-1:0] label_q;
  logic   [Slots-1:0] asked_q;
  logic   [Slots-1:0] found_q;
  label_t [Slots-1:0] root_q;
  logic   [Slots-1:0] active_q;
  slot_t              head_q;
  logic   [ AheadW:0] count_q;

  // Lookups in flight, answered in request order
  slot_t  [Slots-1:0] ask_slot_q;
  logic   [Slots-1:0] ask_live_q;
  slot_t              ask_head_q;
  logic   [ AheadW:0] ask_count_q;

  // Label read in flight
  logic               rd_pending_q;
  slot_t              rd_slot_q;
  logic   [      2:0] rd_bank_q;
  logic   [      3:0] rd_lane_q;

  // Oldest entry without a label, and oldest one to look up
  logic               need_read;
  slot_t              read_slot;
  logic               need_find;
  slot_t              find_slot;

  always_comb begin
    need_read = 1'b0;
    read_slot = '0;
    need_find = 1'b0;
    find_slot = '0;
    for (int age = Slots - 1; age >= 0; age--) begin
      automatic slot_t slot = head_q + slot_t'(age);
      if ((AheadW + 1)'(age) < count_q) begin
        if (!labeled_q[slot] && !(rd_pending_q && rd_slot_q == slot)) begin
          need_read = 1'b1;
          read_slot = slot;
        end
        if (labeled_q[slot] && !asked_q[slot] && !found_q[slot]) begin
          need_find = 1'b1;
          find_slot = slot;
        end
      end
    end
  end

  assign rd_req_o = need_read && enable_i;
  assign rd_bank_o = vp_bank(layer_res(vertex_q[read_slot].t), 4'(vertex_q[read_slot].y >> 1));
  assign rd_addr_o = vp_addr(layer_quo(vertex_q[read_slot].t), 4'(vertex_q[read_slot].y >> 1));

  // A lookup never meets a stale mark, because the table takes one operation
  // a cycle. The answer to a lookup of the head that leaves is dropped.
  assign find_valid_o = need_find && enable_i;
  assign find_o = '{label: label_q[find_slot], tag: '0};

  assign count_o = count_q;
  assign head_vertex_o = vertex_q[head_q];
  assign head_found_o = found_q[head_q];
  assign head_label_o = label_q[head_q];
  assign head_root_o = root_q[head_q];
  assign head_active_o = active_q[head_q];

  // Answer to the oldest lookup in flight
  logic  ask_push;
  logic  ask_pop;
  slot_t answer_slot;
  logic  answer_live;

  assign ask_push    = find_valid_o && find_ready_i;
  assign ask_pop     = find_rsp_valid_i;
  assign answer_slot = ask_slot_q[ask_head_q];
  assign answer_live = ask_pop && ask_live_q[ask_head_q];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_q       <= '0;
      count_q      <= '0;
      labeled_q    <= '0;
      asked_q      <= '0;
      found_q      <= '0;
      ask_live_q   <= '0;
      ask_head_q   <= '0;
      ask_count_q  <= '0;
      rd_pending_q <= 1'b0;
    end else if (clear_i) begin
      head_q       <= '0;
      count_q      <= '0;
      labeled_q    <= '0;
      asked_q      <= '0;
      found_q      <= '0;
      ask_live_q   <= '0;
      ask_head_q   <= '0;
      ask_count_q  <= '0;
      rd_pending_q <= 1'b0;
    end else begin
      // Label read
      rd_pending_q <= rd_req_o && rd_grant_i;
      if (rd_pending_q) begin
        labeled_q[rd_slot_q] <= 1'b1;
      end

      // Lookups
      if (answer_live) begin
        found_q[answer_slot] <= 1'b1;
        asked_q[answer_slot] <= 1'b0;
      end
      if (ask_push) begin
        asked_q[find_slot] <= 1'b1;
        ask_slot_q[ask_head_q+slot_t'(ask_count_q)] <= find_slot;
        ask_live_q[ask_head_q+slot_t'(ask_count_q)] <= !(take_i && find_slot == head_q);
      end
      if (ask_pop) ask_head_q <= ask_head_q + 1'b1;
      ask_count_q <= ask_count_q + (AheadW + 1)'(ask_push) - (AheadW + 1)'(ask_pop);
      if (stale_i) begin
        asked_q    <= '0;
        found_q    <= '0;
        ask_live_q <= '0;
      end

      // The head leaves, a new entry joins at the tail
      if (take_i) begin
        labeled_q[head_q] <= 1'b0;
        asked_q[head_q]   <= 1'b0;
        found_q[head_q]   <= 1'b0;
        for (int index = 0; index < Slots; index++) begin
          if (ask_slot_q[index] == head_q &&
              !(ask_push && slot_t'(index) == ask_head_q + slot_t'(ask_count_q))) begin
            ask_live_q[index] <= 1'b0;
          end
        end
        head_q <= head_q + 1'b1;
      end
      if (push_i) begin
        labeled_q[head_q+slot_t'(count_q)] <= 1'b0;
        asked_q[head_q+slot_t'(count_q)]   <= 1'b0;
        found_q[head_q+slot_t'(count_q)]   <= 1'b0;
      end
      count_q <= count_q + (AheadW + 1)'(push_i) - (AheadW + 1)'(take_i);
    end
  end

  always_ff @(posedge clk_i) begin
    if (rd_req_o && rd_grant_i) begin
      rd_slot_q <= read_slot;
      rd_bank_q <= rd_bank_o;
      rd_lane_q <= vp_lane(vertex_q[read_slot].y, vertex_q[read_slot].x);
    end
    if (rd_pending_q) begin
      label_q[rd_slot_q] <= vp_get(Cfg, vp_word_t'(rd_data_i[rd_bank_q]), rd_lane_q).label;
    end
    if (answer_live) begin
      root_q[answer_slot]   <= find_rsp_i.root;
      active_q[answer_slot] <= find_rsp_i.attr.parity && !find_rsp_i.attr.boundary;
    end
    if (push_i) vertex_q[head_q+slot_t'(count_q)] <= push_vertex_i;
  end

  // The answer's label and tag are not needed, answers come back in order
  logic unused_answer;
  assign unused_answer = ^{find_rsp_i.label, find_rsp_i.tag};

  // Assertions
`ifndef SYNTHESIS
  a_count :
  assert property (@(posedge clk_i) disable iff (!rst_ni) count_q <= (AheadW + 1)'(Slots - 2));
  a_take_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni) take_i |-> count_q != '0);
  a_answer_expected :
  assert property (@(posedge clk_i) disable iff (!rst_ni) find_rsp_valid_i |-> ask_count_q != '0);
  a_no_find_in_stale :
  assert property (@(posedge clk_i) disable iff (!rst_ni) stale_i |-> !ask_push);
`endif

endmodule
