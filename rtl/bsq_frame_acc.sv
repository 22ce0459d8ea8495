// Frame accumulator and record source. Committed edges of the engine's window
// flip the frame, the logical parity and the seam carry, and are packed three
// to an edge beat as they arrive. The header, frame and status beats are built
// at the output from state that holds still until the retire, so the only
// buffer is three entry slots for the edge beat at the output and one more
// for the edge that arrives while that beat waits. The engine window and the
// lost path share the controller's descriptor and never overlap.
module bsq_frame_acc #(
    parameter bsq_pkg::cfg_t Cfg = bsq_pkg::CfgDefault,
    parameter type desc_t = bsq_pkg::win_desc_t,
    parameter type edge_t = bsq_pkg::edge_t,
    parameter type retire_t = bsq_pkg::retire_t,
    parameter type event_t = bsq_pkg::event_t,
    parameter type carry_word_t = bsq_pkg::carry_word_t
) (
    input  logic                             clk_i,
    input  logic                             rst_ni,
    input  logic        [bsq_pkg::TimeW-1:0] now_i,
    input  logic        [              15:0] latency_bound_i,
    input  logic                             start_i,
    input  desc_t                            desc_i,
    input  logic                             lost_valid_i,
    output logic                             lost_ready_o,
    input  logic                             abandon_i,
    output logic                             abandoned_o,
    input  logic                             edge_valid_i,
    output logic                             edge_ready_o,
    input  edge_t                            edge_i,
    output logic                             m_tvalid_o,
    input  logic                             m_tready_i,
    output logic        [              63:0] m_tdata_o,
    output logic                             m_tlast_o,
    output logic                             carry_valid_o,
    output carry_word_t                      carry_o,
    output logic                             retire_valid_o,
    output retire_t                          retire_o,
    output logic                             idle_o,
    output event_t                           event_o
);

  import bsq_pkg::*;

  localparam int unsigned Dist = DistMax;
  localparam int unsigned Lanes = 3;
  localparam int unsigned LaneW = EdgeEntryW;

  // A window has at most 35 layers of 144 vertices, and it commits at most one
  // edge a vertex, so 5,040 edges, 1,680 edge beats and records of 1,692
  // beats bound the counts.
  localparam int unsigned BeatW = 11;
  localparam int unsigned CountW = 13;
  localparam int unsigned LengthW = 12;

  // Input side of a record
  typedef enum logic [1:0] {
    InIdle,
    InEdges,
    InDrain,
    InClosed
  } in_state_e;

  // Beat at the output. The top bit tells that a beat is offered.
  typedef enum logic [2:0] {
    HeadNone   = 3'b000,
    HeadRetire = 3'b001,
    HeadHeader = 3'b100,
    HeadEdges  = 3'b101,
    HeadFrame  = 3'b110,
    HeadStatus = 3'b111
  } head_e;

  // Edge entry as kept in a slot. A time edge's column is below 8, so its
  // kind shares two bits with the column of a space edge.
  typedef struct packed {
    logic [LayerW-1:0] layer;
    logic [YW-1:0]     row;
    logic              timelike;
    logic [1:0]        shared;
    logic [XW-1:0]     col;
  } entry_t;

  localparam int unsigned EntryW = $bits(entry_t);


  function automatic logic [15:0] saturate(logic [TimeW-1:0] value);
    return |value[TimeW-1:16] ? 16'hffff : value[15:0];
  endfunction

  // Record state
  in_state_e             in_state_q;
  head_e                 head_q;
  logic                  eng_pending_q;
  logic                  abandoned_q;
  logic                  src_lost_q;
  logic      [      2:0] reason_q;
  logic      [BeatW-1:0] beats_q;
  logic      [      1:0] rest_q;
  logic      [ SeqW-1:0] sequence_q;
  logic      [      1:0] obs_acc_q;
  logic                  rec_lost;
  logic                  rec_empty;

  assign rec_lost  = |reason_q;
  assign rec_empty = src_lost_q && !rec_lost;

  // Window correction
  logic   [   Dist-1:0][     Dist-1:0] frame_q;
  logic   [RowsMax-1:0][RowStride-1:0] carry_q;
  logic                                parity_q;

  // Entry slots. The three slots are the edge beat and fill in order, and the
  // spare slot takes the next edge while a full beat waits at the output.
  // While the header is at the output the spare slot holds its type instead.
  logic   [  Lanes-1:0][   EntryW-1:0] slot_q;
  logic   [ EntryW-1:0]                spare_q;
  logic                                slots_full_q;
  logic                                spare_valid;
  entry_t                              entry;
  logic   [ LayerW-1:0]                window_layer;

  assign spare_valid = slots_full_q && rest_q == 2'd1;
  assign window_layer = LayerW'(edge_i.layer - desc_i.first_layer);
  assign entry = '{
          layer: window_layer,
          row: edge_i.row,
          timelike: edge_i.kind != EdgeSpace,
          shared: edge_i.kind | edge_i.col[YW-1:XW],
          col: edge_i.col[XW-1:0]
      };

  // Output handshake
  logic head_shown;
  logic head_pop;
  logic head_load;
  logic pop_edges;

  assign head_shown = head_q[2];
  assign head_pop   = head_shown ? m_tready_i : head_q == HeadRetire;
  assign head_load  = head_q == HeadNone || head_pop;
  assign pop_edges  = head_q == HeadEdges && m_tready_i;

  // Input handshake. The ready comes from flops and the session values only.
  logic list_en;
  logic first_item;
  logic first_lost;
  logic lost_start;
  logic rec_begin;
  logic item_take;
  logic edge_take;
  logic done_take;
  logic late_lost;
  logic store;
  logic rec_lost_d;

  assign list_en = desc_i.cfg.edge_list_en;

  always_comb begin
    unique case (in_state_q)
      InIdle:  edge_ready_o = eng_pending_q && head_q == HeadNone;
      InEdges: edge_ready_o = !list_en || !(slots_full_q && (spare_valid || head_q == HeadHeader));
      InDrain: edge_ready_o = 1'b1;
      default: edge_ready_o = 1'b0;
    endcase
  end

  assign item_take = edge_valid_i && edge_ready_o;
  assign first_item = in_state_q == InIdle && item_take;
  assign first_lost = edge_i.done && edge_i.lost != LostNone;
  assign lost_start = in_state_q == InIdle && head_q == HeadNone && lost_valid_i;
  assign rec_begin = first_item || lost_start;
  assign edge_take = item_take && !edge_i.done &&
      (in_state_q == InEdges || (in_state_q == InIdle && !abandoned_q));
  assign done_take = item_take && edge_i.done;
  assign late_lost = done_take && in_state_q != InIdle && edge_i.lost != LostNone;
  assign store = edge_take && list_en;
  assign rec_lost_d = lost_start ? desc_i.lost != LostNone : first_lost || abandoned_q;

  // Ring guard on the window in the engine. An end item taken in the same
  // cycle wins, because the engine has then read everything it needs. Before
  // the header is queued the record becomes a two-beat lost record. After
  // that the header cannot be taken back, so the remaining items are dropped
  // and the status beat carries the loss.
  logic eng_started;
  logic eng_done;
  logic abandon_live;
  logic abandon_cut;

  assign eng_started  = eng_pending_q && !src_lost_q && in_state_q != InIdle;
  assign eng_done     = eng_started && in_state_q == InClosed;
  assign abandon_live = abandon_i && eng_pending_q && !eng_done && !done_take;
  assign abandon_cut  = abandon_live && (eng_started || first_item);
  assign abandoned_o  = abandoned_q;

  // Next input state
  in_state_e in_state_d;

  always_comb begin
    in_state_d = in_state_q;
    unique case (in_state_q)
      InIdle: begin
        if (lost_start || done_take) in_state_d = InClosed;
        else if (first_item) in_state_d = abandoned_q || abandon_cut ? InDrain : InEdges;
      end
      InEdges: begin
        if (done_take) in_state_d = InClosed;
        else if (abandon_cut) in_state_d = InDrain;
      end
      InDrain: if (done_take) in_state_d = InClosed;
      default: if (head_q == HeadRetire) in_state_d = InIdle;
    endcase
  end

  // Next beat. A full edge beat goes out as soon as the output is free, from
  // the cycle that fills it, and a partial one only once the end item has
  // closed the record. A record cut short still sends a full beat, which may
  // already be on the bus, and drops the rest.
  logic closed;
  logic slots_fill;
  logic last_word_now;
  logic partial_left;
  logic tail_enter;
  logic status_enter;
  logic word_step;
  logic [3:0] last_word;
  head_e tail_first;
  head_e head_d;

  assign closed = in_state_q == InClosed;
  assign slots_fill = store && !slots_full_q && rest_q == 2'd2;
  assign last_word = 4'(desc_i.cfg.distance[DistW-1:1]);
  assign last_word_now = beats_q[3:0] == last_word;
  assign tail_first = rec_lost ? HeadStatus : HeadFrame;
  assign partial_left = !rec_lost && (head_q == HeadEdges ? spare_valid :
      !slots_full_q && rest_q != 2'd0);

  always_comb begin
    head_d = head_q;
    unique case (head_q)
      HeadNone, HeadHeader, HeadEdges: begin
        if (rec_begin) head_d = HeadHeader;
        else if (in_state_q == InIdle) head_d = HeadNone;
        else if ((slots_full_q && head_q != HeadEdges) || slots_fill) head_d = HeadEdges;
        else if (!closed) head_d = HeadNone;
        else if (partial_left) head_d = HeadEdges;
        else head_d = tail_first;
      end
      HeadFrame: head_d = last_word_now ? HeadStatus : HeadFrame;
      HeadStatus: head_d = HeadRetire;
      default: head_d = HeadNone;
    endcase
  end

  assign tail_enter = head_load && (head_q == HeadNone || head_q == HeadHeader ||
      head_q == HeadEdges) && (head_d == HeadFrame || head_d == HeadStatus);
  assign status_enter = head_load && head_d == HeadStatus && head_q != HeadStatus;
  assign word_step = head_pop && head_q == HeadFrame;

  // Latency of the record now
  logic [TimeW-1:0] latency;
  logic             late_now;
  logic             late_after;

  assign latency    = now_i - desc_i.ready_time;
  assign late_now   = latency >= TimeW'(latency_bound_i);
  assign late_after = late_now && latency != TimeW'(latency_bound_i);

  // Session observable
  logic session_basis;
  logic rec_parity;
  logic obs_base;
  logic obs_next;

  assign session_basis = desc_i.basis == desc_i.cfg.basis;
  assign obs_base = desc_i.index != '0 && obs_acc_q[desc_i.basis];
  assign rec_parity = !rec_lost && parity_q;
  assign obs_next = obs_base ^ rec_parity;

  // Record control
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_state_q    <= InIdle;
      head_q        <= HeadNone;
      eng_pending_q <= 1'b0;
      abandoned_q   <= 1'b0;
      src_lost_q    <= 1'b0;
      reason_q      <= '0;
      beats_q       <= '0;
      rest_q        <= '0;
      slots_full_q  <= 1'b0;
      sequence_q    <= '0;
      obs_acc_q     <= '0;
    end else begin
      in_state_q <= in_state_d;
      if (head_load) head_q <= head_d;

      if (start_i) eng_pending_q <= 1'b1;
      else if (head_q == HeadRetire && !src_lost_q) eng_pending_q <= 1'b0;

      if (start_i) abandoned_q <= 1'b0;
      else if (abandon_live) abandoned_q <= 1'b1;

      if (rec_begin) begin
        src_lost_q <= lost_start;
        reason_q <= 3'(lost_start ? desc_i.lost : abandoned_q ? LostRingGuard :
            first_lost ? edge_i.lost : LostNone);
      end
      if (abandon_cut) reason_q <= 3'(LostRingGuard);

      // A loss that the peel finds after edges have left cuts the record
      // short, as an abandon does, so that no frame leaves from a partial peel
      if (late_lost && reason_q == '0) reason_q <= 3'(edge_i.lost);

      // Edge count in beats and the rest, which is also the fill of the
      // slots below a full beat. The frame words reuse the beat count.
      if (rec_begin || tail_enter) begin
        beats_q <= '0;
      end else if (word_step || slots_fill) begin
        beats_q <= beats_q + 1'b1;
      end

      if (head_q == HeadRetire) rest_q <= '0;
      else if (store)
        rest_q <= slots_full_q && !pop_edges ? 2'd1 : rest_q == 2'd2 ? 2'd0 : rest_q + 1'b1;

      if (slots_fill) slots_full_q <= 1'b1;
      else if (pop_edges) slots_full_q <= 1'b0;

      if (head_q == HeadRetire) sequence_q <= sequence_q + 1'b1;
      if (head_q == HeadRetire && session_basis) obs_acc_q[desc_i.basis] <= obs_next;
    end
  end

  // Status fields, taken when the record leaves its edge beats. Length: the
  // header, the status, every edge beat sent and the frame words of a record
  // that is not lost.
  logic [LengthW-1:0] length;
  logic [ CountW-1:0] edge_count;

  assign length = LengthW'(beats_q) + (rec_lost ? LengthW'(2) :
      LengthW'(last_word) + LengthW'(3) + LengthW'(rest_q != 2'd0));
  assign edge_count = rec_lost ? '0 : CountW'({beats_q, 1'b0}) + CountW'(beats_q) + CountW'(rest_q);

  // Slot inputs by one-hot selects, so each bit is a single and-or. Once the
  // edges have left, the second slot keeps the status length and late bit
  // and the third the edge count, and after the last beat the third keeps
  // the retire latency and late flag.
  logic [Lanes-1:0] slot_in;
  logic             slot_from_spare;
  logic             spare_in;
  logic             retire_take;

  assign retire_take = head_q == HeadStatus && m_tready_i;
  assign spare_in = store && slots_full_q && !pop_edges;
  assign slot_from_spare = pop_edges && spare_valid;

  always_comb begin
    for (int lane = 0; lane < Lanes; lane++) begin
      slot_in[lane] = store && rest_q == 2'(lane) && (!slots_full_q || pop_edges);
    end
  end

  logic [ Lanes-1:0][EntryW-1:0] slot_d;
  logic [EntryW-1:0]             spare_d;
  logic [EntryW-1:0]             status_fields;
  logic [EntryW-1:0]             retire_fields;

  assign status_fields = EntryW'({late_now, 4'b0000, length});
  assign retire_fields = EntryW'({late_after, saturate(latency)});

  always_comb begin
    slot_d[0] = {EntryW{slot_in[0]}} & entry | {EntryW{slot_from_spare}} & spare_q |
        {EntryW{!slot_in[0] && !slot_from_spare}} & slot_q[0];
    slot_d[1] = {EntryW{slot_in[1]}} & entry | {EntryW{tail_enter}} & status_fields |
        {EntryW{!slot_in[1] && !tail_enter}} & slot_q[1];
    if (status_enter) slot_d[1][EntryW-1] = late_now;
    slot_d[2] = {EntryW{slot_in[2]}} & entry |
        {EntryW{tail_enter}} & EntryW'(edge_count) |
        {EntryW{retire_take}} & retire_fields |
        {EntryW{!slot_in[2] && !tail_enter && !retire_take}} & slot_q[2];
    spare_d = {EntryW{spare_in}} & entry | {EntryW{!spare_in}} & spare_q;
    if (rec_begin) spare_d[0] = rec_lost_d;
  end

  always_ff @(posedge clk_i) begin
    slot_q  <= slot_d;
    spare_q <= spare_d;
  end

  // Beats at the output. Each source is gated by its own select, which
  // already holds the kind of beat, the lane's valid bit or the frame word,
  // so every output bit is a single and-or.
  entry_t [     Lanes-1:0] lane_entry;
  logic   [     Lanes-1:0] lane_valid;
  logic   [     Lanes-1:0] lane_select;
  logic   [     Lanes-1:0] lane_time;
  logic   [     Lanes-1:0] lane_space;
  logic   [(Dist+1)/2-1:0] word_select;
  logic                    header_select;
  logic                    layers_select;
  logic                    status_select;
  logic   [          63:0] header_word;
  logic   [          63:0] edge_word;
  logic   [          63:0] frame_word;
  logic   [          63:0] status_word;

  assign lane_entry = slot_q;
  assign lane_valid = slots_full_q ? '1 : {1'b0, rest_q == 2'd2, rest_q != 2'd0};
  assign header_select = head_q == HeadHeader;
  assign layers_select = header_select && !rec_empty;
  assign status_select = head_q == HeadStatus;

  always_comb begin
    for (int lane = 0; lane < Lanes; lane++) begin
      lane_select[lane] = head_q == HeadEdges && lane_valid[lane];
      lane_time[lane]   = lane_select[lane] && lane_entry[lane].timelike;
      lane_space[lane]  = lane_select[lane] && !lane_entry[lane].timelike;
    end
    for (int k = 0; k < (Dist + 1) / 2; k++) begin
      word_select[k] = head_q == HeadFrame && beats_q[3:0] == 4'(k);
    end
  end

  // An empty final window comes from the lost path with no reason
  always_comb begin
    header_word = '0;
    header_word[62] = header_select && spare_q[0];
    header_word[61] = header_select && desc_i.basis;
    header_word[60] = header_select && desc_i.final_win;
    header_word[59] = header_select && session_basis;
    header_word[58:53] = {WinLenW{layers_select}} & desc_i.num_layers;
    header_word[52:47] = {WinLenW{layers_select}} & desc_i.commit_layers;
    header_word[46:32] = {15{header_select}} & desc_i.index[14:0];
    header_word[31:16] = {RoundW{header_select}} & desc_i.first_layer;
    header_word[15:0] = {SeqW{header_select}} & sequence_q;
  end

  always_comb begin
    edge_word = '0;
    for (int lane = 0; lane < Lanes; lane++) begin
      edge_word[LaneW*lane+:LaneW] = {
        lane_select[lane],
        lane_entry[lane].shared & {2{lane_time[lane]}},
        lane_entry[lane].layer & {LayerW{lane_select[lane]}},
        lane_entry[lane].row & {YW{lane_select[lane]}},
        lane_entry[lane].shared & {2{lane_space[lane]}},
        lane_entry[lane].col & {XW{lane_select[lane]}},
        2'b00
      };
    end
  end

  // The beat count is the frame word index in the tail
  always_comb begin
    frame_word = '0;
    for (int k = 0; k < (Dist + 1) / 2; k++) begin
      frame_word[Dist-1:0] |= {Dist{word_select[k]}} & frame_q[2*k];
      if (2 * k + 1 < int'(Dist)) begin
        frame_word[32+:Dist] |= {Dist{word_select[k]}} & frame_q[(2*k+1)%Dist];
      end
    end
  end

  always_comb begin
    status_word = '0;
    status_word[48+:LengthW] = {LengthW{status_select}} & slot_q[1][LengthW-1:0];
    status_word[32+:CountW] = {CountW{status_select}} & slot_q[2][CountW-1:0];
    status_word[11] = status_select && slot_q[1][EntryW-1];
    status_word[10] = status_select && desc_i.session_final && !desc_i.obs_invalid && !rec_lost;
    status_word[9] = status_select && desc_i.session_final && (desc_i.raw_observable ^ obs_next);
    status_word[8] = status_select && rec_parity;
    status_word[6:4] = {3{status_select}} & reason_q;
    status_word[0] = status_select && rec_lost;
  end

  assign m_tdata_o = header_word | edge_word | frame_word | status_word;

  // Frame, logical parity and carry. An edge selects its bit by the AND of
  // one row and one column line.
  logic [       YW-1:0] phys_row;
  logic [       YW-1:0] phys_col;
  logic                 space_flip;
  logic                 carry_flip;
  logic [     Dist-1:0] frame_rows;
  logic [     Dist-1:0] frame_cols;
  logic [  RowsMax-1:0] carry_rows;
  logic [RowStride-1:0] carry_cols;

  assign phys_row   = desc_i.basis ? edge_i.col : edge_i.row;
  assign phys_col   = desc_i.basis ? edge_i.row : edge_i.col;
  assign space_flip = edge_take && edge_i.kind == EdgeSpace;
  assign carry_flip = edge_take && edge_i.carry;

  always_comb begin
    for (int r = 0; r < Dist; r++) frame_rows[r] = space_flip && phys_row == YW'(r);
    for (int c = 0; c < Dist; c++) frame_cols[c] = phys_col == YW'(c);
    for (int r = 0; r < RowsMax; r++) carry_rows[r] = carry_flip && edge_i.row == YW'(r);
    for (int c = 0; c < RowStride; c++) carry_cols[c] = edge_i.col[XW-1:0] == XW'(c);
  end

  // A lost-path record clears the frame and parity as well, so an empty final
  // window sends zero frame words. No engine edge has been taken then. A
  // seam carry bit is flipped at most once a window, because no edge comes
  // twice, so it is set rather than toggled.
  logic frame_clear;

  assign frame_clear = start_i || lost_start;

  always_ff @(posedge clk_i) begin
    for (int r = 0; r < Dist; r++) begin
      for (int c = 0; c < Dist; c++) begin
        frame_q[r][c] <= !frame_clear && (frame_q[r][c] ^ (frame_rows[r] && frame_cols[c]));
      end
    end

    for (int r = 0; r < RowsMax; r++) begin
      for (int c = 0; c < RowStride; c++) begin
        carry_q[r][c] <= !start_i && (carry_q[r][c] || (carry_rows[r] && carry_cols[c]));
      end
    end

    if (frame_clear) parity_q <= 1'b0;
    else parity_q <= parity_q ^ (edge_take && edge_i.left_boundary);
  end

  // Seam carry, three words in the cycles after the end item, so always
  // before the retire. A lost or final window gives none.
  logic [FrameWords-1:0] carry_word_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) carry_word_q <= '0;
    else carry_word_q <= {carry_word_q[FrameWords-2:0], done_take};
  end

  // The word select is one-hot, so the data multiplexer is a plain and-or
  logic [FrameWords*64-1:0] carry_flat;

  assign carry_flat = (FrameWords * 64)'(carry_q);

  always_comb begin
    carry_o       = '0;
    carry_o.basis = desc_i.basis;
    carry_o.index = {carry_word_q[2], carry_word_q[1]};
    for (int word = 0; word < FrameWords; word++) begin
      carry_o.data |= {64{carry_word_q[word]}} & carry_flat[64*word+:64];
    end
  end

  assign carry_valid_o = |carry_word_q && !rec_lost && !desc_i.final_win;

  // Outputs
  // Reset gates the valid directly, as for the ingress ready
  assign m_tvalid_o = head_shown && rst_ni;
  assign m_tlast_o = head_q == HeadStatus;

  assign lost_ready_o = head_q == HeadRetire && src_lost_q;

  assign retire_valid_o = head_q == HeadRetire;
  always_comb begin
    retire_o = '0;
    retire_o.basis = desc_i.basis;
    retire_o.index = desc_i.index;
    retire_o.engine = !src_lost_q;
    retire_o.lost = rec_lost;
    retire_o.late = slot_q[2][16];
    retire_o.latency = slot_q[2][15:0];
  end

  always_comb begin
    event_o = '0;
    event_o.window_done = head_q == HeadRetire;
    event_o.window_lost = head_q == HeadRetire && rec_lost;
    event_o.fault_late = head_q == HeadRetire && slot_q[2][16];
    event_o.fault_ring_guard = abandon_live;
    event_o.fault_frontier = done_take && edge_i.lost == LostFrontier;
  end

  assign idle_o = !eng_pending_q && in_state_q == InIdle && head_q == HeadNone;

  logic unused;
  assign unused = ^{Cfg, desc_i, edge_i, spare_q};

