// Isolated-pair predecoder.
// A lone defect is a defect that is not erased and has exactly one defect
// neighbor in the window. Two adjacent lone defects are an isolated pair. The
// later vertex gets the direction to its partner and the earlier one the
// pair_first mark. We find the lone defects of layer B from layer A below it
// and the input layer above it, which is held until B moves on. Layer A goes
// out one step later than B is judged, so that its pair_first marks can use
// the lone defects of B, and its own marks come from flops only. An
// early-load abort empties the line buffer, like a start.
module bsq_predecoder #(
    parameter bsq_pkg::cfg_t Cfg = bsq_pkg::CfgDefault,
    parameter type desc_t = bsq_pkg::win_desc_t,
    parameter type layer_t = bsq_pkg::layer_t,
    parameter type pd_layer_t = bsq_pkg::pd_layer_t,
    parameter type event_t = bsq_pkg::event_t
) (
    input  logic      clk_i,
    input  logic      rst_ni,
    input  logic      start_i,
    input  desc_t     start_desc_i,
    input  logic      load_abort_i,
    input  logic      layer_valid_i,
    output logic      layer_ready_o,
    input  layer_t    layer_i,
    output logic      out_valid_o,
    input  logic      out_ready_i,
    output pd_layer_t out_o,
    output logic      idle_o,
    output event_t    event_o
);

  import bsq_pkg::*;

  localparam int unsigned Rows = RowsMax;
  localparam int unsigned Cols = RowStride;
  localparam int unsigned Verts = FrameBits;

  typedef logic [Verts-1:0] plane_t;

  // Bit of a plane, zero off the frame
  function automatic logic plane_bit(plane_t plane, int y, int x);
    if (y < 0 || y >= int'(Rows) || x < 0 || x >= int'(Cols)) return 1'b0;
    return plane[y*Cols+x];
  endfunction

  // Other end of a space slot. Row parity rho = (y + basis) mod 2 moves the
  // left and right ends one column down when set.
  function automatic logic slot_bit(plane_t plane, int y, int x, slot_e slot, int rho);
    case (slot)
      SlotUpLeft: return plane_bit(plane, y - 1, x - rho);
      SlotUpRight: return plane_bit(plane, y - 1, x + 1 - rho);
      SlotDownLeft: return plane_bit(plane, y + 1, x - rho);
      SlotDownRight: return plane_bit(plane, y + 1, x + 1 - rho);
      default: return 1'b0;
    endcase
  endfunction

  // Window geometry
  logic              basis_q;
  logic   [Rows-1:0] row_ok_q;
  logic   [Cols-1:0] col_ok_q;
  plane_t            corner;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      basis_q  <= 1'b0;
      row_ok_q <= '0;
      col_ok_q <= '0;
    end else if (start_i) begin
      basis_q <= start_desc_i.basis;
      for (int y = 0; y < Rows; y++) begin
        row_ok_q[y] <= DistW'(y) <= start_desc_i.cfg.distance;
      end
      for (int x = 0; x < Cols; x++) begin
        col_ok_q[x] <= DistW'(x) < (start_desc_i.cfg.distance >> 1);
      end
    end
  end

  for (genvar y = 0; y < Rows; y++) begin : g_corner_row
    for (genvar x = 0; x < Cols; x++) begin : g_corner_col
      assign corner[y*Cols+x] = row_ok_q[y] && col_ok_q[x];
    end
  end

  // Line buffer: Z below A (lone marks only), A going out, B being judged
  logic                 z_valid_q;
  plane_t               z_lone_q;
  logic                 a_valid_q;
  logic   [ LayerW-1:0] a_t_q;
  logic                 a_last_q;
  plane_t               a_events_q;
  plane_t               a_erased_q;
  plane_t               a_lone_q;
  logic                 b_valid_q;
  logic   [ LayerW-1:0] b_t_q;
  logic                 b_last_q;
  plane_t               b_events_q;
  plane_t               b_erased_q;

  logic                 in_fire;
  logic                 out_fire;
  logic                 judge;
  logic                 shift;
  plane_t               below;
  plane_t               here;
  plane_t               above;
  plane_t               lone;
  plane_t               lone_above;
  plane_t               lone_below;
  logic   [2*Verts-1:0] pair;
  plane_t               pair_first;

  // Layers are stored cut to the corner
  assign below = a_valid_q ? a_events_q : '0;
  assign here = b_events_q;
  assign above = layer_valid_i && !b_last_q ? layer_i.events & corner : '0;
  assign lone_above = b_valid_q ? lone : '0;
  assign lone_below = z_valid_q ? z_lone_q : '0;

  // Lone defects of layer B
  for (genvar y = 0; y < Rows; y++) begin : g_lone_row
    for (genvar x = 0; x < Cols; x++) begin : g_lone_col
      localparam int V = y * Cols + x;
      logic       rho;
      logic [5:0] neighbors;

      assign rho = (y % 2 == 1) ^ basis_q;

      always_comb begin
        for (int s = 0; s < 4; s++) begin
          neighbors[s] = rho ? slot_bit(here, y, x, slot_e'(s), 1) :
              slot_bit(here, y, x, slot_e'(s), 0);
        end
        neighbors[SlotBelow] = below[V];
        neighbors[SlotAbove] = above[V];
      end

      // Exactly one neighbor, from the two halves of the slot list
      logic first_any;
      logic second_any;
      logic first_many;
      logic second_many;

      assign first_any = |neighbors[2:0];
      assign second_any = |neighbors[5:3];
      assign first_many = (neighbors[0] && neighbors[1]) || (neighbors[0] && neighbors[2]) ||
          (neighbors[1] && neighbors[2]);
      assign second_many = (neighbors[3] && neighbors[4]) || (neighbors[3] && neighbors[5]) ||
          (neighbors[4] && neighbors[5]);
      assign lone[V] = here[V] && !b_erased_q[V] && (first_any != second_any) && !first_many &&
          !second_many;
    end
  end

  // Marks of layer A. A lone defect has one defect neighbor, so a lone
  // neighbor is always its partner.
  for (genvar y = 0; y < Rows; y++) begin : g_pair_row
    for (genvar x = 0; x < Cols; x++) begin : g_pair_col
      localparam int V = y * Cols + x;
      logic  rho;
      logic  up_left;
      logic  up_right;
      logic  down_left;
      logic  down_right;
      pair_e mark;

      assign rho = (y % 2 == 1) ^ basis_q;

      always_comb begin
        up_left    = slot_bit(a_lone_q, y, x, SlotUpLeft, 0);
        up_right   = slot_bit(a_lone_q, y, x, SlotUpRight, 0);
        down_left  = slot_bit(a_lone_q, y, x, SlotDownLeft, 0);
        down_right = slot_bit(a_lone_q, y, x, SlotDownRight, 0);
        if (rho) begin
          up_left    = slot_bit(a_lone_q, y, x, SlotUpLeft, 1);
          up_right   = slot_bit(a_lone_q, y, x, SlotUpRight, 1);
          down_left  = slot_bit(a_lone_q, y, x, SlotDownLeft, 1);
          down_right = slot_bit(a_lone_q, y, x, SlotDownRight, 1);
        end
      end

      always_comb begin
        mark = PairNone;
        if (a_lone_q[V]) begin
          if (up_left) mark = PairUpLeft;
          else if (up_right) mark = PairUpRight;
          else if (lone_below[V]) mark = PairBelow;
        end
      end

      assign pair[2*V+:2]  = mark;
      assign pair_first[V] = a_lone_q[V] && (down_left || down_right || lone_above[V]);
    end
  end

  // Handshakes. B is judged once the layer above it is known, and moves to A
  // when A is empty or leaving. A leaves once B is judged, or at once when it
  // is the last layer.
  assign judge = b_valid_q && (layer_valid_i || b_last_q);
  assign out_valid_o = a_valid_q && (a_last_q || judge);
  assign out_fire = out_valid_o && out_ready_i;
  assign shift = judge && (!a_valid_q || out_fire);
  assign layer_ready_o = !b_valid_q || shift;
  assign in_fire = layer_valid_i && layer_ready_o;

  assign out_o = '{
          t: a_t_q,
          last: a_last_q,
          events: a_events_q,
          erased: a_erased_q,
          pair: pair,
          pair_first: pair_first
      };

  // Buffer shift
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      z_valid_q <= 1'b0;
      a_valid_q <= 1'b0;
      b_valid_q <= 1'b0;
    end else if (start_i || load_abort_i) begin
      z_valid_q <= 1'b0;
      a_valid_q <= 1'b0;
      b_valid_q <= 1'b0;
    end else begin
      if (shift) z_valid_q <= a_valid_q;
      else if (out_fire) z_valid_q <= 1'b0;
      if (shift || out_fire) a_valid_q <= shift;
      if (shift || in_fire) b_valid_q <= in_fire;
    end
  end

  always_ff @(posedge clk_i) begin
    if (shift) begin
      z_lone_q   <= a_lone_q;
      a_t_q      <= b_t_q;
      a_last_q   <= b_last_q;
      a_events_q <= b_events_q;
      a_erased_q <= b_erased_q;
      a_lone_q   <= lone;
    end
    if (in_fire) begin
      b_t_q      <= layer_i.t;
      b_last_q   <= layer_i.last;
      b_events_q <= layer_i.events & corner;
      b_erased_q <= layer_i.erased;
    end
  end

  // Pairs are counted by the extractor as it loads their later vertex
  assign event_o = '0;

  assign idle_o  = !a_valid_q && !b_valid_q;

  logic unused_desc;
  assign unused_desc = ^{Cfg, start_desc_i};

`ifndef SYNTHESIS
  a_start_empty :
  assert property (@(posedge clk_i) disable iff (!rst_ni) start_i |-> !a_valid_q && !b_valid_q);
  a_in_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      layer_valid_i && !layer_ready_o && !load_abort_i |=> layer_valid_i && $stable(
      layer_i
  ));
  a_out_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      out_valid_o && !out_ready_i && !load_abort_i |=> out_valid_o && $stable(
      out_o
  ));
  a_abort_not_start :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(start_i && load_abort_i));
  a_last_alone :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(b_valid_q && b_last_q && in_fire));
  a_nothing_after_last :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(a_valid_q && a_last_q && b_valid_q));
`endif

endmodule
