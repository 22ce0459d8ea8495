// Defect extractor.
// Every vertex of the layer inside the d corner that is a defect or erased
// becomes one load item, lowest row first and lowest column first within a
// row. We keep only the position of the last item sent, and every cycle the
// priority encoder takes the first item past it straight from the upstream
// layer, which is held until its last item has gone and gives the defect,
// erasure and pair fields. A layer of n items takes n + 1 cycles. The window's last layer ends with a bare end
// marker when no item of its own was the final vertex. An early-load abort
// drops the cursor and the queued items.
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

  // Cursor: the last item sent from the held layer
  logic            started_q;
  logic [  YW-1:0] cursor_y_q;
  logic [  XW-1:0] cursor_x_q;
  logic [Rows-1:0] row_past;
  logic [Rows-1:0] row_at;
  logic [Cols-1:0] col_past;

  always_comb begin
    for (int y = 0; y < Rows; y++) begin
      row_past[y] = row_ok_q[y] && (!started_q || YW'(y) > cursor_y_q);
      row_at[y]   = row_ok_q[y] && started_q && YW'(y) == cursor_y_q;
    end
    for (int x = 0; x < Cols; x++) col_past[x] = col_ok_q[x] && XW'(x) > cursor_x_q;
  end

  // Items still to send
  logic [Rows-1:0][Cols-1:0] left;
  logic [Rows-1:0]           line_any;

  always_comb begin
    for (int y = 0; y < Rows; y++) begin
      for (int x = 0; x < Cols; x++) begin
        left[y][x] = (layer_i.events[y*Cols+x] || layer_i.erased[y*Cols+x]) &&
            ((row_past[y] && col_ok_q[x]) || (row_at[y] && col_past[x]));
      end
      line_any[y] = |left[y];
    end
  end

  // First item: first line, then first column in it
  logic [Rows-1:0] line_first;
  logic [Cols-1:0] first_line;
  logic [Cols-1:0] column_first;
  logic [  YW-1:0] first_y;
  logic [  XW-1:0] first_x;
  logic            any_left;
  logic            more_left;
  logic            two_lines;
  logic            two_columns;

  always_comb begin
    line_first = '0;
    first_y = '0;
    for (int y = Rows - 1; y >= 0; y--) begin
      if (line_any[y]) begin
        line_first = '0;
        line_first[y] = 1'b1;
        first_y = YW'(y);
      end
    end

    first_line = '0;
    for (int y = 0; y < Rows; y++) begin
      if (line_first[y]) first_line |= left[y];
    end

    column_first = '0;
    first_x = '0;
    for (int x = Cols - 1; x >= 0; x--) begin
      if (first_line[x]) begin
        column_first = '0;
        column_first[x] = 1'b1;
        first_x = XW'(x);
      end
    end
  end

  // Two or more items left: in two lines, or twice in the first line
  assign any_left = |line_any;
  assign two_lines = (line_any & (line_any - 1'b1)) != '0;
  assign two_columns = (first_line & (first_line - 1'b1)) != '0;
  assign more_left = two_lines || two_columns;

  // Fields of the first item, taken from its row of the held layer
  logic       [Cols-1:0]      row_events;
  logic       [Cols-1:0]      row_erased;
  logic       [Cols-1:0][1:0] row_pair;
  logic       [Cols-1:0]      row_pair_first;
  logic                       marker;
  load_item_t                 item_next;

  // The final vertex is the last of the corner, so the last layer needs the
  // marker only when it runs out of items before one at that vertex.
  assign marker = !any_left && layer_i.last;

  always_comb begin
    row_events = '0;
    row_erased = '0;
    row_pair = '0;
    row_pair_first = '0;
    for (int y = 0; y < Rows; y++) begin
      if (line_first[y]) begin
        row_events |= layer_i.events[y*Cols+:Cols];
        row_erased |= layer_i.erased[y*Cols+:Cols];
        row_pair |= layer_i.pair[2*y*Cols+:2*Cols];
        row_pair_first |= layer_i.pair_first[y*Cols+:Cols];
      end
    end
  end

  always_comb begin
    item_next.t = layer_i.t;
    item_next.y = marker ? last_y_q : first_y;
    item_next.x = marker ? last_x_q : first_x;
    item_next.defect = !marker && |(row_events & column_first);
    item_next.erased = !marker && |(row_erased & column_first);
    item_next.pair = PairNone;
    item_next.pair_first = !marker && |(row_pair_first & column_first);
    for (int x = 0; x < Cols; x++) begin
      if (!marker && column_first[x]) item_next.pair = pair_e'(row_pair[x]);
    end
    item_next.last = layer_i.last && (marker || (first_y == last_y_q && first_x == last_x_q));
  end

  // Two-entry item queue. Its room is a register, so the engine's ready does
  // not reach the layer handshake.
  logic       [1:0] item_valid_q;
  load_item_t [1:0] item_q;
  logic             emit;
  logic             item_pop;
  logic             left_or_marker;

  logic             done_q;
  logic             layer_done;

  // A layer is released in the cycle after its last item, so that the ready
  // comes from a flop and not from the priority encoder.
  assign left_or_marker = any_left || marker;
  assign emit = layer_valid_i && !done_q && left_or_marker && !item_valid_q[1];
  assign item_pop = item_valid_q[0] && item_ready_i;
  assign layer_done = layer_valid_i && !done_q && (!left_or_marker || (emit && (marker ||
      (!more_left && !(layer_i.last && !item_next.last)))));
  assign layer_ready_o = done_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      item_valid_q <= '0;
      started_q    <= 1'b0;
      done_q       <= 1'b0;
      cursor_y_q   <= '0;
      cursor_x_q   <= '0;
    end else if (start_i || load_abort_i) begin
      item_valid_q <= load_abort_i ? '0 : item_valid_q;
      started_q    <= 1'b0;
      done_q       <= 1'b0;
    end else begin
      unique case ({
        emit, item_pop
      })
        2'b10:   item_valid_q <= {item_valid_q[0], 1'b1};
        2'b01:   item_valid_q <= {1'b0, item_valid_q[1]};
        default: ;
      endcase

      done_q <= layer_done;
      if (layer_ready_o) begin
        started_q <= 1'b0;
      end else if (emit) begin
        started_q  <= 1'b1;
        cursor_y_q <= first_y;
        cursor_x_q <= first_x;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (item_pop) item_q[0] <= item_valid_q[1] ? item_q[1] : item_next;
    else if (emit && !item_valid_q[0]) item_q[0] <= item_next;
    if (emit && (item_pop ? item_valid_q[1] : item_valid_q[0])) item_q[1] <= item_next;
  end

  assign item_valid_o = item_valid_q[0];
  assign item_o = item_q[0];

  // Defect and pair statistics, a pair counted at its later vertex. An aborted
  // early load is loaded again later, so we count the items the engine takes
  // until it takes the last one and then count down, one event a cycle. The
  // unit stays busy until both counts are sent.
  localparam int unsigned StatW = 13;

  logic             load_end;
  logic             sending_q;
  logic [StatW-1:0] defects_q;
  logic [StatW-1:0] pairs_q;
  logic [StatW-1:0] defects_next;
  logic [StatW-1:0] pairs_next;

  assign load_end = item_pop && item_q[0].last;
  assign defects_next = defects_q + StatW'(Cfg.stats && item_pop && item_q[0].defect);
  assign pairs_next = pairs_q + StatW'(Cfg.stats && item_pop && item_q[0].pair != PairNone);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sending_q <= 1'b0;
      defects_q <= '0;
      pairs_q   <= '0;
    end else if (sending_q) begin
      sending_q <= defects_q > StatW'(1) || pairs_q > StatW'(1);
      defects_q <= defects_q - StatW'(defects_q != '0);
      pairs_q   <= pairs_q - StatW'(pairs_q != '0);
    end else if (start_i || load_abort_i) begin
      defects_q <= '0;
      pairs_q   <= '0;
    end else begin
      sending_q <= load_end && (defects_next != '0 || pairs_next != '0);
      defects_q <= defects_next;
      pairs_q   <= pairs_next;
    end
  end

  always_comb begin
    event_o = '0;
    event_o.defect = sending_q && defects_q != '0;
    event_o.pair = sending_q && pairs_q != '0;
  end

  assign idle_o = !item_valid_q[0] && !layer_valid_i && !sending_q;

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
  assert property (@(posedge clk_i) disable iff (!rst_ni) start_i |-> !layer_valid_i && !started_q);
  a_queue_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !item_valid_q[1] || item_valid_q[0]);
  a_started_with_layer :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !started_q || layer_valid_i || $past(
      load_abort_i
  ));
  a_one_first :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(
      line_first
  ) && $onehot0(
      column_first
  ));
  a_abort_not_start :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(start_i && load_abort_i));
  a_no_count_at_start :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(sending_q && (start_i || load_abort_i)));
`endif

endmodule
