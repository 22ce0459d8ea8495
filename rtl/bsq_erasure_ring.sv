// Erasure ring.
// Every round's 289-bit data-qubit erasure bitmap is packed back to back into
// one 64 x 192 register file, slot after slot at a pitch of 289 bits, so 42
// slots fit in 12 kbit. Ingress words are merged into a held word and written
// when the packer leaves it, which needs no write mask. A point query maps its
// round to a slot, and a layer scan walks the rows of one slot to build the
// erased-stabilizer bitmap of either basis, one data row a cycle.
module bsq_erasure_ring
  import bsq_pkg::*;
#(
    parameter type word_t   = ers_word_t,
    parameter type begin_t  = round_begin_t,
    parameter type query_t  = ers_query_t,
    parameter type answer_t = ers_answer_t
) (
    input  logic                    clk_i,
    input  logic                    rst_ni,
    input  logic                    begin_valid_i,
    input  begin_t                  begin_i,
    input  logic                    word_valid_i,
    input  word_t                   word_i,
    input  logic    [   RoundW-1:0] win_first_round_i,
    input  logic    [ ErsSlotW-1:0] win_first_slot_i,
    input  logic                    query_valid_i,
    input  query_t                  query_i,
    output answer_t                 answer_o,
    input  logic                    scan_start_i,
    input  logic                    scan_abort_i,
    input  logic    [ ErsSlotW-1:0] scan_slot_i,
    input  logic                    scan_basis_i,
    input  logic    [    DistW-1:0] scan_distance_i,
    output logic                    scan_busy_o,
    output logic    [FrameBits-1:0] erased_o,
    output logic                    clean_o
);

  localparam int unsigned Lines = 64;
  localparam int unsigned LineW = $clog2(Lines);
  localparam int unsigned Cols = 3;
  localparam int unsigned SlotBits = DataRowsMax * DataRowsMax;
  localparam int unsigned RowW = DataRowsMax;
  localparam int unsigned ChunkW = 2 * RowW;
  localparam int unsigned StepW = 5;

  // Start of every slot in the packed ring
  typedef struct packed {
    logic [LineW-1:0] line;
    logic [1:0]       col;
    logic [5:0]       offset;
  } ring_pos_t;

  typedef ring_pos_t [ErsDepth-1:0] pos_table_t;

  function automatic pos_table_t slot_starts();
    pos_table_t table_out;
    for (int unsigned slot = 0; slot < ErsDepth; slot++) begin
      int unsigned bit_pos = slot * SlotBits;
      int unsigned word = bit_pos / 64;
      table_out[slot].line = LineW'(word / Cols);
      table_out[slot].col = 2'(word % Cols);
      table_out[slot].offset = 6'(bit_pos % 64);
    end
    return table_out;
  endfunction

  localparam pos_table_t SlotStart = slot_starts();

  // Word step inside the ring: a column sum of 0 to 7 splits into lines and a column
  function automatic logic [1:0] line_step(logic [2:0] col_sum);
    if (col_sum >= 3'd6) return 2'd2;
    else if (col_sum >= 3'd3) return 2'd1;
    else return 2'd0;
  endfunction

  function automatic logic [1:0] col_rest(logic [2:0] col_sum);
    if (col_sum >= 3'd6) return 2'(col_sum - 3'd6);
    else if (col_sum >= 3'd3) return 2'(col_sum - 3'd3);
    else return col_sum[1:0];
  endfunction

  // RAM with a registered write stage. Each column enable is kept in two
  // flops with different reset values, so synthesis does not merge them and
  // no single driver reaches all 64 mask pins of a macro.
  localparam int unsigned MaskCopies = 2;
  localparam int unsigned MaskGroup = 64 / MaskCopies;

  logic               rd_en;
  logic [  LineW-1:0] rd_line;
  logic [Cols*64-1:0] rd_data;
  logic               wr_en;
  logic               stage_valid_q;
  logic [  LineW-1:0] stage_line_q;
  logic [       63:0] stage_word_q;
  logic [   Cols-1:0] stage_col_low_q;
  logic [   Cols-1:0] stage_col_high_q;
  logic [Cols*64-1:0] wr_mask;

  always_comb begin
    for (int col = 0; col < Cols; col++) begin
      wr_mask[col*64+:MaskGroup]           = {MaskGroup{stage_col_low_q[col]}};
      wr_mask[col*64+MaskGroup+:MaskGroup] = {MaskGroup{stage_col_high_q[col]}};
    end
  end

  bsq_ram_1r1w #(
      .Depth(Lines),
      .Width(Cols * 64)
  ) u_ram (
      .clk_i    (clk_i),
      .rd_en_i  (rd_en),
      .rd_addr_i(rd_line),
      .rd_data_o(rd_data),
      .wr_en_i  (wr_en),
      .wr_addr_i(stage_line_q),
      .wr_data_i({Cols{stage_word_q}}),
      .wr_mask_i(wr_mask)
  );

  // Present flag per slot, so a round without erasure reads as zero
  logic [ErsDepth-1:0] present_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      present_q <= '0;
    end else if (begin_valid_i) begin
      present_q[begin_i.ers_slot] <= begin_i.erasure;
    end
  end

  // Packer input stage
  logic                in_valid_q;
  logic                in_last_q;
  logic [ErsSlotW-1:0] in_slot_q;
  logic [ErsWordW-1:0] in_index_q;
  logic [  ChunkW-1:0] in_chunk_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) in_valid_q <= 1'b0;
    else in_valid_q <= word_valid_i;
  end

  always_ff @(posedge clk_i) begin
    if (word_valid_i) begin
      in_slot_q  <= word_i.slot;
      in_index_q <= word_i.index;
      in_last_q  <= int'(word_i.index) == DataWordsMax - 1;
      in_chunk_q <= {word_i.data[DataStride+:RowW], word_i.data[0+:RowW]};
    end
  end

  // Chunk position: word k of a round starts 34 k bits into its slot
  ring_pos_t             chunk_base;
  logic      [      8:0] chunk_bit;
  logic      [      2:0] chunk_col_sum;
  logic      [LineW-1:0] chunk_line;
  logic      [      1:0] chunk_col;
  logic      [      5:0] chunk_offset;
  logic      [LineW-1:0] next_line;
  logic      [      1:0] next_col;
  logic      [    127:0] chunk_wide;

  // The chunk is shifted smallest step first, so every level is only as
  // wide as the bits it can hold
  localparam int unsigned ChunkShift1W = ChunkW + 1;
  localparam int unsigned ChunkShift2W = ChunkW + 3;
  localparam int unsigned ChunkShift4W = ChunkW + 7;
  localparam int unsigned ChunkShift8W = ChunkW + 15;
  localparam int unsigned ChunkShift16W = ChunkW + 31;
  localparam int unsigned ChunkShift32W = ChunkW + 63;

  logic [ChunkW-1:0] chunk_base_bits;
  logic [ChunkShift1W-1:0] chunk_shift_1;
  logic [ChunkShift2W-1:0] chunk_shift_2;
  logic [ChunkShift4W-1:0] chunk_shift_4;
  logic [ChunkShift8W-1:0] chunk_shift_8;
  logic [ChunkShift16W-1:0] chunk_shift_16;
  logic [ChunkShift32W-1:0] chunk_shift_32;

  assign chunk_base = SlotStart[in_slot_q];
  assign chunk_bit = 9'(chunk_base.offset) + {in_index_q, 5'd0} + {4'd0, in_index_q, 1'b0};
  assign chunk_col_sum = 3'(chunk_base.col) + chunk_bit[8:6];
  assign chunk_line = chunk_base.line + LineW'(line_step(chunk_col_sum));
  assign chunk_col = col_rest(chunk_col_sum);
  assign chunk_offset = chunk_bit[5:0];
  assign chunk_base_bits = in_last_q ? ChunkW'(in_chunk_q[RowW-1:0]) : in_chunk_q;
  assign chunk_shift_1 = chunk_offset[0] ? {chunk_base_bits, 1'b0} : {1'b0, chunk_base_bits};
  assign chunk_shift_2 = chunk_offset[1] ? {chunk_shift_1, 2'b0} : {2'b0, chunk_shift_1};
  assign chunk_shift_4 = chunk_offset[2] ? {chunk_shift_2, 4'b0} : {4'b0, chunk_shift_2};
  assign chunk_shift_8 = chunk_offset[3] ? {chunk_shift_4, 8'b0} : {8'b0, chunk_shift_4};
  assign chunk_shift_16 = chunk_offset[4] ? {chunk_shift_8, 16'b0} : {16'b0, chunk_shift_8};
  assign chunk_shift_32 = chunk_offset[5] ? {chunk_shift_16, 32'b0} : {32'b0, chunk_shift_16};
  assign chunk_wide = 128'(chunk_shift_32);
  assign next_line = (chunk_col == 2'd2) ? chunk_line + 1'b1 : chunk_line;
  assign next_col = (chunk_col == 2'd2) ? 2'd0 : chunk_col + 1'b1;

  // Held word and the word it pushed out. A chunk merges into the held word
  // when it continues it, and starts a fresh one otherwise, because the bits
  // below it then belong to a slot whose rows beyond the distance nobody reads.
  logic             held_valid_q;
  logic             held_dirty_q;
  logic [LineW-1:0] held_line_q;
  logic [      1:0] held_col_q;
  logic [     63:0] held_q;
  logic             pend_dirty_q;
  logic [LineW-1:0] pend_line_q;
  logic [      1:0] pend_col_q;
  logic [     63:0] pend_q;
  logic             chunk_same;
  logic             chunk_splits;
  logic [     63:0] merged;
  logic             evict;
  logic             write_pend;
  logic             write_held;
  logic             query_guard_valid;
  logic [LineW-1:0] query_guard_line;

  assign chunk_same   = held_valid_q && held_line_q == chunk_line && held_col_q == chunk_col;
  // The last word of a round holds one row. Its empty upper half must not
  // reach into the next slot, or the held word would run ahead of the data.
  assign chunk_splits = in_last_q ? chunk_offset > 6'(64 - RowW) : chunk_offset > 6'(64 - ChunkW);
  assign merged       = (chunk_same ? held_q : '0) | chunk_wide[63:0];
  assign evict        = in_valid_q && (chunk_splits || (!chunk_same && held_dirty_q));

  // The write stage holds its word while a query reads a line of the same
  // slot, so the register file never sees a read and a write of one line in
  // a cycle. A slot spans at most three lines.
  logic [LineW-1:0] guard_gap;
  logic             stage_free;
  logic [      1:0] stage_col;

  assign guard_gap  = stage_line_q - query_guard_line;
  assign wr_en      = stage_valid_q && !(query_guard_valid && guard_gap <= LineW'(2));
  assign stage_free = !stage_valid_q || wr_en;
  assign write_pend = pend_dirty_q && stage_free;
  assign write_held = !write_pend && held_dirty_q && !evict && stage_free;
  assign stage_col  = write_pend ? pend_col_q : held_col_q;

  always_ff @(posedge clk_i) begin
    if (write_pend || write_held) stage_word_q <= write_pend ? pend_q : held_q;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_valid_q    <= 1'b0;
      stage_line_q     <= '0;
      stage_col_low_q  <= '0;
      stage_col_high_q <= '1;
    end else if (write_pend || write_held) begin
      stage_valid_q <= 1'b1;
      stage_line_q  <= write_pend ? pend_line_q : held_line_q;
      for (int col = 0; col < Cols; col++) begin
        stage_col_low_q[col]  <= stage_col == 2'(col);
        stage_col_high_q[col] <= stage_col == 2'(col);
      end
    end else if (wr_en) begin
      stage_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_valid_q <= 1'b0;
      held_dirty_q <= 1'b0;
      held_line_q  <= '0;
      held_col_q   <= '0;
      pend_dirty_q <= 1'b0;
      pend_line_q  <= '0;
      pend_col_q   <= '0;
    end else begin
      if (write_pend) pend_dirty_q <= 1'b0;
      if (write_held) held_dirty_q <= 1'b0;

      if (in_valid_q) begin
        if (chunk_splits) begin
          pend_dirty_q <= 1'b1;
          pend_line_q  <= chunk_line;
          pend_col_q   <= chunk_col;
          held_valid_q <= 1'b1;
          held_dirty_q <= 1'b1;
          held_line_q  <= next_line;
          held_col_q   <= next_col;
        end else begin
          if (!chunk_same && held_dirty_q) begin
            pend_dirty_q <= 1'b1;
            pend_line_q  <= held_line_q;
            pend_col_q   <= held_col_q;
          end
          held_valid_q <= 1'b1;
          held_dirty_q <= 1'b1;
          held_line_q  <= chunk_line;
          held_col_q   <= chunk_col;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (in_valid_q) begin
      if (chunk_splits) begin
        pend_q <= merged;
        held_q <= chunk_wide[127:64];
      end else begin
        if (!chunk_same && held_dirty_q) pend_q <= held_q;
        held_q <= merged;
      end
    end
  end

  assign clean_o = !in_valid_q && !held_dirty_q && !pend_dirty_q && !stage_valid_q;

  // Point query, stage 0: round to slot, data row and column to a bit offset
  logic [         5:0] query_gap;
  logic [  ErsSlotW:0] query_sum;
  logic [ErsSlotW-1:0] query_slot;
  logic [      YW-1:0] query_row;
  logic [      YW-1:0] query_col;
  logic [         8:0] query_offset;

  assign query_gap = query_i.round[5:0] - win_first_round_i[5:0];
  assign query_sum = {1'b0, win_first_slot_i} + (ErsSlotW + 1)'(query_gap);
  assign query_slot   = (query_sum >= (ErsSlotW + 1)'(ErsDepth)) ?
      ErsSlotW'(query_sum - (ErsSlotW + 1)'(ErsDepth)) : query_sum[ErsSlotW-1:0];
  assign query_row = query_i.basis ? query_i.col : query_i.row;
  assign query_col = query_i.basis ? query_i.row : query_i.col;
  assign query_offset = {query_row, 4'd0} + 9'(query_row) + 9'(query_col);

  logic            q1_valid_q;
  logic            q1_present_q;
  ring_pos_t       q1_base_q;
  logic      [8:0] q1_offset_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      q1_valid_q   <= 1'b0;
      q1_present_q <= 1'b0;
      q1_base_q    <= '0;
      q1_offset_q  <= '0;
    end else begin
      q1_valid_q <= query_valid_i;
      if (query_valid_i) begin
        q1_present_q <= present_q[query_slot];
        q1_base_q    <= SlotStart[query_slot];
        q1_offset_q  <= query_offset;
      end
    end
  end

  assign query_guard_valid = q1_valid_q;
  assign query_guard_line  = q1_base_q.line;

  // Stage 1: register-file read of the line holding the bit
  logic [      8:0] q1_bit;
  logic [      2:0] q1_col_sum;
  logic [LineW-1:0] q1_line;
  logic             q2_valid_q;
  logic             q2_present_q;
  logic [      1:0] q2_col_q;
  logic [      5:0] q2_bit_q;

  assign q1_bit     = 9'(q1_base_q.offset) + q1_offset_q;
  assign q1_col_sum = 3'(q1_base_q.col) + q1_bit[8:6];
  assign q1_line    = q1_base_q.line + LineW'(line_step(q1_col_sum));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      q2_valid_q   <= 1'b0;
      q2_present_q <= 1'b0;
      q2_col_q     <= '0;
      q2_bit_q     <= '0;
    end else begin
      q2_valid_q <= q1_valid_q;
      if (q1_valid_q) begin
        q2_present_q <= q1_present_q;
        q2_col_q     <= col_rest(q1_col_sum);
        q2_bit_q     <= q1_bit[5:0];
      end
    end
  end

  // Stage 2: the answer is one select after the register-file output
  logic [63:0] q2_word;

  assign q2_word = rd_data[q2_col_q*64+:64];

  always_comb begin
    answer_o     = '0;
    answer_o.hit = q2_valid_q && q2_present_q && q2_word[q2_bit_q];
  end

  // Layer scan: a window of two ring words, one data row taken a cycle
  logic                 scan_q;
  logic                 scan_basis_q;
  logic [    DistW-1:0] scan_distance_q;
  logic [    StepW-1:0] step_q;
  logic [    LineW-1:0] fetch_line_q;
  logic [          1:0] fetch_col_q;
  logic                 fetch_wait_q;
  logic [          1:0] fetch_col_wait_q;
  logic [         63:0] lo_q;
  logic [         63:0] hi_q;
  logic                 lo_valid_q;
  logic                 hi_valid_q;
  logic [          5:0] row_offset_q;
  logic [     RowW-1:0] prev_row_q;
  logic [     RowW-1:0] col_mask_q;
  logic [FrameBits-1:0] erased_q;
  logic                 step;
  logic [          6:0] offset_sum;
  logic                 shift;
  logic [          1:0] words_held;
  logic                 fetch;
  logic                 fetch_blocked;
  logic [         63:0] fetch_word;
  logic [     RowW-1:0] row_bits;
  logic [     RowW-1:0] cur_row;
  logic [       RowW:0] row_pair;
  logic [     RowW+1:0] touch;
  logic                 last_step;
  logic                 prefetch;

  // The final step of a basis scan has no data row below it
  assign last_step = step_q == StepW'(scan_distance_q);
  assign step = scan_q && (last_step || (lo_valid_q && hi_valid_q));
  assign offset_sum = 7'(row_offset_q) + 7'(RowW);
  assign shift = step && !last_step && offset_sum[6];
  assign words_held = 2'(lo_valid_q) + 2'(hi_valid_q) + 2'(fetch_wait_q);

  // A fetch gives the read port to a query and waits for the packer to leave its line
  assign fetch_blocked = stage_valid_q && stage_line_q == fetch_line_q;
  // The word after the window is fetched one step before the shift that needs it
  assign prefetch = lo_valid_q && hi_valid_q && !fetch_wait_q && step && !shift &&
      offset_sum[5:0] >= 6'(64 - RowW);
  assign fetch = scan_q && !last_step && !fetch_blocked && !q1_valid_q &&
      (words_held < 2'd2 || (words_held == 2'd2 && shift) || prefetch);
  assign fetch_word = rd_data[fetch_col_wait_q*64+:64];

  assign rd_en = q1_valid_q || fetch;
  assign rd_line = q1_valid_q ? q1_line : fetch_line_q;

  // Row select as a shifter that keeps at each level only the bits a row
  // can still reach, largest shift first, so it stays small
  localparam int unsigned Shift32W = RowW + 31;
  localparam int unsigned Shift16W = RowW + 15;
  localparam int unsigned Shift8W = RowW + 7;
  localparam int unsigned Shift4W = RowW + 3;
  localparam int unsigned Shift2W = RowW + 1;
  localparam int unsigned ScanWindowW = 63 + RowW;

  logic [ScanWindowW-1:0] scan_window;
  logic [Shift32W-1:0] shifted_32;
  logic [Shift16W-1:0] shifted_16;
  logic [Shift8W-1:0] shifted_8;
  logic [Shift4W-1:0] shifted_4;
  logic [Shift2W-1:0] shifted_2;

  assign scan_window = {hi_q[RowW-2:0], lo_q};
  assign shifted_32 = row_offset_q[5] ? scan_window[32+:Shift32W] : scan_window[0+:Shift32W];
  assign shifted_16 = row_offset_q[4] ? shifted_32[16+:Shift16W] : shifted_32[0+:Shift16W];
  assign shifted_8 = row_offset_q[3] ? shifted_16[8+:Shift8W] : shifted_16[0+:Shift8W];
  assign shifted_4 = row_offset_q[2] ? shifted_8[4+:Shift4W] : shifted_8[0+:Shift4W];
  assign shifted_2 = row_offset_q[1] ? shifted_4[2+:Shift2W] : shifted_4[0+:Shift2W];
  assign row_bits = row_offset_q[0] ? shifted_2[1+:RowW] : shifted_2[0+:RowW];
  assign cur_row = (step_q < StepW'(scan_distance_q)) ? row_bits & col_mask_q : '0;

  // Data rows r-1 and r joined, then neighbouring columns joined: touch[j]
  // covers data columns j-1 and j.
  always_comb begin
    row_pair = {1'b0, prev_row_q | cur_row};
    touch    = {row_pair, 1'b0} | {1'b0, row_pair};
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      scan_q           <= 1'b0;
      scan_basis_q     <= 1'b0;
      scan_distance_q  <= '0;
      step_q           <= '0;
      fetch_line_q     <= '0;
      fetch_col_q      <= '0;
      fetch_wait_q     <= 1'b0;
      fetch_col_wait_q <= '0;
      lo_valid_q       <= 1'b0;
      hi_valid_q       <= 1'b0;
      row_offset_q     <= '0;
      prev_row_q       <= '0;
      col_mask_q       <= '0;
    end else if (scan_abort_i) begin
      scan_q       <= 1'b0;
      fetch_wait_q <= 1'b0;
    end else if (scan_start_i) begin
      scan_q          <= present_q[scan_slot_i];
      scan_basis_q    <= scan_basis_i;
      scan_distance_q <= scan_distance_i;
      step_q          <= '0;
      fetch_line_q    <= SlotStart[scan_slot_i].line;
      fetch_col_q     <= SlotStart[scan_slot_i].col;
      fetch_wait_q    <= 1'b0;
      lo_valid_q      <= 1'b0;
      hi_valid_q      <= 1'b0;
      row_offset_q    <= SlotStart[scan_slot_i].offset;
      prev_row_q      <= '0;
      col_mask_q      <= RowW'((RowW + 1)'(1) << scan_distance_i) - 1'b1;
    end else begin
      fetch_wait_q <= fetch;
      if (fetch) begin
        fetch_col_wait_q <= fetch_col_q;
        fetch_line_q     <= (fetch_col_q == 2'd2) ? fetch_line_q + 1'b1 : fetch_line_q;
        fetch_col_q      <= (fetch_col_q == 2'd2) ? 2'd0 : fetch_col_q + 1'b1;
      end

      // Landing word fills the low word first, and a shift moves it down
      if (shift) begin
        row_offset_q <= offset_sum[5:0];
        hi_valid_q   <= fetch_wait_q;
      end else begin
        if (step) row_offset_q <= offset_sum[5:0];
        if (fetch_wait_q) begin
          if (!lo_valid_q) lo_valid_q <= 1'b1;
          else hi_valid_q <= 1'b1;
        end
      end

      if (step) begin
        prev_row_q <= cur_row;
        step_q     <= step_q + 1'b1;
        if (last_step) scan_q <= 1'b0;
      end
    end
  end

  // Scan window words
  always_ff @(posedge clk_i) begin
    if (!scan_abort_i && !scan_start_i) begin
      if (shift) begin
        lo_q <= hi_q;
        if (fetch_wait_q) hi_q <= fetch_word;
      end else if (fetch_wait_q) begin
        if (!lo_valid_q) lo_q <= fetch_word;
        else hi_q <= fetch_word;
      end
    end
  end

  // Bitmap of the scanned basis. The X scan sets frame row r from data rows
  // r-1 and r; the Z scan sets frame column (r-1)/2 of the rows of the other
  // parity, because Z is the transpose.
  localparam int unsigned FrameCols = RowStride;

  logic [RowsMax-1:0]                row_hit;
  logic [RowsMax-1:0]                row_exists;
  logic [RowsMax-1:0]                x_row_set;
  logic [RowsMax-1:0]                z_row_touch;
  logic [        1:0][FrameCols-1:0] x_col_touch;
  logic [        1:0][FrameCols-1:0] z_col_set;

  for (genvar y = 0; y < RowsMax; y++) begin : g_row_sel
    assign row_hit[y] = step_q == StepW'(y);
  end

  assign row_exists = RowsMax'(((RowsMax + 1)'(1) << (scan_distance_q + 1'b1)) - 1'b1);

  // The set terms are decoded once per row and once per column parity, so
  // each bitmap bit costs one and-or gate. An X row parity p takes data
  // column 2x+2-p, and a Z column x of parity p is set at step 2x+2-p.
  for (genvar y = 0; y < RowsMax; y++) begin : g_row_terms
    assign x_row_set[y]   = step && !scan_basis_q && row_hit[y];
    assign z_row_touch[y] = touch[y] && row_exists[y];
  end

  for (genvar p = 0; p < 2; p++) begin : g_parity
    for (genvar x = 0; x < FrameCols; x++) begin : g_col_terms
      assign x_col_touch[p][x] = touch[2*x+2-p] && YW'(2 * x + 2 - p) < YW'(scan_distance_q);
      assign z_col_set[p][x] = step && scan_basis_q && step_q == StepW'(2 * x + 2 - p) &&
          YW'(2 * x + 2 - p) < YW'(scan_distance_q);
    end
  end

  // Each bit is set at most once in a scan, so the bitmap only accumulates
  logic [FrameBits-1:0] erased_set;

  always_comb begin
    for (int y = 0; y < RowsMax; y++) begin
      for (int x = 0; x < RowStride; x++) begin
        erased_set[y*RowStride+x] = (z_col_set[(y+1)%2][x] && z_row_touch[y]) ||
            (x_row_set[y] && x_col_touch[y%2][x]);
      end
    end
  end

  // The bitmap is cleared by every scan start before a layer can use it
  always_ff @(posedge clk_i) begin
    if (scan_start_i) erased_q <= '0;
    else erased_q <= erased_q | erased_set;
  end

  assign scan_busy_o = scan_q;
  assign erased_o    = erased_q;

  // Unused fields
  logic unused;
  assign unused = ^{begin_i.round, begin_i.slot, query_i.round[RoundW-1:6], win_first_round_i[RoundW-1:6], touch[RowW+1],
                    chunk_bit[8:6]};

`ifndef SYNTHESIS
  // Packing fits and the order of words in a round
  logic [ErsWordW-1:0] last_index_q;
  logic                last_seen_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_index_q <= '0;
      last_seen_q  <= 1'b0;
    end else begin
      if (begin_valid_i) last_seen_q <= 1'b0;
      if (word_valid_i) begin
        last_index_q <= word_i.index;
        last_seen_q  <= 1'b1;
      end
    end
  end

  initial begin
    assert (ErsDepth * SlotBits <= Lines * Cols * 64)
    else $fatal(1, "bsq_erasure_ring: the slots do not fit the register file");
  end

  a_word_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      word_valid_i |-> (last_seen_q ? word_i.index == last_index_q + 1'b1 : word_i.index == '0));
  a_word_slot :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      word_valid_i |-> int'(word_i.slot) < ErsDepth && int'(word_i.index) < DataWordsMax);
  a_begin_slot :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      begin_valid_i |-> int'(begin_i.ers_slot) < ErsDepth);
  a_held_flushed :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      in_valid_q && chunk_splits && !chunk_same |-> !held_dirty_q);
  a_pend_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni) evict |-> !pend_dirty_q || write_pend);
  a_no_read_write_clash :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(rd_en && wr_en && rd_line == stage_line_q));
  a_scan_idle_start :
  assert property (@(posedge clk_i) disable iff (!rst_ni) scan_start_i |-> !scan_q);
  a_scan_distance :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      scan_start_i |-> scan_distance_i <= DistW'(DistMax) && scan_distance_i >= DistW'(3));
`endif

endmodule
