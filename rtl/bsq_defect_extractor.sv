// Defect extractor.
// Sends every vertex of the window that is a defect or touches an erased edge
// as one load item, in (t, y, x) order. An event word of a layer without
// erasure is scanned one set bit a cycle straight out of the word register,
// while the store's output register shows the next word, so that empty words
// are dropped alongside and the last item of a layer knows it is the last.
// A layer with erasure goes one frame row at a time through the pending
// register, because its last item is only known once row d has been seen.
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
    input  logic       reshape_i,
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
  localparam int unsigned PrevBase = 32;

  // Window geometry, read from the descriptor, which is held until the
  // window retires. The last word index and the basis are kept in flops,
  // because they decide the word ready in the same cycle.
  logic [DistW-1:0] distance;
  logic [      1:0] last_word_q;
  logic             basis_q;
  logic [ Cols-1:0] col_ok;
  logic [   XW-1:0] last_x;

  always_comb begin
    distance = start_desc_i.cfg.distance;
    for (int x = 0; x < int'(Cols); x++) col_ok[x] = DistW'(2 * x + 3) <= distance;
    last_x = XW'(distance[DistW-1:1] - 4'd1);
  end

  always_ff @(posedge clk_i) begin
    if (start_i) begin
      last_word_q <= (start_desc_i.cfg.distance <= DistW'(7)) ? 2'd0 :
          (start_desc_i.cfg.distance <= DistW'(15)) ? 2'd1 : 2'd2;
      basis_q <= start_desc_i.basis;
    end
  end

  // Scan state
  logic              active_q;
  logic [LayerW-1:0] t_q;
  logic              last_layer_q;
  logic [      63:0] word_q;
  logic [       1:0] word_k_q;
  logic [       1:0] ahead_k_q;
  logic              ahead_q;
  logic              erasure_q;
  logic [       2:0] row_q;

  // Pending item of an erasure layer
  logic              pend_valid_q;
  logic              pend_in_row_q;
  logic [    YW-1:0] pend_y_q;
  logic [    XW-1:0] pend_x_q;
  logic              pend_defect_q;
  logic [       3:0] pend_slots_q;

  // Incoming word. The store masks event words to the rows and columns of
  // d as it takes them from the RAM.
  logic [      63:0] in_bits;
  logic              in_event;
  logic              in_any;
  logic              in_full;
  logic              in_last;

  assign in_bits  = word_i.data;
  assign in_event = word_valid_i && !word_i.row;
  assign in_any   = |in_bits;
  assign in_full  = word_i.erasure || in_any;
  assign in_last  = ahead_k_q == last_word_q;

  // First set bit of the word register: the first row that has one, then
  // the first column of that row
  logic [Cols-1:0] rows_set;
  logic [Cols-1:0] rows_before;
  logic [Cols-1:0] row_first;
  logic [Cols-1:0] line;
  logic [Cols-1:0] line_before;
  logic [Cols-1:0] col_first;
  logic [  XW-1:0] word_y;
  logic [  XW-1:0] word_x;
  logic            word_any;
  logic            word_more;
  logic [    63:0] first;

  always_comb begin
    logic seen;
    for (int r = 0; r < int'(Cols); r++) rows_set[r] = |word_q[Cols*r+:Cols];
    seen = 1'b0;
    for (int r = 0; r < int'(Cols); r++) begin
      rows_before[r] = seen;
      seen |= rows_set[r];
    end
    row_first = rows_set & ~rows_before;
    line = '0;
    word_y = '0;
    for (int r = 0; r < int'(Cols); r++) begin
      line |= row_first[r] ? word_q[Cols*r+:Cols] : '0;
      word_y |= row_first[r] ? XW'(r) : '0;
    end
    seen = 1'b0;
    for (int x = 0; x < int'(Cols); x++) begin
      line_before[x] = seen;
      seen |= line[x];
    end
    col_first = line & ~line_before;
    word_x = '0;
    for (int x = 0; x < int'(Cols); x++) word_x |= col_first[x] ? XW'(x) : '0;
    for (int r = 0; r < int'(Cols); r++) first[Cols*r+:Cols] = row_first[r] ? col_first : '0;
    word_any  = |rows_set;
    word_more = |(rows_set & rows_before) || |(line & line_before);
  end

  // Frame row y of an erasure layer. The row word holds data row y in bits 0
  // to 16 and data row y-1 from bit 32. Slots 0 to 3 of x are bits j-1 and j
  // of those rows, with j = 2x + 2 - rho.
  logic [RowW-1:0]      cur;
  logic [RowW-1:0]      prev;
  logic [RowW-1:0]      either;
  logic                 rho;
  logic [Cols-1:0]      events;
  logic [Cols-1:0][3:0] slots;
  logic [Cols-1:0]      touch;
  logic [Cols-1:0]      open;
  logic [Cols-1:0]      cands;
  logic [Cols-1:0]      cands_before;
  logic [  XW-1:0]      cand_x;
  logic                 cand_any;
  logic [  YW-1:0]      frame_y;

  assign frame_y = {word_k_q, row_q};
  assign cur = word_i.data[RowW-1:0];
  assign prev = word_i.data[PrevBase+:RowW];
  assign either = cur | prev;
  assign rho = row_q[0] ^ basis_q;
  assign events = word_q[{row_q, 3'd0}+:Cols];

  always_comb begin
    logic seen;
    for (int x = 0; x < int'(Cols); x++) begin
      slots[x] = rho ? {cur[2*x+1], cur[2*x], prev[2*x+1], prev[2*x]} :
          {cur[2*x+2], cur[2*x+1], prev[2*x+2], prev[2*x+1]};
      touch[x] = rho ? either[2*x] | either[2*x+1] : either[2*x+1] | either[2*x+2];
      open[x] = !pend_in_row_q || XW'(x) > pend_x_q;
    end
    cands = (events & open) | (touch & col_ok & open);
    seen  = 1'b0;
    for (int x = 0; x < int'(Cols); x++) begin
      cands_before[x] = seen;
      seen |= cands[x];
    end
    cand_x = '0;
    for (int x = 0; x < int'(Cols); x++) cand_x |= (cands[x] && !cands_before[x]) ? XW'(x) : '0;
    cand_any = |cands;
  end

  // Items. Without erasure the item is the first bit of the word register,
  // and it goes out once we know whether the layer has more: another bit,
  // a next word of the layer that is not empty, or the end of the layer. A
  // layer without any item ends with a bare marker.
  logic word_end;
  logic word_goes;
  logic word_marker;
  logic row_last;
  logic row_goes;
  logic row_marker;
  logic layer_end;
  logic taken;
  logic ends;

  assign word_end = !word_more && (word_k_q == last_word_q || ahead_q ||
      (in_event && !ahead_q && !in_full && in_last));
  assign word_goes = word_any && (word_more || word_end || (in_event && !ahead_q && in_full));
  assign word_marker = !word_any && in_event && !ahead_q && !in_full && in_last;

  assign row_last = frame_y == YW'(distance);
  assign row_goes = word_valid_i && word_i.row && pend_valid_q && (cand_any || row_last);
  assign row_marker = word_valid_i && word_i.row && !pend_valid_q && !cand_any && row_last;

  always_comb begin
    item_o = '0;
    item_o.vtx.t = t_q;
    if (erasure_q) begin
      item_valid_o = row_goes || row_marker;
      layer_end = !cand_any;
      item_o.vtx.y = pend_valid_q ? pend_y_q : YW'(distance);
      item_o.vtx.x = pend_valid_q ? pend_x_q : last_x;
      item_o.defect = pend_valid_q && pend_defect_q;
      item_o.erased = pend_valid_q && pend_slots_q != '0;
      item_o.erased_slots = pend_valid_q ? pend_slots_q : '0;
    end else begin
      item_valid_o = active_q && (word_goes || word_marker);
      layer_end = !word_any || word_end;
      item_o.vtx.y = word_any ? {word_k_q, word_y} : YW'(distance);
      item_o.vtx.x = word_any ? word_x : last_x;
      item_o.defect = word_any;
    end
    item_o.layer_end = layer_end;
    item_o.last = layer_end && last_layer_q;
  end

  assign taken = item_valid_o && item_ready_i;
  assign ends  = taken && layer_end;

  // Words taken. Without erasure a word that is not empty goes into the
  // word register once it has no bit left after this cycle, and an empty one
  // is dropped, except the last word of a layer that still needs its marker.
  // A layer with erasure is begun only from an empty word register.
  //
  // The incoming word, the candidates of a row and item_ready_i come late, so
  // each step is first worked out from the registers and they gate it last.
  // This keeps word_ready_o a few gates from those ports.
  logic load_ready;
  logic drop_ready;
  logic last_row_ready;
  logic load;
  logic drop;
  logic row_step;
  logic enter;

  // A full word next always lets the item of a busy register go
  assign load_ready = word_any ? active_q && !word_more && item_ready_i : !ahead_q;
  // The last empty word of a layer waits for its marker to be taken
  assign drop_ready = !in_last || (!ahead_q && (word_any || (active_q && item_ready_i)));
  // The last row waits for its item to be taken
  assign last_row_ready = !row_last || item_ready_i;

  always_comb begin
    load = 1'b0;
    drop = 1'b0;
    row_step = 1'b0;
    enter = 1'b0;
    if (!erasure_q) begin
      if (in_event && word_i.erasure) enter = !ahead_q && !word_any;
      else if (in_event && in_any) load = load_ready;
      else if (in_event) drop = drop_ready;
    end else if (word_valid_i && word_i.row) begin
      row_step = last_row_ready && !cand_any;
    end else if (word_valid_i) begin
      load = 1'b1;
    end
  end

  assign word_ready_o = load || drop || row_step || enter;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q      <= 1'b0;
      t_q           <= '0;
      last_layer_q  <= 1'b0;
      word_k_q      <= '0;
      ahead_k_q     <= '0;
      ahead_q       <= 1'b0;
      erasure_q     <= 1'b0;
      row_q         <= '0;
      pend_valid_q  <= 1'b0;
      pend_in_row_q <= 1'b0;
    end else if (load_abort_i || start_i) begin
      active_q      <= start_i;
      t_q           <= '0;
      last_layer_q  <= start_desc_i.num_layers == WinLenW'(1);
      word_k_q      <= '0;
      ahead_k_q     <= '0;
      ahead_q       <= 1'b0;
      erasure_q     <= 1'b0;
      row_q         <= '0;
      pend_valid_q  <= 1'b0;
      pend_in_row_q <= 1'b0;
    end else begin
      // A reshape shortens the window before its new last layer is sent
      if (ends) begin
        t_q <= t_q + 1'b1;
        last_layer_q <= WinLenW'(t_q) + WinLenW'(2) == start_desc_i.num_layers;
        if (item_o.last) active_q <= 1'b0;
      end else if (reshape_i) begin
        last_layer_q <= WinLenW'(t_q) + 1'b1 == start_desc_i.num_layers;
      end

      if (!erasure_q) begin
        if ((load || drop || enter) && in_last) ahead_k_q <= '0;
        else if (load || drop || enter) ahead_k_q <= ahead_k_q + 1'b1;
        if (load) word_k_q <= ahead_k_q;
        if (enter) begin
          erasure_q <= 1'b1;
          word_k_q  <= '0;
          row_q     <= '0;
        end
        ahead_q <= ahead_q ^ ((load || drop) && in_last) ^ ends;
      end else begin
        if (load) begin
          word_k_q <= word_k_q + 1'b1;
          row_q    <= '0;
        end
        if (row_step) begin
          row_q         <= row_q + 1'b1;
          pend_in_row_q <= 1'b0;
        end
        if (cand_any && word_valid_i && word_i.row && (!pend_valid_q || taken)) begin
          pend_valid_q  <= 1'b1;
          pend_in_row_q <= 1'b1;
        end else if (ends) begin
          pend_valid_q <= 1'b0;
        end
        if (ends) begin
          erasure_q <= 1'b0;
          ahead_k_q <= '0;
          ahead_q   <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (start_i || load_abort_i || (erasure_q && ends)) word_q <= '0;
    else if (load || enter) word_q <= in_bits;
    else if (!erasure_q && taken) word_q <= word_q & ~first;

    if (erasure_q && cand_any && word_valid_i && word_i.row && (!pend_valid_q || taken)) begin
      pend_y_q      <= frame_y;
      pend_x_q      <= cand_x;
      pend_defect_q <= events[cand_x];
      pend_slots_q  <= slots[cand_x];
    end
  end

  // Defect statistics. An aborted early load is loaded again later, so we
  // count the defects the engine takes until it takes the last item and then
  // count down, one event a cycle. The unit stays busy until the count is
  // sent.
  localparam int unsigned StatW = 13;

  logic             sending;
  logic [StatW-1:0] defects_q;

  assign sending = !active_q && defects_q != '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) defects_q <= '0;
    else if (start_i || load_abort_i) defects_q <= '0;
    else if (sending) defects_q <= defects_q - 1'b1;
    else if (Cfg.stats && taken && item_o.defect) defects_q <= defects_q + 1'b1;
  end

  always_comb begin
    event_o = '0;
    event_o.defect = sending;
  end

  assign idle_o = !active_q && !sending;

  logic unused;
  assign unused = ^{start_desc_i, word_i.carry};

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
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(sending && (start_i || load_abort_i)));
  a_no_carry :
  assert property (@(posedge clk_i) disable iff (!rst_ni) word_valid_i |-> !word_i.carry);
  a_rows_in_erasure_layer :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      word_valid_i && word_i.row |-> erasure_q && frame_y <= YW'(distance));
  a_word_inside :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      in_event && !erasure_q |-> active_q && ahead_k_q <= last_word_q);
  a_last_layer :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      active_q && !reshape_i |-> last_layer_q == (WinLenW'(t_q) + 1'b1 == start_desc_i.num_layers));
  a_reshape_ahead :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      reshape_i |-> active_q && WinLenW'(t_q) < start_desc_i.num_layers &&
      !(item_valid_o && WinLenW'(t_q) + 1'b1 == start_desc_i.num_layers));
  a_one_step :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0({load, drop, row_step, enter}));
`endif

endmodule
