// Defect extractor.
// Every vertex of the layer inside the d corner that is a defect or erased
// becomes one load item, lowest row first and lowest column first within a
// row. A consumed mask is kept against the upstream layer, which is held until
// its last item has gone. A layer without items is accepted in one cycle, and
// the window's last layer ends with a bare end marker when its final vertex
// has no item of its own. An early-load abort drops the queued items and the
// consumed mask.
module bsq_defect_extractor #(
    parameter bsq_pkg::cfg_t Cfg = bsq_pkg::CfgDefault,
    parameter type desc_t = bsq_pkg::win_desc_t,
    parameter type pd_layer_t = bsq_pkg::pd_layer_t,
    parameter type load_item_t = bsq_pkg::load_item_t,
    parameter type event_t = bsq_pkg::event_t
) (
    input  logic       clk_i,
    input  logic       rst_ni,
    input  logic       start_i,
    input  desc_t      start_desc_i,
    input  logic       load_abort_i,
    input  logic       layer_valid_i,
    output logic       layer_ready_o,
    input  pd_layer_t  layer_i,
    output logic       item_valid_o,
    input  logic       item_ready_i,
    output load_item_t item_o,
    output logic       idle_o,
    output event_t     event_o
);

  import bsq_pkg::*;

  localparam int unsigned Rows = RowsMax;
  localparam int unsigned Cols = RowStride;
  // The end marker is an extra row holding one bit, after every vertex
  localparam int unsigned Lines = Rows + 1;

  // Window geometry
  logic [Rows-1:0] row_ok_q;
  logic [Cols-1:0] col_ok_q;
  logic [  YW-1:0] last_y_q;
  logic [  XW-1:0] last_x_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      row_ok_q <= '0;
      col_ok_q <= '0;
      last_y_q <= '0;
      last_x_q <= '0;
    end else if (start_i) begin
      for (int y = 0; y < Rows; y++) begin
        row_ok_q[y] <= DistW'(y) <= start_desc_i.cfg.distance;
      end
      for (int x = 0; x < Cols; x++) begin
        col_ok_q[x] <= DistW'(x) < (start_desc_i.cfg.distance >> 1);
      end
      last_y_q <= YW'(start_desc_i.cfg.distance);
      last_x_q <= XW'(start_desc_i.cfg.distance[DistW-1:1] - 4'd1);
    end
  end

  // Items left in the layer
  logic [Lines-1:0][Cols-1:0] left;
  logic [Lines-1:0][Cols-1:0] consumed_q;
  logic [Lines-1:0]           line_any;
  logic                       last_has_item;

  assign last_has_item = layer_i.events[{last_y_q, last_x_q}] ||
      layer_i.erased[{last_y_q, last_x_q}];

  always_comb begin
    left = '0;
    for (int y = 0; y < Rows; y++) begin
      for (int x = 0; x < Cols; x++) begin
        left[y][x] = (layer_i.events[y*Cols+x] || layer_i.erased[y*Cols+x]) && row_ok_q[y] &&
            col_ok_q[x] && !consumed_q[y][x];
      end
    end
    left[Rows][0] = layer_i.last && !last_has_item && !consumed_q[Rows][0];
    for (int y = 0; y < Lines; y++) begin
      line_any[y] = |left[y];
    end
  end

  // First item: first line, then first column in it
  logic [  YW-1:0] first_y;
  logic [  XW-1:0] first_x;
  logic [Cols-1:0] first_line;
  logic            any_left;
  logic            more_left;

  always_comb begin
    first_y = '0;
    for (int y = Lines - 1; y >= 0; y--) begin
      if (line_any[y]) first_y = YW'(y);
    end
    first_line = left[first_y];
    first_x = '0;
    for (int x = Cols - 1; x >= 0; x--) begin
      if (first_line[x]) first_x = XW'(x);
    end
  end

  // At least two items left, as a balanced tree so that the ready does not
  // wait for the priority encoder
  localparam int unsigned TreeLevels = $clog2(Lines * Cols);

  logic [TreeLevels:0][(1<<TreeLevels)-1:0] tree_any;
  logic [TreeLevels:0][(1<<TreeLevels)-1:0] tree_two;

  always_comb begin
    tree_any = '0;
    tree_two = '0;
    tree_any[0][Lines*Cols-1:0] = left;
    for (int level = 1; level <= TreeLevels; level++) begin
      for (int n = 0; n < (1 << (TreeLevels - level)); n++) begin
        tree_any[level][n] = tree_any[level-1][2*n] || tree_any[level-1][2*n+1];
        tree_two[level][n] = tree_two[level-1][2*n] || tree_two[level-1][2*n+1] ||
            (tree_any[level-1][2*n] && tree_any[level-1][2*n+1]);
      end
    end
  end

  assign any_left  = tree_any[TreeLevels][0];
  assign more_left = tree_two[TreeLevels][0];

  // Fields of the first item, taken from its row
  logic       [Cols-1:0]      row_events;
  logic       [Cols-1:0]      row_erased;
  logic       [Cols-1:0][1:0] row_pair;
  logic                       marker;
  load_item_t                 item_next;

  assign marker = first_y == YW'(Rows);

  always_comb begin
    row_events = '0;
    row_erased = '0;
    row_pair   = '0;
    for (int y = 0; y < Rows; y++) begin
      if (first_y == YW'(y)) begin
        row_events = layer_i.events[y*Cols+:Cols];
        row_erased = layer_i.erased[y*Cols+:Cols];
        row_pair   = layer_i.pair[2*y*Cols+:2*Cols];
      end
    end
  end

  always_comb begin
    item_next.t = layer_i.t;
    item_next.y = marker ? last_y_q : first_y;
    item_next.x = marker ? last_x_q : first_x;
    item_next.defect = !marker && row_events[first_x];
    item_next.erased = !marker && row_erased[first_x];
    item_next.pair = marker ? PairNone : pair_e'(row_pair[first_x]);
    item_next.last = layer_i.last && (marker || (first_y == last_y_q && first_x == last_x_q));
  end

  // Two-entry item queue. Its room is a register, so the engine's ready does
  // not reach the layer handshake.
  logic       [1:0] item_valid_q;
  load_item_t [1:0] item_q;
  logic             emit;
  logic             item_pop;

  assign emit = layer_valid_i && any_left && !item_valid_q[1];
  assign item_pop = item_valid_q[0] && item_ready_i;
  assign layer_ready_o = layer_valid_i && (!any_left || (emit && !more_left));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      item_valid_q <= '0;
      consumed_q   <= '0;
    end else if (load_abort_i) begin
      item_valid_q <= '0;
      consumed_q   <= '0;
    end else begin
      unique case ({
        emit, item_pop
      })
        2'b10:   item_valid_q <= {item_valid_q[0], 1'b1};
        2'b01:   item_valid_q <= {1'b0, item_valid_q[1]};
        default: ;
      endcase

      if (start_i || (layer_valid_i && layer_ready_o)) consumed_q <= '0;
      else if (emit) consumed_q[first_y][first_x] <= 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (item_pop) item_q[0] <= item_valid_q[1] ? item_q[1] : item_next;
    else if (emit && !item_valid_q[0]) item_q[0] <= item_next;
    if (emit && (item_pop ? item_valid_q[1] : item_valid_q[0])) item_q[1] <= item_next;
  end

  assign item_valid_o = item_valid_q[0];
  assign item_o = item_q[0];
  assign idle_o = !item_valid_q[0] && !layer_valid_i;

  // Defect and pair statistics, a pair counted at its later vertex
  always_comb begin
    event_o = '0;
    event_o.defect = Cfg.stats && emit && item_next.defect;
    event_o.pair = Cfg.stats && emit && item_next.pair != PairNone;
  end

  logic unused_desc;
  assign unused_desc = ^start_desc_i;

`ifndef SYNTHESIS
  a_item_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      item_valid_o && !item_ready_i && !load_abort_i |=> item_valid_o && $stable(
      item_o
  ));
  a_layer_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      layer_valid_i && !layer_ready_o && !load_abort_i |=> layer_valid_i && $stable(
      layer_i
  ));
  a_start_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) start_i |-> !layer_valid_i);
  a_queue_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !item_valid_q[1] || item_valid_q[0]);
  a_consumed_in_layer :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      consumed_q == '0 || layer_valid_i || $past(
      load_abort_i
  ));
  a_abort_not_start :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(start_i && load_abort_i));
`endif

endmodule
