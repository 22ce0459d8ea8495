// Erasure ring.
// Every round's 289-bit data-qubit bitmap sits in three 64 x 64 register
// files that take their own addresses. Slots 2j and 2j+1 share the nine words
// of pair j, word w in bank w mod 3 at line 3j + w/3. Columns 0 to 15 of data
// row r fill bits 16r to 16r+15 of the slot and column 16 of all rows follows
// at bit 272 + r, so an ingress word of two rows fills one half word and a
// layer scan takes six rows from one half turn of two banks.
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
    input  logic                    scan_blank_i,
    input  logic    [ ErsSlotW-1:0] scan_slot_i,
    input  logic                    scan_basis_i,
    input  logic    [    DistW-1:0] scan_distance_i,
    output logic                    scan_busy_o,
    output logic    [FrameBits-1:0] erased_o,
    output logic                    clean_o
);

  localparam int unsigned Banks = 3;
  localparam int unsigned Lines = 64;
  localparam int unsigned LineW = $clog2(Lines);
  localparam int unsigned RowW = DataRowsMax;
  localparam int unsigned HalfRowW = RowW - 1;
  localparam int unsigned HalfW = 32;
  localparam int unsigned SlotBits = RowW * RowW - 1;
  localparam int unsigned EdgeBase = RowW * HalfRowW;
  localparam int unsigned StepRows = 6;
  localparam int unsigned BlockW = StepRows * HalfRowW;
  localparam int unsigned Steps = 3;
  localparam int unsigned FrameCols = RowStride;

  typedef logic [Banks-1:0] bank_set_t;
  typedef logic [Banks-1:0][LineW-1:0] bank_lines_t;

  // Word w of a pair: bank w mod 3, line offset w / 3
  function automatic logic [1:0] word_bank(logic [3:0] word);
    unique case (word)
      4'd0, 4'd3, 4'd6: return 2'd0;
      4'd1, 4'd4, 4'd7: return 2'd1;
      default: return 2'd2;
    endcase
  endfunction

  function automatic logic [1:0] word_line(logic [3:0] word);
    if (word >= 4'd6) return 2'd2;
    else if (word >= 4'd3) return 2'd1;
    else return 2'd0;
  endfunction

  function automatic logic [LineW-1:0] pair_line(logic [ErsSlotW-2:0] pair);
    return LineW'({1'b0, pair}) + LineW'({pair, 1'b0});
  endfunction

  // Register files
  bank_set_t                     rd_en;
  bank_lines_t                   rd_line;
  logic        [Banks-1:0][63:0] rd_data;
  bank_set_t                     wr_en;
  bank_lines_t                   wr_line;
  logic        [Banks-1:0][63:0] wr_data;
  logic        [Banks-1:0][63:0] wr_mask;

  for (genvar bank = 0; bank < Banks; bank++) begin : g_bank
    bsq_ram_1r1w #(
        .Depth(Lines),
        .Width(64),
        .Macro(1'b1)
    ) u_ram (
        .clk_i    (clk_i),
        .rd_en_i  (rd_en[bank]),
        .rd_addr_i(rd_line[bank]),
        .rd_data_o(rd_data[bank]),
        .wr_en_i  (wr_en[bank]),
        .wr_addr_i(wr_line[bank]),
        .wr_data_i(wr_data[bank]),
        .wr_mask_i(wr_mask[bank])
    );
  end

  // Ingress word stage: columns 0 to 15 of rows 2k and 2k+1, and column 16
  logic                in_valid_q;
  logic [ErsSlotW-1:0] in_slot_q;
  logic [ErsWordW-1:0] in_index_q;
  logic [   HalfW-1:0] in_half_q;
  logic [         1:0] in_edge_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) in_valid_q <= 1'b0;
    else in_valid_q <= word_valid_i;
  end

  // Idle cycles load zeros, so a clear writes zeros with no gate of its own
  always_ff @(posedge clk_i) begin
    in_slot_q  <= word_i.slot;
    in_index_q <= word_valid_i ? word_i.index : '0;
    in_half_q  <= word_valid_i ? {word_i.data[DataStride+:HalfRowW], word_i.data[0+:HalfRowW]} : '0;
    in_edge_q  <= {word_i.data[DataStride+HalfRowW], word_i.data[HalfRowW]};
  end

  // Mask halves of each bank come straight from flops, which keeps each
  // driver at 32 macro pins. They are decoded from the arriving word, and an
  // idle cycle, which a clear always is, leaves them whole.
  logic [Banks-1:0] mask_low_q;
  logic [Banks-1:0] mask_high_q;
  logic [      3:0] next_word;
  logic [      1:0] next_bank;
  logic             next_upper;
  logic             next_whole;

  assign next_word = word_i.slot[0] ? 4'd4 + 4'((word_i.index + 1'b1) >> 1) : 4'(word_i.index >> 1);
  assign next_bank = word_bank(next_word);
  assign next_upper = word_i.index[0] ^ word_i.slot[0];
  assign next_whole = word_i.slot[0] && word_i.index == '0;

  always_ff @(posedge clk_i) begin
    for (int bank = 0; bank < int'(Banks); bank++) begin
      mask_low_q[bank]  <= !word_valid_i || (next_bank == 2'(bank) && (!next_upper || next_whole));
      mask_high_q[bank] <= !word_valid_i || (next_bank == 2'(bank) && (next_upper || next_whole));
    end
  end

  // Column 16 of rows 0 to 15 is gathered two bits a word and goes out with
  // row 16, the last word of a round at d = 17
  logic [HalfRowW-1:0] edge_q;

  always_ff @(posedge clk_i) begin
    if (in_valid_q) edge_q <= {in_edge_q, edge_q[HalfRowW-1:2]};
  end

  // Slot clear. A round without erasure words zeroes its slot in two cycles
  // right after its begin, before any word of the next round can arrive.
  logic                clear_a_q;
  logic                clear_b_q;
  logic [ErsSlotW-1:0] clear_slot_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      clear_a_q    <= 1'b0;
      clear_b_q    <= 1'b0;
      clear_slot_q <= '0;
    end else begin
      clear_a_q <= begin_valid_i && !begin_i.erasure;
      clear_b_q <= clear_a_q;
      if (begin_valid_i) clear_slot_q <= begin_i.ers_slot;
    end
  end

  // Write op: one ingress word or one clear cycle. Word k of the even slot
  // fills half k mod 2 of pair word k/2, and of the odd slot half (k+1) mod 2
  // of word 4 + (k+1)/2.
  logic [ErsSlotW-1:0] op_slot;
  logic                op_odd;
  logic                op_last;
  logic [         3:0] op_word;
  logic [   HalfW-1:0] op_half;
  logic                tail_load;
  logic                flush;
  logic [   LineW-1:0] op_line;

  assign op_slot = in_valid_q ? in_slot_q : clear_slot_q;
  assign op_odd  = op_slot[0];
  assign op_last = int'(in_index_q) == DataWordsMax - 1;
  assign op_word = op_odd ? 4'd4 + 4'((in_index_q + 1'b1) >> 1) : 4'(in_index_q >> 1);
  assign op_half = op_last ? {edge_q, in_half_q[HalfRowW-1:0]} : in_half_q;
  assign op_line = pair_line(op_slot[ErsSlotW-1:1]);

  // The even slot's last half word shares word 4 with the head of the odd
  // slot. We keep it in the tail register and write the whole word with the
  // odd slot's first word or clear, so no word is ever written in halves
  // while a query reads the other half. Until then reads take the tail.
  logic [   HalfW-1:0] tail_q;
  logic                tail_pending_q;
  logic [ErsSlotW-2:0] tail_pair_q;

  assign tail_load = in_valid_q && !op_odd && op_last;
  assign flush = op_odd && ((in_valid_q && in_index_q == '0) || clear_a_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tail_q         <= '0;
      tail_pending_q <= 1'b0;
      tail_pair_q    <= '0;
    end else begin
      if (flush) tail_pending_q <= 1'b0;
      if (begin_valid_i && !begin_i.ers_slot[0]) begin
        tail_pending_q <= 1'b1;
        tail_pair_q    <= begin_i.ers_slot[ErsSlotW-1:1];
        if (!begin_i.erasure) tail_q <= '0;
      end
      if (tail_load) tail_q <= op_half;
    end
  end

  // Bank ports
  always_comb begin
    for (int bank = 0; bank < int'(Banks); bank++) begin
      wr_en[bank]   = 1'b0;
      wr_line[bank] = op_line + LineW'(word_line(op_word));
      wr_data[bank] = {op_half, op_half};
      wr_mask[bank] = {{HalfW{mask_high_q[bank]}}, {HalfW{mask_low_q[bank]}}};
    end

    if (in_valid_q) begin
      wr_en[word_bank(op_word)] = !tail_load;
    end else if (clear_a_q || clear_b_q) begin
      // Even slot: words 0 to 2, then word 3. Odd slot: words 4 to 6, then 7 and 8.
      if (!op_odd) begin
        wr_en = clear_a_q ? 3'b111 : 3'b001;
        for (int bank = 0; bank < int'(Banks); bank++) wr_line[bank] = op_line + LineW'(clear_b_q);
      end else begin
        wr_en      = clear_a_q ? 3'b111 : 3'b110;
        wr_line[0] = op_line + LineW'(2);
        wr_line[1] = op_line + LineW'(clear_a_q ? 1 : 2);
        wr_line[2] = op_line + LineW'(clear_a_q ? 1 : 2);
      end
    end

    if (flush) wr_data[1][HalfW-1:0] = tail_q;
  end

  // Row 16, column 16 has no room in the pair, so it sits in flops
  logic [ErsDepth-1:0] corner_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      corner_q <= '0;
    end else if (in_valid_q && op_last) begin
      corner_q[op_slot] <= in_edge_q[0];
    end else if (clear_a_q) begin
      corner_q[op_slot] <= 1'b0;
    end
  end

  assign clean_o = !in_valid_q && !clear_a_q && !clear_b_q;

  // Point query, stage 0: round to slot, qubit to its bit in the slot
  logic [         5:0] query_gap;
  logic [  ErsSlotW:0] query_sum;
  logic [ErsSlotW-1:0] query_slot;
  logic [      YW-1:0] query_row;
  logic [      YW-1:0] query_col;
  logic [         8:0] query_bit;

  assign query_gap = query_i.round[5:0] - win_first_round_i[5:0];
  assign query_sum = {1'b0, win_first_slot_i} + (ErsSlotW + 1)'(query_gap);
  assign query_slot = (query_sum >= (ErsSlotW + 1)'(ErsDepth)) ?
      ErsSlotW'(query_sum - (ErsSlotW + 1)'(ErsDepth)) : query_sum[ErsSlotW-1:0];
  assign query_row = query_i.basis ? query_i.col : query_i.row;
  assign query_col = query_i.basis ? query_i.row : query_i.col;
  assign query_bit = query_col[4] ? 9'(EdgeBase) + 9'(query_row) : {query_row, query_col[3:0]};

  logic                q1_valid_q;
  logic [ErsSlotW-1:0] q1_slot_q;
  logic [         8:0] q1_bit_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      q1_valid_q <= 1'b0;
      q1_slot_q  <= '0;
      q1_bit_q   <= '0;
    end else begin
      q1_valid_q <= query_valid_i;
      if (query_valid_i) begin
        q1_slot_q <= query_slot;
        q1_bit_q  <= query_bit;
      end
    end
  end

  // Stage 1: read the word holding the bit
  logic [      9:0] q1_pos;
  logic [      3:0] q1_word;
  logic [      1:0] q1_bank;
  logic [LineW-1:0] q1_line;
  logic             q1_corner;
  logic             q1_forward;
  logic             q1_clash;
  logic             q1_clash_bit;

  assign q1_pos = 10'(q1_bit_q) + (q1_slot_q[0] ? 10'(SlotBits) : 10'd0);
  assign q1_word = q1_pos[9:6];
  assign q1_bank = word_bank(q1_word);
  assign q1_line = pair_line(q1_slot_q[ErsSlotW-1:1]) + LineW'(word_line(q1_word));
  assign q1_corner = int'(q1_bit_q) == SlotBits;
  assign q1_forward = tail_pending_q && !q1_slot_q[0] &&
      q1_slot_q[ErsSlotW-1:1] == tail_pair_q && q1_word == 4'd4;

  // A write to the word being read leaves the register-file output undefined.
  // That only happens to a window the ring guard has abandoned, and we then
  // answer with the bit written, or 0 outside the mask, so the answer is at
  // least defined.
  assign q1_clash = wr_en[q1_bank] && wr_line[q1_bank] == q1_line && !q1_forward;
  assign q1_clash_bit = (q1_pos[5] ? mask_high_q[q1_bank] : mask_low_q[q1_bank]) &&
      ((flush && !q1_pos[5]) ? tail_q[q1_pos[4:0]] : op_half[q1_pos[4:0]]);

  logic       q2_valid_q;
  logic       q2_corner_q;
  logic       q2_forward_q;
  logic       q2_clash_q;
  logic       q2_clash_bit_q;
  logic       q2_corner_bit_q;
  logic [1:0] q2_bank_q;
  logic [5:0] q2_offset_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      q2_valid_q      <= 1'b0;
      q2_corner_q     <= 1'b0;
      q2_forward_q    <= 1'b0;
      q2_clash_q      <= 1'b0;
      q2_clash_bit_q  <= 1'b0;
      q2_corner_bit_q <= 1'b0;
      q2_bank_q       <= '0;
      q2_offset_q     <= '0;
    end else begin
      q2_valid_q <= q1_valid_q;
      if (q1_valid_q) begin
        q2_corner_q     <= q1_corner;
        q2_forward_q    <= q1_forward;
        q2_clash_q      <= q1_clash;
        q2_clash_bit_q  <= q1_clash_bit;
        q2_corner_bit_q <= corner_q[q1_slot_q];
        q2_bank_q       <= q1_bank;
        q2_offset_q     <= q1_pos[5:0];
      end
    end
  end

  // Stage 2: the answer is a bit select after the register-file output
  logic [63:0] q2_word;

  assign q2_word = rd_data[q2_bank_q];

  always_comb begin
    answer_o = '0;
    answer_o.hit = q2_valid_q && (q2_corner_q ? q2_corner_bit_q :
        q2_forward_q ? tail_q[q2_offset_q[4:0]] : q2_clash_q ? q2_clash_bit_q : q2_word[q2_offset_q]);
  end

  // Layer scan: step p reads slot bits 96p to 96p+95, which are six rows or,
  // in step 2, rows 12 to 16 and column 16. They sit in one line of banks
  // 0 and 1, or half a turn on in banks 1 and 2. A step waits while the query
  // or a write holds one of its banks.
  logic                     scan_q;
  logic      [         1:0] issue_step_q;
  logic                     data_valid_q;
  logic      [         1:0] data_step_q;
  logic                     scan_odd_q;
  logic      [   LineW-1:0] scan_line_q;
  logic      [ErsSlotW-1:0] scan_slot_q;
  logic                     scan_basis_q;
  logic                     scan_blank_q;
  logic      [   DistW-1:0] scan_distance_q;
  logic                     scan_forward_q;
  logic      [HalfRowW-1:0] prev_row_q;
  logic                     issue_turn;
  logic      [         1:0] issue_offset;
  bank_set_t                step_banks;
  bank_set_t                query_banks;
  logic                     issue;

  // Line offsets: even slot 0, 0, 1; odd slot 1, 2, 2
  assign issue_turn   = scan_odd_q ^ issue_step_q[0];
  assign issue_offset = scan_odd_q ? (issue_step_q == '0 ? 2'd1 : 2'd2) : 2'(issue_step_q[1]);
  assign step_banks   = issue_turn ? 3'b110 : 3'b011;

  for (genvar bank = 0; bank < Banks; bank++) begin : g_query_bank
    assign query_banks[bank] = q1_valid_q && q1_bank == 2'(bank);
  end

  assign issue = scan_q && (step_banks & (query_banks | wr_en)) == '0;

  logic [LineW-1:0] scan_read_line;

  assign scan_read_line = scan_line_q + LineW'(issue_offset);

  for (genvar bank = 0; bank < Banks; bank++) begin : g_read
    assign rd_en[bank]   = query_banks[bank] || (issue && step_banks[bank]);
    assign rd_line[bank] = query_banks[bank] ? q1_line : scan_read_line;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      scan_q          <= 1'b0;
      issue_step_q    <= '0;
      data_valid_q    <= 1'b0;
      data_step_q     <= '0;
      scan_odd_q      <= 1'b0;
      scan_line_q     <= '0;
      scan_slot_q     <= '0;
      scan_basis_q    <= 1'b0;
      scan_blank_q    <= 1'b0;
      scan_distance_q <= '0;
      scan_forward_q  <= 1'b0;
    end else if (scan_abort_i) begin
      scan_q       <= 1'b0;
      data_valid_q <= 1'b0;
    end else begin
      data_valid_q <= issue;
      if (issue) begin
        data_step_q  <= issue_step_q;
        issue_step_q <= issue_step_q + 1'b1;
        if (issue_step_q == 2'(Steps - 1)) scan_q <= 1'b0;
        scan_forward_q <= tail_pending_q && !scan_odd_q && issue_step_q == 2'(Steps - 1) &&
            scan_slot_q[ErsSlotW-1:1] == tail_pair_q;
      end
      if (scan_start_i) begin
        scan_q          <= 1'b1;
        issue_step_q    <= '0;
        scan_odd_q      <= scan_slot_i[0];
        scan_line_q     <= pair_line(scan_slot_i[ErsSlotW-1:1]);
        scan_slot_q     <= scan_slot_i;
        scan_basis_q    <= scan_basis_i;
        scan_blank_q    <= scan_blank_i;
        scan_distance_q <= scan_distance_i;
      end
    end
  end

  // Rows of the step. Word 4 of an even slot comes from the tail register
  // while the tail is not yet written.
  logic [Banks*64-1:0] scan_words;
  logic [  BlockW-1:0] block;
  logic                last_step;

  always_comb begin
    scan_words = {rd_data[2], rd_data[1], rd_data[0]};
    if (scan_forward_q) scan_words[64+:HalfW] = tail_q;
  end

  assign block = (scan_odd_q ^ data_step_q[0]) ? scan_words[BlockW+:BlockW] : scan_words[0+:BlockW];
  assign last_step = data_step_q == 2'(Steps - 1);

  // Touch sums: pair i joins data rows 6p+i-1 and 6p+i, and touch[i][j]
  // covers columns j-1 and j of the pair, columns 0 to 15 only
  logic [StepRows-1:0][HalfRowW-1:0] row;
  logic [StepRows-1:0][HalfRowW-1:0] row_pair;
  logic [StepRows-1:0][    RowW-1:0] touch;

  always_comb begin
    for (int i = 0; i < int'(StepRows); i++) row[i] = block[i*HalfRowW+:HalfRowW];
    if (last_step) row[StepRows-1] = '0;
    for (int i = 0; i < int'(StepRows); i++) begin
      row_pair[i] = row[i] | ((i == 0) ? (data_step_q == '0 ? '0 : prev_row_q) : row[i-1]);
      touch[i] = {row_pair[i], 1'b0} | {1'b0, row_pair[i]};
    end
  end

  always_ff @(posedge clk_i) begin
    if (data_valid_q) prev_row_q <= row[StepRows-1];
  end

  // X uses touch[i][j] with j of the parity of i, Z the others, so each sum
  // is masked once for its own basis. Stabilizer (y, x) exists for
  // x < (d-1)/2. X rows past d see stale rows of a longer distance, and Z
  // pairs s >= d belong to no stabilizer. A blank scan masks all.
  logic [ StepRows-1:0][5:0] step_row;
  logic [ StepRows-1:0]      x_row_ok;
  logic [ StepRows-1:0]      z_row_ok;
  logic [FrameCols-1:0]      x_col_ok;

  for (genvar i = 0; i < StepRows; i++) begin : g_row_ok
    assign step_row[i] = 6'(StepRows * data_step_q) + 6'(i);
    assign x_row_ok[i] = !scan_blank_q && !scan_basis_q && step_row[i] <= 6'(scan_distance_q);
    assign z_row_ok[i] = !scan_blank_q && scan_basis_q && step_row[i] < 6'(scan_distance_q);
  end

  for (genvar x = 0; x < FrameCols; x++) begin : g_col_ok
    assign x_col_ok[x] = DistW'(2 * x + 3) <= scan_distance_q;
  end

  logic [StepRows-1:0][RowW-1:0] hit;

  for (genvar i = 0; i < StepRows; i++) begin : g_hit
    for (genvar j = 0; j < RowW; j++) begin : g_col
      if (j % 2 == i % 2) begin : g_x
        if (j + i % 2 >= 2) begin : g_used
          assign hit[i][j] = touch[i][j] && x_row_ok[i] && x_col_ok[(j-2+i%2)/2];
        end else begin : g_unused
          assign hit[i][j] = 1'b0;
        end
      end else begin : g_z
        assign hit[i][j] = touch[i][j] && z_row_ok[i];
      end
    end
  end

  // Column 16 arrives in the last step, and only d = 17 has it. Its pairs
  // complete X column 7 of the even rows and Z rows 16 and 17.
  logic [RowW-1:0] edge_col;
  logic [RowW-1:0] edge_pair;
  logic            edge_x;
  logic            edge_z;

  assign edge_col = {corner_q[scan_slot_q], block[BlockW-HalfRowW+:HalfRowW]};
  assign edge_pair = edge_col | {edge_col[RowW-2:0], 1'b0};
  assign edge_x = data_valid_q && last_step && x_row_ok[0] && int'(scan_distance_q) == DistMax;
  assign edge_z = data_valid_q && last_step && z_row_ok[0] && int'(scan_distance_q) == DistMax;

  // Bitmap. X row y is written at step y/6 from pair y mod 6, column 2x+2-p.
  // Z (the transpose) bit (y, x) pairs data rows s-1 and s with
  // s = 2x+2-p, p = (y+1) mod 2, and is written at step s/6 from column y.
  logic [FrameBits-1:0] erased_q;

  for (genvar y = 0; y < RowsMax; y++) begin : g_erased_row
    for (genvar x = 0; x < FrameCols; x++) begin : g_erased_col
      localparam int unsigned XStep = y / StepRows;
      localparam int unsigned XPair = y % StepRows;
      localparam int unsigned XCol = 2 * x + 2 - y % 2;
      localparam int unsigned ZRow = 2 * x + 2 - (y + 1) % 2;
      localparam int unsigned ZStep = ZRow / StepRows;
      localparam int unsigned ZPair = ZRow % StepRows;

      logic own;
      logic set;
      logic extra;

      assign own = data_valid_q && data_step_q == 2'(scan_basis_q ? ZStep : XStep);
      assign set = hit[XPair][XCol] || ((y < int'(RowW)) ? hit[ZPair][y%RowW] : 1'b0);

      logic x_extra;
      logic z_extra;

      assign x_extra = (XCol == RowW - 1) ? edge_x && edge_pair[y%RowW] : 1'b0;
      assign z_extra = (y >= int'(RowW) - 1) ? edge_z && edge_pair[ZRow] : 1'b0;
      assign extra   = x_extra || z_extra;

      always_ff @(posedge clk_i) begin
        if (own) erased_q[y*RowStride+x] <= set || extra;
        else if (extra) erased_q[y*RowStride+x] <= 1'b1;
      end
    end
  end

  assign scan_busy_o = scan_q || data_valid_q;
  assign erased_o    = erased_q;

  // Unused fields
  logic unused;
  assign unused = ^{begin_i.round, begin_i.slot, query_i.round[RoundW-1:6],
                    win_first_round_i[RoundW-1:6]};

`ifndef SYNTHESIS
  // Order of the words of a round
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
    assert ((ErsDepth / 2) * 3 <= Lines && ErsDepth % 2 == 0 && 2 * SlotBits == 9 * 64)
    else $fatal(1, "bsq_erasure_ring: the slots do not fit the register files");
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
  a_clear_alone :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (clear_a_q || clear_b_q) |-> !in_valid_q && !word_valid_i && !begin_valid_i);
  a_mask_match :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      in_valid_q && !tail_load |->
      mask_high_q[word_bank(
      op_word
  )] == (in_index_q[0] ^ op_odd || flush) && mask_low_q[word_bank(
      op_word
  )] == (!(in_index_q[0] ^ op_odd) || flush));
  a_clear_masks :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      clear_a_q || clear_b_q |-> &{mask_low_q, mask_high_q});
  a_flush_pair :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      flush && tail_pending_q |-> tail_pair_q == op_slot[ErsSlotW-1:1]);
  a_tail_flushed :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      begin_valid_i && !begin_i.ers_slot[0] |-> !tail_pending_q ||
      tail_pair_q == begin_i.ers_slot[ErsSlotW-1:1]);
  a_scan_no_clash :
  assert property (@(posedge clk_i) disable iff (!rst_ni) issue |-> (step_banks & wr_en) == '0);
  a_scan_idle_start :
  assert property (@(posedge clk_i) disable iff (!rst_ni) scan_start_i |-> !scan_busy_o);
  a_scan_distance :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      scan_start_i |-> scan_distance_i <= DistW'(DistMax) && scan_distance_i >= DistW'(3));
`endif

endmodule
