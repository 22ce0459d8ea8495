// Where a vertex and its six neighbors sit in the plane banks.
// Slot kinds come from the coordinates and the window geometry, and the four
// words a neighborhood touches (the center's own row pair, the other row pair
// that holds its far row, and the same row pair one layer below and above)
// each get a bank and an address. Layers are split into quotient and residue
// by 3 through a constant table.
module bsq_vertex_plane_locate
  import bsq_pkg::*;
(
    input  vtx_t                                 vtx_i,
    input  logic                                 basis_i,
    input  logic       [ DistW-1:0]              distance_i,
    input  logic       [    XW-1:0]              last_col_i,
    input  logic       [LayerW-1:0]              last_layer_i,
    input  logic                                 open_bottom_i,
    input  logic                                 open_top_i,
    output slot_kind_e [       5:0]              kind_o,
    // Lanes: the center's own row half and, in the far row, the left and
    // right neighbor columns
    output logic                                 half_o,
    output logic       [    XW-1:0]              left_x_o,
    output logic       [    XW-1:0]              right_x_o,
    // Words: center (0), far row pair (1), below (2), above (3)
    output logic       [       3:0]              word_en_o,
    output logic       [       3:0][        2:0] word_bank_o,
    output logic       [       3:0][VpAddrW-1:0] word_addr_o
);

  localparam int unsigned QuotW = 4;
  localparam int unsigned Layers = 1 << LayerW;

  typedef struct packed {
    logic [QuotW-1:0] quotient;
    logic [1:0]       residue;
  } div3_t;

  typedef div3_t [Layers-1:0] div3_table_t;

  function automatic div3_table_t div3_table();
    div3_table_t table_out;
    for (int t = 0; t < int'(Layers); t++) begin
      table_out[t].quotient = QuotW'(t / 3);
      table_out[t].residue  = 2'(t % 3);
    end
    return table_out;
  endfunction

  localparam div3_table_t Div3 = div3_table();

  function automatic logic [1:0] residue_down(logic [1:0] residue);
    return (residue == 2'd0) ? 2'd2 : residue - 2'd1;
  endfunction

  function automatic logic [1:0] residue_up(logic [1:0] residue);
    return (residue == 2'd2) ? 2'd0 : residue + 2'd1;
  endfunction

  div3_t               layer;
  logic                flip;
  logic  [        3:0] pair;
  logic  [        3:1] far_pair;
  logic                parity;
  logic                row_first;
  logic                row_last;
  logic                below;
  logic                above;
  logic  [VpAddrW-1:0] base_odd;
  logic  [VpAddrW-1:0] base_even;
  logic  [VpAddrW-1:0] stride;
  logic  [VpAddrW-1:0] center_addr;

  assign layer     = Div3[vtx_i.t];
  assign flip      = vtx_i.y[0] ^ basis_i;
  assign pair      = vtx_i.y[4:1];
  assign parity    = pair[0];
  assign far_pair  = vtx_i.y[0] ? pair[3:1] + {2'b00, pair[0]} : pair[3:1] - {2'b00, !pair[0]};
  assign row_first = vtx_i.y == '0;
  assign row_last  = vtx_i.y == YW'(distance_i);
  assign below     = vtx_i.t != '0;
  assign above     = vtx_i.t != last_layer_i;

  // Slot kinds
  always_comb begin
    kind_o[0] = row_first ? SlotAbsent : (flip && vtx_i.x == '0) ? SlotBoundary : SlotVertex;
    kind_o[1] = row_first ? SlotAbsent : (!flip && vtx_i.x == last_col_i) ? SlotBoundary : SlotVertex;
    kind_o[2] = row_last ? SlotAbsent : (flip && vtx_i.x == '0) ? SlotBoundary : SlotVertex;
    kind_o[3] = row_last ? SlotAbsent : (!flip && vtx_i.x == last_col_i) ? SlotBoundary : SlotVertex;
    kind_o[4] = below ? SlotVertex : open_bottom_i ? SlotBoundary : SlotAbsent;
    kind_o[5] = above ? SlotVertex : open_top_i ? SlotBoundary : SlotAbsent;
  end

  // Lanes
  assign half_o      = vtx_i.y[0];
  assign left_x_o    = flip ? vtx_i.x - 1'b1 : vtx_i.x;
  assign right_x_o   = flip ? vtx_i.x : vtx_i.x + 1'b1;

  // Words. Even row-pair banks hold five row pairs a layer quotient and odd
  // ones four. The words below and above are the center's word, one layer
  // quotient down or up when the residue wraps.
  assign base_odd    = {layer.quotient, 2'b00};
  assign base_even   = base_odd + VpAddrW'(layer.quotient);
  assign stride      = parity ? VpAddrW'(4) : VpAddrW'(5);
  assign center_addr = (parity ? base_odd : base_even) + VpAddrW'(pair[3:1]);

  always_comb begin
    word_en_o[0]   = 1'b1;
    word_bank_o[0] = {layer.residue, parity};
    word_addr_o[0] = center_addr;

    word_en_o[1]   = vtx_i.y[0] ? !row_last : !row_first;
    word_bank_o[1] = {layer.residue, !parity};
    word_addr_o[1] = (parity ? base_even : base_odd) + VpAddrW'(far_pair);

    word_en_o[2]   = below;
    word_bank_o[2] = {residue_down(layer.residue), parity};
    word_addr_o[2] = (layer.residue == 2'd0) ? center_addr - stride : center_addr;

    word_en_o[3]   = above;
    word_bank_o[3] = {residue_up(layer.residue), parity};
    word_addr_o[3] = (layer.residue == 2'd2) ? center_addr + stride : center_addr;
  end

endmodule
