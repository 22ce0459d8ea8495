// Window store.
// Event words of every round sit in one single-port RAM, a ring of RingSlots
// slots per basis with three words a slot, and erasure bitmaps sit in the
// erasure ring. A load hands the extractor the words of one window in layer
// order, one a cycle: the event words of each layer and, when the layer's
// round has erasure words, its data rows in the basis frame after each event
// word. An early load simply waits for each round to be stored. The seam
// carry sits in spare words of the RAM and goes out ahead of each event word
// of the first layer. Carry writes win the RAM port, then ingress writes.
module bsq_window_store
  import bsq_pkg::*;
#(
    parameter cfg_t Cfg = CfgDefault,
    parameter type word_t = ev_word_t,
    parameter type ers_word_t = bsq_pkg::ers_word_t,
    parameter type begin_t = round_begin_t,
    parameter type desc_t = win_desc_t,
    parameter type out_t = store_word_t,
    parameter type carry_t = carry_word_t,
    parameter type ers_query_t = bsq_pkg::ers_query_t,
    parameter type ers_answer_t = bsq_pkg::ers_answer_t
) (
    input  logic                     clk_i,
    input  logic                     rst_ni,
    input  logic                     word_valid_i,
    output logic                     word_ready_o,
    input  word_t                    word_i,
    input  logic                     begin_valid_i,
    input  begin_t                   begin_i,
    input  logic                     ers_word_valid_i,
    input  ers_word_t                ers_word_i,
    input  logic                     stored_valid_i,
    input  logic        [RoundW-1:0] stored_round_i,
    input  logic                     start_i,
    input  desc_t                    start_desc_i,
    input  logic                     load_abort_i,
    output logic                     load_done_o,
    output logic                     out_valid_o,
    input  logic                     out_ready_i,
    output out_t                     out_o,
    input  logic                     carry_valid_i,
    input  carry_t                   carry_i,
    input  logic                     ers_q_valid_i,
    input  ers_query_t               ers_q_i,
    output ers_answer_t              ers_a_o,
    output logic                     erased_o,
    output logic                     idle_o
);

  localparam int unsigned RamDepth = 256;
  localparam int unsigned RamAddrW = $clog2(RamDepth);
  localparam int unsigned SlotWords = 3;
  localparam int unsigned BasisWords = RingSlots * SlotWords;
  localparam int unsigned CarryBase = 2 * BasisWords;
  localparam int unsigned LastSlotAddr = (RingSlots - 1) * SlotWords;

  // Rounds of a window lie within 64 of the newest, so the ring slot of a
  // round and the stored check take only its low bits
  localparam int unsigned ErsGapW = 7;

  // Load state
  logic                active_q;
  logic                basis_q;
  logic [   DistW-1:0] distance_q;
  logic [         1:0] words;
  logic [ WinLenW-1:0] num_layers_q;
  logic                readout_top_q;
  logic                carry_layer_q;
  logic [ ErsGapW-1:0] first_round_q;
  logic [ErsSlotW-1:0] first_ers_slot_q;
  logic [  LayerW-1:0] t_q;
  logic [RamAddrW-1:0] slot_addr_q;
  logic [ErsSlotW-1:0] ers_slot_q;
  logic                first_q;
  logic                erasure_q;
  logic [         1:0] k_q;
  logic                carry_next_q;
  logic                rows_q;
  logic                half_q;
  logic [      YW-1:0] row_q;

  // Flag of the next layer's round, read ahead of its first word
  logic                flag_known_q;
  logic                flag_value_q;
  logic                flag_wait_q;
  logic [ ErsGapW-1:0] layer_round_q;
  logic [ ErsGapW-1:0] flag_round;
  logic [ErsSlotW-1:0] flag_slot;
  logic [  LayerW-1:0] flag_t;
  logic [ErsSlotW-1:0] ers_slot_next;

  // RAM port: carry writes first, then ingress writes, then load reads
  logic                carry_set_q      [2];
  logic                port_free;
  logic                event_read;
  logic                ram_en;
  logic                ram_we;
  logic [RamAddrW-1:0] ram_addr;
  logic [RamAddrW-1:0] write_addr;
  logic [RamAddrW-1:0] carry_addr;
  logic [RamAddrW-1:0] read_addr;
  logic [        63:0] ram_wr_data;
  logic [        63:0] ram_rd_data;

  assign word_ready_o = !carry_valid_i;
  assign port_free = !carry_valid_i && !word_valid_i;
  assign write_addr = (word_i.basis ? RamAddrW'(BasisWords) : '0) +
      RamAddrW'(word_i.slot) * RamAddrW'(SlotWords) + RamAddrW'(word_i.index);
  assign carry_addr = RamAddrW'(CarryBase) + (carry_i.basis ? RamAddrW'(SlotWords) : '0) +
      RamAddrW'(carry_i.index);
  assign read_addr = carry_next_q ?
      RamAddrW'(CarryBase) + (basis_q ? RamAddrW'(SlotWords) : '0) + RamAddrW'(k_q) :
      slot_addr_q + RamAddrW'(k_q);

  assign ram_en = carry_valid_i || word_valid_i || event_read;
  assign ram_we = carry_valid_i || word_valid_i;
  assign ram_addr = carry_valid_i ? carry_addr : word_valid_i ? write_addr : read_addr;
  assign ram_wr_data = carry_valid_i ? carry_i.data : word_i.data;

  bsq_ram_1p #(
      .Depth(RamDepth),
      .Width(64)
  ) u_ram (
      .clk_i    (clk_i),
      .en_i     (ram_en),
      .we_i     (ram_we),
      .addr_i   (ram_addr),
      .wr_data_i(ram_wr_data),
      .rd_data_o(ram_rd_data)
  );

  // Erasure ring
  logic                   flag_read;
  logic                   flag_free;
  logic                   flag_bit;
  logic                   edge_read;
  logic                   edge_free;
  logic                   row_read;
  logic                   row_free;
  logic [DataRowsMax-1:0] row_bits;

  if (Cfg.erasure) begin : g_erasure
    bsq_erasure_ring #(
        .word_t  (ers_word_t),
        .begin_t (begin_t),
        .query_t (ers_query_t),
        .answer_t(ers_answer_t)
    ) u_erasure_ring (
        .clk_i            (clk_i),
        .rst_ni           (rst_ni),
        .begin_valid_i    (begin_valid_i),
        .begin_i          (begin_i),
        .word_valid_i     (ers_word_valid_i),
        .word_i           (ers_word_i),
        .win_first_round_i(RoundW'(first_round_q)),
        .win_first_slot_i (first_ers_slot_q),
        .query_valid_i    (ers_q_valid_i),
        .query_i          (ers_q_i),
        .answer_o         (ers_a_o),
        .scan_slot_i      (ers_slot_q),
        .scan_basis_i     (basis_q),
        .scan_distance_i  (distance_q),
        .flag_read_i      (flag_read),
        .flag_slot_i      (flag_slot),
        .flag_free_o      (flag_free),
        .flag_o           (flag_bit),
        .edge_read_i      (edge_read),
        .edge_free_o      (edge_free),
        .row_read_i       (row_read),
        .row_half_i       (half_q),
        .row_i            (row_q),
        .row_free_o       (row_free),
        .row_o            (row_bits)
    );
  end else begin : g_no_erasure
    logic unused_ers;

    assign unused_ers = ^{begin_valid_i, begin_i, ers_word_valid_i, ers_word_i, ers_q_valid_i,
                          ers_q_i, first_round_q, first_ers_slot_q, flag_slot, flag_read,
                          edge_read, row_read, half_q};
    assign ers_a_o = '0;
    assign flag_free = 1'b1;
    assign flag_bit = 1'b0;
    assign edge_free = 1'b1;
    assign row_free = 1'b1;
    assign row_bits = '0;
  end

  // Next read of the word sequence. A layer's first read takes its flag. An
  // erasure layer reads the edge word with event word 0, and data rows 8k to
  // 8k+7 below d follow event word k.
  logic land_q;
  logic layer_erasure;
  logic last_layer;
  logic last_row;
  logic group_done;
  logic layer_done;
  logic step_ready;
  logic issue;
  logic window_done;

  // Event words a layer: frame rows 8k to 8k+7 are in word k
  assign words = (distance_q <= DistW'(7)) ? 2'd1 : (distance_q <= DistW'(15)) ? 2'd2 : 2'd3;
  assign layer_erasure = first_q ? flag_value_q : erasure_q;
  assign last_layer = WinLenW'(t_q) == num_layers_q - 1'b1;
  assign last_row = row_q == YW'(distance_q - 1'b1);
  assign group_done = row_q[2:0] == 3'd7 || last_row;

  // The first read of a data row stays in the erasure ring, so it needs no
  // room at the extractor
  logic first_half;
  logic sent;

  assign first_half = rows_q && !half_q;

  always_comb begin
    step_ready = active_q && (first_half || !land_q || out_ready_i) && (!first_q || flag_known_q);
    if (rows_q) step_ready = step_ready && row_free;
    else
      step_ready = step_ready && port_free &&
        (carry_next_q || !layer_erasure || k_q != '0 || edge_free);
  end

  assign issue = step_ready;
  assign sent = issue && !first_half;
  assign event_read = issue && !rows_q;
  assign row_read = issue && rows_q;
  assign edge_read = issue && !rows_q && !carry_next_q && layer_erasure && k_q == '0;
  assign layer_done = sent && (rows_q ? last_row : (!carry_next_q && !layer_erasure &&
      k_q == words - 1'b1));
  assign window_done = layer_done && last_layer;

  // The flag of the layer a word is read for. Without erasure support, and
  // for the closed top layer, whose readout carries no erasure, it is 0.
  logic [ErsGapW-1:0] stored_gap;
  logic               flag_stored;
  logic               flag_blank;
  logic               flag_target;
  logic               flag_take;

  // The flag read runs one layer ahead of the words: it is for layer t
  // before layer t's first read and for layer t+1 after it
  assign ers_slot_next = (int'(ers_slot_q) == ErsDepth - 1) ? '0 : ers_slot_q + 1'b1;
  assign flag_t = first_q ? t_q : t_q + 1'b1;
  assign flag_slot = first_q ? ers_slot_q : ers_slot_next;
  assign flag_round = first_q ? layer_round_q : layer_round_q + 1'b1;
  assign stored_gap = stored_round_i[ErsGapW-1:0] - flag_round;
  assign flag_stored = stored_valid_i && !stored_gap[ErsGapW-1];
  assign flag_blank = !Cfg.erasure || (readout_top_q && WinLenW'(flag_t) == num_layers_q - 1'b1);
  assign flag_target = active_q && !flag_known_q && !flag_wait_q &&
      WinLenW'(flag_t) < num_layers_q && flag_stored;
  assign flag_read = flag_target && !flag_blank && flag_free && !row_read && !edge_read;
  assign flag_take = sent && first_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flag_known_q <= 1'b0;
      flag_value_q <= 1'b0;
      flag_wait_q  <= 1'b0;
    end else if (load_abort_i) begin
      flag_known_q <= 1'b0;
      flag_wait_q  <= 1'b0;
    end else if (start_i) begin
      flag_known_q <= 1'b0;
      flag_wait_q  <= 1'b0;
    end else begin
      flag_wait_q <= flag_read;
      if (flag_wait_q) begin
        flag_known_q <= 1'b1;
        flag_value_q <= flag_bit;
      end else if (flag_target && flag_blank) begin
        flag_known_q <= 1'b1;
        flag_value_q <= 1'b0;
      end
      if (flag_take) flag_known_q <= 1'b0;
    end
  end

  // Seam carry of each basis, applied to layer 0 of its next window. A flag
  // per basis says the words are set, and it is cleared when a load of that
  // basis completes, because an aborted early load applies the carry again.
  logic load_done_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      carry_set_q[0] <= 1'b0;
      carry_set_q[1] <= 1'b0;
    end else begin
      if (load_done_q) carry_set_q[basis_q] <= 1'b0;
      if (carry_valid_i) carry_set_q[carry_i.basis] <= 1'b1;
    end
  end

  // Word sequence
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q         <= 1'b0;
      basis_q          <= 1'b0;
      distance_q       <= '0;
      num_layers_q     <= '0;
      readout_top_q    <= 1'b0;
      carry_layer_q    <= 1'b0;
      first_round_q    <= '0;
      first_ers_slot_q <= '0;
      layer_round_q    <= '0;
      t_q              <= '0;
      slot_addr_q      <= '0;
      ers_slot_q       <= '0;
      first_q          <= 1'b0;
      erasure_q        <= 1'b0;
      k_q              <= '0;
      carry_next_q     <= 1'b0;
      rows_q           <= 1'b0;
      half_q           <= 1'b0;
      row_q            <= '0;
      load_done_q      <= 1'b0;
    end else if (load_abort_i) begin
      active_q    <= 1'b0;
      load_done_q <= 1'b0;
    end else if (start_i) begin
      active_q <= 1'b1;
      basis_q <= start_desc_i.basis;
      distance_q <= start_desc_i.cfg.distance;
      num_layers_q <= start_desc_i.num_layers;
      readout_top_q <= !start_desc_i.open_top;
      carry_layer_q <= !start_desc_i.open_bottom && start_desc_i.index != '0 &&
          carry_set_q[start_desc_i.basis];
      carry_next_q <= !start_desc_i.open_bottom && start_desc_i.index != '0 &&
          carry_set_q[start_desc_i.basis];
      first_round_q <= start_desc_i.first_round[ErsGapW-1:0];
      first_ers_slot_q <= start_desc_i.first_ers_slot;
      layer_round_q <= start_desc_i.first_round[ErsGapW-1:0];
      t_q <= '0;
      slot_addr_q <= (start_desc_i.basis ? RamAddrW'(BasisWords) : '0) +
          RamAddrW'(start_desc_i.first_slot) * RamAddrW'(SlotWords);
      ers_slot_q <= start_desc_i.first_ers_slot;
      first_q <= 1'b1;
      k_q <= '0;
      rows_q <= 1'b0;
      half_q <= 1'b0;
      row_q <= '0;
      load_done_q <= 1'b0;
    end else begin
      load_done_q <= window_done;
      if (issue && first_half) half_q <= 1'b1;
      if (sent) begin
        first_q <= 1'b0;
        half_q  <= 1'b0;
        if (first_q) erasure_q <= flag_value_q;
        if (layer_done) begin
          t_q <= t_q + 1'b1;
          first_q <= 1'b1;
          k_q <= '0;
          rows_q <= 1'b0;
          carry_next_q <= 1'b0;
          ers_slot_q <= ers_slot_next;
          layer_round_q <= layer_round_q + 1'b1;
          if (slot_addr_q == (basis_q ? RamAddrW'(BasisWords + LastSlotAddr) : RamAddrW'(LastSlotAddr))) begin
            slot_addr_q <= basis_q ? RamAddrW'(BasisWords) : '0;
          end else begin
            slot_addr_q <= slot_addr_q + RamAddrW'(SlotWords);
          end
          if (last_layer) active_q <= 1'b0;
        end else if (carry_next_q) begin
          carry_next_q <= 1'b0;
        end else if (!rows_q && layer_erasure) begin
          rows_q <= 1'b1;
          row_q  <= {k_q, 3'd0};
        end else if (!rows_q || group_done) begin
          rows_q <= 1'b0;
          k_q <= k_q + 1'b1;
          carry_next_q <= carry_layer_q && t_q == '0;
        end else begin
          row_q <= row_q + 1'b1;
        end
      end
    end
  end

  assign load_done_o = load_done_q;

  // Words reach the extractor the cycle after their read and wait there
  // until taken. The event RAM holds its output until our next read, and a
  // data row that is not taken at once is kept, because queries read the
  // erasure ring's banks again.
  logic                   fresh_q;
  logic                   land_carry_q;
  logic                   land_row_q;
  logic                   land_erasure_q;
  logic [DataRowsMax-1:0] row_hold_q;
  logic [DataRowsMax-1:0] land_row_bits;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      land_q  <= 1'b0;
      fresh_q <= 1'b0;
    end else if (load_abort_i) begin
      land_q  <= 1'b0;
      fresh_q <= 1'b0;
    end else begin
      fresh_q <= sent;
      if (sent) land_q <= 1'b1;
      else if (out_ready_i) land_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (sent) begin
      land_carry_q   <= carry_next_q && !rows_q;
      land_row_q     <= rows_q;
      land_erasure_q <= layer_erasure;
    end
    if (fresh_q) row_hold_q <= row_bits;
  end

  assign land_row_bits = fresh_q ? row_bits : row_hold_q;

  always_comb begin
    out_o         = '0;
    out_o.carry   = land_carry_q;
    out_o.row     = land_row_q;
    out_o.erasure = land_erasure_q;
    out_o.data    = land_row_q ? 64'(land_row_bits) : ram_rd_data;
  end

  assign out_valid_o = land_q;
  assign idle_o = !active_q && !land_q;

  // Any erased qubit in the window loaded since the last start. Without one,
  // the engine never reads the erasure ring after the load.
  logic erased_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) erased_q <= 1'b0;
    else if (start_i) erased_q <= 1'b0;
    else if (fresh_q && land_row_q && |row_bits) erased_q <= 1'b1;
  end

  assign erased_o = erased_q;

  // Descriptor fields the load does not use
  logic unused;
  assign unused = ^{start_desc_i, stored_round_i[RoundW-1:ErsGapW]};

`ifndef SYNTHESIS
  a_start_when_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(start_i && !idle_o));
  a_start_not_empty :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(start_i && (start_desc_i.num_layers == '0 ||
      start_desc_i.num_layers > WinLenW'(WindowLayersMax) ||
      start_desc_i.commit_layers > start_desc_i.num_layers)));
  a_abort_while_loading :
  assert property (@(posedge clk_i) disable iff (!rst_ni) load_abort_i |-> active_q || land_q);
  a_read_in_ring :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(event_read && read_addr >= RamAddrW'(CarryBase + 2 * SlotWords)));
  a_carry_index :
  assert property (@(posedge clk_i) disable iff (!rst_ni) carry_valid_i |-> carry_i.index != 2'd3);
  a_carry_not_loading :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      carry_valid_i |-> !(active_q && basis_q == carry_i.basis && t_q == '0));
  a_write_in_ring :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(word_valid_i && (int'(word_i.slot) >= RingSlots || word_i.index == 2'd3)));
  a_flag_before_word :
  assert property (@(posedge clk_i) disable iff (!rst_ni) sent && first_q |-> flag_known_q);
  a_row_in_grid :
  assert property (@(posedge clk_i) disable iff (!rst_ni) row_read |-> row_q < YW'(distance_q));
`endif

endmodule
