// Defect extractor.
// Takes the words of a window from the store and sends every vertex that is
// a defect or touches an erased edge as one load item, in (t, y, x) order.
// An event word of a layer without erasure is priority-encoded as it is, one
// item a cycle. In a layer with erasure we take the rows of the event word
// one at a time, each with the data rows above and below it, so each row
// costs a cycle at least. An item waits in the pending register until the
// next one is found or its layer is complete, which tells whether it ends
// the layer. A layer without items ends with a bare marker.
module bsq_defect_extractor #(
    parameter bsq_pkg::cfg_t Cfg = bsq_pkg::CfgDefault,
    parameter type desc_t = bsq_pkg::win_desc_t,
    parameter type word_t = bsq_pkg::store_word_t,
    parameter type load_item_t = bsq_pkg::load_item_t,
    parameter type event_t = bsq_pkg::event_t
) (
    input  logic       clk_i,
    input  logic       rst_ni,
    input  logic       start_i,
    input  desc_t      start_desc_i,
    input  logic       load_abort_i,
    input  logic       word_valid_i,
    output logic       word_ready_o,
    input  word_t      word_i,
    output logic       item_valid_o,
    input  logic       item_ready_i,
    output load_item_t item_o,
    output logic       idle_o,
    output event_t     event_o
);

  import bsq_pkg::*;

  localparam int unsigned Cols = RowStride;
  localparam int unsigned RowW = DataRowsMax;

  typedef enum logic [1:0] {
    UnitNone,
    UnitWord,
    UnitRow
  } unit_e;

  // Window geometry
  logic [  DistW-1:0] distance_q;
  logic               basis_q;
  logic [WinLenW-1:0] num_layers_q;
  logic [        1:0] words;
  logic [   Cols-1:0] col_ok;
  logic [     XW-1:0] last_x;

  always_ff @(posedge clk_i) begin
    if (start_i) begin
      distance_q   <= start_desc_i.cfg.distance;
      basis_q      <= start_desc_i.basis;
      num_layers_q <= start_desc_i.num_layers;
    end
  end

  always_comb begin
    words = (distance_q <= DistW'(7)) ? 2'd1 : (distance_q <= DistW'(15)) ? 2'd2 : 2'd3;
    for (int x = 0; x < int'(Cols); x++) col_ok[x] = DistW'(2 * x + 3) <= distance_q;
    last_x = XW'(distance_q[DistW-1:1] - 4'd1);
  end

  // Scan state
  logic               active_q;
  unit_e              unit_q;
  logic  [      63:0] word_q;
  logic  [       1:0] word_index_q;
  logic               carry_q;
  logic  [       1:0] k_q;
  logic  [    YW-1:0] y_q;
  logic  [  RowW-1:0] prev_q;
  logic  [  RowW-1:0] cur_q;
  logic  [  Cols-1:0] taken_q;
  logic  [LayerW-1:0] t_q;

  // Plain word: first set bit, found as the first row that has one and
  // the first column in that row, and whether another follows
  logic  [  Cols-1:0] word_rows;
  logic  [  Cols-1:0] word_rows_below;
  logic  [  Cols-1:0] word_row_first;
  logic  [  Cols-1:0] word_line;
  logic  [  Cols-1:0] word_line_below;
  logic  [  Cols-1:0] word_col_first;
  logic  [    XW-1:0] word_row;
  logic  [    XW-1:0] word_col;
  logic  [      63:0] word_first;
  logic               word_any;
  logic               word_more;

  always_comb begin
    for (int r = 0; r < int'(Cols); r++) word_rows[r] = |word_q[Cols*r+:Cols];
    word_rows_below = {word_rows[Cols-2:0], 1'b0};
    for (int step = 1; step < int'(Cols); step *= 2) word_rows_below |= word_rows_below << step;
    word_row_first = word_rows & ~word_rows_below;
    word_line = '0;
    word_row = '0;
    for (int r = 0; r < int'(Cols); r++) begin
      if (word_row_first[r]) begin
        word_line |= word_q[Cols*r+:Cols];
        word_row |= XW'(r);
      end
    end
    word_line_below = {word_line[Cols-2:0], 1'b0};
    for (int step = 1; step < int'(Cols); step *= 2) word_line_below |= word_line_below << step;
    word_col_first = word_line & ~word_line_below;
    word_col = '0;
    for (int x = 0; x < int'(Cols); x++) if (word_col_first[x]) word_col |= XW'(x);
    for (int r = 0; r < int'(Cols); r++)
    word_first[Cols*r+:Cols] = word_row_first[r] ? word_col_first : '0;
    word_any  = |word_rows;
    word_more = |(word_rows & word_rows_below) || |(word_line & word_line_below);
  end

  // Erasure row y: the event bits of the row, and for each x the data
  // qubits of slots 0 to 3, which are bits j-1 and j of data rows y-1
  // and y, with j = 2x + 2 - rho
  logic [Cols-1:0]      row_events;
  logic [Cols-1:0][3:0] row_slots;
  logic [Cols-1:0]      row_touch;
  logic [Cols-1:0]      row_left;
  logic [Cols-1:0]      row_below;
  logic [Cols-1:0]      row_first;
  logic [  XW-1:0]      row_x;
  logic                 row_any;
  logic                 row_more;
  logic                 rho;

  assign rho = y_q[0] ^ basis_q;
  assign row_events = word_q[{y_q[2:0], 3'd0}+:Cols];

  always_comb begin
    for (int x = 0; x < int'(Cols); x++) begin
      row_slots[x] = rho ? {cur_q[2*x+1], cur_q[2*x], prev_q[2*x+1], prev_q[2*x]} :
          {cur_q[2*x+2], cur_q[2*x+1], prev_q[2*x+2], prev_q[2*x+1]};
      row_touch[x] = |row_slots[x];
    end
    row_left  = (row_events | row_touch) & col_ok & ~taken_q;
    row_below = {row_left[Cols-2:0], 1'b0};
    for (int step = 1; step < int'(Cols); step *= 2) row_below |= row_below << step;
    row_first = row_left & ~row_below;
    row_x = '0;
    for (int x = 0; x < int'(Cols); x++) if (row_first[x]) row_x |= XW'(x);
    row_any  = |row_left;
    row_more = |(row_left & row_below);
  end

  // Candidate of this cycle
  logic       cand_valid;
  logic       cand_more;
  load_item_t cand;

  always_comb begin
    cand = '0;
    cand.vtx.t = t_q;
    if (unit_q == UnitWord) begin
      cand_valid  = word_any;
      cand_more   = word_more;
      cand.vtx.y  = {word_index_q, word_row};
      cand.vtx.x  = word_col;
      cand.defect = 1'b1;
    end else begin
      cand_valid = unit_q == UnitRow && row_any;
      cand_more = row_more;
      cand.vtx.y = y_q;
      cand.vtx.x = row_x;
      cand.defect = row_events[row_x];
      cand.erased = row_touch[row_x];
      cand.erased_slots = row_slots[row_x];
    end
  end

  // Output: the pending item once the next item or the end of its layer is
  // known, or the layer's bare marker
  logic       pending_valid_q;
  load_item_t pending_q;
  logic       finish_q;
  logic       finish_last_q;
  logic       taken;
  logic       advance;

  always_comb begin
    item_o = pending_q;
    item_o.vtx.t = finish_q ? t_q - 1'b1 : t_q;
    item_o.layer_end = 1'b0;
    item_o.last = 1'b0;
    item_valid_o = finish_q || (pending_valid_q && cand_valid);
    if (finish_q) begin
      if (!pending_valid_q) begin
        item_o.vtx.y = YW'(distance_q);
        item_o.vtx.x = last_x;
        item_o.defect = 1'b0;
        item_o.erased = 1'b0;
        item_o.erased_slots = '0;
      end
      item_o.layer_end = 1'b1;
      item_o.last      = finish_last_q;
    end
  end

  assign taken   = item_valid_o && item_ready_i;
  assign advance = cand_valid && (finish_q ? taken : (!pending_valid_q || taken));

  // A unit ends when it has nothing left after this cycle. The unit that
  // completes a layer waits while the previous layer's end is still held.
  logic unit_last;
  logic unit_end;
  logic layer_complete;
  logic self_row;
  logic land;

  assign unit_last = (unit_q == UnitWord) ? k_q == words : y_q == YW'(distance_q);
  assign unit_end = unit_q != UnitNone && (cand_valid ? advance && !cand_more :
      !(unit_last && finish_q && !taken));
  assign layer_complete = unit_end && unit_last;
  assign self_row = unit_end && unit_q == UnitRow && y_q == YW'(distance_q - 1'b1);

  // An empty event word of the layer in hand is dropped in the cycle after
  // it arrives while the word before it still sends items, so it mostly
  // costs no cycle of its own. The test for empty is registered, because
  // the word comes straight from the event RAM. The layer then ends with the
  // word in hand.
  logic take;
  logic skip;
  logic empty_q;
  logic [1:0] land_index;
  logic [63:0] land_events;
  logic [63:0] land_mask;

  assign take = active_q && WinLenW'(t_q) < num_layers_q && !self_row &&
      (unit_q == UnitNone || unit_end);
  assign skip = empty_q && unit_q == UnitWord && !unit_last && !take;
  assign word_ready_o = take || skip;
  assign land = word_valid_i && take;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) empty_q <= 1'b0;
    else
      empty_q <= word_valid_i && !word_ready_o && !load_abort_i && unit_q == UnitWord &&
        !unit_last && !word_i.carry && !word_i.row && !word_i.erasure && land_events == '0;
  end

  // Event word k keeps rows 8k to 8k+7 up to row d and the columns of d

  assign land_index = layer_complete ? 2'd0 : k_q;

  always_comb begin
    for (int r = 0; r < 8; r++) begin
      land_mask[8*r+:8] = ({1'b0, land_index, 3'(r)} <= 6'(distance_q)) ? col_ok : '0;
    end
    land_events = ((carry_q ? word_q : '0) ^ word_i.data) & land_mask;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q        <= 1'b0;
      unit_q          <= UnitNone;
      carry_q         <= 1'b0;
      k_q             <= '0;
      y_q             <= '1;
      t_q             <= '0;
      pending_valid_q <= 1'b0;
      finish_q        <= 1'b0;
      finish_last_q   <= 1'b0;
    end else if (load_abort_i || start_i) begin
      active_q        <= start_i;
      unit_q          <= UnitNone;
      carry_q         <= 1'b0;
      k_q             <= '0;
      y_q             <= '1;
      t_q             <= '0;
      pending_valid_q <= 1'b0;
      finish_q        <= 1'b0;
    end else begin
      if (advance) pending_valid_q <= 1'b1;
      else if (taken) pending_valid_q <= 1'b0;
      if (taken && finish_q) begin
        finish_q <= 1'b0;
        if (finish_last_q) active_q <= 1'b0;
      end

      if (unit_end) unit_q <= UnitNone;
      if (layer_complete) begin
        finish_q      <= 1'b1;
        finish_last_q <= WinLenW'(t_q) == num_layers_q - 1'b1;
        t_q           <= t_q + 1'b1;
        k_q           <= '0;
        y_q           <= '1;
      end else if (self_row) begin
        unit_q <= UnitRow;
        y_q    <= y_q + 1'b1;
      end

      if (word_valid_i && skip) k_q <= k_q + 1'b1;
      if (land) begin
        if (word_i.carry) begin
          carry_q <= 1'b1;
        end else if (word_i.row) begin
          unit_q <= UnitRow;
          y_q    <= y_q + 1'b1;
        end else begin
          carry_q <= 1'b0;
          k_q     <= land_index + 1'b1;
          unit_q  <= word_i.erasure ? UnitNone : UnitWord;
        end
      end
    end
  end

  // Datapath
  always_ff @(posedge clk_i) begin
    if (advance) pending_q <= cand;

    if (unit_q == UnitWord && advance) word_q <= word_q & ~word_first;
    if (advance) taken_q <= taken_q | row_first;

    if (layer_complete || start_i) begin
      prev_q <= '0;
      cur_q  <= '0;
    end else if (self_row) begin
      prev_q  <= cur_q;
      cur_q   <= '0;
      taken_q <= '0;
    end

    if (land) begin
      if (word_i.carry) begin
        word_q <= word_i.data;
      end else if (word_i.row) begin
        prev_q  <= cur_q;
        cur_q   <= word_i.data[RowW-1:0];
        taken_q <= '0;
      end else begin
        word_q       <= land_events;
        word_index_q <= land_index;
      end
    end
  end

  // Defect statistics. An aborted early load is loaded again later, so we
  // count the defects the engine takes until it takes the last item and then
  // count down, one event a cycle. The unit stays busy until the count is
  // sent.
  localparam int unsigned StatW = 13;

  logic             load_end;
  logic             sending_q;
  logic [StatW-1:0] defects_q;
  logic [StatW-1:0] defects_next;

  assign load_end = taken && item_o.last;
  assign defects_next = defects_q + StatW'(Cfg.stats && taken && item_o.defect);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sending_q <= 1'b0;
      defects_q <= '0;
    end else if (sending_q) begin
      sending_q <= defects_q > StatW'(1);
      defects_q <= defects_q - StatW'(defects_q != '0);
    end else if (start_i || load_abort_i) begin
      defects_q <= '0;
    end else begin
      sending_q <= load_end && defects_next != '0;
      defects_q <= defects_next;
    end
  end

  always_comb begin
    event_o = '0;
    event_o.defect = sending_q && defects_q != '0;
  end

  assign idle_o = !active_q && !sending_q;

  logic unused_desc;
  assign unused_desc = ^{start_desc_i, word_i.data[63:RowW]};

`ifndef SYNTHESIS
  a_item_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      item_valid_o && !item_ready_i && !load_abort_i |=> item_valid_o && $stable(
      item_o
  ));
  a_start_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) start_i |-> !active_q);
  a_abort_not_start :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(start_i && load_abort_i));
  a_no_count_at_start :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(sending_q && (start_i || load_abort_i)));
  a_row_in_erasure_layer :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      land && word_i.row |-> unit_q != UnitWord && y_q + 1'b1 < YW'(distance_q));
  a_word_count :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      land && !word_i.row && !word_i.carry |-> land_index < words);
  a_one_first :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(
      word_first
  ) && $onehot0(
      row_first
  ));

`endif

endmodule
