// Packed list of the growth engine on one or two 64-bit 1R1W banks, several
// entries a word written by lane mask. Each push goes straight to its slot in
// the tail word or the word after it, and the few that do not fit wait in a
// short buffer. The reader streams one or two entries a cycle up to a limit
// (always the tail for a live list) and can be rewound to the oldest entry not
// yet evaluated.
module bsq_growth_list #(
    parameter int unsigned EntryW = 21,
    parameter int unsigned Banks = 2,
    parameter int unsigned BankDepth = 64,
    parameter int unsigned MaxPush = 7,
    parameter int unsigned BufCap = 2,
    parameter int unsigned CountW = 11,
    // The client gives each push input its place in the group and the count
    parameter bit PosGiven = 1'b0,
    // The pushes of one group share the top TagW bits of their entries
    parameter bit SharedTag = 1'b0,
    parameter int unsigned TagW = 8,
    // The reader's limit is always the tail, for a list that takes no push
    // while it is read past the entries of the step
    parameter bit Live = 1'b0,
    // Entries the reader hands out a cycle, 1 or 2. With two, the next word
    // is read as soon as the head's word is in hand.
    parameter int unsigned OutLanes = 1,
    localparam int unsigned PerWord = 64 / EntryW,
    localparam int unsigned Words = Banks * BankDepth,
    localparam int unsigned WordW = $clog2(Words),
    localparam int unsigned AddrW = $clog2(BankDepth),
    localparam int unsigned LaneW = $clog2(PerWord)
) (
    input  logic                            clk_i,
    input  logic                            rst_ni,
    input  logic                            clear_i,
    // Push group
    input  logic [ MaxPush-1:0]             push_valid_i,
    input  logic [ MaxPush-1:0][EntryW-1:0] push_entry_i,
    input  logic [ MaxPush-1:0][       2:0] push_pos_i,
    input  logic [         3:0]             push_count_i,
    input  logic [    TagW-1:0]             push_tag_i,
    output logic                            push_idle_o,
    output logic                            push_room_o,
    // Reader
    input  logic                            run_i,
    input  logic                            start_i,
    input  logic [         1:0]             eval_i,
    input  logic                            rewind_i,
    output logic [OutLanes-1:0]             out_valid_o,
    input  logic [OutLanes-1:0]             out_take_i,
    output logic [OutLanes-1:0][EntryW-1:0] out_entry_o,
    output logic                            drained_o,
    output logic [  CountW-1:0]             step_count_o,
    // RAM banks
    output logic [   Banks-1:0]             ram_rd_en_o,
    output logic [   Banks-1:0][ AddrW-1:0] ram_rd_addr_o,
    input  logic [   Banks-1:0][      63:0] ram_rd_data_i,
    output logic [   Banks-1:0]             ram_wr_en_o,
    output logic [   Banks-1:0][ AddrW-1:0] ram_wr_addr_o,
    output logic [   Banks-1:0][      63:0] ram_wr_data_o,
    output logic [   Banks-1:0][      63:0] ram_wr_mask_o
);

  localparam int unsigned Slots = Banks * PerWord;
  localparam int unsigned KeyW = SharedTag ? EntryW - TagW : EntryW;
  localparam int unsigned PlaceW = $clog2(Slots + BufCap + MaxPush + 1);
  localparam int unsigned FillW = $clog2(BufCap + 1);

  // Word numbers carry one bit more than the banks need, so that a list
  // holding every entry it can is told apart from an empty one
  localparam int unsigned NumW = WordW + 1;

  typedef struct packed {
    logic [NumW-1:0]  word;
    logic [LaneW-1:0] lane;
  } pos_t;

  typedef logic [KeyW-1:0] key_t;
  typedef logic [EntryW-1:0] entry_t;

  // The bank picker reads only the low bit of a word number
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [AddrW-1:0] addr_of(logic [NumW-1:0] word);
    return AddrW'(word >> $clog2(Banks));
  endfunction

  function automatic int unsigned bank_of(logic [NumW-1:0] word);
    return (Banks == 1) ? 0 : int'(word[0]);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic pos_t step_up(pos_t p);
    pos_t n;
    n = p;
    if (int'(p.lane) == PerWord - 1) begin
      n.lane = '0;
      n.word = p.word + NumW'(1);
    end else n.lane = p.lane + LaneW'(1);
    return n;
  endfunction

  // A step of up to three entries crosses at most two words
  function automatic pos_t step_by(pos_t p, logic [1:0] count);
    logic [LaneW+1:0] sum;
    pos_t n;
    sum = (LaneW + 2)'(p.lane) + (LaneW + 2)'(count);
    n   = p;
    if (sum >= (LaneW + 2)'(2 * PerWord)) begin
      n.word = p.word + NumW'(2);
      n.lane = LaneW'(sum - (LaneW + 2)'(2 * PerWord));
    end else if (sum >= (LaneW + 2)'(PerWord)) begin
      n.word = p.word + NumW'(1);
      n.lane = LaneW'(sum - (LaneW + 2)'(PerWord));
    end else n.lane = LaneW'(sum);
    return n;
  endfunction

  // Tail and overflow buffer
  pos_t                           tail_q;
  key_t [ BufCap-1:0]             buf_q;
  logic [   TagW-1:0]             buf_tag_q;
  logic [  FillW-1:0]             buf_n_q;

  // Places of the pushes, counted from lane 0 of the tail word
  logic [MaxPush-1:0][PlaceW-1:0] place;
  logic [ PlaceW-1:0]             push_n;
  logic [ PlaceW-1:0]             offset;
  logic [ PlaceW-1:0]             total;
  key_t [MaxPush-1:0]             push_key;
  logic                           unused_count;

  always_comb begin
    automatic logic [PlaceW-1:0] seen = '0;
    offset = PlaceW'(tail_q.lane) + PlaceW'(buf_n_q);
    for (int i = 0; i < MaxPush; i++) begin
      push_key[i] = key_t'(push_entry_i[i]);
      place[i] = offset + (PosGiven ? PlaceW'(push_pos_i[i]) : seen);
      seen = seen + PlaceW'(push_valid_i[i]);
    end
    push_n = PosGiven ? PlaceW'(push_count_i) : seen;
    // A short list needs fewer count bits
    unused_count = ^push_count_i;
    total = offset + push_n;
  end

  // Word writes. Slot s is lane s mod PerWord of word tail + s / PerWord,
  // so a bank holds the slots of the tail word or those of the word after
  // it. The buffer fills slots from 0 up, because it only holds entries
  // while the tail is at lane 0. Input i lands at most OffsetMax places past
  // i, because no input is placed ahead of an earlier one, and we build only
  // the selections that can happen.
  localparam int unsigned OffsetMax = (PerWord - 1 > BufCap) ? PerWord - 1 : BufCap;

  logic [Banks-1:0][63:0] wr_data;
  logic [Banks-1:0][63:0] wr_mask;
  logic [Banks-1:0][AddrW-1:0] wr_addr;
  logic [Banks-1:0] word_used;

  always_comb begin
    wr_data   = '0;
    wr_mask   = '0;
    word_used = '0;
    for (int b = 0; b < Banks; b++) begin
      automatic logic ahead = Banks > 1 && b != bank_of(tail_q.word);
      wr_addr[b] = addr_of(tail_q.word + NumW'(ahead));
      for (int lane = 0; lane < PerWord; lane++) begin
        automatic logic [PlaceW-1:0] s = ahead ? PlaceW'(PerWord + lane) : PlaceW'(lane);
        automatic key_t key = '0;
        automatic logic [TagW-1:0] tag = push_tag_i;
        automatic logic used = s >= PlaceW'(tail_q.lane) && s < total;
        for (int j = 0; j < Banks; j++) begin
          if (j * PerWord + lane < BufCap && ahead == (j == 1) &&
              PlaceW'(j * PerWord + lane) < PlaceW'(buf_n_q)) begin
            key = buf_q[j*PerWord+lane];
            tag = buf_tag_q;
          end
        end
        for (int i = 0; i < MaxPush; i++) begin
          if (int'(s) <= i + OffsetMax && push_valid_i[i] && place[i] == s) key |= push_key[i];
        end
        if (SharedTag) wr_data[b][lane*EntryW+:EntryW] = EntryW'({tag, key});
        else wr_data[b][lane*EntryW+:EntryW] = EntryW'(key);
        wr_mask[b][lane*EntryW+:EntryW] = {EntryW{used}};
        word_used[b] |= used;
      end
    end
  end

  // Tail advance and the entries past the last slot
  pos_t tail_next;
  logic [FillW-1:0] left_n;
  key_t [BufCap-1:0] left;

  always_comb begin
    tail_next = tail_q;
    left_n = '0;
    for (int k = 0; k < BufCap; k++) begin
      left[k] = '0;
      if (Slots + k < BufCap) left[k] = buf_q[Slots+k];
      for (int i = 0; i < MaxPush; i++) begin
        if (Slots + k <= i + OffsetMax && push_valid_i[i] && place[i] == PlaceW'(Slots + k))
          left[k] |= push_key[i];
      end
    end
    if (total >= PlaceW'(Slots)) begin
      tail_next.word = tail_q.word + NumW'(Banks);
      tail_next.lane = '0;
      left_n = FillW'(total - PlaceW'(Slots));
    end else begin
      for (int j = 0; j < Banks; j++) begin
        if (total >= PlaceW'(j * PerWord)) begin
          tail_next.word = tail_q.word + NumW'(j);
          tail_next.lane = LaneW'(total - PlaceW'(j * PerWord));
        end
      end
    end
  end

  // With three entries a word a group of six always fits. With two, the
  // buffer can take two more groups while it holds two or fewer.
  localparam int unsigned RoomLimit = (PerWord >= 3) ? BufCap : 2;

  assign push_idle_o   = buf_n_q == '0;
  assign push_room_o   = int'(buf_n_q) <= RoomLimit;
  assign ram_wr_en_o   = word_used;
  assign ram_wr_addr_o = wr_addr;
  assign ram_wr_data_o = wr_data;
  assign ram_wr_mask_o = wr_mask;

  // Reader. Each bank's read data stays until its next read, and a lane of it
  // counts as held until that lane is written. A read that meets a write to
  // its word goes ahead, and only the written lanes have to be read again.
  // The client may run the reader in the cycle it starts a phase, with the
  // new limit, so that the first word is read then.
  pos_t head_q;
  pos_t limit_q;
  pos_t eval_q;
  pos_t limit;
  logic [Banks-1:0][AddrW-1:0] held_addr_q;
  logic [Banks-1:0][PerWord-1:0] held_lanes_q;
  logic [OutLanes-1:0] out_valid_q;
  entry_t [OutLanes-1:0] out_entry_q;

  int unsigned head_bank;
  logic [AddrW-1:0] head_addr;
  pos_t second;
  int unsigned second_bank;
  logic have;
  logic have_second;
  logic next_held;
  logic want;
  logic deliver;
  logic deliver_second;
  logic [NumW-1:0] next_word;
  int unsigned next_bank;
  logic [Banks-1:0] rd_en;
  logic [Banks-1:0][AddrW-1:0] rd_addr;
  logic [Banks-1:0][PerWord-1:0] wr_lanes;
  logic [Banks-1:0] wr_held;
  logic [Banks-1:0] rd_hit;
  entry_t lane_entry;
  entry_t second_entry;
  logic [OutLanes-1:0] kept;
  logic [OutLanes-1:0] out_valid_d;
  entry_t [OutLanes-1:0] out_entry_d;

  always_comb begin
    limit = (Live || start_i) ? tail_q : limit_q;
    head_bank = bank_of(head_q.word);
    head_addr = addr_of(head_q.word);
    second = step_up(head_q);
    second_bank = bank_of(second.word);
    have = held_addr_q[head_bank] == head_addr && held_lanes_q[head_bank][head_q.lane];
    have_second = held_addr_q[second_bank] == addr_of(second.word) &&
        held_lanes_q[second_bank][second.lane];
    next_word = head_q.word + NumW'(1);
    next_bank = bank_of(next_word);
    next_held = held_addr_q[next_bank] == addr_of(next_word) && held_lanes_q[next_bank][0];

    // Entries left in the output after this cycle's takes, moved down
    kept = out_valid_q & ~out_take_i;
    out_valid_d = '0;
    out_entry_d = out_entry_q;
    if (OutLanes > 1 && !out_take_i[0] && out_valid_q[0]) out_valid_d = out_valid_q;
    else if (OutLanes > 1 && out_valid_q[OutLanes-1] && kept[OutLanes-1]) begin
      out_valid_d[0] = 1'b1;
      out_entry_d[0] = out_entry_q[OutLanes-1];
    end else if (OutLanes == 1) out_valid_d = kept;

    want = run_i && !rewind_i && head_q != limit && !out_valid_d[OutLanes-1];
    deliver = want && have;
    deliver_second = OutLanes > 1 && deliver && !out_valid_d[0] && have_second && second != limit;
    rd_en = '0;
    rd_addr = '0;
    if (run_i && head_q != limit && !have) begin
      rd_en[head_bank]   = 1'b1;
      rd_addr[head_bank] = head_addr;
    end else if (OutLanes == 1 && deliver && int'(head_q.lane) == PerWord - 1) begin
      rd_en[next_bank]   = 1'b1;
      rd_addr[next_bank] = addr_of(next_word);
    end else if (OutLanes > 1 && run_i && have && !next_held && limit.word != head_q.word) begin
      rd_en[next_bank]   = 1'b1;
      rd_addr[next_bank] = addr_of(next_word);
    end
    for (int b = 0; b < Banks; b++) begin
      for (int lane = 0; lane < PerWord; lane++) wr_lanes[b][lane] = wr_mask[b][lane*EntryW];
      wr_held[b] = word_used[b] && wr_addr[b] == held_addr_q[b];
      rd_hit[b]  = word_used[b] && wr_addr[b] == rd_addr[b];
    end
    lane_entry   = ram_rd_data_i[head_bank][int'(head_q.lane)*EntryW+:EntryW];
    second_entry = ram_rd_data_i[second_bank][int'(second.lane)*EntryW+:EntryW];

    // New entries behind the kept ones
    if (deliver) begin
      if (OutLanes > 1 && out_valid_d[0]) begin
        out_valid_d[OutLanes-1] = 1'b1;
        out_entry_d[OutLanes-1] = lane_entry;
      end else begin
        out_valid_d[0] = 1'b1;
        out_entry_d[0] = lane_entry;
      end
    end
    if (deliver_second) begin
      out_valid_d[OutLanes-1] = 1'b1;
      out_entry_d[OutLanes-1] = second_entry;
    end
  end

  assign ram_rd_en_o = rd_en;
  assign ram_rd_addr_o = rd_addr;
  assign out_valid_o = out_valid_q;
  assign out_entry_o = out_entry_q;
  assign drained_o = head_q == limit && out_valid_q == '0;

  // Entries from the oldest one not yet taken to the tail
  assign step_count_o = CountW'(NumW'(tail_q.word - eval_q.word)) * CountW'(PerWord) +
      CountW'(tail_q.lane) - CountW'(eval_q.lane);

  // Control state
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tail_q       <= '0;
      buf_n_q      <= '0;
      head_q       <= '0;
      limit_q      <= '0;
      eval_q       <= '0;
      held_lanes_q <= '0;
      out_valid_q  <= '0;
    end else if (clear_i) begin
      tail_q       <= '0;
      buf_n_q      <= '0;
      head_q       <= '0;
      limit_q      <= '0;
      eval_q       <= '0;
      held_lanes_q <= '0;
      out_valid_q  <= '0;
    end else begin
      tail_q  <= tail_next;
      buf_n_q <= left_n;

      for (int b = 0; b < Banks; b++) begin
        if (rd_en[b]) held_lanes_q[b] <= rd_hit[b] ? ~wr_lanes[b] : '1;
        else if (wr_held[b]) held_lanes_q[b] <= held_lanes_q[b] & ~wr_lanes[b];
      end

      if (start_i) limit_q <= tail_q;
      eval_q <= step_by(eval_q, eval_i);

      if (rewind_i) begin
        head_q      <= step_by(eval_q, eval_i);
        out_valid_q <= '0;
      end else begin
        if (deliver_second) head_q <= step_up(second);
        else if (deliver) head_q <= second;
        out_valid_q <= out_valid_d;
      end
    end
  end

  // Datapath registers
  always_ff @(posedge clk_i) begin
    buf_q <= left;
    if (push_n != '0) buf_tag_q <= push_tag_i;
    for (int b = 0; b < Banks; b++) if (rd_en[b]) held_addr_q[b] <= rd_addr[b];
    out_entry_q <= out_entry_d;
  end

  // Assertions
`ifndef SYNTHESIS
  logic [MaxPush-1:0] order_ok;
  always_comb for (int i = 0; i < MaxPush; i++) order_ok[i] = !PosGiven || int'(push_pos_i[i]) <= i;

  initial begin
    assert (PerWord >= 1 && (Words & (Words - 1)) == 0)
    else $fatal(1, "bsq_growth_list: list words must be a power of two");
    assert (OutLanes == 1 || (OutLanes == 2 && Banks == 2 && PerWord >= 2))
    else $fatal(1, "bsq_growth_list: two output lanes need two banks");
  end
  a_take_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      OutLanes == 1 || (out_take_i & ~out_valid_q) == '0 && !(out_take_i[OutLanes-1] && !out_take_i[0]));
  a_buffer_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) int'(total) <= Slots + BufCap);
  a_buffer_lane :
  assert property (@(posedge clk_i) disable iff (!rst_ni) buf_n_q != '0 |-> tail_q.lane == '0);
  a_push_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (push_valid_i & ~order_ok) == '0);
  a_lane_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) int'(tail_q.lane) < PerWord);
  // A group may join the buffer only while every buffered entry fits this
  // cycle, so the buffer never holds two groups and one label serves it
  /* verilator lint_off CMPCONST */
  a_buffer_one_group :
  assert property (@(posedge clk_i) disable iff (!rst_ni) push_n != '0 |-> int'(buf_n_q) <= Slots);
  /* verilator lint_on CMPCONST */
`endif

endmodule