`ifndef SYNTHESIS
  a_m_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      m_tvalid_o && !m_tready_i |=> m_tvalid_o && $stable(
      m_tdata_o
  ) && $stable(
      m_tlast_o
  ));
  a_lost_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      lost_valid_i && !lost_ready_o |=> lost_valid_i && $stable(
      desc_i
  ));
  a_edge_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      edge_valid_i && !edge_ready_o |=> edge_valid_i && $stable(
      edge_i
  ));
  a_lost_alone :
  assert property (@(posedge clk_i) disable iff (!rst_ni) lost_valid_i |-> !eng_pending_q);
  a_start_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) start_i |-> idle_o);
  a_begin_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      in_state_q == InIdle |-> !slots_full_q && rest_q == '0);
  a_slots_shown :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      head_q == HeadEdges |-> slots_full_q || (closed && !rec_lost && rest_q != 2'd0));
  a_slots_kept :
  assert property (@(posedge clk_i) disable iff (!rst_ni) slots_full_q && !pop_edges |=> $stable(
      slot_q
  ));
  a_spare_only_full :
  assert property (@(posedge clk_i) disable iff (!rst_ni) slots_full_q |-> rest_q <= 2'd1);
  a_spare_free_at_header :
  assert property (@(posedge clk_i) disable iff (!rst_ni) head_q == HeadHeader |-> !spare_valid);
  a_no_edge_after_close :
  assert property (@(posedge clk_i) disable iff (!rst_ni) closed |-> !store);
  a_done_fields_zero :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      edge_valid_i && edge_i.done |-> !edge_i.carry && !edge_i.left_boundary);
  // Every reason is below eight, so three bits hold it
  a_reason_width :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(lost_valid_i && desc_i.lost[3]) && !(edge_valid_i && edge_i.lost[3]));
  a_desc_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      eng_pending_q |=> !eng_pending_q || $stable(
      desc_i
  ));
  a_abandon_in_window :
  assert property (@(posedge clk_i) disable iff (!rst_ni) abandon_i |-> eng_pending_q);
  a_drain_lost :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      in_state_q == InDrain |-> abandoned_q && !src_lost_q && rec_lost);
  a_edge_in_window :
  assert property (@(posedge clk_i) disable iff (!rst_ni) edge_valid_i |-> eng_pending_q);
  // Only the peel's search ring can lose a window after its edges have begun
  a_lost_late :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      in_state_q == InEdges && edge_valid_i && edge_i.done |->
      edge_i.lost == LostNone || edge_i.lost == LostFrontier);
  a_frame_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      space_flip |-> edge_i.row < desc_i.cfg.distance && edge_i.col < desc_i.cfg.distance);
  a_carry_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      carry_flip |-> edge_i.row <= YW'(RowsMax - 1) && edge_i.col < YW'(RowStride));
  a_time_col :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      edge_take && edge_i.kind != EdgeSpace |-> edge_i.col < YW'(1 << XW));
  a_layer_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      store |-> edge_i.layer - desc_i.first_layer < RoundW'(WindowLayersMax));
  a_carry_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      carry_flip |-> !carry_q[edge_i.row][edge_i.col[XW-1:0]]);
  a_beats_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(&beats_q));
  // Latency and the late bit assume that now_i advances by one every cycle
  a_now_counts :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !idle_o |=> now_i == $past(now_i) + 1'b1);
`endif

endmodule
