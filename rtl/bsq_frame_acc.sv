// Frame accumulator and record source. Committed edges of the engine's window
// flip the frame, the logical parity and the seam carry, and the carry goes to
// the store as three words after the end item. We send each record from a
// two-entry queue that holds only the kind of each waiting beat, and build the
// header, frame and status beats at the output from state that holds still
// until the retire, so only edge entries are kept in flops.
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
  localparam int unsigned CountW = 16;

  typedef enum logic [2:0] {
    RecIdle,
    RecEdges,
    RecFrame,
    RecStatus,
    RecDone,
    RecRetire,
    RecDrain
  } rec_state_e;

  typedef enum logic [1:0] {
    BeatHeader,
    BeatEdges,
    BeatFrame,
    BeatStatus
  } beat_e;

  // Edge entry without its valid bit and zero tail
  typedef struct packed {
    edge_kind_e        kind;
    logic [RoundW-1:0] layer;
    logic [YW-1:0]     row;
    logic [YW-1:0]     col;
  } entry_t;

  localparam int unsigned EntryW = $bits(entry_t);

  function automatic logic [31:0] entry_word(logic valid, entry_t value);
    return {valid, value, 3'b000};
  endfunction

  function automatic logic [15:0] saturate(logic [TimeW-1:0] value);
    return |value[TimeW-1:16] ? 16'hffff : value[15:0];
  endfunction

  // Record state
  rec_state_e              state_q;
  logic                    eng_pending_q;
  logic                    eng_head;
  logic                    eng_done;
  logic                    abandoned_q;
  logic                    src_lost_q;
  logic                    rec_lost_q;
  logic       [       2:0] rec_reason_q;
  logic       [       3:0] word_q;
  logic       [CountW-1:0] edges_q;
  logic       [CountW-1:0] sequence_q;
  logic       [       1:0] obs_acc_q;
  desc_t                   desc;
  logic                    rec_empty;

  assign desc = src_lost_q ? lost_desc_i : start_desc_i;
  assign rec_empty = src_lost_q && !rec_lost_q;

  // Window correction
  logic   [     Dist-1:0][Dist-1:0] frame_q;
  logic   [FrameBits-1:0]           carry_q;
  logic                             parity_q;

  // Edge entries. The first entry of a pair waits alone, and the pair is the
  // edge beat at the head of the queue.
  logic   [   EntryW-1:0]           first_q;
  logic                             held_valid_q;
  logic   [   EntryW-1:0]           second_q;
  logic                             second_valid_q;
  entry_t                           entry;

  assign entry = '{kind: edge_i.kind, layer: edge_i.layer, row: edge_i.row, col: edge_i.col};

  // Two-entry output queue. The tail takes only frame words and the status
  // beat, and the header and edge beats wait for an empty head. The edge
  // handshake sees the sink's ready, so a pair slot is taken again in the
  // cycle its beat leaves and the two slots still take one edge a cycle.
  logic  [1:0] out_valid_q;
  beat_e       head_kind_q;
  logic        tail_status_q;
  logic        head_free;
  logic        tail_free;
  logic        head_room;
  logic        first_room;
  logic        out_pop;
  logic        last_taken;
  logic        head_load;
  logic        tail_load;

  assign head_free  = !out_valid_q[0];
  assign head_room  = head_free || m_tready_i;
  assign first_room = head_room || head_kind_q != BeatEdges;
  assign tail_free  = !out_valid_q[1];
  assign out_pop    = out_valid_q[0] && m_tready_i;
  assign last_taken = out_pop && head_kind_q == BeatStatus;

  // Beat selection
  logic             engine_head;
  logic             first_lost;
  logic             first_item;
  logic             lost_start;
  logic             edge_take;
  logic             done_take;
  logic             pair_load;
  logic             list_en;
  logic             beat_load;
  beat_e            beat_kind;
  logic       [3:0] last_word;
  logic             retire_fire;
  rec_state_e       state_d;

  // A record is lost from its start when the lost path gives a reason, or
  // the engine's first item is a lost end or its window was abandoned
  logic             rec_lost_d;

  assign engine_head = eng_pending_q && edge_valid_i;
  assign first_lost  = edge_i.done && edge_i.lost != LostNone;
  assign list_en     = start_desc_i.cfg.edge_list_en;
  assign last_word   = 4'(desc.cfg.distance[DistW-1:1]);
  assign retire_fire = state_q == RecRetire;
  assign rec_lost_d  = lost_start ? lost_desc_i.lost != LostNone : first_lost || abandoned_q;

  always_comb begin
    state_d      = state_q;
    first_item   = 1'b0;
    lost_start   = 1'b0;
    edge_take    = 1'b0;
    done_take    = 1'b0;
    pair_load    = 1'b0;
    edge_ready_o = 1'b0;
    beat_load    = 1'b0;
    beat_kind    = BeatHeader;

    unique case (state_q)
      RecIdle: begin
        if (engine_head) begin
          if (head_free) begin
            first_item   = 1'b1;
            edge_ready_o = 1'b1;
            edge_take    = !edge_i.done && !abandoned_q;
            done_take    = edge_i.done;
            beat_load    = 1'b1;
            if (abandoned_q) state_d = edge_i.done ? RecStatus : RecDrain;
            else if (first_lost) state_d = RecStatus;
            else if (edge_i.done) state_d = RecFrame;
            else state_d = RecEdges;
          end
        end else if (lost_valid_i && head_free) begin
          lost_start = 1'b1;
          beat_load  = 1'b1;
          state_d    = lost_desc_i.lost != LostNone ? RecStatus : RecFrame;
        end
      end

      RecEdges: begin
        if (abandoned_q) begin
          state_d = RecDrain;
        end else if (edge_i.done) begin
          edge_ready_o = held_valid_q ? head_room : tail_free;
          if (edge_valid_i && edge_ready_o) begin
            done_take = 1'b1;
            if (first_lost) begin
              state_d = RecStatus;
            end else if (held_valid_q) begin
              pair_load = 1'b1;
              beat_load = 1'b1;
              beat_kind = BeatEdges;
              state_d   = RecFrame;
            end else begin
              beat_load = 1'b1;
              beat_kind = BeatFrame;
              state_d   = RecFrame;
            end
          end
        end else begin
          edge_ready_o = !list_en || (held_valid_q ? head_room : first_room);
          if (edge_valid_i && edge_ready_o) begin
            edge_take = 1'b1;
            if (list_en && held_valid_q) begin
              pair_load = 1'b1;
              beat_load = 1'b1;
              beat_kind = BeatEdges;
            end
          end
        end
      end

      RecFrame: begin
        if (tail_free) begin
          beat_load = 1'b1;
          beat_kind = BeatFrame;
          if (word_q == last_word) state_d = RecStatus;
        end
      end

      RecStatus: begin
        if (tail_free) begin
          beat_load = 1'b1;
          beat_kind = BeatStatus;
          state_d   = RecDone;
        end
      end

      RecDone: begin
        if (last_taken) state_d = RecRetire;
      end

      RecRetire: state_d = RecIdle;

      // Items of an abandoned window are taken and dropped up to its end
      RecDrain: begin
        edge_ready_o = 1'b1;
        if (edge_valid_i && edge_i.done) begin
          done_take = 1'b1;
          state_d   = RecStatus;
        end
      end

      default: state_d = RecIdle;
    endcase
  end

  assign head_load = (out_pop && out_valid_q[1]) || (beat_load && (out_pop || head_free));
  assign tail_load = beat_load && (out_pop ? out_valid_q[1] : out_valid_q[0]);

  // Ring guard on the window in the engine. An end item taken in the same
  // cycle wins, because the engine has then read everything it needs. Before
  // the header is queued, the record becomes a two-beat lost record. After
  // that the header cannot be taken back, so the remaining items are dropped
  // and the status beat carries the loss.
  logic abandon_live;
  logic abandon_cut;

  // The engine window's header is queued once its record has begun, and its
  // end item is taken once the record is past its edges. The engine reads the
  // erasure ring until its end item, so an abandon after that is ignored.
  assign eng_head = eng_pending_q && !src_lost_q && state_q != RecIdle;
  assign eng_done = !src_lost_q && (state_q == RecFrame || state_q == RecStatus ||
      state_q == RecDone || state_q == RecRetire);

  assign abandon_live = abandon_i && eng_pending_q && !eng_done && !done_take;
  assign abandon_cut = abandon_live && (eng_head || first_item);
  assign abandoned_o = abandoned_q;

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
  assign rec_parity = !rec_lost_q && parity_q;
  assign obs_next = obs_base ^ rec_parity;

  // Record control
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q       <= RecIdle;
      eng_pending_q <= 1'b0;
      abandoned_q   <= 1'b0;
      src_lost_q    <= 1'b0;
      rec_lost_q    <= 1'b0;
      rec_reason_q  <= '0;
      word_q        <= '0;
      edges_q       <= '0;
      sequence_q    <= '0;
      obs_acc_q     <= '0;
      held_valid_q  <= 1'b0;
      out_valid_q   <= '0;
    end else begin
      state_q <= state_d;

      if (start_i) eng_pending_q <= 1'b1;
      else if (retire_fire && !src_lost_q) eng_pending_q <= 1'b0;

      if (start_i) abandoned_q <= 1'b0;
      else if (abandon_live) abandoned_q <= 1'b1;

      if (first_item || lost_start) begin
        src_lost_q <= lost_start;
        rec_lost_q <= rec_lost_d;
        rec_reason_q <= 3'(lost_start ? lost_desc_i.lost : abandoned_q ? LostRingGuard : edge_i.lost);
      end
      if (state_q == RecEdges && done_take && first_lost) begin
        rec_lost_q   <= 1'b1;
        rec_reason_q <= 3'(edge_i.lost);
      end
      if (abandon_cut) begin
        rec_lost_q   <= 1'b1;
        rec_reason_q <= 3'(LostRingGuard);
      end

      if (retire_fire) sequence_q <= sequence_q + 1'b1;

      if (first_item || lost_start) edges_q <= CountW'(edge_take && list_en);
      else if (edge_take && list_en) edges_q <= edges_q + 1'b1;

      if (edge_take && list_en) held_valid_q <= !held_valid_q;
      else if (done_take || abandoned_q) held_valid_q <= 1'b0;

      if (first_item || lost_start) word_q <= '0;
      else if (beat_load && beat_kind == BeatFrame) word_q <= word_q + 1'b1;

      if (retire_fire && session_basis) obs_acc_q[desc.basis] <= obs_next;

      unique case ({
        beat_load, out_pop
      })
        2'b10:   out_valid_q <= {out_valid_q[0], 1'b1};
        2'b01:   out_valid_q <= {1'b0, out_valid_q[1]};
        default: ;
      endcase
    end
  end

  // Length: header and status, the frame words of a record that is not lost,
  // and the edge beats, whose last one is dropped when half full in a record
  // cut short. The half-full beat enters as the carry into bit 1.
  logic [ 4:0] fixed_beats;
  logic [16:0] length_sum;
  logic        status_to_head;

  assign fixed_beats = rec_lost_q ? 5'd2 : 5'd3 + 5'(last_word);
  assign length_sum = {1'b0, edges_q[CountW-1:1], 1'b1} +
      {11'b0, fixed_beats, edges_q[0] && !rec_lost_q};
  assign status_to_head = head_load &&
      (out_pop && out_valid_q[1] ? tail_status_q : beat_kind == BeatStatus);

  // Each slot takes one of its sources or holds, by one-hot selects, so each
  // bit is a single and-or. The end item's edge fields are zero, so it fills
  // an empty second entry.
  logic              first_entry;
  logic              second_status;
  logic              second_type;
  logic [EntryW-1:0] first_d;
  logic [EntryW-1:0] second_d;

  assign first_entry = edge_take && list_en && !held_valid_q;
  assign first_d = {EntryW{first_entry}} & entry |
      {EntryW{last_taken}} & EntryW'({late_after, saturate(
      latency
  )}) | {EntryW{!first_entry && !last_taken}} & first_q;

  assign second_status = status_to_head && !pair_load;
  assign second_type = (first_item || lost_start) && !pair_load && !status_to_head;

  always_comb begin
    second_d = {EntryW{pair_load}} & entry |
        {EntryW{second_status}} & EntryW'({late_now, length_sum[16:1]}) |
        {EntryW{!pair_load && !second_status}} & second_q;
    if (second_type) second_d[EntryW-1] = rec_lost_d;
  end

  // Queue entries and pair slots. The second slot is free while the header or
  // the status beat is at the head, so it holds the header's type and then the
  // status length and late bit. The first slot is free after the last beat,
  // so it holds the latency and late flag of the retire a cycle later. The
  // status late bit is judged as the beat enters the head, one cycle before
  // it is first offered, from the latency it will have then.
  always_ff @(posedge clk_i) begin
    if (out_pop && out_valid_q[1]) head_kind_q <= tail_status_q ? BeatStatus : BeatFrame;
    else if (head_load) head_kind_q <= beat_kind;
    if (tail_load) tail_status_q <= beat_kind == BeatStatus;

    first_q  <= first_d;
    second_q <= second_d;
    if (pair_load) second_valid_q <= !edge_i.done;
  end

  // Beats at the head
  logic [63:0] header_word;
  logic [63:0] frame_word;
  logic [63:0] status_word;


  always_comb begin
    header_word = '0;
    header_word[63:62] = second_q[EntryW-1] ? RecLost : RecWindow;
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

  // Frame words are queued in order and word_q counts them, so the word at
  // the head is the one loaded before any frame word in the tail.
  logic [3:0] head_word;

  assign head_word = word_q - 4'd1 - 4'(out_valid_q[1] && !tail_status_q);

  always_comb begin
    frame_word = '0;
    for (int k = 0; k <= int'(Dist) / 2; k++) begin
      frame_word[Dist-1:0] |= {Dist{head_word == 4'(k)}} & frame_q[2*k];
      if (2 * k + 1 < int'(Dist))
        frame_word[32+:Dist] |= {Dist{head_word == 4'(k)}} & frame_q[2*k+1];
    end
  end

  always_comb begin
    status_word = '0;
    status_word[63:48] = second_q[15:0];
    status_word[47:32] = rec_lost_q ? '0 : edges_q;
    status_word[11] = second_q[16];
    status_word[10] = desc.session_final && !desc.obs_invalid && !rec_lost_q;
    status_word[9] = desc.session_final && (desc.raw_observable ^ obs_next);
    status_word[8] = rec_parity;
    status_word[7:4] = rec_lost_q ? lost_e'(rec_reason_q) : LostNone;
    status_word[0] = rec_lost_q;
  end

  always_comb begin
    m_tdata_o = {64{head_kind_q == BeatHeader}} & header_word |
        {64{head_kind_q == BeatEdges}} &
        {entry_word(second_valid_q, entry_t'(second_q)), entry_word(1'b1, first_q)} |
        {64{head_kind_q == BeatFrame}} & frame_word | {64{head_kind_q == BeatStatus}} & status_word;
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

  // A lost-path record clears the frame and parity as well, so an empty final
  // window sends zero frame words. No engine edge has been taken then.
  logic frame_clear;

  assign frame_clear = start_i || lost_start;

  always_ff @(posedge clk_i) begin
    if (frame_clear) begin
      frame_q  <= '0;
      parity_q <= 1'b0;
    end else begin
      for (int r = 0; r < Dist; r++) begin
        for (int c = 0; c < Dist; c++)
        frame_q[r][c] <= frame_q[r][c] ^ (frame_rows[r] && frame_cols[c]);
      end
      parity_q <= parity_q ^ (edge_take && edge_i.left_boundary);
    end

    if (start_i) begin
      carry_q <= '0;
    end else begin
      for (int r = 0; r < RowsMax; r++) begin
        for (int c = 0; c < RowStride; c++) begin
          carry_q[r*RowStride+c] <= carry_q[r*RowStride+c] ^ (carry_rows[r] && carry_cols[c]);
        end
      end
    end
  end

  // Seam carry, three words in the cycles after the end item, so always
  // before the retire. A lost or final window gives none. The word select is
  // one-hot, so the data multiplexer is a plain and-or of flops.
  logic [FrameWords-1:0] carry_word_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) carry_word_q <= '0;
    else carry_word_q <= {carry_word_q[FrameWords-2:0], done_take};
  end

  always_comb begin
    carry_o = '0;
    carry_o.basis = start_desc_i.basis;
    for (int word = 0; word < FrameWords; word++) begin
      if (carry_word_q[word]) carry_o.index |= 2'(word);
      for (
          int bit_index = 0; bit_index < 64 && 64 * word + bit_index < FrameBits; bit_index++
      ) begin
        carry_o.data[bit_index] |= carry_word_q[word] && carry_q[64*word+bit_index];
      end
    end
  end

  assign carry_valid_o = |carry_word_q && !rec_lost_q && !start_desc_i.final_win;

  // Outputs
  // Reset gates the valid directly, as for the ingress ready
  assign m_tvalid_o = out_valid_q[0] && rst_ni;
  assign m_tlast_o = head_kind_q == BeatStatus;

  assign lost_ready_o = retire_fire && src_lost_q;

  assign retire_valid_o = retire_fire;
  always_comb begin
    retire_o = '0;
    retire_o.basis = desc.basis;
    retire_o.index = desc.index;
    retire_o.engine = !src_lost_q;
    retire_o.lost = rec_lost_q;
    retire_o.late = first_q[16];
    retire_o.latency = first_q[15:0];
  end

  always_comb begin
    event_o = '0;
    event_o.window_done = retire_fire;
    event_o.window_lost = retire_fire && rec_lost_q;
    event_o.fault_late = retire_fire && first_q[16];
    event_o.fault_ring_guard = abandon_live;
  end

  assign idle_o = !eng_pending_q && state_q == RecIdle && !out_valid_q[0];

  logic unused;
  assign unused = ^{Cfg, start_desc_i, desc, edge_i, first_q, length_sum[0]};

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
  a_done_holds_status :
  assert property (@(posedge clk_i) disable iff (!rst_ni) state_q != RecDone || out_valid_q[0]);
  a_queue_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !out_valid_q[1] || out_valid_q[0]);
  a_tail_kept :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      beat_load && (out_pop ? out_valid_q[1] : out_valid_q[0]) |->
      state_q == RecFrame || state_q == RecStatus || (state_q == RecEdges && !held_valid_q));
  a_pair_to_head :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      pair_load |-> (head_free || out_pop) && !out_valid_q[1]);
  a_first_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      edge_take && list_en && !held_valid_q |->
      !out_valid_q[0] || out_pop || head_kind_q != BeatEdges);
  a_header_to_head :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      first_item || lost_start |-> head_free && !out_valid_q[1]);
  a_done_fields_zero :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      edge_valid_i && edge_i.done |-> entry == '0 && !edge_i.carry && !edge_i.left_boundary);
  // Every reason is below eight, so three bits hold it
  a_reason_width :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(lost_valid_i && lost_desc_i.lost[3]) && !(edge_valid_i && edge_i.lost[3]));
  a_held_in_edges :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !held_valid_q || state_q == RecEdges);
  a_desc_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      eng_pending_q |=> !eng_pending_q || $stable(
      start_desc_i
  ));
  a_abandon_in_window :
  assert property (@(posedge clk_i) disable iff (!rst_ni) abandon_i |-> eng_pending_q);
  a_drain_lost :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      state_q == RecDrain |-> abandoned_q && !src_lost_q && !held_valid_q);
  a_edge_in_window :
  assert property (@(posedge clk_i) disable iff (!rst_ni) edge_valid_i |-> eng_pending_q);
  a_lost_first :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      state_q == RecEdges && edge_valid_i && edge_i.done |-> edge_i.lost == LostNone);
  a_frame_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      space_flip |-> edge_i.row < start_desc_i.cfg.distance && edge_i.col < start_desc_i.cfg.distance);
  a_carry_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      carry_flip |-> edge_i.row <= YW'(RowsMax - 1) && edge_i.col < YW'(RowStride));
  // Latency and the late bit assume that now_i advances by one every cycle
  a_now_counts :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !idle_o |=> now_i == $past(now_i) + 1'b1);
`endif

endmodule
