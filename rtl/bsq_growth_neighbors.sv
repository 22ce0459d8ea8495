// Neighbor slots of one vertex on the rotated lattice, in the window's frame
module bsq_growth_neighbors
  import bsq_pkg::*;
#(
    parameter type slot_t = slot_info_t
) (
    input  vtx_t                             vertex_i,
    input  logic                             basis_i,
    input  logic  [  DistW-1:0]              distance_i,
    input  logic  [WinLenW-1:0]              num_layers_i,
    input  logic                             open_bottom_i,
    input  logic                             open_top_i,
    output slot_t [        5:0]              slots_o,
    output logic  [        3:0]              word_en_o,
    output logic  [        3:0][        2:0] word_bank_o,
    output logic  [        3:0][VpAddrW-1:0] word_addr_o
);

  localparam int unsigned WordSelf = 0;
  localparam int unsigned WordOther = 1;
  localparam int unsigned WordBelow = 2;
  localparam int unsigned WordAbove = 3;

  // Layer split by 3 with a constant multiply, exact for every window layer
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [3:0] layer_quo(logic [LayerW:0] t);
    logic [LayerW+6:0] product;
    product = (LayerW + 7)'(t) * (LayerW + 7)'(43);
    return product[10:7];
  endfunction

  function automatic logic [1:0] layer_res(logic [LayerW:0] t);
    logic [LayerW:0] rest;
    rest = t - (LayerW + 1)'(layer_quo(t)) * (LayerW + 1)'(3);
    return rest[1:0];
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  logic [  YW-1:0] y;
  logic [  XW-1:0] x;
  logic [LayerW:0] t;
  logic            rho;
  logic [  YW-1:0] j;
  logic [  XW-1:0] x_last;
  logic            up_ok;
  logic            down_ok;
  logic            below_ok;
  logic            above_ok;
  logic [     3:0] pair;
  logic [     3:0] pair_other;
  logic            left_boundary;
  logic            right_boundary;
  logic [  XW-1:0] left_x;
  logic [  XW-1:0] right_x;
  logic [  YW-1:0] up_y;

  always_comb begin
    y              = vertex_i.y;
    x              = vertex_i.x;
    t              = {1'b0, vertex_i.t};
    rho            = y[0] ^ basis_i;
    j              = YW'({x, 1'b0}) + YW'(2) - YW'(rho);
    x_last         = XW'((distance_i - DistW'(3)) >> 1);
    up_ok          = y != '0;
    down_ok        = YW'(y) < YW'(distance_i);
    below_ok       = vertex_i.t != '0;
    above_ok       = LayerW'(vertex_i.t) + LayerW'(1) < LayerW'(num_layers_i);
    pair           = 4'(y >> 1);
    pair_other     = y[0] ? pair + 4'd1 : pair - 4'd1;
    left_boundary  = rho && x == '0;
    right_boundary = !rho && x == x_last;
    left_x         = rho ? x - XW'(1) : x;
    right_x        = rho ? x : x + XW'(1);
    up_y           = y - YW'(1);

    slots_o        = '0;

    // Space slots: up-left, up-right, down-left, down-right
    for (int slot = 0; slot < 4; slot++) begin
      automatic logic is_up = slot < 2;
      automatic logic is_left = slot == 0 || slot == 2;
      slots_o[slot].exists   = is_up ? up_ok : down_ok;
      slots_o[slot].boundary = is_left ? left_boundary : right_boundary;
      slots_o[slot].space    = 1'b1;
      slots_o[slot].word     = 2'((is_up != y[0]) ? WordOther : WordSelf);
      slots_o[slot].lane     = {!y[0], is_left ? left_x : right_x};
      slots_o[slot].t        = vertex_i.t;
      slots_o[slot].row      = is_up ? up_y : y;
      slots_o[slot].col      = is_left ? j - YW'(1) : j;
    end

    // Time slots
    slots_o[SlotBelow].exists   = below_ok || open_bottom_i;
    slots_o[SlotBelow].boundary = !below_ok;
    slots_o[SlotBelow].word     = 2'(WordBelow);
    slots_o[SlotBelow].lane     = vp_lane(y, x);
    slots_o[SlotBelow].t        = vertex_i.t - LayerW'(1);
    slots_o[SlotAbove].exists   = above_ok || open_top_i;
    slots_o[SlotAbove].boundary = !above_ok;
    slots_o[SlotAbove].word     = 2'(WordAbove);
    slots_o[SlotAbove].lane     = vp_lane(y, x);
    slots_o[SlotAbove].t        = vertex_i.t + LayerW'(1);

    // Plane words around the vertex, each in its own bank
    word_en_o[WordSelf]         = 1'b1;
    word_bank_o[WordSelf]       = vp_bank(layer_res(t), pair);
    word_addr_o[WordSelf]       = vp_addr(layer_quo(t), pair);
    word_en_o[WordOther]        = y[0] ? down_ok : up_ok;
    word_bank_o[WordOther]      = vp_bank(layer_res(t), pair_other);
    word_addr_o[WordOther]      = vp_addr(layer_quo(t), pair_other);
    word_en_o[WordBelow]        = below_ok;
    word_bank_o[WordBelow]      = vp_bank(layer_res(t - 1'b1), pair);
    word_addr_o[WordBelow]      = vp_addr(layer_quo(t - 1'b1), pair);
    word_en_o[WordAbove]        = above_ok;
    word_bank_o[WordAbove]      = vp_bank(layer_res(t + 1'b1), pair);
    word_addr_o[WordAbove]      = vp_addr(layer_quo(t + 1'b1), pair);
  end

endmodule
