// Syndrome ingress: AXI4-Stream sink, decompressor, session sequencing and round output.
// Beats wait in a short elastic buffer and are decoded one word a cycle. The
// sequencer checks each packet against the session state and takes it in
// steps (begin, event, erasure and readout words, end), each in a cycle in
// which the port it drives is free. We also keep the running raw frame of the
// session basis and fold the readout words into it, which gives the closed
// final layer.
module bsq_ingress
  import bsq_pkg::*;
#(
    parameter cfg_t Cfg = CfgDefault,
    parameter type sess_t = bsq_pkg::sess_cfg_t,
    parameter type begin_t = bsq_pkg::round_begin_t,
    parameter type word_t = bsq_pkg::ev_word_t,
    parameter type ers_word_t = bsq_pkg::ers_word_t,
    parameter type round_t = bsq_pkg::round_evt_t,
    parameter type stat_t = bsq_pkg::event_t
) (
    input  logic                   clk_i,
    input  logic                   rst_ni,
    input  logic                   init_done_i,
    input  logic      [ TimeW-1:0] now_i,
    input  sess_t                  reg_cfg_i,
    input  logic                   s_tvalid_i,
    output logic                   s_tready_o,
    input  logic      [      63:0] s_tdata_i,
    input  logic                   s_tlast_i,
    input  logic      [TuserW-1:0] s_tuser_i,
    output logic                   begin_valid_o,
    input  logic                   begin_ready_i,
    output begin_t                 begin_o,
    output logic                   word_valid_o,
    input  logic                   word_ready_i,
    output word_t                  word_o,
    output logic                   ers_word_valid_o,
    output ers_word_t              ers_word_o,
    output logic                   round_valid_o,
    input  logic                   round_ready_i,
    output round_t                 round_o,
    output logic                   session_open_o,
    output stat_t                  event_o
);

  localparam int unsigned FramePad = FrameWords * 64;

  // Elastic buffer
  logic               head_one;
  logic               head_two;
  logic  [      63:0] head0_data;
  logic               head0_last;
  logic  [      63:0] head1_data;
  logic               head1_last;
  logic  [       1:0] pop;
  logic  [TuserW-1:0] packet_user;
  sess_t              packet_cfg;
  logic  [ TimeW-1:0] packet_arrival;
  logic               packet_pop;
  logic               stall;
  logic               cmd_valid;

  bsq_ingress_buffer #(
      .sess_t(sess_t)
  ) u_buffer (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .init_done_i     (init_done_i),
      .now_i           (now_i),
      .reg_cfg_i       (reg_cfg_i),
      .s_tvalid_i      (s_tvalid_i),
      .s_tready_o      (s_tready_o),
      .s_tdata_i       (s_tdata_i),
      .s_tlast_i       (s_tlast_i),
      .s_tuser_i       (s_tuser_i),
      .stall_o         (stall),
      .head_one_o      (head_one),
      .head_two_o      (head_two),
      .head0_data_o    (head0_data),
      .head0_last_o    (head0_last),
      .head1_data_o    (head1_data),
      .head1_last_o    (head1_last),
      .pop_i           (pop),
      .packet_user_o   (packet_user),
      .packet_cfg_o    (packet_cfg),
      .packet_start_i  (cmd_valid),
      .packet_arrival_o(packet_arrival),
      .packet_pop_i    (packet_pop)
  );

  // Decompressor
  logic        first_valid;
  logic        cmd_skip;
  logic [ 3:0] cmd_words;
  logic        item_valid;
  logic        item_ready;
  logic        item_has_word;
  logic [63:0] item_word;
  logic        item_end;

  bsq_ingress_unpack u_unpack (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .head_one_i     (head_one),
      .head_two_i     (head_two),
      .head0_data_i   (head0_data),
      .head0_last_i   (head0_last),
      .head1_data_i   (head1_data),
      .head1_last_i   (head1_last),
      .pop_o          (pop),
      .first_valid_o  (first_valid),
      .cmd_valid_i    (cmd_valid),
      .cmd_skip_i     (cmd_skip),
      .cmd_words_i    (cmd_words),
      .item_valid_o   (item_valid),
      .item_ready_i   (item_ready),
      .item_has_word_o(item_has_word),
      .item_word_o    (item_word),
      .item_end_o     (item_end)
  );

  // Steps of a packet, each taken in one cycle once its output is free
  typedef enum logic [2:0] {
    StepBegin,
    StepEvent,
    StepErasure,
    StepReadout,
    StepFinal,
    StepEnd
  } step_kind_e;

  typedef enum logic [2:0] {
    SessIdle,
    SessOpen,
    SessWait,
    SessRefusedOpen,
    SessRefusedWait
  } sess_state_e;

  typedef enum logic [2:0] {
    SeqStart,
    SeqParse,
    SeqWaitEnd,
    SeqDrop,
    SeqZero,
    SeqFinal,
    SeqEnd
  } seq_state_e;

  typedef enum logic [1:0] {
    PhaseX,
    PhaseZ,
    PhaseErasure,
    PhaseReadout
  } phase_e;

  // Sequencer state
  sess_state_e             sess_state_q;
  sess_state_e             sess_state_d;
  sess_t                   sess_cfg_q;
  sess_t                   sess_cfg_d;
  logic                    sess_taint_q;
  logic                    sess_taint_d;
  seq_state_e              seq_q;
  seq_state_e              seq_d;
  phase_e                  phase_q;
  phase_e                  phase_d;
  logic        [      3:0] index_q;
  logic        [      3:0] index_d;
  logic        [      1:0] event_words_q;
  logic        [      1:0] event_words_d;
  logic        [      3:0] data_words_q;
  logic        [      3:0] data_words_d;
  logic                    pkt_readout_q;
  logic                    pkt_readout_d;
  logic                    pkt_erasure_q;
  logic                    pkt_erasure_d;
  logic                    pkt_last_q;
  logic                    pkt_last_d;
  logic                    pkt_tainted_q;
  logic                    pkt_tainted_d;
  logic                    pkt_zero_q;
  logic                    pkt_zero_d;
  logic                    end_seen_q;
  logic                    end_seen_d;
  logic        [TimeW-1:0] arrival_q;
  logic                    malformed_d;
  logic                    refused_d;

  // Step of this cycle
  step_kind_e              step_kind;
  logic                    step_basis;
  logic        [      3:0] step_index;
  logic                    step_start;
  logic                    step_go;
  logic                    step_free;

  // Output registers
  logic                    begin_valid_q;
  logic                    word_valid_q;
  logic                    ers_word_valid_q;
  logic                    round_valid_q;
  logic                    word_free;
  logic                    begin_free;
  logic                    end_free;

  // A step may drive a port in the cycle in which the port's previous
  // transfer is taken. A begin and an end also wait for the previous round
  // event to be taken, and words share one data register.
  logic                    begin_taken;
  logic                    word_taken;
  logic                    round_taken;

  assign begin_taken = !begin_valid_q || begin_ready_i;
  assign word_taken = !word_valid_q || word_ready_i;
  assign round_taken = !round_valid_q || round_ready_i;
  assign word_free = begin_taken && word_taken;
  assign begin_free = begin_taken && round_taken;
  assign end_free = begin_taken && word_taken && round_taken;

  always_comb begin
    unique case (step_kind)
      StepBegin: step_free = begin_free;
      StepEvent, StepErasure, StepFinal: step_free = word_free;
      StepEnd: step_free = end_free;
      default: step_free = begin_taken;
    endcase
  end

  // Packet classification
  logic             user_readout;
  logic             user_start;
  logic             user_last;
  logic             user_erasure;
  logic             refuse;
  logic [DistW-1:0] start_distance;
  logic [      1:0] start_event_words;
  logic [      3:0] start_data_words;

  assign user_readout = packet_user[TuserReadout];
  assign user_start = packet_user[TuserSessionStart];
  assign user_last = packet_user[TuserLastRound];
  assign user_erasure = packet_user[TuserErasure];
  assign refuse = 7'(packet_cfg.commit_len) + 7'(packet_cfg.buffer_len) > 7'(WindowSumMax);
  assign start_distance = (sess_state_q == SessIdle) ? packet_cfg.distance : sess_cfg_q.distance;

  // ceil((d+1)/8) event words a basis and ceil(d/2) data words, for odd d
  assign start_event_words = 2'((start_distance + DistW'(8)) >> 3);
  assign start_data_words = 4'((start_distance + DistW'(1)) >> 1);

  // Schedule position. Event words past ceil((d+1)/8) go out as zero fill, so
  // a ring slot never keeps rows of an older round with a larger distance.
  logic real_slot;
  logic slot_last;
  logic schedule_done;

  assign real_slot = (phase_q == PhaseX || phase_q == PhaseZ) ? index_q < 4'(event_words_q) : 1'b1;
  assign slot_last = (phase_q == PhaseZ) ? (!pkt_erasure_q && index_q == 4'(event_words_q) - 4'd1) :
      (phase_q == PhaseErasure || phase_q == PhaseReadout) ? index_q == data_words_q - 4'd1 : 1'b0;

  always_comb begin
    sess_state_d = sess_state_q;
    sess_cfg_d = sess_cfg_q;
    sess_taint_d = sess_taint_q;
    seq_d = seq_q;
    phase_d = phase_q;
    index_d = index_q;
    event_words_d = event_words_q;
    data_words_d = data_words_q;
    pkt_readout_d = pkt_readout_q;
    pkt_erasure_d = pkt_erasure_q;
    pkt_last_d = pkt_last_q;
    pkt_tainted_d = pkt_tainted_q;
    pkt_zero_d = pkt_zero_q;
    end_seen_d = end_seen_q;
    malformed_d = 1'b0;
    refused_d = 1'b0;
    cmd_valid = 1'b0;
    cmd_skip = 1'b0;
    cmd_words = '0;
    item_ready = 1'b0;
    step_go = 1'b0;
    step_kind = StepBegin;
    step_basis = 1'b0;
    step_index = '0;
    step_start = 1'b0;
    schedule_done = 1'b0;

    unique case (seq_q)
      SeqStart: begin
        if (first_valid && begin_free) begin
          cmd_valid = 1'b1;
          cmd_skip = 1'b1;
          seq_d = SeqDrop;
          pkt_readout_d = user_readout;
          pkt_erasure_d = user_erasure && !user_readout;
          pkt_last_d = user_last && !user_readout;
          pkt_tainted_d = 1'b0;
          pkt_zero_d = 1'b0;
          end_seen_d = 1'b0;
          phase_d = user_readout ? PhaseReadout : PhaseX;
          index_d = '0;
          event_words_d = start_event_words;
          data_words_d = start_data_words;

          unique case (sess_state_q)
            SessIdle: begin
              if (!user_readout && user_start) begin
                if (refuse) begin
                  refused_d = 1'b1;
                  sess_state_d = user_last ? SessRefusedWait : SessRefusedOpen;
                end else begin
                  sess_state_d = user_last ? SessWait : SessOpen;
                  sess_cfg_d = packet_cfg;
                  sess_taint_d = 1'b0;
                  cmd_skip = 1'b0;
                  step_go = 1'b1;
                  step_start = 1'b1;
                end
              end else begin
                malformed_d = 1'b1;
              end
            end
            SessOpen: begin
              if (!user_readout && !user_start) begin
                if (user_last) sess_state_d = SessWait;
                cmd_skip = 1'b0;
                step_go  = 1'b1;
              end else begin
                malformed_d  = 1'b1;
                sess_taint_d = 1'b1;
              end
            end
            SessWait: begin
              if (user_readout) begin
                // The readout closes the session even when it carries the
                // erasure bit, then as an all-zero tainted final layer.
                sess_state_d = SessIdle;
                step_go = 1'b1;
                if (user_erasure) begin
                  malformed_d = 1'b1;
                  sess_taint_d = 1'b1;
                  pkt_tainted_d = 1'b1;
                  pkt_zero_d = 1'b1;
                end else begin
                  cmd_skip = 1'b0;
                end
              end else begin
                malformed_d  = 1'b1;
                sess_taint_d = 1'b1;
              end
            end
            SessRefusedOpen: begin
              if (!user_readout && !user_start) begin
                if (user_last) sess_state_d = SessRefusedWait;
              end else begin
                malformed_d = 1'b1;
              end
            end
            SessRefusedWait: begin
              if (user_readout) begin
                sess_state_d = SessIdle;
                malformed_d  = user_erasure;
              end else begin
                malformed_d = 1'b1;
              end
            end
            default: sess_state_d = SessIdle;
          endcase

          if (!cmd_skip) seq_d = SeqParse;
          if (user_readout) cmd_words = start_data_words;
          else cmd_words = 4'({start_event_words, 1'b0}) + (user_erasure ? start_data_words : 4'd0);
        end
      end

      SeqParse: begin
        step_basis = phase_q == PhaseZ;
        step_index = index_q;
        step_kind = (phase_q == PhaseErasure) ? StepErasure :
            (phase_q == PhaseReadout) ? StepReadout : StepEvent;
        if (real_slot) begin
          item_ready = step_free;
          if (item_valid && step_free) begin
            if (item_has_word) begin
              step_go = 1'b1;
              if (slot_last) end_seen_d = item_end;
              schedule_done = slot_last && (phase_q == PhaseErasure || phase_q == PhaseReadout);
            end else begin
              malformed_d = 1'b1;
              sess_taint_d = 1'b1;
              pkt_tainted_d = 1'b1;
              seq_d = SeqZero;
              index_d = '0;
            end
          end
        end else if (step_free) begin
          step_go = 1'b1;
        end

        if (step_go) begin
          index_d = index_q + 1'b1;
          if ((phase_q == PhaseX || phase_q == PhaseZ) && index_q == 4'(FrameWords - 1)) begin
            index_d = '0;
            if (phase_q == PhaseX) phase_d = PhaseZ;
            else if (pkt_erasure_q) phase_d = PhaseErasure;
            else schedule_done = 1'b1;
          end
        end

        if (schedule_done) begin
          index_d = '0;
          if (!end_seen_d) seq_d = SeqWaitEnd;
          else if (pkt_readout_q) seq_d = SeqFinal;
          else seq_d = SeqEnd;
        end
      end

      SeqWaitEnd: begin
        item_ready = 1'b1;
        if (item_valid) begin
          malformed_d = 1'b1;
          sess_taint_d = 1'b1;
          pkt_tainted_d = 1'b1;
          seq_d = SeqZero;
          index_d = '0;
        end
      end

      SeqDrop: begin
        item_ready = 1'b1;
        if (item_valid) begin
          index_d = '0;
          seq_d   = pkt_zero_q ? SeqZero : SeqStart;
        end
      end

      SeqZero: begin
        step_kind = StepEvent;
        if (pkt_readout_q) begin
          step_basis = sess_cfg_q.basis;
          step_index = index_q;
        end else begin
          step_basis = index_q >= 4'(FrameWords);
          step_index = (index_q >= 4'(FrameWords)) ? index_q - 4'(FrameWords) : index_q;
        end
        if (step_free) begin
          step_go = 1'b1;
          index_d = index_q + 1'b1;
          if (index_q == (pkt_readout_q ? 4'(FrameWords - 1) : 4'(2 * FrameWords - 1))) begin
            seq_d = SeqEnd;
          end
        end
      end

      SeqFinal: begin
        step_kind  = StepFinal;
        step_basis = sess_cfg_q.basis;
        step_index = index_q;
        if (step_free) begin
          step_go = 1'b1;
          index_d = index_q + 1'b1;
          if (index_q == 4'(FrameWords - 1)) seq_d = SeqEnd;
        end
      end

      SeqEnd: begin
        step_kind = StepEnd;
        if (step_free) begin
          step_go = 1'b1;
          seq_d   = SeqStart;
        end
      end

      default: seq_d = SeqStart;
    endcase
  end

  // The buffer's packet entry is released with the TLAST beat
  assign packet_pop = item_valid && item_ready && item_end;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sess_state_q <= SessIdle;
      sess_cfg_q <= '0;
      sess_taint_q <= 1'b0;
      seq_q <= SeqStart;
      phase_q <= PhaseX;
      index_q <= '0;
      event_words_q <= '0;
      data_words_q <= '0;
      pkt_readout_q <= 1'b0;
      pkt_erasure_q <= 1'b0;
      pkt_last_q <= 1'b0;
      pkt_tainted_q <= 1'b0;
      pkt_zero_q <= 1'b0;
      end_seen_q <= 1'b0;
    end else begin
      sess_state_q <= sess_state_d;
      sess_cfg_q <= sess_cfg_d;
      sess_taint_q <= sess_taint_d;
      seq_q <= seq_d;
      phase_q <= phase_d;
      index_q <= index_d;
      event_words_q <= event_words_d;
      data_words_q <= data_words_d;
      pkt_readout_q <= pkt_readout_d;
      pkt_erasure_q <= pkt_erasure_d;
      pkt_last_q <= pkt_last_d;
      pkt_tainted_q <= pkt_tainted_d;
      pkt_zero_q <= pkt_zero_d;
      end_seen_q <= end_seen_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (packet_pop) arrival_q <= packet_arrival;
  end

  // Round context, set by a begin step. The session values, slots and flags
  // change only at a begin, which waits until the previous round event has
  // been taken, so the round event reads them in place.
  logic                 ctx_start_q;
  logic                 ctx_readout_q;
  logic                 ctx_erasure_q;
  logic [   RoundW-1:0] round_q;
  logic [    SlotW-1:0] slot_q;
  logic [ ErsSlotW-1:0] ers_slot_q;
  logic                 word_basis_q;
  logic [ ErsWordW-1:0] word_index_q;
  logic [FrameBits-1:0] raw_q;
  // The frame is padded to whole words so an event word lands by index. The
  // bits past the frame are never read, and synthesis drops them.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [ FramePad-1:0] raw_event;
  /* verilator lint_on UNUSEDSIGNAL */

  // Event word k keeps frame rows 8k + r up to row d and columns below (d-1)/2
  logic [          7:0] word_rows;
  logic [RowStride-1:0] word_cols;
  logic [         63:0] word_mask;

  always_comb begin
    for (int r = 0; r < 8; r++) begin
      word_rows[r] = {1'b0, step_index[1:0], 3'(r)} <= {1'b0, sess_cfg_q.distance};
    end
    for (int x = 0; x < int'(RowStride); x++) begin
      word_cols[x] = DistW'(x) < {1'b0, sess_cfg_q.distance[DistW-1:1]};
    end
    for (int r = 0; r < 8; r++) begin
      for (int x = 0; x < int'(RowStride); x++) begin
        word_mask[RowStride*r+x] = word_rows[r] && word_cols[x];
      end
    end
  end

  // Data-qubit words (erasure and readout) keep only the d by d grid
  logic [DataStride-1:0] col_mask;
  logic [     DistW-1:0] data_row;
  logic [          63:0] data_word;

  always_comb begin
    for (int c = 0; c < int'(DataStride); c++) col_mask[c] = c < int'(sess_cfg_q.distance);
  end

  assign data_row = {step_index, 1'b0};
  assign data_word = item_word & {
    (data_row + DistW'(1) < sess_cfg_q.distance) ? col_mask : '0,
    (data_row < sess_cfg_q.distance) ? col_mask : '0
  };

  // Readout folding
  logic                 readout_clear;
  logic                 readout_write;
  logic [         63:0] readout_data;
  logic [FrameBits-1:0] readout_share;
  logic                 readout_observable;

  bsq_ingress_readout u_readout (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .basis_i      (sess_cfg_q.basis),
      .clear_i      (readout_clear),
      .write_i      (readout_write),
      .write_index_i(step_index),
      .write_data_i (readout_data),
      .share_o      (readout_share),
      .observable_o (readout_observable)
  );

  // Word data of the step
  logic                event_valid;
  logic [        63:0] event_data;
  logic                force_zero;
  logic [   SlotW-1:0] slot_after;
  logic [ErsSlotW-1:0] ers_slot_after;

  assign event_valid = seq_q == SeqParse && real_slot;
  assign force_zero = ctx_start_q && step_basis != sess_cfg_q.basis;
  assign event_data = (force_zero || !event_valid) ? '0 : item_word & word_mask;
  assign slot_after = (slot_q == SlotW'(RingSlots - 1)) ? '0 : slot_q + 1'b1;
  assign ers_slot_after = (ers_slot_q == ErsSlotW'(ErsDepth - 1)) ? '0 : ers_slot_q + 1'b1;

  // Only a taken step of the session basis reaches the raw frame, so the
  // frame needs no enable.
  always_comb begin
    raw_event = '0;
    if (step_go && step_kind == StepEvent && step_basis == sess_cfg_q.basis) begin
      raw_event[64*step_index[1:0]+:64] = event_data;
    end
  end

  assign readout_clear = step_go && step_kind == StepBegin && pkt_readout_d;
  assign readout_write = step_go && step_kind == StepReadout;
  assign readout_data  = readout_write ? data_word : '0;

  // The round, slot and erasure slot count from all ones, so the first begin
  // after reset gives round 0 in slot 0.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ctx_start_q <= 1'b0;
      ctx_readout_q <= 1'b0;
      ctx_erasure_q <= 1'b0;
      round_q <= '1;
      slot_q <= SlotW'(RingSlots - 1);
      ers_slot_q <= ErsSlotW'(ErsDepth - 1);
      begin_valid_q <= 1'b0;
      word_valid_q <= 1'b0;
      word_basis_q <= 1'b0;
      word_index_q <= '0;
      ers_word_valid_q <= 1'b0;
      round_valid_q <= 1'b0;
    end else begin
      if (begin_valid_q && begin_ready_i) begin_valid_q <= 1'b0;
      if (word_valid_q && word_ready_i) word_valid_q <= 1'b0;
      if (round_valid_q && round_ready_i) round_valid_q <= 1'b0;
      ers_word_valid_q <= step_go && step_kind == StepErasure && Cfg.erasure;

      if (step_go) begin
        unique case (step_kind)
          StepBegin: begin
            ctx_start_q <= step_start;
            ctx_readout_q <= pkt_readout_d;
            ctx_erasure_q <= pkt_erasure_d && Cfg.erasure;
            round_q <= round_q + 1'b1;
            slot_q <= slot_after;
            ers_slot_q <= ers_slot_after;
            begin_valid_q <= 1'b1;
          end
          StepEvent: begin
            word_valid_q <= 1'b1;
            word_basis_q <= step_basis;
            word_index_q <= step_index;
          end
          StepErasure: word_index_q <= step_index;
          StepFinal: begin
            word_valid_q <= 1'b1;
            word_basis_q <= sess_cfg_q.basis;
            word_index_q <= step_index;
          end
          StepEnd: round_valid_q <= 1'b1;
          default: ;
        endcase
      end
    end
  end

  // Running raw frame of the session basis
  always_ff @(posedge clk_i) begin
    if (step_go && step_kind == StepBegin && step_start) raw_q <= '0;
    else raw_q <= raw_q ^ raw_event[FrameBits-1:0] ^ readout_share;
  end

  // Erasure words go to the store as they are decoded, with no ready
  logic [63:0] data_q;

  always_ff @(posedge clk_i) begin
    if (step_go) begin
      unique case (step_kind)
        StepEvent: data_q <= event_data;
        StepFinal: data_q <= word_mask & 64'(raw_q >> (64 * step_index[1:0]));
        StepErasure: data_q <= data_word;
        default: ;
      endcase
    end
  end

  always_comb begin
    begin_o = '0;
    begin_o.round = round_q;
    begin_o.slot = slot_q;
    begin_o.ers_slot = ers_slot_q;
    begin_o.erasure = ctx_erasure_q;
    word_o = '0;
    word_o.basis = word_basis_q;
    word_o.index = word_index_q[1:0];
    word_o.slot = slot_q;
    word_o.data = data_q;
    ers_word_o = '0;
    ers_word_o.slot = ers_slot_q;
    ers_word_o.index = word_index_q;
    ers_word_o.data = data_q;
    round_o = '0;
    round_o.round = round_q;
    round_o.slot = slot_q;
    round_o.ers_slot = ers_slot_q;
    round_o.erasure = ctx_erasure_q;
    round_o.readout = ctx_readout_q;
    round_o.session_start = ctx_start_q;
    round_o.last_round = pkt_last_q;
    round_o.tainted = pkt_tainted_q;
    round_o.session_tainted = sess_taint_q;
    round_o.erasure_lost = 1'b0;
    round_o.raw_observable = ctx_readout_q && !pkt_tainted_q && readout_observable;
    round_o.arrival = arrival_q;
    round_o.cfg = sess_cfg_q;
  end

  assign ers_word_valid_o = ers_word_valid_q;

  assign begin_valid_o = begin_valid_q;
  assign word_valid_o = word_valid_q;
  assign round_valid_o = round_valid_q;

  // Status and fault events
  logic malformed_q;
  logic refused_q;
  logic stall_q;
  logic open_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      malformed_q <= 1'b0;
      refused_q <= 1'b0;
      stall_q <= 1'b0;
      open_q <= 1'b0;
    end else begin
      malformed_q <= malformed_d;
      refused_q <= refused_d;
      stall_q <= stall;
      open_q <= sess_state_d == SessOpen || sess_state_d == SessWait;
    end
  end

  always_comb begin
    event_o = '0;
    event_o.fault_malformed = malformed_q;
    event_o.fault_refused = refused_q;
    event_o.ingress_stall = stall_q;
  end

  assign session_open_o = open_q;

  // Assertions
`ifndef SYNTHESIS
  property p_hold(logic valid, logic ready, logic [255:0] payload);
    @(posedge clk_i) disable iff (!rst_ni) valid && !ready |=> valid && $stable(
        payload
    );
  endproperty

  a_begin_hold :
  assert property (p_hold(begin_valid_o, begin_ready_i, 256'(begin_o)));
  a_word_hold :
  assert property (p_hold(word_valid_o, word_ready_i, 256'(word_o)));
  a_round_hold :
  assert property (p_hold(round_valid_o, round_ready_i, 256'(round_o)));

  // The same holds as single expressions, for formal tools without implication
  logic   word_stalled_q;
  logic   round_stalled_q;
  word_t  word_seen_q;
  round_t round_seen_q;

  always_ff @(posedge clk_i) begin
    word_stalled_q <= word_valid_o && !word_ready_i;
    round_stalled_q <= round_valid_o && !round_ready_i;
    word_seen_q <= word_o;
    round_seen_q <= round_o;
  end

  a_word_hold_expr :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !word_stalled_q || (word_valid_o && word_o == word_seen_q));
  a_round_hold_expr :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !round_stalled_q || (round_valid_o && round_o == round_seen_q));

  a_begin_before_words :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(begin_valid_o && word_valid_o));
  a_round_after_words :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(round_valid_o && (word_valid_o || ers_word_valid_o || begin_valid_o)));
  a_step_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !step_go || step_free);
  a_slot_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      32'(slot_q) < RingSlots && 32'(ers_slot_q) < ErsDepth);
  a_wait_end_is_long :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(seq_q == SeqWaitEnd && item_valid) || (item_end && !item_has_word));
  a_no_ready_in_reset :
  assert property (@(posedge clk_i) !rst_ni |-> !s_tready_o);
`endif

endmodule
