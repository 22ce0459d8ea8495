// Window store.
// Event words of every round sit in one single-port RAM, a ring of RingSlots
// slots per basis with three words a slot, and erasure bitmaps sit in the
// erasure ring. A load hands the extractor the words of one window in layer
// order through an output register, one a cycle: the event words of each
// layer, masked and with the seam carry XORed in, and when the layer's round
// has erasure words, a row word per frame row after each event word. An
// early load simply waits for each round to be stored. Ingress writes win the
// RAM port, and seam carry words wait in registers for the cycles the
// ingress leaves free, so the ingress word ready stays high.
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

  // Load state. The window's geometry is read from the descriptor, which
  // the controller holds until the window retires.
  logic                active_q;
  logic                basis;
  logic [   DistW-1:0] distance;
  logic [         1:0] last_word;
  logic [ WinLenW-1:0] last_layer;
  logic                readout_top;
  logic [  LayerW-1:0] t_q;
  logic [RamAddrW-1:0] slot_addr_q;
  logic [ErsSlotW-1:0] ers_slot_q;
  logic                first_q;
  logic                erasure_q;
  logic                carry_layer_q;
  logic [         1:0] k_q;
  logic                carry_next_q;
  logic                rows_q;
  logic                prev_q;
  logic                half_q;
  logic [      YW-1:0] row_q;

  assign basis = start_desc_i.basis;
  assign distance = start_desc_i.cfg.distance;
  assign last_word = (distance <= DistW'(7)) ? 2'd0 : (distance <= DistW'(15)) ? 2'd1 : 2'd2;
  assign last_layer = start_desc_i.num_layers - 1'b1;
  assign readout_top = !start_desc_i.open_top;

  // Flag of the next layer's round, read ahead of its first word
  logic                flag_known_q;
  logic                flag_value_q;
  logic                flag_wait_q;
  logic [ ErsGapW-1:0] flag_round;
  logic [ErsSlotW-1:0] flag_slot;
  logic [  LayerW-1:0] flag_t;
  logic [ErsSlotW-1:0] ers_slot_next;

  // RAM port: ingress writes first, then carry writes, then load reads
  logic                carry_set_q   [2];
  logic                port_free;
  logic                ram_read;
  logic                ram_en;
  logic                ram_we;
  logic [RamAddrW-1:0] ram_addr;
  logic [RamAddrW-1:0] write_addr;
  logic [RamAddrW-1:0] carry_addr;
  logic [RamAddrW-1:0] read_addr;
  logic [        63:0] ram_wr_data;
  logic [        63:0] ram_rd_data;

  // Carry words wait here for a cycle without an ingress word. A burst of
  // three can meet the six event words of a round, so each word of the frame
  // has a register. Word 0 waits in the output register, which is empty
  // because no load runs while a record leaves, and word 2 holds only the
  // frame's last 16 bits.
  localparam int unsigned CarryTailW = FrameBits - 2 * 64;

  logic [          63:0] out_q;
  logic [          63:0] carry_word_q;
  logic [CarryTailW-1:0] carry_tail_q;
  logic [           2:0] carry_wait_q;
  logic [           2:0] carry_basis_q;
  logic                  carry_force;
  logic                  ingress_write;
  logic                  carry_write;
  logic [           1:0] carry_pick;
  logic [          63:0] carry_data;

  // The frame accumulator sends a burst only once a window has been decoded
  // since the last one, long after the last word has been written. A burst
  // that comes sooner (a testbench can send one) writes a waiting word of the
  // same index in the cycle the new word arrives, and only then does the
  // word ready drop.
  assign carry_force = carry_valid_i && carry_wait_q[carry_i.index];
  assign carry_write = |carry_wait_q && (!word_valid_i || carry_force);
  assign carry_pick = carry_force ? carry_i.index : carry_wait_q[0] ? 2'd0 :
      carry_wait_q[1] ? 2'd1 : 2'd2;
  assign carry_data = (carry_pick == 2'd0) ? out_q : (carry_pick == 2'd1) ? carry_word_q :
      64'(carry_tail_q);

  always_ff @(posedge clk_i) begin
    if (carry_valid_i && carry_i.index == 2'd1) carry_word_q <= carry_i.data;
    if (carry_valid_i && carry_i.index == 2'd2) carry_tail_q <= carry_i.data[CarryTailW-1:0];
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      carry_wait_q  <= '0;
      carry_basis_q <= '0;
    end else begin
      for (int k = 0; k < 3; k++) begin
        if (carry_write && carry_pick == 2'(k)) carry_wait_q[k] <= 1'b0;
        if (carry_valid_i && carry_i.index == 2'(k)) begin
          carry_wait_q[k]  <= 1'b1;
          carry_basis_q[k] <= carry_i.basis;
        end
      end
    end
  end

  assign word_ready_o = !carry_force;
  assign port_free = !carry_write && !word_valid_i;
  assign write_addr = (word_i.basis ? RamAddrW'(BasisWords) : '0) +
      RamAddrW'(word_i.slot) * RamAddrW'(SlotWords) + RamAddrW'(word_i.index);
  assign carry_addr = RamAddrW'(CarryBase) + RamAddrW'(carry_pick) +
      (carry_basis_q[carry_pick] ? RamAddrW'(SlotWords) : '0);
  assign read_addr = carry_next_q ?
      RamAddrW'(CarryBase) + (basis ? RamAddrW'(SlotWords) : '0) + RamAddrW'(k_q) :
      slot_addr_q + RamAddrW'(k_q);

  assign ram_en = carry_write || word_valid_i || ram_read;
  assign ram_we = carry_write || word_valid_i;
  assign ingress_write = word_valid_i && !carry_force;
  assign ram_addr = ingress_write ? write_addr : carry_write ? carry_addr : read_addr;
  assign ram_wr_data = ingress_write ? word_i.data : carry_data;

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
  logic [         YW-1:0] row_index;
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
        .win_first_round_i(start_desc_i.first_round),
        .win_first_slot_i (start_desc_i.first_ers_slot),
        .query_valid_i    (ers_q_valid_i),
        .query_i          (ers_q_i),
        .answer_o         (ers_a_o),
        .scan_slot_i      (ers_slot_q),
        .scan_basis_i     (basis),
        .scan_distance_i  (distance),
        .flag_read_i      (flag_read),
        .flag_slot_i      (flag_slot),
        .flag_free_o      (flag_free),
        .flag_o           (flag_bit),
        .edge_read_i      (edge_read),
        .edge_free_o      (edge_free),
        .row_read_i       (row_read),
        .row_half_i       (half_q),
        .row_i            (row_index),
        .row_free_o       (row_free),
        .row_o            (row_bits)
    );
  end else begin : g_no_erasure
    logic unused_ers;

    assign unused_ers = ^{begin_valid_i, begin_i, ers_word_valid_i, ers_word_i, ers_q_valid_i,
                          ers_q_i, flag_slot, flag_read, edge_read, row_read, row_index};
    assign ers_a_o = '0;
    assign flag_free = 1'b1;
    assign flag_bit = 1'b0;
    assign edge_free = 1'b1;
    assign row_free = 1'b1;
    assign row_bits = '0;
  end

  // Output register. It holds the word the extractor sees, so the extractor
  // can judge it before it takes it. A RAM word that finds the register full
  // waits in the RAM output, which holds until our next read. A row word
  // carries data row y in bits 0 to 16 and data row y-1 from bit 32.
  localparam int unsigned PrevBase = 32;

  logic out_valid_q;
  logic out_row_q;
  logic out_erasure_q;
  logic xor_q;
  logic out_free;

  assign out_free = !out_valid_q || out_ready_i;

  // Steps of the word sequence, one a cycle. A carry word and an event word
  // are RAM reads, and a data row is two reads of the erasure ring. Frame row
  // d has no data row of its own and needs no read. The first frame row of
  // every event word after the first reads data row y-1 again, because the
  // event word has passed through the output register since.
  logic land_q;
  logic land_carry_q;
  logic land_erasure_q;
  logic [1:0] land_k_q;
  logic row_land_q;
  logic row_land_hidden_q;
  logic row_land_first_q;
  logic capture;
  logic load_go;
  logic layer_erasure;
  logic flag_ok;
  logic ram_ok;
  logic pseudo_row;
  logic carry_step;
  logic event_step;
  logic half_step;
  logic row_step;
  logic blank_step;
  logic first_step;
  logic row_done;
  logic group_done;
  logic layer_done;
  logic window_done;

  assign capture = land_q && out_free;
  assign load_go = active_q && !carry_wait_q[0];
  assign layer_erasure = first_q ? flag_value_q : erasure_q;
  assign flag_ok = !first_q || flag_known_q;
  assign ram_ok = port_free && (!land_q || capture);
  assign pseudo_row = row_q == YW'(distance);
  assign row_index = prev_q ? row_q - 1'b1 : row_q;

  assign carry_step = load_go && carry_next_q && flag_ok && ram_ok && carry_wait_q == '0;
  assign event_step = load_go && !carry_next_q && !rows_q && flag_ok && ram_ok &&
      (!layer_erasure || k_q != '0 || edge_free);
  assign half_step = load_go && rows_q && !pseudo_row && !half_q && row_free;
  assign row_step = load_go && rows_q && !pseudo_row && half_q && row_free && !land_q && out_free;
  assign blank_step = load_go && rows_q && pseudo_row && !land_q && !row_land_q && out_free;
  assign first_step = carry_step || event_step;

  assign ram_read = carry_step || event_step;
  assign row_read = half_step || row_step;
  assign edge_read = event_step && layer_erasure && k_q == '0;

  assign row_done = (row_step && !prev_q) || blank_step;
  assign group_done = row_done && row_q[2:0] == 3'd7;
  assign layer_done = (event_step && !layer_erasure && k_q == last_word) || (row_done && pseudo_row);
  assign window_done = layer_done && WinLenW'(t_q) == last_layer;

  // The flag of the layer a word is read for. Without erasure support, and
  // for the closed top layer, whose readout carries no erasure, it is 0.
  logic [ErsGapW-1:0] stored_gap;
  logic               flag_stored;
  logic               flag_blank;
  logic               flag_target;
  logic               flag_take;

  // The flag read runs one layer ahead of the words: it is for layer t
  // before layer t's first read and for layer t+1 after it. Layer 0 reads
  // its flag in the start cycle already.
  assign ers_slot_next = (int'(ers_slot_q) == ErsDepth - 1) ? '0 : ers_slot_q + 1'b1;
  assign flag_t = start_i ? '0 : first_q ? t_q : t_q + 1'b1;
  assign flag_slot = start_i ? start_desc_i.first_ers_slot : first_q ? ers_slot_q : ers_slot_next;
  assign flag_round = start_desc_i.first_round[ErsGapW-1:0] + ErsGapW'(flag_t);
  assign stored_gap = stored_round_i[ErsGapW-1:0] - flag_round;
  assign flag_stored = stored_valid_i && !stored_gap[ErsGapW-1];
  assign flag_blank = !Cfg.erasure || (readout_top && WinLenW'(flag_t) == last_layer);
  assign flag_target = (start_i || (active_q && !flag_known_q && !flag_wait_q)) &&
      WinLenW'(flag_t) <= last_layer && flag_stored;
  assign flag_read = flag_target && !flag_blank && flag_free && !row_read && !edge_read;
  assign flag_take = first_step && first_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flag_known_q <= 1'b0;
      flag_value_q <= 1'b0;
      flag_wait_q  <= 1'b0;
    end else if (load_abort_i) begin
      flag_known_q <= 1'b0;
      flag_wait_q  <= 1'b0;
    end else if (start_i) begin
      flag_known_q <= flag_target && flag_blank;
      flag_value_q <= 1'b0;
      flag_wait_q  <= flag_read;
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
      if (load_done_q) carry_set_q[basis] <= 1'b0;
      if (carry_valid_i) carry_set_q[carry_i.basis] <= 1'b1;
    end
  end

  // Word sequence
  logic carry_window;

  assign carry_window = !start_desc_i.open_bottom && start_desc_i.index != '0 &&
      carry_set_q[start_desc_i.basis];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q      <= 1'b0;
      carry_layer_q <= 1'b0;
      t_q           <= '0;
      slot_addr_q   <= '0;
      ers_slot_q    <= '0;
      first_q       <= 1'b0;
      erasure_q     <= 1'b0;
      k_q           <= '0;
      carry_next_q  <= 1'b0;
      rows_q        <= 1'b0;
      prev_q        <= 1'b0;
      half_q        <= 1'b0;
      row_q         <= '0;
      load_done_q   <= 1'b0;
    end else if (load_abort_i) begin
      active_q    <= 1'b0;
      load_done_q <= 1'b0;
    end else if (start_i) begin
      active_q <= 1'b1;
      carry_layer_q <= carry_window;
      carry_next_q <= carry_window;
      t_q <= '0;
      slot_addr_q   <= (start_desc_i.basis ? RamAddrW'(BasisWords) : '0) +
          RamAddrW'(start_desc_i.first_slot) * RamAddrW'(SlotWords);
      ers_slot_q <= start_desc_i.first_ers_slot;
      first_q <= 1'b1;
      k_q <= '0;
      rows_q <= 1'b0;
      prev_q <= 1'b0;
      half_q <= 1'b0;
      row_q <= '0;
      load_done_q <= 1'b0;
    end else begin
      load_done_q <= window_done;
      if (first_step) begin
        first_q <= 1'b0;
        if (first_q) erasure_q <= flag_value_q;
      end
      if (carry_step) carry_next_q <= 1'b0;
      if (half_step) half_q <= 1'b1;
      if (row_step) begin
        half_q <= 1'b0;
        prev_q <= 1'b0;
      end
      if (event_step && layer_erasure) begin
        rows_q <= 1'b1;
        row_q  <= {k_q, 3'd0};
        prev_q <= k_q != '0;
      end else if (row_done && !group_done && !pseudo_row) begin
        row_q <= row_q + 1'b1;
      end

      if (layer_done) begin
        t_q <= t_q + 1'b1;
        first_q <= 1'b1;
        k_q <= '0;
        rows_q <= 1'b0;
        carry_next_q <= 1'b0;
        ers_slot_q <= ers_slot_next;
        if (slot_addr_q == (basis ? RamAddrW'(BasisWords + LastSlotAddr) : RamAddrW'(LastSlotAddr))) begin
          slot_addr_q <= basis ? RamAddrW'(BasisWords) : '0;
        end else begin
          slot_addr_q <= slot_addr_q + RamAddrW'(SlotWords);
        end
        if (WinLenW'(t_q) == last_layer) active_q <= 1'b0;
      end else if ((event_step && !layer_erasure) || group_done) begin
        rows_q <= 1'b0;
        k_q <= k_q + 1'b1;
        carry_next_q <= carry_layer_q && t_q == '0;
      end
    end
  end

  assign load_done_o = load_done_q;

  // Landing and capture. Event word k keeps rows 8k to 8k+7 up to row d
  // and the columns below (d-1)/2.
  logic [63:0] land_mask;

  always_comb begin
    for (int r = 0; r < 8; r++) begin
      for (int x = 0; x < RowStride; x++) begin
        land_mask[8*r+x] = {1'b0, land_k_q, 3'(r)} <= 6'(distance) && DistW'(2 * x + 3) <= distance;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      land_q      <= 1'b0;
      row_land_q  <= 1'b0;
      out_valid_q <= 1'b0;
      xor_q       <= 1'b0;
    end else if (load_abort_i) begin
      land_q      <= 1'b0;
      row_land_q  <= 1'b0;
      out_valid_q <= 1'b0;
      xor_q       <= 1'b0;
    end else begin
      if (ram_read) land_q <= 1'b1;
      else if (capture) land_q <= 1'b0;
      row_land_q <= row_step;
      if (capture) begin
        out_valid_q <= !land_carry_q;
        xor_q       <= land_carry_q;
      end else if (row_land_q && !row_land_hidden_q || blank_step) begin
        out_valid_q <= 1'b1;
      end else if (out_ready_i) begin
        out_valid_q <= 1'b0;
      end
    end
  end

  // Carry word 0 waits in the output register
  logic carry_to_out;

  assign carry_to_out = carry_valid_i && carry_i.index == 2'd0;

  always_ff @(posedge clk_i) begin
    if (ram_read) begin
      land_carry_q   <= carry_step;
      land_erasure_q <= layer_erasure;
      land_k_q       <= k_q;
    end
    if (row_step) begin
      row_land_hidden_q <= prev_q;
      row_land_first_q  <= row_q == '0;
    end
    if (!carry_to_out) begin
      if (capture) begin
        out_row_q     <= 1'b0;
        out_erasure_q <= land_erasure_q;
      end else if ((row_land_q || blank_step) && (!row_land_hidden_q || blank_step)) begin
        out_row_q     <= 1'b1;
        out_erasure_q <= 1'b1;
      end
    end
  end

  // The output word has a reset although no one uses it before the first
  // capture. The extractor decodes its row bits while the valid is low, and
  // in the netlist an unknown word gets past that valid.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_q <= '0;
    end else if (carry_to_out) begin
      out_q <= carry_i.data;
    end else if (capture) begin
      out_q <= (ram_rd_data ^ (xor_q ? out_q : '0)) & land_mask;
    end else if (row_land_q || blank_step) begin
      if (!row_land_hidden_q || blank_step) begin
        out_q[PrevBase+:DataRowsMax] <= (row_land_q && row_land_first_q) ? '0 :
            out_q[DataRowsMax-1:0];
      end
      out_q[DataRowsMax-1:0] <= blank_step ? '0 : row_bits;
    end
  end

  always_comb begin
    out_o         = '0;
    out_o.row     = out_row_q;
    out_o.erasure = out_erasure_q;
    out_o.data    = out_q;
  end

  assign out_valid_o = out_valid_q;
  assign idle_o = !active_q && !land_q && !row_land_q && !out_valid_q;

  // Any erased qubit in the window loaded since the last start. Without one,
  // the engine never reads the erasure ring after the load.
  logic erased_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) erased_q <= 1'b0;
    else if (start_i) erased_q <= 1'b0;
    else if (row_land_q && |row_bits) erased_q <= 1'b1;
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
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      load_abort_i |-> active_q || land_q || out_valid_q);
  a_read_in_ring :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(ram_read && read_addr >= RamAddrW'(CarryBase + 2 * SlotWords)));
  a_carry_index :
  assert property (@(posedge clk_i) disable iff (!rst_ni) carry_valid_i |-> carry_i.index != 2'd3);
  a_carry_when_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      carry_valid_i && carry_i.index == 2'd0 |-> !land_q && !row_land_q && !out_valid_q);
  a_carry_tail :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      carry_valid_i && carry_i.index == 2'd2 |-> carry_i.data[63:CarryTailW] == '0);
`endif

endmodule
