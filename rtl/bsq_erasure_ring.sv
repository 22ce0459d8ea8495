// Erasure ring.
// Every round's 289-bit data-qubit bitmap sits in three 64 x 64 register
// files. Rows and columns 0 to 15 form four 8 x 8 tiles of one word each, and
// row 16 and column 16 share an edge word with the other slot of the pair, so
// a pair of slots fills nine words, word w in bank w mod 3 at line 3p + w/3.
// A data row of either basis frame is then two tile words in two banks plus
// the edge word, which the window store reads once a layer. Line 63 of bank 0
// holds one flag a slot that says the round has erasure words.
module bsq_erasure_ring
  import bsq_pkg::*;
#(
    parameter type word_t   = ers_word_t,
    parameter type begin_t  = round_begin_t,
    parameter type query_t  = ers_query_t,
    parameter type answer_t = ers_answer_t
) (
    input  logic                      clk_i,
    input  logic                      rst_ni,
    input  logic                      begin_valid_i,
    input  begin_t                    begin_i,
    input  logic                      word_valid_i,
    input  word_t                     word_i,
    input  logic    [     RoundW-1:0] win_first_round_i,
    input  logic    [   ErsSlotW-1:0] win_first_slot_i,
    input  logic                      query_valid_i,
    input  query_t                    query_i,
    output answer_t                   answer_o,
    input  logic    [   ErsSlotW-1:0] scan_slot_i,
    input  logic                      scan_basis_i,
    input  logic    [      DistW-1:0] scan_distance_i,
    input  logic                      flag_read_i,
    input  logic    [   ErsSlotW-1:0] flag_slot_i,
    output logic                      flag_free_o,
    output logic                      flag_o,
    input  logic                      edge_read_i,
    output logic                      edge_free_o,
    input  logic                      row_read_i,
    input  logic                      row_half_i,
    input  logic    [         YW-1:0] row_i,
    output logic                      row_free_o,
    output logic    [DataRowsMax-1:0] row_o
);

  localparam int unsigned Banks = 3;
  localparam int unsigned Lines = 64;
  localparam int unsigned LineW = $clog2(Lines);
  localparam int unsigned HalfW = 32;
  localparam int unsigned TileRows = 8;
  localparam int unsigned EdgeWord = 8;
  localparam int unsigned FlagLine = Lines - 1;
  localparam int unsigned CornerLine = Lines - 1;
  localparam int unsigned CornerWord = 9;
  localparam int unsigned Edge = DataRowsMax - 1;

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

  function automatic logic [LineW-1:0] word_addr(logic [ErsSlotW-2:0] pair, logic [3:0] word);
    return pair_line(pair) + LineW'(word_line(word));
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

  // Every read lands through one bank select and one bit select
  logic [        63:0] land_word;
  logic                land_bit;

  // Ingress word: rows 2k and 2k+1 fill quarter k mod 4 of a left and a
  // right tile, and row 16 goes to the edge word with column 16 of the rows
  // before it. A right tile keeps quarter q at position q xor 1, so both
  // tiles take their quarter from one data bus shared by all banks.
  logic [ErsSlotW-2:0] in_pair;
  logic                in_odd;
  logic                in_edge;
  logic [         1:0] in_quarter;
  logic [        15:0] in_left;
  logic [        15:0] in_right;
  logic [   HalfW-1:0] in_half;
  logic [        15:0] column_q;

  assign in_pair    = word_i.slot[ErsSlotW-1:1];
  assign in_odd     = word_i.slot[0];
  assign in_edge    = word_i.index[3];
  assign in_quarter = word_i.index[1:0];
  assign in_left    = {word_i.data[DataStride+:TileRows], word_i.data[0+:TileRows]};
  assign in_right   = {word_i.data[DataStride+TileRows+:TileRows], word_i.data[TileRows+:TileRows]};
  assign in_half    = {column_q, word_i.data[15:0]};

  always_ff @(posedge clk_i) begin
    if (word_valid_i && !in_edge) begin
      column_q[{word_i.index[2:0], 1'b0}] <= word_i.data[Edge];
      column_q[{word_i.index[2:0], 1'b1}] <= word_i.data[DataStride+Edge];
    end
  end

  // Slot clear. A round without erasure words zeroes its tiles in the two
  // cycles after its begin, and an odd slot writes its pair's edge word in
  // the third, before any word of the next round can arrive.
  logic                clear_a_q;
  logic                clear_b_q;
  logic                flush_q;
  logic [ErsSlotW-1:0] clear_slot_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      clear_a_q    <= 1'b0;
      clear_b_q    <= 1'b0;
      flush_q      <= 1'b0;
      clear_slot_q <= '0;
    end else begin
      clear_a_q <= begin_valid_i && !begin_i.erasure;
      clear_b_q <= clear_a_q;
      flush_q   <= clear_b_q ? clear_slot_q[0] : begin_valid_i && begin_i.erasure && begin_i.ers_slot[0];
      if (begin_valid_i) clear_slot_q <= begin_i.ers_slot;
    end
  end

  // The even slot's edge half waits in the tail register, and the odd slot
  // writes the whole edge word with it, once after its begin and again with
  // row 16. So no edge word is ever written in halves while a read takes the
  // other half. Reads of the even half take the tail while it is pending and
  // in every cycle that writes the edge word.
  logic [   HalfW-1:0] tail_q;
  logic                tail_pending_q;
  logic [ErsSlotW-2:0] tail_pair_q;
  logic                odd_edge;

  assign odd_edge = word_valid_i && in_edge && in_odd;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tail_q         <= '0;
      tail_pending_q <= 1'b0;
      tail_pair_q    <= '0;
    end else begin
      if (flush_q) tail_pending_q <= 1'b0;
      if (begin_valid_i && !begin_i.ers_slot[0]) begin
        tail_pending_q <= 1'b1;
        tail_pair_q    <= begin_i.ers_slot[ErsSlotW-1:1];
        tail_q         <= '0;
      end
      if (word_valid_i && in_edge && !in_odd) tail_q <= in_half;
    end
  end

  // Row 16, column 16 has no room in the pair, so the corners of all slots
  // share line 63 of bank 1, a bit a slot. A corner write waits in the
  // pending register for a cycle in which no other write uses the bus and no
  // query reads that line, and a read of the pending slot takes the register.
  logic                corner_pending_q;
  logic [ErsSlotW-1:0] corner_slot_q;
  logic                corner_value_q;
  logic                corner_write;
  logic                other_write;
  logic                query_on_corner;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      corner_pending_q <= 1'b0;
    end else if (word_valid_i && in_edge || clear_a_q) begin
      corner_pending_q <= 1'b1;
    end else if (corner_write) begin
      corner_pending_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (word_valid_i && in_edge) begin
      corner_slot_q  <= word_i.slot;
      corner_value_q <= word_i.data[Edge];
    end else if (clear_a_q) begin
      corner_slot_q  <= clear_slot_q;
      corner_value_q <= 1'b0;
    end
  end

  // Bank writes: an ingress word, a clear cycle, an edge flush or a flag
  logic [ErsSlotW-2:0]      clear_pair;
  logic [        63:0]      bus;
  logic [   Banks-1:0][3:0] quarters;
  logic                     flag_write;

  assign clear_pair   = clear_slot_q[ErsSlotW-1:1];
  assign flag_write   = begin_valid_i && !clear_a_q && !clear_b_q && !flush_q;
  assign other_write  = word_valid_i || flush_q || clear_a_q || clear_b_q || begin_valid_i;
  assign corner_write = corner_pending_q && !other_write && !query_on_corner;

  // Every write of a cycle lies in one pair, so its three lines are worked
  // out once and each bank takes one of them or line 63
  localparam logic [1:0] TopLine = 2'd3;

  logic                     tile_write;
  logic                     edge_write;
  logic [         1:0]      tile_code;
  logic [         3:0]      quarter_one;
  logic [         3:0]      quarter_other;
  logic [ErsSlotW-2:0]      write_pair;
  logic [   LineW-1:0]      write_base;
  logic [   Banks-1:0][1:0] write_offset;

  assign tile_write = word_valid_i && !in_edge;
  assign edge_write = odd_edge || flush_q;
  assign tile_code = {in_odd, word_i.index[2]};
  assign quarter_one = 4'b0001 << in_quarter;
  assign quarter_other = 4'b0001 << (in_quarter ^ 2'd1);
  assign write_pair = word_valid_i ? in_pair : clear_pair;
  assign write_base = pair_line(write_pair);

  always_comb begin
    wr_en = '0;
    write_offset = '0;
    quarters = '1;
    bus = '0;

    if (tile_write) begin
      bus = in_quarter[0] ? {in_left, in_right, in_left, in_right} :
          {in_right, in_left, in_right, in_left};
      quarters = '0;
      unique case (tile_code)
        2'd0: begin
          wr_en = 3'b011;
          write_offset = '{2'd0, 2'd0, 2'd0};
          quarters[0] = quarter_one;
          quarters[1] = quarter_other;
        end
        2'd1: begin
          wr_en = 3'b101;
          write_offset = '{2'd0, 2'd0, 2'd1};
          quarters[2] = quarter_one;
          quarters[0] = quarter_other;
        end
        2'd2: begin
          wr_en = 3'b110;
          write_offset = '{2'd1, 2'd1, 2'd0};
          quarters[1] = quarter_one;
          quarters[2] = quarter_other;
        end
        default: begin
          wr_en = 3'b011;
          write_offset = '{2'd0, 2'd2, 2'd2};
          quarters[0] = quarter_one;
          quarters[1] = quarter_other;
        end
      endcase
    end else if (edge_write) begin
      bus = {odd_edge ? in_half : '0, tail_q};
      wr_en = 3'b100;
      write_offset = '{2'd2, 2'd0, 2'd0};
    end else if (clear_a_q) begin
      // Even slot: words 0 to 2, then word 3. Odd slot: words 4 to 6, then 7.
      wr_en = 3'b111;
      write_offset = clear_slot_q[0] ? '{2'd1, 2'd1, 2'd2} : '{2'd0, 2'd0, 2'd0};
    end else if (clear_b_q) begin
      wr_en = clear_slot_q[0] ? 3'b010 : 3'b001;
      write_offset = clear_slot_q[0] ? '{2'd0, 2'd2, 2'd0} : '{2'd0, 2'd0, 2'd1};
    end else if (flag_write) begin
      bus = {64{begin_i.erasure}};
      wr_en = 3'b001;
      write_offset = '{2'd0, 2'd0, TopLine};
    end else if (corner_write) begin
      bus = {64{corner_value_q}};
      wr_en = 3'b010;
      write_offset = '{2'd0, TopLine, 2'd0};
    end

    for (int bank = 0; bank < int'(Banks); bank++) begin
      wr_line[bank] = (write_offset[bank] == TopLine) ? LineW'(FlagLine) :
          write_base + LineW'(write_offset[bank]);
      wr_data[bank] = bus;
      for (int q = 0; q < 4; q++) wr_mask[bank][16*q+:16] = {16{quarters[bank][q]}};
    end
    if (flag_write) wr_mask[0] = 64'd1 << begin_i.ers_slot;
    if (corner_write) wr_mask[1] = 64'd1 << corner_slot_q;
  end

  // Point query, stage 0: round to slot, qubit to its word and bit
  logic [         5:0] query_gap;
  logic [  ErsSlotW:0] query_sum;
  logic [ErsSlotW-1:0] query_slot;
  logic [      YW-1:0] query_row;
  logic [      YW-1:0] query_col;
  logic                query_edge;
  logic                query_corner;
  logic [         3:0] query_word;
  logic [         5:0] query_offset;

  assign query_gap = query_i.round[5:0] - win_first_round_i[5:0];
  assign query_sum = {1'b0, win_first_slot_i} + (ErsSlotW + 1)'(query_gap);
  assign query_slot = (query_sum >= (ErsSlotW + 1)'(ErsDepth)) ?
      ErsSlotW'(query_sum - (ErsSlotW + 1)'(ErsDepth)) : query_sum[ErsSlotW-1:0];
  assign query_row = query_i.basis ? query_i.col : query_i.row;
  assign query_col = query_i.basis ? query_i.row : query_i.col;
  assign query_edge = query_row[4] || query_col[4];
  assign query_corner = query_row[4] && query_col[4];
  assign query_word = query_corner ? 4'(CornerWord) : query_edge ? 4'(EdgeWord) :
      {1'b0, query_slot[0], query_row[3], query_col[3]};
  assign query_offset = query_corner ? query_slot : query_edge ?
      {query_slot[0], query_col[4], query_col[4] ? query_row[3:0] : query_col[3:0]} :
      {query_row[2:0] ^ {1'b0, query_col[3], 1'b0}, query_col[2:0]};

  logic                q1_valid_q;
  logic [ErsSlotW-1:0] q1_slot_q;
  logic [         3:0] q1_word_q;
  logic [         5:0] q1_offset_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) q1_valid_q <= 1'b0;
    else q1_valid_q <= query_valid_i;
  end

  always_ff @(posedge clk_i) begin
    if (query_valid_i) begin
      q1_slot_q   <= query_slot;
      q1_word_q   <= query_word;
      q1_offset_q <= query_offset;
    end
  end

  // Stage 1: read the word holding the bit
  logic [         1:0] q1_bank;
  logic [   LineW-1:0] q1_line;
  logic [ErsSlotW-2:0] q1_pair;
  logic                q1_corner;
  logic                q1_tail;
  logic                q1_forward;
  logic                q1_forward_bit;
  logic                q1_clash;

  assign q1_pair = q1_slot_q[ErsSlotW-1:1];
  assign q1_corner = q1_word_q == 4'(CornerWord);
  assign q1_bank = q1_corner ? 2'd1 : word_bank(q1_word_q);
  assign q1_line = q1_corner ? LineW'(CornerLine) : word_addr(q1_pair, q1_word_q);
  assign query_on_corner = q1_valid_q && q1_corner;
  assign q1_tail = q1_word_q == 4'(EdgeWord) && !q1_offset_q[5] &&
      ((tail_pending_q && q1_pair == tail_pair_q) || (wr_en[2] && wr_line[2] == q1_line));
  assign q1_forward = q1_tail || (q1_corner && corner_pending_q && corner_slot_q == q1_slot_q);
  assign q1_forward_bit = q1_tail ? tail_q[q1_offset_q[4:0]] : corner_value_q;

  // A write to the word being read leaves the register-file output undefined.
  // Apart from the edge word's even half, which the tail gives, that only
  // happens to a window the ring guard has abandoned, and we answer 0 so
  // that the answer is at least defined.
  assign q1_clash = wr_en[q1_bank] && wr_line[q1_bank] == q1_line && !q1_forward;

  logic q2_valid_q;
  logic q2_forward_q;
  logic q2_forward_bit_q;
  logic q2_clash_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) q2_valid_q <= 1'b0;
    else q2_valid_q <= q1_valid_q;
  end

  always_ff @(posedge clk_i) begin
    if (q1_valid_q) begin
      q2_forward_q     <= q1_forward;
      q2_forward_bit_q <= q1_forward_bit;
      q2_clash_q       <= q1_clash;
    end
  end

  // Stage 2: the answer is a bit select after the register-file output
  always_comb begin
    answer_o = '0;
    answer_o.hit = q2_valid_q && (q2_forward_q ? q2_forward_bit_q : !q2_clash_q && land_bit);
  end

  // Layer reads of the store. Each waits for a cycle without a query and
  // without a write to its bank, so all reads land through one bank select.
  // A data row takes two reads, the left or upper tile first.
  logic [ErsSlotW-2:0] scan_pair;
  logic                scan_odd;
  logic [         3:0] row_word;
  logic                row_edge;
  logic                row_tiles;
  logic                row_corner_read;

  assign scan_pair = scan_slot_i[ErsSlotW-1:1];
  assign scan_odd = scan_slot_i[0];
  assign row_edge = row_i[4];
  assign row_tiles = row_read_i && !row_edge;
  assign row_corner_read = row_read_i && row_edge && !row_half_i;

  // X reads tiles (r/8, 0) and (r/8, 1), Z tiles (0, r/8) and (1, r/8)
  assign row_word = scan_basis_i ? {1'b0, scan_odd, row_half_i, row_i[3]} :
      {1'b0, scan_odd, row_i[3], row_half_i};

  assign flag_free_o = !q1_valid_q && !wr_en[0];
  assign edge_free_o = !q1_valid_q && !wr_en[2];
  assign row_free_o = row_edge ? row_half_i || (!q1_valid_q && !wr_en[1]) :
      !q1_valid_q && !wr_en[word_bank(
      row_word
  )];

  always_comb begin
    rd_en = '0;
    for (int bank = 0; bank < int'(Banks); bank++) rd_line[bank] = q1_line;
    if (q1_valid_q) rd_en[q1_bank] = 1'b1;
    if (flag_read_i) begin
      rd_en[0]   = 1'b1;
      rd_line[0] = LineW'(FlagLine);
    end
    if (edge_read_i) begin
      rd_en[2]   = 1'b1;
      rd_line[2] = word_addr(scan_pair, 4'(EdgeWord));
    end
    if (row_tiles) begin
      rd_en[word_bank(row_word)]   = 1'b1;
      rd_line[word_bank(row_word)] = word_addr(scan_pair, row_word);
    end
    if (row_corner_read) begin
      rd_en[1]   = 1'b1;
      rd_line[1] = LineW'(CornerLine);
    end
  end

  // Landing of the reads: the query's word, the edge word or a tile
  logic [         1:0] land_bank_q;
  logic [         5:0] land_select_q;
  logic                edge_land_q;
  logic                edge_forward_q;
  logic                edge_odd_q;
  logic                row_land_q;
  logic                row_half_q;
  logic                row_corner_q;
  logic [   HalfW-1:0] edge_q;
  logic [      YW-1:0] row_q;
  logic [TileRows-1:0] part_q;
  logic [TileRows-1:0] part;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      edge_land_q <= 1'b0;
      row_land_q  <= 1'b0;
    end else begin
      edge_land_q <= edge_read_i;
      row_land_q  <= row_read_i;
    end
  end

  always_ff @(posedge clk_i) begin
    land_bank_q <= row_tiles ? word_bank(
        row_word
    ) : row_corner_read ? 2'd1 : edge_read_i ? 2'd2 : flag_read_i ? 2'd0 : q1_bank;
    land_select_q <= q1_valid_q ? q1_offset_q : flag_read_i ? flag_slot_i : scan_slot_i;
    if (edge_read_i) begin
      edge_forward_q <= tail_pending_q && !scan_odd && scan_pair == tail_pair_q;
      edge_odd_q     <= scan_odd;
    end
    if (edge_land_q) begin
      edge_q <= edge_forward_q ? tail_q : edge_odd_q ? land_word[HalfW+:HalfW] : land_word[0+:HalfW];
    end
    if (row_read_i) begin
      row_half_q <= row_half_i;
      row_q      <= row_i;
    end
    if (row_land_q && !row_half_q) begin
      part_q <= part;
      row_corner_q <= (corner_pending_q && corner_slot_q == scan_slot_i) ? corner_value_q : land_bit;
    end
  end

  assign land_word = rd_data[land_bank_q];
  assign land_bit = land_word[land_select_q];
  assign flag_o = land_bit;

  // Data row r of the frame: X takes row r of the two tiles, Z column r,
  // and the edge word gives row 16 and column 16. A right tile keeps its
  // quarters swapped in pairs.
  logic [DataRowsMax-1:0] row_bits;
  logic [DataRowsMax-1:0] col_ok;

  always_comb begin
    for (int i = 0; i < int'(TileRows); i++) begin
      part[i] = scan_basis_i ? land_word[{3'(i) ^ {1'b0, row_q[3], 1'b0}, row_q[2:0]}] :
          land_word[{row_q[2:0] ^ {1'b0, row_half_q, 1'b0}, 3'(i)}];
    end
    if (row_q[4]) begin
      row_bits = {row_corner_q, scan_basis_i ? edge_q[31:16] : edge_q[15:0]};
    end else begin
      row_bits = {
        scan_basis_i ? edge_q[{1'b0, row_q[3:0]}] : edge_q[{1'b1, row_q[3:0]}], part, part_q
      };
    end
    for (int c = 0; c < int'(DataRowsMax); c++) col_ok[c] = DistW'(c) < scan_distance_i;
  end

  assign row_o = row_bits & col_ok;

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
    assert ((ErsDepth / 2) * 3 <= FlagLine && ErsDepth % 2 == 0 && ErsDepth <= 64)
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
      (clear_a_q || clear_b_q) |-> !word_valid_i && !begin_valid_i && !flush_q);
  a_begin_alone :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(begin_valid_i && word_valid_i));
  a_odd_after_even :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      odd_edge |-> !tail_pending_q || tail_pair_q == in_pair);
  a_flag_alone :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      begin_valid_i |-> !clear_a_q && !clear_b_q && !flush_q && !word_valid_i);
  a_flush_alone :
  assert property (@(posedge clk_i) disable iff (!rst_ni) flush_q |-> !word_valid_i && !clear_a_q);
  a_flag_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni) flag_read_i |-> flag_free_o);
  a_edge_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni) edge_read_i |-> edge_free_o);
  a_row_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni) row_read_i |-> row_free_o);
  a_one_scan_read :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(
      {edge_read_i, row_read_i, flag_read_i}
  ));
  a_corner_kept :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (word_valid_i && in_edge || clear_a_q) |-> !corner_pending_q);
`endif

endmodule
