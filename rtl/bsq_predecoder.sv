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
  typedef logic [Rows-1:0][Cols:0] skew_t;

  // Row skew. The diagonal neighbors of (x, y) in rows y - 1 and y + 1 sit in
  // columns x - rho and x + 1 - rho, with rho = (y + basis) mod 2. We shift
  // every row r with rho(r) = 0 up by one column, so that those neighbors are
  // always columns x and x + 1 of the skewed row, and no vertex needs its own
  // basis multiplexer.
  logic basis_q;

  function automatic skew_t skew(plane_t plane, logic basis);
    skew_t result;
    for (int r = 0; r < int'(Rows); r++) begin
      for (int c = 0; c <= int'(Cols); c++) begin
        logic unshifted;
        logic shifted;
        unshifted = (c < int'(Cols)) ? plane[r*Cols+c] : 1'b0;
        shifted = (c > 0) ? plane[r*Cols+c-1] : 1'b0;
        result[r][c] = ((r % 2 == 1) ^ basis) ? unshifted : shifted;
      end
    end
    return result;
  endfunction

  // Window geometry
  logic [Rows-1:0] row_ok_q;
  logic [Cols-1:0] col_ok_q;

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

  // Line buffer: Z below A (lone marks only), A going out, B being judged.
  // A register whose layer is not valid holds zeros, so no consumer gates it.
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
  logic                 flush;
  logic                 above_open;
  plane_t               above;
  plane_t               lone;
  logic   [2*Verts-1:0] pair;
  plane_t               pair_first;

  // The input layer is cut to the corner. It counts as the layer above only
  // while B is not the window's last layer, and B takes it in that form,
  // because B is never the last layer when a new layer enters.
  assign above_open = layer_valid_i && !b_last_q;

  for (genvar y = 0; y < Rows; y++) begin : g_above_row
    logic row_open;
    assign row_open = above_open && row_ok_q[y];
    for (genvar x = 0; x < Cols; x++) begin : g_above_col
      assign above[y*Cols+x] = layer_i.events[y*Cols+x] && row_open && col_ok_q[x];
    end
  end

  // Lone defects of layer B. Each group of neighbors (the row above, the row
  // below, the two time neighbors) has none, one or two defects, and a lone
  // defect has exactly one group with exactly one.
  skew_t                      here_skew;
  logic  [Rows-1:0][Cols-1:0] group_none;
  logic  [Rows-1:0][Cols-1:0] group_one;

  assign here_skew = skew(b_events_q, basis_q);

  always_comb begin
    for (int r = 0; r < int'(Rows); r++) begin
      for (int c = 0; c < int'(Cols); c++) begin
        group_none[r][c] = !(here_skew[r][c] || here_skew[r][c+1]);
        group_one[r][c]  = here_skew[r][c] ^ here_skew[r][c+1];
      end
    end
  end

  for (genvar y = 0; y < Rows; y++) begin : g_lone_row
    for (genvar x = 0; x < Cols; x++) begin : g_lone_col
      localparam int V = y * Cols + x;
      logic up_none;
      logic up_one;
      logic down_none;
      logic down_one;
      logic time_none;
      logic time_one;

      if (y > 0) begin : g_up
        assign up_none = group_none[y-1][x];
        assign up_one  = group_one[y-1][x];
      end else begin : g_no_up
        assign up_none = 1'b1;
        assign up_one  = 1'b0;
      end

      if (y < Rows - 1) begin : g_down
        assign down_none = group_none[y+1][x];
        assign down_one  = group_one[y+1][x];
      end else begin : g_no_down
        assign down_none = 1'b1;
        assign down_one  = 1'b0;
      end

      assign time_none = !(a_events_q[V] || above[V]);
      assign time_one = a_events_q[V] ^ above[V];
      assign lone[V] = b_events_q[V] && !b_erased_q[V] &&
          ((up_one && down_none && time_none) || (down_one && up_none && time_none) ||
           (time_one && up_none && down_none));
    end
  end

  // Marks of layer A. A lone defect has one defect neighbor, so at most one
  // of its neighbors is lone, and that one is its partner.
  skew_t lone_skew;

  assign lone_skew = skew(a_lone_q, basis_q);

  for (genvar y = 0; y < Rows; y++) begin : g_pair_row
    for (genvar x = 0; x < Cols; x++) begin : g_pair_col
      localparam int V = y * Cols + x;
      logic up_left;
      logic up_right;
      logic down_any;

      if (y > 0) begin : g_up
        assign up_left  = lone_skew[y-1][x];
        assign up_right = lone_skew[y-1][x+1];
      end else begin : g_no_up
        assign up_left  = 1'b0;
        assign up_right = 1'b0;
      end

      if (y < Rows - 1) begin : g_down
        assign down_any = lone_skew[y+1][x] || lone_skew[y+1][x+1];
      end else begin : g_no_down
        assign down_any = 1'b0;
      end

      // PairUpLeft, PairUpRight and PairBelow are 1, 2 and 3
      assign pair[2*V]     = a_lone_q[V] && (up_left || z_lone_q[V]);
      assign pair[2*V+1]   = a_lone_q[V] && (up_right || z_lone_q[V]);
      assign pair_first[V] = a_lone_q[V] && (down_any || lone[V]);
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
  assign flush = start_i || load_abort_i;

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
      a_valid_q <= 1'b0;
      b_valid_q <= 1'b0;
      b_last_q  <= 1'b0;
    end else if (flush) begin
      a_valid_q <= 1'b0;
      b_valid_q <= 1'b0;
      b_last_q  <= 1'b0;
    end else begin
      if (shift || out_fire) a_valid_q <= shift;
      if (shift || in_fire) begin
        b_valid_q <= in_fire;
        b_last_q  <= in_fire && layer_i.last;
      end
    end
  end

  // Planes are cleared with their valid bit
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      z_lone_q   <= '0;
      a_events_q <= '0;
      a_lone_q   <= '0;
      b_events_q <= '0;
    end else if (flush) begin
      z_lone_q   <= '0;
      a_events_q <= '0;
      a_lone_q   <= '0;
      b_events_q <= '0;
    end else begin
      if (shift) begin
        z_lone_q   <= a_lone_q;
        a_events_q <= b_events_q;
        a_lone_q   <= lone;
      end else if (out_fire) begin
        z_lone_q   <= '0;
        a_events_q <= '0;
        a_lone_q   <= '0;
      end
      if (in_fire) b_events_q <= above;
      else if (shift) b_events_q <= '0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (shift) begin
      a_t_q      <= b_t_q;
      a_last_q   <= b_last_q;
      a_erased_q <= b_erased_q;
    end
    if (in_fire) begin
      b_t_q      <= layer_i.t;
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
  // Z holds a layer only while the layer below A is in the window
  logic z_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) z_valid_q <= 1'b0;
    else if (flush) z_valid_q <= 1'b0;
    else if (shift) z_valid_q <= a_valid_q;
    else if (out_fire) z_valid_q <= 1'b0;
  end

  a_empty_planes :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (b_valid_q || (b_events_q == '0 && !b_last_q)) && (a_valid_q || a_events_q == '0) &&
      (z_valid_q || z_lone_q == '0));
`endif

endmodule
