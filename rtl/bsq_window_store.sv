// Window store.
// Event words of every round sit in one single-port RAM, a ring of RingSlots
// slots per basis with three words a slot, and erasure bitmaps sit in the
// erasure ring. A load streams the layers of one window in order, each as soon
// as the controller reports its round stored, so an early load simply waits
// between layers. Ingress writes always win the event RAM port.
module bsq_window_store
  import bsq_pkg::*;
#(
    parameter cfg_t Cfg = CfgDefault,
    parameter type word_t = ev_word_t,
    parameter type ers_word_t = bsq_pkg::ers_word_t,
    parameter type begin_t = round_begin_t,
    parameter type desc_t = win_desc_t,
    parameter type layer_t = bsq_pkg::layer_t,
    parameter type ers_query_t = bsq_pkg::ers_query_t,
    parameter type ers_answer_t = bsq_pkg::ers_answer_t
) (
    input  logic                        clk_i,
    input  logic                        rst_ni,
    input  logic                        word_valid_i,
    output logic                        word_ready_o,
    input  word_t                       word_i,
    input  logic                        begin_valid_i,
    input  begin_t                      begin_i,
    input  logic                        ers_word_valid_i,
    input  ers_word_t                   ers_word_i,
    input  logic                        stored_valid_i,
    input  logic        [   RoundW-1:0] stored_round_i,
    input  logic                        start_i,
    input  desc_t                       start_desc_i,
    input  logic                        load_abort_i,
    output logic                        load_done_o,
    output logic                        layer_valid_o,
    input  logic                        layer_ready_i,
    output layer_t                      layer_o,
    input  logic                        carry_valid_i,
    input  logic                        carry_basis_i,
    input  logic        [FrameBits-1:0] carry_i,
    input  logic                        ers_q_valid_i,
    input  ers_query_t                  ers_q_i,
    output ers_answer_t                 ers_a_o,
    output logic                        erased_o,
    output logic                        idle_o
);

  localparam int unsigned RamDepth = 256;
  localparam int unsigned RamAddrW = $clog2(RamDepth);
  localparam int unsigned SlotWords = 3;
  localparam int unsigned BasisWords = RingSlots * SlotWords;
  localparam int unsigned LastWordBits = FrameBits - 2 * 64;
  localparam int unsigned CarryBase = 2 * BasisWords;

  // RAM port: ingress writes first, then carry writes, then load reads
  logic                load_read;
  logic                carry_write;
  logic                ram_en;
  logic                ram_we;
  logic [RamAddrW-1:0] ram_addr;
  logic [RamAddrW-1:0] write_addr;
  logic [RamAddrW-1:0] read_addr;
  logic [RamAddrW-1:0] carry_addr;
  logic [        63:0] carry_word;
  logic [        63:0] ram_wr_data;
  logic [        63:0] ram_rd_data;

  assign word_ready_o = 1'b1;
  assign write_addr = (word_i.basis ? RamAddrW'(BasisWords) : '0) +
      RamAddrW'(word_i.slot) * RamAddrW'(SlotWords) + RamAddrW'(word_i.index);
  assign ram_en = word_valid_i || carry_write || load_read;
  assign ram_we = word_valid_i || carry_write;
  assign ram_addr = word_valid_i ? write_addr : carry_write ? carry_addr : read_addr;
  assign ram_wr_data = word_valid_i ? word_i.data : carry_word;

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

  // Load state
  logic                 active_q;
  logic                 filling_q;
  logic                 basis_q;
  logic [   RoundW-1:0] first_round_q;
  logic [   RoundW-1:0] layer_round_q;
  logic [ ErsSlotW-1:0] first_ers_slot_q;
  logic [ ErsSlotW-1:0] ers_slot_q;
  logic [  WinLenW-1:0] num_layers_q;
  logic                 use_carry_q;
  logic [    DistW-1:0] distance_q;
  logic [   LayerW-1:0] t_q;
  logic [    SlotW-1:0] slot_q;
  logic [ RamAddrW-1:0] slot_addr_q;
  logic [          1:0] issued_q;
  logic                 carry_phase_q;
  logic                 rd_pending_q;
  logic [          1:0] rd_word_q;
  logic                 layer_begin_q;
  logic                 load_done_q;
  logic [FrameBits-1:0] events_q;
  logic                 out_valid_q;
  logic                 out_last_q;
  logic                 readout_top_q;
  logic                 scan_blank;
  logic [   LayerW-1:0] out_t_q;
  logic [          1:0] words;
  logic                 last_layer;
  logic [   RoundW-1:0] stored_gap;
  logic                 round_stored;
  logic                 ring_clean;
  logic                 fill_start;
  logic                 layer_filled;
  logic                 scan_busy;
  logic [FrameBits-1:0] erased;
  logic                 apply_carry;
  logic [          1:0] carry_set_q;
  logic                 carry_busy_q;
  logic                 carry_basis_q;
  logic [          1:0] carry_index_q;

  // Words a layer needs: frame rows 8k to 8k+7 are in word k
  always_comb begin
    if (distance_q <= DistW'(7)) words = 2'd1;
    else if (distance_q <= DistW'(15)) words = 2'd2;
    else words = 2'd3;
  end

  // A layer is filled in place once its round is stored and the previous
  // layer has been taken. The layer register is the only copy, so the
  // erasure bitmap stays in the ring's scan register until the next fill.
  assign stored_gap = stored_round_i - layer_round_q;
  assign round_stored = stored_valid_i && !stored_gap[RoundW-1];
  assign last_layer = WinLenW'(t_q) == num_layers_q - 1'b1;
  assign fill_start = active_q && !filling_q && !out_valid_q && round_stored && ring_clean &&
      !carry_busy_q;
  assign load_read = filling_q && !layer_begin_q && (carry_phase_q || issued_q != words) &&
      !word_valid_i;
  assign read_addr = (carry_phase_q ? RamAddrW'(CarryBase) + (basis_q ? RamAddrW'(SlotWords) : '0) :
      slot_addr_q) + RamAddrW'(issued_q);
  assign layer_filled = filling_q && !layer_begin_q && !carry_phase_q && issued_q == words &&
      !rd_pending_q && !scan_busy;

  // Carry of each basis, applied to layer 0 of its next window. A carry
  // arrives when a window retires, so the store is idle, and it is staged in
  // the layer register and written to three spare RAM words of its basis.
  // Layer 0 then reads those words ahead of its own. A flag per basis says
  // the words are set, and it is cleared when the load completes, because an
  // aborted early load applies the carry again.
  assign carry_write = carry_busy_q && !word_valid_i;
  assign carry_addr = RamAddrW'(CarryBase) + (carry_basis_q ? RamAddrW'(SlotWords) : '0) +
      RamAddrW'(carry_index_q);
  assign apply_carry = t_q == '0 && use_carry_q && carry_set_q[basis_q];

  always_comb begin
    unique case (carry_index_q)
      2'd0: carry_word = events_q[63:0];
      2'd1: carry_word = events_q[127:64];
      default: carry_word = 64'(events_q[FrameBits-1:128]);
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      carry_set_q   <= '0;
      carry_busy_q  <= 1'b0;
      carry_basis_q <= 1'b0;
      carry_index_q <= '0;
    end else begin
      if (load_done_q) carry_set_q[basis_q] <= 1'b0;
      if (carry_valid_i) begin
        carry_set_q[carry_basis_i] <= 1'b1;
        carry_busy_q               <= 1'b1;
        carry_basis_q              <= carry_basis_i;
        carry_index_q              <= '0;
      end else if (carry_write) begin
        carry_index_q <= carry_index_q + 1'b1;
        if (carry_index_q == 2'd2) carry_busy_q <= 1'b0;
      end
    end
  end

  // Layer register, filled from the carry words and the ring words
  always_ff @(posedge clk_i) begin
    if (carry_valid_i) begin
      events_q <= carry_i;
    end else if (!load_abort_i) begin
      if (rd_pending_q) begin
        unique case (rd_word_q)
          2'd0: events_q[63:0] <= ram_rd_data ^ events_q[63:0];
          2'd1: events_q[127:64] <= ram_rd_data ^ events_q[127:64];
          default:
          events_q[FrameBits-1:128] <= ram_rd_data[LastWordBits-1:0] ^ events_q[FrameBits-1:128];
        endcase
      end
      if (fill_start && !start_i) events_q <= '0;
    end
  end

  // Layer reads
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q         <= 1'b0;
      filling_q        <= 1'b0;
      basis_q          <= 1'b0;
      first_round_q    <= '0;
      layer_round_q    <= '0;
      first_ers_slot_q <= '0;
      ers_slot_q       <= '0;
      num_layers_q     <= '0;
      use_carry_q      <= 1'b0;
      distance_q       <= '0;
      t_q              <= '0;
      slot_q           <= '0;
      slot_addr_q      <= '0;
      issued_q         <= '0;
      carry_phase_q    <= 1'b0;
      rd_pending_q     <= 1'b0;
      rd_word_q        <= '0;
      layer_begin_q    <= 1'b0;
      load_done_q      <= 1'b0;
      out_valid_q      <= 1'b0;
      out_last_q       <= 1'b0;
      readout_top_q    <= 1'b0;
      out_t_q          <= '0;
    end else if (load_abort_i) begin
      active_q      <= 1'b0;
      filling_q     <= 1'b0;
      rd_pending_q  <= 1'b0;
      carry_phase_q <= 1'b0;
      layer_begin_q <= 1'b0;
      load_done_q   <= 1'b0;
      out_valid_q   <= 1'b0;
    end else begin
      layer_begin_q <= fill_start;
      rd_pending_q  <= load_read;
      rd_word_q     <= issued_q;
      load_done_q   <= layer_filled && last_layer;
      if (load_read) begin
        if (carry_phase_q && issued_q == 2'd2) begin
          carry_phase_q <= 1'b0;
          issued_q      <= '0;
        end else begin
          issued_q <= issued_q + 1'b1;
        end
      end
      if (out_valid_q && layer_ready_i) out_valid_q <= 1'b0;


      if (start_i) begin
        active_q <= 1'b1;
        filling_q <= 1'b0;
        basis_q <= start_desc_i.basis;
        first_round_q <= start_desc_i.first_round;
        layer_round_q <= start_desc_i.first_round;
        first_ers_slot_q <= start_desc_i.first_ers_slot;
        ers_slot_q <= start_desc_i.first_ers_slot;
        num_layers_q <= start_desc_i.num_layers;
        use_carry_q <= !start_desc_i.open_bottom && start_desc_i.index != '0;
        readout_top_q <= !start_desc_i.open_top;
        distance_q <= start_desc_i.cfg.distance;
        t_q <= '0;
        slot_q <= start_desc_i.first_slot;
        slot_addr_q      <= (start_desc_i.basis ? RamAddrW'(BasisWords) : '0) +
            RamAddrW'(start_desc_i.first_slot) * RamAddrW'(SlotWords);
      end else if (fill_start) begin
        filling_q     <= 1'b1;
        issued_q      <= '0;
        carry_phase_q <= apply_carry;
      end else if (layer_filled) begin
        filling_q   <= 1'b0;
        out_valid_q <= 1'b1;
        out_last_q  <= last_layer;
        out_t_q     <= t_q;
        if (last_layer) begin
          active_q <= 1'b0;
        end else begin
          t_q           <= t_q + 1'b1;
          layer_round_q <= layer_round_q + 1'b1;
          ers_slot_q    <= (int'(ers_slot_q) == ErsDepth - 1) ? '0 : ers_slot_q + 1'b1;
          if (int'(slot_q) == RingSlots - 1) begin
            slot_q      <= '0;
            slot_addr_q <= basis_q ? RamAddrW'(BasisWords) : '0;
          end else begin
            slot_q      <= slot_q + 1'b1;
            slot_addr_q <= slot_addr_q + RamAddrW'(SlotWords);
          end
        end
      end
    end
  end

  assign load_done_o = load_done_q;

  always_comb begin
    layer_o        = '0;
    layer_o.t      = out_t_q;
    layer_o.last   = out_last_q;
    layer_o.events = events_q;
    layer_o.erased = erased;
  end

  assign layer_valid_o = out_valid_q;
  assign idle_o        = !active_q && !out_valid_q;

  // Any erased qubit in the window loaded since the last start. Without one,
  // the engine never reads the erasure ring after the load.
  logic erased_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) erased_q <= 1'b0;
    else if (start_i) erased_q <= 1'b0;
    else if (layer_valid_o && layer_ready_i && |erased) erased_q <= 1'b1;
  end

  assign erased_o   = erased_q;

  // The closed top layer of a session comes from the readout, which carries
  // no erasure, so its scan is run blank whatever its slot holds.
  assign scan_blank = last_layer && readout_top_q;

  // Erasure ring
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
        .win_first_round_i(first_round_q),
        .win_first_slot_i (first_ers_slot_q),
        .query_valid_i    (ers_q_valid_i),
        .query_i          (ers_q_i),
        .answer_o         (ers_a_o),
        .scan_start_i     (layer_begin_q),
        .scan_abort_i     (load_abort_i),
        .scan_blank_i     (scan_blank),
        .scan_slot_i      (ers_slot_q),
        .scan_basis_i     (basis_q),
        .scan_distance_i  (distance_q),
        .scan_busy_o      (scan_busy),
        .erased_o         (erased),
        .clean_o          (ring_clean)
    );
  end else begin : g_no_erasure
    logic unused_ers;
    logic unused_win;

    assign unused_ers = ^{begin_valid_i, begin_i, ers_word_valid_i, ers_word_i};
    assign unused_win = ^{ers_q_valid_i, ers_q_i, first_round_q, first_ers_slot_q, ers_slot_q, scan_blank};
    assign ers_a_o = '0;
    assign scan_busy = 1'b0;
    assign erased = '0;
    assign ring_clean = 1'b1;
  end

  // Descriptor fields the load does not use
  logic unused;
  assign unused = ^start_desc_i;

`ifndef SYNTHESIS
  a_start_when_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(start_i && !idle_o));
  a_start_not_empty :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(start_i && (start_desc_i.num_layers == '0 ||
      start_desc_i.num_layers > WinLenW'(WindowLayersMax) ||
      start_desc_i.commit_layers > start_desc_i.num_layers)));
  a_abort_while_loading :
  assert property (@(posedge clk_i) disable iff (!rst_ni) load_abort_i |-> active_q || out_valid_q);
  a_read_in_ring :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(load_read && read_addr >= RamAddrW'(CarryBase + 2 * SlotWords)));
  a_carry_when_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      carry_valid_i |-> !active_q && !out_valid_q && !carry_busy_q);
  a_carry_write_alone :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(carry_write && load_read));
  a_write_in_ring :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(word_valid_i && (int'(word_i.slot) >= RingSlots || word_i.index == 2'd3)));
  a_layer_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      layer_valid_o && !layer_ready_i && !load_abort_i |=> layer_valid_o && $stable(
      layer_o
  ));
`endif

endmodule
