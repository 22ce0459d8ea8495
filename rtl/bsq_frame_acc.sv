// Frame accumulator and record source. Committed edges of the engine's window
// flip the frame, the logical parity and the seam carry, and are packed three
// to an edge beat as they arrive. The header, frame and status beats are built
// at the output from state that holds still until the retire, so the only
// buffer is three entry slots for the edge beat at the output and one more
// for the edge that arrives while that beat waits. The frame and the carry are
// shifted out word by word, which also leaves them zero for the next window.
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
    input  desc_t                            start_desc_i,
    input  logic                             lost_valid_i,
    output logic                             lost_ready_o,
    input  desc_t                            lost_desc_i,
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
  localparam logic [3:0] FlushWords = 4'((DistMax - 1) / 2);
  localparam int unsigned CarryRows = 64 / RowStride;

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

  // Beat at the output. Flush shifts the frame and carry out without a beat,
  // after reset and for a lost engine window.
  typedef enum logic [2:0] {
    HeadNone,
    HeadHeader,
    HeadEdges,
    HeadFrame,
    HeadFlush,
    HeadStatus,
    HeadRetire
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

  function automatic logic [LaneW-1:0] lane_word(entry_t value);
    logic [1:0] kind;
    logic [1:0] col_high;
    kind     = value.shared & {2{value.timelike}};
    col_high = value.shared & {2{!value.timelike}};
    return {1'b1, kind, value.layer, value.row, col_high, value.col, 2'b00};
  endfunction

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
  desc_t                 desc;
  logic                  rec_empty;

  assign rec_lost  = |reason_q;
  assign desc      = src_lost_q ? lost_desc_i : start_desc_i;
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
  assign window_layer = LayerW'(edge_i.layer - start_desc_i.first_layer);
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

  assign head_shown = head_q == HeadHeader || head_q == HeadEdges || head_q == HeadFrame ||
      head_q == HeadStatus;
  assign head_pop = head_shown ? m_tready_i : head_q == HeadFlush || head_q == HeadRetire;
  assign head_load = head_q == HeadNone || head_pop;
  assign pop_edges = head_q == HeadEdges && m_tready_i;

  // Input handshake. The ready comes from flops and the session values only.
  logic list_en;
  logic engine_item;
  logic first_item;
  logic first_lost;
  logic lost_start;
  logic rec_begin;
  logic item_take;
  logic edge_take;
  logic done_take;
  logic store;
  logic rec_lost_d;

  assign list_en = start_desc_i.cfg.edge_list_en;

  always_comb begin
    unique case (in_state_q)
      InIdle:  edge_ready_o = eng_pending_q && head_q == HeadNone;
      InEdges: edge_ready_o = !list_en || !(slots_full_q && (spare_valid || head_q == HeadHeader));
      InDrain: edge_ready_o = 1'b1;
      default: edge_ready_o = 1'b0;
    endcase
  end

  assign engine_item = edge_valid_i && eng_pending_q;
  assign item_take = edge_valid_i && edge_ready_o;
  assign first_item = in_state_q == InIdle && item_take;
  assign first_lost = edge_i.done && edge_i.lost != LostNone;
  assign lost_start = in_state_q == InIdle && head_q == HeadNone && lost_valid_i && !engine_item;
  assign rec_begin = first_item || lost_start;
  assign edge_take = item_take && !edge_i.done &&
      (in_state_q == InEdges || (in_state_q == InIdle && !abandoned_q));
  assign done_take = item_take && edge_i.done;
  assign store = edge_take && list_en;
  assign rec_lost_d = lost_start ? lost_desc_i.lost != LostNone : first_lost || abandoned_q;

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
  // closed the record. A record cut
  // short still sends a full beat, which may already be on the bus, and
  // drops the rest.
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
  assign last_word = 4'(desc.cfg.distance[DistW-1:1]);
  assign last_word_now = beats_q[3:0] == (in_state_q == InIdle ? FlushWords : last_word);
  assign tail_first = rec_lost ? (src_lost_q ? HeadStatus : HeadFlush) : HeadFrame;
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
      HeadFlush: head_d = !last_word_now ? HeadFlush : closed ? HeadStatus : HeadNone;
      HeadStatus: head_d = HeadRetire;
      default: head_d = HeadNone;
    endcase
  end

  assign tail_enter = head_load && (head_q == HeadNone || head_q == HeadHeader ||
      head_q == HeadEdges) && (head_d == HeadFrame || head_d == HeadFlush ||
      head_d == HeadStatus);
  assign status_enter = head_load && head_d == HeadStatus && head_q != HeadStatus;
  assign word_step = head_pop && (head_q == HeadFrame || head_q == HeadFlush);

  // Latency of the record now
  logic [TimeW-1:0] latency;
  logic             late_now;
  logic             late_after;

  assign latency    = now_i - desc.ready_time;
  assign late_now   = latency >= TimeW'(latency_bound_i);
  assign late_after = late_now && latency != TimeW'(latency_bound_i);

  // Session observable
  logic session_basis;
  logic rec_parity;
  logic obs_base;
  logic obs_next;

  assign session_basis = desc.basis == desc.cfg.basis;
  assign obs_base = desc.index != '0 && obs_acc_q[desc.basis];
  assign rec_parity = !rec_lost && parity_q;
  assign obs_next = obs_base ^ rec_parity;

  // Record control
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_state_q    <= InIdle;
      head_q        <= HeadFlush;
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
        reason_q <= 3'(lost_start ? lost_desc_i.lost : abandoned_q ? LostRingGuard :
            first_lost ? edge_i.lost : LostNone);
      end
      if (abandon_cut) reason_q <= 3'(LostRingGuard);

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
      if (head_q == HeadRetire && session_basis) obs_acc_q[desc.basis] <= obs_next;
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

  // Slot inputs by one-hot selects, so each bit is a single and-or. The
  // first and second slots also keep the status length and late bit and the
  // edge count once the edges have left, and the third the retire latency
  // and late flag after the last beat.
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

  // Beats at the output
  logic [     63:0] header_word;
  logic [     63:0] edge_word;
  logic [     63:0] frame_word;
  logic [     63:0] status_word;
  logic [Lanes-1:0] lane_valid;

  always_comb begin
    header_word = '0;
    header_word[63:62] = spare_q[0] ? RecLost : RecWindow;
    header_word[61] = desc.basis;
    header_word[60] = desc.final_win;
    header_word[59] = session_basis;
    header_word[46:32] = desc.index[14:0];
    header_word[31:16] = desc.first_layer;
    header_word[15:0] = sequence_q;
    // An empty final window comes from the lost path with no reason
    if (!rec_empty) begin
      header_word[58:53] = desc.num_layers;
      header_word[52:47] = desc.commit_layers;
    end
  end

  assign lane_valid = slots_full_q ? '1 : {1'b0, rest_q == 2'd2, rest_q != 2'd0};

  always_comb begin
    edge_word = '0;
    for (int lane = 0; lane < Lanes; lane++) begin
      edge_word[LaneW*lane+:LaneW] = {LaneW{lane_valid[lane]}} & lane_word(slot_q[lane]);
    end
  end

  always_comb begin
    frame_word = '0;
    frame_word[Dist-1:0] = frame_q[0];
    frame_word[32+:Dist] = frame_q[1];
  end

  always_comb begin
    status_word = '0;
    status_word[48+:LengthW] = slot_q[1][LengthW-1:0];
    status_word[32+:CountW] = slot_q[2][CountW-1:0];
    status_word[11] = slot_q[1][EntryW-1];
    status_word[10] = desc.session_final && !desc.obs_invalid && !rec_lost;
    status_word[9] = desc.session_final && (desc.raw_observable ^ obs_next);
    status_word[8] = rec_parity;
    status_word[6:4] = reason_q;
    status_word[0] = rec_lost;
  end

  always_comb begin
    m_tdata_o = {64{head_q == HeadHeader}} & header_word |
        {64{head_q == HeadEdges}} & edge_word | {64{head_q == HeadFrame}} & frame_word |
        {64{head_q == HeadStatus}} & status_word;
  end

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

  assign phys_row   = start_desc_i.basis ? edge_i.col : edge_i.row;
  assign phys_col   = start_desc_i.basis ? edge_i.row : edge_i.col;
  assign space_flip = edge_take && edge_i.kind == EdgeSpace;
  assign carry_flip = edge_take && edge_i.carry;

  always_comb begin
    for (int r = 0; r < Dist; r++) frame_rows[r] = space_flip && phys_row == YW'(r);
    for (int c = 0; c < Dist; c++) frame_cols[c] = phys_col == YW'(c);
    for (int r = 0; r < RowsMax; r++) carry_rows[r] = carry_flip && edge_i.row == YW'(r);
    for (int c = 0; c < RowStride; c++) carry_cols[c] = edge_i.col[XW-1:0] == XW'(c);
  end

  // Each frame word shifts the frame down by two rows and each carry word the
  // carry by eight, with zeros from above. Both are zero again when the record
  // is done, so a window never clears them. Flips and shifts never meet.
  logic [FrameWords-1:0] carry_word_q;
  logic                  frame_shift;
  logic                  carry_shift;

  assign frame_shift = word_step;
  assign carry_shift = |carry_word_q || head_q == HeadFlush;

  logic [   Dist-1:0][     Dist-1:0] frame_d;
  logic [RowsMax-1:0][RowStride-1:0] carry_d;

  always_comb begin
    for (int r = 0; r < Dist; r++) begin
      for (int c = 0; c < Dist; c++) begin
        frame_d[r][c] = frame_q[r][c];
        if (frame_shift) frame_d[r][c] = r + 2 < Dist ? frame_q[(r+2)%Dist][c] : 1'b0;
        frame_d[r][c] ^= frame_rows[r] && frame_cols[c];
      end
    end

    for (int r = 0; r < RowsMax; r++) begin
      for (int c = 0; c < RowStride; c++) begin
        carry_d[r][c] = carry_q[r][c];
        if (carry_shift) begin
          carry_d[r][c] = r + CarryRows < RowsMax ? carry_q[(r+CarryRows)%RowsMax][c] : 1'b0;
        end
        carry_d[r][c] ^= carry_rows[r] && carry_cols[c];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    frame_q <= frame_d;
    carry_q <= carry_d;
    if (start_i || lost_start) parity_q <= 1'b0;
    else parity_q <= parity_q ^ (edge_take && edge_i.left_boundary);
  end

  // Seam carry, three words in the cycles after the end item, so always
  // before the retire. A lost or final window gives none.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) carry_word_q <= '0;
    else carry_word_q <= {carry_word_q[FrameWords-2:0], done_take};
  end

  always_comb begin
    carry_o       = '0;
    carry_o.basis = start_desc_i.basis;
    carry_o.index = {carry_word_q[2], carry_word_q[1]};
    carry_o.data  = carry_q[CarryRows-1:0];
  end

  assign carry_valid_o = |carry_word_q && !rec_lost && !start_desc_i.final_win;

  // Outputs
  // Reset gates the valid directly, as for the ingress ready
  assign m_tvalid_o = head_shown && rst_ni;
  assign m_tlast_o = head_q == HeadStatus;

  assign lost_ready_o = head_q == HeadRetire && src_lost_q;

  assign retire_valid_o = head_q == HeadRetire;
  always_comb begin
    retire_o = '0;
    retire_o.basis = desc.basis;
    retire_o.index = desc.index;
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
  end

  assign idle_o = !eng_pending_q && in_state_q == InIdle && head_q == HeadNone;

  logic unused;
  assign unused = ^{Cfg, start_desc_i, desc, edge_i, spare_q};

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
      lost_desc_i
  ));
  a_edge_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      edge_valid_i && !edge_ready_o |=> edge_valid_i && $stable(
      edge_i
  ));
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
      !(lost_valid_i && lost_desc_i.lost[3]) && !(edge_valid_i && edge_i.lost[3]));
  a_desc_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      eng_pending_q |=> !eng_pending_q || $stable(
      start_desc_i
  ));
  a_abandon_in_window :
  assert property (@(posedge clk_i) disable iff (!rst_ni) abandon_i |-> eng_pending_q);
  a_drain_lost :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      in_state_q == InDrain |-> abandoned_q && !src_lost_q && rec_lost);
  a_edge_in_window :
  assert property (@(posedge clk_i) disable iff (!rst_ni) edge_valid_i |-> eng_pending_q);
  a_lost_first :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      in_state_q == InEdges && edge_valid_i && edge_i.done |-> edge_i.lost == LostNone);
  a_frame_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      space_flip |-> edge_i.row < start_desc_i.cfg.distance && edge_i.col < start_desc_i.cfg.distance);
  a_carry_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      carry_flip |-> edge_i.row <= YW'(RowsMax - 1) && edge_i.col < YW'(RowStride));
  a_time_col :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      edge_take && edge_i.kind != EdgeSpace |-> edge_i.col < YW'(1 << XW));
  a_layer_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      store |-> edge_i.layer - start_desc_i.first_layer < RoundW'(WindowLayersMax));
  a_flip_not_shift :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(edge_take && (frame_shift || carry_shift)));
  a_beats_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(&beats_q));
  // Latency and the late bit assume that now_i advances by one every cycle
  a_now_counts :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !idle_o |=> now_i == $past(now_i) + 1'b1);
`endif

endmodule
