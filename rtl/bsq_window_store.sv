// Window store.
// Event words of every round are kept in one single-port RAM, as a ring of
// RingSlots slots per basis with three words a slot. A load reads the layers
// of one window in order, only the words the distance needs, and sends each
// layer with its erased-stabilizer bitmap from the erasure list. Ingress
// writes always win the RAM port, and a load read waits for a free cycle.
module bsq_window_store
  import bsq_pkg::*;
#(
    parameter cfg_t Cfg = CfgDefault,
    parameter type word_t = ev_word_t,
    parameter type ers_entry_t = bsq_pkg::ers_entry_t,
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
    input  logic                        ers_valid_i,
    output logic                        ers_full_o,
    input  ers_entry_t                  ers_i,
    input  logic        [   RoundW-1:0] keep_round_i,
    input  logic                        start_i,
    input  desc_t                       start_desc_i,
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
    output logic                        idle_o
);

  localparam int unsigned RamDepth = 256;
  localparam int unsigned RamAddrW = $clog2(RamDepth);
  localparam int unsigned SlotWords = 3;
  localparam int unsigned BasisWords = RingSlots * SlotWords;
  localparam int unsigned LastWordBits = FrameBits - 2 * 64;

  // RAM port: ingress writes first
  logic                load_read;
  logic                ram_en;
  logic                ram_we;
  logic [RamAddrW-1:0] ram_addr;
  logic [RamAddrW-1:0] write_addr;
  logic [RamAddrW-1:0] read_addr;
  logic [        63:0] ram_rd_data;

  assign word_ready_o = 1'b1;
  assign write_addr = (word_i.basis ? RamAddrW'(BasisWords) : '0) +
      RamAddrW'(word_i.slot) * RamAddrW'(SlotWords) + RamAddrW'(word_i.index);
  assign ram_en = word_valid_i || load_read;
  assign ram_we = word_valid_i;
  assign ram_addr = word_valid_i ? write_addr : read_addr;

  bsq_ram_1p #(
      .Depth(RamDepth),
      .Width(64)
  ) u_ram (
      .clk_i    (clk_i),
      .en_i     (ram_en),
      .we_i     (ram_we),
      .addr_i   (ram_addr),
      .wr_data_i(word_i.data),
      .rd_data_o(ram_rd_data)
  );

  // Load state
  logic                   active_q;
  logic                   basis_q;
  logic   [   RoundW-1:0] first_round_q;
  logic   [  WinLenW-1:0] num_layers_q;
  logic                   use_carry_q;
  logic   [    DistW-1:0] distance_q;
  logic   [   LayerW-1:0] t_q;
  logic   [    SlotW-1:0] slot_q;
  logic   [ RamAddrW-1:0] slot_addr_q;
  logic   [          1:0] issued_q;
  logic   [          1:0] landed_q;
  logic                   rd_pending_q;
  logic   [          1:0] rd_word_q;
  logic                   layer_begin_q;
  logic                   load_done_q;
  logic   [FrameBits-1:0] events_q;
  logic   [          1:0] words;
  logic                   last_layer;
  logic                   layer_filled;
  logic                   scan_busy;
  logic   [FrameBits-1:0] erased;
  logic                   out_valid_q;
  layer_t                 out_q;
  logic                   out_free;
  logic                   handoff;

  // Words a layer needs: frame rows 8k to 8k+7 are in word k
  always_comb begin
    if (distance_q <= DistW'(7)) words = 2'd1;
    else if (distance_q <= DistW'(15)) words = 2'd2;
    else words = 2'd3;
  end

  assign last_layer   = WinLenW'(t_q) == num_layers_q - 1'b1;
  assign load_read    = active_q && issued_q != words && !word_valid_i;
  assign read_addr    = slot_addr_q + RamAddrW'(issued_q);
  assign layer_filled = active_q && landed_q == words && !layer_begin_q && !scan_busy;
  assign out_free     = !out_valid_q || layer_ready_i;
  assign handoff      = layer_filled && out_free;

  // Carry of each basis, applied to layer 0 of its next window
  logic [          1:0][FrameBits-1:0] carry_q;
  logic                                carry_apply;
  logic [FrameBits-1:0]                layer_events;

  assign carry_apply  = t_q == '0 && use_carry_q;
  assign layer_events = carry_apply ? events_q ^ carry_q[basis_q] : events_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      carry_q <= '0;
    end else begin
      if (handoff && t_q == '0) carry_q[basis_q] <= '0;
      if (carry_valid_i) carry_q[carry_basis_i] <= carry_i;
    end
  end

  // Layer reads
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q      <= 1'b0;
      basis_q       <= 1'b0;
      first_round_q <= '0;
      num_layers_q  <= '0;
      use_carry_q   <= 1'b0;
      distance_q    <= '0;
      t_q           <= '0;
      slot_q        <= '0;
      slot_addr_q   <= '0;
      issued_q      <= '0;
      landed_q      <= '0;
      rd_pending_q  <= 1'b0;
      rd_word_q     <= '0;
      layer_begin_q <= 1'b0;
      load_done_q   <= 1'b0;
      events_q      <= '0;
    end else begin
      layer_begin_q <= 1'b0;
      rd_pending_q  <= load_read;
      rd_word_q     <= issued_q;
      load_done_q   <= load_read && last_layer && issued_q == words - 1'b1;
      if (load_read) issued_q <= issued_q + 1'b1;

      if (rd_pending_q) begin
        landed_q <= landed_q + 1'b1;
        unique case (rd_word_q)
          2'd0: events_q[63:0] <= ram_rd_data;
          2'd1: events_q[127:64] <= ram_rd_data;
          default: events_q[FrameBits-1:128] <= ram_rd_data[LastWordBits-1:0];
        endcase
      end

      if (start_i) begin
        active_q <= 1'b1;
        basis_q <= start_desc_i.basis;
        first_round_q <= start_desc_i.first_round;
        num_layers_q <= start_desc_i.num_layers;
        use_carry_q <= !start_desc_i.open_bottom && start_desc_i.index != '0;
        distance_q <= start_desc_i.cfg.distance;
        t_q <= '0;
        slot_q <= start_desc_i.first_slot;
        slot_addr_q   <= (start_desc_i.basis ? RamAddrW'(BasisWords) : '0) +
            RamAddrW'(start_desc_i.first_slot) * RamAddrW'(SlotWords);
        issued_q <= '0;
        landed_q <= '0;
        layer_begin_q <= 1'b1;
        events_q <= '0;
      end else if (handoff) begin
        if (last_layer) begin
          active_q <= 1'b0;
        end else begin
          t_q           <= t_q + 1'b1;
          issued_q      <= '0;
          landed_q      <= '0;
          layer_begin_q <= 1'b1;
          events_q      <= '0;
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

  // Layer output register
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q <= 1'b0;
      out_q       <= '0;
    end else if (handoff) begin
      out_valid_q  <= 1'b1;
      out_q.t      <= t_q;
      out_q.last   <= last_layer;
      out_q.events <= layer_events;
      out_q.erased <= erased;
    end else if (layer_ready_i) begin
      out_valid_q <= 1'b0;
    end
  end

  assign layer_valid_o = out_valid_q;
  assign layer_o       = out_q;
  assign idle_o        = !active_q && !out_valid_q;

  // Erasure list
  if (Cfg.erasure) begin : g_erasure
    logic        [RoundW-1:0] scan_round;
    ers_answer_t              list_answer;

    assign scan_round = first_round_q + RoundW'(t_q);

    bsq_erasure_list #(
        .Cfg     (Cfg),
        .entry_t (ers_entry_t),
        .query_t (ers_query_t),
        .answer_t(ers_answer_t)
    ) u_erasure_list (
        .clk_i          (clk_i),
        .rst_ni         (rst_ni),
        .ins_valid_i    (ers_valid_i),
        .ins_i          (ers_i),
        .full_o         (ers_full_o),
        .keep_round_i   (keep_round_i),
        .query_valid_i  (ers_q_valid_i),
        .query_i        (ers_q_i),
        .answer_o       (list_answer),
        .scan_start_i   (layer_begin_q),
        .scan_round_i   (scan_round),
        .scan_basis_i   (basis_q),
        .scan_distance_i(distance_q),
        .scan_busy_o    (scan_busy),
        .erased_o       (erased)
    );

    // Answers leave two cycles after the query
    always_ff @(posedge clk_i) ers_a_o <= list_answer;
  end else begin : g_no_erasure
    logic unused_ers;

    assign unused_ers = ^{ers_valid_i, ers_i, keep_round_i, ers_q_valid_i, ers_q_i, first_round_q};
    assign ers_full_o = 1'b0;
    assign ers_a_o    = '0;
    assign scan_busy  = 1'b0;
    assign erased     = '0;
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
  a_read_in_ring :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(load_read && read_addr >= RamAddrW'(2 * BasisWords)));
  a_write_in_ring :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(word_valid_i && (int'(word_i.slot) >= RingSlots || word_i.index == 2'd3)));
  a_layer_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      layer_valid_o && !layer_ready_i |=> layer_valid_o && $stable(
      layer_o
  ));
`endif

endmodule
